module chd_clip_expand (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_kind,
    in_data,
    out_valid,
    out_ready,
    out_data,
    busy
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] KIND_PASS = 2'd0;
  localparam [1:0] KIND_SEGMENT = 2'd1;
  localparam [1:0] KIND_POINT = 2'd2;
  localparam SIZE_W = 16;
  localparam [SIZE_W-1:0] SIZE_ONE = 16'h0100;
  localparam WIDE_W = FIX_W + 1;
  localparam SUM_W = FIX_W + 2;
  localparam FIX_Y_LSB = FIX_W;
  localparam FIX_Z_LSB = 2 * FIX_W;
  localparam ENDPOINT_W = DEPTH_W + FP32_W + 2 * SRC_WEIGHT_W;
  localparam [FIX_W-1:0] FIX_HIGHEST = {1'b0, {(FIX_W - 1) {1'b1}}};
  localparam [FIX_W-1:0] FIX_LOWEST = {1'b1, {(FIX_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  output wire in_ready;
  input wire [1:0] in_kind;
  input wire [STOK_W-1:0] in_data;
  output reg out_valid;
  input wire out_ready;
  output reg [STOK_W-1:0] out_data;
  output wire busy;

  // the last stage holds a point or line for a second cycle while its
  // second triangle leaves
  reg valid_a;
  reg valid_b;
  reg valid_c;
  reg [1:0] kind_c;
  reg second;
  wire expand_c = (kind_c == KIND_SEGMENT) | (kind_c == KIND_POINT);
  wire hold = valid_c & expand_c & ~second;
  wire move = out_ready & ~hold;
  wire take = in_valid & move;

  assign in_ready = move;
  assign busy = valid_a | valid_b | valid_c | out_valid;

  // point size and line width follow the state tokens in stream order
  wire [SIZE_W-1:0] state_value_low = in_data[STOK_VALUE_LSB+:SIZE_W];
  wire [SIZE_W-1:0] state_value_high = in_data[STOK_VALUE_LSB+SIZE_W+:SIZE_W];
  wire take_size = take & (in_kind == KIND_PASS) & (in_data[STOK_KIND_LSB+:2] == STOK_STATE) &
      (in_data[STOK_INDEX_LSB+:5] == SW_POINT_SIZE);
  reg [SIZE_W-1:0] point_size;
  reg [SIZE_W-1:0] line_width;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_size <= SIZE_ONE;
      line_width <= SIZE_ONE;
    end else if (take_size) begin
      point_size <= state_value_low;
      line_width <= (state_value_high == 0) ? SIZE_ONE : state_value_high;
    end
  end

  // stage a: deltas and the low corners of both ends
  wire [SIZE_W-1:0] size_in = (in_kind == KIND_POINT) ? point_size : line_width;
  wire [WIDE_W-1:0] half_in = {{(WIDE_W - SIZE_W + 1) {1'b0}}, size_in[SIZE_W-1:1]};
  wire [FIX_W-1:0] x0_in = in_data[STOK_V0_LSB+:FIX_W];
  wire [FIX_W-1:0] y0_in = in_data[STOK_V0_LSB+FIX_Y_LSB+:FIX_W];
  wire [FIX_W-1:0] x1_in = in_data[STOK_V1_LSB+:FIX_W];
  wire [FIX_W-1:0] y1_in = in_data[STOK_V1_LSB+FIX_Y_LSB+:FIX_W];
  wire [WIDE_W-1:0] x0_wide = {x0_in[FIX_W-1], x0_in};
  wire [WIDE_W-1:0] y0_wide = {y0_in[FIX_W-1], y0_in};
  wire [WIDE_W-1:0] x1_wide = {x1_in[FIX_W-1], x1_in};
  wire [WIDE_W-1:0] y1_wide = {y1_in[FIX_W-1], y1_in};

  reg [1:0] kind_a;
  reg [STOK_W-1:0] data_a;
  reg [SIZE_W-1:0] size_a;
  reg [WIDE_W-1:0] dx_a;
  reg [WIDE_W-1:0] dy_a;
  reg [WIDE_W-1:0] x0_low_a;
  reg [WIDE_W-1:0] y0_low_a;
  reg [WIDE_W-1:0] x1_low_a;
  reg [WIDE_W-1:0] y1_low_a;

  always @(posedge clk) begin
    if (take) begin
      kind_a   <= in_kind;
      data_a   <= in_data;
      size_a   <= size_in;
      dx_a     <= x1_wide - x0_wide;
      dy_a     <= y1_wide - y0_wide;
      x0_low_a <= x0_wide - half_in;
      y0_low_a <= y0_wide - half_in;
      x1_low_a <= x1_wide - half_in;
      y1_low_a <= y1_wide - half_in;
    end
  end

  // stage b: major-axis sums and the high corners
  wire [WIDE_W-1:0] size_wide_a = {{(WIDE_W - SIZE_W) {1'b0}}, size_a};
  wire [SUM_W-1:0] dx_sum_a = {dx_a[WIDE_W-1], dx_a};
  wire [SUM_W-1:0] dy_sum_a = {dy_a[WIDE_W-1], dy_a};

  reg [1:0] kind_b;
  reg [STOK_W-1:0] data_b;
  reg [SUM_W-1:0] sum_b;
  reg [SUM_W-1:0] difference_b;
  reg [WIDE_W-1:0] x0_low_b;
  reg [WIDE_W-1:0] y0_low_b;
  reg [WIDE_W-1:0] x1_low_b;
  reg [WIDE_W-1:0] y1_low_b;
  reg [WIDE_W-1:0] x0_high_b;
  reg [WIDE_W-1:0] y0_high_b;
  reg [WIDE_W-1:0] x1_high_b;
  reg [WIDE_W-1:0] y1_high_b;

  always @(posedge clk) begin
    if (move) begin
      kind_b       <= kind_a;
      data_b       <= data_a;
      sum_b        <= dx_sum_a + dy_sum_a;
      difference_b <= dx_sum_a - dy_sum_a;
      x0_low_b     <= x0_low_a;
      y0_low_b     <= y0_low_a;
      x1_low_b     <= x1_low_a;
      y1_low_b     <= y1_low_a;
      x0_high_b    <= x0_low_a + size_wide_a;
      y0_high_b    <= y0_low_a + size_wide_a;
      x1_high_b    <= x1_low_a + size_wide_a;
      y1_high_b    <= y1_low_a + size_wide_a;
    end
  end

  // stage c: the four corners
  function [FIX_W-1:0] clamp_fix;
    input [WIDE_W-1:0] value;
    begin
      if (value[WIDE_W-1:WIDE_W-2] == 2'b01) begin
        clamp_fix = FIX_HIGHEST;
      end else if (value[WIDE_W-1:WIDE_W-2] == 2'b10) begin
        clamp_fix = FIX_LOWEST;
      end else begin
        clamp_fix = value[FIX_W-1:0];
      end
    end
  endfunction

  // |dx| >= |dy| exactly when (dx + dy)(dx - dy) >= 0
  wire x_major_b = (sum_b == 0) | (difference_b == 0) | (sum_b[SUM_W-1] == difference_b[SUM_W-1]);
  wire [FIX_W-1:0] x0_b = data_b[STOK_V0_LSB+:FIX_W];
  wire [FIX_W-1:0] y0_b = data_b[STOK_V0_LSB+FIX_Y_LSB+:FIX_W];
  wire [FIX_W-1:0] x1_b = data_b[STOK_V1_LSB+:FIX_W];
  wire [FIX_W-1:0] y1_b = data_b[STOK_V1_LSB+FIX_Y_LSB+:FIX_W];

  reg [FIX_W-1:0] q0_x;
  reg [FIX_W-1:0] q0_y;
  reg [FIX_W-1:0] q1_x;
  reg [FIX_W-1:0] q1_y;
  reg [FIX_W-1:0] q2_x;
  reg [FIX_W-1:0] q2_y;
  reg [FIX_W-1:0] q3_x;
  reg [FIX_W-1:0] q3_y;

  always @(*) begin
    if (kind_b == KIND_POINT) begin
      q0_x = clamp_fix(x0_low_b);
      q0_y = clamp_fix(y0_low_b);
      q1_x = clamp_fix(x0_high_b);
      q1_y = clamp_fix(y0_low_b);
      q2_x = clamp_fix(x0_high_b);
      q2_y = clamp_fix(y0_high_b);
      q3_x = clamp_fix(x0_low_b);
      q3_y = clamp_fix(y0_high_b);
    end else if (x_major_b) begin
      q0_x = x0_b;
      q0_y = clamp_fix(y0_low_b);
      q1_x = x1_b;
      q1_y = clamp_fix(y1_low_b);
      q2_x = x1_b;
      q2_y = clamp_fix(y1_high_b);
      q3_x = x0_b;
      q3_y = clamp_fix(y0_high_b);
    end else begin
      q0_x = clamp_fix(x0_low_b);
      q0_y = y0_b;
      q1_x = clamp_fix(x1_low_b);
      q1_y = y1_b;
      q2_x = clamp_fix(x1_high_b);
      q2_y = y1_b;
      q3_x = clamp_fix(x0_high_b);
      q3_y = y0_b;
    end
  end

  reg [STOK_W-1:0] data_c;
  reg [ FIX_W-1:0] q0_x_c;
  reg [ FIX_W-1:0] q0_y_c;
  reg [ FIX_W-1:0] q1_x_c;
  reg [ FIX_W-1:0] q1_y_c;
  reg [ FIX_W-1:0] q2_x_c;
  reg [ FIX_W-1:0] q2_y_c;
  reg [ FIX_W-1:0] q3_x_c;
  reg [ FIX_W-1:0] q3_y_c;

  always @(posedge clk) begin
    if (move) begin
      kind_c <= kind_b;
      data_c <= data_b;
      q0_x_c <= q0_x;
      q0_y_c <= q0_y;
      q1_x_c <= q1_x;
      q1_y_c <= q1_y;
      q2_x_c <= q2_x;
      q2_y_c <= q2_y;
      q3_x_c <= q3_x;
      q3_y_c <= q3_y;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
      valid_c <= 1'b0;
    end else if (flush) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
      valid_c <= 1'b0;
    end else if (move) begin
      valid_a <= in_valid;
      valid_b <= valid_a;
      valid_c <= valid_b;
    end
  end

  // output: triangle (q0, q1, q2), then (q0, q2, q3)
  wire [ENDPOINT_W-1:0] end0 = {
    data_c[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+:2*SRC_WEIGHT_W],
    data_c[STOK_SOURCE_LSB+SRC_W0_LSB+:FP32_W],
    data_c[STOK_V0_LSB+FIX_Z_LSB+:DEPTH_W]
  };
  wire [ENDPOINT_W-1:0] end1_segment = {
    data_c[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+2*SRC_WEIGHT_W+:2*SRC_WEIGHT_W],
    data_c[STOK_SOURCE_LSB+SRC_W1_LSB+:FP32_W],
    data_c[STOK_V1_LSB+FIX_Z_LSB+:DEPTH_W]
  };
  wire [ENDPOINT_W-1:0] end1 = (kind_c == KIND_POINT) ? end0 : end1_segment;
  wire [FIX_W-1:0] corner1_x = second ? q2_x_c : q1_x_c;
  wire [FIX_W-1:0] corner1_y = second ? q2_y_c : q1_y_c;
  wire [FIX_W-1:0] corner2_x = second ? q3_x_c : q2_x_c;
  wire [FIX_W-1:0] corner2_y = second ? q3_y_c : q2_y_c;
  wire [ENDPOINT_W-1:0] corner2_end = second ? end0 : end1;

  reg [STOK_W-1:0] triangle;

  always @(*) begin
    triangle = data_c;
    triangle[STOK_V0_LSB+:VERTEX_W] = {end0[DEPTH_W-1:0], q0_y_c, q0_x_c};
    triangle[STOK_V1_LSB+:VERTEX_W] = {end1[DEPTH_W-1:0], corner1_y, corner1_x};
    triangle[STOK_V2_LSB+:VERTEX_W] = {corner2_end[DEPTH_W-1:0], corner2_y, corner2_x};
    triangle[STOK_SOURCE_LSB+SRC_W0_LSB+:FP32_W] = end0[DEPTH_W+:FP32_W];
    triangle[STOK_SOURCE_LSB+SRC_W1_LSB+:FP32_W] = end1[DEPTH_W+:FP32_W];
    triangle[STOK_SOURCE_LSB+SRC_W2_LSB+:FP32_W] = corner2_end[DEPTH_W+:FP32_W];
    triangle[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+:2*SRC_WEIGHT_W] = end0[ENDPOINT_W-1-:2*SRC_WEIGHT_W];
    triangle[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+2*SRC_WEIGHT_W+:2*SRC_WEIGHT_W] =
        end1[ENDPOINT_W-1-:2*SRC_WEIGHT_W];
    triangle[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+4*SRC_WEIGHT_W+:2*SRC_WEIGHT_W] =
        corner2_end[ENDPOINT_W-1-:2*SRC_WEIGHT_W];
    triangle[STOK_NO_CULL] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      second    <= 1'b0;
    end else if (flush) begin
      out_valid <= 1'b0;
      second    <= 1'b0;
    end else if (out_ready) begin
      out_valid <= valid_c;
      second    <= valid_c & expand_c & ~second;
    end
  end

  always @(posedge clk) begin
    if (out_ready && valid_c) begin
      out_data <= expand_c ? triangle : data_c;
    end
  end

endmodule
