module chd_hp_add (
    input  wire        clk,
    input  wire        en,
    input  wire [15:0] a,
    input  wire [15:0] b,
    output reg  [15:0] y
);

  localparam EXP_W = 5;
  localparam FRAC_W = 10;
  localparam SIG_W = FRAC_W + 1;
  localparam FIELD_W = SIG_W + 3;
  localparam SUM_W = FIELD_W + 1;
  localparam LZ_W = 4;
  localparam SEXP_W = 7;
  localparam [EXP_W-1:0] EXP_MAX = 5'h1F;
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
  wire [14:0] a_mag = a_zero ? 15'd0 : a[14:0];
  wire [14:0] b_mag = b_zero ? 15'd0 : b[14:0];
  wire swap = (b_mag > a_mag);
  wire [14:0] big_mag = swap ? b_mag : a_mag;
  wire [14:0] small_mag = swap ? a_mag : b_mag;
  wire big_sign = swap ? b[15] : a[15];
  wire small_sign = swap ? a[15] : b[15];
  wire [EXP_W-1:0] shift = big_mag[14:10] - small_mag[14:10];

  // significands with guard, round and sticky places
  wire [FIELD_W-1:0] big_field = {big_mag[14:10] != 0, big_mag[9:0], 3'b000};
  wire [FIELD_W-1:0] small_full = {small_mag[14:10] != 0, small_mag[9:0], 3'b000};
  reg [FIELD_W-1:0] small_field;
  reg small_sticky;
  integer i;

  always @(*) begin
    small_field  = small_full >> shift;
    small_sticky = 1'b0;
    for (i = 0; i < FIELD_W; i = i + 1) begin
      if (i < shift && small_full[i]) begin
        small_sticky = 1'b1;
      end
    end
    if (shift >= FIELD_W) begin
      small_field  = {FIELD_W{1'b0}};
      small_sticky = (small_full != 0);
    end
  end

  // stage 0: ordered and aligned operands
  reg [FIELD_W-1:0] big_s0;
  reg [FIELD_W-1:0] small_s0;
  reg [EXP_W-1:0] exp_s0;
  reg sign_s0;
  reg subtract_s0;
  reg nan_s0;
  reg inf_s0;
  reg inf_sign_s0;
  reg both_zero_s0;
  reg zero_sign_s0;

  always @(posedge clk) begin
    if (en) begin
      big_s0       <= big_field;
      small_s0     <= {small_field[FIELD_W-1:1], small_field[0] | small_sticky};
      exp_s0       <= big_mag[14:10];
      sign_s0      <= big_sign;
      subtract_s0  <= big_sign ^ small_sign;
      nan_s0       <= a_nan | b_nan | (a_inf & b_inf & (a[15] ^ b[15]));
      inf_s0       <= a_inf | b_inf;
      inf_sign_s0  <= a_inf ? a[15] : b[15];
      both_zero_s0 <= a_zero & b_zero;
      zero_sign_s0 <= a[15] & b[15];
    end
  end

  // stage 1: sum and leading zeros
  wire [SUM_W-1:0] sum_s0 = subtract_s0 ? {1'b0, big_s0} - {1'b0, small_s0} :
      {1'b0, big_s0} + {1'b0, small_s0};
  reg [LZ_W-1:0] lz_s0;
  localparam [LZ_W-1:0] TOP = FIELD_W - 1;
  integer k;

  always @(*) begin
    lz_s0 = FIELD_W[LZ_W-1:0];
    for (k = 0; k < FIELD_W; k = k + 1) begin
      if (sum_s0[k]) begin
        lz_s0 = TOP - k[LZ_W-1:0];
      end
    end
  end

  reg [SUM_W-1:0] sum_s1;
  reg [LZ_W-1:0] lz_s1;
  reg [EXP_W-1:0] exp_s1;
  reg sign_s1;
  reg nan_s1;
  reg inf_s1;
  reg inf_sign_s1;
  reg both_zero_s1;
  reg zero_sign_s1;

  always @(posedge clk) begin
    if (en) begin
      sum_s1       <= sum_s0;
      lz_s1        <= lz_s0;
      exp_s1       <= exp_s0;
      sign_s1      <= sign_s0;
      nan_s1       <= nan_s0;
      inf_s1       <= inf_s0;
      inf_sign_s1  <= inf_sign_s0;
      both_zero_s1 <= both_zero_s0;
      zero_sign_s1 <= zero_sign_s0;
    end
  end

  // stage 2: normalize, round, flush and overflow
  wire carry_s1 = sum_s1[SUM_W-1];
  wire [FIELD_W-1:0] left_s1 = sum_s1[FIELD_W-1:0] << lz_s1;
  wire [FIELD_W-1:0] norm_s1 = carry_s1 ? {sum_s1[SUM_W-1:2], sum_s1[1] | sum_s1[0]} : left_s1;
  wire [SIG_W-1:0] mant_s1 = norm_s1[FIELD_W-1:3];
  wire guard_s1 = norm_s1[2];
  wire sticky_s1 = norm_s1[1] | norm_s1[0];
  wire round_up_s1 = guard_s1 & (sticky_s1 | mant_s1[0]);
  wire [SIG_W:0] mant_rounded_s1 = {1'b0, mant_s1} + {{SIG_W{1'b0}}, round_up_s1};
  wire [SEXP_W-1:0] exp_rounded_s1 = {2'b00, exp_s1} + {{(SEXP_W - 1) {1'b0}}, carry_s1} -
      {{(SEXP_W - LZ_W) {1'b0}}, carry_s1 ? {LZ_W{1'b0}} : lz_s1} +
      {{(SEXP_W - 1) {1'b0}}, mant_rounded_s1[SIG_W]};
  wire exact_zero_s1 = (sum_s1 == 0);
  wire flush_s1 = exp_rounded_s1[SEXP_W-1] | (exp_rounded_s1 == 0);
  wire overflow_s1 = ~flush_s1 & (exp_rounded_s1 >= {2'b00, EXP_MAX});

  always @(posedge clk) begin
    if (en) begin
      if (nan_s1) begin
        y <= QNAN;
      end else if (inf_s1) begin
        y <= {inf_sign_s1, EXP_MAX, {FRAC_W{1'b0}}};
      end else if (both_zero_s1) begin
        y <= {zero_sign_s1, {(EXP_W + FRAC_W) {1'b0}}};
      end else if (exact_zero_s1) begin
        y <= 16'h0000;
      end else if (overflow_s1) begin
        y <= {sign_s1, EXP_MAX, {FRAC_W{1'b0}}};
      end else if (flush_s1) begin
        y <= {sign_s1, {(EXP_W + FRAC_W) {1'b0}}};
      end else begin
        y <= {sign_s1, exp_rounded_s1[EXP_W-1:0], mant_rounded_s1[FRAC_W-1:0]};
      end
    end
  end

endmodule
