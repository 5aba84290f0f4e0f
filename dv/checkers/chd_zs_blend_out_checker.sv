/* verilator lint_off UNUSEDPARAM */
module chd_zs_blend_out_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [QUADS_PER_CLOCK-1:0] retire_fire,
    input logic [QUADS_PER_CLOCK-1:0] room,
    input logic [QUADS_PER_CLOCK-1:0] room_next,
    input logic [QUADS_PER_CLOCK-1:0] in_valid,
    input logic [QUADS_PER_CLOCK-1:0] payload_push_ready,
    input logic [QUADS_PER_CLOCK-1:0] coverage_push_ready,
    input logic [QUADS_PER_CLOCK-1:0] payload_valid,
    input logic [QUADS_PER_CLOCK-1:0] zs_blend_valid
);
  /* verilator lint_on UNUSEDPARAM */

  // the queues never see a push they cannot take, because room is reserved
  a_payload_room :
  assert property (@(posedge clk) disable iff (!rst_n) (retire_fire & ~payload_push_ready) == 0);
  a_coverage_room :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid & ~coverage_push_ready) == 0);

  // the room of the next clock is known a clock ahead
  a_room_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> room == $past(room_next));

  // a quad's coverage never leaves without its payload
  a_payload_first :
  assert property (@(posedge clk) disable iff (!rst_n) (zs_blend_valid & ~payload_valid) == 0);

endmodule

bind chd_zs_blend_out chd_zs_blend_out_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_blend_out_checker (.*);
