module chd_zs (
    clk,
    rst_n,
    fe_abort,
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
    zs_ord_valid,
    zs_ord_ready,
    zs_ord_kind,
    zs_ord_set,
    zs_ord_tile_x,
    zs_ord_tile_y,
    zs_ord_pass,
    zs_ord_quad_valid,
    zs_ord_quad_x,
    zs_ord_quad_y,
    zs_ord_coverage,
    zs_ord_depth,
    zs_ord_bary,
    zs_ord_late,
    zs_ord_prim,
    zs_ord_state,
    zs_ord_blend_const,
    ord_ret_valid,
    zs_ret_ready,
    ord_ret_set,
    ord_ret_quad_x,
    ord_ret_quad_y,
    ord_ret_coverage,
    ord_ret_late,
    ord_ret_depth,
    ord_ret_kill,
    ord_ret_shader_depth,
    ord_ret_color,
    ord_ret_state,
    ord_ret_blend_const,
    ord_drop_valid,
    ord_drop_set,
    ord_drop_quad_x,
    ord_drop_quad_y,
    ord_drop_late,
    zs_blend_valid,
    blend_ready,
    zs_blend_set,
    zs_blend_quad_x,
    zs_blend_quad_y,
    zs_blend_coverage,
    zs_blend_color,
    zs_blend_state,
    zs_blend_blend_const,
    wb_zs_rd_valid,
    zs_wb_rd_ready,
    wb_zs_rd_set,
    wb_zs_rd_quad_x,
    wb_zs_rd_quad_y,
    zs_wb_rd_valid,
    zs_wb_rd_data,
    wb_zs_wr_valid,
    zs_wb_wr_ready,
    wb_zs_wr_set,
    wb_zs_wr_quad_x,
    wb_zs_wr_quad_y,
    wb_zs_wr_data,
    wb_zs_wr_mask,
    zs_wb_wr_done,
    wb_zs_clear_valid,
    wb_zs_clear_set,
    wb_zs_clear_block,
    wb_zs_clear_load,
    wb_zs_clear_value,
    zs_tile_valid,
    zs_tile_kind,
    zs_tile_set,
    zs_tile_x,
    zs_tile_y,
    zs_tile_pass,
    zs_tile_first,
    zs_tile_last,
    zs_tile_buffer,
    zs_tile_final,
    zs_tile_rt,
    zs_block_idle,
    zs_quiet,
    zs_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZS_SAMPLE_W = DEPTH_W + STENCIL_W;
  localparam ZS_QUAD_W = QUAD_SAMPLES * ZS_SAMPLE_W;
  localparam ZS_STATE_W = SR_DEPTH_PASS_OP_LSB + 3;
  localparam ZS_ADDR_W = 2 * QUAD_COORD_W - 1;
  localparam BANKS = 2;
  localparam RAMS = 2 * BANKS;
  localparam POS_W = 1 + 2 * QUAD_COORD_W;
  localparam POSITIONS = 2 * TILE_QUADS;
  localparam SET_BLOCKS = 2 * PIXEL_BLOCKS;
  localparam BLEND_CONST_W = 64;
  localparam LATE_COUNT_W = 4;

  // beat and lane layouts
  localparam HEADER_W = 2 + 1 + 2 * TILE_COORD_W + 8 + PRIM_ID_W + SR_USED_W + BLEND_CONST_W;
  localparam RT_STATE_W = 10 * 32;
  localparam LANE_PAYLOAD_W = 1 + 2 * QUAD_COORD_W;
  localparam EARLY_PAYLOAD_W = LANE_PAYLOAD_W + QUAD_BARY_W;
  localparam RETIRE_PAYLOAD_W = 1 + 2 * QUAD_COORD_W + QUAD_COLOR_W + SR_USED_W + BLEND_CONST_W;
  localparam PIPES = 2 * LANES;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // quads and tile tokens from rast
  input wire rast_valid;
  output wire rast_ready;
  input wire [1:0] rast_kind;
  input wire rast_set;
  input wire [TILE_COORD_W-1:0] rast_tile_x;
  input wire [TILE_COORD_W-1:0] rast_tile_y;
  input wire [7:0] rast_pass;
  input wire rast_first;
  input wire rast_last;
  input wire rast_buffer;
  input wire rast_final_tile;
  input wire [RT_STATE_W-1:0] rast_rt;
  input wire [LANES-1:0] rast_quad_valid;
  input wire [LANES*QUAD_COORD_W-1:0] rast_quad_x;
  input wire [LANES*QUAD_COORD_W-1:0] rast_quad_y;
  input wire [LANES*QUAD_COVERAGE_W-1:0] rast_coverage;
  input wire [LANES*QUAD_DEPTHS_W-1:0] rast_depth;
  input wire [LANES*QUAD_BARY_W-1:0] rast_bary;
  input wire [PRIM_ID_W-1:0] rast_prim;
  input wire [SR_USED_W-1:0] rast_state;
  input wire [BLEND_CONST_W-1:0] rast_blend_const;
  input wire rast_late;

  // block depth bounds for the hierarchical reject
  output wire [SET_BLOCKS*DEPTH_W-1:0] zs_bound_min;
  output wire [SET_BLOCKS*DEPTH_W-1:0] zs_bound_max;
  input wire rast_widen_valid;
  input wire rast_widen_set;
  input wire [PIXEL_BLOCK_W-1:0] rast_widen_block;
  input wire [DEPTH_W-1:0] rast_widen_min;
  input wire [DEPTH_W-1:0] rast_widen_max;

  // surviving quads to order
  output wire zs_ord_valid;
  input wire zs_ord_ready;
  output wire [1:0] zs_ord_kind;
  output wire zs_ord_set;
  output wire [TILE_COORD_W-1:0] zs_ord_tile_x;
  output wire [TILE_COORD_W-1:0] zs_ord_tile_y;
  output wire [7:0] zs_ord_pass;
  output wire [LANES-1:0] zs_ord_quad_valid;
  output wire [LANES*QUAD_COORD_W-1:0] zs_ord_quad_x;
  output wire [LANES*QUAD_COORD_W-1:0] zs_ord_quad_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] zs_ord_coverage;
  output wire [LANES*QUAD_DEPTHS_W-1:0] zs_ord_depth;
  output wire [LANES*QUAD_BARY_W-1:0] zs_ord_bary;
  output wire [LANES-1:0] zs_ord_late;
  output wire [PRIM_ID_W-1:0] zs_ord_prim;
  output wire [SR_USED_W-1:0] zs_ord_state;
  output wire [BLEND_CONST_W-1:0] zs_ord_blend_const;

  // retired quads from order, lane b holding quad column parity b
  input wire [LANES-1:0] ord_ret_valid;
  output wire [LANES-1:0] zs_ret_ready;
  input wire [LANES-1:0] ord_ret_set;
  input wire [LANES*QUAD_COORD_W-1:0] ord_ret_quad_x;
  input wire [LANES*QUAD_COORD_W-1:0] ord_ret_quad_y;
  input wire [LANES*QUAD_COVERAGE_W-1:0] ord_ret_coverage;
  input wire [LANES-1:0] ord_ret_late;
  input wire [LANES*QUAD_DEPTHS_W-1:0] ord_ret_depth;
  input wire [LANES*QUAD_PIXELS-1:0] ord_ret_kill;
  input wire [LANES*QUAD_SHADER_DEPTH_W-1:0] ord_ret_shader_depth;
  input wire [LANES*QUAD_COLOR_W-1:0] ord_ret_color;
  input wire [LANES*SR_USED_W-1:0] ord_ret_state;
  input wire [LANES*BLEND_CONST_W-1:0] ord_ret_blend_const;

  // quads order discarded on abort before issue
  input wire [LANES-1:0] ord_drop_valid;
  input wire [LANES-1:0] ord_drop_set;
  input wire [LANES*QUAD_COORD_W-1:0] ord_drop_quad_x;
  input wire [LANES*QUAD_COORD_W-1:0] ord_drop_quad_y;
  input wire [LANES-1:0] ord_drop_late;

  // retired quads to blend
  output wire [LANES-1:0] zs_blend_valid;
  input wire [LANES-1:0] blend_ready;
  output wire [LANES-1:0] zs_blend_set;
  output wire [LANES*QUAD_COORD_W-1:0] zs_blend_quad_x;
  output wire [LANES*QUAD_COORD_W-1:0] zs_blend_quad_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] zs_blend_coverage;
  output wire [LANES*QUAD_COLOR_W-1:0] zs_blend_color;
  output wire [LANES*SR_USED_W-1:0] zs_blend_state;
  output wire [LANES*BLEND_CONST_W-1:0] zs_blend_blend_const;

  // tile store reads and load writes, one port per bank
  input wire [BANKS-1:0] wb_zs_rd_valid;
  output wire [BANKS-1:0] zs_wb_rd_ready;
  input wire [BANKS-1:0] wb_zs_rd_set;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_x;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_y;
  output wire [BANKS-1:0] zs_wb_rd_valid;
  output wire [BANKS*ZS_QUAD_W-1:0] zs_wb_rd_data;
  input wire [BANKS-1:0] wb_zs_wr_valid;
  output wire [BANKS-1:0] zs_wb_wr_ready;
  input wire [BANKS-1:0] wb_zs_wr_set;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_x;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_y;
  input wire [BANKS*ZS_QUAD_W-1:0] wb_zs_wr_data;
  input wire [BANKS*QUAD_SAMPLES-1:0] wb_zs_wr_mask;
  output wire [BANKS-1:0] zs_wb_wr_done;
  input wire wb_zs_clear_valid;
  input wire wb_zs_clear_set;
  input wire [PIXEL_BLOCK_W-1:0] wb_zs_clear_block;
  input wire wb_zs_clear_load;
  input wire [ZS_SAMPLE_W-1:0] wb_zs_clear_value;

  // tile tokens as they enter, and blocks with quads in flight
  output wire zs_tile_valid;
  output wire [1:0] zs_tile_kind;
  output wire zs_tile_set;
  output wire [TILE_COORD_W-1:0] zs_tile_x;
  output wire [TILE_COORD_W-1:0] zs_tile_y;
  output wire [7:0] zs_tile_pass;
  output wire zs_tile_first;
  output wire zs_tile_last;
  output wire zs_tile_buffer;
  output wire zs_tile_final;
  output wire [RT_STATE_W-1:0] zs_tile_rt;
  output wire [SET_BLOCKS-1:0] zs_block_idle;
  output wire zs_quiet;
  output reg zs_progress;

  genvar l;

  // abort, registered where it enters
  reg zs_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zs_abort <= 1'b0;
    end else begin
      zs_abort <= fe_abort;
    end
  end

  // blocks take only some of the coordinate bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [PIXEL_BLOCK_W-1:0] block_of;
    input [QUAD_COORD_W-1:0] quad_x;
    input [QUAD_COORD_W-1:0] quad_y;
    begin
      block_of = {quad_y[QUAD_COORD_W-1:2], quad_x[QUAD_COORD_W-1:2]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // per-position state and the buffers' claims
  wire lookup_load;
  wire [LANES*POS_W-1:0] lookup_pos;
  wire [LANES*LATE_COUNT_W-1:0] e_lane_count;
  wire [POSITIONS-1:0] clear_flag;
  wire [SET_BLOCKS*ZS_SAMPLE_W-1:0] block_clear_value;
  wire [RAMS-1:0] wb_read_claim;

  // stage e, a beat and the late counts at its quad positions
  wire early_room;
  wire early_busy;
  wire early_progress;
  wire e_go;
  wire [HEADER_W-1:0] e_header;
  wire e_set;
  /* verilator lint_off UNUSEDSIGNAL */
  // the test takes the depth and stencil fields only
  wire [SR_USED_W-1:0] e_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES-1:0] e_lane_go;
  wire [LANES-1:0] e_lane_late;
  wire [LANES-1:0] e_lane_test;
  wire [LANES-1:0] e_lane_bank;
  wire [LANES*POS_W-1:0] e_lane_pos;
  wire [LANES*PIXEL_BLOCK_W-1:0] e_lane_block;
  wire [LANES*ZS_ADDR_W-1:0] e_lane_addr;
  wire [LANES*QUAD_COORD_W-1:0] e_quad_x;
  wire [LANES*QUAD_COORD_W-1:0] e_quad_y;
  wire [LANES*QUAD_COVERAGE_W-1:0] e_coverage;
  wire [LANES*QUAD_DEPTHS_W-1:0] e_depth;
  wire [LANES*QUAD_BARY_W-1:0] s2_bary;
  wire [RAMS-1:0] r_ram_use;

  chd_zs_early #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_early (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(zs_abort),
      .rast_valid(rast_valid),
      .rast_ready(rast_ready),
      .rast_kind(rast_kind),
      .rast_set(rast_set),
      .rast_tile_x(rast_tile_x),
      .rast_tile_y(rast_tile_y),
      .rast_pass(rast_pass),
      .rast_first(rast_first),
      .rast_last(rast_last),
      .rast_buffer(rast_buffer),
      .rast_final_tile(rast_final_tile),
      .rast_rt(rast_rt),
      .rast_quad_valid(rast_quad_valid),
      .rast_quad_x(rast_quad_x),
      .rast_quad_y(rast_quad_y),
      .rast_coverage(rast_coverage),
      .rast_depth(rast_depth),
      .rast_bary(rast_bary),
      .rast_prim(rast_prim),
      .rast_state(rast_state),
      .rast_blend_const(rast_blend_const),
      .rast_late(rast_late),
      .lookup_load(lookup_load),
      .lookup_pos(lookup_pos),
      .lane_count(e_lane_count),
      .retire_claim(r_ram_use),
      .wb_read_claim(wb_read_claim),
      .room(early_room),
      .go(e_go),
      .header(e_header),
      .set(e_set),
      .state(e_state),
      .lane_go(e_lane_go),
      .lane_late(e_lane_late),
      .lane_test(e_lane_test),
      .lane_bank(e_lane_bank),
      .lane_pos(e_lane_pos),
      .lane_block(e_lane_block),
      .lane_addr(e_lane_addr),
      .lane_x(e_quad_x),
      .lane_y(e_quad_y),
      .coverage(e_coverage),
      .depth(e_depth),
      .bary_s2(s2_bary),
      .zs_tile_valid(zs_tile_valid),
      .zs_tile_kind(zs_tile_kind),
      .zs_tile_set(zs_tile_set),
      .zs_tile_x(zs_tile_x),
      .zs_tile_y(zs_tile_y),
      .zs_tile_pass(zs_tile_pass),
      .zs_tile_first(zs_tile_first),
      .zs_tile_last(zs_tile_last),
      .zs_tile_buffer(zs_tile_buffer),
      .zs_tile_final(zs_tile_final),
      .zs_tile_rt(zs_tile_rt),
      .busy(early_busy),
      .progress(early_progress)
  );

  // retire stage r and its handshake
  wire [LANES-1:0] r_fire;
  wire [LANES-1:0] r_lane_late;
  wire [LANES-1:0] r_lane_test;
  wire [LANES-1:0] r_lane_set;
  wire [LANES-1:0] r_lane_bank;
  wire [LANES*POS_W-1:0] r_lane_pos;
  wire [LANES*ZS_ADDR_W-1:0] r_lane_addr;
  wire [LANES*QUAD_COVERAGE_W-1:0] r_lane_coverage;
  wire [LANES*QUAD_DEPTHS_W-1:0] r_lane_depth;
  wire [LANES*ZS_STATE_W-1:0] r_lane_state;
  wire [LANES*RETIRE_PAYLOAD_W-1:0] r_payload;
  wire [RAMS-1:0] wb_read_claim_next;
  wire [LANES-1:0] blend_room;
  wire [LANES-1:0] blend_room_next;
  wire [LANES-1:0] r_drop_valid;
  wire [LANES-1:0] r_drop_set;
  wire [LANES*QUAD_COORD_W-1:0] r_drop_x;
  wire [LANES*QUAD_COORD_W-1:0] r_drop_y;
  wire [LANES-1:0] r_drop_late;
  wire retire_busy;

  chd_zs_retire #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .ord_ret_valid(ord_ret_valid),
      .zs_ret_ready(zs_ret_ready),
      .ord_ret_set(ord_ret_set),
      .ord_ret_quad_x(ord_ret_quad_x),
      .ord_ret_quad_y(ord_ret_quad_y),
      .ord_ret_coverage(ord_ret_coverage),
      .ord_ret_late(ord_ret_late),
      .ord_ret_depth(ord_ret_depth),
      .ord_ret_kill(ord_ret_kill),
      .ord_ret_shader_depth(ord_ret_shader_depth),
      .ord_ret_color(ord_ret_color),
      .ord_ret_state(ord_ret_state),
      .ord_ret_blend_const(ord_ret_blend_const),
      .ord_drop_valid(ord_drop_valid),
      .ord_drop_set(ord_drop_set),
      .ord_drop_quad_x(ord_drop_quad_x),
      .ord_drop_quad_y(ord_drop_quad_y),
      .ord_drop_late(ord_drop_late),
      .wb_read_claim(wb_read_claim),
      .wb_read_claim_next(wb_read_claim_next),
      .room(blend_room),
      .room_next(blend_room_next),
      .fire(r_fire),
      .lane_late(r_lane_late),
      .lane_test(r_lane_test),
      .lane_set(r_lane_set),
      .lane_bank(r_lane_bank),
      .lane_pos(r_lane_pos),
      .lane_addr(r_lane_addr),
      .coverage(r_lane_coverage),
      .depth(r_lane_depth),
      .state(r_lane_state),
      .payload(r_payload),
      .ram_use(r_ram_use),
      .drop_valid(r_drop_valid),
      .drop_set(r_drop_set),
      .drop_x(r_drop_x),
      .drop_y(r_drop_y),
      .drop_late(r_drop_late),
      .busy(retire_busy)
  );

  // test pipes: early lanes first, then retire lanes, whose payload goes
  // straight to the blend queues
  wire [PIPES-1:0] p_in_valid;
  wire [PIPES-1:0] p_in_test;
  wire [PIPES-1:0] p_in_set;
  wire [PIPES-1:0] p_in_bank;
  wire [PIPES*ZS_ADDR_W-1:0] p_in_addr;
  wire [PIPES-1:0] p_s1_test;
  wire [PIPES-1:0] p_s1_set;
  wire [PIPES-1:0] p_s1_bank;
  wire [PIPES-1:0] p_s1_write;
  wire [PIPES*ZS_QUAD_W-1:0] p_s1_data;
  wire [PIPES*QUAD_SAMPLES-1:0] p_s1_mask;
  wire [PIPES-1:0] p_out_valid;
  wire [PIPES*QUAD_COVERAGE_W-1:0] p_out_coverage;
  /* verilator lint_off UNUSEDSIGNAL */
  // retire lanes leave their depths behind
  wire [PIPES*QUAD_DEPTHS_W-1:0] p_out_depth;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RAMS*ZS_QUAD_W-1:0] ram_view;
  wire [LANES*EARLY_PAYLOAD_W-1:0] e_out_payload;

  generate
    for (l = 0; l < PIPES; l = l + 1) begin : g_pipe
      localparam RETIRE = (l >= LANES);
      localparam LANE = RETIRE ? l - LANES : l;
      localparam PAYLOAD_W = RETIRE ? 1 : LANE_PAYLOAD_W;
      localparam [0:0] BANK = LANE[0];

      wire [QUAD_COVERAGE_W-1:0] coverage;
      wire [QUAD_DEPTHS_W-1:0] depth;
      wire [ZS_STATE_W-1:0] state;
      wire [PAYLOAD_W-1:0] payload;
      /* verilator lint_off UNUSEDSIGNAL */
      // retiring quads keep their payload in the blend queue instead
      wire [PAYLOAD_W-1:0] out_payload;
      /* verilator lint_on UNUSEDSIGNAL */
      wire s1_bank;

      if (RETIRE) begin : g_retire
        assign p_in_valid[l] = r_fire[LANE];
        assign p_in_test[l] = r_lane_test[LANE];
        assign p_in_set[l] = r_lane_set[LANE];
        assign p_in_bank[l] = r_lane_bank[LANE];
        assign p_in_addr[l*ZS_ADDR_W+:ZS_ADDR_W] = r_lane_addr[LANE*ZS_ADDR_W+:ZS_ADDR_W];
        assign coverage = r_lane_coverage[LANE*QUAD_COVERAGE_W+:QUAD_COVERAGE_W];
        assign depth = r_lane_depth[LANE*QUAD_DEPTHS_W+:QUAD_DEPTHS_W];
        assign state = r_lane_state[LANE*ZS_STATE_W+:ZS_STATE_W];
        assign payload = 1'b0;
      end else begin : g_early
        assign p_in_valid[l] = e_lane_go[LANE];
        assign p_in_test[l] = e_lane_test[LANE];
        assign p_in_set[l] = e_set;
        assign p_in_bank[l] = e_lane_bank[LANE];
        assign p_in_addr[l*ZS_ADDR_W+:ZS_ADDR_W] = e_lane_addr[LANE*ZS_ADDR_W+:ZS_ADDR_W];
        assign coverage = e_coverage[LANE*QUAD_COVERAGE_W+:QUAD_COVERAGE_W];
        assign depth = e_depth[LANE*QUAD_DEPTHS_W+:QUAD_DEPTHS_W];
        assign state = e_state[ZS_STATE_W-1:0];
        assign payload = {
          e_lane_late[LANE],
          e_quad_x[LANE*QUAD_COORD_W+:QUAD_COORD_W],
          e_quad_y[LANE*QUAD_COORD_W+:QUAD_COORD_W]
        };
        assign e_out_payload[LANE*EARLY_PAYLOAD_W+:EARLY_PAYLOAD_W] = {
          out_payload, s2_bary[LANE*QUAD_BARY_W+:QUAD_BARY_W]
        };
      end

      // the bank of a pipe is fixed when there are two lanes
      assign p_s1_bank[l] = (LANES > 1) ? BANK : s1_bank;

      chd_zs_lane #(
          .TILE_SIZE(TILE_SIZE),
          .PASS_PRIMS(PASS_PRIMS),
          .SAMPLES(SAMPLES),
          .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
          .PAYLOAD_W(PAYLOAD_W)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(p_in_valid[l]),
          .in_test(p_in_test[l]),
          .in_set(p_in_set[l]),
          .in_bank(p_in_bank[l]),
          .in_coverage(coverage),
          .in_depth(depth),
          .in_state(state),
          .in_payload(payload),
          .s1_test(p_s1_test[l]),
          .s1_set(p_s1_set[l]),
          .s1_bank(s1_bank),
          .stored(ram_view[{p_s1_set[l], p_s1_bank[l]}*ZS_QUAD_W+:ZS_QUAD_W]),
          .s1_write(p_s1_write[l]),
          .s1_write_data(p_s1_data[l*ZS_QUAD_W+:ZS_QUAD_W]),
          .s1_write_mask(p_s1_mask[l*QUAD_SAMPLES+:QUAD_SAMPLES]),
          .out_valid(p_out_valid[l]),
          .out_coverage(p_out_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W]),
          .out_depth(p_out_depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W]),
          .out_payload(out_payload)
      );
    end
  endgenerate

  // tile buffers and the wb port
  wire wb_idle;
  wire [RAMS-1:0] write_test;
  wire [RAMS*ZS_ADDR_W-1:0] write_addr;

  chd_zs_tiles #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_tiles (
      .clk(clk),
      .rst_n(rst_n),
      .p_in_valid(p_in_valid),
      .p_in_test(p_in_test),
      .p_in_set(p_in_set),
      .p_in_bank(p_in_bank),
      .p_in_addr(p_in_addr),
      .p_s1_test(p_s1_test),
      .p_s1_set(p_s1_set),
      .p_s1_bank(p_s1_bank),
      .p_s1_write(p_s1_write),
      .p_s1_data(p_s1_data),
      .p_s1_mask(p_s1_mask),
      .ram_view(ram_view),
      .wb_read_claim(wb_read_claim),
      .wb_read_claim_next(wb_read_claim_next),
      .write_test(write_test),
      .write_addr(write_addr),
      .clear_flag(clear_flag),
      .block_clear_value(block_clear_value),
      .wb_zs_rd_valid(wb_zs_rd_valid),
      .zs_wb_rd_ready(zs_wb_rd_ready),
      .wb_zs_rd_set(wb_zs_rd_set),
      .wb_zs_rd_quad_x(wb_zs_rd_quad_x),
      .wb_zs_rd_quad_y(wb_zs_rd_quad_y),
      .zs_wb_rd_valid(zs_wb_rd_valid),
      .zs_wb_rd_data(zs_wb_rd_data),
      .wb_zs_wr_valid(wb_zs_wr_valid),
      .zs_wb_wr_ready(zs_wb_wr_ready),
      .wb_zs_wr_set(wb_zs_wr_set),
      .wb_zs_wr_quad_x(wb_zs_wr_quad_x),
      .wb_zs_wr_quad_y(wb_zs_wr_quad_y),
      .wb_zs_wr_data(wb_zs_wr_data),
      .wb_zs_wr_mask(wb_zs_wr_mask),
      .zs_wb_wr_done(zs_wb_wr_done),
      .wb_idle(wb_idle)
  );

  // late counts and clear flags per position
  wire [LANES-1:0] e_late_inc = e_lane_go & e_lane_late;
  wire [LANES-1:0] r_late_dec = r_fire & r_lane_late;

  chd_zs_positions #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_positions (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_load(lookup_load),
      .lookup_pos(lookup_pos),
      .early_pos(e_lane_pos),
      .early_count(e_lane_count),
      .late_inc(e_late_inc),
      .retire_pos(r_lane_pos),
      .late_dec(r_late_dec),
      .drop_valid(r_drop_valid & r_drop_late),
      .drop_set(r_drop_set),
      .drop_quad_x(r_drop_x),
      .drop_quad_y(r_drop_y),
      .wr_valid(write_test),
      .wr_addr(write_addr),
      .clear_valid(wb_zs_clear_valid),
      .clear_set(wb_zs_clear_set),
      .clear_block(wb_zs_clear_block),
      .clear_load(wb_zs_clear_load),
      .clear_flag(clear_flag)
  );

  // per-block bounds, clear values and quads in flight
  wire [LANES-1:0] e_drop;
  wire [LANES-1:0] blend_pop;
  wire [LANES*PIXEL_BLOCK_W-1:0] e_drop_block;
  wire e_drop_set;
  wire [LANES*PIXEL_BLOCK_W-1:0] blend_pop_block;
  wire [LANES*PIXEL_BLOCK_W-1:0] drop_block;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_drop_block
      assign drop_block[l*PIXEL_BLOCK_W+:PIXEL_BLOCK_W] = block_of(
          r_drop_x[l*QUAD_COORD_W+:QUAD_COORD_W], r_drop_y[l*QUAD_COORD_W+:QUAD_COORD_W]
      );
    end
  endgenerate

  chd_zs_blocks #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
      .INC_PORTS(LANES),
      .DEC_PORTS(2 * LANES),
      .LATE_PORTS(LANES)
  ) u_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .widen_valid(rast_widen_valid),
      .widen_set(rast_widen_set),
      .widen_block(rast_widen_block),
      .widen_min(rast_widen_min),
      .widen_max(rast_widen_max),
      .clear_valid(wb_zs_clear_valid),
      .clear_set(wb_zs_clear_set),
      .clear_block(wb_zs_clear_block),
      .clear_load(wb_zs_clear_load),
      .clear_value(wb_zs_clear_value),
      .inc_valid(e_lane_go),
      .inc_set({LANES{e_set}}),
      .inc_block(e_lane_block),
      .dec_valid({r_drop_valid, e_drop}),
      .dec_set({r_drop_set, {LANES{e_drop_set}}}),
      .dec_block({drop_block, e_drop_block}),
      .late_valid(blend_pop),
      .late_set(zs_blend_set),
      .late_block(blend_pop_block),
      .bound_min(zs_bound_min),
      .bound_max(zs_bound_max),
      .block_clear_value(block_clear_value),
      .block_idle(zs_block_idle)
  );

  // early beats to order
  wire order_busy;

  chd_zs_order_out #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_order_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_go(e_go),
      .in_header(e_header),
      .room(early_room),
      .lane_valid(p_out_valid[LANES-1:0]),
      .lane_coverage(p_out_coverage[LANES*QUAD_COVERAGE_W-1:0]),
      .lane_depth(p_out_depth[LANES*QUAD_DEPTHS_W-1:0]),
      .lane_payload(e_out_payload),
      .drop(e_drop),
      .drop_set(e_drop_set),
      .drop_block(e_drop_block),
      .zs_ord_valid(zs_ord_valid),
      .zs_ord_ready(zs_ord_ready),
      .zs_ord_kind(zs_ord_kind),
      .zs_ord_set(zs_ord_set),
      .zs_ord_tile_x(zs_ord_tile_x),
      .zs_ord_tile_y(zs_ord_tile_y),
      .zs_ord_pass(zs_ord_pass),
      .zs_ord_quad_valid(zs_ord_quad_valid),
      .zs_ord_quad_x(zs_ord_quad_x),
      .zs_ord_quad_y(zs_ord_quad_y),
      .zs_ord_coverage(zs_ord_coverage),
      .zs_ord_depth(zs_ord_depth),
      .zs_ord_bary(zs_ord_bary),
      .zs_ord_late(zs_ord_late),
      .zs_ord_prim(zs_ord_prim),
      .zs_ord_state(zs_ord_state),
      .zs_ord_blend_const(zs_ord_blend_const),
      .busy(order_busy)
  );

  // retire lanes to blend
  wire blend_busy;

  chd_zs_blend_out #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_blend_out (
      .clk(clk),
      .rst_n(rst_n),
      .retire_fire(r_fire),
      .retire_payload(r_payload),
      .room(blend_room),
      .room_next(blend_room_next),
      .in_valid(p_out_valid[PIPES-1:LANES]),
      .in_coverage(p_out_coverage[PIPES*QUAD_COVERAGE_W-1:LANES*QUAD_COVERAGE_W]),
      .zs_blend_valid(zs_blend_valid),
      .blend_ready(blend_ready),
      .zs_blend_set(zs_blend_set),
      .zs_blend_quad_x(zs_blend_quad_x),
      .zs_blend_quad_y(zs_blend_quad_y),
      .zs_blend_coverage(zs_blend_coverage),
      .zs_blend_color(zs_blend_color),
      .zs_blend_state(zs_blend_state),
      .zs_blend_blend_const(zs_blend_blend_const),
      .blend_pop(blend_pop),
      .blend_pop_block(blend_pop_block),
      .busy(blend_busy)
  );

  // quiet and progress
  assign zs_quiet = ~early_busy & ~order_busy & ~retire_busy & ~blend_busy & wb_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zs_progress <= 1'b0;
    end else begin
      zs_progress <= early_progress | (|r_fire) | (|blend_pop);
    end
  end

endmodule
