module chd_hp_mul (
    input  wire        clk,
    input  wire        en,
    input  wire [15:0] a,
    input  wire [15:0] b,
    output reg  [15:0] y
);

  localparam EXP_W = 5;
  localparam FRAC_W = 10;
  localparam SIG_W = FRAC_W + 1;
  localparam PRODUCT_W = 2 * SIG_W;
  localparam SEXP_W = 7;
  localparam [EXP_W-1:0] EXP_MAX = 5'h1F;
  localparam [SEXP_W-1:0] BIAS = 7'd15;
  localparam [15:0] QNAN = 16'h7E00;

  // unpack, denormals as zero
  wire [EXP_W-1:0] a_exp = a[14:10];
  wire [EXP_W-1:0] b_exp = b[14:10];
  wire a_zero = (a_exp == 0);
  wire b_zero = (b_exp == 0);
  wire a_inf = (a_exp == EXP_MAX) & (a[9:0] == 0);
  wire b_inf = (b_exp == EXP_MAX) & (b[9:0] == 0);
  wire a_nan = (a_exp == EXP_MAX) & (a[9:0] != 0);
  wire b_nan = (b_exp == EXP_MAX) & (b[9:0] != 0);
  wire [SIG_W-1:0] a_sig = {1'b1, a[9:0]};
  wire [SIG_W-1:0] b_sig = {1'b1, b[9:0]};

  // stage 0: product and exponent
  reg [PRODUCT_W-1:0] product_s0;
  reg [SEXP_W-1:0] exp_s0;
  reg sign_s0;
  reg nan_s0;
  reg inf_s0;
  reg zero_s0;

  always @(posedge clk) begin
    if (en) begin
      product_s0 <= a_sig * b_sig;
      exp_s0     <= {2'b00, a_exp} + {2'b00, b_exp} - BIAS;
      sign_s0    <= a[15] ^ b[15];
      nan_s0     <= a_nan | b_nan | (a_inf & b_zero) | (a_zero & b_inf);
      inf_s0     <= a_inf | b_inf;
      zero_s0    <= a_zero | b_zero;
    end
  end

  // stage 1: normalize, round, flush and overflow
  wire carry_s0 = product_s0[PRODUCT_W-1];
  wire [SIG_W-1:0] mant_s0 = carry_s0 ? product_s0[PRODUCT_W-1:SIG_W] :
      product_s0[PRODUCT_W-2:SIG_W-1];
  wire guard_s0 = carry_s0 ? product_s0[SIG_W-1] : product_s0[SIG_W-2];
  wire sticky_s0 = (product_s0[SIG_W-3:0] != 0) | (carry_s0 & product_s0[SIG_W-2]);
  wire round_up_s0 = guard_s0 & (sticky_s0 | mant_s0[0]);
  wire [SIG_W:0] mant_rounded_s0 = {1'b0, mant_s0} + {{SIG_W{1'b0}}, round_up_s0};
  wire [SEXP_W-1:0] exp_rounded_s0 = exp_s0 + {{(SEXP_W - 1) {1'b0}}, carry_s0} +
      {{(SEXP_W - 1) {1'b0}}, mant_rounded_s0[SIG_W]};
  wire flush_s0 = exp_rounded_s0[SEXP_W-1] | (exp_rounded_s0 == 0);
  wire overflow_s0 = ~flush_s0 & (exp_rounded_s0 >= {2'b00, EXP_MAX});

  always @(posedge clk) begin
    if (en) begin
      if (nan_s0) begin
        y <= QNAN;
      end else if (inf_s0 | overflow_s0) begin
        y <= {sign_s0, EXP_MAX, {FRAC_W{1'b0}}};
      end else if (zero_s0 | flush_s0) begin
        y <= {sign_s0, {(EXP_W + FRAC_W) {1'b0}}};
      end else begin
        y <= {sign_s0, exp_rounded_s0[EXP_W-1:0], mant_rounded_s0[FRAC_W-1:0]};
      end
    end
  end

endmodule
