module chd_zs_lane (
    clk,
    rst_n,
    in_valid,
    in_test,
    in_set,
    in_bank,
    in_coverage,
    in_depth,
    in_state,
    in_payload,
    s1_test,
    s1_set,
    s1_bank,
    stored,
    s1_write,
    s1_write_data,
    s1_write_mask,
    out_valid,
    out_coverage,
    out_depth,
    out_payload
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter PAYLOAD_W = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZS_SAMPLE_W = DEPTH_W + STENCIL_W;
  localparam ZS_QUAD_W = QUAD_SAMPLES * ZS_SAMPLE_W;
  localparam ZS_STATE_W = SR_DEPTH_PASS_OP_LSB + 3;

  input wire clk;
  input wire rst_n;

  // stage 0, the cycle of the ram read
  input wire in_valid;
  input wire in_test;
  input wire in_set;
  input wire in_bank;
  input wire [QUAD_COVERAGE_W-1:0] in_coverage;
  input wire [QUAD_DEPTHS_W-1:0] in_depth;
  input wire [ZS_STATE_W-1:0] in_state;
  input wire [PAYLOAD_W-1:0] in_payload;

  // stage 1: the stored quad of the buffer named by s1_set and s1_bank, and
  // the write that goes back to it
  output reg s1_test;
  output reg s1_set;
  output reg s1_bank;
  input wire [ZS_QUAD_W-1:0] stored;
  output wire s1_write;
  output wire [ZS_QUAD_W-1:0] s1_write_data;
  output wire [QUAD_SAMPLES-1:0] s1_write_mask;

  // stage 2 result
  output reg out_valid;
  output wire [QUAD_COVERAGE_W-1:0] out_coverage;
  output reg [QUAD_DEPTHS_W-1:0] out_depth;
  output reg [PAYLOAD_W-1:0] out_payload;

  // coverage bits 4p+s against ram samples
  function automatic [QUAD_SAMPLES-1:0] to_samples;
    input [QUAD_COVERAGE_W-1:0] coverage;
    integer p;
    begin
      if (SAMPLES == 1) begin
        for (p = 0; p < QUAD_PIXELS; p = p + 1) begin
          to_samples[p] = coverage[4*p];
        end
      end else begin
        to_samples = coverage[QUAD_SAMPLES-1:0];
      end
    end
  endfunction

  function automatic [QUAD_COVERAGE_W-1:0] from_samples;
    input [QUAD_SAMPLES-1:0] samples;
    integer p;
    begin
      from_samples = {QUAD_COVERAGE_W{1'b0}};
      if (SAMPLES == 1) begin
        for (p = 0; p < QUAD_PIXELS; p = p + 1) begin
          from_samples[4*p] = samples[p];
        end
      end else begin
        from_samples[QUAD_SAMPLES-1:0] = samples;
      end
    end
  endfunction

  function automatic [QUAD_SAMPLES*DEPTH_W-1:0] sample_depths;
    input [QUAD_DEPTHS_W-1:0] depth;
    integer p;
    begin
      if (SAMPLES == 1) begin
        for (p = 0; p < QUAD_PIXELS; p = p + 1) begin
          sample_depths[DEPTH_W*p+:DEPTH_W] = depth[DEPTH_W*4*p+:DEPTH_W];
        end
      end else begin
        sample_depths = depth[QUAD_SAMPLES*DEPTH_W-1:0];
      end
    end
  endfunction

  // stage 1 registers
  reg s1_valid;
  reg [QUAD_SAMPLES-1:0] s1_coverage;
  reg [QUAD_DEPTHS_W-1:0] s1_depth;
  reg [ZS_STATE_W-1:0] s1_state;
  reg [PAYLOAD_W-1:0] s1_payload;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_test  <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s1_test  <= in_valid & in_test;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      s1_set <= in_set;
      s1_bank <= in_bank;
      s1_coverage <= to_samples(in_coverage);
      s1_depth <= in_depth;
      s1_state <= in_state;
      s1_payload <= in_payload;
    end
  end

  wire [QUAD_SAMPLES-1:0] tested_coverage;

  chd_zs_test #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_test (
      .stored(stored),
      .coverage(s1_coverage),
      .depth(sample_depths(s1_depth)),
      .state(s1_state),
      .coverage_out(tested_coverage),
      .write_data(s1_write_data),
      .write_mask(s1_write_mask)
  );

  assign s1_write = s1_test & (|s1_write_mask);

  // stage 2
  reg [QUAD_SAMPLES-1:0] s2_coverage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_coverage <= s1_test ? tested_coverage : s1_coverage;
      out_depth   <= s1_depth;
      out_payload <= s1_payload;
    end
  end

  assign out_coverage = from_samples(s2_coverage);

endmodule
