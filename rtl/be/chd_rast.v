module chd_rast (
    clk,
    rst_n,
    fe_abort,
    pfetch_tok_valid,
    pfetch_tok_ready,
    pfetch_tok_kind,
    pfetch_tok_prim,
    pfetch_tok_record,
    pfetch_tok_state,
    pfetch_tok_tile_x,
    pfetch_tok_tile_y,
    pfetch_tok_set,
    pfetch_tok_pass,
    pfetch_tok_first,
    pfetch_tok_last,
    pfetch_tok_buffer,
    pfetch_tok_final_tile,
    pfetch_tok_rt,
    rast_valid,
    rast_ready,
    rast_kind,
    rast_set,
    rast_tile_x,
    rast_tile_y,
    rast_pass,
    rast_first,
    rast_last,
    rast_buffer,
    rast_final_tile,
    rast_rt,
    rast_quad_valid,
    rast_quad_x,
    rast_quad_y,
    rast_coverage,
    rast_depth,
    rast_bary,
    rast_prim,
    rast_state,
    rast_blend_const,
    rast_late,
    zs_bound_min,
    zs_bound_max,
    rast_widen_valid,
    rast_widen_set,
    rast_widen_block,
    rast_widen_min,
    rast_widen_max,
    wb_block_ready,
    rast_tile_done_valid,
    rast_tile_done_set,
    wb_tile_credit_valid,
    wb_tile_credit_set,
    rast_quiet,
    rast_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RT_W = 320;
  localparam STATE_W = 192;
  localparam COEF_W = 23;
  localparam COEF3_W = COEF_W + 2;
  localparam EDGE_ACC_W = 46;
  localparam GX_W = 41;
  localparam GX3_W = GX_W + 2;
  localparam DEPTH_ACC_W = 54;
  localparam CLIP_W = TILE_SHIFT;
  localparam BOX_W = 4 * CLIP_W;
  localparam AXIS_W = (PIXEL_BLOCKS_PER_AXIS > 1) ? $clog2(PIXEL_BLOCKS_PER_AXIS) : 1;
  localparam BOUNDS_W = 2 * PIXEL_BLOCKS * DEPTH_W;
  localparam TILE_W = 2 * TILE_COORD_W + 1 + 8 + 4;
  localparam IN_W = 2 + PRIM_ID_W + RECORD_W + STATE_W + TILE_W + RT_W;
  localparam TILE_DEPTH = 8;
  localparam PRIM_DEPTH = 4;
  localparam PRIM_W = 3 * (2 * COEF_W + 2 * COEF3_W) + 2 * (GX_W + GX3_W) + FP32_W + BOX_W +
      2 * CLIP_W + PRIM_ID_W + SR_USED_W + 64 + 1;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // tokens from pfetch
  input wire pfetch_tok_valid;
  output wire pfetch_tok_ready;
  input wire [1:0] pfetch_tok_kind;
  input wire [PRIM_ID_W-1:0] pfetch_tok_prim;
  input wire [RECORD_W-1:0] pfetch_tok_record;
  input wire [STATE_W-1:0] pfetch_tok_state;
  input wire [TILE_COORD_W-1:0] pfetch_tok_tile_x;
  input wire [TILE_COORD_W-1:0] pfetch_tok_tile_y;
  input wire pfetch_tok_set;
  input wire [7:0] pfetch_tok_pass;
  input wire pfetch_tok_first;
  input wire pfetch_tok_last;
  input wire pfetch_tok_buffer;
  input wire pfetch_tok_final_tile;
  input wire [RT_W-1:0] pfetch_tok_rt;

  // beats to zs
  output wire rast_valid;
  input wire rast_ready;
  output wire [1:0] rast_kind;
  output wire rast_set;
  output wire [TILE_COORD_W-1:0] rast_tile_x;
  output wire [TILE_COORD_W-1:0] rast_tile_y;
  output wire [7:0] rast_pass;
  output wire rast_first;
  output wire rast_last;
  output wire rast_buffer;
  output wire rast_final_tile;
  output wire [RT_W-1:0] rast_rt;
  output wire [LANES-1:0] rast_quad_valid;
  output wire [LANES*QUAD_COORD_W-1:0] rast_quad_x;
  output wire [LANES*QUAD_COORD_W-1:0] rast_quad_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] rast_coverage;
  output wire [LANES*QUAD_DEPTHS_W-1:0] rast_depth;
  output wire [LANES*QUAD_BARY_W-1:0] rast_bary;
  output wire [PRIM_ID_W-1:0] rast_prim;
  output wire [SR_USED_W-1:0] rast_state;
  output wire [63:0] rast_blend_const;
  output wire rast_late;

  // block bounds and readiness
  input wire [BOUNDS_W-1:0] zs_bound_min;
  input wire [BOUNDS_W-1:0] zs_bound_max;
  output wire rast_widen_valid;
  output wire rast_widen_set;
  output wire [PIXEL_BLOCK_W-1:0] rast_widen_block;
  output wire [DEPTH_W-1:0] rast_widen_min;
  output wire [DEPTH_W-1:0] rast_widen_max;
  input wire [2*PIXEL_BLOCKS-1:0] wb_block_ready;
  output wire rast_tile_done_valid;
  output wire rast_tile_done_set;
  input wire wb_tile_credit_valid;
  input wire wb_tile_credit_set;

  output wire rast_quiet;
  output wire rast_progress;

  // abort registers
  // The abort is registered where it enters. The stages and queues flush from
  // the clock after that, so rast_abort drives only abort_q and the gates that
  // hold the outputs to zs and wb low in its first clock. Whatever moves
  // inside rast in that clock is flushed with the rest.
  reg rast_abort;
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rast_abort <= 1'b0;
      abort_q    <= 1'b0;
    end else begin
      rast_abort <= fe_abort;
      abort_q    <= rast_abort;
    end
  end

  // token input
  wire in_valid;
  wire [1:0] in_kind;
  wire [PRIM_ID_W-1:0] in_prim;
  wire [RECORD_W-1:0] in_record;
  wire [STATE_W-1:0] in_state;
  wire [TILE_W-1:0] in_tile;
  wire [RT_W-1:0] in_rt;
  wire in_take;

  chd_skid #(
      .WIDTH(IN_W),
      .GATE_READY(0)
  ) u_in_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pfetch_tok_valid),
      .in_ready(pfetch_tok_ready),
      .in_data({
        pfetch_tok_kind,
        pfetch_tok_prim,
        pfetch_tok_record,
        pfetch_tok_state,
        pfetch_tok_tile_x,
        pfetch_tok_tile_y,
        pfetch_tok_set,
        pfetch_tok_pass,
        pfetch_tok_first,
        pfetch_tok_last,
        pfetch_tok_buffer,
        pfetch_tok_final_tile,
        pfetch_tok_rt
      }),
      .out_valid(in_valid),
      .out_ready(in_take | abort_q),
      .out_data({in_kind, in_prim, in_record, in_state, in_tile, in_rt})
  );

  wire in_prim_token = (in_kind == TTOK_PRIM);
  wire [TILE_COORD_W-1:0] in_tile_x = in_tile[TILE_W-1-:TILE_COORD_W];
  wire [TILE_COORD_W-1:0] in_tile_y = in_tile[TILE_W-TILE_COORD_W-1-:TILE_COORD_W];
  wire in_set = in_tile[12];

  // tile tokens wait for their place in the output. Room is taken from the
  // level rather than push_ready, which is gated by the reset.
  wire tile_head_valid;
  wire [TILE_W-1:0] tile_head;
  wire [RT_W-1:0] tile_head_rt;
  wire tile_pop;
  wire [$clog2(TILE_DEPTH):0] tile_level;
  /* verilator lint_off UNUSEDSIGNAL */
  wire tile_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tile_room = (tile_level != TILE_DEPTH[$clog2(TILE_DEPTH):0]);

  wire setup_in_ready;
  wire setup_in_valid = in_valid & ~abort_q & (in_prim_token | tile_room);

  assign in_take = setup_in_valid & setup_in_ready;

  chd_fifo_ram #(
      .WIDTH(TILE_W + RT_W),
      .DEPTH(TILE_DEPTH)
  ) u_tiles (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (abort_q),
      .push_valid(in_take & ~in_prim_token),
      .push_ready(tile_push_ready),
      .push_data ({in_tile, in_rt}),
      .pop_valid (tile_head_valid),
      .pop_ready (tile_pop),
      .pop_data  ({tile_head, tile_head_rt}),
      .level     (tile_level)
  );

  // per-tile edge and depth setup
  wire setup_valid;
  wire setup_ready;
  wire [1:0] setup_kind;
  wire [PRIM_ID_W-1:0] setup_prim;
  wire setup_set;
  wire [SR_USED_W-1:0] setup_state;
  wire [63:0] setup_blend_const;
  wire setup_late;
  wire setup_hiz_enable;
  wire [2:0] setup_hiz_func;
  wire setup_widen_enable;
  wire setup_widen_full;
  wire [3*EDGE_ACC_W-1:0] setup_n_tile;
  wire [3*COEF_W-1:0] setup_a;
  wire [3*COEF3_W-1:0] setup_a3;
  wire [3*COEF_W-1:0] setup_b;
  wire [3*COEF3_W-1:0] setup_b3;
  wire [DEPTH_ACC_W-1:0] setup_d_tile;
  wire [GX_W-1:0] setup_gx;
  wire [GX3_W-1:0] setup_gx3;
  wire [GX_W-1:0] setup_gy;
  wire [GX3_W-1:0] setup_gy3;
  wire [BOX_W-1:0] setup_box;
  wire setup_box_empty;
  wire [2*CLIP_W-1:0] setup_clip;
  wire [FP32_W-1:0] setup_rarea;
  wire setup_idle;

  chd_rast_setup #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_setup (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (abort_q),
      .in_valid        (setup_in_valid),
      .in_ready        (setup_in_ready),
      .in_kind         (in_kind),
      .in_prim         (in_prim),
      .in_record       (in_record),
      .in_state        (in_state),
      .in_tile_x       (in_tile_x),
      .in_tile_y       (in_tile_y),
      .in_set          (in_set),
      .in_rt_size      (in_rt[31:0]),
      .out_valid       (setup_valid),
      .out_ready       (setup_ready),
      .out_kind        (setup_kind),
      .out_prim        (setup_prim),
      .out_set         (setup_set),
      .out_state       (setup_state),
      .out_blend_const (setup_blend_const),
      .out_late        (setup_late),
      .out_hiz_enable  (setup_hiz_enable),
      .out_hiz_func    (setup_hiz_func),
      .out_widen_enable(setup_widen_enable),
      .out_widen_full  (setup_widen_full),
      .out_n_tile      (setup_n_tile),
      .out_a           (setup_a),
      .out_a3          (setup_a3),
      .out_b           (setup_b),
      .out_b3          (setup_b3),
      .out_d_tile      (setup_d_tile),
      .out_gx          (setup_gx),
      .out_gx3         (setup_gx3),
      .out_gy          (setup_gy),
      .out_gy3         (setup_gy3),
      .out_box         (setup_box),
      .out_box_empty   (setup_box_empty),
      .out_clip        (setup_clip),
      .out_rarea       (setup_rarea),
      .idle            (setup_idle)
  );

  // primitive constants for the quad stage, queued as its first block issues
  wire prim_start_valid;
  reg prim_head_valid;
  wire prim_pop;
  wire [3*COEF_W-1:0] prim_a;
  wire [3*COEF3_W-1:0] prim_a3;
  wire [3*COEF_W-1:0] prim_b;
  wire [3*COEF3_W-1:0] prim_b3;
  wire [GX_W-1:0] prim_gx;
  wire [GX3_W-1:0] prim_gx3;
  wire [GX_W-1:0] prim_gy;
  wire [GX3_W-1:0] prim_gy3;
  wire [FP32_W-1:0] prim_rarea;
  wire [BOX_W-1:0] prim_box;
  wire [2*CLIP_W-1:0] prim_clip;
  wire [PRIM_ID_W-1:0] prim_id;
  wire [SR_USED_W-1:0] prim_state;
  wire [63:0] prim_blend_const;
  wire prim_late;
  wire [$clog2(PRIM_DEPTH):0] prim_level;
  /* verilator lint_off UNUSEDSIGNAL */
  wire prim_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // push one clock after the first block issues, because the block test settles
  // the issue late in the clock. The data register copies the setup output every
  // clock, so the late push drives no enable, and the push in flight takes room.
  reg prim_push_q;
  reg [PRIM_W-1:0] prim_data_q;
  wire prim_almost_full = (prim_level == PRIM_DEPTH[$clog2(PRIM_DEPTH):0] - 1'b1);
  wire prim_full = (prim_level == PRIM_DEPTH[$clog2(PRIM_DEPTH):0]);
  wire prim_room = ~prim_full & ~(prim_push_q & prim_almost_full);
  wire prim_push = prim_start_valid & prim_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_push_q <= 1'b0;
    end else if (abort_q) begin
      prim_push_q <= 1'b0;
    end else begin
      prim_push_q <= prim_push;
    end
  end

  always @(posedge clk) begin
    prim_data_q <= {
      setup_a,
      setup_a3,
      setup_b,
      setup_b3,
      setup_gx,
      setup_gx3,
      setup_gy,
      setup_gy3,
      setup_rarea,
      setup_box,
      setup_clip,
      setup_prim,
      setup_state,
      setup_blend_const,
      setup_late
    };
  end

  wire prim_queue_valid;
  wire prim_queue_ready;
  wire [PRIM_W-1:0] prim_queue_data;

  chd_fifo_ram #(
      .WIDTH(PRIM_W),
      .DEPTH(PRIM_DEPTH)
  ) u_prims (
      .clk(clk),
      .rst_n(rst_n),
      .flush(abort_q),
      .push_valid(prim_push_q),
      .push_ready(prim_push_ready),
      .push_data(prim_data_q),
      .pop_valid(prim_queue_valid),
      .pop_ready(prim_queue_ready),
      .pop_data(prim_queue_data),
      .level(prim_level)
  );

  // The quad stage reads the primitive from a register behind the queue,
  // because the macro's late read data leaves too little of the clock for
  // the first adds. The queue's head is taken as the register empties, so
  // primitives still follow each other without a gap.
  reg [PRIM_W-1:0] prim_head;

  assign prim_queue_ready = ~prim_head_valid | prim_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_head_valid <= 1'b0;
    end else if (abort_q) begin
      prim_head_valid <= 1'b0;
    end else if (prim_queue_ready) begin
      prim_head_valid <= prim_queue_valid;
    end
  end

  always @(posedge clk) begin
    if (prim_queue_ready) begin
      prim_head <= prim_queue_data;
    end
  end

  assign {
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
    prim_late
  } = prim_head;

  // ready bits go through one register so that zs bounds are settled when one is seen
  reg [2*PIXEL_BLOCKS-1:0] block_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_ready_q <= {2 * PIXEL_BLOCKS{1'b0}};
    end else begin
      block_ready_q <= wb_block_ready;
    end
  end

  // 8x8 block walk and tests
  wire block_valid;
  wire block_ready;
  wire [1:0] block_kind;
  wire block_last;
  wire block_null;
  wire [AXIS_W-1:0] block_x;
  wire [AXIS_W-1:0] block_y;
  wire block_accept;
  wire [3*EDGE_ACC_W-1:0] block_n;
  wire [DEPTH_ACC_W-1:0] block_d;
  wire block_idle;

  chd_rast_block #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_block (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (abort_q),
      .abort               (rast_abort),
      .in_valid            (setup_valid),
      .in_ready            (setup_ready),
      .in_kind             (setup_kind),
      .in_set              (setup_set),
      .in_hiz_enable       (setup_hiz_enable),
      .in_hiz_func         (setup_hiz_func),
      .in_widen_enable     (setup_widen_enable),
      .in_widen_full       (setup_widen_full),
      .in_n_tile           (setup_n_tile),
      .in_a                (setup_a),
      .in_a3               (setup_a3),
      .in_b                (setup_b),
      .in_b3               (setup_b3),
      .in_d_tile           (setup_d_tile),
      .in_gx               (setup_gx),
      .in_gx3              (setup_gx3),
      .in_gy               (setup_gy),
      .in_gy3              (setup_gy3),
      .in_box              (setup_box),
      .in_box_empty        (setup_box_empty),
      .start_valid         (prim_start_valid),
      .start_ready         (prim_room),
      .block_ready         (block_ready_q),
      .zs_bound_min        (zs_bound_min),
      .zs_bound_max        (zs_bound_max),
      .rast_widen_valid    (rast_widen_valid),
      .rast_widen_set      (rast_widen_set),
      .rast_widen_block    (rast_widen_block),
      .rast_widen_min      (rast_widen_min),
      .rast_widen_max      (rast_widen_max),
      .rast_tile_done_valid(rast_tile_done_valid),
      .rast_tile_done_set  (rast_tile_done_set),
      .out_valid           (block_valid),
      .out_ready           (block_ready),
      .out_kind            (block_kind),
      .out_last            (block_last),
      .out_null            (block_null),
      .out_block_x         (block_x),
      .out_block_y         (block_y),
      .out_accept          (block_accept),
      .out_n               (block_n),
      .out_d               (block_d),
      .idle                (block_idle)
  );

  // quads
  wire quad_valid;
  wire quad_ready;
  wire [1:0] quad_kind;
  wire [LANES-1:0] quad_lane_valid;
  wire [LANES*QUAD_COORD_W-1:0] quad_x;
  wire [LANES*QUAD_COORD_W-1:0] quad_y;
  wire [LANES*QUAD_COVERAGE_W-1:0] quad_coverage;
  wire [LANES*QUAD_DEPTHS_W-1:0] quad_depth;
  wire [LANES*QUAD_BARY_W-1:0] quad_bary;
  wire [PRIM_ID_W-1:0] quad_prim;
  wire [SR_USED_W-1:0] quad_state;
  wire [63:0] quad_blend_const;
  wire quad_late;
  wire quad_idle;

  chd_rast_quad #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_quad (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (abort_q),
      .in_valid        (block_valid),
      .in_ready        (block_ready),
      .in_kind         (block_kind),
      .in_last         (block_last),
      .in_null         (block_null),
      .in_block_x      (block_x),
      .in_block_y      (block_y),
      .in_accept       (block_accept),
      .in_n            (block_n),
      .in_d            (block_d),
      .prim_valid      (prim_head_valid),
      .prim_pop        (prim_pop),
      .prim_a          (prim_a),
      .prim_a3         (prim_a3),
      .prim_b          (prim_b),
      .prim_b3         (prim_b3),
      .prim_gx         (prim_gx),
      .prim_gx3        (prim_gx3),
      .prim_gy         (prim_gy),
      .prim_gy3        (prim_gy3),
      .prim_rarea      (prim_rarea),
      .prim_box        (prim_box),
      .prim_clip       (prim_clip),
      .prim_id         (prim_id),
      .prim_state      (prim_state),
      .prim_blend_const(prim_blend_const),
      .prim_late       (prim_late),
      .out_valid       (quad_valid),
      .out_ready       (quad_ready),
      .out_kind        (quad_kind),
      .out_quad_valid  (quad_lane_valid),
      .out_quad_x      (quad_x),
      .out_quad_y      (quad_y),
      .out_coverage    (quad_coverage),
      .out_depth       (quad_depth),
      .out_bary        (quad_bary),
      .out_prim        (quad_prim),
      .out_state       (quad_state),
      .out_blend_const (quad_blend_const),
      .out_late        (quad_late),
      .idle            (quad_idle)
  );

  // output register, tile fields and wb credits
  wire out_idle;

  chd_rast_out #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (abort_q),
      .abort               (rast_abort),
      .quad_valid          (quad_valid),
      .quad_ready          (quad_ready),
      .quad_kind           (quad_kind),
      .quad_lane_valid     (quad_lane_valid),
      .quad_x              (quad_x),
      .quad_y              (quad_y),
      .quad_coverage       (quad_coverage),
      .quad_depth          (quad_depth),
      .quad_bary           (quad_bary),
      .quad_prim           (quad_prim),
      .quad_state          (quad_state),
      .quad_blend_const    (quad_blend_const),
      .quad_late           (quad_late),
      .tile_valid          (tile_head_valid),
      .tile_pop            (tile_pop),
      .tile_token          (tile_head),
      .tile_rt             (tile_head_rt),
      .wb_tile_credit_valid(wb_tile_credit_valid),
      .wb_tile_credit_set  (wb_tile_credit_set),
      .rast_valid          (rast_valid),
      .rast_ready          (rast_ready),
      .rast_kind           (rast_kind),
      .rast_set            (rast_set),
      .rast_tile_x         (rast_tile_x),
      .rast_tile_y         (rast_tile_y),
      .rast_pass           (rast_pass),
      .rast_first          (rast_first),
      .rast_last           (rast_last),
      .rast_buffer         (rast_buffer),
      .rast_final_tile     (rast_final_tile),
      .rast_rt             (rast_rt),
      .rast_quad_valid     (rast_quad_valid),
      .rast_quad_x         (rast_quad_x),
      .rast_quad_y         (rast_quad_y),
      .rast_coverage       (rast_coverage),
      .rast_depth          (rast_depth),
      .rast_bary           (rast_bary),
      .rast_prim           (rast_prim),
      .rast_state          (rast_state),
      .rast_blend_const    (rast_blend_const),
      .rast_late           (rast_late),
      .rast_progress       (rast_progress),
      .idle                (out_idle)
  );

  assign rast_quiet = ~in_valid & ~tile_head_valid & setup_idle & ~prim_push_q & ~prim_queue_valid &
      ~prim_head_valid &
      block_idle & quad_idle & out_idle;

endmodule
