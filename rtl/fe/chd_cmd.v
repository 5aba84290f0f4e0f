module chd_cmd (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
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
    cmd_tok_valid,
    cmd_tok_ready,
    cmd_tok_data,
    clip_count_nan,
    clip_count_culled,
    clip_count_clipped,
    setup_count_prims,
    setup_count_zero_area,
    setup_count_face,
    setup_count_off_target,
    setup_count_passes,
    bin_frame_done,
    fault_valid,
    fault_code,
    fault_pass,
    fault_prim,
    fault_addr,
    current_pass,
    units_quiet,
    units_progress,
    clip_draining,
    ahead_quiet,
    cmd_abort,
    irq,
    cmd_pass_base0,
    cmd_pass_base1,
    cmd_bin_win_base,
    cmd_bin_win_limit,
    cmd_rt_win_base,
    cmd_rt_win_limit,
    cmd_context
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

  // register slave
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  // ring reads
  output wire cmd_arvalid;
  input wire cmd_arready;
  output wire [AXI_SUB_ID_W-1:0] cmd_arid;
  output wire [AXI_ADDR_W-1:0] cmd_araddr;
  output wire [AXI_LEN_W-1:0] cmd_arlen;
  output wire [2:0] cmd_arsize;
  output wire [1:0] cmd_arburst;
  input wire cmd_rvalid;
  output wire cmd_rready;
  input wire [AXI_SUB_ID_W-1:0] cmd_rid;
  input wire [AXI_DATA_W-1:0] cmd_rdata;
  input wire [1:0] cmd_rresp;
  input wire cmd_rlast;

  // tokens to clip
  output wire cmd_tok_valid;
  input wire cmd_tok_ready;
  output wire [CTOK_W-1:0] cmd_tok_data;

  // events from the other units
  input wire clip_count_nan;
  input wire clip_count_culled;
  input wire clip_count_clipped;
  input wire setup_count_prims;
  input wire setup_count_zero_area;
  input wire setup_count_face;
  input wire setup_count_off_target;
  input wire setup_count_passes;
  input wire bin_frame_done;
  input wire fault_valid;
  input wire [FAULT_CODE_W-1:0] fault_code;
  input wire [7:0] fault_pass;
  input wire [15:0] fault_prim;
  input wire [31:0] fault_addr;
  input wire [7:0] current_pass;
  input wire units_quiet;
  input wire units_progress;
  input wire clip_draining;
  input wire ahead_quiet;

  // abort, interrupt and register values
  output wire cmd_abort;
  output wire irq;
  output wire [31:0] cmd_pass_base0;
  output wire [31:0] cmd_pass_base1;
  output wire [31:0] cmd_bin_win_base;
  output wire [31:0] cmd_bin_win_limit;
  output wire [31:0] cmd_rt_win_base;
  output wire [31:0] cmd_rt_win_limit;
  output wire [31:0] cmd_context;


  wire                  regs_enable;
  wire [          31:0] regs_ring_base;
  wire [          24:0] regs_ring_size;
  wire [          23:0] regs_ring_head;
  wire [          23:0] regs_ring_tail;
  wire                  decode_head_valid;
  wire [          23:0] decode_head;
  wire                  decode_fault_valid;
  wire [           7:0] decode_fault_code;
  wire [          31:0] decode_fault_addr;
  wire                  decode_progress;
  wire                  decode_quiet;
  wire                  fetch_fault_valid;
  wire [          31:0] fetch_fault_addr;
  wire                  fetch_quiet;
  wire                  beat_valid;
  wire                  beat_ready;
  wire [AXI_DATA_W-1:0] beat_data;
  wire [           3:0] beat_dwords;
  wire                  restart;
  wire [          23:0] restart_offset;

  chd_cmd_regs #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .clip_count_nan        (clip_count_nan),
      .clip_count_culled     (clip_count_culled),
      .clip_count_clipped    (clip_count_clipped),
      .setup_count_prims     (setup_count_prims),
      .setup_count_zero_area (setup_count_zero_area),
      .setup_count_face      (setup_count_face),
      .setup_count_off_target(setup_count_off_target),
      .setup_count_passes    (setup_count_passes),
      .bin_frame_done        (bin_frame_done),
      .fault_valid           (fault_valid),
      .fault_code            (fault_code),
      .fault_pass            (fault_pass),
      .fault_prim            (fault_prim),
      .fault_addr            (fault_addr),
      .current_pass          (current_pass),
      .units_quiet           (units_quiet),
      .units_progress        (units_progress),
      .clip_draining         (clip_draining),
      .decode_fault_valid    (decode_fault_valid),
      .decode_fault_code     (decode_fault_code),
      .decode_fault_addr     (decode_fault_addr),
      .decode_head_valid     (decode_head_valid),
      .decode_head           (decode_head),
      .decode_progress       (decode_progress),
      .decode_quiet          (decode_quiet),
      .fetch_fault_valid     (fetch_fault_valid),
      .fetch_fault_addr      (fetch_fault_addr),
      .fetch_quiet           (fetch_quiet),
      .regs_enable           (regs_enable),
      .regs_ring_base        (regs_ring_base),
      .regs_ring_size        (regs_ring_size),
      .regs_ring_head        (regs_ring_head),
      .regs_ring_tail        (regs_ring_tail),
      .cmd_abort             (cmd_abort),
      .irq                   (irq),
      .cmd_pass_base0        (cmd_pass_base0),
      .cmd_pass_base1        (cmd_pass_base1),
      .cmd_bin_win_base      (cmd_bin_win_base),
      .cmd_bin_win_limit     (cmd_bin_win_limit),
      .cmd_rt_win_base       (cmd_rt_win_base),
      .cmd_rt_win_limit      (cmd_rt_win_limit),
      .cmd_context           (cmd_context)
  );

  chd_cmd_fetch #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_arvalid      (cmd_arvalid),
      .cmd_arready      (cmd_arready),
      .cmd_arid         (cmd_arid),
      .cmd_araddr       (cmd_araddr),
      .cmd_arlen        (cmd_arlen),
      .cmd_arsize       (cmd_arsize),
      .cmd_arburst      (cmd_arburst),
      .cmd_rvalid       (cmd_rvalid),
      .cmd_rready       (cmd_rready),
      .cmd_rid          (cmd_rid),
      .cmd_rdata        (cmd_rdata),
      .cmd_rresp        (cmd_rresp),
      .cmd_rlast        (cmd_rlast),
      .fetch_enable     (regs_enable),
      .cmd_abort        (cmd_abort),
      .ring_base        (regs_ring_base),
      .ring_size        (regs_ring_size),
      .ring_tail        (regs_ring_tail),
      .restart          (restart),
      .restart_offset   (restart_offset),
      .beat_valid       (beat_valid),
      .beat_ready       (beat_ready),
      .beat_data        (beat_data),
      .beat_dwords      (beat_dwords),
      .fetch_fault_valid(fetch_fault_valid),
      .fetch_fault_addr (fetch_fault_addr),
      .fetch_quiet      (fetch_quiet)
  );

  chd_cmd_decode #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) decode (
      .clk               (clk),
      .rst_n             (rst_n),
      .decode_enable     (regs_enable),
      .cmd_abort         (cmd_abort),
      .ahead_quiet       (ahead_quiet),
      .ring_base         (regs_ring_base),
      .ring_size         (regs_ring_size),
      .ring_tail         (regs_ring_tail),
      .ring_head         (regs_ring_head),
      .beat_valid        (beat_valid),
      .beat_ready        (beat_ready),
      .beat_data         (beat_data),
      .beat_dwords       (beat_dwords),
      .restart           (restart),
      .restart_offset    (restart_offset),
      .cmd_tok_valid     (cmd_tok_valid),
      .cmd_tok_ready     (cmd_tok_ready),
      .cmd_tok_data      (cmd_tok_data),
      .decode_head_valid (decode_head_valid),
      .decode_head       (decode_head),
      .decode_fault_valid(decode_fault_valid),
      .decode_fault_code (decode_fault_code),
      .decode_fault_addr (decode_fault_addr),
      .decode_progress   (decode_progress),
      .decode_quiet      (decode_quiet)
  );

endmodule
