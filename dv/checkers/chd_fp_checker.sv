module chd_fp_checker #(
    parameter string KIND = "mul"
) (
    input logic        clk,
    input logic        en,
    input logic [31:0] y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LATENCY = (KIND == "round") ? 1 : (KIND == "mul") ? FP_MUL_LATENCY :
      (KIND == "add") ? FP_ADD_LATENCY : (KIND == "i2f") ? FP_I2F_LATENCY : FP_RECIP_LATENCY;

  // the datapath has no reset, so results count only once the pipeline has
  // been filled by enabled cycles
  int unsigned filled;
  initial filled = 0;
  always @(posedge clk) begin
    if (en && filled < LATENCY) filled <= filled + 1;
  end
  wire settled = (filled >= LATENCY);

  no_denormal_result :
  assert property (@(posedge clk) settled |-> (y[30:23] != 8'h00) || (y[22:0] == 23'd0));

  one_quiet_nan :
  assert property (@(posedge clk) settled && (y[30:23] == 8'hFF) && (y[22:0] != 23'd0)
      |-> y == 32'h7FC00000);

  if (KIND == "i2f") begin : g_integer
    finite_conversion :
    assert property (@(posedge clk) settled |-> y[30:23] != 8'hFF);
  end

endmodule

bind chd_fp_mul chd_fp_checker #(
    .KIND("mul")
) fp_mul_checker (
    .clk(clk),
    .en (en),
    .y  (y)
);

// the round stage is shared with rast's barycentric multiplier
bind chd_fp_round chd_fp_checker #(
    .KIND("round")
) fp_round_checker (
    .clk(clk),
    .en (en),
    .y  (y_s2)
);

bind chd_fp_add chd_fp_checker #(
    .KIND("add")
) fp_add_checker (
    .clk(clk),
    .en (en),
    .y  (y)
);

bind chd_fp_i2f chd_fp_checker #(
    .KIND("i2f")
) fp_i2f_checker (
    .clk(clk),
    .en (en),
    .y  (y)
);

bind chd_fp_recip chd_fp_checker #(
    .KIND("recip")
) fp_recip_checker (
    .clk(clk),
    .en (en),
    .y  (y)
);
