module chd_pfetch (
    clk,
    rst_n,
    fe_abort,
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
    walk_fine_valid,
    walk_fine_ready,
    walk_fine_addr,
    walk_fine_pass,
    pfetch_fine_valid,
    pfetch_fine_ready,
    pfetch_fine_word,
    pfetch_arvalid,
    pfetch_arready,
    pfetch_arid,
    pfetch_araddr,
    pfetch_arlen,
    pfetch_arsize,
    pfetch_arburst,
    pfetch_rvalid,
    pfetch_rready,
    pfetch_rid,
    pfetch_rdata,
    pfetch_rresp,
    pfetch_rlast,
    pfetch_tok_valid,
    pfetch_tok_ready,
    pfetch_tok_kind,
    pfetch_tok_prim,
    pfetch_tok_record,
    pfetch_tok_state,
    pfetch_tok_tile_x,
    pfetch_tok_tile_y,
    pfetch_tok_set,
    pfetch_tok_pass,
    pfetch_tok_first,
    pfetch_tok_last,
    pfetch_tok_buffer,
    pfetch_tok_final_tile,
    pfetch_tok_rt,
    pfetch_fault_ready,
    pfetch_fault_valid,
    pfetch_fault_code,
    pfetch_fault_pass,
    pfetch_fault_prim,
    pfetch_fault_addr,
    pfetch_quiet,
    pfetch_progress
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
  localparam STATE_W = 192;
  localparam ID_SLOTS = 2;
  localparam TILE_W = 2 * TILE_COORD_W + 1 + 8 + 4;
  localparam WALK_TOK_W = 2 + ID_SLOTS * PRIM_ID_W + ID_SLOTS + TILE_W + AXI_ADDR_W + RT_W;
  localparam OUT_W = 2 + PRIM_ID_W + RECORD_W + STATE_W + TILE_W + RT_W;
  localparam TILE_DEPTH = 8;
  localparam FINE_DEPTH = 8;
  localparam FINE_COUNT_W = $clog2(FINE_DEPTH + 1);
  localparam RECORD_QUEUE = 32;
  localparam RECORD_MISSES = 16;
  localparam STATE_QUEUE = 8;
  localparam STATE_MISSES = 8;
  localparam RECORD_LINES = 64;
  localparam STATE_LINES = 16;
  localparam READS = 32;
  localparam RECORD_META_W = 2 + 8 + AXI_ADDR_W;
  localparam STATE_SLOT_META_W = PRIM_ID_W + RECORD_W;
  localparam [31:0] STATE_OFFSET = PASS_STATE_OFFSET;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // id tokens from walk
  input wire walk_tok_valid;
  output wire walk_tok_ready;
  input wire [1:0] walk_tok_kind;
  input wire [ID_SLOTS*PRIM_ID_W-1:0] walk_tok_id;
  input wire [ID_SLOTS-1:0] walk_tok_id_valid;
  input wire [TILE_COORD_W-1:0] walk_tok_tile_x;
  input wire [TILE_COORD_W-1:0] walk_tok_tile_y;
  input wire walk_tok_set;
  input wire [7:0] walk_tok_pass;
  input wire walk_tok_first;
  input wire walk_tok_last;
  input wire walk_tok_buffer;
  input wire walk_tok_final_tile;
  input wire [AXI_ADDR_W-1:0] walk_tok_base;
  input wire [RT_W-1:0] walk_tok_rt;

  // fine words for walk
  input wire walk_fine_valid;
  output wire walk_fine_ready;
  input wire [AXI_ADDR_W-1:0] walk_fine_addr;
  input wire [7:0] walk_fine_pass;
  output wire pfetch_fine_valid;
  input wire pfetch_fine_ready;
  output wire [FINE_WORD_W-1:0] pfetch_fine_word;

  // read requester on the back-end master
  output wire pfetch_arvalid;
  input wire pfetch_arready;
  output wire [AXI_SUB_ID_W-1:0] pfetch_arid;
  output wire [AXI_ADDR_W-1:0] pfetch_araddr;
  output wire [AXI_LEN_W-1:0] pfetch_arlen;
  output wire [2:0] pfetch_arsize;
  output wire [1:0] pfetch_arburst;
  input wire pfetch_rvalid;
  output wire pfetch_rready;
  input wire [AXI_SUB_ID_W-1:0] pfetch_rid;
  input wire [AXI_DATA_W-1:0] pfetch_rdata;
  input wire [1:0] pfetch_rresp;
  input wire pfetch_rlast;

  // tokens for rast
  output wire pfetch_tok_valid;
  input wire pfetch_tok_ready;
  output wire [1:0] pfetch_tok_kind;
  output wire [PRIM_ID_W-1:0] pfetch_tok_prim;
  output wire [RECORD_W-1:0] pfetch_tok_record;
  output wire [STATE_W-1:0] pfetch_tok_state;
  output wire [TILE_COORD_W-1:0] pfetch_tok_tile_x;
  output wire [TILE_COORD_W-1:0] pfetch_tok_tile_y;
  output wire pfetch_tok_set;
  output wire [7:0] pfetch_tok_pass;
  output wire pfetch_tok_first;
  output wire pfetch_tok_last;
  output wire pfetch_tok_buffer;
  output wire pfetch_tok_final_tile;
  output wire [RT_W-1:0] pfetch_tok_rt;

  // faults
  input wire pfetch_fault_ready;
  output wire pfetch_fault_valid;
  output wire [FAULT_CODE_W-1:0] pfetch_fault_code;
  output wire [7:0] pfetch_fault_pass;
  output wire [15:0] pfetch_fault_prim;
  output wire [AXI_ADDR_W-1:0] pfetch_fault_addr;

  output wire pfetch_quiet;
  output reg pfetch_progress;

  // abort, registered where it enters
  reg pfetch_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfetch_abort <= 1'b0;
    end else begin
      pfetch_abort <= fe_abort;
    end
  end

  // read data
  wire r_valid;
  wire [AXI_DATA_W-1:0] r_data;

  // token input
  wire in_valid;
  wire [1:0] in_kind;
  wire [ID_SLOTS*PRIM_ID_W-1:0] in_id;
  wire [ID_SLOTS-1:0] in_id_valid;
  wire [TILE_W-1:0] in_tile;
  wire [AXI_ADDR_W-1:0] in_base;
  wire [RT_W-1:0] in_rt;
  wire in_take;

  chd_skid #(
      .WIDTH(WALK_TOK_W),
      .GATE_READY(0)
  ) u_tok_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_tok_valid),
      .in_ready(walk_tok_ready),
      .in_data({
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
        walk_tok_rt
      }),
      .out_valid(in_valid),
      .out_ready(in_take | pfetch_abort),
      .out_data({in_kind, in_id, in_id_valid, in_tile, in_base, in_rt})
  );

  wire in_prim = (in_kind == TTOK_PRIM);
  wire [7:0] in_tile_pass = in_tile[4+:8];

  // pass of the tile being fetched, from its begin token
  reg [7:0] cur_pass;
  reg [AXI_ADDR_W-1:0] cur_base;

  always @(posedge clk) begin
    if (in_valid && in_take && (in_kind == TTOK_TILE_BEGIN)) begin
      cur_pass <= in_tile_pass;
      cur_base <= in_base;
    end
  end

  wire [7:0] lookup_pass = in_prim ? cur_pass : in_tile_pass;
  wire [AXI_ADDR_W-1:0] lookup_base = in_prim ? cur_base : in_base;

  // tile tokens wait beside the caches
  wire tile_push_ready;
  wire tile_head_valid;
  wire [TILE_W-1:0] tile_head;
  wire [RT_W-1:0] tile_head_rt;
  wire tile_pop;
  wire [$clog2(TILE_DEPTH):0] tile_level;

  wire record_in_ready;

  assign in_take = in_valid & ~pfetch_abort & record_in_ready & (in_prim | tile_push_ready);

  chd_fifo_ram #(
      .WIDTH     (TILE_W + RT_W),
      .DEPTH     (TILE_DEPTH),
      .GATE_READY(0)
  ) u_tiles (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (pfetch_abort),
      .push_valid(in_take & ~in_prim),
      .push_ready(tile_push_ready),
      .push_data ({in_tile, in_rt}),
      .pop_valid (tile_head_valid),
      .pop_ready (tile_pop),
      .pop_data  ({tile_head, tile_head_rt}),
      .level     (tile_level)
  );

  // record cache
  wire record_miss_valid;
  wire record_miss_ready;
  wire [AXI_ADDR_W-1:0] record_miss_addr;
  wire [PRIM_ID_W-1:0] record_miss_key;
  wire [7:0] record_miss_pass;
  wire record_fill_valid;
  wire record_out_valid;
  wire record_out_ready;
  wire [1:0] record_out_lookup;
  wire [2*RECORD_W-1:0] record_out_data;
  wire [2*PRIM_ID_W-1:0] record_out_id;
  wire [RECORD_META_W-1:0] record_out_meta;
  wire record_idle;

  chd_pfetch_cache #(
      .LINES      (RECORD_LINES),
      .KEY_W      (PRIM_ID_W),
      .DATA_W     (RECORD_W),
      .SLOT_META_W(PRIM_ID_W),
      .META_W     (RECORD_META_W),
      .QUEUE_DEPTH(RECORD_QUEUE),
      .MISS_DEPTH (RECORD_MISSES),
      .ADDR_OFFSET(32'd0),
      .ADDR_SHIFT (6)
  ) u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (pfetch_abort),
      .in_valid     (in_valid & ~pfetch_abort & (in_prim | tile_push_ready)),
      .in_ready     (record_in_ready),
      .in_lookup    (in_prim ? in_id_valid : 2'b00),
      .in_key       (in_id),
      .in_slot_meta (in_id),
      .in_meta      ({in_kind, lookup_pass, lookup_base}),
      .in_pass      (lookup_pass),
      .in_base      (lookup_base),
      .miss_valid   (record_miss_valid),
      .miss_ready   (record_miss_ready),
      .miss_addr    (record_miss_addr),
      .miss_key     (record_miss_key),
      .miss_pass    (record_miss_pass),
      .fill_valid   (record_fill_valid),
      .fill_data    (r_data),
      .out_valid    (record_out_valid),
      .out_ready    (record_out_ready),
      .out_lookup   (record_out_lookup),
      .out_data     (record_out_data),
      .out_slot_meta(record_out_id),
      .out_meta     (record_out_meta),
      .idle         (record_idle)
  );

  // state cache, keyed by the state index of each record
  wire [1:0] record_kind = record_out_meta[RECORD_META_W-1-:2];
  wire [7:0] record_pass = record_out_meta[AXI_ADDR_W+:8];
  wire [AXI_ADDR_W-1:0] record_base = record_out_meta[0+:AXI_ADDR_W];
  wire [STATE_INDEX_W-1:0] state_index0 = record_out_data[REC_STATE_LSB+:STATE_INDEX_W];
  wire [STATE_INDEX_W-1:0] state_index1 = record_out_data[RECORD_W+REC_STATE_LSB+:STATE_INDEX_W];

  wire state_miss_valid;
  wire state_miss_ready;
  wire [AXI_ADDR_W-1:0] state_miss_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STATE_INDEX_W-1:0] state_miss_key;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] state_miss_pass;
  wire state_fill_valid;
  wire state_out_valid;
  wire state_out_ready;
  wire [1:0] state_out_lookup;
  wire [2*STATE_W-1:0] state_out_data;
  wire [2*STATE_SLOT_META_W-1:0] state_out_slot_meta;
  wire [1:0] state_out_kind;
  wire state_idle;

  chd_pfetch_cache #(
      .LINES      (STATE_LINES),
      .KEY_W      (STATE_INDEX_W),
      .DATA_W     (STATE_W),
      .SLOT_META_W(STATE_SLOT_META_W),
      .META_W     (2),
      .QUEUE_DEPTH(STATE_QUEUE),
      .MISS_DEPTH (STATE_MISSES),
      .ADDR_OFFSET(STATE_OFFSET),
      .ADDR_SHIFT (5)
  ) u_states (
      .clk(clk),
      .rst_n(rst_n),
      .flush(pfetch_abort),
      .in_valid(record_out_valid),
      .in_ready(record_out_ready),
      .in_lookup(record_out_lookup),
      .in_key({state_index1, state_index0}),
      .in_slot_meta({
        record_out_id[PRIM_ID_W+:PRIM_ID_W],
        record_out_data[RECORD_W+:RECORD_W],
        record_out_id[0+:PRIM_ID_W],
        record_out_data[0+:RECORD_W]
      }),
      .in_meta(record_kind),
      .in_pass(record_pass),
      .in_base(record_base),
      .miss_valid(state_miss_valid),
      .miss_ready(state_miss_ready),
      .miss_addr(state_miss_addr),
      .miss_key(state_miss_key),
      .miss_pass(state_miss_pass),
      .fill_valid(state_fill_valid),
      .fill_data(r_data[STATE_W-1:0]),
      .out_valid(state_out_valid),
      .out_ready(state_out_ready),
      .out_lookup(state_out_lookup),
      .out_data(state_out_data),
      .out_slot_meta(state_out_slot_meta),
      .out_meta(state_out_kind),
      .idle(state_idle)
  );

  // one token per clock for rast
  reg  ser_second;
  wire out_skid_ready;
  wire ser_tile = state_out_valid & (state_out_kind != TTOK_PRIM);
  wire ser_slot = ser_second | ~state_out_lookup[0];
  wire ser_last = ser_slot | ~state_out_lookup[1];
  wire ser_push = state_out_valid & ~pfetch_abort & out_skid_ready & (~ser_tile | tile_head_valid);

  assign state_out_ready = ser_push & (ser_tile | ser_last);
  assign tile_pop = ser_push & ser_tile;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_second <= 1'b0;
    end else if (pfetch_abort) begin
      ser_second <= 1'b0;
    end else if (ser_push && !ser_tile) begin
      ser_second <= ~ser_last;
    end
  end

  wire [STATE_SLOT_META_W-1:0] ser_meta = state_out_slot_meta[ser_slot*STATE_SLOT_META_W+:STATE_SLOT_META_W];
  wire [STATE_W-1:0] ser_state = state_out_data[ser_slot*STATE_W+:STATE_W];
  wire out_valid;

  chd_skid #(
      .WIDTH(OUT_W),
      .GATE_READY(0)
  ) u_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ser_push),
      .in_ready(out_skid_ready),
      .in_data({
        state_out_kind,
        ser_meta[RECORD_W+:PRIM_ID_W],
        ser_meta[0+:RECORD_W],
        ser_state,
        tile_head,
        tile_head_rt
      }),
      .out_valid(out_valid),
      .out_ready(pfetch_tok_ready | pfetch_abort),
      .out_data({
        pfetch_tok_kind,
        pfetch_tok_prim,
        pfetch_tok_record,
        pfetch_tok_state,
        pfetch_tok_tile_x,
        pfetch_tok_tile_y,
        pfetch_tok_set,
        pfetch_tok_pass,
        pfetch_tok_first,
        pfetch_tok_last,
        pfetch_tok_buffer,
        pfetch_tok_final_tile,
        pfetch_tok_rt
      })
  );

  assign pfetch_tok_valid = out_valid & ~pfetch_abort;

  // fine-word requests, read issue, read data and bus faults
  wire read_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the checker reads these
  wire [$clog2(READS):0] source_level;
  wire [FINE_COUNT_W-1:0] fine_count;
  wire source_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_pfetch_read #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_abort          (pfetch_abort),
      .walk_fine_valid   (walk_fine_valid),
      .walk_fine_ready   (walk_fine_ready),
      .walk_fine_addr    (walk_fine_addr),
      .walk_fine_pass    (walk_fine_pass),
      .pfetch_fine_valid (pfetch_fine_valid),
      .pfetch_fine_ready (pfetch_fine_ready),
      .pfetch_fine_word  (pfetch_fine_word),
      .record_miss_valid (record_miss_valid),
      .record_miss_ready (record_miss_ready),
      .record_miss_addr  (record_miss_addr),
      .record_miss_key   (record_miss_key),
      .record_miss_pass  (record_miss_pass),
      .state_miss_valid  (state_miss_valid),
      .state_miss_ready  (state_miss_ready),
      .state_miss_addr   (state_miss_addr),
      .state_miss_pass   (state_miss_pass),
      .record_fill_valid (record_fill_valid),
      .state_fill_valid  (state_fill_valid),
      .r_valid           (r_valid),
      .r_data            (r_data),
      .pfetch_arvalid    (pfetch_arvalid),
      .pfetch_arready    (pfetch_arready),
      .pfetch_arid       (pfetch_arid),
      .pfetch_araddr     (pfetch_araddr),
      .pfetch_arlen      (pfetch_arlen),
      .pfetch_arsize     (pfetch_arsize),
      .pfetch_arburst    (pfetch_arburst),
      .pfetch_rvalid     (pfetch_rvalid),
      .pfetch_rready     (pfetch_rready),
      .pfetch_rid        (pfetch_rid),
      .pfetch_rdata      (pfetch_rdata),
      .pfetch_rresp      (pfetch_rresp),
      .pfetch_rlast      (pfetch_rlast),
      .pfetch_fault_ready(pfetch_fault_ready),
      .pfetch_fault_valid(pfetch_fault_valid),
      .pfetch_fault_code (pfetch_fault_code),
      .pfetch_fault_pass (pfetch_fault_pass),
      .pfetch_fault_prim (pfetch_fault_prim),
      .pfetch_fault_addr (pfetch_fault_addr),
      .source_level      (source_level),
      .fine_count        (fine_count),
      .source_valid      (source_valid),
      .idle              (read_idle)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfetch_progress <= 1'b0;
    end else begin
      pfetch_progress <= (pfetch_tok_valid & pfetch_tok_ready) | r_valid;
    end
  end

  assign pfetch_quiet = ~in_valid & (tile_level == 0) & record_idle & state_idle & ~out_valid &
      read_idle;

endmodule
