module chd_fp_f2i_checker #(
    parameter OUT_W = 32
) (
    input logic             clk,
    input logic             en,
    input logic [OUT_W-1:0] y
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LATENCY = FP_F2I_LATENCY;

  int unsigned filled;
  initial filled = 0;
  always @(posedge clk) begin
    if (en && filled < LATENCY) filled <= filled + 1;
  end

  // saturation is symmetric, so the most negative code never appears
  symmetric_limit :
  assert property (@(posedge clk) (filled >= LATENCY) |-> y != {1'b1, {(OUT_W - 1) {1'b0}}});

endmodule

bind chd_fp_f2i chd_fp_f2i_checker #(
    .OUT_W(OUT_W)
) fp_f2i_checker (
    .clk(clk),
    .en (en),
    .y  (y)
);
