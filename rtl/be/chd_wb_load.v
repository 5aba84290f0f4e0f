module chd_wb_load (
    clk,
    rst_n,
    fe_abort,
    load_valid,
    load_ready,
    load_set,
    load_block,
    load_nx,
    load_ny,
    load_pass,
    load_format,
    load_color_addr,
    load_color_pitch,
    load_color_log2,
    load_depth_addr,
    load_depth_pitch,
    load_depth_log2,
    load_done_valid,
    load_done_set,
    load_done_block,
    wb_arvalid,
    wb_arready,
    wb_arid,
    wb_araddr,
    wb_arlen,
    wb_arsize,
    wb_arburst,
    wb_rvalid,
    wb_rready,
    wb_rid,
    wb_rdata,
    wb_rresp,
    wb_rlast,
    wb_blend_wr_valid,
    blend_wb_wr_ready,
    wb_blend_wr_set,
    wb_blend_wr_quad_x,
    wb_blend_wr_quad_y,
    wb_blend_wr_data,
    wb_blend_wr_mask,
    wb_zs_wr_valid,
    zs_wb_wr_ready,
    wb_zs_wr_set,
    wb_zs_wr_quad_x,
    wb_zs_wr_quad_y,
    wb_zs_wr_data,
    wb_zs_wr_mask,
    zs_wb_wr_done,
    blend_wb_wr_done,
    load_fault_valid,
    load_fault_pass,
    load_fault_addr,
    load_quiet,
    load_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COLOR_QUAD_W = QUAD_SAMPLES * 64;
  localparam DEPTH_QUAD_W = QUAD_SAMPLES * 32;
  localparam BANKS = 2;
  localparam BX_W = PIXEL_BLOCK_W / 2;
  localparam ROW_BEATS = 2 * SAMPLES;
  localparam ROW_W = ROW_BEATS * 256;
  localparam PORTS = 2 * BANKS;
  localparam COUNT_W = 6;
  localparam PENDING = 4;
  // enough bursts to cover a read latency of about 100 clocks at the load
  // rate of a pass of many layers, and few enough to drain within an abort
  localparam BURSTS = 16;
  localparam HALF_COLOR_W = 4 * SAMPLES * 64;
  localparam HALF_WORD_W = 4 * SAMPLES * 32;
  localparam HALF_SHORT_W = 4 * SAMPLES * 16;

  // job record
  localparam J_SET = 0;
  localparam J_BLOCK = 1;
  localparam J_NX = J_BLOCK + PIXEL_BLOCK_W;
  localparam J_NY = J_NX + 4;
  localparam J_PASS = J_NY + 4;
  localparam J_FORMAT = J_PASS + 8;
  localparam J_COLOR_PITCH = J_FORMAT + 2;
  localparam J_COLOR_LOG2 = J_COLOR_PITCH + 17;
  localparam J_DEPTH_PITCH = J_COLOR_LOG2 + 3;
  localparam J_DEPTH_LOG2 = J_DEPTH_PITCH + 17;
  localparam JOB_W = J_DEPTH_LOG2 + 3;

  // burst record for the read data
  localparam D_SET = 0;
  localparam D_BLOCK = 1;
  localparam D_ROW = D_BLOCK + PIXEL_BLOCK_W;
  localparam D_DEPTH = D_ROW + 3;
  localparam D_FIRST_BEAT = D_DEPTH + 1;
  localparam D_BEATS = D_FIRST_BEAT + 3;
  localparam D_HALF = D_BEATS + 4;
  localparam D_NX = D_HALF + 1;
  localparam D_FORMAT = D_NX + 4;
  localparam D_ROW_END = D_FORMAT + 2;
  localparam D_PAIR_END = D_ROW_END + 1;
  localparam D_JOB_END = D_PAIR_END + 1;
  localparam D_PASS = D_JOB_END + 1;
  localparam D_ADDR = D_PASS + 8;
  localparam DESC_W = D_ADDR + 32;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // block load jobs
  input wire load_valid;
  output wire load_ready;
  input wire load_set;
  input wire [PIXEL_BLOCK_W-1:0] load_block;
  input wire [3:0] load_nx;
  input wire [3:0] load_ny;
  input wire [7:0] load_pass;
  input wire [1:0] load_format;
  input wire [31:0] load_color_addr;
  input wire [16:0] load_color_pitch;
  input wire [2:0] load_color_log2;
  input wire [31:0] load_depth_addr;
  input wire [16:0] load_depth_pitch;
  input wire [2:0] load_depth_log2;
  output wire load_done_valid;
  output wire load_done_set;
  output wire [PIXEL_BLOCK_W-1:0] load_done_block;

  // read requester
  output wire wb_arvalid;
  input wire wb_arready;
  output wire [1:0] wb_arid;
  output wire [31:0] wb_araddr;
  output wire [7:0] wb_arlen;
  output wire [2:0] wb_arsize;
  output wire [1:0] wb_arburst;
  input wire wb_rvalid;
  output wire wb_rready;
  /* verilator lint_off UNUSEDSIGNAL */
  // one id and the burst length is known, so rid and rlast carry nothing,
  // and bit 1 of the response marks both SLVERR and DECERR
  input wire [1:0] wb_rid;
  input wire wb_rlast;
  input wire [1:0] wb_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [255:0] wb_rdata;

  // tile buffer writes
  output wire [BANKS-1:0] wb_blend_wr_valid;
  input wire [2*BANKS-1:0] blend_wb_wr_ready;
  output wire [BANKS-1:0] wb_blend_wr_set;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_blend_wr_quad_x;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_blend_wr_quad_y;
  output reg [BANKS*COLOR_QUAD_W-1:0] wb_blend_wr_data;
  output reg [BANKS*QUAD_SAMPLES-1:0] wb_blend_wr_mask;
  output wire [BANKS-1:0] wb_zs_wr_valid;
  input wire [BANKS-1:0] zs_wb_wr_ready;
  output wire [BANKS-1:0] wb_zs_wr_set;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_x;
  output wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_y;
  output reg [BANKS*DEPTH_QUAD_W-1:0] wb_zs_wr_data;
  output reg [BANKS*QUAD_SAMPLES-1:0] wb_zs_wr_mask;
  input wire [BANKS-1:0] zs_wb_wr_done;
  input wire [BANKS-1:0] blend_wb_wr_done;

  output reg load_fault_valid;
  output reg [7:0] load_fault_pass;
  output reg [31:0] load_fault_addr;
  output wire load_quiet;
  output reg load_progress;

  // abort, registered where it enters
  reg load_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_abort <= 1'b0;
    end else begin
      load_abort <= fe_abort;
    end
  end

  genvar g;

  // job setup: offsets of the block, then its first row on both surfaces
  reg s1_valid;
  reg s2_valid;
  reg [JOB_W-1:0] s1_job;
  reg [JOB_W-1:0] s2_job;
  reg [31:0] s1_color_addr;
  reg [31:0] s1_depth_addr;
  reg [21:0] s1_color_off;
  reg [21:0] s1_depth_off;
  reg [31:0] s2_color_a0;
  reg [31:0] s2_depth_a0;
  wire take_job;
  wire s2_move = s2_valid & take_job;
  wire s1_move = s1_valid & (~s2_valid | s2_move);
  wire [BX_W-1:0] in_bx = load_block[BX_W-1:0];
  wire [BX_W-1:0] in_by = load_block[PIXEL_BLOCK_W-1:BX_W];
  wire [4:0] row_first;
  wire [JOB_W-1:0] job_in;

  generate
    if (BX_W == 2) begin : g_row_wide
      assign row_first = {in_by, 3'b000};
    end else begin : g_row_narrow
      assign row_first = {1'b0, in_by, 3'b000};
    end
  endgenerate

  assign job_in[J_SET] = load_set;
  assign job_in[J_BLOCK+:PIXEL_BLOCK_W] = load_block;
  assign job_in[J_NX+:4] = load_nx;
  assign job_in[J_NY+:4] = load_ny;
  assign job_in[J_PASS+:8] = load_pass;
  assign job_in[J_FORMAT+:2] = load_format;
  assign job_in[J_COLOR_PITCH+:17] = load_color_pitch;
  assign job_in[J_COLOR_LOG2+:3] = load_color_log2;
  assign job_in[J_DEPTH_PITCH+:17] = load_depth_pitch;
  assign job_in[J_DEPTH_LOG2+:3] = load_depth_log2;
  // ready comes from registers alone, because wb_blocks picks its next
  // block after it in the same cycle
  assign load_ready = ~s1_valid | load_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else if (load_abort) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      if (load_valid && load_ready) begin
        s1_valid <= 1'b1;
      end else if (s1_move) begin
        s1_valid <= 1'b0;
      end
      if (s1_move) begin
        s2_valid <= 1'b1;
      end else if (s2_move) begin
        s2_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_valid && load_ready) begin
      s1_job <= job_in;
      s1_color_addr <= load_color_addr;
      s1_depth_addr <= load_depth_addr;
      s1_color_off <= {17'd0, row_first} * {5'd0, load_color_pitch} +
          ({{(22 - BX_W) {1'b0}}, in_bx} << ({1'b0, load_color_log2} + 4'd3));
      s1_depth_off <= {17'd0, row_first} * {5'd0, load_depth_pitch} +
          ({{(22 - BX_W) {1'b0}}, in_bx} << ({1'b0, load_depth_log2} + 4'd3));
    end
    if (s1_move) begin
      s2_job <= s1_job;
      s2_color_a0 <= s1_color_addr + {10'd0, s1_color_off};
      s2_depth_a0 <= s1_depth_addr + {10'd0, s1_depth_off};
    end
  end

  // read bursts: each pair of rows of the block, both colour rows then both
  // depth rows, split at 4 KB
  reg cur_valid;
  reg [JOB_W-1:0] cur_job;
  reg [31:0] color_run;
  reg [31:0] depth_run;
  reg [2:0] gen_row;
  reg gen_depth;
  reg gen_second;
  // room is read from the level, because the queue's push_ready carries rst_n
  // and wb_arvalid must not
  wire [$clog2(BURSTS):0] desc_level;
  wire desc_push_ready = (desc_level != BURSTS[$clog2(BURSTS):0]);
  // Rows start on 16 bytes, so the low four address bits are zero, and a
  // row spans nine beats at most. Both surfaces' bursts are shaped in
  // parallel from registers and gen_depth picks one at the end, because
  // wb_arlen and wb_araddr leave the unit in the same clock.
  reg [8:0] color_bytes;
  reg [8:0] depth_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] row_addr = gen_depth ? depth_run : color_run;
  wire [9:0] color_span_m1 = {5'd0, color_run[4], 4'd0} + {1'b0, color_bytes} - 10'd1;
  wire [9:0] depth_span_m1 = {5'd0, depth_run[4], 4'd0} + {1'b0, depth_bytes} - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] color_beats_m1 = color_span_m1[8:5];
  wire [3:0] depth_beats_m1 = depth_span_m1[8:5];
  wire color_split = {3'd0, color_beats_m1} > ~color_run[11:5];
  wire depth_split = {3'd0, depth_beats_m1} > ~depth_run[11:5];
  wire [3:0] color_len = gen_second ? color_beats_m1 - ~color_run[8:5] - 4'd1 :
      color_split ? ~color_run[8:5] : color_beats_m1;
  wire [3:0] depth_len = gen_second ? depth_beats_m1 - ~depth_run[8:5] - 4'd1 :
      depth_split ? ~depth_run[8:5] : depth_beats_m1;
  wire [31:0] color_burst_addr = gen_second ? {color_run[31:12] + 20'd1, 12'd0} :
      {color_run[31:5], 5'd0};
  wire [31:0] depth_burst_addr = gen_second ? {depth_run[31:12] + 20'd1, 12'd0} :
      {depth_run[31:5], 5'd0};
  wire split = gen_depth ? depth_split : color_split;
  wire [3:0] burst_len = gen_depth ? depth_len : color_len;
  wire [3:0] burst_beats = burst_len + 4'd1;
  wire [2:0] first_beats = ~row_addr[7:5] + 3'd1;
  wire [31:0] burst_addr = gen_depth ? depth_burst_addr : color_burst_addr;
  wire row_end = gen_second | ~split;
  wire last_row = ({1'b0, gen_row} + 4'd1 == cur_job[J_NY+:4]);
  wire pair_end = gen_row[0] | last_row;
  wire job_end = row_end & gen_depth & last_row;
  wire ar_fire = wb_arvalid & wb_arready;
  wire [DESC_W-1:0] desc_in;

  // a burst once offered stays offered through an abort until it is taken
  reg ar_held;
  wire ar_offer = cur_valid & desc_push_ready & (~load_abort | ar_held);

  assign take_job = ~cur_valid | (ar_fire & job_end);
  assign wb_arvalid = ar_offer;
  assign wb_arid = 2'd0;
  assign wb_araddr = burst_addr;
  assign wb_arlen = {4'd0, burst_len};
  assign wb_arsize = AXI_SIZE_32B;
  assign wb_arburst = AXI_BURST_INCR;

  assign desc_in[D_SET] = cur_job[J_SET];
  assign desc_in[D_BLOCK+:PIXEL_BLOCK_W] = cur_job[J_BLOCK+:PIXEL_BLOCK_W];
  assign desc_in[D_ROW+:3] = gen_row;
  assign desc_in[D_DEPTH] = gen_depth;
  assign desc_in[D_FIRST_BEAT+:3] = gen_second ? first_beats : 3'd0;
  assign desc_in[D_BEATS+:4] = burst_beats;
  assign desc_in[D_HALF] = row_addr[4];
  assign desc_in[D_NX+:4] = cur_job[J_NX+:4];
  assign desc_in[D_FORMAT+:2] = cur_job[J_FORMAT+:2];
  assign desc_in[D_ROW_END] = row_end;
  assign desc_in[D_PAIR_END] = pair_end;
  assign desc_in[D_JOB_END] = job_end;
  assign desc_in[D_PASS+:8] = cur_job[J_PASS+:8];
  assign desc_in[D_ADDR+:32] = burst_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
    end else begin
      ar_held <= wb_arvalid & ~wb_arready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid  <= 1'b0;
      gen_row    <= 3'd0;
      gen_depth  <= 1'b0;
      gen_second <= 1'b0;
    end else if (load_abort && !(wb_arvalid && !wb_arready)) begin
      cur_valid  <= 1'b0;
      gen_row    <= 3'd0;
      gen_depth  <= 1'b0;
      gen_second <= 1'b0;
    end else begin
      if (take_job) begin
        cur_valid <= s2_valid;
      end
      if (ar_fire) begin
        if (!row_end) begin
          gen_second <= 1'b1;
        end else begin
          gen_second <= 1'b0;
          if (!pair_end) begin
            gen_row <= gen_row + 3'd1;
          end else if (!gen_depth) begin
            gen_depth <= 1'b1;
            gen_row   <= {gen_row[2:1], 1'b0};
          end else begin
            gen_depth <= 1'b0;
            gen_row   <= job_end ? 3'd0 : gen_row + 3'd1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s2_move) begin
      cur_job     <= s2_job;
      color_run   <= s2_color_a0;
      depth_run   <= s2_depth_a0;
      color_bytes <= {5'd0, s2_job[J_NX+:4]} << s2_job[J_COLOR_LOG2+:3];
      depth_bytes <= {5'd0, s2_job[J_NX+:4]} << s2_job[J_DEPTH_LOG2+:3];
    end else if (ar_fire && row_end) begin
      if (gen_depth == pair_end) begin
        color_run <= color_run + {15'd0, cur_job[J_COLOR_PITCH+:17]};
      end
      if (gen_depth) begin
        depth_run <= depth_run + {15'd0, cur_job[J_DEPTH_PITCH+:17]};
      end
    end
  end

  // bursts in flight
  wire desc_valid;
  wire [DESC_W-1:0] desc;
  wire r_fire = wb_rvalid & wb_rready;
  reg [3:0] r_beat;
  wire r_burst_end = r_fire & ({1'b0, r_beat[2:0]} + 4'd1 == desc[D_BEATS+:4]);

  /* verilator lint_off PINCONNECTEMPTY */
  chd_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(BURSTS)
  ) u_bursts (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(ar_fire),
      .push_ready(),
      .push_data(desc_in),
      .pop_valid(desc_valid),
      .pop_ready(r_burst_end),
      .pop_data(desc),
      .level(desc_level)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // read data into the row, then the row to the writer: the first row of a
  // pair waits there while the second arrives, and the second starts it
  reg [ROW_W-1:0] row;
  reg writer_busy;
  wire row_handover = r_burst_end & desc[D_ROW_END] & ~load_abort;
  wire pair_start = row_handover & desc[D_PAIR_END];
  wire pair_second = desc[D_ROW];
  wire [2:0] r_beat_in_row = desc[D_FIRST_BEAT+:3] + r_beat[2:0];
  reg [ROW_W-1:0] row_next;
  reg [ROW_BEATS-1:0] beat_select;

  reg out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign wb_rready = out_of_reset & ~(desc[D_ROW_END] & writer_busy & ~load_abort &
                                      ({1'b0, r_beat[2:0]} + 4'd1 == desc[D_BEATS+:4]));

  // a row that starts in the upper half of a beat is 16 bytes at most and
  // fills the low quarter-beat of the row
  always @(*) begin : row_merge
    integer b;
    for (b = 0; b < ROW_BEATS; b = b + 1) begin
      beat_select[b] = ~desc[D_HALF] & (r_beat_in_row == b[2:0]);
    end
    row_next = row;
    if (desc[D_HALF]) begin
      row_next[127:0] = wb_rdata[255:128];
    end
    for (b = 0; b < ROW_BEATS; b = b + 1) begin
      if (beat_select[b]) begin
        row_next[256*b+:256] = wb_rdata;
      end
    end
  end

  // one fault per burst: the first error beat reports, the rest of the
  // burst is quiet
  reg burst_error_seen;
  wire r_error = r_fire & wb_rresp[1] & ~burst_error_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat <= 4'd0;
      burst_error_seen <= 1'b0;
      load_fault_valid <= 1'b0;
    end else begin
      load_fault_valid <= r_error;
      if (r_fire) begin
        r_beat <= r_burst_end ? 4'd0 : r_beat + 4'd1;
        burst_error_seen <= ~r_burst_end & (burst_error_seen | wb_rresp[1]);
      end
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      row <= row_next;
    end
    if (r_error) begin
      load_fault_pass <= desc[D_PASS+:8];
      load_fault_addr <= desc[D_ADDR+:32];
    end
  end

  // writer: the quads of a row pair, two a cycle, one per bank
  reg [ROW_W-1:0] w_top;
  reg [ROW_W-1:0] w_bottom;
  reg w_two;
  reg w_set;
  reg [PIXEL_BLOCK_W-1:0] w_block;
  reg [1:0] w_y;
  reg w_depth;
  reg [3:0] w_nx;
  reg [1:0] w_format;
  reg w_job_end;
  reg w_pair;
  reg [BANKS-1:0] w_sent;
  wire [BX_W-1:0] w_bx = w_block[BX_W-1:0];
  wire [BX_W-1:0] w_by = w_block[PIXEL_BLOCK_W-1:BX_W];
  wire [BANKS-1:0] w_need;
  wire [BANKS-1:0] blend_set_ready;
  wire [BANKS-1:0] w_port_ready = w_depth ? zs_wb_wr_ready : blend_set_ready;
  wire [BANKS-1:0] w_valid = {BANKS{writer_busy}} & w_need & ~w_sent;
  wire [BANKS-1:0] w_fire = w_valid & w_port_ready;
  wire pair_done = writer_busy & ((w_sent | w_fire | ~w_need) == {BANKS{1'b1}});
  wire last_pair = w_pair | ({1'b0, w_nx} <= 5'd4);
  wire row_written = pair_done & last_pair;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_write
      wire [3:0] first_column = {1'b0, w_pair, g[0], 1'b0};
      assign w_need[g] = (first_column < w_nx);
      assign blend_set_ready[g] = blend_wb_wr_ready[2*g+w_set];
      assign wb_blend_wr_valid[g] = w_valid[g] & ~w_depth;
      assign wb_zs_wr_valid[g] = w_valid[g] & w_depth;
      assign wb_blend_wr_set[g] = w_set;
      assign wb_zs_wr_set[g] = w_set;
      assign wb_blend_wr_quad_x[g*QUAD_COORD_W+:QUAD_COORD_W] = {w_bx, w_pair, g[0]};
      assign wb_zs_wr_quad_x[g*QUAD_COORD_W+:QUAD_COORD_W] = {w_bx, w_pair, g[0]};
      assign wb_blend_wr_quad_y[g*QUAD_COORD_W+:QUAD_COORD_W] = {w_by, w_y};
      assign wb_zs_wr_quad_y[g*QUAD_COORD_W+:QUAD_COORD_W] = {w_by, w_y};
    end
  endgenerate

  // the half of each row that the pair of quad columns covers, per element
  // size; the quads then take their samples from fixed places in it
  wire [2*HALF_COLOR_W-1:0] half_color = w_pair ?
      {w_bottom[HALF_COLOR_W+:HALF_COLOR_W], w_top[HALF_COLOR_W+:HALF_COLOR_W]} :
      {w_bottom[0+:HALF_COLOR_W], w_top[0+:HALF_COLOR_W]};
  wire [2*HALF_WORD_W-1:0] half_word = w_pair ?
      {w_bottom[HALF_WORD_W+:HALF_WORD_W], w_top[HALF_WORD_W+:HALF_WORD_W]} :
      {w_bottom[0+:HALF_WORD_W], w_top[0+:HALF_WORD_W]};
  wire [2*HALF_SHORT_W-1:0] half_short = w_pair ?
      {w_bottom[HALF_SHORT_W+:HALF_SHORT_W], w_top[HALF_SHORT_W+:HALF_SHORT_W]} :
      {w_bottom[0+:HALF_SHORT_W], w_top[0+:HALF_SHORT_W]};

  // columns of the half inside the block's extent
  wire [3:0] w_column_in;

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_column
      localparam [1:0] COLUMN = g;
      assign w_column_in[g] = ({1'b0, w_pair, COLUMN} < w_nx);
    end
  endgenerate

  // quad data: the top pixels from the first row, the bottom ones from the
  // second, which a block of odd height lacks in its last pair
  always @(*) begin : quad_data
    integer i;
    integer s;
    integer pixel;
    integer column;
    integer element;
    for (i = 0; i < BANKS; i = i + 1) begin
      for (pixel = 0; pixel < 4; pixel = pixel + 1) begin
        column = 2 * i + pixel % 2;
        for (s = 0; s < SAMPLES; s = s + 1) begin
          element = (pixel / 2) * 4 * SAMPLES + column * SAMPLES + s;
          wb_blend_wr_mask[i*QUAD_SAMPLES+pixel*SAMPLES+s] = w_column_in[column] &
              (w_two | (pixel < 2));
          wb_zs_wr_mask[i*QUAD_SAMPLES+pixel*SAMPLES+s] = w_column_in[column] &
              (w_two | (pixel < 2));
          wb_zs_wr_data[i*DEPTH_QUAD_W+(pixel*SAMPLES+s)*32+:32] = half_word[32*element+:32];
          if (w_format == FMT_RGBA8) begin
            wb_blend_wr_data[i*COLOR_QUAD_W+(pixel*SAMPLES+s)*64+:64] = {
              32'd0, half_word[32*element+:32]
            };
          end else if (w_format == FMT_RGB565) begin
            wb_blend_wr_data[i*COLOR_QUAD_W+(pixel*SAMPLES+s)*64+:64] = {
              48'd0, half_short[16*element+:16]
            };
          end else begin
            wb_blend_wr_data[i*COLOR_QUAD_W+(pixel*SAMPLES+s)*64+:64] = half_color[64*element+:64];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_busy <= 1'b0;
      w_pair <= 1'b0;
      w_sent <= {BANKS{1'b0}};
    end else begin
      if (pair_start) begin
        writer_busy <= 1'b1;
        w_pair <= 1'b0;
        w_sent <= {BANKS{1'b0}};
      end else if (row_written) begin
        writer_busy <= 1'b0;
      end else if (pair_done) begin
        w_pair <= 1'b1;
        w_sent <= {BANKS{1'b0}};
      end else begin
        w_sent <= w_sent | w_fire;
      end
    end
  end

  always @(posedge clk) begin
    if (row_handover && !pair_second) begin
      w_top <= row_next;
    end
    if (row_handover && pair_second) begin
      w_bottom <= row_next;
    end
    if (pair_start) begin
      w_two <= pair_second;
      w_set <= desc[D_SET];
      w_block <= desc[D_BLOCK+:PIXEL_BLOCK_W];
      w_y <= desc[D_ROW+1+:2];
      w_depth <= desc[D_DEPTH];
      w_nx <= desc[D_NX+:4];
      w_format <= desc[D_FORMAT+:2];
      w_job_end <= desc[D_JOB_END];
    end
  end

  // landed writes: zs and blend pulse once per load write in the clock
  // after it is in their ram, in the order they took them, so a block is
  // loaded once every port has landed as many writes as it had taken by the
  // block's last write
  wire [PORTS-1:0] port_fire = {
    wb_zs_wr_valid & zs_wb_wr_ready, wb_blend_wr_valid & blend_set_ready
  };
  wire [PORTS-1:0] port_done = {zs_wb_wr_done, blend_wb_wr_done};
  reg [COUNT_W-1:0] taken[0:PORTS-1];
  reg [COUNT_W-1:0] landed[0:PORTS-1];
  reg [PORTS*COUNT_W-1:0] taken_next;
  reg [PORTS-1:0] port_quiet;

  always @(*) begin : port_counts
    integer p;
    for (p = 0; p < PORTS; p = p + 1) begin
      taken_next[p*COUNT_W+:COUNT_W] = taken[p] + {{(COUNT_W - 1) {1'b0}}, port_fire[p]};
      port_quiet[p] = (taken[p] == landed[p]);
    end
  end

  always @(posedge clk or negedge rst_n) begin : port_track
    integer p;
    if (!rst_n) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        taken[p]  <= {COUNT_W{1'b0}};
        landed[p] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (p = 0; p < PORTS; p = p + 1) begin
        taken[p] <= taken_next[p*COUNT_W+:COUNT_W];
        if (port_done[p]) begin
          landed[p] <= landed[p] + 1'b1;
        end
      end
    end
  end

  // blocks whose last write is taken, waiting for it to land; an abort
  // drops them, since the restart clears every block
  localparam PEND_W = 1 + PIXEL_BLOCK_W + PORTS * COUNT_W;
  wire block_written = row_written & w_job_end & ~load_abort;
  wire pending_valid;
  wire pending_set;
  wire [PIXEL_BLOCK_W-1:0] pending_block;
  wire [PORTS*COUNT_W-1:0] pending_mark;
  reg [PORTS-1:0] pending_landed;
  /* verilator lint_off UNUSEDSIGNAL */
  // the writer takes 16 clocks a block at least, so the queue never fills;
  // the checker reads the flag
  wire pending_push_ready;
  wire [$clog2(PENDING):0] pending_level;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(PENDING)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .flush(load_abort),
      .push_valid(block_written),
      .push_ready(pending_push_ready),
      .push_data({w_set, w_block, taken_next}),
      .pop_valid(pending_valid),
      .pop_ready(load_done_valid),
      .pop_data({pending_set, pending_block, pending_mark}),
      .level(pending_level)
  );

  // the difference is taken modulo the counter width and is never more than
  // a few writes either way
  always @(*) begin : landed_check
    integer p;
    reg [COUNT_W-1:0] behind;
    for (p = 0; p < PORTS; p = p + 1) begin
      behind = pending_mark[p*COUNT_W+:COUNT_W] - landed[p];
      pending_landed[p] = (behind == {COUNT_W{1'b0}}) | behind[COUNT_W-1];
    end
  end

  assign load_done_valid = pending_valid & (&pending_landed) & ~load_abort;
  assign load_done_set = pending_set;
  assign load_done_block = pending_block;

  assign load_quiet = ~s1_valid & ~s2_valid & ~cur_valid & ~desc_valid & ~writer_busy &
      ~pending_valid & (&port_quiet);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_progress <= 1'b0;
    end else begin
      load_progress <= ar_fire | r_fire | (|w_fire) | load_done_valid;
    end
  end

endmodule
