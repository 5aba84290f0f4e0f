module chd_order (
    clk,
    rst_n,
    fe_abort,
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
    shreq_valid,
    shreq_ready,
    shreq_tag,
    shreq_x,
    shreq_y,
    shreq_coverage,
    shreq_bary,
    shreq_prim,
    shreq_pass,
    shrsp_valid,
    shrsp_ready,
    shrsp_tag,
    shrsp_color,
    shrsp_kill,
    shrsp_depth,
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
    ord_fault_ready,
    ord_fault_valid,
    ord_fault_code,
    ord_fault_pass,
    ord_fault_prim,
    ord_fault_addr,
    ord_quiet,
    ord_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = 2;
  localparam BANK_TAG_W = TAG_W - 1;
  localparam LIST_POS_W = 2 * QUAD_COORD_W;
  localparam BLEND_CONST_W = 64;
  localparam SHADER_PRIM_W = 11;
  localparam SHADER_COORD_W = 11;
  localparam QUEUE_DEPTH = 4;
  localparam LEVEL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam [15:0] NO_PRIM = 16'hFFFF;

  // abort cycles before missing responses are given up
  localparam TIME_LIMIT = 256;
  localparam TIMER_W = $clog2(TIME_LIMIT) + 1;

  localparam CONTEXT_W = 1 + 2 * QUAD_COORD_W + QUAD_COVERAGE_W + 1 + QUAD_DEPTHS_W + SR_USED_W +
      BLEND_CONST_W;
  localparam RESULT_W = QUAD_COLOR_W + QUAD_PIXELS + QUAD_SHADER_DEPTH_W;
  localparam RESPONSE_W = 1 + TAG_W + RESULT_W;
  localparam REQUEST_W = TAG_W + 2 * SHADER_COORD_W + QUAD_COVERAGE_W + QUAD_BARY_W +
      SHADER_PRIM_W + 8;
  localparam RETIRE_W = CONTEXT_W + RESULT_W;
  localparam FAULT_W = TAG_W;

  // responses that can sit between the ports and the fault queues
  localparam REFUSED_MAX = LANES * (2 + BANKS * QUEUE_DEPTH) + BANKS;
  localparam REFUSED_W = $clog2(REFUSED_MAX + 1);

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // surviving quads from zs
  input wire zs_ord_valid;
  output wire zs_ord_ready;
  input wire [1:0] zs_ord_kind;
  input wire zs_ord_set;
  input wire [TILE_COORD_W-1:0] zs_ord_tile_x;
  input wire [TILE_COORD_W-1:0] zs_ord_tile_y;
  input wire [7:0] zs_ord_pass;
  input wire [LANES-1:0] zs_ord_quad_valid;
  input wire [LANES*QUAD_COORD_W-1:0] zs_ord_quad_x;
  input wire [LANES*QUAD_COORD_W-1:0] zs_ord_quad_y;
  input wire [LANES*QUAD_COVERAGE_W-1:0] zs_ord_coverage;
  input wire [LANES*QUAD_DEPTHS_W-1:0] zs_ord_depth;
  input wire [LANES*QUAD_BARY_W-1:0] zs_ord_bary;
  input wire [LANES-1:0] zs_ord_late;
  input wire [PRIM_ID_W-1:0] zs_ord_prim;
  input wire [SR_USED_W-1:0] zs_ord_state;
  input wire [BLEND_CONST_W-1:0] zs_ord_blend_const;

  // shader lanes
  output wire [LANES-1:0] shreq_valid;
  input wire [LANES-1:0] shreq_ready;
  output wire [LANES*TAG_W-1:0] shreq_tag;
  output wire [LANES*SHADER_COORD_W-1:0] shreq_x;
  output wire [LANES*SHADER_COORD_W-1:0] shreq_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] shreq_coverage;
  output wire [LANES*QUAD_BARY_W-1:0] shreq_bary;
  output wire [LANES*SHADER_PRIM_W-1:0] shreq_prim;
  output wire [LANES*8-1:0] shreq_pass;
  input wire [LANES-1:0] shrsp_valid;
  output wire [LANES-1:0] shrsp_ready;
  input wire [LANES*TAG_W-1:0] shrsp_tag;
  input wire [LANES*QUAD_COLOR_W-1:0] shrsp_color;
  input wire [LANES*QUAD_PIXELS-1:0] shrsp_kill;
  input wire [LANES*QUAD_SHADER_DEPTH_W-1:0] shrsp_depth;

  // retired quads to zs
  output wire [LANES-1:0] ord_ret_valid;
  input wire [LANES-1:0] zs_ret_ready;
  output wire [LANES-1:0] ord_ret_set;
  output wire [LANES*QUAD_COORD_W-1:0] ord_ret_quad_x;
  output wire [LANES*QUAD_COORD_W-1:0] ord_ret_quad_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] ord_ret_coverage;
  output wire [LANES-1:0] ord_ret_late;
  output wire [LANES*QUAD_DEPTHS_W-1:0] ord_ret_depth;
  output wire [LANES*QUAD_PIXELS-1:0] ord_ret_kill;
  output wire [LANES*QUAD_SHADER_DEPTH_W-1:0] ord_ret_shader_depth;
  output wire [LANES*QUAD_COLOR_W-1:0] ord_ret_color;
  output wire [LANES*SR_USED_W-1:0] ord_ret_state;
  output wire [LANES*BLEND_CONST_W-1:0] ord_ret_blend_const;

  // quads dropped on abort before issue
  output reg [LANES-1:0] ord_drop_valid;
  output reg [LANES-1:0] ord_drop_set;
  output reg [LANES*QUAD_COORD_W-1:0] ord_drop_quad_x;
  output reg [LANES*QUAD_COORD_W-1:0] ord_drop_quad_y;
  output reg [LANES-1:0] ord_drop_late;

  // faults, quiet and progress
  input wire ord_fault_ready;
  output reg ord_fault_valid;
  output reg [FAULT_CODE_W-1:0] ord_fault_code;
  output reg [7:0] ord_fault_pass;
  output reg [15:0] ord_fault_prim;
  output reg [31:0] ord_fault_addr;
  output wire ord_quiet;
  output reg ord_progress;

  genvar b;
  genvar l;

  // per-bank list signals
  /* verilator lint_off UNUSEDSIGNAL */
  // tags and room are known a clock ahead, so only the checker reads these
  wire [BANKS-1:0] alloc_valid;
  wire [LANES-1:0] lane_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANKS*BANK_TAG_W-1:0] alloc_tag;
  wire [BANKS-1:0] alloc_next;
  wire [BANKS-1:0] issue_valid;
  wire [BANKS*LIST_POS_W-1:0] issue_pos;
  wire [BANKS-1:0] rsp_valid;
  wire [BANKS-1:0] rsp_s1_valid;
  wire [BANKS-1:0] retire_valid;
  wire [BANKS-1:0] retire_s1_valid;
  wire [BANKS-1:0] retire_s1_nocover;
  wire [BANKS*BANK_TAG_W-1:0] retire_s1_tag;
  wire [BANKS-1:0] drained;

  // The readies at the ports come from registers, because the port budgets
  // leave no time for a path from an input to an output. They are low in the
  // first clock after reset, which no neighbour needs.
  reg reset_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done <= 1'b0;
    end else begin
      reset_done <= 1'b1;
    end
  end

  // abort, registered
  reg abort_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_s1 <= 1'b0;
    end else begin
      abort_s1 <= fe_abort;
    end
  end

  // issue. zs_ord_ready is high while every bank has a tag and every lane has
  // room for a full beat, and in an abort, one clock late, so that its beats
  // are dropped one a clock. A beat taken without room in the clock after an
  // abort is dropped too. An abort ends only once order is quiet, so this
  // needs a bank whose tags all wait for responses the shader has lost.
  wire beat_quads = (zs_ord_kind == TTOK_PRIM);
  wire [LANES-1:0] lane_quad = zs_ord_quad_valid & {LANES{zs_ord_valid & beat_quads}};
  wire [LANES-1:0] lane_bank;
  wire [LANES-1:0] lane_room_next;
  reg beat_room;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane_bank
      assign lane_bank[l] = zs_ord_quad_x[l*QUAD_COORD_W];
    end
  endgenerate

  assign zs_ord_ready = beat_room | abort_s1;

  wire beat_fire = zs_ord_valid & zs_ord_ready;
  wire beat_issue = beat_fire & ~fe_abort & beat_room;
  wire beat_drop = beat_fire & ~beat_issue;
  wire [LANES-1:0] lane_issue = lane_quad & {LANES{beat_issue}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_room <= 1'b0;
    end else begin
      beat_room <= (&alloc_next) & (&lane_room_next);
    end
  end

  // last pass seen, for fault records
  reg [7:0] current_pass;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_pass <= 8'd0;
    end else if (beat_fire) begin
      current_pass <= zs_ord_pass;
    end
  end

  // quads discarded on abort
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_drop_valid <= {LANES{1'b0}};
    end else begin
      ord_drop_valid <= lane_quad & {LANES{beat_drop}};
    end
  end

  always @(posedge clk) begin
    ord_drop_set <= {LANES{zs_ord_set}};
    ord_drop_quad_x <= zs_ord_quad_x;
    ord_drop_quad_y <= zs_ord_quad_y;
    ord_drop_late <= zs_ord_late;
  end

  // lane of each bank's issue: lane b at two lanes, the single lane otherwise
  wire [BANKS*CONTEXT_W-1:0] bank_context;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_issue
      localparam LANE = (LANES > 1) ? b : 0;
      wire [QUAD_COORD_W-1:0] quad_x = zs_ord_quad_x[LANE*QUAD_COORD_W+:QUAD_COORD_W];
      wire [QUAD_COORD_W-1:0] quad_y = zs_ord_quad_y[LANE*QUAD_COORD_W+:QUAD_COORD_W];

      assign issue_valid[b] = lane_issue[LANE] & (lane_bank[LANE] == b);
      assign issue_pos[b*LIST_POS_W+:LIST_POS_W] = {zs_ord_set, quad_y, quad_x[QUAD_COORD_W-1:1]};
      assign bank_context[b*CONTEXT_W+:CONTEXT_W] = {
        zs_ord_set,
        quad_x,
        quad_y,
        zs_ord_coverage[LANE*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
        zs_ord_late[LANE],
        zs_ord_depth[LANE*QUAD_DEPTHS_W+:QUAD_DEPTHS_W],
        zs_ord_state,
        zs_ord_blend_const
      };
    end
  endgenerate

  // shader requests
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_request
      wire [QUAD_COORD_W-1:0] quad_x = zs_ord_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W];
      wire [QUAD_COORD_W-1:0] quad_y = zs_ord_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W];
      wire [BANK_TAG_W-1:0] local_tag = alloc_tag[lane_bank[l]*BANK_TAG_W+:BANK_TAG_W];
      wire [SHADER_COORD_W-1:0] pixel_x = {zs_ord_tile_x, quad_x, 1'b0};
      wire [SHADER_COORD_W-1:0] pixel_y = {zs_ord_tile_y, quad_y, 1'b0};
      wire [SHADER_PRIM_W-1:0] prim = {{(SHADER_PRIM_W - PRIM_ID_W) {1'b0}}, zs_ord_prim};
      wire [LEVEL_W-1:0] level;

      assign lane_room_next[l] = (shreq_valid[l] & shreq_ready[l]) | ((level + lane_issue[l]) < QUEUE_DEPTH);

      chd_fifo #(
          .WIDTH(REQUEST_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_request_queue (
          .clk(clk),
          .rst_n(rst_n),
          .flush(1'b0),
          .push_valid(lane_issue[l]),
          .push_ready(lane_room[l]),
          .push_data({
            local_tag,
            lane_bank[l],
            pixel_x,
            pixel_y,
            zs_ord_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
            zs_ord_bary[l*QUAD_BARY_W+:QUAD_BARY_W],
            prim,
            zs_ord_pass
          }),
          .pop_valid(shreq_valid[l]),
          .pop_ready(shreq_ready[l]),
          .pop_data({
            shreq_tag[l*TAG_W+:TAG_W],
            shreq_x[l*SHADER_COORD_W+:SHADER_COORD_W],
            shreq_y[l*SHADER_COORD_W+:SHADER_COORD_W],
            shreq_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
            shreq_bary[l*QUAD_BARY_W+:QUAD_BARY_W],
            shreq_prim[l*SHADER_PRIM_W+:SHADER_PRIM_W],
            shreq_pass[l*8+:8]
          }),
          .level(level)
      );
    end
  endgenerate

  // tags at the shader, each outstanding from the clock after its request is
  // taken until its first taken response. Every response is judged in the
  // clock it is taken. The vector takes the requests and answers of a clock
  // one clock later, so the judge forwards them, and of two responses with one
  // tag in a clock the one on lane 0 is the first.
  reg [TAGS-1:0] outstanding;
  reg [LANES-1:0] request_s1_valid;
  reg [LANES*TAG_W-1:0] request_s1_tag;
  reg [LANES-1:0] answer_s1_valid;
  reg [LANES*TAG_W-1:0] answer_s1_tag;
  wire [LANES-1:0] request_taken = shreq_valid & shreq_ready;
  wire [LANES-1:0] response_taken = shrsp_valid & shrsp_ready;
  wire [LANES-1:0] response_expected;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_judge
      wire [TAG_W-1:0] tag = shrsp_tag[l*TAG_W+:TAG_W];
      reg requested;
      reg answered;
      integer k;

      always @(*) begin
        requested = 1'b0;
        answered  = 1'b0;
        for (k = 0; k < LANES; k = k + 1) begin
          if (request_s1_valid[k] && request_s1_tag[k*TAG_W+:TAG_W] == tag) requested = 1'b1;
          if (answer_s1_valid[k] && answer_s1_tag[k*TAG_W+:TAG_W] == tag) answered = 1'b1;
          if (k < l && response_taken[k] && shrsp_tag[k*TAG_W+:TAG_W] == tag) answered = 1'b1;
        end
      end

      assign response_expected[l] = (outstanding[tag] | requested) & ~answered;
    end
  endgenerate

  reg [TAGS-1:0] outstanding_set;
  reg [TAGS-1:0] outstanding_clear;
  integer q;

  always @(*) begin
    outstanding_set   = {TAGS{1'b0}};
    outstanding_clear = {TAGS{1'b0}};
    for (q = 0; q < LANES; q = q + 1) begin
      if (request_s1_valid[q]) outstanding_set[request_s1_tag[q*TAG_W+:TAG_W]] = 1'b1;
      if (answer_s1_valid[q]) outstanding_clear[answer_s1_tag[q*TAG_W+:TAG_W]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= {TAGS{1'b0}};
      request_s1_valid <= {LANES{1'b0}};
      answer_s1_valid <= {LANES{1'b0}};
    end else begin
      outstanding <= (outstanding | outstanding_set) & ~outstanding_clear;
      request_s1_valid <= request_taken;
      answer_s1_valid <= response_taken & response_expected;
    end
  end

  always @(posedge clk) begin
    request_s1_tag <= shreq_tag;
    answer_s1_tag  <= shrsp_tag;
  end

  // responses: one skid per lane, then a queue per lane and bank, each
  // response with its verdict
  wire [LANES-1:0] rsp_in_valid;
  wire [LANES-1:0] rsp_in_ready;
  wire [LANES*RESPONSE_W-1:0] rsp_in_data;
  wire [BANKS*LANES-1:0] queue_push_ready;
  wire [BANKS*LANES-1:0] queue_valid;
  wire [BANKS*LANES-1:0] queue_pop;
  wire [BANKS*LANES*RESPONSE_W-1:0] queue_data;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_response_in
      wire in_bank = rsp_in_data[l*RESPONSE_W+RESULT_W];
      wire in_ready;

      assign shrsp_ready[l] = in_ready & reset_done;

      chd_skid #(
          .WIDTH(RESPONSE_W),
          .GATE_READY(0)
      ) u_response_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(shrsp_valid[l] & reset_done),
          .in_ready(in_ready),
          .in_data({
            response_expected[l],
            shrsp_tag[l*TAG_W+:TAG_W],
            shrsp_color[l*QUAD_COLOR_W+:QUAD_COLOR_W],
            shrsp_kill[l*QUAD_PIXELS+:QUAD_PIXELS],
            shrsp_depth[l*QUAD_SHADER_DEPTH_W+:QUAD_SHADER_DEPTH_W]
          }),
          .out_valid(rsp_in_valid[l]),
          .out_ready(rsp_in_ready[l]),
          .out_data(rsp_in_data[l*RESPONSE_W+:RESPONSE_W])
      );

      assign rsp_in_ready[l] = queue_push_ready[in_bank*LANES+l];
    end

    for (b = 0; b < BANKS; b = b + 1) begin : g_response_queue
      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        localparam Q = b * LANES + l;
        /* verilator lint_off UNUSEDSIGNAL */
        // the queue is sized by its own push_ready
        wire [LEVEL_W-1:0] level;
        /* verilator lint_on UNUSEDSIGNAL */

        chd_fifo #(
            .WIDTH(RESPONSE_W),
            .DEPTH(QUEUE_DEPTH)
        ) u_response_queue (
            .clk(clk),
            .rst_n(rst_n),
            .flush(1'b0),
            .push_valid(rsp_in_valid[l] & (rsp_in_data[l*RESPONSE_W+RESULT_W] == b)),
            .push_ready(queue_push_ready[Q]),
            .push_data(rsp_in_data[l*RESPONSE_W+:RESPONSE_W]),
            .pop_valid(queue_valid[Q]),
            .pop_ready(queue_pop[Q]),
            .pop_data(queue_data[Q*RESPONSE_W+:RESPONSE_W]),
            .level(level)
        );
      end
    end
  endgenerate

  // abort time limit
  reg [TIMER_W-1:0] abort_timer;
  wire timed_out = abort_timer[TIMER_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_timer <= {TIMER_W{1'b0}};
    end else if (!fe_abort) begin
      abort_timer <= {TIMER_W{1'b0}};
    end else if (!timed_out) begin
      abort_timer <= abort_timer + 1'b1;
    end
  end

  // banks: response pick, colour and context arrays, lists and retire queue
  wire [BANKS-1:0] fault_valid;
  wire [BANKS-1:0] fault_pop;
  wire [BANKS*FAULT_W-1:0] fault_data;
  wire [BANKS-1:0] fault_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // room for faults is reserved ahead, so the pushes never wait and only the
  // checker reads this
  wire [BANKS-1:0] fault_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANKS-1:0] retire_out_valid;
  wire [BANKS-1:0] retire_out_ready;
  wire [BANKS*RETIRE_W-1:0] retire_out_data;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      chd_order_bank #(
          .TILE_SIZE(TILE_SIZE),
          .PASS_PRIMS(PASS_PRIMS),
          .SAMPLES(SAMPLES),
          .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
          .BANK(b)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .time_limit(timed_out),
          .queue_valid(queue_valid[b*LANES+:LANES]),
          .queue_pop(queue_pop[b*LANES+:LANES]),
          .queue_data(queue_data[b*LANES*RESPONSE_W+:LANES*RESPONSE_W]),
          .alloc_valid(alloc_valid[b]),
          .alloc_tag(alloc_tag[b*BANK_TAG_W+:BANK_TAG_W]),
          .alloc_next(alloc_next[b]),
          .issue_valid(issue_valid[b]),
          .issue_pos(issue_pos[b*LIST_POS_W+:LIST_POS_W]),
          .issue_context(bank_context[b*CONTEXT_W+:CONTEXT_W]),
          .rsp_valid(rsp_valid[b]),
          .rsp_s1_valid(rsp_s1_valid[b]),
          .fault_push(fault_push[b]),
          .fault_push_ready(fault_push_ready[b]),
          .fault_valid(fault_valid[b]),
          .fault_pop(fault_pop[b]),
          .fault_data(fault_data[b*FAULT_W+:FAULT_W]),
          .retire_valid(retire_valid[b]),
          .retire_s1_valid(retire_s1_valid[b]),
          .retire_s1_nocover(retire_s1_nocover[b]),
          .retire_s1_tag(retire_s1_tag[b*BANK_TAG_W+:BANK_TAG_W]),
          .retire_out_valid(retire_out_valid[b]),
          .retire_out_ready(retire_out_ready[b]),
          .retire_out_data(retire_out_data[b*RETIRE_W+:RETIRE_W]),
          .drained(drained[b])
      );
    end
  endgenerate

  // retire lanes: bank b on lane b, or both banks in turn on one lane
  wire [LANES-1:0] lane_bank_select;

  generate
    if (LANES > 1) begin : g_retire_two
      assign lane_bank_select = 2'b10;
      assign retire_out_ready = zs_ret_ready & retire_out_valid;
    end else begin : g_retire_one
      // a bank offered and not yet taken keeps the lane
      reg  last_retire_bank;
      reg  held;
      reg  held_bank;
      wire free_pick = retire_out_valid[1] & (~retire_out_valid[0] | ~last_retire_bank);
      assign lane_bank_select[0] = held ? held_bank : free_pick;
      assign retire_out_ready = {
        zs_ret_ready[0] & lane_bank_select[0], zs_ret_ready[0] & ~lane_bank_select[0]
      } & retire_out_valid;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_retire_bank <= 1'b0;
          held <= 1'b0;
          held_bank <= 1'b0;
        end else begin
          if (|retire_out_ready) last_retire_bank <= retire_out_ready[1];
          held <= ord_ret_valid[0] & ~zs_ret_ready[0];
          held_bank <= lane_bank_select[0];
        end
      end
    end

    for (l = 0; l < LANES; l = l + 1) begin : g_retire_out
      wire select = lane_bank_select[l];

      assign ord_ret_valid[l] = retire_out_valid[select];
      assign {
        ord_ret_set[l],
        ord_ret_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W],
        ord_ret_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
        ord_ret_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
        ord_ret_late[l],
        ord_ret_depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W],
        ord_ret_state[l*SR_USED_W+:SR_USED_W],
        ord_ret_blend_const[l*BLEND_CONST_W+:BLEND_CONST_W],
        ord_ret_color[l*QUAD_COLOR_W+:QUAD_COLOR_W],
        ord_ret_kill[l*QUAD_PIXELS+:QUAD_PIXELS],
        ord_ret_shader_depth[l*QUAD_SHADER_DEPTH_W+:QUAD_SHADER_DEPTH_W]
      } = retire_out_data[select*RETIRE_W+:RETIRE_W];
    end
  endgenerate

  // the first quad of an abort retired without its response is reported once
  reg timeout_reported;
  reg timeout_valid;
  reg [TAG_W-1:0] timeout_tag;
  wire [BANKS-1:0] given_up = retire_s1_valid & retire_s1_nocover;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_reported <= 1'b0;
      timeout_valid <= 1'b0;
    end else begin
      if (!fe_abort) begin
        timeout_reported <= 1'b0;
      end else if (|given_up) begin
        timeout_reported <= 1'b1;
      end
      if (fe_abort && |given_up && !timeout_reported) begin
        timeout_valid <= 1'b1;
      end else if (ord_fault_ready) begin
        timeout_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!timeout_reported) begin
      timeout_tag <= given_up[0] ?
          {retire_s1_tag[0+:BANK_TAG_W], 1'b0} : {retire_s1_tag[BANK_TAG_W+:BANK_TAG_W], 1'b1};
    end
  end

  // fault reports, one per clock while the back end has room; the time
  // limit record goes first, and the bank queues hold the responses meanwhile
  reg last_fault_bank;
  wire fault_bank = fault_valid[1] & (~fault_valid[0] | ~last_fault_bank);
  wire [FAULT_W-1:0] fault_head = fault_data[fault_bank*FAULT_W+:FAULT_W];
  wire fault_send = ord_fault_ready & (timeout_valid | (|fault_valid));

  assign fault_pop = {fault_bank, ~fault_bank} & fault_valid &
      {BANKS{~timeout_valid & ord_fault_ready}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fault_bank <= 1'b0;
      ord_fault_valid <= 1'b0;
    end else begin
      if (|fault_pop) last_fault_bank <= fault_bank;
      ord_fault_valid <= fault_send;
    end
  end

  always @(posedge clk) begin
    if (fault_send) begin
      ord_fault_code <= timeout_valid ? FAULT_SHADER_TIMEOUT : FAULT_SHADER_TAG;
      ord_fault_pass <= current_pass;
      ord_fault_prim <= NO_PRIM;
      ord_fault_addr <= {{(32 - TAG_W) {1'b0}}, timeout_valid ? timeout_tag : fault_head};
    end
  end

  // refused responses on their way to the fault queues, counted a clock
  // after the port takes them to keep the judge off the counter's adders
  reg [LANES-1:0] refused_s1;
  reg [REFUSED_W-1:0] refused_count;
  reg [REFUSED_W-1:0] refused_next;
  integer r;

  always @(*) begin
    refused_next = refused_count;
    for (r = 0; r < LANES; r = r + 1) begin
      if (refused_s1[r]) refused_next = refused_next + 1'b1;
    end
    for (r = 0; r < BANKS; r = r + 1) begin
      if (fault_push[r]) refused_next = refused_next - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_s1 <= {LANES{1'b0}};
      refused_count <= {REFUSED_W{1'b0}};
    end else begin
      refused_s1 <= response_taken & ~response_expected;
      refused_count <= refused_next;
    end
  end

  // quiet and progress. Outside an abort a taken response is covered by its
  // listed quad or only frees the tag of a quad given up at the time limit, so
  // only refused responses hold quiet, and software can restart the block while
  // late responses arrive. The abort waits for every taken response, and the
  // registered abort keeps quiet a function of registers alone.
  wire responses_in_flight = (|rsp_in_valid) | (|queue_valid) | (|rsp_s1_valid);

  assign ord_quiet = (&drained) & ~|shreq_valid & ~|refused_s1 &
      (refused_count == {REFUSED_W{1'b0}}) &
      ~(abort_s1 & responses_in_flight) & ~|retire_out_valid & ~|fault_valid & ~timeout_valid &
      ~ord_fault_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_progress <= 1'b0;
    end else begin
      ord_progress <= beat_fire | (|rsp_valid) | (|retire_valid);
    end
  end

endmodule
