module chd_zs_blend_out (
    clk,
    rst_n,
    ord_ret_valid,
    zs_ret_ready,
    retire_fire,
    in_valid,
    in_coverage,
    in_payload,
    zs_blend_valid,
    blend_ready,
    zs_blend_set,
    zs_blend_quad_x,
    zs_blend_quad_y,
    zs_blend_coverage,
    zs_blend_color,
    zs_blend_state,
    zs_blend_blend_const,
    blend_pop,
    blend_pop_block,
    busy
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BLEND_CONST_W = 64;
  localparam QUEUE_DEPTH = 4;
  localparam LEVEL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam [LEVEL_W-1:0] QUEUE_ROOM = QUEUE_DEPTH;
  localparam RETIRE_PAYLOAD_W = 1 + 2 * QUAD_COORD_W + QUAD_COLOR_W + SR_USED_W + BLEND_CONST_W;
  localparam BLEND_W = 1 + 2 * QUAD_COORD_W + QUAD_COVERAGE_W + QUAD_COLOR_W + SR_USED_W +
      BLEND_CONST_W;

  input wire clk;
  input wire rst_n;

  // retire handshake, with room reserved for every quad in the test pipes
  input wire [LANES-1:0] ord_ret_valid;
  output wire [LANES-1:0] zs_ret_ready;
  output wire [LANES-1:0] retire_fire;

  // retire lanes leaving the test pipes
  input wire [LANES-1:0] in_valid;
  input wire [LANES*QUAD_COVERAGE_W-1:0] in_coverage;
  input wire [LANES*RETIRE_PAYLOAD_W-1:0] in_payload;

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

  output wire [LANES-1:0] blend_pop;
  output wire [LANES*PIXEL_BLOCK_W-1:0] blend_pop_block;
  output wire busy;

  reg  [LANES-1:0] r_s1_valid;
  reg  [LANES-1:0] r_s2_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // room was reserved at the retire input
  wire [LANES-1:0] blend_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_s1_valid <= {LANES{1'b0}};
      r_s2_valid <= {LANES{1'b0}};
    end else begin
      r_s1_valid <= retire_fire;
      r_s2_valid <= r_s1_valid;
    end
  end

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_blend
      wire [LEVEL_W-1:0] level;
      wire [RETIRE_PAYLOAD_W-1:0] payload = in_payload[l*RETIRE_PAYLOAD_W+:RETIRE_PAYLOAD_W];

      assign zs_ret_ready[l] = (level + r_s1_valid[l] + r_s2_valid[l]) < QUEUE_ROOM;
      assign retire_fire[l]  = ord_ret_valid[l] & zs_ret_ready[l];

      chd_fifo #(
          .WIDTH(BLEND_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_blend_queue (
          .clk(clk),
          .rst_n(rst_n),
          .flush(1'b0),
          .push_valid(in_valid[l]),
          .push_ready(blend_push_ready[l]),
          .push_data({
            payload[RETIRE_PAYLOAD_W-1-:1+2*QUAD_COORD_W],
            in_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
            payload[QUAD_COLOR_W+SR_USED_W+BLEND_CONST_W-1:0]
          }),
          .pop_valid(zs_blend_valid[l]),
          .pop_ready(blend_ready[l]),
          .pop_data({
            zs_blend_set[l],
            zs_blend_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W],
            zs_blend_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
            zs_blend_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
            zs_blend_color[l*QUAD_COLOR_W+:QUAD_COLOR_W],
            zs_blend_state[l*SR_USED_W+:SR_USED_W],
            zs_blend_blend_const[l*BLEND_CONST_W+:BLEND_CONST_W]
          }),
          .level(level)
      );

      assign blend_pop[l] = zs_blend_valid[l] & blend_ready[l];
      assign blend_pop_block[l*PIXEL_BLOCK_W+:PIXEL_BLOCK_W] = {
        zs_blend_quad_y[l*QUAD_COORD_W+2+:QUAD_COORD_W-2],
        zs_blend_quad_x[l*QUAD_COORD_W+2+:QUAD_COORD_W-2]
      };
    end
  endgenerate

  assign busy = (|r_s1_valid) | (|r_s2_valid) | (|zs_blend_valid);

endmodule
