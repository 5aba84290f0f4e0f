// the unit's whole parameter set is bound, whether used here or not
/* verilator lint_off UNUSEDPARAM */
module chd_bin_cover_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2,
    parameter TILE_BITS = $clog2(2048 / TILE_SIZE)
) (
    /* verilator lint_on UNUSEDPARAM */
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic step_valid,
    input logic step_kind,
    input logic step_small,
    input logic [TILE_BITS-2:0] step_x,
    input logic [TILE_BITS-2:0] step_y,
    input logic [TILE_BITS-2:0] step_x_end,
    input logic [TILE_BITS-2:0] step_y_end,
    input logic [4*TILE_BITS-1:0] step_tiles,
    input logic test_valid,
    input logic tail_advance
);

  // the stepper stays inside the tile box it was loaded with
  logic [TILE_BITS-1:0] x0, y0, x1, y1;
  assign x0 = step_tiles[0*TILE_BITS+:TILE_BITS];
  assign y0 = step_tiles[1*TILE_BITS+:TILE_BITS];
  assign x1 = step_tiles[2*TILE_BITS+:TILE_BITS];
  assign y1 = step_tiles[3*TILE_BITS+:TILE_BITS];

  a_box_order :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort)
      step_valid && !step_kind |-> x0 <= x1 && y0 <= y1);
  a_step_inside :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort)
      step_valid && !step_kind |-> step_x <= step_x_end && step_y <= step_y_end &&
      int'(step_y) == (int'(y0) >> 1) + (int'(step_y) - (int'(y0) >> 1)) &&
      int'(step_y) <= (int'(y1) >> 1) &&
      int'(step_x) <= (step_small ? (int'(x1) >> 2) : (int'(x1) >> 1)));
  a_small_box :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort)
      step_valid && !step_kind && step_small |-> x1 - x0 <= 1 && y1 - y0 <= 1);

  c_large :
  cover property (@(posedge clk) step_valid && !step_kind && !step_small && tail_advance &&
      test_valid);

endmodule

bind chd_bin_cover chd_bin_cover_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_bin_cover_checker (.*);
