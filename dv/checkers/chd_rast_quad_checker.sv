module chd_rast_quad_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                9:1] valid_s,
    input logic                       beat_s9,
    input logic [                1:0] kind_s9,
    input logic [QUADS_PER_CLOCK-1:0] lane_valid_s9
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // the beat flag in flip-flops agrees with the kind and coverage in the tail
  a_beat_s9 :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s[9] |-> beat_s9 == ((kind_s9 != TTOK_PRIM) || (lane_valid_s9 != 0)));

endmodule

bind chd_rast_quad chd_rast_quad_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_rast_quad_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_s      (valid_s),
    .beat_s9      (beat_s9),
    .kind_s9      (kind_s9),
    .lane_valid_s9(lane_valid_s9)
);
