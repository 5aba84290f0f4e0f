module chd_clip_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         vs_tready,
    input logic         clip_tok_valid,
    input logic         clip_tok_ready,
    input logic [456:0] clip_tok_data,
    input logic         cmd_abort,
    input logic         clip_fault_valid,
    input logic         clip_count_nan,
    input logic         clip_count_culled,
    input logic         clip_count_clipped,
    input logic         clip_quiet
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [1:0] kind = clip_tok_data[STOK_KIND_LSB+:2];
  localparam int WEIGHTS_W = 6 * SRC_WEIGHT_W;
  wire [WEIGHTS_W-1:0] weights = clip_tok_data[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+:WEIGHTS_W];

  // the token ready faces cmd inside the block and is not gated in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !vs_tready && !clip_tok_valid);

  token_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      clip_tok_valid && !clip_tok_ready |=> clip_tok_valid && $stable(
      clip_tok_data
  ));

  // every corner weight lies within the source primitive; the unit weights of
  // untouched triangles are checked at the clipper
  triangle_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      clip_tok_valid && kind == STOK_TRI |->
      weights[0+:SRC_WEIGHT_W] <= SRC_WEIGHT_ONE &&
      weights[SRC_WEIGHT_W+:SRC_WEIGHT_W] <= SRC_WEIGHT_ONE &&
      weights[2*SRC_WEIGHT_W+:SRC_WEIGHT_W] <= SRC_WEIGHT_ONE &&
      weights[3*SRC_WEIGHT_W+:SRC_WEIGHT_W] <= SRC_WEIGHT_ONE &&
      weights[4*SRC_WEIGHT_W+:SRC_WEIGHT_W] <= SRC_WEIGHT_ONE &&
      weights[5*SRC_WEIGHT_W+:SRC_WEIGHT_W] <= SRC_WEIGHT_ONE);

  // other tokens carry only their index and value
  token_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      clip_tok_valid && kind != STOK_TRI |->
      clip_tok_data[STOK_W-1:STOK_VALUE_LSB+32] == 0);

  // one decision per primitive
  one_count :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {clip_count_nan, clip_count_culled, clip_count_clipped}
  ));

  // the stream is drained during an abort
  abort_drains :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_abort && $past(
      cmd_abort
  ) && $past(
      cmd_abort, 2
  ) |-> vs_tready);

  // quiet is registered, so it follows the output skid emptying by a cycle
  logic [3:0] abort_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_cycles <= '0;
    else if (!cmd_abort) abort_cycles <= '0;
    else if (abort_cycles != 4'hF) abort_cycles <= abort_cycles + 4'd1;
  end

  abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_cycles >= 4'd6 && !clip_tok_valid && !$past(
      clip_tok_valid
  ) |-> clip_quiet);

  cover_framing :
  cover property (@(posedge clk) disable iff (!rst_n) clip_fault_valid);
  cover_triangle :
  cover property (@(posedge clk) disable iff (!rst_n)
      clip_tok_valid && clip_tok_ready && kind == STOK_TRI);

endmodule

bind chd_clip chd_clip_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) clip_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .vs_tready         (vs_tready),
    .clip_tok_valid    (clip_tok_valid),
    .clip_tok_ready    (clip_tok_ready),
    .clip_tok_data     (clip_tok_data),
    .cmd_abort         (cmd_abort),
    .clip_fault_valid  (clip_fault_valid),
    .clip_count_nan    (clip_count_nan),
    .clip_count_culled (clip_count_culled),
    .clip_count_clipped(clip_count_clipped),
    .clip_quiet        (clip_quiet)
);
