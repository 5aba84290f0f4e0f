/* verilator lint_off UNUSEDPARAM */
module chd_wb_store_copy_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] tag_valid,
    input logic [11:0] tag,
    input logic [3:0] response,
    input logic row_start,
    input logic [1:0] alloc_next,
    input logic [3:0] allocated,
    input logic [3:0] full,
    input logic buffer_depth[4],
    input logic [3:0] received[4],
    input logic [3:0] arrive[4],
    input logic [3:0] done_now,
    input logic [3:0] done_held,
    input logic cur_valid,
    input logic cur_idle
);
  /* verilator lint_on UNUSEDPARAM */

  // every read response has its tag, and tags never overflow
  a_response_tag :
  assert property (@(posedge clk) disable iff (!rst_n) (response & ~tag_valid) == 0);

  // a staging buffer is refilled only after it was sequenced
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) row_start |-> !allocated[alloc_next]);
  a_full_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (full & ~allocated) == 0);

  // the sequencer reads only full buffers, so no quad may land in one
  for (genvar i = 0; i < 4; i++) begin : g_port
    a_write_open :
    assert property (@(posedge clk) disable iff (!rst_n) response[i] |-> !full[tag[3*i+1+:2]]);
  end

  // a buffer is filled by exactly the reads of its row, which the fill
  // decode of the responses relies on
  for (genvar i = 0; i < 4; i++) begin : g_buffer
    a_arrive_bound :
    assert property (@(posedge clk) disable iff (!rst_n) allocated[i] && !full[i] |->
      5'(received[i]) + 5'(arrive[i]) <= (buffer_depth[i] ? 5'd8 : 5'd4));
  end

  // a finished block waiting for its report is reported before its staging
  // buffer finishes another
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) (done_now & done_held) == 0);
  // the quiet output's copy of the job register's valid
  a_cur_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cur_idle == !cur_valid);

  c_done_both :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(done_now) > 1);

endmodule

bind chd_wb_store_copy chd_wb_store_copy_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_store_copy_checker (.*);
