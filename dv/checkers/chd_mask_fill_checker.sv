module chd_mask_fill_checker (
    input logic clk,
    input logic rst_n,
    input logic arvalid,
    input logic arready,
    input logic [31:0] araddr,
    input logic [7:0] arlen,
    input logic coarse_en,
    input logic coarse_busy,
    input logic fill_clear_valid,
    input logic clear_from_read,
    input logic finish_empty,
    input logic head_inside,
    input logic r_error
);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen}
  ));
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[5:0] == 0 && arlen == 1);

  // the fill reads the coarse row only when the eviction leaves the port
  a_coarse_free :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_en |-> !coarse_busy);

  // one fill completes per cycle
  a_one_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_clear_valid |-> !(clear_from_read && finish_empty));

  // a fill never fails the window check in the block, as the pass region was
  // checked when the pass started, so a window fault never meets a read
  // error, which the report register would merge
  a_window_alone :
  assert property (@(posedge clk) disable iff (!rst_n) finish_empty && !head_inside |-> !r_error);

  c_empty_fill :
  cover property (@(posedge clk) finish_empty);

endmodule

bind chd_mask_fill chd_mask_fill_checker u_chd_mask_fill_checker (.*);
