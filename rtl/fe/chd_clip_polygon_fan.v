module chd_clip_polygon_fan (
    clk,
    rst_n,
    flush,
    issue,
    issue_index,
    entry_index,
    entry,
    late_index,
    late_entry,
    project_issue,
    project_entry,
    projected_x,
    projected_y,
    projected_z,
    projected_bad,
    segment,
    source_number,
    no_cull,
    fan_load,
    emit_load,
    emit_data,
    bad,
    busy
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter MAX_VERTICES = 10;
  parameter SLOT_W = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CORNER_W = 4 * FP32_W;
  localparam PROJECT_AT = FP_RECIP_LATENCY + 2 * FP_MUL_LATENCY + FP_ADD_LATENCY +
      FP_F2I_LATENCY + 1;
  localparam LATE_AT = PROJECT_AT - FP_F2I_LATENCY - 1;
  localparam LATE_W = 3 * FP32_W;
  localparam WEIGHT_F2I_W = SRC_WEIGHT_W + 1;
  localparam WEIGHT_FRAC = 20;

  // finished corners with X, Y, Z, w and the two weights
  localparam FINAL_W = VERTEX_W + FP32_W + 2 * SRC_WEIGHT_W;
  localparam FINAL_W_LSB = VERTEX_W;
  localparam FINAL_WEIGHT1 = VERTEX_W + FP32_W;
  localparam FINAL_WEIGHT2 = FINAL_WEIGHT1 + SRC_WEIGHT_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire issue;
  input wire [SLOT_W-1:0] issue_index;
  output wire [SLOT_W-1:0] entry_index;
  input wire [CORNER_W-1:0] entry;
  output wire [SLOT_W-1:0] late_index;
  input wire [LATE_W-1:0] late_entry;
  output wire project_issue;
  output wire [CORNER_W-1:0] project_entry;
  input wire [FIX_W-1:0] projected_x;
  input wire [FIX_W-1:0] projected_y;
  input wire [DEPTH_W-1:0] projected_z;
  input wire projected_bad;
  input wire segment;
  input wire [31:0] source_number;
  input wire no_cull;
  input wire [SLOT_W-1:0] fan_load;
  input wire emit_load;
  output reg [STOK_W-1:0] emit_data;
  output wire bad;
  output wire busy;

  // issue stage
  reg s1_valid;
  reg [SLOT_W-1:0] s1_index;
  reg s2_valid;
  reg [SLOT_W-1:0] s2_index;
  reg [PROJECT_AT:1] valid_at;
  reg [SLOT_W-1:0] index_at[1:PROJECT_AT];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_index <= {SLOT_W{1'b0}};
      s2_valid <= 1'b0;
      valid_at <= {PROJECT_AT{1'b0}};
    end else if (flush) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      valid_at <= {PROJECT_AT{1'b0}};
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      valid_at <= {valid_at[PROJECT_AT-1:1], s2_valid};
      if (issue) begin
        s1_index <= issue_index;
      end
    end
  end

  assign entry_index = s1_index;

  always @(posedge clk) begin
    s2_index <= s1_index;
    index_at[1] <= s2_index;
    for (stage = 2; stage <= PROJECT_AT; stage = stage + 1) begin
      index_at[stage] <= index_at[stage-1];
    end
  end

  // divide, viewport and fixed point in the vertex pipeline; the polygon
  // buffer returns the entry a clock after its index
  assign project_issue = s2_valid;
  assign project_entry = entry;

  // w and the two weights are read again near the end, where the weights
  // become source-record units, and arrive a clock after the index
  reg [FP32_W-1:0] w_at[1:FP_F2I_LATENCY];
  integer late_stage;

  assign late_index = index_at[LATE_AT];

  always @(posedge clk) begin
    w_at[1] <= late_entry[0+:FP32_W];
    for (late_stage = 2; late_stage <= FP_F2I_LATENCY; late_stage = late_stage + 1) begin
      w_at[late_stage] <= w_at[late_stage-1];
    end
  end

  wire [WEIGHT_F2I_W-1:0] weight1_fixed;
  wire [WEIGHT_F2I_W-1:0] weight2_fixed;

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fp_f2i #(
      .OUT_W(WEIGHT_F2I_W),
      .SCALE(WEIGHT_FRAC)
  ) fix_weight1 (
      .clk         (clk),
      .en          (1'b1),
      .a           (late_entry[FP32_W+:FP32_W]),
      .y           (weight1_fixed),
      .out_of_range()
  );

  chd_fp_f2i #(
      .OUT_W(WEIGHT_F2I_W),
      .SCALE(WEIGHT_FRAC)
  ) fix_weight2 (
      .clk         (clk),
      .en          (1'b1),
      .a           (late_entry[2*FP32_W+:FP32_W]),
      .y           (weight2_fixed),
      .out_of_range()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire weight1_negative = weight1_fixed[WEIGHT_F2I_W-1];
  wire weight2_negative = weight2_fixed[WEIGHT_F2I_W-1];
  wire weight1_above = ~weight1_negative & (weight1_fixed > {1'b0, SRC_WEIGHT_ONE});
  wire weight2_above = ~weight2_negative & (weight2_fixed > {1'b0, SRC_WEIGHT_ONE});
  wire [SRC_WEIGHT_W-1:0] projected_weight1 = weight1_negative ? {SRC_WEIGHT_W{1'b0}} :
      weight1_above ? SRC_WEIGHT_ONE : weight1_fixed[SRC_WEIGHT_W-1:0];
  wire [SRC_WEIGHT_W-1:0] projected_weight2 = weight2_negative ? {SRC_WEIGHT_W{1'b0}} :
      weight2_above ? SRC_WEIGHT_ONE : weight2_fixed[SRC_WEIGHT_W-1:0];
  wire [FP32_W-1:0] projected_w = w_at[FP_F2I_LATENCY];

  wire done = valid_at[PROJECT_AT];
  wire [SLOT_W-1:0] done_index = index_at[PROJECT_AT];
  reg [FINAL_W-1:0] corners[0:MAX_VERTICES-1];

  always @(posedge clk) begin
    if (done) begin
      corners[done_index] <= {
        projected_weight2, projected_weight1, projected_w, projected_z, projected_y, projected_x
      };
    end
  end

  assign bad  = done & projected_bad;
  assign busy = s1_valid | s2_valid | (|valid_at);

  // fan corners 0, k and k + 1, or 0 and 1 for a segment
  wire [FINAL_W-1:0] fan_corner0 = corners[0];
  wire [FINAL_W-1:0] fan_corner1 = corners[fan_load];
  wire [FINAL_W-1:0] fan_corner2 = segment ? {FINAL_W{1'b0}} : corners[fan_load+1'b1];
  reg  [ STOK_W-1:0] fan_token;

  always @(*) begin
    fan_token = {STOK_W{1'b0}};
    fan_token[STOK_KIND_LSB+:2] = STOK_TRI;
    fan_token[STOK_V0_LSB+:VERTEX_W] = fan_corner0[VERTEX_W-1:0];
    fan_token[STOK_V1_LSB+:VERTEX_W] = fan_corner1[VERTEX_W-1:0];
    fan_token[STOK_V2_LSB+:VERTEX_W] = fan_corner2[VERTEX_W-1:0];
    fan_token[STOK_SOURCE_LSB+SRC_NUMBER_LSB+:32] = source_number;
    fan_token[STOK_SOURCE_LSB+SRC_W0_LSB+:FP32_W] = fan_corner0[FINAL_W_LSB+:FP32_W];
    fan_token[STOK_SOURCE_LSB+SRC_W1_LSB+:FP32_W] = fan_corner1[FINAL_W_LSB+:FP32_W];
    fan_token[STOK_SOURCE_LSB+SRC_W2_LSB+:FP32_W] = fan_corner2[FINAL_W_LSB+:FP32_W];
    fan_token[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+:SRC_WEIGHT_W] =
        fan_corner0[FINAL_WEIGHT1+:SRC_WEIGHT_W];
    fan_token[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+SRC_WEIGHT_W+:SRC_WEIGHT_W] =
        fan_corner0[FINAL_WEIGHT2+:SRC_WEIGHT_W];
    fan_token[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+2*SRC_WEIGHT_W+:SRC_WEIGHT_W] =
        fan_corner1[FINAL_WEIGHT1+:SRC_WEIGHT_W];
    fan_token[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+3*SRC_WEIGHT_W+:SRC_WEIGHT_W] =
        fan_corner1[FINAL_WEIGHT2+:SRC_WEIGHT_W];
    fan_token[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+4*SRC_WEIGHT_W+:SRC_WEIGHT_W] =
        fan_corner2[FINAL_WEIGHT1+:SRC_WEIGHT_W];
    fan_token[STOK_SOURCE_LSB+SRC_WEIGHTS_LSB+5*SRC_WEIGHT_W+:SRC_WEIGHT_W] =
        fan_corner2[FINAL_WEIGHT2+:SRC_WEIGHT_W];
    fan_token[STOK_NO_CULL] = no_cull;
  end

  always @(posedge clk) begin
    if (emit_load) begin
      emit_data <= fan_token;
    end
  end

endmodule
