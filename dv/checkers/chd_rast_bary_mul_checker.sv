module chd_rast_bary_mul_checker (
    input logic        clk,
    input logic        en,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [47:0] sum_s0,
    input logic [47:0] carry_s0
);

  logic [47:0] expected;
  logic        loaded;

  initial loaded = 1'b0;

  // the Booth rows and their compression give the exact product of the
  // significands. The check is procedural because the datapath has no reset
  // and the first sampled values precede the initial block.
  always @(posedge clk) begin
    if (loaded) begin
      a_product : assert (sum_s0 + carry_s0 == expected);
    end
    if (en) begin
      expected <= {1'b1, a[22:0]} * {1'b1, b[22:0]};
      loaded   <= 1'b1;
    end
  end

endmodule

bind chd_rast_bary_mul chd_rast_bary_mul_checker u_chd_rast_bary_mul_checker (.*);
