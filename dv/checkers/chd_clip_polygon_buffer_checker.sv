module chd_clip_polygon_buffer_checker #(
    parameter SLOT_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              corner_pending,
    input logic [       1:0] corner_pending_index,
    input logic              copy_pending,
    input logic [SLOT_W-1:0] copy_pending_slot,
    input logic              edge_write,
    input logic [SLOT_W-1:0] edge_done_slot
);

  localparam logic [SLOT_W-1:0] MAX_VERTICES = 10;

  // one write a clock, inside the ten entries of a bank
  one_buffer_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {corner_pending, copy_pending, edge_write}
  ));

  corner_slots :
  assert property (@(posedge clk) disable iff (!rst_n) corner_pending |-> corner_pending_index <= 2'd2);

  copy_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_pending |-> copy_pending_slot < MAX_VERTICES);

  edge_slots :
  assert property (@(posedge clk) disable iff (!rst_n) edge_write |-> edge_done_slot < MAX_VERTICES);

endmodule

bind chd_clip_polygon_buffer chd_clip_polygon_buffer_checker #(
    .SLOT_W(SLOT_W)
) buffer_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .corner_pending      (corner_pending),
    .corner_pending_index(corner_pending_index),
    .copy_pending        (copy_pending),
    .copy_pending_slot   (copy_pending_slot),
    .edge_write          (edge_write),
    .edge_done_slot      (edge_done_slot)
);
