/* verilator lint_off UNUSEDPARAM */
module chd_order_list_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2,
    parameter TAG_BITS = 0,
    parameter POS_BITS = 0,
    localparam TAG_BITS_USED = (TAG_BITS != 0) ? TAG_BITS : 8,
    localparam POS_BITS_USED = (POS_BITS != 0) ? POS_BITS : 2 * $clog2(TILE_SIZE / 2)
) (
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input logic rsp_valid,
    input logic [TAG_BITS_USED-1:0] rsp_tag,
    input logic rsp_expected,
    input logic retire_enable,
    input logic alloc_valid,
    input logic claim,
    input logic [TAG_BITS_USED-1:0] free_tag,
    input logic retire_valid,
    input logic [TAG_BITS_USED-1:0] retire_tag,
    input logic retire_slot_valid,
    input logic [TAG_BITS_USED-1:0] retire_slot_tag,
    input logic [(1<<TAG_BITS_USED)-1:0] slot_mask,
    input logic ready_take,
    input logic chain_load,
    input logic response_load,
    input logic [POS_BITS_USED-1:0] retire_pos,
    input logic issue_s1_valid,
    input logic [TAG_BITS_USED-1:0] issue_s1_tag,
    input logic [POS_BITS_USED-1:0] issue_s1_pos,
    input logic rsp_s1_valid,
    input logic rsp_s1_accept,
    input logic rsp_s1_timeout,
    input logic [TAG_BITS_USED-1:0] rsp_s1_tag,
    input logic [(1<<TAG_BITS_USED)-1:0] held,
    input logic [(1<<TAG_BITS_USED)-1:0] inlist,
    input logic [(1<<TAG_BITS_USED)-1:0] pending,
    input logic [(1<<TAG_BITS_USED)-1:0] returned,
    input logic [(1<<TAG_BITS_USED)-1:0] ready,
    input logic response_valid,
    input logic response_accept,
    input logic [TAG_BITS_USED-1:0] response_tag
);
  /* verilator lint_on UNUSEDPARAM */

  // tags are taken free, retired ready, and never lost
  a_issue_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> alloc_valid);
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> !held[free_tag]);
  a_listed_held :
  assert property (@(posedge clk) disable iff (!rst_n) ((inlist | pending) & ~held) == 0);
  a_ready_returned :
  assert property (@(posedge clk) disable iff (!rst_n) (ready & ~(inlist & returned)) == 0);
  a_retire_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_valid |-> ready[retire_tag] && inlist[retire_tag] && returned[retire_tag]);

  // the retire slot holds a ready quad, hidden from the pick, and is loaded once per clock
  a_slot_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_slot_valid |-> ready[retire_slot_tag] && (slot_mask == (1 << retire_slot_tag)));
  a_slot_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ready_take, chain_load, response_load}
  ));
  // the where table is read for the slot without forwarding the write of issue stage 1
  a_slot_not_issuing :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_s1_valid |=> !retire_slot_valid || retire_slot_tag != $past(
      issue_s1_tag
  ));
  a_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_slot_valid && !retire_valid |=> retire_slot_valid && $stable(
      retire_slot_tag
  ));

  // the quad in issue stage 1 is not yet pending, so no response to it is
  // accepted and the response-head forwarding needs no merge case
  a_issue_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n)
    response_valid && response_accept && issue_s1_valid |-> response_tag != issue_s1_tag);

  a_timeout_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_s1_valid && rsp_s1_timeout |-> rsp_s1_accept && inlist[rsp_s1_tag]);

  // per-position retire order: every retire is the oldest quad issued at its position
  int order[int][$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order.delete();
    end else begin
      if (retire_valid) begin
        a_retire_in_order :
        assert (order.exists(
            int'(retire_pos)
        ) && order[int'(retire_pos)].size() != 0 && order[int'(retire_pos)][0] == int'(retire_tag));
        if (order.exists(int'(retire_pos)) && order[int'(retire_pos)].size() != 0)
          void'(order[int'(retire_pos)].pop_front());
      end
      if (issue_s1_valid) order[int'(issue_s1_pos)].push_back(int'(issue_s1_tag));
    end
  end

  // a response judged expected at the port belongs to a quad that still waits
  // for it, so the lists never take an answer twice or for a tag not issued
  a_expected_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp_expected |-> pending[rsp_tag] &&
        !(rsp_s1_valid && rsp_s1_accept && !rsp_s1_timeout && rsp_s1_tag == rsp_tag));

  a_accept_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    response_valid && rsp_valid |-> response_accept == rsp_expected);

  // an answered oldest quad never waits more than one clock of enabled retire in which
  // nothing retires
  logic [(1<<TAG_BITS_USED)-1:0] answered;
  logic [1:0] retire_wait;

  function automatic logic head_waits();
    head_waits = 1'b0;
    foreach (order[position]) begin
      if (order[position].size() != 0 && answered[order[position][0]]) head_waits = 1'b1;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered <= '0;
      retire_wait <= '0;
    end else begin
      if (rsp_s1_valid && rsp_s1_accept && inlist[rsp_s1_tag]) answered[rsp_s1_tag] <= 1'b1;
      if (retire_valid) answered[retire_tag] <= 1'b0;
      if (issue_s1_valid) answered[issue_s1_tag] <= 1'b0;
      retire_wait <= (head_waits() && retire_enable && !retire_valid) ? retire_wait + 1'b1 : '0;
      a_retire_progress : assert (retire_wait < 2);
    end
  end

endmodule

bind chd_order_list chd_order_list_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
    .TAG_BITS(TAG_BITS),
    .POS_BITS(POS_BITS)
) u_chd_order_list_checker (.*);
