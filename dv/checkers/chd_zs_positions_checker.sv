/* verilator lint_off UNUSEDPARAM */
module chd_zs_positions_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [QUADS_PER_CLOCK*(1+2*$clog2(TILE_SIZE/2))-1:0] early_pos,
    input logic [QUADS_PER_CLOCK*4-1:0] early_count,
    input logic [QUADS_PER_CLOCK-1:0] late_inc,
    input logic [QUADS_PER_CLOCK*(1+2*$clog2(TILE_SIZE/2))-1:0] retire_pos,
    input logic [QUADS_PER_CLOCK-1:0] late_dec,
    input logic [3:0] late_count[2*(TILE_SIZE/2)*(TILE_SIZE/2)]
);
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = QUADS_PER_CLOCK;
  localparam POS_W = 1 + 2 * $clog2(TILE_SIZE / 2);

  // late counts never wrap
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_late_inc :
    assert property (@(posedge clk) disable iff (!rst_n)
      late_inc[l] |-> late_count[early_pos[l*POS_W+:POS_W]] != 4'hF);
    a_late_dec :
    assert property (@(posedge clk) disable iff (!rst_n)
      late_dec[l] |-> late_count[retire_pos[l*POS_W+:POS_W]] != 0);

    // the early stage's count is the table's entry at its position
    a_early_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      early_count[l*4+:4] == late_count[early_pos[l*POS_W+:POS_W]]);
  end

endmodule

bind chd_zs_positions chd_zs_positions_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_positions_checker (.*);
