module chd_blend (
    clk,
    rst_n,
    zs_blend_valid,
    blend_ready,
    zs_blend_set,
    zs_blend_quad_x,
    zs_blend_quad_y,
    zs_blend_coverage,
    zs_blend_color,
    zs_blend_state,
    zs_blend_blend_const,
    wb_blend_ctx_valid,
    wb_blend_ctx_set,
    wb_blend_ctx_slot,
    wb_blend_ctx_format,
    wb_blend_ctx_clear,
    wb_blend_clear_valid,
    wb_blend_clear_set,
    wb_blend_clear_block,
    wb_blend_clear_slot,
    wb_blend_clear_load,
    wb_blend_rd_valid,
    blend_wb_rd_ready,
    wb_blend_rd_set,
    wb_blend_rd_quad_x,
    wb_blend_rd_quad_y,
    blend_wb_rd_valid,
    blend_wb_rd_data,
    wb_blend_wr_valid,
    blend_wb_wr_ready,
    wb_blend_wr_set,
    wb_blend_wr_quad_x,
    wb_blend_wr_quad_y,
    wb_blend_wr_data,
    wb_blend_wr_mask,
    blend_wb_wr_done,
    blend_block_idle,
    blend_quiet,
    blend_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COLOR_SAMPLE_W = 64;
  localparam BLEND_QUAD_W = QUAD_SAMPLES * COLOR_SAMPLE_W;
  localparam BANKS = 2;
  localparam SET_BLOCKS = 2 * PIXEL_BLOCKS;
  localparam SET_BLOCK_W = PIXEL_BLOCK_W + 1;
  localparam CONSTANT_W = 64;
  localparam STATE_W = SR_USED_W - SR_BLEND_EN;
  localparam PAYLOAD_W = QUAD_COVERAGE_W + QUAD_COLOR_W + STATE_W + CONSTANT_W;
  localparam QUAD_W = 1 + 2 * QUAD_COORD_W + PAYLOAD_W;
  localparam RD_W = 1 + 2 * QUAD_COORD_W;
  localparam WINDOW = 4;
  localparam WORD_W = 2 * QUAD_COORD_W;

  input wire clk;
  input wire rst_n;

  // retired quads from zs
  input wire [LANES-1:0] zs_blend_valid;
  output wire [LANES-1:0] blend_ready;
  input wire [LANES-1:0] zs_blend_set;
  input wire [LANES*QUAD_COORD_W-1:0] zs_blend_quad_x;
  input wire [LANES*QUAD_COORD_W-1:0] zs_blend_quad_y;
  input wire [LANES*QUAD_COVERAGE_W-1:0] zs_blend_coverage;
  input wire [LANES*QUAD_COLOR_W-1:0] zs_blend_color;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LANES*SR_USED_W-1:0] zs_blend_state;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANES*CONSTANT_W-1:0] zs_blend_blend_const;

  // tile context of a set and slot
  input wire wb_blend_ctx_valid;
  input wire wb_blend_ctx_set;
  input wire wb_blend_ctx_slot;
  input wire [1:0] wb_blend_ctx_format;
  input wire [COLOR_SAMPLE_W-1:0] wb_blend_ctx_clear;

  // block preparation
  input wire wb_blend_clear_valid;
  input wire wb_blend_clear_set;
  input wire [PIXEL_BLOCK_W-1:0] wb_blend_clear_block;
  input wire wb_blend_clear_slot;
  input wire wb_blend_clear_load;

  // store reads and load writes, one port per bank, with a load ready per
  // bank and set
  input wire [BANKS-1:0] wb_blend_rd_valid;
  output wire [BANKS-1:0] blend_wb_rd_ready;
  input wire [BANKS-1:0] wb_blend_rd_set;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_blend_rd_quad_x;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_blend_rd_quad_y;
  output wire [BANKS-1:0] blend_wb_rd_valid;
  output wire [BANKS*BLEND_QUAD_W-1:0] blend_wb_rd_data;
  input wire [BANKS-1:0] wb_blend_wr_valid;
  output wire [2*BANKS-1:0] blend_wb_wr_ready;
  input wire [BANKS-1:0] wb_blend_wr_set;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_blend_wr_quad_x;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_blend_wr_quad_y;
  input wire [BANKS*BLEND_QUAD_W-1:0] wb_blend_wr_data;
  input wire [BANKS*QUAD_SAMPLES-1:0] wb_blend_wr_mask;
  output wire [BANKS-1:0] blend_wb_wr_done;

  output wire [SET_BLOCKS-1:0] blend_block_idle;
  output wire blend_quiet;
  output reg blend_progress;

  genvar g;

  // tile contexts: format and converted clear value per set and slot
  reg [4*2-1:0] ctx_format;
  reg [4*COLOR_SAMPLE_W-1:0] ctx_clear;
  reg [SET_BLOCKS-1:0] block_slot;
  reg [HP_TO_UNORM_LATENCY-1:0] ctx_pipe_valid;
  reg [1:0] ctx_pipe_index[0:HP_TO_UNORM_LATENCY-1];
  reg [1:0] ctx_pipe_format[0:HP_TO_UNORM_LATENCY-1];
  reg [COLOR_SAMPLE_W-1:0] ctx_pipe_half[0:HP_TO_UNORM_LATENCY-1];
  wire [31:0] clear_rgba8;
  wire [15:0] clear_rgb565;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_clear8
      chd_hp_to_unorm #(
          .BITS(8)
      ) u_clear8 (
          .clk(clk),
          .en (1'b1),
          .a  (wb_blend_ctx_clear[16*g+:16]),
          .y  (clear_rgba8[8*g+:8])
      );
    end
  endgenerate

  chd_hp_to_unorm #(
      .BITS(5)
  ) u_clear_red (
      .clk(clk),
      .en (1'b1),
      .a  (wb_blend_ctx_clear[15:0]),
      .y  (clear_rgb565[15:11])
  );

  chd_hp_to_unorm #(
      .BITS(6)
  ) u_clear_green (
      .clk(clk),
      .en (1'b1),
      .a  (wb_blend_ctx_clear[31:16]),
      .y  (clear_rgb565[10:5])
  );

  chd_hp_to_unorm #(
      .BITS(5)
  ) u_clear_blue (
      .clk(clk),
      .en (1'b1),
      .a  (wb_blend_ctx_clear[47:32]),
      .y  (clear_rgb565[4:0])
  );

  function [15:0] half_store;
    input [15:0] value;
    begin
      if (value[14:10] == 5'h1F && value[9:0] != 0) begin
        half_store = 16'h7E00;
      end else if (value[14:10] == 0) begin
        half_store = {value[15], 15'd0};
      end else begin
        half_store = value;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pipe_valid <= {HP_TO_UNORM_LATENCY{1'b0}};
    end else begin
      ctx_pipe_valid <= {ctx_pipe_valid[HP_TO_UNORM_LATENCY-2:0], wb_blend_ctx_valid};
    end
  end

  always @(posedge clk) begin : ctx_pipe_shift
    integer i;
    ctx_pipe_index[0] <= {wb_blend_ctx_set, wb_blend_ctx_slot};
    ctx_pipe_format[0] <= wb_blend_ctx_format;
    ctx_pipe_half[0] <= {
      half_store(wb_blend_ctx_clear[63:48]),
      half_store(wb_blend_ctx_clear[47:32]),
      half_store(wb_blend_ctx_clear[31:16]),
      half_store(wb_blend_ctx_clear[15:0])
    };
    for (i = 1; i < HP_TO_UNORM_LATENCY; i = i + 1) begin
      ctx_pipe_index[i]  <= ctx_pipe_index[i-1];
      ctx_pipe_format[i] <= ctx_pipe_format[i-1];
      ctx_pipe_half[i]   <= ctx_pipe_half[i-1];
    end
  end

  wire [1:0] ctx_done_index = ctx_pipe_index[HP_TO_UNORM_LATENCY-1];
  wire [1:0] ctx_done_format = ctx_pipe_format[HP_TO_UNORM_LATENCY-1];
  wire [COLOR_SAMPLE_W-1:0] ctx_done_value = (ctx_done_format == FMT_RGBA8) ?
      {32'd0, clear_rgba8} : (ctx_done_format == FMT_RGB565) ? {48'd0, clear_rgb565} :
      ctx_pipe_half[HP_TO_UNORM_LATENCY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_format <= {4 * 2{1'b0}};
      ctx_clear  <= {4 * COLOR_SAMPLE_W{1'b0}};
      block_slot <= {SET_BLOCKS{1'b0}};
    end else begin
      if (ctx_pipe_valid[HP_TO_UNORM_LATENCY-1]) begin
        ctx_format[2*ctx_done_index+:2] <= ctx_done_format;
        ctx_clear[COLOR_SAMPLE_W*ctx_done_index+:COLOR_SAMPLE_W] <= ctx_done_value;
      end
      if (wb_blend_clear_valid) begin
        block_slot[{wb_blend_clear_set, wb_blend_clear_block}] <= wb_blend_clear_slot;
      end
    end
  end

  // input skids; at one lane the quad goes to the bank of its column parity
  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] lane_ready;
  wire [LANES*QUAD_W-1:0] lane_data;
  wire [BANKS-1:0] bank_valid;
  wire [BANKS-1:0] bank_ready;
  wire [BANKS*QUAD_W-1:0] bank_data;
  wire [LANES-1:0] lane_second;
  wire [LANES*SET_BLOCK_W-1:0] lane_second_block;
  reg [SET_BLOCKS-1:0] skid_busy;

  always @(*) begin : skid_busy_blocks
    integer i;
    skid_busy = {SET_BLOCKS{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (lane_second[i]) begin
        skid_busy[lane_second_block[i*SET_BLOCK_W+:SET_BLOCK_W]] = 1'b1;
      end
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire [SET_BLOCK_W-1:0] push_block = {
        zs_blend_set[g],
        zs_blend_quad_y[g*QUAD_COORD_W+2+:QUAD_COORD_W-2],
        zs_blend_quad_x[g*QUAD_COORD_W+2+:QUAD_COORD_W-2]
      };
      wire push = zs_blend_valid[g] & blend_ready[g];
      wire pop = lane_valid[g] & lane_ready[g];
      reg [1:0] held;
      reg [SET_BLOCK_W-1:0] last_block;

      chd_skid #(
          .WIDTH(QUAD_W),
          .GATE_READY(0)
      ) u_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(zs_blend_valid[g]),
          .in_ready(blend_ready[g]),
          .in_data({
            zs_blend_set[g],
            zs_blend_quad_x[g*QUAD_COORD_W+:QUAD_COORD_W],
            zs_blend_quad_y[g*QUAD_COORD_W+:QUAD_COORD_W],
            zs_blend_coverage[g*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
            zs_blend_color[g*QUAD_COLOR_W+:QUAD_COLOR_W],
            zs_blend_state[g*SR_USED_W+SR_BLEND_EN+:STATE_W],
            zs_blend_blend_const[g*CONSTANT_W+:CONSTANT_W]
          }),
          .out_valid(lane_valid[g]),
          .out_ready(lane_ready[g]),
          .out_data(lane_data[g*QUAD_W+:QUAD_W])
      );

      // the skid register is not visible, so the block of the quad held
      // behind the output is kept here for the idle flags
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held <= 2'd0;
        end else begin
          held <= held + {1'b0, push} - {1'b0, pop};
        end
      end

      always @(posedge clk) begin
        if (push) begin
          last_block <= push_block;
        end
      end

      assign lane_second[g] = (held == 2'd2);
      assign lane_second_block[g*SET_BLOCK_W+:SET_BLOCK_W] = last_block;
    end

    if (LANES == BANKS) begin : g_direct
      assign bank_valid = lane_valid;
      assign lane_ready = bank_ready;
      assign bank_data  = lane_data;
    end else begin : g_split
      wire lane_bank = lane_data[QUAD_W-1-1-QUAD_COORD_W+1];
      assign bank_valid = {lane_valid[0] & lane_bank, lane_valid[0] & ~lane_bank};
      assign lane_ready = bank_ready[lane_bank];
      assign bank_data  = {lane_data, lane_data};
    end
  endgenerate

  // banks, each behind a window that lets a quad pass an older one of
  // another position while that one waits for its word
  wire [BANKS*SET_BLOCKS-1:0] bank_busy;
  wire [BANKS*SET_BLOCKS-1:0] window_busy;
  wire [BANKS-1:0] window_empty;
  wire [BANKS-1:0] bank_quiet;
  wire [BANKS-1:0] bank_progress;
  wire [BANKS-1:0] rd_in_valid;
  wire [BANKS-1:0] rd_in_ready;
  wire [BANKS*RD_W-1:0] rd_in_data;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire [QUAD_W-1:0] push_quad = bank_data[g*QUAD_W+:QUAD_W];
      wire push_set = push_quad[QUAD_W-1];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [QUAD_COORD_W-1:0] push_x = push_quad[QUAD_W-2-:QUAD_COORD_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [QUAD_COORD_W-1:0] push_y = push_quad[QUAD_W-2-QUAD_COORD_W-:QUAD_COORD_W];
      wire [QUAD_COVERAGE_W-1:0] push_coverage =
          push_quad[QUAD_COLOR_W+STATE_W+CONSTANT_W+:QUAD_COVERAGE_W];
      wire push_blend = push_quad[CONSTANT_W];
      wire [PAYLOAD_W-1:0] quad;
      wire [RD_W-1:0] rd = rd_in_data[g*RD_W+:RD_W];
      wire head_valid;
      wire head_ready;
      wire head_hold;
      wire [WORD_W-1:0] head_word;
      wire [(WINDOW+1)*WORD_W-1:0] query_word;
      wire [WINDOW:0] query_busy;

      chd_blend_window #(
          .ENTRIES(WINDOW),
          .WIDTH  (PAYLOAD_W),
          .WORD_W (WORD_W),
          .BLOCK_W(SET_BLOCK_W)
      ) u_window (
          .clk(clk),
          .rst_n(rst_n),
          .push_valid(bank_valid[g]),
          .push_ready(bank_ready[g]),
          .push_word({push_set, push_y, push_x[QUAD_COORD_W-1:1]}),
          .push_block({push_set, push_y[QUAD_COORD_W-1:2], push_x[QUAD_COORD_W-1:2]}),
          .push_read(push_blend & (push_coverage != 0)),
          .push_data(push_quad[PAYLOAD_W-1:0]),
          .head_valid(head_valid),
          .head_ready(head_ready),
          .head_hold(head_hold),
          .head_data(quad),
          .head_word(head_word),
          .query_word(query_word),
          .query_busy(query_busy),
          .busy_blocks(window_busy[g*SET_BLOCKS+:SET_BLOCKS]),
          .empty(window_empty[g])
      );

      chd_skid #(
          .WIDTH(RD_W),
          .GATE_READY(0)
      ) u_rd_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(wb_blend_rd_valid[g]),
          .in_ready(blend_wb_rd_ready[g]),
          .in_data({
            wb_blend_rd_set[g],
            wb_blend_rd_quad_x[g*QUAD_COORD_W+:QUAD_COORD_W],
            wb_blend_rd_quad_y[g*QUAD_COORD_W+:QUAD_COORD_W]
          }),
          .out_valid(rd_in_valid[g]),
          .out_ready(rd_in_ready[g]),
          .out_data(rd_in_data[g*RD_W+:RD_W])
      );

      chd_blend_bank #(
          .TILE_SIZE(TILE_SIZE),
          .PASS_PRIMS(PASS_PRIMS),
          .SAMPLES(SAMPLES),
          .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
          .QUERIES(WINDOW + 1)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(head_valid),
          .in_ready(head_ready),
          .in_word(head_word),
          .in_coverage(quad[QUAD_COLOR_W+STATE_W+CONSTANT_W+:QUAD_COVERAGE_W]),
          .in_color(quad[STATE_W+CONSTANT_W+:QUAD_COLOR_W]),
          .in_state(quad[CONSTANT_W+:STATE_W]),
          .in_constant(quad[CONSTANT_W-1:0]),
          .head_hold(head_hold),
          .query_word(query_word),
          .query_busy(query_busy),
          .ctx_format(ctx_format),
          .ctx_clear(ctx_clear),
          .block_slot(block_slot),
          .clear_valid(wb_blend_clear_valid),
          .clear_set(wb_blend_clear_set),
          .clear_block(wb_blend_clear_block),
          .clear_load(wb_blend_clear_load),
          .wb_rd_valid(rd_in_valid[g]),
          .wb_rd_ready(rd_in_ready[g]),
          .wb_rd_set(rd[RD_W-1]),
          .wb_rd_quad_x(rd[RD_W-2-:QUAD_COORD_W]),
          .wb_rd_quad_y(rd[QUAD_COORD_W-1:0]),
          .rd_valid(blend_wb_rd_valid[g]),
          .rd_data(blend_wb_rd_data[g*BLEND_QUAD_W+:BLEND_QUAD_W]),
          .wb_wr_valid(wb_blend_wr_valid[g]),
          .wb_wr_ready(blend_wb_wr_ready[2*g+:2]),
          .wb_wr_done(blend_wb_wr_done[g]),
          .wb_wr_set(wb_blend_wr_set[g]),
          .wb_wr_quad_x(wb_blend_wr_quad_x[g*QUAD_COORD_W+:QUAD_COORD_W]),
          .wb_wr_quad_y(wb_blend_wr_quad_y[g*QUAD_COORD_W+:QUAD_COORD_W]),
          .wb_wr_data(wb_blend_wr_data[g*BLEND_QUAD_W+:BLEND_QUAD_W]),
          .wb_wr_mask(wb_blend_wr_mask[g*QUAD_SAMPLES+:QUAD_SAMPLES]),
          .busy_blocks(bank_busy[g*SET_BLOCKS+:SET_BLOCKS]),
          .quiet(bank_quiet[g]),
          .progress(bank_progress[g])
      );
    end
  endgenerate

  assign blend_block_idle = ~(bank_busy[SET_BLOCKS-1:0] | bank_busy[2*SET_BLOCKS-1:SET_BLOCKS] |
                              window_busy[SET_BLOCKS-1:0] | window_busy[2*SET_BLOCKS-1:SET_BLOCKS] |
                              skid_busy);
  assign blend_quiet = &bank_quiet & &window_empty & ~|lane_valid & ~|rd_in_valid &
      ~|ctx_pipe_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blend_progress <= 1'b0;
    end else begin
      blend_progress <= |bank_progress;
    end
  end

endmodule
