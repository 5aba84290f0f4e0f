module chd_zs_test (
    stored,
    coverage,
    depth,
    state,
    coverage_out,
    write_data,
    write_mask
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  // most of the shared sizes are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZS_SAMPLE_W = DEPTH_W + STENCIL_W;
  localparam ZS_QUAD_W = QUAD_SAMPLES * ZS_SAMPLE_W;
  localparam ZS_STATE_W = SR_DEPTH_PASS_OP_LSB + 3;

  input wire [ZS_QUAD_W-1:0] stored;
  input wire [QUAD_SAMPLES-1:0] coverage;
  input wire [QUAD_SAMPLES*DEPTH_W-1:0] depth;
  input wire [ZS_STATE_W-1:0] state;
  output reg [QUAD_SAMPLES-1:0] coverage_out;
  output reg [ZS_QUAD_W-1:0] write_data;
  output reg [QUAD_SAMPLES-1:0] write_mask;

  wire [2:0] depth_func = state[SR_DEPTH_FUNC_LSB+:3];
  wire depth_test = state[SR_DEPTH_TEST_EN];
  wire depth_write = state[SR_DEPTH_WRITE_EN];
  wire stencil_enable = state[SR_STENCIL_EN];
  wire [2:0] stencil_func = state[SR_STENCIL_FUNC_LSB+:3];
  wire [STENCIL_W-1:0] stencil_ref = state[SR_STENCIL_REF_LSB+:STENCIL_W];
  wire [STENCIL_W-1:0] read_mask = state[SR_STENCIL_READ_MASK_LSB+:STENCIL_W];
  wire [STENCIL_W-1:0] stencil_write_mask = state[SR_STENCIL_WRITE_MASK_LSB+:STENCIL_W];
  wire [2:0] stencil_fail_op = state[SR_STENCIL_FAIL_OP_LSB+:3];
  wire [2:0] depth_fail_op = state[SR_DEPTH_FAIL_OP_LSB+:3];
  wire [2:0] depth_pass_op = state[SR_DEPTH_PASS_OP_LSB+:3];
  wire [STENCIL_W-1:0] masked_ref = stencil_ref & read_mask;

  function automatic compare;
    input [2:0] func;
    input less;
    input equal;
    begin
      case (func)
        CMP_NEVER: compare = 1'b0;
        CMP_LESS: compare = less;
        CMP_EQUAL: compare = equal;
        CMP_LEQUAL: compare = less | equal;
        CMP_GREATER: compare = ~less & ~equal;
        CMP_NOTEQUAL: compare = ~equal;
        CMP_GEQUAL: compare = ~less;
        default: compare = 1'b1;
      endcase
    end
  endfunction

  function automatic [STENCIL_W-1:0] stencil_op;
    input [2:0] op;
    input [STENCIL_W-1:0] value;
    input [STENCIL_W-1:0] reference;
    begin
      case (op)
        SOP_KEEP: stencil_op = value;
        SOP_ZERO: stencil_op = {STENCIL_W{1'b0}};
        SOP_REPLACE: stencil_op = reference;
        SOP_INCR_SAT: stencil_op = (&value) ? value : value + 1'b1;
        SOP_DECR_SAT: stencil_op = (|value) ? value - 1'b1 : value;
        SOP_INVERT: stencil_op = ~value;
        SOP_INCR_WRAP: stencil_op = value + 1'b1;
        default: stencil_op = value - 1'b1;
      endcase
    end
  endfunction

  integer i;
  reg [DEPTH_W-1:0] stored_depth;
  reg [STENCIL_W-1:0] stored_stencil;
  reg [DEPTH_W-1:0] sample_depth;
  reg [STENCIL_W-1:0] masked_stored;
  reg stencil_pass;
  reg depth_pass;
  reg store_depth;
  reg [2:0] op;
  reg [STENCIL_W-1:0] op_value;
  reg [STENCIL_W-1:0] new_stencil;

  always @(*) begin
    for (i = 0; i < QUAD_SAMPLES; i = i + 1) begin
      stored_depth = stored[ZS_SAMPLE_W*i+:DEPTH_W];
      stored_stencil = stored[ZS_SAMPLE_W*i+DEPTH_W+:STENCIL_W];
      sample_depth = depth[DEPTH_W*i+:DEPTH_W];
      masked_stored = stored_stencil & read_mask;

      // stencil first, then depth
      stencil_pass = ~stencil_enable |
          compare(stencil_func, masked_ref < masked_stored, masked_ref == masked_stored);
      depth_pass = ~depth_test |
          compare(depth_func, sample_depth < stored_depth, sample_depth == stored_depth);

      if (!stencil_pass) begin
        op = stencil_fail_op;
      end else if (!depth_pass) begin
        op = depth_fail_op;
      end else begin
        op = depth_pass_op;
      end
      op_value = stencil_op(op, stored_stencil, stencil_ref);
      new_stencil = stencil_enable ?
          (stored_stencil & ~stencil_write_mask) | (op_value & stencil_write_mask) : stored_stencil;
      store_depth = stencil_pass & depth_pass & depth_test & depth_write;

      coverage_out[i] = coverage[i] & stencil_pass & depth_pass;
      write_mask[i] = coverage[i] & (stencil_enable | store_depth);
      write_data[ZS_SAMPLE_W*i+:ZS_SAMPLE_W] = write_mask[i] ?
          {new_stencil, store_depth ? sample_depth : stored_depth} :
          stored[ZS_SAMPLE_W*i+:ZS_SAMPLE_W];
    end
  end

endmodule
