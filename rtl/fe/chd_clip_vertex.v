module chd_clip_vertex (
    clk,
    rst_n,
    advance,
    flush,
    in_valid,
    in_side,
    in_x,
    in_y,
    in_z,
    in_w,
    out_valid,
    out_side,
    out_x,
    out_y,
    out_z,
    out_outside_band,
    occupied
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter SIDE_W = 48;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // side word: [1:0] item, [3:2] token kind, [8:4] token index, [40:9] token value or w,
  // then the vertex flags
  localparam [1:0] ITEM_TOKEN = 2'd2;
  localparam SIDE_TOKEN_KIND_LSB = 2;
  localparam SIDE_INDEX_LSB = 4;
  localparam SIDE_VALUE_LSB = 9;

  // positions of the vertex arithmetic, in enabled cycles after the input register
  localparam DIVIDE_AT = FP_RECIP_LATENCY;
  localparam SCALE_AT = DIVIDE_AT + FP_MUL_LATENCY;
  localparam OFFSET_AT = SCALE_AT + FP_MUL_LATENCY;
  localparam CONVERT_AT = OFFSET_AT + FP_ADD_LATENCY;
  localparam DEPTH_AT = SCALE_AT + FP_MUL_LATENCY + FP_F2I_LATENCY;
  localparam BAND_AT = CONVERT_AT + FP_F2I_LATENCY;
  localparam DEPTH_DELAY = BAND_AT + 1 - DEPTH_AT;
  localparam LAST_AT = BAND_AT + 1;
  localparam SCREEN_W = FIX_W + 1;
  localparam DEPTH_F2I_W = DEPTH_W + 2;
  localparam [31:0] DEPTH_SCALE = 32'h4B7FFFFF;
  localparam [SCREEN_W-1:0] BAND_LOW = {2'b11, {(FIX_W - 1) {1'b0}}};
  localparam [SCREEN_W-1:0] BAND_HIGH = {2'b00, {(FIX_W - 1) {1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire flush;
  input wire in_valid;
  input wire [SIDE_W-1:0] in_side;
  input wire [FP32_W-1:0] in_x;
  input wire [FP32_W-1:0] in_y;
  input wire [FP32_W-1:0] in_z;
  input wire [FP32_W-1:0] in_w;
  output wire out_valid;
  output wire [SIDE_W-1:0] out_side;
  output reg [FIX_W-1:0] out_x;
  output reg [FIX_W-1:0] out_y;
  output wire [DEPTH_W-1:0] out_z;
  output reg out_outside_band;
  output wire occupied;

  // item positions: valid bits with reset, side words and coordinates without
  reg     [LAST_AT-1:0] valid_at;
  reg     [ SIDE_W-1:0] side_at  [  1:LAST_AT];
  reg     [ FP32_W-1:0] x_at     [1:DIVIDE_AT];
  reg     [ FP32_W-1:0] y_at     [1:DIVIDE_AT];
  reg     [ FP32_W-1:0] z_at     [1:DIVIDE_AT];
  integer               i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_at <= {LAST_AT{1'b0}};
    end else if (flush) begin
      valid_at <= {LAST_AT{1'b0}};
    end else if (advance) begin
      valid_at <= {valid_at[LAST_AT-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      side_at[1] <= in_side;
      x_at[1]    <= in_x;
      y_at[1]    <= in_y;
      z_at[1]    <= in_z;
      for (i = 2; i <= LAST_AT; i = i + 1) begin
        side_at[i] <= side_at[i-1];
      end
      for (i = 2; i <= DIVIDE_AT; i = i + 1) begin
        x_at[i] <= x_at[i-1];
        y_at[i] <= y_at[i-1];
        z_at[i] <= z_at[i-1];
      end
    end
  end

  // viewport words follow the ring order: each is taken up when its state
  // token passes the stage that reads it
  reg [FP32_W-1:0] scale_x;
  reg [FP32_W-1:0] scale_y;
  reg [FP32_W-1:0] offset_x;
  reg [FP32_W-1:0] offset_y;
  localparam SIDE_TOKEN_W = SIDE_VALUE_LSB + FP32_W;

  wire [SIDE_TOKEN_W-1:0] scale_side = side_at[SCALE_AT][SIDE_TOKEN_W-1:0];
  wire [SIDE_TOKEN_W-1:0] offset_side = side_at[OFFSET_AT][SIDE_TOKEN_W-1:0];
  wire scale_token = valid_at[SCALE_AT-1] & (scale_side[1:0] == ITEM_TOKEN) &
      (scale_side[SIDE_TOKEN_KIND_LSB+:2] == CTOK_STATE);
  wire offset_token = valid_at[OFFSET_AT-1] & (offset_side[1:0] == ITEM_TOKEN) &
      (offset_side[SIDE_TOKEN_KIND_LSB+:2] == CTOK_STATE);
  wire [4:0] scale_index = scale_side[SIDE_INDEX_LSB+:5];
  wire [4:0] offset_index = offset_side[SIDE_INDEX_LSB+:5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_x  <= {FP32_W{1'b0}};
      scale_y  <= {FP32_W{1'b0}};
      offset_x <= {FP32_W{1'b0}};
      offset_y <= {FP32_W{1'b0}};
    end else if (advance) begin
      if (scale_token && scale_index == SW_VP_SCALE_X) begin
        scale_x <= scale_side[SIDE_VALUE_LSB+:32];
      end
      if (scale_token && scale_index == SW_VP_SCALE_Y) begin
        scale_y <= scale_side[SIDE_VALUE_LSB+:32];
      end
      if (offset_token && offset_index == SW_VP_OFFSET_X) begin
        offset_x <= offset_side[SIDE_VALUE_LSB+:32];
      end
      if (offset_token && offset_index == SW_VP_OFFSET_Y) begin
        offset_y <= offset_side[SIDE_VALUE_LSB+:32];
      end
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
      .en (advance),
      .a  (in_w),
      .y  (w_reciprocal)
  );

  chd_fp_mul divide_x (
      .clk(clk),
      .en (advance),
      .a  (x_at[DIVIDE_AT]),
      .b  (w_reciprocal),
      .y  (x_ndc)
  );

  chd_fp_mul divide_y (
      .clk(clk),
      .en (advance),
      .a  (y_at[DIVIDE_AT]),
      .b  (w_reciprocal),
      .y  (y_ndc)
  );

  chd_fp_mul divide_z (
      .clk(clk),
      .en (advance),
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
      .en (advance),
      .a  (x_ndc),
      .b  (scale_x),
      .y  (x_scaled)
  );

  chd_fp_mul scale_y_mul (
      .clk(clk),
      .en (advance),
      .a  (y_ndc),
      .b  (scale_y),
      .y  (y_scaled)
  );

  chd_fp_mul scale_z_mul (
      .clk(clk),
      .en (advance),
      .a  (z_ndc),
      .b  (DEPTH_SCALE),
      .y  (z_scaled)
  );

  chd_fp_add offset_x_add (
      .clk(clk),
      .en (advance),
      .a  (x_scaled),
      .b  (offset_x),
      .y  (x_screen)
  );

  chd_fp_add offset_y_add (
      .clk(clk),
      .en (advance),
      .a  (y_scaled),
      .b  (offset_y),
      .y  (y_screen)
  );

  // fixed point; one extra bit keeps -2^20 exact for the band test
  wire [   SCREEN_W-1:0] x_fixed;
  wire [   SCREEN_W-1:0] y_fixed;
  wire                   x_out_of_range;
  wire                   y_out_of_range;
  wire [DEPTH_F2I_W-1:0] z_fixed;

  chd_fp_f2i #(
      .OUT_W(SCREEN_W),
      .SCALE(FIX_FRAC)
  ) fix_x (
      .clk         (clk),
      .en          (advance),
      .a           (x_screen),
      .y           (x_fixed),
      .out_of_range(x_out_of_range)
  );

  chd_fp_f2i #(
      .OUT_W(SCREEN_W),
      .SCALE(FIX_FRAC)
  ) fix_y (
      .clk         (clk),
      .en          (advance),
      .a           (y_screen),
      .y           (y_fixed),
      .out_of_range(y_out_of_range)
  );

  // the depth range check uses the clamped value, so the flag is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  chd_fp_f2i #(
      .OUT_W(DEPTH_F2I_W),
      .SCALE(0)
  ) fix_z (
      .clk         (clk),
      .en          (advance),
      .a           (z_scaled),
      .y           (z_fixed),
      .out_of_range()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // depth clamp, then held until the band test
  wire z_negative = z_fixed[DEPTH_F2I_W-1];
  wire z_above = ~z_negative & (z_fixed[DEPTH_F2I_W-2:DEPTH_W] != 0);
  wire [DEPTH_W-1:0] z_clamped = z_negative ? {DEPTH_W{1'b0}} :
      z_above ? DEPTH_MAX : z_fixed[DEPTH_W-1:0];
  reg [DEPTH_W-1:0] depth_at[1:DEPTH_DELAY];
  integer d;

  always @(posedge clk) begin
    if (advance) begin
      depth_at[1] <= z_clamped;
      for (d = 2; d <= DEPTH_DELAY; d = d + 1) begin
        depth_at[d] <= depth_at[d-1];
      end
    end
  end

  // guard band
  wire x_outside = x_out_of_range | ($signed(
      x_fixed
  ) < $signed(
      BAND_LOW
  )) | ($signed(
      x_fixed
  ) > $signed(
      BAND_HIGH
  ));
  wire y_outside = y_out_of_range | ($signed(
      y_fixed
  ) < $signed(
      BAND_LOW
  )) | ($signed(
      y_fixed
  ) > $signed(
      BAND_HIGH
  ));

  always @(posedge clk) begin
    if (advance) begin
      out_x            <= x_fixed[FIX_W-1:0];
      out_y            <= y_fixed[FIX_W-1:0];
      out_outside_band <= x_outside | y_outside;
    end
  end

  assign out_valid = valid_at[LAST_AT-1];
  assign out_side = side_at[LAST_AT];
  assign out_z = depth_at[DEPTH_DELAY];
  assign occupied = |valid_at;

endmodule
