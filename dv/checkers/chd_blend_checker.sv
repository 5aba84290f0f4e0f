/* verilator lint_off UNUSEDPARAM */
module chd_blend_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [QUADS_PER_CLOCK-1:0] zs_blend_valid,
    input logic [QUADS_PER_CLOCK-1:0] blend_ready,
    input logic [QUADS_PER_CLOCK-1:0] zs_blend_set,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] zs_blend_quad_x,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] zs_blend_quad_y,
    input logic [QUADS_PER_CLOCK*16-1:0] zs_blend_coverage,
    input logic wb_blend_clear_valid,
    input logic wb_blend_clear_set,
    input logic [$clog2(TILE_SIZE/8)*2-1:0] wb_blend_clear_block,
    input logic [1:0] wb_blend_rd_valid,
    input logic [1:0] blend_wb_rd_ready,
    input logic [1:0] wb_blend_rd_set,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_blend_rd_quad_x,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_blend_rd_quad_y,
    input logic [1:0] blend_wb_rd_valid,
    input logic [1:0] wb_blend_wr_valid,
    input logic [3:0] blend_wb_wr_ready,
    input logic [1:0] wb_blend_wr_set,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_blend_wr_quad_x,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_blend_wr_quad_y,
    input logic [1:0] blend_wb_wr_done,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] blend_block_idle,
    input logic blend_quiet
);
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = QUADS_PER_CLOCK;
  localparam QUAD_COORD_W = $clog2(TILE_SIZE / 2);
  localparam BLOCK_AXIS = TILE_SIZE / 8;
  localparam BLOCKS = BLOCK_AXIS * BLOCK_AXIS;

  function automatic int block_of(input logic set, input int quad_x, input int quad_y);
    return int'(set) * BLOCKS + (quad_y / 4) * BLOCK_AXIS + quad_x / 4;
  endfunction

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // nothing taken and no response in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> (zs_blend_valid & blend_ready) == 0 &&
    (wb_blend_rd_valid & blend_wb_rd_ready) == 0 &&
    blend_wb_wr_ready == 0 && blend_wb_rd_valid == 0);

  // quiet means every block idle
  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n) blend_quiet |-> &blend_block_idle);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_quad_hold :
    assert property (p_hold(
        zs_blend_valid[l],
        blend_ready[l],
        {
          zs_blend_set[l],
          zs_blend_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W],
          zs_blend_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
          zs_blend_coverage[l*16+:16]
        }
    ));
    if (LANES > 1) begin : g_column
      a_quad_column :
      assert property (@(posedge clk) disable iff (!rst_n)
        zs_blend_valid[l] |-> zs_blend_quad_x[l*QUAD_COORD_W] == l);
    end
    // a quad taken from zs keeps its block busy from the next cycle on
    a_quad_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      zs_blend_valid[l] && blend_ready[l] |=> !blend_block_idle[block_of(
        $past(
            zs_blend_set[l]
        ),
        int'($past(
            zs_blend_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W]
        )),
        int'($past(
            zs_blend_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W]))
    )]);
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_read_hold :
    assert property (p_hold(
        wb_blend_rd_valid[b],
        blend_wb_rd_ready[b],
        {
          wb_blend_rd_set[b],
          wb_blend_rd_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W],
          wb_blend_rd_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W]
        }
    ));
    // a load write is taken by the ready of its own set
    logic write_ready;
    logic write_taken;
    assign write_ready = blend_wb_wr_ready[2*b+int'(wb_blend_wr_set[b])];
    assign write_taken = wb_blend_wr_valid[b] && write_ready;

    a_write_hold :
    assert property (p_hold(
        wb_blend_wr_valid[b],
        write_ready,
        {
          wb_blend_wr_set[b],
          wb_blend_wr_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W],
          wb_blend_wr_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W]
        }
    ));
    // a taken load write is in the RAM at once, and its pulse follows
    logic write_taken_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) write_taken_q <= 1'b0;
      else write_taken_q <= write_taken;
    end

    a_write_lands :
    assert property (@(posedge clk) disable iff (!rst_n) blend_wb_wr_done[b] == write_taken_q);
    a_read_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_blend_rd_valid[b] |-> wb_blend_rd_quad_x[b*QUAD_COORD_W] == b);
    a_write_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_blend_wr_valid[b] |-> wb_blend_wr_quad_x[b*QUAD_COORD_W] == b);

    // store reads and load writes touch only blocks without quads inside
    a_read_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_blend_rd_valid[b] && blend_wb_rd_ready[b] |-> blend_block_idle[block_of(
        wb_blend_rd_set[b],
        int'(wb_blend_rd_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W]),
        int'(wb_blend_rd_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W])
    )]);
    a_write_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_taken |-> blend_block_idle[block_of(
        wb_blend_wr_set[b],
        int'(wb_blend_wr_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W]),
        int'(wb_blend_wr_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W])
    )]);
  end

  // a block is prepared only while it has no quad inside
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_blend_clear_valid |-> blend_block_idle[int'(wb_blend_clear_set) * BLOCKS + int'(wb_blend_clear_block)]);

  c_both_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) &(zs_blend_valid & blend_ready));

endmodule

bind chd_blend chd_blend_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_blend_checker (.*);
