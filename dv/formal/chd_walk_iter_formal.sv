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

  wire                     in_ready;
  wire                     out_valid;
  wire [SLOTS*INDEX_W-1:0] out_index;
  wire [        SLOTS-1:0] out_index_valid;
  wire                     out_marker;
  wire                     out_last;
  wire                     out_meta;

  // one bit position, chosen freely by the solver, is followed through every entry
  (* anyconst *)reg  [      INDEX_W-1:0] probe;

  reg                      started = 1'b0;

  // reset in the first cycle only
  wire                     rst_n = started;

  // entries in flight are told apart by a tag that alternates per entry
  reg                      next_tag;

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
  reg                 active                                             [0:1];
  reg                 marker                                             [0:1];
  reg                 probe_set                                          [0:1];
  reg                 probe_seen                                         [0:1];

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
      next_tag  <= 1'b0;
      active[0] <= 1'b0;
      active[1] <= 1'b0;
    end else if (flush) begin
      next_tag  <= 1'b0;
      active[0] <= 1'b0;
      active[1] <= 1'b0;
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

  integer i;
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      // a new entry never lands on a tag still in flight
      if (in_fire && !in_empty) begin
        assert (!active[next_tag] || (out_fire && out_last && out_meta == next_tag));
      end

      if (out_valid) begin
        assert (active[out_meta]);
        assert (out_marker == marker[out_meta]);
        if (out_marker) begin
          assert (out_index_valid == {SLOTS{1'b0}});
          assert (out_last);
        end else begin
          // slots fill from slot 0 in ascending order
          assert (out_index_valid[0]);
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

endmodule
