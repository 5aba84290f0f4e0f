module chd_rast_quad (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_kind,
    in_last,
    in_null,
    in_block_x,
    in_block_y,
    in_accept,
    in_n,
    in_d,
    prim_valid,
    prim_pop,
    prim_a,
    prim_a3,
    prim_b,
    prim_b3,
    prim_gx,
    prim_gx3,
    prim_gy,
    prim_gy3,
    prim_rarea,
    prim_box,
    prim_clip,
    prim_id,
    prim_state,
    prim_blend_const,
    prim_late,
    out_valid,
    out_ready,
    out_kind,
    out_quad_valid,
    out_quad_x,
    out_quad_y,
    out_coverage,
    out_depth,
    out_bary,
    out_prim,
    out_state,
    out_blend_const,
    out_late,
    idle
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COEF_W = 23;
  localparam COEF3_W = COEF_W + 2;
  localparam EDGE_ACC_W = 46;
  localparam SO_W = 34;
  localparam SAT_W = 34;
  localparam TEST_W = 35;
  localparam GX_W = 41;
  localparam GX3_W = GX_W + 2;
  localparam DEPTH_ACC_W = 54;
  localparam DO_W = 48;
  localparam DEPTH_LOW_W = 27;
  localparam DEPTH_HIGH_W = DEPTH_ACC_W - DEPTH_LOW_W;
  localparam POINTS = QUAD_PIXELS * SAMPLES;
  localparam CENTERS = 2 * QUAD_PIXELS;
  localparam CLIP_W = TILE_SHIFT;
  localparam BOX_W = 4 * CLIP_W;
  localparam AXIS_W = (PIXEL_BLOCKS_PER_AXIS > 1) ? $clog2(PIXEL_BLOCKS_PER_AXIS) : 1;
  localparam SLOT_W = (LANES > 1) ? 1 : 2;
  localparam LAST_STAGE = 9;
  localparam TAIL_STAGES = LAST_STAGE - 4;
  localparam LANE_TAIL_W = QUAD_COVERAGE_W + QUAD_DEPTHS_W + 2 * QUAD_COORD_W;
  localparam COMMON_TAIL_W = 2 + PRIM_ID_W + SR_USED_W + 64 + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // blocks from the block stage
  input wire in_valid;
  output wire in_ready;
  input wire [1:0] in_kind;
  input wire in_last;
  input wire in_null;
  input wire [AXIS_W-1:0] in_block_x;
  input wire [AXIS_W-1:0] in_block_y;
  input wire in_accept;
  input wire [3*EDGE_ACC_W-1:0] in_n;
  input wire [DEPTH_ACC_W-1:0] in_d;

  // the primitive of those blocks
  input wire prim_valid;
  output wire prim_pop;
  input wire [3*COEF_W-1:0] prim_a;
  input wire [3*COEF3_W-1:0] prim_a3;
  input wire [3*COEF_W-1:0] prim_b;
  input wire [3*COEF3_W-1:0] prim_b3;
  input wire [GX_W-1:0] prim_gx;
  input wire [GX3_W-1:0] prim_gx3;
  input wire [GX_W-1:0] prim_gy;
  input wire [GX3_W-1:0] prim_gy3;
  input wire [FP32_W-1:0] prim_rarea;
  input wire [BOX_W-1:0] prim_box;
  input wire [2*CLIP_W-1:0] prim_clip;
  input wire [PRIM_ID_W-1:0] prim_id;
  input wire [SR_USED_W-1:0] prim_state;
  input wire [63:0] prim_blend_const;
  input wire prim_late;

  // beats, consumed or dropped every cycle the pipeline moves
  output wire out_valid;
  input wire out_ready;
  output wire [1:0] out_kind;
  output wire [LANES-1:0] out_quad_valid;
  output wire [LANES*QUAD_COORD_W-1:0] out_quad_x;
  output wire [LANES*QUAD_COORD_W-1:0] out_quad_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] out_coverage;
  output wire [LANES*QUAD_DEPTHS_W-1:0] out_depth;
  output wire [LANES*QUAD_BARY_W-1:0] out_bary;
  output wire [PRIM_ID_W-1:0] out_prim;
  output wire [SR_USED_W-1:0] out_state;
  output wire [63:0] out_blend_const;
  output wire out_late;
  output wire idle;

  // quad and step multiples for a position of 0 to 3 in the block
  function [EDGE_ACC_W-1:0] edge_step;
    input [1:0] position;
    input [COEF_W-1:0] coef;
    input [COEF3_W-1:0] coef3;
    reg signed [EDGE_ACC_W-1:0] single;
    reg signed [EDGE_ACC_W-1:0] triple;
    begin
      single = {{(EDGE_ACC_W - COEF_W) {coef[COEF_W-1]}}, coef};
      triple = {{(EDGE_ACC_W - COEF3_W) {coef3[COEF3_W-1]}}, coef3};
      case (position)
        2'd0: edge_step = {EDGE_ACC_W{1'b0}};
        2'd1: edge_step = single <<< 9;
        2'd2: edge_step = single <<< 10;
        default: edge_step = triple <<< 9;
      endcase
    end
  endfunction

  function [DEPTH_ACC_W-1:0] depth_step;
    input [1:0] position;
    input [GX_W-1:0] gradient;
    input [GX3_W-1:0] gradient3;
    reg signed [DEPTH_ACC_W-1:0] single;
    reg signed [DEPTH_ACC_W-1:0] triple;
    begin
      single = {{(DEPTH_ACC_W - GX_W) {gradient[GX_W-1]}}, gradient};
      triple = {{(DEPTH_ACC_W - GX3_W) {gradient3[GX3_W-1]}}, gradient3};
      case (position)
        2'd0: depth_step = {DEPTH_ACC_W{1'b0}};
        2'd1: depth_step = single <<< 5;
        2'd2: depth_step = single <<< 6;
        default: depth_step = triple <<< 5;
      endcase
    end
  endfunction

  // stage 0: quad slots of the block inside the primitive's box
  wire en;
  reg started;
  reg [SLOT_W-1:0] iter_slot;
  reg [1:0] iter_row;

  /* verilator lint_off UNUSEDSIGNAL */
  // pixel parity does not change the quad range, nor quad parity the slot range
  wire [CLIP_W-1:0] box_x_lo = prim_box[0+:CLIP_W];
  wire [CLIP_W-1:0] box_x_hi = prim_box[CLIP_W+:CLIP_W];
  wire [CLIP_W-1:0] box_y_lo = prim_box[2*CLIP_W+:CLIP_W];
  wire [CLIP_W-1:0] box_y_hi = prim_box[3*CLIP_W+:CLIP_W];
  wire [1:0] col_lo = (box_x_lo[CLIP_W-1-:AXIS_W] == in_block_x) ? box_x_lo[2:1] : 2'd0;
  wire [1:0] col_hi = (box_x_hi[CLIP_W-1-:AXIS_W] == in_block_x) ? box_x_hi[2:1] : 2'd3;
  wire [1:0] row_lo = (box_y_lo[CLIP_W-1-:AXIS_W] == in_block_y) ? box_y_lo[2:1] : 2'd0;
  wire [1:0] row_hi = (box_y_hi[CLIP_W-1-:AXIS_W] == in_block_y) ? box_y_hi[2:1] : 2'd3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] slot_lo = col_lo[1-:SLOT_W];
  wire [SLOT_W-1:0] slot_hi = col_hi[1-:SLOT_W];

  wire in_prim = (in_kind == TTOK_PRIM);
  wire in_quads = in_prim & ~in_null;
  wire [SLOT_W-1:0] cur_slot = started ? iter_slot : slot_lo;
  wire [1:0] cur_row = started ? iter_row : row_lo;
  wire slot_end = (cur_slot == slot_hi);
  wire last_slot = ~in_quads | (slot_end & (cur_row == row_hi));
  wire step = in_valid & en & (~in_prim | prim_valid);

  assign in_ready = step & last_slot;
  assign prim_pop = step & last_slot & in_prim & in_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started   <= 1'b0;
      iter_slot <= {SLOT_W{1'b0}};
      iter_row  <= 2'd0;
    end else if (flush) begin
      started   <= 1'b0;
      iter_slot <= {SLOT_W{1'b0}};
      iter_row  <= 2'd0;
    end else if (step) begin
      started   <= ~last_slot;
      iter_slot <= slot_end ? slot_lo : cur_slot + 1'b1;
      iter_row  <= slot_end ? cur_row + 1'b1 : cur_row;
    end
  end

  // lane l takes quad column slot * LANES + l of the block
  wire [2*LANES-1:0] lane_col;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane_col
      if (LANES > 1) begin : g_pair
        assign lane_col[2*l+:2] = {cur_slot, l[0]};
      end else begin : g_single
        assign lane_col[2*l+:2] = cur_slot;
      end
    end
  endgenerate

  // stage 1: the quad row's origin, shared by the lanes, and each lane's column step
  reg quads_s1;
  reg accept_s1;
  reg [AXIS_W-1:0] bx_s1;
  reg [AXIS_W-1:0] by_s1;
  reg [1:0] row_s1;
  reg [2*LANES-1:0] col_s1;
  reg [3*EDGE_ACC_W-1:0] n_row_s1;
  reg [3*EDGE_ACC_W-1:0] qx_s1[0:LANES-1];
  reg [DEPTH_ACC_W-1:0] d_row_s1;
  reg [DEPTH_ACC_W-1:0] gqx_s1[0:LANES-1];
  reg [2*CLIP_W-1:0] clip_s1;
  reg [FP32_W-1:0] rarea_s1;

  integer e;
  integer lane;
  always @(posedge clk) begin
    if (en) begin
      quads_s1  <= in_quads;
      accept_s1 <= in_accept;
      bx_s1     <= in_block_x;
      by_s1     <= in_block_y;
      row_s1    <= cur_row;
      col_s1    <= lane_col;
      d_row_s1  <= in_d + depth_step(cur_row, prim_gy, prim_gy3);
      for (e = 0; e < 3; e = e + 1) begin
        n_row_s1[e*EDGE_ACC_W+:EDGE_ACC_W] <= in_n[e*EDGE_ACC_W+:EDGE_ACC_W] + edge_step(
            cur_row, prim_b[e*COEF_W+:COEF_W], prim_b3[e*COEF3_W+:COEF3_W]
        );
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          qx_s1[lane][e*EDGE_ACC_W+:EDGE_ACC_W] <=
              edge_step(lane_col[2*lane+:2], prim_a[e*COEF_W+:COEF_W], prim_a3[e*COEF3_W+:COEF3_W]);
        end
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        gqx_s1[lane] <= depth_step(lane_col[2*lane+:2], prim_gx, prim_gx3);
      end
      clip_s1  <= prim_clip;
      rarea_s1 <= prim_rarea;
    end
  end

  // point, centre and depth offsets of the primitive, ready with stage 2
  wire [3*POINTS*SO_W-1:0] so_s2;
  wire [ CENTERS*SO_W-1:0] pc_s2;
  wire [  POINTS*DO_W-1:0] do_s2;
  wire [       POINTS-1:0] do_carry_s2;

  chd_rast_offsets #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
      .DO_LOW_W       (DEPTH_LOW_W)
  ) u_offsets (
      .clk         (clk),
      .en          (en),
      .prim_a      (prim_a),
      .prim_a3     (prim_a3),
      .prim_b      (prim_b),
      .prim_b3     (prim_b3),
      .prim_gx     (prim_gx),
      .prim_gx3    (prim_gx3),
      .prim_gy     (prim_gy),
      .prim_gy3    (prim_gy3),
      .out_so      (so_s2),
      .out_pc      (pc_s2),
      .out_do      (do_s2),
      .out_do_carry(do_carry_s2)
  );

  // stage 2: quad origins
  reg quads_s2;
  reg accept_s2;
  reg [AXIS_W-1:0] bx_s2;
  reg [AXIS_W-1:0] by_s2;
  reg [1:0] row_s2;
  reg [2*LANES-1:0] col_s2;
  reg [3*EDGE_ACC_W-1:0] nq_s2[0:LANES-1];
  reg [DEPTH_ACC_W-1:0] dq_s2[0:LANES-1];
  reg [2*CLIP_W-1:0] clip_s2;
  reg [FP32_W-1:0] rarea_s2;

  integer e_1;
  integer lane_1;
  always @(posedge clk) begin
    if (en) begin
      quads_s2  <= quads_s1;
      accept_s2 <= accept_s1;
      bx_s2     <= bx_s1;
      by_s2     <= by_s1;
      row_s2    <= row_s1;
      col_s2    <= col_s1;
      for (lane_1 = 0; lane_1 < LANES; lane_1 = lane_1 + 1) begin
        for (e_1 = 0; e_1 < 3; e_1 = e_1 + 1) begin
          nq_s2[lane_1][e_1*EDGE_ACC_W+:EDGE_ACC_W] <= n_row_s1[e_1*EDGE_ACC_W+:EDGE_ACC_W] +
              qx_s1[lane_1][e_1*EDGE_ACC_W+:EDGE_ACC_W];
        end
        dq_s2[lane_1] <= d_row_s1 + gqx_s1[lane_1];
      end
      clip_s2  <= clip_s1;
      rarea_s2 <= rarea_s1;
    end
  end

  // stage 3: sample tests, pixel-centre edge values and sample depths
  function [SAT_W-1:0] saturate;
    input [EDGE_ACC_W-1:0] value;
    begin
      if (!value[EDGE_ACC_W-1] && (value[EDGE_ACC_W-2:SAT_W-1] != 0)) begin
        saturate = {1'b0, {(SAT_W - 1) {1'b1}}};
      end else if (value[EDGE_ACC_W-1] && (value[EDGE_ACC_W-2:SAT_W-1] != {(EDGE_ACC_W - SAT_W) {1'b1}})) begin
        saturate = {1'b1, {(SAT_W - 1) {1'b0}}};
      end else begin
        saturate = value[SAT_W-1:0];
      end
    end
  endfunction

  wire [CLIP_W-1:0] clip_x_s2 = clip_s2[0+:CLIP_W];
  wire [CLIP_W-1:0] clip_y_s2 = clip_s2[CLIP_W+:CLIP_W];
  wire [LANES*3*POINTS-1:0] inside_next;
  wire [LANES*QUAD_PIXELS-1:0] pixel_in_next;
  wire [LANES*CENTERS*EDGE_ACC_W-1:0] center_next;
  wire [LANES*POINTS*(DEPTH_LOW_W+1)-1:0] ds_low_next;
  wire [POINTS*DEPTH_HIGH_W-1:0] do_high_next;
  wire [LANES*DEPTH_HIGH_W-1:0] dq_high_next;
  wire [2*LANES*QUAD_COORD_W-1:0] position_next;

  genvar t;
  genvar k;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_test
      for (t = 0; t < 3; t = t + 1) begin : g_edge
        wire [SAT_W-1:0] edge_sat = saturate(nq_s2[l][t*EDGE_ACC_W+:EDGE_ACC_W]);
        for (k = 0; k < POINTS; k = k + 1) begin : g_point
          wire [  SO_W-1:0] offset = so_s2[(t*POINTS+k)*SO_W+:SO_W];
          wire [TEST_W-1:0] sum = {edge_sat[SAT_W-1], edge_sat} + {offset[SO_W-1], offset};
          assign inside_next[(l*3+t)*POINTS+k] = ~sum[TEST_W-1];
        end
      end
      for (k = 0; k < CENTERS; k = k + 1) begin : g_center_value
        wire [SO_W-1:0] offset = pc_s2[k*SO_W+:SO_W];
        assign center_next[(l*CENTERS+k)*EDGE_ACC_W+:EDGE_ACC_W] =
            nq_s2[l][((k<QUAD_PIXELS)?0 : 2)*EDGE_ACC_W+:EDGE_ACC_W] +
            {{(EDGE_ACC_W - SO_W) {offset[SO_W-1]}}, offset};
      end
      // sample depths are summed in two halves over stages 3 and 4, because
      // each lane's origin feeds every sample's adder
      for (k = 0; k < POINTS; k = k + 1) begin : g_depth
        assign ds_low_next[(l*POINTS+k)*(DEPTH_LOW_W+1)+:DEPTH_LOW_W+1] =
            {1'b0, dq_s2[l][0+:DEPTH_LOW_W]} + {1'b0, do_s2[k*DO_W+:DEPTH_LOW_W]};
      end
      assign dq_high_next[l*DEPTH_HIGH_W+:DEPTH_HIGH_W] = dq_s2[l][DEPTH_LOW_W+:DEPTH_HIGH_W];
      for (k = 0; k < QUAD_PIXELS; k = k + 1) begin : g_pixel_in
        wire [CLIP_W-1:0] pixel_x = {bx_s2, col_s2[2*l+:2], k[0]};
        wire [CLIP_W-1:0] pixel_y = {by_s2, row_s2, k[1]};
        assign pixel_in_next[l*QUAD_PIXELS+k] = (pixel_x <= clip_x_s2) & (pixel_y <= clip_y_s2);
      end
      assign position_next[2*l*QUAD_COORD_W+:2*QUAD_COORD_W] = {
        by_s2, row_s2, bx_s2, col_s2[2*l+:2]
      };
    end

    for (k = 0; k < POINTS; k = k + 1) begin : g_depth_high
      wire [DO_W-DEPTH_LOW_W-1:0] offset = do_s2[k*DO_W+DEPTH_LOW_W+:DO_W-DEPTH_LOW_W] +
          {{(DO_W - DEPTH_LOW_W - 1) {1'b0}}, do_carry_s2[k]};
      assign do_high_next[k*DEPTH_HIGH_W+:DEPTH_HIGH_W] = {
        {(DEPTH_ACC_W - DO_W) {offset[DO_W-DEPTH_LOW_W-1]}}, offset
      };
    end
  endgenerate

  reg quads_s3;
  reg accept_s3;
  reg [LANES*3*POINTS-1:0] inside_s3;
  reg [LANES*QUAD_PIXELS-1:0] pixel_in_s3;
  reg [LANES*CENTERS*EDGE_ACC_W-1:0] center_s3;
  reg [LANES*POINTS*(DEPTH_LOW_W+1)-1:0] ds_low_s3;
  reg [POINTS*DEPTH_HIGH_W-1:0] do_high_s3;
  reg [LANES*DEPTH_HIGH_W-1:0] dq_high_s3;
  reg [2*LANES*QUAD_COORD_W-1:0] position_s3;
  reg [FP32_W-1:0] rarea_s3;

  always @(posedge clk) begin
    if (en) begin
      quads_s3    <= quads_s2;
      accept_s3   <= accept_s2;
      inside_s3   <= inside_next;
      pixel_in_s3 <= pixel_in_next;
      center_s3   <= center_next;
      ds_low_s3   <= ds_low_next;
      do_high_s3  <= do_high_next;
      dq_high_s3  <= dq_high_next;
      position_s3 <= position_next;
      rarea_s3    <= rarea_s2;
    end
  end

  // stage 4: coverage and clamped depths
  wire [LANES*QUAD_COVERAGE_W-1:0] coverage_next;
  wire [  LANES*QUAD_DEPTHS_W-1:0] depth_next;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_cover
      for (k = 0; k < 16; k = k + 1) begin : g_bit
        if ((k % 4) < SAMPLES) begin : g_sample
          localparam POINT = (k / 4) * SAMPLES + (k % 4);
          wire [DEPTH_LOW_W:0] low = ds_low_s3[(l*POINTS+POINT)*(DEPTH_LOW_W+1)+:DEPTH_LOW_W+1];
          wire [DEPTH_HIGH_W-1:0] high = dq_high_s3[l*DEPTH_HIGH_W+:DEPTH_HIGH_W] +
              do_high_s3[POINT*DEPTH_HIGH_W+:DEPTH_HIGH_W] +
              {{(DEPTH_HIGH_W - 1) {1'b0}}, low[DEPTH_LOW_W]};
          wire [DEPTH_ACC_W-1:0] value = {high, low[DEPTH_LOW_W-1:0]};
          wire covered = quads_s3 & pixel_in_s3[l*QUAD_PIXELS+k/4] & (accept_s3 |
              (inside_s3[(l*3)*POINTS+POINT] & inside_s3[(l*3+1)*POINTS+POINT] &
               inside_s3[(l*3+2)*POINTS+POINT]));
          wire [DEPTH_W-1:0] clamped = value[DEPTH_ACC_W-1] ? {DEPTH_W{1'b0}} :
              ((value[DEPTH_ACC_W-2:16+DEPTH_W] != 0) ? DEPTH_MAX : value[16+:DEPTH_W]);
          assign coverage_next[l*QUAD_COVERAGE_W+k] = covered;
          assign depth_next[l*QUAD_DEPTHS_W+DEPTH_W*k+:DEPTH_W] = covered ? clamped :
              {DEPTH_W{1'b0}};
        end else begin : g_unused
          assign coverage_next[l*QUAD_COVERAGE_W+k] = 1'b0;
          assign depth_next[l*QUAD_DEPTHS_W+DEPTH_W*k+:DEPTH_W] = {DEPTH_W{1'b0}};
        end
      end
    end
  endgenerate

  reg [LANES*QUAD_COVERAGE_W-1:0] coverage_s4;
  reg [  LANES*QUAD_DEPTHS_W-1:0] depth_s4;

  always @(posedge clk) begin
    if (en) begin
      coverage_s4 <= coverage_next;
      depth_s4    <= depth_next;
    end
  end

  // stages 4 to 9: barycentrics
  wire [LANES*QUAD_BARY_W-1:0] bary_s9;

  chd_rast_bary #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_bary (
      .clk      (clk),
      .en       (en),
      .in_center(center_s3),
      .in_rarea (rarea_s3),
      .out_bary (bary_s9)
  );

  // fields carried to the last stage
  wire [LANES*LANE_TAIL_W-1:0] lane_tail_s9;
  wire [COMMON_TAIL_W-1:0] common_tail_s9;
  wire [LANES*LANE_TAIL_W-1:0] lane_tail_s4;
  reg [2*LANES*QUAD_COORD_W-1:0] position_s4;

  always @(posedge clk) begin
    if (en) begin
      position_s4 <= position_s3;
    end
  end

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane_tail
      assign lane_tail_s4[l*LANE_TAIL_W+:LANE_TAIL_W] = {
        coverage_s4[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
        depth_s4[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W],
        position_s4[2*l*QUAD_COORD_W+:2*QUAD_COORD_W]
      };
    end
  endgenerate

  chd_rast_delay_ram #(
      .WIDTH(LANES * LANE_TAIL_W),
      .DEPTH(TAIL_STAGES)
  ) u_tail (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .in   (lane_tail_s4),
      .out  (lane_tail_s9)
  );

  // whether the last stage holds a beat, carried in flip-flops beside the
  // tail, because the stall of every stage follows it and the tail RAM's read
  // data and the coverage compare would otherwise sit in front of that fanout
  wire [LANES-1:0] lane_covered_s4;
  wire covered_s9;
  wire prim_s9;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane_covered
      assign lane_covered_s4[l] = (coverage_s4[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W] !=
          {QUAD_COVERAGE_W{1'b0}});
    end
  endgenerate

  chd_rast_delay #(
      .WIDTH(1),
      .DEPTH(TAIL_STAGES)
  ) u_covered (
      .clk(clk),
      .en (en),
      .in (|lane_covered_s4),
      .out(covered_s9)
  );

  chd_rast_delay #(
      .WIDTH(1),
      .DEPTH(LAST_STAGE)
  ) u_prim (
      .clk(clk),
      .en (en),
      .in (in_prim),
      .out(prim_s9)
  );

  // the kind and the primitive's own fields skip the stages, in a register
  // file of 16 entries rather than in nine stages of flip-flops
  chd_rast_delay_ram #(
      .WIDTH(COMMON_TAIL_W),
      .DEPTH(LAST_STAGE),
      .SLOTS(16)
  ) u_common (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .in   ({in_kind, prim_id, prim_state, prim_blend_const, prim_late}),
      .out  (common_tail_s9)
  );

  // valid chain
  reg [LAST_STAGE:1] valid_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= {LAST_STAGE{1'b0}};
    end else if (flush) begin
      valid_s <= {LAST_STAGE{1'b0}};
    end else if (en) begin
      valid_s <= {valid_s[LAST_STAGE-1:1], step};
    end
  end

  // last stage
  wire [1:0] kind_s9 = common_tail_s9[COMMON_TAIL_W-1-:2];
  wire [LANES-1:0] lane_valid_s9;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_out_lane
      wire [LANE_TAIL_W-1:0] tail = lane_tail_s9[l*LANE_TAIL_W+:LANE_TAIL_W];
      wire [QUAD_COVERAGE_W-1:0] coverage = tail[LANE_TAIL_W-1-:QUAD_COVERAGE_W];

      assign lane_valid_s9[l] = (coverage != {QUAD_COVERAGE_W{1'b0}});
      assign out_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W] = coverage;
      assign out_depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W] = tail[2*QUAD_COORD_W+:QUAD_DEPTHS_W];
      assign out_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W] = tail[0+:QUAD_COORD_W];
      assign out_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W] = tail[QUAD_COORD_W+:QUAD_COORD_W];

      assign out_bary[l*QUAD_BARY_W+:QUAD_BARY_W] = bary_s9[l*QUAD_BARY_W+:QUAD_BARY_W];
    end
  endgenerate

  wire beat_s9 = ~prim_s9 | covered_s9;

  assign out_valid = valid_s[LAST_STAGE] & beat_s9;
  assign out_kind = kind_s9;
  assign out_quad_valid = lane_valid_s9;
  assign out_prim = common_tail_s9[COMMON_TAIL_W-3-:PRIM_ID_W];
  assign out_state = common_tail_s9[1+64+:SR_USED_W];
  assign out_blend_const = common_tail_s9[1+:64];
  assign out_late = common_tail_s9[0];

  assign en = ~valid_s[LAST_STAGE] | ~beat_s9 | out_ready;
  assign idle = ~started & (valid_s == {LAST_STAGE{1'b0}});

endmodule
