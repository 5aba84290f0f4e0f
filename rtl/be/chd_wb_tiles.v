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
    store_done_valid,
    store_done_set,
    store_done_block,
    store_started_valid,
    store_started_set,
    store_started_slot,
    store_finished_valid,
    store_finished_set,
    store_finished_slot,
    tile_started,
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
  /* verilator lint_on UNUSEDPARAM */

  localparam SET_BLOCKS = 2 * PIXEL_BLOCKS;
  localparam SET_BLOCK_W = PIXEL_BLOCK_W + 1;
  localparam SLOTS = 4;
  localparam COUNT_W = PIXEL_BLOCK_W + 1;
  localparam [COUNT_W-1:0] ALL_BLOCKS = PIXEL_BLOCKS[COUNT_W-1:0];
  localparam LIVE_W = 8;
  localparam [1:0] PHASE_WAIT = 2'd0;
  localparam [1:0] PHASE_LOAD = 2'd1;
  localparam [1:0] PHASE_READY = 2'd2;
  localparam [1:0] PHASE_STORE = 2'd3;

  // render-target words 12 to 21 in the tile token
  localparam RT_STATE_W = 10 * 32;
  localparam RT_SIZE_LSB = 0;
  localparam RT_FORMAT_LSB = 32;
  localparam RT_COLOR_BASE_LSB = 64;
  localparam RT_PITCH_LSB = 96;
  localparam RT_DEPTH_BASE_LSB = 128;
  localparam RT_SCRATCH_COLOR_LSB = 160;
  localparam RT_SCRATCH_DEPTH_LSB = 192;
  localparam RT_CLEAR_COLOR_LSB = 224;
  localparam RT_CLEAR_DEPTH_LSB = 288;

  // tile record
  localparam T_X = 0;
  localparam T_Y = T_X + TILE_COORD_W;
  localparam T_PASS = T_Y + TILE_COORD_W;
  localparam T_FIRST = T_PASS + 8;
  localparam T_LAST = T_FIRST + 1;
  localparam T_BUFFER = T_LAST + 1;
  localparam T_WIDTH = T_BUFFER + 1;
  localparam T_HEIGHT = T_WIDTH + 11;
  localparam T_FORMAT = T_HEIGHT + 11;
  localparam T_DEPTH_STORE = T_FORMAT + 2;
  localparam T_PITCH = T_DEPTH_STORE + 1;
  localparam T_CLEAR_DEPTH = T_PITCH + 16;
  localparam T_COLOR_BASE = T_CLEAR_DEPTH + 32;
  localparam T_DEPTH_BASE = T_COLOR_BASE + 32;
  localparam T_SCRATCH_COLOR = T_DEPTH_BASE + 32;
  localparam T_SCRATCH_DEPTH = T_SCRATCH_COLOR + 32;
  localparam TILE_W = T_SCRATCH_DEPTH + 32;

  // job record
  localparam J_SET = 0;
  localparam J_SLOT = 1;
  localparam J_BLOCK = 2;
  localparam J_NX = J_BLOCK + PIXEL_BLOCK_W;
  localparam J_NY = J_NX + 4;
  localparam J_PASS = J_NY + 4;
  localparam J_BUFFER = J_PASS + 8;
  localparam J_RT = J_BUFFER + 1;
  localparam J_FORMAT = J_RT + 1;
  localparam J_RESOLVE = J_FORMAT + 2;
  localparam J_COLOR_ADDR = J_RESOLVE + 1;
  localparam J_COLOR_PITCH = J_COLOR_ADDR + 32;
  localparam J_COLOR_LOG2 = J_COLOR_PITCH + 17;
  localparam J_DEPTH = J_COLOR_LOG2 + 3;
  localparam J_DEPTH_ADDR = J_DEPTH + 1;
  localparam J_DEPTH_PITCH = J_DEPTH_ADDR + 32;
  localparam J_DEPTH_LOG2 = J_DEPTH_PITCH + 17;
  localparam JOB_W = J_DEPTH_LOG2 + 3;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // tile tokens as they enter zs
  input wire zs_tile_valid;
  input wire [1:0] zs_tile_kind;
  input wire zs_tile_set;
  input wire [TILE_COORD_W-1:0] zs_tile_x;
  input wire [TILE_COORD_W-1:0] zs_tile_y;
  input wire [7:0] zs_tile_pass;
  input wire zs_tile_first;
  input wire zs_tile_last;
  input wire zs_tile_buffer;
  input wire zs_tile_final;
  input wire [RT_STATE_W-1:0] zs_tile_rt;

  // rast and the blocks in flight
  input wire rast_tile_done_valid;
  input wire rast_tile_done_set;
  input wire [SET_BLOCKS-1:0] zs_block_idle;
  input wire [SET_BLOCKS-1:0] blend_block_idle;
  output reg [SET_BLOCKS-1:0] wb_block_ready;
  output reg wb_tile_credit_valid;
  output reg wb_tile_credit_set;

  // tile contexts and block preparation
  output reg wb_blend_ctx_valid;
  output reg wb_blend_ctx_set;
  output reg wb_blend_ctx_slot;
  output reg [1:0] wb_blend_ctx_format;
  output reg [63:0] wb_blend_ctx_clear;
  output reg wb_zs_clear_valid;
  output reg wb_zs_clear_set;
  output reg [PIXEL_BLOCK_W-1:0] wb_zs_clear_block;
  output reg wb_zs_clear_load;
  output reg [31:0] wb_zs_clear_value;
  output reg wb_blend_clear_valid;
  output reg wb_blend_clear_set;
  output reg [PIXEL_BLOCK_W-1:0] wb_blend_clear_block;
  output reg wb_blend_clear_slot;
  output reg wb_blend_clear_load;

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
  output reg load_valid;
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
  output reg store_valid;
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
  input wire store_done_valid;
  input wire store_done_set;
  input wire [PIXEL_BLOCK_W-1:0] store_done_block;
  input wire store_started_valid;
  input wire store_started_set;
  input wire store_started_slot;
  input wire store_finished_valid;
  input wire store_finished_set;
  input wire store_finished_slot;
  output wire [SLOTS-1:0] tile_started;
  input wire [1:0] store_busy;

  // pass buffer release
  output reg be_release_valid;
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
  reg [SLOTS-1:0] end_seen;
  reg [SLOTS-1:0] started;
  reg [SLOTS-1:0] fence;
  reg [1:0] slot_seq[0:SLOTS-1];
  reg [COUNT_W-1:0] blocks_left[0:SLOTS-1];
  reg [COUNT_W-1:0] unprepared[0:SLOTS-1];
  reg [TILE_W-1:0] tile[0:SLOTS-1];
  reg [4*32-1:0] tile_addr[0:SLOTS-1];
  reg [1:0] alloc_seq[0:1];
  reg [1:0] done_count[0:1];

  assign tile_started = started;

  // pass buffers: open from the first tile to the release, gen toggles at
  // each release, and a later pass loads once its predecessor is released
  reg [1:0] open;
  reg [1:0] gen;
  reg [1:0] final_seen;
  reg [LIVE_W-1:0] live_tiles[0:1];

  // incoming tile
  wire begin_token = zs_tile_valid & (zs_tile_kind == TTOK_TILE_BEGIN) & ~fe_abort;
  wire end_token = zs_tile_valid & (zs_tile_kind == TTOK_TILE_END) & ~fe_abort;
  wire [1:0] begin_index = {zs_tile_set, alloc_seq[zs_tile_set][0]};
  wire [1:0] end_index = {zs_tile_set, ~alloc_seq[zs_tile_set][0]};
  wire [TILE_W-1:0] begin_tile;

  assign begin_tile[T_X+:TILE_COORD_W] = zs_tile_x;
  assign begin_tile[T_Y+:TILE_COORD_W] = zs_tile_y;
  assign begin_tile[T_PASS+:8] = zs_tile_pass;
  assign begin_tile[T_FIRST] = zs_tile_first;
  assign begin_tile[T_LAST] = zs_tile_last;
  assign begin_tile[T_BUFFER] = zs_tile_buffer;
  assign begin_tile[T_WIDTH+:11] = zs_tile_rt[RT_SIZE_LSB+:11];
  assign begin_tile[T_HEIGHT+:11] = zs_tile_rt[RT_SIZE_LSB+16+:11];
  assign begin_tile[T_FORMAT+:2] = zs_tile_rt[RT_FORMAT_LSB+:2];
  assign begin_tile[T_DEPTH_STORE] = zs_tile_rt[RT_FORMAT_LSB+2];
  assign begin_tile[T_PITCH+:16] = zs_tile_rt[RT_PITCH_LSB+:16];
  assign begin_tile[T_CLEAR_DEPTH+:32] = zs_tile_rt[RT_CLEAR_DEPTH_LSB+:32];
  assign begin_tile[T_COLOR_BASE+:32] = zs_tile_rt[RT_COLOR_BASE_LSB+:32];
  assign begin_tile[T_DEPTH_BASE+:32] = zs_tile_rt[RT_DEPTH_BASE_LSB+:32];
  assign begin_tile[T_SCRATCH_COLOR+:32] = zs_tile_rt[RT_SCRATCH_COLOR_LSB+:32];
  assign begin_tile[T_SCRATCH_DEPTH+:32] = zs_tile_rt[RT_SCRATCH_DEPTH_LSB+:32];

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
      .push_valid(begin_token),
      .push_ready(check_push_ready),
      .push_data({begin_index, begin_tile}),
      .pop_valid(check_valid),
      .pop_ready(check_ready),
      .pop_data({check_set, check_slot, check_tile}),
      .level()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // blocks: phase and the sequence of the tile the phase refers to
  reg [1:0] phase[0:SET_BLOCKS-1];
  reg [1:0] owner[0:SET_BLOCKS-1];
  reg [SET_BLOCKS-1:0] zs_idle_q;
  reg [SET_BLOCKS-1:0] blend_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zs_idle_q    <= {SET_BLOCKS{1'b0}};
      blend_idle_q <= {SET_BLOCKS{1'b0}};
    end else begin
      zs_idle_q    <= zs_block_idle;
      blend_idle_q <= blend_block_idle;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the slot is the set and the low bit of the tile's sequence number
  function [1:0] slot_index;
    input [SET_BLOCK_W-1:0] set_block;
    input [1:0] seq;
    begin
      slot_index = {set_block[SET_BLOCK_W-1], seq[0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pixels of a block inside the render target, 0 to 8 each way
  function [3:0] extent;
    input [TILE_COORD_W-1:0] tile_coord;
    input [PIXEL_BLOCK_W/2:0] block_coord;
    input [10:0] size_m1;
    reg [11:0] start;
    reg [11:0] room;
    begin
      start = ({1'b0, tile_coord, {TILE_SHIFT{1'b0}}}) + {{(12 - 3 - PIXEL_BLOCK_W / 2 - 1) {1'b0}},
                                                           block_coord, 3'b000};
      room = {1'b0, size_m1} + 12'd1 - start;
      if (start > {1'b0, size_m1}) begin
        extent = 4'd0;
      end else if (room >= 12'd8) begin
        extent = 4'd8;
      end else begin
        extent = room[3:0];
      end
    end
  endfunction

  reg [SET_BLOCKS-1:0] prep_want;
  reg [SET_BLOCKS-1:0] prep_load;
  reg [SET_BLOCKS-1:0] store_want;
  reg [SET_BLOCKS-1:0] skip_want;
  reg [JOB_W-1:0] load_job;
  reg [JOB_W-1:0] store_job;
  wire load_free = ~load_valid | load_ready;
  wire store_free = ~store_valid | store_ready;

  generate
    for (g = 0; g < SET_BLOCKS; g = g + 1) begin : g_want
      localparam [SET_BLOCK_W-1:0] SB = g;
      localparam BX_INDEX = g % PIXEL_BLOCKS_PER_AXIS;
      localparam BY_INDEX = (g % PIXEL_BLOCKS) / PIXEL_BLOCKS_PER_AXIS;
      localparam [PIXEL_BLOCK_W/2:0] BX = BX_INDEX[PIXEL_BLOCK_W/2:0];
      localparam [PIXEL_BLOCK_W/2:0] BY = BY_INDEX[PIXEL_BLOCK_W/2:0];
      wire [1:0] slot = slot_index(SB, owner[g]);
      wire [TILE_W-1:0] info = tile[slot];
      wire owned = live[slot] & (slot_seq[slot] == owner[g]);
      wire [3:0] nx = extent(info[T_X+:TILE_COORD_W], BX, info[T_WIDTH+:11]);
      wire [3:0] ny = extent(info[T_Y+:TILE_COORD_W], BY, info[T_HEIGHT+:11]);
      wire empty = (nx == 0) | (ny == 0);
      wire buffer = info[T_BUFFER];
      wire loads = ~info[T_FIRST] & ~empty;
      wire fence_ok = (gen[~buffer] == fence[slot]);
      wire ready_to_prep = owned & checked[slot] & ~failed[slot] & ~fe_abort;
      wire rt_continue = ~fe_abort | (started[slot] & info[T_LAST]);

      // a render-target tile starts its store only once every block of it is
      // prepared, so an abort can complete it without new clears or loads;
      // and a 16-byte block row shares its beat with the next block's, so no
      // block of a loading tile is stored before every block of it is loaded
      wire loads_done = (info[T_FIRST] & ~info[T_LAST]) | (unprepared[slot] == 0);

      always @(*) begin
        prep_load[g] = loads;
        prep_want[g] = (phase[g] == PHASE_WAIT) & ready_to_prep & (~loads | (fence_ok & load_free));
        skip_want[g] = (phase[g] == PHASE_READY) & owned & end_seen[slot] & empty & ~fe_abort;
        store_want[g] = (phase[g] == PHASE_READY) & owned & end_seen[slot] & ~empty &
            zs_idle_q[g] & blend_idle_q[g] & rt_continue & loads_done & store_free;
      end
    end
  endgenerate

  // lowest wanting block first
  reg prep_go;
  reg [SET_BLOCK_W-1:0] prep_sb;
  reg store_go;
  reg [SET_BLOCK_W-1:0] store_sb;
  reg skip_go;
  reg [SET_BLOCK_W-1:0] skip_sb;

  always @(*) begin : block_pick
    integer i;
    prep_go  = 1'b0;
    prep_sb  = {SET_BLOCK_W{1'b0}};
    store_go = 1'b0;
    store_sb = {SET_BLOCK_W{1'b0}};
    skip_go  = 1'b0;
    skip_sb  = {SET_BLOCK_W{1'b0}};
    for (i = SET_BLOCKS - 1; i >= 0; i = i - 1) begin
      if (prep_want[i]) begin
        prep_go = 1'b1;
        prep_sb = i[SET_BLOCK_W-1:0];
      end
      if (store_want[i]) begin
        store_go = 1'b1;
        store_sb = i[SET_BLOCK_W-1:0];
      end
      if (skip_want[i]) begin
        skip_go = 1'b1;
        skip_sb = i[SET_BLOCK_W-1:0];
      end
    end
  end

  wire [1:0] prep_slot = slot_index(prep_sb, owner[prep_sb]);
  wire [TILE_W-1:0] prep_info = tile[prep_slot];
  wire prep_is_load = prep_load[prep_sb];
  wire [1:0] store_index = slot_index(store_sb, owner[store_sb]);
  wire [TILE_W-1:0] store_info = tile[store_index];

  // job fields of a block
  function [JOB_W-1:0] job_of;
    input [SET_BLOCK_W-1:0] set_block;
    input slot;
    input [TILE_W-1:0] info;
    input [4*32-1:0] addr;
    input is_load;
    reg [JOB_W-1:0] job;
    reg [PIXEL_BLOCK_W/2:0] bx;
    reg [PIXEL_BLOCK_W/2:0] by;
    reg [11:0] padded;
    reg [2:0] format_log2;
    reg [2:0] sample_log2;
    reg resolve;
    begin
      job = {JOB_W{1'b0}};
      bx = {1'b0, set_block[PIXEL_BLOCK_W/2-1:0]};
      by = {1'b0, set_block[PIXEL_BLOCK_W-1:PIXEL_BLOCK_W/2]};
      padded = ({1'b0, info[T_WIDTH+:11]} | 12'h00F) + 12'd1;
      format_log2 = (info[T_FORMAT+:2] == FMT_RGBA8) ? 3'd2 :
          (info[T_FORMAT+:2] == FMT_RGB565) ? 3'd1 : 3'd3;
      sample_log2 = (SAMPLES > 1) ? 3'd2 : 3'd0;
      resolve = ~is_load & info[T_LAST];
      job[J_SET] = set_block[SET_BLOCK_W-1];
      job[J_SLOT] = slot;
      job[J_BLOCK+:PIXEL_BLOCK_W] = set_block[PIXEL_BLOCK_W-1:0];
      job[J_NX+:4] = extent(info[T_X+:TILE_COORD_W], bx, info[T_WIDTH+:11]);
      job[J_NY+:4] = extent(info[T_Y+:TILE_COORD_W], by, info[T_HEIGHT+:11]);
      job[J_PASS+:8] = info[T_PASS+:8];
      job[J_BUFFER] = info[T_BUFFER];
      job[J_RT] = resolve;
      job[J_FORMAT+:2] = info[T_FORMAT+:2];
      job[J_RESOLVE] = resolve & (SAMPLES > 1);
      job[J_COLOR_ADDR+:32] = is_load ? addr[0+:32] : addr[64+:32];
      job[J_COLOR_PITCH+:17] = resolve ? {1'b0, info[T_PITCH+:16]} :
          ({5'd0, padded} << (sample_log2 + format_log2));
      job[J_COLOR_LOG2+:3] = resolve ? format_log2 : sample_log2 + format_log2;
      job[J_DEPTH] = is_load | ~info[T_LAST] | info[T_DEPTH_STORE];
      job[J_DEPTH_ADDR+:32] = is_load ? addr[32+:32] : addr[96+:32];
      job[J_DEPTH_PITCH+:17] = {5'd0, padded} << (sample_log2 + 3'd2);
      job[J_DEPTH_LOG2+:3] = sample_log2 + 3'd2;
      job_of = job;
    end
  endfunction

  // prep, load and store actions; a block leaves its tile by a store
  // read-out or a skip, and a tile counts its blocks off as their stores
  // leave the sequencer or they are skipped, one per cycle
  wire prep_fire = prep_go;
  wire store_fire = store_go;
  wire skip_fire = skip_go & ~store_done_valid & ~store_finished_valid;
  wire [SET_BLOCK_W-1:0] done_sb = store_done_valid ? {store_done_set, store_done_block} : skip_sb;
  wire done_valid = store_done_valid | skip_fire;
  wire [1:0] skip_slot = slot_index(skip_sb, owner[skip_sb]);
  wire finish_valid = store_finished_valid | skip_fire;
  wire [1:0] done_slot = store_finished_valid ? {store_finished_set, store_finished_slot} : skip_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_zs_clear_valid    <= 1'b0;
      wb_blend_clear_valid <= 1'b0;
      load_valid           <= 1'b0;
      store_valid          <= 1'b0;
      wb_blend_ctx_valid   <= 1'b0;
    end else begin
      wb_zs_clear_valid    <= prep_fire;
      wb_blend_clear_valid <= prep_fire;
      wb_blend_ctx_valid   <= begin_token;
      if (prep_fire && prep_is_load) begin
        load_valid <= 1'b1;
      end else if (load_ready) begin
        load_valid <= 1'b0;
      end
      if (store_fire) begin
        store_valid <= 1'b1;
      end else if (store_ready) begin
        store_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (prep_fire) begin
      wb_zs_clear_set      <= prep_sb[SET_BLOCK_W-1];
      wb_zs_clear_block    <= prep_sb[PIXEL_BLOCK_W-1:0];
      wb_zs_clear_load     <= prep_is_load;
      wb_zs_clear_value    <= prep_info[T_CLEAR_DEPTH+:32];
      wb_blend_clear_set   <= prep_sb[SET_BLOCK_W-1];
      wb_blend_clear_block <= prep_sb[PIXEL_BLOCK_W-1:0];
      wb_blend_clear_slot  <= prep_slot[0];
      wb_blend_clear_load  <= prep_is_load;
    end
    if (prep_fire && prep_is_load) begin
      load_job <= job_of(prep_sb, prep_slot[0], prep_info, tile_addr[prep_slot], 1'b1);
    end
    if (store_fire) begin
      store_job <= job_of(store_sb, store_index[0], store_info, tile_addr[store_index], 1'b0);
    end
    if (begin_token) begin
      wb_blend_ctx_set    <= zs_tile_set;
      wb_blend_ctx_slot   <= begin_index[0];
      wb_blend_ctx_format <= zs_tile_rt[RT_FORMAT_LSB+:2];
      wb_blend_ctx_clear  <= zs_tile_rt[RT_CLEAR_COLOR_LSB+:64];
    end
  end


  assign load_set = load_job[J_SET];
  assign load_slot = load_job[J_SLOT];
  assign load_block = load_job[J_BLOCK+:PIXEL_BLOCK_W];
  assign load_nx = load_job[J_NX+:4];
  assign load_ny = load_job[J_NY+:4];
  assign load_pass = load_job[J_PASS+:8];
  assign load_buffer = load_job[J_BUFFER];
  assign load_rt = load_job[J_RT];
  assign load_format = load_job[J_FORMAT+:2];
  assign load_resolve = load_job[J_RESOLVE];
  assign load_color_addr = load_job[J_COLOR_ADDR+:32];
  assign load_color_pitch = load_job[J_COLOR_PITCH+:17];
  assign load_color_log2 = load_job[J_COLOR_LOG2+:3];
  assign load_depth = load_job[J_DEPTH];
  assign load_depth_addr = load_job[J_DEPTH_ADDR+:32];
  assign load_depth_pitch = load_job[J_DEPTH_PITCH+:17];
  assign load_depth_log2 = load_job[J_DEPTH_LOG2+:3];

  assign store_set = store_job[J_SET];
  assign store_slot = store_job[J_SLOT];
  assign store_block = store_job[J_BLOCK+:PIXEL_BLOCK_W];
  assign store_nx = store_job[J_NX+:4];
  assign store_ny = store_job[J_NY+:4];
  assign store_pass = store_job[J_PASS+:8];
  assign store_buffer = store_job[J_BUFFER];
  assign store_rt = store_job[J_RT];
  assign store_format = store_job[J_FORMAT+:2];
  assign store_resolve = store_job[J_RESOLVE];
  assign store_color_addr = store_job[J_COLOR_ADDR+:32];
  assign store_color_pitch = store_job[J_COLOR_PITCH+:17];
  assign store_color_log2 = store_job[J_COLOR_LOG2+:3];
  assign store_depth = store_job[J_DEPTH];
  assign store_depth_addr = store_job[J_DEPTH_ADDR+:32];
  assign store_depth_pitch = store_job[J_DEPTH_PITCH+:17];
  assign store_depth_log2 = store_job[J_DEPTH_LOG2+:3];

  // block phases and ready bits
  generate
    for (g = 0; g < SET_BLOCKS; g = g + 1) begin : g_block
      localparam [SET_BLOCK_W-1:0] SB = g;
      localparam SET = g / PIXEL_BLOCKS;
      wire set_done = rast_tile_done_valid & (rast_tile_done_set == SET[0]) & ~fe_abort;
      wire [1:0] current = done_count[SET];
      wire prepared = (prep_fire & (prep_sb == SB) & ~prep_is_load) |
          (load_done_valid & ({load_done_set, load_done_block} == SB) & (phase[g] == PHASE_LOAD));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase[g] <= PHASE_WAIT;
          owner[g] <= 2'd0;
          wb_block_ready[g] <= 1'b0;
        end else if (restart) begin
          phase[g] <= PHASE_WAIT;
          owner[g] <= 2'd0;
          wb_block_ready[g] <= 1'b0;
        end else begin
          if (prep_fire && prep_sb == SB) begin
            phase[g] <= prep_is_load ? PHASE_LOAD : PHASE_READY;
          end
          if (load_done_valid && {load_done_set, load_done_block} == SB && phase[g] == PHASE_LOAD) begin
            phase[g] <= PHASE_READY;
          end
          if (store_fire && store_sb == SB) begin
            phase[g] <= PHASE_STORE;
          end
          if (done_valid && done_sb == SB) begin
            phase[g] <= PHASE_WAIT;
            owner[g] <= owner[g] + 2'd1;
          end
          if (fe_abort || set_done) begin
            wb_block_ready[g] <= 1'b0;
          end else if (prepared && owner[g] == current) begin
            wb_block_ready[g] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // tiles
  wire [1:0] check_index = {check_done_set, check_done_slot};
  wire [SET_BLOCK_W-1:0] load_done_sb = {load_done_set, load_done_block};
  wire prepared_now = prep_fire & ~prep_is_load;
  wire loaded_now = load_done_valid & (phase[load_done_sb] == PHASE_LOAD);
  wire [1:0] loaded_slot = slot_index(load_done_sb, owner[load_done_sb]);
  // tiles of a set complete in order: a tile whose blocks are all done waits
  // for the older tile of its set, whose last stores may still be queued
  reg [1:0] head[0:1];
  wire [1:0] head_slot0 = {1'b0, head[0][0]};
  wire [1:0] head_slot1 = {1'b1, head[1][0]};
  wire head_done0 = live[head_slot0] & (slot_seq[head_slot0] == head[0]) & (blocks_left[head_slot0] == 0);
  wire head_done1 = live[head_slot1] & (slot_seq[head_slot1] == head[1]) & (blocks_left[head_slot1] == 0);
  wire tile_complete_go = head_done0 | head_done1;
  wire [1:0] complete_slot = head_done0 ? head_slot0 : head_slot1;
  wire complete_buffer = tile[complete_slot][T_BUFFER];

  always @(posedge clk or negedge rst_n) begin : slot_track
    integer i;
    if (!rst_n) begin
      live     <= {SLOTS{1'b0}};
      checked  <= {SLOTS{1'b0}};
      failed   <= {SLOTS{1'b0}};
      end_seen <= {SLOTS{1'b0}};
      started  <= {SLOTS{1'b0}};
      fence    <= {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_seq[i] <= 2'd0;
        blocks_left[i] <= {COUNT_W{1'b0}};
        unprepared[i] <= {COUNT_W{1'b0}};
      end
      alloc_seq[0]  <= 2'd0;
      alloc_seq[1]  <= 2'd0;
      done_count[0] <= 2'd0;
      done_count[1] <= 2'd0;
      head[0]       <= 2'd0;
      head[1]       <= 2'd0;
    end else if (restart) begin
      head[0]       <= 2'd0;
      head[1]       <= 2'd0;
      live          <= {SLOTS{1'b0}};
      checked       <= {SLOTS{1'b0}};
      failed        <= {SLOTS{1'b0}};
      end_seen      <= {SLOTS{1'b0}};
      started       <= {SLOTS{1'b0}};
      alloc_seq[0]  <= 2'd0;
      alloc_seq[1]  <= 2'd0;
      done_count[0] <= 2'd0;
      done_count[1] <= 2'd0;
    end else begin
      if (rast_tile_done_valid && !fe_abort) begin
        done_count[rast_tile_done_set] <= done_count[rast_tile_done_set] + 2'd1;
      end
      if (begin_token) begin
        alloc_seq[zs_tile_set] <= alloc_seq[zs_tile_set] + 2'd1;
      end
      if (tile_complete_go) begin
        head[complete_slot[1]] <= head[complete_slot[1]] + 2'd1;
      end
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (begin_token && begin_index == i[1:0]) begin
          live[i] <= 1'b1;
          checked[i] <= 1'b0;
          failed[i] <= 1'b0;
          end_seen[i] <= 1'b0;
          started[i] <= 1'b0;
          slot_seq[i] <= alloc_seq[zs_tile_set];
          blocks_left[i] <= ALL_BLOCKS;
          unprepared[i] <= ALL_BLOCKS;
          fence[i] <= gen[~zs_tile_buffer] ^ open[~zs_tile_buffer];
        end else begin
          if (end_token && end_index == i[1:0]) begin
            end_seen[i] <= 1'b1;
          end
          if (check_done_valid && check_index == i[1:0]) begin
            checked[i] <= 1'b1;
            failed[i]  <= ~check_done_ok;
          end
          if (store_started_valid && {store_started_set, store_started_slot} == i[1:0]) begin
            started[i] <= 1'b1;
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
    if (begin_token) begin
      tile[begin_index] <= begin_tile;
    end
    if (check_done_valid) begin
      tile_addr[check_index] <= check_done_addr;
    end
  end

  // credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_tile_credit_valid <= 1'b0;
      wb_tile_credit_set   <= 1'b0;
    end else begin
      wb_tile_credit_valid <= tile_complete_go & ~fe_abort;
      wb_tile_credit_set   <= complete_slot[1];
    end
  end

  // pass buffers and release; passes release in order, so a pass that
  // finishes early waits for its predecessor and frames complete in order
  reg [1:0] release_go;
  reg release_next;

  always @(*) begin : release_select
    integer i;
    for (i = 0; i < 2; i = i + 1) begin
      release_go[i] = final_seen[i] & (live_tiles[i] == 0) & ~store_busy[i] & ~fe_abort &
          ~be_release_valid & (release_next == i[0]);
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
      be_release_valid  <= 1'b0;
      be_release_buffer <= 1'b0;
      release_next      <= 1'b0;
    end else if (restart) begin
      release_next     <= 1'b0;
      open             <= 2'b00;
      gen              <= 2'b00;
      final_seen       <= 2'b00;
      live_tiles[0]    <= {LIVE_W{1'b0}};
      live_tiles[1]    <= {LIVE_W{1'b0}};
      be_release_valid <= 1'b0;
    end else begin
      be_release_valid  <= |release_go;
      be_release_buffer <= release_pick;
      if (|release_go) begin
        release_next <= ~release_next;
      end
      for (i = 0; i < 2; i = i + 1) begin
        live_tiles[i] <= live_tiles[i] +
            ((begin_token && zs_tile_buffer == i[0]) ? 8'd1 : 8'd0) -
            ((tile_complete_go && complete_buffer == i[0]) ? 8'd1 : 8'd0);
        if (begin_token && zs_tile_buffer == i[0]) begin
          open[i] <= 1'b1;
          if (zs_tile_final) begin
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
  assign tiles_progress = prep_fire | store_fire | begin_token | end_token;

  // the check queue never fills: a set holds at most two tiles
  wire unused_check_ready = check_push_ready;

endmodule
