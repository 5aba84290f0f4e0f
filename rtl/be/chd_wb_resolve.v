module chd_wb_resolve (
    input  wire        clk,
    input  wire        en,
    input  wire [63:0] samples,
    output wire [15:0] y
);

  // (c0 + c1) + (c2 + c3) in fp32 on the exact values, times 0.25, rounded
  // to fp16; latency 1 + 4 + 4 + 2 enabled cycles
  wire [31:0] value  [0:3];
  wire [31:0] pair01;
  wire [31:0] pair23;
  wire [31:0] sum;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_sample
      chd_hp_to_fp32 u_to_fp32 (
          .clk(clk),
          .en (en),
          .a  (samples[16*g+:16]),
          .y  (value[g])
      );
    end
  endgenerate

  chd_fp_add u_pair01 (
      .clk(clk),
      .en (en),
      .a  (value[0]),
      .b  (value[1]),
      .y  (pair01)
  );

  chd_fp_add u_pair23 (
      .clk(clk),
      .en (en),
      .a  (value[2]),
      .b  (value[3]),
      .y  (pair23)
  );

  chd_fp_add u_sum (
      .clk(clk),
      .en (en),
      .a  (pair01),
      .b  (pair23),
      .y  (sum)
  );

  // times 0.25 is exact but for the flush below 2^-126
  wire [7:0] sum_exp = sum[30:23];
  wire [31:0] quarter = (sum_exp == 8'hFF) ? sum :
      (sum_exp > 8'd2) ? {sum[31], sum_exp - 8'd2, sum[22:0]} : {sum[31], 31'd0};

  chd_hp_from_fp32 u_to_half (
      .clk(clk),
      .en (en),
      .a  (quarter),
      .y  (y)
  );

endmodule
