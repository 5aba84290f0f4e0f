module chd_clip (
    clk,
    rst_n,
    cmd_tok_valid,
    cmd_tok_ready,
    cmd_tok_data,
    vs_tvalid,
    vs_tready,
    vs_tdata,
    vs_tuser,
    vs_tlast,
    clip_tok_valid,
    clip_tok_ready,
    clip_tok_data,
    cmd_abort,
    clip_count_nan,
    clip_count_culled,
    clip_count_clipped,
    clip_fault_valid,
    clip_fault_code,
    clip_fault_pass,
    clip_fault_prim,
    clip_fault_addr,
    clip_quiet,
    clip_progress,
    clip_draining
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] ITEM_VERTEX = 2'd0;
  localparam [1:0] ITEM_RESTART = 2'd1;
  localparam [1:0] ITEM_TOKEN = 2'd2;
  localparam OUTCODE_W = 7;
  localparam SIDE_W = 2 + 2 + 5 + 32 + 1 + OUTCODE_W + 3 * FP32_W;
  localparam BEATS_W = 24;
  localparam VS_BEAT_W = VS_DATA_W + 2;
  localparam [FP32_W-1:0] W_PLANE = 32'h35800000;

  input wire clk;
  input wire rst_n;
  input wire cmd_tok_valid;
  output wire cmd_tok_ready;
  input wire [CTOK_W-1:0] cmd_tok_data;
  input wire vs_tvalid;
  output wire vs_tready;
  input wire [VS_DATA_W-1:0] vs_tdata;
  input wire [0:0] vs_tuser;
  input wire vs_tlast;
  output wire clip_tok_valid;
  input wire clip_tok_ready;
  output wire [STOK_W-1:0] clip_tok_data;
  input wire cmd_abort;
  output wire clip_count_nan;
  output wire clip_count_culled;
  output wire clip_count_clipped;
  output reg clip_fault_valid;
  output wire [FAULT_CODE_W-1:0] clip_fault_code;
  output wire [7:0] clip_fault_pass;
  output wire [15:0] clip_fault_prim;
  output wire [31:0] clip_fault_addr;
  output reg clip_quiet;
  output reg clip_progress;
  output reg clip_draining;

  // input skids; the stream port opens only for the beats of taken draws, or
  // for every beat while they are being discarded
  wire beat_room;
  wire port_open;

  assign vs_tready = beat_room & port_open;

  wire                 token_valid;
  wire                 token_ready;
  wire [   CTOK_W-1:0] token_data;
  wire                 beat_valid;
  wire                 beat_ready;
  wire [VS_BEAT_W-1:0] beat_data;

  chd_skid #(
      .WIDTH     (CTOK_W),
      .GATE_READY(0)
  ) token_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_tok_valid),
      .in_ready (cmd_tok_ready),
      .in_data  (cmd_tok_data),
      .out_valid(token_valid),
      .out_ready(token_ready),
      .out_data (token_data)
  );

  // the stream port is closed in reset by port_open, so the skid's ready
  // needs no gate of its own
  chd_skid #(
      .WIDTH     (VS_BEAT_W),
      .GATE_READY(0)
  ) beat_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vs_tvalid & port_open),
      .in_ready (beat_room),
      .in_data  ({vs_tlast, vs_tuser[0], vs_tdata}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat_data)
  );

  // exact comparison a < b after the denormal flush, -0 equal to +0
  function fp_less;
    input [FP32_W-1:0] a;
    input [FP32_W-1:0] b;
    reg a_zero;
    reg b_zero;
    reg a_negative;
    reg b_negative;
    begin
      a_zero     = (a[30:23] == 8'd0);
      b_zero     = (b[30:23] == 8'd0);
      a_negative = a[31] & ~a_zero;
      b_negative = b[31] & ~b_zero;
      if (a_negative != b_negative) begin
        fp_less = a_negative;
      end else if (a_zero & b_zero) begin
        fp_less = 1'b0;
      end else if (a_negative) begin
        fp_less = (b_zero ? 31'd0 : b[30:0]) < a[30:0];
      end else begin
        fp_less = (a_zero ? 31'd0 : a[30:0]) < b[30:0];
      end
    end
  endfunction

  // per-vertex flags from the stream beat
  wire [FP32_W-1:0] x = beat_data[0+:FP32_W];
  wire [FP32_W-1:0] y = beat_data[FP32_W+:FP32_W];
  wire [FP32_W-1:0] z = beat_data[2*FP32_W+:FP32_W];
  wire [FP32_W-1:0] w = beat_data[3*FP32_W+:FP32_W];
  wire beat_restart = beat_data[VS_DATA_W];
  wire beat_last = beat_data[VS_DATA_W+1];
  wire [FP32_W-1:0] w_negated = {~w[31], w[30:0]};
  wire [FP32_W-1:0] w_flushed = (w[30:23] == 8'd0) ? {w[31], 31'd0} : w;
  wire bad = (x[30:23] == 8'hFF) | (y[30:23] == 8'hFF) | (z[30:23] == 8'hFF) | (w[30:23] == 8'hFF);
  wire [OUTCODE_W-1:0] outcode = {
    fp_less(w, W_PLANE),
    fp_less(w, z),
    fp_less(z, {FP32_W{1'b0}}),
    fp_less(w, y),
    fp_less(y, w_negated),
    fp_less(w, x),
    fp_less(x, w_negated)
  };

  // abort, taken through a register so that no output follows the port
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= cmd_abort;
    end
  end

  // draw framing and input choice
  wire advance;
  wire pipe_room;
  reg [BEATS_W-1:0] beats_left;
  reg framing_hold;
  wire draw_open = (beats_left != 0);
  wire discard_beats = abort_q | framing_hold;
  wire take_beat = beat_valid & draw_open & pipe_room & ~discard_beats;
  wire take_token = token_valid & ~draw_open & pipe_room & ~discard_beats;
  wire counted_last = (beats_left == 1);
  wire framing_error = take_beat & (beat_last != counted_last);
  wire token_is_draw = (token_data[CTOK_KIND_LSB+:2] == CTOK_DRAW);

  assign beat_ready = take_beat | (beat_valid & discard_beats);

  // stream beats still to be accepted at the port for the open draw
  reg [BEATS_W-1:0] port_left;
  reg               port_discard;

  assign port_open = (port_left != 0) | (port_discard & discard_beats);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_left    <= {BEATS_W{1'b0}};
      port_discard <= 1'b0;
    end else begin
      port_discard <= discard_beats;
      if (discard_beats) begin
        port_left <= {BEATS_W{1'b0}};
      end else if (take_token && token_is_draw) begin
        port_left <= token_data[CTOK_VALUE_LSB+:BEATS_W];
      end else if (vs_tvalid && vs_tready && !port_discard) begin
        port_left <= port_left - 1'b1;
      end
    end
  end
  assign token_ready = take_token | (token_valid & abort_q);

  // the framing report waits until the primitives assembled ahead of the
  // failing beat have left clip, so it follows them into setup
  wire stages_empty;
  reg  framing_report;
  wire report_now = framing_report & stages_empty & ~abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_report   <= 1'b0;
      clip_fault_valid <= 1'b0;
    end else begin
      clip_fault_valid <= report_now;
      if (abort_q || report_now) begin
        framing_report <= 1'b0;
      end else if (framing_error) begin
        framing_report <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left   <= {BEATS_W{1'b0}};
      framing_hold <= 1'b0;
    end else begin
      if (abort_q) begin
        beats_left   <= {BEATS_W{1'b0}};
        framing_hold <= 1'b0;
      end else if (framing_error) begin
        beats_left   <= {BEATS_W{1'b0}};
        framing_hold <= 1'b1;
      end else if (take_beat) begin
        beats_left <= beats_left - 1'b1;
      end else if (take_token && token_is_draw) begin
        beats_left <= token_data[CTOK_VALUE_LSB+:BEATS_W];
      end
    end
  end

  // clip knows no pass number; cmd logs the current one with the record
  assign clip_fault_code = FAULT_STREAM_FRAMING;
  assign clip_fault_pass = 8'd0;
  assign clip_fault_prim = 16'hFFFF;
  assign clip_fault_addr = 32'd0;

  // into the vertex pipeline; the beat that breaks the framing is not used
  wire pipe_in_valid = (take_beat & ~framing_error) | take_token;
  wire [1:0] pipe_item = take_token ? ITEM_TOKEN : (beat_restart ? ITEM_RESTART : ITEM_VERTEX);
  wire [SIDE_W-1:0] pipe_side = take_token ?
      {{(3 * FP32_W + OUTCODE_W + 1) {1'b0}}, token_data[CTOK_VALUE_LSB+:32],
       token_data[CTOK_INDEX_LSB+:5], token_data[CTOK_KIND_LSB+:2], pipe_item} :
      {z, y, x, outcode, bad, w_flushed, 5'd0, 2'd0, pipe_item};

  wire pipe_out_valid;
  wire [SIDE_W-1:0] pipe_out_side;
  wire [FIX_W-1:0] pipe_out_x;
  wire [FIX_W-1:0] pipe_out_y;
  wire [DEPTH_W-1:0] pipe_out_z;
  wire pipe_out_band;
  wire pipe_occupied;
  wire divide_issue;
  wire [FP32_W-1:0] divide_x;
  wire [FP32_W-1:0] divide_y;
  wire [FP32_W-1:0] divide_z;
  wire [FP32_W-1:0] divide_w;
  wire [FP32_W-1:0] divide_quotient;
  wire [FP32_W-1:0] clip_scale_x;
  wire [FP32_W-1:0] clip_scale_y;
  wire [FP32_W-1:0] clip_offset_x;
  wire [FP32_W-1:0] clip_offset_y;
  wire [FIX_W-1:0] projected_x;
  wire [FIX_W-1:0] projected_y;
  wire [DEPTH_W-1:0] projected_z;
  wire projected_bad;

  chd_clip_vertex #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
      .SIDE_W         (SIDE_W)
  ) vertex (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (abort_q),
      .in_valid        (pipe_in_valid),
      .in_room         (pipe_room),
      .in_side         (pipe_side),
      .in_x            (x),
      .in_y            (y),
      .in_z            (z),
      .in_w            (w),
      .clip_issue      (divide_issue),
      .clip_x          (divide_x),
      .clip_y          (divide_y),
      .clip_z          (divide_z),
      .clip_w          (divide_w),
      .clip_scale_x    (clip_scale_x),
      .clip_scale_y    (clip_scale_y),
      .clip_offset_x   (clip_offset_x),
      .clip_offset_y   (clip_offset_y),
      .clip_quotient   (divide_quotient),
      .clip_out_x      (projected_x),
      .clip_out_y      (projected_y),
      .clip_out_z      (projected_z),
      .clip_out_bad    (projected_bad),
      .out_valid       (pipe_out_valid),
      .out_ready       (advance),
      .out_side        (pipe_out_side),
      .out_x           (pipe_out_x),
      .out_y           (pipe_out_y),
      .out_z           (pipe_out_z),
      .out_outside_band(pipe_out_band),
      .occupied        (pipe_occupied)
  );

  // assembly and decisions
  wire assembled_valid;
  wire [STOK_W-1:0] assembled_data;
  wire [1:0] assembled_kind;
  wire assembled_clip;
  wire [3*4*FP32_W-1:0] assembled_clip_vertices;
  wire assembled_clip_segment;
  wire expand_ready;
  wire output_ready;

  chd_clip_assemble #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK),
      .SIDE_W         (SIDE_W)
  ) assemble (
      .clk               (clk),
      .rst_n             (rst_n),
      .advance           (advance),
      .flush             (abort_q),
      .in_valid          (pipe_out_valid),
      .in_side           (pipe_out_side),
      .in_x              (pipe_out_x),
      .in_y              (pipe_out_y),
      .in_z              (pipe_out_z),
      .in_outside_band   (pipe_out_band),
      .out_valid         (assembled_valid),
      .out_data          (assembled_data),
      .out_kind          (assembled_kind),
      .out_clip          (assembled_clip),
      .out_clip_vertices (assembled_clip_vertices),
      .out_clip_segment  (assembled_clip_segment),
      .clip_count_nan    (clip_count_nan),
      .clip_count_culled (clip_count_culled),
      .clip_count_clipped(clip_count_clipped)
  );

  // clipper, with the items that need none passing in order
  wire polygon_ready;
  wire polygon_valid;
  wire [STOK_W-1:0] polygon_data;
  wire [1:0] polygon_kind;
  wire polygon_busy;

  chd_clip_polygon #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) polygon (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (abort_q),
      .in_valid        (assembled_valid),
      .in_ready        (polygon_ready),
      .in_data         (assembled_data),
      .in_kind         (assembled_kind),
      .in_clip         (assembled_clip),
      .in_clip_vertices(assembled_clip_vertices),
      .in_clip_segment (assembled_clip_segment),
      .out_valid       (polygon_valid),
      .out_ready       (expand_ready),
      .out_data        (polygon_data),
      .out_kind        (polygon_kind),
      .divide_issue    (divide_issue),
      .divide_x        (divide_x),
      .divide_y        (divide_y),
      .divide_z        (divide_z),
      .divide_w        (divide_w),
      .divide_quotient (divide_quotient),
      .projected_x     (projected_x),
      .projected_y     (projected_y),
      .projected_z     (projected_z),
      .projected_bad   (projected_bad),
      .scale_x         (clip_scale_x),
      .scale_y         (clip_scale_y),
      .offset_x        (clip_offset_x),
      .offset_y        (clip_offset_y),
      .busy            (polygon_busy)
  );

  // points and lines to two triangles each
  wire expanded_valid;
  wire [STOK_W-1:0] expanded_data;
  wire expand_busy;

  chd_clip_expand #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) expand (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort_q),
      .in_valid (polygon_valid),
      .in_ready (expand_ready),
      .in_kind  (polygon_kind),
      .in_data  (polygon_data),
      .out_valid(expanded_valid),
      .out_ready(output_ready),
      .out_data (expanded_data),
      .busy     (expand_busy)
  );

  // assembly moves when the output skid has room, expansion is not sending
  // the second triangle of a pair and the clipper is idle, all registers, so
  // the enable stays short; the vertex pipeline runs on into its queue
  assign advance = polygon_ready;

  chd_skid #(
      .WIDTH     (STOK_W),
      .GATE_READY(0)
  ) output_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (expanded_valid & ~abort_q),
      .in_ready (output_ready),
      .in_data  (expanded_data),
      .out_valid(clip_tok_valid),
      .out_ready(clip_tok_ready),
      .out_data (clip_tok_data)
  );

  // status; draining follows the abort at the port, so STATUS shows it in
  // step with the abort and not a clock behind
  assign stages_empty = ~pipe_occupied & ~assembled_valid & ~polygon_busy & ~polygon_valid &
      ~expand_busy & ~expanded_valid & ~clip_tok_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_quiet    <= 1'b1;
      clip_progress <= 1'b0;
      clip_draining <= 1'b0;
    end else begin
      clip_quiet <= ~draw_open & stages_empty & ~token_valid & ~framing_report & ~clip_fault_valid;
      clip_progress <= take_beat | take_token | (clip_tok_valid & clip_tok_ready) |
          (polygon_busy & ~polygon_valid);
      clip_draining <= cmd_abort | framing_hold;
    end
  end

endmodule
