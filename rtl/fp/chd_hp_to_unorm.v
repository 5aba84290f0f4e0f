module chd_hp_to_unorm #(
    parameter BITS = 8
) (
    input  wire            clk,
    input  wire            en,
    input  wire [    15:0] a,
    output reg  [BITS-1:0] y
);

  localparam SCALED_W = 11 + BITS;
  localparam [BITS-1:0] ALL_ONES = {BITS{1'b1}};

  // nan, negatives and zero give 0; infinity and values from 1.0 up give the maximum
  wire a_nan = (a[14:10] == 5'h1F) & (a[9:0] != 0);
  wire low = a_nan | a[15];
  wire high = ~low & (a[14:0] >= 15'h3C00);
  wire [10:0] mant = {a[14:10] != 0, a[9:0]};

  // value = mant * 2^-(25 - e), or mant * 2^-24 for a denormal
  wire [4:0] shift = (a[14:10] == 0) ? 5'd24 : 5'd25 - a[14:10];

  // stage 0: mant * (2^BITS - 1)
  reg [SCALED_W-1:0] scaled_s0;
  reg [4:0] shift_s0;
  reg low_s0;
  reg high_s0;

  always @(posedge clk) begin
    if (en) begin
      scaled_s0 <= {mant, {BITS{1'b0}}} - {{BITS{1'b0}}, mant};
      shift_s0  <= shift;
      low_s0    <= low;
      high_s0   <= high;
    end
  end

  // stage 1: floor(scaled * 2^-shift + 1/2); below 1.0 the halved value
  // stays under 2^(BITS+1), so the upper bits of the shift are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W-1:0] half_down_s0 = scaled_s0 >> (shift_s0 - 5'd1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BITS-1:0] rounded_s0 = half_down_s0[BITS:1] + {{(BITS - 1) {1'b0}}, half_down_s0[0]};

  always @(posedge clk) begin
    if (en) begin
      if (low_s0) begin
        y <= {BITS{1'b0}};
      end else if (high_s0) begin
        y <= ALL_ONES;
      end else begin
        y <= rounded_s0[BITS-1:0];
      end
    end
  end

endmodule
