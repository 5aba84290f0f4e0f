module chd_rast_block_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           flush,
    input logic                                           in_valid,
    input logic                                           in_ready,
    input logic [                                    1:0] in_kind,
    input logic                                           out_valid,
    input logic                                           out_ready,
    input logic [                                    1:0] out_kind,
    input logic                                           out_last,
    input logic                                           out_null,
    input logic [                                  137:0] out_n,
    input logic                                           emit_fire,
    input logic                                           visit_s4,
    input logic                                           prim_s4,
    input logic                                           done_s4,
    input logic                                           widen_s4,
    input logic [      2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] block_ready,
    input logic [  $clog2((TILE_SIZE/8)*(TILE_SIZE/8)):0] slot_s4,
    input logic                                           tested_s4,
    input logic                                           hiz_s4,
    input logic [                                    2:0] func_s4,
    input logic [                                   23:0] p_min_s4,
    input logic [                                   23:0] p_max_s4,
    input logic                                           bound_ready_s4,
    input logic [                                   23:0] bound_min_s4,
    input logic [                                   23:0] bound_max_s4,
    input logic                                           rast_widen_valid,
    input logic                                           rast_widen_set,
    input logic [$clog2((TILE_SIZE/8)*(TILE_SIZE/8))-1:0] rast_widen_block,
    input logic [                                   23:0] rast_widen_min,
    input logic [                                   23:0] rast_widen_max,
    input logic                                           rast_tile_done_valid,
    input logic                                           rast_tile_done_set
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

  // Shadow bounds: the union of every widening sent for a block since its
  // set last ended a tile. The next tile's blocks are cleared before they
  // are ready, so only widenings sent after that count.
  localparam SLOTS = 2 * PIXEL_BLOCKS;
  localparam PENDING = 3;

  logic [SLOTS-1:0] shadow_any;
  logic [DEPTH_W-1:0] shadow_min[SLOTS];
  logic [DEPTH_W-1:0] shadow_max[SLOTS];
  logic [PENDING-1:1] sent_valid;
  logic [PIXEL_BLOCK_W:0] sent_slot[PENDING];
  logic [DEPTH_W-1:0] sent_min[PENDING];
  logic [DEPTH_W-1:0] sent_max[PENDING];

  // entry 0 is the widening in the output register, the others its predecessors
  logic [PENDING-1:0] held_valid;
  logic [PIXEL_BLOCK_W:0] widen_slot;
  logic [PIXEL_BLOCK_W:0] held_slot[PENDING];
  logic [DEPTH_W-1:0] held_min[PENDING];
  logic [DEPTH_W-1:0] held_max[PENDING];

  always_comb begin
    widen_slot   = {rast_widen_set, rast_widen_block};
    held_slot[0] = widen_slot;
    held_min[0]  = rast_widen_min;
    held_max[0]  = rast_widen_max;
    for (int k = 1; k < PENDING; k++) begin
      held_slot[k] = sent_slot[k];
      held_min[k]  = sent_min[k];
      held_max[k]  = sent_max[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_any <= '0;
      sent_valid <= '0;
    end else begin
      for (int k = 1; k < PENDING; k++) sent_valid[k] <= held_valid[k-1];
      if (flush) begin
        shadow_any <= '0;
      end else if (rast_tile_done_valid) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (k / PIXEL_BLOCKS == int'(rast_tile_done_set)) shadow_any[k] <= 1'b0;
        end
      end else if (rast_widen_valid) begin
        shadow_any[widen_slot] <= 1'b1;
        shadow_min[widen_slot] <= shadow_any[widen_slot] && shadow_min[widen_slot] < rast_widen_min ?
            shadow_min[widen_slot] : rast_widen_min;
        shadow_max[widen_slot] <= shadow_any[widen_slot] && shadow_max[widen_slot] > rast_widen_max ?
            shadow_max[widen_slot] : rast_widen_max;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 1; k < PENDING; k++) begin
      sent_slot[k] <= held_slot[k-1];
      sent_min[k]  <= held_min[k-1];
      sent_max[k]  <= held_max[k-1];
    end
  end

  // what the shadow holds for the block in stage 4, and the range the test
  // may use: the registered bounds with the widenings of the last three clocks
  logic now_any;
  logic [DEPTH_W-1:0] now_min;
  logic [DEPTH_W-1:0] now_max;
  logic [DEPTH_W-1:0] used_min;
  logic [DEPTH_W-1:0] used_max;

  always_comb begin
    held_valid = {sent_valid, rast_widen_valid};
    now_any = shadow_any[slot_s4];
    now_min = shadow_min[slot_s4];
    now_max = shadow_max[slot_s4];
    if (rast_widen_valid && widen_slot == slot_s4) begin
      now_min = now_any && now_min < rast_widen_min ? now_min : rast_widen_min;
      now_max = now_any && now_max > rast_widen_max ? now_max : rast_widen_max;
      now_any = 1'b1;
    end
    used_min = bound_min_s4;
    used_max = bound_max_s4;
    for (int k = 0; k < PENDING; k++) begin
      if (held_valid[k] && held_slot[k] == slot_s4) begin
        if (held_min[k] < used_min) used_min = held_min[k];
        if (held_max[k] > used_max) used_max = held_max[k];
      end
    end
  end

  function automatic logic fails_against(
      input logic [2:0] func, input logic [DEPTH_W-1:0] p_min, input logic [DEPTH_W-1:0] p_max,
      input logic [DEPTH_W-1:0] b_min, input logic [DEPTH_W-1:0] b_max);
    case (func)
      CMP_NEVER: return 1'b1;
      CMP_LESS: return p_min >= b_max;
      CMP_EQUAL: return p_max < b_min || p_min > b_max;
      CMP_LEQUAL: return p_min > b_max;
      CMP_GREATER: return p_max <= b_min;
      CMP_NOTEQUAL: return p_min == p_max && b_min == b_max && p_min == b_min;
      CMP_GEQUAL: return p_max < b_min;
      default: return 1'b0;
    endcase
  endfunction

  wire bounds_used = done_s4 && tested_s4 && bound_ready_s4;
  wire depth_tested = bounds_used && hiz_s4;

  // the bounds a block is tested against hold every widening sent for it
  a_bounds_hold_widenings :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    bounds_used && now_any |-> used_min <= now_min && used_max >= now_max);

  // a block is dropped only where it fails against those widenings as well
  a_reject_holds :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    depth_tested && !visit_s4 |-> !now_any || fails_against(
      func_s4, p_min_s4, p_max_s4, now_min, now_max
  ));

  // a block is dropped only where it fails against the bounds and pending widenings
  a_reject_used :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    depth_tested && !visit_s4 |-> fails_against(
      func_s4, p_min_s4, p_max_s4, used_min, used_max
  ));

  // a block whose ready bit has just risen is emitted without the depth test
  a_fresh_block_visited :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    done_s4 && tested_s4 && !bound_ready_s4 |-> visit_s4);

  c_reject :
  cover property (@(posedge clk) disable iff (!rst_n) done_s4 && prim_s4 && !visit_s4);

endmodule

bind chd_rast_block chd_rast_block_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_rast_block_checker (.*);
