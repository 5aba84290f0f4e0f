module chd_bin (
    clk,
    rst_n,
    setup_grant_valid,
    bin_grant_ready,
    bin_grant_buffer,
    btok_valid,
    btok_ready,
    btok_kind,
    btok_buffer,
    btok_id,
    btok_box,
    btok_rt_max,
    btok_edges,
    btok_number,
    btok_first,
    btok_last,
    btok_prims,
    btok_base,
    btok_rt,
    setup_records_done_valid,
    setup_records_done_buffer,
    mrec_valid,
    mrec_ready,
    mrec_kind,
    mrec_buffer,
    mrec_id,
    mrec_block,
    mrec_tiles,
    mask_flush_done_valid,
    mask_flush_done_buffer,
    fe_pass_valid,
    fe_pass_ready,
    fe_pass_buffer,
    fe_pass_number,
    fe_pass_first,
    fe_pass_last,
    fe_pass_prims,
    fe_pass_base,
    fe_pass_rt,
    be_release_valid,
    be_release_buffer,
    bin_free,
    bin_buffer_pass,
    bin_frame_done,
    fe_abort,
    fe_fault_report,
    abort_drained,
    bin_quiet,
    bin_progress
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PIXEL_W = 13;
  localparam BOX_W = 4 * PIXEL_W;
  localparam RT_W = 320;
  localparam TOKEN_W = 1 + 1 + PRIM_ID_W + BOX_W + 22 + 3 * EDGE_W + 8 + 1 + 1 + PRIM_COUNT_W +
      AXI_ADDR_W + RT_W;
  localparam DESC_W = 8 + 1 + 1 + PRIM_COUNT_W + AXI_ADDR_W + RT_W;

  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_BINNING = 2'd1;
  localparam [1:0] BUF_READY = 2'd2;
  localparam [1:0] BUF_RENDERING = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire setup_grant_valid;
  output wire bin_grant_ready;
  output wire bin_grant_buffer;

  input wire btok_valid;
  output wire btok_ready;
  input wire btok_kind;
  input wire btok_buffer;
  input wire [PRIM_ID_W-1:0] btok_id;
  input wire [BOX_W-1:0] btok_box;
  input wire [21:0] btok_rt_max;
  input wire [3*EDGE_W-1:0] btok_edges;
  input wire [7:0] btok_number;
  input wire btok_first;
  input wire btok_last;
  input wire [PRIM_COUNT_W-1:0] btok_prims;
  input wire [AXI_ADDR_W-1:0] btok_base;
  input wire [RT_W-1:0] btok_rt;

  input wire setup_records_done_valid;
  input wire setup_records_done_buffer;

  output wire mrec_valid;
  input wire mrec_ready;
  output wire mrec_kind;
  output wire mrec_buffer;
  output wire [PRIM_ID_W-1:0] mrec_id;
  output wire [BLOCK_W-1:0] mrec_block;
  output wire [BLOCK_TILES-1:0] mrec_tiles;

  input wire mask_flush_done_valid;
  input wire mask_flush_done_buffer;

  output wire fe_pass_valid;
  input wire fe_pass_ready;
  output wire fe_pass_buffer;
  output wire [7:0] fe_pass_number;
  output wire fe_pass_first;
  output wire fe_pass_last;
  output wire [PRIM_COUNT_W-1:0] fe_pass_prims;
  output wire [AXI_ADDR_W-1:0] fe_pass_base;
  output wire [RT_W-1:0] fe_pass_rt;

  input wire be_release_valid;
  input wire be_release_buffer;

  output reg [1:0] bin_free;
  output wire [15:0] bin_buffer_pass;
  output reg bin_frame_done;

  input wire fe_abort;
  input wire fe_fault_report;
  input wire abort_drained;
  output wire bin_quiet;
  output wire bin_progress;

  // input skid
  wire token_valid;
  wire token_ready;
  wire [TOKEN_W-1:0] token;

  chd_skid #(
      .WIDTH     (TOKEN_W),
      .GATE_READY(0)
  ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(btok_valid),
      .in_ready(btok_ready),
      .in_data({
        btok_kind,
        btok_buffer,
        btok_id,
        btok_box,
        btok_rt_max,
        btok_edges,
        btok_number,
        btok_first,
        btok_last,
        btok_prims,
        btok_base,
        btok_rt
      }),
      .out_valid(token_valid),
      .out_ready(token_ready),
      .out_data(token)
  );

  wire token_kind;
  wire token_buffer;
  wire [PRIM_ID_W-1:0] token_id;
  wire [BOX_W-1:0] token_box;
  wire [21:0] token_rt_max;
  wire [3*EDGE_W-1:0] token_edges;
  wire [DESC_W-1:0] token_desc;
  wire [7:0] token_number = token_desc[DESC_W-1-:8];

  assign {token_kind, token_buffer, token_id, token_box, token_rt_max, token_edges, token_desc} =
      token;

  // abort, taken through a register so that no output follows the port
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
    end
  end

  // coverage
  wire cover_ready;
  wire cover_quiet;

  chd_bin_cover #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_cover (
      .clk        (clk),
      .rst_n      (rst_n),
      .fe_abort   (abort_q),
      .in_valid   (token_valid & ~abort_q),
      .in_ready   (cover_ready),
      .in_kind    (token_kind),
      .in_buffer  (token_buffer),
      .in_id      (token_id),
      .in_box     (token_box),
      .in_rt_max  (token_rt_max),
      .in_edges   (token_edges),
      .mrec_valid (mrec_valid),
      .mrec_ready (mrec_ready),
      .mrec_kind  (mrec_kind),
      .mrec_buffer(mrec_buffer),
      .mrec_id    (mrec_id),
      .mrec_block (mrec_block),
      .mrec_tiles (mrec_tiles),
      .cover_quiet(cover_quiet)
  );

  // tokens are thrown away during an abort
  assign token_ready = cover_ready | abort_q;
  wire token_fire = token_valid & token_ready & ~abort_q;

  // pass descriptors and pass numbers per buffer
  reg [DESC_W-1:0] desc[0:1];
  reg [7:0] buffer_pass[0:1];

  always @(posedge clk) begin
    if (token_fire && token_kind == BTOK_FLUSH) begin
      desc[token_buffer] <= token_desc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_pass[0] <= 8'd0;
      buffer_pass[1] <= 8'd0;
    end else if (token_fire) begin
      buffer_pass[token_buffer] <= token_number;
    end
  end

  assign bin_buffer_pass = {buffer_pass[1], buffer_pass[0]};

  // pass buffers
  reg [1:0] state[0:1];
  reg next_grant;
  reg next_render;
  reg [1:0] mask_done;
  reg [1:0] records_done;
  reg [1:0] flush_pending;

  wire grant = setup_grant_valid & bin_grant_ready;
  wire pass_fire = fe_pass_valid & fe_pass_ready;
  wire [1:0] binned = {
    (state[1] == BUF_BINNING) & mask_done[1] & records_done[1],
    (state[0] == BUF_BINNING) & mask_done[0] & records_done[0]
  };
  wire release_ok = be_release_valid & (state[be_release_buffer] == BUF_RENDERING);
  wire [DESC_W-1:0] release_desc = desc[be_release_buffer];
  wire release_last = release_desc[DESC_W-10];

  // nothing is granted while in reset. An abort frees both buffers once no
  // other unit holds work or has a burst outstanding, and does not end before.
  reg running;
  reg abort_freed;
  wire abort_free = abort_q & abort_drained & ~abort_freed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_freed <= 1'b0;
    end else begin
      abort_freed <= abort_q & (abort_freed | abort_drained);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign bin_grant_ready  = running & (state[next_grant] == BUF_FREE) & ~abort_q;
  assign bin_grant_buffer = next_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state[0] <= BUF_FREE;
      state[1] <= BUF_FREE;
      next_grant <= 1'b0;
      next_render <= 1'b0;
      mask_done <= 2'b00;
      records_done <= 2'b00;
      bin_free <= 2'b00;
      bin_frame_done <= 1'b0;
    end else if (abort_q) begin
      mask_done <= 2'b00;
      records_done <= 2'b00;
      bin_free <= 2'b00;
      bin_frame_done <= 1'b0;
      if (abort_free) begin
        state[0] <= BUF_FREE;
        state[1] <= BUF_FREE;
        next_grant <= 1'b0;
        next_render <= 1'b0;
        bin_free <= {state[1] != BUF_FREE, state[0] != BUF_FREE};
      end
    end else begin
      bin_free <= 2'b00;
      bin_frame_done <= 1'b0;

      if (grant) begin
        state[next_grant] <= BUF_BINNING;
        next_grant <= ~next_grant;
      end

      if (mask_flush_done_valid) begin
        mask_done[mask_flush_done_buffer] <= 1'b1;
      end
      if (setup_records_done_valid) begin
        records_done[setup_records_done_buffer] <= 1'b1;
      end

      if (binned[0]) begin
        state[0] <= BUF_READY;
        mask_done[0] <= 1'b0;
        records_done[0] <= 1'b0;
      end
      if (binned[1]) begin
        state[1] <= BUF_READY;
        mask_done[1] <= 1'b0;
        records_done[1] <= 1'b0;
      end

      if (pass_fire) begin
        state[next_render] <= BUF_RENDERING;
        next_render <= ~next_render;
      end

      if (release_ok) begin
        state[be_release_buffer] <= BUF_FREE;
        bin_free[be_release_buffer] <= 1'b1;
        bin_frame_done <= release_last;
      end
    end
  end

  // descriptor of the oldest binned pass
  wire [DESC_W-1:0] render_desc = desc[next_render];

  // a fault report reaches cmd's abort a few cycles later; a pass whose
  // record or segment write failed must not be handed over in between. The
  // report of a failed last write arrives a clock before the pass can be
  // ready, so the held flag alone stops the hand-over.
  reg fault_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_held <= 1'b0;
    end else if (abort_q) begin
      fault_held <= 1'b0;
    end else if (fe_fault_report) begin
      fault_held <= 1'b1;
    end
  end

  // an offer already made is held, as the handshake requires
  reg pass_offered;
  wire pass_ready_state = (state[next_render] == BUF_READY) & ~abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_offered <= 1'b0;
    end else begin
      pass_offered <= fe_pass_valid & ~fe_pass_ready;
    end
  end

  assign fe_pass_valid = pass_ready_state & (pass_offered | ~fault_held);
  assign fe_pass_buffer = next_render;
  assign {fe_pass_number, fe_pass_first, fe_pass_last, fe_pass_prims, fe_pass_base, fe_pass_rt} =
      render_desc;

  // an open pass is no work, but a pass between its flush and the back end is
  wire [1:0] flush_seen = {2{token_fire & (token_kind == BTOK_FLUSH)}} & {token_buffer, ~token_buffer};
  wire [1:0] handed_over = {2{pass_fire}} & {next_render, ~next_render};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pending <= 2'b00;
    end else if (abort_q) begin
      flush_pending <= 2'b00;
    end else begin
      flush_pending <= (flush_pending | flush_seen) & ~handed_over;
    end
  end

  assign bin_quiet = ~token_valid & cover_quiet & (flush_pending == 2'b00) &
      ~(abort_q & ~abort_freed);
  // progress is registered, to keep the handshakes off the watchdog's path
  reg progress_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q <= 1'b0;
    end else begin
      progress_q <= token_fire | (mrec_valid & mrec_ready) | pass_fire | release_ok;
    end
  end

  assign bin_progress = progress_q;

endmodule
