module chd_rast_mul_checker #(
    parameter WIDTH = 22
) (
    input logic               clk,
    input logic               en,
    input logic [  WIDTH-1:0] a,
    input logic [  WIDTH-1:0] b,
    input logic [2*WIDTH-1:0] y
);

  localparam int PRODUCT_W = 2 * WIDTH;

  logic [PRODUCT_W-1:0] expected[3];
  logic [2:0] loaded;

  initial loaded = '0;

  // three enables from the operands to their signed product, checked
  // procedurally as the datapath has no reset
  always @(posedge clk) begin
    if (loaded[2]) begin
      a_product : assert (y == expected[2]);
    end
    if (en) begin
      expected[0] <= PRODUCT_W'($signed(a)) * PRODUCT_W'($signed(b));
      expected[1] <= expected[0];
      expected[2] <= expected[1];
      loaded      <= {loaded[1:0], 1'b1};
    end
  end

endmodule

bind chd_rast_mul chd_rast_mul_checker #(.WIDTH(WIDTH)) u_chd_rast_mul_checker (.*);
