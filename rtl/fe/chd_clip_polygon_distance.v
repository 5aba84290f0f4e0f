module chd_clip_polygon_distance (
    clk,
    rst_n,
    flush,
    issue,
    issue_const,
    issue_index,
    issue_plane,
    vertex,
    segment,
    scale_x,
    scale_y,
    offset_x,
    offset_y,
    plane,
    clear,
    read,
    read_first,
    read_second,
    first_distance,
    second_distance,
    outside,
    plane_bad,
    busy,
    product_issue,
    sum_issue,
    operand_p,
    operand_a,
    operand_q,
    operand_b,
    distance_sum
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter MAX_VERTICES = 10;
  parameter SLOT_W = 4;
  parameter PLANE_W = 3;
  parameter PLANES = 7;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CORNER_W = 4 * FP32_W;
  localparam [PLANE_W-1:0] PLANE_WMIN = 0;
  localparam DISTANCE_SLOT_W = PLANE_W + SLOT_W;
  localparam DISTANCE_SLOTS = PLANES << SLOT_W;
  localparam DISTANCE_AT = FP_MUL_LATENCY + FP_ADD_LATENCY;
  localparam [FP32_W-1:0] FP_BAND = 32'h45800000;
  localparam [FP32_W-1:0] FP_SEGMENT_BAND = 32'h457C0000;
  localparam SIGN = FP32_W - 1;

  // band constants: offset + 4096 and 4096 - offset, for x then y
  localparam CONSTANTS = 4;
  localparam [1:0] CONST_X_LOW = 2'd0;
  localparam [1:0] CONST_X_HIGH = 2'd1;
  localparam [1:0] CONST_Y_LOW = 2'd2;
  localparam [1:0] CONST_Y_HIGH = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire issue;
  input wire issue_const;
  input wire [SLOT_W-1:0] issue_index;
  input wire [PLANE_W-1:0] issue_plane;
  input wire [CORNER_W-1:0] vertex;
  input wire segment;
  input wire [FP32_W-1:0] scale_x;
  input wire [FP32_W-1:0] scale_y;
  input wire [FP32_W-1:0] offset_x;
  input wire [FP32_W-1:0] offset_y;
  input wire [PLANE_W-1:0] plane;
  input wire clear;
  input wire read;
  input wire [SLOT_W-1:0] read_first;
  input wire [SLOT_W-1:0] read_second;
  output wire [FP32_W-1:0] first_distance;
  output wire [FP32_W-1:0] second_distance;
  output wire [MAX_VERTICES-1:0] outside;
  output wire plane_bad;
  output wire busy;
  output wire product_issue;
  output wire sum_issue;
  output wire [FP32_W-1:0] operand_p;
  output wire [FP32_W-1:0] operand_a;
  output wire [FP32_W-1:0] operand_q;
  output wire [FP32_W-1:0] operand_b;
  input wire [FP32_W-1:0] distance_sum;

  // issue stage
  reg s1_valid;
  reg s1_const;
  reg [SLOT_W-1:0] s1_index;
  reg [PLANE_W-1:0] s1_plane;
  reg s2_valid;
  reg s2_const;
  reg [SLOT_W-1:0] s2_index;
  reg [PLANE_W-1:0] s2_plane;
  reg [DISTANCE_AT:1] valid_at;
  reg const_at[1:DISTANCE_AT];
  reg [SLOT_W-1:0] index_at[1:DISTANCE_AT];
  reg [PLANE_W-1:0] plane_at[1:DISTANCE_AT];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_const <= 1'b0;
      s1_index <= {SLOT_W{1'b0}};
      s1_plane <= PLANE_WMIN;
      s2_valid <= 1'b0;
      valid_at <= {DISTANCE_AT{1'b0}};
    end else if (flush) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      valid_at <= {DISTANCE_AT{1'b0}};
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      valid_at <= {valid_at[DISTANCE_AT-1:1], s2_valid};
      if (issue) begin
        s1_const <= issue_const;
        s1_index <= issue_index;
        if (!issue_const) begin
          s1_plane <= issue_plane;
        end
      end
    end
  end


  // segments are clipped 64 pixels inside the band, so their expansion stays in it
  wire [FP32_W-1:0] band_limit = segment ? FP_SEGMENT_BAND : FP_BAND;
  reg [FP32_W-1:0] band[0:CONSTANTS-1];

  // operands are registered inside, which is the second stage; the
  // intersection lanes form the products and the sum

  chd_clip_distance #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) plane_distance (
      .clk(clk),
      .in_const(s1_const),
      .in_select(s1_const ? {1'b0, s1_index[1:0]} : s1_plane),
      .in_x(vertex[0+:FP32_W]),
      .in_y(vertex[FP32_W+:FP32_W]),
      .in_z(vertex[2*FP32_W+:FP32_W]),
      .in_w(vertex[3*FP32_W+:FP32_W]),
      .scale_x(scale_x),
      .scale_y(scale_y),
      .offset_x(offset_x),
      .offset_y(offset_y),
      .band_limit(band_limit),
      .band_constants({
        band[CONST_Y_HIGH], band[CONST_Y_LOW], band[CONST_X_HIGH], band[CONST_X_LOW]
      }),
      .operand_p(operand_p),
      .operand_a(operand_a),
      .operand_q(operand_q),
      .operand_b(operand_b)
  );

  assign product_issue = s2_valid;
  assign sum_issue = valid_at[FP_MUL_LATENCY];

  always @(posedge clk) begin
    s2_const <= s1_const;
    s2_index <= s1_index;
    s2_plane <= s1_plane;
    const_at[1] <= s2_const;
    index_at[1] <= s2_index;
    plane_at[1] <= s2_plane;
    for (stage = 2; stage <= DISTANCE_AT; stage = stage + 1) begin
      const_at[stage] <= const_at[stage-1];
      index_at[stage] <= index_at[stage-1];
      plane_at[stage] <= plane_at[stage-1];
    end
  end

  // results
  wire done = valid_at[DISTANCE_AT];
  wire done_const = const_at[DISTANCE_AT];
  wire [SLOT_W-1:0] done_index = index_at[DISTANCE_AT];
  wire [PLANE_W-1:0] done_plane = plane_at[DISTANCE_AT];
  wire [DISTANCE_SLOT_W-1:0] done_slot = {done_plane, done_index};
  wire done_negative = distance_sum[SIGN] & (distance_sum[30:23] != 8'd0);
  wire done_bad = (distance_sum[30:23] == 8'hFF);
  always @(posedge clk) begin
    if (done && done_const) begin
      band[done_index[1:0]] <= distance_sum;
    end
  end

  // distances of every remaining plane at plane * 16 + vertex, one copy per
  // endpoint of an edge; an edge issue reads both for the next clock
  wire distance_write = done & ~done_const;

  chd_ram_1r1w #(
      .WIDTH     (FP32_W),
      .DEPTH     (DISTANCE_SLOTS),
      .LANE_WIDTH(FP32_W)
  ) first_distances (
      .clk    (clk),
      .wr_en  (distance_write),
      .wr_addr(done_slot),
      .wr_data(distance_sum),
      .wr_mask(1'b1),
      .rd_en  (read),
      .rd_addr({plane, read_first}),
      .rd_data(first_distance)
  );

  chd_ram_1r1w #(
      .WIDTH     (FP32_W),
      .DEPTH     (DISTANCE_SLOTS),
      .LANE_WIDTH(FP32_W)
  ) second_distances (
      .clk    (clk),
      .wr_en  (distance_write),
      .wr_addr(done_slot),
      .wr_data(distance_sum),
      .wr_mask(1'b1),
      .rd_en  (read),
      .rd_addr({plane, read_second}),
      .rd_data(second_distance)
  );

  // side of each vertex and non-finite distances, per plane
  reg [MAX_VERTICES-1:0] outside_plane[0:PLANES-1];
  reg [PLANES-1:0] distance_bad;
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < PLANES; p = p + 1) begin
        outside_plane[p] <= {MAX_VERTICES{1'b0}};
      end
      distance_bad <= {PLANES{1'b0}};
    end else if (!flush) begin
      if (clear) begin
        for (p = 0; p < PLANES; p = p + 1) begin
          outside_plane[p] <= {MAX_VERTICES{1'b0}};
        end
        distance_bad <= {PLANES{1'b0}};
      end else if (done && !done_const) begin
        outside_plane[done_plane][done_index] <= done_negative;
        if (done_bad) begin
          distance_bad[done_plane] <= 1'b1;
        end
      end
    end
  end

  assign outside = outside_plane[plane];
  assign plane_bad = distance_bad[plane];
  assign busy = s1_valid | s2_valid | (|valid_at);

endmodule
