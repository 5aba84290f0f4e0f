/* verilator lint_off UNUSEDPARAM */
module chd_wb_tiles_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2,
    parameter TILE_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic tiles_abort,
    input logic tile_take,
    input logic [1:0] take_index,
    input logic [TILE_W-1:0] take_tile,
    input logic zs_tile_valid,
    input logic [1:0] zs_tile_kind,
    input logic zs_tile_set,
    input logic [$clog2(2048/TILE_SIZE)-1:0] zs_tile_x,
    input logic [$clog2(2048/TILE_SIZE)-1:0] zs_tile_y,
    input logic tile_complete_go,
    input logic copy_passed,
    input logic [2:0] order_in,
    input logic [2:0] order_copy,
    input logic [2:0] order_out,
    input logic rast_tile_done_valid,
    input logic rast_tile_done_set
);
  /* verilator lint_on UNUSEDPARAM */

  // the begin tokens that reach zs name the tiles that wb took, in the same
  // order in each set, so the ready bits and the copies refer to the tile
  // that rast renders; at the top level the take comes first
  typedef struct packed {
    logic [$clog2(2048/TILE_SIZE)-1:0] x;
    logic [$clog2(2048/TILE_SIZE)-1:0] y;
  } position_t;
  position_t taken[2][$];
  position_t begun[2][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || tiles_abort) begin
      for (int s = 0; s < 2; s++) begin
        taken[s].delete();
        begun[s].delete();
      end
    end else begin
      if (zs_tile_valid && zs_tile_kind == 2'd1) begin
        begun[zs_tile_set].push_back({zs_tile_x, zs_tile_y});
      end
      // the tile record starts with x, then y
      if (tile_take) taken[take_index[1]].push_back({take_tile[0+:$bits(position_t)/2],
                                                      take_tile[$bits(position_t)/2+:$bits(position_t)/2]});
      for (int s = 0; s < 2; s++) begin
        while (taken[s].size() != 0 && begun[s].size() != 0) begin
          a_begin_position : assert (taken[s][0] == begun[s][0]);
          void'(taken[s].pop_front());
          void'(begun[s].pop_front());
        end
      end
    end
  end

  // tiles are copied and completed in the order they began, and the copy
  // never falls behind the completion; the pointers hold random values until
  // the first reset
  bit reset_done;
  initial reset_done = 1'b0;
  always @(negedge rst_n) reset_done <= 1'b1;

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
    (order_in - order_out) <= 3'd4);
  a_copy_between :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
    (order_copy - order_out) <= (order_in - order_out));
  a_complete_copied :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) tile_complete_go |->
    order_copy != order_out || copy_passed);

  // rast passes a tile only after wb has taken it, except in a bench that
  // hands tiles over with their begin tokens; the 4-bit tile sequence
  // numbers stay unambiguous while rast is fewer than 12 ahead
  int rast_ahead[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rast_ahead[0] <= 0;
      rast_ahead[1] <= 0;
    end else if (tiles_abort) begin
      rast_ahead[0] <= 0;
      rast_ahead[1] <= 0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        rast_ahead[s] <= rast_ahead[s] + int'(rast_tile_done_valid && int'(rast_tile_done_set) == s) -
            int'(tile_take && int'(take_index[1]) == s);
      end
    end
  end

  a_rast_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) rast_ahead[0] < 12 && rast_ahead[1] < 12);
  c_rast_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) rast_ahead[0] >= 3);

  c_complete :
  cover property (@(posedge clk) disable iff (!rst_n) tile_complete_go);

endmodule

bind chd_wb_tiles chd_wb_tiles_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
    .TILE_W(TILE_W)
) u_chd_wb_tiles_checker (.*);
