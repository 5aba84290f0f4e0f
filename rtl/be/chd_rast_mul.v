module chd_rast_mul #(
    parameter WIDTH = 22
) (
    input  wire               clk,
    input  wire               en,
    input  wire [  WIDTH-1:0] a,
    input  wire [  WIDTH-1:0] b,
    output reg  [2*WIDTH-1:0] y
);

  localparam PRODUCT_W = 2 * WIDTH;
  localparam DIGITS = (WIDTH + 1) / 2;
  localparam ROW_W = WIDTH + 1;
  localparam ROWS = DIGITS + 1;
  localparam LOW_W = WIDTH;
  localparam HIGH_W = PRODUCT_W - LOW_W;

  // the sign extension of every row, summed once
  function [PRODUCT_W-1:0] extension_sum;
    input integer count;
    integer row;
    begin
      extension_sum = {PRODUCT_W{1'b0}};
      for (row = 0; row < count; row = row + 1) begin
        extension_sum = extension_sum - ({{(PRODUCT_W - 1) {1'b0}}, 1'b1} << (2 * row + ROW_W - 1));
      end
    end
  endfunction

  localparam [PRODUCT_W-1:0] EXTENSION = extension_sum(DIGITS);

  function [2*PRODUCT_W-1:0] compress;
    input [PRODUCT_W-1:0] first;
    input [PRODUCT_W-1:0] second;
    input [PRODUCT_W-1:0] third;
    begin
      compress = {
        ((first & second) | (first & third) | (second & third)) << 1, first ^ second ^ third
      };
    end
  endfunction

  // radix-4 Booth digits of b, signed, so the top digit may be negative
  wire [WIDTH:0] b_bits = {b, 1'b0};
  wire [ROW_W-1:0] a_single = {a[WIDTH-1], a};
  wire [ROW_W-1:0] a_double = {a, 1'b0};

  // rows of signed multiples. A row keeps its low ROW_W - 1 bits and the
  // complement of its sign, the missing one of a negation goes into the next
  // row's gap, and the sign extension of all rows is one constant row.
  wire [PRODUCT_W-1:0] rows[0:ROWS-1];
  wire [DIGITS-1:0] negative;

  genvar d;
  generate
    for (d = 0; d < DIGITS; d = d + 1) begin : g_row
      wire high = b_bits[2*d+2];
      wire middle = b_bits[2*d+1];
      wire low = b_bits[2*d];
      wire one = middle ^ low;
      wire two = (high & ~middle & ~low) | (~high & middle & low);
      wire [ROW_W-1:0] multiple = ({ROW_W{one}} & a_single) | ({ROW_W{two}} & a_double);
      wire [ROW_W-1:0] signed_multiple = multiple ^ {ROW_W{high}};
      wire [PRODUCT_W-1:0] field = {
        {(PRODUCT_W - ROW_W) {1'b0}}, ~signed_multiple[ROW_W-1], signed_multiple[ROW_W-2:0]
      };

      assign negative[d] = high;

      if (d == 0) begin : g_first
        assign rows[d] = field;
      end else begin : g_next
        assign rows[d] = (field << (2 * d)) |
            ({{(PRODUCT_W - 1) {1'b0}}, negative[d-1]} << (2 * d - 2));
      end
    end
  endgenerate

  assign rows[DIGITS] = EXTENSION | ({{(PRODUCT_W - 1) {1'b0}}, negative[DIGITS-1]} <<
                                     (2 * DIGITS - 2));

  // stage 1: rows reduced to a sum and a carry
  wire [PRODUCT_W-1:0] level1[0:7];
  wire [PRODUCT_W-1:0] level2[0:5];
  wire [PRODUCT_W-1:0] level3[0:3];
  wire [PRODUCT_W-1:0] level4[0:2];
  wire [PRODUCT_W-1:0] sum_next;
  wire [PRODUCT_W-1:0] carry_next;

  assign {level1[1], level1[0]} = compress(rows[0], rows[1], rows[2]);
  assign {level1[3], level1[2]} = compress(rows[3], rows[4], rows[5]);
  assign {level1[5], level1[4]} = compress(rows[6], rows[7], rows[8]);
  assign {level1[7], level1[6]} = compress(rows[9], rows[10], rows[11]);

  assign {level2[1], level2[0]} = compress(level1[0], level1[1], level1[2]);
  assign {level2[3], level2[2]} = compress(level1[3], level1[4], level1[5]);
  assign level2[4] = level1[6];
  assign level2[5] = level1[7];

  assign {level3[1], level3[0]} = compress(level2[0], level2[1], level2[2]);
  assign {level3[3], level3[2]} = compress(level2[3], level2[4], level2[5]);

  assign {level4[1], level4[0]} = compress(level3[0], level3[1], level3[2]);
  assign level4[2] = level3[3];

  assign {carry_next, sum_next} = compress(level4[0], level4[1], level4[2]);

  reg [PRODUCT_W-1:0] sum_s1;
  reg [PRODUCT_W-1:0] carry_s1;

  always @(posedge clk) begin
    if (en) begin
      sum_s1   <= sum_next;
      carry_s1 <= carry_next;
    end
  end

  // stage 2: low half added, its carry beside the high halves
  reg [LOW_W:0] low_s2;
  reg [HIGH_W-1:0] sum_high_s2;
  reg [HIGH_W-1:0] carry_high_s2;

  always @(posedge clk) begin
    if (en) begin
      low_s2        <= {1'b0, sum_s1[LOW_W-1:0]} + {1'b0, carry_s1[LOW_W-1:0]};
      sum_high_s2   <= sum_s1[PRODUCT_W-1:LOW_W];
      carry_high_s2 <= carry_s1[PRODUCT_W-1:LOW_W];
    end
  end

  // stage 3: high half
  always @(posedge clk) begin
    if (en) begin
      y <= {
        sum_high_s2 + carry_high_s2 + {{(HIGH_W - 1) {1'b0}}, low_s2[LOW_W]}, low_s2[LOW_W-1:0]
      };
    end
  end

endmodule
