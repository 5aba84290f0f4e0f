module chd_fp_mul (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] y
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam HALF_W = SIG_W / 2;
  localparam PP_W = 2 * HALF_W;
  localparam PRODUCT_W = 2 * SIG_W;
  localparam SEXP_W = 10;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam [SEXP_W-1:0] BIAS = 10'd127;

  // unpack, denormals as zero
  wire [EXP_W-1:0] a_exp = a[30:23];
  wire [EXP_W-1:0] b_exp = b[30:23];
  wire a_zero = (a_exp == 0);
  wire b_zero = (b_exp == 0);
  wire a_inf = (a_exp == EXP_MAX) & (a[22:0] == 0);
  wire b_inf = (b_exp == EXP_MAX) & (b[22:0] == 0);
  wire a_nan = (a_exp == EXP_MAX) & (a[22:0] != 0);
  wire b_nan = (b_exp == EXP_MAX) & (b[22:0] != 0);
  wire [SIG_W-1:0] a_sig = {1'b1, a[22:0]};
  wire [SIG_W-1:0] b_sig = {1'b1, b[22:0]};

  // stage 0: partial products and exponent
  reg [PP_W-1:0] pp_hh_s0;
  reg [PP_W-1:0] pp_hl_s0;
  reg [PP_W-1:0] pp_lh_s0;
  reg [PP_W-1:0] pp_ll_s0;
  reg [SEXP_W-1:0] exp_s0;
  reg sign_s0;
  reg nan_s0;
  reg inf_s0;
  reg zero_s0;

  always @(posedge clk) begin
    if (en) begin
      pp_hh_s0 <= a_sig[SIG_W-1:HALF_W] * b_sig[SIG_W-1:HALF_W];
      pp_hl_s0 <= a_sig[SIG_W-1:HALF_W] * b_sig[HALF_W-1:0];
      pp_lh_s0 <= a_sig[HALF_W-1:0] * b_sig[SIG_W-1:HALF_W];
      pp_ll_s0 <= a_sig[HALF_W-1:0] * b_sig[HALF_W-1:0];
      exp_s0   <= {2'b00, a_exp} + {2'b00, b_exp} - BIAS;
      sign_s0  <= a[31] ^ b[31];
      nan_s0   <= a_nan | b_nan | (a_inf & b_zero) | (a_zero & b_inf);
      inf_s0   <= a_inf | b_inf;
      zero_s0  <= a_zero | b_zero;
    end
  end

  // stage 1: sum of partial products
  wire [PRODUCT_W-1:0] cross_s0 = {{HALF_W{1'b0}}, pp_hl_s0, {HALF_W{1'b0}}} +
      {{HALF_W{1'b0}}, pp_lh_s0, {HALF_W{1'b0}}};

  reg [PRODUCT_W-1:0] product_s1;
  reg [SEXP_W-1:0] exp_s1;
  reg sign_s1;
  reg nan_s1;
  reg inf_s1;
  reg zero_s1;

  always @(posedge clk) begin
    if (en) begin
      product_s1 <= {pp_hh_s0, pp_ll_s0} + cross_s0;
      exp_s1     <= exp_s0;
      sign_s1    <= sign_s0;
      nan_s1     <= nan_s0;
      inf_s1     <= inf_s0;
      zero_s1    <= zero_s0;
    end
  end

  // stage 2: normalize, round, flush and overflow
  chd_fp_round u_round (
      .clk        (clk),
      .en         (en),
      .product_s1 (product_s1),
      .exponent_s1(exp_s1),
      .sign_s1    (sign_s1),
      .nan_s1     (nan_s1),
      .infinite_s1(inf_s1),
      .zero_s1    (zero_s1),
      .y_s2       (y)
  );

endmodule
