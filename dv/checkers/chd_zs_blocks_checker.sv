module chd_zs_blocks_checker #(
    parameter TILE_SIZE = 32
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           widen_valid_q,
    input logic                                           widen_set_q,
    input logic [$clog2((TILE_SIZE/8)*(TILE_SIZE/8))-1:0] widen_block_q,
    input logic                                           clear_valid,
    input logic                                           clear_set,
    input logic [$clog2((TILE_SIZE/8)*(TILE_SIZE/8))-1:0] clear_block
);

  // a clear replaces the bounds, so no widening of the block may land with it
  a_widen_apart_from_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    widen_valid_q && clear_valid |-> {widen_set_q, widen_block_q} != {clear_set, clear_block});

endmodule

bind chd_zs_blocks chd_zs_blocks_checker #(.TILE_SIZE(TILE_SIZE)) u_chd_zs_blocks_checker (.*);
