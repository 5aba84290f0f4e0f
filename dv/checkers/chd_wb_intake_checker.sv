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
    input logic walk_wb_tile_set,
    input logic next_set,
    input logic check_push_ready
);
  /* verilator lint_on UNUSEDPARAM */

  // a tile is taken only into a free slot, and the check queue has room
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> !live[take_index]);
  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> check_push_ready);
  a_take_offer :
  assert property (@(posedge clk) disable iff (!rst_n) tile_take |-> walk_wb_tile_valid &&
    walk_wb_tile_ready);

  // the ready is formed for the set that walk opens next, so every tile
  // taken from walk must be of that set
  a_next_set :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wb_tile_valid && walk_wb_tile_ready |->
    walk_wb_tile_set == next_set);

endmodule

bind chd_wb_intake chd_wb_intake_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_intake_checker (.*);
