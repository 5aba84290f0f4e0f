module chd_setup_writer_checker (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic b_fire,
    input logic response_pop_valid,
    input logic in_valid,
    input logic in_ready,
    input logic in_marker,
    input logic open_valid,
    input logic [31:0] open_addr,
    input logic [32:0] open_next,
    input logic [4:0] open_count
);

  // a response always has its burst on record
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> response_pop_valid);

  // an open burst stays within 16 beats and one 4 KB page
  a_open_shape :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |->
      open_count >= 1 && open_count <= 16 &&
      open_next == {1'b0, open_addr} + 33'(32 * int'(open_count)) &&
      (open_next[32:12] == {1'b0, open_addr[31:12]} || open_next[11:0] == 12'd0));

  // nothing is taken from setup during an abort
  a_abort_closed :
  assert property (@(posedge clk) disable iff (!rst_n) fe_abort |-> !in_ready);

  c_marker :
  cover property (@(posedge clk) in_valid && in_ready && in_marker && open_valid);

endmodule

bind chd_setup_writer chd_setup_writer_checker u_chd_setup_writer_checker (.*);
