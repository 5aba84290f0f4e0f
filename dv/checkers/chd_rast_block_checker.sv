module chd_rast_block_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         flush,
    input logic                                         in_valid,
    input logic                                         in_ready,
    input logic [                                  1:0] in_kind,
    input logic                                         out_valid,
    input logic                                         out_ready,
    input logic [                                  1:0] out_kind,
    input logic                                         out_last,
    input logic                                         out_null,
    input logic [                                137:0] out_n,
    input logic                                         emit_fire,
    input logic                                         visit_s4,
    input logic                                         prim_s4,
    input logic                                         done_s4,
    input logic                                         widen_s4,
    input logic [    2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] block_ready,
    input logic [$clog2((TILE_SIZE/8)*(TILE_SIZE/8)):0] slot_s4,
    input logic                                         rast_widen_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // the token from setup stays while its blocks issue
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid && !in_ready |=> in_valid && $stable(
      in_kind
  ));

  // blocks to the quad stage
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_valid && !out_ready |=> out_valid && $stable(
      out_kind
  ) && $stable(
      out_last
  ) && $stable(
      out_null
  ) && $stable(
      out_n
  ));

  // no block is tested or sent before it is ready for the tile
  a_ready_before_visit :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_s4 && prim_s4 && visit_s4 |-> block_ready[slot_s4]);

  // the widening of a block leaves with the decision to visit it
  a_widen_with_visit :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rast_widen_valid |-> $past(
      done_s4 && visit_s4 && widen_s4
  ));

  c_reject :
  cover property (@(posedge clk) disable iff (!rst_n) done_s4 && prim_s4 && !visit_s4);

endmodule

bind chd_rast_block chd_rast_block_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_rast_block_checker (.*);
