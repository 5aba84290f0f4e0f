module chd_rast_bary_mul (
    clk,
    en,
    a,
    b,
    b_digits,
    y
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam PRODUCT_W = 2 * SIG_W;
  localparam DIGITS = SIG_W / 2 + 1;
  localparam ROW_W = SIG_W + 1;
  localparam ROWS = DIGITS + 1;
  localparam SEXP_W = 10;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam [SEXP_W-1:0] BIAS = 10'd127;

  input wire clk;
  input wire en;
  input wire [31:0] a;
  input wire [31:0] b;
  input wire [3*DIGITS-1:0] b_digits;
  output wire [31:0] y;

  // the sign extension of every row, summed once
  function [PRODUCT_W-1:0] extension_sum;
    input integer count;
    integer row;
    begin
      extension_sum = {PRODUCT_W{1'b0}};
      for (row = 0; row < count; row = row + 1) begin
        extension_sum = extension_sum - ({{(PRODUCT_W - 1) {1'b0}}, 1'b1} << (2 * row + ROW_W));
      end
    end
  endfunction

  localparam [PRODUCT_W-1:0] EXTENSION = extension_sum(DIGITS);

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

  // radix-4 rows of a by the digits of b. A negative row is the complement of
  // its multiple, with the missing one placed in the next row's gap and the
  // sign extension folded into one constant row.
  wire [PRODUCT_W-1:0] rows[0:ROWS-1];

  genvar d;
  generate
    for (d = 0; d < DIGITS; d = d + 1) begin : g_row
      wire one = b_digits[3*d];
      wire two = b_digits[3*d+1];
      wire negative = b_digits[3*d+2];
      wire [ROW_W-1:0] multiple = ({ROW_W{one}} & {1'b0, a_sig}) | ({ROW_W{two}} & {a_sig, 1'b0});
      wire [ROW_W-1:0] signed_multiple = multiple ^ {ROW_W{negative}};
      wire [PRODUCT_W-1:0] field = {{(PRODUCT_W - ROW_W - 1) {1'b0}}, ~negative, signed_multiple};

      if (d == 0) begin : g_first
        assign rows[d] = field;
      end else begin : g_next
        wire previous_negative = b_digits[3*(d-1)+2];
        assign rows[d] = (field << (2 * d)) | ({{(PRODUCT_W - 1) {1'b0}}, previous_negative} << (2 * d - 2));
      end
    end
  endgenerate

  assign rows[DIGITS] = EXTENSION;

  // stage 0: rows reduced to a sum and a carry, and the exponent
  function [2*PRODUCT_W-1:0] compress;
    input [PRODUCT_W-1:0] first;
    input [PRODUCT_W-1:0] second;
    input [PRODUCT_W-1:0] third;
    begin
      compress = {
        ((first & second) | (first & third) | (second & third)) << 1, first ^ second ^ third
      };
    end
  endfunction

  wire [PRODUCT_W-1:0] level1[0:9];
  wire [PRODUCT_W-1:0] level2[0:6];
  wire [PRODUCT_W-1:0] level3[0:4];
  wire [PRODUCT_W-1:0] level4[0:3];
  wire [PRODUCT_W-1:0] level5[0:2];
  wire [PRODUCT_W-1:0] sum_next;
  wire [PRODUCT_W-1:0] carry_next;

  assign {level1[1], level1[0]} = compress(rows[0], rows[1], rows[2]);
  assign {level1[3], level1[2]} = compress(rows[3], rows[4], rows[5]);
  assign {level1[5], level1[4]} = compress(rows[6], rows[7], rows[8]);
  assign {level1[7], level1[6]} = compress(rows[9], rows[10], rows[11]);
  assign level1[8] = rows[12];
  assign level1[9] = rows[13];

  assign {level2[1], level2[0]} = compress(level1[0], level1[1], level1[2]);
  assign {level2[3], level2[2]} = compress(level1[3], level1[4], level1[5]);
  assign {level2[5], level2[4]} = compress(level1[6], level1[7], level1[8]);
  assign level2[6] = level1[9];

  assign {level3[1], level3[0]} = compress(level2[0], level2[1], level2[2]);
  assign {level3[3], level3[2]} = compress(level2[3], level2[4], level2[5]);
  assign level3[4] = level2[6];

  assign {level4[1], level4[0]} = compress(level3[0], level3[1], level3[2]);
  assign level4[2] = level3[3];
  assign level4[3] = level3[4];

  assign {level5[1], level5[0]} = compress(level4[0], level4[1], level4[2]);
  assign level5[2] = level4[3];

  assign {carry_next, sum_next} = compress(level5[0], level5[1], level5[2]);

  reg [PRODUCT_W-1:0] sum_s0;
  reg [PRODUCT_W-1:0] carry_s0;
  reg [SEXP_W-1:0] exp_s0;
  reg sign_s0;
  reg nan_s0;
  reg inf_s0;
  reg zero_s0;

  always @(posedge clk) begin
    if (en) begin
      sum_s0   <= sum_next;
      carry_s0 <= carry_next;
      exp_s0   <= {2'b00, a_exp} + {2'b00, b_exp} - BIAS;
      sign_s0  <= a[31] ^ b[31];
      nan_s0   <= a_nan | b_nan | (a_inf & b_zero) | (a_zero & b_inf);
      inf_s0   <= a_inf | b_inf;
      zero_s0  <= a_zero | b_zero;
    end
  end

  // stage 1: product
  reg [PRODUCT_W-1:0] product_s1;
  reg [SEXP_W-1:0] exp_s1;
  reg sign_s1;
  reg nan_s1;
  reg inf_s1;
  reg zero_s1;

  always @(posedge clk) begin
    if (en) begin
      product_s1 <= sum_s0 + carry_s0;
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
