module chd_clip_polygon_edge (
    clk,
    rst_n,
    flush,
    issue,
    issue_crossing,
    issue_first,
    issue_second,
    issue_slot,
    first_entry,
    second_entry,
    first_distance,
    second_distance,
    diff_reading,
    diff_near_index,
    diff_far_index,
    sum_near_index,
    diff_near_entry,
    diff_far_entry,
    sum_near_entry,
    divide_issue,
    divide_dividend,
    divide_divisor,
    divide_quotient,
    done,
    done_upper,
    done_slot,
    result,
    bad,
    busy,
    share_product,
    share_sum,
    operand_p,
    operand_a,
    operand_q,
    operand_b
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter SLOT_W = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CORNER_W = 4 * FP32_W;
  localparam ENTRY_W = 6 * FP32_W;
  localparam LERP_LANES = 3;
  localparam HALF_W = LERP_LANES * FP32_W;

  // pipeline positions, in cycles after the distances reach the arithmetic
  localparam EDGE_Q_AT = FP_ADD_LATENCY;
  localparam EDGE_R_AT = EDGE_Q_AT + FP_RECIP_LATENCY;
  localparam EDGE_T_AT = EDGE_R_AT + FP_MUL_LATENCY;
  localparam EDGE_DIFF_READ_AT = EDGE_T_AT - FP_ADD_LATENCY - 1;
  localparam EDGE_P_AT = EDGE_T_AT + FP_MUL_LATENCY;
  localparam EDGE_SUM_READ_AT = EDGE_P_AT - 1;
  localparam EDGE_DONE_AT = EDGE_P_AT + FP_ADD_LATENCY;
  localparam EDGE_LAST_AT = EDGE_DONE_AT + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire issue;
  input wire issue_crossing;
  input wire [SLOT_W-1:0] issue_first;
  input wire [SLOT_W-1:0] issue_second;
  input wire [SLOT_W-1:0] issue_slot;
  input wire [ENTRY_W-1:0] first_entry;
  input wire [ENTRY_W-1:0] second_entry;
  input wire [FP32_W-1:0] first_distance;
  input wire [FP32_W-1:0] second_distance;
  output wire diff_reading;
  output wire [SLOT_W-1:0] diff_near_index;
  output wire [SLOT_W-1:0] diff_far_index;
  output wire [SLOT_W-1:0] sum_near_index;
  input wire [ENTRY_W-1:0] diff_near_entry;
  input wire [ENTRY_W-1:0] diff_far_entry;
  input wire [ENTRY_W-1:0] sum_near_entry;
  output wire divide_issue;
  output wire [FP32_W-1:0] divide_dividend;
  output wire [FP32_W-1:0] divide_divisor;
  input wire [FP32_W-1:0] divide_quotient;
  output wire done;
  output wire done_upper;
  output wire [SLOT_W-1:0] done_slot;
  output wire [HALF_W-1:0] result;
  output wire bad;
  output wire busy;
  input wire share_product;
  input wire share_sum;
  input wire [FP32_W-1:0] operand_p;
  input wire [FP32_W-1:0] operand_a;
  input wire [FP32_W-1:0] operand_q;
  input wire [FP32_W-1:0] operand_b;

  /* verilator lint_off UNUSEDSIGNAL */
  function not_finite;
    input [FP32_W-1:0] value;
    begin
      not_finite = (value[30:23] == 8'hFF);
    end
  endfunction

  // x, y, z, w as one key, x most significant
  function [CORNER_W-1:0] entry_key;
    input [ENTRY_W-1:0] entry;
    begin
      entry_key = {
        entry[0+:FP32_W], entry[FP32_W+:FP32_W], entry[2*FP32_W+:FP32_W], entry[3*FP32_W+:FP32_W]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // issue stage
  reg s1_valid;
  reg [SLOT_W-1:0] s1_first;
  reg [SLOT_W-1:0] s1_second;
  reg [SLOT_W-1:0] s1_slot;
  reg s2_valid;
  reg [EDGE_LAST_AT:1] valid_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_first  <= {SLOT_W{1'b0}};
      s1_second <= {SLOT_W{1'b0}};
      s1_slot   <= {SLOT_W{1'b0}};
      s2_valid  <= 1'b0;
      valid_at  <= {EDGE_LAST_AT{1'b0}};
    end else if (flush) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      valid_at <= {EDGE_LAST_AT{1'b0}};
    end else begin
      s1_valid <= issue & issue_crossing;
      s2_valid <= s1_valid;
      valid_at <= {valid_at[EDGE_LAST_AT-1:1], s2_valid};
      if (issue) begin
        s1_first  <= issue_first;
        s1_second <= issue_second;
        s1_slot   <= issue_slot;
      end
    end
  end

  // the endpoint with the smaller key is the near one, so a shared edge is
  // cut by the same arithmetic from both sides
  wire first_is_near = (entry_key(first_entry) < entry_key(second_entry));
  reg [SLOT_W-1:0] s2_near;
  reg [SLOT_W-1:0] s2_far;
  reg [SLOT_W-1:0] s2_slot;
  reg [FP32_W-1:0] s2_distance_near;
  reg [FP32_W-1:0] s2_distance_far;
  reg [SLOT_W-1:0] near_at[1:EDGE_SUM_READ_AT];
  reg [SLOT_W-1:0] far_at[1:EDGE_DIFF_READ_AT];
  reg [SLOT_W-1:0] slot_at[1:EDGE_LAST_AT];
  integer stage;

  // the endpoint reads follow the issue index, so the clock after a crossing
  // edge keeps its choice for the second half
  always @(posedge clk) begin
    if (s1_valid) begin
      s2_near <= first_is_near ? s1_first : s1_second;
      s2_far <= first_is_near ? s1_second : s1_first;
      s2_distance_near <= first_is_near ? first_distance : second_distance;
      s2_distance_far <= first_is_near ? second_distance : first_distance;
    end
    s2_slot <= s1_slot;
    near_at[1] <= s2_near;
    far_at[1] <= s2_far;
    slot_at[1] <= s2_slot;
    for (stage = 2; stage <= EDGE_SUM_READ_AT; stage = stage + 1) begin
      near_at[stage] <= near_at[stage-1];
    end
    for (stage = 2; stage <= EDGE_DIFF_READ_AT; stage = stage + 1) begin
      far_at[stage] <= far_at[stage-1];
    end
    for (stage = 2; stage <= EDGE_LAST_AT; stage = stage + 1) begin
      slot_at[stage] <= slot_at[stage-1];
    end
  end

  // endpoints read again for the differences and for the final sums, with
  // the data a clock later; the next crossing edge is at least two clocks
  // behind, so each read repeats for the second half of the interpolation
  assign diff_reading = valid_at[EDGE_DIFF_READ_AT] | valid_at[EDGE_DIFF_READ_AT+1];
  assign diff_near_index = near_at[EDGE_DIFF_READ_AT];
  assign diff_far_index = far_at[EDGE_DIFF_READ_AT];
  assign sum_near_index = near_at[EDGE_SUM_READ_AT];

  // the division of t goes through the vertex divide as soon as q is known
  wire [FP32_W-1:0] q;

  chd_clip_intersect #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) crossing (
      .clk          (clk),
      .q_issue      (s2_valid),
      .distance_near(s2_distance_near),
      .distance_far (s2_distance_far),
      .diff_near    (diff_near_entry),
      .diff_far     (diff_far_entry),
      .sum_near     (sum_near_entry),
      .diff_upper   (valid_at[EDGE_DIFF_READ_AT+2]),
      .step_upper   (valid_at[EDGE_T_AT+1]),
      .sum_upper    (valid_at[EDGE_P_AT+1]),
      .q            (q),
      .quotient_near(divide_dividend),
      .t            (divide_quotient),
      .result       (result),
      .share_product(share_product),
      .share_sum    (share_sum),
      .operand_p    (operand_p),
      .operand_a    (operand_a),
      .operand_q    (operand_q),
      .operand_b    (operand_b)
  );

  assign divide_issue   = valid_at[EDGE_Q_AT];
  assign divide_divisor = q;

  // a non-finite denominator or intersection drops the primitive
  reg result_bad;
  integer k;

  always @(*) begin
    result_bad = 1'b0;
    for (k = 0; k < LERP_LANES; k = k + 1) begin
      result_bad = result_bad | not_finite(result[k*FP32_W+:FP32_W]);
    end
  end

  assign done_upper = valid_at[EDGE_LAST_AT];
  assign done = valid_at[EDGE_DONE_AT] | done_upper;
  assign done_slot = done_upper ? slot_at[EDGE_LAST_AT] : slot_at[EDGE_DONE_AT];
  assign bad = (valid_at[EDGE_Q_AT] & not_finite(q)) | (done & result_bad);
  assign busy = s1_valid | s2_valid | (|valid_at);

endmodule
