module chd_rast_out (
    clk,
    rst_n,
    flush,
    abort,
    quad_valid,
    quad_ready,
    quad_kind,
    quad_lane_valid,
    quad_x,
    quad_y,
    quad_coverage,
    quad_depth,
    quad_bary,
    quad_prim,
    quad_state,
    quad_blend_const,
    quad_late,
    tile_valid,
    tile_pop,
    tile_token,
    tile_rt,
    wb_tile_credit_valid,
    wb_tile_credit_set,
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
    rast_progress,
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

  localparam RT_W = 320;
  localparam TILE_W = 2 * TILE_COORD_W + 1 + 8 + 4;
  localparam LANE_OUT_W = 1 + 2 * QUAD_COORD_W + QUAD_COVERAGE_W + QUAD_DEPTHS_W + QUAD_BARY_W;
  localparam OUT_W = 2 + TILE_W + RT_W + LANES * LANE_OUT_W + PRIM_ID_W + SR_USED_W + 64 + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire abort;

  // beats of the quad stage
  input wire quad_valid;
  output wire quad_ready;
  input wire [1:0] quad_kind;
  input wire [LANES-1:0] quad_lane_valid;
  input wire [LANES*QUAD_COORD_W-1:0] quad_x;
  input wire [LANES*QUAD_COORD_W-1:0] quad_y;
  input wire [LANES*QUAD_COVERAGE_W-1:0] quad_coverage;
  input wire [LANES*QUAD_DEPTHS_W-1:0] quad_depth;
  input wire [LANES*QUAD_BARY_W-1:0] quad_bary;
  input wire [PRIM_ID_W-1:0] quad_prim;
  input wire [SR_USED_W-1:0] quad_state;
  input wire [63:0] quad_blend_const;
  input wire quad_late;

  // head of the tile queue
  input wire tile_valid;
  output wire tile_pop;
  input wire [TILE_W-1:0] tile_token;
  input wire [RT_W-1:0] tile_rt;

  input wire wb_tile_credit_valid;
  input wire wb_tile_credit_set;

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
  output reg rast_progress;
  output wire idle;

  // tile beats take their fields from the tile queue, quad beats from the open tile
  wire quad_tile_beat = (quad_kind != TTOK_PRIM);
  wire slice_ready;

  // a tile may begin in a set only while wb has room for it there
  reg [1:0] credits[0:1];
  wire begin_set = tile_token[12];
  wire begin_beat = quad_valid & (quad_kind == TTOK_TILE_BEGIN);
  wire begin_blocked = begin_beat & (credits[begin_set] == 2'd0);
  // The flush stays off the push, which sets the quad stage's enable. A beat
  // pushed in the flush's first clock is drained with the rest and never sent.
  wire out_push = quad_valid & (~quad_tile_beat | tile_valid) & ~begin_blocked & slice_ready;
  wire begin_push = out_push & begin_beat;

  integer set_index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits[0] <= 2'd2;
      credits[1] <= 2'd2;
    end else if (flush) begin
      credits[0] <= 2'd2;
      credits[1] <= 2'd2;
    end else begin
      for (set_index = 0; set_index < 2; set_index = set_index + 1) begin
        case ({
          begin_push && (begin_set == set_index[0]),
          wb_tile_credit_valid && (wb_tile_credit_set == set_index[0])
        })
          2'b10:   credits[set_index] <= credits[set_index] - 1'b1;
          2'b01:   credits[set_index] <= credits[set_index] + 1'b1;
          default: credits[set_index] <= credits[set_index];
        endcase
      end
    end
  end

  reg [TILE_W-1:0] open_tile;

  assign quad_ready = out_push;
  assign tile_pop   = out_push & quad_tile_beat;

  always @(posedge clk) begin
    if (tile_pop) begin
      open_tile <= tile_token;
    end
  end

  wire [TILE_W-1:0] beat_tile = quad_tile_beat ? tile_token : open_tile;
  wire [LANES*LANE_OUT_W-1:0] beat_lanes;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      assign beat_lanes[l*LANE_OUT_W+:LANE_OUT_W] = {
        quad_lane_valid[l] & ~quad_tile_beat,
        quad_x[l*QUAD_COORD_W+:QUAD_COORD_W],
        quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
        quad_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
        quad_depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W],
        quad_bary[l*QUAD_BARY_W+:QUAD_BARY_W]
      };
    end
  endgenerate

  // output register and spare
  wire out_valid;
  wire [LANES*LANE_OUT_W-1:0] out_lanes;

  chd_skid #(
      .WIDTH(OUT_W),
      .GATE_READY(0)
  ) u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push),
      .in_ready(slice_ready),
      .in_data({
        quad_kind,
        beat_tile,
        tile_rt,
        beat_lanes,
        quad_prim,
        quad_state,
        quad_blend_const,
        quad_late
      }),
      .out_valid(out_valid),
      .out_ready(rast_ready | flush),
      .out_data({
        rast_kind,
        rast_tile_x,
        rast_tile_y,
        rast_set,
        rast_pass,
        rast_first,
        rast_last,
        rast_buffer,
        rast_final_tile,
        rast_rt,
        out_lanes,
        rast_prim,
        rast_state,
        rast_blend_const,
        rast_late
      })
  );

  assign rast_valid = out_valid & ~flush & ~abort;
  assign idle = ~out_valid;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_out_lane
      wire [LANE_OUT_W-1:0] lane = out_lanes[l*LANE_OUT_W+:LANE_OUT_W];
      assign rast_quad_valid[l] = lane[LANE_OUT_W-1];
      assign rast_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W] = lane[LANE_OUT_W-2-:QUAD_COORD_W];
      assign rast_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W] =
          lane[LANE_OUT_W-2-QUAD_COORD_W-:QUAD_COORD_W];
      assign rast_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W] =
          lane[QUAD_DEPTHS_W+QUAD_BARY_W+:QUAD_COVERAGE_W];
      assign rast_depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W] = lane[QUAD_BARY_W+:QUAD_DEPTHS_W];
      assign rast_bary[l*QUAD_BARY_W+:QUAD_BARY_W] = lane[0+:QUAD_BARY_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rast_progress <= 1'b0;
    end else begin
      rast_progress <= rast_valid & rast_ready;
    end
  end

endmodule
