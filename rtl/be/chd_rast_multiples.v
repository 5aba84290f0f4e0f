module chd_rast_multiples (
    clk,
    en,
    in_single,
    in_triple,
    out_multiples
);

  parameter WIDTH = 23;
  parameter MULTIPLES = 8;

  localparam OUT_W = WIDTH + 4;

  input wire clk;
  input wire en;
  input wire [WIDTH-1:0] in_single;
  input wire [WIDTH+1:0] in_triple;
  output reg [MULTIPLES*OUT_W-1:0] out_multiples;

  // odd multiple 2m+1, each one add from the single and the triple
  function [OUT_W-1:0] odd_multiple;
    input integer m;
    input [OUT_W-1:0] single;
    input [OUT_W-1:0] triple;
    begin
      case (m)
        0: odd_multiple = single;
        1: odd_multiple = triple;
        2: odd_multiple = (single << 2) + single;
        3: odd_multiple = (single << 3) - single;
        4: odd_multiple = (single << 3) + single;
        5: odd_multiple = (single << 3) + triple;
        6: odd_multiple = (single << 4) - triple;
        default: odd_multiple = (single << 4) - single;
      endcase
    end
  endfunction

  wire [OUT_W-1:0] single = {{4{in_single[WIDTH-1]}}, in_single};
  wire [OUT_W-1:0] triple = {{2{in_triple[WIDTH+1]}}, in_triple};

  integer m;
  always @(posedge clk) begin
    if (en) begin
      for (m = 0; m < MULTIPLES; m = m + 1) begin
        out_multiples[m*OUT_W+:OUT_W] <= odd_multiple(m, single, triple);
      end
    end
  end

endmodule
