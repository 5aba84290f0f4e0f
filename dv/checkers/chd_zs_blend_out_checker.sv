/* verilator lint_off UNUSEDPARAM */
module chd_zs_blend_out_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [QUADS_PER_CLOCK-1:0] in_valid,
    input logic [QUADS_PER_CLOCK-1:0] blend_push_ready
);
  /* verilator lint_on UNUSEDPARAM */

  // the queues never see a push they cannot take, because room is reserved
  a_blend_room :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid & ~blend_push_ready) == 0);

endmodule

bind chd_zs_blend_out chd_zs_blend_out_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_blend_out_checker (.*);
