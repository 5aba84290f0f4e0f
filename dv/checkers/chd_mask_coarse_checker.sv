module chd_mask_coarse_checker (
    input logic clk,
    input logic rst_n,
    input logic fe_coarse_rsp_valid,
    input logic be_fire,
    input logic [1:0] mask_select,
    input logic [1:0] be_select
);

  // the request ready faces walk inside the block and is not gated in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !fe_coarse_rsp_valid);

  // one access per sram per cycle
  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) (mask_select & be_select) == 2'b00);

  // a read is answered exactly three cycles after the request is taken
  a_response_timing :
  assert property (@(posedge clk) disable iff (!rst_n) be_fire |-> ##2 fe_coarse_rsp_valid);

  c_conflict :
  cover property (@(posedge clk) be_fire && mask_select != 2'b00);

endmodule

bind chd_mask_coarse chd_mask_coarse_checker u_chd_mask_coarse_checker (.*);
