module chd_mask_fill (
    clk,
    rst_n,
    fe_abort,
    fine_base0,
    fine_base1,
    reg_bin_win_base,
    reg_bin_win_limit,
    fill_req_valid,
    fill_req_ready,
    fill_req_entry,
    fill_req_block,
    fill_req_group,
    fill_req_buffer,
    fill_req_wait,
    answered_count,
    coarse_busy,
    coarse_en,
    coarse_buffer,
    coarse_row,
    coarse_rdata,
    arvalid,
    arready,
    arid,
    araddr,
    arlen,
    arsize,
    arburst,
    rvalid,
    rready,
    rid,
    rdata,
    rresp,
    rlast,
    fill_wr_valid,
    fill_wr_ready,
    fill_wr_entry,
    fill_wr_half,
    fill_wr_bits,
    fill_clear_valid,
    fill_clear_entry,
    fill_fault_valid,
    fill_fault_code,
    fill_fault_addr,
    fill_fault_buffer,
    fill_idle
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
  localparam QUEUE_DEPTH = 4;
  localparam READ_DEPTH = 4;
  localparam QUEUE_W = ENTRY_W + BLOCK_W + GROUP_W + 1 + COUNT_W;
  localparam READ_W = AXI_ADDR_W + 1 + ENTRY_W + BLOCK_TILES;
  localparam [AXI_SUB_ID_W-1:0] FILL_ID = {AXI_SUB_ID_W{1'b0}};
  localparam [AXI_ADDR_W:0] SEGMENT_BYTES = FINE_SEGMENT_BYTES;

  localparam [1:0] HEAD_IDLE = 2'd0;
  localparam [1:0] HEAD_MASK = 2'd1;
  localparam [1:0] HEAD_ISSUE = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire [AXI_ADDR_W-1:0] fine_base0;
  input wire [AXI_ADDR_W-1:0] fine_base1;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_base;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_limit;

  input wire fill_req_valid;
  output wire fill_req_ready;
  input wire [ENTRY_W-1:0] fill_req_entry;
  input wire [BLOCK_W-1:0] fill_req_block;
  input wire [GROUP_W-1:0] fill_req_group;
  input wire fill_req_buffer;
  input wire [COUNT_W-1:0] fill_req_wait;
  input wire [COUNT_W-1:0] answered_count;

  input wire coarse_busy;
  output wire coarse_en;
  output wire coarse_buffer;
  output wire [BLOCK_W-1:0] coarse_row;
  input wire [COARSE_ROW_W-1:0] coarse_rdata;

  output wire arvalid;
  input wire arready;
  output wire [AXI_SUB_ID_W-1:0] arid;
  output wire [AXI_ADDR_W-1:0] araddr;
  output wire [AXI_LEN_W-1:0] arlen;
  output wire [2:0] arsize;
  output wire [1:0] arburst;
  input wire rvalid;
  output wire rready;
  /* verilator lint_off UNUSEDSIGNAL */
  // every fill uses one id, and rresp[1] alone marks an error
  input wire [AXI_SUB_ID_W-1:0] rid;
  input wire [1:0] rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AXI_DATA_W-1:0] rdata;
  input wire rlast;

  output wire fill_wr_valid;
  input wire fill_wr_ready;
  output wire [ENTRY_W-1:0] fill_wr_entry;
  output wire fill_wr_half;
  output wire [HALF_W-1:0] fill_wr_bits;
  output wire fill_clear_valid;
  output wire [ENTRY_W-1:0] fill_clear_entry;

  output reg fill_fault_valid;
  output reg [FAULT_CODE_W-1:0] fill_fault_code;
  output reg [AXI_ADDR_W-1:0] fill_fault_addr;
  output reg fill_fault_buffer;
  output wire fill_idle;

  // requests in allocation order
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
      .push_valid(fill_req_valid),
      .push_ready(fill_req_ready),
      .push_data ({fill_req_entry, fill_req_block, fill_req_group, fill_req_buffer, fill_req_wait}),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .level     (queue_level)
  );

  wire [ENTRY_W-1:0] head_entry;
  wire [BLOCK_W-1:0] head_block;
  wire [GROUP_W-1:0] head_group;
  wire head_buffer;
  wire [COUNT_W-1:0] head_wait;

  assign {head_entry, head_block, head_group, head_buffer, head_wait} = queue_head;

  // the fill reads memory only after every eviction chosen before it has its
  // write response and its coarse update
  wire [COUNT_W-1:0] wait_left = head_wait - answered_count;
  wire evictions_answered = wait_left[COUNT_W-1] | (wait_left == {COUNT_W{1'b0}});

  reg [1:0] head_state;
  reg [BLOCK_TILES-1:0] head_words;
  reg [AXI_ADDR_W-1:0] head_addr;
  reg head_inside;
  reg ar_holding;

  wire [AXI_ADDR_W-1:0] segment_addr = (head_buffer ? fine_base1 : fine_base0) + {
    {(AXI_ADDR_W - GROUP_W - BLOCK_W - 6) {1'b0}}, head_group, head_block, 6'd0
  };
  wire [AXI_ADDR_W:0] segment_end = {1'b0, segment_addr} + SEGMENT_BYTES;

  // coarse bits of the fill's group select the words that may be merged
  wire [BLOCK_TILES-1:0] coarse_words;

  genvar k;
  generate
    for (k = 0; k < BLOCK_TILES; k = k + 1) begin : g_coarse
      wire [COARSE_WORD_W-1:0] word = coarse_rdata[k*COARSE_WORD_W+:COARSE_WORD_W];
      assign coarse_words[k] = word[head_group];
    end
  endgenerate

  wire read_room;
  wire clear_from_read;
  wire start = (head_state == HEAD_IDLE) & queue_valid & evictions_answered & ~coarse_busy &
      ~fe_abort;
  wire mask_done = head_state == HEAD_MASK;
  wire issuing = head_state == HEAD_ISSUE;
  wire nothing_to_merge = issuing & ((head_words == {BLOCK_TILES{1'b0}}) | ~head_inside);
  wire finish_empty = nothing_to_merge & ~clear_from_read & ~fe_abort;
  wire ar_fire = arvalid & arready;

  assign coarse_en = start;
  assign coarse_buffer = head_buffer;
  assign coarse_row = head_block;

  assign arvalid = issuing & ~nothing_to_merge & read_room & (~fe_abort | ar_holding);
  assign arid = FILL_ID;
  assign araddr = head_addr;
  assign arlen = {{(AXI_LEN_W - 1) {1'b0}}, 1'b1};
  assign arsize = AXI_SIZE_32B;
  assign arburst = AXI_BURST_INCR;

  assign queue_pop = ar_fire | finish_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_state <= HEAD_IDLE;
      ar_holding <= 1'b0;
    end else begin
      ar_holding <= arvalid & ~arready;
      if (fe_abort && !ar_holding) begin
        head_state <= HEAD_IDLE;
      end else begin
        case (head_state)
          HEAD_IDLE: if (start) head_state <= HEAD_MASK;
          HEAD_MASK: head_state <= HEAD_ISSUE;
          default:   if (ar_fire || finish_empty) head_state <= HEAD_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      head_addr <= segment_addr;
      head_inside <= (segment_addr >= reg_bin_win_base) &
          (segment_end <= {1'b0, reg_bin_win_limit});
    end
    if (mask_done) begin
      head_words <= coarse_words;
    end
  end

  // reads in flight
  wire read_valid;
  wire [READ_W-1:0] read_head;
  wire [$clog2(READ_DEPTH):0] read_level;
  wire r_fire = rvalid & rready;

  chd_fifo #(
      .WIDTH     (READ_W),
      .DEPTH     (READ_DEPTH),
      .GATE_READY(0)
  ) u_reads (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(ar_fire),
      .push_ready(read_room),
      .push_data ({head_addr, head_buffer, head_entry, head_words}),
      .pop_valid (read_valid),
      .pop_ready (r_fire & rlast),
      .pop_data  (read_head),
      .level     (read_level)
  );

  wire [ENTRY_W-1:0] read_entry = read_head[BLOCK_TILES+:ENTRY_W];
  wire [BLOCK_TILES-1:0] read_words = read_head[BLOCK_TILES-1:0];
  wire read_buffer = read_head[BLOCK_TILES+ENTRY_W];
  wire [AXI_ADDR_W-1:0] read_addr = read_head[READ_W-1-:AXI_ADDR_W];

  // returned beats are merged through the wcb write port, one per beat
  reg r_second;
  reg fd_valid;
  reg fd_half;
  reg fd_last;
  reg [ENTRY_W-1:0] fd_entry;
  reg [HALF_W-1:0] fd_bits;
  wire fd_write = fd_valid & fill_wr_ready;
  wire [HALF_WORDS-1:0] beat_words = r_second ? read_words[BLOCK_TILES-1:HALF_WORDS] :
      read_words[HALF_WORDS-1:0];
  wire [HALF_W-1:0] beat_mask;

  generate
    for (k = 0; k < HALF_WORDS; k = k + 1) begin : g_beat_mask
      assign beat_mask[k*FINE_WORD_W+:FINE_WORD_W] = {FINE_WORD_W{beat_words[k] & ~rresp[1]}};
    end
  endgenerate

  assign rready = ~fd_valid | fd_write | fe_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_second <= 1'b0;
      fd_valid <= 1'b0;
    end else begin
      if (r_fire) begin
        r_second <= ~rlast;
      end
      if (fe_abort) begin
        fd_valid <= 1'b0;
      end else if (r_fire) begin
        fd_valid <= 1'b1;
      end else if (fd_write) begin
        fd_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      fd_half  <= r_second;
      fd_last  <= rlast;
      fd_entry <= read_entry;
      fd_bits  <= rdata & beat_mask;
    end
  end

  assign fill_wr_valid = fd_valid;
  assign fill_wr_entry = fd_entry;
  assign fill_wr_half = fd_half;
  assign fill_wr_bits = fd_bits;

  assign clear_from_read = fd_write & fd_last;
  assign fill_clear_valid = clear_from_read | finish_empty;
  assign fill_clear_entry = clear_from_read ? fd_entry : head_entry;

  // faults: a segment outside the window, or an error response, reported
  // once per burst
  reg burst_error_seen;
  wire r_error = r_fire & rresp[1] & ~burst_error_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_error_seen <= 1'b0;
    end else if (r_fire) begin
      burst_error_seen <= ~rlast & (burst_error_seen | rresp[1]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_fault_valid  <= 1'b0;
      fill_fault_code   <= FAULT_NONE;
      fill_fault_addr   <= {AXI_ADDR_W{1'b0}};
      fill_fault_buffer <= 1'b0;
    end else begin
      fill_fault_valid <= (finish_empty & ~head_inside) | r_error;
      if (finish_empty && !head_inside) begin
        fill_fault_code <= FAULT_BIN_WINDOW;
        fill_fault_addr <= (head_addr < reg_bin_win_base || head_addr >= reg_bin_win_limit) ?
            head_addr : reg_bin_win_limit;
        fill_fault_buffer <= head_buffer;
      end else if (r_error) begin
        fill_fault_code   <= FAULT_FE_BUS;
        fill_fault_addr   <= read_addr;
        fill_fault_buffer <= read_buffer;
      end
    end
  end

  assign fill_idle = (queue_level == 0) & (head_state == HEAD_IDLE) & (read_level == 0) & ~fd_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  wire read_unused = read_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
