// unused build parameters, kept because setup passes them by name; most of
// the latencies are unused as well
/* verilator lint_off UNUSEDPARAM */
module chd_fp_recip #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] a,
    output reg  [31:0] y
);

  `include "chd_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SEXP_W = 10;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;
  localparam [EXP_W-1:0] SEED_EXP = 8'd126;
  localparam [EXP_W-1:0] ONE_EXP = 8'd127;
  localparam [31:0] TWO = 32'h40000000;
  localparam [31:0] QNAN = 32'h7FC00000;
  localparam SIGN_BIT = 31;
  localparam STEP_LATENCY = 2 * FP_MUL_LATENCY + FP_ADD_LATENCY;
  localparam SEED_DELAY = FP_MUL_LATENCY + FP_ADD_LATENCY;
  localparam OPERAND_DELAY = 2 * STEP_LATENCY;

  // stage 0: seed and the operand's significand as a number in [1, 2)
  // every seed lies in [2^15, 2^16), so its leading one is implied
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] seed;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fp_recip_seed seed_table (
      .index(a[22:15]),
      .seed (seed)
  );

  wire [EXP_W-1:0] a_exp = a[30:23];

  reg [31:0] x_s0;
  reg [31:0] r0_s0;
  reg sign_s0;
  reg [EXP_W-1:0] exp_s0;
  reg nan_s0;
  reg inf_s0;
  reg zero_s0;

  always @(posedge clk) begin
    if (en) begin
      x_s0    <= {1'b0, ONE_EXP, a[22:0]};
      r0_s0   <= {1'b0, SEED_EXP, seed[14:0], 8'd0};
      sign_s0 <= a[31];
      exp_s0  <= a_exp;
      nan_s0  <= (a_exp == EXP_MAX) & (a[22:0] != 0);
      inf_s0  <= (a_exp == EXP_MAX) & (a[22:0] == 0);
      zero_s0 <= (a_exp == 0);
    end
  end

  // first newton-raphson step
  wire [31:0] t1;
  wire [31:0] u1;
  wire [31:0] r1;
  reg  [31:0] r0_delay[0:SEED_DELAY-1];

  chd_fp_mul step1_product (
      .clk(clk),
      .en (en),
      .a  (x_s0),
      .b  (r0_s0),
      .y  (t1)
  );

  chd_fp_add step1_correction (
      .clk(clk),
      .en (en),
      .a  (TWO),
      .b  ({~t1[SIGN_BIT], t1[SIGN_BIT-1:0]}),
      .y  (u1)
  );

  chd_fp_mul step1_estimate (
      .clk(clk),
      .en (en),
      .a  (r0_delay[SEED_DELAY-1]),
      .b  (u1),
      .y  (r1)
  );

  // second newton-raphson step
  wire [31:0] t2;
  wire [31:0] u2;
  // the estimate is always positive
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] r2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [31:0] x_delay [0:STEP_LATENCY-1];
  reg  [31:0] r1_delay[  0:SEED_DELAY-1];

  chd_fp_mul step2_product (
      .clk(clk),
      .en (en),
      .a  (x_delay[STEP_LATENCY-1]),
      .b  (r1),
      .y  (t2)
  );

  chd_fp_add step2_correction (
      .clk(clk),
      .en (en),
      .a  (TWO),
      .b  ({~t2[SIGN_BIT], t2[SIGN_BIT-1:0]}),
      .y  (u2)
  );

  chd_fp_mul step2_estimate (
      .clk(clk),
      .en (en),
      .a  (r1_delay[SEED_DELAY-1]),
      .b  (u2),
      .y  (r2)
  );

  // operand fields ride alongside both steps
  reg sign_delay[0:OPERAND_DELAY-1];
  reg [EXP_W-1:0] exp_delay[0:OPERAND_DELAY-1];
  reg nan_delay[0:OPERAND_DELAY-1];
  reg inf_delay[0:OPERAND_DELAY-1];
  reg zero_delay[0:OPERAND_DELAY-1];
  integer i;

  always @(posedge clk) begin
    if (en) begin
      r0_delay[0] <= r0_s0;
      r1_delay[0] <= r1;
      for (i = 1; i < SEED_DELAY; i = i + 1) begin
        r0_delay[i] <= r0_delay[i-1];
        r1_delay[i] <= r1_delay[i-1];
      end
      x_delay[0] <= x_s0;
      for (i = 1; i < STEP_LATENCY; i = i + 1) begin
        x_delay[i] <= x_delay[i-1];
      end
      sign_delay[0] <= sign_s0;
      exp_delay[0]  <= exp_s0;
      nan_delay[0]  <= nan_s0;
      inf_delay[0]  <= inf_s0;
      zero_delay[0] <= zero_s0;
      for (i = 1; i < OPERAND_DELAY; i = i + 1) begin
        sign_delay[i] <= sign_delay[i-1];
        exp_delay[i]  <= exp_delay[i-1];
        nan_delay[i]  <= nan_delay[i-1];
        inf_delay[i]  <= inf_delay[i-1];
        zero_delay[i] <= zero_delay[i-1];
      end
    end
  end

  // last stage: apply the operand's exponent and sign
  wire sign_out = sign_delay[OPERAND_DELAY-1];
  wire [SEXP_W-1:0] exp_out = {2'b00, r2[30:23]} - {2'b00, exp_delay[OPERAND_DELAY-1]} +
      {2'b00, ONE_EXP};
  wire flush_out = exp_out[SEXP_W-1] | (exp_out == 0);
  wire overflow_out = ~flush_out & (exp_out >= {2'b00, EXP_MAX});

  // recip(0) and recip of infinity are outside the specification's use; they
  // give infinity and zero of the operand's sign
  always @(posedge clk) begin
    if (en) begin
      if (nan_delay[OPERAND_DELAY-1]) begin
        y <= QNAN;
      end else if (zero_delay[OPERAND_DELAY-1] | overflow_out) begin
        y <= {sign_out, EXP_MAX, {FRAC_W{1'b0}}};
      end else if (inf_delay[OPERAND_DELAY-1] | flush_out) begin
        y <= {sign_out, {(EXP_W + FRAC_W) {1'b0}}};
      end else begin
        y <= {sign_out, exp_out[EXP_W-1:0], r2[22:0]};
      end
    end
  end

endmodule
