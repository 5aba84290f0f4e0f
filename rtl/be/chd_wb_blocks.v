module chd_wb_blocks (
    clk,
    rst_n,
    fe_abort,
    restart,
    rast_tile_done_valid,
    rast_tile_done_set,
    zs_block_idle,
    blend_block_idle,
    wb_block_ready,
    live,
    checked,
    failed,
    end_seen,
    started,
    fence,
    slot_loaded,
    slot_seqs,
    slot_tiles,
    slot_addrs,
    dep_valid,
    dep_slot,
    dep_seqs,
    done_counts,
    gen,
    copy_valid,
    copy_set,
    copy_seq,
    copy_advance,
    chunk_credit,
    reserve_chunks,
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
    store_finished_valid,
    store_finished_set,
    store_finished_slot,
    prep_fire,
    prep_is_load,
    prep_slot,
    loaded_now,
    loaded_slot,
    store_fire,
    finish_valid,
    done_slot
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
  localparam SET_BLOCK_W = PIXEL_BLOCK_W + 1;
  localparam SLOTS = 4;
  localparam [11:0] TILE_EDGE = TILE_SIZE[11:0];
  localparam [1:0] PHASE_WAIT = 2'd0;
  localparam [1:0] PHASE_LOAD = 2'd1;
  localparam [1:0] PHASE_READY = 2'd2;
  localparam [1:0] PHASE_STORE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire restart;

  // rast and the blocks in flight
  input wire rast_tile_done_valid;
  input wire rast_tile_done_set;
  input wire [SET_BLOCKS-1:0] zs_block_idle;
  input wire [SET_BLOCKS-1:0] blend_block_idle;
  output reg [SET_BLOCKS-1:0] wb_block_ready;

  // tile slots
  input wire [SLOTS-1:0] live;
  input wire [SLOTS-1:0] checked;
  input wire [SLOTS-1:0] failed;
  input wire [SLOTS-1:0] end_seen;
  input wire [SLOTS-1:0] started;
  input wire [SLOTS-1:0] fence;
  input wire [SLOTS-1:0] slot_loaded;
  input wire [SLOTS*SEQ_W-1:0] slot_seqs;
  input wire [SLOTS*TILE_W-1:0] slot_tiles;
  input wire [SLOTS*4*32-1:0] slot_addrs;
  input wire [SLOTS-1:0] dep_valid;
  input wire [SLOTS-1:0] dep_slot;
  input wire [SLOTS*SEQ_W-1:0] dep_seqs;
  input wire [2*SEQ_W-1:0] done_counts;
  input wire [1:0] gen;

  // the tile being copied, whose blocks go in any order; a render-target
  // block row takes store buffer chunks for all its pixel rows when its
  // first block is copied
  input wire copy_valid;
  input wire copy_set;
  input wire [SEQ_W-1:0] copy_seq;
  output wire copy_advance;
  input wire [5:0] chunk_credit;
  output wire [4:0] reserve_chunks;

  // block preparation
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
  output wire [SEQ_W-1:0] store_seq;
  output wire [5:0] store_tile_w;
  input wire store_done_valid;
  input wire store_done_set;
  input wire [PIXEL_BLOCK_W-1:0] store_done_block;
  input wire store_finished_valid;
  input wire store_finished_set;
  input wire store_finished_slot;

  // block events for the tile counts
  output wire prep_fire;
  output wire prep_is_load;
  output wire [1:0] prep_slot;
  output wire loaded_now;
  output wire [1:0] loaded_slot;
  output wire store_fire;
  output wire finish_valid;
  output wire [1:0] done_slot;

  genvar g;

  // slot fields
  wire [SEQ_W-1:0] slot_seq[0:SLOTS-1];
  wire [TILE_W-1:0] tile[0:SLOTS-1];
  wire [4*32-1:0] tile_addr[0:SLOTS-1];
  wire [SEQ_W-1:0] dep_seq[0:SLOTS-1];
  wire [SEQ_W-1:0] done_count[0:1];

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign slot_seq[g] = slot_seqs[g*SEQ_W+:SEQ_W];
      assign tile[g] = slot_tiles[g*TILE_W+:TILE_W];
      assign tile_addr[g] = slot_addrs[g*4*32+:4*32];
      assign dep_seq[g] = dep_seqs[g*SEQ_W+:SEQ_W];
    end
  endgenerate

  assign done_count[0] = done_counts[0+:SEQ_W];
  assign done_count[1] = done_counts[SEQ_W+:SEQ_W];

  // blocks: phase and the sequence of the tile the phase refers to
  reg [1:0] phase[0:SET_BLOCKS-1];
  reg [SEQ_W-1:0] owner[0:SET_BLOCKS-1];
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
    input [SEQ_W-1:0] seq;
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

  // pixels of a tile row inside the render target
  function [5:0] tile_width;
    input [TILE_COORD_W-1:0] tile_coord;
    input [10:0] size_m1;
    reg [11:0] room;
    begin
      room = {1'b0, size_m1} + 12'd1 - {1'b0, tile_coord, {TILE_SHIFT{1'b0}}};
      tile_width = (room >= TILE_EDGE) ? TILE_EDGE[5:0] : room[5:0];
    end
  endfunction

  // bytes per pixel as a shift
  function [2:0] format_bytes_log2;
    input [1:0] format;
    begin
      format_bytes_log2 = (format == FMT_RGBA8) ? 3'd2 : (format == FMT_RGB565) ? 3'd1 : 3'd3;
    end
  endfunction

  reg [SET_BLOCKS-1:0] prep_want;
  reg [SET_BLOCKS-1:0] prep_load;
  reg [SET_BLOCKS-1:0] store_want;
  reg [SET_BLOCKS-1:0] skip_want;
  reg [4:0] row_need[0:SET_BLOCKS-1];
  reg [SET_BLOCKS-1:0] row_opens;
  reg [PIXEL_BLOCKS_PER_AXIS-1:0] rows_open;
  reg [SEQ_W:0] rows_tile;
  reg [JOB_W-1:0] load_job;
  reg [JOB_W-1:0] store_job;
  wire load_free = ~load_valid | load_ready;

  // restart clears the slots in the cycle the abort ends, so nothing may be
  // handed to the load or store unit in that cycle either
  wire aborting = fe_abort | restart;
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
      wire ready_to_prep = owned & checked[slot] & ~failed[slot] & ~aborting;
      wire rt_continue = (~fe_abort | (started[slot] & info[T_LAST])) & ~restart;

      // the older tile at this position in the other set, unless the abort
      // drops it
      wire [1:0] dep_index = {~SB[SET_BLOCK_W-1], dep_slot[slot]};
      wire [SEQ_W-1:0] dep_owner = owner[{~SB[SET_BLOCK_W-1], SB[PIXEL_BLOCK_W-1:0]}];
      wire dep_live = dep_valid[slot] & live[dep_index] & (slot_seq[dep_index] == dep_seq[slot]) &
          (~fe_abort | (started[dep_index] & tile[dep_index][T_LAST]));
      wire dep_wait = dep_live & ((dep_owner == dep_seq[slot]) | (dep_owner == dep_seq[slot] - SEQ_ONE));

      // a render-target tile starts its store only once every block of it is
      // prepared, so an abort can complete it without new clears or loads;
      // and a 16-byte block row shares its beat with the next block's, so no
      // block of a loading tile is stored before every block of it is loaded
      wire loads_done = (info[T_FIRST] & ~info[T_LAST]) | slot_loaded[slot];

      // a render-target block row holds a chunk per pixel row, or a pair for
      // rows of more than four beats, and leaves two chunks for depth rows
      wire in_copy = copy_valid & (SB[SET_BLOCK_W-1] == copy_set) & (owner[g] == copy_seq);
      wire row_open = rows_open[BY_INDEX] & (rows_tile == {copy_set, copy_seq});
      wire pair = ({1'b0, TILE_SIZE[7:0]} << format_bytes_log2(info[T_FORMAT+:2])) > 9'd128;
      wire [4:0] need = pair ? {ny, 1'b0} : {1'b0, ny};
      wire [5:0] spare = info[T_DEPTH_STORE] ? 6'd2 : 6'd0;
      wire room = ~info[T_LAST] | row_open | (chunk_credit >= {1'b0, need} + spare);

      always @(*) begin
        prep_load[g] = loads;
        prep_want[g] = (phase[g] == PHASE_WAIT) & ready_to_prep & (~loads | (fence_ok & load_free));
        skip_want[g] = (phase[g] == PHASE_READY) & owned & in_copy & end_seen[slot] & empty &
            rt_continue;
        store_want[g] = (phase[g] == PHASE_READY) & owned & in_copy & end_seen[slot] & ~empty &
            zs_idle_q[g] & blend_idle_q[g] & rt_continue & loads_done & ~dep_wait & store_free & room;
        row_need[g] = need;
        row_opens[g] = info[T_LAST] & ~row_open;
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

  // block rows of the tile being copied that hold their chunks
  wire [PIXEL_BLOCK_W/2-1:0] store_by = store_sb[PIXEL_BLOCK_W-1:PIXEL_BLOCK_W/2];

  assign reserve_chunks = (store_go && row_opens[store_sb]) ? row_need[store_sb] : 5'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_open <= {PIXEL_BLOCKS_PER_AXIS{1'b0}};
      rows_tile <= {(SEQ_W + 1) {1'b0}};
    end else if (restart) begin
      rows_open <= {PIXEL_BLOCKS_PER_AXIS{1'b0}};
    end else if (store_go && row_opens[store_sb]) begin
      if (rows_tile != {copy_set, copy_seq}) begin
        rows_open <= {{(PIXEL_BLOCKS_PER_AXIS - 1) {1'b0}}, 1'b1} << store_by;
      end else begin
        rows_open <= rows_open | ({{(PIXEL_BLOCKS_PER_AXIS - 1) {1'b0}}, 1'b1} << store_by);
      end
      rows_tile <= {copy_set, copy_seq};
    end
  end

  assign prep_slot = slot_index(prep_sb, owner[prep_sb]);
  wire [TILE_W-1:0] prep_info = tile[prep_slot];
  assign prep_is_load = prep_load[prep_sb];
  wire [1:0] store_index = slot_index(store_sb, owner[store_sb]);
  wire [TILE_W-1:0] store_info = tile[store_index];

  // job fields of a block
  function [JOB_W-1:0] job_of;
    input [SET_BLOCK_W-1:0] set_block;
    input slot;
    input [TILE_W-1:0] info;
    input [4*32-1:0] addr;
    input is_load;
    input [SEQ_W-1:0] seq;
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
      job[J_SEQ+:SEQ_W] = seq;
      job[J_TILE_W+:6] = tile_width(info[T_X+:TILE_COORD_W], info[T_WIDTH+:11]);
      job_of = job;
    end
  endfunction

  // prep, load and store actions; a block leaves its tile by a store
  // read-out or a skip, and a tile counts its blocks off as their stores
  // leave the sequencer or they are skipped, one per cycle
  assign prep_fire  = prep_go;
  assign store_fire = store_go;
  wire skip_fire = skip_go & ~store_go & ~store_done_valid & ~store_finished_valid;
  wire [SET_BLOCK_W-1:0] done_sb = store_done_valid ? {store_done_set, store_done_block} : skip_sb;
  wire done_valid = store_done_valid | skip_fire;
  wire [1:0] skip_slot = slot_index(skip_sb, owner[skip_sb]);
  assign finish_valid = store_finished_valid | skip_fire;
  assign copy_advance = store_fire | skip_fire;
  assign done_slot = store_finished_valid ? {store_finished_set, store_finished_slot} : skip_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_zs_clear_valid    <= 1'b0;
      wb_blend_clear_valid <= 1'b0;
      load_valid           <= 1'b0;
      store_valid          <= 1'b0;
    end else begin
      wb_zs_clear_valid    <= prep_fire;
      wb_blend_clear_valid <= prep_fire;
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
      load_job <= job_of(prep_sb, prep_slot[0], prep_info, tile_addr[prep_slot], 1'b1,
                         owner[prep_sb]);
    end
    if (store_fire) begin
      store_job <= job_of(store_sb, store_index[0], store_info, tile_addr[store_index], 1'b0,
                          owner[store_sb]);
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
  assign store_seq = store_job[J_SEQ+:SEQ_W];
  assign store_tile_w = store_job[J_TILE_W+:6];

  // block phases and ready bits
  generate
    for (g = 0; g < SET_BLOCKS; g = g + 1) begin : g_block
      localparam [SET_BLOCK_W-1:0] SB = g;
      localparam SET = g / PIXEL_BLOCKS;
      wire set_done = rast_tile_done_valid & (rast_tile_done_set == SET[0]) & ~fe_abort;
      wire [SEQ_W-1:0] current = done_count[SET];
      wire prepared = (prep_fire & (prep_sb == SB) & ~prep_is_load) |
          (load_done_valid & ({load_done_set, load_done_block} == SB) & (phase[g] == PHASE_LOAD));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase[g] <= PHASE_WAIT;
          owner[g] <= {SEQ_W{1'b0}};
          wb_block_ready[g] <= 1'b0;
        end else if (restart) begin
          phase[g] <= PHASE_WAIT;
          owner[g] <= {SEQ_W{1'b0}};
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
            owner[g] <= owner[g] + SEQ_ONE;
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

  // blocks whose load has returned
  wire [SET_BLOCK_W-1:0] load_done_sb = {load_done_set, load_done_block};

  assign loaded_now  = load_done_valid & (phase[load_done_sb] == PHASE_LOAD);
  assign loaded_slot = slot_index(load_done_sb, owner[load_done_sb]);

endmodule
