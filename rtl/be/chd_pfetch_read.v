module chd_pfetch_read (
    clk,
    rst_n,
    fe_abort,
    walk_fine_valid,
    walk_fine_ready,
    walk_fine_addr,
    walk_fine_pass,
    pfetch_fine_valid,
    pfetch_fine_ready,
    pfetch_fine_word,
    record_miss_valid,
    record_miss_ready,
    record_miss_addr,
    record_miss_key,
    record_miss_pass,
    state_miss_valid,
    state_miss_ready,
    state_miss_addr,
    state_miss_pass,
    record_fill_valid,
    state_fill_valid,
    r_valid,
    r_data,
    pfetch_arvalid,
    pfetch_arready,
    pfetch_arid,
    pfetch_araddr,
    pfetch_arlen,
    pfetch_arsize,
    pfetch_arburst,
    pfetch_rvalid,
    pfetch_rready,
    pfetch_rid,
    pfetch_rdata,
    pfetch_rresp,
    pfetch_rlast,
    pfetch_fault_ready,
    pfetch_fault_valid,
    pfetch_fault_code,
    pfetch_fault_pass,
    pfetch_fault_prim,
    pfetch_fault_addr,
    source_level,
    fine_count,
    source_valid,
    idle
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FINE_REQ_W = AXI_ADDR_W + 8;
  localparam R_W = AXI_SUB_ID_W + AXI_DATA_W + 2 + 1;
  localparam AR_W = AXI_ADDR_W;
  localparam FINE_DEPTH = 8;
  localparam FINE_COUNT_W = $clog2(FINE_DEPTH + 1);
  localparam READS = 32;
  localparam [1:0] SOURCE_FINE = 2'd0;
  localparam [1:0] SOURCE_RECORD = 2'd1;
  localparam [1:0] SOURCE_STATE = 2'd2;
  localparam SOURCE_W = 2 + 2 + AXI_ADDR_W + 8 + 16;
  localparam [15:0] NO_PRIM = 16'hFFFF;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // fine words for walk
  input wire walk_fine_valid;
  output wire walk_fine_ready;
  input wire [AXI_ADDR_W-1:0] walk_fine_addr;
  input wire [7:0] walk_fine_pass;
  output wire pfetch_fine_valid;
  input wire pfetch_fine_ready;
  output wire [FINE_WORD_W-1:0] pfetch_fine_word;

  // cache misses and fills
  input wire record_miss_valid;
  output wire record_miss_ready;
  input wire [AXI_ADDR_W-1:0] record_miss_addr;
  input wire [PRIM_ID_W-1:0] record_miss_key;
  input wire [7:0] record_miss_pass;
  input wire state_miss_valid;
  output wire state_miss_ready;
  input wire [AXI_ADDR_W-1:0] state_miss_addr;
  input wire [7:0] state_miss_pass;
  output wire record_fill_valid;
  output wire state_fill_valid;
  output wire r_valid;
  output wire [AXI_DATA_W-1:0] r_data;

  // read requester on the back-end master
  output wire pfetch_arvalid;
  input wire pfetch_arready;
  output wire [AXI_SUB_ID_W-1:0] pfetch_arid;
  output wire [AXI_ADDR_W-1:0] pfetch_araddr;
  output wire [AXI_LEN_W-1:0] pfetch_arlen;
  output wire [2:0] pfetch_arsize;
  output wire [1:0] pfetch_arburst;
  input wire pfetch_rvalid;
  output wire pfetch_rready;
  input wire [AXI_SUB_ID_W-1:0] pfetch_rid;
  input wire [AXI_DATA_W-1:0] pfetch_rdata;
  input wire [1:0] pfetch_rresp;
  input wire pfetch_rlast;

  // bus faults
  input wire pfetch_fault_ready;
  output reg pfetch_fault_valid;
  output reg [FAULT_CODE_W-1:0] pfetch_fault_code;
  output reg [7:0] pfetch_fault_pass;
  output reg [15:0] pfetch_fault_prim;
  output reg [AXI_ADDR_W-1:0] pfetch_fault_addr;

  // read queue state
  output wire [$clog2(READS):0] source_level;
  output reg [FINE_COUNT_W-1:0] fine_count;
  output wire source_valid;
  output wire idle;

  // fine-word requests
  wire fine_req_valid;
  wire [AXI_ADDR_W-1:0] fine_req_addr;
  wire [7:0] fine_req_pass;
  wire fine_req_take;

  chd_skid #(
      .WIDTH(FINE_REQ_W),
      .GATE_READY(0)
  ) u_fine_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_fine_valid),
      .in_ready (walk_fine_ready),
      .in_data  ({walk_fine_addr, walk_fine_pass}),
      .out_valid(fine_req_valid),
      .out_ready(fine_req_take | fe_abort),
      .out_data ({fine_req_addr, fine_req_pass})
  );

  // read issue: older work first, every read within its response space
  wire fine_pop;
  wire source_push_ready;
  wire ar_skid_ready;
  wire issue_ready = ~fe_abort & source_push_ready & ar_skid_ready;
  wire fine_credit = (fine_count < FINE_DEPTH);

  wire issue_state = issue_ready & state_miss_valid;
  wire issue_record = issue_ready & ~state_miss_valid & record_miss_valid;
  wire issue_fine = issue_ready & ~state_miss_valid & ~record_miss_valid & fine_req_valid &
      fine_credit;
  wire issue = issue_state | issue_record | issue_fine;

  assign state_miss_ready = issue_state;
  assign record_miss_ready = issue_record;
  assign fine_req_take = issue_fine;

  reg [1:0] issue_source;
  /* verilator lint_off UNUSEDSIGNAL */
  // reads are whole beats, so the byte offset inside the word is dropped
  reg [AXI_ADDR_W-1:0] issue_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [7:0] issue_pass;
  reg [15:0] issue_prim;

  always @(*) begin
    if (issue_state) begin
      issue_source = SOURCE_STATE;
      issue_addr   = state_miss_addr;
      issue_pass   = state_miss_pass;
      issue_prim   = NO_PRIM;
    end else if (issue_record) begin
      issue_source = SOURCE_RECORD;
      issue_addr   = record_miss_addr;
      issue_pass   = record_miss_pass;
      issue_prim   = {{(16 - PRIM_ID_W) {1'b0}}, record_miss_key};
    end else begin
      issue_source = SOURCE_FINE;
      issue_addr   = fine_req_addr;
      issue_pass   = fine_req_pass;
      issue_prim   = NO_PRIM;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_count <= {FINE_COUNT_W{1'b0}};
    end else if (fe_abort) begin
      fine_count <= {FINE_COUNT_W{1'b0}};
    end else if (issue_fine != fine_pop) begin
      fine_count <= issue_fine ? fine_count + 1'b1 : fine_count - 1'b1;
    end
  end

  // an address request already offered stays until accepted, abort or not
  wire ar_valid;
  wire [AXI_ADDR_W-1:0] ar_addr;

  chd_skid #(
      .WIDTH     (AR_W),
      .GATE_READY(0)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (ar_skid_ready),
      .in_data  ({issue_addr[AXI_ADDR_W-1:5], 5'd0}),
      .out_valid(ar_valid),
      .out_ready(pfetch_arready),
      .out_data (ar_addr)
  );

  assign pfetch_arvalid = ar_valid;
  assign pfetch_arid = {AXI_SUB_ID_W{1'b0}};
  assign pfetch_araddr = ar_addr;
  assign pfetch_arlen = {AXI_LEN_W{1'b0}};
  assign pfetch_arsize = AXI_SIZE_32B;
  assign pfetch_arburst = AXI_BURST_INCR;

  // every read in issue order; one id keeps the responses in that order
  wire [1:0] source_kind;
  wire [1:0] source_word;
  wire [AXI_ADDR_W-1:0] source_addr;
  wire [7:0] source_pass;
  wire [15:0] source_prim;
  wire source_pop;

  chd_fifo #(
      .WIDTH(SOURCE_W),
      .DEPTH(READS),
      .GATE_READY(0)
  ) u_source (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(issue),
      .push_ready(source_push_ready),
      .push_data({
        issue_source, issue_addr[4:3], issue_addr[AXI_ADDR_W-1:5], 5'd0, issue_pass, issue_prim
      }),
      .pop_valid(source_valid),
      .pop_ready(source_pop),
      .pop_data({source_kind, source_word, source_addr, source_pass, source_prim}),
      .level(source_level)
  );

  // read data
  /* verilator lint_off UNUSEDSIGNAL */
  // single-beat reads of one id; resp[0] only tells OKAY from EXOKAY and SLVERR from DECERR
  wire [1:0] r_resp;
  wire [AXI_SUB_ID_W-1:0] r_id;
  wire r_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // the ready reaches the port through read_open, a register that holds it
  // low in reset and in the clock after it, so rst_n does not reach the port
  reg read_open;
  wire r_skid_ready;
  wire r_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= 1'b0;
    end else begin
      read_open <= 1'b1;
    end
  end

  assign pfetch_rready = r_skid_ready & read_open;

  chd_skid #(
      .WIDTH     (R_W),
      .GATE_READY(0)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pfetch_rvalid & read_open),
      .in_ready (r_skid_ready),
      .in_data  ({pfetch_rid, pfetch_rdata, pfetch_rresp, pfetch_rlast}),
      .out_valid(r_held),
      .out_ready(pfetch_fault_ready),
      .out_data ({r_id, r_data, r_resp, r_last})
  );

  // a response waits while the back end has no room for its fault report
  assign r_valid = r_held & pfetch_fault_ready;

  wire r_error = r_resp[1];

  wire r_deliver = r_valid & source_valid & ~fe_abort;

  assign source_pop = r_valid;
  assign record_fill_valid = r_deliver & (source_kind == SOURCE_RECORD);
  assign state_fill_valid = r_deliver & (source_kind == SOURCE_STATE);

  // fine words, zero after a bus error so walk yields nothing from them
  wire [FINE_WORD_W-1:0] r_fine_word = r_error ? {FINE_WORD_W{1'b0}} :
      r_data[source_word*FINE_WORD_W+:FINE_WORD_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire fine_push_ready;
  wire [$clog2(FINE_DEPTH):0] fine_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fine_pop = pfetch_fine_valid & pfetch_fine_ready;

  chd_fifo #(
      .WIDTH     (FINE_WORD_W),
      .DEPTH     (FINE_DEPTH),
      .GATE_READY(0)
  ) u_fine_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fe_abort),
      .push_valid(r_deliver & (source_kind == SOURCE_FINE)),
      .push_ready(fine_push_ready),
      .push_data (r_fine_word),
      .pop_valid (pfetch_fine_valid),
      .pop_ready (pfetch_fine_ready),
      .pop_data  (pfetch_fine_word),
      .level     (fine_level)
  );

  // bus faults
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfetch_fault_valid <= 1'b0;
    end else begin
      pfetch_fault_valid <= r_valid & r_error;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      pfetch_fault_code <= FAULT_BE_BUS;
      pfetch_fault_pass <= source_pass;
      pfetch_fault_prim <= source_prim;
      pfetch_fault_addr <= source_addr;
    end
  end

  assign idle = ~fine_req_valid & ~pfetch_fine_valid & ~ar_valid & ~r_held &
      (source_level == 0);

endmodule
