module chd_clip_polygon (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_data,
    in_kind,
    in_clip,
    in_clip_vertices,
    in_clip_segment,
    out_valid,
    out_ready,
    out_data,
    out_kind,
    busy
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_TRIANGLE = 2'd0;
  localparam [KIND_W-1:0] KIND_SEGMENT = 2'd1;
  localparam CORNER_W = 4 * FP32_W;

  // two banks sized for the largest polygon, a triangle after seven planes
  localparam MAX_VERTICES = 10;
  localparam SLOT_W = 4;
  localparam ENTRIES = 2 * MAX_VERTICES;
  localparam ENTRY_W = 6 * FP32_W;
  localparam ENTRY_X = 0;
  localparam ENTRY_Y = FP32_W;
  localparam ENTRY_Z = 2 * FP32_W;
  localparam ENTRY_W_LSB = 3 * FP32_W;
  localparam ENTRY_B1 = 4 * FP32_W;
  localparam ENTRY_B2 = 5 * FP32_W;

  // planes in clipping order
  localparam PLANE_W = 3;
  localparam [PLANE_W-1:0] PLANE_WMIN = 3'd0;
  localparam [PLANE_W-1:0] PLANE_LAST = 3'd6;
  localparam PLANES = 7;
  localparam DISTANCE_SLOTS = PLANES * MAX_VERTICES;
  localparam DISTANCE_SLOT_W = 7;

  localparam [FP32_W-1:0] FP_BAND = 32'h45800000;
  localparam [FP32_W-1:0] FP_SEGMENT_BAND = 32'h457C0000;
  localparam [FP32_W-1:0] FP_WEIGHT_ONE = 32'h3F800000;
  localparam SIGN = FP32_W - 1;

  // band constants: offset + 4096 and 4096 - offset, for x then y
  localparam CONSTANTS = 4;
  localparam [1:0] CONST_X_LOW = 2'd0;
  localparam [1:0] CONST_X_HIGH = 2'd1;
  localparam [1:0] CONST_Y_LOW = 2'd2;
  localparam [1:0] CONST_Y_HIGH = 2'd3;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_CONST = 3'd1;
  localparam [STATE_W-1:0] ST_DISTANCE = 3'd2;
  localparam [STATE_W-1:0] ST_DECIDE = 3'd3;
  localparam [STATE_W-1:0] ST_EDGE = 3'd4;
  localparam [STATE_W-1:0] ST_PROJECT = 3'd5;
  localparam [STATE_W-1:0] ST_EMIT = 3'd6;

  // pipeline positions, in cycles after the operands reach the arithmetic
  localparam DISTANCE_AT = FP_MUL_LATENCY + FP_ADD_LATENCY;
  localparam EDGE_Q_AT = FP_ADD_LATENCY;
  localparam EDGE_R_AT = EDGE_Q_AT + FP_RECIP_LATENCY;
  localparam EDGE_T_AT = EDGE_R_AT + FP_MUL_LATENCY;
  localparam EDGE_DIFF_READ_AT = EDGE_T_AT - FP_ADD_LATENCY - 1;
  localparam EDGE_P_AT = EDGE_T_AT + FP_MUL_LATENCY;
  localparam EDGE_SUM_READ_AT = EDGE_P_AT - 1;
  localparam EDGE_DONE_AT = EDGE_P_AT + FP_ADD_LATENCY;
  localparam PROJECT_AT = FP_RECIP_LATENCY + 2 * FP_MUL_LATENCY + FP_ADD_LATENCY +
      FP_F2I_LATENCY + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  output wire in_ready;
  input wire [STOK_W-1:0] in_data;
  input wire [KIND_W-1:0] in_kind;
  input wire in_clip;
  input wire [3*CORNER_W-1:0] in_clip_vertices;
  input wire in_clip_segment;
  output wire out_valid;
  input wire out_ready;
  output wire [STOK_W-1:0] out_data;
  output wire [KIND_W-1:0] out_kind;
  output wire busy;

  function [FP32_W-1:0] flushed;
    input [FP32_W-1:0] value;
    begin
      flushed = (value[30:23] == 8'd0) ? {value[SIGN], {(FP32_W - 1) {1'b0}}} : value;
    end
  endfunction

  function [FP32_W-1:0] negated;
    input [FP32_W-1:0] value;
    begin
      negated = {~value[SIGN], value[SIGN-1:0]};
    end
  endfunction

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
        entry[ENTRY_X+:FP32_W],
        entry[ENTRY_Y+:FP32_W],
        entry[ENTRY_Z+:FP32_W],
        entry[ENTRY_W_LSB+:FP32_W]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // control state
  reg [STATE_W-1:0] state;
  reg [PLANE_W-1:0] plane;
  reg [SLOT_W-1:0] count;
  reg [SLOT_W-1:0] next_count;
  reg [SLOT_W-1:0] issue_index;
  reg [PLANE_W-1:0] issue_plane;
  reg issue_done;
  reg [SLOT_W-1:0] running_slot;
  reg source_bank;
  reg segment;
  reg dropped;
  reg [MAX_VERTICES-1:0] outside_plane[0:PLANES-1];
  reg [PLANES-1:0] distance_bad;
  reg emit_valid;
  reg [SLOT_W-1:0] fan_index;

  assign busy = (state != ST_IDLE);

  // items that need no clipping pass straight through while the clipper is idle
  wire capture = (state == ST_IDLE) & in_valid & in_clip & out_ready;
  wire pass = in_valid & ~in_clip & out_ready & ~busy;
  reg [STOK_W-1:0] emit_data;
  wire emit_fire = emit_valid & out_ready;

  assign in_ready  = out_ready & ~busy;
  assign out_valid = busy ? emit_valid : (in_valid & ~in_clip);
  assign out_data  = busy ? emit_data : in_data;
  assign out_kind  = busy ? (segment ? KIND_SEGMENT : KIND_TRIANGLE) : in_kind;

  // viewport words from the state tokens that pass
  reg [FP32_W-1:0] scale_x;
  reg [FP32_W-1:0] scale_y;
  reg [FP32_W-1:0] offset_x;
  reg [FP32_W-1:0] offset_y;
  wire state_token = pass & (in_kind == KIND_TRIANGLE) & (in_data[STOK_KIND_LSB+:2] == STOK_STATE);
  wire [4:0] state_index = in_data[STOK_INDEX_LSB+:5];
  wire [FP32_W-1:0] state_value = in_data[STOK_VALUE_LSB+:FP32_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_x  <= {FP32_W{1'b0}};
      scale_y  <= {FP32_W{1'b0}};
      offset_x <= {FP32_W{1'b0}};
      offset_y <= {FP32_W{1'b0}};
    end else if (state_token) begin
      if (state_index == SW_VP_SCALE_X) begin
        scale_x <= state_value;
      end
      if (state_index == SW_VP_OFFSET_X) begin
        offset_x <= state_value;
      end
      if (state_index == SW_VP_SCALE_Y) begin
        scale_y <= state_value;
      end
      if (state_index == SW_VP_OFFSET_Y) begin
        offset_y <= state_value;
      end
    end
  end

  // source fields of the clipped primitive
  reg [31:0] source_number;
  reg no_cull;

  always @(posedge clk) begin
    if (capture) begin
      source_number <= in_data[STOK_SOURCE_LSB+SRC_NUMBER_LSB+:32];
      no_cull       <= in_data[STOK_NO_CULL];
    end
  end

  // polygon buffer, entry b * MAX_VERTICES + i
  reg [ENTRY_W-1:0] entries [       0:ENTRIES-1];
  reg [ FP32_W-1:0] distance[0:DISTANCE_SLOTS-1];
  reg [ FP32_W-1:0] band    [     0:CONSTANTS-1];

  function automatic [4:0] entry_at;
    input bank;
    input [SLOT_W-1:0] slot;
    begin
      entry_at = bank ? ({1'b0, slot} + 5'd10) : {1'b0, slot};
    end
  endfunction

  // distances of every remaining plane, plane * MAX_VERTICES + i
  function [DISTANCE_SLOT_W-1:0] distance_at;
    input [PLANE_W-1:0] plane_number;
    input [SLOT_W-1:0] slot;
    begin
      distance_at = {plane_number, 3'b000} + {3'b000, plane_number, 1'b0} + {3'b000, slot};
    end
  endfunction

  wire [ENTRY_W-1:0] corner_entry[0:2];
  genvar k;

  generate
    for (k = 0; k < 3; k = k + 1) begin : gen_corner
      wire [CORNER_W-1:0] corner = in_clip_vertices[k*CORNER_W+:CORNER_W];
      assign corner_entry[k] = {
        (k == 2) ? FP_WEIGHT_ONE : {FP32_W{1'b0}},
        (k == 1) ? FP_WEIGHT_ONE : {FP32_W{1'b0}},
        flushed(corner[3*FP32_W+:FP32_W]),
        flushed(corner[2*FP32_W+:FP32_W]),
        flushed(corner[FP32_W+:FP32_W]),
        flushed(corner[0+:FP32_W])
      };
    end
  endgenerate

  // distance pipeline
  reg distance_s1_valid;
  reg distance_s1_const;
  reg [SLOT_W-1:0] distance_s1_index;
  reg [PLANE_W-1:0] distance_s1_plane;
  reg distance_s2_valid;
  reg distance_s2_const;
  reg [SLOT_W-1:0] distance_s2_index;
  reg [PLANE_W-1:0] distance_s2_plane;
  reg [DISTANCE_AT:1] distance_valid_at;
  reg distance_const_at[1:DISTANCE_AT];
  reg [SLOT_W-1:0] distance_index_at[1:DISTANCE_AT];
  reg [PLANE_W-1:0] distance_plane_at[1:DISTANCE_AT];
  integer distance_stage;
  integer edge_stage;
  integer project_stage;

  // the weights take no part in the distances
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] distance_entry = entries[entry_at(source_bank, distance_s1_index)];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FP32_W-1:0] vertex_x = distance_entry[ENTRY_X+:FP32_W];
  wire [FP32_W-1:0] vertex_y = distance_entry[ENTRY_Y+:FP32_W];
  wire [FP32_W-1:0] vertex_z = distance_entry[ENTRY_Z+:FP32_W];
  wire [FP32_W-1:0] vertex_w = distance_entry[ENTRY_W_LSB+:FP32_W];

  // segments are clipped 64 pixels inside the band, so their expansion stays in it
  wire [FP32_W-1:0] band_limit = segment ? FP_SEGMENT_BAND : FP_BAND;

  // operands are registered inside, which is the second stage
  wire [FP32_W-1:0] distance_sum;

  chd_clip_distance #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) plane_distance (
      .clk(clk),
      .in_const(distance_s1_const),
      .in_select(distance_s1_const ? {1'b0, distance_s1_index[1:0]} : distance_s1_plane),
      .in_x(vertex_x),
      .in_y(vertex_y),
      .in_z(vertex_z),
      .in_w(vertex_w),
      .scale_x(scale_x),
      .scale_y(scale_y),
      .offset_x(offset_x),
      .offset_y(offset_y),
      .band_limit(band_limit),
      .band_constants({
        band[CONST_Y_HIGH], band[CONST_Y_LOW], band[CONST_X_HIGH], band[CONST_X_LOW]
      }),
      .distance(distance_sum)
  );

  always @(posedge clk) begin
    distance_s2_const <= distance_s1_const;
    distance_s2_index <= distance_s1_index;
    distance_s2_plane <= distance_s1_plane;
    distance_const_at[1] <= distance_s2_const;
    distance_index_at[1] <= distance_s2_index;
    distance_plane_at[1] <= distance_s2_plane;
    for (
        distance_stage = 2; distance_stage <= DISTANCE_AT; distance_stage = distance_stage + 1
    ) begin
      distance_const_at[distance_stage] <= distance_const_at[distance_stage-1];
      distance_index_at[distance_stage] <= distance_index_at[distance_stage-1];
      distance_plane_at[distance_stage] <= distance_plane_at[distance_stage-1];
    end
  end

  wire distance_done = distance_valid_at[DISTANCE_AT];
  wire distance_done_const = distance_const_at[DISTANCE_AT];
  wire [SLOT_W-1:0] distance_done_index = distance_index_at[DISTANCE_AT];
  wire [PLANE_W-1:0] distance_done_plane = distance_plane_at[DISTANCE_AT];
  wire [DISTANCE_SLOT_W-1:0] distance_done_slot = distance_at(
      distance_done_plane, distance_done_index
  );
  wire distance_negative = distance_sum[SIGN] & (distance_sum[30:23] != 8'd0);

  always @(posedge clk) begin
    if (distance_done && distance_done_const) begin
      band[distance_done_index[1:0]] <= distance_sum;
    end
    if (distance_done && !distance_done_const) begin
      distance[distance_done_slot] <= distance_sum;
    end
  end

  wire distance_busy = distance_s1_valid | distance_s2_valid | (|distance_valid_at);

  // edge pipeline
  reg edge_s1_valid;
  reg [SLOT_W-1:0] edge_s1_first;
  reg [SLOT_W-1:0] edge_s1_second;
  reg [SLOT_W-1:0] edge_s1_slot;
  reg edge_s2_valid;
  reg [SLOT_W-1:0] edge_s2_near;
  reg [SLOT_W-1:0] edge_s2_far;
  reg [SLOT_W-1:0] edge_s2_slot;
  reg [FP32_W-1:0] edge_s2_distance_near;
  reg [FP32_W-1:0] edge_s2_distance_far;
  reg [EDGE_DONE_AT:1] edge_valid_at;
  reg [SLOT_W-1:0] edge_near_at[1:EDGE_DONE_AT];
  reg [SLOT_W-1:0] edge_far_at[1:EDGE_DONE_AT];
  reg [SLOT_W-1:0] edge_slot_at[1:EDGE_DONE_AT];

  wire [ENTRY_W-1:0] first_entry = entries[entry_at(source_bank, edge_s1_first)];
  wire [ENTRY_W-1:0] second_entry = entries[entry_at(source_bank, edge_s1_second)];
  wire first_is_near = (entry_key(first_entry) < entry_key(second_entry));

  always @(posedge clk) begin
    edge_s2_near <= first_is_near ? edge_s1_first : edge_s1_second;
    edge_s2_far <= first_is_near ? edge_s1_second : edge_s1_first;
    edge_s2_slot <= edge_s1_slot;
    edge_s2_distance_near <= first_is_near ? distance[distance_at(
        plane, edge_s1_first
    )] : distance[distance_at(
        plane, edge_s1_second
    )];
    edge_s2_distance_far <= first_is_near ? distance[distance_at(
        plane, edge_s1_second
    )] : distance[distance_at(
        plane, edge_s1_first
    )];
    edge_near_at[1] <= edge_s2_near;
    edge_far_at[1] <= edge_s2_far;
    edge_slot_at[1] <= edge_s2_slot;
    for (edge_stage = 2; edge_stage <= EDGE_DONE_AT; edge_stage = edge_stage + 1) begin
      edge_near_at[edge_stage] <= edge_near_at[edge_stage-1];
      edge_far_at[edge_stage]  <= edge_far_at[edge_stage-1];
      edge_slot_at[edge_stage] <= edge_slot_at[edge_stage-1];
    end
  end

  // endpoints read again for the differences and for the final sums
  reg  [ENTRY_W-1:0] diff_near;
  reg  [ENTRY_W-1:0] diff_far;
  reg  [ENTRY_W-1:0] sum_near;
  wire [ FP32_W-1:0] edge_q;
  wire [ENTRY_W-1:0] edge_result;

  always @(posedge clk) begin
    diff_near <= entries[entry_at(source_bank, edge_near_at[EDGE_DIFF_READ_AT])];
    diff_far  <= entries[entry_at(source_bank, edge_far_at[EDGE_DIFF_READ_AT])];
    sum_near  <= entries[entry_at(source_bank, edge_near_at[EDGE_SUM_READ_AT])];
  end

  chd_clip_intersect #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) crossing (
      .clk          (clk),
      .distance_near(edge_s2_distance_near),
      .distance_far (edge_s2_distance_far),
      .diff_near    (diff_near),
      .diff_far     (diff_far),
      .sum_near     (sum_near),
      .q            (edge_q),
      .result       (edge_result)
  );

  wire edge_done = edge_valid_at[EDGE_DONE_AT];
  wire [SLOT_W-1:0] edge_done_slot = edge_slot_at[EDGE_DONE_AT];
  wire edge_q_bad = edge_valid_at[EDGE_Q_AT] & not_finite(edge_q);
  wire edge_result_bad = edge_done & (not_finite(
      edge_result[ENTRY_X+:FP32_W]
  ) | not_finite(
      edge_result[ENTRY_Y+:FP32_W]
  ) | not_finite(
      edge_result[ENTRY_Z+:FP32_W]
  ) | not_finite(
      edge_result[ENTRY_W_LSB+:FP32_W]
  ) | not_finite(
      edge_result[ENTRY_B1+:FP32_W]
  ) | not_finite(
      edge_result[ENTRY_B2+:FP32_W]
  ));
  wire edge_busy = edge_s1_valid | edge_s2_valid | (|edge_valid_at);

  // the inside vertex is copied at issue and the intersection lands after it
  wire [SLOT_W-1:0] issue_next = (issue_index == count - 1'b1) ? {SLOT_W{1'b0}} :
      issue_index + 1'b1;
  wire [MAX_VERTICES-1:0] outside = outside_plane[plane];
  wire issue_outside = outside[issue_index];
  wire issue_crossing = issue_outside ^ outside[issue_next];
  wire copy_second = segment & issue_outside;
  wire issue_copy = copy_second ? ~outside[1] : ~issue_outside;
  wire [SLOT_W-1:0] copy_index = copy_second ? 4'd1 : issue_index;
  wire [SLOT_W-1:0] copy_slot = copy_second ? 4'd1 : running_slot;
  wire [SLOT_W-1:0] crossing_slot = running_slot + {3'd0, ~issue_outside};
  wire edge_issue = (state == ST_EDGE) & ~issue_done;
  wire last_edge = segment | (issue_index == count - 1'b1);

  // projection pipeline
  reg project_s1_valid;
  reg [SLOT_W-1:0] project_s1_index;
  reg project_s2_valid;
  reg [SLOT_W-1:0] project_s2_index;
  reg [ENTRY_W-1:0] project_entry;
  reg [PROJECT_AT:1] project_valid_at;
  reg [SLOT_W-1:0] project_index_at[1:PROJECT_AT];

  always @(posedge clk) begin
    project_entry <= entries[entry_at(source_bank, project_s1_index)];
    project_s2_index <= project_s1_index;
    project_index_at[1] <= project_s2_index;
    for (project_stage = 2; project_stage <= PROJECT_AT; project_stage = project_stage + 1) begin
      project_index_at[project_stage] <= project_index_at[project_stage-1];
    end
  end

  wire [       FIX_W-1:0] projected_x;
  wire [       FIX_W-1:0] projected_y;
  wire [     DEPTH_W-1:0] projected_z;
  wire [      FP32_W-1:0] projected_w;
  wire [SRC_WEIGHT_W-1:0] projected_weight1;
  wire [SRC_WEIGHT_W-1:0] projected_weight2;
  wire                    projected_bad;

  chd_clip_project #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) project (
      .clk        (clk),
      .in_x       (project_entry[ENTRY_X+:FP32_W]),
      .in_y       (project_entry[ENTRY_Y+:FP32_W]),
      .in_z       (project_entry[ENTRY_Z+:FP32_W]),
      .in_w       (project_entry[ENTRY_W_LSB+:FP32_W]),
      .in_weight1 (project_entry[ENTRY_B1+:FP32_W]),
      .in_weight2 (project_entry[ENTRY_B2+:FP32_W]),
      .scale_x    (scale_x),
      .scale_y    (scale_y),
      .offset_x   (offset_x),
      .offset_y   (offset_y),
      .out_x      (projected_x),
      .out_y      (projected_y),
      .out_z      (projected_z),
      .out_w      (projected_w),
      .out_weight1(projected_weight1),
      .out_weight2(projected_weight2),
      .out_bad    (projected_bad)
  );

  wire project_done = project_valid_at[PROJECT_AT];
  wire [SLOT_W-1:0] project_done_index = project_index_at[PROJECT_AT];
  wire project_busy = project_s1_valid | project_s2_valid | (|project_valid_at);

  // finished corners with X, Y, Z, w and the two weights
  localparam FINAL_W = VERTEX_W + FP32_W + 2 * SRC_WEIGHT_W;
  reg [FINAL_W-1:0] corners[0:MAX_VERTICES-1];

  always @(posedge clk) begin
    if (project_done) begin
      corners[project_done_index] <= {
        projected_weight2, projected_weight1, projected_w, projected_z, projected_y, projected_x
      };
    end
  end

  // buffer writes
  always @(posedge clk) begin
    if (capture) begin
      entries[0] <= corner_entry[0];
      entries[1] <= corner_entry[1];
      entries[2] <= corner_entry[2];
    end
    if (edge_issue && issue_copy) begin
      entries[entry_at(~source_bank, copy_slot)] <= entries[entry_at(source_bank, copy_index)];
    end
    if (edge_done) begin
      entries[entry_at(~source_bank, edge_done_slot)] <= edge_result;
    end
  end

  // decision after the distances of a plane
  reg [SLOT_W-1:0] outside_count;
  reg [SLOT_W-1:0] crossing_count;
  reg [SLOT_W:0] rebuilt_count;
  wire [MAX_VERTICES:0] outside_next = {1'b0, outside};
  integer v;

  always @(*) begin
    outside_count  = {SLOT_W{1'b0}};
    crossing_count = {SLOT_W{1'b0}};
    for (v = 0; v < MAX_VERTICES; v = v + 1) begin
      if (v[SLOT_W-1:0] < count) begin
        outside_count = outside_count + {3'd0, outside[v]};
        if (v[SLOT_W-1:0] == count - 1'b1) begin
          crossing_count = crossing_count + {3'd0, outside[v] ^ outside[0]};
        end else begin
          crossing_count = crossing_count + {3'd0, outside[v] ^ outside_next[v+1]};
        end
      end
    end
    rebuilt_count = segment ? 5'd2 : {1'b0, count - outside_count} + {1'b0, crossing_count};
  end

  wire none_outside = (outside_count == 4'd0);
  wire all_outside = (outside_count == count);
  wire too_many = (rebuilt_count > MAX_VERTICES);
  wire last_plane = (plane == PLANE_LAST);
  wire plane_dropped = dropped | distance_bad[plane];

  // fan corners 0, k and k + 1, or 0 and 1 for a segment
  wire [SLOT_W-1:0] fan_load = (state == ST_EMIT) ? fan_index + 1'b1 : 4'd1;
  wire [FINAL_W-1:0] fan_corner0 = corners[0];
  wire [FINAL_W-1:0] fan_corner1 = corners[fan_load];
  wire [FINAL_W-1:0] fan_corner2 = segment ? {FINAL_W{1'b0}} : corners[fan_load+1'b1];
  localparam FINAL_W_LSB = VERTEX_W;
  localparam FINAL_WEIGHT1 = VERTEX_W + FP32_W;
  localparam FINAL_WEIGHT2 = FINAL_WEIGHT1 + SRC_WEIGHT_W;
  reg [STOK_W-1:0] fan_token;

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

  wire last_fan = segment | (fan_index == count - 4'd2);
  wire fan_empty = ~segment & (count < 4'd3);

  always @(posedge clk) begin
    if ((state == ST_PROJECT && issue_done && !project_busy) || (emit_fire && !last_fan)) begin
      emit_data <= fan_token;
    end
  end

  // sequencing
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      plane        <= PLANE_WMIN;
      count        <= {SLOT_W{1'b0}};
      next_count   <= {SLOT_W{1'b0}};
      issue_index  <= {SLOT_W{1'b0}};
      issue_done   <= 1'b0;
      running_slot <= {SLOT_W{1'b0}};
      source_bank  <= 1'b0;
      segment      <= 1'b0;
      dropped      <= 1'b0;
      for (p = 0; p < PLANES; p = p + 1) begin
        outside_plane[p] <= {MAX_VERTICES{1'b0}};
      end
      distance_bad      <= {PLANES{1'b0}};
      issue_plane       <= PLANE_WMIN;
      emit_valid        <= 1'b0;
      fan_index         <= {SLOT_W{1'b0}};
      distance_s1_valid <= 1'b0;
      distance_s1_const <= 1'b0;
      distance_s1_index <= {SLOT_W{1'b0}};
      distance_s1_plane <= PLANE_WMIN;
      distance_s2_valid <= 1'b0;
      distance_valid_at <= {DISTANCE_AT{1'b0}};
      edge_s1_valid     <= 1'b0;
      edge_s1_first     <= {SLOT_W{1'b0}};
      edge_s1_second    <= {SLOT_W{1'b0}};
      edge_s1_slot      <= {SLOT_W{1'b0}};
      edge_s2_valid     <= 1'b0;
      edge_valid_at     <= {EDGE_DONE_AT{1'b0}};
      project_s1_valid  <= 1'b0;
      project_s1_index  <= {SLOT_W{1'b0}};
      project_s2_valid  <= 1'b0;
      project_valid_at  <= {PROJECT_AT{1'b0}};
    end else if (flush) begin
      state             <= ST_IDLE;
      emit_valid        <= 1'b0;
      distance_s1_valid <= 1'b0;
      distance_s2_valid <= 1'b0;
      distance_valid_at <= {DISTANCE_AT{1'b0}};
      edge_s1_valid     <= 1'b0;
      edge_s2_valid     <= 1'b0;
      edge_valid_at     <= {EDGE_DONE_AT{1'b0}};
      project_s1_valid  <= 1'b0;
      project_s2_valid  <= 1'b0;
      project_valid_at  <= {PROJECT_AT{1'b0}};
    end else begin
      // pipeline valid bits
      distance_s1_valid <= 1'b0;
      distance_s2_valid <= distance_s1_valid;
      distance_valid_at <= {distance_valid_at[DISTANCE_AT-1:1], distance_s2_valid};
      edge_s1_valid     <= 1'b0;
      edge_s2_valid     <= edge_s1_valid;
      edge_valid_at     <= {edge_valid_at[EDGE_DONE_AT-1:1], edge_s2_valid};
      project_s1_valid  <= 1'b0;
      project_s2_valid  <= project_s1_valid;
      project_valid_at  <= {project_valid_at[PROJECT_AT-1:1], project_s2_valid};

      if (distance_done && !distance_done_const) begin
        outside_plane[distance_done_plane][distance_done_index] <= distance_negative;
        if (not_finite(distance_sum)) begin
          distance_bad[distance_done_plane] <= 1'b1;
        end
      end
      if (edge_q_bad || edge_result_bad || (project_done && projected_bad)) begin
        dropped <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (capture) begin
            state       <= ST_CONST;
            plane       <= PLANE_WMIN;
            count       <= in_clip_segment ? 4'd2 : 4'd3;
            segment     <= in_clip_segment;
            source_bank <= 1'b0;
            dropped     <= 1'b0;
            issue_index <= {SLOT_W{1'b0}};
          end
        end

        ST_CONST: begin
          distance_s1_valid <= 1'b1;
          distance_s1_const <= 1'b1;
          distance_s1_index <= issue_index;
          if (issue_index == CONSTANTS - 1) begin
            state       <= ST_DISTANCE;
            issue_index <= {SLOT_W{1'b0}};
            issue_plane <= PLANE_WMIN;
            issue_done  <= 1'b0;
            for (p = 0; p < PLANES; p = p + 1) begin
              outside_plane[p] <= {MAX_VERTICES{1'b0}};
            end
            distance_bad <= {PLANES{1'b0}};
          end else begin
            issue_index <= issue_index + 1'b1;
          end
        end

        // distances of the polygon to this and every later plane. The band
        // constants issued just before are back when the first band plane
        // reads them, because planes 0 to 2 take at least six issue slots.
        ST_DISTANCE: begin
          if (!issue_done) begin
            distance_s1_valid <= 1'b1;
            distance_s1_const <= 1'b0;
            distance_s1_index <= issue_index;
            distance_s1_plane <= issue_plane;
            if (issue_index == count - 1'b1) begin
              issue_index <= {SLOT_W{1'b0}};
              issue_plane <= issue_plane + 1'b1;
              issue_done  <= (issue_plane == PLANE_LAST);
            end else begin
              issue_index <= issue_index + 1'b1;
            end
          end else if (!distance_busy) begin
            state <= ST_DECIDE;
          end
        end

        // planes that cut nothing take one cycle each
        ST_DECIDE: begin
          issue_index  <= {SLOT_W{1'b0}};
          issue_done   <= 1'b0;
          running_slot <= {SLOT_W{1'b0}};
          next_count   <= rebuilt_count[SLOT_W-1:0];
          if (plane_dropped || (!none_outside && (all_outside || too_many))) begin
            state <= ST_IDLE;
          end else if (none_outside) begin
            if (last_plane) begin
              state <= ST_PROJECT;
            end else begin
              plane <= plane + 1'b1;
            end
          end else begin
            state <= ST_EDGE;
          end
        end

        ST_EDGE: begin
          if (!issue_done) begin
            edge_s1_valid  <= issue_crossing;
            edge_s1_first  <= issue_index;
            edge_s1_second <= issue_next;
            edge_s1_slot   <= crossing_slot;
            running_slot   <= running_slot + {3'd0, ~issue_outside} + {3'd0, issue_crossing};
            issue_index    <= issue_index + 1'b1;
            issue_done     <= last_edge;
          end else if (!edge_busy) begin
            source_bank <= ~source_bank;
            count       <= next_count;
            issue_index <= {SLOT_W{1'b0}};
            issue_plane <= plane + 1'b1;
            issue_done  <= 1'b0;
            for (p = 0; p < PLANES; p = p + 1) begin
              outside_plane[p] <= {MAX_VERTICES{1'b0}};
            end
            distance_bad <= {PLANES{1'b0}};
            if (last_plane) begin
              state <= ST_PROJECT;
            end else begin
              state <= ST_DISTANCE;
              plane <= plane + 1'b1;
            end
          end
        end

        ST_PROJECT: begin
          if (!issue_done) begin
            project_s1_valid <= 1'b1;
            project_s1_index <= issue_index;
            issue_index      <= issue_index + 1'b1;
            issue_done       <= (issue_index == count - 1'b1);
          end else if (!project_busy) begin
            if (dropped || fan_empty) begin
              state <= ST_IDLE;
            end else begin
              state      <= ST_EMIT;
              emit_valid <= 1'b1;
              fan_index  <= 4'd1;
            end
          end
        end

        ST_EMIT: begin
          if (emit_fire) begin
            fan_index <= fan_index + 1'b1;
            if (last_fan) begin
              emit_valid <= 1'b0;
              state      <= ST_IDLE;
            end
          end
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
