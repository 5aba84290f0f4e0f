module chd_wb_store_job (
    clk,
    rst_n,
    store_valid,
    store_ready,
    store_job,
    job_valid,
    job_take,
    job,
    job_rows_m1,
    job_color_a0,
    job_color_a1,
    job_depth_a0,
    job_depth_a1,
    job_tile_a0,
    job_tile_a1,
    job_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  `include "chd_wb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BX_W = PIXEL_BLOCK_W / 2;

  input wire clk;
  input wire rst_n;

  // block store jobs
  input wire store_valid;
  output wire store_ready;
  input wire [JOB_W-1:0] store_job;

  // the job with the addresses of its first two pixel rows
  output reg job_valid;
  input wire job_take;
  output reg [JOB_W-1:0] job;
  output wire [1:0] job_rows_m1;
  output reg [31:0] job_color_a0;
  output reg [31:0] job_color_a1;
  output reg [31:0] job_depth_a0;
  output reg [31:0] job_depth_a1;
  output reg [31:0] job_tile_a0;
  output reg [31:0] job_tile_a1;
  output wire job_quiet;

  reg s1_valid;
  reg [JOB_W-1:0] s1_job;
  reg [21:0] s1_color_row0;
  reg [21:0] s1_color_row1;
  reg [21:0] s1_depth_row0;
  reg [21:0] s1_depth_row1;
  reg [31:0] s1_color_column;
  reg [31:0] s1_depth_column;
  wire s2_move = job_valid & job_take;
  wire s1_move = s1_valid & (~job_valid | s2_move);
  wire [16:0] color_pitch = store_job[J_COLOR_PITCH+:17];
  wire [16:0] depth_pitch = store_job[J_DEPTH_PITCH+:17];
  wire [2:0] color_log2 = store_job[J_COLOR_LOG2+:3];
  wire [2:0] depth_log2 = store_job[J_DEPTH_LOG2+:3];
  wire [BX_W-1:0] in_bx = store_job[J_BLOCK+:BX_W];
  wire [BX_W-1:0] in_by = store_job[J_BLOCK+BX_W+:BX_W];
  wire [4:0] row_first;
  wire [9:0] color_x = {{(10 - BX_W) {1'b0}}, in_bx} << ({1'b0, color_log2} + 4'd3);
  wire [9:0] depth_x = {{(10 - BX_W) {1'b0}}, in_bx} << ({1'b0, depth_log2} + 4'd3);

  generate
    if (BX_W == 2) begin : g_row_wide
      assign row_first = {in_by, 3'b000};
    end else begin : g_row_narrow
      assign row_first = {1'b0, in_by, 3'b000};
    end
  endgenerate

  // ready comes from the first stage's register alone, because wb_blocks picks
  // its next store after it in the same cycle. A job every other cycle is
  // ample, as every block's store takes longer.
  assign store_ready = ~s1_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      job_valid <= 1'b0;
    end else begin
      if (store_valid && store_ready) begin
        s1_valid <= 1'b1;
      end else if (s1_move) begin
        s1_valid <= 1'b0;
      end
      if (s1_move) begin
        job_valid <= 1'b1;
      end else if (s2_move) begin
        job_valid <= 1'b0;
      end
    end
  end

  // row offsets beside the block's column address, then their sums
  always @(posedge clk) begin
    if (store_valid && store_ready) begin
      s1_job <= store_job;
      s1_color_row0 <= {17'd0, row_first} * {5'd0, color_pitch};
      s1_color_row1 <= {17'd0, row_first + 5'd1} * {5'd0, color_pitch};
      s1_depth_row0 <= {17'd0, row_first} * {5'd0, depth_pitch};
      s1_depth_row1 <= {17'd0, row_first + 5'd1} * {5'd0, depth_pitch};
      s1_color_column <= store_job[J_COLOR_ADDR+:32] + {22'd0, color_x};
      s1_depth_column <= store_job[J_DEPTH_ADDR+:32] + {22'd0, depth_x};
    end
    if (s1_move) begin
      job <= s1_job;
      job_color_a0 <= s1_color_column + {10'd0, s1_color_row0};
      job_color_a1 <= s1_color_column + {10'd0, s1_color_row1};
      job_depth_a0 <= s1_depth_column + {10'd0, s1_depth_row0};
      job_depth_a1 <= s1_depth_column + {10'd0, s1_depth_row1};
      job_tile_a0 <= s1_job[J_COLOR_ADDR+:32] + {10'd0, s1_color_row0};
      job_tile_a1 <= s1_job[J_COLOR_ADDR+:32] + {10'd0, s1_color_row1};
    end
  end

  // quad rows of the block minus one, (ny - 1) / 2 for ny of 1 to 8
  assign job_rows_m1 = job[J_NY+1+:2] - {1'b0, ~job[J_NY]};

  assign job_quiet   = ~s1_valid & ~job_valid;

endmodule
