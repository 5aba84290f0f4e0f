module chd_wb_tiles (
    clk,
    rst_n,
    fe_abort,
    restart,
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
    tile_take,
    take_index,
    take_seq,
    take_tile,
    take_nx,
    take_ny,
    take_width,
    take_final,
    take_dep_valid,
    take_dep_slot,
    take_dep_seq,
    live,
    slot_seqs,
    slot_tiles,
    rast_tile_done_valid,
    rast_tile_done_set,
    zs_block_idle,
    blend_block_idle,
    wb_block_ready,
    wb_tile_credit_valid,
    wb_tile_credit_set,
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
  localparam EXTENT_W = 4 * PIXEL_BLOCKS_PER_AXIS;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire restart;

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

  // tiles as wb takes them from walk, and the slots they go to
  input wire tile_take;
  input wire [1:0] take_index;
  input wire [SEQ_W-1:0] take_seq;
  input wire [TILE_W-1:0] take_tile;
  input wire [EXTENT_W-1:0] take_nx;
  input wire [EXTENT_W-1:0] take_ny;
  input wire [5:0] take_width;
  input wire take_final;
  input wire take_dep_valid;
  input wire take_dep_slot;
  input wire [SEQ_W-1:0] take_dep_seq;
  output reg [SLOTS-1:0] live;
  output wire [SLOTS*SEQ_W-1:0] slot_seqs;
  output wire [SLOTS*TILE_W-1:0] slot_tiles;

  // rast and the blocks in flight
  input wire rast_tile_done_valid;
  input wire rast_tile_done_set;
  input wire [SET_BLOCKS-1:0] zs_block_idle;
  input wire [SET_BLOCKS-1:0] blend_block_idle;
  output wire [SET_BLOCKS-1:0] wb_block_ready;
  output reg wb_tile_credit_valid;
  output reg wb_tile_credit_set;

  // block preparation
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
  output wire be_release_buffer;

  output wire tiles_quiet;
  output reg tiles_progress;

  // abort, registered where it enters
  reg tiles_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles_abort <= 1'b0;
    end else begin
      tiles_abort <= fe_abort;
    end
  end

  genvar g;

  // tile slots: set s holds its tiles of sequence k in slot k[0]
  reg [SLOTS-1:0] checked;
  reg [SLOTS-1:0] failed;
  wire [SLOTS-1:0] end_seen;
  reg [SLOTS-1:0] started;
  reg [SLOTS-1:0] fence;
  reg [SEQ_W-1:0] slot_seq[0:SLOTS-1];
  reg [COUNT_W-1:0] blocks_left[0:SLOTS-1];
  reg [COUNT_W-1:0] unprepared[0:SLOTS-1];
  reg [COUNT_W-1:0] unissued[0:SLOTS-1];
  reg [TILE_W-1:0] tile[0:SLOTS-1];
  reg [4*32-1:0] tile_addr[0:SLOTS-1];
  reg [EXTENT_W-1:0] tile_nx[0:SLOTS-1];
  reg [EXTENT_W-1:0] tile_ny[0:SLOTS-1];
  reg [5:0] tile_width[0:SLOTS-1];
  reg [SLOTS-1:0] dep_valid;
  reg [SLOTS-1:0] dep_slot;
  reg [SEQ_W-1:0] dep_seq[0:SLOTS-1];
  reg [SEQ_W-1:0] end_seq[0:1];
  reg [SEQ_W-1:0] done_count[0:1];
  wire [1:0] gen;
  wire take_fence;

  assign tile_started = started;

  wire end_token = zs_tile_valid & (zs_tile_kind == TTOK_TILE_END) & ~tiles_abort;

  // a slot's tile has passed zs once the set has counted an end token past
  // its number, which also holds where an end token arrives before the take
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_end
      wire [SEQ_W-1:0] ends_past = end_seq[g/2] - slot_seq[g];
      assign end_seen[g] = (ends_past != {SEQ_W{1'b0}}) & ~ends_past[SEQ_W-1];
    end
  endgenerate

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

  // Loads go out in tile order: only the oldest tile with blocks still to
  // prepare may start a load. Blocks are picked lowest first across both
  // sets, so without this a tile of set 0 could take the read bandwidth from
  // the set 1 tile that rast needs first. The turn is registered and lags by
  // a clock.
  wire [2:0] order_count = order_in - order_out;
  reg [SLOTS-1:0] turn_next;
  reg [SLOTS-1:0] load_turn;

  always @(*) begin : turn_pick
    integer k;
    reg [1:0] index;
    reg found;
    turn_next = {SLOTS{1'b0}};
    found = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      index = order_out[1:0] + k[1:0];
      if (!found && k[2:0] < order_count && unissued[order_slot[index]] != 0) begin
        turn_next[order_slot[index]] = 1'b1;
        found = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_turn <= {SLOTS{1'b0}};
    end else begin
      load_turn <= turn_next;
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
      .fe_abort(tiles_abort),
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
      .load_turn(load_turn),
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
        unissued[i] <= {COUNT_W{1'b0}};
        blocks_taken[i] <= {COUNT_W{1'b0}};
      end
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
      end_seq[0]    <= {SEQ_W{1'b0}};
      end_seq[1]    <= {SEQ_W{1'b0}};
      done_count[0] <= {SEQ_W{1'b0}};
      done_count[1] <= {SEQ_W{1'b0}};
    end else begin
      if (rast_tile_done_valid && !tiles_abort) begin
        done_count[rast_tile_done_set] <= done_count[rast_tile_done_set] + SEQ_ONE;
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
          slot_seq[i] <= take_seq;
          blocks_left[i] <= ALL_BLOCKS;
          unprepared[i] <= ALL_BLOCKS;
          unissued[i] <= ALL_BLOCKS;
          blocks_taken[i] <= {COUNT_W{1'b0}};
          fence[i] <= take_fence;
          dep_valid[i] <= take_dep_valid;
          dep_slot[i] <= take_dep_slot;
          dep_seq[i] <= take_dep_seq;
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
          if (prep_fire && prep_slot == i[1:0]) begin
            unissued[i] <= unissued[i] - 1'b1;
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

  // credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_tile_credit_valid <= 1'b0;
      wb_tile_credit_set   <= 1'b0;
    end else begin
      wb_tile_credit_valid <= tile_complete_go & ~tiles_abort & ~restart;
      wb_tile_credit_set   <= complete_slot[1];
    end
  end

  // pass buffers and release
  chd_wb_passes u_passes (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(tiles_abort),
      .restart(restart),
      .tile_take(tile_take),
      .take_buffer(take_tile[T_BUFFER]),
      .take_final(take_final),
      .take_fence(take_fence),
      .tile_complete(tile_complete_go),
      .complete_buffer(complete_buffer),
      .store_busy(store_busy),
      .gen(gen),
      .be_release_valid(be_release_valid),
      .be_release_buffer(be_release_buffer)
  );

  // a tile must still be stored unless the abort dropped it
  reg must_store;

  always @(*) begin : store_pending
    integer i;
    must_store = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (live[i] && (!tiles_abort || (started[i] && tile[i][T_LAST]))) begin
        must_store = 1'b1;
      end
    end
  end

  assign tiles_quiet = ~must_store & ~load_valid & ~store_valid & ~wb_zs_clear_valid;

  // registered, to keep the picks off the port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles_progress <= 1'b0;
    end else begin
      tiles_progress <= prep_fire | store_fire | tile_take | end_token;
    end
  end

endmodule
