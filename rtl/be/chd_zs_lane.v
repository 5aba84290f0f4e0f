module chd_zs_lane (
    clk,
    rst_n,
    in_valid,
    in_test,
    in_set,
    in_bank,
    in_addr,
    in_coverage,
    in_depth,
    in_state,
    in_clear,
    in_clear_value,
    in_payload,
    s1_set,
    s1_bank,
    ram_rd_data,
    fwd_valid,
    fwd_set,
    fwd_bank,
    fwd_addr,
    fwd_data,
    fwd_mask,
    out_valid,
    out_coverage,
    out_depth,
    out_payload,
    wr_valid,
    wr_set,
    wr_bank,
    wr_addr,
    wr_data,
    wr_mask,
    old_valid,
    old_set,
    old_bank,
    old_addr,
    old_data,
    old_mask
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter PAYLOAD_W = 1;
  parameter FWD_SOURCES = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZS_SAMPLE_W = DEPTH_W + STENCIL_W;
  localparam ZS_QUAD_W = QUAD_SAMPLES * ZS_SAMPLE_W;
  localparam ZS_STATE_W = SR_DEPTH_PASS_OP_LSB + 3;
  localparam ZS_ADDR_W = 2 * QUAD_COORD_W - 1;

  input wire clk;
  input wire rst_n;

  // stage 0, the cycle of the ram read
  input wire in_valid;
  input wire in_test;
  input wire in_set;
  input wire in_bank;
  input wire [ZS_ADDR_W-1:0] in_addr;
  input wire [QUAD_COVERAGE_W-1:0] in_coverage;
  input wire [QUAD_DEPTHS_W-1:0] in_depth;
  input wire [ZS_STATE_W-1:0] in_state;
  input wire in_clear;
  input wire [ZS_SAMPLE_W-1:0] in_clear_value;
  input wire [PAYLOAD_W-1:0] in_payload;

  // stage 1, read data of the ram named by s1_set and s1_bank
  output reg s1_set;
  output reg s1_bank;
  input wire [ZS_QUAD_W-1:0] ram_rd_data;

  // writes not yet seen by the stage 1 read, older first
  input wire [FWD_SOURCES-1:0] fwd_valid;
  input wire [FWD_SOURCES-1:0] fwd_set;
  input wire [FWD_SOURCES-1:0] fwd_bank;
  input wire [FWD_SOURCES*ZS_ADDR_W-1:0] fwd_addr;
  input wire [FWD_SOURCES*ZS_QUAD_W-1:0] fwd_data;
  input wire [FWD_SOURCES*QUAD_SAMPLES-1:0] fwd_mask;

  // stage 2 result and write
  output reg out_valid;
  output wire [QUAD_COVERAGE_W-1:0] out_coverage;
  output reg [QUAD_DEPTHS_W-1:0] out_depth;
  output reg [PAYLOAD_W-1:0] out_payload;
  output reg wr_valid;
  output reg wr_set;
  output reg wr_bank;
  output reg [ZS_ADDR_W-1:0] wr_addr;
  output reg [ZS_QUAD_W-1:0] wr_data;
  output reg [QUAD_SAMPLES-1:0] wr_mask;

  // stage 3, the write of the cycle before
  output reg old_valid;
  output reg old_set;
  output reg old_bank;
  output reg [ZS_ADDR_W-1:0] old_addr;
  output reg [ZS_QUAD_W-1:0] old_data;
  output reg [QUAD_SAMPLES-1:0] old_mask;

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
  reg s1_test;
  reg [ZS_ADDR_W-1:0] s1_addr;
  reg [QUAD_SAMPLES-1:0] s1_coverage;
  reg [QUAD_DEPTHS_W-1:0] s1_depth;
  reg [ZS_STATE_W-1:0] s1_state;
  reg s1_clear;
  reg [ZS_SAMPLE_W-1:0] s1_clear_value;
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
      s1_addr <= in_addr;
      s1_coverage <= to_samples(in_coverage);
      s1_depth <= in_depth;
      s1_state <= in_state;
      s1_clear <= in_clear;
      s1_clear_value <= in_clear_value;
      s1_payload <= in_payload;
    end
  end

  // stored quad: clear value or ram, then the newer writes on top
  integer f;
  integer s;
  reg [ZS_QUAD_W-1:0] stored;

  always @(*) begin
    stored = s1_clear ? {QUAD_SAMPLES{s1_clear_value}} : ram_rd_data;
    for (f = 0; f < FWD_SOURCES; f = f + 1) begin
      for (s = 0; s < QUAD_SAMPLES; s = s + 1) begin
        if (fwd_valid[f] && fwd_set[f] == s1_set && fwd_bank[f] == s1_bank &&
            fwd_addr[f*ZS_ADDR_W+:ZS_ADDR_W] == s1_addr && fwd_mask[f*QUAD_SAMPLES+s]) begin
          stored[ZS_SAMPLE_W*s+:ZS_SAMPLE_W] = fwd_data[f*ZS_QUAD_W+ZS_SAMPLE_W*s+:ZS_SAMPLE_W];
        end
      end
    end
  end

  wire [QUAD_SAMPLES-1:0] tested_coverage;
  wire [ZS_QUAD_W-1:0] test_data;
  wire [QUAD_SAMPLES-1:0] test_mask;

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
      .write_data(test_data),
      .write_mask(test_mask)
  );

  // a write to a cleared quad fills all of it, so its clear flag can go
  wire s1_write = s1_test & (|test_mask);
  wire [QUAD_SAMPLES-1:0] s1_mask = s1_clear ? {QUAD_SAMPLES{1'b1}} : test_mask;

  // stage 2
  reg [QUAD_SAMPLES-1:0] s2_coverage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      wr_valid  <= 1'b0;
      old_valid <= 1'b0;
    end else begin
      out_valid <= s1_valid;
      wr_valid  <= s1_write;
      old_valid <= wr_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_coverage <= s1_test ? tested_coverage : s1_coverage;
      out_depth   <= s1_depth;
      out_payload <= s1_payload;
    end
    if (s1_write) begin
      wr_set  <= s1_set;
      wr_bank <= s1_bank;
      wr_addr <= s1_addr;
      wr_data <= test_data;
      wr_mask <= s1_mask;
    end
    if (wr_valid) begin
      old_set  <= wr_set;
      old_bank <= wr_bank;
      old_addr <= wr_addr;
      old_data <= wr_data;
      old_mask <= wr_mask;
    end
  end

  assign out_coverage = from_samples(s2_coverage);

endmodule
