/* verilator lint_off UNUSEDPARAM */
module chd_order_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic zs_ord_valid,
    input logic zs_ord_ready,
    input logic [1:0] zs_ord_kind,
    input logic [QUADS_PER_CLOCK-1:0] zs_ord_quad_valid,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] zs_ord_quad_x,
    input logic [QUADS_PER_CLOCK*16-1:0] zs_ord_coverage,
    input logic [QUADS_PER_CLOCK-1:0] shreq_valid,
    input logic [QUADS_PER_CLOCK-1:0] shreq_ready,
    input logic [QUADS_PER_CLOCK*9-1:0] shreq_tag,
    input logic [QUADS_PER_CLOCK*11-1:0] shreq_x,
    input logic [QUADS_PER_CLOCK*11-1:0] shreq_y,
    input logic [QUADS_PER_CLOCK*16-1:0] shreq_coverage,
    input logic [QUADS_PER_CLOCK-1:0] shrsp_valid,
    input logic [QUADS_PER_CLOCK-1:0] shrsp_ready,
    input logic [QUADS_PER_CLOCK*9-1:0] shrsp_tag,
    input logic [QUADS_PER_CLOCK-1:0] ord_ret_valid,
    input logic [QUADS_PER_CLOCK-1:0] zs_ret_ready,
    input logic [QUADS_PER_CLOCK-1:0] ord_ret_set,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] ord_ret_quad_x,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] ord_ret_quad_y,
    input logic [QUADS_PER_CLOCK*16-1:0] ord_ret_coverage,
    input logic [QUADS_PER_CLOCK-1:0] ord_drop_valid,
    input logic ord_fault_valid,
    input logic [7:0] ord_fault_code,
    input logic ord_quiet,
    // internal
    input logic [QUADS_PER_CLOCK-1:0] lane_issue,
    input logic [QUADS_PER_CLOCK-1:0] lane_bank,
    input logic [QUADS_PER_CLOCK-1:0] lane_room,
    input logic [1:0] alloc_valid,
    input logic [1:0] issue_valid,
    input logic [2*QUADS_PER_CLOCK-1:0] queue_pop,
    input logic [1:0] rsp_valid,
    input logic [1:0] retire_valid,
    input logic [1:0] fault_push,
    input logic [1:0] fault_push_ready,
    input logic [1:0] retire_s1_valid,
    input logic [1:0] retire_out_valid,
    input logic [1:0] retire_out_ready,
    input logic [QUADS_PER_CLOCK-1:0] response_expected
);
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = QUADS_PER_CLOCK;
  localparam QUAD_COORD_W = $clog2(TILE_SIZE / 2);

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !zs_ord_ready && shreq_valid == 0 && shrsp_ready == 0 &&
    ord_ret_valid == 0 && ord_drop_valid == 0 && !ord_fault_valid);

  // handshakes
  a_input_hold :
  assert property (p_hold(
      zs_ord_valid, zs_ord_ready, {zs_ord_kind, zs_ord_quad_valid, zs_ord_quad_x, zs_ord_coverage}
  ));

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_request_hold :
    assert property (p_hold(
        shreq_valid[l],
        shreq_ready[l],
        {
          shreq_tag[l*9+:9], shreq_x[l*11+:11], shreq_y[l*11+:11], shreq_coverage[l*16+:16]
        }
    ));
    a_retire_hold :
    assert property (p_hold(
        ord_ret_valid[l],
        zs_ret_ready[l],
        {
          ord_ret_set[l],
          ord_ret_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W],
          ord_ret_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
          ord_ret_coverage[l*16+:16]
        }
    ));

    // the tag bank is the quad column, so lane, bank and column agree
    if (LANES > 1) begin : g_pair
      a_request_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        shreq_valid[l] |-> shreq_tag[l*9] == l && shreq_x[l*11+1] == l);
      a_retire_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
        ord_ret_valid[l] |-> ord_ret_quad_x[l*QUAD_COORD_W] == l);
    end
  end

  // the ready promised a tag and room a clock ahead
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_issue & ~lane_room) == 0);
  a_issue_tag :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_valid & ~alloc_valid) == 0);

  // one context write, one response and one retire per bank and clock
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_one_issue :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        lane_issue & (b ? lane_bank : ~lane_bank)
    ) <= 1);
    a_issue_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[b] == |(lane_issue & (b ? lane_bank : ~lane_bank)));
    a_one_response :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        queue_pop[b*LANES+:LANES]
    ) <= 1 && (|queue_pop[b*LANES+:LANES]) == rsp_valid[b]);
    a_fault_room :
    assert property (@(posedge clk) disable iff (!rst_n) fault_push[b] |-> fault_push_ready[b]);
    a_retire_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid[b] |-> !retire_out_valid[b] || retire_out_ready[b]);
    a_retire_offer :
    assert property (@(posedge clk) disable iff (!rst_n) retire_s1_valid[b] |-> retire_out_valid[b]);
    a_retire_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      retire_out_valid[b] && !retire_out_ready[b] |=> retire_out_valid[b] && !retire_s1_valid[b]);
  end

  // fault codes of this unit
  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    ord_fault_valid |-> ord_fault_code == 8'd9 || ord_fault_code == 8'd11);

  // tags at the shader as the interface defines them: outstanding from the
  // clock after the request is taken until the first taken response, with
  // lane 0 first when two responses with one tag are taken in a clock
  logic [511:0] outstanding;
  logic [511:0] outstanding_after;
  logic [LANES-1:0] verdict;

  always_comb begin
    outstanding_after = outstanding;
    for (int l = 0; l < LANES; l++) begin
      verdict[l] = outstanding_after[shrsp_tag[l*9+:9]];
      if (shrsp_valid[l] && shrsp_ready[l]) outstanding_after[shrsp_tag[l*9+:9]] = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      if (shreq_valid[l] && shreq_ready[l]) outstanding_after[shreq_tag[l*9+:9]] = 1'b1;
    end
  end

  // every response takes the verdict of the clock it was taken in, and a
  // refused one is pushed as a fault in the clock after its bank pops it
  bit verdicts[LANES][2][$];
  logic [1:0] fault_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      fault_due   <= '0;
      for (int l = 0; l < LANES; l++) begin
        verdicts[l][0].delete();
        verdicts[l][1].delete();
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (shreq_valid[l] && shreq_ready[l]) begin
          a_request_free : assert (!outstanding[shreq_tag[l*9+:9]]);
        end
        if (shrsp_valid[l] && shrsp_ready[l]) begin
          a_response_judged : assert (response_expected[l] == verdict[l]);
        end
      end
      for (int b = 0; b < 2; b++) begin
        a_response_verdict : assert (fault_push[b] == fault_due[b]);
        fault_due[b] <= 1'b0;
        for (int l = 0; l < LANES; l++) begin
          if (queue_pop[b*LANES+l]) begin
            a_response_known : assert (verdicts[l][b].size() != 0);
            if (verdicts[l][b].size() != 0) fault_due[b] <= !verdicts[l][b].pop_front();
          end
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (shrsp_valid[l] && shrsp_ready[l]) verdicts[l][shrsp_tag[l*9]].push_back(verdict[l]);
      end
      outstanding <= outstanding_after;
    end
  end

  // outside an abort only new quads or a refused response end quiet, so a
  // response that only frees the tag of a quad given up at the time limit
  // never makes the block busy
  a_quiet_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    ord_quiet && !fe_abort && !zs_ord_valid && (shrsp_valid & shrsp_ready & ~verdict) == 0 |=>
        ord_quiet || fe_abort);

  // quiet means nothing leaves
  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ord_quiet |-> shreq_valid == 0 && ord_ret_valid == 0 && retire_valid == 0);

endmodule

bind chd_order chd_order_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_order_checker (.*);
