module chd_walk (
    clk,
    rst_n,
    fe_abort,
    fe_pass_valid,
    fe_pass_ready,
    fe_pass_buffer,
    fe_pass_number,
    fe_pass_first,
    fe_pass_last,
    fe_pass_prims,
    fe_pass_base,
    fe_pass_rt,
    be_coarse_req_valid,
    be_coarse_req_ready,
    be_coarse_req_buffer,
    be_coarse_req_row,
    fe_coarse_rsp_valid,
    fe_coarse_rsp_data,
    walk_fine_valid,
    walk_fine_ready,
    walk_fine_addr,
    walk_fine_pass,
    pfetch_fine_valid,
    pfetch_fine_ready,
    pfetch_fine_word,
    walk_tok_valid,
    walk_tok_ready,
    walk_tok_kind,
    walk_tok_id,
    walk_tok_id_valid,
    walk_tok_tile_x,
    walk_tok_tile_y,
    walk_tok_set,
    walk_tok_pass,
    walk_tok_first,
    walk_tok_last,
    walk_tok_buffer,
    walk_tok_final_tile,
    walk_tok_base,
    walk_tok_rt,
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
    walk_quiet,
    walk_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RT_W = 320;
  localparam PASS_W = 1 + 8 + 1 + 1 + PRIM_COUNT_W + AXI_ADDR_W + RT_W;
  localparam COARSE_DEPTH = 4;
  localparam COARSE_COUNT_W = 3;
  localparam BLOCK_ENTRY_W = BLOCK_X_W + BLOCK_Y_W + 2;
  localparam TILE_INFO_W = 2 * TILE_COORD_W + 3;
  localparam TILE_ENTRY_W = TILE_INFO_W + COARSE_WORD_W;
  localparam TILE_DEPTH = 8;
  localparam WB_TILE_W = 2 * TILE_COORD_W + 3 + 8 + 2 + RT_W;
  localparam WB_TILE_DEPTH = 2;
  localparam FINE_REQ_W = AXI_ADDR_W + 8;
  localparam COARSE_META_W = 1 + BLOCK_W + 3;
  localparam ID_SLOTS = 2;
  localparam TOKEN_W = 2 + ID_SLOTS * PRIM_ID_W + ID_SLOTS + TILE_INFO_W + 8 + 2 + AXI_ADDR_W + RT_W;
  localparam [31:0] FINE_OFFSET = PASS_FINE_OFFSET;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // pass descriptor
  input wire fe_pass_valid;
  output wire fe_pass_ready;
  input wire fe_pass_buffer;
  input wire [7:0] fe_pass_number;
  input wire fe_pass_first;
  input wire fe_pass_last;
  input wire [PRIM_COUNT_W-1:0] fe_pass_prims;
  input wire [AXI_ADDR_W-1:0] fe_pass_base;
  input wire [RT_W-1:0] fe_pass_rt;

  // coarse rows
  output wire be_coarse_req_valid;
  input wire be_coarse_req_ready;
  output wire be_coarse_req_buffer;
  output wire [BLOCK_W-1:0] be_coarse_req_row;
  input wire fe_coarse_rsp_valid;
  input wire [COARSE_ROW_W-1:0] fe_coarse_rsp_data;

  // fine words
  output wire walk_fine_valid;
  input wire walk_fine_ready;
  output wire [AXI_ADDR_W-1:0] walk_fine_addr;
  output wire [7:0] walk_fine_pass;
  input wire pfetch_fine_valid;
  output wire pfetch_fine_ready;
  input wire [FINE_WORD_W-1:0] pfetch_fine_word;

  // id tokens
  output wire walk_tok_valid;
  input wire walk_tok_ready;
  output wire [1:0] walk_tok_kind;
  output wire [ID_SLOTS*PRIM_ID_W-1:0] walk_tok_id;
  output wire [ID_SLOTS-1:0] walk_tok_id_valid;
  output wire [TILE_COORD_W-1:0] walk_tok_tile_x;
  output wire [TILE_COORD_W-1:0] walk_tok_tile_y;
  output wire walk_tok_set;
  output wire [7:0] walk_tok_pass;
  output wire walk_tok_first;
  output wire walk_tok_last;
  output wire walk_tok_buffer;
  output wire walk_tok_final_tile;
  output wire [AXI_ADDR_W-1:0] walk_tok_base;
  output wire [RT_W-1:0] walk_tok_rt;

  // tiles for wb to prepare
  output wire walk_wb_tile_valid;
  input wire walk_wb_tile_ready;
  output wire walk_wb_tile_set;
  output wire [TILE_COORD_W-1:0] walk_wb_tile_x;
  output wire [TILE_COORD_W-1:0] walk_wb_tile_y;
  output wire [7:0] walk_wb_tile_pass;
  output wire walk_wb_tile_first;
  output wire walk_wb_tile_last;
  output wire walk_wb_tile_buffer;
  output wire walk_wb_tile_final;
  output wire [RT_W-1:0] walk_wb_tile_rt;

  output wire walk_quiet;
  output reg walk_progress;

  // pass input
  wire pass_valid;
  wire pass_ready;
  wire pass_buffer;
  wire [7:0] pass_number;
  wire pass_first;
  wire pass_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // the primitive count is not needed because the coarse words name every group
  wire [PRIM_COUNT_W-1:0] pass_prims;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AXI_ADDR_W-1:0] pass_base;
  wire [RT_W-1:0] pass_rt;

  // abort, registered where it enters
  reg walk_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_abort <= 1'b0;
    end else begin
      walk_abort <= fe_abort;
    end
  end

  chd_skid #(
      .WIDTH(PASS_W),
      .GATE_READY(0)
  ) u_pass_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fe_pass_valid),
      .in_ready(fe_pass_ready),
      .in_data({
        fe_pass_buffer,
        fe_pass_number,
        fe_pass_first,
        fe_pass_last,
        fe_pass_prims,
        fe_pass_base,
        fe_pass_rt
      }),
      .out_valid(pass_valid),
      .out_ready(pass_ready),
      .out_data({pass_buffer, pass_number, pass_first, pass_last, pass_prims, pass_base, pass_rt})
  );

  // pass table, one entry per pass buffer
  reg [1:0] pass_used;
  reg [7:0] table_number[0:1];
  reg table_first[0:1];
  reg table_last[0:1];
  reg [AXI_ADDR_W-1:0] table_base[0:1];
  reg [AXI_ADDR_W-1:0] table_fine_base[0:1];
  reg [RT_W-1:0] table_rt[0:1];

  reg front_active;
  wire pass_take = pass_valid & ~walk_abort & ~front_active & ~pass_used[pass_buffer];
  wire pass_release;
  wire release_buffer;

  assign pass_ready = pass_take | walk_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_used <= 2'b00;
    end else if (walk_abort) begin
      pass_used <= 2'b00;
    end else begin
      if (pass_release) begin
        pass_used[release_buffer] <= 1'b0;
      end
      if (pass_take) begin
        pass_used[pass_buffer] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pass_take) begin
      table_number[pass_buffer]    <= pass_number;
      table_first[pass_buffer]     <= pass_first;
      table_last[pass_buffer]      <= pass_last;
      table_base[pass_buffer]      <= pass_base;
      table_fine_base[pass_buffer] <= pass_base + FINE_OFFSET;
      table_rt[pass_buffer]        <= pass_rt;
    end
  end

  // block walker; the last tile of each axis comes from the pass's own entry
  // because the walker can take the next pass while older blocks are still split
  reg front_buffer;
  wire [BLOCK_X_W-1:0] block_x_max = table_rt[front_buffer][10-:BLOCK_X_W];
  wire [BLOCK_Y_W-1:0] block_y_max = table_rt[front_buffer][26-:BLOCK_Y_W];
  reg [BLOCK_X_W-1:0] block_x;
  reg [BLOCK_Y_W-1:0] block_y;
  reg [COARSE_COUNT_W-1:0] coarse_count;
  reg [COARSE_COUNT_W-1:0] coarse_inflight;

  wire block_row_end = (block_x == block_x_max);
  wire final_block = block_row_end & (block_y == block_y_max);

  wire coarse_skid_ready;
  wire block_push_ready;
  wire coarse_pop;
  wire issue = front_active & ~walk_abort & (coarse_count < COARSE_DEPTH) & coarse_skid_ready &
      block_push_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_active <= 1'b0;
      block_x      <= {BLOCK_X_W{1'b0}};
      block_y      <= {BLOCK_Y_W{1'b0}};
      coarse_count <= {COARSE_COUNT_W{1'b0}};
    end else if (walk_abort) begin
      front_active <= 1'b0;
      block_x      <= {BLOCK_X_W{1'b0}};
      block_y      <= {BLOCK_Y_W{1'b0}};
      coarse_count <= {COARSE_COUNT_W{1'b0}};
    end else begin
      if (pass_take) begin
        front_active <= 1'b1;
      end else if (issue && final_block) begin
        front_active <= 1'b0;
      end
      if (issue) begin
        block_x <= block_row_end ? {BLOCK_X_W{1'b0}} : block_x + 1'b1;
        if (block_row_end) begin
          block_y <= final_block ? {BLOCK_Y_W{1'b0}} : block_y + 1'b1;
        end
      end
      if (issue != coarse_pop) begin
        coarse_count <= issue ? coarse_count + 1'b1 : coarse_count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pass_take) begin
      front_buffer <= pass_buffer;
    end
  end

  // coarse row requests
  wire coarse_out_valid;
  wire coarse_out_buffer;
  wire [BLOCK_W-1:0] coarse_out_row;

  chd_skid #(
      .WIDTH(1 + BLOCK_W)
  ) u_coarse_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (coarse_skid_ready),
      .in_data  ({front_buffer, block_y, block_x}),
      .out_valid(coarse_out_valid),
      .out_ready(be_coarse_req_ready | walk_abort),
      .out_data ({coarse_out_buffer, coarse_out_row})
  );

  assign be_coarse_req_valid  = coarse_out_valid & ~walk_abort;
  assign be_coarse_req_buffer = coarse_out_buffer;
  assign be_coarse_req_row    = coarse_out_row;

  // responses to accepted requests arrive even during an abort
  wire coarse_accept = be_coarse_req_valid & be_coarse_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_inflight <= {COARSE_COUNT_W{1'b0}};
    end else if (coarse_accept != fe_coarse_rsp_valid) begin
      coarse_inflight <= coarse_accept ? coarse_inflight + 1'b1 : coarse_inflight - 1'b1;
    end
  end

  wire coarse_rsp_valid;
  wire [COARSE_ROW_W-1:0] coarse_rsp_row;
  /* verilator lint_off UNUSEDSIGNAL */
  // the request count bounds the queue, so its own flags are not needed
  wire coarse_rsp_push_ready;
  wire [$clog2(COARSE_DEPTH):0] coarse_rsp_level;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fifo #(
      .WIDTH(COARSE_ROW_W),
      .DEPTH(COARSE_DEPTH)
  ) u_coarse_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (walk_abort),
      .push_valid(fe_coarse_rsp_valid & ~walk_abort),
      .push_ready(coarse_rsp_push_ready),
      .push_data (fe_coarse_rsp_data),
      .pop_valid (coarse_rsp_valid),
      .pop_ready (coarse_pop),
      .pop_data  (coarse_rsp_row),
      .level     (coarse_rsp_level)
  );

  // blocks waiting for their coarse row
  wire block_valid;
  wire [BLOCK_X_W-1:0] head_block_x;
  wire [BLOCK_Y_W-1:0] head_block_y;
  wire head_buffer;
  wire head_final;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(COARSE_DEPTH):0] block_level;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fifo #(
      .WIDTH(BLOCK_ENTRY_W),
      .DEPTH(COARSE_DEPTH)
  ) u_blocks (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (walk_abort),
      .push_valid(issue),
      .push_ready(block_push_ready),
      .push_data ({block_x, block_y, front_buffer, final_block}),
      .pop_valid (block_valid),
      .pop_ready (coarse_pop),
      .pop_data  ({head_block_x, head_block_y, head_buffer, head_final}),
      .level     (block_level)
  );

  // tiles of the block, row by row
  reg tiles_active;
  reg [2:0] tile_k;
  reg [BLOCK_X_W-1:0] cur_block_x;
  reg [BLOCK_Y_W-1:0] cur_block_y;
  reg cur_buffer;
  reg cur_final;
  reg [COARSE_ROW_W-1:0] cur_row;
  reg [BLOCK_TILES-1:0] cur_inside;
  reg set_next;

  wire [TILE_COORD_W-1:0] cur_tile_x = {cur_block_x, tile_k[1:0]};
  wire [TILE_COORD_W-1:0] cur_tile_y = {cur_block_y, tile_k[2]};
  wire [COARSE_WORD_W-1:0] cur_word = cur_row[tile_k*COARSE_WORD_W+:COARSE_WORD_W];
  wire tile_inside = cur_inside[tile_k];
  wire [BLOCK_TILES-1:0] later_tiles = cur_inside >> tile_k >> 1;
  wire cur_final_tile = cur_final & (later_tiles == {BLOCK_TILES{1'b0}});
  wire tile_push_ready;
  wire wb_tile_push_ready;
  wire coarse_iter_ready;
  wire tile_room = tile_push_ready & wb_tile_push_ready & coarse_iter_ready;
  wire tile_step = tiles_active & (~tile_inside | tile_room);
  wire tile_push = tiles_active & tile_inside & tile_room;
  wire tiles_done = tile_step & (tile_k == 3'd7);

  assign coarse_pop = block_valid & coarse_rsp_valid & (~tiles_active | tiles_done) & ~walk_abort;

  // tiles of the popped block that lie inside the render target
  wire [TILE_COORD_W-1:0] head_x_max = table_rt[head_buffer][10-:TILE_COORD_W];
  wire [TILE_COORD_W-1:0] head_y_max = table_rt[head_buffer][26-:TILE_COORD_W];
  reg [BLOCK_TILES-1:0] pop_inside;
  integer k;
  always @(*) begin
    for (k = 0; k < BLOCK_TILES; k = k + 1) begin
      pop_inside[k] = ({head_block_x, k[1:0]} <= head_x_max) & ({head_block_y, k[2]} <= head_y_max);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles_active <= 1'b0;
      tile_k       <= 3'd0;
      set_next     <= 1'b0;
    end else if (walk_abort) begin
      tiles_active <= 1'b0;
      tile_k       <= 3'd0;
      set_next     <= 1'b0;
    end else begin
      if (coarse_pop) begin
        tiles_active <= 1'b1;
        tile_k       <= 3'd0;
      end else if (tiles_done) begin
        tiles_active <= 1'b0;
      end else if (tile_step) begin
        tile_k <= tile_k + 1'b1;
      end
      if (tile_push) begin
        set_next <= ~set_next;
      end
    end
  end

  always @(posedge clk) begin
    if (coarse_pop) begin
      cur_block_x <= head_block_x;
      cur_block_y <= head_block_y;
      cur_buffer  <= head_buffer;
      cur_final   <= head_final;
      cur_row     <= coarse_rsp_row;
      cur_inside  <= pop_inside;
    end
  end

  // coarse iterator: one fine-word request per set group
  wire coarse_iter_valid;
  wire [GROUP_W-1:0] coarse_group;
  /* verilator lint_off UNUSEDSIGNAL */
  // single-slot iterator, marker and last flags unused
  wire coarse_group_valid;
  wire coarse_marker;
  wire coarse_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COARSE_META_W-1:0] coarse_meta;
  wire coarse_iter_idle;
  wire fine_skid_ready;

  chd_walk_iter #(
      .WIDTH (COARSE_WORD_W),
      .SLOTS (1),
      .META_W(COARSE_META_W)
  ) u_coarse_iter (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (walk_abort),
      .in_valid       (tile_push),
      .in_ready       (coarse_iter_ready),
      .in_word        (cur_word),
      .in_marker      (1'b0),
      .in_meta        ({cur_buffer, cur_block_y, cur_block_x, tile_k}),
      .out_valid      (coarse_iter_valid),
      .out_ready      (fine_skid_ready),
      .out_index      (coarse_group),
      .out_index_valid(coarse_group_valid),
      .out_marker     (coarse_marker),
      .out_last       (coarse_last),
      .out_meta       (coarse_meta),
      .idle           (coarse_iter_idle)
  );

  wire fine_buffer = coarse_meta[COARSE_META_W-1];
  wire [BLOCK_W-1:0] fine_block = coarse_meta[3+:BLOCK_W];
  wire [2:0] fine_k = coarse_meta[2:0];
  wire [AXI_ADDR_W-1:0] fine_addr = table_fine_base[fine_buffer] +
      {{(AXI_ADDR_W - GROUP_W - BLOCK_W - 6) {1'b0}}, coarse_group, fine_block, fine_k, 3'b000};
  wire fine_out_valid;

  chd_skid #(
      .WIDTH(FINE_REQ_W)
  ) u_fine_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (coarse_iter_valid & ~walk_abort),
      .in_ready (fine_skid_ready),
      .in_data  ({fine_addr, table_number[fine_buffer]}),
      .out_valid(fine_out_valid),
      .out_ready(walk_fine_ready | walk_abort),
      .out_data ({walk_fine_addr, walk_fine_pass})
  );

  assign walk_fine_valid = fine_out_valid & ~walk_abort;

  // tiles queued for the id side
  wire tile_valid;
  wire [TILE_INFO_W-1:0] tile_info;
  wire [COARSE_WORD_W-1:0] tile_word;
  wire tile_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(TILE_DEPTH):0] tile_level;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fifo #(
      .WIDTH(TILE_ENTRY_W),
      .DEPTH(TILE_DEPTH)
  ) u_tiles (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (walk_abort),
      .push_valid(tile_push),
      .push_ready(tile_push_ready),
      .push_data ({cur_tile_x, cur_tile_y, set_next, cur_buffer, cur_final_tile, cur_word}),
      .pop_valid (tile_valid),
      .pop_ready (tile_pop),
      .pop_data  ({tile_info, tile_word}),
      .level     (tile_level)
  );

  // tile queue to wb, filled as the tile opens so that wb can check and
  // prepare it while rast is still on earlier tiles
  wire wb_tile_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(WB_TILE_DEPTH):0] wb_tile_level;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fifo #(
      .WIDTH(WB_TILE_W),
      .DEPTH(WB_TILE_DEPTH)
  ) u_wb_tiles (
      .clk(clk),
      .rst_n(rst_n),
      .flush(walk_abort),
      .push_valid(tile_push),
      .push_ready(wb_tile_push_ready),
      .push_data({
        set_next,
        cur_tile_x,
        cur_tile_y,
        table_number[cur_buffer],
        table_first[cur_buffer],
        table_last[cur_buffer],
        cur_buffer,
        cur_final_tile,
        table_rt[cur_buffer]
      }),
      .pop_valid(wb_tile_out_valid),
      .pop_ready(walk_wb_tile_ready | walk_abort),
      .pop_data({
        walk_wb_tile_set,
        walk_wb_tile_x,
        walk_wb_tile_y,
        walk_wb_tile_pass,
        walk_wb_tile_first,
        walk_wb_tile_last,
        walk_wb_tile_buffer,
        walk_wb_tile_final,
        walk_wb_tile_rt
      }),
      .level(wb_tile_level)
  );

  assign walk_wb_tile_valid = wb_tile_out_valid & ~walk_abort;

  // group and fine iterators
  wire token_valid;
  wire token_skid_ready;
  wire [1:0] token_kind;
  wire [ID_SLOTS*PRIM_ID_W-1:0] token_id;
  wire [ID_SLOTS-1:0] token_id_valid;
  wire [TILE_COORD_W-1:0] token_tile_x;
  wire [TILE_COORD_W-1:0] token_tile_y;
  wire token_set;
  wire token_buffer;
  wire token_final;
  wire ids_idle;

  chd_walk_ids #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_ids (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_abort         (walk_abort),
      .tile_valid       (tile_valid),
      .tile_pop         (tile_pop),
      .tile_info        (tile_info),
      .tile_word        (tile_word),
      .pfetch_fine_valid(pfetch_fine_valid),
      .pfetch_fine_ready(pfetch_fine_ready),
      .pfetch_fine_word (pfetch_fine_word),
      .token_valid      (token_valid),
      .token_ready      (token_skid_ready),
      .token_kind       (token_kind),
      .token_id         (token_id),
      .token_id_valid   (token_id_valid),
      .token_tile_x     (token_tile_x),
      .token_tile_y     (token_tile_y),
      .token_set        (token_set),
      .token_buffer     (token_buffer),
      .token_final      (token_final),
      .idle             (ids_idle)
  );

  // tokens with the pass entry of their buffer
  wire token_push = token_valid & ~walk_abort;
  wire token_out_valid;

  chd_skid #(
      .WIDTH(TOKEN_W)
  ) u_token_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(token_push),
      .in_ready(token_skid_ready),
      .in_data({
        token_kind,
        token_id,
        token_id_valid,
        token_tile_x,
        token_tile_y,
        token_set,
        token_buffer,
        token_final,
        table_number[token_buffer],
        table_first[token_buffer],
        table_last[token_buffer],
        table_base[token_buffer],
        table_rt[token_buffer]
      }),
      .out_valid(token_out_valid),
      .out_ready(walk_tok_ready | walk_abort),
      .out_data({
        walk_tok_kind,
        walk_tok_id,
        walk_tok_id_valid,
        walk_tok_tile_x,
        walk_tok_tile_y,
        walk_tok_set,
        walk_tok_buffer,
        walk_tok_final_tile,
        walk_tok_pass,
        walk_tok_first,
        walk_tok_last,
        walk_tok_base,
        walk_tok_rt
      })
  );

  assign walk_tok_valid = token_out_valid & ~walk_abort;

  // the pass entry is free once the end of its last tile is queued
  assign pass_release = token_push & token_skid_ready & (token_kind == TTOK_TILE_END) & token_final;
  assign release_buffer = token_buffer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_progress <= 1'b0;
    end else begin
      walk_progress <= (walk_tok_valid & walk_tok_ready) | (walk_fine_valid & walk_fine_ready);
    end
  end

  assign walk_quiet = ~front_active & ~tiles_active & ~block_valid & ~coarse_rsp_valid &
      ~tile_valid & coarse_iter_idle & ids_idle & ~coarse_out_valid & ~fine_out_valid &
      ~wb_tile_out_valid &
      ~token_out_valid & ~pass_valid & (pass_used == 2'b00) &
      (coarse_inflight == {COARSE_COUNT_W{1'b0}});

endmodule
