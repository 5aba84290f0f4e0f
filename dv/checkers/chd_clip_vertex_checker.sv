module chd_clip_vertex_checker #(
    parameter QUEUE_DEPTH  = 64,
    parameter QUEUE_ADDR_W = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  in_valid,
    input logic                  in_room,
    input logic                  clip_issue,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [QUEUE_ADDR_W:0] queued,
    input logic [QUEUE_ADDR_W:0] ready_count,
    input logic                  from_queue,
    input logic                  from_written,
    input logic                  from_last
);

  // the stream enters only with room in the queues and never beside the clipper
  admit_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_room && !clip_issue);

  queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= QUEUE_DEPTH);

  ready_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) ready_count <= queued);

  // the head comes from exactly one place, and only while an item is queued
  head_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {from_queue, from_written, from_last}
  ) && (out_valid == (from_queue || from_written || from_last)));

  head_queued :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> queued != 0);

  // an abort empties the queues
  empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> queued == 0 && !out_valid);

  cover_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queued == QUEUE_DEPTH);

  cover_pop_written :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready && from_written);

endmodule

bind chd_clip_vertex chd_clip_vertex_checker #(
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .QUEUE_ADDR_W(QUEUE_ADDR_W)
) vertex_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .in_valid    (in_valid),
    .in_room     (in_room),
    .clip_issue  (clip_issue),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .queued      (queued),
    .ready_count (ready_count),
    .from_queue  (from_queue),
    .from_written(from_written),
    .from_last   (from_last)
);
