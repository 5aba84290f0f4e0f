module chd_clip_expand_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         in_valid,
    input logic         in_ready,
    input logic [  1:0] in_kind,
    input logic         out_valid,
    input logic         out_ready,
    input logic [456:0] out_data,
    input logic         valid_c,
    input logic         expand_c,
    input logic [  1:0] kind_c,
    input logic         second,
    input logic         x_major_b,
    input logic         valid_b,
    input logic [  1:0] kind_b,
    input logic [ 21:0] x0_low_b,
    input logic [ 21:0] y0_low_b,
    input logic [ 21:0] x0_high_b,
    input logic [ 21:0] y0_high_b,
    input logic [ 15:0] point_size,
    input logic [ 15:0] line_width
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] KIND_SEGMENT = 2'd1;
  localparam logic [1:0] KIND_POINT = 2'd2;

  function automatic logic fits(input logic [21:0] value);
    fits = value[21] == value[20];
  endfunction

  // in_ready follows the output skid, whose ready is not gated in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid);

  out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));

  // a point or line holds the input for exactly one extra cycle
  ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_ready == (out_ready && !(valid_c && expand_c && !second)));

  second_owner :
  assert property (@(posedge clk) disable iff (!rst_n) second |-> valid_c && expand_c);

  pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_c && expand_c && !second && out_ready && !flush |=> second && out_valid &&
      out_data[STOK_NO_CULL]);

  expand_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |-> in_kind != 2'd3);

  // the narrower band of points keeps every corner of a point inside the
  // guard band, so the clamp never acts on one
  point_in_band :
  assert property (@(posedge clk) disable iff (!rst_n) valid_b && kind_b == KIND_POINT |-> fits(
      x0_low_b
  ) && fits(
      y0_low_b
  ) && fits(
      x0_high_b
  ) && fits(
      y0_high_b
  ));

  size_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      point_size >= 16'h0100 && point_size <= 16'h4000 &&
      line_width >= 16'h0100 && line_width <= 16'h4000);

  cover_point :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_c && kind_c == KIND_POINT && second && out_ready);
  cover_x_major :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_b && kind_b == KIND_SEGMENT && x_major_b);
  cover_y_major :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_b && kind_b == KIND_SEGMENT && !x_major_b);
  cover_pair_stall :
  cover property (@(posedge clk) disable iff (!rst_n) valid_c && expand_c && second && !out_ready);

endmodule

bind chd_clip_expand chd_clip_expand_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) expand_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_kind   (in_kind),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .valid_c   (valid_c),
    .expand_c  (expand_c),
    .kind_c    (kind_c),
    .second    (second),
    .x_major_b (x_major_b),
    .valid_b   (valid_b),
    .kind_b    (kind_b),
    .x0_low_b  (x0_low_b),
    .y0_low_b  (y0_low_b),
    .x0_high_b (x0_high_b),
    .y0_high_b (y0_high_b),
    .point_size(point_size),
    .line_width(line_width)
);
