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
