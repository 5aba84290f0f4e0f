module chd_wb_beat (
    clk,
    rst_n,
    beat_valid,
    beat_ready,
    beat_buffer_index,
    beat_row,
    beat_depth,
    beat_index,
    beat_half,
    beat_bytes,
    beat_mode,
    beat_format,
    beat_first,
    beat_last,
    beat_addr,
    beat_len,
    beat_pass,
    beat_pass_buffer,
    staging_color,
    staging_depth,
    wb_awvalid,
    wb_awready,
    wb_awid,
    wb_awaddr,
    wb_awlen,
    wb_awsize,
    wb_awburst,
    wb_wvalid,
    wb_wready,
    wb_wdata,
    wb_wstrb,
    wb_wlast,
    wb_bvalid,
    wb_bready,
    wb_bid,
    wb_bresp,
    b_done_valid,
    b_done_buffer,
    beat_fault_valid,
    beat_fault_pass,
    beat_fault_addr,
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
  localparam STAGING = 2;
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
  localparam AW_W = 32 + 4 + 8 + 1;
  localparam B_W = 32 + 8 + 1;
  localparam B_DEPTH = 64;

  input wire clk;
  input wire rst_n;

  // beats from the sequencer
  input wire beat_valid;
  output wire beat_ready;
  input wire beat_buffer_index;
  input wire beat_row;
  input wire beat_depth;
  input wire [2:0] beat_index;
  input wire beat_half;
  input wire [8:0] beat_bytes;
  input wire [1:0] beat_mode;
  input wire [1:0] beat_format;
  input wire beat_first;
  input wire beat_last;
  input wire [31:0] beat_addr;
  input wire [3:0] beat_len;
  input wire [7:0] beat_pass;
  input wire beat_pass_buffer;
  input wire [STAGING*4*COLOR_QUAD_W-1:0] staging_color;
  input wire [STAGING*4*DEPTH_QUAD_W-1:0] staging_depth;

  // write requester
  output wire wb_awvalid;
  input wire wb_awready;
  output wire [1:0] wb_awid;
  output wire [31:0] wb_awaddr;
  output wire [7:0] wb_awlen;
  output wire [2:0] wb_awsize;
  output wire [1:0] wb_awburst;
  output reg wb_wvalid;
  input wire wb_wready;
  output reg [255:0] wb_wdata;
  output reg [31:0] wb_wstrb;
  output reg wb_wlast;
  input wire wb_bvalid;
  output wire wb_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  // one id, so the response id carries nothing, and bit 1 of the response
  // marks both SLVERR and DECERR
  input wire [1:0] wb_bid;
  input wire [1:0] wb_bresp;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire b_done_valid;
  output wire b_done_buffer;
  output reg beat_fault_valid;
  output reg [7:0] beat_fault_pass;
  output reg [31:0] beat_fault_addr;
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

  // write pipeline, stalled as a whole when the output waits
  wire out_free = ~wb_wvalid | wb_wready;
  reg [STAGES-1:0] stage_valid;
  reg [STAGES-1:0] stage_first;
  reg [STAGES-1:0] stage_last;
  reg [31:0] stage_addr[0:STAGES-1];
  reg [3:0] stage_len[0:STAGES-1];
  reg [7:0] stage_pass[0:STAGES-1];
  reg [STAGES-1:0] stage_buffer;
  reg [1:0] stage_mode[0:STAGES-1];
  reg [31:0] stage_strobe[0:STAGES-1];
  reg [255:0] stage_data[0:STAGES-1];
  reg [1:0] a_format;
  reg a_half;
  reg [RESOLVE_W-1:0] a_resolve;
  wire aw_push_ready;
  wire entering_first = stage_valid[STAGES-1] & stage_first[STAGES-1];
  wire en = out_free & ~(entering_first & ~aw_push_ready);

  assign beat_ready = en;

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
      stage_valid <= {STAGES{1'b0}};
    end else if (en) begin
      stage_valid <= {stage_valid[STAGES-2:0], beat_valid};
    end
  end

  always @(posedge clk) begin : stage_shift
    integer i;
    if (en) begin
      stage_first <= {stage_first[STAGES-2:0], beat_first};
      stage_last <= {stage_last[STAGES-2:0], beat_last};
      stage_buffer <= {stage_buffer[STAGES-2:0], beat_pass_buffer};
      stage_addr[0] <= beat_addr;
      stage_len[0] <= beat_len;
      stage_pass[0] <= beat_pass;
      stage_mode[0] <= beat_mode;
      stage_strobe[0] <= strobe;
      stage_data[0] <= direct;
      a_format <= beat_format;
      a_half <= beat_half;
      a_resolve <= resolve_in;
      for (i = 1; i < STAGES; i = i + 1) begin
        stage_addr[i]   <= stage_addr[i-1];
        stage_len[i]    <= stage_len[i-1];
        stage_pass[i]   <= stage_pass[i-1];
        stage_mode[i]   <= stage_mode[i-1];
        stage_strobe[i] <= stage_strobe[i-1];
        stage_data[i]   <= stage_data[i-1];
      end
      if (stage_mode[0] == MODE_RESOLVE) begin
        stage_data[1] <= integer_beat;
      end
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
            .en(en),
            .samples(channel_samples),
            .y(half_beat[64*PIXEL+16*CHANNEL+:16])
        );
      end
    end else begin : g_no_half
      assign half_beat = 256'd0;
    end
  endgenerate

  // output register and the burst's address
  wire aw_pop_valid;
  wire [AW_W-1:0] aw_pop;
  wire b_push_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_wvalid <= 1'b0;
    end else if (en) begin
      wb_wvalid <= stage_valid[STAGES-1];
    end else if (wb_wready) begin
      wb_wvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      wb_wdata <= (stage_mode[STAGES-1] == MODE_HALF_RESOLVE) ? half_beat : stage_data[STAGES-1];
      wb_wstrb <= stage_strobe[STAGES-1];
      wb_wlast <= stage_last[STAGES-1];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(AW_W),
      .DEPTH(4)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(en & entering_first),
      .push_ready(aw_push_ready),
      .push_data({
        stage_addr[STAGES-1], stage_len[STAGES-1], stage_pass[STAGES-1], stage_buffer[STAGES-1]
      }),
      .pop_valid(aw_pop_valid),
      .pop_ready(wb_awready & b_push_ready),
      .pop_data(aw_pop),
      .level()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign wb_awvalid = aw_pop_valid & b_push_ready;
  assign wb_awid = 2'd0;
  assign wb_awaddr = aw_pop[AW_W-1-:32];
  assign wb_awlen = {4'd0, aw_pop[9+:4]};
  assign wb_awsize = AXI_SIZE_32B;
  assign wb_awburst = AXI_BURST_INCR;

  // bursts awaiting their response, in order
  wire b_pop_valid;
  wire [B_W-1:0] b_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_DEPTH)
  ) u_b_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(wb_awvalid & wb_awready),
      .push_ready(b_push_ready),
      .push_data({aw_pop[AW_W-1-:32], aw_pop[8:1], aw_pop[0]}),
      .pop_valid(b_pop_valid),
      .pop_ready(wb_bvalid & wb_bready),
      .pop_data(b_pop),
      .level()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // no ready while in reset
  reg out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign wb_bready = out_of_reset;
  assign b_done_valid = wb_bvalid & wb_bready;
  assign b_done_buffer = b_pop[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_fault_valid <= 1'b0;
    end else begin
      beat_fault_valid <= wb_bvalid & wb_bready & wb_bresp[1];
    end
  end

  always @(posedge clk) begin
    beat_fault_pass <= b_pop[8:1];
    beat_fault_addr <= b_pop[B_W-1-:32];
  end

  assign beat_quiet = ~|stage_valid & ~wb_wvalid & ~aw_pop_valid & ~b_pop_valid;

endmodule
