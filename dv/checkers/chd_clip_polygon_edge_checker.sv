module chd_clip_polygon_edge_checker #(
    parameter SLOT_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              issue,
    input logic              issue_crossing,
    input logic [SLOT_W-1:0] issue_first,
    input logic [SLOT_W-1:0] issue_second,
    input logic [SLOT_W-1:0] issue_slot,
    input logic              done,
    input logic [SLOT_W-1:0] done_slot,
    input logic              q_issue,
    input logic              diff_reading
);

  localparam logic [SLOT_W-1:0] MAX_VERTICES = 10;

  // an edge joins two different vertices of the source bank
  edge_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_crossing |->
      issue_first < MAX_VERTICES && issue_second < MAX_VERTICES && issue_first != issue_second);

  intersection_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_crossing |-> issue_slot < MAX_VERTICES);

  // the interpolation takes two clocks, so crossing edges are never back to back
  crossing_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && issue_crossing |=> !(issue && issue_crossing));

  // the denominator borrows the third difference adder, which must be free
  q_adder_free :
  assert property (@(posedge clk) disable iff (!rst_n) q_issue |-> !diff_reading && !$past(
      diff_reading
  ));

  result_slot :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_slot < MAX_VERTICES);

  cover_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) issue && issue_crossing);

endmodule

bind chd_clip_polygon_edge chd_clip_polygon_edge_checker #(
    .SLOT_W(SLOT_W)
) edge_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .issue         (issue),
    .issue_crossing(issue_crossing),
    .issue_first   (issue_first),
    .issue_second  (issue_second),
    .issue_slot    (issue_slot),
    .done          (done),
    .done_slot     (done_slot),
    .q_issue       (s2_valid),
    .diff_reading  (diff_reading)
);
