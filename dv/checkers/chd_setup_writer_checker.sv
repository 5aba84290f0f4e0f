module chd_setup_writer_checker (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic b_fire,
    input logic response_pop_valid,
    input logic in_valid,
    input logic in_ready,
    input logic in_marker,
    input logic [255:0] in_data,
    input logic open_valid,
    input logic [31:0] open_addr,
    input logic [32:0] open_next,
    input logic [4:0] open_count,
    input logic head_drop,
    input logic bvalid,
    input logic [1:0] bresp,
    input logic beat_in,
    input logic beat_pop,
    input logic beat_flush,
    input logic beat_bypass,
    input logic beat_store,
    input logic beat_fetch,
    input logic beat_reading,
    input logic [5:0] beat_stored,
    input logic [5:0] beat_total,
    input logic [1:0] head_count,
    input logic beat_pop_valid,
    input logic [255:0] beat_head,
    input logic beat_push_ready
);

  // a response always has its burst on record
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> response_pop_valid);

  // an open burst stays within 16 beats and one 4 KB page
  a_open_shape :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |->
      open_count >= 1 && open_count <= 16 &&
      open_next == {1'b0, open_addr} + 33'(32 * int'(open_count)) &&
      (open_next[32:12] == {1'b0, open_addr[31:12]} || open_next[11:0] == 12'd0));

  // nothing is taken from setup during an abort
  a_abort_closed :
  assert property (@(posedge clk) disable iff (!rst_n) fe_abort |-> !in_ready);

  // The bin window and the pass bases are written only while the block is
  // idle, and a pass's region is checked when it starts, so no burst fails the
  // window check and a drop never meets an error response, which the report
  // register would merge.
  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) head_drop |-> !(bvalid && bresp[1]));

  // beat queue: the RAM, the read in flight and the head stage account for
  // every beat, and the beats leave in the order they came
  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(beat_total) == int'(beat_stored) + int'(beat_reading) + int'(head_count) &&
      beat_total <= 32);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push_ready == (beat_total < 32));
  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_bypass |-> beat_stored == 0 && !beat_reading);

  logic [255:0] beats_expected[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_expected.delete();
    end else if (beat_flush) begin
      beats_expected.delete();
    end else begin
      if (beat_pop) begin
        a_beat_known : assert (beats_expected.size() != 0);
        if (beats_expected.size() != 0) begin
          a_beat_order : assert (beat_head == beats_expected[0]);
          void'(beats_expected.pop_front());
        end
      end
      if (beat_in) beats_expected.push_back(in_data);
    end
  end

  c_beat_ram :
  cover property (@(posedge clk) disable iff (!rst_n) beat_fetch && beat_pop && beat_store);

  c_marker :
  cover property (@(posedge clk) in_valid && in_ready && in_marker && open_valid);

endmodule

bind chd_setup_writer chd_setup_writer_checker u_chd_setup_writer_checker (.*);
