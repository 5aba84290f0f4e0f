module chd_reset_sync_checker (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  // assertion follows the input at once
  a_assert_follows :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

  // release two clocks after the input
  a_release_late :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in) && $past(rst_n_in, 2));

endmodule

bind chd_reset_sync chd_reset_sync_checker u_chd_reset_sync_checker (.*);
