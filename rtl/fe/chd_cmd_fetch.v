module chd_cmd_fetch (
    clk,
    rst_n,
    cmd_arvalid,
    cmd_arready,
    cmd_arid,
    cmd_araddr,
    cmd_arlen,
    cmd_arsize,
    cmd_arburst,
    cmd_rvalid,
    cmd_rready,
    cmd_rid,
    cmd_rdata,
    cmd_rresp,
    cmd_rlast,
    fetch_enable,
    cmd_abort,
    ring_base,
    ring_size,
    ring_tail,
    restart,
    restart_offset,
    beat_valid,
    beat_ready,
    beat_data,
    beat_dwords,
    fetch_fault_valid,
    fetch_fault_addr,
    fetch_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // ring reads
  output reg cmd_arvalid;
  input wire cmd_arready;
  output wire [AXI_SUB_ID_W-1:0] cmd_arid;
  output reg [AXI_ADDR_W-1:0] cmd_araddr;
  output reg [AXI_LEN_W-1:0] cmd_arlen;
  output wire [2:0] cmd_arsize;
  output wire [1:0] cmd_arburst;
  input wire cmd_rvalid;
  output reg cmd_rready;
  // ring reads use one id, so responses return in issue order
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_SUB_ID_W-1:0] cmd_rid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AXI_DATA_W-1:0] cmd_rdata;
  // only the error bit of the response is used; exokay counts as okay
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] cmd_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cmd_rlast;

  // ring registers
  input wire fetch_enable;
  input wire cmd_abort;
  input wire [31:0] ring_base;
  input wire [24:0] ring_size;
  input wire [23:0] ring_tail;

  // restart from the decoder's read position
  input wire restart;
  input wire [23:0] restart_offset;

  // beats to the decoder, each with its count of dwords below the tail
  output wire beat_valid;
  input wire beat_ready;
  output wire [AXI_DATA_W-1:0] beat_data;
  output wire [3:0] beat_dwords;

  output reg fetch_fault_valid;
  output reg [31:0] fetch_fault_addr;
  output wire fetch_quiet;



  localparam BEAT_DEPTH = 4;
  localparam LEVEL_W = 3;
  localparam BURST_DEPTH = 4;
  localparam MAX_BURST = 4;
  localparam BEAT_ENTRY_W = AXI_DATA_W + 4;
  localparam BURST_ENTRY_W = AXI_ADDR_W + 4;
  localparam BEAT_W = 20;
  localparam [3:0] FULL_BEAT = 4'd8;

  // fetch position, a dword offset; beats are read from its 32-byte line
  reg [23:0] fetch_offset;
  reg fetch_stopped;
  reg fetch_halted;
  reg plan_valid;
  reg [BEAT_W-1:0] plan_beats;
  reg [7:0] plan_beats_to_page;
  reg plan_partial;
  reg [3:0] plan_last_dwords;
  reg [31:0] plan_addr;
  reg plan_nonempty;

  wire [23:0] fetch_line = {fetch_offset[23:5], 5'd0};

  // outstanding bursts and beats
  wire burst_push;
  wire burst_push_ready;
  // a response always has its burst in the table; the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire burst_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BURST_ENTRY_W-1:0] burst_head;
  wire [LEVEL_W-1:0] burst_level;
  reg [LEVEL_W-1:0] dead_bursts;
  reg [LEVEL_W-1:0] live_beats;
  reg burst_error_seen;

  // the credit count reserves buffer space for every live beat, so the push
  // never waits; the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LEVEL_W-1:0] beat_level;

  wire r_fire = cmd_rvalid & cmd_rready;
  wire r_last_fire = r_fire & cmd_rlast;
  wire r_dead = (dead_bursts != 0);
  wire r_live = r_fire & ~r_dead;
  wire r_error = r_fire & cmd_rresp[1];

  // plan stage: beats available from the fetch line, and the page limit
  wire tail_ahead = (ring_tail > fetch_offset);
  wire [BEAT_W-1:0] beats_to_tail = {1'b0, ring_tail[23:5]} - {1'b0, fetch_offset[23:5]} +
      {{(BEAT_W - 1) {1'b0}}, ring_tail[4:0] != 5'd0};
  wire [BEAT_W-1:0] beats_to_end = ring_size[24:5] - {1'b0, fetch_offset[23:5]};
  wire [31:0] line_addr = ring_base + {8'd0, fetch_line};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid         <= 1'b0;
      plan_beats         <= {BEAT_W{1'b0}};
      plan_beats_to_page <= 8'd0;
      plan_partial       <= 1'b0;
      plan_last_dwords   <= 4'd0;
      plan_addr          <= 32'd0;
      plan_nonempty      <= 1'b0;
    end else begin
      plan_valid         <= ~restart & ~burst_push;
      plan_beats         <= tail_ahead ? beats_to_tail : beats_to_end;
      plan_beats_to_page <= 8'd128 - {1'b0, line_addr[11:5]};
      plan_partial       <= tail_ahead & (ring_tail[4:0] != 5'd0);
      plan_last_dwords   <= {1'b0, ring_tail[4:2]};
      plan_addr          <= line_addr;
      plan_nonempty      <= (ring_tail != fetch_offset) & (ring_size != 25'd0);
    end
  end

  // issue stage
  wire [LEVEL_W:0] credit = BEAT_DEPTH[LEVEL_W:0] - {1'b0, beat_level} - {1'b0, live_beats};
  reg  [      2:0] issue_beats;

  always @(*) begin
    issue_beats = MAX_BURST[2:0];
    if (plan_beats < {{(BEAT_W - 3) {1'b0}}, issue_beats}) begin
      issue_beats = plan_beats[2:0];
    end
    if (plan_beats_to_page < {5'd0, issue_beats}) begin
      issue_beats = plan_beats_to_page[2:0];
    end
    if (credit < {1'b0, issue_beats}) begin
      issue_beats = credit[2:0];
    end
  end

  wire issue_last_partial = plan_partial & (plan_beats == {{(BEAT_W - 3) {1'b0}}, issue_beats});
  wire [BEAT_W-1:0] issue_bytes = {{(BEAT_W - 3) {1'b0}}, issue_beats};
  wire [24:0] next_line = {1'b0, fetch_line} + {issue_bytes, 5'd0};
  wire can_issue = plan_valid & plan_nonempty & fetch_enable & ~cmd_abort & ~fetch_stopped &
      ~fetch_halted & ~restart & ~cmd_arvalid & burst_push_ready & (issue_beats != 3'd0);

  assign burst_push = can_issue;
  assign cmd_arid = 2'd0;
  assign cmd_arsize = AXI_SIZE_32B;
  assign cmd_arburst = AXI_BURST_INCR;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_arvalid   <= 1'b0;
      cmd_araddr    <= 32'd0;
      cmd_arlen     <= 8'd0;
      cmd_rready    <= 1'b0;
      fetch_offset  <= 24'd0;
      fetch_stopped <= 1'b0;
      fetch_halted  <= 1'b0;
    end else begin
      cmd_rready <= 1'b1;
      if (cmd_arvalid && cmd_arready) begin
        cmd_arvalid <= 1'b0;
      end
      if (can_issue) begin
        cmd_arvalid <= 1'b1;
        cmd_araddr  <= plan_addr;
        cmd_arlen   <= {5'd0, issue_beats - 3'd1};
      end
      if (restart) begin
        fetch_offset  <= restart_offset;
        fetch_stopped <= 1'b0;
      end else if (can_issue) begin
        fetch_offset  <= (next_line == ring_size) ? 24'd0 : next_line[23:0];
        fetch_stopped <= issue_last_partial;
      end
      // stop on a bus error until the abort it raises has taken over
      if (cmd_abort) begin
        fetch_halted <= 1'b0;
      end else if (r_error) begin
        fetch_halted <= 1'b1;
      end
    end
  end

  // outstanding bursts, oldest first
  chd_fifo #(
      .WIDTH(BURST_ENTRY_W),
      .DEPTH(BURST_DEPTH)
  ) bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(burst_push),
      .push_ready(burst_push_ready),
      .push_data ({issue_last_partial ? plan_last_dwords : FULL_BEAT, plan_addr}),
      .pop_valid (burst_head_valid),
      .pop_ready (r_last_fire),
      .pop_data  (burst_head),
      .level     (burst_level)
  );

  // a restart turns every outstanding burst dead; dead beats are dropped
  wire [LEVEL_W-1:0] bursts_after_pop = burst_level - {{(LEVEL_W - 1) {1'b0}}, r_last_fire};
  wire [LEVEL_W-1:0] issue_count = {{(LEVEL_W - 3) {1'b0}}, issue_beats};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_bursts       <= {LEVEL_W{1'b0}};
      live_beats        <= {LEVEL_W{1'b0}};
      burst_error_seen  <= 1'b0;
      fetch_fault_valid <= 1'b0;
      fetch_fault_addr  <= 32'd0;
    end else begin
      if (restart || cmd_abort) begin
        dead_bursts <= bursts_after_pop;
        live_beats  <= {LEVEL_W{1'b0}};
      end else begin
        dead_bursts <= dead_bursts - {{(LEVEL_W - 1) {1'b0}}, r_last_fire & r_dead};
        live_beats <= live_beats + (burst_push ? issue_count : {LEVEL_W{1'b0}}) -
            {{(LEVEL_W - 1) {1'b0}}, r_live};
      end
      fetch_fault_valid <= r_error & ~burst_error_seen;
      if (r_error && !burst_error_seen) begin
        fetch_fault_addr <= burst_head[AXI_ADDR_W-1:0];
      end
      if (r_last_fire) begin
        burst_error_seen <= 1'b0;
      end else if (r_error) begin
        burst_error_seen <= 1'b1;
      end
    end
  end

  // beat buffer; a beat with an error response carries no dword
  wire [3:0] r_dwords = r_error ? 4'd0 : (cmd_rlast ? burst_head[BURST_ENTRY_W-1-:4] : FULL_BEAT);
  wire beat_push = r_live & ~restart & ~cmd_abort;
  wire [BEAT_ENTRY_W-1:0] beat_head;

  chd_fifo #(
      .WIDTH(BEAT_ENTRY_W),
      .DEPTH(BEAT_DEPTH)
  ) beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (restart | cmd_abort),
      .push_valid(beat_push),
      .push_ready(beat_push_ready),
      .push_data ({r_dwords, cmd_rdata}),
      .pop_valid (beat_valid),
      .pop_ready (beat_ready),
      .pop_data  (beat_head),
      .level     (beat_level)
  );

  assign beat_data   = beat_head[AXI_DATA_W-1:0];
  assign beat_dwords = beat_head[BEAT_ENTRY_W-1-:4];
  assign fetch_quiet = (burst_level == 0) & ~cmd_arvalid & ~burst_push;

endmodule
