module chd_ram_1r1w_checker #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter LANE_WIDTH = 8
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  a_lanes_whole :
  assert property (@(posedge clk) WIDTH % LANE_WIDTH == 0);
  a_write_range :
  assert property (@(posedge clk) wr_en |-> int'(wr_addr) < DEPTH);
  a_read_range :
  assert property (@(posedge clk) rd_en |-> int'(rd_addr) < DEPTH);

  // same-address read and write return the old data, which the user forwards
  c_collision :
  cover property (@(posedge clk) wr_en && rd_en && wr_addr == rd_addr);

endmodule

bind chd_ram_1r1w chd_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LANE_WIDTH(LANE_WIDTH)
) u_chd_ram_1r1w_checker (.*);
