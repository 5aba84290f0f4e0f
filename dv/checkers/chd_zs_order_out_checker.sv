/* verilator lint_off UNUSEDPARAM */
module chd_zs_order_out_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_go,
    input logic room,
    input logic early_push,
    input logic early_pop,
    input logic [3:0] early_level,
    input logic head_valid
);
  /* verilator lint_on UNUSEDPARAM */

  localparam QUEUE_DEPTH = 8;

  // the queue never sees a push it cannot take, because room is reserved
  a_early_room :
  assert property (@(posedge clk) disable iff (!rst_n) early_push |-> early_level < QUEUE_DEPTH ||
    early_pop);
  a_go_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_go |-> room);

  // the head is read as soon as it is written, and a pop never finds the queue empty
  a_head_read :
  assert property (@(posedge clk) disable iff (!rst_n) early_level != 0 && !early_pop |=> head_valid);
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) early_pop |-> early_level != 0);
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) early_level <= QUEUE_DEPTH);

endmodule

bind chd_zs_order_out chd_zs_order_out_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_order_out_checker (.*);
