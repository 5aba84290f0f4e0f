module chd_cmd_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic        cmd_arvalid,
    input logic        cmd_arready,
    input logic [31:0] cmd_araddr,
    input logic [ 7:0] cmd_arlen,
    input logic        cmd_rready,
    input logic        cmd_tok_valid,
    input logic        cmd_tok_ready,
    input logic [38:0] cmd_tok_data,
    input logic        cmd_abort,
    input logic        ahead_quiet,
    input logic        decode_fault_valid,
    input logic        fetch_fault_valid,
    input logic        fetch_queue_ready,
    input logic        fetch_pending,
    input logic        decode_pending,
    input logic        regs_enable,
    input logic [23:0] ring_head,
    input logic [23:0] fetch_offset,
    input logic        fetch_stopped,
    input logic [ 2:0] burst_level,
    input logic [ 2:0] beat_level,
    input logic [23:0] read_offset,
    input logic        dword_valid_s0,
    input logic [ 1:0] decode_packet,
    input logic        decode_head_valid,
    input logic        decode_halted,
    input logic [31:0] status_value,
    input logic [ 2:0] irq_status
);

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // nothing is accepted or offered in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid && !cmd_arvalid && !cmd_rready && !cmd_tok_valid);

  // the register slave's readies stay low in the first cycle after reset
  ready_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // register slave responses hold until taken
  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  // ring read bursts
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_arvalid && !cmd_arready |=> cmd_arvalid && $stable(
      cmd_araddr
  ) && $stable(
      cmd_arlen
  ));
  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_arvalid |-> cmd_araddr[4:0] == 5'd0);
  ar_length :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_arvalid |-> cmd_arlen < AXI_MAX_BEATS);
  ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_arvalid |-> ({1'b0, cmd_araddr[11:5]} + {1'b0, cmd_arlen[6:0]}) < 8'd128);

  // token handshake
  token_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tok_valid && !cmd_tok_ready |=> cmd_tok_valid && $stable(
      cmd_tok_data
  ));
  token_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tok_valid |-> cmd_tok_data[CTOK_KIND_LSB+:2] != 2'd3);
  draw_token_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tok_valid && cmd_tok_data[CTOK_KIND_LSB+:2] == CTOK_DRAW |->
      cmd_tok_data[CTOK_INDEX_LSB+:5] <= {2'd0, TOPO_LINE_STRIP} &&
      cmd_tok_data[CTOK_VALUE_LSB+:32] != 32'd0 && cmd_tok_data[CTOK_VALUE_LSB+24+:8] == 8'd0);
  state_token_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tok_valid && cmd_tok_data[CTOK_KIND_LSB+:2] == CTOK_STATE |->
      cmd_tok_data[CTOK_INDEX_LSB+:5] < STATE_WORDS);

  // a packet fault leaves decode only after everything ahead of it has
  // left clip and setup
  fault_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_fault_valid |-> $past(ahead_quiet, 2) && $past(ahead_quiet, 3));

  // nothing lost: every ring-read error finds room in its queue
  fetch_fault_kept :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_fault_valid |-> fetch_queue_ready);

  // with fetching on and nothing of the ring in hand, fetch and decode stand
  // at RING_HEAD, whatever stopped them before
  ring_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && !cmd_abort && burst_level == 3'd0 && !cmd_arvalid && beat_level == 3'd0 &&
      !dword_valid_s0 && decode_packet == 2'd0 && !decode_head_valid && !decode_halted |->
      fetch_offset == ring_head && read_offset == ring_head && !fetch_stopped);

  // status bits
  status_fault_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_value[STAT_FAULT] |-> status_value[STAT_IDLE] && !status_value[STAT_BUSY] &&
      status_value[STAT_DRAINING]);
  status_clear_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(status_value[STAT_FAULT]) |-> !status_value[STAT_DRAINING]);
  irq_fault_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(irq_status[IRQ_FAULT]) |-> status_value[STAT_FAULT] && status_value[STAT_IDLE]);
  irq_ring_empty_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(irq_status[IRQ_RING_EMPTY]) |-> status_value[STAT_IDLE]);

  cover_abort :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(cmd_abort));

  // a ring-read error waits in its queue while a decode fault takes the log
  c_fetch_queued :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_pending && decode_pending);

endmodule

bind chd_cmd chd_cmd_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) cmd_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .cmd_arvalid   (cmd_arvalid),
    .cmd_arready   (cmd_arready),
    .cmd_araddr    (cmd_araddr),
    .cmd_arlen     (cmd_arlen),
    .cmd_rready    (cmd_rready),
    .cmd_tok_valid (cmd_tok_valid),
    .cmd_tok_ready (cmd_tok_ready),
    .cmd_tok_data  (cmd_tok_data),
    .cmd_abort     (cmd_abort),
    .ahead_quiet   (ahead_quiet),
    .decode_fault_valid(decode_fault_valid),
    .fetch_fault_valid(fetch_fault_valid),
    .fetch_queue_ready(regs.fetch_queue_ready),
    .fetch_pending(regs.fetch_pending),
    .decode_pending(regs.decode_pending),
    .regs_enable(regs_enable),
    .ring_head(regs_ring_head),
    .fetch_offset(fetch.fetch_offset),
    .fetch_stopped(fetch.fetch_stopped),
    .burst_level(fetch.burst_level),
    .beat_level(fetch.beat_level),
    .read_offset(decode.read_offset),
    .dword_valid_s0(decode.dword_valid_s0),
    .decode_packet(decode.packet),
    .decode_head_valid(decode_head_valid),
    .decode_halted(decode.halted),
    .status_value(regs.status_value),
    .irq_status(regs.irq_status)
);
