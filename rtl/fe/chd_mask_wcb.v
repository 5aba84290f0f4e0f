module chd_mask_wcb (
    clk,
    rst_n,
    fe_abort,
    rec_valid,
    rec_ready,
    rec_kind,
    rec_buffer,
    rec_id,
    rec_block,
    rec_tiles,
    victim_valid,
    victim_ready,
    victim_entry,
    victim_block,
    victim_group,
    victim_buffer,
    read_valid,
    read_entry,
    read_data,
    fill_req_valid,
    fill_req_ready,
    fill_req_entry,
    fill_req_block,
    fill_req_group,
    fill_req_buffer,
    fill_req_wait,
    fill_wr_valid,
    fill_wr_ready,
    fill_wr_entry,
    fill_wr_half,
    fill_wr_bits,
    fill_clear_valid,
    fill_clear_entry,
    evict_idle,
    fill_idle,
    flush_done_valid,
    flush_done_buffer,
    wcb_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam BIT_W = 6;
  localparam HALF_W = FINE_SEGMENT_W / 2;
  localparam KEY_W = 1 + GROUP_W + BLOCK_W;
  localparam COUNT_W = 8;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  input wire rec_valid;
  output wire rec_ready;
  input wire rec_kind;
  input wire rec_buffer;
  input wire [PRIM_ID_W-1:0] rec_id;
  input wire [BLOCK_W-1:0] rec_block;
  input wire [BLOCK_TILES-1:0] rec_tiles;

  output reg victim_valid;
  input wire victim_ready;
  output reg [ENTRY_W-1:0] victim_entry;
  output reg [BLOCK_W-1:0] victim_block;
  output reg [GROUP_W-1:0] victim_group;
  output reg victim_buffer;

  input wire read_valid;
  input wire [ENTRY_W-1:0] read_entry;
  output wire [FINE_SEGMENT_W-1:0] read_data;

  output wire fill_req_valid;
  input wire fill_req_ready;
  output wire [ENTRY_W-1:0] fill_req_entry;
  output wire [BLOCK_W-1:0] fill_req_block;
  output wire [GROUP_W-1:0] fill_req_group;
  output wire fill_req_buffer;
  output wire [COUNT_W-1:0] fill_req_wait;

  input wire fill_wr_valid;
  output wire fill_wr_ready;
  input wire [ENTRY_W-1:0] fill_wr_entry;
  input wire fill_wr_half;
  input wire [HALF_W-1:0] fill_wr_bits;
  input wire fill_clear_valid;
  input wire [ENTRY_W-1:0] fill_clear_entry;

  input wire evict_idle;
  input wire fill_idle;

  output reg flush_done_valid;
  output reg flush_done_buffer;
  output wire wcb_quiet;

  // tags
  reg [ENTRIES-1:0] entry_valid;
  reg [ENTRIES-1:0] entry_evicting;
  reg [ENTRIES-1:0] entry_filling;
  reg [KEY_W-1:0] entry_key[0:ENTRIES-1];
  reg [GROUP_W-1:0] open_group;
  reg [BLOCKS-1:0] spilled;
  reg [COUNT_W-1:0] selected_count;

  wire [ENTRIES-1:0] matchable = entry_valid & ~entry_evicting;

  // l1 holds the record being resolved, l2 the data write it makes
  reg l1_valid;
  reg l1_kind;
  reg l1_buffer;
  reg [PRIM_ID_W-1:0] l1_id;
  reg [BLOCK_W-1:0] l1_block;
  reg [BLOCK_TILES-1:0] l1_tiles;
  reg [ENTRIES-1:0] l1_match;
  reg l1_forward;
  reg l1_spilled;

  reg l2_valid;
  reg [ENTRY_W-1:0] l2_entry;
  reg l2_allocate;
  reg [BIT_W-1:0] l2_bit;
  reg [BLOCK_TILES-1:0] l2_tiles;

  reg [ENTRY_W-1:0] last_entry;
  reg proposal_valid;
  reg [ENTRY_W-1:0] proposal;

  wire [GROUP_W-1:0] rec_group;
  wire [GROUP_W-1:0] l1_group;

  generate
    if (GROUPS > 1) begin : g_groups
      assign rec_group = rec_id[PRIM_ID_W-1:BIT_W];
      assign l1_group  = l1_id[PRIM_ID_W-1:BIT_W];
    end else begin : g_one_group
      assign rec_group = 1'b0;
      assign l1_group  = 1'b0;
    end
  endgenerate

  wire [  KEY_W-1:0] rec_key = {rec_buffer, rec_group, rec_block};
  wire [  KEY_W-1:0] l1_key = {l1_buffer, l1_group, l1_block};

  // m0: associative compare against the tags
  wire [ENTRIES-1:0] rec_match;
  wire [ENTRIES-1:0] closed;
  wire [ENTRIES-1:0] above_rotate;
  reg  [ENTRY_W-1:0] rotate;

  assign above_rotate = ~(({{(ENTRIES - 1) {1'b0}}, 1'b1} << rotate) - 1'b1);

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign rec_match[e] = matchable[e] & (entry_key[e] == rec_key);
      assign closed[e] = entry_key[e][BLOCK_W+:GROUP_W] != open_group;
    end
  endgenerate

  // l1 resolve
  wire l1_block_rec = l1_valid & (l1_kind == MREC_BLOCK);
  wire l1_flush = l1_valid & (l1_kind == MREC_FLUSH);
  wire match_found;
  wire [ENTRY_W-1:0] match_entry;
  wire free_found;
  wire [ENTRY_W-1:0] free_entry;

  chd_mask_pick #(
      .WIDTH(ENTRIES)
  ) u_match_pick (
      .request(l1_match),
      .found  (match_found),
      .index  (match_entry)
  );

  chd_mask_pick #(
      .WIDTH(ENTRIES)
  ) u_free_pick (
      .request(~entry_valid),
      .found  (free_found),
      .index  (free_entry)
  );

  wire advance_group = l1_group != open_group;
  wire l1_hit = l1_forward | match_found;
  wire l1_fill = l1_spilled & ~advance_group;
  wire [ENTRY_W-1:0] l1_entry = l1_forward ? last_entry : (match_found ? match_entry : free_entry);

  // a fill write owns the next data-write slot, so nothing resolves while one waits
  wire l1_can_alloc = free_found & (~l1_fill | fill_req_ready);
  wire l1_resolve = l1_block_rec & ~fill_wr_valid & (l1_hit | l1_can_alloc) & ~fe_abort;
  wire l1_allocate = l1_resolve & ~l1_hit;
  wire miss_waiting = l1_block_rec & ~l1_hit & ~free_found;

  // flush completes once every entry is written out and answered
  wire flush_finish = l1_flush & (entry_valid == {ENTRIES{1'b0}}) & ~victim_valid & ~l2_valid &
      ~proposal_valid &
      evict_idle & fill_idle & ~fe_abort;
  wire l1_leave = l1_resolve | flush_finish;
  wire l1_take = ~l1_valid | l1_leave;

  assign rec_ready = l1_take | fe_abort;

  // m0 to l1; a forward covers the entry l1 writes to in this same cycle
  wire rec_forward = l1_resolve & (l1_key == rec_key);
  wire clear_spills = (l1_resolve & advance_group) | flush_finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
    end else if (fe_abort) begin
      l1_valid <= 1'b0;
    end else if (l1_take) begin
      l1_valid <= rec_valid;
    end
  end

  always @(posedge clk) begin
    if (l1_take) begin
      l1_kind <= rec_kind;
      l1_buffer <= rec_buffer;
      l1_id <= rec_id;
      l1_block <= rec_block;
      l1_tiles <= rec_tiles;
      l1_match <= rec_forward ? {ENTRIES{1'b0}} : rec_match;
      l1_forward <= rec_forward;
      l1_spilled <= spilled[rec_block] & ~clear_spills;
    end
    if (l1_resolve) begin
      last_entry <= l1_entry;
    end
  end

  // l2: data write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid <= 1'b0;
    end else if (fe_abort) begin
      l2_valid <= 1'b0;
    end else begin
      l2_valid <= l1_resolve;
    end
  end

  always @(posedge clk) begin
    if (l1_resolve) begin
      l2_entry <= l1_entry;
      l2_allocate <= l1_allocate;
      l2_bit <= l1_id[BIT_W-1:0];
      l2_tiles <= l1_tiles;
    end
  end

  assign fill_wr_ready = ~l2_valid;
  wire fill_write = fill_wr_valid & ~l2_valid;

  reg [FINE_SEGMENT_W-1:0] set_bits;
  reg [FINE_SEGMENT_W-1:0] write_mask;
  reg [FINE_SEGMENT_W-1:0] write_data;
  integer k;

  always @(*) begin
    for (k = 0; k < BLOCK_TILES; k = k + 1) begin
      set_bits[k*FINE_WORD_W+:FINE_WORD_W] = l2_tiles[k] ? ({{(FINE_WORD_W - 1) {1'b0}}, 1'b1} <<
          l2_bit) : {FINE_WORD_W{1'b0}};
    end
    if (fill_write) begin
      write_mask = fill_wr_half ? {fill_wr_bits, {HALF_W{1'b0}}} : {{HALF_W{1'b0}}, fill_wr_bits};
      write_data = {FINE_SEGMENT_W{1'b1}};
    end else begin
      write_mask = l2_allocate ? {FINE_SEGMENT_W{1'b1}} : set_bits;
      write_data = set_bits;
    end
  end

  chd_ram_1r1w #(
      .WIDTH     (FINE_SEGMENT_W),
      .DEPTH     (ENTRIES),
      .LANE_WIDTH(1)
  ) u_data (
      .clk    (clk),
      .wr_en  (fill_write | l2_valid),
      .wr_addr(fill_write ? fill_wr_entry : l2_entry),
      .wr_data(write_data),
      .wr_mask(write_mask),
      .rd_en  (read_valid),
      .rd_addr(read_entry),
      .rd_data(read_data)
  );

  // fill request for a block spilled earlier in the open group
  assign fill_req_valid  = l1_allocate & l1_fill;
  assign fill_req_entry  = free_entry;
  assign fill_req_block  = l1_block;
  assign fill_req_group  = l1_group;
  assign fill_req_buffer = l1_buffer;
  assign fill_req_wait   = selected_count;

  // victim choice: closed entries always, any entry during a flush, an open
  // entry only when a miss waits with nothing else left. A proposal is picked
  // from the whole buffer in one cycle and checked against the records in
  // flight in the next, which keeps the associative compare off the pick.
  wire any_evicting = |(entry_valid & entry_evicting);
  wire any_closed = |(entry_valid & closed);
  wire spill_needed = miss_waiting & ~any_evicting & ~any_closed;
  wire [ENTRIES-1:0] wanted = closed | {ENTRIES{l1_flush | spill_needed}};

  wire [ENTRIES-1:0] proposal_mask = {ENTRIES{proposal_valid}} & ({{(ENTRIES - 1) {1'b0}}, 1'b1} <<
      proposal);
  wire [ENTRIES-1:0] candidates = entry_valid & ~entry_evicting & ~entry_filling & wanted &
      ~proposal_mask;

  wire upper_found;
  wire [ENTRY_W-1:0] upper_entry;
  wire any_found;
  wire [ENTRY_W-1:0] any_entry;

  chd_mask_pick #(
      .WIDTH(ENTRIES)
  ) u_upper_pick (
      .request(candidates & above_rotate),
      .found  (upper_found),
      .index  (upper_entry)
  );

  chd_mask_pick #(
      .WIDTH(ENTRIES)
  ) u_any_pick (
      .request(candidates),
      .found  (any_found),
      .index  (any_entry)
  );

  // the proposal is taken only if no record in l1 or m0 targets it
  wire [ENTRIES-1:0] l1_target = l1_block_rec ? (l1_forward ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} <<
      last_entry) : l1_match) : {ENTRIES{1'b0}};
  wire [KEY_W-1:0] chosen_key = entry_key[proposal];
  wire [ENTRY_W-1:0] chosen = proposal;
  wire chosen_free = entry_valid[proposal] & ~entry_evicting[proposal] & ~entry_filling[proposal] &
      wanted[proposal];
  wire chosen_targeted = l1_target[proposal] |
      (rec_valid & matchable[proposal] & (chosen_key == rec_key));
  wire [ENTRIES-1:0] protect = l1_target | (rec_match & {ENTRIES{rec_valid}});
  wire victim_take = ~victim_valid | victim_ready;
  wire choose = proposal_valid & chosen_free & ~chosen_targeted & victim_take & ~fe_abort;
  wire chosen_open = ~closed[proposal] & ~l1_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proposal_valid <= 1'b0;
      proposal <= {ENTRY_W{1'b0}};
      victim_valid <= 1'b0;
      rotate <= {ENTRY_W{1'b0}};
      selected_count <= {COUNT_W{1'b0}};
    end else if (fe_abort) begin
      proposal_valid <= 1'b0;
      victim_valid   <= 1'b0;
      selected_count <= {COUNT_W{1'b0}};
    end else begin
      proposal_valid <= any_found;
      proposal <= upper_found ? upper_entry : any_entry;
      if (victim_take) begin
        victim_valid <= choose;
      end
      if (choose) begin
        rotate <= chosen + 1'b1;
        selected_count <= selected_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (choose) begin
      victim_entry  <= chosen;
      victim_buffer <= chosen_key[KEY_W-1];
      victim_group  <= chosen_key[BLOCK_W+:GROUP_W];
      victim_block  <= chosen_key[BLOCK_W-1:0];
    end
  end

  // tag updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {ENTRIES{1'b0}};
      entry_evicting <= {ENTRIES{1'b0}};
      entry_filling <= {ENTRIES{1'b0}};
      open_group <= {GROUP_W{1'b0}};
      spilled <= {BLOCKS{1'b0}};
    end else if (fe_abort) begin
      entry_valid <= {ENTRIES{1'b0}};
      entry_evicting <= {ENTRIES{1'b0}};
      entry_filling <= {ENTRIES{1'b0}};
      open_group <= {GROUP_W{1'b0}};
      spilled <= {BLOCKS{1'b0}};
    end else begin
      if (l1_allocate) begin
        entry_valid[free_entry] <= 1'b1;
        entry_evicting[free_entry] <= 1'b0;
        entry_filling[free_entry] <= l1_fill;
      end
      if (choose) begin
        entry_evicting[chosen] <= 1'b1;
      end
      if (read_valid) begin
        entry_valid[read_entry] <= 1'b0;
      end
      if (fill_clear_valid) begin
        entry_filling[fill_clear_entry] <= 1'b0;
      end

      if (l1_resolve && advance_group) begin
        open_group <= l1_group;
      end else if (flush_finish) begin
        open_group <= {GROUP_W{1'b0}};
      end

      if (clear_spills) begin
        spilled <= {BLOCKS{1'b0}};
      end else if (choose && chosen_open) begin
        spilled[chosen_key[BLOCK_W-1:0]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (l1_allocate) begin
      entry_key[free_entry] <= l1_key;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_valid  <= 1'b0;
      flush_done_buffer <= 1'b0;
    end else begin
      flush_done_valid <= flush_finish;
      if (flush_finish) begin
        flush_done_buffer <= l1_buffer;
      end
    end
  end

  assign wcb_quiet = ~l1_valid & ~l2_valid & ~victim_valid & (entry_valid == {ENTRIES{1'b0}});

  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  wire [ENTRIES-1:0] protect_unused = protect;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
