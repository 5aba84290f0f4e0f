module chd_wb (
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
    wb_block_ready,
    wb_tile_credit_valid,
    wb_tile_credit_set,
    zs_block_idle,
    blend_block_idle,
    wb_zs_rd_valid,
    zs_wb_rd_ready,
    wb_zs_rd_set,
    wb_zs_rd_quad_x,
    wb_zs_rd_quad_y,
    zs_wb_rd_valid,
    zs_wb_rd_data,
    wb_zs_wr_valid,
    zs_wb_wr_ready,
    wb_zs_wr_set,
    wb_zs_wr_quad_x,
    wb_zs_wr_quad_y,
    wb_zs_wr_data,
    wb_zs_wr_mask,
    zs_wb_wr_done,
    wb_zs_clear_valid,
    wb_zs_clear_set,
    wb_zs_clear_block,
    wb_zs_clear_load,
    wb_zs_clear_value,
    wb_blend_ctx_valid,
    wb_blend_ctx_set,
    wb_blend_ctx_slot,
    wb_blend_ctx_format,
    wb_blend_ctx_clear,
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
    wb_blend_clear_valid,
    wb_blend_clear_set,
    wb_blend_clear_block,
    wb_blend_clear_load,
    wb_blend_clear_slot,
    fe_rt_win_base,
    fe_rt_win_limit,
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
    wb_arvalid,
    wb_arready,
    wb_arid,
    wb_araddr,
    wb_arlen,
    wb_arsize,
    wb_arburst,
    wb_rvalid,
    wb_rready,
    wb_rid,
    wb_rdata,
    wb_rresp,
    wb_rlast,
    be_release_valid,
    be_release_buffer,
    wb_fault_ready,
    wb_fault_valid,
    wb_fault_code,
    wb_fault_pass,
    wb_fault_prim,
    wb_fault_addr,
    wb_quiet,
    wb_progress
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

  localparam BANKS = 2;
  localparam SET_BLOCKS = 2 * PIXEL_BLOCKS;
  localparam CHUNKS = 32;
  localparam CHUNK_W = 5;
  localparam RAM_ADDR_W = CHUNK_W + 2;
  localparam COLOR_QUAD_W = QUAD_SAMPLES * 64;
  localparam DEPTH_QUAD_W = QUAD_SAMPLES * 32;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // tile tokens and rast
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
  input wire rast_tile_done_valid;
  input wire rast_tile_done_set;
  output wire [SET_BLOCKS-1:0] wb_block_ready;
  output wire wb_tile_credit_valid;
  output wire wb_tile_credit_set;
  input wire [SET_BLOCKS-1:0] zs_block_idle;
  input wire [SET_BLOCKS-1:0] blend_block_idle;

  // depth/stencil tile buffers
  output wire [BANKS-1:0] wb_zs_rd_valid;
  input wire [BANKS-1:0] zs_wb_rd_ready;
  output wire [BANKS-1:0] wb_zs_rd_set;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_x;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_y;
  input wire [BANKS-1:0] zs_wb_rd_valid;
  input wire [BANKS*DEPTH_QUAD_W-1:0] zs_wb_rd_data;
  output wire [BANKS-1:0] wb_zs_wr_valid;
  input wire [BANKS-1:0] zs_wb_wr_ready;
  output wire [BANKS-1:0] wb_zs_wr_set;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_x;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_y;
  output wire [BANKS*DEPTH_QUAD_W-1:0] wb_zs_wr_data;
  output wire [BANKS*QUAD_SAMPLES-1:0] wb_zs_wr_mask;
  input wire [BANKS-1:0] zs_wb_wr_done;
  output wire wb_zs_clear_valid;
  output wire wb_zs_clear_set;
  output wire [PIXEL_BLOCK_W-1:0] wb_zs_clear_block;
  output wire wb_zs_clear_load;
  output wire [31:0] wb_zs_clear_value;

  // colour tile buffers
  output wire wb_blend_ctx_valid;
  output wire wb_blend_ctx_set;
  output wire wb_blend_ctx_slot;
  output wire [1:0] wb_blend_ctx_format;
  output wire [63:0] wb_blend_ctx_clear;
  output wire [BANKS-1:0] wb_blend_rd_valid;
  input wire [BANKS-1:0] blend_wb_rd_ready;
  output wire [BANKS-1:0] wb_blend_rd_set;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_blend_rd_quad_x;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_blend_rd_quad_y;
  input wire [BANKS-1:0] blend_wb_rd_valid;
  input wire [BANKS*COLOR_QUAD_W-1:0] blend_wb_rd_data;
  output wire [BANKS-1:0] wb_blend_wr_valid;
  input wire [2*BANKS-1:0] blend_wb_wr_ready;
  output wire [BANKS-1:0] wb_blend_wr_set;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_blend_wr_quad_x;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_blend_wr_quad_y;
  output wire [BANKS*COLOR_QUAD_W-1:0] wb_blend_wr_data;
  output wire [BANKS*QUAD_SAMPLES-1:0] wb_blend_wr_mask;
  input wire [BANKS-1:0] blend_wb_wr_done;
  output wire wb_blend_clear_valid;
  output wire wb_blend_clear_set;
  output wire [PIXEL_BLOCK_W-1:0] wb_blend_clear_block;
  output wire wb_blend_clear_load;
  output wire wb_blend_clear_slot;

  // render-target window
  input wire [31:0] fe_rt_win_base;
  input wire [31:0] fe_rt_win_limit;

  // back-end master requester
  output wire wb_awvalid;
  input wire wb_awready;
  output wire [1:0] wb_awid;
  output wire [31:0] wb_awaddr;
  output wire [7:0] wb_awlen;
  output wire [2:0] wb_awsize;
  output wire [1:0] wb_awburst;
  output wire wb_wvalid;
  input wire wb_wready;
  output wire [255:0] wb_wdata;
  output wire [31:0] wb_wstrb;
  output wire wb_wlast;
  input wire wb_bvalid;
  output wire wb_bready;
  input wire [1:0] wb_bid;
  input wire [1:0] wb_bresp;
  output wire wb_arvalid;
  input wire wb_arready;
  output wire [1:0] wb_arid;
  output wire [31:0] wb_araddr;
  output wire [7:0] wb_arlen;
  output wire [2:0] wb_arsize;
  output wire [1:0] wb_arburst;
  input wire wb_rvalid;
  output wire wb_rready;
  input wire [1:0] wb_rid;
  input wire [255:0] wb_rdata;
  input wire [1:0] wb_rresp;
  input wire wb_rlast;

  // release, faults, status
  output wire be_release_valid;
  output wire be_release_buffer;
  input wire wb_fault_ready;
  output wire wb_fault_valid;
  output wire [7:0] wb_fault_code;
  output wire [7:0] wb_fault_pass;
  output wire [15:0] wb_fault_prim;
  output wire [31:0] wb_fault_addr;
  output wire wb_quiet;
  output reg wb_progress;

  // abort, registered where it enters
  reg wb_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_abort <= 1'b0;
    end else begin
      wb_abort <= fe_abort;
    end
  end

  // every fault source waits while its report queue is nearly full: the
  // window check takes no tile, the response channels no response
  localparam FAULT_SOURCES = 3;
  localparam [7:0] FAULT_DEPTH = 8'd4;

  wire [FAULT_SOURCES-1:0] fault_room;
  wire check_take;
  wire beat_bready;
  wire load_rready;

  assign wb_bready = beat_bready & fault_room[1];
  assign wb_rready = load_rready & fault_room[2];

  // window checks
  wire check_valid;
  wire check_ready;
  wire check_set;
  wire check_slot;
  wire [7:0] check_pass;
  wire [TILE_COORD_W-1:0] check_x;
  wire [TILE_COORD_W-1:0] check_y;
  wire check_first;
  wire check_last;
  wire check_depth_store;
  wire [10:0] check_width_m1;
  wire [10:0] check_height_m1;
  wire [1:0] check_format;
  wire [15:0] check_pitch;
  wire [31:0] check_color_base;
  wire [31:0] check_depth_base;
  wire [31:0] check_scratch_color;
  wire [31:0] check_scratch_depth;
  wire check_done_valid;
  wire check_done_set;
  wire check_done_slot;
  wire check_done_ok;
  wire [4*32-1:0] check_done_addr;
  wire check_fault_valid;
  wire [7:0] check_fault_pass;
  wire [31:0] check_fault_addr;
  wire check_quiet;

  // jobs
  wire load_valid;
  wire load_ready;
  wire load_set;
  wire [PIXEL_BLOCK_W-1:0] load_block;
  wire [3:0] load_nx;
  wire [3:0] load_ny;
  wire [7:0] load_pass;
  wire [1:0] load_format;
  wire [31:0] load_color_addr;
  wire [16:0] load_color_pitch;
  wire [2:0] load_color_log2;
  wire [31:0] load_depth_addr;
  wire [16:0] load_depth_pitch;
  wire [2:0] load_depth_log2;
  wire load_done_valid;
  wire load_done_set;
  wire [PIXEL_BLOCK_W-1:0] load_done_block;
  wire store_valid;
  wire store_ready;
  wire store_set;
  wire store_slot;
  wire [PIXEL_BLOCK_W-1:0] store_block;
  wire [3:0] store_nx;
  wire [3:0] store_ny;
  wire [7:0] store_pass;
  wire store_buffer;
  wire store_rt;
  wire [1:0] store_format;
  wire store_resolve;
  wire [31:0] store_color_addr;
  wire [16:0] store_color_pitch;
  wire [2:0] store_color_log2;
  wire store_depth;
  wire [31:0] store_depth_addr;
  wire [16:0] store_depth_pitch;
  wire [2:0] store_depth_log2;
  wire [SEQ_W-1:0] store_seq;
  wire [5:0] store_tile_w;
  wire store_done_valid;
  wire store_done_set;
  wire [PIXEL_BLOCK_W-1:0] store_done_block;
  wire started_valid;
  wire started_set;
  wire [SEQ_W-1:0] started_seq;
  wire store_finished_valid;
  wire store_finished_set;
  wire store_finished_slot;
  wire [3:0] tile_started;
  wire [5:0] chunk_credit;
  wire [4:0] reserve_chunks;
  wire [1:0] store_busy;
  wire [1:0] copy_busy;
  wire [1:0] drain_busy;
  wire tiles_quiet;
  wire tiles_progress;

  // tiles as walk opens them, and their window checks
  wire restart;
  wire tile_take;
  wire [1:0] take_index;
  wire [SEQ_W-1:0] take_seq;
  wire [TILE_W-1:0] take_tile;
  wire [4*PIXEL_BLOCKS_PER_AXIS-1:0] take_nx;
  wire [4*PIXEL_BLOCKS_PER_AXIS-1:0] take_ny;
  wire [5:0] take_width;
  wire take_dep_valid;
  wire take_dep_slot;
  wire [SEQ_W-1:0] take_dep_seq;
  wire [3:0] live;
  wire [4*SEQ_W-1:0] slot_seqs;
  wire [4*TILE_W-1:0] slot_tiles;

  chd_wb_intake #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(wb_abort),
      .restart(restart),
      .walk_wb_tile_valid(walk_wb_tile_valid),
      .walk_wb_tile_ready(walk_wb_tile_ready),
      .walk_wb_tile_set(walk_wb_tile_set),
      .walk_wb_tile_x(walk_wb_tile_x),
      .walk_wb_tile_y(walk_wb_tile_y),
      .walk_wb_tile_pass(walk_wb_tile_pass),
      .walk_wb_tile_first(walk_wb_tile_first),
      .walk_wb_tile_last(walk_wb_tile_last),
      .walk_wb_tile_buffer(walk_wb_tile_buffer),
      .walk_wb_tile_rt(walk_wb_tile_rt),
      .live(live),
      .slot_seqs(slot_seqs),
      .slot_tiles(slot_tiles),
      .tile_take(tile_take),
      .take_index(take_index),
      .take_seq(take_seq),
      .take_tile(take_tile),
      .take_nx(take_nx),
      .take_ny(take_ny),
      .take_width(take_width),
      .take_dep_valid(take_dep_valid),
      .take_dep_slot(take_dep_slot),
      .take_dep_seq(take_dep_seq),
      .wb_blend_ctx_valid(wb_blend_ctx_valid),
      .wb_blend_ctx_set(wb_blend_ctx_set),
      .wb_blend_ctx_slot(wb_blend_ctx_slot),
      .wb_blend_ctx_format(wb_blend_ctx_format),
      .wb_blend_ctx_clear(wb_blend_ctx_clear),
      .check_valid(check_valid),
      .check_ready(check_ready),
      .check_set(check_set),
      .check_slot(check_slot),
      .check_pass(check_pass),
      .check_x(check_x),
      .check_y(check_y),
      .check_first(check_first),
      .check_last(check_last),
      .check_depth_store(check_depth_store),
      .check_width_m1(check_width_m1),
      .check_height_m1(check_height_m1),
      .check_format(check_format),
      .check_pitch(check_pitch),
      .check_color_base(check_color_base),
      .check_depth_base(check_depth_base),
      .check_scratch_color(check_scratch_color),
      .check_scratch_depth(check_scratch_depth)
  );

  // loads need neither the slot, the pass buffer nor the store choices
  /* verilator lint_off PINCONNECTEMPTY */
  chd_wb_tiles #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_tiles (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .restart(restart),
      .zs_tile_valid(zs_tile_valid),
      .zs_tile_kind(zs_tile_kind),
      .zs_tile_set(zs_tile_set),
      .zs_tile_x(zs_tile_x),
      .zs_tile_y(zs_tile_y),
      .zs_tile_pass(zs_tile_pass),
      .zs_tile_first(zs_tile_first),
      .zs_tile_last(zs_tile_last),
      .zs_tile_buffer(zs_tile_buffer),
      .zs_tile_final(zs_tile_final),
      .zs_tile_rt(zs_tile_rt),
      .tile_take(tile_take),
      .take_index(take_index),
      .take_seq(take_seq),
      .take_tile(take_tile),
      .take_nx(take_nx),
      .take_ny(take_ny),
      .take_width(take_width),
      .take_final(walk_wb_tile_final),
      .take_dep_valid(take_dep_valid),
      .take_dep_slot(take_dep_slot),
      .take_dep_seq(take_dep_seq),
      .live(live),
      .slot_seqs(slot_seqs),
      .slot_tiles(slot_tiles),
      .rast_tile_done_valid(rast_tile_done_valid),
      .rast_tile_done_set(rast_tile_done_set),
      .zs_block_idle(zs_block_idle),
      .blend_block_idle(blend_block_idle),
      .wb_block_ready(wb_block_ready),
      .wb_tile_credit_valid(wb_tile_credit_valid),
      .wb_tile_credit_set(wb_tile_credit_set),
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
      .check_done_valid(check_done_valid),
      .check_done_set(check_done_set),
      .check_done_slot(check_done_slot),
      .check_done_ok(check_done_ok),
      .check_done_addr(check_done_addr),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_set(load_set),
      .load_slot(),
      .load_block(load_block),
      .load_nx(load_nx),
      .load_ny(load_ny),
      .load_pass(load_pass),
      .load_buffer(),
      .load_rt(),
      .load_format(load_format),
      .load_resolve(),
      .load_color_addr(load_color_addr),
      .load_color_pitch(load_color_pitch),
      .load_color_log2(load_color_log2),
      .load_depth(),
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
      .started_valid(started_valid),
      .started_set(started_set),
      .started_seq(started_seq),
      .store_finished_valid(store_finished_valid),
      .store_finished_set(store_finished_set),
      .store_finished_slot(store_finished_slot),
      .tile_started(tile_started),
      .chunk_credit(chunk_credit),
      .reserve_chunks(reserve_chunks),
      .store_busy(store_busy),
      .be_release_valid(be_release_valid),
      .be_release_buffer(be_release_buffer),
      .tiles_quiet(tiles_quiet),
      .tiles_progress(tiles_progress)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  chd_wb_check #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .fe_rt_win_base(fe_rt_win_base),
      .fe_rt_win_limit(fe_rt_win_limit),
      .check_valid(check_valid & fault_room[0]),
      .check_ready(check_take),
      .check_set(check_set),
      .check_slot(check_slot),
      .check_pass(check_pass),
      .check_x(check_x),
      .check_y(check_y),
      .check_first(check_first),
      .check_last(check_last),
      .check_depth_store(check_depth_store),
      .check_width_m1(check_width_m1),
      .check_height_m1(check_height_m1),
      .check_format(check_format),
      .check_pitch(check_pitch),
      .check_color_base(check_color_base),
      .check_depth_base(check_depth_base),
      .check_scratch_color(check_scratch_color),
      .check_scratch_depth(check_scratch_depth),
      .check_done_valid(check_done_valid),
      .check_done_set(check_done_set),
      .check_done_slot(check_done_slot),
      .check_done_ok(check_done_ok),
      .check_done_addr(check_done_addr),
      .check_fault_valid(check_fault_valid),
      .check_fault_pass(check_fault_pass),
      .check_fault_addr(check_fault_addr),
      .check_quiet(check_quiet)
  );

  // copy engine, format and resolve pipeline, store buffer and its drain
  wire beat_valid;
  wire beat_row;
  wire beat_depth;
  wire [2:0] beat_index;
  wire beat_half;
  wire [8:0] beat_bytes;
  wire [1:0] beat_mode;
  wire [1:0] beat_format;
  wire [RAM_ADDR_W-1:0] beat_ram_addr;
  wire beat_commit;
  wire [4*COLOR_QUAD_W-1:0] staging_color;
  wire [4*DEPTH_QUAD_W-1:0] staging_depth;
  wire burst_valid;
  wire [CHUNK_W-1:0] burst_chunk;
  wire burst_pair;
  wire [31:0] burst_addr;
  wire [8:0] burst_bytes;
  wire [7:0] burst_pass;
  wire burst_buffer;
  wire burst_rt;
  wire burst_first;
  wire burst_set;
  wire [SEQ_W-1:0] burst_seq;
  wire [CHUNKS-1:0] chunk_release;
  wire [2:0] chunk_release_count;
  wire ram_wr_valid;
  wire [RAM_ADDR_W-1:0] ram_wr_addr;
  wire [255:0] ram_wr_data;
  wire [31:0] ram_wr_mask;
  wire commit_valid;
  wire beat_fault_valid;
  wire [7:0] beat_fault_pass;
  wire [31:0] beat_fault_addr;
  wire format_quiet;
  wire drain_quiet;
  wire beat_quiet = format_quiet & drain_quiet;
  wire store_quiet;
  wire store_progress;

  assign store_busy = copy_busy | drain_busy;

  chd_wb_store #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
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
      .tile_started(tile_started),
      .started_valid(started_valid),
      .started_set(started_set),
      .started_seq(started_seq),
      .store_busy(copy_busy),
      .wb_blend_rd_valid(wb_blend_rd_valid),
      .blend_wb_rd_ready(blend_wb_rd_ready),
      .wb_blend_rd_set(wb_blend_rd_set),
      .wb_blend_rd_quad_x(wb_blend_rd_quad_x),
      .wb_blend_rd_quad_y(wb_blend_rd_quad_y),
      .blend_wb_rd_valid(blend_wb_rd_valid),
      .blend_wb_rd_data(blend_wb_rd_data),
      .wb_zs_rd_valid(wb_zs_rd_valid),
      .zs_wb_rd_ready(zs_wb_rd_ready),
      .wb_zs_rd_set(wb_zs_rd_set),
      .wb_zs_rd_quad_x(wb_zs_rd_quad_x),
      .wb_zs_rd_quad_y(wb_zs_rd_quad_y),
      .zs_wb_rd_valid(zs_wb_rd_valid),
      .zs_wb_rd_data(zs_wb_rd_data),
      .beat_valid(beat_valid),
      .beat_row(beat_row),
      .beat_depth(beat_depth),
      .beat_index(beat_index),
      .beat_half(beat_half),
      .beat_bytes(beat_bytes),
      .beat_mode(beat_mode),
      .beat_format(beat_format),
      .beat_ram_addr(beat_ram_addr),
      .beat_commit(beat_commit),
      .staging_color(staging_color),
      .staging_depth(staging_depth),
      .burst_valid(burst_valid),
      .burst_chunk(burst_chunk),
      .burst_pair(burst_pair),
      .burst_addr(burst_addr),
      .burst_bytes(burst_bytes),
      .burst_pass(burst_pass),
      .burst_buffer(burst_buffer),
      .burst_rt(burst_rt),
      .burst_first(burst_first),
      .burst_set(burst_set),
      .burst_seq(burst_seq),
      .chunk_release(chunk_release),
      .chunk_release_count(chunk_release_count),
      .chunk_credit(chunk_credit),
      .reserve_chunks(reserve_chunks),
      .store_quiet(store_quiet),
      .store_progress(store_progress)
  );

  chd_wb_beat #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_valid),
      .beat_row(beat_row),
      .beat_depth(beat_depth),
      .beat_index(beat_index),
      .beat_half(beat_half),
      .beat_bytes(beat_bytes),
      .beat_mode(beat_mode),
      .beat_format(beat_format),
      .beat_ram_addr(beat_ram_addr),
      .beat_commit(beat_commit),
      .staging_color(staging_color),
      .staging_depth(staging_depth),
      .ram_wr_valid(ram_wr_valid),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_wr_mask(ram_wr_mask),
      .commit_valid(commit_valid),
      .beat_quiet(format_quiet)
  );

  chd_wb_drain #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(wb_abort),
      .burst_valid(burst_valid),
      .burst_chunk(burst_chunk),
      .burst_pair(burst_pair),
      .burst_addr(burst_addr),
      .burst_bytes(burst_bytes),
      .burst_pass(burst_pass),
      .burst_buffer(burst_buffer),
      .burst_rt(burst_rt),
      .burst_first(burst_first),
      .burst_set(burst_set),
      .burst_seq(burst_seq),
      .commit_valid(commit_valid),
      .ram_wr_valid(ram_wr_valid),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_wr_mask(ram_wr_mask),
      .chunk_release(chunk_release),
      .chunk_release_count(chunk_release_count),
      .started_valid(started_valid),
      .started_set(started_set),
      .started_seq(started_seq),
      .wb_awvalid(wb_awvalid),
      .wb_awready(wb_awready),
      .wb_awid(wb_awid),
      .wb_awaddr(wb_awaddr),
      .wb_awlen(wb_awlen),
      .wb_awsize(wb_awsize),
      .wb_awburst(wb_awburst),
      .wb_wvalid(wb_wvalid),
      .wb_wready(wb_wready),
      .wb_wdata(wb_wdata),
      .wb_wstrb(wb_wstrb),
      .wb_wlast(wb_wlast),
      .wb_bvalid(wb_bvalid & fault_room[1]),
      .wb_bready(beat_bready),
      .wb_bid(wb_bid),
      .wb_bresp(wb_bresp),
      .drain_fault_valid(beat_fault_valid),
      .drain_fault_pass(beat_fault_pass),
      .drain_fault_addr(beat_fault_addr),
      .drain_busy(drain_busy),
      .drain_quiet(drain_quiet)
  );

  // load engine
  wire load_fault_valid;
  wire [7:0] load_fault_pass;
  wire [31:0] load_fault_addr;
  wire load_quiet;
  wire load_progress;

  chd_wb_load #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_set(load_set),
      .load_block(load_block),
      .load_nx(load_nx),
      .load_ny(load_ny),
      .load_pass(load_pass),
      .load_format(load_format),
      .load_color_addr(load_color_addr),
      .load_color_pitch(load_color_pitch),
      .load_color_log2(load_color_log2),
      .load_depth_addr(load_depth_addr),
      .load_depth_pitch(load_depth_pitch),
      .load_depth_log2(load_depth_log2),
      .load_done_valid(load_done_valid),
      .load_done_set(load_done_set),
      .load_done_block(load_done_block),
      .wb_arvalid(wb_arvalid),
      .wb_arready(wb_arready),
      .wb_arid(wb_arid),
      .wb_araddr(wb_araddr),
      .wb_arlen(wb_arlen),
      .wb_arsize(wb_arsize),
      .wb_arburst(wb_arburst),
      .wb_rvalid(wb_rvalid & fault_room[2]),
      .wb_rready(load_rready),
      .wb_rid(wb_rid),
      .wb_rdata(wb_rdata),
      .wb_rresp(wb_rresp),
      .wb_rlast(wb_rlast),
      .wb_blend_wr_valid(wb_blend_wr_valid),
      .blend_wb_wr_ready(blend_wb_wr_ready),
      .wb_blend_wr_set(wb_blend_wr_set),
      .wb_blend_wr_quad_x(wb_blend_wr_quad_x),
      .wb_blend_wr_quad_y(wb_blend_wr_quad_y),
      .wb_blend_wr_data(wb_blend_wr_data),
      .wb_blend_wr_mask(wb_blend_wr_mask),
      .wb_zs_wr_valid(wb_zs_wr_valid),
      .zs_wb_wr_ready(zs_wb_wr_ready),
      .wb_zs_wr_set(wb_zs_wr_set),
      .wb_zs_wr_quad_x(wb_zs_wr_quad_x),
      .wb_zs_wr_quad_y(wb_zs_wr_quad_y),
      .wb_zs_wr_data(wb_zs_wr_data),
      .wb_zs_wr_mask(wb_zs_wr_mask),
      .zs_wb_wr_done(zs_wb_wr_done),
      .blend_wb_wr_done(blend_wb_wr_done),
      .load_fault_valid(load_fault_valid),
      .load_fault_pass(load_fault_pass),
      .load_fault_addr(load_fault_addr),
      .load_quiet(load_quiet),
      .load_progress(load_progress)
  );

  assign check_ready = check_take & fault_room[0];

  // fault reports: a short queue per source, one record a clock
  localparam FAULT_W = 8 + 8 + 32;

  wire [FAULT_SOURCES-1:0] fault_push = {load_fault_valid, beat_fault_valid, check_fault_valid};
  wire [FAULT_SOURCES*FAULT_W-1:0] fault_push_data = {
    FAULT_BE_BUS,
    load_fault_pass,
    load_fault_addr,
    FAULT_BE_BUS,
    beat_fault_pass,
    beat_fault_addr,
    FAULT_RT_WINDOW,
    check_fault_pass,
    check_fault_addr
  };
  // read only by the checker, as the room check keeps every queue from refusing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FAULT_SOURCES-1:0] fault_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fault_quiet;

  // a report can be on its way from a response taken last cycle
  chd_fault_arb #(
      .SOURCES(FAULT_SOURCES),
      .WIDTH(FAULT_W),
      .DEPTH({FAULT_SOURCES{FAULT_DEPTH}}),
      .SLACK({FAULT_SOURCES{8'd1}}),
      .GATE_READY(0)
  ) u_fault_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (fault_push),
      .source_record(fault_push_data),
      .source_ready (fault_room),
      .source_free  (fault_push_ready),
      .out_ready    (wb_fault_ready),
      .out_valid    (wb_fault_valid),
      .out_record   ({wb_fault_code, wb_fault_pass, wb_fault_addr}),
      .arb_quiet    (fault_quiet)
  );

  assign wb_fault_prim = 16'hFFFF;

  assign wb_quiet = tiles_quiet & ~check_valid & ~wb_blend_ctx_valid & check_quiet & store_quiet & beat_quiet & load_quiet & fault_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_progress <= 1'b0;
    end else begin
      wb_progress <= tiles_progress | store_progress | load_progress | (wb_wvalid & wb_wready) |
          (wb_rvalid & wb_rready);
    end
  end

endmodule
