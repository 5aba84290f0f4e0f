module chd_wb_drain (
    clk,
    rst_n,
    fe_abort,
    burst_valid,
    burst_chunk,
    burst_pair,
    burst_addr,
    burst_bytes,
    burst_pass,
    burst_buffer,
    burst_rt,
    burst_first,
    burst_set,
    burst_seq,
    commit_valid,
    ram_wr_valid,
    ram_wr_addr,
    ram_wr_data,
    ram_wr_mask,
    chunk_release,
    chunk_release_count,
    started_valid,
    started_set,
    started_seq,
    wb_awvalid,
    wb_awready,
    wb_awid,
    wb_awaddr,
    wb_awlen,
    wb_awsize,
    wb_awburst,
    wb_wvalid,
    wb_wready,
    wb_wdata,
    wb_wstrb,
    wb_wlast,
    wb_bvalid,
    wb_bready,
    wb_bid,
    wb_bresp,
    drain_fault_valid,
    drain_fault_pass,
    drain_fault_addr,
    drain_busy,
    drain_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  `include "chd_wb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHUNKS = 32;
  localparam CHUNK_W = 5;
  localparam RAM_ADDR_W = CHUNK_W + 2;
  localparam [CHUNKS-1:0] ONE_CHUNK = 1;
  localparam [CHUNKS-1:0] TWO_CHUNKS = 3;
  localparam DESC_W = CHUNK_W + 1 + 32 + 9 + 8 + 4 + SEQ_W;
  localparam AW_W = 32 + 4 + 8 + 2;
  localparam WJOB_W = CHUNK_W + 1 + 4 + 4 + 1 + 9;
  localparam B_W = 32 + 8 + 2;
  localparam B_DEPTH = 64;
  localparam W_W = 256 + 32 + 1;
  localparam W_DEPTH = 4;
  localparam COUNT_W = 8;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // bursts from the sequencer, in copy order
  input wire burst_valid;
  input wire [CHUNK_W-1:0] burst_chunk;
  input wire burst_pair;
  input wire [31:0] burst_addr;
  input wire [8:0] burst_bytes;
  input wire [7:0] burst_pass;
  input wire burst_buffer;
  input wire burst_rt;
  input wire burst_first;
  input wire burst_set;
  input wire [SEQ_W-1:0] burst_seq;
  input wire commit_valid;

  // store buffer writes and chunks read out
  input wire ram_wr_valid;
  input wire [RAM_ADDR_W-1:0] ram_wr_addr;
  input wire [255:0] ram_wr_data;
  input wire [31:0] ram_wr_mask;
  output reg [CHUNKS-1:0] chunk_release;
  output reg [2:0] chunk_release_count;
  output reg started_valid;
  output reg started_set;
  output reg [SEQ_W-1:0] started_seq;

  // write requester
  output wire wb_awvalid;
  input wire wb_awready;
  output wire [1:0] wb_awid;
  output wire [31:0] wb_awaddr;
  output wire [7:0] wb_awlen;
  output wire [2:0] wb_awsize;
  output wire [1:0] wb_awburst;
  output wire wb_wvalid;
  input wire wb_wready;
  output wire [255:0] wb_wdata;
  output wire [31:0] wb_wstrb;
  output wire wb_wlast;
  input wire wb_bvalid;
  output wire wb_bready;
  /* verilator lint_off UNUSEDSIGNAL */
  // one id, so the response id carries nothing, and bit 1 of the response
  // marks both SLVERR and DECERR
  input wire [1:0] wb_bid;
  input wire [1:0] wb_bresp;
  /* verilator lint_on UNUSEDSIGNAL */

  output reg drain_fault_valid;
  output reg [7:0] drain_fault_pass;
  output reg [31:0] drain_fault_addr;
  output wire [1:0] drain_busy;
  output wire drain_quiet;

  // abort end
  reg  abort_q;
  wire restart = abort_q & ~fe_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
    end
  end

  // store buffer
  wire ram_rd_en;
  wire [RAM_ADDR_W-1:0] ram_rd_addr;
  wire [255:0] ram_rd_data;

  chd_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(CHUNKS * 4),
      .LANE_WIDTH(8)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_wr_valid),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // burst queue; an entry is taken once its last beat is in the store
  // buffer. Every entry holds a chunk, so the queue never fills.
  wire desc_held;
  wire desc_pop;
  wire [DESC_W-1:0] desc;
  reg [CHUNK_W:0] committed;

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(CHUNKS)
  ) u_burst_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(burst_valid),
      .push_ready(),
      .push_data({
        burst_chunk,
        burst_pair,
        burst_addr,
        burst_bytes,
        burst_pass,
        burst_buffer,
        burst_rt,
        burst_first,
        burst_set,
        burst_seq
      }),
      .pop_valid(desc_held),
      .pop_ready(desc_pop),
      .pop_data(desc),
      .level()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [CHUNK_W-1:0] d_chunk = desc[DESC_W-1-:CHUNK_W];
  wire d_pair = desc[DESC_W-CHUNK_W-1];
  wire [31:0] d_addr = desc[DESC_W-CHUNK_W-2-:32];
  wire [8:0] d_bytes = desc[SEQ_W+12+:9];
  wire [7:0] d_pass = desc[SEQ_W+4+:8];
  wire d_buffer = desc[SEQ_W+3];
  wire d_rt = desc[SEQ_W+2];
  wire d_first = desc[SEQ_W+1];
  wire d_set = desc[SEQ_W];
  wire [SEQ_W-1:0] d_seq = desc[SEQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed <= {(CHUNK_W + 1) {1'b0}};
    end else begin
      committed <= committed + {{CHUNK_W{1'b0}}, commit_valid} - {{CHUNK_W{1'b0}}, desc_pop};
    end
  end

  // abort: a render-target tile whose first burst was taken before the abort
  // is issued to the end, every other burst is dropped with its chunk
  reg  tile_started;
  reg  f_valid;
  wire f_free;
  wire desc_ready = desc_held & (committed != 0);
  wire issue = ~fe_abort | (~d_first & tile_started);

  assign desc_pop = desc_ready & (~f_valid | f_free);

  wire desc_take = desc_pop & issue;
  wire desc_drop = desc_pop & ~issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_started  <= 1'b0;
      started_valid <= 1'b0;
    end else begin
      if (restart) begin
        tile_started <= 1'b0;
      end else if (desc_pop && d_first) begin
        tile_started <= d_rt & ~fe_abort;
      end
      started_valid <= desc_take & d_first & d_rt & ~fe_abort;
    end
  end

  always @(posedge clk) begin
    started_set <= d_set;
    started_seq <= d_seq;
  end

  // burst former: beats of the row, split where the row crosses 4 KB
  reg [CHUNK_W-1:0] f_chunk;
  reg f_pair;
  // rows start on 16 bytes
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] f_addr;
  reg [8:0] f_bytes;
  reg [7:0] f_pass;
  reg f_buffer;
  reg f_second;
  wire [9:0] f_span = {5'd0, f_addr[4], 4'd0} + {1'b0, f_bytes} + 10'd31;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] f_beats = f_span[8:5];
  wire [7:0] to_boundary = 8'd128 - {1'b0, f_addr[11:5]};
  wire f_split = {4'd0, f_beats} > to_boundary;
  wire [3:0] f_first_beats = f_split ? to_boundary[3:0] : f_beats;
  wire [31:0] f_aw_addr = f_second ? {f_addr[31:12] + 20'd1, 12'd0} : {f_addr[31:5], 5'd0};
  wire [3:0] f_aw_len = f_second ? f_beats - f_first_beats - 4'd1 : f_first_beats - 4'd1;
  wire f_aw_last = f_second | ~f_split;
  wire aw_push_ready;
  wire wjob_push_ready;
  wire f_aw_go = f_valid & aw_push_ready & (f_second | wjob_push_ready);

  assign f_free = f_aw_go & f_aw_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid  <= 1'b0;
      f_second <= 1'b0;
    end else begin
      if (desc_take) begin
        f_valid  <= 1'b1;
        f_second <= 1'b0;
      end else if (f_free) begin
        f_valid  <= 1'b0;
        f_second <= 1'b0;
      end else if (f_aw_go) begin
        f_second <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_take) begin
      f_chunk  <= d_chunk;
      f_pair   <= d_pair;
      f_addr   <= d_addr;
      f_bytes  <= d_bytes;
      f_pass   <= d_pass;
      f_buffer <= d_buffer;
    end
  end

  // address queue and the responses awaited, in order
  wire aw_held;
  wire [AW_W-1:0] aw_entry;
  wire b_push_ready;
  wire aw_fire = wb_awvalid & wb_awready;

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(AW_W),
      .DEPTH(4)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(f_aw_go),
      .push_ready(aw_push_ready),
      .push_data({f_aw_addr, f_aw_len, f_pass, f_buffer, f_aw_last}),
      .pop_valid(aw_held),
      .pop_ready(wb_awready & b_push_ready),
      .pop_data(aw_entry),
      .level()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wb_awvalid = aw_held & b_push_ready;
  assign wb_awid = 2'd0;
  assign wb_awaddr = aw_entry[AW_W-1-:32];
  assign wb_awlen = {4'd0, aw_entry[10+:4]};
  assign wb_awsize = AXI_SIZE_32B;
  assign wb_awburst = AXI_BURST_INCR;

  wire b_held;
  wire [B_W-1:0] b_entry;
  wire b_fire = wb_bvalid & wb_bready;

  // the room of the response queue reaches wb_awvalid, so it comes from the
  // queue's register without the reset term
  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_DEPTH),
      .GATE_READY(0)
  ) u_b_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(aw_fire),
      .push_ready(b_push_ready),
      .push_data({aw_entry[AW_W-1-:32], aw_entry[2+:8], aw_entry[1], aw_entry[0]}),
      .pop_valid(b_held),
      .pop_ready(b_fire),
      .pop_data(b_entry),
      .level()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // no response is taken in reset or in the clock after it, when no write
  // can have been issued
  reg drain_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_open <= 1'b0;
    end else begin
      drain_open <= 1'b1;
    end
  end

  assign wb_bready = drain_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_fault_valid <= 1'b0;
    end else begin
      drain_fault_valid <= b_fire & wb_bresp[1];
    end
  end

  always @(posedge clk) begin
    drain_fault_pass <= b_entry[2+:8];
    drain_fault_addr <= b_entry[B_W-1-:32];
  end

  // rows per pass buffer from the sequencer to their last write response
  reg [COUNT_W-1:0] pending[0:1];
  wire b_row_done = b_fire & b_entry[0];

  always @(posedge clk or negedge rst_n) begin : pending_count
    integer i;
    if (!rst_n) begin
      pending[0] <= {COUNT_W{1'b0}};
      pending[1] <= {COUNT_W{1'b0}};
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        pending[i] <= pending[i] + {{(COUNT_W - 1) {1'b0}}, burst_valid && burst_buffer == i[0]} -
            {{(COUNT_W - 1) {1'b0}}, desc_drop && d_buffer == i[0]} -
            {{(COUNT_W - 1) {1'b0}}, b_row_done && b_entry[1] == i[0]};
      end
    end
  end

  assign drain_busy = {pending[1] != 0, pending[0] != 0};

  // data jobs: one per row, read from its chunk a beat a clock
  wire wjob_held;
  wire wjob_pop;
  wire [WJOB_W-1:0] wjob;

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(WJOB_W),
      .DEPTH(4)
  ) u_wjob_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(f_aw_go & ~f_second),
      .push_ready(wjob_push_ready),
      .push_data({f_chunk, f_pair, f_beats, f_first_beats, f_addr[4], f_bytes}),
      .pop_valid(wjob_held),
      .pop_ready(wjob_pop),
      .pop_data(wjob),
      .level()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [CHUNK_W-1:0] w_chunk = wjob[WJOB_W-1-:CHUNK_W];
  wire w_pair = wjob[WJOB_W-CHUNK_W-1];
  wire [3:0] w_beats = wjob[14+:4];
  wire [3:0] w_first_beats = wjob[10+:4];
  wire w_half = wjob[9];
  wire [8:0] w_bytes = wjob[8:0];

  // reads go out while the output queue has room for their data
  reg [2:0] w_beat;
  reg read_q;
  reg [31:0] read_strobe;
  reg read_last;
  wire w_held;
  wire [$clog2(W_DEPTH):0] w_level;
  wire w_room = ({1'b0, w_level} + {3'd0, read_q}) < W_DEPTH;
  wire w_read = wjob_held & w_room;
  wire w_end = ({1'b0, w_beat} == w_beats - 4'd1);
  reg [31:0] strobe;

  assign wjob_pop = w_read & w_end;
  assign ram_rd_en = w_read;
  assign ram_rd_addr = {w_chunk[CHUNK_W-1:1], w_chunk[0] | w_beat[2], w_beat[1:0]};

  always @(*) begin : beat_strobe
    integer i;
    reg [9:0] offset;
    for (i = 0; i < 32; i = i + 1) begin
      offset = {2'd0, w_beat, 5'd0} + i[9:0];
      strobe[i] = (offset >= {5'd0, w_half, 4'd0}) &&
          (offset < {5'd0, w_half, 4'd0} + {1'b0, w_bytes});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= 3'd0;
      read_q <= 1'b0;
      chunk_release <= {CHUNKS{1'b0}};
      chunk_release_count <= 3'd0;
    end else begin
      read_q <= w_read;
      if (w_read) begin
        w_beat <= w_end ? 3'd0 : w_beat + 3'd1;
      end
      chunk_release <= (wjob_pop ? ((w_pair ? TWO_CHUNKS : ONE_CHUNK) << w_chunk) : {CHUNKS{1'b0}}) |
          (desc_drop ? ((d_pair ? TWO_CHUNKS : ONE_CHUNK) << d_chunk) : {CHUNKS{1'b0}});
      chunk_release_count <= (wjob_pop ? (w_pair ? 3'd2 : 3'd1) : 3'd0) +
          (desc_drop ? (d_pair ? 3'd2 : 3'd1) : 3'd0);
    end
  end

  always @(posedge clk) begin
    if (w_read) begin
      read_strobe <= strobe;
      read_last   <= w_end | ({1'b0, w_beat} == w_first_beats - 4'd1);
    end
  end

  wire [W_W-1:0] w_entry;

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(W_W),
      .DEPTH(W_DEPTH)
  ) u_w_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(read_q),
      .push_ready(),
      .push_data({ram_rd_data, read_strobe, read_last}),
      .pop_valid(w_held),
      .pop_ready(wb_wready),
      .pop_data(w_entry),
      .level(w_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wb_wvalid = w_held;
  assign wb_wdata = w_entry[W_W-1-:256];
  assign wb_wstrb = w_entry[1+:32];
  assign wb_wlast = w_entry[0];

  assign drain_quiet = ~desc_held & ~f_valid & ~aw_held & ~wjob_held & ~read_q & ~w_held & ~b_held;

endmodule
