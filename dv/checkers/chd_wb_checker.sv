/* verilator lint_off UNUSEDPARAM */
module chd_wb_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic wb_abort,
    input logic rast_tile_done_valid,
    input logic rast_tile_done_set,
    input logic walk_wb_tile_valid,
    input logic walk_wb_tile_ready,
    input logic walk_wb_tile_set,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] wb_block_ready,
    input logic wb_tile_credit_valid,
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
    input logic [1:0] wb_blend_rd_valid,
    input logic [1:0] wb_blend_wr_valid,
    input logic [3:0] blend_wb_wr_ready,
    input logic [1:0] wb_blend_wr_set,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_blend_wr_quad_x,
    input logic [2*$clog2(TILE_SIZE/2)-1:0] wb_blend_wr_quad_y,
    input logic [1:0] zs_wb_wr_done,
    input logic [1:0] blend_wb_wr_done,
    input logic wb_zs_clear_valid,
    input logic wb_zs_clear_set,
    input logic [$clog2((TILE_SIZE/8)*(TILE_SIZE/8))-1:0] wb_zs_clear_block,
    input logic wb_zs_clear_load,
    input logic wb_awvalid,
    input logic wb_awready,
    input logic [31:0] wb_awaddr,
    input logic [7:0] wb_awlen,
    input logic [2:0] wb_awsize,
    input logic [1:0] wb_awburst,
    input logic wb_wvalid,
    input logic wb_wready,
    input logic [255:0] wb_wdata,
    input logic [31:0] wb_wstrb,
    input logic wb_wlast,
    input logic wb_bready,
    input logic wb_arvalid,
    input logic wb_arready,
    input logic [31:0] wb_araddr,
    input logic [7:0] wb_arlen,
    input logic [2:0] wb_arsize,
    input logic [1:0] wb_arburst,
    input logic wb_rvalid,
    input logic wb_rready,
    input logic be_release_valid,
    input logic be_release_buffer,
    input logic wb_fault_valid,
    input logic [7:0] wb_fault_code,
    input logic [15:0] wb_fault_prim,
    input logic wb_quiet,
    // internal
    input logic load_done_valid,
    input logic load_done_set,
    input logic [$clog2((TILE_SIZE/8)*(TILE_SIZE/8))-1:0] load_done_block,
    input logic store_valid,
    input logic store_ready,
    input logic store_set,
    input logic [$clog2((TILE_SIZE/8)*(TILE_SIZE/8))-1:0] store_block,
    input logic [2:0] fault_push,
    input logic [2:0] fault_push_ready
);
  /* verilator lint_on UNUSEDPARAM */

  localparam QUAD_COORD_W = $clog2(TILE_SIZE / 2);
  localparam BLOCKS = (TILE_SIZE / 8) * (TILE_SIZE / 8);

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // nothing offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !wb_awvalid && !wb_wvalid && !wb_arvalid &&
    !wb_bready && !wb_rready && wb_zs_rd_valid == 0 && wb_zs_wr_valid == 0 &&
    wb_blend_rd_valid == 0 && wb_blend_wr_valid == 0 && !be_release_valid && !wb_fault_valid &&
    wb_block_ready == 0 && !wb_tile_credit_valid);

  // axi channels: held until taken, bursts of 1 to 16 aligned 32-byte beats
  // within 4 KB
  a_aw_hold :
  assert property (p_hold(wb_awvalid, wb_awready, {wb_awaddr, wb_awlen, wb_awsize, wb_awburst}));
  a_w_hold :
  assert property (p_hold(wb_wvalid, wb_wready, {wb_wdata, wb_wstrb, wb_wlast}));
  a_ar_hold :
  assert property (p_hold(wb_arvalid, wb_arready, {wb_araddr, wb_arlen, wb_arsize, wb_arburst}));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) wb_awvalid |-> wb_awlen < 16 &&
    wb_awsize == 3'd5 && wb_awburst == 2'b01 && wb_awaddr[4:0] == 0 &&
    {1'b0, wb_awaddr[11:5]} + {1'b0, wb_awlen[6:0]} < 8'd128);
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) wb_arvalid |-> wb_arlen < 16 &&
    wb_arsize == 3'd5 && wb_arburst == 2'b01 && wb_araddr[4:0] == 0 &&
    {1'b0, wb_araddr[11:5]} + {1'b0, wb_arlen[6:0]} < 8'd128);
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) wb_wvalid |-> wb_wstrb != 0);

  // write beats follow their bursts in order, the last one marked
  int unsigned aw_len[$];
  bit w_last[$];
  int beat;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len.delete();
      w_last.delete();
      beat <= 0;
    end else begin
      automatic int index = beat;
      if (wb_awvalid && wb_awready) aw_len.push_back(int'(wb_awlen) + 1);
      if (wb_wvalid && wb_wready) w_last.push_back(wb_wlast);
      while (aw_len.size() != 0 && w_last.size() != 0) begin
        a_w_last : assert (w_last[0] == (index == int'(aw_len[0]) - 1));
        w_last.pop_front();
        if (index == int'(aw_len[0]) - 1) begin
          aw_len.pop_front();
          index = 0;
        end else begin
          index = index + 1;
        end
      end
      beat <= index;
    end
  end

  // tile buffer ports
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_zs_read_hold :
    assert property (p_hold(
        wb_zs_rd_valid[b],
        zs_wb_rd_ready[b],
        {
          wb_zs_rd_set[b],
          wb_zs_rd_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W],
          wb_zs_rd_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W]
        }
    ));
    a_zs_write_hold :
    assert property (p_hold(
        wb_zs_wr_valid[b],
        zs_wb_wr_ready[b],
        {
          wb_zs_wr_set[b],
          wb_zs_wr_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W],
          wb_zs_wr_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W]
        }
    ));
  end

  // ready bits drop at the set's tile-done edge
  for (genvar s = 0; s < 2; s++) begin : g_set
    a_ready_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      rast_tile_done_valid && rast_tile_done_set == s && !wb_abort |=>
      wb_block_ready[s*BLOCKS+:BLOCKS] == 0);
  end

  // load writes that zs and blend have taken but not yet reported in their
  // ram, per port in the order taken, counted per block of each set
  localparam int BLOCK_W = $clog2(BLOCKS);
  localparam int HALF_W = QUAD_COORD_W - 2;
  int unsigned unlanded[2*BLOCKS];
  int unsigned landed_queue[4][$];
  logic [2*BLOCKS-1:0] prepared;
  logic abort_q;

  function automatic int unsigned block_of(logic set, logic [QUAD_COORD_W-1:0] quad_x,
                                           logic [QUAD_COORD_W-1:0] quad_y);
    return int'(set) * BLOCKS + int'(quad_y[QUAD_COORD_W-1:2]) * (1 << HALF_W) +
        int'(quad_x[QUAD_COORD_W-1:2]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 2 * BLOCKS; i++) unlanded[i] <= 0;
      for (int p = 0; p < 4; p++) landed_queue[p].delete();
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (wb_zs_wr_valid[b] && zs_wb_wr_ready[b]) begin
          automatic int unsigned sb = block_of(
              wb_zs_wr_set[b],
              wb_zs_wr_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W],
              wb_zs_wr_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W]
          );
          landed_queue[2+b].push_back(sb);
          unlanded[sb]++;
        end
        if (wb_blend_wr_valid[b] && blend_wb_wr_ready[2*b+int'(wb_blend_wr_set[b])]) begin
          automatic int unsigned sb = block_of(
              wb_blend_wr_set[b],
              wb_blend_wr_quad_x[b*QUAD_COORD_W+:QUAD_COORD_W],
              wb_blend_wr_quad_y[b*QUAD_COORD_W+:QUAD_COORD_W]
          );
          landed_queue[b].push_back(sb);
          unlanded[sb]++;
        end
        if (zs_wb_wr_done[b]) begin
          a_zs_done_taken : assert (landed_queue[2+b].size() != 0);
          if (landed_queue[2+b].size() != 0) unlanded[landed_queue[2+b].pop_front()]--;
        end
        if (blend_wb_wr_done[b]) begin
          a_blend_done_taken : assert (landed_queue[b].size() != 0);
          if (landed_queue[b].size() != 0) unlanded[landed_queue[b].pop_front()]--;
        end
      end
    end
  end

  // a block is prepared by a clear, or by a load once its last write has
  // landed in both buffers, and is copied only when prepared for its own
  // tile; the copy job hands the block on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepared <= '0;
      abort_q  <= 1'b0;
    end else begin
      abort_q <= wb_abort;
      if (abort_q && !wb_abort) begin
        prepared <= '0;
      end else begin
        if (store_valid && store_ready) prepared[{store_set, store_block}] <= 1'b0;
        if (wb_zs_clear_valid) prepared[{wb_zs_clear_set, wb_zs_clear_block}] <= !wb_zs_clear_load;
        if (load_done_valid) prepared[{load_done_set, load_done_block}] <= 1'b1;
      end
    end
  end

  a_load_landed :
  assert property (@(posedge clk) disable iff (!rst_n) load_done_valid |->
    unlanded[{load_done_set, load_done_block}] == 0);
  a_copy_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) store_valid && store_ready |->
    prepared[{store_set, store_block}]);

  // Loads start in tile order: a block is prepared for the oldest tile of
  // its set that has not had it, and a load goes out only once every tile
  // taken before its own has prepared all of its blocks.
  typedef struct {
    logic set;
    logic [BLOCKS-1:0] done;
  } tile_prep_t;
  tile_prep_t preps[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || wb_abort) begin
      preps.delete();
    end else begin
      if (wb_zs_clear_valid) begin
        automatic int owner = -1;
        for (int i = 0; i < preps.size(); i++) begin
          if (owner < 0 && preps[i].set == wb_zs_clear_set && !preps[i].done[wb_zs_clear_block]) begin
            owner = i;
          end
        end
        a_prep_tile : assert (owner >= 0);
        if (owner >= 0) begin
          for (int i = 0; i < owner; i++) begin
            a_load_order : assert (!wb_zs_clear_load || &preps[i].done);
          end
          preps[owner].done[wb_zs_clear_block] = 1'b1;
        end
        while (preps.size() != 0 && &preps[0].done) void'(preps.pop_front());
      end
      if (walk_wb_tile_valid && walk_wb_tile_ready) begin
        automatic tile_prep_t taken;
        taken.set  = walk_wb_tile_set;
        taken.done = '0;
        preps.push_back(taken);
      end
    end
  end

  // every read issued has all its data taken before wb reports quiet, abort
  // or not, because the bus cannot cancel a read and a beat left on the read
  // channel holds the other requester's data behind it
  int unsigned read_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beats <= 0;
    end else begin
      read_beats <= read_beats + ((wb_arvalid && wb_arready) ? int'(wb_arlen) + 1 : 0) -
          ((wb_rvalid && wb_rready) ? 1 : 0);
    end
  end

  a_read_beats :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rvalid |-> read_beats != 0);
  a_quiet_reads :
  assert property (@(posedge clk) disable iff (!rst_n) wb_quiet |-> read_beats == 0);

  // no credit and no release during an abort, releases alternate buffers
  a_credit_abort :
  assert property (@(posedge clk) disable iff (!rst_n) wb_tile_credit_valid |-> !$past(wb_abort));
  a_release_abort :
  assert property (@(posedge clk) disable iff (!rst_n) be_release_valid |-> !$past(wb_abort));
  logic next_release;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_release <= 1'b0;
    end else if (wb_abort) begin
      next_release <= 1'b0;
    end else if (be_release_valid) begin
      a_release_order : assert (be_release_buffer == next_release);
      next_release <= ~be_release_buffer;
    end
  end

  // fault records: the sources wait for room, so no report is refused
  a_fault_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (fault_push & ~fault_push_ready) == 0);
  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n) wb_fault_valid |->
    (wb_fault_code == 8'd6 || wb_fault_code == 8'd8) && wb_fault_prim == 16'hFFFF);

  // quiet: nothing offered on the master
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) wb_quiet |-> !wb_awvalid && !wb_wvalid &&
    !wb_arvalid);

  c_split_burst :
  cover property (@(posedge clk) disable iff (!rst_n) wb_awvalid && wb_awready &&
    {1'b0, wb_awaddr[11:5]} + {1'b0, wb_awlen[6:0]} == 8'd127);
  c_abort_store :
  cover property (@(posedge clk) disable iff (!rst_n) wb_abort && wb_wvalid && wb_wready);

endmodule

bind chd_wb chd_wb_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_checker (.*);
