module chd_pfetch_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pfetch_abort,
    input logic                              walk_tok_valid,
    input logic                              walk_tok_ready,
    input logic                              walk_fine_valid,
    input logic                              walk_fine_ready,
    input logic                              pfetch_fine_valid,
    input logic                              pfetch_fine_ready,
    input logic [                      63:0] pfetch_fine_word,
    input logic                              pfetch_arvalid,
    input logic                              pfetch_arready,
    input logic [                      31:0] pfetch_araddr,
    input logic [                       7:0] pfetch_arlen,
    input logic                              pfetch_rvalid,
    input logic                              pfetch_rready,
    input logic                              pfetch_rlast,
    input logic                              pfetch_tok_valid,
    input logic                              pfetch_tok_ready,
    input logic [                       1:0] pfetch_tok_kind,
    input logic [    $clog2(PASS_PRIMS)-1:0] pfetch_tok_prim,
    input logic [                     255:0] pfetch_tok_record,
    input logic [                     191:0] pfetch_tok_state,
    input logic [$clog2(2048/TILE_SIZE)-1:0] pfetch_tok_tile_x,
    input logic [$clog2(2048/TILE_SIZE)-1:0] pfetch_tok_tile_y,
    input logic                              pfetch_tok_set,
    input logic                              pfetch_fault_valid,
    input logic [                       7:0] pfetch_fault_code,
    input logic                              pfetch_quiet,
    input logic [                       5:0] source_level,
    input logic [                       3:0] fine_count,
    input logic                              r_valid,
    input logic                              source_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n || pfetch_abort) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(walk_tok_valid && walk_tok_ready) &&
      !(walk_fine_valid && walk_fine_ready) &&
      !pfetch_fine_valid && !pfetch_arvalid && !pfetch_rready && !pfetch_tok_valid);
  a_rready_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !pfetch_rready);

  // handshakes; the address channel holds even through an abort
  a_fine_hold :
  assert property (p_hold(pfetch_fine_valid, pfetch_fine_ready, pfetch_fine_word));
  a_tok_hold :
  assert property (p_hold(
      pfetch_tok_valid,
      pfetch_tok_ready,
      {
        pfetch_tok_kind,
        pfetch_tok_prim,
        pfetch_tok_record,
        pfetch_tok_state,
        pfetch_tok_tile_x,
        pfetch_tok_tile_y,
        pfetch_tok_set
      }
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pfetch_arvalid && !pfetch_arready |=> pfetch_arvalid && $stable(
      pfetch_araddr
  ));

  // single-beat aligned reads, at most 32 outstanding, each response expected
  a_ar_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    pfetch_arvalid |-> pfetch_arlen == 8'd0 && pfetch_araddr[4:0] == 5'd0);
  a_r_single :
  assert property (@(posedge clk) disable iff (!rst_n) pfetch_rvalid |-> pfetch_rlast);
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) source_level <= 32);
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> source_valid);
  a_fine_space :
  assert property (@(posedge clk) disable iff (!rst_n) fine_count <= 8);

  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    pfetch_fault_valid |-> pfetch_fault_code == FAULT_BE_BUS);
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    pfetch_quiet |-> !pfetch_arvalid && !pfetch_tok_valid && source_level == 0);

  // tokens in tile order, ids ascending inside a tile
  logic in_tile;
  logic have_id;
  logic [PRIM_ID_W-1:0] last_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile <= 1'b0;
      have_id <= 1'b0;
    end else if (pfetch_abort) begin
      in_tile <= 1'b0;
      have_id <= 1'b0;
    end else if (pfetch_tok_valid && pfetch_tok_ready) begin
      case (pfetch_tok_kind)
        TTOK_TILE_BEGIN: begin
          a_begin_closed : assert (!in_tile);
          in_tile <= 1'b1;
          have_id <= 1'b0;
        end
        TTOK_PRIM: begin
          a_prim_in_tile : assert (in_tile);
          a_ascending : assert (!have_id || pfetch_tok_prim > last_id);
          have_id <= 1'b1;
          last_id <= pfetch_tok_prim;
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

endmodule

bind chd_pfetch chd_pfetch_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_pfetch_checker (.*);
