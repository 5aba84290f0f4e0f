module chd_wb_beat (
    clk,
    rst_n,
    beat_valid,
    beat_buffer_index,
    beat_row,
    beat_depth,
    beat_index,
    beat_half,
    beat_bytes,
    beat_mode,
    beat_format,
    beat_ram_addr,
    beat_commit,
    staging_color,
    staging_depth,
    ram_wr_valid,
    ram_wr_addr,
    ram_wr_data,
    ram_wr_mask,
    commit_valid,
    beat_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COLOR_QUAD_W = QUAD_SAMPLES * 64;
  localparam DEPTH_QUAD_W = QUAD_SAMPLES * 32;
  localparam STAGING = 4;
  localparam STAGING_W = 2;
  localparam ROW_PIXELS = 8;
  localparam ROW_SAMPLES = ROW_PIXELS * SAMPLES;
  localparam COLOR_ROW_W = ROW_SAMPLES * 64;
  localparam ROW_BYTES_W = 2048;
  localparam DEPTH_ROW_W = ROW_SAMPLES * 32;
  localparam RESOLVE_W = 1024;
  localparam LANES_FP = 16;
  localparam RESOLVE_LATENCY = HP_TO_FP32_LATENCY + 2 * FP_ADD_LATENCY + HP_FROM_FP32_LATENCY;
  localparam STAGES = RESOLVE_LATENCY + 1;
  localparam [1:0] MODE_RESOLVE = 2'd1;
  localparam [1:0] MODE_HALF_RESOLVE = 2'd2;
  localparam RAM_ADDR_W = 7;

  input wire clk;
  input wire rst_n;

  // beats from the sequencer
  input wire beat_valid;
  input wire [STAGING_W-1:0] beat_buffer_index;
  input wire beat_row;
  input wire beat_depth;
  input wire [2:0] beat_index;
  input wire beat_half;
  input wire [8:0] beat_bytes;
  input wire [1:0] beat_mode;
  input wire [1:0] beat_format;
  input wire [RAM_ADDR_W-1:0] beat_ram_addr;
  input wire beat_commit;
  input wire [STAGING*4*COLOR_QUAD_W-1:0] staging_color;
  input wire [STAGING*4*DEPTH_QUAD_W-1:0] staging_depth;

  // store buffer writes
  output reg ram_wr_valid;
  output reg [RAM_ADDR_W-1:0] ram_wr_addr;
  output reg [255:0] ram_wr_data;
  output reg [31:0] ram_wr_mask;
  output reg commit_valid;
  output wire beat_quiet;

  genvar g;
  genvar k;

  // one pixel row of the quad row, as samples
  reg [COLOR_ROW_W-1:0] color_row;
  reg [DEPTH_ROW_W-1:0] depth_row;

  always @(*) begin : row_gather
    integer i;
    integer s;
    for (i = 0; i < ROW_PIXELS; i = i + 1) begin
      for (s = 0; s < SAMPLES; s = s + 1) begin
        color_row[(i*SAMPLES+s)*64+:64] = staging_color[
            (beat_buffer_index*4+i/2)*COLOR_QUAD_W+((2*beat_row+i%2)*SAMPLES+s)*64+:64];
        depth_row[(i*SAMPLES+s)*32+:32] = staging_depth[
            (beat_buffer_index*4+i/2)*DEPTH_QUAD_W+((2*beat_row+i%2)*SAMPLES+s)*32+:32];
      end
    end
  end

  // the row as bytes in the surface's sample format
  reg [ROW_BYTES_W-1:0] row_bytes;

  always @(*) begin : row_format
    integer i;
    row_bytes = {ROW_BYTES_W{1'b0}};
    for (i = 0; i < ROW_SAMPLES; i = i + 1) begin
      if (beat_depth) begin
        row_bytes[32*i+:32] = depth_row[32*i+:32];
      end else if (beat_format == FMT_RGBA8) begin
        row_bytes[32*i+:32] = color_row[64*i+:32];
      end else if (beat_format == FMT_RGB565) begin
        row_bytes[16*i+:16] = color_row[64*i+:16];
      end else begin
        row_bytes[64*i+:64] = color_row[64*i+:64];
      end
    end
  end

  // beat window of the row; a 16-byte row sits in the upper half when its
  // address is 16 bytes into the beat
  reg [255:0] direct;
  reg [31:0] strobe;
  wire [RESOLVE_W-1:0] resolve_in;
  integer offset;

  always @(*) begin : beat_window
    integer i;
    direct = row_bytes[256*beat_index+:256];
    if (beat_half) begin
      direct = {row_bytes[127:0], 128'd0};
    end
    for (i = 0; i < 32; i = i + 1) begin
      offset = 32 * beat_index + i - (beat_half ? 16 : 0);
      strobe[i] = (offset >= 0) && (offset < beat_bytes);
    end
  end

  // resolve operands: four pixels of fp16 samples, or eight of unorm ones
  generate
    if (SAMPLES > 1) begin : g_resolve_in
      reg [RESOLVE_W-1:0] operands;
      integer p;
      integer q;

      always @(*) begin
        operands = {RESOLVE_W{1'b0}};
        p = 0;
        q = 0;
        if (beat_mode == MODE_HALF_RESOLVE) begin
          operands = color_row[RESOLVE_W*beat_index[0]+:RESOLVE_W];
        end else begin
          for (p = 0; p < ROW_PIXELS; p = p + 1) begin
            for (q = 0; q < SAMPLES; q = q + 1) begin
              operands[(p*4+q)*32+:32] = color_row[(p*SAMPLES+q)*64+:32];
            end
          end
        end
      end

      assign resolve_in = operands;
    end else begin : g_no_resolve_in
      assign resolve_in = {RESOLVE_W{1'b0}};
    end
  endgenerate

  // format and resolve pipeline; the store buffer takes a beat every clock,
  // so it never stalls
  reg [STAGES-1:0] stage_valid;
  reg [STAGES-1:0] stage_commit;
  reg [RAM_ADDR_W-1:0] stage_ram_addr[0:STAGES-1];
  reg [1:0] stage_mode[0:STAGES-1];
  reg [31:0] stage_strobe[0:STAGES-1];
  reg [255:0] stage_data[0:STAGES-1];
  reg [1:0] a_format;
  reg a_half;
  reg [RESOLVE_W-1:0] a_resolve;

  // integer resolve of eight pixels: (c0 + c1 + c2 + c3 + 2) >> 2 per channel
  reg [255:0] integer_beat;
  reg [  9:0] sum;

  always @(*) begin : integer_resolve
    integer i;
    integer c;
    integer s;
    integer_beat = 256'd0;
    c = 0;
    s = 0;
    for (i = 0; i < ROW_PIXELS; i = i + 1) begin
      if (a_format == FMT_RGBA8) begin
        for (c = 0; c < 4; c = c + 1) begin
          sum = 10'd2;
          for (s = 0; s < 4; s = s + 1) begin
            sum = sum + {2'd0, a_resolve[(i*4+s)*32+8*c+:8]};
          end
          integer_beat[32*i+8*c+:8] = sum[9:2];
        end
      end else begin
        sum = 10'd2;
        for (s = 0; s < 4; s = s + 1) begin
          sum = sum + {5'd0, a_resolve[(i*4+s)*32+11+:5]};
        end
        integer_beat[16*i+11+:5] = sum[6:2];
        sum = 10'd2;
        for (s = 0; s < 4; s = s + 1) begin
          sum = sum + {4'd0, a_resolve[(i*4+s)*32+5+:6]};
        end
        integer_beat[16*i+5+:6] = sum[7:2];
        sum = 10'd2;
        for (s = 0; s < 4; s = s + 1) begin
          sum = sum + {5'd0, a_resolve[(i*4+s)*32+:5]};
        end
        integer_beat[16*i+:5] = sum[6:2];
      end
    end
    if (a_format == FMT_RGB565 && a_half) begin
      integer_beat = {integer_beat[127:0], 128'd0};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid  <= {STAGES{1'b0}};
      stage_commit <= {STAGES{1'b0}};
    end else begin
      stage_valid  <= {stage_valid[STAGES-2:0], beat_valid};
      stage_commit <= {stage_commit[STAGES-2:0], beat_valid & beat_commit};
    end
  end

  always @(posedge clk) begin : stage_shift
    integer i;
    stage_ram_addr[0] <= beat_ram_addr;
    stage_mode[0] <= beat_mode;
    stage_strobe[0] <= strobe;
    stage_data[0] <= direct;
    a_format <= beat_format;
    a_half <= beat_half;
    a_resolve <= resolve_in;
    for (i = 1; i < STAGES; i = i + 1) begin
      stage_ram_addr[i] <= stage_ram_addr[i-1];
      stage_mode[i] <= stage_mode[i-1];
      stage_strobe[i] <= stage_strobe[i-1];
      stage_data[i] <= stage_data[i-1];
    end
    if (stage_mode[0] == MODE_RESOLVE) begin
      stage_data[1] <= integer_beat;
    end
  end

  // fp16 resolve of four pixels, latency 11 from stage 0
  wire [255:0] half_beat;

  generate
    if (SAMPLES > 1) begin : g_half
      for (g = 0; g < LANES_FP; g = g + 1) begin : g_lane
        localparam PIXEL = g / 4;
        localparam CHANNEL = g % 4;
        wire [63:0] channel_samples;

        for (k = 0; k < 4; k = k + 1) begin : g_sample
          assign channel_samples[16*k+:16] = a_resolve[(PIXEL*4+k)*64+16*CHANNEL+:16];
        end

        chd_wb_resolve u_resolve (
            .clk(clk),
            .en(1'b1),
            .samples(channel_samples),
            .y(half_beat[64*PIXEL+16*CHANNEL+:16])
        );
      end
    end else begin : g_no_half
      assign half_beat = 256'd0;
    end
  endgenerate

  // store buffer write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_valid <= 1'b0;
      commit_valid <= 1'b0;
    end else begin
      ram_wr_valid <= stage_valid[STAGES-1];
      commit_valid <= stage_commit[STAGES-1];
    end
  end

  always @(posedge clk) begin
    ram_wr_addr <= stage_ram_addr[STAGES-1];
    ram_wr_data <= (stage_mode[STAGES-1] == MODE_HALF_RESOLVE) ? half_beat : stage_data[STAGES-1];
    ram_wr_mask <= stage_strobe[STAGES-1];
  end

  assign beat_quiet = ~|stage_valid & ~ram_wr_valid;

endmodule
