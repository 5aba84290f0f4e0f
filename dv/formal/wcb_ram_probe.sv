// WCB data array for the formal harness. Only one bit column, chosen by the solver
// and fixed, is stored and every other bit reads as zero, which is exact for that
// column because the WCB never reads its own data.
module chd_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter LANE_WIDTH = 8
) (
    input  wire                        clk,
    input  wire                        wr_en,
    input  wire [   $clog2(DEPTH)-1:0] wr_addr,
    input  wire [           WIDTH-1:0] wr_data,
    input  wire [WIDTH/LANE_WIDTH-1:0] wr_mask,
    input  wire                        rd_en,
    input  wire [   $clog2(DEPTH)-1:0] rd_addr,
    output wire [           WIDTH-1:0] rd_data
);

  reg [$clog2(WIDTH)-1:0] column;
  reg [DEPTH-1:0] stored;
  reg read_bit;

  always @(posedge clk) begin
    column <= column;
    if (wr_en && wr_mask[column/LANE_WIDTH]) stored[wr_addr] <= wr_data[column];
    if (rd_en) read_bit <= stored[rd_addr];
  end

  assign rd_data = {{(WIDTH - 1) {1'b0}}, read_bit} << column;

endmodule
