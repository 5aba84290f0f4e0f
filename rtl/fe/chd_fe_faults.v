module chd_fe_faults (
    clk,
    rst_n,
    fe_abort,
    setup_quiet,
    source_valid,
    source_code,
    source_pass,
    source_prim,
    source_addr,
    source_ready,
    framing_pending,
    fault_report,
    fault_valid,
    fault_code,
    fault_pass,
    fault_prim,
    fault_addr,
    faults_quiet
);

  localparam SOURCES = 5;
  localparam RECORD_W = 8 + 8 + 16 + 32;
  localparam SOURCE_FRAMING = 0;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire setup_quiet;

  // one-cycle reports of clip, setup, mask writes, mask reads and the back end,
  // source 0 lowest
  input wire [SOURCES-1:0] source_valid;
  input wire [SOURCES*8-1:0] source_code;
  input wire [SOURCES*8-1:0] source_pass;
  input wire [SOURCES*16-1:0] source_prim;
  input wire [SOURCES*32-1:0] source_addr;
  output wire [SOURCES-1:0] source_ready;
  output reg framing_pending;
  output reg fault_report;

  // one record a clock to the fault log
  output wire fault_valid;
  output wire [7:0] fault_code;
  output wire [7:0] fault_pass;
  output wire [15:0] fault_prim;
  output wire [31:0] fault_addr;
  output reg faults_quiet;

  // abort, taken through a register so that no output follows the port
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
    end
  end

  // framing report, held until setup has decided every primitive ahead of it
  reg [1:0] setup_quiet_count;
  wire [SOURCES-1:0] queue_ready;
  wire framing_release = framing_pending & ~abort_q & (setup_quiet_count == 2'd3) &
      queue_ready[SOURCE_FRAMING];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_pending   <= 1'b0;
      setup_quiet_count <= 2'd0;
    end else begin
      if (abort_q || framing_release) begin
        framing_pending <= 1'b0;
      end else if (source_valid[SOURCE_FRAMING]) begin
        framing_pending <= 1'b1;
      end
      if (!framing_pending || !setup_quiet) begin
        setup_quiet_count <= 2'd0;
      end else if (setup_quiet_count != 2'd3) begin
        setup_quiet_count <= setup_quiet_count + 2'd1;
      end
    end
  end

  // records
  wire [SOURCES-1:0] push;
  wire [SOURCES*RECORD_W-1:0] push_record;

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_record
      if (s == SOURCE_FRAMING) begin : g_framing
        assign push[s] = framing_release;
      end else begin : g_direct
        assign push[s] = source_valid[s];
      end
      assign push_record[s*RECORD_W+:RECORD_W] = {
        source_code[s*8+:8], source_pass[s*8+:8], source_prim[s*16+:16], source_addr[s*32+:32]
      };
    end
  endgenerate

  assign source_ready = {queue_ready[SOURCES-1:1], 1'b1};

  // setup and mask are held on their response channels three clocks ahead of
  // the report, and their window faults, which are not held, stop within seven
  // reports of the first one of an abort entering a queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SOURCES-1:0] queue_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire arb_quiet;

  chd_fault_arb #(
      .SOURCES(SOURCES),
      .WIDTH(RECORD_W),
      .DEPTH({8'd4, 8'd16, 8'd16, 8'd16, 8'd2}),
      .SLACK({8'd1, 8'd10, 8'd10, 8'd10, 8'd1}),
      .GATE_READY(0)
  ) u_fault_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (push),
      .source_record(push_record),
      .source_ready (queue_ready),
      .source_free  (queue_free),
      .out_ready    (1'b1),
      .out_valid    (fault_valid),
      .out_record   ({fault_code, fault_pass, fault_prim, fault_addr}),
      .arb_quiet    (arb_quiet)
  );

  // The report flag and quiet are registered, so neither follows a port.
  // Quiet then covers the state of the clock before, and a report that
  // arrives meanwhile is still counted by its source's own quiet.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_report <= 1'b0;
      faults_quiet <= 1'b1;
    end else begin
      fault_report <= |push;
      faults_quiet <= arb_quiet & ~(|source_valid) & ~framing_pending;
    end
  end

endmodule
