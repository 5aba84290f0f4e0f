/* verilator lint_off UNUSEDPARAM */
module chd_wb_store_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic [3:0] tag_valid,
    input logic [3:0] response,
    input logic row_start,
    input logic [1:0] alloc_next,
    input logic [3:0] allocated,
    input logic [3:0] full,
    input logic drop,
    input logic emit,
    input logic stall,
    input logic unit_start,
    input logic need_chunk,
    input logic use_table,
    input logic push,
    input logic tile_row,
    input logic need_pair,
    input logic [31:0] chunk_free,
    input logic [4:0] chunk_now,
    input logic [31:0] chunk_release,
    input logic [5:0] chunk_credit,
    input logic [3:0] done_now,
    input logic [3:0] done_held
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

  // rows are dropped only in an abort and only at their start
  a_drop_abort :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> fe_abort && unit_start);
  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> !stall);

  // a chunk is taken only while free and returned only while taken
  a_chunk_taken :
  assert property (@(posedge clk) disable iff (!rst_n) emit && need_chunk |-> chunk_free[chunk_now] &&
    (!need_pair || (!chunk_now[0] && chunk_free[chunk_now+1])));
  a_chunk_returned :
  assert property (@(posedge clk) disable iff (!rst_n) (chunk_release & chunk_free) == 0);
  a_table_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) emit && unit_start && use_table |->
    !chunk_free[chunk_now]);
  // the credit never counts more chunks than are free
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_credit <= 6'($countones(chunk_free)));
    c_chunk_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall);
  c_table_push :
  cover property (@(posedge clk) disable iff (!rst_n) push && use_table);

  // a finished block waiting for its report is reported before its staging
  // buffer finishes another
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) (done_now & done_held) == 0);
  c_done_both :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(done_now) > 1);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop);

endmodule

bind chd_wb_store chd_wb_store_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_store_checker (.*);
