/* verilator lint_off UNUSEDPARAM */
module chd_wb_store_seq_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic abort_q,
    input logic [3:0] buffer_ready,
    input logic [1:0] seq_next,
    input logic drop,
    input logic emit,
    input logic stall,
    input logic unit_start,
    input logic need_chunk,
    input logic use_table,
    input logic push,
    input logic tile_row,
    input logic [$clog2(TILE_SIZE)-1:0] table_index,
    input logic [TILE_SIZE-1:0] table_valid
);
  /* verilator lint_on UNUSEDPARAM */

  // beats leave only from a staged buffer whose read has settled
  a_emit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> buffer_ready[seq_next]);

  // rows are dropped only in an abort, from its second clock, and only at
  // their start
  a_drop_abort :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> abort_q && unit_start);
  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> !stall);

  // a tile row's later blocks write into the chunk its first block took
  a_table_row :
  assert property (@(posedge clk) disable iff (!rst_n) use_table |-> tile_row &&
    table_valid[table_index]);
  c_chunk_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall);
  c_table_push :
  cover property (@(posedge clk) disable iff (!rst_n) push && use_table);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop);

endmodule

bind chd_wb_store_seq chd_wb_store_seq_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_store_seq_checker (.*);
