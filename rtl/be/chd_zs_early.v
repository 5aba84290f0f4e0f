module chd_zs_early (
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
    lookup_load,
    lookup_pos,
    lane_count,
    retire_claim,
    wb_read_claim,
    room,
    go,
    header,
    set,
    state,
    lane_go,
    lane_late,
    lane_test,
    lane_bank,
    lane_pos,
    lane_block,
    lane_addr,
    lane_x,
    lane_y,
    coverage,
    depth,
    bary_s2,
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
    busy,
    progress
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
  localparam BANKS = 2;
  localparam RAMS = 2 * BANKS;
  localparam POS_W = 1 + 2 * QUAD_COORD_W;
  localparam BLEND_CONST_W = 64;
  localparam LATE_COUNT_W = 4;
  localparam [LATE_COUNT_W-1:0] LATE_COUNT_MAX = {LATE_COUNT_W{1'b1}};
  localparam HEADER_W = 2 + 1 + 2 * TILE_COORD_W + 8 + PRIM_ID_W + SR_USED_W + BLEND_CONST_W;
  localparam RT_STATE_W = 10 * 32;

  // a beat carries either the quads' samples or a tile token's flags and
  // render-target state, never both, so the two share the body of the record
  localparam TILE_BODY_W = 4 + RT_STATE_W;
  localparam BODY_W = LANES * (QUAD_COVERAGE_W + QUAD_DEPTHS_W);
  localparam BARY_DEPTH = 8;
  localparam BARY_PTR_W = $clog2(BARY_DEPTH);
  localparam RAST_W = 2 + 1 + 2 * TILE_COORD_W + 8 + PRIM_ID_W + SR_USED_W + BLEND_CONST_W + 1 +
      LANES + 2 * LANES * QUAD_COORD_W + BODY_W;
  localparam QUAD_Y_LSB = BODY_W;
  localparam QUAD_X_LSB = QUAD_Y_LSB + LANES * QUAD_COORD_W;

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

  // late counts at the quad positions of the beat entering the stage
  output wire lookup_load;
  output wire [LANES*POS_W-1:0] lookup_pos;
  input wire [LANES*LATE_COUNT_W-1:0] lane_count;

  // buffers that retire tests and copy reads take this clock
  input wire [RAMS-1:0] retire_claim;
  input wire [RAMS-1:0] wb_read_claim;
  input wire room;

  // the beat as it enters the test pipes
  output wire go;
  output wire [HEADER_W-1:0] header;
  output wire set;
  output wire [SR_USED_W-1:0] state;
  output wire [LANES-1:0] lane_go;
  output wire [LANES-1:0] lane_late;
  output wire [LANES-1:0] lane_test;
  output wire [LANES-1:0] lane_bank;
  output wire [LANES*POS_W-1:0] lane_pos;
  output wire [LANES*PIXEL_BLOCK_W-1:0] lane_block;
  output wire [LANES*ZS_ADDR_W-1:0] lane_addr;
  output wire [LANES*QUAD_COORD_W-1:0] lane_x;
  output wire [LANES*QUAD_COORD_W-1:0] lane_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] coverage;
  output wire [LANES*QUAD_DEPTHS_W-1:0] depth;
  output wire [LANES*QUAD_BARY_W-1:0] bary_s2;

  // tile tokens as they enter
  output reg zs_tile_valid;
  output reg [1:0] zs_tile_kind;
  output reg zs_tile_set;
  output reg [TILE_COORD_W-1:0] zs_tile_x;
  output reg [TILE_COORD_W-1:0] zs_tile_y;
  output reg [7:0] zs_tile_pass;
  output reg zs_tile_first;
  output reg zs_tile_last;
  output reg zs_tile_buffer;
  output reg zs_tile_final;
  output reg [RT_STATE_W-1:0] zs_tile_rt;
  output wire busy;
  output wire progress;

  genvar l;
  integer k;

  wire [BODY_W-1:0] rast_body = (rast_kind == TTOK_PRIM) ? {rast_coverage, rast_depth} : {
    {(BODY_W - TILE_BODY_W) {1'b0}}, rast_first, rast_last, rast_buffer, rast_final_tile, rast_rt
  };

  // input skid and stage e
  reg e_valid;
  reg [RAST_W-1:0] e_data;
  wire s_valid;
  wire s_ready;
  wire [RAST_W-1:0] s_data;

  chd_skid #(
      .WIDTH(RAST_W),
      .GATE_READY(0)
  ) u_rast_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rast_valid),
      .in_ready(rast_ready),
      .in_data({
        rast_kind,
        rast_set,
        rast_tile_x,
        rast_tile_y,
        rast_pass,
        rast_prim,
        rast_state,
        rast_blend_const,
        rast_late,
        rast_quad_valid,
        rast_quad_x,
        rast_quad_y,
        rast_body
      }),
      .out_valid(s_valid),
      .out_ready(s_ready),
      .out_data(s_data)
  );

  // The late counts are read as a beat enters stage e and kept current while
  // it waits there, which keeps the count table out of the fire path.
  wire fire;
  assign s_ready = ~e_valid | fire;
  assign lookup_load = s_valid & s_ready;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lookup
      assign lookup_pos[l*POS_W+:POS_W] = {
        s_data[RAST_W-3],
        s_data[QUAD_Y_LSB+l*QUAD_COORD_W+:QUAD_COORD_W],
        s_data[QUAD_X_LSB+l*QUAD_COORD_W+:QUAD_COORD_W]
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else if (s_ready) begin
      e_valid <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (lookup_load) begin
      e_data <= s_data;
    end
  end

  wire [1:0] e_kind;
  wire [TILE_COORD_W-1:0] e_tile_x;
  wire [TILE_COORD_W-1:0] e_tile_y;
  wire [7:0] e_pass;
  wire e_first;
  wire e_last;
  wire e_buffer;
  wire e_final_tile;
  wire [RT_STATE_W-1:0] e_rt;
  wire [PRIM_ID_W-1:0] e_prim;
  wire [BLEND_CONST_W-1:0] e_blend_const;
  wire e_late;
  wire [LANES-1:0] e_quad_valid;
  wire [BODY_W-1:0] e_body;

  assign {
        e_kind,
        set,
        e_tile_x,
        e_tile_y,
        e_pass,
        e_prim,
        state,
        e_blend_const,
        e_late,
        e_quad_valid,
        lane_x,
        lane_y,
        e_body
      } = e_data;

  assign {coverage, depth} = e_body;
  assign {e_first, e_last, e_buffer, e_final_tile, e_rt} = e_body[TILE_BODY_W-1:0];

  assign header = {e_kind, set, e_tile_x, e_tile_y, e_pass, e_prim, state, e_blend_const};

  wire e_quads = (e_kind == TTOK_PRIM);
  wire needs_test = state[SR_DEPTH_TEST_EN] | state[SR_STENCIL_EN];

  // late decision and ram claim; rast pairs lane l with quad column parity l
  wire [LANES-1:0] lane_quad;
  wire [LANES-1:0] lane_full;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [QUAD_COORD_W-1:0] quad_x = lane_x[l*QUAD_COORD_W+:QUAD_COORD_W];
      wire [QUAD_COORD_W-1:0] quad_y = lane_y[l*QUAD_COORD_W+:QUAD_COORD_W];
      wire [LATE_COUNT_W-1:0] count = lane_count[l*LATE_COUNT_W+:LATE_COUNT_W];
      localparam [0:0] BANK = l[0];

      assign lane_quad[l] = e_valid & e_quads & e_quad_valid[l];
      assign lane_late[l] = e_late | (count != 0);
      assign lane_full[l] = lane_quad[l] & lane_late[l] & (count == LATE_COUNT_MAX);
      assign lane_test[l] = lane_quad[l] & ~lane_late[l] & needs_test;
      assign lane_bank[l] = (LANES > 1) ? BANK : quad_x[0];
      assign lane_pos[l*POS_W+:POS_W] = {set, quad_y, quad_x};
      assign lane_block[l*PIXEL_BLOCK_W+:PIXEL_BLOCK_W] = {
        quad_y[QUAD_COORD_W-1:2], quad_x[QUAD_COORD_W-1:2]
      };
      assign lane_addr[l*ZS_ADDR_W+:ZS_ADDR_W] = {quad_y, quad_x[QUAD_COORD_W-1:1]};
    end
  endgenerate

  // retire tests and copy reads take their buffers first, then the beat as a whole
  reg [RAMS-1:0] need;

  always @(*) begin
    need = {RAMS{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (lane_test[k]) need[{set, lane_bank[k]}] = 1'b1;
    end
  end

  wire conflict = |((retire_claim | wb_read_claim) & need);
  assign fire = e_valid & (fe_abort | (room & ~conflict & ~|lane_full));
  assign go = fire & ~fe_abort;
  assign lane_go = lane_quad & {LANES{go}};

  // The barycentrics wait in a side queue, written as rast hands over a
  // primitive beat and read in the clock after the beat leaves stage e, so
  // they reach the order queue with their quads two clocks after go. The
  // skid, stage e and the read hold at most four beats between the two.
  wire bary_write = rast_valid & rast_ready & (rast_kind == TTOK_PRIM);
  wire bary_leave = fire & e_quads;
  reg [BARY_PTR_W-1:0] bary_write_ptr;
  reg [BARY_PTR_W-1:0] bary_read_ptr;
  reg bary_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bary_write_ptr <= {BARY_PTR_W{1'b0}};
      bary_read_ptr <= {BARY_PTR_W{1'b0}};
      bary_read <= 1'b0;
    end else begin
      bary_write_ptr <= bary_write_ptr + bary_write;
      bary_read_ptr <= bary_read_ptr + bary_leave;
      bary_read <= go & e_quads;
    end
  end

  reg [BARY_PTR_W-1:0] bary_read_addr;

  always @(posedge clk) begin
    if (bary_leave) bary_read_addr <= bary_read_ptr;
  end

  chd_ram_1r1w #(
      .WIDTH(LANES * QUAD_BARY_W),
      .DEPTH(BARY_DEPTH),
      .LANE_WIDTH(LANES * QUAD_BARY_W)
  ) u_bary (
      .clk(clk),
      .wr_en(bary_write),
      .wr_addr(bary_write_ptr),
      .wr_data(rast_bary),
      .wr_mask(1'b1),
      .rd_en(bary_read),
      .rd_addr(bary_read_addr),
      .rd_data(bary_s2)
  );

  // tile tokens for wb
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zs_tile_valid <= 1'b0;
    end else begin
      zs_tile_valid <= fire & ~e_quads;
    end
  end

  always @(posedge clk) begin
    if (fire && !e_quads) begin
      zs_tile_kind <= e_kind;
      zs_tile_set <= set;
      zs_tile_x <= e_tile_x;
      zs_tile_y <= e_tile_y;
      zs_tile_pass <= e_pass;
      zs_tile_first <= e_first;
      zs_tile_last <= e_last;
      zs_tile_buffer <= e_buffer;
      zs_tile_final <= e_final_tile;
      zs_tile_rt <= e_rt;
    end
  end

  assign busy = s_valid | e_valid;
  assign progress = fire;

endmodule
