module chd_order_bank (
    clk,
    rst_n,
    time_limit,
    queue_valid,
    queue_pop,
    queue_data,
    alloc_valid,
    alloc_tag,
    alloc_next,
    issue_valid,
    issue_pos,
    issue_context,
    rsp_valid,
    rsp_s1_valid,
    fault_push,
    fault_push_ready,
    fault_valid,
    fault_pop,
    fault_data,
    retire_valid,
    retire_s1_valid,
    retire_s1_nocover,
    retire_s1_tag,
    retire_out_valid,
    retire_out_ready,
    retire_out_data,
    drained
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter BANK = 0;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = 2;
  localparam BANK_TAGS = TAGS / BANKS;
  localparam BANK_TAG_W = TAG_W - 1;
  localparam LIST_POS_W = 2 * QUAD_COORD_W;
  localparam BLEND_CONST_W = 64;
  localparam FAULT_DEPTH = 2;
  localparam FAULT_LEVEL_W = $clog2(FAULT_DEPTH) + 1;
  localparam [FAULT_LEVEL_W-1:0] FAULT_ROOM = FAULT_DEPTH;
  localparam CONTEXT_W = 1 + 2 * QUAD_COORD_W + QUAD_COVERAGE_W + 1 + QUAD_DEPTHS_W + SR_USED_W +
      BLEND_CONST_W;
  localparam RESULT_W = QUAD_COLOR_W + QUAD_PIXELS + QUAD_SHADER_DEPTH_W;
  localparam RESPONSE_W = 1 + TAG_W + RESULT_W;
  localparam RETIRE_W = CONTEXT_W + RESULT_W;
  localparam FAULT_W = TAG_W;
  localparam [0:0] BANK_BIT = BANK;

  input wire clk;
  input wire rst_n;
  input wire time_limit;

  // response queues of the bank, one per lane
  input wire [LANES-1:0] queue_valid;
  output wire [LANES-1:0] queue_pop;
  input wire [LANES*RESPONSE_W-1:0] queue_data;

  // tag allocation and issue
  output wire alloc_valid;
  output wire [BANK_TAG_W-1:0] alloc_tag;
  output wire alloc_next;
  input wire issue_valid;
  input wire [LIST_POS_W-1:0] issue_pos;
  input wire [CONTEXT_W-1:0] issue_context;

  // responses and faults
  output wire rsp_valid;
  output wire rsp_s1_valid;
  output wire fault_push;
  output wire fault_push_ready;
  output wire fault_valid;
  input wire fault_pop;
  output wire [FAULT_W-1:0] fault_data;

  // retire
  output wire retire_valid;
  output wire retire_s1_valid;
  output wire retire_s1_nocover;
  output wire [BANK_TAG_W-1:0] retire_s1_tag;
  output wire retire_out_valid;
  input wire retire_out_ready;
  output wire [RETIRE_W-1:0] retire_out_data;
  output wire drained;

  wire rsp_expected;
  wire [BANK_TAG_W-1:0] rsp_tag;
  wire [BANK_TAG_W-1:0] rsp_s1_tag;
  wire rsp_s1_accept;
  wire rsp_s1_timeout;
  wire retire_enable;
  wire [BANK_TAG_W-1:0] retire_tag;

  // response pick, alternating between lanes
  wire [FAULT_LEVEL_W-1:0] fault_level;
  wire fault_room;
  wire pick_lane;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bank bit of the tag is known from the queue
  wire [RESPONSE_W-1:0] picked;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [RESULT_W-1:0] rsp_s1_result;

  generate
    if (LANES > 1) begin : g_two
      reg last_lane;
      assign pick_lane = queue_valid[1] & (~queue_valid[0] | ~last_lane);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_lane <= 1'b0;
        end else if (rsp_valid) begin
          last_lane <= pick_lane;
        end
      end
    end else begin : g_one
      assign pick_lane = 1'b0;
    end
  endgenerate

  assign picked = queue_data[pick_lane*RESPONSE_W+:RESPONSE_W];
  assign fault_room = (fault_level + rsp_s1_valid) < FAULT_ROOM;
  assign rsp_valid = (|queue_valid) & fault_room;
  assign rsp_expected = picked[RESPONSE_W-1];
  assign rsp_tag = picked[RESPONSE_W-2-:BANK_TAG_W];

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_pop
      assign queue_pop[l] = rsp_valid & (pick_lane == l);
    end
  endgenerate

  always @(posedge clk) begin
    if (rsp_valid) rsp_s1_result <= picked[RESULT_W-1:0];
  end

  // a response whose tag was not outstanding when the port took it
  assign fault_push = rsp_s1_valid & ~rsp_s1_accept;

  chd_fifo #(
      .WIDTH(FAULT_W),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(fault_push),
      .push_ready(fault_push_ready),
      .push_data({rsp_s1_tag, BANK_BIT}),
      .pop_valid(fault_valid),
      .pop_ready(fault_pop),
      .pop_data(fault_data),
      .level(fault_level)
  );

  // colour array, written when an accepted response leaves stage 1
  wire [ RESULT_W-1:0] retire_result;
  wire [CONTEXT_W-1:0] retire_context;

  chd_ram_1r1w #(
      .WIDTH(RESULT_W),
      .DEPTH(BANK_TAGS),
      .LANE_WIDTH(RESULT_W)
  ) u_color (
      .clk(clk),
      .wr_en(rsp_s1_valid & rsp_s1_accept & ~rsp_s1_timeout),
      .wr_addr(rsp_s1_tag),
      .wr_data(rsp_s1_result),
      .wr_mask(1'b1),
      .rd_en(retire_valid),
      .rd_addr(retire_tag),
      .rd_data(retire_result)
  );

  // context array, written at issue
  chd_ram_1r1w #(
      .WIDTH(CONTEXT_W),
      .DEPTH(BANK_TAGS),
      .LANE_WIDTH(CONTEXT_W)
  ) u_context (
      .clk(clk),
      .wr_en(issue_valid),
      .wr_addr(alloc_tag),
      .wr_data(issue_context),
      .wr_mask(1'b1),
      .rd_en(retire_valid),
      .rd_addr(retire_tag),
      .rd_data(retire_context)
  );

  chd_order_list #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .alloc_next(alloc_next),
      .issue_valid(issue_valid),
      .issue_pos(issue_pos),
      .rsp_valid(rsp_valid),
      .rsp_tag(rsp_tag),
      .rsp_expected(rsp_expected),
      .time_limit(time_limit),
      .rsp_s1_valid(rsp_s1_valid),
      .rsp_s1_tag(rsp_s1_tag),
      .rsp_s1_accept(rsp_s1_accept),
      .rsp_s1_timeout(rsp_s1_timeout),
      .retire_enable(retire_enable),
      .retire_valid(retire_valid),
      .retire_tag(retire_tag),
      .retire_s1_valid(retire_s1_valid),
      .retire_s1_nocover(retire_s1_nocover),
      .retire_s1_tag(retire_s1_tag),
      .drained(drained)
  );

  // retire output. The array outputs hold a retired quad until lane takes it,
  // so a retire reads the arrays only while the output is free or being taken.
  reg  retire_held;
  reg  retire_held_nocover;
  wire retire_nocover = retire_s1_valid ? retire_s1_nocover : retire_held_nocover;

  assign retire_out_valid = retire_s1_valid | retire_held;
  assign retire_enable = ~retire_out_valid | retire_out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_held <= 1'b0;
      retire_held_nocover <= 1'b0;
    end else begin
      retire_held <= retire_out_valid & ~retire_out_ready;
      retire_held_nocover <= retire_nocover;
    end
  end

  // a quad given up on leaves with no coverage
  wire [CONTEXT_W-1:0] retired = retire_nocover ? {
    retire_context[CONTEXT_W-1-:1+2*QUAD_COORD_W],
    {QUAD_COVERAGE_W{1'b0}},
    retire_context[CONTEXT_W-2-2*QUAD_COORD_W-QUAD_COVERAGE_W:0]
  } : retire_context;

  assign retire_out_data = {retired, retire_result};

endmodule
