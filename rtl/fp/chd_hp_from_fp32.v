module chd_hp_from_fp32 (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] a,
    output reg  [15:0] y
);

  localparam SEXP_W = 9;
  localparam [15:0] QNAN = 16'h7E00;

  // unpack, fp32 denormals as zero
  wire [7:0] exp = a[30:23];
  wire a_nan = (exp == 8'hFF) & (a[22:0] != 0);
  wire a_inf = (exp == 8'hFF) & (a[22:0] == 0);
  wire a_zero = (exp == 0);
  wire guard = a[12];
  wire sticky = (a[11:0] != 0);
  wire round_up = guard & (sticky | a[13]);

  wire [10:0] frac_rounded = {1'b0, a[22:13]} + {10'd0, round_up};

  // stage 0: round to 11 significant bits
  reg carry_s0;
  reg [9:0] frac_s0;
  reg [SEXP_W-1:0] exp_s0;
  reg sign_s0;
  reg nan_s0;
  reg inf_s0;
  reg zero_s0;

  always @(posedge clk) begin
    if (en) begin
      carry_s0 <= frac_rounded[10];
      frac_s0  <= frac_rounded[9:0];
      exp_s0   <= {1'b0, exp} - 9'd112;
      sign_s0  <= a[31];
      nan_s0   <= a_nan;
      inf_s0   <= a_inf;
      zero_s0  <= a_zero;
    end
  end

  // stage 1: flush below 2^-14 and overflow at 2^16
  wire [SEXP_W-1:0] exp_rounded_s0 = exp_s0 + {{(SEXP_W - 1) {1'b0}}, carry_s0};
  wire flush_s0 = exp_rounded_s0[SEXP_W-1] | (exp_rounded_s0 == 0);
  wire overflow_s0 = ~flush_s0 & (exp_rounded_s0 >= 9'd31);

  always @(posedge clk) begin
    if (en) begin
      if (nan_s0) begin
        y <= QNAN;
      end else if (inf_s0 | overflow_s0) begin
        y <= {sign_s0, 5'h1F, 10'd0};
      end else if (zero_s0 | flush_s0) begin
        y <= {sign_s0, 15'd0};
      end else begin
        y <= {sign_s0, exp_rounded_s0[4:0], frac_s0};
      end
    end
  end

endmodule
