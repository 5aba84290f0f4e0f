/* verilator lint_off UNUSEDPARAM */
module chd_wb_intake_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic tile_take,
    input logic [1:0] take_index,
    input logic [3:0] live,
    input logic walk_wb_tile_valid,
    input logic walk_wb_tile_ready,
    input logic fe_abort,
    input logic held_valid,
    input logic check_push_ready
);
  /* verilator lint_on UNUSEDPARAM */

  // a tile is taken only into a free slot, and the check queue has room
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> !live[take_index]);
  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> check_push_ready);

  // walk's tile is taken only with the hold register empty, the slot takes
  // the held tile or else walk's, and a held tile leaves the register only
  // into a slot or in an abort
  a_ready_empty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wb_tile_ready |-> !held_valid);
  a_take_head :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> held_valid ||
    walk_wb_tile_valid && walk_wb_tile_ready);
  a_held_kept :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid && !tile_take && !fe_abort |=>
    held_valid);

endmodule

bind chd_wb_intake chd_wb_intake_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_intake_checker (.*);
