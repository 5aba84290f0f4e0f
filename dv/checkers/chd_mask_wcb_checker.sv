// the unit's whole parameter set is bound, whether used here or not
/* verilator lint_off UNUSEDPARAM */
module chd_mask_wcb_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2,
    parameter KEY_BITS = 1 + $clog2(
        PASS_PRIMS / 64
    ) + $clog2(
        (2048 / TILE_SIZE) * (2048 / TILE_SIZE) / 8
    )
) (
    /* verilator lint_on UNUSEDPARAM */
    input logic clk,
    input logic [KEY_BITS-1:0] entry_key[0:63],
    input logic rst_n,
    input logic fe_abort,
    input logic [63:0] entry_valid,
    input logic [63:0] entry_evicting,
    input logic [63:0] entry_filling,
    input logic [63:0] matchable,
    input logic [63:0] protect,
    input logic choose,
    input logic [5:0] chosen,
    input logic l1_allocate,
    input logic [5:0] free_entry,
    input logic l2_valid,
    input logic [5:0] l2_entry,
    input logic fill_write,
    input logic [5:0] fill_wr_entry,
    input logic fill_clear_valid,
    input logic [5:0] fill_clear_entry,
    input logic read_valid,
    input logic [5:0] read_entry,
    input logic flush_finish,
    input logic victim_valid,
    input logic victim_ready,
    input logic l1_resolve,
    input logic [5:0] l1_entry,
    input logic [KEY_BITS-1:0] l1_key,
    input logic [$clog2(PASS_PRIMS)-1:0] l1_id,
    input logic [7:0] l1_tiles,
    input logic fill_wr_half,
    input logic [255:0] fill_wr_bits,
    input logic [511:0] read_data
);

  // one entry per block of the open group: no two matchable entries share a key
  always @(posedge clk or negedge rst_n) begin
    if (rst_n && !fe_abort) begin
      for (int i = 0; i < 64; i++) begin
        for (int j = i + 1; j < 64; j++) begin
          if (matchable[i] && matchable[j]) begin
            a_unique_key : assert (entry_key[i] != entry_key[j]);
          end
        end
      end
    end
  end

  // victims: valid, not already leaving, no fill pending, not the target of a record in flight
  a_victim :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) choose |->
      entry_valid[chosen] && !entry_evicting[chosen] && !entry_filling[chosen] && !protect[chosen]);

  // allocation takes a free entry
  a_allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) l1_allocate |-> !entry_valid[free_entry]);

  // data writes land on live entries that are not being written out
  a_write_live :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) l2_valid |->
      entry_valid[l2_entry] && !entry_evicting[l2_entry]);
  a_fill_target :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) fill_write |->
      entry_valid[fill_wr_entry] && entry_filling[fill_wr_entry] && !entry_evicting[fill_wr_entry]);
  a_fill_clear :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) fill_clear_valid |->
      entry_filling[fill_clear_entry]);

  // an eviction reads a leaving entry, never in the cycle a write lands on it
  a_read_leaving :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) read_valid |->
      entry_valid[read_entry] && entry_evicting[read_entry]);
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort) read_valid |->
      !(l2_valid && l2_entry == read_entry) && !(fill_write && fill_wr_entry == read_entry));

  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flush_finish |-> entry_valid == 64'd0);

  a_victim_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort)
      victim_valid && !victim_ready |=> victim_valid);

  // a hit resolves to the entry of the record's own segment
  a_resolve_key :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort)
      l1_resolve && !l1_allocate |-> entry_valid[l1_entry] && entry_key[l1_entry] == l1_key);

  // an eviction reads exactly the bits written into its entry since allocation
  logic [511:0] expected[64];
  logic [63:0] tracked;
  logic [511:0] record_bits;
  logic read_check;
  logic [5:0] read_entry_before;

  always_comb begin
    record_bits = '0;
    for (int k = 0; k < 8; k++) begin
      if (l1_tiles[k]) record_bits[k*64+int'(l1_id[5:0])] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked <= '0;
      read_check <= 1'b0;
    end else if (fe_abort) begin
      tracked <= '0;
      read_check <= 1'b0;
    end else begin
      read_check <= read_valid && tracked[read_entry];
      read_entry_before <= read_entry;
      if (read_check) begin
        a_evict_data : assert (read_data == expected[read_entry_before]);
      end
      if (l1_resolve) begin
        expected[l1_entry] <= l1_allocate ? record_bits : expected[l1_entry] | record_bits;
        if (l1_allocate) tracked[l1_entry] <= 1'b1;
      end
      if (fill_write) begin
        expected[fill_wr_entry] <= expected[fill_wr_entry] |
            (fill_wr_half ? {fill_wr_bits, 256'd0} : {256'd0, fill_wr_bits});
      end
    end
  end

  c_spill :
  cover property (@(posedge clk) choose && (entry_valid & ~entry_evicting) == {64{1'b1}});
  c_fill_merge :
  cover property (@(posedge clk) fill_write);

endmodule

bind chd_mask_wcb chd_mask_wcb_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_mask_wcb_checker (.*);
