module chd_walk_iter_formal #(
    parameter WIDTH = 64,
    parameter SLOTS = 2
) (
    input wire             clk,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_word,
    input wire             in_marker,
    input wire             out_ready,
    input wire             flush
);

  localparam INDEX_W = $clog2(WIDTH);
  localparam [WIDTH-1:0] ONE = {{(WIDTH - 1) {1'b0}}, 1'b1};

  wire                     in_ready;
  wire                     out_valid;
  wire [SLOTS*INDEX_W-1:0] out_index;
  wire [        SLOTS-1:0] out_index_valid;
  wire                     out_marker;
  wire                     out_last;
  wire                     out_meta;

  // bit position followed through every entry, chosen by the solver and held
  reg  [      INDEX_W-1:0] probe;

  always @(posedge clk) begin
    probe <= probe;
  end

  reg  started = 1'b0;

  // reset in the first cycle only
  wire rst_n = started;

  // entries in flight are told apart by a tag that alternates per entry
  reg  next_tag;

  chd_walk_iter #(
      .WIDTH (WIDTH),
      .SLOTS (SLOTS),
      .META_W(1)
  ) u_iter (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_word        (in_word),
      .in_marker      (in_marker),
      .in_meta        (next_tag),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_index      (out_index),
      .out_index_valid(out_index_valid),
      .out_marker     (out_marker),
      .out_last       (out_last),
      .out_meta       (out_meta),
      .idle           ()
  );

  // reference state per tag: the probed bit of the word, whether it has been emitted
  reg     [      1:0] active;
  reg     [      1:0] marker;
  reg     [      1:0] probe_set;
  reg     [      1:0] probe_seen;

  wire                in_fire = in_valid & in_ready;
  wire                out_fire = out_valid & out_ready;
  wire                in_empty = ~in_marker & (in_word == {WIDTH{1'b0}});

  // slots of this beat holding the probed bit, and slots below or at it
  reg     [SLOTS-1:0] hit;
  reg     [SLOTS-1:0] not_above;
  integer             s;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      hit[s]       = out_index_valid[s] && (out_index[s*INDEX_W+:INDEX_W] == probe);
      not_above[s] = out_index_valid[s] && (out_index[s*INDEX_W+:INDEX_W] <= probe);
    end
  end

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag <= 1'b0;
      active   <= 2'b00;
    end else if (flush) begin
      next_tag <= 1'b0;
      active   <= 2'b00;
    end else begin
      if (out_fire) begin
        if (hit != {SLOTS{1'b0}}) probe_seen[out_meta] <= 1'b1;
        if (out_last) active[out_meta] <= 1'b0;
      end
      if (in_fire && !in_empty) begin
        marker[next_tag]     <= in_marker;
        probe_set[next_tag]  <= ~in_marker & in_word[probe];
        probe_seen[next_tag] <= 1'b0;
        active[next_tag]     <= 1'b1;
        next_tag             <= ~next_tag;
      end
    end
  end

  // a beat that is not the last of its word carries every slot, and the next
  // beat of the word follows in the next clock
  reg continued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      continued <= 1'b0;
    end else begin
      continued <= out_fire & ~out_last & ~flush;
    end
  end

  integer i;
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      // a new entry never lands on a tag still in flight
      if (in_fire && !in_empty) begin
        assert (!active[next_tag] || (out_fire && out_last && out_meta == next_tag));
      end

      if (continued) assert (out_valid);

      if (out_valid) begin
        assert (active[out_meta]);
        assert (out_marker == marker[out_meta]);
        if (out_marker) begin
          assert (out_index_valid == {SLOTS{1'b0}});
          assert (out_last);
        end else begin
          // slots fill from slot 0 in ascending order
          assert (out_index_valid[0]);
          if (!out_last) assert (out_index_valid == {SLOTS{1'b1}});
          for (i = 1; i < SLOTS; i = i + 1) begin
            if (out_index_valid[i]) begin
              assert (out_index_valid[i-1]);
              assert (out_index[i*INDEX_W+:INDEX_W] > out_index[(i-1)*INDEX_W+:INDEX_W]);
            end
          end
          // the probed bit comes out only if set, at most once, and nothing at or
          // below it follows it
          if (hit != {SLOTS{1'b0}}) assert (probe_set[out_meta]);
          if (probe_seen[out_meta]) assert (not_above == {SLOTS{1'b0}});
          // the last beat completes the word
          if (out_last && probe_set[out_meta]) begin
            assert (probe_seen[out_meta] || hit != {SLOTS{1'b0}});
          end
        end
      end
    end
  end

  // inductive invariant over the two stages, which makes the proof hold at any
  // width with a short induction
  wire                      s1_valid = u_iter.word_valid_s1;
  wire    [      WIDTH-1:0] s1_word = u_iter.word_s1;
  wire                      s1_marker = u_iter.marker_s1;
  wire                      s1_tag = u_iter.meta_s1;
  wire                      s2_valid = u_iter.valid_s2;
  wire    [SLOTS*WIDTH-1:0] s2_hot = u_iter.hot_s2;
  wire                      s2_marker = u_iter.marker_s2;
  wire                      s2_last = u_iter.last_s2;
  wire                      s2_tag = u_iter.meta_s2;

  wire                      s1_empty = ~s1_marker & (s1_word == {WIDTH{1'b0}});
  wire                      s1_entry = s1_valid & ~s1_empty;
  wire                      same = s2_valid & s1_entry & (s2_tag == s1_tag);
  wire    [      WIDTH-1:0] probe_mask = ONE << probe;
  wire                      s1_probe = s1_entry & ~s1_marker & ((s1_word & probe_mask) != 0);
  wire                      s2_probe = s2_valid & (hit != {SLOTS{1'b0}});

  // each slot's bit and the bits at or below it
  reg     [SLOTS*WIDTH-1:0] s2_below;
  integer                   j;
  integer                   t;

  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      s2_below[j*WIDTH+:WIDTH] = s2_hot[j*WIDTH+:WIDTH] | (s2_hot[j*WIDTH+:WIDTH] - ONE);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // tags of the two stages
      if (s1_valid && s1_empty) assert (s1_tag == next_tag);
      if (s1_entry) begin
        assert (s1_tag != next_tag);
        assert (active[s1_tag]);
        assert (marker[s1_tag] == s1_marker);
      end
      if (s2_valid) begin
        assert (active[s2_tag]);
        assert (marker[s2_tag] == s2_marker);
        if (!s2_last) assert (same);
        if (!s1_entry) assert (s2_tag != next_tag);
        if (same) assert (!s2_last && !s2_marker);
        if (s2_marker) assert (s2_last && s2_hot == {SLOTS * WIDTH{1'b0}});
      end
      for (t = 0; t < 2; t = t + 1) begin
        if (active[t]) begin
          assert ((s1_entry && s1_tag == t) || (s2_valid && s2_tag == t));
        end
      end

      // one-hot slots, packed and ascending, and the rest of the word above them
      if (s2_valid && !s2_marker) begin
        assert (s2_hot[0+:WIDTH] != {WIDTH{1'b0}});
        for (j = 0; j < SLOTS; j = j + 1) begin
          assert ((s2_hot[j*WIDTH+:WIDTH] & (s2_hot[j*WIDTH+:WIDTH] - ONE)) == {WIDTH{1'b0}});
          if (s2_hot[j*WIDTH+:WIDTH] != {WIDTH{1'b0}}) begin
            if (same) assert ((s1_word & s2_below[j*WIDTH+:WIDTH]) == {WIDTH{1'b0}});
          end
        end
        for (j = 1; j < SLOTS; j = j + 1) begin
          if (s2_hot[(j-1)*WIDTH+:WIDTH] == {WIDTH{1'b0}}) begin
            assert (s2_hot[j*WIDTH+:WIDTH] == {WIDTH{1'b0}});
          end else begin
            assert ((s2_hot[j*WIDTH+:WIDTH] & s2_below[(j-1)*WIDTH+:WIDTH]) == {WIDTH{1'b0}});
          end
        end
      end

      // the probed bit is still to come exactly when it was set and not yet seen
      for (t = 0; t < 2; t = t + 1) begin
        if (active[t] && !marker[t]) begin
          assert ((probe_set[t] && !probe_seen[t]) ==
                  ((s1_probe && s1_tag == t) || (s2_probe && s2_tag == t)));
          if (probe_seen[t] && s1_entry && s1_tag == t) begin
            assert ((s1_word & (probe_mask | (probe_mask - ONE))) == {WIDTH{1'b0}});
          end
        end
      end
      if (s1_entry && !same) assert (!probe_seen[s1_tag]);
    end
  end

endmodule
