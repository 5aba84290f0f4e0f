module chd_clip_polygon_fan_checker #(
    parameter MAX_VERTICES = 10,
    parameter SLOT_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              issue,
    input logic [SLOT_W-1:0] issue_index,
    input logic              done,
    input logic [SLOT_W-1:0] done_index,
    input logic              segment,
    input logic [SLOT_W-1:0] fan_load,
    input logic              emit_load
);

  // corners are written and read inside the ten entries
  corner_write :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_index < MAX_VERTICES);

  corner_result :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_index < MAX_VERTICES);

  fan_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_load |-> fan_load >= 1 && (segment ? fan_load < MAX_VERTICES : fan_load + 1 < MAX_VERTICES));

  // the fan is built only from finished corners
  fan_after_corners :
  assert property (@(posedge clk) disable iff (!rst_n || flush) emit_load |-> !issue);

endmodule

bind chd_clip_polygon_fan chd_clip_polygon_fan_checker #(
    .MAX_VERTICES(MAX_VERTICES),
    .SLOT_W      (SLOT_W)
) fan_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .issue      (issue),
    .issue_index(issue_index),
    .done       (done),
    .done_index (done_index),
    .segment    (segment),
    .fan_load   (fan_load),
    .emit_load  (emit_load)
);
