module chd_cmd_regs (
    clk,
    rst_n,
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
    clip_count_nan,
    clip_count_culled,
    clip_count_clipped,
    setup_count_prims,
    setup_count_zero_area,
    setup_count_face,
    setup_count_off_target,
    setup_count_passes,
    bin_frame_done,
    fault_valid,
    fault_code,
    fault_pass,
    fault_prim,
    fault_addr,
    current_pass,
    units_quiet,
    units_progress,
    clip_draining,
    decode_fault_valid,
    decode_fault_code,
    decode_fault_addr,
    decode_head_valid,
    decode_head,
    decode_progress,
    decode_quiet,
    fetch_fault_valid,
    fetch_fault_addr,
    fetch_quiet,
    regs_enable,
    regs_ring_base,
    regs_ring_size,
    regs_ring_head,
    regs_ring_tail,
    cmd_abort,
    irq,
    cmd_pass_base0,
    cmd_pass_base1,
    cmd_bin_win_base,
    cmd_bin_win_limit,
    cmd_rt_win_base,
    cmd_rt_win_limit,
    cmd_context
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

  // register slave
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  // registers are word aligned, so the byte address bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  output reg [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output reg [AXIL_DATA_W-1:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;

  // events from the other units
  input wire clip_count_nan;
  input wire clip_count_culled;
  input wire clip_count_clipped;
  input wire setup_count_prims;
  input wire setup_count_zero_area;
  input wire setup_count_face;
  input wire setup_count_off_target;
  input wire setup_count_passes;
  input wire bin_frame_done;
  input wire fault_valid;
  input wire [FAULT_CODE_W-1:0] fault_code;
  input wire [7:0] fault_pass;
  input wire [15:0] fault_prim;
  input wire [31:0] fault_addr;
  input wire [7:0] current_pass;
  input wire units_quiet;
  input wire units_progress;
  input wire clip_draining;

  // fetch and decode
  input wire decode_fault_valid;
  input wire [FAULT_CODE_W-1:0] decode_fault_code;
  input wire [31:0] decode_fault_addr;
  input wire decode_head_valid;
  input wire [23:0] decode_head;
  input wire decode_progress;
  input wire decode_quiet;
  input wire fetch_fault_valid;
  input wire [31:0] fetch_fault_addr;
  input wire fetch_quiet;
  output reg regs_enable;
  output reg [31:0] regs_ring_base;
  output reg [24:0] regs_ring_size;
  output reg [23:0] regs_ring_head;
  output reg [23:0] regs_ring_tail;

  // abort, interrupt and register values
  output reg cmd_abort;
  output reg irq;
  output reg [31:0] cmd_pass_base0;
  output reg [31:0] cmd_pass_base1;
  output reg [31:0] cmd_bin_win_base;
  output reg [31:0] cmd_bin_win_limit;
  output reg [31:0] cmd_rt_win_base;
  output reg [31:0] cmd_rt_win_limit;
  output reg [31:0] cmd_context;



  localparam FAULT_DEPTH = 8;
  localparam FAULT_PTR_W = 3;
  localparam FAULT_COUNT_W = 4;
  localparam FAULT_ENTRY_W = FAULT_RECORD_W + 32;
  localparam [15:0] NO_PRIM = 16'hFFFF;
  localparam [31:0] WATCHDOG_RESET = 32'h00010000;
  localparam [3:0] PASS_LOG2 = (PASS_PRIMS == 2048) ? 4'd2 : (PASS_PRIMS == 1024) ? 4'd1 : 4'd0;
  localparam integer QUADS_VALUE = QUADS_PER_CLOCK;
  localparam integer SAMPLES_VALUE = SAMPLES;
  localparam integer TILE_VALUE = TILE_SIZE;
  localparam [3:0] BUILD_QUADS = QUADS_VALUE[3:0];
  localparam [3:0] BUILD_SAMPLES = SAMPLES_VALUE[3:0];
  localparam [7:0] BUILD_TILE = TILE_VALUE[7:0];
  localparam [31:0] BUILD_VALUE = {12'd0, BUILD_QUADS, BUILD_SAMPLES, PASS_LOG2, BUILD_TILE};

  // abort states
  localparam [1:0] RUN = 2'd0;
  localparam [1:0] ABORTING = 2'd1;
  localparam [1:0] FAULTED = 2'd2;

  // write and read channel skids. Their readies reach the ports through
  // slave_open, a register that holds them low in reset and in the clock after
  // it, so rst_n does not reach the ports and an access offered that early
  // waits for the next edge.
  reg         slave_open;
  wire        aw_skid_ready;
  wire        w_skid_ready;
  wire        ar_skid_ready;
  wire        aw_valid;
  wire [ 9:0] aw_addr;
  wire        w_valid;
  wire [35:0] w_data;
  wire        ar_valid;
  wire [ 9:0] ar_addr;
  wire        write_fire = aw_valid & w_valid & (~s_axil_bvalid | s_axil_bready);
  wire        read_fire = ar_valid & (~s_axil_rvalid | s_axil_rready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_open <= 1'b0;
    end else begin
      slave_open <= 1'b1;
    end
  end

  assign s_axil_awready = aw_skid_ready & slave_open;
  assign s_axil_wready  = w_skid_ready & slave_open;
  assign s_axil_arready = ar_skid_ready & slave_open;

  chd_skid #(
      .WIDTH     (10),
      .GATE_READY(0)
  ) aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_awvalid & slave_open),
      .in_ready (aw_skid_ready),
      .in_data  (s_axil_awaddr[11:2]),
      .out_valid(aw_valid),
      .out_ready(write_fire),
      .out_data (aw_addr)
  );

  chd_skid #(
      .WIDTH     (36),
      .GATE_READY(0)
  ) w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_wvalid & slave_open),
      .in_ready (w_skid_ready),
      .in_data  ({s_axil_wstrb, s_axil_wdata}),
      .out_valid(w_valid),
      .out_ready(write_fire),
      .out_data (w_data)
  );

  chd_skid #(
      .WIDTH     (10),
      .GATE_READY(0)
  ) ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axil_arvalid & slave_open),
      .in_ready (ar_skid_ready),
      .in_data  (s_axil_araddr[11:2]),
      .out_valid(ar_valid),
      .out_ready(read_fire),
      .out_data (ar_addr)
  );

  // write decode
  wire [11:0] write_offset = {aw_addr, 2'b00};
  wire [31:0] wdata = w_data[31:0];
  wire [3:0] wstrb = w_data[35:32];
  wire [31:0] byte_mask = {{8{wstrb[3]}}, {8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};

  reg status_idle;
  reg status_fault;
  reg [31:0] watchdog_limit;
  reg [31:0] irq_enable;
  reg [1:0] abort_state;
  wire idle_now;

  wire        write_locked_reg = (write_offset == REG_RING_BASE) | (write_offset == REG_RING_SIZE) |
      (write_offset == REG_RING_HEAD) | (write_offset == REG_PASS_BASE0) |
      (write_offset == REG_PASS_BASE1) | (write_offset == REG_BIN_WIN_BASE) |
      (write_offset == REG_BIN_WIN_LIMIT) | (write_offset == REG_RT_WIN_BASE) |
      (write_offset == REG_RT_WIN_LIMIT) | (write_offset == REG_CONTEXT) |
      (write_offset == REG_WATCHDOG);
  // a new head with fetching enabled would open the ring up to the old tail
  wire write_refused = (write_locked_reg & ~idle_now) |
      ((write_offset == REG_RING_HEAD) & regs_enable);
  wire write_open = write_fire & ~write_refused;


  wire write_control = write_fire & (write_offset == REG_CONTROL);
  wire fault_clear = write_control & wstrb[0] & wdata[CTRL_FAULT_CLEAR] & (abort_state == FAULTED);
  wire fault_pop = write_fire & (write_offset == REG_FAULT_POP);
  wire [31:0] bin_win_base_merged = (cmd_bin_win_base & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] bin_win_limit_merged = (cmd_bin_win_limit & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] context_merged = (cmd_context & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] pass_base0_merged = (cmd_pass_base0 & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] pass_base1_merged = (cmd_pass_base1 & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] rt_win_base_merged = (cmd_rt_win_base & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] rt_win_limit_merged = (cmd_rt_win_limit & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] irq_enable_merged = (irq_enable & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] ring_base_merged = (regs_ring_base & ~byte_mask) | (wdata & byte_mask);
  wire [31:0] watchdog_limit_merged = (watchdog_limit & ~byte_mask) | (wdata & byte_mask);
  wire [24:5] size_merged = (regs_ring_size[24:5] & ~byte_mask[24:5]) |
      (wdata[24:5] & byte_mask[24:5]);
  wire [23:2] head_merged = (regs_ring_head[23:2] & ~byte_mask[23:2]) |
      (wdata[23:2] & byte_mask[23:2]);
  wire [23:2] tail_merged = (regs_ring_tail[23:2] & ~byte_mask[23:2]) |
      (wdata[23:2] & byte_mask[23:2]);

  // b channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= AXI_RESP_OKAY;
    end else if (write_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // fault log
  reg [FAULT_ENTRY_W-1:0] fault_log[0:FAULT_DEPTH-1];
  reg [FAULT_PTR_W-1:0] fault_read_ptr;
  reg [FAULT_PTR_W-1:0] fault_write_ptr;
  reg [FAULT_COUNT_W-1:0] fault_count;
  reg [7:0] fault_lost;

  // internal faults enter the log one a cycle; a ring-read error waits in a
  // queue of its own, as another one can follow in the clock after a decode
  // fault has taken the log
  reg decode_pending;
  reg [7:0] decode_pending_code;
  reg [31:0] decode_pending_addr;
  wire fetch_pending;
  wire [31:0] fetch_pending_addr;
  reg watchdog_pending;
  wire watchdog_fire;

  wire internal_valid = decode_pending | fetch_pending | watchdog_pending;
  wire [              7:0] internal_code = decode_pending ? decode_pending_code :
      fetch_pending ? FAULT_FE_BUS : FAULT_WATCHDOG;
  wire [             31:0] internal_addr = decode_pending ? decode_pending_addr :
      fetch_pending ? fetch_pending_addr : 32'd0;
  wire take_decode = decode_pending;
  wire take_fetch = fetch_pending & ~decode_pending;
  wire take_watchdog = watchdog_pending & ~decode_pending & ~fetch_pending;

  // a decode fault is raised only while no fault waits, and it is taken in
  // the next clock, so two entries always have room
  /* verilator lint_off UNUSEDSIGNAL */
  wire fetch_queue_ready;
  wire [1:0] fetch_queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fifo #(
      .WIDTH(32),
      .DEPTH(2)
  ) fetch_faults (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(fetch_fault_valid),
      .push_ready(fetch_queue_ready),
      .push_data (fetch_fault_addr),
      .pop_valid (fetch_pending),
      .pop_ready (take_fetch),
      .pop_data  (fetch_pending_addr),
      .level     (fetch_queue_level)
  );

  wire [FAULT_ENTRY_W-1:0] internal_entry = {
    cmd_context, internal_addr, NO_PRIM, current_pass, internal_code
  };
  // clip has no pass number, so its framing reports take the pass here, as
  // cmd's own faults do
  wire [7:0] external_pass = (fault_code == FAULT_STREAM_FRAMING) ? current_pass : fault_pass;
  wire [FAULT_ENTRY_W-1:0] external_entry = {
    cmd_context, fault_addr, fault_prim, external_pass, fault_code
  };

  // a packet or framing fault that reaches the log after another fault has
  // started the abort is not raised, as the packets behind a fault are not
  wire external_valid = fault_valid & ((fault_code != FAULT_STREAM_FRAMING) | (abort_state == RUN));

  wire [FAULT_COUNT_W-1:0] fault_count_after_pop = fault_count -
      {{(FAULT_COUNT_W - 1) {1'b0}}, fault_pop & (fault_count != 0)};
  wire internal_logged = internal_valid & (fault_count_after_pop != FAULT_DEPTH);
  wire [FAULT_COUNT_W-1:0] fault_count_after_internal = fault_count_after_pop +
      {{(FAULT_COUNT_W - 1) {1'b0}}, internal_logged};
  wire external_logged = external_valid & (fault_count_after_internal != FAULT_DEPTH);
  wire [2:0] lost_now = {2'b00, internal_valid & ~internal_logged} +
      {2'b00, external_valid & ~external_logged};
  wire [7:0] lost_kept = fault_clear ? 8'd0 : fault_lost;
  wire [8:0] lost_sum = {1'b0, lost_kept} + {6'd0, lost_now};
  wire any_fault = internal_valid | external_valid;
  wire decode_raised = decode_fault_valid & (abort_state == RUN) & ~any_fault;
  wire [FAULT_PTR_W-1:0] external_slot = fault_write_ptr +
      {{(FAULT_PTR_W - 1) {1'b0}}, internal_logged};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_pending      <= 1'b0;
      decode_pending_code <= 8'd0;
      decode_pending_addr <= 32'd0;
      watchdog_pending    <= 1'b0;
      fault_read_ptr      <= {FAULT_PTR_W{1'b0}};
      fault_write_ptr     <= {FAULT_PTR_W{1'b0}};
      fault_count         <= {FAULT_COUNT_W{1'b0}};
      fault_lost          <= 8'd0;
    end else begin
      if (decode_raised) begin
        decode_pending      <= 1'b1;
        decode_pending_code <= decode_fault_code;
        decode_pending_addr <= decode_fault_addr;
      end else if (take_decode) begin
        decode_pending <= 1'b0;
      end
      if (watchdog_fire) begin
        watchdog_pending <= 1'b1;
      end else if (take_watchdog) begin
        watchdog_pending <= 1'b0;
      end

      if (fault_pop && fault_count != 0) begin
        fault_read_ptr <= fault_read_ptr + 1'b1;
      end
      fault_write_ptr <= fault_write_ptr + {{(FAULT_PTR_W - 1) {1'b0}}, internal_logged} +
          {{(FAULT_PTR_W - 1) {1'b0}}, external_logged};
      fault_count <= fault_count_after_internal + {{(FAULT_COUNT_W - 1) {1'b0}}, external_logged};
      fault_lost <= lost_sum[8] ? 8'hFF : lost_sum[7:0];
    end
  end

  always @(posedge clk) begin
    if (internal_logged) begin
      fault_log[fault_write_ptr] <= internal_entry;
    end
    if (external_logged) begin
      fault_log[external_slot] <= external_entry;
    end
  end

  wire [FAULT_ENTRY_W-1:0] fault_head = (fault_count != 0) ? fault_log[fault_read_ptr] :
      {FAULT_ENTRY_W{1'b0}};

  // abort sequence. The units take the abort through a register, so the
  // quiet they report in the first clock of ABORTING still shows the clock
  // before the abort, and it is not read then.
  wire cmd_quiet = decode_quiet & fetch_quiet;
  reg  abort_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_state <= RUN;
      cmd_abort   <= 1'b0;
      abort_first <= 1'b0;
    end else begin
      abort_first <= 1'b0;
      case (abort_state)
        RUN: begin
          if (any_fault) begin
            abort_state <= ABORTING;
            cmd_abort   <= 1'b1;
            abort_first <= 1'b1;
          end
        end
        ABORTING: begin
          if (units_quiet && cmd_quiet && !abort_first) begin
            abort_state <= FAULTED;
          end
        end
        default: begin
          if (fault_clear) begin
            abort_state <= RUN;
            cmd_abort   <= 1'b0;
          end
        end
      endcase
    end
  end

  // control and ring registers
  reg  [2:0] irq_status;
  reg        ring_consumed;
  wire       ring_empty = (regs_ring_head == regs_ring_tail);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable       <= 1'b0;
      regs_ring_base    <= 32'd0;
      regs_ring_size    <= 25'd0;
      regs_ring_head    <= 24'd0;
      regs_ring_tail    <= 24'd0;
      cmd_pass_base0    <= 32'd0;
      cmd_pass_base1    <= 32'd0;
      cmd_bin_win_base  <= 32'd0;
      cmd_bin_win_limit <= 32'd0;
      cmd_rt_win_base   <= 32'd0;
      cmd_rt_win_limit  <= 32'd0;
      cmd_context       <= 32'd0;
      watchdog_limit    <= WATCHDOG_RESET;
      irq_enable        <= 32'd0;
    end else begin
      if (any_fault && abort_state == RUN) begin
        regs_enable <= 1'b0;
      end else if (write_control && wstrb[0]) begin
        regs_enable <= wdata[CTRL_ENABLE];
      end
      if (decode_head_valid) begin
        regs_ring_head <= decode_head;
      end
      if (write_open) begin
        case (write_offset)
          REG_RING_BASE: begin
            regs_ring_base <= ring_base_merged & 32'hFFFFFFE0;
          end
          REG_RING_SIZE: begin
            regs_ring_size <= {size_merged, 5'd0};
          end
          REG_RING_HEAD: begin
            regs_ring_head <= {head_merged, 2'b00};
          end
          REG_RING_TAIL: begin
            regs_ring_tail <= {tail_merged, 2'b00};
          end
          REG_PASS_BASE0: begin
            cmd_pass_base0 <= pass_base0_merged & 32'hFFFFF000;
          end
          REG_PASS_BASE1: begin
            cmd_pass_base1 <= pass_base1_merged & 32'hFFFFF000;
          end
          REG_BIN_WIN_BASE: cmd_bin_win_base <= bin_win_base_merged;
          REG_BIN_WIN_LIMIT: cmd_bin_win_limit <= bin_win_limit_merged;
          REG_RT_WIN_BASE: cmd_rt_win_base <= rt_win_base_merged;
          REG_RT_WIN_LIMIT: cmd_rt_win_limit <= rt_win_limit_merged;
          REG_CONTEXT: cmd_context <= context_merged;
          REG_WATCHDOG: watchdog_limit <= watchdog_limit_merged;
          REG_IRQ_ENABLE: irq_enable <= irq_enable_merged & 32'h7;
          default: begin
          end
        endcase
      end
    end
  end

  // status, interrupts and counters
  // the block reads idle from the end of the abort to the clear, also while
  // clip discards vertex beats, since the discard is not work
  assign idle_now = (abort_state == FAULTED) |
      (units_quiet & cmd_quiet & (abort_state == RUN) & (~regs_enable | ring_empty));

  // Every STATUS bit shows the clock before (clip registers its draining
  // flag), and the fault and ring-empty interrupts are set from that clock,
  // so IRQ_STATUS and STATUS never disagree.
  reg [31:0] status_value;

  always @(*) begin
    status_value                = 32'd0;
    status_value[STAT_BUSY]     = ~status_idle;
    status_value[STAT_IDLE]     = status_idle;
    status_value[STAT_FAULT]    = status_fault;
    status_value[STAT_DRAINING] = clip_draining;
  end

  wire irq_clear_write = write_fire & (write_offset == REG_IRQ_STATUS);
  wire [2:0] irq_clear = irq_clear_write ? (wdata[2:0] & byte_mask[2:0]) : 3'd0;
  wire [2:0] irq_set;
  assign irq_set[IRQ_FRAME_DONE] = bin_frame_done;
  assign irq_set[IRQ_FAULT] = (abort_state == FAULTED) & ~status_fault;
  assign irq_set[IRQ_RING_EMPTY] = ring_consumed & idle_now & (abort_state == RUN) &
      regs_enable & ring_empty;

  // The event strobes reach the counters a clock late, because straight from
  // the ports they leave too little of the clock for the carry chain.
  reg bin_frame_done_q;
  reg setup_count_prims_q;
  reg clip_count_nan_q;
  reg clip_count_culled_q;
  reg clip_count_clipped_q;
  reg setup_count_zero_area_q;
  reg setup_count_face_q;
  reg setup_count_off_target_q;
  reg setup_count_passes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_frame_done_q <= 1'b0;
      setup_count_prims_q <= 1'b0;
      clip_count_nan_q <= 1'b0;
      clip_count_culled_q <= 1'b0;
      clip_count_clipped_q <= 1'b0;
      setup_count_zero_area_q <= 1'b0;
      setup_count_face_q <= 1'b0;
      setup_count_off_target_q <= 1'b0;
      setup_count_passes_q <= 1'b0;
    end else begin
      bin_frame_done_q <= bin_frame_done;
      setup_count_prims_q <= setup_count_prims;
      clip_count_nan_q <= clip_count_nan;
      clip_count_culled_q <= clip_count_culled;
      clip_count_clipped_q <= clip_count_clipped;
      setup_count_zero_area_q <= setup_count_zero_area;
      setup_count_face_q <= setup_count_face;
      setup_count_off_target_q <= setup_count_off_target;
      setup_count_passes_q <= setup_count_passes;
    end
  end

  reg [31:0] frame_count;
  reg [31:0] count_prims;
  reg [31:0] count_nan;
  reg [31:0] count_culled;
  reg [31:0] count_clipped;
  reg [31:0] count_zero_area;
  reg [31:0] count_face;
  reg [31:0] count_off_target;
  reg [31:0] count_passes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_idle      <= 1'b1;
      status_fault     <= 1'b0;
      irq_status       <= 3'd0;
      irq              <= 1'b0;
      ring_consumed    <= 1'b0;
      frame_count      <= 32'd0;
      count_prims      <= 32'd0;
      count_nan        <= 32'd0;
      count_culled     <= 32'd0;
      count_clipped    <= 32'd0;
      count_zero_area  <= 32'd0;
      count_face       <= 32'd0;
      count_off_target <= 32'd0;
      count_passes     <= 32'd0;
    end else begin
      status_idle <= idle_now;
      status_fault <= (abort_state == FAULTED);
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq <= |(((irq_status & ~irq_clear) | irq_set) & irq_enable[2:0]);
      if (decode_head_valid) begin
        ring_consumed <= 1'b1;
      end else if (irq_set[IRQ_RING_EMPTY] || abort_state != RUN) begin
        ring_consumed <= 1'b0;
      end
      frame_count      <= frame_count + {31'd0, bin_frame_done_q};
      count_prims      <= count_prims + {31'd0, setup_count_prims_q};
      count_nan        <= count_nan + {31'd0, clip_count_nan_q};
      count_culled     <= count_culled + {31'd0, clip_count_culled_q};
      count_clipped    <= count_clipped + {31'd0, clip_count_clipped_q};
      count_zero_area  <= count_zero_area + {31'd0, setup_count_zero_area_q};
      count_face       <= count_face + {31'd0, setup_count_face_q};
      count_off_target <= count_off_target + {31'd0, setup_count_off_target_q};
      count_passes     <= count_passes + {31'd0, setup_count_passes_q};
    end
  end

  // watchdog, counting down from the limit while work is held
  reg  [31:0] watchdog_count;
  wire        watchdog_active = (abort_state == RUN) & ~status_idle & (watchdog_limit != 0);
  wire        watchdog_progress = units_progress | decode_progress;
  // one expiry is one fault, also in the cycles before the abort starts
  assign watchdog_fire = watchdog_active & ~watchdog_progress & (watchdog_count == 32'd1) &
      ~watchdog_pending & ~any_fault;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_count <= WATCHDOG_RESET;
    end else if (!watchdog_active || watchdog_progress) begin
      watchdog_count <= watchdog_limit;
    end else if (watchdog_count != 32'd1) begin
      watchdog_count <= watchdog_count - 32'd1;
    end
  end

  // read data
  wire [11:0] read_offset = {ar_addr, 2'b00};
  reg  [31:0] read_value;

  always @(*) begin
    case (read_offset)
      REG_ID: read_value = CHD_ID_VALUE;
      REG_BUILD: read_value = BUILD_VALUE;
      REG_CONTROL: read_value = {31'd0, regs_enable};
      REG_STATUS: read_value = status_value;
      REG_IRQ_STATUS: read_value = {29'd0, irq_status};
      REG_IRQ_ENABLE: read_value = irq_enable;
      REG_RING_BASE: read_value = regs_ring_base;
      REG_RING_SIZE: read_value = {7'd0, regs_ring_size};
      REG_RING_HEAD: read_value = {8'd0, regs_ring_head};
      REG_RING_TAIL: read_value = {8'd0, regs_ring_tail};
      REG_PASS_BASE0: read_value = cmd_pass_base0;
      REG_PASS_BASE1: read_value = cmd_pass_base1;
      REG_BIN_WIN_BASE: read_value = cmd_bin_win_base;
      REG_BIN_WIN_LIMIT: read_value = cmd_bin_win_limit;
      REG_RT_WIN_BASE: read_value = cmd_rt_win_base;
      REG_RT_WIN_LIMIT: read_value = cmd_rt_win_limit;
      REG_CONTEXT: read_value = cmd_context;
      REG_FRAME_COUNT: read_value = frame_count;
      REG_WATCHDOG: read_value = watchdog_limit;
      REG_FAULT_STATUS: read_value = {16'd0, fault_lost, 4'd0, fault_count};
      REG_FAULT_CODE: read_value = {16'd0, fault_head[15:0]};
      REG_FAULT_CONTEXT: read_value = fault_head[FAULT_ENTRY_W-1-:32];
      REG_FAULT_PRIM: read_value = {16'd0, fault_head[31:16]};
      REG_FAULT_ADDR: read_value = fault_head[63:32];
      REG_CNT_PRIMS: read_value = count_prims;
      REG_CNT_NAN: read_value = count_nan;
      REG_CNT_CULLED: read_value = count_culled;
      REG_CNT_CLIPPED: read_value = count_clipped;
      REG_CNT_ZERO_AREA: read_value = count_zero_area;
      REG_CNT_FACE: read_value = count_face;
      REG_CNT_OFF_TARGET: read_value = count_off_target;
      REG_CNT_PASSES: read_value = count_passes;
      default: read_value = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= AXI_RESP_OKAY;
    end else if (read_fire) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= AXI_RESP_OKAY;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      s_axil_rdata <= read_value;
    end
  end

endmodule
