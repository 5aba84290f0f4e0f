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
    input logic prep_fire,
    input logic prep_is_load,
    input logic store_fire,
    input logic [$clog2(TILE_SIZE/8)*2:0] prep_sb,
    input logic [$clog2(TILE_SIZE/8)*2:0] store_sb,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] zs_idle_q,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] blend_idle_q,
    input logic tile_complete_go,
    input logic load_valid,
    input logic load_ready,
    input logic store_valid,
    input logic store_ready
);
  /* verilator lint_on UNUSEDPARAM */

  // rast keeps to its credits: a tile never lands in a slot still in use
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) begin_token |-> !live[begin_index]);
  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n) begin_token |-> check_push_ready);

  // blocks are prepared and stored only with no quad inside
  a_prep_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prep_fire |-> zs_idle_q[prep_sb] &&
    blend_idle_q[prep_sb]);
  a_store_idle :
  assert property (@(posedge clk) disable iff (!rst_n) store_fire |-> zs_idle_q[store_sb] &&
    blend_idle_q[store_sb]);
  // an abort prepares no block
  a_no_prep_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) prep_fire |-> !fe_abort && !(prep_is_load && fe_abort));

  // job registers hold until taken
  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) load_valid && !load_ready |=>
    load_valid);
  a_store_hold :
  assert property (@(posedge clk) disable iff (!rst_n) store_valid && !store_ready |=> store_valid);

  c_complete :
  cover property (@(posedge clk) disable iff (!rst_n) tile_complete_go);

endmodule

bind chd_wb_tiles chd_wb_tiles_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_tiles_checker (.*);
