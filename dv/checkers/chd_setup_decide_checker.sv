module chd_setup_decide_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic        token_valid,
    input logic [ 1:0] token_kind,
    input logic [51:0] token_box,
    input logic [21:0] rt_max,
    input logic        off_target
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire signed [12:0] box_x0 = token_box[12:0];
  wire signed [12:0] box_y0 = token_box[25:13];
  wire signed [12:0] box_x1 = token_box[38:26];
  wire signed [12:0] box_y1 = token_box[51:39];
  wire signed [12:0] width_max = {2'b00, rt_max[10:0]};
  wire signed [12:0] height_max = {2'b00, rt_max[21:11]};
  wire misses = box_x1 < 0 || box_y1 < 0 || box_x0 > width_max || box_y0 > height_max;

  // the registered box test of a triangle in the last stage matches its box
  // against the render target now latched for the frame
  a_off_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid && token_kind == STOK_TRI |-> off_target == misses);

endmodule

bind chd_setup_decide chd_setup_decide_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_setup_decide_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .token_valid(token_valid),
    .token_kind (token_kind),
    .token_box  (token_box),
    .rt_max     ({rt_frame[26:16], rt_frame[10:0]}),
    .off_target (off_target)
);
