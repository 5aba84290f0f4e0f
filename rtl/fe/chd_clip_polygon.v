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
    divide_issue,
    divide_x,
    divide_y,
    divide_z,
    divide_w,
    divide_quotient,
    projected_x,
    projected_y,
    projected_z,
    projected_bad,
    scale_x,
    scale_y,
    offset_x,
    offset_y,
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
  localparam ENTRY_W = 6 * FP32_W;
  localparam HALF_W = 3 * FP32_W;

  // planes in clipping order
  localparam PLANE_W = 3;
  localparam [PLANE_W-1:0] PLANE_WMIN = 3'd0;
  localparam [PLANE_W-1:0] PLANE_LAST = 3'd6;
  localparam PLANES = 7;
  localparam CONSTANTS = 4;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_CONST = 3'd1;
  localparam [STATE_W-1:0] ST_DISTANCE = 3'd2;
  localparam [STATE_W-1:0] ST_DECIDE = 3'd3;
  localparam [STATE_W-1:0] ST_EDGE = 3'd4;
  localparam [STATE_W-1:0] ST_PROJECT = 3'd5;
  localparam [STATE_W-1:0] ST_EMIT = 3'd6;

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
  output wire divide_issue;
  output wire [FP32_W-1:0] divide_x;
  output wire [FP32_W-1:0] divide_y;
  output wire [FP32_W-1:0] divide_z;
  output wire [FP32_W-1:0] divide_w;
  input wire [FP32_W-1:0] divide_quotient;
  input wire [FIX_W-1:0] projected_x;
  input wire [FIX_W-1:0] projected_y;
  input wire [DEPTH_W-1:0] projected_z;
  input wire projected_bad;
  output reg [FP32_W-1:0] scale_x;
  output reg [FP32_W-1:0] scale_y;
  output reg [FP32_W-1:0] offset_x;
  output reg [FP32_W-1:0] offset_y;
  output wire busy;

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
  reg emit_valid;
  reg [SLOT_W-1:0] fan_index;

  assign busy = (state != ST_IDLE);

  // items that need no clipping pass straight through while the clipper is
  // idle; an item to clip is held for two clocks while its first two corners
  // are written, and taken with the third
  reg [1:0] corner_count;
  wire corner_write = (state == ST_IDLE) & in_valid & in_clip;
  wire corners_written = (corner_count == 2'd2);
  wire capture = corner_write & corners_written & out_ready;
  wire pass = in_valid & ~in_clip & out_ready & ~busy;
  wire [STOK_W-1:0] emit_data;
  wire emit_fire = emit_valid & out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corner_count <= 2'd0;
    end else if (flush || capture) begin
      corner_count <= 2'd0;
    end else if (corner_write && !corners_written) begin
      corner_count <= corner_count + 2'd1;
    end
  end

  assign in_ready  = out_ready & ~busy & ~(in_valid & in_clip & ~corners_written);
  assign out_valid = busy ? emit_valid : (in_valid & ~in_clip);
  assign out_data  = busy ? emit_data : in_data;
  assign out_kind  = busy ? (segment ? KIND_SEGMENT : KIND_TRIANGLE) : in_kind;

  // viewport words from the state tokens that pass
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

  // polygon buffer entries {bank, slot} with x, y, z, w and two weights, read
  // through three ports that return their data a clock after the index
  wire [ENTRY_W-1:0] port_a_data;
  wire [ENTRY_W-1:0] port_b_data;
  wire [ENTRY_W-1:0] port_c_data;

  // edges of the polygon against the current plane; the inside vertex is
  // copied at issue and the intersection lands after it
  wire [MAX_VERTICES-1:0] outside;
  wire [SLOT_W-1:0] issue_next = (issue_index == count - 1'b1) ? {SLOT_W{1'b0}} :
      issue_index + 1'b1;
  wire issue_outside = outside[issue_index];
  wire issue_crossing = issue_outside ^ outside[issue_next];
  wire copy_second = segment & issue_outside;
  wire issue_copy = copy_second ? ~outside[1] : ~issue_outside;
  wire [SLOT_W-1:0] copy_slot = copy_second ? 4'd1 : running_slot;
  wire [SLOT_W-1:0] crossing_slot = running_slot + {3'd0, ~issue_outside};
  // a crossing edge takes two clocks of the interpolation, so the edge after
  // it waits a clock
  reg edge_wait;
  wire edge_issue = (state == ST_EDGE) & ~issue_done & ~edge_wait;
  wire last_edge = segment | (issue_index == count - 1'b1);

  // distances of the polygon to every remaining plane
  wire distance_issue = (state == ST_CONST) | ((state == ST_DISTANCE) & ~issue_done);
  wire distance_clear;
  wire [FP32_W-1:0] edge_first_distance;
  wire [FP32_W-1:0] edge_second_distance;
  wire plane_bad;
  wire distance_busy;
  wire distance_product_issue;
  wire distance_sum_issue;
  wire [FP32_W-1:0] distance_operand_p;
  wire [FP32_W-1:0] distance_operand_a;
  wire [FP32_W-1:0] distance_operand_q;
  wire [FP32_W-1:0] distance_operand_b;
  wire [HALF_W-1:0] edge_result;

  chd_clip_polygon_distance #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
      .MAX_VERTICES   (MAX_VERTICES),
      .SLOT_W         (SLOT_W),
      .PLANE_W        (PLANE_W),
      .PLANES         (PLANES)
  ) distances (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .issue          (distance_issue),
      .issue_const    (state == ST_CONST),
      .issue_index    (issue_index),
      .issue_plane    (issue_plane),
      .vertex         (port_a_data[CORNER_W-1:0]),
      .segment        (segment),
      .scale_x        (scale_x),
      .scale_y        (scale_y),
      .offset_x       (offset_x),
      .offset_y       (offset_y),
      .plane          (plane),
      .clear          (distance_clear),
      .read           (edge_issue),
      .read_first     (issue_index),
      .read_second    (issue_next),
      .first_distance (edge_first_distance),
      .second_distance(edge_second_distance),
      .outside        (outside),
      .plane_bad      (plane_bad),
      .busy           (distance_busy),
      .product_issue  (distance_product_issue),
      .sum_issue      (distance_sum_issue),
      .operand_p      (distance_operand_p),
      .operand_a      (distance_operand_a),
      .operand_q      (distance_operand_q),
      .operand_b      (distance_operand_b),
      .distance_sum   (edge_result[0+:FP32_W])
  );


  wire edge_diff_reading;
  wire [SLOT_W-1:0] edge_diff_near_index;
  wire [SLOT_W-1:0] edge_diff_far_index;
  wire [SLOT_W-1:0] edge_sum_near_index;
  wire edge_divide_issue;
  wire [FP32_W-1:0] edge_dividend;
  wire [FP32_W-1:0] edge_divisor;
  wire edge_done;
  wire edge_done_upper;
  wire [SLOT_W-1:0] edge_done_slot;
  wire edge_bad;
  wire edge_busy;

  chd_clip_polygon_edge #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
      .SLOT_W         (SLOT_W)
  ) edges (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .issue          (edge_issue),
      .issue_crossing (issue_crossing),
      .issue_first    (issue_index),
      .issue_second   (issue_next),
      .issue_slot     (crossing_slot),
      .first_entry    (port_a_data),
      .second_entry   (port_b_data),
      .first_distance (edge_first_distance),
      .second_distance(edge_second_distance),
      .diff_reading   (edge_diff_reading),
      .diff_near_index(edge_diff_near_index),
      .diff_far_index (edge_diff_far_index),
      .sum_near_index (edge_sum_near_index),
      .diff_near_entry(port_a_data),
      .diff_far_entry (port_b_data),
      .sum_near_entry (port_c_data),
      .divide_issue   (edge_divide_issue),
      .divide_dividend(edge_dividend),
      .divide_divisor (edge_divisor),
      .divide_quotient(divide_quotient),
      .done           (edge_done),
      .done_upper     (edge_done_upper),
      .done_slot      (edge_done_slot),
      .result         (edge_result),
      .bad            (edge_bad),
      .busy           (edge_busy),
      .share_product  (distance_product_issue),
      .share_sum      (distance_sum_issue),
      .operand_p      (distance_operand_p),
      .operand_a      (distance_operand_a),
      .operand_q      (distance_operand_q),
      .operand_b      (distance_operand_b)
  );

  // the flags of every plane clear when the distances start and when a plane is rebuilt
  assign distance_clear = ((state == ST_CONST) & (issue_index == CONSTANTS - 1)) |
      ((state == ST_EDGE) & issue_done & ~edge_busy);

  // projection of the finished polygon and its fan of triangles
  wire project_issue = (state == ST_PROJECT) & ~issue_done;
  wire [SLOT_W-1:0] project_entry_index;
  wire [SLOT_W-1:0] project_late_index;
  wire project_divide_issue;
  wire [CORNER_W-1:0] project_entry;
  wire [SLOT_W-1:0] fan_load = (state == ST_EMIT) ? fan_index + 1'b1 : 4'd1;
  wire last_fan = segment | (fan_index == count - 4'd2);
  wire fan_empty = ~segment & (count < 4'd3);
  wire emit_load;
  wire project_bad;
  wire project_busy;

  chd_clip_polygon_fan #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
      .MAX_VERTICES   (MAX_VERTICES),
      .SLOT_W         (SLOT_W)
  ) fan (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .issue        (project_issue),
      .issue_index  (issue_index),
      .entry_index  (project_entry_index),
      .entry        (port_a_data[CORNER_W-1:0]),
      .late_index   (project_late_index),
      .late_entry   (port_c_data[HALF_W+:HALF_W]),
      .project_issue(project_divide_issue),
      .project_entry(project_entry),
      .projected_x  (projected_x),
      .projected_y  (projected_y),
      .projected_z  (projected_z),
      .projected_bad(projected_bad),
      .segment      (segment),
      .source_number(source_number),
      .no_cull      (no_cull),
      .fan_load     (fan_load),
      .emit_load    (emit_load),
      .emit_data    (emit_data),
      .bad          (project_bad),
      .busy         (project_busy)
  );

  // the edges and the projection take turns on the vertex divide, so at
  // most one of them issues in a cycle
  assign divide_issue = edge_divide_issue | project_divide_issue;
  assign divide_x = edge_divide_issue ? edge_dividend : project_entry[0+:FP32_W];
  assign divide_y = project_entry[FP32_W+:FP32_W];
  assign divide_z = project_entry[2*FP32_W+:FP32_W];
  assign divide_w = edge_divide_issue ? edge_divisor : project_entry[3*FP32_W+:FP32_W];

  assign emit_load = ((state == ST_PROJECT) & issue_done & ~project_busy) | (emit_fire & ~last_fan);

  // port a: distance, projection and edge first or diff-near reads; port b:
  // edge second or diff-far reads; port c: sum-near and late reads
  wire [SLOT_W-1:0] port_a_slot = (state == ST_PROJECT) ? project_entry_index :
      edge_diff_reading ? edge_diff_near_index : issue_index;
  wire [SLOT_W-1:0] port_b_slot = edge_diff_reading ? edge_diff_far_index : issue_next;
  wire [SLOT_W-1:0] port_c_slot = (state == ST_PROJECT) ? project_late_index : edge_sum_near_index;

  // the corners before the capture, each copy a clock after its edge issue,
  // then the intersections
  chd_clip_polygon_buffer #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
      .SLOT_W         (SLOT_W)
  ) buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .corner_write   (corner_write),
      .corner_index   (corner_count),
      .corner_vertices(in_clip_vertices),
      .edge_issue     (edge_issue),
      .issue_copy     (issue_copy),
      .copy_second    (copy_second),
      .copy_slot      (copy_slot),
      .edge_done      (edge_done),
      .edge_done_upper(edge_done_upper),
      .edge_done_slot (edge_done_slot),
      .edge_result    (edge_result),
      .source_bank    (source_bank),
      .port_a_slot    (port_a_slot),
      .port_b_slot    (port_b_slot),
      .port_c_slot    (port_c_slot),
      .port_a_data    (port_a_data),
      .port_b_data    (port_b_data),
      .port_c_data    (port_c_data)
  );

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
  wire plane_dropped = dropped | plane_bad;

  // sequencing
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
      issue_plane  <= PLANE_WMIN;
      emit_valid   <= 1'b0;
      fan_index    <= {SLOT_W{1'b0}};
      edge_wait    <= 1'b0;
    end else if (flush) begin
      state      <= ST_IDLE;
      emit_valid <= 1'b0;
      edge_wait  <= 1'b0;
    end else begin
      edge_wait <= edge_issue & issue_crossing;

      if (edge_bad || project_bad) begin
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
          if (issue_index == CONSTANTS - 1) begin
            state       <= ST_DISTANCE;
            issue_index <= {SLOT_W{1'b0}};
            issue_plane <= PLANE_WMIN;
            issue_done  <= 1'b0;
          end else begin
            issue_index <= issue_index + 1'b1;
          end
        end

        // distances of the polygon to this and every later plane. The band
        // constants issued just before are back when the first band plane
        // reads them, because planes 0 to 2 take at least six issue slots.
        ST_DISTANCE: begin
          if (!issue_done) begin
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
            if (!edge_wait) begin
              running_slot <= running_slot + {3'd0, ~issue_outside} + {3'd0, issue_crossing};
              issue_index  <= issue_index + 1'b1;
              issue_done   <= last_edge;
            end
          end else if (!edge_busy) begin
            source_bank <= ~source_bank;
            count       <= next_count;
            issue_index <= {SLOT_W{1'b0}};
            issue_plane <= plane + 1'b1;
            issue_done  <= 1'b0;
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
            issue_index <= issue_index + 1'b1;
            issue_done  <= (issue_index == count - 1'b1);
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
