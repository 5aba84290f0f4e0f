module chd_rast_block (
    clk,
    rst_n,
    flush,
    abort,
    in_valid,
    in_ready,
    in_kind,
    in_set,
    in_hiz_enable,
    in_hiz_func,
    in_widen_enable,
    in_widen_full,
    in_n_tile,
    in_a,
    in_a3,
    in_b,
    in_b3,
    in_d_tile,
    in_gx,
    in_gx3,
    in_gy,
    in_gy3,
    in_box,
    in_box_empty,
    start_valid,
    start_ready,
    block_ready,
    zs_bound_min,
    zs_bound_max,
    rast_widen_valid,
    rast_widen_set,
    rast_widen_block,
    rast_widen_min,
    rast_widen_max,
    rast_tile_done_valid,
    rast_tile_done_set,
    out_valid,
    out_ready,
    out_kind,
    out_last,
    out_null,
    out_block_x,
    out_block_y,
    out_accept,
    out_n,
    out_d,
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
  localparam GX_W = 41;
  localparam GX3_W = GX_W + 2;
  localparam DEPTH_ACC_W = 54;
  localparam ZRISE_W = 50;
  localparam CLIP_W = TILE_SHIFT;
  localparam BOX_W = 4 * CLIP_W;
  localparam AXIS_W = (PIXEL_BLOCKS_PER_AXIS > 1) ? $clog2(PIXEL_BLOCKS_PER_AXIS) : 1;
  localparam BOUNDS_W = 2 * PIXEL_BLOCKS * DEPTH_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire abort;

  // primitive or tile token from setup, held until its last block has issued
  input wire in_valid;
  output wire in_ready;
  input wire [1:0] in_kind;
  input wire in_set;
  input wire in_hiz_enable;
  input wire [2:0] in_hiz_func;
  input wire in_widen_enable;
  input wire in_widen_full;
  input wire [3*EDGE_ACC_W-1:0] in_n_tile;
  input wire [3*COEF_W-1:0] in_a;
  input wire [3*COEF3_W-1:0] in_a3;
  input wire [3*COEF_W-1:0] in_b;
  input wire [3*COEF3_W-1:0] in_b3;
  input wire [DEPTH_ACC_W-1:0] in_d_tile;
  input wire [GX_W-1:0] in_gx;
  input wire [GX3_W-1:0] in_gx3;
  input wire [GX_W-1:0] in_gy;
  input wire [GX3_W-1:0] in_gy3;
  input wire [BOX_W-1:0] in_box;
  input wire in_box_empty;

  // the quad stage's copy of the primitive is queued when its first block issues
  output wire start_valid;
  input wire start_ready;

  input wire [2*PIXEL_BLOCKS-1:0] block_ready;
  input wire [BOUNDS_W-1:0] zs_bound_min;
  input wire [BOUNDS_W-1:0] zs_bound_max;

  output reg rast_widen_valid;
  output reg rast_widen_set;
  output reg [PIXEL_BLOCK_W-1:0] rast_widen_block;
  output reg [DEPTH_W-1:0] rast_widen_min;
  output reg [DEPTH_W-1:0] rast_widen_max;
  output reg rast_tile_done_valid;
  output reg rast_tile_done_set;

  output wire out_valid;
  input wire out_ready;
  output wire [1:0] out_kind;
  output wire out_last;
  output wire out_null;
  output wire [AXIS_W-1:0] out_block_x;
  output wire [AXIS_W-1:0] out_block_y;
  output wire out_accept;
  output wire [3*EDGE_ACC_W-1:0] out_n;
  output wire [DEPTH_ACC_W-1:0] out_d;
  output wire idle;

  // block range of the clipped box
  wire [AXIS_W-1:0] box_bx_lo;
  wire [AXIS_W-1:0] box_bx_hi;
  wire [AXIS_W-1:0] box_by_lo;
  wire [AXIS_W-1:0] box_by_hi;

  generate
    if (PIXEL_BLOCKS_PER_AXIS > 1) begin : g_box
      assign box_bx_lo = in_box[CLIP_W-1-:AXIS_W];
      assign box_bx_hi = in_box[2*CLIP_W-1-:AXIS_W];
      assign box_by_lo = in_box[3*CLIP_W-1-:AXIS_W];
      assign box_by_hi = in_box[4*CLIP_W-1-:AXIS_W];
    end else begin : g_box_single
      assign box_bx_lo = 1'b0;
      assign box_bx_hi = 1'b0;
      assign box_by_lo = 1'b0;
      assign box_by_hi = 1'b0;
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // only the block bits of the box matter here
  wire [BOX_W-1:0] box_unused = in_box;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 0: block iterator
  wire en;
  reg started;
  reg [AXIS_W-1:0] iter_bx;
  reg [AXIS_W-1:0] iter_by;

  wire in_prim = (in_kind == TTOK_PRIM);
  wire null_entry = in_prim & in_box_empty;
  wire [AXIS_W-1:0] cur_bx = started ? iter_bx : box_bx_lo;
  wire [AXIS_W-1:0] cur_by = started ? iter_by : box_by_lo;
  wire row_end = (cur_bx == box_bx_hi);
  wire last_block = ~in_prim | null_entry | (row_end & (cur_by == box_by_hi));
  wire issue = in_valid & en & (~in_prim | started | start_ready);

  assign start_valid = in_valid & en & in_prim & ~started;
  assign in_ready = issue & last_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      iter_bx <= {AXIS_W{1'b0}};
      iter_by <= {AXIS_W{1'b0}};
    end else if (flush) begin
      started <= 1'b0;
      iter_bx <= {AXIS_W{1'b0}};
      iter_by <= {AXIS_W{1'b0}};
    end else if (issue) begin
      started <= ~last_block;
      iter_bx <= row_end ? box_bx_lo : cur_bx + 1'b1;
      iter_by <= row_end ? cur_by + 1'b1 : cur_by;
    end
  end

  // multiples of the steps selected by the block position
  wire [1:0] step_bx;
  wire [1:0] step_by;

  generate
    if (AXIS_W > 1) begin : g_step
      assign step_bx = cur_bx;
      assign step_by = cur_by;
    end else begin : g_step_single
      assign step_bx = {1'b0, cur_bx};
      assign step_by = {1'b0, cur_by};
    end
  endgenerate

  function [EDGE_ACC_W-1:0] edge_step;
    input [1:0] position;
    input signed [COEF_W-1:0] coef;
    input signed [COEF3_W-1:0] coef3;
    reg signed [EDGE_ACC_W-1:0] single;
    reg signed [EDGE_ACC_W-1:0] triple;
    begin
      single = {{(EDGE_ACC_W - COEF_W) {coef[COEF_W-1]}}, coef};
      triple = {{(EDGE_ACC_W - COEF3_W) {coef3[COEF3_W-1]}}, coef3};
      case (position)
        2'd0: edge_step = {EDGE_ACC_W{1'b0}};
        2'd1: edge_step = single <<< 11;
        2'd2: edge_step = single <<< 12;
        default: edge_step = triple <<< 11;
      endcase
    end
  endfunction

  function [DEPTH_ACC_W-1:0] depth_step;
    input [1:0] position;
    input signed [GX_W-1:0] gradient;
    input signed [GX3_W-1:0] gradient3;
    reg signed [DEPTH_ACC_W-1:0] single;
    reg signed [DEPTH_ACC_W-1:0] triple;
    begin
      single = {{(DEPTH_ACC_W - GX_W) {gradient[GX_W-1]}}, gradient};
      triple = {{(DEPTH_ACC_W - GX3_W) {gradient3[GX3_W-1]}}, gradient3};
      case (position)
        2'd0: depth_step = {DEPTH_ACC_W{1'b0}};
        2'd1: depth_step = single <<< 7;
        2'd2: depth_step = single <<< 8;
        default: depth_step = triple <<< 7;
      endcase
    end
  endfunction

  // how far a plane rises or falls across a block, from its two gradients
  function [EDGE_ACC_W-1:0] edge_reach;
    input signed [COEF_W-1:0] a;
    input signed [COEF_W-1:0] b;
    input rising;
    reg signed [EDGE_ACC_W-1:0] a_block;
    reg signed [EDGE_ACC_W-1:0] b_block;
    begin
      a_block = {{(EDGE_ACC_W - COEF_W) {a[COEF_W-1]}}, a} <<< 11;
      b_block = {{(EDGE_ACC_W - COEF_W) {b[COEF_W-1]}}, b} <<< 11;
      edge_reach = (((a > 0) == rising) && (a != 0) ? a_block : {EDGE_ACC_W{1'b0}}) +
          (((b > 0) == rising) && (b != 0) ? b_block : {EDGE_ACC_W{1'b0}});
    end
  endfunction

  function [ZRISE_W-1:0] depth_reach;
    input signed [GX_W-1:0] gx;
    input signed [GX_W-1:0] gy;
    input rising;
    reg signed [ZRISE_W-1:0] x_block;
    reg signed [ZRISE_W-1:0] y_block;
    begin
      x_block = {{(ZRISE_W - GX_W) {gx[GX_W-1]}}, gx} <<< 7;
      y_block = {{(ZRISE_W - GX_W) {gy[GX_W-1]}}, gy} <<< 7;
      depth_reach = ((gx[GX_W-1] != rising) ? x_block : {ZRISE_W{1'b0}}) +
          ((gy[GX_W-1] != rising) ? y_block : {ZRISE_W{1'b0}});
    end
  endfunction

  // stage 1: origin of the block row and the column step
  reg valid_s1;
  reg [1:0] kind_s1;
  reg last_s1;
  reg null_s1;
  reg set_s1;
  reg [AXIS_W-1:0] bx_s1;
  reg [AXIS_W-1:0] by_s1;
  reg hiz_s1;
  reg [2:0] func_s1;
  reg widen_s1;
  reg full_s1;
  reg [3*EDGE_ACC_W-1:0] n_row_s1;
  reg [3*EDGE_ACC_W-1:0] col_s1;
  reg [3*EDGE_ACC_W-1:0] rise_s1;
  reg [3*EDGE_ACC_W-1:0] fall_s1;
  reg [DEPTH_ACC_W-1:0] d_row_s1;
  reg [DEPTH_ACC_W-1:0] d_col_s1;
  reg [ZRISE_W-1:0] zrise_s1;
  reg [ZRISE_W-1:0] zfall_s1;

  integer e;
  always @(posedge clk) begin
    if (en) begin
      kind_s1  <= in_kind;
      last_s1  <= last_block;
      null_s1  <= null_entry;
      set_s1   <= in_set;
      bx_s1    <= cur_bx;
      by_s1    <= cur_by;
      hiz_s1   <= in_hiz_enable;
      func_s1  <= in_hiz_func;
      widen_s1 <= in_widen_enable;
      full_s1  <= in_widen_full;
      for (e = 0; e < 3; e = e + 1) begin
        col_s1[e*EDGE_ACC_W+:EDGE_ACC_W] <= edge_step(
            step_bx, in_a[e*COEF_W+:COEF_W], in_a3[e*COEF3_W+:COEF3_W]
        );
        rise_s1[e*EDGE_ACC_W+:EDGE_ACC_W] <= edge_reach(
            in_a[e*COEF_W+:COEF_W], in_b[e*COEF_W+:COEF_W], 1'b1
        );
        fall_s1[e*EDGE_ACC_W+:EDGE_ACC_W] <= edge_reach(
            in_a[e*COEF_W+:COEF_W], in_b[e*COEF_W+:COEF_W], 1'b0
        );
        n_row_s1[e*EDGE_ACC_W+:EDGE_ACC_W] <= in_n_tile[e*EDGE_ACC_W+:EDGE_ACC_W] + edge_step(
            step_by, in_b[e*COEF_W+:COEF_W], in_b3[e*COEF3_W+:COEF3_W]
        );
      end
      d_row_s1 <= in_d_tile + depth_step(step_by, in_gy, in_gy3);
      d_col_s1 <= depth_step(step_bx, in_gx, in_gx3);
      zrise_s1 <= depth_reach(in_gx, in_gy, 1'b1);
      zfall_s1 <= depth_reach(in_gx, in_gy, 1'b0);
    end
  end

  // stage 2: block origin
  reg valid_s2;
  reg [1:0] kind_s2;
  reg last_s2;
  reg null_s2;
  reg set_s2;
  reg [AXIS_W-1:0] bx_s2;
  reg [AXIS_W-1:0] by_s2;
  reg hiz_s2;
  reg [2:0] func_s2;
  reg widen_s2;
  reg full_s2;
  reg [3*EDGE_ACC_W-1:0] n_s2;
  reg [3*EDGE_ACC_W-1:0] rise_s2;
  reg [3*EDGE_ACC_W-1:0] fall_s2;
  reg [DEPTH_ACC_W-1:0] d_s2;
  reg [ZRISE_W-1:0] zrise_s2;
  reg [ZRISE_W-1:0] zfall_s2;

  integer e_1;
  always @(posedge clk) begin
    if (en) begin
      kind_s2  <= kind_s1;
      last_s2  <= last_s1;
      null_s2  <= null_s1;
      set_s2   <= set_s1;
      bx_s2    <= bx_s1;
      by_s2    <= by_s1;
      hiz_s2   <= hiz_s1;
      func_s2  <= func_s1;
      widen_s2 <= widen_s1;
      full_s2  <= full_s1;
      for (e_1 = 0; e_1 < 3; e_1 = e_1 + 1) begin
        n_s2[e_1*EDGE_ACC_W+:EDGE_ACC_W] <= n_row_s1[e_1*EDGE_ACC_W+:EDGE_ACC_W] +
            col_s1[e_1*EDGE_ACC_W+:EDGE_ACC_W];
      end
      rise_s2  <= rise_s1;
      fall_s2  <= fall_s1;
      d_s2     <= d_row_s1 + d_col_s1;
      zrise_s2 <= zrise_s1;
      zfall_s2 <= zfall_s1;
    end
  end

  // stage 3: extremes over the block
  wire [DEPTH_ACC_W-1:0] zrise_wide_s2 = {
    {(DEPTH_ACC_W - ZRISE_W) {zrise_s2[ZRISE_W-1]}}, zrise_s2
  };
  wire [DEPTH_ACC_W-1:0] zfall_wide_s2 = {
    {(DEPTH_ACC_W - ZRISE_W) {zfall_s2[ZRISE_W-1]}}, zfall_s2
  };

  reg valid_s3;
  reg [1:0] kind_s3;
  reg last_s3;
  reg null_s3;
  reg set_s3;
  reg [AXIS_W-1:0] bx_s3;
  reg [AXIS_W-1:0] by_s3;
  reg hiz_s3;
  reg [2:0] func_s3;
  reg widen_s3;
  reg full_s3;
  reg [3*EDGE_ACC_W-1:0] n_s3;
  reg [3*EDGE_ACC_W-1:0] n_max_s3;
  reg [3*EDGE_ACC_W-1:0] n_min_s3;
  reg [DEPTH_ACC_W-1:0] d_s3;
  reg [DEPTH_ACC_W-1:0] d_max_s3;
  reg [DEPTH_ACC_W-1:0] d_min_s3;

  integer e_2;
  always @(posedge clk) begin
    if (en) begin
      kind_s3  <= kind_s2;
      last_s3  <= last_s2;
      null_s3  <= null_s2;
      set_s3   <= set_s2;
      bx_s3    <= bx_s2;
      by_s3    <= by_s2;
      hiz_s3   <= hiz_s2;
      func_s3  <= func_s2;
      widen_s3 <= widen_s2;
      full_s3  <= full_s2;
      n_s3     <= n_s2;
      for (e_2 = 0; e_2 < 3; e_2 = e_2 + 1) begin
        n_max_s3[e_2*EDGE_ACC_W+:EDGE_ACC_W] <= n_s2[e_2*EDGE_ACC_W+:EDGE_ACC_W] +
            rise_s2[e_2*EDGE_ACC_W+:EDGE_ACC_W];
        n_min_s3[e_2*EDGE_ACC_W+:EDGE_ACC_W] <= n_s2[e_2*EDGE_ACC_W+:EDGE_ACC_W] +
            fall_s2[e_2*EDGE_ACC_W+:EDGE_ACC_W];
      end
      d_s3     <= d_s2;
      d_max_s3 <= d_s2 + zrise_wide_s2;
      d_min_s3 <= d_s2 + zfall_wide_s2;
    end
  end

  // stage 4: edge decisions and the depth range the primitive reaches in the block
  function [DEPTH_W-1:0] depth_clamp;
    input [DEPTH_ACC_W-1:0] value;
    begin
      if (value[DEPTH_ACC_W-1]) depth_clamp = {DEPTH_W{1'b0}};
      else if (value[DEPTH_ACC_W-2:16+DEPTH_W] != 0) depth_clamp = DEPTH_MAX;
      else depth_clamp = value[16+:DEPTH_W];
    end
  endfunction

  reg valid_s4;
  reg [1:0] kind_s4;
  reg last_s4;
  reg null_s4;
  reg set_s4;
  reg [AXIS_W-1:0] bx_s4;
  reg [AXIS_W-1:0] by_s4;
  reg hiz_s4;
  reg [2:0] func_s4;
  reg widen_s4;
  reg full_s4;
  reg outside_s4;
  reg inside_s4;
  reg [3*EDGE_ACC_W-1:0] n_s4;
  reg [DEPTH_ACC_W-1:0] d_s4;
  reg [DEPTH_W-1:0] p_min_s4;
  reg [DEPTH_W-1:0] p_max_s4;

  always @(posedge clk) begin
    if (en) begin
      kind_s4    <= kind_s3;
      last_s4    <= last_s3;
      null_s4    <= null_s3;
      set_s4     <= set_s3;
      bx_s4      <= bx_s3;
      by_s4      <= by_s3;
      hiz_s4     <= hiz_s3;
      func_s4    <= func_s3;
      widen_s4   <= widen_s3;
      full_s4    <= full_s3;
      outside_s4 <= n_max_s3[EDGE_ACC_W-1] | n_max_s3[2*EDGE_ACC_W-1] | n_max_s3[3*EDGE_ACC_W-1];
      inside_s4  <= ~n_min_s3[EDGE_ACC_W-1] & ~n_min_s3[2*EDGE_ACC_W-1] & ~n_min_s3[3*EDGE_ACC_W-1];
      n_s4       <= n_s3;
      d_s4       <= d_s3;
      p_min_s4   <= depth_clamp(d_min_s3);
      p_max_s4   <= depth_clamp(d_max_s3);
    end
  end

  // valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else if (en) begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // block test: wait for the block, then the depth bounds
  wire [PIXEL_BLOCK_W-1:0] block_s3;
  wire [PIXEL_BLOCK_W-1:0] block_s4;

  generate
    if (PIXEL_BLOCKS_PER_AXIS > 1) begin : g_block_index
      assign block_s3 = {by_s3, bx_s3};
      assign block_s4 = {by_s4, bx_s4};
    end else begin : g_block_single
      assign block_s3 = 1'b0;
      assign block_s4 = 1'b0;
    end
  endgenerate

  wire [PIXEL_BLOCK_W:0] slot_s3 = {set_s3, block_s3};
  wire [PIXEL_BLOCK_W:0] slot_s4 = {set_s4, block_s4};

  // The bounds and ready bit of the block that stage 4 holds in the next
  // clock are registered every clock, so the zs bounds reach no compare in
  // the clock they arrive. A block whose bit was still clear then is not
  // depth-tested, because its bounds may predate the clear that came with it.
  reg [DEPTH_W-1:0] bound_min_s4;
  reg [DEPTH_W-1:0] bound_max_s4;
  reg bound_ready_s4;

  always @(posedge clk) begin
    bound_min_s4 <= en ? zs_bound_min[slot_s3*DEPTH_W+:DEPTH_W] :
        zs_bound_min[slot_s4*DEPTH_W+:DEPTH_W];
    bound_max_s4 <= en ? zs_bound_max[slot_s3*DEPTH_W+:DEPTH_W] :
        zs_bound_max[slot_s4*DEPTH_W+:DEPTH_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_ready_s4 <= 1'b0;
    end else begin
      bound_ready_s4 <= en ? block_ready[slot_s3] : block_ready[slot_s4];
    end
  end

  // A widening reaches the registered bounds three clocks after it leaves,
  // so the one in the output register and the two sent before it are still
  // pending. They are kept through a flush, because zs applies them all the same.
  localparam PENDING = 3;

  reg [PENDING-1:1] sent_valid;
  reg [PENDING-1:1] sent_set;
  reg [PENDING*PIXEL_BLOCK_W-1:PIXEL_BLOCK_W] sent_block;
  reg [PENDING*DEPTH_W-1:DEPTH_W] sent_min;
  reg [PENDING*DEPTH_W-1:DEPTH_W] sent_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid <= {(PENDING - 1) {1'b0}};
    end else begin
      sent_valid <= {sent_valid[PENDING-2:1], rast_widen_valid};
    end
  end

  always @(posedge clk) begin
    sent_set   <= {sent_set[PENDING-2:1], rast_widen_set};
    sent_block <= {sent_block[(PENDING-1)*PIXEL_BLOCK_W-1:PIXEL_BLOCK_W], rast_widen_block};
    sent_min   <= {sent_min[(PENDING-1)*DEPTH_W-1:DEPTH_W], rast_widen_min};
    sent_max   <= {sent_max[(PENDING-1)*DEPTH_W-1:DEPTH_W], rast_widen_max};
  end

  wire [PENDING-1:0] pending_valid = {sent_valid, rast_widen_valid};
  wire [PENDING-1:0] pending_set = {sent_set, rast_widen_set};
  wire [PENDING*PIXEL_BLOCK_W-1:0] pending_block = {sent_block, rast_widen_block};
  wire [PENDING*DEPTH_W-1:0] pending_min = {sent_min, rast_widen_min};
  wire [PENDING*DEPTH_W-1:0] pending_max = {sent_max, rast_widen_max};

  // The test is made against the registered bounds and against each pending
  // widening of the block apart, and a function fails only where it fails
  // against all of them. That equals one test against their union and keeps
  // the union's compares out of the path.
  reg [PENDING:0] range_hit;
  reg [PENDING:0] less_fails;
  reg [PENDING:0] lequal_fails;
  reg [PENDING:0] greater_fails;
  reg [PENDING:0] gequal_fails;
  reg [PENDING:0] single_fails;
  reg [DEPTH_W-1:0] range_min;
  reg [DEPTH_W-1:0] range_max;
  integer r;

  always @(*) begin
    for (r = 0; r <= PENDING; r = r + 1) begin
      if (r == 0) begin
        range_hit[r] = 1'b1;
        range_min = bound_min_s4;
        range_max = bound_max_s4;
      end else begin
        range_hit[r] = pending_valid[r-1] & (pending_set[r-1] == set_s4) &
            (pending_block[(r-1)*PIXEL_BLOCK_W+:PIXEL_BLOCK_W] == block_s4);
        range_min = pending_min[(r-1)*DEPTH_W+:DEPTH_W];
        range_max = pending_max[(r-1)*DEPTH_W+:DEPTH_W];
      end
      less_fails[r] = ~range_hit[r] | (p_min_s4 >= range_max);
      lequal_fails[r] = ~range_hit[r] | (p_min_s4 > range_max);
      greater_fails[r] = ~range_hit[r] | (p_max_s4 <= range_min);
      gequal_fails[r] = ~range_hit[r] | (p_max_s4 < range_min);
      single_fails[r] = ~range_hit[r] | ((range_min == p_min_s4) & (range_max == p_min_s4));
    end
  end

  reg depth_fails;
  always @(*) begin
    case (func_s4)
      CMP_NEVER: depth_fails = 1'b1;
      CMP_LESS: depth_fails = &less_fails;
      CMP_EQUAL: depth_fails = (&gequal_fails) | (&lequal_fails);
      CMP_LEQUAL: depth_fails = &lequal_fails;
      CMP_GREATER: depth_fails = &greater_fails;
      CMP_NOTEQUAL: depth_fails = (p_min_s4 == p_max_s4) & (&single_fails);
      CMP_GEQUAL: depth_fails = &gequal_fails;
      default: depth_fails = 1'b0;
    endcase
  end

  wire prim_s4 = (kind_s4 == TTOK_PRIM) & ~null_s4;
  wire tested_s4 = prim_s4 & ~outside_s4;
  wire waiting_s4 = tested_s4 & ~block_ready[slot_s4];
  wire visit_s4 = tested_s4 & ~(hiz_s4 & bound_ready_s4 & depth_fails);
  wire emit_s4 = ~prim_s4 | visit_s4 | last_s4;

  // a block leaves stage 4 whenever the output skid has room, even when the
  // depth test drops it, so the enable of the stages and of the setup output
  // comes from registers alone and the quad stage's ready stops at the skid
  wire out_room;
  wire done_s4 = valid_s4 & ~waiting_s4 & out_room;
  wire emit_fire = done_s4 & emit_s4;

  assign en = ~valid_s4 | done_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rast_widen_valid     <= 1'b0;
      rast_tile_done_valid <= 1'b0;
    end else if (flush) begin
      rast_widen_valid     <= 1'b0;
      rast_tile_done_valid <= 1'b0;
    end else begin
      rast_widen_valid     <= done_s4 & visit_s4 & widen_s4 & ~abort;
      rast_tile_done_valid <= done_s4 & (kind_s4 == TTOK_TILE_END) & ~abort;
    end
  end

  always @(posedge clk) begin
    if (done_s4) begin
      rast_widen_set     <= set_s4;
      rast_widen_block   <= block_s4;
      rast_widen_min     <= full_s4 ? {DEPTH_W{1'b0}} : p_min_s4;
      rast_widen_max     <= full_s4 ? DEPTH_MAX : p_max_s4;
      rast_tile_done_set <= set_s4;
    end
  end

  // output skid
  localparam OUT_W = 2 + 1 + 1 + 2 * AXIS_W + 1 + 3 * EDGE_ACC_W + DEPTH_ACC_W;

  wire skid_valid;

  chd_skid #(
      .WIDTH(OUT_W),
      .GATE_READY(0)
  ) u_out_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(emit_fire & ~flush),
      .in_ready(out_room),
      .in_data({
        kind_s4, last_s4, (kind_s4 == TTOK_PRIM) & ~visit_s4, bx_s4, by_s4, inside_s4, n_s4, d_s4
      }),
      .out_valid(skid_valid),
      .out_ready(out_ready | flush),
      .out_data({out_kind, out_last, out_null, out_block_x, out_block_y, out_accept, out_n, out_d})
  );

  assign out_valid = skid_valid & ~flush;

  assign idle = ~started & ~valid_s1 & ~valid_s2 & ~valid_s3 & ~valid_s4 & ~skid_valid;

endmodule
