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
    load_turn,
    started,
    fence,
    slot_loaded,
    slot_seqs,
    slot_tiles,
    slot_addrs,
    slot_nx,
    slot_ny,
    slot_widths,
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
  localparam EXTENT_W = 4 * PIXEL_BLOCKS_PER_AXIS;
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
  input wire [SLOTS-1:0] load_turn;
  input wire [SLOTS-1:0] started;
  input wire [SLOTS-1:0] fence;
  input wire [SLOTS-1:0] slot_loaded;
  input wire [SLOTS*SEQ_W-1:0] slot_seqs;
  input wire [SLOTS*TILE_W-1:0] slot_tiles;
  input wire [SLOTS*4*32-1:0] slot_addrs;
  input wire [SLOTS*EXTENT_W-1:0] slot_nx;
  input wire [SLOTS*EXTENT_W-1:0] slot_ny;
  input wire [SLOTS*6-1:0] slot_widths;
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

  // bytes per pixel as a shift
  function [2:0] format_bytes_log2;
    input [1:0] format;
    begin
      format_bytes_log2 = (format == FMT_RGBA8) ? 3'd2 : (format == FMT_RGB565) ? 3'd1 : 3'd3;
    end
  endfunction

  // slot conditions that every block of the slot's tile shares
  localparam SF_PREP = 0;
  localparam SF_FENCE = 1;
  localparam SF_END = 2;
  localparam SF_CONTINUE = 3;
  localparam SF_LOADED = 4;
  localparam SF_DEP = 5;
  localparam SF_FIRST = 6;
  localparam SF_LAST = 7;
  localparam SF_DEPTH_STORE = 8;
  localparam SF_PAIR = 9;
  localparam SF_TURN = 10;
  localparam SF_W = 11;

  // restart clears the slots in the cycle the abort ends, so nothing may be
  // handed to the load or store unit in that cycle either. The abort and the
  // job handshakes are applied after the block picks, to keep those inputs
  // off the pick logic.
  wire aborting = fe_abort | restart;
  reg [SLOTS*SF_W-1:0] slot_flags;

  always @(*) begin : slot_conditions
    integer s;
    reg [1:0] dep_index;
    reg buffer;
    for (s = 0; s < SLOTS; s = s + 1) begin
      buffer = tile[s][T_BUFFER];
      dep_index = {~s[1], dep_slot[s]};
      slot_flags[s*SF_W+SF_PREP] = live[s] & checked[s] & ~failed[s];
      slot_flags[s*SF_W+SF_FENCE] = (gen[~buffer] == fence[s]);
      slot_flags[s*SF_W+SF_END] = end_seen[s];
      slot_flags[s*SF_W+SF_TURN] = load_turn[s];
      slot_flags[s*SF_W+SF_CONTINUE] = (~fe_abort | (started[s] & tile[s][T_LAST])) & ~restart;
      // a render-target tile starts its store only once every block of it
      // is prepared, so an abort can complete it without new clears or
      // loads; and a 16-byte block row shares its beat with the next
      // block's, so no block of a loading tile is stored before every block
      // of it is loaded
      slot_flags[s*SF_W+SF_LOADED] = (tile[s][T_FIRST] & ~tile[s][T_LAST]) | slot_loaded[s];
      // the older tile at this position in the other set, unless the abort
      // drops it
      slot_flags[s*SF_W+SF_DEP] = dep_valid[s] & live[dep_index] &
          (slot_seq[dep_index] == dep_seq[s]) &
          (~fe_abort | (started[dep_index] & tile[dep_index][T_LAST]));
      slot_flags[s*SF_W+SF_FIRST] = tile[s][T_FIRST];
      slot_flags[s*SF_W+SF_LAST] = tile[s][T_LAST];
      slot_flags[s*SF_W+SF_DEPTH_STORE] = tile[s][T_DEPTH_STORE];
      slot_flags[s*SF_W+SF_PAIR] = ({1'b0, TILE_SIZE[7:0]} <<
                                    format_bytes_log2(tile[s][T_FORMAT+:2])) > 9'd128;
    end
  end

  // every block that can store or skip belongs to the tile being copied
  wire [1:0] copy_index = {copy_set, copy_seq[0]};
  wire [SF_W-1:0] copy_flags = slot_flags[copy_index*SF_W+:SF_W];

  reg [SET_BLOCKS-1:0] prep_clear_want;
  reg [SET_BLOCKS-1:0] prep_load_want;
  reg [SET_BLOCKS-1:0] store_want;
  reg [SET_BLOCKS-1:0] skip_want;
  reg [JOB_W-1:0] load_job;
  reg [JOB_W-1:0] store_job;
  wire load_free = ~load_valid | load_ready;

  wire store_free = ~store_valid | store_ready;

  // each block reads its owner's slot, which is one of the two of its set
  wire [4*SET_BLOCKS-1:0] block_nx;
  wire [4*SET_BLOCKS-1:0] block_ny;

  generate
    for (g = 0; g < SET_BLOCKS; g = g + 1) begin : g_want
      localparam SET_INDEX = g / PIXEL_BLOCKS;
      localparam [0:0] SET = SET_INDEX[0];
      localparam BX_INDEX = g % PIXEL_BLOCKS_PER_AXIS;
      localparam BY_INDEX = (g % PIXEL_BLOCKS) / PIXEL_BLOCKS_PER_AXIS;
      localparam OTHER = (g + PIXEL_BLOCKS) % SET_BLOCKS;
      localparam SLOT0 = 2 * SET_INDEX;
      localparam SLOT1 = 2 * SET_INDEX + 1;
      wire odd = owner[g][0];
      wire [SF_W-1:0] flags = odd ? slot_flags[SLOT1*SF_W+:SF_W] : slot_flags[SLOT0*SF_W+:SF_W];
      wire [SEQ_W-1:0] seq = odd ? slot_seq[SLOT1] : slot_seq[SLOT0];
      wire [SEQ_W-1:0] dep = odd ? dep_seq[SLOT1] : dep_seq[SLOT0];
      wire live_slot = odd ? live[SLOT1] : live[SLOT0];
      wire [3:0] nx = odd ? slot_nx[SLOT1*EXTENT_W+4*BX_INDEX+:4] :
          slot_nx[SLOT0*EXTENT_W+4*BX_INDEX+:4];
      wire [3:0] ny = odd ? slot_ny[SLOT1*EXTENT_W+4*BY_INDEX+:4] :
          slot_ny[SLOT0*EXTENT_W+4*BY_INDEX+:4];
      wire owned = live_slot & (seq == owner[g]);
      wire empty = (nx == 0) | (ny == 0);
      wire loads = ~flags[SF_FIRST] & ~empty;
      wire dep_wait = flags[SF_DEP] & ((owner[OTHER] == dep) | (owner[OTHER] == dep - SEQ_ONE));
      wire prep_ready = (phase[g] == PHASE_WAIT) & owned & flags[SF_PREP];
      wire in_copy = copy_valid & (SET == copy_set) & (owner[g] == copy_seq);
      wire copy_ready = (phase[g] == PHASE_READY) & owned & in_copy & flags[SF_END];

      assign block_nx[4*g+:4] = nx;
      assign block_ny[4*g+:4] = ny;

      always @(*) begin
        prep_clear_want[g] = prep_ready & ~loads;
        prep_load_want[g] = prep_ready & loads & flags[SF_FENCE] & flags[SF_TURN];
        skip_want[g] = copy_ready & empty;
        store_want[g] = copy_ready & ~empty & zs_idle_q[g] & blend_idle_q[g] & flags[SF_LOADED] &
            ~dep_wait;
      end
    end
  endgenerate

  // lowest wanting block first
  reg prep_clear_any;
  reg [SET_BLOCK_W-1:0] prep_clear_sb;
  reg prep_load_any;
  reg [SET_BLOCK_W-1:0] prep_load_sb;
  reg skip_any;
  reg [SET_BLOCK_W-1:0] skip_sb;

  always @(*) begin : block_pick
    integer i;
    prep_clear_any = 1'b0;
    prep_clear_sb  = {SET_BLOCK_W{1'b0}};
    prep_load_any  = 1'b0;
    prep_load_sb   = {SET_BLOCK_W{1'b0}};
    skip_any       = 1'b0;
    skip_sb        = {SET_BLOCK_W{1'b0}};
    for (i = SET_BLOCKS - 1; i >= 0; i = i - 1) begin
      if (prep_clear_want[i]) begin
        prep_clear_any = 1'b1;
        prep_clear_sb  = i[SET_BLOCK_W-1:0];
      end
      if (prep_load_want[i]) begin
        prep_load_any = 1'b1;
        prep_load_sb  = i[SET_BLOCK_W-1:0];
      end
      if (skip_want[i]) begin
        skip_any = 1'b1;
        skip_sb  = i[SET_BLOCK_W-1:0];
      end
    end
  end

  // A load goes first when it is the lower block and the load job register
  // is free. The order of the two picks is settled from registers, so
  // load_ready only selects between them.
  wire load_lower = prep_load_any & (~prep_clear_any | (prep_load_sb < prep_clear_sb));
  wire prep_go = (prep_is_load | prep_clear_any) & ~aborting;
  reg [SET_BLOCK_W-1:0] prep_sb;

  always @(*) begin : prep_choice
    prep_sb = {SET_BLOCK_W{1'b0}};
    if (prep_is_load) begin
      prep_sb = prep_load_sb;
    end else if (prep_clear_any) begin
      prep_sb = prep_clear_sb;
    end
  end

  wire [1:0] prep_load_slot = slot_index(prep_load_sb, owner[prep_load_sb]);
  wire [1:0] prep_clear_slot = slot_index(prep_clear_sb, owner[prep_clear_sb]);
  assign prep_is_load = load_lower & load_free;
  assign prep_slot = prep_is_load ? prep_load_slot : prep_clear_slot;
  wire [31:0] prep_clear_value = tile[prep_slot][T_CLEAR_DEPTH+:32];

  // Store pick by block row of the copy tile. The reservation is registered
  // and the chunk counter subtracts it a clock after the pick, so a row is
  // picked against the credit less the reservation still in the register.
  // While a live tile has sample rows (a scratch pass, or depth store) the
  // row must also leave two chunks, because the sequencer can take that many
  // for a sample row against the counter alone while the reservation is in
  // the register. The same two hold the depth rows of a tile that stores
  // depth. A tile's rows reach the sequencer long after its slot is taken,
  // so the flag may follow the slots a clock late.
  localparam BX_W = PIXEL_BLOCK_W / 2;
  localparam [PIXEL_BLOCKS_PER_AXIS-1:0] ONE_COLUMN = 1;
  wire [PIXEL_BLOCKS-1:0] copy_store_want = copy_set ? store_want[SET_BLOCKS-1:PIXEL_BLOCKS] :
      store_want[PIXEL_BLOCKS-1:0];
  reg [PIXEL_BLOCKS_PER_AXIS-1:0] rows_open;
  reg [SEQ_W:0] rows_tile;
  reg [4:0] reserve_q;
  reg sample_rows;
  reg sample_rows_now;
  wire [PIXEL_BLOCKS_PER_AXIS-1:0] row_go;
  wire [PIXEL_BLOCKS_PER_AXIS-1:0] row_free;
  wire [PIXEL_BLOCKS_PER_AXIS*BX_W-1:0] row_bx;
  wire [PIXEL_BLOCKS_PER_AXIS*5-1:0] row_need;
  wire [PIXEL_BLOCKS_PER_AXIS*4-1:0] row_ny;
  wire [PIXEL_BLOCKS_PER_AXIS*4-1:0] column_nx;
  wire [PIXEL_BLOCKS-1:0] column_lowest;
  wire copy_open = (rows_tile == {copy_set, copy_seq});

  generate
    for (g = 0; g < PIXEL_BLOCKS_PER_AXIS; g = g + 1) begin : g_row
      wire [PIXEL_BLOCKS_PER_AXIS-1:0] wanting = copy_store_want[g*PIXEL_BLOCKS_PER_AXIS+:PIXEL_BLOCKS_PER_AXIS];
      wire [3:0] ny = slot_ny[copy_index*EXTENT_W+4*g+:4];
      wire [4:0] need = copy_flags[SF_PAIR] ? {ny, 1'b0} : {1'b0, ny};
      wire [6:0] threshold = {2'd0, need} + {2'd0, reserve_q} + {5'd0, sample_rows, 1'b0};
      wire room = ({1'b0, chunk_credit} >= threshold);
      reg [BX_W-1:0] lowest;

      always @(*) begin : column_pick
        integer i;
        lowest = {BX_W{1'b0}};
        for (i = PIXEL_BLOCKS_PER_AXIS - 1; i >= 0; i = i - 1) begin
          if (wanting[i]) begin
            lowest = i[BX_W-1:0];
          end
        end
      end

      assign row_free[g] = ~copy_flags[SF_LAST] | (rows_open[g] & copy_open);
      assign row_go[g] = (|wanting) & (row_free[g] | room);
      assign row_bx[g*BX_W+:BX_W] = lowest;
      assign column_lowest[g*PIXEL_BLOCKS_PER_AXIS+:PIXEL_BLOCKS_PER_AXIS] = wanting &
          (~wanting + ONE_COLUMN);
      assign row_need[g*5+:5] = need;
      assign row_ny[g*4+:4] = ny;
      assign column_nx[g*4+:4] = slot_nx[copy_index*EXTENT_W+4*g+:4];
    end
  endgenerate

  reg store_any;
  reg [BX_W-1:0] store_by;
  reg [PIXEL_BLOCKS_PER_AXIS-1:0] row_first;

  always @(*) begin : row_pick
    integer i;
    reg lower_go;
    store_any = 1'b0;
    store_by  = {BX_W{1'b0}};
    for (i = PIXEL_BLOCKS_PER_AXIS - 1; i >= 0; i = i - 1) begin
      if (row_go[i]) begin
        store_any = 1'b1;
        store_by  = i[BX_W-1:0];
      end
    end
    lower_go = 1'b0;
    for (i = 0; i < PIXEL_BLOCKS_PER_AXIS; i = i + 1) begin
      row_first[i] = row_go[i] & ~lower_go;
      lower_go = lower_go | row_go[i];
    end
  end

  wire [BX_W-1:0] store_bx = row_bx[store_by*BX_W+:BX_W];
  wire store_enable = store_free & copy_flags[SF_CONTINUE];
  wire store_go = store_any & store_enable;
  wire [SET_BLOCK_W-1:0] store_sb = {copy_set, store_by, store_bx};
  wire store_reserves = store_go & ~row_free[store_by];

  always @(*) begin : sample_slots
    integer s;
    sample_rows_now = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (live[s] && (!tile[s][T_LAST] || tile[s][T_DEPTH_STORE])) begin
        sample_rows_now = 1'b1;
      end
    end
  end

  // block rows of the tile being copied that hold their chunks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_open   <= {PIXEL_BLOCKS_PER_AXIS{1'b0}};
      rows_tile   <= {(SEQ_W + 1) {1'b0}};
      reserve_q   <= 5'd0;
      sample_rows <= 1'b1;
    end else if (restart) begin
      rows_open   <= {PIXEL_BLOCKS_PER_AXIS{1'b0}};
      reserve_q   <= 5'd0;
      sample_rows <= 1'b1;
    end else begin
      sample_rows <= sample_rows_now;
      reserve_q   <= store_reserves ? row_need[store_by*5+:5] : 5'd0;
      if (store_reserves) begin
        if (!copy_open) begin
          rows_open <= {{(PIXEL_BLOCKS_PER_AXIS - 1) {1'b0}}, 1'b1} << store_by;
        end else begin
          rows_open <= rows_open | ({{(PIXEL_BLOCKS_PER_AXIS - 1) {1'b0}}, 1'b1} << store_by);
        end
        rows_tile <= {copy_set, copy_seq};
      end
    end
  end

  assign reserve_chunks = reserve_q;

  // job fields of a block
  function [JOB_W-1:0] job_of;
    input [SET_BLOCK_W-1:0] set_block;
    input slot;
    input [TILE_W-1:0] info;
    input [4*32-1:0] addr;
    input is_load;
    input [SEQ_W-1:0] seq;
    input [3:0] nx;
    input [3:0] ny;
    input [5:0] tile_w;
    reg [JOB_W-1:0] job;
    reg [11:0] padded;
    reg [2:0] format_log2;
    reg [2:0] sample_log2;
    reg resolve;
    begin
      job = {JOB_W{1'b0}};
      padded = ({1'b0, info[T_WIDTH+:11]} | 12'h00F) + 12'd1;
      format_log2 = (info[T_FORMAT+:2] == FMT_RGBA8) ? 3'd2 :
          (info[T_FORMAT+:2] == FMT_RGB565) ? 3'd1 : 3'd3;
      sample_log2 = (SAMPLES > 1) ? 3'd2 : 3'd0;
      resolve = ~is_load & info[T_LAST];
      job[J_SET] = set_block[SET_BLOCK_W-1];
      job[J_SLOT] = slot;
      job[J_BLOCK+:PIXEL_BLOCK_W] = set_block[PIXEL_BLOCK_W-1:0];
      job[J_NX+:4] = nx;
      job[J_NY+:4] = ny;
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
      job[J_TILE_W+:6] = tile_w;
      job_of = job;
    end
  endfunction

  // prep, load and store actions; a block leaves its tile by a store
  // read-out or a skip, and a tile counts its blocks off as their stores
  // leave the sequencer or they are skipped, one per cycle
  wire skip_go = skip_any & copy_flags[SF_CONTINUE];
  assign prep_fire  = prep_go;
  assign store_fire = store_go;
  wire skip_turn = skip_go & ~store_done_valid & ~store_finished_valid;
  wire skip_fire = skip_turn & ~store_go;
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
      wb_zs_clear_value    <= prep_clear_value;
      wb_blend_clear_set   <= prep_sb[SET_BLOCK_W-1];
      wb_blend_clear_block <= prep_sb[PIXEL_BLOCK_W-1:0];
      wb_blend_clear_slot  <= prep_slot[0];
      wb_blend_clear_load  <= prep_is_load;
    end
    if (prep_fire && prep_is_load) begin
      load_job <= job_of(
          prep_load_sb,
          prep_load_slot[0],
          tile[prep_load_slot],
          tile_addr[prep_load_slot],
          1'b1,
          owner[prep_load_sb],
          block_nx[4*prep_load_sb+:4],
          block_ny[4*prep_load_sb+:4],
          slot_widths[prep_load_slot*6+:6]
      );
    end
    if (store_fire) begin
      store_job <= job_of(
          store_sb,
          copy_index[0],
          tile[copy_index],
          tile_addr[copy_index],
          1'b0,
          copy_seq,
          column_nx[store_bx*4+:4],
          row_ny[store_by*4+:4],
          slot_widths[copy_index*6+:6]
      );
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
      localparam BY_INDEX = (g % PIXEL_BLOCKS) / PIXEL_BLOCKS_PER_AXIS;
      wire set_done = rast_tile_done_valid & (rast_tile_done_set == SET[0]) & ~fe_abort;
      wire [SEQ_W-1:0] current = done_count[SET];
      // the store pick and the skip are decoded per block ahead of the late
      // row choice, which follows the chunk credit
      wire store_hit = store_enable & (copy_set == SET[0]) & row_first[BY_INDEX] &
          column_lowest[g%PIXEL_BLOCKS];
      wire skip_hit = skip_turn & (skip_sb == SB) & ~store_go;
      wire stored_hit = store_done_valid & ({store_done_set, store_done_block} == SB);
      wire done_hit = stored_hit | skip_hit;
      wire [SEQ_W-1:0] owner_next = owner[g] + SEQ_ONE;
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
          if (store_hit) begin
            phase[g] <= PHASE_STORE;
          end
          if (done_hit) begin
            phase[g] <= PHASE_WAIT;
            owner[g] <= owner_next;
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
