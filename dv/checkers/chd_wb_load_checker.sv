/* verilator lint_off UNUSEDPARAM */
module chd_wb_load_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic load_abort,
    input logic wb_rvalid,
    input logic wb_rready,
    input logic desc_valid,
    input logic ar_fire,
    input logic desc_push_ready,
    input logic row_handover,
    input logic writer_busy,
    input logic [1:0] wb_blend_wr_valid,
    input logic [1:0] blend_set_ready,
    input logic [1:0] wb_zs_wr_valid,
    input logic [1:0] zs_wb_wr_ready
);
  /* verilator lint_on UNUSEDPARAM */

  // read data only for bursts on record, and a record for every burst
  a_data_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rvalid |-> desc_valid);
  a_burst_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> desc_push_ready);

  // a row goes to the writer only when it is free
  a_handover :
  assert property (@(posedge clk) disable iff (!rst_n) row_handover |-> !writer_busy);

  // the writer uses one surface at a time
  a_one_surface :
  assert property (@(posedge clk) disable iff (!rst_n) !(|wb_blend_wr_valid && |wb_zs_wr_valid));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_blend_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_blend_wr_valid[b] && !blend_set_ready[b] |=> wb_blend_wr_valid[b]);
    a_zs_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      wb_zs_wr_valid[b] && !zs_wb_wr_ready[b] |=> wb_zs_wr_valid[b]);
  end

  c_abort_drain :
  cover property (@(posedge clk) disable iff (!rst_n) load_abort && wb_rvalid && wb_rready);

endmodule

bind chd_wb_load chd_wb_load_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_load_checker (.*);
