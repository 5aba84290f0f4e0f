module chd_setup (
    clk,
    rst_n,
    stok_valid,
    stok_ready,
    stok_data,
    reg_pass_base0,
    reg_pass_base1,
    reg_bin_win_base,
    reg_bin_win_limit,
    setup_grant_valid,
    bin_grant_ready,
    bin_grant_buffer,
    btok_valid,
    btok_ready,
    btok_kind,
    btok_buffer,
    btok_id,
    btok_box,
    btok_rt_max,
    btok_edges,
    btok_number,
    btok_first,
    btok_last,
    btok_prims,
    btok_base,
    btok_rt,
    rec_awvalid,
    rec_awready,
    rec_awid,
    rec_awaddr,
    rec_awlen,
    rec_awsize,
    rec_awburst,
    rec_wvalid,
    rec_wready,
    rec_wdata,
    rec_wstrb,
    rec_wlast,
    rec_bvalid,
    rec_bready,
    rec_bid,
    rec_bresp,
    setup_records_done_valid,
    setup_records_done_buffer,
    setup_fault_valid,
    setup_fault_code,
    setup_fault_pass,
    setup_fault_prim,
    setup_fault_addr,
    setup_fault_ready,
    setup_count_prims,
    setup_count_zero_area,
    setup_count_face,
    setup_count_off_target,
    setup_count_passes,
    setup_current_pass,
    fe_abort,
    setup_quiet,
    setup_progress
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
  localparam DELTA_W = FIX_W + 1;
  localparam DZ_W = DEPTH_W + 1;
  localparam AREA_W = 2 * DELTA_W + 1;
  localparam CROSS_W = 2 * FIX_W + 1;
  localparam DZN_W = DZ_W + DELTA_W + 1;
  localparam XY_W = 6 * FIX_W;
  localparam SOURCE_W = 256;
  localparam STATE_VALUE_W = 32;

  input wire clk;
  input wire rst_n;

  // tokens from clip
  input wire stok_valid;
  output wire stok_ready;
  input wire [STOK_W-1:0] stok_data;

  // registers
  input wire [AXI_ADDR_W-1:0] reg_pass_base0;
  input wire [AXI_ADDR_W-1:0] reg_pass_base1;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_base;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_limit;

  // pass buffer grant
  output wire setup_grant_valid;
  input wire bin_grant_ready;
  input wire bin_grant_buffer;

  // tokens to bin
  output wire btok_valid;
  input wire btok_ready;
  output wire btok_kind;
  output wire btok_buffer;
  output wire [PRIM_ID_W-1:0] btok_id;
  output wire [BOX_W-1:0] btok_box;
  output wire [21:0] btok_rt_max;
  output wire [3*EDGE_W-1:0] btok_edges;
  output wire [7:0] btok_number;
  output wire btok_first;
  output wire btok_last;
  output wire [PRIM_COUNT_W-1:0] btok_prims;
  output wire [AXI_ADDR_W-1:0] btok_base;
  output wire [319:0] btok_rt;

  // record writes
  output wire rec_awvalid;
  input wire rec_awready;
  output wire [AXI_SUB_ID_W-1:0] rec_awid;
  output wire [AXI_ADDR_W-1:0] rec_awaddr;
  output wire [AXI_LEN_W-1:0] rec_awlen;
  output wire [2:0] rec_awsize;
  output wire [1:0] rec_awburst;
  output wire rec_wvalid;
  input wire rec_wready;
  output wire [AXI_DATA_W-1:0] rec_wdata;
  output wire [AXI_STRB_W-1:0] rec_wstrb;
  output wire rec_wlast;
  input wire rec_bvalid;
  output wire rec_bready;
  input wire [AXI_SUB_ID_W-1:0] rec_bid;
  input wire [1:0] rec_bresp;

  // pass records complete
  output wire setup_records_done_valid;
  output wire setup_records_done_buffer;

  // faults
  output wire setup_fault_valid;
  output wire [FAULT_CODE_W-1:0] setup_fault_code;
  output wire [7:0] setup_fault_pass;
  output wire [15:0] setup_fault_prim;
  output wire [AXI_ADDR_W-1:0] setup_fault_addr;
  input wire setup_fault_ready;

  // counters
  output wire setup_count_prims;
  output wire setup_count_zero_area;
  output wire setup_count_face;
  output wire setup_count_off_target;
  output wire setup_count_passes;
  output wire [7:0] setup_current_pass;

  // abort and status
  input wire fe_abort;
  output wire setup_quiet;
  output wire setup_progress;

  // Register values are taken through a register, which keeps the window
  // checks behind them inside the clock. Software writes them only while the
  // block is idle, so the extra clock is never seen.
  reg [AXI_ADDR_W-1:0] pass_base0_q;
  reg [AXI_ADDR_W-1:0] pass_base1_q;
  reg [AXI_ADDR_W-1:0] bin_win_base_q;
  reg [AXI_ADDR_W-1:0] bin_win_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_base0_q    <= {AXI_ADDR_W{1'b0}};
      pass_base1_q    <= {AXI_ADDR_W{1'b0}};
      bin_win_base_q  <= {AXI_ADDR_W{1'b0}};
      bin_win_limit_q <= {AXI_ADDR_W{1'b0}};
    end else begin
      pass_base0_q    <= reg_pass_base0;
      pass_base1_q    <= reg_pass_base1;
      bin_win_base_q  <= reg_bin_win_base;
      bin_win_limit_q <= reg_bin_win_limit;
    end
  end

  // abort, taken through a register so that no output follows the port
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
    end
  end

  // input skid
  wire token_valid;
  wire token_ready;
  wire [STOK_W-1:0] token;

  chd_skid #(
      .WIDTH     (STOK_W),
      .GATE_READY(0)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stok_valid),
      .in_ready (stok_ready),
      .in_data  (stok_data),
      .out_valid(token_valid),
      .out_ready(token_ready),
      .out_data (token)
  );

  // the front pipeline moves as one, gated by the decision stage
  wire front_advance;
  wire decide_consume;
  reg  valid_s1;
  reg  valid_s2;
  reg  valid_s3;
  reg  valid_s4;
  reg  valid_s5;

  assign front_advance = ~valid_s5 | decide_consume;
  assign token_ready   = front_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else if (abort_q) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else if (front_advance) begin
      valid_s1 <= token_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // token fields
  wire [1:0] token_kind = token[STOK_KIND_LSB+:2];
  wire signed [FIX_W-1:0] x0 = token[STOK_V0_LSB+:FIX_W];
  wire signed [FIX_W-1:0] y0 = token[STOK_V0_LSB+FIX_W+:FIX_W];
  wire [DEPTH_W-1:0] z0 = token[STOK_V0_LSB+2*FIX_W+:DEPTH_W];
  wire signed [FIX_W-1:0] x1 = token[STOK_V1_LSB+:FIX_W];
  wire signed [FIX_W-1:0] y1 = token[STOK_V1_LSB+FIX_W+:FIX_W];
  wire [DEPTH_W-1:0] z1 = token[STOK_V1_LSB+2*FIX_W+:DEPTH_W];
  wire signed [FIX_W-1:0] x2 = token[STOK_V2_LSB+:FIX_W];
  wire signed [FIX_W-1:0] y2 = token[STOK_V2_LSB+FIX_W+:FIX_W];
  wire [DEPTH_W-1:0] z2 = token[STOK_V2_LSB+2*FIX_W+:DEPTH_W];

  // stage 1: differences and box
  wire signed [DELTA_W-1:0] x0_wide = {x0[FIX_W-1], x0};
  wire signed [DELTA_W-1:0] y0_wide = {y0[FIX_W-1], y0};
  wire signed [DELTA_W-1:0] x1_wide = {x1[FIX_W-1], x1};
  wire signed [DELTA_W-1:0] y1_wide = {y1[FIX_W-1], y1};
  wire signed [DELTA_W-1:0] x2_wide = {x2[FIX_W-1], x2};
  wire signed [DELTA_W-1:0] y2_wide = {y2[FIX_W-1], y2};

  wire x0_lt_x1 = x0 < x1;
  wire x0_lt_x2 = x0 < x2;
  wire x1_lt_x2 = x1 < x2;
  wire y0_lt_y1 = y0 < y1;
  wire y0_lt_y2 = y0 < y2;
  wire y1_lt_y2 = y1 < y2;
  wire [PIXEL_W-1:0] px0 = x0[FIX_W-1:FIX_FRAC];
  wire [PIXEL_W-1:0] px1 = x1[FIX_W-1:FIX_FRAC];
  wire [PIXEL_W-1:0] px2 = x2[FIX_W-1:FIX_FRAC];
  wire [PIXEL_W-1:0] py0 = y0[FIX_W-1:FIX_FRAC];
  wire [PIXEL_W-1:0] py1 = y1[FIX_W-1:FIX_FRAC];
  wire [PIXEL_W-1:0] py2 = y2[FIX_W-1:FIX_FRAC];
  wire [PIXEL_W-1:0] x_min = (x0_lt_x1 & x0_lt_x2) ? px0 : (x1_lt_x2 ? px1 : px2);
  wire [PIXEL_W-1:0] x_max = (~x0_lt_x1 & ~x0_lt_x2) ? px0 : (x1_lt_x2 ? px2 : px1);
  wire [PIXEL_W-1:0] y_min = (y0_lt_y1 & y0_lt_y2) ? py0 : (y1_lt_y2 ? py1 : py2);
  wire [PIXEL_W-1:0] y_max = (~y0_lt_y1 & ~y0_lt_y2) ? py0 : (y1_lt_y2 ? py2 : py1);

  reg [1:0] kind_s1;
  reg no_cull_s1;
  reg [XY_W-1:0] xy_s1;
  reg [DEPTH_W-1:0] z0_s1;
  reg [DELTA_W-1:0] dx1_s1;
  reg [DELTA_W-1:0] dy1_s1;
  reg [DELTA_W-1:0] dx2_s1;
  reg [DELTA_W-1:0] dy2_s1;
  reg [DELTA_W-1:0] dx12_s1;
  reg [DELTA_W-1:0] dy12_s1;
  reg [DZ_W-1:0] dz1_s1;
  reg [DZ_W-1:0] dz2_s1;
  reg [BOX_W-1:0] box_s1;
  reg [SOURCE_W-1:0] source_s1;

  always @(posedge clk) begin
    if (front_advance) begin
      kind_s1 <= token_kind;
      no_cull_s1 <= token[STOK_NO_CULL];
      xy_s1 <= {y2, x2, y1, x1, y0, x0};
      z0_s1 <= z0;
      dx1_s1 <= x1_wide - x0_wide;
      dy1_s1 <= y1_wide - y0_wide;
      dx2_s1 <= x2_wide - x0_wide;
      dy2_s1 <= y2_wide - y0_wide;
      dx12_s1 <= x2_wide - x1_wide;
      dy12_s1 <= y2_wide - y1_wide;
      dz1_s1 <= {1'b0, z1} - {1'b0, z0};
      dz2_s1 <= {1'b0, z2} - {1'b0, z0};
      box_s1 <= {y_max, x_max, y_min, x_min};
      // state tokens reuse the source field for their word index and value
      if (token_kind == STOK_TRI) begin
        source_s1 <= token[STOK_SOURCE_LSB+:SOURCE_W];
      end else begin
        source_s1 <= {
          {(SOURCE_W - 5 - STATE_VALUE_W) {1'b0}},
          token[STOK_VALUE_LSB+:STATE_VALUE_W],
          token[STOK_INDEX_LSB+:5]
        };
      end
    end
  end

  // stages 2 to 4: exact products
  wire [ AREA_W-1:0] area_s4;
  wire [CROSS_W-1:0] cross01_s4;
  wire [CROSS_W-1:0] cross12_s4;
  wire [CROSS_W-1:0] cross20_s4;
  wire [  DZN_W-1:0] dzx_s4;
  wire [  DZN_W-1:0] dzy_s4;

  chd_setup_cross #(
      .A_W(DELTA_W),
      .B_W(DELTA_W)
  ) u_area (
      .clk(clk),
      .en (front_advance),
      .a1 (dx1_s1),
      .b1 (dy2_s1),
      .a2 (dx2_s1),
      .b2 (dy1_s1),
      .y  (area_s4)
  );

  chd_setup_cross #(
      .A_W(FIX_W),
      .B_W(FIX_W)
  ) u_cross01 (
      .clk(clk),
      .en (front_advance),
      .a1 (xy_s1[0*FIX_W+:FIX_W]),
      .b1 (xy_s1[3*FIX_W+:FIX_W]),
      .a2 (xy_s1[2*FIX_W+:FIX_W]),
      .b2 (xy_s1[1*FIX_W+:FIX_W]),
      .y  (cross01_s4)
  );

  chd_setup_cross #(
      .A_W(FIX_W),
      .B_W(FIX_W)
  ) u_cross12 (
      .clk(clk),
      .en (front_advance),
      .a1 (xy_s1[2*FIX_W+:FIX_W]),
      .b1 (xy_s1[5*FIX_W+:FIX_W]),
      .a2 (xy_s1[4*FIX_W+:FIX_W]),
      .b2 (xy_s1[3*FIX_W+:FIX_W]),
      .y  (cross12_s4)
  );

  chd_setup_cross #(
      .A_W(FIX_W),
      .B_W(FIX_W)
  ) u_cross20 (
      .clk(clk),
      .en (front_advance),
      .a1 (xy_s1[4*FIX_W+:FIX_W]),
      .b1 (xy_s1[1*FIX_W+:FIX_W]),
      .a2 (xy_s1[0*FIX_W+:FIX_W]),
      .b2 (xy_s1[5*FIX_W+:FIX_W]),
      .y  (cross20_s4)
  );

  chd_setup_cross #(
      .A_W(DZ_W),
      .B_W(DELTA_W)
  ) u_dzx (
      .clk(clk),
      .en (front_advance),
      .a1 (dz1_s1),
      .b1 (dy2_s1),
      .a2 (dz2_s1),
      .b2 (dy1_s1),
      .y  (dzx_s4)
  );

  chd_setup_cross #(
      .A_W(DZ_W),
      .B_W(DELTA_W)
  ) u_dzy (
      .clk(clk),
      .en (front_advance),
      .a1 (dz2_s1),
      .b1 (dx1_s1),
      .a2 (dz1_s1),
      .b2 (dx2_s1),
      .y  (dzy_s4)
  );

  // fields riding along with the products
  localparam CARRY_W = 2 + 1 + XY_W + DEPTH_W + 6 * DELTA_W + BOX_W + SOURCE_W;

  reg [CARRY_W-1:0] carry_s2;
  reg [CARRY_W-1:0] carry_s3;
  reg [CARRY_W-1:0] carry_s4;

  always @(posedge clk) begin
    if (front_advance) begin
      carry_s2 <= {
        kind_s1,
        no_cull_s1,
        xy_s1,
        z0_s1,
        dx1_s1,
        dy1_s1,
        dx2_s1,
        dy2_s1,
        dx12_s1,
        dy12_s1,
        box_s1,
        source_s1
      };
      carry_s3 <= carry_s2;
      carry_s4 <= carry_s3;
    end
  end

  wire [1:0] kind_s4;
  wire no_cull_s4;
  wire [XY_W-1:0] xy_s4;
  wire [DEPTH_W-1:0] z0_s4;
  wire [DELTA_W-1:0] dx1_s4;
  wire [DELTA_W-1:0] dy1_s4;
  wire [DELTA_W-1:0] dx2_s4;
  wire [DELTA_W-1:0] dy2_s4;
  wire [DELTA_W-1:0] dx12_s4;
  wire [DELTA_W-1:0] dy12_s4;
  wire [BOX_W-1:0] box_s4;
  wire [SOURCE_W-1:0] source_s4;

  assign {
    kind_s4,
    no_cull_s4,
    xy_s4,
    z0_s4,
    dx1_s4,
    dy1_s4,
    dx2_s4,
    dy2_s4,
    dx12_s4,
    dy12_s4,
    box_s4,
    source_s4
  } = carry_s4;

  // stage 5: sign, zero test and edges normalized to the area sign
  wire negative_s4 = area_s4[AREA_W-1];

  function [EDGE_W-1:0] edge_of;
    input negative;
    input [DELTA_W-1:0] delta_x;
    input [DELTA_W-1:0] delta_y;
    input [CROSS_W-1:0] product;
    reg [EDGE_AB_W-1:0] coef_a;
    reg [EDGE_AB_W-1:0] coef_b;
    reg [ EDGE_C_W-1:0] coef_c;
    begin
      coef_a = negative ? delta_y : -delta_y;
      coef_b = negative ? -delta_x : delta_x;
      coef_c = {product[CROSS_W-1], product};
      if (negative) begin
        coef_c = -coef_c;
      end
      edge_of = {coef_c, coef_b, coef_a};
    end
  endfunction

  reg [1:0] kind_s5;
  reg no_cull_s5;
  reg zero_s5;
  reg negative_s5;
  reg [XY_W-1:0] xy_s5;
  reg [DEPTH_W-1:0] z0_s5;
  reg [BOX_W-1:0] box_s5;
  reg [3*EDGE_W-1:0] edges_s5;
  reg [AREA_W-1:0] area_s5;
  reg [DZN_W-1:0] dzx_s5;
  reg [DZN_W-1:0] dzy_s5;
  reg [SOURCE_W-1:0] source_s5;

  always @(posedge clk) begin
    if (front_advance) begin
      kind_s5 <= kind_s4;
      no_cull_s5 <= no_cull_s4;
      zero_s5 <= (area_s4 == {AREA_W{1'b0}});
      negative_s5 <= negative_s4;
      xy_s5 <= xy_s4;
      z0_s5 <= z0_s4;
      box_s5 <= box_s4;
      edges_s5 <= {
        edge_of(negative_s4, -dx2_s4, -dy2_s4, cross20_s4),
        edge_of(negative_s4, dx12_s4, dy12_s4, cross12_s4),
        edge_of(negative_s4, dx1_s4, dy1_s4, cross01_s4)
      };
      area_s5 <= area_s4;
      dzx_s5 <= dzx_s4;
      dzy_s5 <= dzy_s4;
      source_s5 <= source_s4;
    end
  end

  // decision: ids, state records and passes
  wire record_valid;
  wire record_ready;
  wire record_kind;
  wire record_buffer;
  wire [PRIM_ID_W-1:0] record_id;
  wire record_state_new;
  wire [STATE_INDEX_W-1:0] record_state_index;
  wire [SR_USED_W+63:0] record_state;
  wire decide_fault_valid;
  wire [7:0] decide_fault_pass;
  wire [AXI_ADDR_W-1:0] decide_fault_addr;
  wire [15:0] decide_buffer_pass;
  wire decide_quiet;

  // bin token, sent from a skid so that the decision does not reach the port
  localparam BTOK_W = 1 + 1 + PRIM_ID_W + BOX_W + 22 + 3 * EDGE_W + 8 + 1 + 1 + PRIM_COUNT_W +
      AXI_ADDR_W + 320;

  wire decide_grant_valid;
  wire decide_btok_valid;
  wire decide_btok_ready;
  wire decide_btok_kind;
  wire decide_btok_buffer;
  wire [PRIM_ID_W-1:0] decide_btok_id;
  wire [BOX_W-1:0] decide_btok_box;
  wire [21:0] decide_btok_rt_max;
  wire [3*EDGE_W-1:0] decide_btok_edges;
  wire [7:0] decide_btok_number;
  wire decide_btok_first;
  wire decide_btok_last;
  wire [PRIM_COUNT_W-1:0] decide_btok_prims;
  wire [AXI_ADDR_W-1:0] decide_btok_base;
  wire [319:0] decide_btok_rt;

  chd_setup_decide #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_decide (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fe_abort              (abort_q),
      .reg_pass_base0        (pass_base0_q),
      .reg_pass_base1        (pass_base1_q),
      .reg_bin_win_base      (bin_win_base_q),
      .reg_bin_win_limit     (bin_win_limit_q),
      .token_advance         (front_advance),
      .next_box              (box_s4),
      .token_valid           (valid_s5),
      .token_kind            (kind_s5),
      .token_no_cull         (no_cull_s5),
      .token_zero            (zero_s5),
      .token_negative        (negative_s5),
      .token_box             (box_s5),
      .token_edges           (edges_s5),
      .token_state_index     (source_s5[4:0]),
      .token_state_value     (source_s5[5+:STATE_VALUE_W]),
      .token_consume         (decide_consume),
      .setup_grant_valid     (decide_grant_valid),
      .bin_grant_ready       (bin_grant_ready & ~btok_valid),
      .bin_grant_buffer      (bin_grant_buffer),
      .btok_valid            (decide_btok_valid),
      .btok_ready            (decide_btok_ready),
      .btok_kind             (decide_btok_kind),
      .btok_buffer           (decide_btok_buffer),
      .btok_id               (decide_btok_id),
      .btok_box              (decide_btok_box),
      .btok_rt_max           (decide_btok_rt_max),
      .btok_edges            (decide_btok_edges),
      .btok_number           (decide_btok_number),
      .btok_first            (decide_btok_first),
      .btok_last             (decide_btok_last),
      .btok_prims            (decide_btok_prims),
      .btok_base             (decide_btok_base),
      .btok_rt               (decide_btok_rt),
      .record_valid          (record_valid),
      .record_ready          (record_ready),
      .record_kind           (record_kind),
      .record_buffer         (record_buffer),
      .record_id             (record_id),
      .record_state_new      (record_state_new),
      .record_state_index    (record_state_index),
      .record_state          (record_state),
      .decide_fault_valid    (decide_fault_valid),
      .decide_fault_pass     (decide_fault_pass),
      .decide_fault_addr     (decide_fault_addr),
      .decide_buffer_pass    (decide_buffer_pass),
      .decide_current_pass   (setup_current_pass),
      .setup_count_prims     (setup_count_prims),
      .setup_count_zero_area (setup_count_zero_area),
      .setup_count_face      (setup_count_face),
      .setup_count_off_target(setup_count_off_target),
      .setup_count_passes    (setup_count_passes),
      .decide_quiet          (decide_quiet)
  );

  chd_skid #(
      .WIDTH     (BTOK_W),
      .GATE_READY(0)
  ) u_bin_token (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(decide_btok_valid),
      .in_ready(decide_btok_ready),
      .in_data({
        decide_btok_kind,
        decide_btok_buffer,
        decide_btok_id,
        decide_btok_box,
        decide_btok_rt_max,
        decide_btok_edges,
        decide_btok_number,
        decide_btok_first,
        decide_btok_last,
        decide_btok_prims,
        decide_btok_base,
        decide_btok_rt
      }),
      .out_valid(btok_valid),
      .out_ready(btok_ready),
      .out_data({
        btok_kind,
        btok_buffer,
        btok_id,
        btok_box,
        btok_rt_max,
        btok_edges,
        btok_number,
        btok_first,
        btok_last,
        btok_prims,
        btok_base,
        btok_rt
      })
  );

  // a new pass is asked for only once the skid has passed on the flush of the
  // last one, so bin sees the grant after that flush as before
  assign setup_grant_valid = decide_grant_valid & ~btok_valid;

  // depth plane, reciprocal area and record beats
  wire beat_valid;
  wire beat_ready;
  wire beat_marker;
  wire beat_buffer;
  wire [AXI_ADDR_W-1:0] beat_addr;
  wire [AXI_DATA_W-1:0] beat_data;
  wire record_quiet;

  chd_setup_record #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_record (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_abort      (abort_q),
      .reg_pass_base0(pass_base0_q),
      .reg_pass_base1(pass_base1_q),
      .in_valid      (record_valid),
      .in_ready      (record_ready),
      .in_kind       (record_kind),
      .in_buffer     (record_buffer),
      .in_id         (record_id),
      .in_state_new  (record_state_new),
      .in_state_index(record_state_index),
      .in_state      (record_state),
      .in_area       (area_s5),
      .in_dzx        (dzx_s5),
      .in_dzy        (dzy_s5),
      .in_xy         (xy_s5),
      .in_z0         (z0_s5),
      .in_source     (source_s5),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat_marker   (beat_marker),
      .beat_buffer   (beat_buffer),
      .beat_addr     (beat_addr),
      .beat_data     (beat_data),
      .record_quiet  (record_quiet)
  );

  // record writer
  // a record response is taken only while the fault queue of the responses
  // has room; the block holds bready low for it in the same way
  wire record_bvalid = rec_bvalid & setup_fault_ready;
  wire writer_fault_valid;
  wire [7:0] writer_fault_code;
  wire [AXI_ADDR_W-1:0] writer_fault_addr;
  wire [15:0] writer_fault_prim;
  wire writer_fault_buffer;
  wire writer_quiet;

  chd_setup_writer #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_writer (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_abort           (abort_q),
      .reg_bin_win_base   (bin_win_base_q),
      .reg_bin_win_limit  (bin_win_limit_q),
      .in_valid           (beat_valid),
      .in_ready           (beat_ready),
      .in_marker          (beat_marker),
      .in_buffer          (beat_buffer),
      .in_addr            (beat_addr),
      .in_data            (beat_data),
      .awvalid            (rec_awvalid),
      .awready            (rec_awready),
      .awid               (rec_awid),
      .awaddr             (rec_awaddr),
      .awlen              (rec_awlen),
      .awsize             (rec_awsize),
      .awburst            (rec_awburst),
      .wvalid             (rec_wvalid),
      .wready             (rec_wready),
      .wdata              (rec_wdata),
      .wstrb              (rec_wstrb),
      .wlast              (rec_wlast),
      .bvalid             (record_bvalid),
      .bready             (rec_bready),
      .bid                (rec_bid),
      .bresp              (rec_bresp),
      .done_valid         (setup_records_done_valid),
      .done_buffer        (setup_records_done_buffer),
      .writer_fault_valid (writer_fault_valid),
      .writer_fault_code  (writer_fault_code),
      .writer_fault_addr  (writer_fault_addr),
      .writer_fault_prim  (writer_fault_prim),
      .writer_fault_buffer(writer_fault_buffer),
      .writer_quiet       (writer_quiet)
  );

  // fault report; a writer fault in the cycle of a pass-start fault, and any
  // writer fault behind it, waits in the writer queue
  localparam WRITER_REPORT_W = 8 + AXI_ADDR_W + 16 + 1;

  reg fault_valid_q;
  reg [FAULT_CODE_W-1:0] fault_code_q;
  reg [7:0] fault_pass_q;
  reg [AXI_ADDR_W-1:0] fault_addr_q;
  reg [15:0] fault_prim_q;
  wire writer_queue_valid;
  wire [WRITER_REPORT_W-1:0] writer_queue_head;
  // the queue never fills, so its ready and level are left to the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire writer_queue_ready;
  wire [1:0] writer_queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire writer_queue_push = writer_fault_valid & (decide_fault_valid | writer_queue_valid);
  wire writer_queue_pop = writer_queue_valid & ~decide_fault_valid;
  wire writer_direct = writer_fault_valid & ~decide_fault_valid & ~writer_queue_valid;
  wire [WRITER_REPORT_W-1:0] writer_report = writer_queue_valid ? writer_queue_head : {
    writer_fault_code, writer_fault_addr, writer_fault_prim, writer_fault_buffer
  };
  wire writer_report_buffer = writer_report[0];

  // one pass-start fault per abort blocks the queue for a clock, so two
  // entries always have room
  chd_fifo #(
      .WIDTH(WRITER_REPORT_W),
      .DEPTH(2)
  ) u_writer_reports (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(writer_queue_push),
      .push_ready(writer_queue_ready),
      .push_data ({writer_fault_code, writer_fault_addr, writer_fault_prim, writer_fault_buffer}),
      .pop_valid (writer_queue_valid),
      .pop_ready (writer_queue_pop),
      .pop_data  (writer_queue_head),
      .level     (writer_queue_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      fault_code_q  <= FAULT_NONE;
      fault_pass_q  <= 8'd0;
      fault_addr_q  <= {AXI_ADDR_W{1'b0}};
      fault_prim_q  <= 16'hFFFF;
    end else begin
      fault_valid_q <= decide_fault_valid | writer_queue_pop | writer_direct;
      if (decide_fault_valid) begin
        fault_code_q <= FAULT_BIN_WINDOW;
        fault_pass_q <= decide_fault_pass;
        fault_addr_q <= decide_fault_addr;
        fault_prim_q <= 16'hFFFF;
      end else if (writer_queue_pop || writer_direct) begin
        fault_code_q <= writer_report[WRITER_REPORT_W-1-:8];
        fault_pass_q <= decide_buffer_pass[writer_report_buffer*8+:8];
        fault_addr_q <= writer_report[WRITER_REPORT_W-9-:AXI_ADDR_W];
        fault_prim_q <= writer_report[16:1];
      end
    end
  end

  assign setup_fault_valid = fault_valid_q;
  assign setup_fault_code = fault_code_q;
  assign setup_fault_pass = fault_pass_q;
  assign setup_fault_prim = fault_prim_q;
  assign setup_fault_addr = fault_addr_q;

  // status
  assign setup_quiet = ~btok_valid & ~token_valid & ~valid_s1 & ~valid_s2 & ~valid_s3 & ~valid_s4 & ~valid_s5 &
      decide_quiet & record_quiet & writer_quiet & ~writer_fault_valid & ~writer_queue_valid &
      ~fault_valid_q;

  // progress is registered, so the decision stage's consume does not reach
  // the watchdog in cmd within the same clock
  reg progress_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q <= 1'b0;
    end else begin
      progress_q <= (token_valid & token_ready) | (beat_valid & beat_ready) |
          (record_bvalid & rec_bready);
    end
  end

  assign setup_progress = progress_q;

endmodule
