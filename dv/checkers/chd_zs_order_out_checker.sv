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
    input logic early_push_ready
);
  /* verilator lint_on UNUSEDPARAM */

  // the queue never sees a push it cannot take, because room is reserved
  a_early_room :
  assert property (@(posedge clk) disable iff (!rst_n) early_push |-> early_push_ready);
  a_go_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_go |-> room);

endmodule

bind chd_zs_order_out chd_zs_order_out_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_order_out_checker (.*);
