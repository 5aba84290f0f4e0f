module chd_be_front_bench (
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
    be_coarse_req_valid,
    be_coarse_req_ready,
    be_coarse_req_buffer,
    be_coarse_req_row,
    fe_coarse_rsp_valid,
    fe_coarse_rsp_data,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast,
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
    zs_bound_min,
    zs_bound_max,
    rast_widen_valid,
    rast_widen_set,
    rast_widen_block,
    rast_widen_min,
    rast_widen_max,
    wb_block_ready,
    rast_tile_done_valid,
    rast_tile_done_set,
    wb_tile_credit_valid,
    wb_tile_credit_set,
    pfetch_fault_valid,
    pfetch_fault_code,
    pfetch_fault_pass,
    pfetch_fault_prim,
    pfetch_fault_addr,
    walk_quiet,
    pfetch_quiet,
    rast_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RT_W = 320;
  localparam BOUNDS_W = 2 * PIXEL_BLOCKS * DEPTH_W;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire fe_pass_valid;
  output wire fe_pass_ready;
  input wire fe_pass_buffer;
  input wire [7:0] fe_pass_number;
  input wire fe_pass_first;
  input wire fe_pass_last;
  input wire [PRIM_COUNT_W-1:0] fe_pass_prims;
  input wire [31:0] fe_pass_base;
  input wire [RT_W-1:0] fe_pass_rt;
  output wire be_coarse_req_valid;
  input wire be_coarse_req_ready;
  output wire be_coarse_req_buffer;
  output wire [BLOCK_W-1:0] be_coarse_req_row;
  input wire fe_coarse_rsp_valid;
  input wire [COARSE_ROW_W-1:0] fe_coarse_rsp_data;
  output wire m_arvalid;
  input wire m_arready;
  output wire [AXI_ID_W-1:0] m_arid;
  output wire [31:0] m_araddr;
  output wire [7:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  input wire m_rvalid;
  output wire m_rready;
  input wire [AXI_ID_W-1:0] m_rid;
  input wire [AXI_DATA_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;
  output wire rast_valid;
  input wire rast_ready;
  output wire [1:0] rast_kind;
  output wire rast_set;
  output wire [TILE_COORD_W-1:0] rast_tile_x;
  output wire [TILE_COORD_W-1:0] rast_tile_y;
  output wire [7:0] rast_pass;
  output wire rast_first;
  output wire rast_last;
  output wire rast_buffer;
  output wire rast_final_tile;
  output wire [RT_W-1:0] rast_rt;
  output wire [LANES-1:0] rast_quad_valid;
  output wire [LANES*QUAD_COORD_W-1:0] rast_quad_x;
  output wire [LANES*QUAD_COORD_W-1:0] rast_quad_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] rast_coverage;
  output wire [LANES*QUAD_DEPTHS_W-1:0] rast_depth;
  output wire [LANES*QUAD_BARY_W-1:0] rast_bary;
  output wire [PRIM_ID_W-1:0] rast_prim;
  output wire [SR_USED_W-1:0] rast_state;
  output wire [63:0] rast_blend_const;
  output wire rast_late;
  input wire [BOUNDS_W-1:0] zs_bound_min;
  input wire [BOUNDS_W-1:0] zs_bound_max;
  output wire rast_widen_valid;
  output wire rast_widen_set;
  output wire [PIXEL_BLOCK_W-1:0] rast_widen_block;
  output wire [DEPTH_W-1:0] rast_widen_min;
  output wire [DEPTH_W-1:0] rast_widen_max;
  input wire [2*PIXEL_BLOCKS-1:0] wb_block_ready;
  output wire rast_tile_done_valid;
  output wire rast_tile_done_set;
  input wire wb_tile_credit_valid;
  input wire wb_tile_credit_set;
  output wire pfetch_fault_valid;
  output wire [7:0] pfetch_fault_code;
  output wire [7:0] pfetch_fault_pass;
  output wire [15:0] pfetch_fault_prim;
  output wire [31:0] pfetch_fault_addr;
  output wire walk_quiet;
  output wire pfetch_quiet;
  output wire rast_quiet;

  // walk to pfetch
  wire walk_fine_valid;
  wire walk_fine_ready;
  wire [31:0] walk_fine_addr;
  wire [7:0] walk_fine_pass;
  wire pfetch_fine_valid;
  wire pfetch_fine_ready;
  wire [63:0] pfetch_fine_word;
  wire walk_tok_valid;
  wire walk_tok_ready;
  wire [1:0] walk_tok_kind;
  wire [2*PRIM_ID_W-1:0] walk_tok_id;
  wire [1:0] walk_tok_id_valid;
  wire [TILE_COORD_W-1:0] walk_tok_tile_x;
  wire [TILE_COORD_W-1:0] walk_tok_tile_y;
  wire walk_tok_set;
  wire [7:0] walk_tok_pass;
  wire walk_tok_first;
  wire walk_tok_last;
  wire walk_tok_buffer;
  wire walk_tok_final_tile;
  wire [31:0] walk_tok_base;
  wire [RT_W-1:0] walk_tok_rt;
  /* verilator lint_off UNUSEDSIGNAL */
  wire walk_progress;
  wire pfetch_progress;
  wire rast_progress;
  /* verilator lint_on UNUSEDSIGNAL */

  // pfetch to rast
  wire pfetch_tok_valid;
  wire pfetch_tok_ready;
  wire [1:0] pfetch_tok_kind;
  wire [PRIM_ID_W-1:0] pfetch_tok_prim;
  wire [255:0] pfetch_tok_record;
  wire [191:0] pfetch_tok_state;
  wire [TILE_COORD_W-1:0] pfetch_tok_tile_x;
  wire [TILE_COORD_W-1:0] pfetch_tok_tile_y;
  wire pfetch_tok_set;
  wire [7:0] pfetch_tok_pass;
  wire pfetch_tok_first;
  wire pfetch_tok_last;
  wire pfetch_tok_buffer;
  wire pfetch_tok_final_tile;
  wire [RT_W-1:0] pfetch_tok_rt;
  wire [1:0] pfetch_arid;
  wire [1:0] pfetch_rid;

  // the bench models wb's side and takes no tiles from walk's queue
  /* verilator lint_off PINCONNECTEMPTY */
  chd_walk #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fe_abort            (fe_abort),
      .fe_pass_valid       (fe_pass_valid),
      .fe_pass_ready       (fe_pass_ready),
      .fe_pass_buffer      (fe_pass_buffer),
      .fe_pass_number      (fe_pass_number),
      .fe_pass_first       (fe_pass_first),
      .fe_pass_last        (fe_pass_last),
      .fe_pass_prims       (fe_pass_prims),
      .fe_pass_base        (fe_pass_base),
      .fe_pass_rt          (fe_pass_rt),
      .be_coarse_req_valid (be_coarse_req_valid),
      .be_coarse_req_ready (be_coarse_req_ready),
      .be_coarse_req_buffer(be_coarse_req_buffer),
      .be_coarse_req_row   (be_coarse_req_row),
      .fe_coarse_rsp_valid (fe_coarse_rsp_valid),
      .fe_coarse_rsp_data  (fe_coarse_rsp_data),
      .walk_fine_valid     (walk_fine_valid),
      .walk_fine_ready     (walk_fine_ready),
      .walk_fine_addr      (walk_fine_addr),
      .walk_fine_pass      (walk_fine_pass),
      .pfetch_fine_valid   (pfetch_fine_valid),
      .pfetch_fine_ready   (pfetch_fine_ready),
      .pfetch_fine_word    (pfetch_fine_word),
      .walk_tok_valid      (walk_tok_valid),
      .walk_tok_ready      (walk_tok_ready),
      .walk_tok_kind       (walk_tok_kind),
      .walk_tok_id         (walk_tok_id),
      .walk_tok_id_valid   (walk_tok_id_valid),
      .walk_tok_tile_x     (walk_tok_tile_x),
      .walk_tok_tile_y     (walk_tok_tile_y),
      .walk_tok_set        (walk_tok_set),
      .walk_tok_pass       (walk_tok_pass),
      .walk_tok_first      (walk_tok_first),
      .walk_tok_last       (walk_tok_last),
      .walk_tok_buffer     (walk_tok_buffer),
      .walk_tok_final_tile (walk_tok_final_tile),
      .walk_tok_base       (walk_tok_base),
      .walk_tok_rt         (walk_tok_rt),
      .walk_wb_tile_valid  (),
      .walk_wb_tile_ready  (1'b1),
      .walk_wb_tile_set    (),
      .walk_wb_tile_x      (),
      .walk_wb_tile_y      (),
      .walk_wb_tile_pass   (),
      .walk_wb_tile_first  (),
      .walk_wb_tile_last   (),
      .walk_wb_tile_buffer (),
      .walk_wb_tile_final  (),
      .walk_wb_tile_rt     (),
      .walk_quiet          (walk_quiet),
      .walk_progress       (walk_progress)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  chd_pfetch #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_pfetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_abort             (fe_abort),
      .walk_tok_valid       (walk_tok_valid),
      .walk_tok_ready       (walk_tok_ready),
      .walk_tok_kind        (walk_tok_kind),
      .walk_tok_id          (walk_tok_id),
      .walk_tok_id_valid    (walk_tok_id_valid),
      .walk_tok_tile_x      (walk_tok_tile_x),
      .walk_tok_tile_y      (walk_tok_tile_y),
      .walk_tok_set         (walk_tok_set),
      .walk_tok_pass        (walk_tok_pass),
      .walk_tok_first       (walk_tok_first),
      .walk_tok_last        (walk_tok_last),
      .walk_tok_buffer      (walk_tok_buffer),
      .walk_tok_final_tile  (walk_tok_final_tile),
      .walk_tok_base        (walk_tok_base),
      .walk_tok_rt          (walk_tok_rt),
      .walk_fine_valid      (walk_fine_valid),
      .walk_fine_ready      (walk_fine_ready),
      .walk_fine_addr       (walk_fine_addr),
      .walk_fine_pass       (walk_fine_pass),
      .pfetch_fine_valid    (pfetch_fine_valid),
      .pfetch_fine_ready    (pfetch_fine_ready),
      .pfetch_fine_word     (pfetch_fine_word),
      .pfetch_arvalid       (m_arvalid),
      .pfetch_arready       (m_arready),
      .pfetch_arid          (pfetch_arid),
      .pfetch_araddr        (m_araddr),
      .pfetch_arlen         (m_arlen),
      .pfetch_arsize        (m_arsize),
      .pfetch_arburst       (m_arburst),
      .pfetch_rvalid        (m_rvalid),
      .pfetch_rready        (m_rready),
      .pfetch_rid           (pfetch_rid),
      .pfetch_rdata         (m_rdata),
      .pfetch_rresp         (m_rresp),
      .pfetch_rlast         (m_rlast),
      .pfetch_tok_valid     (pfetch_tok_valid),
      .pfetch_tok_ready     (pfetch_tok_ready),
      .pfetch_tok_kind      (pfetch_tok_kind),
      .pfetch_tok_prim      (pfetch_tok_prim),
      .pfetch_tok_record    (pfetch_tok_record),
      .pfetch_tok_state     (pfetch_tok_state),
      .pfetch_tok_tile_x    (pfetch_tok_tile_x),
      .pfetch_tok_tile_y    (pfetch_tok_tile_y),
      .pfetch_tok_set       (pfetch_tok_set),
      .pfetch_tok_pass      (pfetch_tok_pass),
      .pfetch_tok_first     (pfetch_tok_first),
      .pfetch_tok_last      (pfetch_tok_last),
      .pfetch_tok_buffer    (pfetch_tok_buffer),
      .pfetch_tok_final_tile(pfetch_tok_final_tile),
      .pfetch_tok_rt        (pfetch_tok_rt),
      .pfetch_fault_ready   (1'b1),
      .pfetch_fault_valid   (pfetch_fault_valid),
      .pfetch_fault_code    (pfetch_fault_code),
      .pfetch_fault_pass    (pfetch_fault_pass),
      .pfetch_fault_prim    (pfetch_fault_prim),
      .pfetch_fault_addr    (pfetch_fault_addr),
      .pfetch_quiet         (pfetch_quiet),
      .pfetch_progress      (pfetch_progress)
  );

  // the requester number sits above the pfetch id, as the arbiter adds it
  assign m_arid = {BE_REQ_PFETCH, pfetch_arid};
  assign pfetch_rid = m_rid[AXI_SUB_ID_W-1:0];

  chd_rast #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_rast (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_abort             (fe_abort),
      .pfetch_tok_valid     (pfetch_tok_valid),
      .pfetch_tok_ready     (pfetch_tok_ready),
      .pfetch_tok_kind      (pfetch_tok_kind),
      .pfetch_tok_prim      (pfetch_tok_prim),
      .pfetch_tok_record    (pfetch_tok_record),
      .pfetch_tok_state     (pfetch_tok_state),
      .pfetch_tok_tile_x    (pfetch_tok_tile_x),
      .pfetch_tok_tile_y    (pfetch_tok_tile_y),
      .pfetch_tok_set       (pfetch_tok_set),
      .pfetch_tok_pass      (pfetch_tok_pass),
      .pfetch_tok_first     (pfetch_tok_first),
      .pfetch_tok_last      (pfetch_tok_last),
      .pfetch_tok_buffer    (pfetch_tok_buffer),
      .pfetch_tok_final_tile(pfetch_tok_final_tile),
      .pfetch_tok_rt        (pfetch_tok_rt),
      .rast_valid           (rast_valid),
      .rast_ready           (rast_ready),
      .rast_kind            (rast_kind),
      .rast_set             (rast_set),
      .rast_tile_x          (rast_tile_x),
      .rast_tile_y          (rast_tile_y),
      .rast_pass            (rast_pass),
      .rast_first           (rast_first),
      .rast_last            (rast_last),
      .rast_buffer          (rast_buffer),
      .rast_final_tile      (rast_final_tile),
      .rast_rt              (rast_rt),
      .rast_quad_valid      (rast_quad_valid),
      .rast_quad_x          (rast_quad_x),
      .rast_quad_y          (rast_quad_y),
      .rast_coverage        (rast_coverage),
      .rast_depth           (rast_depth),
      .rast_bary            (rast_bary),
      .rast_prim            (rast_prim),
      .rast_state           (rast_state),
      .rast_blend_const     (rast_blend_const),
      .rast_late            (rast_late),
      .zs_bound_min         (zs_bound_min),
      .zs_bound_max         (zs_bound_max),
      .rast_widen_valid     (rast_widen_valid),
      .rast_widen_set       (rast_widen_set),
      .rast_widen_block     (rast_widen_block),
      .rast_widen_min       (rast_widen_min),
      .rast_widen_max       (rast_widen_max),
      .wb_block_ready       (wb_block_ready),
      .rast_tile_done_valid (rast_tile_done_valid),
      .rast_tile_done_set   (rast_tile_done_set),
      .wb_tile_credit_valid (wb_tile_credit_valid),
      .wb_tile_credit_set   (wb_tile_credit_set),
      .rast_quiet           (rast_quiet),
      .rast_progress        (rast_progress)
  );

endmodule
