module chd_wb_store (
    clk,
    rst_n,
    fe_abort,
    store_valid,
    store_ready,
    store_set,
    store_slot,
    store_block,
    store_nx,
    store_ny,
    store_pass,
    store_buffer,
    store_rt,
    store_format,
    store_resolve,
    store_color_addr,
    store_color_pitch,
    store_color_log2,
    store_depth,
    store_depth_addr,
    store_depth_pitch,
    store_depth_log2,
    store_seq,
    store_tile_w,
    store_done_valid,
    store_done_set,
    store_done_block,
    store_finished_valid,
    store_finished_set,
    store_finished_slot,
    tile_started,
    started_valid,
    started_set,
    started_seq,
    store_busy,
    wb_blend_rd_valid,
    blend_wb_rd_ready,
    wb_blend_rd_set,
    wb_blend_rd_quad_x,
    wb_blend_rd_quad_y,
    blend_wb_rd_valid,
    blend_wb_rd_data,
    wb_zs_rd_valid,
    zs_wb_rd_ready,
    wb_zs_rd_set,
    wb_zs_rd_quad_x,
    wb_zs_rd_quad_y,
    zs_wb_rd_valid,
    zs_wb_rd_data,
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
    burst_valid,
    burst_chunk,
    burst_pair,
    burst_addr,
    burst_bytes,
    burst_pass,
    burst_buffer,
    burst_rt,
    burst_first,
    burst_set,
    burst_seq,
    chunk_release,
    chunk_release_count,
    chunk_credit,
    reserve_chunks,
    store_quiet,
    store_progress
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

  localparam COLOR_QUAD_W = QUAD_SAMPLES * 64;
  localparam DEPTH_QUAD_W = QUAD_SAMPLES * 32;
  localparam BANKS = 2;
  localparam PORTS = 4;
  localparam STAGING = 4;
  localparam STAGING_W = 2;
  localparam READ_TAG_W = STAGING_W + 1;
  localparam BX_W = PIXEL_BLOCK_W / 2;
  localparam COUNT_W = 8;
  localparam [1:0] MODE_SAMPLES = 2'd0;
  localparam [1:0] MODE_RESOLVE = 2'd1;
  localparam [1:0] MODE_HALF_RESOLVE = 2'd2;
  localparam CHUNKS = 32;
  localparam CHUNK_W = 5;
  localparam RAM_ADDR_W = CHUNK_W + 2;
  localparam [CHUNKS-1:0] ONE_CHUNK = 1;
  localparam [CHUNKS-1:0] TWO_CHUNKS = 3;
  localparam [8:0] TILE_EDGE = TILE_SIZE[8:0];


  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // block store jobs
  input wire store_valid;
  output wire store_ready;
  input wire store_set;
  input wire store_slot;
  input wire [PIXEL_BLOCK_W-1:0] store_block;
  input wire [3:0] store_nx;
  input wire [3:0] store_ny;
  input wire [7:0] store_pass;
  input wire store_buffer;
  input wire store_rt;
  input wire [1:0] store_format;
  input wire store_resolve;
  input wire [31:0] store_color_addr;
  input wire [16:0] store_color_pitch;
  input wire [2:0] store_color_log2;
  input wire store_depth;
  input wire [31:0] store_depth_addr;
  input wire [16:0] store_depth_pitch;
  input wire [2:0] store_depth_log2;
  input wire [SEQ_W-1:0] store_seq;
  input wire [5:0] store_tile_w;
  output reg store_done_valid;
  output reg store_done_set;
  output reg [PIXEL_BLOCK_W-1:0] store_done_block;
  output reg store_finished_valid;
  output reg store_finished_set;
  output reg store_finished_slot;
  input wire [3:0] tile_started;
  input wire started_valid;
  input wire started_set;
  input wire [SEQ_W-1:0] started_seq;
  output wire [1:0] store_busy;

  // tile buffer reads
  output wire [BANKS-1:0] wb_blend_rd_valid;
  input wire [BANKS-1:0] blend_wb_rd_ready;
  output wire [BANKS-1:0] wb_blend_rd_set;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_blend_rd_quad_x;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_blend_rd_quad_y;
  input wire [BANKS-1:0] blend_wb_rd_valid;
  input wire [BANKS*COLOR_QUAD_W-1:0] blend_wb_rd_data;
  output wire [BANKS-1:0] wb_zs_rd_valid;
  input wire [BANKS-1:0] zs_wb_rd_ready;
  output wire [BANKS-1:0] wb_zs_rd_set;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_x;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_y;
  input wire [BANKS-1:0] zs_wb_rd_valid;
  input wire [BANKS*DEPTH_QUAD_W-1:0] zs_wb_rd_data;

  // beats to the format pipeline
  output wire beat_valid;
  output wire [STAGING_W-1:0] beat_buffer_index;
  output wire beat_row;
  output wire beat_depth;
  output wire [2:0] beat_index;
  output wire beat_half;
  output wire [8:0] beat_bytes;
  output wire [1:0] beat_mode;
  output wire [1:0] beat_format;
  output wire [RAM_ADDR_W-1:0] beat_ram_addr;
  output wire beat_commit;
  output wire [STAGING*4*COLOR_QUAD_W-1:0] staging_color;
  output wire [STAGING*4*DEPTH_QUAD_W-1:0] staging_depth;

  // bursts for the drain, and store buffer chunks it has read out
  output wire burst_valid;
  output wire [CHUNK_W-1:0] burst_chunk;
  output wire burst_pair;
  output wire [31:0] burst_addr;
  output wire [8:0] burst_bytes;
  output wire [7:0] burst_pass;
  output wire burst_buffer;
  output wire burst_rt;
  output wire burst_first;
  output wire burst_set;
  output wire [SEQ_W-1:0] burst_seq;
  input wire [CHUNKS-1:0] chunk_release;
  input wire [2:0] chunk_release_count;
  output reg [5:0] chunk_credit;
  input wire [4:0] reserve_chunks;

  output wire store_quiet;
  output wire store_progress;

  genvar g;

  // job setup: block offsets, then the addresses of the block's first two rows
  wire [JOB_W-1:0] job_in;

  assign job_in[J_SET] = store_set;
  assign job_in[J_SLOT] = store_slot;
  assign job_in[J_BLOCK+:PIXEL_BLOCK_W] = store_block;
  assign job_in[J_NX+:4] = store_nx;
  assign job_in[J_NY+:4] = store_ny;
  assign job_in[J_PASS+:8] = store_pass;
  assign job_in[J_BUFFER] = store_buffer;
  assign job_in[J_RT] = store_rt;
  assign job_in[J_FORMAT+:2] = store_format;
  assign job_in[J_RESOLVE] = store_resolve;
  assign job_in[J_COLOR_ADDR+:32] = store_color_addr;
  assign job_in[J_COLOR_PITCH+:17] = store_color_pitch;
  assign job_in[J_COLOR_LOG2+:3] = store_color_log2;
  assign job_in[J_DEPTH] = store_depth;
  assign job_in[J_DEPTH_ADDR+:32] = store_depth_addr;
  assign job_in[J_DEPTH_PITCH+:17] = store_depth_pitch;
  assign job_in[J_DEPTH_LOG2+:3] = store_depth_log2;
  assign job_in[J_SEQ+:SEQ_W] = store_seq;
  assign job_in[J_TILE_W+:6] = store_tile_w;

  reg s1_valid;
  reg s2_valid;
  reg s3_valid;
  reg [JOB_W-1:0] s1_job;
  reg [JOB_W-1:0] s2_job;
  reg [JOB_W-1:0] s3_job;
  reg [21:0] s1_color_row0;
  reg [21:0] s1_color_row1;
  reg [21:0] s1_depth_row0;
  reg [21:0] s1_depth_row1;
  reg [9:0] s1_color_x;
  reg [9:0] s1_depth_x;
  reg [21:0] s2_color_off0;
  reg [21:0] s2_color_off1;
  reg [21:0] s2_depth_off0;
  reg [21:0] s2_depth_off1;
  reg [21:0] s2_tile_off0;
  reg [21:0] s2_tile_off1;
  reg [31:0] s3_color_a0;
  reg [31:0] s3_color_a1;
  reg [31:0] s3_depth_a0;
  reg [31:0] s3_depth_a1;
  reg [31:0] s3_tile_a0;
  reg [31:0] s3_tile_a1;
  wire take_job;
  wire s3_move = s3_valid & take_job;
  wire s2_move = s2_valid & (~s3_valid | s3_move);
  wire s1_move = s1_valid & (~s2_valid | s2_move);
  wire [BX_W-1:0] in_bx = store_block[BX_W-1:0];
  wire [BX_W-1:0] in_by = store_block[PIXEL_BLOCK_W-1:BX_W];
  wire [4:0] row_first;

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
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      if (store_valid && store_ready) begin
        s1_valid <= 1'b1;
      end else if (s1_move) begin
        s1_valid <= 1'b0;
      end
      if (s1_move) begin
        s2_valid <= 1'b1;
      end else if (s2_move) begin
        s2_valid <= 1'b0;
      end
      if (s2_move) begin
        s3_valid <= 1'b1;
      end else if (s3_move) begin
        s3_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (store_valid && store_ready) begin
      s1_job <= job_in;
      s1_color_row0 <= {17'd0, row_first} * {5'd0, store_color_pitch};
      s1_color_row1 <= {17'd0, row_first + 5'd1} * {5'd0, store_color_pitch};
      s1_depth_row0 <= {17'd0, row_first} * {5'd0, store_depth_pitch};
      s1_depth_row1 <= {17'd0, row_first + 5'd1} * {5'd0, store_depth_pitch};
      s1_color_x <= {{(10 - BX_W) {1'b0}}, in_bx} << ({1'b0, store_color_log2} + 4'd3);
      s1_depth_x <= {{(10 - BX_W) {1'b0}}, in_bx} << ({1'b0, store_depth_log2} + 4'd3);
    end
    if (s1_move) begin
      s2_job <= s1_job;
      s2_color_off0 <= s1_color_row0 + {12'd0, s1_color_x};
      s2_color_off1 <= s1_color_row1 + {12'd0, s1_color_x};
      s2_depth_off0 <= s1_depth_row0 + {12'd0, s1_depth_x};
      s2_depth_off1 <= s1_depth_row1 + {12'd0, s1_depth_x};
      s2_tile_off0 <= s1_color_row0;
      s2_tile_off1 <= s1_color_row1;
    end
    if (s2_move) begin
      s3_job <= s2_job;
      s3_color_a0 <= s2_job[J_COLOR_ADDR+:32] + {10'd0, s2_color_off0};
      s3_color_a1 <= s2_job[J_COLOR_ADDR+:32] + {10'd0, s2_color_off1};
      s3_depth_a0 <= s2_job[J_DEPTH_ADDR+:32] + {10'd0, s2_depth_off0};
      s3_depth_a1 <= s2_job[J_DEPTH_ADDR+:32] + {10'd0, s2_depth_off1};
      s3_tile_a0 <= s2_job[J_COLOR_ADDR+:32] + {10'd0, s2_tile_off0};
      s3_tile_a1 <= s2_job[J_COLOR_ADDR+:32] + {10'd0, s2_tile_off1};
    end
  end

  // reader: per quad row of the block, two reads per bank from blend and,
  // with a depth surface, two from zs, into a staging buffer. A row is
  // started in the cycle the previous one reads its last quads, and a job
  // is taken once its last row has started, so rows follow back to back.
  reg cur_valid;
  reg [JOB_W-1:0] cur_job;
  reg [1:0] cur_row;
  reg [1:0] cur_rows_m1;
  reg [31:0] color_run0;
  reg [31:0] color_run1;
  reg [31:0] depth_run0;
  reg [31:0] depth_run1;
  reg [31:0] tile_run0;
  reg [31:0] tile_run1;
  reg row_active;
  reg phase;
  reg [PORTS-1:0] port_done;
  reg [STAGING_W-1:0] alloc_next;
  reg [STAGING-1:0] allocated;
  reg [STAGING_W-1:0] read_buffer;
  reg read_set;
  reg read_depth;
  reg [BX_W-1:0] read_bx;
  reg [BX_W+1:0] read_y;
  wire alloc_free = ~allocated[alloc_next];
  wire [PORTS-1:0] port_need = {{2{read_depth}}, 2'b11};
  wire [PORTS-1:0] port_valid = {PORTS{row_active}} & port_need & ~port_done;
  wire [PORTS-1:0] port_ready = {zs_wb_rd_ready, blend_wb_rd_ready};
  wire [PORTS-1:0] port_fire = port_valid & port_ready;
  wire phase_done = row_active & ((port_done | port_fire | ~port_need) == {PORTS{1'b1}});
  wire row_done = phase_done & phase;
  wire row_start = cur_valid & alloc_free & (~row_active | row_done);
  wire last_start = row_start & (cur_row == cur_rows_m1);
  wire [BX_W-1:0] cur_bx = cur_job[J_BLOCK+:BX_W];
  wire [BX_W-1:0] cur_by = cur_job[J_BLOCK+BX_W+:BX_W];

  assign take_job = ~cur_valid | last_start;

  // quad rows of the block minus one, (ny - 1) / 2 for ny of 1 to 8
  wire [1:0] rows_m1 = s3_job[J_NY+1+:2] - {1'b0, ~s3_job[J_NY]};

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_read
      wire [QUAD_COORD_W-1:0] quad_x = {read_bx, phase, g[0]};
      wire [QUAD_COORD_W-1:0] quad_y = read_y;
      assign wb_blend_rd_valid[g] = port_valid[g];
      assign wb_blend_rd_set[g] = read_set;
      assign wb_blend_rd_quad_x[g*QUAD_COORD_W+:QUAD_COORD_W] = quad_x;
      assign wb_blend_rd_quad_y[g*QUAD_COORD_W+:QUAD_COORD_W] = quad_y;
      assign wb_zs_rd_valid[g] = port_valid[BANKS+g];
      assign wb_zs_rd_set[g] = read_set;
      assign wb_zs_rd_quad_x[g*QUAD_COORD_W+:QUAD_COORD_W] = quad_x;
      assign wb_zs_rd_quad_y[g*QUAD_COORD_W+:QUAD_COORD_W] = quad_y;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid  <= 1'b0;
      row_active <= 1'b0;
      phase      <= 1'b0;
      port_done  <= {PORTS{1'b0}};
      alloc_next <= {STAGING_W{1'b0}};
      cur_row    <= 2'd0;
    end else begin
      if (take_job) begin
        cur_valid <= s3_valid;
        cur_row   <= 2'd0;
      end else if (row_start) begin
        cur_row <= cur_row + 2'd1;
      end
      if (row_start) begin
        row_active <= 1'b1;
        phase      <= 1'b0;
        port_done  <= {PORTS{1'b0}};
        alloc_next <= alloc_next + 1'b1;
      end else if (row_done) begin
        row_active <= 1'b0;
      end else if (phase_done) begin
        phase     <= 1'b1;
        port_done <= {PORTS{1'b0}};
      end else begin
        port_done <= port_done | port_fire;
      end
    end
  end

  always @(posedge clk) begin
    if (row_start) begin
      read_buffer <= alloc_next;
      read_set <= cur_job[J_SET];
      read_depth <= cur_job[J_DEPTH];
      read_bx <= cur_bx;
      read_y <= {cur_by, cur_row};
    end
    if (s3_move) begin
      cur_job <= s3_job;
      cur_rows_m1 <= rows_m1;
      color_run0 <= s3_color_a0;
      color_run1 <= s3_color_a1;
      depth_run0 <= s3_depth_a0;
      depth_run1 <= s3_depth_a1;
      tile_run0 <= s3_tile_a0;
      tile_run1 <= s3_tile_a1;
    end else if (row_start) begin
      color_run0 <= color_run0 + {14'd0, cur_job[J_COLOR_PITCH+:17], 1'b0};
      color_run1 <= color_run1 + {14'd0, cur_job[J_COLOR_PITCH+:17], 1'b0};
      depth_run0 <= depth_run0 + {14'd0, cur_job[J_DEPTH_PITCH+:17], 1'b0};
      depth_run1 <= depth_run1 + {14'd0, cur_job[J_DEPTH_PITCH+:17], 1'b0};
      tile_run0 <= tile_run0 + {14'd0, cur_job[J_COLOR_PITCH+:17], 1'b0};
      tile_run1 <= tile_run1 + {14'd0, cur_job[J_COLOR_PITCH+:17], 1'b0};
    end
  end

  // staging buffers
  reg [JOB_W-1:0] desc_job[0:STAGING-1];
  reg [1:0] desc_row[0:STAGING-1];
  reg [STAGING-1:0] desc_last;
  reg [31:0] desc_color_a0[0:STAGING-1];
  reg [31:0] desc_color_a1[0:STAGING-1];
  reg [31:0] desc_depth_a0[0:STAGING-1];
  reg [31:0] desc_depth_a1[0:STAGING-1];
  reg [31:0] desc_tile_a0[0:STAGING-1];
  reg [31:0] desc_tile_a1[0:STAGING-1];
  reg [3:0] received[0:STAGING-1];
  reg [STAGING-1:0] full;
  reg [COLOR_QUAD_W-1:0] color_quad[0:STAGING*4-1];
  reg [DEPTH_QUAD_W-1:0] depth_quad[0:STAGING*4-1];

  generate
    for (g = 0; g < STAGING * 4; g = g + 1) begin : g_staging
      assign staging_color[g*COLOR_QUAD_W+:COLOR_QUAD_W] = color_quad[g];
      assign staging_depth[g*DEPTH_QUAD_W+:DEPTH_QUAD_W] = depth_quad[g];
    end
  endgenerate

  // read tags: staging buffer and phase of every read in flight per port
  wire [PORTS-1:0] tag_valid;
  wire [PORTS*READ_TAG_W-1:0] tag;
  wire [PORTS-1:0] response = {zs_wb_rd_valid, blend_wb_rd_valid};
  wire [STAGING_W-1:0] tag_buffer[0:PORTS-1];
  wire [PORTS-1:0] tag_phase;

  // a port has at most two reads in flight per staging buffer, so the tag
  // queue never fills
  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_tag
      assign tag_buffer[g] = tag[g*READ_TAG_W+1+:STAGING_W];
      assign tag_phase[g]  = tag[g*READ_TAG_W];

      chd_fifo #(
          .WIDTH(READ_TAG_W),
          .DEPTH(2 * STAGING)
      ) u_tag (
          .clk(clk),
          .rst_n(rst_n),
          .flush(1'b0),
          .push_valid(port_fire[g]),
          .push_ready(),
          .push_data({read_buffer, phase}),
          .pop_valid(tag_valid[g]),
          .pop_ready(response[g]),
          .pop_data(tag[g*READ_TAG_W+:READ_TAG_W]),
          .level()
      );
    end
  endgenerate
  /* verilator lint_on PINCONNECTEMPTY */

  reg [3:0] arrive[0:STAGING-1];
  reg [STAGING-1:0] becomes_full;

  always @(*) begin : arrival_count
    integer i;
    for (i = 0; i < STAGING; i = i + 1) begin
      arrive[i] = 4'd0;
    end
    for (i = 0; i < PORTS; i = i + 1) begin
      if (response[i]) begin
        arrive[tag_buffer[i]] = arrive[tag_buffer[i]] + 4'd1;
      end
    end
    for (i = 0; i < STAGING; i = i + 1) begin
      becomes_full[i] = allocated[i] & ~full[i] &
          ((received[i] + arrive[i]) == (desc_job[i][J_DEPTH] ? 4'd8 : 4'd4));
    end
  end

  always @(posedge clk) begin : staging_write
    integer i;
    for (i = 0; i < BANKS; i = i + 1) begin
      if (blend_wb_rd_valid[i]) begin
        color_quad[{tag_buffer[i], tag_phase[i], i[0]}] <= blend_wb_rd_data[i*COLOR_QUAD_W+:COLOR_QUAD_W];
      end
      if (zs_wb_rd_valid[i]) begin
        depth_quad[{
          tag_buffer[BANKS+i], tag_phase[BANKS+i], i[0]
        }] <= zs_wb_rd_data[i*DEPTH_QUAD_W+:DEPTH_QUAD_W];
      end
    end
    if (row_start) begin
      desc_job[alloc_next] <= cur_job;
      desc_row[alloc_next] <= cur_row;
      desc_color_a0[alloc_next] <= color_run0;
      desc_color_a1[alloc_next] <= color_run1;
      desc_depth_a0[alloc_next] <= depth_run0;
      desc_depth_a1[alloc_next] <= depth_run1;
      desc_tile_a0[alloc_next] <= tile_run0;
      desc_tile_a1[alloc_next] <= tile_run1;
    end
  end

  // abort end
  reg abort_q;
  wire restart = abort_q & ~fe_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
    end
  end

  // sequencer: the pixel rows of the quad row, colour then depth, each
  // written to a chunk of the store buffer
  reg [STAGING_W-1:0] seq_next;
  reg seq_row;
  reg seq_depth;
  reg [2:0] seq_beat;
  wire seq_have = allocated[seq_next] & full[seq_next];
  wire [JOB_W-1:0] seq_job = desc_job[seq_next];
  // rows start on 16 bytes, so the low four address bits are zero, and a
  // row spans eight beats at most
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] row_addr = seq_depth ? (seq_row ? desc_depth_a1[seq_next] : desc_depth_a0[seq_next]) :
      (seq_row ? desc_color_a1[seq_next] : desc_color_a0[seq_next]);
  wire [2:0] row_log2 = seq_depth ? seq_job[J_DEPTH_LOG2+:3] : seq_job[J_COLOR_LOG2+:3];
  wire [8:0] row_bytes = {5'd0, seq_job[J_NX+:4]} << row_log2;
  wire [9:0] row_span = {5'd0, row_addr[4], 4'd0} + {1'b0, row_bytes} + 10'd31;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] row_beats = row_span[8:5];
  wire row_end = ({1'b0, seq_beat} == row_beats - 4'd1);
  wire [2:0] pixel_row = {desc_row[seq_next], seq_row};
  wire second_row = ~seq_row & ({1'b0, pixel_row} + 4'd1 < seq_job[J_NY+:4]);
  wire surface_end = row_end & (seq_depth | ~seq_job[J_DEPTH]);
  wire buffer_end = surface_end & ~second_row;
  wire [1:0] seq_tile = {seq_job[J_SET], seq_job[J_SLOT]};
  wire unit_start = (seq_beat == 3'd0);

  // a render-target colour row is part of its tile's row: the first block of
  // the block row to be copied takes the chunks of each pixel row, the others
  // write into the same chunks, and the last one queues the row's burst. A
  // chunk holds four beats, and a row of more takes an aligned pair.
  localparam TABLE = PIXEL_BLOCKS_PER_AXIS * 8;
  localparam TABLE_W = $clog2(TABLE);
  wire [BX_W-1:0] seq_bx = seq_job[J_BLOCK+:BX_W];
  wire [BX_W-1:0] seq_by = seq_job[J_BLOCK+BX_W+:BX_W];
  wire [TABLE_W-1:0] table_index = {seq_by, pixel_row};
  wire tile_row = seq_job[J_RT] & ~seq_depth;
  reg [TABLE-1:0] table_valid;
  wire use_table = tile_row & table_valid[table_index];
  reg [2:0] block_offset;

  always @(*) begin
    case (seq_job[J_COLOR_LOG2+:3])
      3'd1: block_offset = {{(3 - BX_W) {1'b0}}, seq_bx} >> 1;
      3'd2: block_offset = {{(3 - BX_W) {1'b0}}, seq_bx};
      default: block_offset = {{(3 - BX_W) {1'b0}}, seq_bx} << 1;
    endcase
  end

  reg [CHUNK_W-1:0] table_chunk[0:TABLE-1];
  reg [2:0] table_count[0:TABLE-1];
  reg [CHUNK_W-1:0] unit_chunk;
  reg [CHUNKS-1:0] chunk_free;
  reg [CHUNK_W-1:0] single_chunk;
  reg [CHUNK_W-1:0] pair_chunk;
  reg single_any;
  reg pair_any;

  always @(*) begin : chunk_pick
    integer i;
    single_chunk = {CHUNK_W{1'b0}};
    pair_chunk = {CHUNK_W{1'b0}};
    single_any = 1'b0;
    pair_any = 1'b0;
    for (i = CHUNKS - 1; i >= 0; i = i - 1) begin
      if (chunk_free[i]) begin
        single_chunk = i[CHUNK_W-1:0];
        single_any = 1'b1;
      end
    end
    for (i = CHUNKS - 2; i >= 0; i = i - 2) begin
      if (chunk_free[i] && chunk_free[i+1]) begin
        pair_chunk = i[CHUNK_W-1:0];
        pair_any = 1'b1;
      end
    end
  end

  wire [8:0] tile_row_bytes = TILE_EDGE << seq_job[J_COLOR_LOG2+:3];
  wire need_pair = tile_row ? (tile_row_bytes > 9'd128) : (row_beats > 4'd4);
  wire [CHUNK_W-1:0] alloc_chunk = need_pair ? pair_chunk : single_chunk;
  // chunks of render-target rows were counted off the credit when wb_blocks
  // took the block row's first block, so they never wait for credit
  wire need_chunk = unit_start & ~use_table;
  wire [5:0] chunk_cost = need_pair ? 6'd2 : 6'd1;
  wire credit_ok = tile_row | (chunk_credit >= chunk_cost);
  wire stall = need_chunk & (~(need_pair ? pair_any : single_any) | ~credit_ok);
  wire [CHUNK_W-1:0] chunk_now = ~unit_start ? unit_chunk :
      use_table ? table_chunk[table_index] : alloc_chunk;
  wire [2:0] blocks_in = use_table ? table_count[table_index] : 3'd0;
  // blocks of the block row inside the render target, from the tile width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] width_up = seq_job[J_TILE_W+:6] + 6'd7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire row_complete = blocks_in + 3'd1 == width_up[5:3];
  wire [2:0] ram_beat = (tile_row ? block_offset : 3'd0) + seq_beat;
  wire [CHUNKS-1:0] chunk_taken = (emit & need_chunk) ?
      ((need_pair ? TWO_CHUNKS : ONE_CHUNK) << alloc_chunk) : {CHUNKS{1'b0}};

  // the started flag reaches the tile slots two cycles after the drain
  // takes the tile's first burst, so a row of the same tile in between
  // counts as started too
  wire started_here = started_valid & (started_set == seq_job[J_SET]) &
      (started_seq == seq_job[J_SEQ+:SEQ_W]);
  wire keep = ~fe_abort | (seq_job[J_RT] & (tile_started[seq_tile] | started_here));
  wire drop = seq_have & unit_start & ~keep;
  wire emit = seq_have & ~drop & ~stall;
  wire seq_buffer_done = drop | (emit & buffer_end);
  wire push = emit & row_end & (~tile_row | row_complete);

  assign beat_valid = emit;
  assign beat_buffer_index = seq_next;
  assign beat_row = seq_row;
  assign beat_depth = seq_depth;
  assign beat_index = seq_beat;
  assign beat_half = row_addr[4];
  assign beat_bytes = row_bytes;
  assign beat_mode = (seq_depth || !seq_job[J_RESOLVE]) ? MODE_SAMPLES :
      (seq_job[J_FORMAT+:2] == FMT_RGBA16F) ? MODE_HALF_RESOLVE : MODE_RESOLVE;
  assign beat_format = seq_job[J_FORMAT+:2];
  assign beat_ram_addr = {chunk_now[CHUNK_W-1:1], chunk_now[0] | ram_beat[2], ram_beat[1:0]};
  assign beat_commit = push;

  // burst descriptors: a tile row spans the blocks inside the render target
  reg pushed_valid;
  reg [SEQ_W:0] pushed_tile;
  wire [SEQ_W:0] seq_tile_id = {seq_job[J_SET], seq_job[J_SEQ+:SEQ_W]};
  wire [31:0] tile_addr = seq_row ? desc_tile_a1[seq_next] : desc_tile_a0[seq_next];

  assign burst_valid = push;
  assign burst_chunk = chunk_now;
  assign burst_pair = need_pair;
  assign burst_addr = tile_row ? tile_addr : row_addr;
  assign burst_bytes = tile_row ? ({3'd0, seq_job[J_TILE_W+:6]} << row_log2) : row_bytes;
  assign burst_pass = seq_job[J_PASS+:8];
  assign burst_buffer = seq_job[J_BUFFER];
  assign burst_rt = seq_job[J_RT];
  assign burst_first = ~pushed_valid | (pushed_tile != seq_tile_id);
  assign burst_set = seq_job[J_SET];
  assign burst_seq = seq_job[J_SEQ+:SEQ_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next   <= {STAGING_W{1'b0}};
      seq_row    <= 1'b0;
      seq_depth  <= 1'b0;
      seq_beat   <= 3'd0;
      pushed_valid <= 1'b0;
      pushed_tile <= {(SEQ_W + 1) {1'b0}};
      chunk_free <= {CHUNKS{1'b1}};
      chunk_credit <= CHUNKS[5:0];
      table_valid <= {TABLE{1'b0}};
    end else begin
      if (seq_buffer_done) begin
        seq_next  <= seq_next + 1'b1;
        seq_row   <= 1'b0;
        seq_depth <= 1'b0;
        seq_beat  <= 3'd0;
      end else if (emit) begin
        if (!row_end) begin
          seq_beat <= seq_beat + 3'd1;
        end else begin
          seq_beat <= 3'd0;
          if (!surface_end) begin
            seq_depth <= 1'b1;
          end else begin
            seq_depth <= 1'b0;
            seq_row   <= 1'b1;
          end
        end
      end

      // chunks leaked by tiles that an abort cut short return at its end
      if (restart) begin
        pushed_valid <= 1'b0;
        chunk_free <= {CHUNKS{1'b1}};
        chunk_credit <= CHUNKS[5:0];
        table_valid <= {TABLE{1'b0}};
      end else begin
        if (push) begin
          pushed_valid <= 1'b1;
          pushed_tile  <= seq_tile_id;
        end
        chunk_free <= (chunk_free & ~chunk_taken) | chunk_release;
        chunk_credit <= chunk_credit + {3'd0, chunk_release_count} - {1'b0, reserve_chunks} -
            ((emit & need_chunk & ~tile_row) ? chunk_cost : 6'd0);
        if (emit && row_end && tile_row) begin
          table_valid[table_index] <= ~row_complete;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (emit && unit_start) begin
      unit_chunk <= chunk_now;
    end
    if (emit && row_end && tile_row) begin
      table_chunk[table_index] <= chunk_now;
      table_count[table_index] <= blocks_in + 3'd1;
    end
  end

  // buffer state
  always @(posedge clk or negedge rst_n) begin : staging_track
    integer i;
    if (!rst_n) begin
      allocated <= {STAGING{1'b0}};
      full <= {STAGING{1'b0}};
      desc_last <= {STAGING{1'b0}};
      for (i = 0; i < STAGING; i = i + 1) begin
        received[i] <= 4'd0;
      end
    end else begin
      for (i = 0; i < STAGING; i = i + 1) begin
        if (row_start && alloc_next == i[STAGING_W-1:0]) begin
          allocated[i] <= 1'b1;
          full[i] <= 1'b0;
          received[i] <= 4'd0;
          desc_last[i] <= (cur_row == cur_rows_m1);
        end else begin
          received[i] <= received[i] + arrive[i];
          if (becomes_full[i]) begin
            full[i] <= 1'b1;
          end
          if (seq_buffer_done && seq_next == i[STAGING_W-1:0]) begin
            allocated[i] <= 1'b0;
            full[i] <= 1'b0;
          end
        end
      end
    end
  end

  // the block's data has left the tile buffers once its last row is staged.
  // Blocks finished in one cycle are reported one a clock, lowest buffer
  // first; a buffer is sequenced and filled again before it can finish
  // another block, which takes longer than the others' reports.
  wire [STAGING-1:0] done_now = becomes_full & desc_last;
  reg [STAGING-1:0] done_held;
  reg [PIXEL_BLOCK_W:0] done_sb[0:STAGING-1];
  reg [STAGING_W-1:0] done_pick;
  wire [STAGING-1:0] done_any = done_held | done_now;

  always @(*) begin : done_select
    integer i;
    done_pick = {STAGING_W{1'b0}};
    for (i = STAGING - 1; i >= 0; i = i - 1) begin
      if (done_any[i]) begin
        done_pick = i[STAGING_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : done_track
    integer i;
    if (!rst_n) begin
      store_done_valid <= 1'b0;
      done_held <= {STAGING{1'b0}};
    end else begin
      store_done_valid <= |done_any;
      for (i = 0; i < STAGING; i = i + 1) begin
        done_held[i] <= done_any[i] & (done_pick != i[STAGING_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin : done_capture
    integer i;
    for (i = 0; i < STAGING; i = i + 1) begin
      if (done_now[i]) begin
        done_sb[i] <= {desc_job[i][J_SET], desc_job[i][J_BLOCK+:PIXEL_BLOCK_W]};
      end
    end
    {store_done_set, store_done_block} <= done_held[done_pick] ? done_sb[done_pick] :
        {desc_job[done_pick][J_SET], desc_job[done_pick][J_BLOCK+:PIXEL_BLOCK_W]};
  end

  // jobs in the copy per pass buffer, until their last row has been
  // sequenced; the drain counts them from there
  reg [COUNT_W-1:0] jobs[0:1];
  wire job_in_fire = store_valid & store_ready;
  wire job_out_fire = seq_buffer_done & desc_last[seq_next];

  // a tile's slot stays taken until its last job has left the sequencer,
  // so its started flag holds while any row of it may still be written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_finished_valid <= 1'b0;
    end else begin
      store_finished_valid <= job_out_fire;
    end
  end

  always @(posedge clk) begin
    store_finished_set  <= seq_job[J_SET];
    store_finished_slot <= seq_job[J_SLOT];
  end

  always @(posedge clk or negedge rst_n) begin : job_count
    integer i;
    if (!rst_n) begin
      jobs[0] <= {COUNT_W{1'b0}};
      jobs[1] <= {COUNT_W{1'b0}};
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        jobs[i] <= jobs[i] + {{(COUNT_W - 1) {1'b0}}, job_in_fire && store_buffer == i[0]} -
            {{(COUNT_W - 1) {1'b0}}, job_out_fire && seq_job[J_BUFFER] == i[0]};
      end
    end
  end

  assign store_busy = {jobs[1] != 0, jobs[0] != 0};
  assign store_quiet = ~s1_valid & ~s2_valid & ~s3_valid & ~cur_valid & ~|allocated & ~|tag_valid &
      ~|done_held;
  assign store_progress = row_start | emit;

endmodule
