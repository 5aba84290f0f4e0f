module chd_rast_mul #(
    parameter WIDTH = 22
) (
    input  wire               clk,
    input  wire               en,
    input  wire [  WIDTH-1:0] a,
    input  wire [  WIDTH-1:0] b,
    output reg  [2*WIDTH-1:0] y
);

  localparam LOW_W = WIDTH / 2;
  localparam HIGH_W = WIDTH - LOW_W;
  localparam MID_W = HIGH_W + LOW_W + 2;

  // halves: the low half unsigned, the high half signed
  wire [LOW_W-1:0] a_low = a[LOW_W-1:0];
  wire [LOW_W-1:0] b_low = b[LOW_W-1:0];
  wire [HIGH_W-1:0] a_high = a[WIDTH-1:LOW_W];
  wire [HIGH_W-1:0] b_high = b[WIDTH-1:LOW_W];

  // stage 1: four partial products
  reg [2*LOW_W-1:0] low_low_s1;
  reg signed [LOW_W+HIGH_W:0] low_high_s1;
  reg signed [LOW_W+HIGH_W:0] high_low_s1;
  reg signed [2*HIGH_W-1:0] high_high_s1;

  always @(posedge clk) begin
    if (en) begin
      low_low_s1   <= a_low * b_low;
      low_high_s1  <= $signed({1'b0, a_low}) * $signed(b_high);
      high_low_s1  <= $signed(a_high) * $signed({1'b0, b_low});
      high_high_s1 <= $signed(a_high) * $signed(b_high);
    end
  end

  // stage 2: cross terms summed, outer terms side by side
  reg signed [  MID_W-1:0] mid_s2;
  reg signed [2*WIDTH-1:0] outer_s2;

  always @(posedge clk) begin
    if (en) begin
      mid_s2   <= low_high_s1 + high_low_s1;
      outer_s2 <= {high_high_s1, low_low_s1};
    end
  end

  // stage 3: final sum
  wire signed [2*WIDTH-1:0] mid_shifted = $signed(
      {{(2 * WIDTH - MID_W) {mid_s2[MID_W-1]}}, mid_s2}
  ) <<< LOW_W;

  always @(posedge clk) begin
    if (en) begin
      y <= outer_s2 + mid_shifted;
    end
  end

endmodule
