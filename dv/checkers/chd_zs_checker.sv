/* verilator lint_off UNUSEDPARAM */
module chd_zs_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic zs_abort,
    input logic rast_valid,
    input logic rast_ready,
    input logic [1:0] rast_kind,
    input logic [QUADS_PER_CLOCK-1:0] rast_quad_valid,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] rast_quad_x,
    input logic [QUADS_PER_CLOCK*16-1:0] rast_coverage,
    input logic zs_ord_valid,
    input logic zs_ord_ready,
    input logic [1:0] zs_ord_kind,
    input logic [QUADS_PER_CLOCK-1:0] zs_ord_quad_valid,
    input logic [QUADS_PER_CLOCK*16-1:0] zs_ord_coverage,
    input logic [QUADS_PER_CLOCK-1:0] zs_ord_late,
    input logic [QUADS_PER_CLOCK-1:0] ord_ret_valid,
    input logic [QUADS_PER_CLOCK-1:0] zs_ret_ready,
    input logic [QUADS_PER_CLOCK-1:0] ord_ret_set,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] ord_ret_quad_x,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] ord_ret_quad_y,
    input logic [QUADS_PER_CLOCK*16-1:0] ord_ret_coverage,
    input logic [QUADS_PER_CLOCK-1:0] ord_ret_late,
    input logic [QUADS_PER_CLOCK-1:0] zs_blend_valid,
    input logic [QUADS_PER_CLOCK-1:0] blend_ready,
    input logic [QUADS_PER_CLOCK-1:0] zs_blend_set,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] zs_blend_quad_x,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] zs_blend_quad_y,
    input logic [QUADS_PER_CLOCK*16-1:0] zs_blend_coverage,
    input logic [1:0] wb_zs_rd_valid,
    input logic [1:0] zs_wb_rd_ready,
    input logic [1:0] wb_zs_rd_set,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_zs_rd_quad_x,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_zs_rd_quad_y,
    input logic [1:0] wb_zs_wr_valid,
    input logic [1:0] zs_wb_wr_ready,
    input logic [1:0] wb_zs_wr_set,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_zs_wr_quad_x,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_zs_wr_quad_y,
    input logic [1:0] zs_wb_rd_valid,
    input logic zs_tile_valid,
    input logic zs_quiet
);

  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = QUADS_PER_CLOCK;
  localparam QUAD_COORD_W = $clog2(TILE_SIZE / 2);

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(rast_valid && rast_ready) && !zs_ord_valid &&
    zs_blend_valid == 0 && (wb_zs_rd_valid & zs_wb_rd_ready) == 0 &&
    (wb_zs_wr_valid & zs_wb_wr_ready) == 0 && zs_wb_rd_valid == 0 && !zs_tile_valid);

  // handshakes; rast may withdraw a beat while the abort runs
  a_rast_hold :
  assert property (@(posedge clk) disable iff (!rst_n || zs_abort)
    rast_valid && !rast_ready |=> rast_valid && $stable(
      {rast_kind, rast_quad_valid, rast_quad_x, rast_coverage}
  ));
  a_order_hold :
  assert property (p_hold(
      zs_ord_valid, zs_ord_ready, {zs_ord_kind, zs_ord_quad_valid, zs_ord_coverage, zs_ord_late}
  ));

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_retire_hold :
    assert property (p_hold(
        ord_ret_valid[l],
        zs_ret_ready[l],
        {
          ord_ret_set[l],
          ord_ret_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W],
          ord_ret_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
          ord_ret_coverage[l*16+:16],
          ord_ret_late[l]
        }
    ));
    a_blend_hold :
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

    // a pair is one even and one odd quad column
    if (LANES > 1) begin : g_pair
      a_rast_column :
      assert property (@(posedge clk) disable iff (!rst_n)
        rast_valid && rast_kind == 2'd0 && rast_quad_valid[l] |-> rast_quad_x[l*QUAD_COORD_W] == l);
      a_retire_column :
      assert property (@(posedge clk) disable iff (!rst_n)
        ord_ret_valid[l] |-> ord_ret_quad_x[l*QUAD_COORD_W] == l);
    end

    // rast sends covered quads only, zs sends on survivors and late quads
    a_rast_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
      rast_valid && rast_kind == 2'd0 && rast_quad_valid[l] |-> rast_coverage[l*16+:16] != 0);
    a_order_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
      zs_ord_valid && zs_ord_quad_valid[l] && !zs_ord_late[l] |-> zs_ord_coverage[l*16+:16] != 0);
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_wb_read_hold :
    assert property (p_hold(
        wb_zs_rd_valid[b],
        zs_wb_rd_ready[b],
        {
          wb_zs_rd_set[b],
          wb_zs_rd_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W],
          wb_zs_rd_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W]
        }
    ));
    a_wb_write_hold :
    assert property (p_hold(
        wb_zs_wr_valid[b],
        zs_wb_wr_ready[b],
        {
          wb_zs_wr_set[b],
          wb_zs_wr_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W],
          wb_zs_wr_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W]
        }
    ));
    a_wb_read_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_zs_rd_valid[b] |-> wb_zs_rd_quad_x[b*QUAD_COORD_W] == b);
    a_wb_write_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_zs_wr_valid[b] |-> wb_zs_wr_quad_x[b*QUAD_COORD_W] == b);
  end

  // quiet means nothing moves out
  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    zs_quiet |-> !zs_ord_valid && zs_blend_valid == 0 && zs_wb_rd_valid == 0);

endmodule

bind chd_zs chd_zs_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_checker (.*);
