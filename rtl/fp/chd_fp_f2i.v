module chd_fp_f2i #(
    parameter OUT_W = 32,
    parameter SCALE = 0
) (
    input  wire             clk,
    input  wire             en,
    input  wire [     31:0] a,
    output reg  [OUT_W-1:0] y,
    output reg              out_of_range
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam FIX_W = OUT_W + SIG_W;
  localparam SHIFT_W = $clog2(OUT_W + 1);
  localparam SEXP_W = 10;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam integer HALF_EXP_VALUE = 127 - 1 - SCALE;
  localparam integer LIMIT_EXP_VALUE = 127 + OUT_W - SCALE;
  localparam [SEXP_W-1:0] HALF_EXP = HALF_EXP_VALUE[SEXP_W-1:0];
  localparam [SEXP_W-1:0] LIMIT_EXP = LIMIT_EXP_VALUE[SEXP_W-1:0];
  localparam [OUT_W-1:0] LIMIT = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] NEGATIVE_LIMIT = {1'b1, {(OUT_W - 2) {1'b0}}, 1'b1};

  // stage 0: fixed-point magnitude with 24 fraction bits
  wire [EXP_W-1:0] a_exp = a[30:23];
  wire a_nan = (a_exp == EXP_MAX) & (a[22:0] != 0);
  wire a_inf = (a_exp == EXP_MAX) & (a[22:0] == 0);
  wire [SEXP_W-1:0] a_exp_wide = {2'b00, a_exp};
  wire tiny = (a_exp == 0) | (a_exp_wide < HALF_EXP);
  wire huge = ~a_inf & ~a_nan & (a_exp_wide >= LIMIT_EXP);
  // the shift is only used when it lies in [0, OUT_W], so its upper bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SEXP_W-1:0] shift_wide = a_exp_wide - HALF_EXP;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] shift = shift_wide[SHIFT_W-1:0];
  wire [FIX_W-1:0] fixed = {{OUT_W{1'b0}}, 1'b1, a[22:0]} << shift;

  reg [OUT_W-1:0] int_s0;
  reg round_up_s0;
  reg sign_s0;
  reg nan_s0;
  reg limit_s0;

  always @(posedge clk) begin
    if (en) begin
      int_s0      <= (tiny | huge) ? {OUT_W{1'b0}} : fixed[FIX_W-1:SIG_W];
      round_up_s0 <= ~tiny & ~huge & fixed[SIG_W-1] & ((fixed[SIG_W-2:0] != 0) | fixed[SIG_W]);
      sign_s0     <= a[31];
      nan_s0      <= a_nan;
      limit_s0    <= a_inf | huge;
    end
  end

  // stage 1: round, sign and saturate
  wire low_ones_s0 = &int_s0[OUT_W-2:0];
  wire low_nonzero_s0 = |int_s0[OUT_W-2:0];
  wire positive_over_s0 = int_s0[OUT_W-1] | (low_ones_s0 & round_up_s0);
  wire negative_over_s0 = int_s0[OUT_W-1] & (low_nonzero_s0 | round_up_s0);
  wire saturate_s0 = limit_s0 | int_s0[OUT_W-1] | (low_ones_s0 & round_up_s0);

  // a negative result is ~int + ~round_up, one carry chain either way
  wire [OUT_W-1:0] rounded_s0 = sign_s0 ? (~int_s0 + {{(OUT_W - 1) {1'b0}}, ~round_up_s0}) :
      (int_s0 + {{(OUT_W - 1) {1'b0}}, round_up_s0});

  always @(posedge clk) begin
    if (en) begin
      out_of_range <= nan_s0 | limit_s0 | (sign_s0 ? negative_over_s0 : positive_over_s0);
      if (nan_s0) begin
        y <= {OUT_W{1'b0}};
      end else if (saturate_s0) begin
        y <= sign_s0 ? NEGATIVE_LIMIT : LIMIT;
      end else begin
        y <= rounded_s0;
      end
    end
  end

endmodule
