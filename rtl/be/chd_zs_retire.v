module chd_zs_retire (
    clk,
    rst_n,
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
    wb_read_claim,
    wb_read_claim_next,
    room,
    room_next,
    fire,
    lane_late,
    lane_test,
    lane_set,
    lane_bank,
    lane_pos,
    lane_addr,
    coverage,
    depth,
    state,
    payload,
    ram_use,
    drop_valid,
    drop_set,
    drop_x,
    drop_y,
    drop_late,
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

  localparam ZS_ADDR_W = 2 * QUAD_COORD_W - 1;
  localparam ZS_STATE_W = SR_DEPTH_PASS_OP_LSB + 3;
  localparam BANKS = 2;
  localparam RAMS = 2 * BANKS;
  localparam POS_W = 1 + 2 * QUAD_COORD_W;
  localparam BLEND_CONST_W = 64;
  localparam RETIRE_PAYLOAD_W = 1 + 2 * QUAD_COORD_W + QUAD_COLOR_W + SR_USED_W + BLEND_CONST_W;

  input wire clk;
  input wire rst_n;

  // retired quads from order, lane l holding quad column parity l when there
  // are two
  input wire [LANES-1:0] ord_ret_valid;
  output reg [LANES-1:0] zs_ret_ready;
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

  // copy reads that own a tile RAM now and in the next clock, and blend queue
  // room now and in the next clock
  input wire [RAMS-1:0] wb_read_claim;
  input wire [RAMS-1:0] wb_read_claim_next;
  input wire [LANES-1:0] room;
  input wire [LANES-1:0] room_next;

  // quads entering the test pipes
  output wire [LANES-1:0] fire;
  output wire [LANES-1:0] lane_late;
  output wire [LANES-1:0] lane_test;
  output wire [LANES-1:0] lane_set;
  output wire [LANES-1:0] lane_bank;
  output wire [LANES*POS_W-1:0] lane_pos;
  output wire [LANES*ZS_ADDR_W-1:0] lane_addr;
  output wire [LANES*QUAD_COVERAGE_W-1:0] coverage;
  output wire [LANES*QUAD_DEPTHS_W-1:0] depth;
  output wire [LANES*ZS_STATE_W-1:0] state;
  output wire [LANES*RETIRE_PAYLOAD_W-1:0] payload;
  output reg [RAMS-1:0] ram_use;

  // the discards a clock later, for the late and block counts
  output reg [LANES-1:0] drop_valid;
  output reg [LANES-1:0] drop_set;
  output reg [LANES*QUAD_COORD_W-1:0] drop_x;
  output reg [LANES*QUAD_COORD_W-1:0] drop_y;
  output reg [LANES-1:0] drop_late;
  output wire busy;

  reg [LANES-1:0] r_valid;
  integer k;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam [0:0] BANK = l[0];

      wire [QUAD_COORD_W-1:0] port_x = ord_ret_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W];
      wire [QUAD_COORD_W-1:0] port_y = ord_ret_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W];
      wire [SR_USED_W-1:0] port_state = ord_ret_state[l*SR_USED_W+:SR_USED_W];
      wire port_late = ord_ret_late[l];
      wire [QUAD_PIXELS-1:0] kill = ord_ret_kill[l*QUAD_PIXELS+:QUAD_PIXELS];
      wire port_test = port_late & (port_state[SR_DEPTH_TEST_EN] | port_state[SR_STENCIL_EN]);
      reg [QUAD_COVERAGE_W-1:0] kill_mask;
      reg [QUAD_DEPTHS_W-1:0] shader_depth;
      integer p;

      // killed pixels drop all their samples, shader depth covers the pixel
      always @(*) begin
        for (p = 0; p < QUAD_COVERAGE_W; p = p + 1) begin
          kill_mask[p] = kill[p/4];
          shader_depth[p*DEPTH_W+:DEPTH_W] =
              ord_ret_shader_depth[l*QUAD_SHADER_DEPTH_W+(p/4)*DEPTH_W+:DEPTH_W];
        end
      end

      wire [QUAD_COVERAGE_W-1:0] port_coverage = ord_ret_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W];
      wire [QUAD_DEPTHS_W-1:0] port_depth = ord_ret_depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W];

      // stage r, the quad as taken, with the shader's kills and depth applied
      reg r_set;
      reg [QUAD_COORD_W-1:0] r_x;
      reg [QUAD_COORD_W-1:0] r_y;
      reg r_late;
      reg r_test;
      reg [QUAD_COVERAGE_W-1:0] r_coverage;
      reg [QUAD_DEPTHS_W-1:0] r_depth;
      reg [SR_USED_W-1:0] r_state;
      reg [QUAD_COLOR_W-1:0] r_color;
      reg [BLEND_CONST_W-1:0] r_blend_const;

      wire take = ord_ret_valid[l] & zs_ret_ready[l];

      always @(posedge clk) begin
        if (take) begin
          r_set <= ord_ret_set[l];
          r_x <= port_x;
          r_y <= port_y;
          r_late <= port_late;
          r_test <= port_test;
          r_coverage <= (port_late & port_state[SR_SHADER_DISCARD]) ?
              port_coverage & ~kill_mask : port_coverage;
          r_depth <= (port_late & port_state[SR_SHADER_DEPTH]) ? shader_depth : port_depth;
          r_state <= port_state;
          r_color <= ord_ret_color[l*QUAD_COLOR_W+:QUAD_COLOR_W];
          r_blend_const <= ord_ret_blend_const[l*BLEND_CONST_W+:BLEND_CONST_W];
        end
      end

      // a late test waits while a copy read owns its tile RAM
      wire r_bank = (LANES > 1) ? BANK : r_x[0];
      wire hold = r_test & wb_read_claim[{r_set, r_bank}];

      assign fire[l] = r_valid[l] & room[l] & ~hold;

      // The ready is set only when stage r will be empty in the next clock or
      // will pass its quad on then, so a quad taken never lands on one that
      // waits. The copy reads and queue room of that clock are known now.
      wire next_valid = take | (r_valid[l] & ~fire[l]);
      wire next_test = take ? port_test : r_test;
      wire next_set = take ? ord_ret_set[l] : r_set;
      wire next_bank = (LANES > 1) ? BANK : (take ? port_x[0] : r_x[0]);
      wire next_hold = next_test & wb_read_claim_next[{next_set, next_bank}];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          r_valid[l] <= 1'b0;
          zs_ret_ready[l] <= 1'b0;
        end else begin
          r_valid[l] <= next_valid;
          zs_ret_ready[l] <= ~next_valid | (room_next[l] & ~next_hold);
        end
      end

      assign lane_late[l] = r_late;
      assign lane_test[l] = fire[l] & r_test;
      assign lane_set[l] = r_set;
      assign lane_bank[l] = r_bank;
      assign lane_pos[l*POS_W+:POS_W] = {r_set, r_y, r_x};
      assign lane_addr[l*ZS_ADDR_W+:ZS_ADDR_W] = {r_y, r_x[QUAD_COORD_W-1:1]};
      assign coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W] = r_coverage;
      assign depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W] = r_depth;
      assign state[l*ZS_STATE_W+:ZS_STATE_W] = r_state[ZS_STATE_W-1:0];
      assign payload[l*RETIRE_PAYLOAD_W+:RETIRE_PAYLOAD_W] = {
        r_set, r_x, r_y, r_color, r_state, r_blend_const
      };
    end
  endgenerate

  always @(*) begin
    ram_use = {RAMS{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (lane_test[k]) ram_use[{lane_set[k], lane_bank[k]}] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= {LANES{1'b0}};
    end else begin
      drop_valid <= ord_drop_valid;
    end
  end

  always @(posedge clk) begin
    drop_set  <= ord_drop_set;
    drop_x    <= ord_drop_quad_x;
    drop_y    <= ord_drop_quad_y;
    drop_late <= ord_drop_late;
  end

  assign busy = (|r_valid) | (|drop_valid);

endmodule
