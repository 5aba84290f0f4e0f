module chd_rast_offsets (
    clk,
    en,
    prim_a,
    prim_a3,
    prim_b,
    prim_b3,
    prim_gx,
    prim_gx3,
    prim_gy,
    prim_gy3,
    out_so,
    out_pc,
    out_do,
    out_do_carry
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter DO_LOW_W = 27;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COEF_W = 23;
  localparam COEF3_W = COEF_W + 2;
  localparam SO_W = 34;
  localparam GX_W = 41;
  localparam GX3_W = GX_W + 2;
  localparam DO_W = 48;
  localparam POINTS = QUAD_PIXELS * SAMPLES;
  localparam CENTERS = 2 * QUAD_PIXELS;
  localparam ODD_W = GX_W + 4;
  localparam EDGE_ODD_W = COEF_W + 4;
  localparam ODD_MULTIPLES = (SAMPLES == 1) ? 2 : 8;

  input wire clk;
  input wire en;

  input wire [3*COEF_W-1:0] prim_a;
  input wire [3*COEF3_W-1:0] prim_a3;
  input wire [3*COEF_W-1:0] prim_b;
  input wire [3*COEF3_W-1:0] prim_b3;
  input wire [GX_W-1:0] prim_gx;
  input wire [GX3_W-1:0] prim_gx3;
  input wire [GX_W-1:0] prim_gy;
  input wire [GX3_W-1:0] prim_gy3;

  output wire [3*POINTS*SO_W-1:0] out_so;
  output wire [CENTERS*SO_W-1:0] out_pc;
  output wire [POINTS*DO_W-1:0] out_do;
  output wire [POINTS-1:0] out_do_carry;

  // sample offsets in 1/256 pixel from the quad's top-left corner, point = 4p+s at 4x
  function integer sample_x;
    input integer point;
    begin
      if (SAMPLES == 1) sample_x = 128;
      else if (point % SAMPLES == 0) sample_x = 96;
      else if (point % SAMPLES == 1) sample_x = 224;
      else if (point % SAMPLES == 2) sample_x = 32;
      else sample_x = 160;
      sample_x = sample_x + 256 * ((point / SAMPLES) % 2);
    end
  endfunction

  function integer sample_y;
    input integer point;
    begin
      if (SAMPLES == 1) sample_y = 128;
      else if (point % SAMPLES == 0) sample_y = 32;
      else if (point % SAMPLES == 1) sample_y = 96;
      else if (point % SAMPLES == 2) sample_y = 160;
      else sample_y = 224;
      sample_y = sample_y + 256 * ((point / SAMPLES) / 2);
    end
  endfunction

  // pixel centres in 1/256 pixel from the quad's top-left corner
  function integer center_x;
    input integer pixel;
    begin
      center_x = 256 * (pixel % 2) + 128;
    end
  endfunction

  function integer center_y;
    input integer pixel;
    begin
      center_y = 256 * (pixel / 2) + 128;
    end
  endfunction

  // an offset is an odd multiple 2m+1 shifted left, returned as m and as the shift
  function integer odd_index;
    input integer offset;
    integer value;
    integer bit_index;
    begin
      value = offset;
      for (bit_index = 0; bit_index < 10; bit_index = bit_index + 1) begin
        if (value % 2 == 0) value = value / 2;
      end
      odd_index = (value - 1) / 2;
    end
  endfunction

  function integer odd_shift;
    input integer offset;
    integer value;
    integer bit_index;
    begin
      value = offset;
      odd_shift = 0;
      for (bit_index = 0; bit_index < 10; bit_index = bit_index + 1) begin
        if (value % 2 == 0) begin
          value = value / 2;
          odd_shift = odd_shift + 1;
        end
      end
    end
  endfunction

  function top_left;
    input signed [COEF_W-1:0] a;
    input signed [COEF_W-1:0] b;
    begin
      top_left = (a > 0) | ((a == 0) & (b > 0));
    end
  endfunction

  // stage 1: odd multiples of the coefficients
  wire [ODD_MULTIPLES*EDGE_ODD_W-1:0] a_odd_s1[0:2];
  wire [ODD_MULTIPLES*EDGE_ODD_W-1:0] b_odd_s1[0:2];
  wire [ODD_MULTIPLES*ODD_W-1:0] gx_odd_s1;
  wire [ODD_MULTIPLES*ODD_W-1:0] gy_odd_s1;

  genvar v;
  generate
    for (v = 0; v < 3; v = v + 1) begin : g_edge_odd
      chd_rast_multiples #(
          .WIDTH    (COEF_W),
          .MULTIPLES(ODD_MULTIPLES)
      ) u_a (
          .clk          (clk),
          .en           (en),
          .in_single    (prim_a[v*COEF_W+:COEF_W]),
          .in_triple    (prim_a3[v*COEF3_W+:COEF3_W]),
          .out_multiples(a_odd_s1[v])
      );

      chd_rast_multiples #(
          .WIDTH    (COEF_W),
          .MULTIPLES(ODD_MULTIPLES)
      ) u_b (
          .clk          (clk),
          .en           (en),
          .in_single    (prim_b[v*COEF_W+:COEF_W]),
          .in_triple    (prim_b3[v*COEF3_W+:COEF3_W]),
          .out_multiples(b_odd_s1[v])
      );
    end
  endgenerate

  chd_rast_multiples #(
      .WIDTH    (GX_W),
      .MULTIPLES(ODD_MULTIPLES)
  ) u_gx_odd (
      .clk          (clk),
      .en           (en),
      .in_single    (prim_gx),
      .in_triple    (prim_gx3),
      .out_multiples(gx_odd_s1)
  );

  chd_rast_multiples #(
      .WIDTH    (GX_W),
      .MULTIPLES(ODD_MULTIPLES)
  ) u_gy_odd (
      .clk          (clk),
      .en           (en),
      .in_single    (prim_gy),
      .in_triple    (prim_gy3),
      .out_multiples(gy_odd_s1)
  );

  // stage 1: top-left rule of the edges that give the barycentrics
  reg [1:0] top_left_s1;

  always @(posedge clk) begin
    if (en) begin
      top_left_s1[0] <= top_left(prim_a[0+:COEF_W], prim_b[0+:COEF_W]);
      top_left_s1[1] <= top_left(prim_a[2*COEF_W+:COEF_W], prim_b[2*COEF_W+:COEF_W]);
    end
  end

  // stage 2: each offset is the sum of a shifted x and y multiple
  wire [3*POINTS*SO_W-1:0] so_next;
  wire [ CENTERS*SO_W-1:0] pc_next;
  wire [  POINTS*DO_W-1:0] do_next;
  reg  [3*POINTS*SO_W-1:0] so_s2;
  reg  [ CENTERS*SO_W-1:0] pc_s2;
  reg  [  POINTS*DO_W-1:0] do_s2;
  wire [       POINTS-1:0] do_carry_next;
  reg  [       POINTS-1:0] do_carry_s2;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < POINTS; i = i + 1) begin : g_point_offset
      localparam X_INDEX = odd_index(sample_x(i));
      localparam Y_INDEX = odd_index(sample_y(i));
      localparam X_SHIFT = odd_shift(sample_x(i));
      localparam Y_SHIFT = odd_shift(sample_y(i));

      for (j = 0; j < 3; j = j + 1) begin : g_edge
        wire [EDGE_ODD_W-1:0] x_odd = a_odd_s1[j][X_INDEX*EDGE_ODD_W+:EDGE_ODD_W];
        wire [EDGE_ODD_W-1:0] y_odd = b_odd_s1[j][Y_INDEX*EDGE_ODD_W+:EDGE_ODD_W];
        wire [SO_W-1:0] x_term = {{(SO_W - EDGE_ODD_W) {x_odd[EDGE_ODD_W-1]}}, x_odd} << X_SHIFT;
        wire [SO_W-1:0] y_term = {{(SO_W - EDGE_ODD_W) {y_odd[EDGE_ODD_W-1]}}, y_odd} << Y_SHIFT;
        assign so_next[(j*POINTS+i)*SO_W+:SO_W] = x_term + y_term;
      end

      // depth offsets are in sixteenths of a pixel
      wire [ ODD_W-1:0] gx_point = gx_odd_s1[X_INDEX*ODD_W+:ODD_W];
      wire [ ODD_W-1:0] gy_point = gy_odd_s1[Y_INDEX*ODD_W+:ODD_W];
      wire [  DO_W-1:0] gx_term = {{(DO_W - ODD_W) {gx_point[ODD_W-1]}}, gx_point} << (X_SHIFT - 4);
      wire [  DO_W-1:0] gy_term = {{(DO_W - ODD_W) {gy_point[ODD_W-1]}}, gy_point} << (Y_SHIFT - 4);
      // the halves are summed apart and the low half's carry goes out beside
      // them, because the quad adds the high half a stage later
      wire [DO_LOW_W:0] do_low = {1'b0, gx_term[DO_LOW_W-1:0]} + {1'b0, gy_term[DO_LOW_W-1:0]};
      assign do_next[i*DO_W+:DO_W] = {
        gx_term[DO_W-1:DO_LOW_W] + gy_term[DO_W-1:DO_LOW_W], do_low[DO_LOW_W-1:0]
      };
      assign do_carry_next[i] = do_low[DO_LOW_W];
    end

    // the centre sums are multiples of 128, so the top-left bit is ORed in rather than added
    for (i = 0; i < CENTERS; i = i + 1) begin : g_center_offset
      localparam PIXEL = i % QUAD_PIXELS;
      localparam EDGE = (i < QUAD_PIXELS) ? 0 : 2;
      localparam X_INDEX = odd_index(center_x(PIXEL));
      localparam Y_INDEX = odd_index(center_y(PIXEL));
      localparam X_SHIFT = odd_shift(center_x(PIXEL));
      localparam Y_SHIFT = odd_shift(center_y(PIXEL));

      wire [EDGE_ODD_W-1:0] x_odd = a_odd_s1[EDGE][X_INDEX*EDGE_ODD_W+:EDGE_ODD_W];
      wire [EDGE_ODD_W-1:0] y_odd = b_odd_s1[EDGE][Y_INDEX*EDGE_ODD_W+:EDGE_ODD_W];
      wire [SO_W-1:0] x_term = {{(SO_W - EDGE_ODD_W) {x_odd[EDGE_ODD_W-1]}}, x_odd} << X_SHIFT;
      wire [SO_W-1:0] y_term = {{(SO_W - EDGE_ODD_W) {y_odd[EDGE_ODD_W-1]}}, y_odd} << Y_SHIFT;
      wire [SO_W-1:0] sum = x_term + y_term;
      assign pc_next[i*SO_W+:SO_W] = sum | {{(SO_W - 1) {1'b0}}, ~top_left_s1[EDGE/2]};
    end
  endgenerate

  always @(posedge clk) begin
    if (en) begin
      so_s2 <= so_next;
      pc_s2 <= pc_next;
      do_s2 <= do_next;
      do_carry_s2 <= do_carry_next;
    end
  end

  assign out_so = so_s2;
  assign out_pc = pc_s2;
  assign out_do = do_s2;
  assign out_do_carry = do_carry_s2;

endmodule
