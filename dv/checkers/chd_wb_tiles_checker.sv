/* verilator lint_off UNUSEDPARAM */
module chd_wb_tiles_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic begin_token,
    input logic [1:0] begin_index,
    input logic [3:0] live,
    input logic check_push_ready,
    input logic tile_complete_go,
    input logic copy_passed,
    input logic [2:0] order_in,
    input logic [2:0] order_copy,
    input logic [2:0] order_out,
    input logic rast_tile_done_valid,
    input logic rast_tile_done_set
);
  /* verilator lint_on UNUSEDPARAM */

  // rast keeps to its credits: a tile never lands in a slot still in use
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) begin_token |-> !live[begin_index]);
  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n) begin_token |-> check_push_ready);

  // tiles are copied and completed in the order they began, and the copy
  // never falls behind the completion; the pointers hold random values until
  // the first reset
  bit reset_done;
  initial reset_done = 1'b0;
  always @(negedge rst_n) reset_done <= 1'b1;

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
    (order_in - order_out) <= 3'd4);
  a_copy_between :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
    (order_copy - order_out) <= (order_in - order_out));
  a_complete_copied :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) tile_complete_go |->
    order_copy != order_out || copy_passed);

  // rast may pass tiles of a set before wb begins them; the 4-bit tile
  // sequence numbers stay unambiguous while it is fewer than 12 ahead
  int rast_ahead[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rast_ahead[0] <= 0;
      rast_ahead[1] <= 0;
    end else if (fe_abort) begin
      rast_ahead[0] <= 0;
      rast_ahead[1] <= 0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        rast_ahead[s] <= rast_ahead[s] + int'(rast_tile_done_valid && int'(rast_tile_done_set) == s) -
            int'(begin_token && int'(begin_index[1]) == s);
      end
    end
  end

  a_rast_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) rast_ahead[0] < 12 && rast_ahead[1] < 12);
  c_rast_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) rast_ahead[0] >= 3);

  c_complete :
  cover property (@(posedge clk) disable iff (!rst_n) tile_complete_go);

endmodule

bind chd_wb_tiles chd_wb_tiles_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_tiles_checker (.*);
