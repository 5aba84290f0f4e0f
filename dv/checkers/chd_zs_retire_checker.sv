/* verilator lint_off UNUSEDPARAM */
module chd_zs_retire_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [QUADS_PER_CLOCK-1:0] zs_ret_ready,
    input logic [QUADS_PER_CLOCK-1:0] r_valid,
    input logic [QUADS_PER_CLOCK-1:0] fire,
    input logic [QUADS_PER_CLOCK-1:0] room,
    input logic [3:0] wb_read_claim,
    input logic [3:0] ram_use
);
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = QUADS_PER_CLOCK;

  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> zs_ret_ready == 0);

  // a retire test never meets a copy read on its tile RAM
  a_copy_first :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_use & wb_read_claim) == 0);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    // a quad is taken only into an empty stage or one that passes its quad on
    a_ready_free :
    assert property (@(posedge clk) disable iff (!rst_n) zs_ret_ready[l] && r_valid[l] |-> fire[l]);
    a_fire_room :
    assert property (@(posedge clk) disable iff (!rst_n) fire[l] |-> r_valid[l] && room[l]);
  end

endmodule

bind chd_zs_retire chd_zs_retire_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_retire_checker (.*);
