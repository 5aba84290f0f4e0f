module chd_fp_bench (
    input  logic        clk,
    input  logic        en,
    input  logic [31:0] a,
    input  logic [31:0] b,
    input  logic [49:0] value,
    output logic [31:0] mul_y,
    output logic [31:0] add_y,
    output logic [31:0] recip_y,
    output logic [31:0] i2f_wide_y,
    output logic [31:0] i2f_narrow_y,
    output logic [21:0] f2i_screen_y,
    output logic        f2i_screen_out_of_range,
    output logic [25:0] f2i_depth_y,
    output logic        f2i_depth_out_of_range,
    output logic [47:0] f2i_plane_y,
    output logic        f2i_plane_out_of_range,
    output logic [40:0] f2i_step_y,
    output logic        f2i_step_out_of_range,
    output logic [ 7:0] mul_latency,
    output logic [ 7:0] add_latency,
    output logic [ 7:0] i2f_latency,
    output logic [ 7:0] f2i_latency,
    output logic [ 7:0] recip_latency
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  assign mul_latency   = 8'(FP_MUL_LATENCY);
  assign add_latency   = 8'(FP_ADD_LATENCY);
  assign i2f_latency   = 8'(FP_I2F_LATENCY);
  assign f2i_latency   = 8'(FP_F2I_LATENCY);
  assign recip_latency = 8'(FP_RECIP_LATENCY);

  chd_fp_mul mul (
      .clk(clk),
      .en (en),
      .a  (a),
      .b  (b),
      .y  (mul_y)
  );

  chd_fp_add add (
      .clk(clk),
      .en (en),
      .a  (a),
      .b  (b),
      .y  (add_y)
  );

  chd_fp_recip recip (
      .clk(clk),
      .en (en),
      .a  (a),
      .y  (recip_y)
  );

  chd_fp_i2f #(
      .IN_W(50)
  ) i2f_wide (
      .clk  (clk),
      .en   (en),
      .value(value),
      .y    (i2f_wide_y)
  );

  chd_fp_i2f #(
      .IN_W(22)
  ) i2f_narrow (
      .clk  (clk),
      .en   (en),
      .value(value[21:0]),
      .y    (i2f_narrow_y)
  );

  chd_fp_f2i #(
      .OUT_W(22),
      .SCALE(8)
  ) f2i_screen (
      .clk         (clk),
      .en          (en),
      .a           (a),
      .y           (f2i_screen_y),
      .out_of_range(f2i_screen_out_of_range)
  );

  chd_fp_f2i #(
      .OUT_W(26),
      .SCALE(0)
  ) f2i_depth (
      .clk         (clk),
      .en          (en),
      .a           (a),
      .y           (f2i_depth_y),
      .out_of_range(f2i_depth_out_of_range)
  );

  chd_fp_f2i #(
      .OUT_W(48),
      .SCALE(16)
  ) f2i_plane (
      .clk         (clk),
      .en          (en),
      .a           (a),
      .y           (f2i_plane_y),
      .out_of_range(f2i_plane_out_of_range)
  );

  chd_fp_f2i #(
      .OUT_W(41),
      .SCALE(20)
  ) f2i_step (
      .clk         (clk),
      .en          (en),
      .a           (a),
      .y           (f2i_step_y),
      .out_of_range(f2i_step_out_of_range)
  );

endmodule
