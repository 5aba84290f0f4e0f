module chd_rast_setup (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_kind,
    in_prim,
    in_record,
    in_state,
    in_tile_x,
    in_tile_y,
    in_set,
    in_rt_size,
    out_valid,
    out_ready,
    out_kind,
    out_prim,
    out_set,
    out_state,
    out_blend_const,
    out_late,
    out_hiz_enable,
    out_hiz_func,
    out_widen_enable,
    out_widen_full,
    out_n_tile,
    out_a,
    out_a3,
    out_b,
    out_b3,
    out_d_tile,
    out_gx,
    out_gx3,
    out_gy,
    out_gy3,
    out_box,
    out_box_empty,
    out_clip,
    out_rarea,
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

  localparam STATE_W = 192;
  localparam COEF_W = 23;
  localparam COEF3_W = COEF_W + 2;
  localparam EDGE_ACC_W = 46;
  localparam GX_W = 41;
  localparam GX3_W = GX_W + 2;
  localparam DEPTH_ACC_W = 54;
  localparam CLIP_W = TILE_SHIFT;
  localparam BOX_W = 4 * CLIP_W;
  localparam RT_SIZE_LSB_H = 16;
  localparam OUT_STAGE = 18;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire in_valid;
  output wire in_ready;
  input wire [1:0] in_kind;
  input wire [PRIM_ID_W-1:0] in_prim;
  input wire [RECORD_W-1:0] in_record;
  input wire [STATE_W-1:0] in_state;
  input wire [TILE_COORD_W-1:0] in_tile_x;
  input wire [TILE_COORD_W-1:0] in_tile_y;
  input wire in_set;
  /* verilator lint_off UNUSEDSIGNAL */
  // render-target word 12: width - 1 and height - 1
  input wire [31:0] in_rt_size;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire out_valid;
  input wire out_ready;
  output wire [1:0] out_kind;
  output wire [PRIM_ID_W-1:0] out_prim;
  output wire out_set;
  output wire [SR_USED_W-1:0] out_state;
  output wire [63:0] out_blend_const;
  output wire out_late;
  output wire out_hiz_enable;
  output wire [2:0] out_hiz_func;
  output wire out_widen_enable;
  output wire out_widen_full;
  output wire [3*EDGE_ACC_W-1:0] out_n_tile;
  output wire [3*COEF_W-1:0] out_a;
  output wire [3*COEF3_W-1:0] out_a3;
  output wire [3*COEF_W-1:0] out_b;
  output wire [3*COEF3_W-1:0] out_b3;
  output wire [DEPTH_ACC_W-1:0] out_d_tile;
  output wire [GX_W-1:0] out_gx;
  output wire [GX3_W-1:0] out_gx3;
  output wire [GX_W-1:0] out_gy;
  output wire [GX3_W-1:0] out_gy3;
  output wire [BOX_W-1:0] out_box;
  output wire out_box_empty;
  output wire [2*CLIP_W-1:0] out_clip;
  output wire [FP32_W-1:0] out_rarea;
  output wire idle;

  // the whole pipeline advances together on a registered ready, so a stall of
  // the block stage reaches its wide enable one clock later, through the spare
  reg [OUT_STAGE:0] valid_s;
  reg out_valid_q;
  reg spare_valid;
  wire en = ~valid_s[OUT_STAGE] | ~spare_valid;
  wire in_fire = in_valid & en;
  wire pipe_fire = valid_s[OUT_STAGE] & ~spare_valid;
  wire out_free = ~out_valid_q | out_ready;

  assign in_ready = en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= {(OUT_STAGE + 1) {1'b0}};
    end else if (flush) begin
      valid_s <= {(OUT_STAGE + 1) {1'b0}};
    end else if (en) begin
      valid_s <= {valid_s[OUT_STAGE-1:0], in_valid};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      spare_valid <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
      spare_valid <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= spare_valid | pipe_fire;
      spare_valid <= 1'b0;
    end else if (pipe_fire) begin
      spare_valid <= 1'b1;
    end
  end

  assign out_valid = out_valid_q;
  assign idle = (valid_s == {(OUT_STAGE + 1) {1'b0}}) & ~out_valid_q & ~spare_valid;

  // stage 0: input register, tile origin held from the begin token
  reg [1:0] kind_s0;
  reg [PRIM_ID_W-1:0] prim_s0;
  reg [RECORD_W-1:0] record_s0;
  reg [STATE_W-1:0] state_s0;
  reg set_s0;
  reg [TILE_COORD_W-1:0] tile_x_s0;
  reg [TILE_COORD_W-1:0] tile_y_s0;
  reg [10:0] width_m1_s0;
  reg [10:0] height_m1_s0;

  wire take_begin = in_fire & (in_kind == TTOK_TILE_BEGIN);

  always @(posedge clk) begin
    if (in_fire) begin
      kind_s0   <= in_kind;
      prim_s0   <= in_prim;
      record_s0 <= in_record;
      state_s0  <= in_state;
    end
    if (take_begin) begin
      set_s0       <= in_set;
      tile_x_s0    <= in_tile_x;
      tile_y_s0    <= in_tile_y;
      width_m1_s0  <= in_rt_size[10:0];
      height_m1_s0 <= in_rt_size[RT_SIZE_LSB_H+:11];
    end
  end

  // stage 18 of the depth plane and the edges
  wire [DEPTH_ACC_W-1:0] d_tile_s18;
  wire [GX_W-1:0] gx_s18;
  wire [GX3_W-1:0] gx3_s18;
  wire [GX_W-1:0] gy_s18;
  wire [GX3_W-1:0] gy3_s18;
  wire [3*EDGE_ACC_W-1:0] n_tile_s18;
  wire [3*COEF_W-1:0] a_s18;
  wire [3*COEF3_W-1:0] a3_s18;
  wire [3*COEF_W-1:0] b_s18;
  wire [3*COEF3_W-1:0] b3_s18;
  wire [BOX_W-1:0] box_s18;
  wire box_empty_s18;
  wire [2*CLIP_W-1:0] clip_s18;

  // depth plane and edges, both ready at stage 18
  chd_rast_setup_depth #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_depth (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_tile_x(tile_x_s0),
      .in_tile_y(tile_y_s0),
      .in_x0(record_s0[REC_X0_LSB+:FIX_W]),
      .in_y0(record_s0[REC_Y0_LSB+:FIX_W]),
      .in_z0(record_s0[REC_Z0_LSB+:DEPTH_W]),
      .in_dzdx(record_s0[REC_DZDX_LSB+:FP32_W]),
      .in_dzdy(record_s0[REC_DZDY_LSB+:FP32_W]),
      .out_d_tile(d_tile_s18),
      .out_gx(gx_s18),
      .out_gx3(gx3_s18),
      .out_gy(gy_s18),
      .out_gy3(gy3_s18)
  );

  chd_rast_setup_edge #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_edge (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_record(record_s0),
      .in_tile_x(tile_x_s0),
      .in_tile_y(tile_y_s0),
      .in_width_m1(width_m1_s0),
      .in_height_m1(height_m1_s0),
      .out_n_tile(n_tile_s18),
      .out_a(a_s18),
      .out_a3(a3_s18),
      .out_b(b_s18),
      .out_b3(b3_s18),
      .out_box(box_s18),
      .out_box_empty(box_empty_s18),
      .out_clip(clip_s18)
  );

  // token fields carried to the output
  localparam CARRY_W = 2 + PRIM_ID_W + 1 + SR_USED_W + 64 + FP32_W + 7;
  wire [1:0] kind_s18;
  wire [PRIM_ID_W-1:0] prim_s18;
  wire set_s18;
  wire [SR_USED_W-1:0] state_s18;
  wire [63:0] blend_const_s18;
  wire [FP32_W-1:0] rarea_s18;
  wire [6:0] flags_s18;

  // hierarchical depth reject and widening rules
  wire depth_test_s0 = state_s0[SR_DEPTH_TEST_EN];
  wire depth_write_s0 = state_s0[SR_DEPTH_WRITE_EN];
  wire shader_depth_s0 = state_s0[SR_SHADER_DEPTH];
  wire stencil_keeps_s0 = ~state_s0[SR_STENCIL_EN] |
      ((state_s0[SR_STENCIL_FAIL_OP_LSB+:3] == SOP_KEEP) &
       (state_s0[SR_DEPTH_FAIL_OP_LSB+:3] == SOP_KEEP));
  wire late_s0 = state_s0[SR_SHADER_DISCARD] | shader_depth_s0;
  wire widen_enable_s0 = depth_test_s0 & depth_write_s0;

  // a late draw shades every covered quad, so none of its blocks may be dropped
  wire hiz_enable_s0 = depth_test_s0 & ~late_s0 & stencil_keeps_s0;

  // the carry waits in a RAM of 32 entries, the depth of the register-file
  // macro, rather than in 18 stages of flip-flops
  chd_rast_delay_ram #(
      .WIDTH(CARRY_W),
      .DEPTH(OUT_STAGE),
      .SLOTS(32)
  ) u_carry (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in({
        kind_s0,
        prim_s0,
        set_s0,
        state_s0[SR_USED_W-1:0],
        state_s0[SR_BLEND_CONST_LSB+:64],
        record_s0[REC_RAREA_LSB+:FP32_W],
        hiz_enable_s0,
        state_s0[SR_DEPTH_FUNC_LSB+:3],
        widen_enable_s0,
        shader_depth_s0,
        late_s0
      }),
      .out({kind_s18, prim_s18, set_s18, state_s18, blend_const_s18, rarea_s18, flags_s18})
  );

  // output register and spare
  localparam OUT_W = 2 + PRIM_ID_W + 1 + SR_USED_W + 64 + FP32_W + 7 + DEPTH_ACC_W + 2 * GX_W +
      2 * GX3_W + 3 * EDGE_ACC_W + 6 * COEF_W + 6 * COEF3_W +
      BOX_W + 1 + 2 * CLIP_W;

  wire [OUT_W-1:0] bundle_s18 = {
    kind_s18,
    prim_s18,
    set_s18,
    state_s18,
    blend_const_s18,
    rarea_s18,
    flags_s18,
    d_tile_s18,
    gx_s18,
    gx3_s18,
    gy_s18,
    gy3_s18,
    n_tile_s18,
    a_s18,
    a3_s18,
    b_s18,
    b3_s18,
    box_s18,
    box_empty_s18,
    clip_s18
  };

  reg [OUT_W-1:0] out_q;
  reg [OUT_W-1:0] spare_q;
  wire [6:0] out_flags;

  always @(posedge clk) begin
    if (out_free && spare_valid) begin
      out_q <= spare_q;
    end else if (out_free && pipe_fire) begin
      out_q <= bundle_s18;
    end
    if (!out_free && pipe_fire) begin
      spare_q <= bundle_s18;
    end
  end

  assign {
    out_kind,
    out_prim,
    out_set,
    out_state,
    out_blend_const,
    out_rarea,
    out_flags,
    out_d_tile,
    out_gx,
    out_gx3,
    out_gy,
    out_gy3,
    out_n_tile,
    out_a,
    out_a3,
    out_b,
    out_b3,
    out_box,
    out_box_empty,
    out_clip
  } = out_q;

  assign out_hiz_enable = out_flags[6];
  assign out_hiz_func = out_flags[5:3];
  assign out_widen_enable = out_flags[2];
  assign out_widen_full = out_flags[2] & out_flags[1];
  assign out_late = out_flags[0];

endmodule
