module chd_bin_cover (
    clk,
    rst_n,
    fe_abort,
    in_valid,
    in_ready,
    in_kind,
    in_buffer,
    in_id,
    in_box,
    in_rt_max,
    in_edges,
    mrec_valid,
    mrec_ready,
    mrec_kind,
    mrec_buffer,
    mrec_id,
    mrec_block,
    mrec_tiles,
    cover_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PIXEL_W = 13;
  localparam BOX_W = 4 * PIXEL_W;
  localparam RT_COORD_W = 11;
  localparam TILE_W = TILE_COORD_W;
  localparam CORNER_W = TILE_W + 1;
  localparam STEP_W = TILE_W - 1;
  localparam [TILE_W-1:0] SMALL_SPAN = 2;
  localparam VALUE_W = 32;
  localparam PRODUCT_W = EDGE_AB_W + CORNER_W;
  localparam CORNER_SHIFT = FIX_FRAC + TILE_SHIFT;
  localparam EDGES = 3;
  localparam SUM_W = EDGE_AB_W + 1;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  input wire in_valid;
  output wire in_ready;
  input wire in_kind;
  input wire in_buffer;
  input wire [PRIM_ID_W-1:0] in_id;
  input wire [BOX_W-1:0] in_box;
  input wire [2*RT_COORD_W-1:0] in_rt_max;
  input wire [EDGES*EDGE_W-1:0] in_edges;

  output reg mrec_valid;
  input wire mrec_ready;
  output reg mrec_kind;
  output reg mrec_buffer;
  output reg [PRIM_ID_W-1:0] mrec_id;
  output reg [BLOCK_W-1:0] mrec_block;
  output reg [BLOCK_TILES-1:0] mrec_tiles;
  output wire cover_quiet;

  // the tail (stepper, test, output) moves with the output register
  wire tail_advance = ~mrec_valid | mrec_ready;
  wire step_load;
  reg  valid_c1;
  reg  valid_c2;
  reg  valid_c3;
  wire front_advance = ~valid_c3 | step_load;

  assign in_ready = front_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
      valid_c2 <= 1'b0;
      valid_c3 <= 1'b0;
    end else if (fe_abort) begin
      valid_c1 <= 1'b0;
      valid_c2 <= 1'b0;
      valid_c3 <= 1'b0;
    end else if (front_advance) begin
      valid_c1 <= in_valid;
      valid_c2 <= valid_c1;
      valid_c3 <= valid_c2;
    end
  end

  // c1: tile box clamped to the render target
  wire signed [PIXEL_W-1:0] box_x0 = in_box[0*PIXEL_W+:PIXEL_W];
  wire signed [PIXEL_W-1:0] box_y0 = in_box[1*PIXEL_W+:PIXEL_W];
  wire signed [PIXEL_W-1:0] box_x1 = in_box[2*PIXEL_W+:PIXEL_W];
  wire signed [PIXEL_W-1:0] box_y1 = in_box[3*PIXEL_W+:PIXEL_W];
  wire [RT_COORD_W-1:0] width_max = in_rt_max[0+:RT_COORD_W];
  wire [RT_COORD_W-1:0] height_max = in_rt_max[RT_COORD_W+:RT_COORD_W];
  wire signed [PIXEL_W-1:0] width_max_wide = {2'b00, width_max};
  wire signed [PIXEL_W-1:0] height_max_wide = {2'b00, height_max};

  /* verilator lint_off UNUSEDSIGNAL */
  // pixel bits below the tile are dropped
  wire [RT_COORD_W-1:0] clamp_x0 = box_x0[PIXEL_W-1] ? {RT_COORD_W{1'b0}} : box_x0[RT_COORD_W-1:0];
  wire [RT_COORD_W-1:0] clamp_y0 = box_y0[PIXEL_W-1] ? {RT_COORD_W{1'b0}} : box_y0[RT_COORD_W-1:0];
  wire [RT_COORD_W-1:0] clamp_x1 = (box_x1 > width_max_wide) ? width_max : box_x1[RT_COORD_W-1:0];
  wire [RT_COORD_W-1:0] clamp_y1 = (box_y1 > height_max_wide) ? height_max : box_y1[RT_COORD_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [TILE_W-1:0] tile_x0 = clamp_x0[RT_COORD_W-1:TILE_SHIFT];
  wire [TILE_W-1:0] tile_y0 = clamp_y0[RT_COORD_W-1:TILE_SHIFT];
  wire [TILE_W-1:0] tile_x1 = clamp_x1[RT_COORD_W-1:TILE_SHIFT];
  wire [TILE_W-1:0] tile_y1 = clamp_y1[RT_COORD_W-1:TILE_SHIFT];
  wire [TILE_W-1:0] span_x = tile_x1 - tile_x0;
  wire [TILE_W-1:0] span_y = tile_y1 - tile_y0;

  reg kind_c1;
  reg buffer_c1;
  reg [PRIM_ID_W-1:0] id_c1;
  reg [4*TILE_W-1:0] tiles_c1;
  reg small_c1;

  always @(posedge clk) begin
    if (front_advance) begin
      kind_c1 <= in_kind;
      buffer_c1 <= in_buffer;
      id_c1 <= in_id;
      tiles_c1 <= {tile_y1, tile_x1, tile_y0, tile_x0};
      small_c1 <= (span_x < SMALL_SPAN) && (span_y < SMALL_SPAN);
    end
  end

  // c2 and c3: the first group's extreme-corner values, then the stepper
  wire [STEP_W-1:0] group_x0_c1 = tiles_c1[0*TILE_W+1+:STEP_W];
  wire [STEP_W-1:0] group_y0_c1 = tiles_c1[1*TILE_W+1+:STEP_W];

  reg kind_c2;
  reg buffer_c2;
  reg [PRIM_ID_W-1:0] id_c2;
  reg [4*TILE_W-1:0] tiles_c2;
  reg small_c2;

  always @(posedge clk) begin
    if (front_advance) begin
      kind_c2 <= kind_c1;
      buffer_c2 <= buffer_c1;
      id_c2 <= id_c1;
      tiles_c2 <= tiles_c1;
      small_c2 <= small_c1;
    end
  end

  reg kind_c3;
  reg buffer_c3;
  reg [PRIM_ID_W-1:0] id_c3;
  reg [4*TILE_W-1:0] tiles_c3;
  reg small_c3;

  always @(posedge clk) begin
    if (front_advance) begin
      kind_c3 <= kind_c2;
      buffer_c3 <= buffer_c2;
      id_c3 <= id_c2;
      tiles_c3 <= tiles_c2;
      small_c3 <= small_c2;
    end
  end

  // stepper: 2x2 tile groups for large boxes, whole blocks for small ones
  reg step_valid;
  reg step_kind;
  reg step_buffer;
  reg [PRIM_ID_W-1:0] step_id;
  reg [4*TILE_W-1:0] step_tiles;
  reg step_small;
  reg [STEP_W-1:0] step_x;
  reg [STEP_W-1:0] step_y;
  reg [STEP_W-1:0] step_x_start;
  reg [STEP_W-1:0] step_x_end;
  reg [STEP_W-1:0] step_y_end;

  wire step_row_end = step_x == step_x_end;
  wire step_last = step_kind | (step_row_end & (step_y == step_y_end));
  wire step_emit = step_valid & tail_advance;

  assign step_load = valid_c3 & (~step_valid | (step_emit & step_last)) & ~fe_abort;

  wire [STEP_W-1:0] group_x0_c3 = tiles_c3[0*TILE_W+1+:STEP_W];
  wire [STEP_W-1:0] group_y0_c3 = tiles_c3[1*TILE_W+1+:STEP_W];
  wire [STEP_W-1:0] group_x1_c3 = tiles_c3[2*TILE_W+1+:STEP_W];
  wire [STEP_W-1:0] group_y1_c3 = tiles_c3[3*TILE_W+1+:STEP_W];
  wire [STEP_W-1:0] load_x_start = small_c3 ? {1'b0, group_x0_c3[STEP_W-1:1]} : group_x0_c3;
  wire [STEP_W-1:0] load_x_end = small_c3 ? {1'b0, group_x1_c3[STEP_W-1:1]} : group_x1_c3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
    end else if (fe_abort) begin
      step_valid <= 1'b0;
    end else if (step_load) begin
      step_valid <= 1'b1;
    end else if (step_emit && step_last) begin
      step_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (step_load) begin
      step_kind <= kind_c3;
      step_buffer <= buffer_c3;
      step_id <= id_c3;
      step_tiles <= tiles_c3;
      step_small <= small_c3;
      step_x <= load_x_start;
      step_y <= group_y0_c3;
      step_x_start <= load_x_start;
      step_x_end <= load_x_end;
      step_y_end <= group_y1_c3;
    end else if (step_emit) begin
      if (step_row_end) begin
        step_x <= step_x_start;
        step_y <= step_y + 1'b1;
      end else begin
        step_x <= step_x + 1'b1;
      end
    end
  end

  // test stage
  reg test_valid;
  reg test_kind;
  reg test_buffer;
  reg [PRIM_ID_W-1:0] test_id;
  reg [4*TILE_W-1:0] test_tiles;
  reg test_small;
  reg [STEP_W-1:0] test_x;
  reg [STEP_W-1:0] test_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_valid <= 1'b0;
    end else if (fe_abort) begin
      test_valid <= 1'b0;
    end else if (tail_advance) begin
      test_valid <= step_valid;
    end
  end

  always @(posedge clk) begin
    if (tail_advance) begin
      test_kind <= step_kind;
      test_buffer <= step_buffer;
      test_id <= step_id;
      test_tiles <= step_tiles;
      test_small <= step_small;
      test_x <= step_x;
      test_y <= step_y;
    end
  end

  // per edge: c1 scaled offset, c2 products, c3 corner value, stepper and
  // the four extreme-corner signs of the test stage
  wire [4*EDGES-1:0] edge_ok;

  genvar g;
  generate
    for (g = 0; g < EDGES; g = g + 1) begin : g_edge
      wire signed [EDGE_AB_W-1:0] in_a = in_edges[g*EDGE_W+:EDGE_AB_W];
      wire signed [EDGE_AB_W-1:0] in_b = in_edges[g*EDGE_W+EDGE_AB_W+:EDGE_AB_W];
      wire signed [ EDGE_C_W-1:0] in_c = in_edges[g*EDGE_W+2*EDGE_AB_W+:EDGE_C_W];

      // floor of C over the corner spacing; every tile-corner sum fits in 32 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ EDGE_C_W-1:0] in_c_scaled = in_c >>> CORNER_SHIFT;
      /* verilator lint_on UNUSEDSIGNAL */

      reg signed  [EDGE_AB_W-1:0] a_c1;
      reg signed  [EDGE_AB_W-1:0] b_c1;
      reg signed  [  VALUE_W-1:0] offset_c1;

      always @(posedge clk) begin
        if (front_advance) begin
          a_c1 <= in_a;
          b_c1 <= in_b;
          offset_c1 <= in_c_scaled[VALUE_W-1:0];
        end
      end

      wire a_positive = ~a_c1[EDGE_AB_W-1] & (a_c1 != 0);
      wire b_positive = ~b_c1[EDGE_AB_W-1] & (b_c1 != 0);
      wire signed [CORNER_W:0] corner_x = {2'b00, group_x0_c1, a_positive};
      wire signed [CORNER_W:0] corner_y = {2'b00, group_y0_c1, b_positive};

      reg signed [EDGE_AB_W-1:0] a_c2;
      reg signed [EDGE_AB_W-1:0] b_c2;
      reg signed [VALUE_W-1:0] offset_c2;
      reg signed [PRODUCT_W-1:0] product_x_c2;
      reg signed [PRODUCT_W-1:0] product_y_c2;

      always @(posedge clk) begin
        if (front_advance) begin
          a_c2 <= a_c1;
          b_c2 <= b_c1;
          offset_c2 <= offset_c1;
          product_x_c2 <= a_c1 * corner_x;
          product_y_c2 <= b_c1 * corner_y;
        end
      end

      wire signed [VALUE_W-1:0] product_x_wide = {
        {(VALUE_W - PRODUCT_W) {product_x_c2[PRODUCT_W-1]}}, product_x_c2
      };
      wire signed [VALUE_W-1:0] product_y_wide = {
        {(VALUE_W - PRODUCT_W) {product_y_c2[PRODUCT_W-1]}}, product_y_c2
      };
      wire signed [SUM_W-1:0] a_wide_c2 = {a_c2[EDGE_AB_W-1], a_c2};
      wire signed [SUM_W-1:0] b_wide_c2 = {b_c2[EDGE_AB_W-1], b_c2};

      reg signed [EDGE_AB_W-1:0] a_c3;
      reg signed [EDGE_AB_W-1:0] b_c3;
      reg signed [SUM_W-1:0] ab_c3;
      reg signed [VALUE_W-1:0] value_c3;

      always @(posedge clk) begin
        if (front_advance) begin
          a_c3 <= a_c2;
          b_c3 <= b_c2;
          ab_c3 <= a_wide_c2 + b_wide_c2;
          value_c3 <= product_x_wide + product_y_wide + offset_c2;
        end
      end

      reg signed [EDGE_AB_W-1:0] step_a;
      reg signed [EDGE_AB_W-1:0] step_b;
      reg signed [SUM_W-1:0] step_ab;
      reg signed [VALUE_W-1:0] step_value;
      reg signed [VALUE_W-1:0] step_row;

      wire signed [VALUE_W-1:0] two_a = {
        {(VALUE_W - EDGE_AB_W - 1) {step_a[EDGE_AB_W-1]}}, step_a, 1'b0
      };
      wire signed [VALUE_W-1:0] two_b = {
        {(VALUE_W - EDGE_AB_W - 1) {step_b[EDGE_AB_W-1]}}, step_b, 1'b0
      };
      wire signed [VALUE_W-1:0] next_row = step_row + two_b;

      always @(posedge clk) begin
        if (step_load) begin
          step_a <= a_c3;
          step_b <= b_c3;
          step_ab <= ab_c3;
          step_value <= value_c3;
          step_row <= value_c3;
        end else if (step_emit) begin
          if (step_row_end) begin
            step_value <= next_row;
            step_row   <= next_row;
          end else begin
            step_value <= step_value + two_a;
          end
        end
      end

      reg signed [EDGE_AB_W-1:0] test_a;
      reg signed [EDGE_AB_W-1:0] test_b;
      reg signed [SUM_W-1:0] test_ab;
      reg signed [VALUE_W-1:0] test_value;

      always @(posedge clk) begin
        if (tail_advance) begin
          test_a <= step_a;
          test_b <= step_b;
          test_ab <= step_ab;
          test_value <= step_value;
        end
      end

      wire signed [VALUE_W-1:0] value_10 = test_value + {{(VALUE_W - EDGE_AB_W) {test_a[EDGE_AB_W-1]}}, test_a};
      wire signed [VALUE_W-1:0] value_01 = test_value + {{(VALUE_W - EDGE_AB_W) {test_b[EDGE_AB_W-1]}}, test_b};
      wire signed [VALUE_W-1:0] value_11 = test_value + {{(VALUE_W - SUM_W) {test_ab[SUM_W-1]}}, test_ab};

      assign edge_ok[g*4+:4] = {
        ~value_11[VALUE_W-1], ~value_01[VALUE_W-1], ~value_10[VALUE_W-1], ~test_value[VALUE_W-1]
      };
    end
  endgenerate

  wire [3:0] corner_ok = edge_ok[0+:4] & edge_ok[4+:4] & edge_ok[8+:4];

  // tiles of the block inside the box and passing every edge
  wire [TILE_W-1:0] test_x0 = test_tiles[0*TILE_W+:TILE_W];
  wire [TILE_W-1:0] test_y0 = test_tiles[1*TILE_W+:TILE_W];
  wire [TILE_W-1:0] test_x1 = test_tiles[2*TILE_W+:TILE_W];
  wire [TILE_W-1:0] test_y1 = test_tiles[3*TILE_W+:TILE_W];
  wire [BLOCK_X_W-1:0] block_x = test_small ? test_x[BLOCK_X_W-1:0] : test_x[BLOCK_X_W:1];
  wire [BLOCK_Y_W-1:0] block_y = test_y;
  wire half = test_x[0];

  reg [BLOCK_TILES-1:0] tile_mask;
  integer k;
  reg [TILE_W-1:0] tile_x;
  reg [TILE_W-1:0] tile_y;
  reg inside_box;
  reg in_half;
  reg edges_pass;

  always @(*) begin
    for (k = 0; k < BLOCK_TILES; k = k + 1) begin
      tile_x = {block_x, k[1:0]};
      tile_y = {block_y, k[2]};
      inside_box = (tile_x >= test_x0) && (tile_x <= test_x1) && (tile_y >= test_y0) &&
          (tile_y <= test_y1);
      in_half = k[1] == half;
      edges_pass = corner_ok[{k[2], k[0]}];
      tile_mask[k] = inside_box & (test_small | (in_half & edges_pass));
    end
  end

  // output to mask; groups with no marked tile are dropped
  wire emit = test_valid & (test_kind | (tile_mask != {BLOCK_TILES{1'b0}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrec_valid <= 1'b0;
    end else if (fe_abort) begin
      mrec_valid <= 1'b0;
    end else if (tail_advance) begin
      mrec_valid <= emit;
    end
  end

  always @(posedge clk) begin
    if (tail_advance) begin
      mrec_kind <= test_kind;
      mrec_buffer <= test_buffer;
      mrec_id <= test_id;
      mrec_block <= {block_y, block_x};
      mrec_tiles <= tile_mask;
    end
  end

  assign cover_quiet = ~valid_c1 & ~valid_c2 & ~valid_c3 & ~step_valid & ~test_valid & ~mrec_valid;

endmodule
