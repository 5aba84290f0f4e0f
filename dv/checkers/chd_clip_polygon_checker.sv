module chd_clip_polygon_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         in_valid,
    input logic         in_ready,
    input logic         in_clip,
    input logic         out_valid,
    input logic         out_ready,
    input logic [456:0] out_data,
    input logic [  1:0] out_kind,
    input logic         busy,
    input logic         segment,
    input logic [  2:0] state,
    input logic [  3:0] count,
    input logic [  3:0] next_count,
    input logic [  3:0] running_slot,
    input logic         issue_done,
    input logic         edge_issue,
    input logic         emit_valid,
    input logic [  3:0] fan_index,
    input logic         distance_issue,
    input logic         edge_diff_reading
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [3:0] MAX_VERTICES = 4'd10;
  localparam int WEIGHTS_W = 6 * SRC_WEIGHT_W;
  localparam logic [2:0] ST_EDGE = 3'd4;
  localparam logic [2:0] ST_EMIT = 3'd6;

  wire [WEIGHTS_W-1:0] weights = out_data[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+:WEIGHTS_W];

  // the upstream pipeline holds while the clipper works
  ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !busy);

  capture_starts :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      in_valid && in_clip && in_ready |=> busy);

  // what leaves while idle is the item that arrived, never a clip item
  pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && out_valid |-> in_valid && !in_clip);

  emit_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      busy && out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_kind
  ));

  // triangles that need no clipping keep the unit weights of their corners
  untouched_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy && out_valid && out_kind == 2'd0 && out_data[STOK_KIND_LSB+:2] == STOK_TRI &&
      !out_data[STOK_NO_CULL] |->
      weights[0+:SRC_WEIGHT_W] == 0 && weights[SRC_WEIGHT_W+:SRC_WEIGHT_W] == 0 &&
      weights[2*SRC_WEIGHT_W+:SRC_WEIGHT_W] == SRC_WEIGHT_ONE &&
      weights[3*SRC_WEIGHT_W+:SRC_WEIGHT_W] == 0 && weights[4*SRC_WEIGHT_W+:SRC_WEIGHT_W] == 0 &&
      weights[5*SRC_WEIGHT_W+:SRC_WEIGHT_W] == SRC_WEIGHT_ONE);

  // the polygon and every write stay inside the ten entries
  polygon_size :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> count <= MAX_VERTICES);

  rebuilt_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_EDGE |-> next_count <= MAX_VERTICES && next_count >= 2);

  edge_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_EDGE |-> running_slot <= next_count);

  edges_fill_polygon :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_EDGE && issue_done && !segment |-> running_slot == next_count);

  no_issue_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) edge_issue |-> !issue_done);

  fan_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_EMIT && out_kind == 2'd0 |-> fan_index >= 1 && fan_index + 2 <= count);

  // the difference reads of port a and port b never meet the issue reads
  // that share those ports
  diff_reads_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_diff_reading |-> !edge_issue && !distance_issue && state == ST_EDGE);

  // an item to clip waits at the input while its corners are written
  corners_before_capture :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      in_valid && in_clip && !busy && !in_ready |=> in_valid && in_clip);

  emit_only_in_emit :
  assert property (@(posedge clk) disable iff (!rst_n) emit_valid |-> state == ST_EMIT);

  // a clipped primitive finishes within a bound that covers seven planes of
  // ten vertices and the projection, counted again after output backpressure
  logic [11:0] busy_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_cycles <= '0;
    else if (!busy || (out_valid && !out_ready)) busy_cycles <= '0;
    else if (busy_cycles != 12'hFFF) busy_cycles <= busy_cycles + 12'd1;
  end

  clip_progress :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles < 12'd1024);

  cover_clip :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_clip && in_ready);
  cover_fan :
  cover property (@(posedge clk) disable iff (!rst_n)
      busy && out_valid && out_ready && fan_index >= 3);
  // a search of random triangles reached nine vertices at most, against the bound of ten
  cover_largest :
  cover property (@(posedge clk) disable iff (!rst_n) busy && count >= 4'd9);
  cover_segment :
  cover property (@(posedge clk) disable iff (!rst_n) busy && out_valid && out_kind == 2'd1);

endmodule

bind chd_clip_polygon chd_clip_polygon_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) polygon_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .in_valid         (in_valid),
    .in_ready         (in_ready),
    .in_clip          (in_clip),
    .out_valid        (out_valid),
    .out_ready        (out_ready),
    .out_data         (out_data),
    .out_kind         (out_kind),
    .busy             (busy),
    .segment          (segment),
    .state            (state),
    .count            (count),
    .next_count       (next_count),
    .running_slot     (running_slot),
    .issue_done       (issue_done),
    .edge_issue       (edge_issue),
    .emit_valid       (emit_valid),
    .fan_index        (fan_index),
    .distance_issue   (distance_issue),
    .edge_diff_reading(edge_diff_reading)
);
