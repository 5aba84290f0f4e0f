// ordered retire of the order unit's per-position lists
module order_formal #(
    parameter TAG_BITS = 3,
    parameter POS_BITS = 1
) (
    input wire                clk,
    input wire                issue_request,
    input wire [POS_BITS-1:0] issue_pos,
    input wire                rsp_valid,
    input wire [TAG_BITS-1:0] rsp_tag,
    input wire                rsp_expected,
    input wire                time_limit,
    input wire                retire_enable
);

  localparam TAG_COUNT = 1 << TAG_BITS;
  localparam POS_COUNT = 1 << POS_BITS;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire alloc_valid;
  wire [TAG_BITS-1:0] alloc_tag;
  wire issue_valid = issue_request & alloc_valid;
  wire rsp_s1_valid;
  wire [TAG_BITS-1:0] rsp_s1_tag;
  wire rsp_s1_accept;
  wire rsp_s1_timeout;
  wire retire_valid;
  wire [TAG_BITS-1:0] retire_tag;
  wire retire_s1_valid;
  wire retire_s1_nocover;
  wire [TAG_BITS-1:0] retire_s1_tag;
  wire drained;

  chd_order_list #(
      .TILE_SIZE(32),
      .PASS_PRIMS(2048),
      .SAMPLES(4),
      .QUADS_PER_CLOCK(2),
      .TAG_BITS(TAG_BITS),
      .POS_BITS(POS_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .alloc_next(),
      .issue_valid(issue_valid),
      .issue_pos(issue_pos),
      .rsp_valid(rsp_valid),
      .rsp_tag(rsp_tag),
      .rsp_expected(rsp_expected),
      .time_limit(time_limit),
      .rsp_s1_valid(rsp_s1_valid),
      .rsp_s1_tag(rsp_s1_tag),
      .rsp_s1_accept(rsp_s1_accept),
      .rsp_s1_timeout(rsp_s1_timeout),
      .retire_enable(retire_enable),
      .retire_valid(retire_valid),
      .retire_tag(retire_tag),
      .retire_s1_valid(retire_s1_valid),
      .retire_s1_nocover(retire_s1_nocover),
      .retire_s1_tag(retire_s1_tag),
      .drained(drained)
  );

  // shadow of the issue order: older[b][a] when a was issued before b at b's position
  reg [TAG_COUNT-1:0] live;
  reg [TAG_COUNT-1:0] answered;
  reg [POS_BITS-1:0] position[0:TAG_COUNT-1];
  reg [TAG_COUNT-1:0] older[0:TAG_COUNT-1];
  integer a;
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= {TAG_COUNT{1'b0}};
      answered <= {TAG_COUNT{1'b0}};
    end else begin
      for (b = 0; b < TAG_COUNT; b = b + 1) begin
        if (retire_valid && retire_tag == b) begin
          live[b] <= 1'b0;
          answered[b] <= 1'b0;
        end
        for (a = 0; a < TAG_COUNT; a = a + 1) begin
          if (retire_valid && retire_tag == a) older[b][a] <= 1'b0;
        end
      end
      if (rsp_s1_valid && rsp_s1_accept && live[rsp_s1_tag]) answered[rsp_s1_tag] <= 1'b1;
      if (issue_valid) begin
        live[alloc_tag] <= 1'b1;
        answered[alloc_tag] <= 1'b0;
        position[alloc_tag] <= issue_pos;
        for (a = 0; a < TAG_COUNT; a = a + 1) begin
          older[alloc_tag][a] <= live[a] && position[a] == issue_pos &&
              !(retire_valid && retire_tag == a);
        end
      end
    end
  end

  // quads still waiting for their response: from the clock after the issue's
  // second stage to the first real response accepted. The port judges a
  // response before it reaches the list and passes as expected only a
  // response for such a quad, and at most once.
  reg [TAG_COUNT-1:0] outstanding;
  reg expected_s1;
  wire waiting = outstanding[rsp_tag] &&
      !(rsp_s1_valid && rsp_s1_accept && !rsp_s1_timeout && rsp_s1_tag == rsp_tag);

  always @(*) begin
    if (rst_n && rsp_valid && rsp_expected) assume (waiting);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= {TAG_COUNT{1'b0}};
    end else begin
      if (rsp_s1_valid && rsp_s1_accept && !rsp_s1_timeout) outstanding[rsp_s1_tag] <= 1'b0;
      if (dut.issue_s1_valid) outstanding[dut.issue_s1_tag] <= 1'b1;
    end
    expected_s1 <= rsp_expected;
  end

  genvar g;

  // clocks with retire enabled in which an answered oldest quad waits and nothing retires
  localparam RETIRE_BOUND = 2;
  reg [2:0] retire_wait;
  wire [POS_COUNT-1:0] head_waits;

  always @(posedge clk) begin
    if (!rst_n || head_waits == {POS_COUNT{1'b0}} || !retire_enable || retire_valid) begin
      retire_wait <= 3'd0;
    end else if (retire_wait != 3'd7) begin
      retire_wait <= retire_wait + 3'd1;
    end
  end

  // the properties
  always @(*) begin
    if (rst_n) assert (retire_wait < RETIRE_BOUND);
  end

  always @(*) begin
    if (rst_n) begin
      // a new tag is never one still in a list or one the shader may still answer
      if (issue_valid) assert (!live[alloc_tag] && !dut.pending[alloc_tag]);

      // a real response is accepted exactly when the port expected it
      if (rsp_s1_valid && !rsp_s1_timeout) assert (rsp_s1_accept == expected_s1);

      // a quad leaves only once answered, and never ahead of an older quad at its position
      if (retire_valid) begin
        assert (live[retire_tag]);
        assert (answered[retire_tag]);
        assert (older[retire_tag] == {TAG_COUNT{1'b0}});
      end
    end
  end

  // the lists as they stand once the writes of stage 1 are done
  wire issue_s1_valid = dut.issue_s1_valid;
  wire [POS_BITS-1:0] issue_s1_pos = dut.issue_s1_pos;
  wire [TAG_BITS-1:0] issue_s1_tag = dut.issue_s1_tag;
  wire issue_s1_linked = dut.issue_s1_linked;
  wire [TAG_BITS-1:0] issue_s1_prev = dut.issue_s1_prev;
  wire [POS_BITS-1:0] retire_s1_pos = dut.retire_s1_pos;
  wire retire_s1_last = dut.retire_s1_last;
  wire [TAG_BITS-1:0] retire_s1_next = dut.retire_s1_next;
  wire merge = dut.merge;

  wire in_issue_s1[0:TAG_COUNT-1];
  reg [TAG_COUNT-1:0] list_at_head;
  reg [TAG_COUNT-1:0] list_at_tail;
  reg [POS_COUNT-1:0] list_busy;
  reg [TAG_BITS-1:0] list_head[0:POS_COUNT-1];
  reg [TAG_BITS-1:0] list_tail[0:POS_COUNT-1];
  reg [TAG_BITS-1:0] list_next[0:TAG_COUNT-1];
  reg [POS_BITS-1:0] list_where[0:TAG_COUNT-1];
  reg [TAG_COUNT-1:0] listed;

  always @(*) begin
    for (int p = 0; p < POS_COUNT; p = p + 1) begin
      list_busy[p] = dut.busy[p];
      list_tail[p] = dut.u_tail.g_flop.entries[p];
    end
    for (int t = 0; t < TAG_COUNT; t = t + 1) begin
      list_next[t]  = dut.u_next.g_flop.entries[t];
      list_where[t] = dut.u_where.g_flop.entries[t];
    end
    list_at_head = dut.at_head;
    list_at_tail = dut.at_tail;
    listed = dut.inlist;
    if (issue_s1_valid) begin
      list_busy[issue_s1_pos] = 1'b1;
      if (issue_s1_linked) list_next[issue_s1_prev] = issue_s1_tag;
      list_at_head[issue_s1_tag] = !issue_s1_linked;
      list_at_tail[issue_s1_tag] = 1'b1;
      if (issue_s1_linked) list_at_tail[issue_s1_prev] = 1'b0;
      list_tail[issue_s1_pos] = issue_s1_tag;
      list_where[issue_s1_tag] = issue_s1_pos;
      listed[issue_s1_tag] = 1'b1;
    end
    if (retire_s1_valid) begin
      if (retire_s1_last && !merge) list_busy[retire_s1_pos] = 1'b0;
      if (merge) list_at_head[issue_s1_tag] = 1'b1;
      else if (!retire_s1_last) list_at_head[retire_s1_next] = 1'b1;
      listed[retire_s1_tag] = 1'b0;
    end
    // the head of a position is its listed quad marked as the head
    for (int p = 0; p < POS_COUNT; p = p + 1) begin
      list_head[p] = {TAG_BITS{1'b0}};
      for (int t = 0; t < TAG_COUNT; t = t + 1) begin
        if (listed[t] && list_at_head[t] && list_where[t] == p) list_head[p] = t;
      end
    end
  end

  // live quads per position, and quads directly between two
  reg [TAG_COUNT-1:0] live_at[0:POS_COUNT-1];
  always @(*) begin
    for (int p = 0; p < POS_COUNT; p = p + 1) begin
      for (int t = 0; t < TAG_COUNT; t = t + 1) live_at[p][t] = live[t] && position[t] == p;
    end
  end

  generate
    for (g = 0; g < POS_COUNT; g = g + 1) begin : g_position
      assign head_waits[g] = list_busy[g] && answered[list_head[g]] && !in_issue_s1[list_head[g]];
    end
  endgenerate

  wire slot_valid = dut.retire_slot_valid;
  wire [TAG_BITS-1:0] slot_tag = dut.retire_slot_tag;
  generate
    for (g = 0; g < TAG_COUNT; g = g + 1) begin : g_tag
      assign in_issue_s1[g] = issue_s1_valid && issue_s1_tag == g;
    end
  endgenerate

  // inductive invariant: the shadow order, the lists, the tags and the picks agree.
  // Every check here reads the present state rather than the state sampled at the
  // clock edge, so an induction of length k assumes the invariant in all k states.
  always @(*) begin
    if (rst_n) begin
      for (int b = 0; b < TAG_COUNT; b = b + 1) begin
        assert (live[b] == listed[b]);
        if (live[b]) begin
          assert (list_where[b] == position[b]);
          assert (dut.held[b]);
          assert (!older[b][b]);
          assert (list_at_head[b] == (older[b] == {TAG_COUNT{1'b0}}));
          assert (list_at_tail[b] == (list_tail[position[b]] == b));
          if (!in_issue_s1[b]) begin
            assert (list_where[b] == position[b]);
            assert (answered[b] == dut.returned[b]);
          end else begin
            assert (!answered[b]);
          end
          for (int a = 0; a < TAG_COUNT; a = a + 1) begin
            if (older[b][a]) assert (live[a] && position[a] == position[b]);
            if (a != b && live[a] && position[a] == position[b]) begin
              assert (older[a][b] != older[b][a]);
            end
            if (older[b][a]) assert ((older[a] & ~older[b]) == {TAG_COUNT{1'b0}});
          end
          // the next quad of a listed quad is the one directly after it
          if (list_tail[position[b]] != b) begin
            assert (live[list_next[b]] && position[list_next[b]] == position[b]);
            assert (older[list_next[b]][b]);
            assert ((older[list_next[b]] & ~older[b] & ~(1 << b)) == {TAG_COUNT{1'b0}});
          end
        end
        if (dut.pending[b] || dut.inlist[b]) assert (dut.held[b]);
        if (dut.ready[b]) begin
          assert (live[b] && answered[b]);
          assert (list_busy[position[b]] && list_head[position[b]] == b);
        end
      end

      for (int p = 0; p < POS_COUNT; p = p + 1) begin
        assert (list_busy[p] == (live_at[p] != {TAG_COUNT{1'b0}}));
        if (list_busy[p]) begin
          assert (live_at[p][list_head[p]] && older[list_head[p]] == {TAG_COUNT{1'b0}});
          assert (live_at[p][list_tail[p]]);
          for (int a = 0; a < TAG_COUNT; a = a + 1) if (live[a]) assert (!older[a][list_tail[p]]);
        end
      end

      // an answered oldest quad is queued, so no wake-up is lost
      for (int p = 0; p < POS_COUNT; p = p + 1) begin
        if (list_busy[p] && answered[list_head[p]] && !in_issue_s1[list_head[p]]) begin
          assert (dut.ready[list_head[p]] ||
                  (retire_s1_valid && !retire_s1_last && retire_s1_next == list_head[p]));
        end
      end
      assert (outstanding == dut.pending);

      // stage 1
      if (issue_s1_valid) begin
        assert (!dut.inlist[issue_s1_tag] && !dut.pending[issue_s1_tag]);
        if (retire_s1_valid && retire_s1_pos == issue_s1_pos && retire_s1_last) assert (merge);
      end
      if (issue_s1_valid && issue_s1_linked) begin
        assert (issue_s1_prev == dut.u_tail.g_flop.entries[issue_s1_pos]);
      end
      if (retire_s1_valid) begin
        assert (dut.inlist[retire_s1_tag] && dut.busy[retire_s1_pos]);
        assert (dut.returned[retire_s1_tag] && !dut.ready[retire_s1_tag]);

        // the successor becomes the head only now, and a last quad leaves its
        // position empty but for the quad being linked in stage 1
        if (!retire_s1_last) begin
          assert (!dut.at_head[retire_s1_next] && !dut.ready[retire_s1_next]);
          assert (live[retire_s1_next] && position[retire_s1_next] == retire_s1_pos);
          assert (!in_issue_s1[retire_s1_next]);
          assert (older[retire_s1_next] == {TAG_COUNT{1'b0}});
        end else begin
          for (int a = 0; a < TAG_COUNT; a = a + 1) begin
            if (live[a] && position[a] == retire_s1_pos) assert (in_issue_s1[a]);
          end
        end
        assert (dut.u_where.g_flop.entries[retire_s1_tag] == retire_s1_pos);
        assert (!(issue_s1_valid && issue_s1_tag == retire_s1_tag));
      end
      if (rsp_s1_valid && rsp_s1_accept) begin
        assert (!in_issue_s1[rsp_s1_tag] && dut.pending[rsp_s1_tag]);
        if (dut.inlist[rsp_s1_tag]) assert (dut.rsp_s1_head == dut.at_head[rsp_s1_tag]);
        if (dut.rsp_s1_head && live[rsp_s1_tag]) begin
          assert (list_busy[position[rsp_s1_tag]] && list_head[position[rsp_s1_tag]] == rsp_s1_tag);
        end
      end

      // the retire slot holds the oldest quad of its position, answered
      if (slot_valid) begin
        assert (live[slot_tag] && answered[slot_tag] && !in_issue_s1[slot_tag]);
        assert (dut.ready[slot_tag]);
        assert (dut.retire_pos == dut.u_where.g_flop.entries[slot_tag]);
        assert ((dut.next_bypass ? dut.next_bypass_tag : dut.next_data) ==
                dut.u_next.g_flop.entries[slot_tag]);
      end

      // an empty retire slot leaves every ready quad in the pick's registered groups,
      // so a clock of waiting always ends with a loaded slot
      if (!slot_valid) begin
        assert (!dut.u_ready_pick.last_taken);
        for (int b = 0; b < TAG_COUNT; b = b + 1) begin
          if (dut.ready[b]) assert (dut.u_ready_pick.group_any[b/(TAG_COUNT/2)]);
        end
      end
      if (retire_wait != 3'd0) assert (slot_valid);

      // the allocation slot holds a tag out of every list, with no response due
      if (dut.slot_valid) begin
        assert (dut.held[dut.slot_tag]);
        assert (!live[dut.slot_tag] && !dut.pending[dut.slot_tag] && !dut.inlist[dut.slot_tag]);
      end
    end
  end

  // the picks' registered first bits are still set unless taken in the clock before
  wire [TAG_BITS-1:0] ready_first[0:1];
  wire [TAG_BITS-1:0] free_first [0:1];
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_group
      assign ready_first[g] = {g[0], dut.u_ready_pick.group_first[g*(TAG_BITS-1)+:TAG_BITS-1]};
      assign free_first[g]  = {g[0], dut.u_free_pick.group_first[g*(TAG_BITS-1)+:TAG_BITS-1]};
      always @(*) begin
        if (rst_n) begin
          if (dut.u_ready_pick.group_any[g] &&
              !(dut.u_ready_pick.last_taken && dut.u_ready_pick.last_group == g)) begin
            assert (dut.ready[ready_first[g]]);
            assert (!(slot_valid && slot_tag == ready_first[g]));
          end
          if (dut.u_free_pick.group_any[g] &&
              !(dut.u_free_pick.last_taken && dut.u_free_pick.last_group == g)) begin
            assert (!dut.held[free_first[g]]);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      // reached: an older quad leaves after a younger one at its position was
      // answered, and an issue links onto a quad leaving in that clock
      if (retire_valid) cover (younger_answered(retire_tag));
      if (retire_valid && issue_valid) cover (live_at[issue_pos] == (1 << retire_tag));
    end
  end

  function younger_answered;
    input [TAG_BITS-1:0] tag;
    integer c;
    begin
      younger_answered = 1'b0;
      for (c = 0; c < TAG_COUNT; c = c + 1) begin
        if (live[c] && older[c][tag] && answered[c]) younger_answered = 1'b1;
      end
    end
  endfunction

endmodule
