module chd_fe (
    clk,
    rst_n,
    vs_tvalid,
    vs_tready,
    vs_tdata,
    vs_tuser,
    vs_tlast,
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
    m_fe_awvalid,
    m_fe_awready,
    m_fe_awid,
    m_fe_awaddr,
    m_fe_awlen,
    m_fe_awsize,
    m_fe_awburst,
    m_fe_wvalid,
    m_fe_wready,
    m_fe_wdata,
    m_fe_wstrb,
    m_fe_wlast,
    m_fe_bvalid,
    m_fe_bready,
    m_fe_bid,
    m_fe_bresp,
    m_fe_arvalid,
    m_fe_arready,
    m_fe_arid,
    m_fe_araddr,
    m_fe_arlen,
    m_fe_arsize,
    m_fe_arburst,
    m_fe_rvalid,
    m_fe_rready,
    m_fe_rid,
    m_fe_rdata,
    m_fe_rresp,
    m_fe_rlast,
    irq,
    fe_pass_valid,
    fe_pass_ready,
    fe_pass_buffer,
    fe_pass_number,
    fe_pass_first,
    fe_pass_last,
    fe_pass_prims,
    fe_pass_base,
    fe_pass_rt,
    be_release_valid,
    be_release_buffer,
    be_coarse_req_valid,
    be_coarse_req_ready,
    be_coarse_req_buffer,
    be_coarse_req_row,
    fe_coarse_rsp_valid,
    fe_coarse_rsp_data,
    fe_rt_win_base,
    fe_rt_win_limit,
    be_fault_valid,
    be_fault_code,
    be_fault_pass,
    be_fault_prim,
    be_fault_addr,
    be_fault_ready,
    fe_abort,
    be_quiet,
    be_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PIXEL_W = 13;
  localparam BOX_W = 4 * PIXEL_W;
  localparam RT_W = 320;
  localparam FAULT_SETUP = 1;
  localparam FAULT_EVICT = 2;
  localparam FAULT_FILL = 3;
  localparam FAULT_BE = 4;
  localparam REQUESTERS = 3;

  input wire clk;
  input wire rst_n;

  // vertex stream
  input wire vs_tvalid;
  output wire vs_tready;
  input wire [VS_DATA_W-1:0] vs_tdata;
  input wire [0:0] vs_tuser;
  input wire vs_tlast;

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

  // front-end master
  output wire m_fe_awvalid;
  input wire m_fe_awready;
  output wire [AXI_ID_W-1:0] m_fe_awid;
  output wire [AXI_ADDR_W-1:0] m_fe_awaddr;
  output wire [AXI_LEN_W-1:0] m_fe_awlen;
  output wire [2:0] m_fe_awsize;
  output wire [1:0] m_fe_awburst;
  output wire m_fe_wvalid;
  input wire m_fe_wready;
  output wire [AXI_DATA_W-1:0] m_fe_wdata;
  output wire [AXI_STRB_W-1:0] m_fe_wstrb;
  output wire m_fe_wlast;
  input wire m_fe_bvalid;
  output wire m_fe_bready;
  input wire [AXI_ID_W-1:0] m_fe_bid;
  input wire [1:0] m_fe_bresp;
  output wire m_fe_arvalid;
  input wire m_fe_arready;
  output wire [AXI_ID_W-1:0] m_fe_arid;
  output wire [AXI_ADDR_W-1:0] m_fe_araddr;
  output wire [AXI_LEN_W-1:0] m_fe_arlen;
  output wire [2:0] m_fe_arsize;
  output wire [1:0] m_fe_arburst;
  input wire m_fe_rvalid;
  output wire m_fe_rready;
  input wire [AXI_ID_W-1:0] m_fe_rid;
  input wire [AXI_DATA_W-1:0] m_fe_rdata;
  input wire [1:0] m_fe_rresp;
  input wire m_fe_rlast;

  output wire irq;

  // pass descriptor and release
  output wire fe_pass_valid;
  input wire fe_pass_ready;
  output wire fe_pass_buffer;
  output wire [7:0] fe_pass_number;
  output wire fe_pass_first;
  output wire fe_pass_last;
  output wire [PRIM_COUNT_W-1:0] fe_pass_prims;
  output wire [AXI_ADDR_W-1:0] fe_pass_base;
  output wire [RT_W-1:0] fe_pass_rt;
  input wire be_release_valid;
  input wire be_release_buffer;

  // coarse reads
  input wire be_coarse_req_valid;
  output wire be_coarse_req_ready;
  input wire be_coarse_req_buffer;
  input wire [BLOCK_W-1:0] be_coarse_req_row;
  output wire fe_coarse_rsp_valid;
  output wire [COARSE_ROW_W-1:0] fe_coarse_rsp_data;

  output wire [AXI_ADDR_W-1:0] fe_rt_win_base;
  output wire [AXI_ADDR_W-1:0] fe_rt_win_limit;

  // faults and abort
  input wire be_fault_valid;
  input wire [FAULT_CODE_W-1:0] be_fault_code;
  input wire [7:0] be_fault_pass;
  input wire [15:0] be_fault_prim;
  input wire [AXI_ADDR_W-1:0] be_fault_addr;
  output wire be_fault_ready;
  output reg fe_abort;
  input wire be_quiet;
  input wire be_progress;

  // command unit
  wire cmd_arvalid;
  wire cmd_arready;
  wire [AXI_SUB_ID_W-1:0] cmd_arid;
  wire [AXI_ADDR_W-1:0] cmd_araddr;
  wire [AXI_LEN_W-1:0] cmd_arlen;
  wire [2:0] cmd_arsize;
  wire [1:0] cmd_arburst;
  wire cmd_rvalid;
  wire cmd_rready;
  wire [AXI_SUB_ID_W-1:0] cmd_rid;
  wire [AXI_DATA_W-1:0] cmd_rdata;
  wire [1:0] cmd_rresp;
  wire cmd_rlast;
  wire cmd_tok_valid;
  wire cmd_tok_ready;
  wire [CTOK_W-1:0] cmd_tok_data;
  wire clip_count_nan;
  wire clip_count_culled;
  wire clip_count_clipped;
  wire setup_count_prims;
  wire setup_count_zero_area;
  wire setup_count_face;
  wire setup_count_off_target;
  wire setup_count_passes;
  wire bin_frame_done;
  wire fault_valid;
  wire [FAULT_CODE_W-1:0] fault_code;
  wire [7:0] fault_pass;
  wire [15:0] fault_prim;
  wire [AXI_ADDR_W-1:0] fault_addr;
  wire [7:0] current_pass;
  reg units_quiet;
  reg units_progress;
  wire clip_draining;
  reg ahead_quiet;
  wire faults_quiet;
  wire cmd_abort;
  wire [AXI_ADDR_W-1:0] cmd_pass_base0;
  wire [AXI_ADDR_W-1:0] cmd_pass_base1;
  wire [AXI_ADDR_W-1:0] cmd_bin_win_base;
  wire [AXI_ADDR_W-1:0] cmd_bin_win_limit;

  /* verilator lint_off UNUSEDSIGNAL */
  // the context register is added to fault records inside cmd
  wire [31:0] cmd_context;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_cmd #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_cmd (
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
      .cmd_arvalid           (cmd_arvalid),
      .cmd_arready           (cmd_arready),
      .cmd_arid              (cmd_arid),
      .cmd_araddr            (cmd_araddr),
      .cmd_arlen             (cmd_arlen),
      .cmd_arsize            (cmd_arsize),
      .cmd_arburst           (cmd_arburst),
      .cmd_rvalid            (cmd_rvalid),
      .cmd_rready            (cmd_rready),
      .cmd_rid               (cmd_rid),
      .cmd_rdata             (cmd_rdata),
      .cmd_rresp             (cmd_rresp),
      .cmd_rlast             (cmd_rlast),
      .cmd_tok_valid         (cmd_tok_valid),
      .cmd_tok_ready         (cmd_tok_ready),
      .cmd_tok_data          (cmd_tok_data),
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
      .ahead_quiet           (ahead_quiet),
      .cmd_abort             (cmd_abort),
      .irq                   (irq),
      .cmd_pass_base0        (cmd_pass_base0),
      .cmd_pass_base1        (cmd_pass_base1),
      .cmd_bin_win_base      (cmd_bin_win_base),
      .cmd_bin_win_limit     (cmd_bin_win_limit),
      .cmd_rt_win_base       (fe_rt_win_base),
      .cmd_rt_win_limit      (fe_rt_win_limit),
      .cmd_context           (cmd_context)
  );

  // back-end abort
  // The back end leaves its abort as soon as it is quiet, inside the front
  // end's abort, so the clean-up it runs at the end of an abort is over
  // before the block reads idle. No pass reaches it until the fault clear.
  // Each step waits for the back end to stay quiet for three cycles, counted
  // from the second clock of the abort, when the back end's abort is raised.
  reg abort_seen;
  reg be_abort_done;
  reg be_settled;
  reg [1:0] be_quiet_count;
  wire be_step = be_quiet_count == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_abort_done  <= 1'b0;
      be_settled     <= 1'b0;
      be_quiet_count <= 2'd0;
    end else begin
      if (!cmd_abort) begin
        be_abort_done <= 1'b0;
        be_settled    <= 1'b0;
      end else if (be_step) begin
        be_abort_done <= 1'b1;
        be_settled    <= be_abort_done;
      end
      if (!cmd_abort || !abort_seen || be_settled || be_step || !be_quiet) begin
        be_quiet_count <= 2'd0;
      end else begin
        be_quiet_count <= be_quiet_count + 2'd1;
      end
    end
  end

  // The back end's abort is a register, so no pin of a unit reaches it
  // through this logic. It rises a clock after cmd's, as the front-end units
  // see it, and falls in the clock that be_abort_done is set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_abort <= 1'b0;
    end else begin
      fe_abort <= cmd_abort & ~be_abort_done & ~be_step;
    end
  end

  // primitive assembly, cull and viewport
  wire clip_tok_valid;
  wire clip_tok_ready;
  wire [STOK_W-1:0] clip_tok_data;
  wire clip_fault_valid;
  wire [FAULT_CODE_W-1:0] clip_fault_code;
  wire [7:0] clip_fault_pass;
  wire [15:0] clip_fault_prim;
  wire [AXI_ADDR_W-1:0] clip_fault_addr;
  wire clip_quiet;
  wire clip_progress;

  chd_clip #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_clip (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_tok_valid     (cmd_tok_valid),
      .cmd_tok_ready     (cmd_tok_ready),
      .cmd_tok_data      (cmd_tok_data),
      .vs_tvalid         (vs_tvalid),
      .vs_tready         (vs_tready),
      .vs_tdata          (vs_tdata),
      .vs_tuser          (vs_tuser),
      .vs_tlast          (vs_tlast),
      .clip_tok_valid    (clip_tok_valid),
      .clip_tok_ready    (clip_tok_ready),
      .clip_tok_data     (clip_tok_data),
      .cmd_abort         (cmd_abort),
      .clip_count_nan    (clip_count_nan),
      .clip_count_culled (clip_count_culled),
      .clip_count_clipped(clip_count_clipped),
      .clip_fault_valid  (clip_fault_valid),
      .clip_fault_code   (clip_fault_code),
      .clip_fault_pass   (clip_fault_pass),
      .clip_fault_prim   (clip_fault_prim),
      .clip_fault_addr   (clip_fault_addr),
      .clip_quiet        (clip_quiet),
      .clip_progress     (clip_progress),
      .clip_draining     (clip_draining)
  );

  // triangle setup and record writer
  wire setup_grant_valid;
  wire bin_grant_ready;
  wire bin_grant_buffer;
  wire btok_valid;
  wire btok_ready;
  wire btok_kind;
  wire btok_buffer;
  wire [PRIM_ID_W-1:0] btok_id;
  wire [BOX_W-1:0] btok_box;
  wire [21:0] btok_rt_max;
  wire [3*EDGE_W-1:0] btok_edges;
  wire [7:0] btok_number;
  wire btok_first;
  wire btok_last;
  wire [PRIM_COUNT_W-1:0] btok_prims;
  wire [AXI_ADDR_W-1:0] btok_base;
  wire [RT_W-1:0] btok_rt;
  wire setup_records_done_valid;
  wire setup_records_done_buffer;
  wire setup_fault_valid;
  wire [FAULT_CODE_W-1:0] setup_fault_code;
  wire [7:0] setup_fault_pass;
  wire [15:0] setup_fault_prim;
  wire [AXI_ADDR_W-1:0] setup_fault_addr;
  wire setup_quiet;
  wire setup_progress;

  // fault report queues and the response channels they hold
  wire [4:0] fault_ready;
  wire framing_pending;
  wire record_bready;
  wire mask_bready;
  wire mask_rready;

  // requester ports of the master arbiters, FE_REQ_CMD, FE_REQ_RECORD, FE_REQ_MASK
  wire [REQUESTERS-1:0] req_awvalid;
  wire [REQUESTERS-1:0] req_awready;
  wire [REQUESTERS*AXI_SUB_ID_W-1:0] req_awid;
  wire [REQUESTERS*AXI_ADDR_W-1:0] req_awaddr;
  wire [REQUESTERS*AXI_LEN_W-1:0] req_awlen;
  wire [REQUESTERS*3-1:0] req_awsize;
  wire [REQUESTERS*2-1:0] req_awburst;
  wire [REQUESTERS-1:0] req_wvalid;
  wire [REQUESTERS-1:0] req_wready;
  wire [REQUESTERS*AXI_DATA_W-1:0] req_wdata;
  wire [REQUESTERS*AXI_STRB_W-1:0] req_wstrb;
  wire [REQUESTERS-1:0] req_wlast;
  wire [REQUESTERS-1:0] req_bvalid;
  wire [REQUESTERS-1:0] req_bready;
  wire [REQUESTERS*AXI_SUB_ID_W-1:0] req_bid;
  wire [REQUESTERS*2-1:0] req_bresp;
  wire [REQUESTERS-1:0] req_arvalid;
  wire [REQUESTERS-1:0] req_arready;
  wire [REQUESTERS*AXI_SUB_ID_W-1:0] req_arid;
  wire [REQUESTERS*AXI_ADDR_W-1:0] req_araddr;
  wire [REQUESTERS*AXI_LEN_W-1:0] req_arlen;
  wire [REQUESTERS*3-1:0] req_arsize;
  wire [REQUESTERS*2-1:0] req_arburst;
  wire [REQUESTERS-1:0] req_rvalid;
  wire [REQUESTERS-1:0] req_rready;
  wire [REQUESTERS*AXI_SUB_ID_W-1:0] req_rid;
  wire [REQUESTERS*AXI_DATA_W-1:0] req_rdata;
  wire [REQUESTERS*2-1:0] req_rresp;
  wire [REQUESTERS-1:0] req_rlast;

  chd_setup #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_setup (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .stok_valid               (clip_tok_valid),
      .stok_ready               (clip_tok_ready),
      .stok_data                (clip_tok_data),
      .reg_pass_base0           (cmd_pass_base0),
      .reg_pass_base1           (cmd_pass_base1),
      .reg_bin_win_base         (cmd_bin_win_base),
      .reg_bin_win_limit        (cmd_bin_win_limit),
      .setup_grant_valid        (setup_grant_valid),
      .bin_grant_ready          (bin_grant_ready),
      .bin_grant_buffer         (bin_grant_buffer),
      .btok_valid               (btok_valid),
      .btok_ready               (btok_ready),
      .btok_kind                (btok_kind),
      .btok_buffer              (btok_buffer),
      .btok_id                  (btok_id),
      .btok_box                 (btok_box),
      .btok_rt_max              (btok_rt_max),
      .btok_edges               (btok_edges),
      .btok_number              (btok_number),
      .btok_first               (btok_first),
      .btok_last                (btok_last),
      .btok_prims               (btok_prims),
      .btok_base                (btok_base),
      .btok_rt                  (btok_rt),
      .rec_awvalid              (req_awvalid[FE_REQ_RECORD]),
      .rec_awready              (req_awready[FE_REQ_RECORD]),
      .rec_awid                 (req_awid[FE_REQ_RECORD*AXI_SUB_ID_W+:AXI_SUB_ID_W]),
      .rec_awaddr               (req_awaddr[FE_REQ_RECORD*AXI_ADDR_W+:AXI_ADDR_W]),
      .rec_awlen                (req_awlen[FE_REQ_RECORD*AXI_LEN_W+:AXI_LEN_W]),
      .rec_awsize               (req_awsize[FE_REQ_RECORD*3+:3]),
      .rec_awburst              (req_awburst[FE_REQ_RECORD*2+:2]),
      .rec_wvalid               (req_wvalid[FE_REQ_RECORD]),
      .rec_wready               (req_wready[FE_REQ_RECORD]),
      .rec_wdata                (req_wdata[FE_REQ_RECORD*AXI_DATA_W+:AXI_DATA_W]),
      .rec_wstrb                (req_wstrb[FE_REQ_RECORD*AXI_STRB_W+:AXI_STRB_W]),
      .rec_wlast                (req_wlast[FE_REQ_RECORD]),
      .rec_bvalid               (req_bvalid[FE_REQ_RECORD]),
      .rec_bready               (record_bready),
      .rec_bid                  (req_bid[FE_REQ_RECORD*AXI_SUB_ID_W+:AXI_SUB_ID_W]),
      .rec_bresp                (req_bresp[FE_REQ_RECORD*2+:2]),
      .setup_records_done_valid (setup_records_done_valid),
      .setup_records_done_buffer(setup_records_done_buffer),
      .setup_fault_valid        (setup_fault_valid),
      .setup_fault_code         (setup_fault_code),
      .setup_fault_pass         (setup_fault_pass),
      .setup_fault_prim         (setup_fault_prim),
      .setup_fault_addr         (setup_fault_addr),
      .setup_fault_ready        (fault_ready[FAULT_SETUP]),
      .setup_count_prims        (setup_count_prims),
      .setup_count_zero_area    (setup_count_zero_area),
      .setup_count_face         (setup_count_face),
      .setup_count_off_target   (setup_count_off_target),
      .setup_count_passes       (setup_count_passes),
      .setup_current_pass       (current_pass),
      .fe_abort                 (cmd_abort),
      .setup_quiet              (setup_quiet),
      .setup_progress           (setup_progress)
  );

  // binning and pass buffers
  wire mrec_valid;
  wire mrec_ready;
  wire mrec_kind;
  wire mrec_buffer;
  wire [PRIM_ID_W-1:0] mrec_id;
  wire [BLOCK_W-1:0] mrec_block;
  wire [BLOCK_TILES-1:0] mrec_tiles;
  wire mask_flush_done_valid;
  wire mask_flush_done_buffer;
  wire [1:0] bin_free;
  wire [15:0] bin_buffer_pass;
  wire bin_quiet;
  wire bin_progress;

  wire fault_report;
  reg abort_drained;

  chd_bin #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_bin (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .setup_grant_valid        (setup_grant_valid),
      .bin_grant_ready          (bin_grant_ready),
      .bin_grant_buffer         (bin_grant_buffer),
      .btok_valid               (btok_valid),
      .btok_ready               (btok_ready),
      .btok_kind                (btok_kind),
      .btok_buffer              (btok_buffer),
      .btok_id                  (btok_id),
      .btok_box                 (btok_box),
      .btok_rt_max              (btok_rt_max),
      .btok_edges               (btok_edges),
      .btok_number              (btok_number),
      .btok_first               (btok_first),
      .btok_last                (btok_last),
      .btok_prims               (btok_prims),
      .btok_base                (btok_base),
      .btok_rt                  (btok_rt),
      .setup_records_done_valid (setup_records_done_valid),
      .setup_records_done_buffer(setup_records_done_buffer),
      .mrec_valid               (mrec_valid),
      .mrec_ready               (mrec_ready),
      .mrec_kind                (mrec_kind),
      .mrec_buffer              (mrec_buffer),
      .mrec_id                  (mrec_id),
      .mrec_block               (mrec_block),
      .mrec_tiles               (mrec_tiles),
      .mask_flush_done_valid    (mask_flush_done_valid),
      .mask_flush_done_buffer   (mask_flush_done_buffer),
      .fe_pass_valid            (fe_pass_valid),
      .fe_pass_ready            (fe_pass_ready),
      .fe_pass_buffer           (fe_pass_buffer),
      .fe_pass_number           (fe_pass_number),
      .fe_pass_first            (fe_pass_first),
      .fe_pass_last             (fe_pass_last),
      .fe_pass_prims            (fe_pass_prims),
      .fe_pass_base             (fe_pass_base),
      .fe_pass_rt               (fe_pass_rt),
      .be_release_valid         (be_release_valid),
      .be_release_buffer        (be_release_buffer),
      .bin_free                 (bin_free),
      .bin_buffer_pass          (bin_buffer_pass),
      .bin_frame_done           (bin_frame_done),
      .fe_abort                 (cmd_abort),
      .fe_fault_report          (fault_report),
      .abort_drained            (abort_drained),
      .bin_quiet                (bin_quiet),
      .bin_progress             (bin_progress)
  );

  // masks
  wire mask_evict_fault_valid;
  wire [FAULT_CODE_W-1:0] mask_evict_fault_code;
  wire [7:0] mask_evict_fault_pass;
  wire [15:0] mask_evict_fault_prim;
  wire [AXI_ADDR_W-1:0] mask_evict_fault_addr;
  wire mask_fill_fault_valid;
  wire [FAULT_CODE_W-1:0] mask_fill_fault_code;
  wire [7:0] mask_fill_fault_pass;
  wire [15:0] mask_fill_fault_prim;
  wire [AXI_ADDR_W-1:0] mask_fill_fault_addr;
  wire mask_quiet;
  wire mask_progress;

  chd_mask #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_mask (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mrec_valid            (mrec_valid),
      .mrec_ready            (mrec_ready),
      .mrec_kind             (mrec_kind),
      .mrec_buffer           (mrec_buffer),
      .mrec_id               (mrec_id),
      .mrec_block            (mrec_block),
      .mrec_tiles            (mrec_tiles),
      .mask_flush_done_valid (mask_flush_done_valid),
      .mask_flush_done_buffer(mask_flush_done_buffer),
      .bin_free              (bin_free),
      .bin_buffer_pass       (bin_buffer_pass),
      .reg_pass_base0        (cmd_pass_base0),
      .reg_pass_base1        (cmd_pass_base1),
      .reg_bin_win_base      (cmd_bin_win_base),
      .reg_bin_win_limit     (cmd_bin_win_limit),
      .be_coarse_req_valid   (be_coarse_req_valid),
      .be_coarse_req_ready   (be_coarse_req_ready),
      .be_coarse_req_buffer  (be_coarse_req_buffer),
      .be_coarse_req_row     (be_coarse_req_row),
      .fe_coarse_rsp_valid   (fe_coarse_rsp_valid),
      .fe_coarse_rsp_data    (fe_coarse_rsp_data),
      .mask_awvalid          (req_awvalid[FE_REQ_MASK]),
      .mask_awready          (req_awready[FE_REQ_MASK]),
      .mask_awid             (req_awid[FE_REQ_MASK*AXI_SUB_ID_W+:AXI_SUB_ID_W]),
      .mask_awaddr           (req_awaddr[FE_REQ_MASK*AXI_ADDR_W+:AXI_ADDR_W]),
      .mask_awlen            (req_awlen[FE_REQ_MASK*AXI_LEN_W+:AXI_LEN_W]),
      .mask_awsize           (req_awsize[FE_REQ_MASK*3+:3]),
      .mask_awburst          (req_awburst[FE_REQ_MASK*2+:2]),
      .mask_wvalid           (req_wvalid[FE_REQ_MASK]),
      .mask_wready           (req_wready[FE_REQ_MASK]),
      .mask_wdata            (req_wdata[FE_REQ_MASK*AXI_DATA_W+:AXI_DATA_W]),
      .mask_wstrb            (req_wstrb[FE_REQ_MASK*AXI_STRB_W+:AXI_STRB_W]),
      .mask_wlast            (req_wlast[FE_REQ_MASK]),
      .mask_bvalid           (req_bvalid[FE_REQ_MASK]),
      .mask_bready           (mask_bready),
      .mask_bid              (req_bid[FE_REQ_MASK*AXI_SUB_ID_W+:AXI_SUB_ID_W]),
      .mask_bresp            (req_bresp[FE_REQ_MASK*2+:2]),
      .mask_arvalid          (req_arvalid[FE_REQ_MASK]),
      .mask_arready          (req_arready[FE_REQ_MASK]),
      .mask_arid             (req_arid[FE_REQ_MASK*AXI_SUB_ID_W+:AXI_SUB_ID_W]),
      .mask_araddr           (req_araddr[FE_REQ_MASK*AXI_ADDR_W+:AXI_ADDR_W]),
      .mask_arlen            (req_arlen[FE_REQ_MASK*AXI_LEN_W+:AXI_LEN_W]),
      .mask_arsize           (req_arsize[FE_REQ_MASK*3+:3]),
      .mask_arburst          (req_arburst[FE_REQ_MASK*2+:2]),
      .mask_rvalid           (req_rvalid[FE_REQ_MASK]),
      .mask_rready           (mask_rready),
      .mask_rid              (req_rid[FE_REQ_MASK*AXI_SUB_ID_W+:AXI_SUB_ID_W]),
      .mask_rdata            (req_rdata[FE_REQ_MASK*AXI_DATA_W+:AXI_DATA_W]),
      .mask_rresp            (req_rresp[FE_REQ_MASK*2+:2]),
      .mask_rlast            (req_rlast[FE_REQ_MASK]),
      .mask_evict_fault_valid(mask_evict_fault_valid),
      .mask_evict_fault_code (mask_evict_fault_code),
      .mask_evict_fault_pass (mask_evict_fault_pass),
      .mask_evict_fault_prim (mask_evict_fault_prim),
      .mask_evict_fault_addr (mask_evict_fault_addr),
      .mask_evict_fault_ready(fault_ready[FAULT_EVICT]),
      .mask_fill_fault_valid (mask_fill_fault_valid),
      .mask_fill_fault_code  (mask_fill_fault_code),
      .mask_fill_fault_pass  (mask_fill_fault_pass),
      .mask_fill_fault_prim  (mask_fill_fault_prim),
      .mask_fill_fault_addr  (mask_fill_fault_addr),
      .mask_fill_fault_ready (fault_ready[FAULT_FILL]),
      .fe_abort              (cmd_abort),
      .mask_quiet            (mask_quiet),
      .mask_progress         (mask_progress)
  );

  // Status for bin and cmd comes from registers, so no pin of one unit
  // reaches another through this logic. A quiet register shows the clock
  // before, so a token that cmd hands to clip in that clock, which clip's own
  // registered quiet shows only a clock later, keeps both quiets low. The
  // first clock of an abort also reads not quiet, because the units take the
  // abort through a register of their own.
  reg  token_handed;
  wire token_moving = cmd_tok_valid | token_handed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_handed   <= 1'b0;
      abort_seen     <= 1'b0;
      ahead_quiet    <= 1'b1;
      abort_drained  <= 1'b0;
      units_quiet    <= 1'b1;
      units_progress <= 1'b0;
    end else begin
      token_handed <= cmd_tok_valid & cmd_tok_ready;
      abort_seen <= cmd_abort;
      ahead_quiet <= clip_quiet & setup_quiet & ~framing_pending & faults_quiet & ~token_moving;
      abort_drained <= clip_quiet & setup_quiet & mask_quiet & be_quiet & be_settled;
      units_quiet <= clip_quiet & setup_quiet & bin_quiet & mask_quiet & be_quiet & faults_quiet &
          ~framing_pending & ~token_moving & ~(cmd_abort & ~abort_seen);
      units_progress <= clip_progress | setup_progress | bin_progress | mask_progress | be_progress;
    end
  end

  // ring reads on the read arbiter; cmd never writes and setup never reads
  assign req_arvalid[FE_REQ_CMD] = cmd_arvalid;
  assign cmd_arready = req_arready[FE_REQ_CMD];
  assign req_arid[FE_REQ_CMD*AXI_SUB_ID_W+:AXI_SUB_ID_W] = cmd_arid;
  assign req_araddr[FE_REQ_CMD*AXI_ADDR_W+:AXI_ADDR_W] = cmd_araddr;
  assign req_arlen[FE_REQ_CMD*AXI_LEN_W+:AXI_LEN_W] = cmd_arlen;
  assign req_arsize[FE_REQ_CMD*3+:3] = cmd_arsize;
  assign req_arburst[FE_REQ_CMD*2+:2] = cmd_arburst;
  assign cmd_rvalid = req_rvalid[FE_REQ_CMD];
  assign req_rready[FE_REQ_CMD] = cmd_rready;
  assign cmd_rid = req_rid[FE_REQ_CMD*AXI_SUB_ID_W+:AXI_SUB_ID_W];
  assign cmd_rdata = req_rdata[FE_REQ_CMD*AXI_DATA_W+:AXI_DATA_W];
  assign cmd_rresp = req_rresp[FE_REQ_CMD*2+:2];
  assign cmd_rlast = req_rlast[FE_REQ_CMD];

  assign req_awvalid[FE_REQ_CMD] = 1'b0;
  assign req_awid[FE_REQ_CMD*AXI_SUB_ID_W+:AXI_SUB_ID_W] = {AXI_SUB_ID_W{1'b0}};
  assign req_awaddr[FE_REQ_CMD*AXI_ADDR_W+:AXI_ADDR_W] = {AXI_ADDR_W{1'b0}};
  assign req_awlen[FE_REQ_CMD*AXI_LEN_W+:AXI_LEN_W] = {AXI_LEN_W{1'b0}};
  assign req_awsize[FE_REQ_CMD*3+:3] = AXI_SIZE_32B;
  assign req_awburst[FE_REQ_CMD*2+:2] = AXI_BURST_INCR;
  assign req_wvalid[FE_REQ_CMD] = 1'b0;
  assign req_wdata[FE_REQ_CMD*AXI_DATA_W+:AXI_DATA_W] = {AXI_DATA_W{1'b0}};
  assign req_wstrb[FE_REQ_CMD*AXI_STRB_W+:AXI_STRB_W] = {AXI_STRB_W{1'b0}};
  assign req_wlast[FE_REQ_CMD] = 1'b0;
  assign req_bready[FE_REQ_CMD] = 1'b1;

  assign req_arvalid[FE_REQ_RECORD] = 1'b0;
  assign req_arid[FE_REQ_RECORD*AXI_SUB_ID_W+:AXI_SUB_ID_W] = {AXI_SUB_ID_W{1'b0}};
  assign req_araddr[FE_REQ_RECORD*AXI_ADDR_W+:AXI_ADDR_W] = {AXI_ADDR_W{1'b0}};
  assign req_arlen[FE_REQ_RECORD*AXI_LEN_W+:AXI_LEN_W] = {AXI_LEN_W{1'b0}};
  assign req_arsize[FE_REQ_RECORD*3+:3] = AXI_SIZE_32B;
  assign req_arburst[FE_REQ_RECORD*2+:2] = AXI_BURST_INCR;
  assign req_rready[FE_REQ_RECORD] = 1'b1;

  /* verilator lint_off UNUSEDSIGNAL */
  // tied-off requester ports
  wire unused_ports = req_awready[FE_REQ_CMD] | req_wready[FE_REQ_CMD] | req_bvalid[FE_REQ_CMD] |
      (|req_bid[FE_REQ_CMD*AXI_SUB_ID_W+:AXI_SUB_ID_W]) | (|req_bresp[FE_REQ_CMD*2+:2]) |
      req_arready[FE_REQ_RECORD] | req_rvalid[FE_REQ_RECORD] |
      (|req_rid[FE_REQ_RECORD*AXI_SUB_ID_W+:AXI_SUB_ID_W]) |
      (|req_rdata[FE_REQ_RECORD*AXI_DATA_W+:AXI_DATA_W]) | (|req_rresp[FE_REQ_RECORD*2+:2]) |
      req_rlast[FE_REQ_RECORD];
  /* verilator lint_on UNUSEDSIGNAL */

  // front-end master
  chd_axi_wr_arb #(
      .REQUESTERS(REQUESTERS),
      .ID_WIDTH  (AXI_SUB_ID_W),
      .GATE_READY(0)
  ) u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_awvalid(req_awvalid),
      .req_awready(req_awready),
      .req_awid   (req_awid),
      .req_awaddr (req_awaddr),
      .req_awlen  (req_awlen),
      .req_awsize (req_awsize),
      .req_awburst(req_awburst),
      .req_wvalid (req_wvalid),
      .req_wready (req_wready),
      .req_wdata  (req_wdata),
      .req_wstrb  (req_wstrb),
      .req_wlast  (req_wlast),
      .req_bvalid (req_bvalid),
      .req_bready (req_bready),
      .req_bid    (req_bid),
      .req_bresp  (req_bresp),
      .m_awvalid  (m_fe_awvalid),
      .m_awready  (m_fe_awready),
      .m_awid     (m_fe_awid),
      .m_awaddr   (m_fe_awaddr),
      .m_awlen    (m_fe_awlen),
      .m_awsize   (m_fe_awsize),
      .m_awburst  (m_fe_awburst),
      .m_wvalid   (m_fe_wvalid),
      .m_wready   (m_fe_wready),
      .m_wdata    (m_fe_wdata),
      .m_wstrb    (m_fe_wstrb),
      .m_wlast    (m_fe_wlast),
      .m_bvalid   (m_fe_bvalid),
      .m_bready   (m_fe_bready),
      .m_bid      (m_fe_bid),
      .m_bresp    (m_fe_bresp)
  );

  chd_axi_rd_arb #(
      .REQUESTERS(REQUESTERS),
      .ID_WIDTH  (AXI_SUB_ID_W),
      .GATE_READY(0)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_arvalid(req_arvalid),
      .req_arready(req_arready),
      .req_arid   (req_arid),
      .req_araddr (req_araddr),
      .req_arlen  (req_arlen),
      .req_arsize (req_arsize),
      .req_arburst(req_arburst),
      .req_rvalid (req_rvalid),
      .req_rready (req_rready),
      .req_rid    (req_rid),
      .req_rdata  (req_rdata),
      .req_rresp  (req_rresp),
      .req_rlast  (req_rlast),
      .m_arvalid  (m_fe_arvalid),
      .m_arready  (m_fe_arready),
      .m_arid     (m_fe_arid),
      .m_araddr   (m_fe_araddr),
      .m_arlen    (m_fe_arlen),
      .m_arsize   (m_fe_arsize),
      .m_arburst  (m_fe_arburst),
      .m_rvalid   (m_fe_rvalid),
      .m_rready   (m_fe_rready),
      .m_rid      (m_fe_rid),
      .m_rdata    (m_fe_rdata),
      .m_rresp    (m_fe_rresp),
      .m_rlast    (m_fe_rlast)
  );

  // fault reports from clip, setup, mask writes and reads and the back end;
  // clip has no pass number of its own, so cmd gives its framing report the
  // current pass
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] clip_pass_unused = clip_fault_pass;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [4:0] report_valid = {
    be_fault_valid,
    mask_fill_fault_valid,
    mask_evict_fault_valid,
    setup_fault_valid,
    clip_fault_valid
  };
  wire [5*FAULT_CODE_W-1:0] report_code = {
    be_fault_code, mask_fill_fault_code, mask_evict_fault_code, setup_fault_code, clip_fault_code
  };
  wire [5*8-1:0] report_pass = {
    be_fault_pass, mask_fill_fault_pass, mask_evict_fault_pass, setup_fault_pass, current_pass
  };
  wire [5*16-1:0] report_prim = {
    be_fault_prim, mask_fill_fault_prim, mask_evict_fault_prim, setup_fault_prim, clip_fault_prim
  };
  wire [5*AXI_ADDR_W-1:0] report_addr = {
    be_fault_addr, mask_fill_fault_addr, mask_evict_fault_addr, setup_fault_addr, clip_fault_addr
  };

  chd_fe_faults u_faults (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_abort       (cmd_abort),
      .setup_quiet    (setup_quiet),
      .source_valid   (report_valid),
      .source_code    (report_code),
      .source_pass    (report_pass),
      .source_prim    (report_prim),
      .source_addr    (report_addr),
      .source_ready   (fault_ready),
      .framing_pending(framing_pending),
      .fault_report   (fault_report),
      .fault_valid    (fault_valid),
      .fault_code     (fault_code),
      .fault_pass     (fault_pass),
      .fault_prim     (fault_prim),
      .fault_addr     (fault_addr),
      .faults_quiet   (faults_quiet)
  );

  // setup and mask take a response only while the report queue of its
  // channel has room
  assign req_bready[FE_REQ_RECORD] = record_bready & fault_ready[FAULT_SETUP];
  assign req_bready[FE_REQ_MASK] = mask_bready & fault_ready[FAULT_EVICT];
  assign req_rready[FE_REQ_MASK] = mask_rready & fault_ready[FAULT_FILL];
  assign be_fault_ready = fault_ready[FAULT_BE];

endmodule
