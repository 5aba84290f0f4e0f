module chd_setup_cross #(
    parameter A_W = 22,
    parameter B_W = 22
) (
    input  wire             clk,
    input  wire             en,
    input  wire [  A_W-1:0] a1,
    input  wire [  B_W-1:0] b1,
    input  wire [  A_W-1:0] a2,
    input  wire [  B_W-1:0] b2,
    output wire [A_W+B_W:0] y
);

  // y = a1 * b1 - a2 * b2, exact, signed operands; each operand is split
  // into a low 16-bit unsigned piece and a signed high piece
  localparam LOW_W = 16;
  localparam AH_W = A_W - LOW_W;
  localparam BH_W = B_W - LOW_W;
  localparam Y_W = A_W + B_W + 1;
  localparam LL_W = 2 * LOW_W;
  localparam LH_W = LOW_W + 1 + BH_W;
  localparam HL_W = AH_W + LOW_W + 1;
  localparam HH_W = AH_W + BH_W;
  localparam L_W = LL_W + 1;
  localparam M_W = ((LH_W > HL_W) ? LH_W : HL_W) + 2;
  localparam H_W = HH_W + 1;
  localparam UP_W = Y_W - LOW_W;

  // stage 1: partial products
  wire signed [LOW_W:0] a1_low = {1'b0, a1[LOW_W-1:0]};
  wire signed [LOW_W:0] b1_low = {1'b0, b1[LOW_W-1:0]};
  wire signed [LOW_W:0] a2_low = {1'b0, a2[LOW_W-1:0]};
  wire signed [LOW_W:0] b2_low = {1'b0, b2[LOW_W-1:0]};
  wire signed [AH_W-1:0] a1_high = a1[A_W-1:LOW_W];
  wire signed [BH_W-1:0] b1_high = b1[B_W-1:LOW_W];
  wire signed [AH_W-1:0] a2_high = a2[A_W-1:LOW_W];
  wire signed [BH_W-1:0] b2_high = b2[B_W-1:LOW_W];

  reg [LL_W-1:0] p_ll_s1;
  reg [LL_W-1:0] q_ll_s1;
  reg signed [LH_W-1:0] p_lh_s1;
  reg signed [LH_W-1:0] q_lh_s1;
  reg signed [HL_W-1:0] p_hl_s1;
  reg signed [HL_W-1:0] q_hl_s1;
  reg signed [HH_W-1:0] p_hh_s1;
  reg signed [HH_W-1:0] q_hh_s1;

  always @(posedge clk) begin
    if (en) begin
      p_ll_s1 <= a1[LOW_W-1:0] * b1[LOW_W-1:0];
      q_ll_s1 <= a2[LOW_W-1:0] * b2[LOW_W-1:0];
      p_lh_s1 <= a1_low * b1_high;
      q_lh_s1 <= a2_low * b2_high;
      p_hl_s1 <= a1_high * b1_low;
      q_hl_s1 <= a2_high * b2_low;
      p_hh_s1 <= a1_high * b1_high;
      q_hh_s1 <= a2_high * b2_high;
    end
  end

  // stage 2: differences at each weight
  reg signed  [L_W-1:0] low_s2;
  reg signed  [M_W-1:0] mid_s2;
  reg signed  [H_W-1:0] high_s2;

  wire signed [M_W-1:0] p_lh_wide = {{(M_W - LH_W) {p_lh_s1[LH_W-1]}}, p_lh_s1};
  wire signed [M_W-1:0] q_lh_wide = {{(M_W - LH_W) {q_lh_s1[LH_W-1]}}, q_lh_s1};
  wire signed [M_W-1:0] p_hl_wide = {{(M_W - HL_W) {p_hl_s1[HL_W-1]}}, p_hl_s1};
  wire signed [M_W-1:0] q_hl_wide = {{(M_W - HL_W) {q_hl_s1[HL_W-1]}}, q_hl_s1};
  wire signed [H_W-1:0] p_hh_wide = {p_hh_s1[HH_W-1], p_hh_s1};
  wire signed [H_W-1:0] q_hh_wide = {q_hh_s1[HH_W-1], q_hh_s1};

  always @(posedge clk) begin
    if (en) begin
      low_s2  <= $signed({1'b0, p_ll_s1}) - $signed({1'b0, q_ll_s1});
      mid_s2  <= p_lh_wide - q_lh_wide + p_hl_wide - q_hl_wide;
      high_s2 <= p_hh_wide - q_hh_wide;
    end
  end

  // stage 3: recombine; the low 16 bits need no add
  wire signed [UP_W-1:0] high_up = {high_s2[UP_W-LOW_W-1:0], {LOW_W{1'b0}}};
  wire signed [UP_W-1:0] mid_up = {{(UP_W - M_W) {mid_s2[M_W-1]}}, mid_s2};
  wire signed [UP_W-1:0] low_up = {{(UP_W - L_W + LOW_W) {low_s2[L_W-1]}}, low_s2[L_W-1:LOW_W]};
  wire signed [UP_W-1:0] upper_s2 = high_up + mid_up + low_up;

  reg [Y_W-1:0] y_s3;

  always @(posedge clk) begin
    if (en) begin
      y_s3 <= {upper_s2, low_s2[LOW_W-1:0]};
    end
  end

  assign y = y_s3;

endmodule
