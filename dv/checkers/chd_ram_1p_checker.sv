module chd_ram_1p_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH);

endmodule

bind chd_ram_1p chd_ram_1p_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chd_ram_1p_checker (.*);
