module chd_clip_project (
    clk,
    in_x,
    in_y,
    in_z,
    in_w,
    in_weight1,
    in_weight2,
    scale_x,
    scale_y,
    offset_x,
    offset_y,
    out_x,
    out_y,
    out_z,
    out_w,
    out_weight1,
    out_weight2,
    out_bad
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // positions of the arithmetic, in cycles after the operands are presented
  localparam DIVIDE_AT = FP_RECIP_LATENCY;
  localparam SCALE_AT = DIVIDE_AT + FP_MUL_LATENCY;
  localparam OFFSET_AT = SCALE_AT + FP_MUL_LATENCY;
  localparam CONVERT_AT = OFFSET_AT + FP_ADD_LATENCY;
  localparam DEPTH_AT = SCALE_AT + FP_MUL_LATENCY + FP_F2I_LATENCY;
  localparam FIXED_AT = CONVERT_AT + FP_F2I_LATENCY;
  localparam DEPTH_DELAY = FIXED_AT - DEPTH_AT;
  localparam WEIGHT_DELAY = FIXED_AT - FP_F2I_LATENCY;
  localparam SCREEN_W = FIX_W + 1;
  localparam DEPTH_F2I_W = DEPTH_W + 2;
  localparam WEIGHT_F2I_W = SRC_WEIGHT_W + 1;
  localparam WEIGHT_FRAC = 20;
  localparam [31:0] DEPTH_SCALE = 32'h4B7FFFFF;
  localparam [SCREEN_W-1:0] BAND_LOW = {2'b11, {(FIX_W - 1) {1'b0}}};
  localparam [SCREEN_W-1:0] BAND_HIGH = {2'b00, {(FIX_W - 1) {1'b1}}};

  input wire clk;
  input wire [FP32_W-1:0] in_x;
  input wire [FP32_W-1:0] in_y;
  input wire [FP32_W-1:0] in_z;
  input wire [FP32_W-1:0] in_w;
  input wire [FP32_W-1:0] in_weight1;
  input wire [FP32_W-1:0] in_weight2;
  input wire [FP32_W-1:0] scale_x;
  input wire [FP32_W-1:0] scale_y;
  input wire [FP32_W-1:0] offset_x;
  input wire [FP32_W-1:0] offset_y;
  output reg [FIX_W-1:0] out_x;
  output reg [FIX_W-1:0] out_y;
  output wire [DEPTH_W-1:0] out_z;
  output reg [FP32_W-1:0] out_w;
  output reg [SRC_WEIGHT_W-1:0] out_weight1;
  output reg [SRC_WEIGHT_W-1:0] out_weight2;
  output reg out_bad;

  // operands held for the divide, w held for the output
  reg     [FP32_W-1:0] x_at         [1:DIVIDE_AT];
  reg     [FP32_W-1:0] y_at         [1:DIVIDE_AT];
  reg     [FP32_W-1:0] z_at         [1:DIVIDE_AT];
  reg     [FP32_W-1:0] w_at         [ 1:FIXED_AT];
  integer              stage;
  integer              bad_stage;
  integer              weight_stage;
  integer              depth_stage;

  always @(posedge clk) begin
    x_at[1] <= in_x;
    y_at[1] <= in_y;
    z_at[1] <= in_z;
    w_at[1] <= in_w;
    for (stage = 2; stage <= DIVIDE_AT; stage = stage + 1) begin
      x_at[stage] <= x_at[stage-1];
      y_at[stage] <= y_at[stage-1];
      z_at[stage] <= z_at[stage-1];
    end
    for (stage = 2; stage <= FIXED_AT; stage = stage + 1) begin
      w_at[stage] <= w_at[stage-1];
    end
  end

  // perspective divide
  wire [FP32_W-1:0] w_reciprocal;
  wire [FP32_W-1:0] x_ndc;
  wire [FP32_W-1:0] y_ndc;
  wire [FP32_W-1:0] z_ndc;

  chd_fp_recip #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) divide (
      .clk(clk),
      .en (1'b1),
      .a  (in_w),
      .y  (w_reciprocal)
  );

  chd_fp_mul divide_x (
      .clk(clk),
      .en (1'b1),
      .a  (x_at[DIVIDE_AT]),
      .b  (w_reciprocal),
      .y  (x_ndc)
  );

  chd_fp_mul divide_y (
      .clk(clk),
      .en (1'b1),
      .a  (y_at[DIVIDE_AT]),
      .b  (w_reciprocal),
      .y  (y_ndc)
  );

  chd_fp_mul divide_z (
      .clk(clk),
      .en (1'b1),
      .a  (z_at[DIVIDE_AT]),
      .b  (w_reciprocal),
      .y  (z_ndc)
  );

  // viewport
  wire [FP32_W-1:0] x_scaled;
  wire [FP32_W-1:0] y_scaled;
  wire [FP32_W-1:0] z_scaled;
  wire [FP32_W-1:0] x_screen;
  wire [FP32_W-1:0] y_screen;

  chd_fp_mul scale_x_mul (
      .clk(clk),
      .en (1'b1),
      .a  (x_ndc),
      .b  (scale_x),
      .y  (x_scaled)
  );

  chd_fp_mul scale_y_mul (
      .clk(clk),
      .en (1'b1),
      .a  (y_ndc),
      .b  (scale_y),
      .y  (y_scaled)
  );

  chd_fp_mul scale_z_mul (
      .clk(clk),
      .en (1'b1),
      .a  (z_ndc),
      .b  (DEPTH_SCALE),
      .y  (z_scaled)
  );

  chd_fp_add offset_x_add (
      .clk(clk),
      .en (1'b1),
      .a  (x_scaled),
      .b  (offset_x),
      .y  (x_screen)
  );

  chd_fp_add offset_y_add (
      .clk(clk),
      .en (1'b1),
      .a  (y_scaled),
      .b  (offset_y),
      .y  (y_screen)
  );

  // a NaN or infinite screen position drops the primitive
  reg bad_at[1:FP_F2I_LATENCY];

  always @(posedge clk) begin
    bad_at[1] <= (x_screen[30:23] == 8'hFF) | (y_screen[30:23] == 8'hFF);
    for (bad_stage = 2; bad_stage <= FP_F2I_LATENCY; bad_stage = bad_stage + 1) begin
      bad_at[bad_stage] <= bad_at[bad_stage-1];
    end
  end

  // fixed point
  /* verilator lint_off PINCONNECTEMPTY */
  wire [   SCREEN_W-1:0] x_fixed;
  wire [   SCREEN_W-1:0] y_fixed;
  wire [DEPTH_F2I_W-1:0] z_fixed;

  chd_fp_f2i #(
      .OUT_W(SCREEN_W),
      .SCALE(FIX_FRAC)
  ) fix_x (
      .clk         (clk),
      .en          (1'b1),
      .a           (x_screen),
      .y           (x_fixed),
      .out_of_range()
  );

  chd_fp_f2i #(
      .OUT_W(SCREEN_W),
      .SCALE(FIX_FRAC)
  ) fix_y (
      .clk         (clk),
      .en          (1'b1),
      .a           (y_screen),
      .y           (y_fixed),
      .out_of_range()
  );

  chd_fp_f2i #(
      .OUT_W(DEPTH_F2I_W),
      .SCALE(0)
  ) fix_z (
      .clk         (clk),
      .en          (1'b1),
      .a           (z_scaled),
      .y           (z_fixed),
      .out_of_range()
  );

  // weights in source-record units
  wire [WEIGHT_F2I_W-1:0] weight1_fixed;
  wire [WEIGHT_F2I_W-1:0] weight2_fixed;

  chd_fp_f2i #(
      .OUT_W(WEIGHT_F2I_W),
      .SCALE(WEIGHT_FRAC)
  ) fix_weight1 (
      .clk         (clk),
      .en          (1'b1),
      .a           (in_weight1),
      .y           (weight1_fixed),
      .out_of_range()
  );

  chd_fp_f2i #(
      .OUT_W(WEIGHT_F2I_W),
      .SCALE(WEIGHT_FRAC)
  ) fix_weight2 (
      .clk         (clk),
      .en          (1'b1),
      .a           (in_weight2),
      .y           (weight2_fixed),
      .out_of_range()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [WEIGHT_F2I_W-1:0] weight1_at[1:WEIGHT_DELAY];
  reg [WEIGHT_F2I_W-1:0] weight2_at[1:WEIGHT_DELAY];

  always @(posedge clk) begin
    weight1_at[1] <= weight1_fixed;
    weight2_at[1] <= weight2_fixed;
    for (weight_stage = 2; weight_stage <= WEIGHT_DELAY; weight_stage = weight_stage + 1) begin
      weight1_at[weight_stage] <= weight1_at[weight_stage-1];
      weight2_at[weight_stage] <= weight2_at[weight_stage-1];
    end
  end

  // depth clamp, then held until the screen position is fixed
  wire z_negative = z_fixed[DEPTH_F2I_W-1];
  wire z_above = ~z_negative & (z_fixed[DEPTH_F2I_W-2:DEPTH_W] != 0);
  wire [DEPTH_W-1:0] z_clamped = z_negative ? {DEPTH_W{1'b0}} :
      z_above ? DEPTH_MAX : z_fixed[DEPTH_W-1:0];
  reg [DEPTH_W-1:0] depth_at[1:DEPTH_DELAY+1];

  always @(posedge clk) begin
    depth_at[1] <= z_clamped;
    for (depth_stage = 2; depth_stage <= DEPTH_DELAY + 1; depth_stage = depth_stage + 1) begin
      depth_at[depth_stage] <= depth_at[depth_stage-1];
    end
  end

  // a corner on a band plane can round just past the band, so it is clamped
  wire [FIX_W-1:0] x_clamped = ($signed(
      x_fixed
  ) < $signed(
      BAND_LOW
  )) ? BAND_LOW[FIX_W-1:0] : ($signed(
      x_fixed
  ) > $signed(
      BAND_HIGH
  )) ? BAND_HIGH[FIX_W-1:0] : x_fixed[FIX_W-1:0];
  wire [FIX_W-1:0] y_clamped = ($signed(
      y_fixed
  ) < $signed(
      BAND_LOW
  )) ? BAND_LOW[FIX_W-1:0] : ($signed(
      y_fixed
  ) > $signed(
      BAND_HIGH
  )) ? BAND_HIGH[FIX_W-1:0] : y_fixed[FIX_W-1:0];
  wire weight1_negative = weight1_at[WEIGHT_DELAY][WEIGHT_F2I_W-1];
  wire weight2_negative = weight2_at[WEIGHT_DELAY][WEIGHT_F2I_W-1];
  wire weight1_above = ~weight1_negative & (weight1_at[WEIGHT_DELAY] > {1'b0, SRC_WEIGHT_ONE});
  wire weight2_above = ~weight2_negative & (weight2_at[WEIGHT_DELAY] > {1'b0, SRC_WEIGHT_ONE});

  always @(posedge clk) begin
    out_x <= x_clamped;
    out_y <= y_clamped;
    out_w <= w_at[FIXED_AT];
    out_bad <= bad_at[FP_F2I_LATENCY];
    out_weight1 <= weight1_negative ? {SRC_WEIGHT_W{1'b0}} :
        weight1_above ? SRC_WEIGHT_ONE : weight1_at[WEIGHT_DELAY][SRC_WEIGHT_W-1:0];
    out_weight2 <= weight2_negative ? {SRC_WEIGHT_W{1'b0}} :
        weight2_above ? SRC_WEIGHT_ONE : weight2_at[WEIGHT_DELAY][SRC_WEIGHT_W-1:0];
  end

  assign out_z = depth_at[DEPTH_DELAY+1];

endmodule
