module chd_rast_setup_depth (
    clk,
    rst_n,
    en,
    in_tile_x,
    in_tile_y,
    in_x0,
    in_y0,
    in_z0,
    in_dzdx,
    in_dzdy,
    out_d_tile,
    out_gx,
    out_gx3,
    out_gy,
    out_gy3
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MUL_W = 22;
  localparam GX_W = 41;
  localparam GX3_W = GX_W + 2;
  localparam DEPTH_ACC_W = 54;
  localparam ZT_W = 48;
  localparam ORIGIN_PAD = MUL_W - TILE_COORD_W - TILE_SHIFT - FIX_FRAC;

  input wire clk;
  input wire rst_n;
  input wire en;

  input wire [TILE_COORD_W-1:0] in_tile_x;
  input wire [TILE_COORD_W-1:0] in_tile_y;
  input wire signed [FIX_W-1:0] in_x0;
  input wire signed [FIX_W-1:0] in_y0;
  input wire [DEPTH_W-1:0] in_z0;
  input wire [FP32_W-1:0] in_dzdx;
  input wire [FP32_W-1:0] in_dzdy;

  output wire [DEPTH_ACC_W-1:0] out_d_tile;
  output wire [GX_W-1:0] out_gx;
  output wire [GX3_W-1:0] out_gx3;
  output wire [GX_W-1:0] out_gy;
  output wire [GX3_W-1:0] out_gy3;

  wire signed [MUL_W-1:0] tile_px_s0 = $signed(
      {{ORIGIN_PAD{1'b0}}, in_tile_x, {(TILE_SHIFT + FIX_FRAC) {1'b0}}}
  );
  wire signed [MUL_W-1:0] tile_py_s0 = $signed(
      {{ORIGIN_PAD{1'b0}}, in_tile_y, {(TILE_SHIFT + FIX_FRAC) {1'b0}}}
  );

  wire signed [MUL_W-1:0] dx_s0 = tile_px_s0 - in_x0;
  wire signed [MUL_W-1:0] dy_s0 = tile_py_s0 - in_y0;

  // depth plane: zt = (dzdx * dX + dzdy * dY) + Z0
  wire [FP32_W-1:0] f_dx_s3;
  wire [FP32_W-1:0] f_dy_s3;
  wire [FP32_W-1:0] f_z0_s3;
  wire [FP32_W-1:0] dzdx_s3;
  wire [FP32_W-1:0] dzdy_s3;

  chd_fp_i2f #(
      .IN_W(MUL_W)
  ) u_dx_i2f (
      .clk  (clk),
      .en   (en),
      .value(dx_s0),
      .y    (f_dx_s3)
  );

  chd_fp_i2f #(
      .IN_W(MUL_W)
  ) u_dy_i2f (
      .clk  (clk),
      .en   (en),
      .value(dy_s0),
      .y    (f_dy_s3)
  );

  chd_fp_i2f #(
      .IN_W(DEPTH_W + 1)
  ) u_z0_i2f (
      .clk  (clk),
      .en   (en),
      .value({1'b0, in_z0}),
      .y    (f_z0_s3)
  );

  chd_rast_delay #(
      .WIDTH(2 * FP32_W),
      .DEPTH(FP_I2F_LATENCY)
  ) u_gradient_s3 (
      .clk(clk),
      .en (en),
      .in ({in_dzdx, in_dzdy}),
      .out({dzdx_s3, dzdy_s3})
  );

  wire [FP32_W-1:0] x_term_s6;
  wire [FP32_W-1:0] y_term_s6;

  chd_fp_mul u_x_term (
      .clk(clk),
      .en (en),
      .a  (dzdx_s3),
      .b  (f_dx_s3),
      .y  (x_term_s6)
  );

  chd_fp_mul u_y_term (
      .clk(clk),
      .en (en),
      .a  (dzdy_s3),
      .b  (f_dy_s3),
      .y  (y_term_s6)
  );

  wire [FP32_W-1:0] xy_sum_s10;
  wire [FP32_W-1:0] f_z0_s10;

  chd_fp_add u_xy_sum (
      .clk(clk),
      .en (en),
      .a  (x_term_s6),
      .b  (y_term_s6),
      .y  (xy_sum_s10)
  );

  chd_rast_delay #(
      .WIDTH(FP32_W),
      .DEPTH(FP_MUL_LATENCY + FP_ADD_LATENCY)
  ) u_z0_s10 (
      .clk(clk),
      .en (en),
      .in (f_z0_s3),
      .out(f_z0_s10)
  );

  wire [FP32_W-1:0] zt_s14;

  chd_fp_add u_zt_sum (
      .clk(clk),
      .en (en),
      .a  (xy_sum_s10),
      .b  (f_z0_s10),
      .y  (zt_s14)
  );

  wire [FP32_W-1:0] dzdx_s14;
  wire [FP32_W-1:0] dzdy_s14;

  // the gradients wait for the plane origin in a register file of 32 entries
  chd_rast_delay_ram #(
      .WIDTH(2 * FP32_W),
      .DEPTH(14 - FP_I2F_LATENCY),
      .SLOTS(32)
  ) u_gradient_s14 (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .in ({dzdx_s3, dzdy_s3}),
      .out({dzdx_s14, dzdy_s14})
  );

  // fixed-point plane
  wire [ZT_W-1:0] zt_fix_s16;
  wire [GX_W-1:0] gx_s16;
  wire [GX_W-1:0] gy_s16;
  /* verilator lint_off UNUSEDSIGNAL */
  // saturation is the clamp the plane asks for
  wire zt_range_s16;
  wire gx_range_s16;
  wire gy_range_s16;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fp_f2i #(
      .OUT_W(ZT_W),
      .SCALE(16)
  ) u_zt_f2i (
      .clk         (clk),
      .en          (en),
      .a           (zt_s14),
      .y           (zt_fix_s16),
      .out_of_range(zt_range_s16)
  );

  chd_fp_f2i #(
      .OUT_W(GX_W),
      .SCALE(20)
  ) u_gx_f2i (
      .clk         (clk),
      .en          (en),
      .a           (dzdx_s14),
      .y           (gx_s16),
      .out_of_range(gx_range_s16)
  );

  chd_fp_f2i #(
      .OUT_W(GX_W),
      .SCALE(20)
  ) u_gy_f2i (
      .clk         (clk),
      .en          (en),
      .a           (dzdy_s14),
      .y           (gy_s16),
      .out_of_range(gy_range_s16)
  );

  // stage 17: plane origin with the rounding half and multiples
  localparam signed [DEPTH_ACC_W-1:0] ROUND_HALF = 32768;

  reg signed [DEPTH_ACC_W-1:0] d_tile_s17;
  reg signed [GX_W-1:0] gx_s17;
  reg signed [GX_W-1:0] gy_s17;
  reg signed [GX3_W-1:0] gx3_s17;
  reg signed [GX3_W-1:0] gy3_s17;

  // sign-extended copies
  wire signed [GX3_W-1:0] gx_wide_s16 = {{(GX3_W - GX_W) {gx_s16[GX_W-1]}}, gx_s16};
  wire signed [GX3_W-1:0] gy_wide_s16 = {{(GX3_W - GX_W) {gy_s16[GX_W-1]}}, gy_s16};
  wire signed [DEPTH_ACC_W-1:0] zt_wide_s16 = {
    {(DEPTH_ACC_W - ZT_W) {zt_fix_s16[ZT_W-1]}}, zt_fix_s16
  };

  always @(posedge clk) begin
    if (en) begin
      d_tile_s17 <= zt_wide_s16 + ROUND_HALF;
      gx_s17     <= gx_s16;
      gy_s17     <= gy_s16;
      gx3_s17    <= gx_wide_s16 + (gx_wide_s16 <<< 1);
      gy3_s17    <= gy_wide_s16 + (gy_wide_s16 <<< 1);
    end
  end

  // stage 18: aligned with the edges
  reg [DEPTH_ACC_W-1:0] d_tile_s18;
  reg [GX_W-1:0] gx_s18;
  reg [GX_W-1:0] gy_s18;
  reg [GX3_W-1:0] gx3_s18;
  reg [GX3_W-1:0] gy3_s18;

  always @(posedge clk) begin
    if (en) begin
      d_tile_s18 <= d_tile_s17;
      gx_s18     <= gx_s17;
      gy_s18     <= gy_s17;
      gx3_s18    <= gx3_s17;
      gy3_s18    <= gy3_s17;
    end
  end

  assign out_d_tile = d_tile_s18;
  assign out_gx = gx_s18;
  assign out_gx3 = gx3_s18;
  assign out_gy = gy_s18;
  assign out_gy3 = gy3_s18;

endmodule
