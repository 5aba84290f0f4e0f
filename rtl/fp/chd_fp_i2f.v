module chd_fp_i2f #(
    parameter IN_W = 32
) (
    input  wire            clk,
    input  wire            en,
    input  wire [IN_W-1:0] value,
    output reg  [    31:0] y
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam FIELD_W = ((IN_W > SIG_W) ? IN_W : SIG_W) + 2;
  localparam LZ_W = $clog2(IN_W + 1);
  localparam integer TOP_EXP_VALUE = IN_W - 1 + 127;
  localparam [EXP_W-1:0] TOP_EXP = TOP_EXP_VALUE[EXP_W-1:0];

  // stage 0: magnitude
  wire negative = value[IN_W-1];
  wire [IN_W-1:0] magnitude = negative ? (~value + {{(IN_W - 1) {1'b0}}, 1'b1}) : value;

  reg [IN_W-1:0] mag_s0;
  reg sign_s0;

  always @(posedge clk) begin
    if (en) begin
      mag_s0  <= magnitude;
      sign_s0 <= negative;
    end
  end

  // stage 1: normalize
  reg [LZ_W-1:0] lz_s0;
  reg [FIELD_W-1:0] field_s0;
  integer i;

  always @(*) begin
    lz_s0 = {LZ_W{1'b0}};
    for (i = 0; i < IN_W; i = i + 1) begin
      if (mag_s0[i]) begin
        lz_s0 = IN_W[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
      end
    end
    field_s0 = {FIELD_W{1'b0}};
    field_s0[FIELD_W-1-:IN_W] = mag_s0;
  end

  reg [FIELD_W-1:0] norm_s1;
  reg [EXP_W-1:0] exp_s1;
  reg zero_s1;
  reg sign_s1;

  always @(posedge clk) begin
    if (en) begin
      norm_s1 <= field_s0 << lz_s0;
      exp_s1  <= TOP_EXP - {{(EXP_W - LZ_W) {1'b0}}, lz_s0};
      zero_s1 <= (mag_s0 == 0);
      sign_s1 <= sign_s0;
    end
  end

  // stage 2: round
  wire [SIG_W-1:0] mant_s1 = norm_s1[FIELD_W-1-:SIG_W];
  wire guard_s1 = norm_s1[FIELD_W-1-SIG_W];
  wire sticky_s1 = (norm_s1[FIELD_W-2-SIG_W:0] != 0);
  wire round_up_s1 = guard_s1 & (sticky_s1 | mant_s1[0]);
  wire [SIG_W:0] mant_rounded_s1 = {1'b0, mant_s1} + {{SIG_W{1'b0}}, round_up_s1};
  wire [EXP_W-1:0] exp_rounded_s1 = exp_s1 + {{(EXP_W - 1) {1'b0}}, mant_rounded_s1[SIG_W]};

  always @(posedge clk) begin
    if (en) begin
      if (zero_s1) begin
        y <= 32'd0;
      end else begin
        y <= {sign_s1, exp_rounded_s1, mant_rounded_s1[FRAC_W-1:0]};
      end
    end
  end

endmodule
