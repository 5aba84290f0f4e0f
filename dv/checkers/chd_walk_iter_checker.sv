module chd_walk_iter_checker #(
    parameter WIDTH  = 64,
    parameter SLOTS  = 2,
    parameter META_W = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic                           in_valid,
    input logic                           in_ready,
    input logic [              WIDTH-1:0] in_word,
    input logic                           in_marker,
    input logic                           out_valid,
    input logic                           out_ready,
    input logic [SLOTS*$clog2(WIDTH)-1:0] out_index,
    input logic [              SLOTS-1:0] out_index_valid,
    input logic                           out_marker,
    input logic                           out_last,
    input logic [             META_W-1:0] out_meta,
    input logic                           idle
);

  localparam int INDEX_W = $clog2(WIDTH);

  // output handshake, broken only by a flush
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(
      out_index
  ) && $stable(
      out_index_valid
  ) && $stable(
      out_marker
  ) && $stable(
      out_last
  ) && $stable(
      out_meta
  ));

  a_reset_empty :
  assert property (@(posedge clk) !rst_n |-> !out_valid && idle);

  // a beat holds bits from slot 0 up, ascending, or is a marker with none
  a_marker_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_marker |-> out_index_valid == '0 && out_last);
  a_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_marker |-> out_index_valid[0]);

  // every entry's bits come out in ascending order
  logic have_last;
  logic [INDEX_W-1:0] last_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last <= 1'b0;
    end else if (flush) begin
      have_last <= 1'b0;
    end else if (out_valid && out_ready) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (out_index_valid[s]) begin
          a_ascending : assert (!have_last || out_index[s*INDEX_W+:INDEX_W] > last_index);
          if (s > 0) begin
            a_slots_ascending :
            assert (out_index[s*INDEX_W+:INDEX_W] > out_index[(s-1)*INDEX_W+:INDEX_W]);
            a_slots_packed : assert (out_index_valid[s-1]);
          end
        end
      end
      if (out_last) begin
        have_last <= 1'b0;
      end else begin
        have_last <= 1'b1;
        for (int s = 0; s < SLOTS; s++) begin
          if (out_index_valid[s]) last_index <= out_index[s*INDEX_W+:INDEX_W];
        end
      end
    end
  end

  // a beat before the last of its word carries every slot, and the next one follows at once
  a_full_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_marker && !out_last |-> out_index_valid == '1);
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && out_ready && !out_last |=> out_valid);

  // every set bit of an accepted word comes out exactly once; empty words leave no beat
  localparam int ENTRIES = 4;
  logic [WIDTH-1:0] pending_bits[ENTRIES];
  logic pending_marker[ENTRIES];
  logic [1:0] entry_head;
  logic [1:0] entry_tail;
  logic [2:0] entry_count;
  logic [WIDTH-1:0] left_bits;

  always_comb begin
    left_bits = pending_bits[entry_head];
    for (int s = 0; s < SLOTS; s++) begin
      if (out_index_valid[s]) left_bits[out_index[s*INDEX_W+:INDEX_W]] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_head  <= '0;
      entry_tail  <= '0;
      entry_count <= '0;
    end else if (flush) begin
      entry_head  <= '0;
      entry_tail  <= '0;
      entry_count <= '0;
    end else begin
      if (out_valid && out_ready) begin
        a_entry_known : assert (entry_count != 0);
        a_marker_kept : assert (out_marker == pending_marker[entry_head]);
        for (int s = 0; s < SLOTS; s++) begin
          if (out_index_valid[s]) begin
            a_bit_once : assert (pending_bits[entry_head][out_index[s*INDEX_W+:INDEX_W]]);
          end
        end
        pending_bits[entry_head] <= left_bits;
        if (out_last) begin
          a_word_done : assert (left_bits == '0);
          entry_head <= entry_head + 1'b1;
        end
      end
      if (in_valid && in_ready && (in_marker || in_word != '0)) begin
        pending_bits[entry_tail]   <= in_marker ? '0 : in_word;
        pending_marker[entry_tail] <= in_marker;
        entry_tail                 <= entry_tail + 1'b1;
      end
      entry_count <= entry_count + 3'(in_valid && in_ready && (in_marker || in_word != '0)) -
          3'(out_valid && out_ready && out_last);
      a_entries_bounded : assert (entry_count <= 2);
    end
  end

  // a full iterator still takes its next entry in the cycle the last beat moves on
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ready && out_valid && out_ready && out_last);

endmodule

bind chd_walk_iter chd_walk_iter_checker #(
    .WIDTH (WIDTH),
    .SLOTS (SLOTS),
    .META_W(META_W)
) u_chd_walk_iter_checker (.*);
