module chd_fp_round (
    clk,
    en,
    product_s1,
    exponent_s1,
    sign_s1,
    nan_s1,
    infinite_s1,
    zero_s1,
    y_s2
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam PRODUCT_W = 2 * SIG_W;
  localparam SEXP_W = 10;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam [31:0] QNAN = 32'h7FC00000;

  input wire clk;
  input wire en;
  input wire [PRODUCT_W-1:0] product_s1;
  input wire [SEXP_W-1:0] exponent_s1;
  input wire sign_s1;
  input wire nan_s1;
  input wire infinite_s1;
  input wire zero_s1;
  output reg [31:0] y_s2;

  // normalize and round to nearest even
  wire carry_s1 = product_s1[PRODUCT_W-1];
  wire [SIG_W-1:0] mant_s1 = carry_s1 ? product_s1[PRODUCT_W-1:SIG_W] :
      product_s1[PRODUCT_W-2:SIG_W-1];
  wire guard_s1 = carry_s1 ? product_s1[SIG_W-1] : product_s1[SIG_W-2];
  wire sticky_s1 = (product_s1[SIG_W-3:0] != 0) | (carry_s1 & product_s1[SIG_W-2]);
  wire round_up_s1 = guard_s1 & (sticky_s1 | mant_s1[0]);
  wire [SIG_W:0] mant_rounded_s1 = {1'b0, mant_s1} + {{SIG_W{1'b0}}, round_up_s1};
  wire [SEXP_W-1:0] exp_rounded_s1 = exponent_s1 + {{(SEXP_W - 1) {1'b0}}, carry_s1} +
      {{(SEXP_W - 1) {1'b0}}, mant_rounded_s1[SIG_W]};

  // flush and overflow
  wire flush_s1 = exp_rounded_s1[SEXP_W-1] | (exp_rounded_s1 == 0);
  wire overflow_s1 = ~flush_s1 & (exp_rounded_s1 >= {2'b00, EXP_MAX});

  always @(posedge clk) begin
    if (en) begin
      if (nan_s1) begin
        y_s2 <= QNAN;
      end else if (infinite_s1 | overflow_s1) begin
        y_s2 <= {sign_s1, EXP_MAX, {FRAC_W{1'b0}}};
      end else if (zero_s1 | flush_s1) begin
        y_s2 <= {sign_s1, {(EXP_W + FRAC_W) {1'b0}}};
      end else begin
        y_s2 <= {sign_s1, exp_rounded_s1[EXP_W-1:0], mant_rounded_s1[FRAC_W-1:0]};
      end
    end
  end

endmodule
