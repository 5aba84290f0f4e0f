module chd_setup_writer (
    clk,
    rst_n,
    fe_abort,
    reg_bin_win_base,
    reg_bin_win_limit,
    in_valid,
    in_ready,
    in_marker,
    in_buffer,
    in_addr,
    in_data,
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
    done_valid,
    done_buffer,
    writer_fault_valid,
    writer_fault_code,
    writer_fault_addr,
    writer_fault_prim,
    writer_fault_buffer,
    writer_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_BYTES = AXI_DATA_W / 8;
  localparam BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam BEATS_W = $clog2(AXI_MAX_BEATS);
  localparam COUNT_W = BEATS_W + 1;
  localparam [COUNT_W-1:0] FULL_BURST = AXI_MAX_BEATS;
  localparam PAGE_SHIFT = 12;

  // a burst short of 16 beats is closed after this many cycles without one
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] BURST_WAIT = {WAIT_W{1'b1}};

  localparam BEAT_DEPTH = 2 * AXI_MAX_BEATS;
  localparam BURST_DEPTH = 4;
  localparam RESPONSE_DEPTH = 16;
  localparam PENDING_W = $clog2(BEAT_DEPTH + BURST_DEPTH + RESPONSE_DEPTH) + 1;
  localparam BURST_W = PRIM_ID_W + AXI_ADDR_W + BEATS_W + 1 + 1;
  localparam WLEN_W = BEATS_W + 1;
  localparam RESPONSE_W = PRIM_ID_W + AXI_ADDR_W + 1;
  localparam BEAT_COUNT_W = PRIM_ID_W + 1;
  localparam [AXI_SUB_ID_W-1:0] RECORD_ID = {AXI_SUB_ID_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_base;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_limit;

  input wire in_valid;
  output wire in_ready;
  input wire in_marker;
  input wire in_buffer;
  input wire [AXI_ADDR_W-1:0] in_addr;
  input wire [AXI_DATA_W-1:0] in_data;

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
  // every record burst uses one id
  input wire [AXI_SUB_ID_W-1:0] bid;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // bresp[1] alone tells SLVERR and DECERR from OKAY and EXOKAY
  input wire [1:0] bresp;
  /* verilator lint_on UNUSEDSIGNAL */

  output reg done_valid;
  output reg done_buffer;
  output reg writer_fault_valid;
  output reg [FAULT_CODE_W-1:0] writer_fault_code;
  output reg [AXI_ADDR_W-1:0] writer_fault_addr;
  output reg [15:0] writer_fault_prim;
  output reg writer_fault_buffer;
  output wire writer_quiet;

  // fifos
  wire beat_push_ready;
  wire beat_pop_valid;
  wire beat_pop_ready;
  wire [AXI_DATA_W-1:0] beat_head;
  wire [$clog2(BEAT_DEPTH):0] beat_level;
  wire beat_flush;

  wire burst_push;
  wire burst_push_ready;
  wire [BURST_W-1:0] burst_push_data;
  wire burst_pop_valid;
  wire burst_pop_ready;
  wire [BURST_W-1:0] burst_head;
  wire [$clog2(BURST_DEPTH):0] burst_level;

  wire wlen_push;
  wire wlen_push_ready;
  wire [WLEN_W-1:0] wlen_push_data;
  wire wlen_pop_valid;
  wire wlen_pop_ready;
  wire [WLEN_W-1:0] wlen_head;
  wire [$clog2(BURST_DEPTH):0] wlen_level;

  wire response_push;
  wire response_push_ready;
  wire response_pop_valid;
  wire [RESPONSE_W-1:0] response_head;
  wire [$clog2(RESPONSE_DEPTH):0] response_level;

  reg aw_holding;

  // open burst
  reg open_valid;
  reg open_buffer;
  reg [AXI_ADDR_W-1:0] open_addr;
  reg [PRIM_ID_W-1:0] open_prim;
  reg [AXI_ADDR_W:0] open_next;
  reg [COUNT_W-1:0] open_count;
  reg [WAIT_W-1:0] open_age;

  wire in_fire = in_valid & in_ready;
  wire beat_in = in_fire & ~in_marker;
  wire marker_in = in_fire & in_marker;
  wire page_start = in_addr[PAGE_SHIFT-1:BEAT_SHIFT] == {(PAGE_SHIFT - BEAT_SHIFT) {1'b0}};
  wire contiguous = open_valid & ({1'b0, in_addr} == open_next) & (in_buffer == open_buffer) &
      (open_count != FULL_BURST) & ~page_start;
  wire close_now = open_valid & (((open_count == FULL_BURST) | (open_age == BURST_WAIT)) &
      burst_push_ready | marker_in | (beat_in & ~contiguous));
  wire open_new = beat_in & (~open_valid | close_now);

  assign in_ready = beat_push_ready & burst_push_ready & ~fe_abort;

  // primitive of each beat for fault records
  // Setup records lie below the state records in the pass region, and the
  // first beat of every pass is state record 0, so its address splits the
  // two. A state beat takes the primitive whose record follows it.
  reg pass_start;
  reg [AXI_ADDR_W-1:0] state_start;
  reg [BEAT_COUNT_W-1:0] record_beats;
  wire [PRIM_ID_W-1:0] beat_prim = record_beats[1+:PRIM_ID_W];
  wire record_beat = ~pass_start & (in_addr < state_start);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_start   <= 1'b1;
      state_start  <= {AXI_ADDR_W{1'b0}};
      record_beats <= {BEAT_COUNT_W{1'b0}};
    end else if (fe_abort || marker_in) begin
      pass_start   <= 1'b1;
      record_beats <= {BEAT_COUNT_W{1'b0}};
    end else if (beat_in) begin
      pass_start <= 1'b0;
      if (pass_start) begin
        state_start <= in_addr;
      end
      if (record_beat) begin
        record_beats <= record_beats + 1'b1;
      end
    end
  end

  // window check of the closed burst
  wire open_inside = (open_addr >= reg_bin_win_base) & (open_next <= {1'b0, reg_bin_win_limit});

  assign burst_push = close_now;
  assign burst_push_data = {
    open_prim, open_addr, open_count[BEATS_W-1:0] - 1'b1, open_buffer, open_inside
  };

  // A beat that extends the burst has in_addr equal to open_next, so both
  // cases advance from in_addr. One adder then sits behind the enable rather
  // than behind the burst decision, which depends on in_ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_buffer <= 1'b0;
      open_addr <= {AXI_ADDR_W{1'b0}};
      open_prim <= {PRIM_ID_W{1'b0}};
      open_next <= {(AXI_ADDR_W + 1) {1'b0}};
      open_count <= {COUNT_W{1'b0}};
      open_age <= {WAIT_W{1'b0}};
    end else if (fe_abort) begin
      open_valid <= 1'b0;
    end else begin
      if (open_new) begin
        open_valid <= 1'b1;
        open_buffer <= in_buffer;
        open_addr <= in_addr;
        open_prim <= beat_prim;
        open_next <= {1'b0, in_addr} + BEAT_BYTES;
        open_count <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        open_age <= {WAIT_W{1'b0}};
      end else if (beat_in) begin
        open_next  <= {1'b0, in_addr} + BEAT_BYTES;
        open_count <= open_count + 1'b1;
        open_age   <= {WAIT_W{1'b0}};
      end else if (close_now) begin
        open_valid <= 1'b0;
      end else if (open_valid && open_age != BURST_WAIT) begin
        open_age <= open_age + 1'b1;
      end
    end
  end

  // beat queue
  // The beats wait in a RAM with a three-entry head stage of flops. A beat
  // bypasses the RAM while the RAM holds nothing, so an idle queue passes a
  // beat in one clock as a flop queue would. Three head entries keep one beat
  // a clock leaving while each RAM read takes a clock.
  localparam BEAT_ADDR_W = $clog2(BEAT_DEPTH);
  localparam BEAT_LEVEL_W = BEAT_ADDR_W + 1;
  localparam HEAD_DEPTH = 3;
  localparam [BEAT_LEVEL_W-1:0] BEAT_FULL = BEAT_DEPTH;
  localparam [1:0] HEAD_FULL = HEAD_DEPTH;

  reg [BEAT_ADDR_W-1:0] beat_write_ptr;
  reg [BEAT_ADDR_W-1:0] beat_read_ptr;
  reg [BEAT_LEVEL_W-1:0] beat_stored;
  reg beat_reading;
  reg [1:0] head_count;
  reg [AXI_DATA_W-1:0] head_beat[0:HEAD_DEPTH-1];
  reg [BEAT_LEVEL_W-1:0] beat_total;
  reg beat_room;
  wire [AXI_DATA_W-1:0] beat_read_data;

  wire beat_pop = beat_pop_valid & beat_pop_ready;
  wire beat_bypass = beat_in & (beat_stored == 0) & ~beat_reading & (head_count != HEAD_FULL);
  wire beat_store = beat_in & ~beat_bypass;
  wire beat_fetch = (beat_stored != 0) & ({1'b0, head_count} + {2'b00, beat_reading} < {1'b0, HEAD_FULL});
  wire head_fill = beat_bypass | beat_reading;
  wire [AXI_DATA_W-1:0] head_fill_data = beat_reading ? beat_read_data : in_data;
  wire [1:0] head_slot = head_count - {1'b0, beat_pop};

  assign beat_push_ready = beat_room;
  assign beat_pop_valid = head_count != 2'd0;
  assign beat_head = head_beat[0];
  assign beat_level = beat_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_write_ptr <= {BEAT_ADDR_W{1'b0}};
      beat_read_ptr  <= {BEAT_ADDR_W{1'b0}};
      beat_stored    <= {BEAT_LEVEL_W{1'b0}};
      beat_reading   <= 1'b0;
      head_count     <= 2'd0;
      beat_total     <= {BEAT_LEVEL_W{1'b0}};
      beat_room      <= 1'b1;
    end else if (beat_flush) begin
      beat_write_ptr <= {BEAT_ADDR_W{1'b0}};
      beat_read_ptr  <= {BEAT_ADDR_W{1'b0}};
      beat_stored    <= {BEAT_LEVEL_W{1'b0}};
      beat_reading   <= 1'b0;
      head_count     <= 2'd0;
      beat_total     <= {BEAT_LEVEL_W{1'b0}};
      beat_room      <= 1'b1;
    end else begin
      if (beat_store) begin
        beat_write_ptr <= beat_write_ptr + 1'b1;
      end
      if (beat_fetch) begin
        beat_read_ptr <= beat_read_ptr + 1'b1;
      end
      if (beat_store != beat_fetch) begin
        beat_stored <= beat_store ? beat_stored + 1'b1 : beat_stored - 1'b1;
      end
      beat_reading <= beat_fetch;
      head_count   <= head_slot + {1'b0, head_fill};
      if (beat_in != beat_pop) begin
        beat_total <= beat_in ? beat_total + 1'b1 : beat_total - 1'b1;
        beat_room  <= beat_in ? (beat_total + 1'b1 != BEAT_FULL) : 1'b1;
      end
    end
  end

  // head stage shifts by one on a pop and takes a beat in the first free entry
  integer h;

  always @(posedge clk) begin
    for (h = 0; h < HEAD_DEPTH; h = h + 1) begin
      if (head_fill && head_slot == h[1:0]) begin
        head_beat[h] <= head_fill_data;
      end else if (beat_pop && h < HEAD_DEPTH - 1) begin
        head_beat[h] <= head_beat[h+1];
      end
    end
  end

  chd_ram_1r1w #(
      .WIDTH     (AXI_DATA_W),
      .DEPTH     (BEAT_DEPTH),
      .LANE_WIDTH(AXI_DATA_W)
  ) u_beat_ram (
      .clk    (clk),
      .wr_en  (beat_store),
      .wr_addr(beat_write_ptr),
      .wr_data(in_data),
      .wr_mask(1'b1),
      .rd_en  (beat_fetch),
      .rd_addr(beat_read_ptr),
      .rd_data(beat_read_data)
  );

  chd_fifo #(
      .WIDTH     (BURST_W),
      .DEPTH     (BURST_DEPTH),
      .GATE_READY(0)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fe_abort & ~aw_holding),
      .push_valid(burst_push),
      .push_ready(burst_push_ready),
      .push_data (burst_push_data),
      .pop_valid (burst_pop_valid),
      .pop_ready (burst_pop_ready),
      .pop_data  (burst_head),
      .level     (burst_level)
  );

  // address channel; a burst outside the window is dropped with its beats
  wire [PRIM_ID_W-1:0] head_prim = burst_head[BURST_W-1-:PRIM_ID_W];
  wire [AXI_ADDR_W-1:0] head_addr = burst_head[BURST_W-PRIM_ID_W-1-:AXI_ADDR_W];
  wire [BEATS_W-1:0] head_len = burst_head[2+:BEATS_W];
  wire head_buffer = burst_head[1];
  wire head_inside = burst_head[0];
  wire issue_room = wlen_push_ready & response_push_ready;
  wire head_drop = burst_pop_valid & ~head_inside & wlen_push_ready & ~fe_abort;

  // an address already offered is held through an abort, as AXI requires

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_holding <= 1'b0;
    end else begin
      aw_holding <= awvalid & ~awready;
    end
  end

  assign awvalid = burst_pop_valid & head_inside & issue_room & (~fe_abort | aw_holding);
  assign awid = RECORD_ID;
  assign awaddr = head_addr;
  assign awlen = {{(AXI_LEN_W - BEATS_W) {1'b0}}, head_len};
  assign awsize = AXI_SIZE_32B;
  assign awburst = AXI_BURST_INCR;

  wire aw_fire = awvalid & awready;
  assign burst_pop_ready = aw_fire | head_drop;

  assign wlen_push = aw_fire | head_drop;
  assign wlen_push_data = {head_len, head_drop};
  assign response_push = aw_fire;

  chd_fifo #(
      .WIDTH     (WLEN_W),
      .DEPTH     (BURST_DEPTH),
      .GATE_READY(0)
  ) u_wlen (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(wlen_push),
      .push_ready(wlen_push_ready),
      .push_data (wlen_push_data),
      .pop_valid (wlen_pop_valid),
      .pop_ready (wlen_pop_ready),
      .pop_data  (wlen_head),
      .level     (wlen_level)
  );

  // data channel in burst order
  reg [BEATS_W-1:0] w_count;
  wire w_drop = wlen_head[0];
  wire w_last = w_count == wlen_head[WLEN_W-1:1];
  wire w_active = wlen_pop_valid & beat_pop_valid;
  wire w_fire = wvalid & wready;
  wire w_discard = w_active & w_drop;
  wire w_step = w_fire | w_discard;

  assign wvalid = w_active & ~w_drop;
  assign wdata = beat_head;
  assign wstrb = {AXI_STRB_W{1'b1}};
  assign wlast = w_last;
  assign beat_pop_ready = w_step;
  assign wlen_pop_ready = w_step & w_last;

  // after an abort the beats of bursts never issued are thrown away once the
  // issued ones have gone
  assign beat_flush = fe_abort & ~wlen_pop_valid & ~aw_holding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count <= {BEATS_W{1'b0}};
    end else if (w_step) begin
      w_count <= w_last ? {BEATS_W{1'b0}} : w_count + 1'b1;
    end
  end

  // responses in order, one address each for the fault record
  wire b_fire = bvalid & bready;
  wire response_buffer = response_head[0];
  wire [AXI_ADDR_W-1:0] response_addr = response_head[AXI_ADDR_W:1];
  wire [PRIM_ID_W-1:0] response_prim = response_head[RESPONSE_W-1-:PRIM_ID_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire response_pop_ready_unused = response_pop_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bready = 1'b1;

  chd_fifo #(
      .WIDTH     (RESPONSE_W),
      .DEPTH     (RESPONSE_DEPTH),
      .GATE_READY(0)
  ) u_responses (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(response_push),
      .push_ready(response_push_ready),
      .push_data ({head_prim, head_addr, head_buffer}),
      .pop_valid (response_pop_valid),
      .pop_ready (b_fire),
      .pop_data  (response_head),
      .level     (response_level)
  );

  // bursts of each buffer not yet answered, counted from their close
  reg [PENDING_W-1:0] pending[0:1];
  reg [1:0] done_wait;
  wire [1:0] closed_in = {2{burst_push & burst_push_data[0]}} & {open_buffer, ~open_buffer};
  wire [1:0] answered = {2{b_fire}} & {response_buffer, ~response_buffer};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending[0]  <= {PENDING_W{1'b0}};
      pending[1]  <= {PENDING_W{1'b0}};
      done_wait   <= 2'b00;
      done_valid  <= 1'b0;
      done_buffer <= 1'b0;
    end else if (fe_abort) begin
      pending[0] <= {PENDING_W{1'b0}};
      pending[1] <= {PENDING_W{1'b0}};
      done_wait  <= 2'b00;
      done_valid <= 1'b0;
    end else begin
      if (closed_in[0] != answered[0]) begin
        pending[0] <= closed_in[0] ? pending[0] + 1'b1 : pending[0] - 1'b1;
      end
      if (closed_in[1] != answered[1]) begin
        pending[1] <= closed_in[1] ? pending[1] + 1'b1 : pending[1] - 1'b1;
      end

      done_valid <= 1'b0;
      if (done_wait[0] && pending[0] == 0) begin
        done_valid   <= 1'b1;
        done_buffer  <= 1'b0;
        done_wait[0] <= 1'b0;
      end else if (done_wait[1] && pending[1] == 0) begin
        done_valid   <= 1'b1;
        done_buffer  <= 1'b1;
        done_wait[1] <= 1'b0;
      end
      if (marker_in) begin
        done_wait[in_buffer] <= 1'b1;
      end
    end
  end

  // faults: a burst outside the window, or an error response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_fault_valid  <= 1'b0;
      writer_fault_code   <= FAULT_NONE;
      writer_fault_addr   <= {AXI_ADDR_W{1'b0}};
      writer_fault_prim   <= 16'hFFFF;
      writer_fault_buffer <= 1'b0;
    end else begin
      writer_fault_valid <= head_drop | (b_fire & bresp[1]);
      if (head_drop) begin
        writer_fault_code <= FAULT_BIN_WINDOW;
        writer_fault_addr <= (head_addr < reg_bin_win_base || head_addr >= reg_bin_win_limit) ?
            head_addr : reg_bin_win_limit;
        writer_fault_prim <= 16'hFFFF;
        writer_fault_buffer <= head_buffer;
      end else if (b_fire && bresp[1]) begin
        writer_fault_code   <= FAULT_FE_BUS;
        writer_fault_addr   <= response_addr;
        writer_fault_prim   <= {{(16 - PRIM_ID_W) {1'b0}}, response_prim};
        writer_fault_buffer <= response_buffer;
      end
    end
  end

  assign writer_quiet = ~open_valid & (beat_level == 0) & (burst_level == 0) & (wlen_level == 0) &
      (response_level == 0) & (done_wait == 2'b00) & ~done_valid;

endmodule
