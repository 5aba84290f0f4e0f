/* verilator lint_off UNUSEDPARAM */
module chd_wb_blocks_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic [3:0] live,
    input logic [4*(2*$clog2(2048/TILE_SIZE)+212)-1:0] slot_tiles,
    input logic prep_fire,
    input logic prep_is_load,
    input logic store_fire,
    input logic [$clog2(TILE_SIZE/8)*2:0] prep_sb,
    input logic [$clog2(TILE_SIZE/8)*2:0] store_sb,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] zs_idle_q,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] blend_idle_q,
    input logic load_valid,
    input logic load_ready,
    input logic store_valid,
    input logic store_ready,
    input logic store_set,
    input logic store_slot,
    input logic [$clog2(TILE_SIZE/8)*2-1:0] store_block,
    input logic skip_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [$clog2(TILE_SIZE/8)*2:0] skip_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] skip_slot,
    input logic [10:0] copy_flags,
    input logic sample_rows
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int COORD_W = $clog2(2048 / TILE_SIZE);
  localparam int TILE_W = 2 * COORD_W + 212;
  localparam int BLOCKS = (TILE_SIZE / 8) * (TILE_SIZE / 8);
  localparam int BLOCK_W = $clog2(BLOCKS);

  // blocks are prepared and stored only with no quad inside
  a_prep_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prep_fire |-> zs_idle_q[prep_sb] &&
    blend_idle_q[prep_sb]);
  a_store_idle :
  assert property (@(posedge clk) disable iff (!rst_n) store_fire |-> zs_idle_q[store_sb] &&
    blend_idle_q[store_sb]);
  // an abort prepares no block
  a_no_prep_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) prep_fire |-> !fe_abort && !(prep_is_load && fe_abort));

  // A block of a tile with sample rows goes to the store only while the
  // reservations keep two chunks for them, so no sample row meets a
  // reservation without that margin. Bits 7 and 8 of the flags are the
  // last-pass and depth-store flags.
  a_sample_margin :
  assert property (@(posedge clk) disable iff (!rst_n) store_fire &&
    (!copy_flags[7] || copy_flags[8]) |-> sample_rows);

  // job registers hold until taken
  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) load_valid && !load_ready |=>
    load_valid);
  a_store_hold :
  assert property (@(posedge clk) disable iff (!rst_n) store_valid && !store_ready |=> store_valid);

  // pass order: a block's store enters the store engine only after every
  // older live tile at the same position has stored or skipped that block;
  // a slot's age is the cycle it became live, and a slot that becomes live
  // in this cycle is the youngest
  logic [3:0] live_q;
  longint unsigned slot_born[4];
  logic [BLOCKS-1:0] slot_stored[4];
  longint unsigned cycle;
  wire store_take = store_valid && store_ready;
  wire [1:0] store_tile = {store_set, store_slot};
  logic older_unstored;

  function automatic logic [2*COORD_W-1:0] position(input int slot);
    position = slot_tiles[slot*TILE_W+:2*COORD_W];
  endfunction

  always_comb begin
    older_unstored = 1'b0;
    for (int j = 0; j < 4; j++) begin
      if (live[j] && live_q[j] && j != int'(store_tile) && position(
              j
          ) == position(
              int'(store_tile)
          ) && slot_born[j] < slot_born[store_tile] && !slot_stored[j][store_block]) begin
        older_unstored = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle  <= 0;
      live_q <= '0;
      for (int j = 0; j < 4; j++) begin
        slot_born[j]   <= 0;
        slot_stored[j] <= '0;
      end
    end else begin
      cycle  <= cycle + 1;
      live_q <= live;
      for (int j = 0; j < 4; j++) begin
        if (live[j] && !live_q[j]) begin
          slot_born[j]   <= cycle;
          slot_stored[j] <= '0;
        end
      end
      if (store_take) slot_stored[store_tile][store_block] <= 1'b1;
      if (skip_fire) slot_stored[skip_slot][skip_sb[BLOCK_W-1:0]] <= 1'b1;
    end
  end

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) store_take |-> !older_unstored);
  c_pass_order :
  cover property (@(posedge clk) disable iff (!rst_n) store_take && live[{~store_set, 1'b0}] &&
    position(
      int'({~store_set, 1'b0})
  ) == position(
      int'(store_tile)
  ));

endmodule

bind chd_wb_blocks chd_wb_blocks_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_wb_blocks_checker (.*);
