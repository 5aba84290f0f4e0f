module chd_wb_beat (
    clk,
    rst_n,
    beat_valid,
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
  localparam QUAD_ROW_QUADS = 4;
  localparam ROW_PIXELS = 8;
  localparam ROW_SAMPLES = ROW_PIXELS * SAMPLES;
  localparam COLOR_ROW_W = ROW_SAMPLES * 64;
  localparam DEPTH_ROW_W = ROW_SAMPLES * 32;
  localparam COLOR_HALF_W = COLOR_QUAD_W / 2;
  localparam DEPTH_HALF_W = DEPTH_QUAD_W / 2;
  localparam ROW_BYTES_W = 2048;
  localparam WINDOWS = ROW_BYTES_W / 256;
  localparam RESOLVE_W = 1024;
  localparam LANES_FP = 16;
  localparam STAGES = HP_TO_FP32_LATENCY + 2 * FP_ADD_LATENCY + HP_FROM_FP32_LATENCY;
  localparam [1:0] MODE_RESOLVE = 2'd1;
  localparam [1:0] MODE_HALF_RESOLVE = 2'd2;
  localparam RAM_ADDR_W = 7;
  localparam SIDE_W = RAM_ADDR_W + 3 + 1 + 9 + 256;
  localparam SIDE_DEPTH = 16;

  input wire clk;
  input wire rst_n;

  // beats from the sequencer, with the staged quad row they read
  input wire beat_valid;
  input wire beat_row;
  input wire beat_depth;
  input wire [2:0] beat_index;
  input wire beat_half;
  input wire [8:0] beat_bytes;
  input wire [1:0] beat_mode;
  input wire [1:0] beat_format;
  input wire [RAM_ADDR_W-1:0] beat_ram_addr;
  input wire beat_commit;
  input wire [QUAD_ROW_QUADS*COLOR_QUAD_W-1:0] staging_color;
  input wire [QUAD_ROW_QUADS*DEPTH_QUAD_W-1:0] staging_depth;

  // store buffer writes
  output reg ram_wr_valid;
  output reg [RAM_ADDR_W-1:0] ram_wr_addr;
  output reg [255:0] ram_wr_data;
  output reg [31:0] ram_wr_mask;
  output wire commit_valid;
  output wire beat_quiet;

  genvar g;
  genvar k;

  // pixel row of the quad row; a quad holds its upper pixel pair first
  wire [COLOR_ROW_W-1:0] staging_color_row;
  wire [DEPTH_ROW_W-1:0] staging_depth_row;

  generate
    for (g = 0; g < QUAD_ROW_QUADS; g = g + 1) begin : g_quad
      wire [COLOR_QUAD_W-1:0] color_quad = staging_color[g*COLOR_QUAD_W+:COLOR_QUAD_W];
      wire [DEPTH_QUAD_W-1:0] depth_quad = staging_depth[g*DEPTH_QUAD_W+:DEPTH_QUAD_W];

      assign staging_color_row[g*COLOR_HALF_W+:COLOR_HALF_W] = beat_row ?
          color_quad[COLOR_HALF_W+:COLOR_HALF_W] : color_quad[0+:COLOR_HALF_W];
      assign staging_depth_row[g*DEPTH_HALF_W+:DEPTH_HALF_W] = beat_row ?
          depth_quad[DEPTH_HALF_W+:DEPTH_HALF_W] : depth_quad[0+:DEPTH_HALF_W];
    end
  endgenerate

  // The staging RAMs are read at the sequencer's next pointer, and synthesis
  // folds their read registers into the pointer, so the pixel row is
  // registered once here, ahead of the resolve and the side queue. A depth
  // row uses the lower part of the register only.
  reg pick_valid;
  reg pick_commit;
  reg pick_depth;
  reg [2:0] pick_index;
  reg pick_half;
  reg [8:0] pick_bytes;
  reg [1:0] pick_mode;
  reg [1:0] pick_format;
  reg [RAM_ADDR_W-1:0] pick_ram_addr;
  reg [COLOR_ROW_W-1:0] pick_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid  <= 1'b0;
      pick_commit <= 1'b0;
    end else begin
      pick_valid  <= beat_valid;
      pick_commit <= beat_valid & beat_commit;
    end
  end

  always @(posedge clk) begin
    pick_depth <= beat_depth;
    pick_index <= beat_index;
    pick_half <= beat_half;
    pick_bytes <= beat_bytes;
    pick_mode <= beat_mode;
    pick_format <= beat_format;
    pick_ram_addr <= beat_ram_addr;
    pick_row[COLOR_ROW_W-1:DEPTH_ROW_W] <= staging_color_row[COLOR_ROW_W-1:DEPTH_ROW_W];
    pick_row[DEPTH_ROW_W-1:0] <= beat_depth ? staging_depth_row :
        staging_color_row[DEPTH_ROW_W-1:0];
  end

  wire [COLOR_ROW_W-1:0] color_row = pick_row;
  wire [DEPTH_ROW_W-1:0] depth_row = pick_row[DEPTH_ROW_W-1:0];

  // samples packed to the surface's bytes
  wire [ROW_SAMPLES*32-1:0] packed_word;
  wire [ROW_SAMPLES*16-1:0] packed_half;

  generate
    for (g = 0; g < ROW_SAMPLES; g = g + 1) begin : g_pack
      assign packed_word[32*g+:32] = color_row[64*g+:32];
      assign packed_half[16*g+:16] = color_row[64*g+:16];
    end
  endgenerate

  reg [ROW_BYTES_W-1:0] row_bytes;

  always @(*) begin
    row_bytes = {ROW_BYTES_W{1'b0}};
    if (pick_depth) begin
      row_bytes[DEPTH_ROW_W-1:0] = depth_row;
    end else if (pick_format == FMT_RGBA8) begin
      row_bytes[ROW_SAMPLES*32-1:0] = packed_word;
    end else if (pick_format == FMT_RGB565) begin
      row_bytes[ROW_SAMPLES*16-1:0] = packed_half;
    end else begin
      row_bytes[COLOR_ROW_W-1:0] = color_row;
    end
  end

  // beat window of the row; a 16-byte row sits in the upper half when its
  // address is 16 bytes into the beat
  reg [255:0] direct;

  always @(*) begin
    case (pick_index)
      3'd0: direct = row_bytes[0*256+:256];
      3'd1: direct = row_bytes[1*256+:256];
      3'd2: direct = row_bytes[2*256+:256];
      3'd3: direct = row_bytes[3*256+:256];
      3'd4: direct = row_bytes[4*256+:256];
      3'd5: direct = row_bytes[5*256+:256];
      3'd6: direct = row_bytes[6*256+:256];
      default: direct = row_bytes[(WINDOWS-1)*256+:256];
    endcase
    if (pick_half) begin
      direct = {row_bytes[127:0], 128'd0};
    end
  end

  // resolve operands: four pixels of fp16 samples, or eight of unorm ones
  // packed to 32 bits
  wire [RESOLVE_W-1:0] resolve_in;

  generate
    if (SAMPLES > 1) begin : g_resolve_in
      wire [RESOLVE_W-1:0] half_pixels = pick_index[0] ?
          color_row[RESOLVE_W+:RESOLVE_W] : color_row[0+:RESOLVE_W];

      assign resolve_in = (pick_mode == MODE_HALF_RESOLVE) ? half_pixels : packed_word;
    end else begin : g_no_resolve_in
      assign resolve_in = {RESOLVE_W{1'b0}};
    end
  endgenerate

  // integer resolve of eight pixels, (c0 + c1 + c2 + c3 + 2) >> 2 per channel
  wire [255:0] rgba8_beat;
  wire [127:0] rgb565_beat;

  // the two low bits of every sum are dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  generate
    for (g = 0; g < ROW_PIXELS; g = g + 1) begin : g_integer
      wire [31:0] sample0 = resolve_in[(g*4+0)*32+:32];
      wire [31:0] sample1 = resolve_in[(g*4+1)*32+:32];
      wire [31:0] sample2 = resolve_in[(g*4+2)*32+:32];
      wire [31:0] sample3 = resolve_in[(g*4+3)*32+:32];

      for (k = 0; k < 4; k = k + 1) begin : g_channel
        wire [9:0] sum = 10'd2 + {2'd0, sample0[8*k+:8]} + {2'd0, sample1[8*k+:8]} +
            {2'd0, sample2[8*k+:8]} + {2'd0, sample3[8*k+:8]};
        assign rgba8_beat[32*g+8*k+:8] = sum[9:2];
      end

      wire [6:0] red = 7'd2 + {2'd0, sample0[15:11]} + {2'd0, sample1[15:11]} +
          {2'd0, sample2[15:11]} + {2'd0, sample3[15:11]};
      wire [7:0] green = 8'd2 + {2'd0, sample0[10:5]} + {2'd0, sample1[10:5]} +
          {2'd0, sample2[10:5]} + {2'd0, sample3[10:5]};
      wire [6:0] blue = 7'd2 + {2'd0, sample0[4:0]} + {2'd0, sample1[4:0]} +
          {2'd0, sample2[4:0]} + {2'd0, sample3[4:0]};
      assign rgb565_beat[16*g+:16] = {red[6:2], green[7:2], blue[6:2]};
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

  wire [255:0] integer_beat = (pick_format == FMT_RGBA8) ? rgba8_beat :
      (pick_format == FMT_RGB565 && pick_half) ? {rgb565_beat, 128'd0} : {128'd0, rgb565_beat};
  wire [255:0] beat_data = (pick_mode == MODE_RESOLVE) ? integer_beat : direct;

  // Only valid, commit and the fp16 flag run beside the resolve lanes. The
  // beat's address, strobe fields and direct data wait in a side queue and
  // leave it when the beat reaches the end, STAGES clocks later, which is
  // well past the queue's two-clock read.
  reg [STAGES-1:0] stage_valid;
  reg [STAGES-1:0] stage_commit;
  reg [STAGES-1:0] stage_half;
  wire [SIDE_W-1:0] side;

  // read only by the checker, as at most STAGES beats are ever queued
  /* verilator lint_off UNUSEDSIGNAL */
  wire side_push_ready;
  wire side_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid  <= {STAGES{1'b0}};
      stage_commit <= {STAGES{1'b0}};
    end else begin
      stage_valid  <= {stage_valid[STAGES-2:0], pick_valid};
      stage_commit <= {stage_commit[STAGES-2:0], pick_commit};
    end
  end

  always @(posedge clk) begin
    stage_half <= {stage_half[STAGES-2:0], pick_mode == MODE_HALF_RESOLVE};
  end

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo_ram #(
      .WIDTH(SIDE_W),
      .DEPTH(SIDE_DEPTH)
  ) u_side (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(pick_valid),
      .push_ready(side_push_ready),
      .push_data({pick_ram_addr, pick_index, pick_half, pick_bytes, beat_data}),
      .pop_valid(side_valid),
      .pop_ready(stage_valid[STAGES-1]),
      .pop_data(side),
      .level()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // fp16 resolve of four pixels, latency STAGES
  wire [255:0] half_beat;

  generate
    if (SAMPLES > 1) begin : g_half
      for (g = 0; g < LANES_FP; g = g + 1) begin : g_lane
        localparam PIXEL = g / 4;
        localparam CHANNEL = g % 4;
        wire [63:0] channel_samples;

        for (k = 0; k < 4; k = k + 1) begin : g_sample
          assign channel_samples[16*k+:16] = resolve_in[(PIXEL*4+k)*64+16*CHANNEL+:16];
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
  wire [RAM_ADDR_W-1:0] last_ram_addr = side[SIDE_W-1-:RAM_ADDR_W];
  wire [2:0] last_index = side[256+9+1+:3];
  wire last_half = side[256+9];
  wire [8:0] last_bytes = side[256+:9];
  wire [255:0] last_data = side[255:0];
  wire [31:0] last_strobe;

  generate
    for (g = 0; g < 32; g = g + 1) begin : g_strobe
      localparam [4:0] LANE = g;
      wire [8:0] offset = {1'b0, last_index, LANE};
      wire [2:0] index_back = last_index - {2'd0, ~LANE[4]};
      wire [8:0] half_offset = {1'b0, index_back, ~LANE[4], LANE[3:0]};
      wire half_in = (LANE[4] | (last_index != 3'd0)) & (half_offset < last_bytes);

      assign last_strobe[g] = last_half ? half_in : (offset < last_bytes);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_valid <= 1'b0;
    end else begin
      ram_wr_valid <= stage_valid[STAGES-1];
    end
  end

  // The commit leaves from the last resolve stage, a clock ahead of its
  // write. The drain reads a burst's first beat two clocks after it takes
  // the burst at the earliest, by which time the last write has landed.
  assign commit_valid = stage_commit[STAGES-1];

  always @(posedge clk) begin
    ram_wr_addr <= last_ram_addr;
    ram_wr_data <= stage_half[STAGES-1] ? half_beat : last_data;
    ram_wr_mask <= last_strobe;
  end

  assign beat_quiet = ~pick_valid & ~|stage_valid & ~ram_wr_valid;

endmodule
