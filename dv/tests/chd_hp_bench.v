module chd_hp_bench (
    input  wire        clk,
    input  wire        en,
    input  wire        max,
    input  wire [15:0] a,
    input  wire [15:0] b,
    input  wire [31:0] wide,
    output wire [15:0] mul_y,
    output wire [15:0] add_y,
    output wire [15:0] minmax_y,
    output wire [15:0] from8_y,
    output wire [15:0] from6_y,
    output wire [15:0] from5_y,
    output wire [ 7:0] to8_y,
    output wire [ 5:0] to6_y,
    output wire [ 4:0] to5_y,
    output wire [31:0] to_fp32_y,
    output wire [15:0] from_fp32_y
);

  chd_hp_mul u_mul (
      .clk(clk),
      .en (en),
      .a  (a),
      .b  (b),
      .y  (mul_y)
  );

  chd_hp_add u_add (
      .clk(clk),
      .en (en),
      .a  (a),
      .b  (b),
      .y  (add_y)
  );

  chd_hp_minmax u_minmax (
      .clk(clk),
      .en (en),
      .max(max),
      .a  (a),
      .b  (b),
      .y  (minmax_y)
  );

  chd_hp_from_unorm #(
      .BITS(8)
  ) u_from8 (
      .clk  (clk),
      .en   (en),
      .value(a[7:0]),
      .y    (from8_y)
  );

  chd_hp_from_unorm #(
      .BITS(6)
  ) u_from6 (
      .clk  (clk),
      .en   (en),
      .value(a[5:0]),
      .y    (from6_y)
  );

  chd_hp_from_unorm #(
      .BITS(5)
  ) u_from5 (
      .clk  (clk),
      .en   (en),
      .value(a[4:0]),
      .y    (from5_y)
  );

  chd_hp_to_unorm #(
      .BITS(8)
  ) u_to8 (
      .clk(clk),
      .en (en),
      .a  (a),
      .y  (to8_y)
  );

  chd_hp_to_unorm #(
      .BITS(6)
  ) u_to6 (
      .clk(clk),
      .en (en),
      .a  (a),
      .y  (to6_y)
  );

  chd_hp_to_unorm #(
      .BITS(5)
  ) u_to5 (
      .clk(clk),
      .en (en),
      .a  (a),
      .y  (to5_y)
  );

  chd_hp_to_fp32 u_to_fp32 (
      .clk(clk),
      .en (en),
      .a  (a),
      .y  (to_fp32_y)
  );

  chd_hp_from_fp32 u_from_fp32 (
      .clk(clk),
      .en (en),
      .a  (wide),
      .y  (from_fp32_y)
  );

endmodule
