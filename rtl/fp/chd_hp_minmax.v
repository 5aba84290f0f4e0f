module chd_hp_minmax (
    input  wire        clk,
    input  wire        en,
    input  wire        max,
    input  wire [15:0] a,
    input  wire [15:0] b,
    output reg  [15:0] y
);

  // denormals as zero, -0 equal to +0, and a nan makes the compare false
  wire a_nan = (a[14:10] == 5'h1F) & (a[9:0] != 0);
  wire b_nan = (b[14:10] == 5'h1F) & (b[9:0] != 0);
  wire [15:0] a_flush = (a[14:10] == 0) ? {a[15], 15'd0} : a;
  wire [15:0] b_flush = (b[14:10] == 0) ? {b[15], 15'd0} : b;
  wire [16:0] a_key = a_flush[15] ? -{2'b00, a_flush[14:0]} : {2'b00, a_flush[14:0]};
  wire [16:0] b_key = b_flush[15] ? -{2'b00, b_flush[14:0]} : {2'b00, b_flush[14:0]};
  wire ordered = ~a_nan & ~b_nan;
  wire a_less = ordered & ($signed(a_key) < $signed(b_key));
  wire b_less = ordered & ($signed(b_key) < $signed(a_key));

  always @(posedge clk) begin
    if (en) begin
      y <= (max ? b_less : a_less) ? a_flush : b_flush;
    end
  end

endmodule
