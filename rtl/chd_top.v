module chd_top (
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
    m_be_awvalid,
    m_be_awready,
    m_be_awid,
    m_be_awaddr,
    m_be_awlen,
    m_be_awsize,
    m_be_awburst,
    m_be_wvalid,
    m_be_wready,
    m_be_wdata,
    m_be_wstrb,
    m_be_wlast,
    m_be_bvalid,
    m_be_bready,
    m_be_bid,
    m_be_bresp,
    m_be_arvalid,
    m_be_arready,
    m_be_arid,
    m_be_araddr,
    m_be_arlen,
    m_be_arsize,
    m_be_arburst,
    m_be_rvalid,
    m_be_rready,
    m_be_rid,
    m_be_rdata,
    m_be_rresp,
    m_be_rlast,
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
    irq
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
  input wire [AXIL_DATA_W/8-1:0] s_axil_wstrb;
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

  // back-end master
  output wire m_be_awvalid;
  input wire m_be_awready;
  output wire [AXI_ID_W-1:0] m_be_awid;
  output wire [AXI_ADDR_W-1:0] m_be_awaddr;
  output wire [AXI_LEN_W-1:0] m_be_awlen;
  output wire [2:0] m_be_awsize;
  output wire [1:0] m_be_awburst;
  output wire m_be_wvalid;
  input wire m_be_wready;
  output wire [AXI_DATA_W-1:0] m_be_wdata;
  output wire [AXI_STRB_W-1:0] m_be_wstrb;
  output wire m_be_wlast;
  input wire m_be_bvalid;
  output wire m_be_bready;
  input wire [AXI_ID_W-1:0] m_be_bid;
  input wire [1:0] m_be_bresp;
  output wire m_be_arvalid;
  input wire m_be_arready;
  output wire [AXI_ID_W-1:0] m_be_arid;
  output wire [AXI_ADDR_W-1:0] m_be_araddr;
  output wire [AXI_LEN_W-1:0] m_be_arlen;
  output wire [2:0] m_be_arsize;
  output wire [1:0] m_be_arburst;
  input wire m_be_rvalid;
  output wire m_be_rready;
  input wire [AXI_ID_W-1:0] m_be_rid;
  input wire [AXI_DATA_W-1:0] m_be_rdata;
  input wire [1:0] m_be_rresp;
  input wire m_be_rlast;

  // shader lanes
  output wire [LANES-1:0] shreq_valid;
  input wire [LANES-1:0] shreq_ready;
  output wire [LANES*TAG_W-1:0] shreq_tag;
  output wire [LANES*11-1:0] shreq_x;
  output wire [LANES*11-1:0] shreq_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] shreq_coverage;
  output wire [LANES*QUAD_BARY_W-1:0] shreq_bary;
  output wire [LANES*11-1:0] shreq_prim;
  output wire [LANES*8-1:0] shreq_pass;
  input wire [LANES-1:0] shrsp_valid;
  output wire [LANES-1:0] shrsp_ready;
  input wire [LANES*TAG_W-1:0] shrsp_tag;
  input wire [LANES*QUAD_COLOR_W-1:0] shrsp_color;
  input wire [LANES*QUAD_PIXELS-1:0] shrsp_kill;
  input wire [LANES*QUAD_SHADER_DEPTH_W-1:0] shrsp_depth;

  // interrupt
  output wire irq;

  // front end to back end
  wire fe_pass_valid;
  wire fe_pass_ready;
  wire fe_pass_buffer;
  wire [7:0] fe_pass_number;
  wire fe_pass_first;
  wire fe_pass_last;
  wire [PRIM_COUNT_W-1:0] fe_pass_prims;
  wire [31:0] fe_pass_base;
  wire [319:0] fe_pass_rt;
  wire be_release_valid;
  wire be_release_buffer;
  wire be_coarse_req_valid;
  wire be_coarse_req_ready;
  wire be_coarse_req_buffer;
  wire [BLOCK_W-1:0] be_coarse_req_row;
  wire fe_coarse_rsp_valid;
  wire [COARSE_ROW_W-1:0] fe_coarse_rsp_data;
  wire [31:0] fe_rt_win_base;
  wire [31:0] fe_rt_win_limit;
  wire be_fault_valid;
  wire [7:0] be_fault_code;
  wire [7:0] be_fault_pass;
  wire [15:0] be_fault_prim;
  wire [31:0] be_fault_addr;
  wire be_fault_ready;
  wire fe_abort;
  wire be_quiet;
  wire be_progress;

  chd_fe #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .vs_tvalid(vs_tvalid),
      .vs_tready(vs_tready),
      .vs_tdata(vs_tdata),
      .vs_tuser(vs_tuser),
      .vs_tlast(vs_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_fe_awvalid(m_fe_awvalid),
      .m_fe_awready(m_fe_awready),
      .m_fe_awid(m_fe_awid),
      .m_fe_awaddr(m_fe_awaddr),
      .m_fe_awlen(m_fe_awlen),
      .m_fe_awsize(m_fe_awsize),
      .m_fe_awburst(m_fe_awburst),
      .m_fe_wvalid(m_fe_wvalid),
      .m_fe_wready(m_fe_wready),
      .m_fe_wdata(m_fe_wdata),
      .m_fe_wstrb(m_fe_wstrb),
      .m_fe_wlast(m_fe_wlast),
      .m_fe_bvalid(m_fe_bvalid),
      .m_fe_bready(m_fe_bready),
      .m_fe_bid(m_fe_bid),
      .m_fe_bresp(m_fe_bresp),
      .m_fe_arvalid(m_fe_arvalid),
      .m_fe_arready(m_fe_arready),
      .m_fe_arid(m_fe_arid),
      .m_fe_araddr(m_fe_araddr),
      .m_fe_arlen(m_fe_arlen),
      .m_fe_arsize(m_fe_arsize),
      .m_fe_arburst(m_fe_arburst),
      .m_fe_rvalid(m_fe_rvalid),
      .m_fe_rready(m_fe_rready),
      .m_fe_rid(m_fe_rid),
      .m_fe_rdata(m_fe_rdata),
      .m_fe_rresp(m_fe_rresp),
      .m_fe_rlast(m_fe_rlast),
      .irq(irq),
      .fe_pass_valid(fe_pass_valid),
      .fe_pass_ready(fe_pass_ready),
      .fe_pass_buffer(fe_pass_buffer),
      .fe_pass_number(fe_pass_number),
      .fe_pass_first(fe_pass_first),
      .fe_pass_last(fe_pass_last),
      .fe_pass_prims(fe_pass_prims),
      .fe_pass_base(fe_pass_base),
      .fe_pass_rt(fe_pass_rt),
      .be_release_valid(be_release_valid),
      .be_release_buffer(be_release_buffer),
      .be_coarse_req_valid(be_coarse_req_valid),
      .be_coarse_req_ready(be_coarse_req_ready),
      .be_coarse_req_buffer(be_coarse_req_buffer),
      .be_coarse_req_row(be_coarse_req_row),
      .fe_coarse_rsp_valid(fe_coarse_rsp_valid),
      .fe_coarse_rsp_data(fe_coarse_rsp_data),
      .fe_rt_win_base(fe_rt_win_base),
      .fe_rt_win_limit(fe_rt_win_limit),
      .be_fault_valid(be_fault_valid),
      .be_fault_code(be_fault_code),
      .be_fault_pass(be_fault_pass),
      .be_fault_prim(be_fault_prim),
      .be_fault_addr(be_fault_addr),
      .be_fault_ready(be_fault_ready),
      .fe_abort(fe_abort),
      .be_quiet(be_quiet),
      .be_progress(be_progress)
  );

  chd_be #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_be (
      .clk(clk),
      .rst_n(rst_n),
      .m_be_awvalid(m_be_awvalid),
      .m_be_awready(m_be_awready),
      .m_be_awid(m_be_awid),
      .m_be_awaddr(m_be_awaddr),
      .m_be_awlen(m_be_awlen),
      .m_be_awsize(m_be_awsize),
      .m_be_awburst(m_be_awburst),
      .m_be_wvalid(m_be_wvalid),
      .m_be_wready(m_be_wready),
      .m_be_wdata(m_be_wdata),
      .m_be_wstrb(m_be_wstrb),
      .m_be_wlast(m_be_wlast),
      .m_be_bvalid(m_be_bvalid),
      .m_be_bready(m_be_bready),
      .m_be_bid(m_be_bid),
      .m_be_bresp(m_be_bresp),
      .m_be_arvalid(m_be_arvalid),
      .m_be_arready(m_be_arready),
      .m_be_arid(m_be_arid),
      .m_be_araddr(m_be_araddr),
      .m_be_arlen(m_be_arlen),
      .m_be_arsize(m_be_arsize),
      .m_be_arburst(m_be_arburst),
      .m_be_rvalid(m_be_rvalid),
      .m_be_rready(m_be_rready),
      .m_be_rid(m_be_rid),
      .m_be_rdata(m_be_rdata),
      .m_be_rresp(m_be_rresp),
      .m_be_rlast(m_be_rlast),
      .shreq_valid(shreq_valid),
      .shreq_ready(shreq_ready),
      .shreq_tag(shreq_tag),
      .shreq_x(shreq_x),
      .shreq_y(shreq_y),
      .shreq_coverage(shreq_coverage),
      .shreq_bary(shreq_bary),
      .shreq_prim(shreq_prim),
      .shreq_pass(shreq_pass),
      .shrsp_valid(shrsp_valid),
      .shrsp_ready(shrsp_ready),
      .shrsp_tag(shrsp_tag),
      .shrsp_color(shrsp_color),
      .shrsp_kill(shrsp_kill),
      .shrsp_depth(shrsp_depth),
      .fe_pass_valid(fe_pass_valid),
      .fe_pass_ready(fe_pass_ready),
      .fe_pass_buffer(fe_pass_buffer),
      .fe_pass_number(fe_pass_number),
      .fe_pass_first(fe_pass_first),
      .fe_pass_last(fe_pass_last),
      .fe_pass_prims(fe_pass_prims),
      .fe_pass_base(fe_pass_base),
      .fe_pass_rt(fe_pass_rt),
      .be_release_valid(be_release_valid),
      .be_release_buffer(be_release_buffer),
      .be_coarse_req_valid(be_coarse_req_valid),
      .be_coarse_req_ready(be_coarse_req_ready),
      .be_coarse_req_buffer(be_coarse_req_buffer),
      .be_coarse_req_row(be_coarse_req_row),
      .fe_coarse_rsp_valid(fe_coarse_rsp_valid),
      .fe_coarse_rsp_data(fe_coarse_rsp_data),
      .fe_rt_win_base(fe_rt_win_base),
      .fe_rt_win_limit(fe_rt_win_limit),
      .be_fault_valid(be_fault_valid),
      .be_fault_code(be_fault_code),
      .be_fault_pass(be_fault_pass),
      .be_fault_prim(be_fault_prim),
      .be_fault_addr(be_fault_addr),
      .be_fault_ready(be_fault_ready),
      .fe_abort(fe_abort),
      .be_quiet(be_quiet),
      .be_progress(be_progress)
  );

endmodule
