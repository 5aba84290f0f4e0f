module chd_clip_intersect (
    clk,
    q_issue,
    distance_near,
    distance_far,
    diff_near,
    diff_far,
    sum_near,
    diff_upper,
    step_upper,
    sum_upper,
    q,
    quotient_near,
    t,
    result,
    share_product,
    share_sum,
    operand_p,
    operand_a,
    operand_q,
    operand_b
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COMPONENTS = 6;
  localparam LERP_LANES = COMPONENTS / 2;
  localparam ENTRY_W = COMPONENTS * FP32_W;
  localparam HALF_W = LERP_LANES * FP32_W;
  localparam SIGN = FP32_W - 1;

  // positions, in cycles after the distances are presented; the endpoints
  // are presented again for the differences and for the final sums
  localparam Q_AT = FP_ADD_LATENCY;

  input wire clk;
  input wire q_issue;
  input wire [FP32_W-1:0] distance_near;
  input wire [FP32_W-1:0] distance_far;
  input wire [ENTRY_W-1:0] diff_near;
  input wire [ENTRY_W-1:0] diff_far;
  input wire [ENTRY_W-1:0] sum_near;
  input wire diff_upper;
  input wire step_upper;
  input wire sum_upper;
  output wire [FP32_W-1:0] q;
  output wire [FP32_W-1:0] quotient_near;
  input wire [FP32_W-1:0] t;
  output wire [HALF_W-1:0] result;
  input wire share_product;
  input wire share_sum;
  input wire [FP32_W-1:0] operand_p;
  input wire [FP32_W-1:0] operand_a;
  input wire [FP32_W-1:0] operand_q;
  input wire [FP32_W-1:0] operand_b;

  function [FP32_W-1:0] negated;
    input [FP32_W-1:0] value;
    begin
      negated = {~value[SIGN], value[SIGN-1:0]};
    end
  endfunction

  reg [FP32_W-1:0] distance_at[1:Q_AT];
  integer i;

  always @(posedge clk) begin
    distance_at[1] <= distance_near;
    for (i = 2; i <= Q_AT; i = i + 1) begin
      distance_at[i] <= distance_at[i-1];
    end
  end

  // t = dE / (dE - dF), in the vertex divide; dE goes with q as its dividend.
  // The denominator takes the third difference adder, because every edge of
  // a plane is issued long before the first differences of that plane start.
  assign quotient_near = distance_at[Q_AT];

  // c = cE + t (cF - cE), three components a clock: x, y and z, then w and
  // the two weights in the clock after, with t held for the second half
  reg [FP32_W-1:0] t_held;

  always @(posedge clk) begin
    t_held <= t;
  end

  wire [HALF_W-1:0] far_half = diff_upper ? diff_far[HALF_W+:HALF_W] : diff_far[0+:HALF_W];
  wire [HALF_W-1:0] near_half = diff_upper ? diff_near[HALF_W+:HALF_W] : diff_near[0+:HALF_W];
  wire [HALF_W-1:0] base_half = sum_upper ? sum_near[HALF_W+:HALF_W] : sum_near[0+:HALF_W];
  wire [FP32_W-1:0] step_t = step_upper ? t_held : t;
  wire [HALF_W-1:0] diff;
  wire [HALF_W-1:0] product;

  // The plane distances fadd(fmul(p, a), fmul(q, b)) borrow the first two
  // lanes, because the clipper never computes distances and intersections
  // at the same time. The sum keeps p * a as its first operand.
  wire [FP32_W-1:0] diff_a[0:LERP_LANES-1];
  wire [FP32_W-1:0] diff_b[0:LERP_LANES-1];
  wire [FP32_W-1:0] step_a[0:LERP_LANES-1];
  wire [FP32_W-1:0] step_b[0:LERP_LANES-1];
  wire [FP32_W-1:0] sum_a[0:LERP_LANES-1];
  wire [FP32_W-1:0] sum_b[0:LERP_LANES-1];

  assign step_a[0] = share_product ? operand_p : step_t;
  assign step_b[0] = share_product ? operand_a : diff[0+:FP32_W];
  assign step_a[1] = share_product ? operand_q : step_t;
  assign step_b[1] = share_product ? operand_b : diff[FP32_W+:FP32_W];
  assign diff_a[0] = far_half[0+:FP32_W];
  assign diff_b[0] = negated(near_half[0+:FP32_W]);
  assign diff_a[1] = far_half[FP32_W+:FP32_W];
  assign diff_b[1] = negated(near_half[FP32_W+:FP32_W]);
  assign diff_a[2] = q_issue ? distance_near : far_half[2*FP32_W+:FP32_W];
  assign diff_b[2] = negated(q_issue ? distance_far : near_half[2*FP32_W+:FP32_W]);
  assign q = diff[2*FP32_W+:FP32_W];
  assign step_a[2] = step_t;
  assign step_b[2] = diff[2*FP32_W+:FP32_W];
  assign sum_a[0] = share_sum ? product[0+:FP32_W] : base_half[0+:FP32_W];
  assign sum_b[0] = share_sum ? product[FP32_W+:FP32_W] : product[0+:FP32_W];
  assign sum_a[1] = base_half[FP32_W+:FP32_W];
  assign sum_b[1] = product[FP32_W+:FP32_W];
  assign sum_a[2] = base_half[2*FP32_W+:FP32_W];
  assign sum_b[2] = product[2*FP32_W+:FP32_W];

  genvar k;

  generate
    for (k = 0; k < LERP_LANES; k = k + 1) begin : gen_lerp
      chd_fp_add diff_add (
          .clk(clk),
          .en (1'b1),
          .a  (diff_a[k]),
          .b  (diff_b[k]),
          .y  (diff[k*FP32_W+:FP32_W])
      );

      chd_fp_mul step_mul (
          .clk(clk),
          .en (1'b1),
          .a  (step_a[k]),
          .b  (step_b[k]),
          .y  (product[k*FP32_W+:FP32_W])
      );

      chd_fp_add sum_add (
          .clk(clk),
          .en (1'b1),
          .a  (sum_a[k]),
          .b  (sum_b[k]),
          .y  (result[k*FP32_W+:FP32_W])
      );
    end
  endgenerate

endmodule
