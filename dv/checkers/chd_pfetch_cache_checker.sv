module chd_pfetch_cache_checker #(
    parameter LINES = 64,
    parameter KEY_W = 11,
    parameter DATA_W = 256,
    parameter SLOT_META_W = 11,
    parameter META_W = 2,
    parameter QUEUE_DEPTH = 32,
    parameter MISS_DEPTH = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            flush,
    input logic                            in_valid,
    input logic                            in_ready,
    input logic [                     1:0] in_lookup,
    input logic                            miss_valid,
    input logic                            miss_ready,
    input logic [                    31:0] miss_addr,
    input logic                            fill_valid,
    input logic                            fill_ready,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic [                     1:0] out_lookup,
    input logic [            2*DATA_W-1:0] out_data,
    input logic [       2*SLOT_META_W-1:0] out_slot_meta,
    input logic [              META_W-1:0] out_meta,
    input logic [$clog2(MISS_DEPTH+1)-1:0] misses_out,
    input logic                            l_fire,
    input logic                            take_miss,
    input logic                            fill_take
);

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n || flush) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_out_hold :
  assert property (p_hold(out_valid, out_ready, {out_lookup, out_data, out_slot_meta, out_meta}));
  a_miss_hold :
  assert property (p_hold(miss_valid, miss_ready, miss_addr));

  // misses in flight never exceed the fill space, so fills always land
  a_miss_limit :
  assert property (@(posedge clk) disable iff (!rst_n) misses_out <= MISS_DEPTH);
  a_fill_space :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fill_valid |-> fill_ready);

  // an entry allocates one miss at most
  a_one_miss :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> misses_out != 0);

  c_two_hits :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_ready && out_lookup == 2'b11);
  c_miss :
  cover property (@(posedge clk) disable iff (!rst_n) l_fire && take_miss);

endmodule

bind chd_pfetch_cache chd_pfetch_cache_checker #(
    .LINES      (LINES),
    .KEY_W      (KEY_W),
    .DATA_W     (DATA_W),
    .SLOT_META_W(SLOT_META_W),
    .META_W     (META_W),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .MISS_DEPTH (MISS_DEPTH)
) u_chd_pfetch_cache_checker (.*);
