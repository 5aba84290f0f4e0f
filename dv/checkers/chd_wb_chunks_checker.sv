module chd_wb_chunks_checker (
    input logic clk,
    input logic rst_n,
    input logic take_valid,
    input logic take_pair,
    input logic take_credit,
    input logic [4:0] reserve_chunks,
    input logic [31:0] chunk_release,
    input logic [2:0] chunk_release_count,
    input logic single_any,
    input logic pair_any,
    input logic [5:0] chunk_credit,
    input logic [6:0] credit,
    input logic [31:0] chunk_free
);

  // a chunk is taken only while free, and returned only while taken
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |->
    (take_pair ? pair_any : single_any));
  a_return_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (chunk_release & chunk_free) == 0);
  a_return_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    3'($countones(chunk_release)) == chunk_release_count);

  // credit is never overdrawn and never counts more chunks than are free
  a_credit_free :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_credit <= 6'($countones(chunk_free)));
  // a reservation and a sample row's take in one clock overdraw by one row
  a_credit_floor :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(credit) >= -7'sd2);
  a_reserve_credit :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, reserve_chunks} <= chunk_credit);
  a_take_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid && take_credit |->
    chunk_credit >= (take_pair ? 6'd2 : 6'd1));

  c_pair_wait :
  cover property (@(posedge clk) disable iff (!rst_n) single_any && !pair_any);

endmodule

bind chd_wb_chunks chd_wb_chunks_checker u_chd_wb_chunks_checker (.*);
