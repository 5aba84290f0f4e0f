module chd_wb_intake (
    clk,
    rst_n,
    fe_abort,
    restart,
    walk_wb_tile_valid,
    walk_wb_tile_ready,
    walk_wb_tile_set,
    walk_wb_tile_x,
    walk_wb_tile_y,
    walk_wb_tile_pass,
    walk_wb_tile_first,
    walk_wb_tile_last,
    walk_wb_tile_buffer,
    walk_wb_tile_rt,
    live,
    slot_seqs,
    slot_tiles,
    tile_take,
    take_index,
    take_seq,
    take_tile,
    take_nx,
    take_ny,
    take_width,
    take_dep_valid,
    take_dep_slot,
    take_dep_seq,
    wb_blend_ctx_valid,
    wb_blend_ctx_set,
    wb_blend_ctx_slot,
    wb_blend_ctx_format,
    wb_blend_ctx_clear,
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
    check_scratch_depth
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

  localparam SLOTS = 4;
  localparam EXTENT_W = 4 * PIXEL_BLOCKS_PER_AXIS;
  localparam [11:0] TILE_EDGE = TILE_SIZE[11:0];

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  output wire restart;

  // tiles as walk opens them
  input wire walk_wb_tile_valid;
  output wire walk_wb_tile_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // known ahead as next_set, and compared with it by the checker
  input wire walk_wb_tile_set;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TILE_COORD_W-1:0] walk_wb_tile_x;
  input wire [TILE_COORD_W-1:0] walk_wb_tile_y;
  input wire [7:0] walk_wb_tile_pass;
  input wire walk_wb_tile_first;
  input wire walk_wb_tile_last;
  input wire walk_wb_tile_buffer;
  input wire [RT_STATE_W-1:0] walk_wb_tile_rt;

  // slots
  input wire [SLOTS-1:0] live;
  input wire [SLOTS*SEQ_W-1:0] slot_seqs;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLOTS*TILE_W-1:0] slot_tiles;
  /* verilator lint_on UNUSEDSIGNAL */

  // the tile taken, with its slot and the tile it stores after
  output wire tile_take;
  output wire [1:0] take_index;
  output wire [SEQ_W-1:0] take_seq;
  output wire [TILE_W-1:0] take_tile;
  output reg [EXTENT_W-1:0] take_nx;
  output reg [EXTENT_W-1:0] take_ny;
  output wire [5:0] take_width;
  output wire take_dep_valid;
  output wire take_dep_slot;
  output wire [SEQ_W-1:0] take_dep_seq;

  // tile contexts for blend
  output reg wb_blend_ctx_valid;
  output reg wb_blend_ctx_set;
  output reg wb_blend_ctx_slot;
  output reg [1:0] wb_blend_ctx_format;
  output reg [63:0] wb_blend_ctx_clear;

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

  // abort end clears every tile and block
  reg abort_q;

  assign restart = abort_q & ~fe_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
    end
  end

  // sequence numbers per set
  reg [SEQ_W-1:0] alloc_seq[0:1];
  reg intake_open;
  reg next_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_seq[0] <= {SEQ_W{1'b0}};
      alloc_seq[1] <= {SEQ_W{1'b0}};
    end else if (restart) begin
      alloc_seq[0] <= {SEQ_W{1'b0}};
      alloc_seq[1] <= {SEQ_W{1'b0}};
    end else if (tile_take) begin
      alloc_seq[next_set] <= alloc_seq[next_set] + SEQ_ONE;
    end
  end

  // walk opens the sets in turn from set 0 after reset and after an abort,
  // so the set of the next tile is known ahead and the ready comes from
  // registers alone
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open <= 1'b0;
      next_set    <= 1'b0;
    end else begin
      intake_open <= 1'b1;
      if (fe_abort) begin
        next_set <= 1'b0;
      end else if (tile_take) begin
        next_set <= ~next_set;
      end
    end
  end

  // A tile takes the next slot of its set once the tile two before it in
  // the set has completed. A tile offered in the first clock of an abort is
  // accepted and dropped, as walk flushes its queue in the next.
  assign take_seq = alloc_seq[next_set];
  assign take_index = {next_set, take_seq[0]};
  assign walk_wb_tile_ready = intake_open & ~abort_q & ~live[take_index];
  assign tile_take = walk_wb_tile_valid & walk_wb_tile_ready & ~fe_abort;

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

  wire [11:0] take_room = {1'b0, walk_wb_tile_rt[RT_SIZE_LSB+:11]} + 12'd1 -
      {1'b0, walk_wb_tile_x, {TILE_SHIFT{1'b0}}};

  assign take_width = (take_room >= TILE_EDGE) ? TILE_EDGE[5:0] : take_room[5:0];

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
  wire other_set = ~next_set;
  wire [1:0] other_slot0 = {other_set, 1'b0};
  wire [1:0] other_slot1 = {other_set, 1'b1};
  wire [2*TILE_COORD_W-1:0] take_position = {walk_wb_tile_y, walk_wb_tile_x};
  wire [2*TILE_COORD_W-1:0] other_position0 = slot_tiles[other_slot0*TILE_W+T_X+:2*TILE_COORD_W];
  wire [2*TILE_COORD_W-1:0] other_position1 = slot_tiles[other_slot1*TILE_W+T_X+:2*TILE_COORD_W];
  wire [SEQ_W-1:0] other_seq0 = slot_seqs[other_slot0*SEQ_W+:SEQ_W];
  wire [SEQ_W-1:0] other_seq1 = slot_seqs[other_slot1*SEQ_W+:SEQ_W];
  wire same0 = live[other_slot0] & (other_position0 == take_position);
  wire same1 = live[other_slot1] & (other_position1 == take_position);

  assign take_dep_slot  = same1 & (~same0 | (other_seq1 == alloc_seq[other_set] - SEQ_ONE));
  assign take_dep_valid = same0 | same1;
  assign take_dep_seq   = take_dep_slot ? other_seq1 : other_seq0;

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
      wb_blend_ctx_set    <= next_set;
      wb_blend_ctx_slot   <= take_index[0];
      wb_blend_ctx_format <= walk_wb_tile_rt[RT_FORMAT_LSB+:2];
      wb_blend_ctx_clear  <= walk_wb_tile_rt[RT_CLEAR_COLOR_LSB+:64];
    end
  end

  // the check queue never fills: a set holds at most two tiles
  wire unused_check_ready = check_push_ready;

endmodule
