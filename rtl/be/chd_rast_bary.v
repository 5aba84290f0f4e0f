module chd_rast_bary (
    clk,
    en,
    in_center,
    in_rarea,
    out_bary
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EDGE_ACC_W = 46;
  localparam CENTERS = 2 * QUAD_PIXELS;
  localparam FLAG_STAGES = FP_I2F_LATENCY + FP_MUL_LATENCY - 1;

  input wire clk;
  input wire en;

  input wire [LANES*CENTERS*EDGE_ACC_W-1:0] in_center;
  input wire [FP32_W-1:0] in_rarea;

  output wire [LANES*QUAD_BARY_W-1:0] out_bary;

  // stage 4: zero edge values and the face sign, carried beside the products
  reg [LANES*CENTERS-1:0] zero_s4;
  reg negative_s4;

  integer c_0;
  always @(posedge clk) begin
    if (en) begin
      for (c_0 = 0; c_0 < LANES * CENTERS; c_0 = c_0 + 1) begin
        zero_s4[c_0] <= (in_center[c_0*EDGE_ACC_W+:EDGE_ACC_W] == {EDGE_ACC_W{1'b0}});
      end
      negative_s4 <= in_rarea[FP32_W-1];
    end
  end

  wire [LANES*CENTERS-1:0] zero_s9;
  wire negative_s9;

  chd_rast_delay #(
      .WIDTH(LANES * CENTERS + 1),
      .DEPTH(FLAG_STAGES)
  ) u_flags (
      .clk(clk),
      .en (en),
      .in ({zero_s4, negative_s4}),
      .out({zero_s9, negative_s9})
  );

  // stages 4 to 9: fmul(i2f(N), |rarea|) with the sign of a zero fixed after
  /* verilator lint_off UNUSEDSIGNAL */
  // the face sign goes round the multiplier
  wire [FP32_W-1:0] rarea_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FP32_W-1:0] center_f_s6[0:LANES*CENTERS-1];
  wire [FP32_W-1:0] bary_s9[0:LANES*CENTERS-1];

  chd_rast_delay #(
      .WIDTH(FP32_W),
      .DEPTH(FP_I2F_LATENCY)
  ) u_rarea_s6 (
      .clk(clk),
      .en (en),
      .in (in_rarea),
      .out(rarea_s6)
  );

  // Booth digits of the area's significand, made once for all the multipliers
  localparam DIGITS = 13;

  wire [2*DIGITS:0] rarea_bits = {3'b001, rarea_s6[22:0], 1'b0};
  wire [3*DIGITS-1:0] digits_s6;

  genvar d;
  generate
    for (d = 0; d < DIGITS; d = d + 1) begin : g_digit
      wire high = rarea_bits[2*d+2];
      wire middle = rarea_bits[2*d+1];
      wire low = rarea_bits[2*d];
      assign digits_s6[3*d]   = middle ^ low;
      assign digits_s6[3*d+1] = (high & ~middle & ~low) | (~high & middle & low);
      assign digits_s6[3*d+2] = high;
    end
  endgenerate

  genvar c;
  generate
    for (c = 0; c < LANES * CENTERS; c = c + 1) begin : g_center
      chd_fp_i2f #(
          .IN_W(EDGE_ACC_W)
      ) u_i2f (
          .clk  (clk),
          .en   (en),
          .value(in_center[c*EDGE_ACC_W+:EDGE_ACC_W]),
          .y    (center_f_s6[c])
      );

      chd_rast_bary_mul u_mul (
          .clk     (clk),
          .en      (en),
          .a       (center_f_s6[c]),
          .b       ({1'b0, rarea_s6[FP32_W-2:0]}),
          .b_digits(digits_s6),
          .y       (bary_s9[c])
      );
    end
  endgenerate

  // each pixel gives the weights of edges 2 and 0, in that order
  genvar l;
  genvar q;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      for (q = 0; q < QUAD_PIXELS; q = q + 1) begin : g_pixel
        localparam FIRST = l * CENTERS + QUAD_PIXELS + q;
        localparam SECOND = l * CENTERS + q;
        wire [FP32_W-1:0] b1 = bary_s9[FIRST];
        wire [FP32_W-1:0] b2 = bary_s9[SECOND];
        assign out_bary[l*QUAD_BARY_W+64*q+:FP32_W] = {
          b1[FP32_W-1] | (zero_s9[FIRST] & negative_s9), b1[FP32_W-2:0]
        };
        assign out_bary[l*QUAD_BARY_W+64*q+32+:FP32_W] = {
          b2[FP32_W-1] | (zero_s9[SECOND] & negative_s9), b2[FP32_W-2:0]
        };
      end
    end
  endgenerate

endmodule
