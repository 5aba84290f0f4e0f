module chd_hp_to_fp32 (
    input  wire        clk,
    input  wire        en,
    input  wire [15:0] a,
    output reg  [31:0] y
);

  wire [4:0] exp = a[14:10];
  wire [9:0] frac = a[9:0];
  reg [3:0] top;
  integer i;

  // a denormal is an fp32 normal: its leading one becomes the hidden bit
  always @(*) begin
    top = 4'd0;
    for (i = 0; i < 10; i = i + 1) begin
      if (frac[i]) begin
        top = i[3:0];
      end
    end
  end

  wire [9:0] denormal_frac = frac << (4'd10 - top);
  wire [7:0] denormal_exp = 8'd103 + {4'd0, top};

  always @(posedge clk) begin
    if (en) begin
      if (exp == 5'h1F) begin
        y <= (frac != 0) ? 32'h7FC00000 : {a[15], 8'hFF, 23'd0};
      end else if (exp == 0) begin
        y <= (frac == 0) ? {a[15], 31'd0} : {a[15], denormal_exp, denormal_frac, 13'd0};
      end else begin
        y <= {a[15], {3'd0, exp} + 8'd112, frac, 13'd0};
      end
    end
  end

endmodule
