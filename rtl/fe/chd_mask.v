module chd_mask (
    clk,
    rst_n,
    mrec_valid,
    mrec_ready,
    mrec_kind,
    mrec_buffer,
    mrec_id,
    mrec_block,
    mrec_tiles,
    mask_flush_done_valid,
    mask_flush_done_buffer,
    bin_free,
    bin_buffer_pass,
    reg_pass_base0,
    reg_pass_base1,
    reg_bin_win_base,
    reg_bin_win_limit,
    be_coarse_req_valid,
    be_coarse_req_ready,
    be_coarse_req_buffer,
    be_coarse_req_row,
    fe_coarse_rsp_valid,
    fe_coarse_rsp_data,
    mask_awvalid,
    mask_awready,
    mask_awid,
    mask_awaddr,
    mask_awlen,
    mask_awsize,
    mask_awburst,
    mask_wvalid,
    mask_wready,
    mask_wdata,
    mask_wstrb,
    mask_wlast,
    mask_bvalid,
    mask_bready,
    mask_bid,
    mask_bresp,
    mask_arvalid,
    mask_arready,
    mask_arid,
    mask_araddr,
    mask_arlen,
    mask_arsize,
    mask_arburst,
    mask_rvalid,
    mask_rready,
    mask_rid,
    mask_rdata,
    mask_rresp,
    mask_rlast,
    mask_evict_fault_valid,
    mask_evict_fault_code,
    mask_evict_fault_pass,
    mask_evict_fault_prim,
    mask_evict_fault_addr,
    mask_evict_fault_ready,
    mask_fill_fault_valid,
    mask_fill_fault_code,
    mask_fill_fault_pass,
    mask_fill_fault_prim,
    mask_fill_fault_addr,
    mask_fill_fault_ready,
    fe_abort,
    mask_quiet,
    mask_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = 6;
  localparam COUNT_W = 8;
  localparam HALF_W = FINE_SEGMENT_W / 2;
  localparam RECORD_W_IN = 1 + 1 + PRIM_ID_W + BLOCK_W + BLOCK_TILES;
  localparam [AXI_ADDR_W-1:0] FINE_OFFSET = PASS_FINE_OFFSET;

  input wire clk;
  input wire rst_n;

  input wire mrec_valid;
  output wire mrec_ready;
  input wire mrec_kind;
  input wire mrec_buffer;
  input wire [PRIM_ID_W-1:0] mrec_id;
  input wire [BLOCK_W-1:0] mrec_block;
  input wire [BLOCK_TILES-1:0] mrec_tiles;

  output wire mask_flush_done_valid;
  output wire mask_flush_done_buffer;
  input wire [1:0] bin_free;
  input wire [15:0] bin_buffer_pass;

  input wire [AXI_ADDR_W-1:0] reg_pass_base0;
  input wire [AXI_ADDR_W-1:0] reg_pass_base1;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_base;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_limit;

  input wire be_coarse_req_valid;
  output wire be_coarse_req_ready;
  input wire be_coarse_req_buffer;
  input wire [BLOCK_W-1:0] be_coarse_req_row;
  output wire fe_coarse_rsp_valid;
  output wire [COARSE_ROW_W-1:0] fe_coarse_rsp_data;

  output wire mask_awvalid;
  input wire mask_awready;
  output wire [AXI_SUB_ID_W-1:0] mask_awid;
  output wire [AXI_ADDR_W-1:0] mask_awaddr;
  output wire [AXI_LEN_W-1:0] mask_awlen;
  output wire [2:0] mask_awsize;
  output wire [1:0] mask_awburst;
  output wire mask_wvalid;
  input wire mask_wready;
  output wire [AXI_DATA_W-1:0] mask_wdata;
  output wire [AXI_STRB_W-1:0] mask_wstrb;
  output wire mask_wlast;
  input wire mask_bvalid;
  output wire mask_bready;
  input wire [AXI_SUB_ID_W-1:0] mask_bid;
  input wire [1:0] mask_bresp;
  output wire mask_arvalid;
  input wire mask_arready;
  output wire [AXI_SUB_ID_W-1:0] mask_arid;
  output wire [AXI_ADDR_W-1:0] mask_araddr;
  output wire [AXI_LEN_W-1:0] mask_arlen;
  output wire [2:0] mask_arsize;
  output wire [1:0] mask_arburst;
  input wire mask_rvalid;
  output wire mask_rready;
  input wire [AXI_SUB_ID_W-1:0] mask_rid;
  input wire [AXI_DATA_W-1:0] mask_rdata;
  input wire [1:0] mask_rresp;
  input wire mask_rlast;

  // reports of the write and read channels, one source each
  output reg mask_evict_fault_valid;
  output reg [FAULT_CODE_W-1:0] mask_evict_fault_code;
  output reg [7:0] mask_evict_fault_pass;
  output reg [15:0] mask_evict_fault_prim;
  output reg [AXI_ADDR_W-1:0] mask_evict_fault_addr;
  input wire mask_evict_fault_ready;
  output reg mask_fill_fault_valid;
  output reg [FAULT_CODE_W-1:0] mask_fill_fault_code;
  output reg [7:0] mask_fill_fault_pass;
  output reg [15:0] mask_fill_fault_prim;
  output reg [AXI_ADDR_W-1:0] mask_fill_fault_addr;
  input wire mask_fill_fault_ready;

  input wire fe_abort;
  output wire mask_quiet;
  output wire mask_progress;

  // abort, taken through a register so that no output follows the port
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
    end
  end

  // input skid
  wire rec_valid;
  wire rec_ready;
  wire rec_kind;
  wire rec_buffer;
  wire [PRIM_ID_W-1:0] rec_id;
  wire [BLOCK_W-1:0] rec_block;
  wire [BLOCK_TILES-1:0] rec_tiles;

  chd_skid #(
      .WIDTH     (RECORD_W_IN),
      .GATE_READY(0)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mrec_valid),
      .in_ready (mrec_ready),
      .in_data  ({mrec_kind, mrec_buffer, mrec_id, mrec_block, mrec_tiles}),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data ({rec_kind, rec_buffer, rec_id, rec_block, rec_tiles})
  );

  // Fine-segment bases of the two pass regions and the bin window, taken
  // through a register. Software writes them only while the block is idle,
  // so the extra clock is never seen.
  reg [AXI_ADDR_W-1:0] fine_base0;
  reg [AXI_ADDR_W-1:0] fine_base1;
  reg [AXI_ADDR_W-1:0] bin_win_base_q;
  reg [AXI_ADDR_W-1:0] bin_win_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_base0      <= {AXI_ADDR_W{1'b0}};
      fine_base1      <= {AXI_ADDR_W{1'b0}};
      bin_win_base_q  <= {AXI_ADDR_W{1'b0}};
      bin_win_limit_q <= {AXI_ADDR_W{1'b0}};
    end else begin
      fine_base0      <= reg_pass_base0 + FINE_OFFSET;
      fine_base1      <= reg_pass_base1 + FINE_OFFSET;
      bin_win_base_q  <= reg_bin_win_base;
      bin_win_limit_q <= reg_bin_win_limit;
    end
  end

  // a segment response is taken only while the fault queue of its channel has
  // room; the block holds bready and rready low for it in the same way
  wire evict_bvalid = mask_bvalid & mask_evict_fault_ready;
  wire fill_rvalid = mask_rvalid & mask_fill_fault_ready;

  // write-combining buffer
  wire victim_valid;
  wire victim_ready;
  wire [ENTRY_W-1:0] victim_entry;
  wire [BLOCK_W-1:0] victim_block;
  wire [GROUP_W-1:0] victim_group;
  wire victim_buffer;
  wire read_valid;
  wire [ENTRY_W-1:0] read_entry;
  wire [FINE_SEGMENT_W-1:0] read_data;
  wire fill_req_valid;
  wire fill_req_ready;
  wire [ENTRY_W-1:0] fill_req_entry;
  wire [BLOCK_W-1:0] fill_req_block;
  wire [GROUP_W-1:0] fill_req_group;
  wire fill_req_buffer;
  wire [COUNT_W-1:0] fill_req_wait;
  wire fill_wr_valid;
  wire fill_wr_ready;
  wire [ENTRY_W-1:0] fill_wr_entry;
  wire fill_wr_half;
  wire [HALF_W-1:0] fill_wr_bits;
  wire fill_clear_valid;
  wire [ENTRY_W-1:0] fill_clear_entry;
  wire evict_idle;
  wire fill_idle;
  wire wcb_quiet;

  chd_mask_wcb #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_wcb (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_abort         (abort_q),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_kind         (rec_kind),
      .rec_buffer       (rec_buffer),
      .rec_id           (rec_id),
      .rec_block        (rec_block),
      .rec_tiles        (rec_tiles),
      .victim_valid     (victim_valid),
      .victim_ready     (victim_ready),
      .victim_entry     (victim_entry),
      .victim_block     (victim_block),
      .victim_group     (victim_group),
      .victim_buffer    (victim_buffer),
      .read_valid       (read_valid),
      .read_entry       (read_entry),
      .read_data        (read_data),
      .fill_req_valid   (fill_req_valid),
      .fill_req_ready   (fill_req_ready),
      .fill_req_entry   (fill_req_entry),
      .fill_req_block   (fill_req_block),
      .fill_req_group   (fill_req_group),
      .fill_req_buffer  (fill_req_buffer),
      .fill_req_wait    (fill_req_wait),
      .fill_wr_valid    (fill_wr_valid),
      .fill_wr_ready    (fill_wr_ready),
      .fill_wr_entry    (fill_wr_entry),
      .fill_wr_half     (fill_wr_half),
      .fill_wr_bits     (fill_wr_bits),
      .fill_clear_valid (fill_clear_valid),
      .fill_clear_entry (fill_clear_entry),
      .evict_idle       (evict_idle),
      .fill_idle        (fill_idle),
      .flush_done_valid (mask_flush_done_valid),
      .flush_done_buffer(mask_flush_done_buffer),
      .wcb_quiet        (wcb_quiet)
  );

  // coarse port shared by eviction and fill; eviction has priority
  wire evict_coarse_en;
  wire evict_coarse_we;
  wire evict_coarse_buffer;
  wire [BLOCK_W-1:0] evict_coarse_row;
  wire [COARSE_ROW_W-1:0] evict_coarse_wdata;
  wire fill_coarse_en;
  wire fill_coarse_buffer;
  wire [BLOCK_W-1:0] fill_coarse_row;
  wire [COARSE_ROW_W-1:0] coarse_rdata;
  wire coarse_quiet;

  wire [COUNT_W-1:0] answered_count;
  wire evict_fault_valid;
  wire [FAULT_CODE_W-1:0] evict_fault_code;
  wire [AXI_ADDR_W-1:0] evict_fault_addr;
  wire evict_fault_buffer;

  chd_mask_evict #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_evict (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_abort          (abort_q),
      .fine_base0        (fine_base0),
      .fine_base1        (fine_base1),
      .reg_bin_win_base  (bin_win_base_q),
      .reg_bin_win_limit (bin_win_limit_q),
      .victim_valid      (victim_valid),
      .victim_ready      (victim_ready),
      .victim_entry      (victim_entry),
      .victim_block      (victim_block),
      .victim_group      (victim_group),
      .victim_buffer     (victim_buffer),
      .read_valid        (read_valid),
      .read_entry        (read_entry),
      .read_data         (read_data),
      .coarse_en         (evict_coarse_en),
      .coarse_we         (evict_coarse_we),
      .coarse_buffer     (evict_coarse_buffer),
      .coarse_row        (evict_coarse_row),
      .coarse_wdata      (evict_coarse_wdata),
      .coarse_rdata      (coarse_rdata),
      .awvalid           (mask_awvalid),
      .awready           (mask_awready),
      .awid              (mask_awid),
      .awaddr            (mask_awaddr),
      .awlen             (mask_awlen),
      .awsize            (mask_awsize),
      .awburst           (mask_awburst),
      .wvalid            (mask_wvalid),
      .wready            (mask_wready),
      .wdata             (mask_wdata),
      .wstrb             (mask_wstrb),
      .wlast             (mask_wlast),
      .bvalid            (evict_bvalid),
      .bready            (mask_bready),
      .bid               (mask_bid),
      .bresp             (mask_bresp),
      .answered_count    (answered_count),
      .evict_fault_valid (evict_fault_valid),
      .evict_fault_code  (evict_fault_code),
      .evict_fault_addr  (evict_fault_addr),
      .evict_fault_buffer(evict_fault_buffer),
      .evict_idle        (evict_idle)
  );

  wire fill_fault_valid;
  wire [FAULT_CODE_W-1:0] fill_fault_code;
  wire [AXI_ADDR_W-1:0] fill_fault_addr;
  wire fill_fault_buffer;

  chd_mask_fill #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_abort         (abort_q),
      .fine_base0       (fine_base0),
      .fine_base1       (fine_base1),
      .reg_bin_win_base (bin_win_base_q),
      .reg_bin_win_limit(bin_win_limit_q),
      .fill_req_valid   (fill_req_valid),
      .fill_req_ready   (fill_req_ready),
      .fill_req_entry   (fill_req_entry),
      .fill_req_block   (fill_req_block),
      .fill_req_group   (fill_req_group),
      .fill_req_buffer  (fill_req_buffer),
      .fill_req_wait    (fill_req_wait),
      .answered_count   (answered_count),
      .coarse_busy      (evict_coarse_en),
      .coarse_en        (fill_coarse_en),
      .coarse_buffer    (fill_coarse_buffer),
      .coarse_row       (fill_coarse_row),
      .coarse_rdata     (coarse_rdata),
      .arvalid          (mask_arvalid),
      .arready          (mask_arready),
      .arid             (mask_arid),
      .araddr           (mask_araddr),
      .arlen            (mask_arlen),
      .arsize           (mask_arsize),
      .arburst          (mask_arburst),
      .rvalid           (fill_rvalid),
      .rready           (mask_rready),
      .rid              (mask_rid),
      .rdata            (mask_rdata),
      .rresp            (mask_rresp),
      .rlast            (mask_rlast),
      .fill_wr_valid    (fill_wr_valid),
      .fill_wr_ready    (fill_wr_ready),
      .fill_wr_entry    (fill_wr_entry),
      .fill_wr_half     (fill_wr_half),
      .fill_wr_bits     (fill_wr_bits),
      .fill_clear_valid (fill_clear_valid),
      .fill_clear_entry (fill_clear_entry),
      .fill_fault_valid (fill_fault_valid),
      .fill_fault_code  (fill_fault_code),
      .fill_fault_addr  (fill_fault_addr),
      .fill_fault_buffer(fill_fault_buffer),
      .fill_idle        (fill_idle)
  );

  chd_mask_coarse #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_coarse (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bin_free            (bin_free),
      .mask_en             (evict_coarse_en | fill_coarse_en),
      .mask_we             (evict_coarse_we),
      .mask_buffer         (evict_coarse_en ? evict_coarse_buffer : fill_coarse_buffer),
      .mask_row            (evict_coarse_en ? evict_coarse_row : fill_coarse_row),
      .mask_wdata          (evict_coarse_wdata),
      .mask_rdata          (coarse_rdata),
      .be_coarse_req_valid (be_coarse_req_valid),
      .be_coarse_req_ready (be_coarse_req_ready),
      .be_coarse_req_buffer(be_coarse_req_buffer),
      .be_coarse_req_row   (be_coarse_req_row),
      .fe_coarse_rsp_valid (fe_coarse_rsp_valid),
      .fe_coarse_rsp_data  (fe_coarse_rsp_data),
      .coarse_quiet        (coarse_quiet)
  );

  // fault reports; a bus error names the first primitive of the group of its
  // first segment, worked out before the report register
  localparam SEGMENT_SHIFT = $clog2(FINE_SEGMENT_BYTES);

  localparam FINE_REGION_W = SEGMENT_SHIFT + BLOCK_W + GROUP_W;

  wire [FINE_REGION_W-1:0] evict_fine_base = evict_fault_buffer ?
      fine_base1[FINE_REGION_W-1:0] : fine_base0[FINE_REGION_W-1:0];
  wire [FINE_REGION_W-1:0] fill_fine_base = fill_fault_buffer ? fine_base1[FINE_REGION_W-1:0] :
      fine_base0[FINE_REGION_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  // the bits below the group only carry the borrow
  wire [FINE_REGION_W-1:0] evict_offset = evict_fault_addr[FINE_REGION_W-1:0] - evict_fine_base;
  wire [FINE_REGION_W-1:0] fill_offset = fill_fault_addr[FINE_REGION_W-1:0] - fill_fine_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUP_W-1:0] evict_group = evict_offset[FINE_REGION_W-1-:GROUP_W];
  wire [GROUP_W-1:0] fill_group = fill_offset[FINE_REGION_W-1-:GROUP_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_evict_fault_valid <= 1'b0;
      mask_evict_fault_code  <= FAULT_NONE;
      mask_evict_fault_pass  <= 8'd0;
      mask_evict_fault_prim  <= 16'hFFFF;
      mask_evict_fault_addr  <= {AXI_ADDR_W{1'b0}};
      mask_fill_fault_valid  <= 1'b0;
      mask_fill_fault_code   <= FAULT_NONE;
      mask_fill_fault_pass   <= 8'd0;
      mask_fill_fault_prim   <= 16'hFFFF;
      mask_fill_fault_addr   <= {AXI_ADDR_W{1'b0}};
    end else begin
      mask_evict_fault_valid <= evict_fault_valid;
      if (evict_fault_valid) begin
        mask_evict_fault_code <= evict_fault_code;
        mask_evict_fault_addr <= evict_fault_addr;
        mask_evict_fault_pass <= bin_buffer_pass[evict_fault_buffer*8+:8];
        mask_evict_fault_prim <= (evict_fault_code == FAULT_FE_BUS) ?
            {{(16 - GROUP_W - 6) {1'b0}}, evict_group, 6'd0} : 16'hFFFF;
      end

      mask_fill_fault_valid <= fill_fault_valid;
      if (fill_fault_valid) begin
        mask_fill_fault_code <= fill_fault_code;
        mask_fill_fault_addr <= fill_fault_addr;
        mask_fill_fault_pass <= bin_buffer_pass[fill_fault_buffer*8+:8];
        mask_fill_fault_prim <= (fill_fault_code == FAULT_FE_BUS) ?
            {{(16 - GROUP_W - 6) {1'b0}}, fill_group, 6'd0} : 16'hFFFF;
      end
    end
  end

  assign mask_quiet = ~rec_valid & wcb_quiet & evict_idle & fill_idle & coarse_quiet &
      ~evict_fault_valid & ~fill_fault_valid & ~mask_evict_fault_valid & ~mask_fill_fault_valid;
  // progress is registered, to keep the handshakes off the watchdog's path
  reg progress_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q <= 1'b0;
    end else begin
      progress_q <= (rec_valid & rec_ready) | (mask_wvalid & mask_wready) |
          (evict_bvalid & mask_bready) | (fill_rvalid & mask_rready);
    end
  end

  assign mask_progress = progress_q;

endmodule
