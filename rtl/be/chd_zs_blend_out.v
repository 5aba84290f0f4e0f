module chd_zs_blend_out (
    clk,
    rst_n,
    retire_fire,
    retire_payload,
    room,
    room_next,
    in_valid,
    in_coverage,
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

  input wire clk;
  input wire rst_n;

  // quads entering the retire test pipes, which go only while there is room
  // for every quad in the pipes, now and in the next clock
  input wire [LANES-1:0] retire_fire;
  input wire [LANES*RETIRE_PAYLOAD_W-1:0] retire_payload;
  output wire [LANES-1:0] room;
  output wire [LANES-1:0] room_next;

  // retire lanes leaving the test pipes
  input wire [LANES-1:0] in_valid;
  input wire [LANES*QUAD_COVERAGE_W-1:0] in_coverage;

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
  wire [LANES-1:0] payload_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // room was reserved at the retire input
  wire [LANES-1:0] payload_push_ready;
  wire [LANES-1:0] coverage_push_ready;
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

  // The payload waits in its queue from the retire, beside the test pipes,
  // and leaves with the coverage that the test gives two clocks later. The
  // coverage goes to blend straight from the test pipe when none waits ahead
  // of it, which saves the clock the retire input register costs, and waits
  // in a queue of its own when blend does not take it.
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_blend
      wire [LEVEL_W-1:0] level;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LEVEL_W-1:0] coverage_level;
      /* verilator lint_on UNUSEDSIGNAL */
      wire coverage_queued;
      wire [QUAD_COVERAGE_W-1:0] coverage_head;
      wire [QUAD_COVERAGE_W-1:0] coverage_tested = in_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W];
      wire coverage_push = in_valid[l] & (coverage_queued | ~blend_ready[l]);

      wire [LEVEL_W-1:0] level_next = level + retire_fire[l] - blend_pop[l];

      assign room[l] = level < QUEUE_ROOM;
      assign room_next[l] = level_next < QUEUE_ROOM;

      chd_fifo #(
          .WIDTH(RETIRE_PAYLOAD_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_payload_queue (
          .clk(clk),
          .rst_n(rst_n),
          .flush(1'b0),
          .push_valid(retire_fire[l]),
          .push_ready(payload_push_ready[l]),
          .push_data(retire_payload[l*RETIRE_PAYLOAD_W+:RETIRE_PAYLOAD_W]),
          .pop_valid(payload_valid[l]),
          .pop_ready(blend_pop[l]),
          .pop_data({
            zs_blend_set[l],
            zs_blend_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W],
            zs_blend_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
            zs_blend_color[l*QUAD_COLOR_W+:QUAD_COLOR_W],
            zs_blend_state[l*SR_USED_W+:SR_USED_W],
            zs_blend_blend_const[l*BLEND_CONST_W+:BLEND_CONST_W]
          }),
          .level(level)
      );

      chd_fifo #(
          .WIDTH(QUAD_COVERAGE_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_coverage_queue (
          .clk(clk),
          .rst_n(rst_n),
          .flush(1'b0),
          .push_valid(coverage_push),
          .push_ready(coverage_push_ready[l]),
          .push_data(coverage_tested),
          .pop_valid(coverage_queued),
          .pop_ready(blend_ready[l]),
          .pop_data(coverage_head),
          .level(coverage_level)
      );

      assign zs_blend_valid[l] = coverage_queued | in_valid[l];
      assign zs_blend_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W] =
          coverage_queued ? coverage_head : coverage_tested;

      assign blend_pop[l] = zs_blend_valid[l] & blend_ready[l];
      assign blend_pop_block[l*PIXEL_BLOCK_W+:PIXEL_BLOCK_W] = {
        zs_blend_quad_y[l*QUAD_COORD_W+2+:QUAD_COORD_W-2],
        zs_blend_quad_x[l*QUAD_COORD_W+2+:QUAD_COORD_W-2]
      };
    end
  endgenerate

  assign busy = (|r_s1_valid) | (|r_s2_valid) | (|payload_valid);

endmodule
