module chd_hp_from_unorm #(
    parameter BITS = 8
) (
    input  wire            clk,
    input  wire            en,
    input  wire [BITS-1:0] value,
    output reg  [    15:0] y
);

  // value / (2^BITS - 1) is value repeated without end after the binary
  // point, so the significand is that pattern read from its leading one and
  // the tail past the round bit is never zero: a set round bit rounds up
  localparam REPEATS = (BITS + 11 + BITS - 1) / BITS + 1;
  localparam PATTERN_W = REPEATS * BITS;
  localparam LZ_W = $clog2(BITS + 1);
  localparam [BITS-1:0] ALL_ONES = {BITS{1'b1}};
  localparam [4:0] EXP_BASE = 5'd15 - BITS[4:0];

  wire [PATTERN_W-1:0] pattern = {REPEATS{value}};
  reg [LZ_W-1:0] lz;
  localparam [LZ_W-1:0] TOP = BITS[LZ_W-1:0] - 1'b1;
  integer i;

  always @(*) begin
    lz = BITS[LZ_W-1:0];
    for (i = 0; i < BITS; i = i + 1) begin
      if (value[i]) begin
        lz = TOP - i[LZ_W-1:0];
      end
    end
  end

  wire [PATTERN_W-1:0] aligned = pattern << lz;
  wire [9:0] mant_frac = aligned[PATTERN_W-2-:10];
  wire round_bit = aligned[PATTERN_W-12];
  wire [10:0] frac_rounded = {1'b0, mant_frac} + {10'd0, round_bit};
  wire [4:0] exp_field = EXP_BASE + (BITS[4:0] - 5'd1 - {{(5 - LZ_W) {1'b0}}, lz}) +
      {4'd0, frac_rounded[10]};
  wire [9:0] frac = frac_rounded[9:0];

  always @(posedge clk) begin
    if (en) begin
      if (value == 0) begin
        y <= 16'h0000;
      end else if (value == ALL_ONES) begin
        y <= 16'h3C00;
      end else begin
        y <= {1'b0, exp_field, frac};
      end
    end
  end

endmodule
