module chd_rast_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           rast_abort,
    input logic                                           abort_q,
    input logic                                           pfetch_tok_valid,
    input logic                                           pfetch_tok_ready,
    input logic                                           rast_valid,
    input logic                                           rast_ready,
    input logic [                                    1:0] rast_kind,
    input logic                                           rast_set,
    input logic [             $clog2(2048/TILE_SIZE)-1:0] rast_tile_x,
    input logic [             $clog2(2048/TILE_SIZE)-1:0] rast_tile_y,
    input logic [                    QUADS_PER_CLOCK-1:0] rast_quad_valid,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] rast_quad_x,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] rast_quad_y,
    input logic [                 QUADS_PER_CLOCK*16-1:0] rast_coverage,
    input logic [                QUADS_PER_CLOCK*384-1:0] rast_depth,
    input logic [                QUADS_PER_CLOCK*256-1:0] rast_bary,
    input logic [                 $clog2(PASS_PRIMS)-1:0] rast_prim,
    input logic                                           rast_widen_valid,
    input logic [                                   23:0] rast_widen_min,
    input logic [                                   23:0] rast_widen_max,
    input logic                                           rast_tile_done_valid,
    input logic                                           rast_quiet,
    input logic                                           prim_push_q,
    input logic                                           prim_push_ready,
    input logic                                           setup_valid,
    input logic                                           setup_ready,
    input logic [                                    1:0] setup_kind,
    input logic [                 $clog2(PASS_PRIMS)-1:0] setup_prim,
    input logic                                           prim_head_valid,
    input logic                                           prim_pop,
    input logic [                 $clog2(PASS_PRIMS)-1:0] prim_id
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(pfetch_tok_valid && pfetch_tok_ready) && !rast_valid &&
      !rast_widen_valid && !rast_tile_done_valid);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || rast_abort)
    rast_valid && !rast_ready |=> rast_valid && $stable(
      rast_kind
  ) && $stable(
      rast_set
  ) && $stable(
      rast_tile_x
  ) && $stable(
      rast_tile_y
  ) && $stable(
      rast_quad_valid
  ) && $stable(
      rast_quad_x
  ) && $stable(
      rast_quad_y
  ) && $stable(
      rast_coverage
  ) && $stable(
      rast_depth
  ) && $stable(
      rast_bary
  ) && $stable(
      rast_prim
  ));

  a_widen_range :
  assert property (@(posedge clk) disable iff (!rst_n) rast_widen_valid |-> rast_widen_min <= rast_widen_max);

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rast_quiet |-> !rast_valid);

  // nothing leaves for zs while the abort runs, nor for zs and wb from its
  // second clock on, while the registered flush clears the stages
  a_abort_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rast_abort || abort_q |-> !rast_valid);
  a_abort_no_widen :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rast_abort) |-> !rast_widen_valid && !rast_tile_done_valid);

  // the flush outlasts the abort by a clock, so rast must be empty when the abort ends
  a_abort_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(rast_abort) |-> rast_quiet);

  // the registered push of the primitive queue finds room
  a_prim_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) prim_push_q |-> prim_push_ready);

  // each primitive that setup hands on is popped from the primitive queue
  // exactly once and in order. A primitive is recorded when its last block
  // takes the setup output, which is always before the quad stage pops it.
  logic [PRIM_ID_W-1:0] setup_prims[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_prims.delete();
    end else if (rast_abort || abort_q) begin
      setup_prims.delete();
    end else begin
      if (prim_head_valid && prim_pop) begin
        a_prim_pop_known : assert (setup_prims.size() != 0);
        a_prim_pop_id : assert (setup_prims.size() == 0 || prim_id == setup_prims[0]);
        if (setup_prims.size() != 0) setup_prims.pop_front();
      end
      if (setup_valid && setup_ready && setup_kind == TTOK_PRIM) begin
        setup_prims.push_back(setup_prim);
      end
      if (rast_quiet) begin
        a_quiet_prims : assert (setup_prims.size() == 0);
      end
    end
  end

  // quads only on primitive beats, covered, lane l in quad columns of parity l
  generate
    for (genvar l = 0; l < QUADS_PER_CLOCK; l++) begin : g_lane
      a_lane_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
        rast_valid && rast_quad_valid[l] |-> rast_kind == TTOK_PRIM);
      a_lane_covered :
      assert property (@(posedge clk) disable iff (!rst_n)
        rast_valid && rast_quad_valid[l] |-> rast_coverage[l*16+:16] != 16'd0);
      if (QUADS_PER_CLOCK > 1) begin : g_parity
        a_lane_parity :
        assert property (@(posedge clk) disable iff (!rst_n)
          rast_valid && rast_quad_valid[l] |-> rast_quad_x[l*QUAD_COORD_W] == l[0]);
      end
      if (SAMPLES == 1) begin : g_one_sample
        a_one_sample_bits :
        assert property (@(posedge clk) disable iff (!rst_n)
          rast_valid && rast_quad_valid[l] |-> (rast_coverage[l*16+:16] & 16'hEEEE) == 16'd0);
      end
    end
  endgenerate

  a_prim_has_quad :
  assert property (@(posedge clk) disable iff (!rst_n)
    rast_valid && rast_kind == TTOK_PRIM |-> rast_quad_valid != '0);

  // beats in tile order; a tile's primitives leave in ascending order
  logic in_tile;
  logic have_prim;
  logic [PRIM_ID_W-1:0] last_prim;
  logic open_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile   <= 1'b0;
      have_prim <= 1'b0;
    end else if (rast_abort || abort_q) begin
      in_tile   <= 1'b0;
      have_prim <= 1'b0;
    end else if (rast_valid && rast_ready) begin
      case (rast_kind)
        TTOK_TILE_BEGIN: begin
          a_begin_closed : assert (!in_tile);
          in_tile   <= 1'b1;
          have_prim <= 1'b0;
          open_set  <= rast_set;
        end
        TTOK_PRIM: begin
          a_prim_in_tile : assert (in_tile);
          a_prim_set : assert (rast_set == open_set);
          a_prim_order : assert (!have_prim || rast_prim >= last_prim);
          have_prim <= 1'b1;
          last_prim <= rast_prim;
        end
        TTOK_TILE_END: begin
          a_end_open : assert (in_tile);
          in_tile <= 1'b0;
        end
        default: begin
          a_kind_known : assert (1'b0);
        end
      endcase
    end
  end

  c_two_quads :
  cover property (@(posedge clk) disable iff (!rst_n)
    rast_valid && rast_ready && rast_quad_valid == '1 && QUADS_PER_CLOCK > 1);

endmodule

bind chd_rast chd_rast_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_rast_checker (.*);
