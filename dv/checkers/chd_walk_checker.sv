module chd_walk_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     walk_abort,
    input logic                                     fe_pass_valid,
    input logic                                     fe_pass_ready,
    input logic                                     be_coarse_req_valid,
    input logic                                     be_coarse_req_ready,
    input logic                                     be_coarse_req_buffer,
    input logic [$clog2((2048/TILE_SIZE)**2/8)-1:0] be_coarse_req_row,
    input logic                                     fe_coarse_rsp_valid,
    input logic                                     walk_fine_valid,
    input logic                                     walk_fine_ready,
    input logic [                             31:0] walk_fine_addr,
    input logic [                              7:0] walk_fine_pass,
    input logic                                     pfetch_fine_valid,
    input logic                                     pfetch_fine_ready,
    input logic                                     walk_tok_valid,
    input logic                                     walk_tok_ready,
    input logic [                              1:0] walk_tok_kind,
    input logic [         2*$clog2(PASS_PRIMS)-1:0] walk_tok_id,
    input logic [                              1:0] walk_tok_id_valid,
    input logic [       $clog2(2048/TILE_SIZE)-1:0] walk_tok_tile_x,
    input logic [       $clog2(2048/TILE_SIZE)-1:0] walk_tok_tile_y,
    input logic                                     walk_tok_set,
    input logic [                              7:0] walk_tok_pass,
    input logic                                     walk_tok_final_tile,
    input logic                                     walk_wb_tile_valid,
    input logic                                     walk_wb_tile_ready,
    input logic                                     walk_wb_tile_set,
    input logic [       $clog2(2048/TILE_SIZE)-1:0] walk_wb_tile_x,
    input logic [       $clog2(2048/TILE_SIZE)-1:0] walk_wb_tile_y,
    input logic [                              7:0] walk_wb_tile_pass,
    input logic                                     walk_wb_tile_final,
    input logic                                     tile_push,
    input logic                                     set_next,
    input logic [       $clog2(2048/TILE_SIZE)-1:0] cur_tile_x,
    input logic [       $clog2(2048/TILE_SIZE)-1:0] cur_tile_y,
    input logic                                     walk_quiet,
    input logic [                              2:0] coarse_inflight,
    input logic [                              2:0] coarse_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n || walk_abort) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // nothing offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(fe_pass_valid && fe_pass_ready) &&
      !be_coarse_req_valid && !walk_fine_valid && !walk_tok_valid &&
      !(pfetch_fine_valid && pfetch_fine_ready) && !walk_wb_tile_valid);

  // handshakes
  a_coarse_hold :
  assert property (p_hold(
      be_coarse_req_valid, be_coarse_req_ready, {be_coarse_req_buffer, be_coarse_req_row}
  ));
  a_wb_tile_hold :
  assert property (p_hold(
      walk_wb_tile_valid,
      walk_wb_tile_ready,
      {walk_wb_tile_set, walk_wb_tile_x, walk_wb_tile_y, walk_wb_tile_pass, walk_wb_tile_final}
  ));
  a_fine_hold :
  assert property (p_hold(walk_fine_valid, walk_fine_ready, {walk_fine_addr, walk_fine_pass}));
  a_tok_hold :
  assert property (p_hold(
      walk_tok_valid,
      walk_tok_ready,
      {
        walk_tok_kind,
        walk_tok_id,
        walk_tok_id_valid,
        walk_tok_tile_x,
        walk_tok_tile_y,
        walk_tok_set,
        walk_tok_pass,
        walk_tok_final_tile
      }
  ));

  // at most four coarse rows outstanding, and no response without a request
  a_coarse_limit :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_inflight <= 4 && coarse_count <= 4);
  a_coarse_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fe_coarse_rsp_valid |-> coarse_inflight != 0);

  // fine words are aligned 64-bit words of a fine segment
  a_fine_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) walk_fine_valid |-> walk_fine_addr[2:0] == 3'd0);

  // quiet means nothing offered
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_quiet |-> !be_coarse_req_valid && !walk_fine_valid && !walk_tok_valid &&
    !walk_wb_tile_valid && coarse_inflight == 0);

  // every tile enters wb's tile queue as it opens, before its begin token
  // leaves, and in the same order
  typedef struct packed {
    logic set;
    logic [TILE_COORD_W-1:0] x;
    logic [TILE_COORD_W-1:0] y;
  } tile_t;
  tile_t opened[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || walk_abort) begin
      opened.delete();
    end else begin
      if (walk_tok_valid && walk_tok_ready && walk_tok_kind == TTOK_TILE_BEGIN) begin
        a_begin_opened : assert (opened.size() != 0);
        if (opened.size() != 0) begin
          a_begin_as_opened :
          assert (opened[0] == {walk_tok_set, walk_tok_tile_x, walk_tok_tile_y});
          void'(opened.pop_front());
        end
      end
      if (tile_push) opened.push_back({set_next, cur_tile_x, cur_tile_y});
    end
  end

  // token order: begin, ids ascending, end; sets alternate
  logic in_tile;
  logic have_id;
  logic [PRIM_ID_W-1:0] last_id;
  logic [TILE_COORD_W-1:0] open_x;
  logic [TILE_COORD_W-1:0] open_y;
  logic open_set;
  logic have_set;
  logic last_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tile  <= 1'b0;
      have_id  <= 1'b0;
      have_set <= 1'b0;
    end else if (walk_abort) begin
      in_tile  <= 1'b0;
      have_id  <= 1'b0;
      have_set <= 1'b0;
    end else if (walk_tok_valid && walk_tok_ready) begin
      case (walk_tok_kind)
        TTOK_TILE_BEGIN: begin
          a_begin_closed : assert (!in_tile);
          a_set_alternates : assert (!have_set || walk_tok_set != last_set);
          in_tile  <= 1'b1;
          have_id  <= 1'b0;
          open_x   <= walk_tok_tile_x;
          open_y   <= walk_tok_tile_y;
          open_set <= walk_tok_set;
          have_set <= 1'b1;
          last_set <= walk_tok_set;
        end
        TTOK_PRIM: begin
          a_prim_in_tile : assert (in_tile);
          a_prim_slot0 : assert (walk_tok_id_valid[0]);
          a_prim_ascending : assert (!have_id || walk_tok_id[0+:PRIM_ID_W] > last_id);
          a_pair_ascending :
          assert (!walk_tok_id_valid[1] ||
                  walk_tok_id[PRIM_ID_W+:PRIM_ID_W] > walk_tok_id[0+:PRIM_ID_W]);
          have_id <= 1'b1;
          last_id <= walk_tok_id_valid[1] ? walk_tok_id[PRIM_ID_W+:PRIM_ID_W] :
              walk_tok_id[0+:PRIM_ID_W];
        end
        TTOK_TILE_END: begin
          a_end_open : assert (in_tile);
          a_end_matches :
          assert (walk_tok_tile_x == open_x && walk_tok_tile_y == open_y && walk_tok_set == open_set);
          in_tile <= 1'b0;
        end
        default: begin
          a_kind_known : assert (1'b0);
        end
      endcase
    end
  end

endmodule

bind chd_walk chd_walk_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_walk_checker (.*);
