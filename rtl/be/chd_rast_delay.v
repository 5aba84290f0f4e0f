module chd_rast_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire             en,
    input  wire [WIDTH-1:0] in,
    output wire [WIDTH-1:0] out
);

  reg [WIDTH-1:0] stages[0:DEPTH-1];

  integer i;
  always @(posedge clk) begin
    if (en) begin
      stages[0] <= in;
      for (i = 1; i < DEPTH; i = i + 1) begin
        stages[i] <= stages[i-1];
      end
    end
  end

  assign out = stages[DEPTH-1];

endmodule
