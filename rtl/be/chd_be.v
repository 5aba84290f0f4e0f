module chd_be (
    clk,
    rst_n,
    fe_abort,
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
    be_quiet,
    be_progress,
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
    shrsp_depth
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RT_W = 10 * 32;
  localparam ID_SLOTS = 2;
  localparam STATE_W = 192;
  localparam BANKS = 2;
  localparam SET_BLOCKS = 2 * PIXEL_BLOCKS;
  localparam BLEND_CONST_W = 64;
  localparam DEPTH_QUAD_W = QUAD_SAMPLES * (DEPTH_W + STENCIL_W);
  localparam COLOR_QUAD_W = QUAD_SAMPLES * 64;
  localparam SHADER_COORD_W = 11;
  localparam SHADER_PRIM_W = 11;
  localparam FAULT_SOURCES = 3;
  localparam [7:0] FAULT_DEPTH = 8'd4;

  input wire clk;
  input wire rst_n;

  // pass descriptor and buffer release
  input wire fe_pass_valid;
  output wire fe_pass_ready;
  input wire fe_pass_buffer;
  input wire [7:0] fe_pass_number;
  input wire fe_pass_first;
  input wire fe_pass_last;
  input wire [PRIM_COUNT_W-1:0] fe_pass_prims;
  input wire [AXI_ADDR_W-1:0] fe_pass_base;
  input wire [RT_W-1:0] fe_pass_rt;
  output wire be_release_valid;
  output wire be_release_buffer;

  // coarse rows
  output wire be_coarse_req_valid;
  input wire be_coarse_req_ready;
  output wire be_coarse_req_buffer;
  output wire [BLOCK_W-1:0] be_coarse_req_row;
  input wire fe_coarse_rsp_valid;
  input wire [COARSE_ROW_W-1:0] fe_coarse_rsp_data;

  // registers, faults and abort
  input wire [AXI_ADDR_W-1:0] fe_rt_win_base;
  input wire [AXI_ADDR_W-1:0] fe_rt_win_limit;
  output wire be_fault_valid;
  output wire [FAULT_CODE_W-1:0] be_fault_code;
  output wire [7:0] be_fault_pass;
  output wire [15:0] be_fault_prim;
  output wire [AXI_ADDR_W-1:0] be_fault_addr;
  input wire be_fault_ready;
  input wire fe_abort;
  output wire be_quiet;
  output reg be_progress;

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
  /* verilator lint_off UNUSEDSIGNAL */
  // the requester bits of a response id are known from the request
  input wire [AXI_ID_W-1:0] m_be_bid;
  /* verilator lint_on UNUSEDSIGNAL */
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
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ID_W-1:0] m_be_rid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AXI_DATA_W-1:0] m_be_rdata;
  input wire [1:0] m_be_rresp;
  input wire m_be_rlast;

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

  // walk
  wire walk_fine_valid;
  wire walk_fine_ready;
  wire [AXI_ADDR_W-1:0] walk_fine_addr;
  wire [7:0] walk_fine_pass;
  wire pfetch_fine_valid;
  wire pfetch_fine_ready;
  wire [FINE_WORD_W-1:0] pfetch_fine_word;
  wire walk_tok_valid;
  wire walk_tok_ready;
  wire [1:0] walk_tok_kind;
  wire [ID_SLOTS*PRIM_ID_W-1:0] walk_tok_id;
  wire [ID_SLOTS-1:0] walk_tok_id_valid;
  wire [TILE_COORD_W-1:0] walk_tok_tile_x;
  wire [TILE_COORD_W-1:0] walk_tok_tile_y;
  wire walk_tok_set;
  wire [7:0] walk_tok_pass;
  wire walk_tok_first;
  wire walk_tok_last;
  wire walk_tok_buffer;
  wire walk_tok_final_tile;
  wire [AXI_ADDR_W-1:0] walk_tok_base;
  wire [RT_W-1:0] walk_tok_rt;
  wire walk_wb_tile_valid;
  wire walk_wb_tile_ready;
  wire walk_wb_tile_set;
  wire [TILE_COORD_W-1:0] walk_wb_tile_x;
  wire [TILE_COORD_W-1:0] walk_wb_tile_y;
  wire [7:0] walk_wb_tile_pass;
  wire walk_wb_tile_first;
  wire walk_wb_tile_last;
  wire walk_wb_tile_buffer;
  wire walk_wb_tile_final;
  wire [RT_W-1:0] walk_wb_tile_rt;
  wire walk_quiet;
  wire walk_progress;

  // pfetch
  wire pfetch_arvalid;
  wire pfetch_arready;
  wire [AXI_SUB_ID_W-1:0] pfetch_arid;
  wire [AXI_ADDR_W-1:0] pfetch_araddr;
  wire [AXI_LEN_W-1:0] pfetch_arlen;
  wire [2:0] pfetch_arsize;
  wire [1:0] pfetch_arburst;
  wire pfetch_rvalid;
  wire pfetch_rready;
  wire [AXI_SUB_ID_W-1:0] pfetch_rid;
  wire [AXI_DATA_W-1:0] pfetch_rdata;
  wire [1:0] pfetch_rresp;
  wire pfetch_rlast;
  wire pfetch_tok_valid;
  wire pfetch_tok_ready;
  wire [1:0] pfetch_tok_kind;
  wire [PRIM_ID_W-1:0] pfetch_tok_prim;
  wire [RECORD_W-1:0] pfetch_tok_record;
  wire [STATE_W-1:0] pfetch_tok_state;
  wire [TILE_COORD_W-1:0] pfetch_tok_tile_x;
  wire [TILE_COORD_W-1:0] pfetch_tok_tile_y;
  wire pfetch_tok_set;
  wire [7:0] pfetch_tok_pass;
  wire pfetch_tok_first;
  wire pfetch_tok_last;
  wire pfetch_tok_buffer;
  wire pfetch_tok_final_tile;
  wire [RT_W-1:0] pfetch_tok_rt;
  wire pfetch_fault_ready;
  wire pfetch_fault_valid;
  wire [FAULT_CODE_W-1:0] pfetch_fault_code;
  wire [7:0] pfetch_fault_pass;
  wire [15:0] pfetch_fault_prim;
  wire [AXI_ADDR_W-1:0] pfetch_fault_addr;
  wire pfetch_quiet;
  wire pfetch_progress;

  // rast
  wire rast_valid;
  wire rast_ready;
  wire [1:0] rast_kind;
  wire rast_set;
  wire [TILE_COORD_W-1:0] rast_tile_x;
  wire [TILE_COORD_W-1:0] rast_tile_y;
  wire [7:0] rast_pass;
  wire rast_first;
  wire rast_last;
  wire rast_buffer;
  wire rast_final_tile;
  wire [RT_W-1:0] rast_rt;
  wire [LANES-1:0] rast_quad_valid;
  wire [LANES*QUAD_COORD_W-1:0] rast_quad_x;
  wire [LANES*QUAD_COORD_W-1:0] rast_quad_y;
  wire [LANES*QUAD_COVERAGE_W-1:0] rast_coverage;
  wire [LANES*QUAD_DEPTHS_W-1:0] rast_depth;
  wire [LANES*QUAD_BARY_W-1:0] rast_bary;
  wire [PRIM_ID_W-1:0] rast_prim;
  wire [SR_USED_W-1:0] rast_state;
  wire [BLEND_CONST_W-1:0] rast_blend_const;
  wire rast_late;
  wire [SET_BLOCKS*DEPTH_W-1:0] zs_bound_min;
  wire [SET_BLOCKS*DEPTH_W-1:0] zs_bound_max;
  wire rast_widen_valid;
  wire rast_widen_set;
  wire [PIXEL_BLOCK_W-1:0] rast_widen_block;
  wire [DEPTH_W-1:0] rast_widen_min;
  wire [DEPTH_W-1:0] rast_widen_max;
  wire [SET_BLOCKS-1:0] wb_block_ready;
  wire rast_tile_done_valid;
  wire rast_tile_done_set;
  wire rast_quiet;
  wire rast_progress;

  // zs
  wire zs_ord_valid;
  wire zs_ord_ready;
  wire [1:0] zs_ord_kind;
  wire zs_ord_set;
  wire [TILE_COORD_W-1:0] zs_ord_tile_x;
  wire [TILE_COORD_W-1:0] zs_ord_tile_y;
  wire [7:0] zs_ord_pass;
  wire [LANES-1:0] zs_ord_quad_valid;
  wire [LANES*QUAD_COORD_W-1:0] zs_ord_quad_x;
  wire [LANES*QUAD_COORD_W-1:0] zs_ord_quad_y;
  wire [LANES*QUAD_COVERAGE_W-1:0] zs_ord_coverage;
  wire [LANES*QUAD_DEPTHS_W-1:0] zs_ord_depth;
  wire [LANES*QUAD_BARY_W-1:0] zs_ord_bary;
  wire [LANES-1:0] zs_ord_late;
  wire [PRIM_ID_W-1:0] zs_ord_prim;
  wire [SR_USED_W-1:0] zs_ord_state;
  wire [BLEND_CONST_W-1:0] zs_ord_blend_const;
  wire [LANES-1:0] ord_ret_valid;
  wire [LANES-1:0] zs_ret_ready;
  wire [LANES-1:0] ord_ret_set;
  wire [LANES*QUAD_COORD_W-1:0] ord_ret_quad_x;
  wire [LANES*QUAD_COORD_W-1:0] ord_ret_quad_y;
  wire [LANES*QUAD_COVERAGE_W-1:0] ord_ret_coverage;
  wire [LANES-1:0] ord_ret_late;
  wire [LANES*QUAD_DEPTHS_W-1:0] ord_ret_depth;
  wire [LANES*QUAD_PIXELS-1:0] ord_ret_kill;
  wire [LANES*QUAD_SHADER_DEPTH_W-1:0] ord_ret_shader_depth;
  wire [LANES*QUAD_COLOR_W-1:0] ord_ret_color;
  wire [LANES*SR_USED_W-1:0] ord_ret_state;
  wire [LANES*BLEND_CONST_W-1:0] ord_ret_blend_const;
  wire [LANES-1:0] ord_drop_valid;
  wire [LANES-1:0] ord_drop_set;
  wire [LANES*QUAD_COORD_W-1:0] ord_drop_quad_x;
  wire [LANES*QUAD_COORD_W-1:0] ord_drop_quad_y;
  wire [LANES-1:0] ord_drop_late;
  wire [LANES-1:0] zs_blend_valid;
  wire [LANES-1:0] blend_ready;
  wire [LANES-1:0] zs_blend_set;
  wire [LANES*QUAD_COORD_W-1:0] zs_blend_quad_x;
  wire [LANES*QUAD_COORD_W-1:0] zs_blend_quad_y;
  wire [LANES*QUAD_COVERAGE_W-1:0] zs_blend_coverage;
  wire [LANES*QUAD_COLOR_W-1:0] zs_blend_color;
  wire [LANES*SR_USED_W-1:0] zs_blend_state;
  wire [LANES*BLEND_CONST_W-1:0] zs_blend_blend_const;
  wire [BANKS-1:0] wb_zs_rd_valid;
  wire [BANKS-1:0] zs_wb_rd_ready;
  wire [BANKS-1:0] wb_zs_rd_set;
  wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_x;
  wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_y;
  wire [BANKS-1:0] zs_wb_rd_valid;
  wire [BANKS*DEPTH_QUAD_W-1:0] zs_wb_rd_data;
  wire [BANKS-1:0] wb_zs_wr_valid;
  wire [BANKS-1:0] zs_wb_wr_ready;
  wire [BANKS-1:0] wb_zs_wr_set;
  wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_x;
  wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_y;
  wire [BANKS*DEPTH_QUAD_W-1:0] wb_zs_wr_data;
  wire [BANKS*QUAD_SAMPLES-1:0] wb_zs_wr_mask;
  wire [BANKS-1:0] zs_wb_wr_done;
  wire wb_zs_clear_valid;
  wire wb_zs_clear_set;
  wire [PIXEL_BLOCK_W-1:0] wb_zs_clear_block;
  wire wb_zs_clear_load;
  wire [31:0] wb_zs_clear_value;
  wire zs_tile_valid;
  wire [1:0] zs_tile_kind;
  wire zs_tile_set;
  wire [TILE_COORD_W-1:0] zs_tile_x;
  wire [TILE_COORD_W-1:0] zs_tile_y;
  wire [7:0] zs_tile_pass;
  wire zs_tile_first;
  wire zs_tile_last;
  wire zs_tile_buffer;
  wire zs_tile_final;
  wire [RT_W-1:0] zs_tile_rt;
  wire [SET_BLOCKS-1:0] zs_block_idle;
  wire zs_quiet;
  wire zs_progress;

  // order
  wire ord_fault_ready;
  wire ord_fault_valid;
  wire [FAULT_CODE_W-1:0] ord_fault_code;
  wire [7:0] ord_fault_pass;
  wire [15:0] ord_fault_prim;
  wire [31:0] ord_fault_addr;
  wire ord_quiet;
  wire ord_progress;

  // blend
  wire wb_blend_ctx_valid;
  wire wb_blend_ctx_set;
  wire wb_blend_ctx_slot;
  wire [1:0] wb_blend_ctx_format;
  wire [63:0] wb_blend_ctx_clear;
  wire wb_blend_clear_valid;
  wire wb_blend_clear_set;
  wire [PIXEL_BLOCK_W-1:0] wb_blend_clear_block;
  wire wb_blend_clear_slot;
  wire wb_blend_clear_load;
  wire [BANKS-1:0] wb_blend_rd_valid;
  wire [BANKS-1:0] blend_wb_rd_ready;
  wire [BANKS-1:0] wb_blend_rd_set;
  wire [BANKS*QUAD_COORD_W-1:0] wb_blend_rd_quad_x;
  wire [BANKS*QUAD_COORD_W-1:0] wb_blend_rd_quad_y;
  wire [BANKS-1:0] blend_wb_rd_valid;
  wire [BANKS*COLOR_QUAD_W-1:0] blend_wb_rd_data;
  wire [BANKS-1:0] wb_blend_wr_valid;
  wire [2*BANKS-1:0] blend_wb_wr_ready;
  wire [BANKS-1:0] wb_blend_wr_set;
  wire [BANKS*QUAD_COORD_W-1:0] wb_blend_wr_quad_x;
  wire [BANKS*QUAD_COORD_W-1:0] wb_blend_wr_quad_y;
  wire [BANKS*COLOR_QUAD_W-1:0] wb_blend_wr_data;
  wire [BANKS*QUAD_SAMPLES-1:0] wb_blend_wr_mask;
  wire [BANKS-1:0] blend_wb_wr_done;
  wire [SET_BLOCKS-1:0] blend_block_idle;
  wire blend_quiet;
  wire blend_progress;

  // wb
  wire wb_tile_credit_valid;
  wire wb_tile_credit_set;
  wire wb_awvalid;
  wire wb_awready;
  wire [1:0] wb_awid;
  wire [31:0] wb_awaddr;
  wire [7:0] wb_awlen;
  wire [2:0] wb_awsize;
  wire [1:0] wb_awburst;
  wire wb_wvalid;
  wire wb_wready;
  wire [255:0] wb_wdata;
  wire [31:0] wb_wstrb;
  wire wb_wlast;
  wire wb_bvalid;
  wire wb_bready;
  wire [1:0] wb_bid;
  wire [1:0] wb_bresp;
  wire wb_arvalid;
  wire wb_arready;
  wire [1:0] wb_arid;
  wire [31:0] wb_araddr;
  wire [7:0] wb_arlen;
  wire [2:0] wb_arsize;
  wire [1:0] wb_arburst;
  wire wb_rvalid;
  wire wb_rready;
  wire [1:0] wb_rid;
  wire [255:0] wb_rdata;
  wire [1:0] wb_rresp;
  wire wb_rlast;
  wire wb_fault_ready;
  wire wb_fault_valid;
  wire [7:0] wb_fault_code;
  wire [7:0] wb_fault_pass;
  wire [15:0] wb_fault_prim;
  wire [31:0] wb_fault_addr;
  wire wb_quiet;
  wire wb_progress;


  chd_walk #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .fe_pass_valid(fe_pass_valid),
      .fe_pass_ready(fe_pass_ready),
      .fe_pass_buffer(fe_pass_buffer),
      .fe_pass_number(fe_pass_number),
      .fe_pass_first(fe_pass_first),
      .fe_pass_last(fe_pass_last),
      .fe_pass_prims(fe_pass_prims),
      .fe_pass_base(fe_pass_base),
      .fe_pass_rt(fe_pass_rt),
      .be_coarse_req_valid(be_coarse_req_valid),
      .be_coarse_req_ready(be_coarse_req_ready),
      .be_coarse_req_buffer(be_coarse_req_buffer),
      .be_coarse_req_row(be_coarse_req_row),
      .fe_coarse_rsp_valid(fe_coarse_rsp_valid),
      .fe_coarse_rsp_data(fe_coarse_rsp_data),
      .walk_fine_valid(walk_fine_valid),
      .walk_fine_ready(walk_fine_ready),
      .walk_fine_addr(walk_fine_addr),
      .walk_fine_pass(walk_fine_pass),
      .pfetch_fine_valid(pfetch_fine_valid),
      .pfetch_fine_ready(pfetch_fine_ready),
      .pfetch_fine_word(pfetch_fine_word),
      .walk_tok_valid(walk_tok_valid),
      .walk_tok_ready(walk_tok_ready),
      .walk_tok_kind(walk_tok_kind),
      .walk_tok_id(walk_tok_id),
      .walk_tok_id_valid(walk_tok_id_valid),
      .walk_tok_tile_x(walk_tok_tile_x),
      .walk_tok_tile_y(walk_tok_tile_y),
      .walk_tok_set(walk_tok_set),
      .walk_tok_pass(walk_tok_pass),
      .walk_tok_first(walk_tok_first),
      .walk_tok_last(walk_tok_last),
      .walk_tok_buffer(walk_tok_buffer),
      .walk_tok_final_tile(walk_tok_final_tile),
      .walk_tok_base(walk_tok_base),
      .walk_tok_rt(walk_tok_rt),
      .walk_wb_tile_valid(walk_wb_tile_valid),
      .walk_wb_tile_ready(walk_wb_tile_ready),
      .walk_wb_tile_set(walk_wb_tile_set),
      .walk_wb_tile_x(walk_wb_tile_x),
      .walk_wb_tile_y(walk_wb_tile_y),
      .walk_wb_tile_pass(walk_wb_tile_pass),
      .walk_wb_tile_first(walk_wb_tile_first),
      .walk_wb_tile_last(walk_wb_tile_last),
      .walk_wb_tile_buffer(walk_wb_tile_buffer),
      .walk_wb_tile_final(walk_wb_tile_final),
      .walk_wb_tile_rt(walk_wb_tile_rt),
      .walk_quiet(walk_quiet),
      .walk_progress(walk_progress)
  );

  chd_pfetch #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_pfetch (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .walk_tok_valid(walk_tok_valid),
      .walk_tok_ready(walk_tok_ready),
      .walk_tok_kind(walk_tok_kind),
      .walk_tok_id(walk_tok_id),
      .walk_tok_id_valid(walk_tok_id_valid),
      .walk_tok_tile_x(walk_tok_tile_x),
      .walk_tok_tile_y(walk_tok_tile_y),
      .walk_tok_set(walk_tok_set),
      .walk_tok_pass(walk_tok_pass),
      .walk_tok_first(walk_tok_first),
      .walk_tok_last(walk_tok_last),
      .walk_tok_buffer(walk_tok_buffer),
      .walk_tok_final_tile(walk_tok_final_tile),
      .walk_tok_base(walk_tok_base),
      .walk_tok_rt(walk_tok_rt),
      .walk_fine_valid(walk_fine_valid),
      .walk_fine_ready(walk_fine_ready),
      .walk_fine_addr(walk_fine_addr),
      .walk_fine_pass(walk_fine_pass),
      .pfetch_fine_valid(pfetch_fine_valid),
      .pfetch_fine_ready(pfetch_fine_ready),
      .pfetch_fine_word(pfetch_fine_word),
      .pfetch_arvalid(pfetch_arvalid),
      .pfetch_arready(pfetch_arready),
      .pfetch_arid(pfetch_arid),
      .pfetch_araddr(pfetch_araddr),
      .pfetch_arlen(pfetch_arlen),
      .pfetch_arsize(pfetch_arsize),
      .pfetch_arburst(pfetch_arburst),
      .pfetch_rvalid(pfetch_rvalid),
      .pfetch_rready(pfetch_rready),
      .pfetch_rid(pfetch_rid),
      .pfetch_rdata(pfetch_rdata),
      .pfetch_rresp(pfetch_rresp),
      .pfetch_rlast(pfetch_rlast),
      .pfetch_tok_valid(pfetch_tok_valid),
      .pfetch_tok_ready(pfetch_tok_ready),
      .pfetch_tok_kind(pfetch_tok_kind),
      .pfetch_tok_prim(pfetch_tok_prim),
      .pfetch_tok_record(pfetch_tok_record),
      .pfetch_tok_state(pfetch_tok_state),
      .pfetch_tok_tile_x(pfetch_tok_tile_x),
      .pfetch_tok_tile_y(pfetch_tok_tile_y),
      .pfetch_tok_set(pfetch_tok_set),
      .pfetch_tok_pass(pfetch_tok_pass),
      .pfetch_tok_first(pfetch_tok_first),
      .pfetch_tok_last(pfetch_tok_last),
      .pfetch_tok_buffer(pfetch_tok_buffer),
      .pfetch_tok_final_tile(pfetch_tok_final_tile),
      .pfetch_tok_rt(pfetch_tok_rt),
      .pfetch_fault_ready(pfetch_fault_ready),
      .pfetch_fault_valid(pfetch_fault_valid),
      .pfetch_fault_code(pfetch_fault_code),
      .pfetch_fault_pass(pfetch_fault_pass),
      .pfetch_fault_prim(pfetch_fault_prim),
      .pfetch_fault_addr(pfetch_fault_addr),
      .pfetch_quiet(pfetch_quiet),
      .pfetch_progress(pfetch_progress)
  );

  chd_rast #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_rast (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .pfetch_tok_valid(pfetch_tok_valid),
      .pfetch_tok_ready(pfetch_tok_ready),
      .pfetch_tok_kind(pfetch_tok_kind),
      .pfetch_tok_prim(pfetch_tok_prim),
      .pfetch_tok_record(pfetch_tok_record),
      .pfetch_tok_state(pfetch_tok_state),
      .pfetch_tok_tile_x(pfetch_tok_tile_x),
      .pfetch_tok_tile_y(pfetch_tok_tile_y),
      .pfetch_tok_set(pfetch_tok_set),
      .pfetch_tok_pass(pfetch_tok_pass),
      .pfetch_tok_first(pfetch_tok_first),
      .pfetch_tok_last(pfetch_tok_last),
      .pfetch_tok_buffer(pfetch_tok_buffer),
      .pfetch_tok_final_tile(pfetch_tok_final_tile),
      .pfetch_tok_rt(pfetch_tok_rt),
      .rast_valid(rast_valid),
      .rast_ready(rast_ready),
      .rast_kind(rast_kind),
      .rast_set(rast_set),
      .rast_tile_x(rast_tile_x),
      .rast_tile_y(rast_tile_y),
      .rast_pass(rast_pass),
      .rast_first(rast_first),
      .rast_last(rast_last),
      .rast_buffer(rast_buffer),
      .rast_final_tile(rast_final_tile),
      .rast_rt(rast_rt),
      .rast_quad_valid(rast_quad_valid),
      .rast_quad_x(rast_quad_x),
      .rast_quad_y(rast_quad_y),
      .rast_coverage(rast_coverage),
      .rast_depth(rast_depth),
      .rast_bary(rast_bary),
      .rast_prim(rast_prim),
      .rast_state(rast_state),
      .rast_blend_const(rast_blend_const),
      .rast_late(rast_late),
      .zs_bound_min(zs_bound_min),
      .zs_bound_max(zs_bound_max),
      .rast_widen_valid(rast_widen_valid),
      .rast_widen_set(rast_widen_set),
      .rast_widen_block(rast_widen_block),
      .rast_widen_min(rast_widen_min),
      .rast_widen_max(rast_widen_max),
      .wb_block_ready(wb_block_ready),
      .rast_tile_done_valid(rast_tile_done_valid),
      .rast_tile_done_set(rast_tile_done_set),
      .wb_tile_credit_valid(wb_tile_credit_valid),
      .wb_tile_credit_set(wb_tile_credit_set),
      .rast_quiet(rast_quiet),
      .rast_progress(rast_progress)
  );

  chd_zs #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_zs (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .rast_valid(rast_valid),
      .rast_ready(rast_ready),
      .rast_kind(rast_kind),
      .rast_set(rast_set),
      .rast_tile_x(rast_tile_x),
      .rast_tile_y(rast_tile_y),
      .rast_pass(rast_pass),
      .rast_first(rast_first),
      .rast_last(rast_last),
      .rast_buffer(rast_buffer),
      .rast_final_tile(rast_final_tile),
      .rast_rt(rast_rt),
      .rast_quad_valid(rast_quad_valid),
      .rast_quad_x(rast_quad_x),
      .rast_quad_y(rast_quad_y),
      .rast_coverage(rast_coverage),
      .rast_depth(rast_depth),
      .rast_bary(rast_bary),
      .rast_prim(rast_prim),
      .rast_state(rast_state),
      .rast_blend_const(rast_blend_const),
      .rast_late(rast_late),
      .zs_bound_min(zs_bound_min),
      .zs_bound_max(zs_bound_max),
      .rast_widen_valid(rast_widen_valid),
      .rast_widen_set(rast_widen_set),
      .rast_widen_block(rast_widen_block),
      .rast_widen_min(rast_widen_min),
      .rast_widen_max(rast_widen_max),
      .zs_ord_valid(zs_ord_valid),
      .zs_ord_ready(zs_ord_ready),
      .zs_ord_kind(zs_ord_kind),
      .zs_ord_set(zs_ord_set),
      .zs_ord_tile_x(zs_ord_tile_x),
      .zs_ord_tile_y(zs_ord_tile_y),
      .zs_ord_pass(zs_ord_pass),
      .zs_ord_quad_valid(zs_ord_quad_valid),
      .zs_ord_quad_x(zs_ord_quad_x),
      .zs_ord_quad_y(zs_ord_quad_y),
      .zs_ord_coverage(zs_ord_coverage),
      .zs_ord_depth(zs_ord_depth),
      .zs_ord_bary(zs_ord_bary),
      .zs_ord_late(zs_ord_late),
      .zs_ord_prim(zs_ord_prim),
      .zs_ord_state(zs_ord_state),
      .zs_ord_blend_const(zs_ord_blend_const),
      .ord_ret_valid(ord_ret_valid),
      .zs_ret_ready(zs_ret_ready),
      .ord_ret_set(ord_ret_set),
      .ord_ret_quad_x(ord_ret_quad_x),
      .ord_ret_quad_y(ord_ret_quad_y),
      .ord_ret_coverage(ord_ret_coverage),
      .ord_ret_late(ord_ret_late),
      .ord_ret_depth(ord_ret_depth),
      .ord_ret_kill(ord_ret_kill),
      .ord_ret_shader_depth(ord_ret_shader_depth),
      .ord_ret_color(ord_ret_color),
      .ord_ret_state(ord_ret_state),
      .ord_ret_blend_const(ord_ret_blend_const),
      .ord_drop_valid(ord_drop_valid),
      .ord_drop_set(ord_drop_set),
      .ord_drop_quad_x(ord_drop_quad_x),
      .ord_drop_quad_y(ord_drop_quad_y),
      .ord_drop_late(ord_drop_late),
      .zs_blend_valid(zs_blend_valid),
      .blend_ready(blend_ready),
      .zs_blend_set(zs_blend_set),
      .zs_blend_quad_x(zs_blend_quad_x),
      .zs_blend_quad_y(zs_blend_quad_y),
      .zs_blend_coverage(zs_blend_coverage),
      .zs_blend_color(zs_blend_color),
      .zs_blend_state(zs_blend_state),
      .zs_blend_blend_const(zs_blend_blend_const),
      .wb_zs_rd_valid(wb_zs_rd_valid),
      .zs_wb_rd_ready(zs_wb_rd_ready),
      .wb_zs_rd_set(wb_zs_rd_set),
      .wb_zs_rd_quad_x(wb_zs_rd_quad_x),
      .wb_zs_rd_quad_y(wb_zs_rd_quad_y),
      .zs_wb_rd_valid(zs_wb_rd_valid),
      .zs_wb_rd_data(zs_wb_rd_data),
      .wb_zs_wr_valid(wb_zs_wr_valid),
      .zs_wb_wr_ready(zs_wb_wr_ready),
      .wb_zs_wr_set(wb_zs_wr_set),
      .wb_zs_wr_quad_x(wb_zs_wr_quad_x),
      .wb_zs_wr_quad_y(wb_zs_wr_quad_y),
      .wb_zs_wr_data(wb_zs_wr_data),
      .wb_zs_wr_mask(wb_zs_wr_mask),
      .zs_wb_wr_done(zs_wb_wr_done),
      .wb_zs_clear_valid(wb_zs_clear_valid),
      .wb_zs_clear_set(wb_zs_clear_set),
      .wb_zs_clear_block(wb_zs_clear_block),
      .wb_zs_clear_load(wb_zs_clear_load),
      .wb_zs_clear_value(wb_zs_clear_value),
      .zs_tile_valid(zs_tile_valid),
      .zs_tile_kind(zs_tile_kind),
      .zs_tile_set(zs_tile_set),
      .zs_tile_x(zs_tile_x),
      .zs_tile_y(zs_tile_y),
      .zs_tile_pass(zs_tile_pass),
      .zs_tile_first(zs_tile_first),
      .zs_tile_last(zs_tile_last),
      .zs_tile_buffer(zs_tile_buffer),
      .zs_tile_final(zs_tile_final),
      .zs_tile_rt(zs_tile_rt),
      .zs_block_idle(zs_block_idle),
      .zs_quiet(zs_quiet),
      .zs_progress(zs_progress)
  );

  chd_order #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .zs_ord_valid(zs_ord_valid),
      .zs_ord_ready(zs_ord_ready),
      .zs_ord_kind(zs_ord_kind),
      .zs_ord_set(zs_ord_set),
      .zs_ord_tile_x(zs_ord_tile_x),
      .zs_ord_tile_y(zs_ord_tile_y),
      .zs_ord_pass(zs_ord_pass),
      .zs_ord_quad_valid(zs_ord_quad_valid),
      .zs_ord_quad_x(zs_ord_quad_x),
      .zs_ord_quad_y(zs_ord_quad_y),
      .zs_ord_coverage(zs_ord_coverage),
      .zs_ord_depth(zs_ord_depth),
      .zs_ord_bary(zs_ord_bary),
      .zs_ord_late(zs_ord_late),
      .zs_ord_prim(zs_ord_prim),
      .zs_ord_state(zs_ord_state),
      .zs_ord_blend_const(zs_ord_blend_const),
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
      .ord_ret_valid(ord_ret_valid),
      .zs_ret_ready(zs_ret_ready),
      .ord_ret_set(ord_ret_set),
      .ord_ret_quad_x(ord_ret_quad_x),
      .ord_ret_quad_y(ord_ret_quad_y),
      .ord_ret_coverage(ord_ret_coverage),
      .ord_ret_late(ord_ret_late),
      .ord_ret_depth(ord_ret_depth),
      .ord_ret_kill(ord_ret_kill),
      .ord_ret_shader_depth(ord_ret_shader_depth),
      .ord_ret_color(ord_ret_color),
      .ord_ret_state(ord_ret_state),
      .ord_ret_blend_const(ord_ret_blend_const),
      .ord_drop_valid(ord_drop_valid),
      .ord_drop_set(ord_drop_set),
      .ord_drop_quad_x(ord_drop_quad_x),
      .ord_drop_quad_y(ord_drop_quad_y),
      .ord_drop_late(ord_drop_late),
      .ord_fault_ready(ord_fault_ready),
      .ord_fault_valid(ord_fault_valid),
      .ord_fault_code(ord_fault_code),
      .ord_fault_pass(ord_fault_pass),
      .ord_fault_prim(ord_fault_prim),
      .ord_fault_addr(ord_fault_addr),
      .ord_quiet(ord_quiet),
      .ord_progress(ord_progress)
  );

  chd_blend #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_blend (
      .clk(clk),
      .rst_n(rst_n),
      .zs_blend_valid(zs_blend_valid),
      .blend_ready(blend_ready),
      .zs_blend_set(zs_blend_set),
      .zs_blend_quad_x(zs_blend_quad_x),
      .zs_blend_quad_y(zs_blend_quad_y),
      .zs_blend_coverage(zs_blend_coverage),
      .zs_blend_color(zs_blend_color),
      .zs_blend_state(zs_blend_state),
      .zs_blend_blend_const(zs_blend_blend_const),
      .wb_blend_ctx_valid(wb_blend_ctx_valid),
      .wb_blend_ctx_set(wb_blend_ctx_set),
      .wb_blend_ctx_slot(wb_blend_ctx_slot),
      .wb_blend_ctx_format(wb_blend_ctx_format),
      .wb_blend_ctx_clear(wb_blend_ctx_clear),
      .wb_blend_clear_valid(wb_blend_clear_valid),
      .wb_blend_clear_set(wb_blend_clear_set),
      .wb_blend_clear_block(wb_blend_clear_block),
      .wb_blend_clear_slot(wb_blend_clear_slot),
      .wb_blend_clear_load(wb_blend_clear_load),
      .wb_blend_rd_valid(wb_blend_rd_valid),
      .blend_wb_rd_ready(blend_wb_rd_ready),
      .wb_blend_rd_set(wb_blend_rd_set),
      .wb_blend_rd_quad_x(wb_blend_rd_quad_x),
      .wb_blend_rd_quad_y(wb_blend_rd_quad_y),
      .blend_wb_rd_valid(blend_wb_rd_valid),
      .blend_wb_rd_data(blend_wb_rd_data),
      .wb_blend_wr_valid(wb_blend_wr_valid),
      .blend_wb_wr_ready(blend_wb_wr_ready),
      .wb_blend_wr_set(wb_blend_wr_set),
      .wb_blend_wr_quad_x(wb_blend_wr_quad_x),
      .wb_blend_wr_quad_y(wb_blend_wr_quad_y),
      .wb_blend_wr_data(wb_blend_wr_data),
      .wb_blend_wr_mask(wb_blend_wr_mask),
      .blend_wb_wr_done(blend_wb_wr_done),
      .blend_block_idle(blend_block_idle),
      .blend_quiet(blend_quiet),
      .blend_progress(blend_progress)
  );

  chd_wb #(
      .TILE_SIZE(TILE_SIZE),
      .PASS_PRIMS(PASS_PRIMS),
      .SAMPLES(SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .fe_abort(fe_abort),
      .zs_tile_valid(zs_tile_valid),
      .zs_tile_kind(zs_tile_kind),
      .zs_tile_set(zs_tile_set),
      .zs_tile_x(zs_tile_x),
      .zs_tile_y(zs_tile_y),
      .zs_tile_pass(zs_tile_pass),
      .zs_tile_first(zs_tile_first),
      .zs_tile_last(zs_tile_last),
      .zs_tile_buffer(zs_tile_buffer),
      .zs_tile_final(zs_tile_final),
      .zs_tile_rt(zs_tile_rt),
      .walk_wb_tile_valid(walk_wb_tile_valid),
      .walk_wb_tile_ready(walk_wb_tile_ready),
      .walk_wb_tile_set(walk_wb_tile_set),
      .walk_wb_tile_x(walk_wb_tile_x),
      .walk_wb_tile_y(walk_wb_tile_y),
      .walk_wb_tile_pass(walk_wb_tile_pass),
      .walk_wb_tile_first(walk_wb_tile_first),
      .walk_wb_tile_last(walk_wb_tile_last),
      .walk_wb_tile_buffer(walk_wb_tile_buffer),
      .walk_wb_tile_final(walk_wb_tile_final),
      .walk_wb_tile_rt(walk_wb_tile_rt),
      .rast_tile_done_valid(rast_tile_done_valid),
      .rast_tile_done_set(rast_tile_done_set),
      .wb_block_ready(wb_block_ready),
      .wb_tile_credit_valid(wb_tile_credit_valid),
      .wb_tile_credit_set(wb_tile_credit_set),
      .zs_block_idle(zs_block_idle),
      .blend_block_idle(blend_block_idle),
      .wb_zs_rd_valid(wb_zs_rd_valid),
      .zs_wb_rd_ready(zs_wb_rd_ready),
      .wb_zs_rd_set(wb_zs_rd_set),
      .wb_zs_rd_quad_x(wb_zs_rd_quad_x),
      .wb_zs_rd_quad_y(wb_zs_rd_quad_y),
      .zs_wb_rd_valid(zs_wb_rd_valid),
      .zs_wb_rd_data(zs_wb_rd_data),
      .wb_zs_wr_valid(wb_zs_wr_valid),
      .zs_wb_wr_ready(zs_wb_wr_ready),
      .wb_zs_wr_set(wb_zs_wr_set),
      .wb_zs_wr_quad_x(wb_zs_wr_quad_x),
      .wb_zs_wr_quad_y(wb_zs_wr_quad_y),
      .wb_zs_wr_data(wb_zs_wr_data),
      .wb_zs_wr_mask(wb_zs_wr_mask),
      .zs_wb_wr_done(zs_wb_wr_done),
      .wb_zs_clear_valid(wb_zs_clear_valid),
      .wb_zs_clear_set(wb_zs_clear_set),
      .wb_zs_clear_block(wb_zs_clear_block),
      .wb_zs_clear_load(wb_zs_clear_load),
      .wb_zs_clear_value(wb_zs_clear_value),
      .wb_blend_ctx_valid(wb_blend_ctx_valid),
      .wb_blend_ctx_set(wb_blend_ctx_set),
      .wb_blend_ctx_slot(wb_blend_ctx_slot),
      .wb_blend_ctx_format(wb_blend_ctx_format),
      .wb_blend_ctx_clear(wb_blend_ctx_clear),
      .wb_blend_rd_valid(wb_blend_rd_valid),
      .blend_wb_rd_ready(blend_wb_rd_ready),
      .wb_blend_rd_set(wb_blend_rd_set),
      .wb_blend_rd_quad_x(wb_blend_rd_quad_x),
      .wb_blend_rd_quad_y(wb_blend_rd_quad_y),
      .blend_wb_rd_valid(blend_wb_rd_valid),
      .blend_wb_rd_data(blend_wb_rd_data),
      .wb_blend_wr_valid(wb_blend_wr_valid),
      .blend_wb_wr_ready(blend_wb_wr_ready),
      .wb_blend_wr_set(wb_blend_wr_set),
      .wb_blend_wr_quad_x(wb_blend_wr_quad_x),
      .wb_blend_wr_quad_y(wb_blend_wr_quad_y),
      .wb_blend_wr_data(wb_blend_wr_data),
      .wb_blend_wr_mask(wb_blend_wr_mask),
      .blend_wb_wr_done(blend_wb_wr_done),
      .wb_blend_clear_valid(wb_blend_clear_valid),
      .wb_blend_clear_set(wb_blend_clear_set),
      .wb_blend_clear_block(wb_blend_clear_block),
      .wb_blend_clear_load(wb_blend_clear_load),
      .wb_blend_clear_slot(wb_blend_clear_slot),
      .fe_rt_win_base(fe_rt_win_base),
      .fe_rt_win_limit(fe_rt_win_limit),
      .wb_awvalid(wb_awvalid),
      .wb_awready(wb_awready),
      .wb_awid(wb_awid),
      .wb_awaddr(wb_awaddr),
      .wb_awlen(wb_awlen),
      .wb_awsize(wb_awsize),
      .wb_awburst(wb_awburst),
      .wb_wvalid(wb_wvalid),
      .wb_wready(wb_wready),
      .wb_wdata(wb_wdata),
      .wb_wstrb(wb_wstrb),
      .wb_wlast(wb_wlast),
      .wb_bvalid(wb_bvalid),
      .wb_bready(wb_bready),
      .wb_bid(wb_bid),
      .wb_bresp(wb_bresp),
      .wb_arvalid(wb_arvalid),
      .wb_arready(wb_arready),
      .wb_arid(wb_arid),
      .wb_araddr(wb_araddr),
      .wb_arlen(wb_arlen),
      .wb_arsize(wb_arsize),
      .wb_arburst(wb_arburst),
      .wb_rvalid(wb_rvalid),
      .wb_rready(wb_rready),
      .wb_rid(wb_rid),
      .wb_rdata(wb_rdata),
      .wb_rresp(wb_rresp),
      .wb_rlast(wb_rlast),
      .be_release_valid(be_release_valid),
      .be_release_buffer(be_release_buffer),
      .wb_fault_ready(wb_fault_ready),
      .wb_fault_valid(wb_fault_valid),
      .wb_fault_code(wb_fault_code),
      .wb_fault_pass(wb_fault_pass),
      .wb_fault_prim(wb_fault_prim),
      .wb_fault_addr(wb_fault_addr),
      .wb_quiet(wb_quiet),
      .wb_progress(wb_progress)
  );


  // reads: pfetch and wb share the master, the requester in the top id bits
  wire [AXI_ID_W-2:0] read_arid;
  wire [AXI_ID_W-2:0] read_rid;

  chd_axi_rd_arb #(
      .REQUESTERS(2),
      .ID_WIDTH  (AXI_SUB_ID_W),
      .GATE_READY(0)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_arvalid({wb_arvalid, pfetch_arvalid}),
      .req_arready({wb_arready, pfetch_arready}),
      .req_arid({wb_arid, pfetch_arid}),
      .req_araddr({wb_araddr, pfetch_araddr}),
      .req_arlen({wb_arlen, pfetch_arlen}),
      .req_arsize({wb_arsize, pfetch_arsize}),
      .req_arburst({wb_arburst, pfetch_arburst}),
      .req_rvalid({wb_rvalid, pfetch_rvalid}),
      .req_rready({wb_rready, pfetch_rready}),
      .req_rid({wb_rid, pfetch_rid}),
      .req_rdata({wb_rdata, pfetch_rdata}),
      .req_rresp({wb_rresp, pfetch_rresp}),
      .req_rlast({wb_rlast, pfetch_rlast}),
      .m_arvalid(m_be_arvalid),
      .m_arready(m_be_arready),
      .m_arid(read_arid),
      .m_araddr(m_be_araddr),
      .m_arlen(m_be_arlen),
      .m_arsize(m_be_arsize),
      .m_arburst(m_be_arburst),
      .m_rvalid(m_be_rvalid),
      .m_rready(m_be_rready),
      .m_rid(read_rid),
      .m_rdata(m_be_rdata),
      .m_rresp(m_be_rresp),
      .m_rlast(m_be_rlast)
  );

  // the memory echoes the id, so its top bit is always zero here
  assign m_be_arid = {1'b0, read_arid};
  assign read_rid  = m_be_rid[AXI_ID_W-2:0];

  // writes come from wb only
  wire [AXI_SUB_ID_W-1:0] write_awid;
  wire [AXI_SUB_ID_W-1:0] write_bid;

  chd_axi_wr_arb #(
      .REQUESTERS(1),
      .ID_WIDTH  (AXI_SUB_ID_W),
      .GATE_READY(0)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_awvalid(wb_awvalid),
      .req_awready(wb_awready),
      .req_awid(wb_awid),
      .req_awaddr(wb_awaddr),
      .req_awlen(wb_awlen),
      .req_awsize(wb_awsize),
      .req_awburst(wb_awburst),
      .req_wvalid(wb_wvalid),
      .req_wready(wb_wready),
      .req_wdata(wb_wdata),
      .req_wstrb(wb_wstrb),
      .req_wlast(wb_wlast),
      .req_bvalid(wb_bvalid),
      .req_bready(wb_bready),
      .req_bid(wb_bid),
      .req_bresp(wb_bresp),
      .m_awvalid(m_be_awvalid),
      .m_awready(m_be_awready),
      .m_awid(write_awid),
      .m_awaddr(m_be_awaddr),
      .m_awlen(m_be_awlen),
      .m_awsize(m_be_awsize),
      .m_awburst(m_be_awburst),
      .m_wvalid(m_be_wvalid),
      .m_wready(m_be_wready),
      .m_wdata(m_be_wdata),
      .m_wstrb(m_be_wstrb),
      .m_wlast(m_be_wlast),
      .m_bvalid(m_be_bvalid),
      .m_bready(m_be_bready),
      .m_bid(write_bid),
      .m_bresp(m_be_bresp)
  );

  assign m_be_awid = {BE_REQ_WB, write_awid};
  assign write_bid = m_be_bid[AXI_SUB_ID_W-1:0];

  // fault reports of wb, pfetch and order, one a clock to the front end; every
  // source waits while its queue is nearly full, so no report is refused
  localparam FAULT_W = FAULT_CODE_W + 8 + 16 + AXI_ADDR_W;

  wire [FAULT_SOURCES-1:0] fault_push = {ord_fault_valid, pfetch_fault_valid, wb_fault_valid};
  wire [FAULT_SOURCES*FAULT_W-1:0] fault_push_data = {
    ord_fault_code,
    ord_fault_pass,
    ord_fault_prim,
    ord_fault_addr,
    pfetch_fault_code,
    pfetch_fault_pass,
    pfetch_fault_prim,
    pfetch_fault_addr,
    wb_fault_code,
    wb_fault_pass,
    wb_fault_prim,
    wb_fault_addr
  };
  wire [FAULT_SOURCES-1:0] fault_ready;
  // read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FAULT_SOURCES-1:0] fault_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fault_quiet;

  assign wb_fault_ready = fault_ready[0];
  assign pfetch_fault_ready = fault_ready[1];
  assign ord_fault_ready = fault_ready[2];

  chd_fault_arb #(
      .SOURCES(FAULT_SOURCES),
      .WIDTH(FAULT_W),
      .DEPTH({FAULT_SOURCES{FAULT_DEPTH}}),
      .SLACK({FAULT_SOURCES{8'd1}}),
      .GATE_READY(0)
  ) u_fault_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (fault_push),
      .source_record(fault_push_data),
      .source_ready (fault_ready),
      .source_free  (fault_push_ready),
      .out_ready    (be_fault_ready),
      .out_valid    (be_fault_valid),
      .out_record   ({be_fault_code, be_fault_pass, be_fault_prim, be_fault_addr}),
      .arb_quiet    (fault_quiet)
  );

  // quiet and progress
  assign be_quiet = walk_quiet & pfetch_quiet & rast_quiet & zs_quiet & ord_quiet & blend_quiet &
      wb_quiet & fault_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_progress <= 1'b0;
    end else begin
      be_progress <= walk_progress | pfetch_progress | rast_progress | zs_progress | ord_progress |
          blend_progress | wb_progress;
    end
  end

endmodule
