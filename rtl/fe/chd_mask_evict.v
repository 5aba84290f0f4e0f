module chd_mask_evict (
    clk,
    rst_n,
    fe_abort,
    fine_base0,
    fine_base1,
    reg_bin_win_base,
    reg_bin_win_limit,
    victim_valid,
    victim_ready,
    victim_entry,
    victim_block,
    victim_group,
    victim_buffer,
    read_valid,
    read_entry,
    read_data,
    coarse_en,
    coarse_we,
    coarse_buffer,
    coarse_row,
    coarse_wdata,
    coarse_rdata,
    awvalid,
    awready,
    awid,
    awaddr,
    awlen,
    awsize,
    awburst,
    wvalid,
    wready,
    wdata,
    wstrb,
    wlast,
    bvalid,
    bready,
    bid,
    bresp,
    answered_count,
    evict_fault_valid,
    evict_fault_code,
    evict_fault_addr,
    evict_fault_buffer,
    evict_idle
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
  localparam HALF_WORDS = BLOCK_TILES / 2;
  localparam WORD_BYTES = FINE_WORD_W / 8;
  localparam QUEUE_DEPTH = 4;
  localparam OUT_DEPTH = 4;
  localparam RESPONSE_DEPTH = 16;
  localparam QUEUE_W = ENTRY_W + BLOCK_W + GROUP_W + 1;
  localparam SEGMENT_INFO_W = 1 + BLOCK_W + GROUP_W + BLOCK_TILES;
  localparam AW_W = AXI_ADDR_W + 1 + SEGMENT_INFO_W;
  localparam W_W = FINE_SEGMENT_W + BLOCK_TILES;
  localparam RESPONSE_W = AXI_ADDR_W + SEGMENT_INFO_W;
  localparam CREDIT_W = $clog2(OUT_DEPTH) + 1;
  localparam [AXI_SUB_ID_W-1:0] EVICT_ID = {AXI_SUB_ID_W{1'b0}};
  localparam [AXI_ADDR_W-1:0] BEAT_BYTES = AXI_DATA_W / 8;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire [AXI_ADDR_W-1:0] fine_base0;
  input wire [AXI_ADDR_W-1:0] fine_base1;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_base;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_limit;

  input wire victim_valid;
  output wire victim_ready;
  input wire [ENTRY_W-1:0] victim_entry;
  input wire [BLOCK_W-1:0] victim_block;
  input wire [GROUP_W-1:0] victim_group;
  input wire victim_buffer;

  output wire read_valid;
  output wire [ENTRY_W-1:0] read_entry;
  input wire [FINE_SEGMENT_W-1:0] read_data;

  output wire coarse_en;
  output wire coarse_we;
  output wire coarse_buffer;
  output wire [BLOCK_W-1:0] coarse_row;
  output wire [COARSE_ROW_W-1:0] coarse_wdata;
  input wire [COARSE_ROW_W-1:0] coarse_rdata;

  output wire awvalid;
  input wire awready;
  output wire [AXI_SUB_ID_W-1:0] awid;
  output wire [AXI_ADDR_W-1:0] awaddr;
  output wire [AXI_LEN_W-1:0] awlen;
  output wire [2:0] awsize;
  output wire [1:0] awburst;
  output wire wvalid;
  input wire wready;
  output wire [AXI_DATA_W-1:0] wdata;
  output wire [AXI_STRB_W-1:0] wstrb;
  output wire wlast;
  input wire bvalid;
  output wire bready;
  /* verilator lint_off UNUSEDSIGNAL */
  // every eviction uses one id, and bresp[1] alone marks an error
  input wire [AXI_SUB_ID_W-1:0] bid;
  input wire [1:0] bresp;
  /* verilator lint_on UNUSEDSIGNAL */

  output reg [COUNT_W-1:0] answered_count;
  output reg evict_fault_valid;
  output reg [FAULT_CODE_W-1:0] evict_fault_code;
  output reg [AXI_ADDR_W-1:0] evict_fault_addr;
  output reg evict_fault_buffer;
  output wire evict_idle;

  // victim queue
  wire queue_valid;
  wire queue_pop;
  wire [QUEUE_W-1:0] queue_head;
  wire [$clog2(QUEUE_DEPTH):0] queue_level;

  chd_fifo #(
      .WIDTH     (QUEUE_W),
      .DEPTH     (QUEUE_DEPTH),
      .GATE_READY(0)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fe_abort),
      .push_valid(victim_valid),
      .push_ready(victim_ready),
      .push_data ({victim_entry, victim_block, victim_group, victim_buffer}),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .level     (queue_level)
  );

  // read: the wcb frees the entry as it is read
  reg ea_valid;
  reg [BLOCK_W-1:0] ea_block;
  reg [GROUP_W-1:0] ea_group;
  reg ea_buffer;
  wire ea_advance;
  wire ea_take = ~ea_valid | ea_advance;

  assign queue_pop  = queue_valid & ea_take & ~fe_abort;
  assign read_valid = queue_pop;
  assign read_entry = queue_head[QUEUE_W-1-:ENTRY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_valid <= 1'b0;
    end else if (fe_abort) begin
      ea_valid <= 1'b0;
    end else if (ea_take) begin
      ea_valid <= queue_pop;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      {ea_block, ea_group, ea_buffer} <= queue_head[QUEUE_W-ENTRY_W-1:0];
    end
  end

  // ea: segment data from the ram output, nonzero words and segment address
  wire [BLOCK_TILES-1:0] ea_nonzero;

  genvar k;
  genvar g;
  generate
    for (k = 0; k < BLOCK_TILES; k = k + 1) begin : g_nonzero
      assign ea_nonzero[k] = |read_data[k*FINE_WORD_W+:FINE_WORD_W];
    end
  endgenerate

  wire [AXI_ADDR_W-1:0] ea_base = ea_buffer ? fine_base1 : fine_base0;
  wire [AXI_ADDR_W-1:0] ea_offset = {
    {(AXI_ADDR_W - GROUP_W - BLOCK_W - 6) {1'b0}}, ea_group, ea_block, 6'd0
  };

  reg eb_valid;
  reg [FINE_SEGMENT_W-1:0] eb_data;
  reg [BLOCK_TILES-1:0] eb_nonzero;
  reg [AXI_ADDR_W-1:0] eb_segment;
  reg [BLOCK_W-1:0] eb_block;
  reg [GROUP_W-1:0] eb_group;
  reg eb_buffer;
  wire eb_advance;
  wire eb_take = ~eb_valid | eb_advance;

  assign ea_advance = ea_valid & eb_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eb_valid <= 1'b0;
    end else if (fe_abort) begin
      eb_valid <= 1'b0;
    end else if (eb_take) begin
      eb_valid <= ea_valid;
    end
  end

  always @(posedge clk) begin
    if (ea_advance) begin
      eb_data <= read_data;
      eb_nonzero <= ea_nonzero;
      eb_segment <= ea_base + ea_offset;
      eb_block <= ea_block;
      eb_group <= ea_group;
      eb_buffer <= ea_buffer;
    end
  end

  // eb: burst range and window check
  wire eb_lower = |eb_nonzero[HALF_WORDS-1:0];
  wire eb_upper = |eb_nonzero[BLOCK_TILES-1:HALF_WORDS];
  wire [AXI_ADDR_W-1:0] eb_start = eb_lower ? eb_segment : eb_segment + BEAT_BYTES;
  wire [AXI_ADDR_W:0] eb_end = {1'b0, eb_segment} + {1'b0, eb_upper ? 2 * BEAT_BYTES : BEAT_BYTES};
  wire eb_inside = (eb_start >= reg_bin_win_base) & (eb_end <= {1'b0, reg_bin_win_limit});

  reg ec_valid;
  reg [FINE_SEGMENT_W-1:0] ec_data;
  reg [BLOCK_TILES-1:0] ec_nonzero;
  reg [AXI_ADDR_W-1:0] ec_start;
  reg ec_two;
  reg ec_inside;
  reg [BLOCK_W-1:0] ec_block;
  reg [GROUP_W-1:0] ec_group;
  reg ec_buffer;
  wire ec_leave;
  wire ec_take = ~ec_valid | ec_leave;

  assign eb_advance = eb_valid & ec_take & ~fe_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_valid <= 1'b0;
    end else if (fe_abort) begin
      ec_valid <= 1'b0;
    end else if (ec_take) begin
      ec_valid <= eb_advance;
    end
  end

  always @(posedge clk) begin
    if (eb_advance) begin
      ec_data <= eb_data;
      ec_nonzero <= eb_nonzero;
      ec_start <= eb_start;
      ec_two <= eb_lower & eb_upper;
      ec_inside <= eb_inside;
      ec_block <= eb_block;
      ec_group <= eb_group;
      ec_buffer <= eb_buffer;
    end
  end

  // ec: the burst
  wire aw_push_ready;
  wire w_push_ready;
  wire ec_drop = ec_valid & ~ec_inside;
  wire ec_push = ec_valid & ec_inside & aw_push_ready & w_push_ready;

  assign ec_leave = ec_push | ec_drop;

  // address and data queues; data beats of a segment go only after its address
  reg aw_holding;
  wire aw_valid;
  wire [AW_W-1:0] aw_head;
  wire [$clog2(OUT_DEPTH):0] aw_level;
  wire aw_fire;

  chd_fifo #(
      .WIDTH     (AW_W),
      .DEPTH     (OUT_DEPTH),
      .GATE_READY(0)
  ) u_aw (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fe_abort & ~aw_holding),
      .push_valid(ec_push),
      .push_ready(aw_push_ready),
      .push_data ({ec_start, ec_two, ec_buffer, ec_block, ec_group, ec_nonzero}),
      .pop_valid (aw_valid),
      .pop_ready (aw_fire),
      .pop_data  (aw_head),
      .level     (aw_level)
  );

  wire w_valid;
  wire w_pop;
  wire [W_W-1:0] w_head;
  wire [$clog2(OUT_DEPTH):0] w_level;
  reg [CREDIT_W-1:0] w_credit;

  chd_fifo #(
      .WIDTH     (W_W),
      .DEPTH     (OUT_DEPTH),
      .GATE_READY(0)
  ) u_w (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fe_abort & (w_credit == 0) & ~aw_holding),
      .push_valid(ec_push),
      .push_ready(w_push_ready),
      .push_data ({ec_data, ec_nonzero}),
      .pop_valid (w_valid),
      .pop_ready (w_pop),
      .pop_data  (w_head),
      .level     (w_level)
  );

  wire response_push_ready;
  wire response_valid;
  wire [RESPONSE_W-1:0] response_head;
  wire [$clog2(RESPONSE_DEPTH):0] response_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_holding <= 1'b0;
    end else begin
      aw_holding <= awvalid & ~awready;
    end
  end

  assign awvalid = aw_valid & response_push_ready & (~fe_abort | aw_holding);
  assign awid = EVICT_ID;
  assign awaddr = aw_head[AW_W-1-:AXI_ADDR_W];
  assign awlen = {{(AXI_LEN_W - 1) {1'b0}}, aw_head[SEGMENT_INFO_W]};
  assign awsize = AXI_SIZE_32B;
  assign awburst = AXI_BURST_INCR;
  assign aw_fire = awvalid & awready;

  // beats
  reg w_second;
  wire [FINE_SEGMENT_W-1:0] w_data = w_head[W_W-1-:FINE_SEGMENT_W];
  wire [BLOCK_TILES-1:0] w_nonzero = w_head[BLOCK_TILES-1:0];
  wire w_has_lower = |w_nonzero[HALF_WORDS-1:0];
  wire w_has_upper = |w_nonzero[BLOCK_TILES-1:HALF_WORDS];
  wire w_half = w_second | ~w_has_lower;
  wire w_last_beat = w_half | ~w_has_upper;
  wire [HALF_WORDS-1:0] w_words = w_half ? w_nonzero[BLOCK_TILES-1:HALF_WORDS] :
      w_nonzero[HALF_WORDS-1:0];
  wire w_fire = wvalid & wready;

  wire [AXI_STRB_W-1:0] strobes;

  generate
    for (k = 0; k < HALF_WORDS; k = k + 1) begin : g_strobe
      assign strobes[k*WORD_BYTES+:WORD_BYTES] = {WORD_BYTES{w_words[k]}};
    end
  endgenerate

  assign wvalid = w_valid & (w_credit != 0);
  assign wdata  = w_half ? w_data[HALF_W+:HALF_W] : w_data[0+:HALF_W];
  assign wstrb  = strobes;
  assign wlast  = w_last_beat;
  assign w_pop  = w_fire & w_last_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_second <= 1'b0;
      w_credit <= {CREDIT_W{1'b0}};
    end else begin
      if (w_fire) begin
        w_second <= ~w_last_beat;
      end
      if (aw_fire != w_pop) begin
        w_credit <= aw_fire ? w_credit + 1'b1 : w_credit - 1'b1;
      end
    end
  end

  // responses in order; each good one queues the coarse row update of its segment
  wire b_fire = bvalid & bready;
  wire b_error = bresp[1];
  wire update_push_ready;
  wire update_valid;
  wire update_pop;
  wire [SEGMENT_INFO_W-1:0] update_head;
  wire [$clog2(RESPONSE_DEPTH):0] update_level;

  assign bready = update_push_ready;

  chd_fifo #(
      .WIDTH     (RESPONSE_W),
      .DEPTH     (RESPONSE_DEPTH),
      .GATE_READY(0)
  ) u_responses (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(aw_fire),
      .push_ready(response_push_ready),
      .push_data ({awaddr, aw_head[SEGMENT_INFO_W-1:0]}),
      .pop_valid (response_valid),
      .pop_ready (b_fire),
      .pop_data  (response_head),
      .level     (response_level)
  );

  // queued updates are dropped by an abort; responses still drain
  chd_fifo #(
      .WIDTH     (SEGMENT_INFO_W),
      .DEPTH     (RESPONSE_DEPTH),
      .GATE_READY(0)
  ) u_updates (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fe_abort),
      .push_valid(b_fire & ~b_error & ~fe_abort),
      .push_ready(update_push_ready),
      .push_data (response_head[SEGMENT_INFO_W-1:0]),
      .pop_valid (update_valid),
      .pop_ready (update_pop),
      .pop_data  (update_head),
      .level     (update_level)
  );

  // coarse row read-modify-write, one row every two cycles
  wire update_buffer;
  wire [BLOCK_W-1:0] update_block;
  wire [GROUP_W-1:0] update_group;
  wire [BLOCK_TILES-1:0] update_nonzero;
  reg update_writing;

  assign {update_buffer, update_block, update_group, update_nonzero} = update_head;

  wire update_read = update_valid & ~update_writing & ~fe_abort;
  assign update_pop = update_writing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_writing <= 1'b0;
    end else if (fe_abort) begin
      update_writing <= 1'b0;
    end else begin
      update_writing <= update_read;
    end
  end

  wire [COARSE_ROW_W-1:0] set_bits;

  generate
    for (k = 0; k < BLOCK_TILES; k = k + 1) begin : g_coarse_tile
      for (g = 0; g < COARSE_WORD_W; g = g + 1) begin : g_coarse_group
        localparam [GROUP_W-1:0] GROUP = g;
        assign set_bits[k*COARSE_WORD_W+g] = update_nonzero[k] & (update_group == GROUP);
      end
    end
  endgenerate

  assign coarse_en = update_read | update_writing;
  assign coarse_we = update_writing;
  assign coarse_buffer = update_buffer;
  assign coarse_row = update_block;
  assign coarse_wdata = coarse_rdata | set_bits;

  // an eviction is answered once its coarse update is written, or at once
  // when it ends in a fault
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_count <= {COUNT_W{1'b0}};
    end else if (fe_abort) begin
      answered_count <= {COUNT_W{1'b0}};
    end else begin
      answered_count <= answered_count + {{(COUNT_W - 1) {1'b0}}, update_writing} +
          {{(COUNT_W - 1) {1'b0}}, (b_fire & b_error) | ec_drop};
    end
  end

  // faults
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_fault_valid  <= 1'b0;
      evict_fault_code   <= FAULT_NONE;
      evict_fault_addr   <= {AXI_ADDR_W{1'b0}};
      evict_fault_buffer <= 1'b0;
    end else begin
      evict_fault_valid <= (ec_drop & ~fe_abort) | (b_fire & b_error);
      if (ec_drop) begin
        evict_fault_code <= FAULT_BIN_WINDOW;
        evict_fault_addr <= (ec_start < reg_bin_win_base || ec_start >= reg_bin_win_limit) ?
            ec_start : reg_bin_win_limit;
        evict_fault_buffer <= ec_buffer;
      end else if (b_fire) begin
        evict_fault_code   <= FAULT_FE_BUS;
        evict_fault_addr   <= response_head[RESPONSE_W-1-:AXI_ADDR_W];
        evict_fault_buffer <= response_head[SEGMENT_INFO_W-1];
      end
    end
  end

  assign evict_idle = (queue_level == 0) & ~ea_valid & ~eb_valid & ~ec_valid & (aw_level == 0) &
      (w_level == 0) & (response_level == 0) & (update_level == 0) & ~update_writing;

  /* verilator lint_off UNUSEDSIGNAL */
  wire response_unused = response_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
