module chd_clip_polygon_distance_checker #(
    parameter MAX_VERTICES = 10,
    parameter SLOT_W = 4,
    parameter PLANE_W = 3,
    parameter PLANES = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               issue,
    input logic               issue_const,
    input logic [ SLOT_W-1:0] issue_index,
    input logic [PLANE_W-1:0] issue_plane,
    input logic               clear,
    input logic               done,
    input logic               done_const,
    input logic [ SLOT_W-1:0] done_index,
    input logic [PLANE_W-1:0] done_plane,
    input logic               busy
);

  // every write lands inside the band words or the distance table
  issue_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (issue_const ? issue_index < 4 : issue_index < MAX_VERTICES && issue_plane < PLANES));

  result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !done_const |-> done_index < MAX_VERTICES && done_plane < PLANES);

  // the flags are cleared only while no distance is in flight
  clear_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || flush) clear && !issue_const |-> !busy);

  cover_clear_plane :
  cover property (@(posedge clk) disable iff (!rst_n) clear && !issue_const);

endmodule

bind chd_clip_polygon_distance chd_clip_polygon_distance_checker #(
    .MAX_VERTICES(MAX_VERTICES),
    .SLOT_W      (SLOT_W),
    .PLANE_W     (PLANE_W),
    .PLANES      (PLANES)
) distance_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .issue      (issue),
    .issue_const(issue_const),
    .issue_index(issue_index),
    .issue_plane(issue_plane),
    .clear      (clear),
    .done       (done),
    .done_const (done_const),
    .done_index (done_index),
    .done_plane (done_plane),
    .busy       (busy)
);
