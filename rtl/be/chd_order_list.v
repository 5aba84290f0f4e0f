module chd_order_list (
    clk,
    rst_n,
    alloc_valid,
    alloc_tag,
    alloc_next,
    issue_valid,
    issue_pos,
    rsp_valid,
    rsp_tag,
    rsp_expected,
    time_limit,
    rsp_s1_valid,
    rsp_s1_tag,
    rsp_s1_accept,
    rsp_s1_timeout,
    retire_enable,
    retire_valid,
    retire_tag,
    retire_s1_valid,
    retire_s1_nocover,
    retire_s1_tag,
    drained
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  // smaller tables for the formal proof; zero takes the build's sizes
  parameter TAG_BITS = 0;
  parameter POS_BITS = 0;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_TAG_W = (TAG_BITS != 0) ? TAG_BITS : TAG_W - 1;
  localparam BANK_TAGS = 1 << BANK_TAG_W;
  localparam LIST_POS_W = (POS_BITS != 0) ? POS_BITS : 2 * QUAD_COORD_W;
  localparam LIST_POSITIONS = 1 << LIST_POS_W;
  localparam PICK_GROUP = (BANK_TAGS > 16) ? 16 : BANK_TAGS / 2;
  localparam [BANK_TAG_W-1:0] LAST_TAG = {BANK_TAG_W{1'b1}};

  input wire clk;
  input wire rst_n;

  // next free tag, taken by an issue, and whether there is one in the next clock
  output wire alloc_valid;
  output wire [BANK_TAG_W-1:0] alloc_tag;
  output wire alloc_next;

  // issue stage 0
  input wire issue_valid;
  input wire [LIST_POS_W-1:0] issue_pos;

  // response stage 0, judged when the port took it; the time limit fills
  // idle slots with give-ups
  input wire rsp_valid;
  input wire [BANK_TAG_W-1:0] rsp_tag;
  input wire rsp_expected;
  input wire time_limit;
  output reg rsp_s1_valid;
  output reg [BANK_TAG_W-1:0] rsp_s1_tag;
  output reg rsp_s1_accept;
  output reg rsp_s1_timeout;

  // retire stage 0 and 1
  input wire retire_enable;
  output wire retire_valid;
  output wire [BANK_TAG_W-1:0] retire_tag;
  output reg retire_s1_valid;
  output reg retire_s1_nocover;
  output reg [BANK_TAG_W-1:0] retire_s1_tag;

  output wire drained;

  // lists per position, with the tail, next and where tables in RAMs
  reg [LIST_POSITIONS-1:0] busy;

  // per tag
  reg [BANK_TAGS-1:0] at_head;
  reg [BANK_TAGS-1:0] at_tail;
  reg [BANK_TAGS-1:0] inlist;
  reg [BANK_TAGS-1:0] pending;
  reg [BANK_TAGS-1:0] returned;
  reg [BANK_TAGS-1:0] nocover;
  reg [BANK_TAGS-1:0] ready;
  reg [BANK_TAGS-1:0] held;

  // stage 1 registers
  reg issue_s1_valid;
  reg [LIST_POS_W-1:0] issue_s1_pos;
  reg [BANK_TAG_W-1:0] issue_s1_tag;
  reg issue_s1_linked;
  reg issue_s1_forward;
  reg [BANK_TAG_W-1:0] issue_s1_forward_tag;
  wire [BANK_TAG_W-1:0] issue_s1_prev;
  reg [LIST_POS_W-1:0] retire_s1_pos;
  reg retire_s1_last;
  reg [BANK_TAG_W-1:0] retire_s1_next;
  reg rsp_s1_head;

  // tag allocation
  reg slot_valid;
  reg [BANK_TAG_W-1:0] slot_tag;
  wire free_found;
  wire [BANK_TAG_W-1:0] free_tag;
  wire claim = free_found & (~slot_valid | issue_valid);

  assign alloc_next = claim | (slot_valid & ~issue_valid);

  chd_order_pick #(
      .WIDTH(BANK_TAGS),
      .GROUP(PICK_GROUP)
  ) u_free_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (~held),
      .take (claim),
      .found(free_found),
      .index(free_tag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
    end else begin
      slot_valid <= alloc_next;
    end
  end

  always @(posedge clk) begin
    if (claim) slot_tag <= free_tag;
  end

  assign alloc_valid = slot_valid;
  assign alloc_tag   = slot_tag;

  // shared forwarding terms
  wire response_in_s1_accept = rsp_s1_valid & rsp_s1_accept;
  wire merge = retire_s1_valid & retire_s1_last & issue_s1_valid &
      (issue_s1_pos == retire_s1_pos) & issue_s1_linked & (issue_s1_prev == retire_s1_tag);

  // issue stage 0: link onto the newest quad at the position. The tail table
  // is read here and its data used in stage 1, where the quad in stage 1 now
  // replaces it if it was issued at the same position.
  wire issue_forward = issue_s1_valid & (issue_s1_pos == issue_pos);
  reg issue_linked;
  wire [BANK_TAG_W-1:0] tail_data;

  always @(*) begin
    if (issue_forward) begin
      issue_linked = 1'b1;
    end else if (retire_s1_valid && retire_s1_pos == issue_pos && retire_s1_last) begin
      issue_linked = 1'b0;
    end else begin
      issue_linked = busy[issue_pos];
    end
  end

  chd_ram_1r1w #(
      .WIDTH(BANK_TAG_W),
      .DEPTH(LIST_POSITIONS),
      .LANE_WIDTH(BANK_TAG_W)
  ) u_tail (
      .clk(clk),
      .wr_en(issue_s1_valid),
      .wr_addr(issue_s1_pos),
      .wr_data(issue_s1_tag),
      .wr_mask(1'b1),
      .rd_en(issue_valid),
      .rd_addr(issue_pos),
      .rd_data(tail_data)
  );

  assign issue_s1_prev = issue_s1_forward ? issue_s1_forward_tag : tail_data;

  // retire pick into the retire slot
  wire ready_found;
  wire [BANK_TAG_W-1:0] ready_tag;
  reg retire_slot_valid;
  reg [BANK_TAG_W-1:0] retire_slot_tag;
  wire slot_open = ~retire_slot_valid | retire_valid;
  wire chain_load;
  wire response_load;
  wire ready_take = ready_found & slot_open & ~chain_load & ~response_load;

  // the slot's tag stays ready until it retires, so it is hidden from the
  // pick, which would otherwise take it again two clocks later
  wire [BANK_TAGS-1:0] slot_mask = {{(BANK_TAGS - 1) {1'b0}}, retire_slot_valid} << retire_slot_tag;

  chd_order_pick #(
      .WIDTH(BANK_TAGS),
      .GROUP(PICK_GROUP)
  ) u_ready_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (ready & ~slot_mask),
      .take (ready_take),
      .found(ready_found),
      .index(ready_tag)
  );

  reg [BANK_TAG_W-1:0] slot_tag_next;

  always @(*) begin
    if (chain_load) begin
      slot_tag_next = retire_s1_next;
    end else if (response_load) begin
      slot_tag_next = rsp_s1_tag;
    end else if (ready_take) begin
      slot_tag_next = ready_tag;
    end else begin
      slot_tag_next = retire_slot_tag;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_slot_valid <= 1'b0;
    end else begin
      retire_slot_valid <= chain_load | response_load | ready_take | ~slot_open;
    end
  end

  always @(posedge clk) begin
    retire_slot_tag <= slot_tag_next;
  end

  // where and next of the slot's tag, read in every clock at the tag the slot
  // holds next. A tag entering the slot is never the one in issue stage 1, so
  // only the next table needs the write of that clock passed around it.
  wire [LIST_POS_W-1:0] retire_pos;
  wire [BANK_TAG_W-1:0] next_data;
  wire link_write = issue_s1_valid & issue_s1_linked;
  reg next_bypass;
  reg [BANK_TAG_W-1:0] next_bypass_tag;

  chd_ram_1r1w #(
      .WIDTH(LIST_POS_W),
      .DEPTH(BANK_TAGS),
      .LANE_WIDTH(LIST_POS_W)
  ) u_where (
      .clk(clk),
      .wr_en(issue_s1_valid),
      .wr_addr(issue_s1_tag),
      .wr_data(issue_s1_pos),
      .wr_mask(1'b1),
      .rd_en(1'b1),
      .rd_addr(slot_tag_next),
      .rd_data(retire_pos)
  );

  chd_ram_1r1w #(
      .WIDTH(BANK_TAG_W),
      .DEPTH(BANK_TAGS),
      .LANE_WIDTH(BANK_TAG_W)
  ) u_next (
      .clk(clk),
      .wr_en(link_write),
      .wr_addr(issue_s1_prev),
      .wr_data(issue_s1_tag),
      .wr_mask(1'b1),
      .rd_en(1'b1),
      .rd_addr(slot_tag_next),
      .rd_data(next_data)
  );

  always @(posedge clk) begin
    next_bypass <= link_write & (issue_s1_prev == slot_tag_next);
    next_bypass_tag <= issue_s1_tag;
  end

  // retire stage 0
  reg retire_last;
  reg [BANK_TAG_W-1:0] retire_next;

  assign retire_valid = retire_enable & retire_slot_valid;
  assign retire_tag   = retire_slot_tag;

  always @(*) begin
    if (issue_s1_valid && issue_s1_pos == retire_pos) begin
      retire_last = 1'b0;
    end else begin
      retire_last = at_tail[retire_slot_tag];
    end
    if (link_write && issue_s1_prev == retire_slot_tag) begin
      retire_next = issue_s1_tag;
    end else if (next_bypass) begin
      retire_next = next_bypass_tag;
    end else begin
      retire_next = next_data;
    end
  end

  // time limit: one sweep over the tags gives up every missing response
  reg [BANK_TAG_W-1:0] sweep_tag;
  reg sweep_done;
  wire sweep_step = time_limit & ~sweep_done & ~rsp_valid;
  wire sweep_missing = pending[sweep_tag] & inlist[sweep_tag] & ~returned[sweep_tag] &
      ~(response_in_s1_accept & rsp_s1_tag == sweep_tag);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_tag  <= {BANK_TAG_W{1'b0}};
      sweep_done <= 1'b0;
    end else if (!time_limit) begin
      sweep_tag  <= {BANK_TAG_W{1'b0}};
      sweep_done <= 1'b0;
    end else if (sweep_step) begin
      sweep_tag  <= sweep_tag + 1'b1;
      sweep_done <= (sweep_tag == LAST_TAG);
    end
  end

  // response stage 0
  wire response_valid = rsp_valid | (sweep_step & sweep_missing);
  wire response_timeout = ~rsp_valid;
  wire [BANK_TAG_W-1:0] response_tag = rsp_valid ? rsp_tag : sweep_tag;
  wire response_accept = response_timeout | rsp_expected;

  // is the responding quad the oldest at its position once stage 1 is done.
  // The quad in issue stage 1 is not yet listed, so only a retire in stage 1
  // can make a listed quad the head in this clock.
  wire response_head = response_accept & inlist[response_tag] &
      ~(retire_s1_valid & retire_s1_tag == response_tag) &
      (at_head[response_tag] | (retire_s1_valid & ~retire_s1_last & retire_s1_next == response_tag));

  // stage 1 reads
  wire next_returned = returned[retire_s1_next] |
      (response_in_s1_accept & rsp_s1_tag == retire_s1_next);
  wire response_first = response_in_s1_accept & inlist[rsp_s1_tag] & ~returned[rsp_s1_tag];

  // a quad made ready by stage 1 goes straight to a free slot, the successor
  // of a retiring quad first, which saves the clocks of the pick. it also
  // joins the ready set, so the pick takes it if the slot is busy.
  assign chain_load = retire_s1_valid & ~retire_s1_last & next_returned & slot_open;
  assign response_load = response_first & rsp_s1_head & slot_open & ~chain_load;

  // stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_s1_valid  <= 1'b0;
      retire_s1_valid <= 1'b0;
      rsp_s1_valid    <= 1'b0;
    end else begin
      issue_s1_valid  <= issue_valid;
      retire_s1_valid <= retire_valid;
      rsp_s1_valid    <= response_valid;
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      issue_s1_pos <= issue_pos;
      issue_s1_tag <= slot_tag;
      issue_s1_linked <= issue_linked;
      issue_s1_forward <= issue_forward;
      issue_s1_forward_tag <= issue_s1_tag;
    end
    if (retire_valid) begin
      retire_s1_pos <= retire_pos;
      retire_s1_tag <= retire_slot_tag;
      retire_s1_last <= retire_last;
      retire_s1_next <= retire_next;
      retire_s1_nocover <= nocover[retire_slot_tag];
    end
    if (response_valid) begin
      rsp_s1_tag <= response_tag;
      rsp_s1_accept <= response_accept;
      rsp_s1_timeout <= response_timeout;
      rsp_s1_head <= response_head;
    end
  end

  // stage 1 writes of the tables, response then issue then retire
  wire rsp_real = response_in_s1_accept & ~rsp_s1_timeout;
  wire release_retire = retire_s1_valid & ~(pending[retire_s1_tag] &
      ~(rsp_real & rsp_s1_tag == retire_s1_tag));
  wire release_response = rsp_real & ~(inlist[rsp_s1_tag] &
      ~(retire_s1_valid & retire_s1_tag == rsp_s1_tag));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= {LIST_POSITIONS{1'b0}};
      at_head <= {BANK_TAGS{1'b0}};
      at_tail <= {BANK_TAGS{1'b0}};
      inlist <= {BANK_TAGS{1'b0}};
      pending <= {BANK_TAGS{1'b0}};
      returned <= {BANK_TAGS{1'b0}};
      nocover <= {BANK_TAGS{1'b0}};
      ready <= {BANK_TAGS{1'b0}};
      held <= {BANK_TAGS{1'b0}};
    end else begin
      if (rsp_s1_valid && rsp_s1_accept) begin
        if (!rsp_s1_timeout) pending[rsp_s1_tag] <= 1'b0;
        if (response_first) begin
          returned[rsp_s1_tag] <= 1'b1;
          nocover[rsp_s1_tag]  <= rsp_s1_timeout;
          if (rsp_s1_head) ready[rsp_s1_tag] <= 1'b1;
        end
      end

      if (issue_s1_valid) begin
        busy[issue_s1_pos] <= 1'b1;
        at_head[issue_s1_tag] <= ~issue_s1_linked;
        at_tail[issue_s1_tag] <= 1'b1;
        if (issue_s1_linked) at_tail[issue_s1_prev] <= 1'b0;
        inlist[issue_s1_tag]   <= 1'b1;
        pending[issue_s1_tag]  <= 1'b1;
        returned[issue_s1_tag] <= 1'b0;
        nocover[issue_s1_tag]  <= 1'b0;
      end

      if (retire_s1_valid) begin
        if (retire_s1_last && !merge) busy[retire_s1_pos] <= 1'b0;
        if (merge) begin
          at_head[issue_s1_tag] <= 1'b1;
        end else if (!retire_s1_last) begin
          at_head[retire_s1_next] <= 1'b1;
        end
        if (!retire_s1_last && next_returned) ready[retire_s1_next] <= 1'b1;
        inlist[retire_s1_tag] <= 1'b0;
      end

      if (retire_valid) ready[retire_slot_tag] <= 1'b0;

      if (claim) held[free_tag] <= 1'b1;
      if (release_retire) held[retire_s1_tag] <= 1'b0;
      if (release_response) held[rsp_s1_tag] <= 1'b0;
    end
  end

  // responses in stage 1 count toward the quiet of chd_order
  assign drained = ~issue_s1_valid & ~retire_s1_valid & ~|busy & ~|ready;

endmodule
