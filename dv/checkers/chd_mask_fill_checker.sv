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
    input logic fe_abort,
    input logic head_inside,
    input logic nothing_to_merge,
    input logic r_error,
    input logic response_error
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

  // a window fault never shares a clock with an error response, so both are
  // reported
  a_window_alone :
  assert property (@(posedge clk) disable iff (!rst_n) finish_empty && !head_inside |-> !r_error);
  c_window_behind_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      nothing_to_merge && !head_inside && !clear_from_read && !fe_abort && response_error);

  c_empty_fill :
  cover property (@(posedge clk) finish_empty);

endmodule

bind chd_mask_fill chd_mask_fill_checker u_chd_mask_fill_checker (.*);
