module chd_fe_core_bench (
    clk,
    rst_n,
    stok_valid,
    stok_ready,
    stok_data,
    reg_pass_base0,
    reg_pass_base1,
    reg_bin_win_base,
    reg_bin_win_limit,
    fe_abort,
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
    setup_fault_valid,
    setup_fault_code,
    setup_fault_pass,
    setup_fault_prim,
    setup_fault_addr,
    mask_fault_valid,
    mask_fault_code,
    mask_fault_pass,
    mask_fault_prim,
    mask_fault_addr,
    setup_count_prims,
    setup_count_zero_area,
    setup_count_face,
    setup_count_off_target,
    setup_count_passes,
    current_pass,
    bin_frame_done,
    core_quiet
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
  localparam REQUESTERS = 3;

  input wire clk;
  input wire rst_n;
  input wire stok_valid;
  output wire stok_ready;
  input wire [STOK_W-1:0] stok_data;
  input wire [AXI_ADDR_W-1:0] reg_pass_base0;
  input wire [AXI_ADDR_W-1:0] reg_pass_base1;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_base;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_limit;
  input wire fe_abort;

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
  input wire be_coarse_req_valid;
  output wire be_coarse_req_ready;
  input wire be_coarse_req_buffer;
  input wire [BLOCK_W-1:0] be_coarse_req_row;
  output wire fe_coarse_rsp_valid;
  output wire [COARSE_ROW_W-1:0] fe_coarse_rsp_data;

  output wire setup_fault_valid;
  output wire [FAULT_CODE_W-1:0] setup_fault_code;
  output wire [7:0] setup_fault_pass;
  output wire [15:0] setup_fault_prim;
  output wire [AXI_ADDR_W-1:0] setup_fault_addr;
  output wire mask_fault_valid;
  output wire [FAULT_CODE_W-1:0] mask_fault_code;
  output wire [7:0] mask_fault_pass;
  output wire [15:0] mask_fault_prim;
  output wire [AXI_ADDR_W-1:0] mask_fault_addr;
  output wire setup_count_prims;
  output wire setup_count_zero_area;
  output wire setup_count_face;
  output wire setup_count_off_target;
  output wire setup_count_passes;
  output wire [7:0] current_pass;
  output wire bin_frame_done;
  output wire core_quiet;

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
  wire setup_quiet;
  wire mask_quiet;
  wire setup_progress;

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
      .stok_valid               (stok_valid),
      .stok_ready               (stok_ready),
      .stok_data                (stok_data),
      .reg_pass_base0           (reg_pass_base0),
      .reg_pass_base1           (reg_pass_base1),
      .reg_bin_win_base         (reg_bin_win_base),
      .reg_bin_win_limit        (reg_bin_win_limit),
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
      .rec_bready               (req_bready[FE_REQ_RECORD]),
      .rec_bid                  (req_bid[FE_REQ_RECORD*AXI_SUB_ID_W+:AXI_SUB_ID_W]),
      .rec_bresp                (req_bresp[FE_REQ_RECORD*2+:2]),
      .setup_records_done_valid (setup_records_done_valid),
      .setup_records_done_buffer(setup_records_done_buffer),
      .setup_fault_valid        (setup_fault_valid),
      .setup_fault_code         (setup_fault_code),
      .setup_fault_pass         (setup_fault_pass),
      .setup_fault_prim         (setup_fault_prim),
      .setup_fault_addr         (setup_fault_addr),
      .setup_fault_ready        (1'b1),
      .setup_count_prims        (setup_count_prims),
      .setup_count_zero_area    (setup_count_zero_area),
      .setup_count_face         (setup_count_face),
      .setup_count_off_target   (setup_count_off_target),
      .setup_count_passes       (setup_count_passes),
      .setup_current_pass       (current_pass),
      .fe_abort                 (fe_abort),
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
      .fe_abort                 (fe_abort),
      .fe_fault_report          (setup_fault_valid | mask_fault_valid),
      .abort_drained            (setup_quiet & mask_quiet),
      .bin_quiet                (bin_quiet),
      .bin_progress             (bin_progress)
  );

  // masks
  wire mask_progress;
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
      .reg_pass_base0        (reg_pass_base0),
      .reg_pass_base1        (reg_pass_base1),
      .reg_bin_win_base      (reg_bin_win_base),
      .reg_bin_win_limit     (reg_bin_win_limit),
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
      .mask_bready           (req_bready[FE_REQ_MASK]),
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
      .mask_rready           (req_rready[FE_REQ_MASK]),
      .mask_rid              (req_rid[FE_REQ_MASK*AXI_SUB_ID_W+:AXI_SUB_ID_W]),
      .mask_rdata            (req_rdata[FE_REQ_MASK*AXI_DATA_W+:AXI_DATA_W]),
      .mask_rresp            (req_rresp[FE_REQ_MASK*2+:2]),
      .mask_rlast            (req_rlast[FE_REQ_MASK]),
      .mask_evict_fault_valid(mask_evict_fault_valid),
      .mask_evict_fault_code (mask_evict_fault_code),
      .mask_evict_fault_pass (mask_evict_fault_pass),
      .mask_evict_fault_prim (mask_evict_fault_prim),
      .mask_evict_fault_addr (mask_evict_fault_addr),
      .mask_evict_fault_ready(1'b1),
      .mask_fill_fault_valid (mask_fill_fault_valid),
      .mask_fill_fault_code  (mask_fill_fault_code),
      .mask_fill_fault_pass  (mask_fill_fault_pass),
      .mask_fill_fault_prim  (mask_fill_fault_prim),
      .mask_fill_fault_addr  (mask_fill_fault_addr),
      .mask_fill_fault_ready (1'b1),
      .fe_abort              (fe_abort),
      .mask_quiet            (mask_quiet),
      .mask_progress         (mask_progress)
  );

  // the test reads the first mask report, a write one ahead of a read one
  assign mask_fault_valid = mask_evict_fault_valid | mask_fill_fault_valid;
  assign mask_fault_code = mask_evict_fault_valid ? mask_evict_fault_code : mask_fill_fault_code;
  assign mask_fault_pass = mask_evict_fault_valid ? mask_evict_fault_pass : mask_fill_fault_pass;
  assign mask_fault_prim = mask_evict_fault_valid ? mask_evict_fault_prim : mask_fill_fault_prim;
  assign mask_fault_addr = mask_evict_fault_valid ? mask_evict_fault_addr : mask_fill_fault_addr;

  // ring reads on the read arbiter; cmd never writes and setup never reads
  assign req_arvalid[FE_REQ_CMD] = 1'b0;
  assign req_arid[FE_REQ_CMD*AXI_SUB_ID_W+:AXI_SUB_ID_W] = {AXI_SUB_ID_W{1'b0}};
  assign req_araddr[FE_REQ_CMD*AXI_ADDR_W+:AXI_ADDR_W] = {AXI_ADDR_W{1'b0}};
  assign req_arlen[FE_REQ_CMD*AXI_LEN_W+:AXI_LEN_W] = {AXI_LEN_W{1'b0}};
  assign req_arsize[FE_REQ_CMD*3+:3] = AXI_SIZE_32B;
  assign req_arburst[FE_REQ_CMD*2+:2] = AXI_BURST_INCR;
  assign req_rready[FE_REQ_CMD] = 1'b1;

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
      req_rlast[FE_REQ_RECORD] | req_arready[FE_REQ_CMD] | req_rvalid[FE_REQ_CMD] |
      (|req_rid[FE_REQ_CMD*AXI_SUB_ID_W+:AXI_SUB_ID_W]) |
      (|req_rdata[FE_REQ_CMD*AXI_DATA_W+:AXI_DATA_W]) | (|req_rresp[FE_REQ_CMD*2+:2]) |
      req_rlast[FE_REQ_CMD];
  /* verilator lint_on UNUSEDSIGNAL */

  // front-end master
  chd_axi_wr_arb #(
      .REQUESTERS(REQUESTERS),
      .ID_WIDTH  (AXI_SUB_ID_W)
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
      .ID_WIDTH  (AXI_SUB_ID_W)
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

  assign core_quiet = setup_quiet & bin_quiet & mask_quiet;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_status = setup_progress | bin_progress | mask_progress;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
