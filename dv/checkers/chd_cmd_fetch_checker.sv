module chd_cmd_fetch_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       beat_push,
    input logic       beat_push_ready,
    input logic       cmd_rvalid,
    input logic       cmd_rready,
    input logic       burst_head_valid,
    input logic [2:0] beat_level,
    input logic [2:0] live_beats,
    input logic [2:0] dead_bursts,
    input logic [2:0] burst_level,
    input logic       fetch_stopped,
    input logic       cmd_arvalid
);

  localparam int BEAT_DEPTH = 4;

  // the credit count keeps room for every live beat
  beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_push_ready);
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, beat_level} + {1'b0, live_beats}) <= 4'(BEAT_DEPTH));

  // every response belongs to a recorded burst, and dead bursts are the oldest
  response_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_rvalid && cmd_rready |-> burst_head_valid);
  dead_within_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) dead_bursts <= burst_level);

  cover_partial_stop :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fetch_stopped));
  cover_dead_response :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_rvalid && cmd_rready && dead_bursts != 0);
  cover_issue :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(cmd_arvalid));

endmodule

bind chd_cmd_fetch chd_cmd_fetch_checker fetch_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .beat_push       (beat_push),
    .beat_push_ready (beat_push_ready),
    .cmd_rvalid      (cmd_rvalid),
    .cmd_rready      (cmd_rready),
    .burst_head_valid(burst_head_valid),
    .beat_level      (beat_level),
    .live_beats      (live_beats),
    .dead_bursts     (dead_bursts),
    .burst_level     (burst_level),
    .fetch_stopped   (fetch_stopped),
    .cmd_arvalid     (cmd_arvalid)
);
