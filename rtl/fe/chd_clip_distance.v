module chd_clip_distance (
    clk,
    in_const,
    in_select,
    in_x,
    in_y,
    in_z,
    in_w,
    scale_x,
    scale_y,
    offset_x,
    offset_y,
    band_limit,
    band_constants,
    operand_p,
    operand_a,
    operand_q,
    operand_b
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SIGN = FP32_W - 1;
  localparam CONSTANTS = 4;
  localparam [2:0] PLANE_WMIN = 3'd0;
  localparam [2:0] PLANE_NEAR = 3'd1;
  localparam [2:0] PLANE_FAR = 3'd2;
  localparam [2:0] PLANE_X_LOW = 3'd3;
  localparam [2:0] PLANE_X_HIGH = 3'd4;
  localparam [2:0] PLANE_Y_LOW = 3'd5;
  localparam [1:0] CONST_X_LOW = 2'd0;
  localparam [1:0] CONST_X_HIGH = 2'd1;
  localparam [1:0] CONST_Y_LOW = 2'd2;
  localparam [1:0] CONST_Y_HIGH = 2'd3;
  localparam [FP32_W-1:0] FP_ONE = 32'h3F800000;
  localparam [FP32_W-1:0] FP_MINUS_ONE = 32'hBF800000;
  localparam [FP32_W-1:0] FP_MINUS_ZERO = 32'h80000000;
  localparam [FP32_W-1:0] FP_MINUS_W_PLANE = 32'hB5800000;

  input wire clk;
  input wire in_const;
  input wire [2:0] in_select;
  input wire [FP32_W-1:0] in_x;
  input wire [FP32_W-1:0] in_y;
  input wire [FP32_W-1:0] in_z;
  input wire [FP32_W-1:0] in_w;
  input wire [FP32_W-1:0] scale_x;
  input wire [FP32_W-1:0] scale_y;
  input wire [FP32_W-1:0] offset_x;
  input wire [FP32_W-1:0] offset_y;
  input wire [FP32_W-1:0] band_limit;
  input wire [CONSTANTS*FP32_W-1:0] band_constants;
  output reg [FP32_W-1:0] operand_p;
  output reg [FP32_W-1:0] operand_a;
  output reg [FP32_W-1:0] operand_q;
  output reg [FP32_W-1:0] operand_b;

  function [FP32_W-1:0] negated;
    input [FP32_W-1:0] value;
    begin
      negated = {~value[SIGN], value[SIGN-1:0]};
    end
  endfunction

  wire [FP32_W-1:0] x_low = band_constants[CONST_X_LOW*FP32_W+:FP32_W];
  wire [FP32_W-1:0] x_high = band_constants[CONST_X_HIGH*FP32_W+:FP32_W];
  wire [FP32_W-1:0] y_low = band_constants[CONST_Y_LOW*FP32_W+:FP32_W];
  wire [FP32_W-1:0] y_high = band_constants[CONST_Y_HIGH*FP32_W+:FP32_W];

  // each result is fadd(fmul(p, a), fmul(q, b)), where the unit factors are exact

  always @(posedge clk) begin
    if (in_const) begin
      case (in_select[1:0])
        CONST_X_LOW: begin
          operand_p <= offset_x;
          operand_a <= FP_ONE;
          operand_q <= band_limit;
          operand_b <= FP_ONE;
        end
        CONST_X_HIGH: begin
          operand_p <= band_limit;
          operand_a <= FP_ONE;
          operand_q <= offset_x;
          operand_b <= FP_MINUS_ONE;
        end
        CONST_Y_LOW: begin
          operand_p <= offset_y;
          operand_a <= FP_ONE;
          operand_q <= band_limit;
          operand_b <= FP_ONE;
        end
        default: begin
          operand_p <= band_limit;
          operand_a <= FP_ONE;
          operand_q <= offset_y;
          operand_b <= FP_MINUS_ONE;
        end
      endcase
    end else begin
      case (in_select)
        PLANE_WMIN: begin
          operand_p <= in_w;
          operand_a <= FP_ONE;
          operand_q <= FP_ONE;
          operand_b <= FP_MINUS_W_PLANE;
        end
        PLANE_NEAR: begin
          operand_p <= in_z;
          operand_a <= FP_ONE;
          operand_q <= FP_ONE;
          operand_b <= FP_MINUS_ZERO;
        end
        PLANE_FAR: begin
          operand_p <= in_w;
          operand_a <= FP_ONE;
          operand_q <= in_z;
          operand_b <= FP_MINUS_ONE;
        end
        PLANE_X_LOW: begin
          operand_p <= in_x;
          operand_a <= scale_x;
          operand_q <= in_w;
          operand_b <= x_low;
        end
        PLANE_X_HIGH: begin
          operand_p <= in_x;
          operand_a <= negated(scale_x);
          operand_q <= in_w;
          operand_b <= x_high;
        end
        PLANE_Y_LOW: begin
          operand_p <= in_y;
          operand_a <= scale_y;
          operand_q <= in_w;
          operand_b <= y_low;
        end
        default: begin
          operand_p <= in_y;
          operand_a <= negated(scale_y);
          operand_q <= in_w;
          operand_b <= y_high;
        end
      endcase
    end
  end

endmodule
