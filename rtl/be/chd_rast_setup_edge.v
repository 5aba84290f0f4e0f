module chd_rast_setup_edge (
    clk,
    rst_n,
    en,
    in_record,
    in_tile_x,
    in_tile_y,
    in_width_m1,
    in_height_m1,
    out_n_tile,
    out_a,
    out_a3,
    out_b,
    out_b3,
    out_box,
    out_box_empty,
    out_clip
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
  localparam MUL_W = 22;
  localparam PIXEL_W = 13;
  localparam CLIP_W = TILE_SHIFT;
  localparam BOX_W = 4 * CLIP_W;
  localparam ORIGIN_PAD = MUL_W - TILE_COORD_W - TILE_SHIFT - FIX_FRAC;
  localparam PIXEL_PAD = PIXEL_W - TILE_COORD_W - TILE_SHIFT;

  // the edges start here so that they finish with the depth plane
  localparam EDGE_STAGE = 13;

  input wire clk;
  input wire rst_n;
  input wire en;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RECORD_W-1:0] in_record;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TILE_COORD_W-1:0] in_tile_x;
  input wire [TILE_COORD_W-1:0] in_tile_y;
  input wire [10:0] in_width_m1;
  input wire [10:0] in_height_m1;

  output wire [3*EDGE_ACC_W-1:0] out_n_tile;
  output wire [3*COEF_W-1:0] out_a;
  output wire [3*COEF3_W-1:0] out_a3;
  output wire [3*COEF_W-1:0] out_b;
  output wire [3*COEF3_W-1:0] out_b3;
  output wire [BOX_W-1:0] out_box;
  output wire out_box_empty;
  output wire [2*CLIP_W-1:0] out_clip;

  // only the vertices and the face sign of the record wait for the edges, in
  // a register file rather than in 13 stages of flip-flops
  wire signed [FIX_W-1:0] vx_s13[0:2];
  wire signed [FIX_W-1:0] vy_s13[0:2];
  wire negative_s13;
  wire [TILE_COORD_W-1:0] tile_x_s13;
  wire [TILE_COORD_W-1:0] tile_y_s13;
  wire [10:0] width_m1_s13;
  wire [10:0] height_m1_s13;

  chd_rast_delay_ram #(
      .WIDTH(6 * FIX_W + 1 + 2 * TILE_COORD_W + 22),
      .DEPTH(EDGE_STAGE)
  ) u_record_s13 (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in({
        in_record[REC_X0_LSB+:FIX_W],
        in_record[REC_Y0_LSB+:FIX_W],
        in_record[REC_X1_LSB+:FIX_W],
        in_record[REC_Y1_LSB+:FIX_W],
        in_record[REC_X2_LSB+:FIX_W],
        in_record[REC_Y2_LSB+:FIX_W],
        in_record[REC_RAREA_LSB+FP32_W-1],
        in_tile_x,
        in_tile_y,
        in_width_m1,
        in_height_m1
      }),
      .out({
        vx_s13[0],
        vy_s13[0],
        vx_s13[1],
        vy_s13[1],
        vx_s13[2],
        vy_s13[2],
        negative_s13,
        tile_x_s13,
        tile_y_s13,
        width_m1_s13,
        height_m1_s13
      })
  );

  wire signed [COEF_W-1:0] cx_s13[0:2];
  wire signed [COEF_W-1:0] cy_s13[0:2];
  wire signed [ MUL_W-1:0] mx_s13[0:2];
  wire signed [ MUL_W-1:0] my_s13[0:2];

  genvar v;
  generate
    for (v = 0; v < 3; v = v + 1) begin : g_vertex
      assign cx_s13[v] = {{(COEF_W - FIX_W) {vx_s13[v][FIX_W-1]}}, vx_s13[v]};
      assign cy_s13[v] = {{(COEF_W - FIX_W) {vy_s13[v][FIX_W-1]}}, vy_s13[v]};
      assign mx_s13[v] = {{(MUL_W - FIX_W) {vx_s13[v][FIX_W-1]}}, vx_s13[v]};
      assign my_s13[v] = {{(MUL_W - FIX_W) {vy_s13[v][FIX_W-1]}}, vy_s13[v]};
    end
  endgenerate

  wire signed [MUL_W-1:0] tile_px_s13 = $signed(
      {{ORIGIN_PAD{1'b0}}, tile_x_s13, {(TILE_SHIFT + FIX_FRAC) {1'b0}}}
  );
  wire signed [MUL_W-1:0] tile_py_s13 = $signed(
      {{ORIGIN_PAD{1'b0}}, tile_y_s13, {(TILE_SHIFT + FIX_FRAC) {1'b0}}}
  );

  // pixel box of the vertices
  wire signed [FIX_W-1:0] x_min_01 = (vx_s13[0] < vx_s13[1]) ? vx_s13[0] : vx_s13[1];
  wire signed [FIX_W-1:0] x_max_01 = (vx_s13[0] < vx_s13[1]) ? vx_s13[1] : vx_s13[0];
  wire signed [FIX_W-1:0] y_min_01 = (vy_s13[0] < vy_s13[1]) ? vy_s13[0] : vy_s13[1];
  wire signed [FIX_W-1:0] y_max_01 = (vy_s13[0] < vy_s13[1]) ? vy_s13[1] : vy_s13[0];
  wire signed [FIX_W-1:0] x_min = (x_min_01 < vx_s13[2]) ? x_min_01 : vx_s13[2];
  wire signed [FIX_W-1:0] x_max = (x_max_01 > vx_s13[2]) ? x_max_01 : vx_s13[2];
  wire signed [FIX_W-1:0] y_min = (y_min_01 < vy_s13[2]) ? y_min_01 : vy_s13[2];
  wire signed [FIX_W-1:0] y_max = (y_max_01 > vy_s13[2]) ? y_max_01 : vy_s13[2];

  /* verilator lint_off UNUSEDSIGNAL */
  // pixel coordinates of the guard band fit in PIXEL_W bits
  wire signed [FIX_W-1:0] x_min_pixel = x_min >>> FIX_FRAC;
  wire signed [FIX_W-1:0] x_max_pixel = x_max >>> FIX_FRAC;
  wire signed [FIX_W-1:0] y_min_pixel = y_min >>> FIX_FRAC;
  wire signed [FIX_W-1:0] y_max_pixel = y_max >>> FIX_FRAC;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 14: edge coefficients normalized so that the inside is positive
  reg signed [COEF_W-1:0] a_s14[0:2];
  reg signed [COEF_W-1:0] b_s14[0:2];
  reg signed [MUL_W-1:0] px_s14[0:2];
  reg signed [MUL_W-1:0] py_s14[0:2];
  reg signed [PIXEL_W-1:0] box_x_lo_s14;
  reg signed [PIXEL_W-1:0] box_x_hi_s14;
  reg signed [PIXEL_W-1:0] box_y_lo_s14;
  reg signed [PIXEL_W-1:0] box_y_hi_s14;
  reg [TILE_COORD_W-1:0] tile_x_s14;
  reg [TILE_COORD_W-1:0] tile_y_s14;
  reg [10:0] width_m1_s14;
  reg [10:0] height_m1_s14;

  integer e;
  always @(posedge clk) begin
    if (en) begin
      for (e = 0; e < 3; e = e + 1) begin
        a_s14[e]  <= negative_s13 ? (cy_s13[(e+1)%3] - cy_s13[e]) : (cy_s13[e] - cy_s13[(e+1)%3]);
        b_s14[e]  <= negative_s13 ? (cx_s13[e] - cx_s13[(e+1)%3]) : (cx_s13[(e+1)%3] - cx_s13[e]);
        px_s14[e] <= tile_px_s13 - mx_s13[e];
        py_s14[e] <= tile_py_s13 - my_s13[e];
      end
      box_x_lo_s14  <= x_min_pixel[PIXEL_W-1:0];
      box_x_hi_s14  <= x_max_pixel[PIXEL_W-1:0];
      box_y_lo_s14  <= y_min_pixel[PIXEL_W-1:0];
      box_y_hi_s14  <= y_max_pixel[PIXEL_W-1:0];
      tile_x_s14    <= tile_x_s13;
      tile_y_s14    <= tile_y_s13;
      width_m1_s14  <= width_m1_s13;
      height_m1_s14 <= height_m1_s13;
    end
  end

  // stages 14 to 17: products for the edge values at the tile origin
  wire [2*MUL_W-1:0] a_product_s17[0:2];
  wire [2*MUL_W-1:0] b_product_s17[0:2];

  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_edge_mul
      chd_rast_mul #(
          .WIDTH(MUL_W)
      ) u_a_mul (
          .clk(clk),
          .en (en),
          .a  (a_s14[g][MUL_W-1:0]),
          .b  (px_s14[g]),
          .y  (a_product_s17[g])
      );

      chd_rast_mul #(
          .WIDTH(MUL_W)
      ) u_b_mul (
          .clk(clk),
          .en (en),
          .a  (b_s14[g][MUL_W-1:0]),
          .b  (py_s14[g]),
          .y  (b_product_s17[g])
      );
    end
  endgenerate

  // stage 15: top-left rule, multiples, box clipped to the tile and the target
  wire signed [PIXEL_W-1:0] tile_left_s14 = $signed(
      {{PIXEL_PAD{1'b0}}, tile_x_s14, {TILE_SHIFT{1'b0}}}
  );
  wire signed [PIXEL_W-1:0] tile_top_s14 = $signed(
      {{PIXEL_PAD{1'b0}}, tile_y_s14, {TILE_SHIFT{1'b0}}}
  );
  localparam signed [PIXEL_W-1:0] TILE_LAST = {{(PIXEL_W - TILE_SHIFT) {1'b0}}, {TILE_SHIFT{1'b1}}};

  wire signed [PIXEL_W-1:0] tile_right_s14 = tile_left_s14 + TILE_LAST;
  wire signed [PIXEL_W-1:0] tile_bottom_s14 = tile_top_s14 + TILE_LAST;
  wire signed [PIXEL_W-1:0] rt_right_s14 = $signed({2'b00, width_m1_s14});
  wire signed [PIXEL_W-1:0] rt_bottom_s14 = $signed({2'b00, height_m1_s14});
  wire signed [PIXEL_W-1:0] right_s14 = (rt_right_s14 < tile_right_s14) ? rt_right_s14 :
      tile_right_s14;
  wire signed [PIXEL_W-1:0] bottom_s14 = (rt_bottom_s14 < tile_bottom_s14) ? rt_bottom_s14 :
      tile_bottom_s14;

  wire signed [COEF3_W-1:0] a_wide3_s14[0:2];
  wire signed [COEF3_W-1:0] b_wide3_s14[0:2];

  generate
    for (v = 0; v < 3; v = v + 1) begin : g_coef
      assign a_wide3_s14[v] = {{(COEF3_W - COEF_W) {a_s14[v][COEF_W-1]}}, a_s14[v]};
      assign b_wide3_s14[v] = {{(COEF3_W - COEF_W) {b_s14[v][COEF_W-1]}}, b_s14[v]};
    end
  endgenerate

  reg [2:0] top_left_s15;
  reg signed [COEF_W-1:0] a_s15[0:2];
  reg signed [COEF_W-1:0] b_s15[0:2];
  reg signed [COEF3_W-1:0] a3_s15[0:2];
  reg signed [COEF3_W-1:0] b3_s15[0:2];
  reg signed [PIXEL_W-1:0] clip_x_lo_s15;
  reg signed [PIXEL_W-1:0] clip_x_hi_s15;
  reg signed [PIXEL_W-1:0] clip_y_lo_s15;
  reg signed [PIXEL_W-1:0] clip_y_hi_s15;
  reg signed [PIXEL_W-1:0] right_s15;
  reg signed [PIXEL_W-1:0] bottom_s15;
  reg signed [PIXEL_W-1:0] tile_left_s15;
  reg signed [PIXEL_W-1:0] tile_top_s15;

  integer e_1;
  always @(posedge clk) begin
    if (en) begin
      for (e_1 = 0; e_1 < 3; e_1 = e_1 + 1) begin
        top_left_s15[e_1] <= (a_s14[e_1] > 0) | ((a_s14[e_1] == 0) & (b_s14[e_1] > 0));
        a_s15[e_1] <= a_s14[e_1];
        b_s15[e_1] <= b_s14[e_1];
        a3_s15[e_1] <= a_wide3_s14[e_1] + (a_wide3_s14[e_1] <<< 1);
        b3_s15[e_1] <= b_wide3_s14[e_1] + (b_wide3_s14[e_1] <<< 1);
      end
      clip_x_lo_s15 <= (box_x_lo_s14 > tile_left_s14) ? box_x_lo_s14 : tile_left_s14;
      clip_x_hi_s15 <= (box_x_hi_s14 < right_s14) ? box_x_hi_s14 : right_s14;
      clip_y_lo_s15 <= (box_y_lo_s14 > tile_top_s14) ? box_y_lo_s14 : tile_top_s14;
      clip_y_hi_s15 <= (box_y_hi_s14 < bottom_s14) ? box_y_hi_s14 : bottom_s14;
      right_s15 <= right_s14;
      bottom_s15 <= bottom_s14;
      tile_left_s15 <= tile_left_s14;
      tile_top_s15 <= tile_top_s14;
    end
  end

  // stage 16: block corner offsets, box relative to the tile
  reg [2:0] top_left_s16;
  reg signed [COEF_W-1:0] a_s16[0:2];
  reg signed [COEF_W-1:0] b_s16[0:2];
  reg signed [COEF3_W-1:0] a3_s16[0:2];
  reg signed [COEF3_W-1:0] b3_s16[0:2];
  reg [BOX_W-1:0] box_s16;
  reg box_empty_s16;
  reg [2*CLIP_W-1:0] clip_s16;

  /* verilator lint_off UNUSEDSIGNAL */
  // inside the tile these fit in the tile's own coordinate bits
  wire signed [PIXEL_W-1:0] rel_x_lo_s15 = clip_x_lo_s15 - tile_left_s15;
  wire signed [PIXEL_W-1:0] rel_x_hi_s15 = clip_x_hi_s15 - tile_left_s15;
  wire signed [PIXEL_W-1:0] rel_y_lo_s15 = clip_y_lo_s15 - tile_top_s15;
  wire signed [PIXEL_W-1:0] rel_y_hi_s15 = clip_y_hi_s15 - tile_top_s15;
  wire signed [PIXEL_W-1:0] rel_right_s15 = right_s15 - tile_left_s15;
  wire signed [PIXEL_W-1:0] rel_bottom_s15 = bottom_s15 - tile_top_s15;
  /* verilator lint_on UNUSEDSIGNAL */

  integer e_2;
  always @(posedge clk) begin
    if (en) begin
      for (e_2 = 0; e_2 < 3; e_2 = e_2 + 1) begin
        top_left_s16[e_2] <= top_left_s15[e_2];
        a_s16[e_2] <= a_s15[e_2];
        b_s16[e_2] <= b_s15[e_2];
        a3_s16[e_2] <= a3_s15[e_2];
        b3_s16[e_2] <= b3_s15[e_2];
      end
      box_s16 <= {
        rel_y_hi_s15[CLIP_W-1:0],
        rel_y_lo_s15[CLIP_W-1:0],
        rel_x_hi_s15[CLIP_W-1:0],
        rel_x_lo_s15[CLIP_W-1:0]
      };
      box_empty_s16 <= (clip_x_lo_s15 > clip_x_hi_s15) | (clip_y_lo_s15 > clip_y_hi_s15);
      clip_s16 <= {rel_bottom_s15[CLIP_W-1:0], rel_right_s15[CLIP_W-1:0]};
    end
  end

  // stage 17: held for the origin products
  reg [2:0] top_left_s17;
  reg [3*COEF_W-1:0] a_s17;
  reg [3*COEF_W-1:0] b_s17;
  reg [3*COEF3_W-1:0] a3_s17;
  reg [3*COEF3_W-1:0] b3_s17;
  reg [BOX_W-1:0] box_s17;
  reg box_empty_s17;
  reg [2*CLIP_W-1:0] clip_s17;

  integer e_3;
  always @(posedge clk) begin
    if (en) begin
      top_left_s17 <= top_left_s16;
      for (e_3 = 0; e_3 < 3; e_3 = e_3 + 1) begin
        a_s17[e_3*COEF_W+:COEF_W] <= a_s16[e_3];
        b_s17[e_3*COEF_W+:COEF_W] <= b_s16[e_3];
        a3_s17[e_3*COEF3_W+:COEF3_W] <= a3_s16[e_3];
        b3_s17[e_3*COEF3_W+:COEF3_W] <= b3_s16[e_3];
      end
      box_s17 <= box_s16;
      box_empty_s17 <= box_empty_s16;
      clip_s17 <= clip_s16;
    end
  end

  // stage 18: edge values at the tile origin, less one off a top-left edge
  wire [EDGE_ACC_W-1:0] a_product_wide_s17[0:2];
  wire [EDGE_ACC_W-1:0] b_product_wide_s17[0:2];

  generate
    for (v = 0; v < 3; v = v + 1) begin : g_product
      assign a_product_wide_s17[v] = {
        {(EDGE_ACC_W - 2 * MUL_W) {a_product_s17[v][2*MUL_W-1]}}, a_product_s17[v]
      };
      assign b_product_wide_s17[v] = {
        {(EDGE_ACC_W - 2 * MUL_W) {b_product_s17[v][2*MUL_W-1]}}, b_product_s17[v]
      };
    end
  endgenerate

  reg [3*EDGE_ACC_W-1:0] n_tile_s18;
  reg [3*COEF_W-1:0] a_s18;
  reg [3*COEF_W-1:0] b_s18;
  reg [3*COEF3_W-1:0] a3_s18;
  reg [3*COEF3_W-1:0] b3_s18;
  reg [BOX_W-1:0] box_s18;
  reg box_empty_s18;
  reg [2*CLIP_W-1:0] clip_s18;

  integer e_4;
  always @(posedge clk) begin
    if (en) begin
      for (e_4 = 0; e_4 < 3; e_4 = e_4 + 1) begin
        n_tile_s18[e_4*EDGE_ACC_W+:EDGE_ACC_W] <= a_product_wide_s17[e_4] + b_product_wide_s17[e_4] -
            {{(EDGE_ACC_W - 1) {1'b0}}, ~top_left_s17[e_4]};
      end
      a_s18 <= a_s17;
      b_s18 <= b_s17;
      a3_s18 <= a3_s17;
      b3_s18 <= b3_s17;
      box_s18 <= box_s17;
      box_empty_s18 <= box_empty_s17;
      clip_s18 <= clip_s17;
    end
  end

  assign out_n_tile = n_tile_s18;
  assign out_a = a_s18;
  assign out_a3 = a3_s18;
  assign out_b = b_s18;
  assign out_b3 = b3_s18;
  assign out_box = box_s18;
  assign out_box_empty = box_empty_s18;
  assign out_clip = clip_s18;

endmodule
