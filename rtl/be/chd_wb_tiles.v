module chd_wb_tiles (
    clk,
    rst_n,
    fe_abort,
    zs_tile_valid,
    zs_tile_kind,
    zs_tile_set,
    zs_tile_x,
    zs_tile_y,
    zs_tile_pass,
    zs_tile_first,
    zs_tile_last,
    zs_tile_buffer,
    zs_tile_final,
    zs_tile_rt,
    walk_wb_tile_valid,
    walk_wb_tile_ready,
    walk_wb_tile_set,
    walk_wb_tile_x,
    walk_wb_tile_y,
    walk_wb_tile_pass,
    walk_wb_tile_first,
    walk_wb_tile_last,
    walk_wb_tile_buffer,
    walk_wb_tile_final,
    walk_wb_tile_rt,
    rast_tile_done_valid,
    rast_tile_done_set,
    zs_block_idle,
    blend_block_idle,
    wb_block_ready,
    wb_tile_credit_valid,
    wb_tile_credit_set,
    wb_blend_ctx_valid,
    wb_blend_ctx_set,
    wb_blend_ctx_slot,
    wb_blend_ctx_format,
    wb_blend_ctx_clear,
    wb_zs_clear_valid,
    wb_zs_clear_set,
    wb_zs_clear_block,
    wb_zs_clear_load,
    wb_zs_clear_value,
    wb_blend_clear_valid,
    wb_blend_clear_set,
    wb_blend_clear_block,
    wb_blend_clear_slot,
    wb_blend_clear_load,
    check_valid,
    check_ready,
    check_set,
    check_slot,
    check_pass,
    check_x,
    check_y,
    check_first,
    check_last,
    check_depth_store,
    check_width_m1,
    check_height_m1,
    check_format,
    check_pitch,
    check_color_base,
    check_depth_base,
    check_scratch_color,
    check_scratch_depth,
    check_done_valid,
    check_done_set,
    check_done_slot,
    check_done_ok,
    check_done_addr,
    load_valid,
    load_ready,
    load_set,
    load_slot,
    load_block,
    load_nx,
    load_ny,
    load_pass,
    load_buffer,
    load_rt,
    load_format,
    load_resolve,
    load_color_addr,
    load_color_pitch,
    load_color_log2,
    load_depth,
    load_depth_addr,
    load_depth_pitch,
    load_depth_log2,
    load_done_valid,
    load_done_set,
    load_done_block,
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
    started_valid,
    started_set,
    started_seq,
    store_finished_valid,
    store_finished_set,
    store_finished_slot,
    tile_started,
    chunk_credit,
    reserve_chunks,
    store_busy,
    be_release_valid,
    be_release_buffer,
    tiles_quiet,
    tiles_progress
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

  localparam SET_BLOCKS = 2 * PIXEL_BLOCKS;
  localparam SLOTS = 4;
  localparam COUNT_W = PIXEL_BLOCK_W + 1;
  localparam [COUNT_W-1:0] ALL_BLOCKS = PIXEL_BLOCKS[COUNT_W-1:0];
  localparam LIVE_W = 8;
  localparam EXTENT_W = 4 * PIXEL_BLOCKS_PER_AXIS;
  localparam [11:0] TILE_EDGE = TILE_SIZE[11:0];

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // tile tokens as they enter zs; wb needs only the ends, and the checker
  // compares each begin with the tile that walk handed over
  input wire zs_tile_valid;
  input wire [1:0] zs_tile_kind;
  input wire zs_tile_set;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TILE_COORD_W-1:0] zs_tile_x;
  input wire [TILE_COORD_W-1:0] zs_tile_y;
  input wire [7:0] zs_tile_pass;
  input wire zs_tile_first;
  input wire zs_tile_last;
  input wire zs_tile_buffer;
  input wire zs_tile_final;
  input wire [RT_STATE_W-1:0] zs_tile_rt;
  /* verilator lint_on UNUSEDSIGNAL */

  // tiles as walk opens them
  input wire walk_wb_tile_valid;
  output wire walk_wb_tile_ready;
  input wire walk_wb_tile_set;
  input wire [TILE_COORD_W-1:0] walk_wb_tile_x;
  input wire [TILE_COORD_W-1:0] walk_wb_tile_y;
  input wire [7:0] walk_wb_tile_pass;
  input wire walk_wb_tile_first;
  input wire walk_wb_tile_last;
  input wire walk_wb_tile_buffer;
  input wire walk_wb_tile_final;
  input wire [RT_STATE_W-1:0] walk_wb_tile_rt;

  // rast and the blocks in flight
  input wire rast_tile_done_valid;
  input wire rast_tile_done_set;
  input wire [SET_BLOCKS-1:0] zs_block_idle;
  input wire [SET_BLOCKS-1:0] blend_block_idle;
  output wire [SET_BLOCKS-1:0] wb_block_ready;
  output reg wb_tile_credit_valid;
  output reg wb_tile_credit_set;

  // tile contexts and block preparation
  output reg wb_blend_ctx_valid;
  output reg wb_blend_ctx_set;
  output reg wb_blend_ctx_slot;
  output reg [1:0] wb_blend_ctx_format;
  output reg [63:0] wb_blend_ctx_clear;
  output wire wb_zs_clear_valid;
  output wire wb_zs_clear_set;
  output wire [PIXEL_BLOCK_W-1:0] wb_zs_clear_block;
  output wire wb_zs_clear_load;
  output wire [31:0] wb_zs_clear_value;
  output wire wb_blend_clear_valid;
  output wire wb_blend_clear_set;
  output wire [PIXEL_BLOCK_W-1:0] wb_blend_clear_block;
  output wire wb_blend_clear_slot;
  output wire wb_blend_clear_load;

  // window checks
  output wire check_valid;
  input wire check_ready;
  output wire check_set;
  output wire check_slot;
  output wire [7:0] check_pass;
  output wire [TILE_COORD_W-1:0] check_x;
  output wire [TILE_COORD_W-1:0] check_y;
  output wire check_first;
  output wire check_last;
  output wire check_depth_store;
  output wire [10:0] check_width_m1;
  output wire [10:0] check_height_m1;
  output wire [1:0] check_format;
  output wire [15:0] check_pitch;
  output wire [31:0] check_color_base;
  output wire [31:0] check_depth_base;
  output wire [31:0] check_scratch_color;
  output wire [31:0] check_scratch_depth;
  input wire check_done_valid;
  input wire check_done_set;
  input wire check_done_slot;
  input wire check_done_ok;
  input wire [4*32-1:0] check_done_addr;

  // load and store jobs
  output wire load_valid;
  input wire load_ready;
  output wire load_set;
  output wire load_slot;
  output wire [PIXEL_BLOCK_W-1:0] load_block;
  output wire [3:0] load_nx;
  output wire [3:0] load_ny;
  output wire [7:0] load_pass;
  output wire load_buffer;
  output wire load_rt;
  output wire [1:0] load_format;
  output wire load_resolve;
  output wire [31:0] load_color_addr;
  output wire [16:0] load_color_pitch;
  output wire [2:0] load_color_log2;
  output wire load_depth;
  output wire [31:0] load_depth_addr;
  output wire [16:0] load_depth_pitch;
  output wire [2:0] load_depth_log2;
  input wire load_done_valid;
  input wire load_done_set;
  input wire [PIXEL_BLOCK_W-1:0] load_done_block;
  output wire store_valid;
  input wire store_ready;
  output wire store_set;
  output wire store_slot;
  output wire [PIXEL_BLOCK_W-1:0] store_block;
  output wire [3:0] store_nx;
  output wire [3:0] store_ny;
  output wire [7:0] store_pass;
  output wire store_buffer;
  output wire store_rt;
  output wire [1:0] store_format;
  output wire store_resolve;
  output wire [31:0] store_color_addr;
  output wire [16:0] store_color_pitch;
  output wire [2:0] store_color_log2;
  output wire store_depth;
  output wire [31:0] store_depth_addr;
  output wire [16:0] store_depth_pitch;
  output wire [2:0] store_depth_log2;
  output wire [SEQ_W-1:0] store_seq;
  output wire [5:0] store_tile_w;
  input wire store_done_valid;
  input wire store_done_set;
  input wire [PIXEL_BLOCK_W-1:0] store_done_block;
  input wire started_valid;
  input wire started_set;
  input wire [SEQ_W-1:0] started_seq;
  input wire store_finished_valid;
  input wire store_finished_set;
  input wire store_finished_slot;
  output wire [SLOTS-1:0] tile_started;
  input wire [5:0] chunk_credit;
  output wire [4:0] reserve_chunks;
  input wire [1:0] store_busy;

  // pass buffer release
  output wire be_release_valid;
  output reg be_release_buffer;

  output wire tiles_quiet;
  output wire tiles_progress;

  genvar g;

  // abort end clears every tile and block
  reg  abort_q;
  wire restart = abort_q & ~fe_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
    end
  end

  // tile slots: set s holds its tiles of sequence k in slot k[0]
  reg [SLOTS-1:0] live;
  reg [SLOTS-1:0] checked;
  reg [SLOTS-1:0] failed;
  wire [SLOTS-1:0] end_seen;
  reg [SLOTS-1:0] started;
  reg [SLOTS-1:0] fence;
  reg [SEQ_W-1:0] slot_seq[0:SLOTS-1];
  reg [COUNT_W-1:0] blocks_left[0:SLOTS-1];
  reg [COUNT_W-1:0] unprepared[0:SLOTS-1];
  reg [TILE_W-1:0] tile[0:SLOTS-1];
  reg [4*32-1:0] tile_addr[0:SLOTS-1];
  reg [EXTENT_W-1:0] tile_nx[0:SLOTS-1];
  reg [EXTENT_W-1:0] tile_ny[0:SLOTS-1];
  reg [5:0] tile_width[0:SLOTS-1];
  reg [SLOTS-1:0] dep_valid;
  reg [SLOTS-1:0] dep_slot;
  reg [SEQ_W-1:0] dep_seq[0:SLOTS-1];
  reg [SEQ_W-1:0] alloc_seq[0:1];
  reg [SEQ_W-1:0] end_seq[0:1];
  reg [SEQ_W-1:0] done_count[0:1];

  assign tile_started = started;

  // pass buffers: open from the first tile to the release, gen toggles at
  // each release, and a later pass loads once its predecessor is released
  reg [1:0] open;
  reg [1:0] gen;
  reg [1:0] final_seen;
  reg [LIVE_W-1:0] live_tiles[0:1];

  // incoming tile: it takes the next slot of its set once the tile two
  // before it in the set has completed
  wire [1:0] take_index = {walk_wb_tile_set, alloc_seq[walk_wb_tile_set][0]};
  wire tile_take = walk_wb_tile_valid & ~live[take_index] & ~fe_abort & ~restart;
  wire end_token = zs_tile_valid & (zs_tile_kind == TTOK_TILE_END) & ~fe_abort;
  wire [TILE_W-1:0] take_tile;

  assign walk_wb_tile_ready = tile_take;

  assign take_tile[T_X+:TILE_COORD_W] = walk_wb_tile_x;
  assign take_tile[T_Y+:TILE_COORD_W] = walk_wb_tile_y;
  assign take_tile[T_PASS+:8] = walk_wb_tile_pass;
  assign take_tile[T_FIRST] = walk_wb_tile_first;
  assign take_tile[T_LAST] = walk_wb_tile_last;
  assign take_tile[T_BUFFER] = walk_wb_tile_buffer;
  assign take_tile[T_WIDTH+:11] = walk_wb_tile_rt[RT_SIZE_LSB+:11];
  assign take_tile[T_HEIGHT+:11] = walk_wb_tile_rt[RT_SIZE_LSB+16+:11];
  assign take_tile[T_FORMAT+:2] = walk_wb_tile_rt[RT_FORMAT_LSB+:2];
  assign take_tile[T_DEPTH_STORE] = walk_wb_tile_rt[RT_FORMAT_LSB+2];
  assign take_tile[T_PITCH+:16] = walk_wb_tile_rt[RT_PITCH_LSB+:16];
  assign take_tile[T_CLEAR_DEPTH+:32] = walk_wb_tile_rt[RT_CLEAR_DEPTH_LSB+:32];
  assign take_tile[T_COLOR_BASE+:32] = walk_wb_tile_rt[RT_COLOR_BASE_LSB+:32];
  assign take_tile[T_DEPTH_BASE+:32] = walk_wb_tile_rt[RT_DEPTH_BASE_LSB+:32];
  assign take_tile[T_SCRATCH_COLOR+:32] = walk_wb_tile_rt[RT_SCRATCH_COLOR_LSB+:32];
  assign take_tile[T_SCRATCH_DEPTH+:32] = walk_wb_tile_rt[RT_SCRATCH_DEPTH_LSB+:32];

  // pixels of each block column and row inside the render target, 0 to 8,
  // and of the tile row, worked out once as the tile is taken
  function [3:0] extent;
    input [TILE_COORD_W-1:0] tile_coord;
    input [8:0] block_coord;
    input [10:0] size_m1;
    reg [11:0] start;
    reg [11:0] room;
    begin
      start = {1'b0, tile_coord, {TILE_SHIFT{1'b0}}} + {block_coord[8:0], 3'b000};
      room  = {1'b0, size_m1} + 12'd1 - start;
      if (start > {1'b0, size_m1}) begin
        extent = 4'd0;
      end else if (room >= 12'd8) begin
        extent = 4'd8;
      end else begin
        extent = room[3:0];
      end
    end
  endfunction

  reg [EXTENT_W-1:0] take_nx;
  reg [EXTENT_W-1:0] take_ny;
  wire [11:0] take_room = {1'b0, walk_wb_tile_rt[RT_SIZE_LSB+:11]} + 12'd1 -
      {1'b0, walk_wb_tile_x, {TILE_SHIFT{1'b0}}};
  wire [5:0] take_width = (take_room >= TILE_EDGE) ? TILE_EDGE[5:0] : take_room[5:0];

  always @(*) begin : take_extents
    integer k;
    for (k = 0; k < PIXEL_BLOCKS_PER_AXIS; k = k + 1) begin
      take_nx[4*k+:4] = extent(walk_wb_tile_x, k[8:0], walk_wb_tile_rt[RT_SIZE_LSB+:11]);
      take_ny[4*k+:4] = extent(walk_wb_tile_y, k[8:0], walk_wb_tile_rt[RT_SIZE_LSB+16+:11]);
    end
  end

  // the youngest live tile of the other set at the same position; the new
  // tile stores each block only after that tile has stored it, so that two
  // passes' writes of one tile reach memory in pass order
  wire other_set = ~walk_wb_tile_set;
  wire [1:0] other_slot0 = {other_set, 1'b0};
  wire [1:0] other_slot1 = {other_set, 1'b1};
  wire same0 = live[other_slot0] & (tile[other_slot0][T_X+:TILE_COORD_W] == walk_wb_tile_x) &
      (tile[other_slot0][T_Y+:TILE_COORD_W] == walk_wb_tile_y);
  wire same1 = live[other_slot1] & (tile[other_slot1][T_X+:TILE_COORD_W] == walk_wb_tile_x) &
      (tile[other_slot1][T_Y+:TILE_COORD_W] == walk_wb_tile_y);
  wire pick1 = same1 & (~same0 | (slot_seq[other_slot1] == alloc_seq[other_set] - SEQ_ONE));
  wire begin_dep_valid = same0 | same1;
  wire [SEQ_W-1:0] begin_dep_seq = pick1 ? slot_seq[other_slot1] : slot_seq[other_slot0];

  // a slot's tile has passed zs once the set has counted an end token past
  // its number, which also holds where an end token arrives before the take
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_end
      wire [SEQ_W-1:0] ends_past = end_seq[g/2] - slot_seq[g];
      assign end_seen[g] = (ends_past != {SEQ_W{1'b0}}) & ~ends_past[SEQ_W-1];
    end
  endgenerate

  // window check queue, in tile order
  localparam CHECK_W = 2 + TILE_W;
  wire check_push_ready;
  wire [TILE_W-1:0] check_tile;

  assign check_pass = check_tile[T_PASS+:8];
  assign check_x = check_tile[T_X+:TILE_COORD_W];
  assign check_y = check_tile[T_Y+:TILE_COORD_W];
  assign check_first = check_tile[T_FIRST];
  assign check_last = check_tile[T_LAST];
  assign check_depth_store = check_tile[T_DEPTH_STORE];
  assign check_width_m1 = check_tile[T_WIDTH+:11];
  assign check_height_m1 = check_tile[T_HEIGHT+:11];
  assign check_format = check_tile[T_FORMAT+:2];
  assign check_pitch = check_tile[T_PITCH+:16];
  assign check_color_base = check_tile[T_COLOR_BASE+:32];
  assign check_depth_base = check_tile[T_DEPTH_BASE+:32];
  assign check_scratch_color = check_tile[T_SCRATCH_COLOR+:32];
  assign check_scratch_depth = check_tile[T_SCRATCH_DEPTH+:32];

  // a set holds two tiles at most, so the queue never fills and its level
  // is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(CHECK_W),
      .DEPTH(4)
  ) u_check_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(restart),
      .push_valid(tile_take),
      .push_ready(check_push_ready),
      .push_data({take_index, take_tile}),
      .pop_valid(check_valid),
      .pop_ready(check_ready),
      .pop_data({check_set, check_slot, check_tile}),
      .level()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // tiles in the order they began: the copy takes them in turn, each block
  // of a tile as it retires, and they complete in the same order
  wire [1:0] check_index = {check_done_set, check_done_slot};
  reg [1:0] order_slot[0:SLOTS-1];
  reg [2:0] order_in;
  reg [2:0] order_copy;
  reg [2:0] order_out;
  reg [COUNT_W-1:0] blocks_taken[0:SLOTS-1];
  wire [1:0] copy_slot = order_slot[order_copy[1:0]];
  wire copy_pending = (order_copy != order_in);
  wire copy_passed = copy_pending & (blocks_taken[copy_slot] == ALL_BLOCKS);
  wire copy_valid = copy_pending & live[copy_slot] & (blocks_taken[copy_slot] != ALL_BLOCKS);
  wire [SEQ_W-1:0] copy_seq = slot_seq[copy_slot];
  wire copy_advance;
  wire [1:0] complete_slot = order_slot[order_out[1:0]];
  wire tile_complete_go = (order_out != order_in) & live[complete_slot] &
      (blocks_left[complete_slot] == 0);
  wire complete_buffer = tile[complete_slot][T_BUFFER];
  wire [1:0] started_index = {started_set, started_seq[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_in   <= 3'd0;
      order_copy <= 3'd0;
      order_out  <= 3'd0;
    end else if (restart) begin
      order_in   <= 3'd0;
      order_copy <= 3'd0;
      order_out  <= 3'd0;
    end else begin
      if (tile_take) begin
        order_in <= order_in + 3'd1;
      end
      if (copy_passed) begin
        order_copy <= order_copy + 3'd1;
      end
      if (tile_complete_go) begin
        order_out <= order_out + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (tile_take) begin
      order_slot[order_in[1:0]] <= take_index;
    end
  end

  // block phases, ready bits and jobs
  wire prep_fire;
  wire prep_is_load;
  wire [1:0] prep_slot;
  wire loaded_now;
  wire [1:0] loaded_slot;
  wire store_fire;
  wire finish_valid;
  wire [1:0] done_slot;
  wire [SLOTS-1:0] slot_loaded;
  wire [SLOTS*SEQ_W-1:0] slot_seqs;
  wire [SLOTS*TILE_W-1:0] slot_tiles;
  wire [SLOTS*4*32-1:0] slot_addrs;
  wire [SLOTS*SEQ_W-1:0] dep_seqs;
  wire [SLOTS*EXTENT_W-1:0] slot_nx;
  wire [SLOTS*EXTENT_W-1:0] slot_ny;
  wire [SLOTS*6-1:0] slot_widths;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign slot_loaded[g] = (unprepared[g] == 0);
      assign slot_seqs[g*SEQ_W+:SEQ_W] = slot_seq[g];
      assign slot_tiles[g*TILE_W+:TILE_W] = tile[g];
      assign slot_addrs[g*4*32+:4*32] = tile_addr[g];
      assign dep_seqs[g*SEQ_W+:SEQ_W] = dep_seq[g];
      assign slot_nx[g*EXTENT_W+:EXTENT_W] = tile_nx[g];
      assign slot_ny[g*EXTENT_W+:EXTENT_W] = tile_ny[g];
      assign slot_widths[g*6+:6] = tile_width[g];
    end
  endgenerate

  chd_wb_blocks #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .restart(restart),
      .rast_tile_done_valid(rast_tile_done_valid),
      .rast_tile_done_set(rast_tile_done_set),
      .zs_block_idle(zs_block_idle),
      .blend_block_idle(blend_block_idle),
      .wb_block_ready(wb_block_ready),
      .live(live),
      .checked(checked),
      .failed(failed),
      .end_seen(end_seen),
      .started(started),
      .fence(fence),
      .slot_loaded(slot_loaded),
      .slot_seqs(slot_seqs),
      .slot_tiles(slot_tiles),
      .slot_addrs(slot_addrs),
      .slot_nx(slot_nx),
      .slot_ny(slot_ny),
      .slot_widths(slot_widths),
      .dep_valid(dep_valid),
      .dep_slot(dep_slot),
      .dep_seqs(dep_seqs),
      .done_counts({done_count[1], done_count[0]}),
      .gen(gen),
      .copy_valid(copy_valid),
      .copy_set(copy_slot[1]),
      .copy_seq(copy_seq),
      .copy_advance(copy_advance),
      .chunk_credit(chunk_credit),
      .reserve_chunks(reserve_chunks),
      .wb_zs_clear_valid(wb_zs_clear_valid),
      .wb_zs_clear_set(wb_zs_clear_set),
      .wb_zs_clear_block(wb_zs_clear_block),
      .wb_zs_clear_load(wb_zs_clear_load),
      .wb_zs_clear_value(wb_zs_clear_value),
      .wb_blend_clear_valid(wb_blend_clear_valid),
      .wb_blend_clear_set(wb_blend_clear_set),
      .wb_blend_clear_block(wb_blend_clear_block),
      .wb_blend_clear_slot(wb_blend_clear_slot),
      .wb_blend_clear_load(wb_blend_clear_load),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_set(load_set),
      .load_slot(load_slot),
      .load_block(load_block),
      .load_nx(load_nx),
      .load_ny(load_ny),
      .load_pass(load_pass),
      .load_buffer(load_buffer),
      .load_rt(load_rt),
      .load_format(load_format),
      .load_resolve(load_resolve),
      .load_color_addr(load_color_addr),
      .load_color_pitch(load_color_pitch),
      .load_color_log2(load_color_log2),
      .load_depth(load_depth),
      .load_depth_addr(load_depth_addr),
      .load_depth_pitch(load_depth_pitch),
      .load_depth_log2(load_depth_log2),
      .load_done_valid(load_done_valid),
      .load_done_set(load_done_set),
      .load_done_block(load_done_block),
      .store_valid(store_valid),
      .store_ready(store_ready),
      .store_set(store_set),
      .store_slot(store_slot),
      .store_block(store_block),
      .store_nx(store_nx),
      .store_ny(store_ny),
      .store_pass(store_pass),
      .store_buffer(store_buffer),
      .store_rt(store_rt),
      .store_format(store_format),
      .store_resolve(store_resolve),
      .store_color_addr(store_color_addr),
      .store_color_pitch(store_color_pitch),
      .store_color_log2(store_color_log2),
      .store_depth(store_depth),
      .store_depth_addr(store_depth_addr),
      .store_depth_pitch(store_depth_pitch),
      .store_depth_log2(store_depth_log2),
      .store_seq(store_seq),
      .store_tile_w(store_tile_w),
      .store_done_valid(store_done_valid),
      .store_done_set(store_done_set),
      .store_done_block(store_done_block),
      .store_finished_valid(store_finished_valid),
      .store_finished_set(store_finished_set),
      .store_finished_slot(store_finished_slot),
      .prep_fire(prep_fire),
      .prep_is_load(prep_is_load),
      .prep_slot(prep_slot),
      .loaded_now(loaded_now),
      .loaded_slot(loaded_slot),
      .store_fire(store_fire),
      .finish_valid(finish_valid),
      .done_slot(done_slot)
  );

  wire prepared_now = prep_fire & ~prep_is_load;

  always @(posedge clk or negedge rst_n) begin : slot_track
    integer i;
    if (!rst_n) begin
      live      <= {SLOTS{1'b0}};
      checked   <= {SLOTS{1'b0}};
      failed    <= {SLOTS{1'b0}};
      started   <= {SLOTS{1'b0}};
      fence     <= {SLOTS{1'b0}};
      dep_valid <= {SLOTS{1'b0}};
      dep_slot  <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_seq[i] <= {SEQ_W{1'b0}};
        dep_seq[i] <= {SEQ_W{1'b0}};
        blocks_left[i] <= {COUNT_W{1'b0}};
        unprepared[i] <= {COUNT_W{1'b0}};
        blocks_taken[i] <= {COUNT_W{1'b0}};
      end
      alloc_seq[0]  <= {SEQ_W{1'b0}};
      alloc_seq[1]  <= {SEQ_W{1'b0}};
      end_seq[0]    <= {SEQ_W{1'b0}};
      end_seq[1]    <= {SEQ_W{1'b0}};
      done_count[0] <= {SEQ_W{1'b0}};
      done_count[1] <= {SEQ_W{1'b0}};
    end else if (restart) begin
      live          <= {SLOTS{1'b0}};
      checked       <= {SLOTS{1'b0}};
      failed        <= {SLOTS{1'b0}};
      started       <= {SLOTS{1'b0}};
      dep_valid     <= {SLOTS{1'b0}};
      alloc_seq[0]  <= {SEQ_W{1'b0}};
      alloc_seq[1]  <= {SEQ_W{1'b0}};
      end_seq[0]    <= {SEQ_W{1'b0}};
      end_seq[1]    <= {SEQ_W{1'b0}};
      done_count[0] <= {SEQ_W{1'b0}};
      done_count[1] <= {SEQ_W{1'b0}};
    end else begin
      if (rast_tile_done_valid && !fe_abort) begin
        done_count[rast_tile_done_set] <= done_count[rast_tile_done_set] + SEQ_ONE;
      end
      if (tile_take) begin
        alloc_seq[walk_wb_tile_set] <= alloc_seq[walk_wb_tile_set] + SEQ_ONE;
      end
      if (end_token) begin
        end_seq[zs_tile_set] <= end_seq[zs_tile_set] + SEQ_ONE;
      end
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (tile_take && take_index == i[1:0]) begin
          live[i] <= 1'b1;
          checked[i] <= 1'b0;
          failed[i] <= 1'b0;
          started[i] <= 1'b0;
          slot_seq[i] <= alloc_seq[walk_wb_tile_set];
          blocks_left[i] <= ALL_BLOCKS;
          unprepared[i] <= ALL_BLOCKS;
          blocks_taken[i] <= {COUNT_W{1'b0}};
          fence[i] <= gen[~walk_wb_tile_buffer] ^ open[~walk_wb_tile_buffer];
          dep_valid[i] <= begin_dep_valid;
          dep_slot[i] <= pick1;
          dep_seq[i] <= begin_dep_seq;
        end else begin
          if (check_done_valid && check_index == i[1:0]) begin
            checked[i] <= 1'b1;
            failed[i]  <= ~check_done_ok;
          end
          if (started_valid && started_index == i[1:0] && slot_seq[i] == started_seq) begin
            started[i] <= 1'b1;
          end
          if (copy_advance && copy_slot == i[1:0]) begin
            blocks_taken[i] <= blocks_taken[i] + 1'b1;
          end
          unprepared[i] <= unprepared[i] -
              {{(COUNT_W - 1) {1'b0}}, prepared_now && prep_slot == i[1:0]} -
              {{(COUNT_W - 1) {1'b0}}, loaded_now && loaded_slot == i[1:0]};
          if (finish_valid && done_slot == i[1:0]) begin
            blocks_left[i] <= blocks_left[i] - 1'b1;
          end
          if (tile_complete_go && complete_slot == i[1:0]) begin
            live[i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (tile_take) begin
      tile[take_index] <= take_tile;
      tile_nx[take_index] <= take_nx;
      tile_ny[take_index] <= take_ny;
      tile_width[take_index] <= take_width;
    end
    if (check_done_valid) begin
      tile_addr[check_index] <= check_done_addr;
    end
  end

  // tile contexts for blend
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_blend_ctx_valid <= 1'b0;
    end else begin
      wb_blend_ctx_valid <= tile_take;
    end
  end

  always @(posedge clk) begin
    if (tile_take) begin
      wb_blend_ctx_set    <= walk_wb_tile_set;
      wb_blend_ctx_slot   <= take_index[0];
      wb_blend_ctx_format <= walk_wb_tile_rt[RT_FORMAT_LSB+:2];
      wb_blend_ctx_clear  <= walk_wb_tile_rt[RT_CLEAR_COLOR_LSB+:64];
    end
  end

  // credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_tile_credit_valid <= 1'b0;
      wb_tile_credit_set   <= 1'b0;
    end else begin
      wb_tile_credit_valid <= tile_complete_go & ~fe_abort & ~abort_q;
      wb_tile_credit_set   <= complete_slot[1];
    end
  end

  // pass buffers and release; passes release in order, so a pass that
  // finishes early waits for its predecessor and frames complete in order
  reg [1:0] release_go;
  reg release_next;
  reg release_sent;

  always @(*) begin : release_select
    integer i;
    for (i = 0; i < 2; i = i + 1) begin
      release_go[i] = final_seen[i] & (live_tiles[i] == 0) & ~store_busy[i] & ~fe_abort &
          ~release_sent & (release_next == i[0]);
    end
  end

  wire release_pick = release_next;

  always @(posedge clk or negedge rst_n) begin : buffer_track
    integer i;
    if (!rst_n) begin
      open              <= 2'b00;
      gen               <= 2'b00;
      final_seen        <= 2'b00;
      live_tiles[0]     <= {LIVE_W{1'b0}};
      live_tiles[1]     <= {LIVE_W{1'b0}};
      release_sent      <= 1'b0;
      be_release_buffer <= 1'b0;
      release_next      <= 1'b0;
    end else if (restart) begin
      release_next  <= 1'b0;
      open          <= 2'b00;
      gen           <= 2'b00;
      final_seen    <= 2'b00;
      live_tiles[0] <= {LIVE_W{1'b0}};
      live_tiles[1] <= {LIVE_W{1'b0}};
      release_sent  <= 1'b0;
    end else begin
      release_sent      <= |release_go;
      be_release_buffer <= release_pick;
      if (|release_go) begin
        release_next <= ~release_next;
      end
      for (i = 0; i < 2; i = i + 1) begin
        live_tiles[i] <= live_tiles[i] +
            ((tile_take && walk_wb_tile_buffer == i[0]) ? 8'd1 : 8'd0) -
            ((tile_complete_go && complete_buffer == i[0]) ? 8'd1 : 8'd0);
        if (tile_take && walk_wb_tile_buffer == i[0]) begin
          open[i] <= 1'b1;
          if (walk_wb_tile_final) begin
            final_seen[i] <= 1'b1;
          end
        end
        if (release_go[i] && release_pick == i[0]) begin
          open[i] <= 1'b0;
          gen[i] <= ~gen[i];
          final_seen[i] <= 1'b0;
        end
      end
    end
  end

  // an abort that starts as a release goes out frees both buffers anyway, so
  // the release is withheld and never reaches the front end inside an abort
  assign be_release_valid = release_sent & ~fe_abort;

  // a tile must still be stored unless the abort dropped it
  reg must_store;

  always @(*) begin : store_pending
    integer i;
    must_store = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (live[i] && (!fe_abort || (started[i] && tile[i][T_LAST]))) begin
        must_store = 1'b1;
      end
    end
  end

  assign tiles_quiet = ~must_store & ~check_valid & ~load_valid & ~store_valid &
      ~wb_zs_clear_valid & ~wb_blend_ctx_valid;
  assign tiles_progress = prep_fire | store_fire | tile_take | end_token;

  // the check queue never fills: a set holds at most two tiles
  wire unused_check_ready = check_push_ready;

endmodule
