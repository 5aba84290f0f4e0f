// the unit's whole parameter set is bound, whether used here or not
/* verilator lint_off UNUSEDPARAM */
module chd_setup_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    /* verilator lint_on UNUSEDPARAM */
    input logic clk,
    input logic rst_n,
    input logic abort_q,
    input logic setup_grant_valid,
    input logic bin_grant_ready,
    input logic btok_valid,
    input logic btok_ready,
    input logic btok_kind,
    input logic btok_buffer,
    input logic [$clog2(PASS_PRIMS)-1:0] btok_id,
    input logic [$clog2(PASS_PRIMS):0] btok_prims,
    input logic [51:0] btok_box,
    input logic rec_awvalid,
    input logic rec_awready,
    input logic [31:0] rec_awaddr,
    input logic [7:0] rec_awlen,
    input logic rec_wvalid,
    input logic rec_wready,
    input logic [255:0] rec_wdata,
    input logic rec_wlast,
    input logic setup_records_done_valid,
    input logic setup_records_done_buffer,
    input logic record_valid,
    input logic record_ready,
    input logic record_kind,
    input logic record_buffer,
    input logic writer_fault_valid,
    input logic decide_fault_valid,
    input logic writer_queue_push,
    input logic writer_queue_ready,
    input logic fault_valid_q
);

  // nothing is offered in reset; the token ready faces clip inside the block
  // and is not gated
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !btok_valid && !rec_awvalid &&
      !rec_wvalid && !setup_grant_valid && !setup_records_done_valid);

  // bin tokens and the grant request hold until taken, except when an abort drops them
  a_btok_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort_q)
      btok_valid && !btok_ready |=> btok_valid && $stable(
      {btok_kind, btok_buffer, btok_id, btok_box}
  ));
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort_q)
      setup_grant_valid && !bin_grant_ready |=> setup_grant_valid);

  // record bursts hold even through an abort
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_awvalid && !rec_awready |=> rec_awvalid && $stable(
      {rec_awaddr, rec_awlen}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wvalid && !rec_wready |=> rec_wvalid && $stable(
      {rec_wdata, rec_wlast}
  ));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) rec_awvalid |->
      rec_awaddr[4:0] == 0 && rec_awlen < 16 &&
      ({20'd0, rec_awaddr[11:0]} + 32 * (32'(rec_awlen) + 1)) <= 4096);

  // ids of a pass run 0, 1, 2, ... and the flush carries their count
  int next_id;
  int open_buffer;
  int beats_owed[$];
  int beat_count;
  int markers[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_id <= 0;
      open_buffer <= -1;
      beats_owed.delete();
      beat_count <= 0;
      markers[0] <= 0;
      markers[1] <= 0;
    end else begin
      if (abort_q) begin
        next_id <= 0;
        open_buffer <= -1;
      end else if (btok_valid && btok_ready) begin
        if (open_buffer >= 0) begin
          a_token_buffer : assert (int'(btok_buffer) == open_buffer);
        end
        if (btok_kind == 1'b0) begin
          a_id_order : assert (int'(btok_id) == next_id);
          a_id_range : assert (next_id < PASS_PRIMS);
          next_id <= next_id + 1;
          open_buffer <= int'(btok_buffer);
        end else begin
          a_flush_count : assert (int'(btok_prims) == next_id);
          next_id <= 0;
          open_buffer <= -1;
        end
      end
      if (setup_grant_valid && bin_grant_ready && !abort_q) begin
        a_grant_closed : assert (open_buffer < 0);
      end

      // every burst gets exactly awlen + 1 beats
      if (rec_awvalid && rec_awready) beats_owed.push_back(int'(rec_awlen) + 1);
      if (rec_wvalid && rec_wready) begin
        a_w_after_aw : assert (beats_owed.size() != 0);
        if (beats_owed.size() != 0) begin
          a_wlast : assert (rec_wlast == (beat_count + 1 == beats_owed[0]));
          if (beat_count + 1 == beats_owed[0]) begin
            beats_owed.pop_front();
            beat_count <= 0;
          end else begin
            beat_count <= beat_count + 1;
          end
        end
      end

      // a pass's records complete only after its end marker entered the record stream
      if (abort_q) begin
        markers[0] <= 0;
        markers[1] <= 0;
      end else begin
        for (int b = 0; b < 2; b++) begin
          markers[b] <= markers[b] + int'(record_valid && record_ready && record_kind && int'(record_buffer) == b)
              - int'(setup_records_done_valid && int'(setup_records_done_buffer) == b);
        end
      end
      if (setup_records_done_valid) begin
        a_done_after_flush : assert (markers[setup_records_done_buffer] > 0);
      end
    end
  end

  // nothing lost: every writer report is sent at once or finds room in the
  // writer queue, and every report leaves as one record
  a_writer_kept :
  assert property (@(posedge clk) disable iff (!rst_n) writer_queue_push |-> writer_queue_ready);
  a_report_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_fault_valid || decide_fault_valid |=> fault_valid_q);

  // a record-write report that meets a pass-start report waits in the queue
  c_writer_queued :
  cover property (@(posedge clk) disable iff (!rst_n) writer_queue_push && decide_fault_valid);

  c_pass_full :
  cover property (@(posedge clk) btok_valid && btok_ready && btok_kind && int'(btok_prims) == PASS_PRIMS);

endmodule

bind chd_setup chd_setup_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_setup_checker (.*);
