module chd_fp_add (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output reg  [31:0] y
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam TZ_W = 5;
  localparam ALIGN_MAX = 27;
  localparam FIELD_W = SIG_W + 3;
  localparam SUM_W = FIELD_W + 1;
  localparam LZ_W = 5;
  localparam SEXP_W = 10;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam [31:0] QNAN = 32'h7FC00000;

  // unpack, denormals as zero
  wire [EXP_W-1:0] a_exp = a[30:23];
  wire [EXP_W-1:0] b_exp = b[30:23];
  wire a_zero = (a_exp == 0);
  wire b_zero = (b_exp == 0);
  wire a_inf = (a_exp == EXP_MAX) & (a[22:0] == 0);
  wire b_inf = (b_exp == EXP_MAX) & (b[22:0] == 0);
  wire a_nan = (a_exp == EXP_MAX) & (a[22:0] != 0);
  wire b_nan = (b_exp == EXP_MAX) & (b[22:0] != 0);
  wire [30:0] a_mag = a_zero ? 31'd0 : a[30:0];
  wire [30:0] b_mag = b_zero ? 31'd0 : b[30:0];
  wire [SIG_W-1:0] a_sig = {~a_zero, a_zero ? {FRAC_W{1'b0}} : a[22:0]};
  wire [SIG_W-1:0] b_sig = {~b_zero, b_zero ? {FRAC_W{1'b0}} : b[22:0]};
  wire swap = (b_mag > a_mag);
  wire [EXP_W-1:0] diff_ab = a_exp - b_exp;
  wire [EXP_W-1:0] diff_ba = b_exp - a_exp;

  // trailing zeros of each significand, 31 for zero, so the alignment
  // sticky bit is a compare instead of an or over the shifted-out bits
  reg [TZ_W-1:0] a_tz;
  reg [TZ_W-1:0] b_tz;
  integer i;

  always @(*) begin
    a_tz = 5'd31;
    b_tz = 5'd31;
    for (i = SIG_W - 1; i >= 0; i = i - 1) begin
      if (a_sig[i]) begin
        a_tz = i[TZ_W-1:0];
      end
      if (b_sig[i]) begin
        b_tz = i[TZ_W-1:0];
      end
    end
  end

  // stage 0: order by magnitude
  reg [EXP_W-1:0] big_exp_s0;
  reg [SIG_W-1:0] big_sig_s0;
  reg [SIG_W-1:0] small_sig_s0;
  reg [TZ_W-1:0] small_tz_s0;
  reg [EXP_W-1:0] diff_s0;
  reg sign_s0;
  reg subtract_s0;
  reg zero_sign_s0;
  reg nan_s0;
  reg inf_s0;
  reg inf_sign_s0;

  always @(posedge clk) begin
    if (en) begin
      big_exp_s0   <= swap ? b_exp : a_exp;
      big_sig_s0   <= swap ? b_sig : a_sig;
      small_sig_s0 <= swap ? a_sig : b_sig;
      small_tz_s0  <= swap ? a_tz : b_tz;
      diff_s0      <= swap ? diff_ba : diff_ab;
      sign_s0      <= swap ? b[31] : a[31];
      subtract_s0  <= a[31] ^ b[31];
      zero_sign_s0 <= a[31] & b[31];
      nan_s0       <= a_nan | b_nan | (a_inf & b_inf & (a[31] ^ b[31]));
      inf_s0       <= a_inf | b_inf;
      inf_sign_s0  <= a_inf ? a[31] : b[31];
    end
  end

  // stage 1: align and add
  wire [4:0] shift_s0 = (diff_s0 > ALIGN_MAX) ? ALIGN_MAX[4:0] : diff_s0[4:0];
  wire [SIG_W+1:0] aligned_s0 = {small_sig_s0, 2'b00} >> shift_s0;
  wire align_sticky_s0 = ({1'b0, small_tz_s0} + 6'd2) < {1'b0, shift_s0};
  wire [FIELD_W-1:0] big_field_s0 = {big_sig_s0, 3'b000};
  wire [FIELD_W-1:0] small_field_s0 = {aligned_s0, align_sticky_s0};

  reg [SUM_W-1:0] sum_s1;
  reg [EXP_W-1:0] exp_s1;
  reg sign_s1;
  reg zero_sign_s1;
  reg nan_s1;
  reg inf_s1;
  reg inf_sign_s1;

  always @(posedge clk) begin
    if (en) begin
      sum_s1 <= subtract_s0 ? ({1'b0, big_field_s0} - {1'b0, small_field_s0}) :
          ({1'b0, big_field_s0} + {1'b0, small_field_s0});
      exp_s1 <= big_exp_s0;
      sign_s1 <= sign_s0;
      zero_sign_s1 <= zero_sign_s0;
      nan_s1 <= nan_s0;
      inf_s1 <= inf_s0;
      inf_sign_s1 <= inf_sign_s0;
    end
  end

  // stage 2: normalize
  reg [LZ_W-1:0] lz_s1;
  integer j;

  always @(*) begin
    lz_s1 = 5'd0;
    for (j = 0; j < SUM_W; j = j + 1) begin
      if (sum_s1[j]) begin
        lz_s1 = SUM_W[LZ_W-1:0] - 5'd1 - j[LZ_W-1:0];
      end
    end
  end

  wire [SUM_W-1:0] norm_s1 = sum_s1 << lz_s1;

  reg [SIG_W-1:0] mant_s2;
  reg guard_s2;
  reg sticky_s2;
  reg [SEXP_W-1:0] exp_s2;
  reg exact_zero_s2;
  reg sign_s2;
  reg zero_sign_s2;
  reg nan_s2;
  reg inf_s2;
  reg inf_sign_s2;

  always @(posedge clk) begin
    if (en) begin
      mant_s2       <= norm_s1[SUM_W-1-:SIG_W];
      guard_s2      <= norm_s1[3];
      sticky_s2     <= norm_s1[2:0] != 0;
      exp_s2        <= {2'b00, exp_s1} + 10'd1 - {5'd0, lz_s1};
      exact_zero_s2 <= (sum_s1 == 0);
      sign_s2       <= sign_s1;
      zero_sign_s2  <= zero_sign_s1;
      nan_s2        <= nan_s1;
      inf_s2        <= inf_s1;
      inf_sign_s2   <= inf_sign_s1;
    end
  end

  // stage 3: round, flush and overflow
  wire round_up_s2 = guard_s2 & (sticky_s2 | mant_s2[0]);
  wire [SIG_W:0] mant_rounded_s2 = {1'b0, mant_s2} + {{SIG_W{1'b0}}, round_up_s2};
  wire [SEXP_W-1:0] exp_rounded_s2 = exp_s2 + {{(SEXP_W - 1) {1'b0}}, mant_rounded_s2[SIG_W]};
  wire flush_s2 = exp_rounded_s2[SEXP_W-1] | (exp_rounded_s2 == 0);
  wire overflow_s2 = ~flush_s2 & (exp_rounded_s2 >= {2'b00, EXP_MAX});

  always @(posedge clk) begin
    if (en) begin
      if (nan_s2) begin
        y <= QNAN;
      end else if (inf_s2) begin
        y <= {inf_sign_s2, EXP_MAX, {FRAC_W{1'b0}}};
      end else if (exact_zero_s2) begin
        y <= {zero_sign_s2, {(EXP_W + FRAC_W) {1'b0}}};
      end else if (overflow_s2) begin
        y <= {sign_s2, EXP_MAX, {FRAC_W{1'b0}}};
      end else if (flush_s2) begin
        y <= {sign_s2, {(EXP_W + FRAC_W) {1'b0}}};
      end else begin
        y <= {sign_s2, exp_rounded_s2[EXP_W-1:0], mant_rounded_s2[FRAC_W-1:0]};
      end
    end
  end

endmodule
