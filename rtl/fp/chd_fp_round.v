module chd_fp_round (
    input  wire        clk,
    input  wire        en,
    input  wire [47:0] product,
    input  wire [ 9:0] exponent,
    input  wire        sign,
    input  wire        nan,
    input  wire        infinite,
    input  wire        zero,
    output reg  [31:0] y
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam PRODUCT_W = 2 * SIG_W;
  localparam SEXP_W = 10;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam [31:0] QNAN = 32'h7FC00000;

  // normalize and round to nearest even
  wire carry = product[PRODUCT_W-1];
  wire [SIG_W-1:0] mant = carry ? product[PRODUCT_W-1:SIG_W] : product[PRODUCT_W-2:SIG_W-1];
  wire guard = carry ? product[SIG_W-1] : product[SIG_W-2];
  wire sticky = (product[SIG_W-3:0] != 0) | (carry & product[SIG_W-2]);
  wire round_up = guard & (sticky | mant[0]);
  wire [SIG_W:0] mant_rounded = {1'b0, mant} + {{SIG_W{1'b0}}, round_up};
  wire [SEXP_W-1:0] exp_rounded = exponent + {{(SEXP_W - 1) {1'b0}}, carry} +
      {{(SEXP_W - 1) {1'b0}}, mant_rounded[SIG_W]};

  // flush and overflow
  wire flush = exp_rounded[SEXP_W-1] | (exp_rounded == 0);
  wire overflow = ~flush & (exp_rounded >= {2'b00, EXP_MAX});

  always @(posedge clk) begin
    if (en) begin
      if (nan) begin
        y <= QNAN;
      end else if (infinite | overflow) begin
        y <= {sign, EXP_MAX, {FRAC_W{1'b0}}};
      end else if (zero | flush) begin
        y <= {sign, {(EXP_W + FRAC_W) {1'b0}}};
      end else begin
        y <= {sign, exp_rounded[EXP_W-1:0], mant_rounded[FRAC_W-1:0]};
      end
    end
  end

endmodule
