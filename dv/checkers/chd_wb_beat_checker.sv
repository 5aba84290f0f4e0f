module chd_wb_beat_checker #(
    parameter STAGES = 11
) (
    input logic clk,
    input logic rst_n,
    input logic pick_valid,
    input logic side_push_ready,
    input logic side_valid,
    input logic [STAGES-1:0] stage_valid,
    input logic beat_quiet
);

  // the side queue takes every beat and has its head ready when the beat leaves
  a_side_push :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> side_push_ready);
  a_side_head :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[STAGES-1] |-> side_valid);

  // quiet only with the queue empty
  a_side_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) beat_quiet |-> !side_valid);

endmodule

bind chd_wb_beat chd_wb_beat_checker #(.STAGES(STAGES)) u_chd_wb_beat_checker (.*);
