module chd_cmd_decode (
    clk,
    rst_n,
    decode_enable,
    cmd_abort,
    ahead_quiet,
    ring_base,
    ring_size,
    ring_tail,
    ring_head,
    beat_valid,
    beat_ready,
    beat_data,
    beat_dwords,
    restart,
    restart_offset,
    cmd_tok_valid,
    cmd_tok_ready,
    cmd_tok_data,
    decode_head_valid,
    decode_head,
    decode_fault_valid,
    decode_fault_code,
    decode_fault_addr,
    decode_progress,
    decode_quiet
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

  // ring registers
  input wire decode_enable;
  input wire cmd_abort;
  input wire ahead_quiet;
  input wire [31:0] ring_base;
  input wire [24:0] ring_size;
  input wire [23:0] ring_tail;
  input wire [23:0] ring_head;

  // beats from the fetch buffer
  input wire beat_valid;
  output wire beat_ready;
  input wire [AXI_DATA_W-1:0] beat_data;
  input wire [3:0] beat_dwords;
  output wire restart;
  output wire [23:0] restart_offset;

  // tokens to clip
  output wire cmd_tok_valid;
  input wire cmd_tok_ready;
  output wire [CTOK_W-1:0] cmd_tok_data;

  output reg decode_head_valid;
  output reg [23:0] decode_head;
  output reg decode_fault_valid;
  output reg [FAULT_CODE_W-1:0] decode_fault_code;
  output reg [31:0] decode_fault_addr;
  output reg decode_progress;
  output wire decode_quiet;



  localparam [1:0] PACKET_HEADER = 2'd0;
  localparam [1:0] PACKET_NOP = 2'd1;
  localparam [1:0] PACKET_STATE = 2'd2;
  localparam [1:0] PACKET_DRAW = 2'd3;
  localparam [8:0] STATE_END = STATE_WORDS;
  localparam [2:0] TOPO_LAST = TOPO_LINE_STRIP;
  localparam integer LAST_WORD_VALUE = STATE_WORDS - 1;
  localparam [4:0] LAST_WORD = LAST_WORD_VALUE[4:0];
  localparam [31:0] POINT_SIZE_RESET = 32'h00000100;
  localparam [1:0] QUIET_WAIT = 2'd3;

  reg  [23:0] read_offset;
  reg         halted;
  reg  [ 1:0] packet;
  reg  [15:0] packet_left;
  reg  [ 4:0] state_index;
  reg  [ 2:0] draw_topology;
  reg  [15:0] required_pitch;
  reg  [10:0] rt_width_minus_one;
  reg  [ 1:0] rt_format;

  // stage a: take one dword from the head beat
  reg         dword_valid_s0;
  reg  [31:0] dword_s0;
  reg  [23:0] next_offset_s0;
  reg  [31:0] address_s0;
  reg  [24:0] tail_distance_s0;
  reg  [24:0] tail_distance_wrap_s0;

  wire [ 2:0] index = read_offset[4:2];
  wire        beat_usable = beat_valid & (beat_dwords != 4'd0);
  wire        dword_ready = beat_usable & ({1'b0, index} < beat_dwords);
  wire        beat_exhausted = beat_usable & ({1'b0, index} >= beat_dwords);
  wire        running = decode_enable & ~cmd_abort & ~halted;
  wire        stage_free;
  reg         replay_pending;
  wire        take = dword_ready & running & stage_free & ~replay_pending;
  wire [24:0] offset_plus = {1'b0, read_offset} + 25'd4;
  wire [23:0] offset_next = (offset_plus == ring_size) ? 24'd0 : offset_plus[23:0];

  // The read and fetch positions follow RING_HEAD on every clock with fetching
  // off, so that fetching after an abort or after a packet cut short by
  // clearing CONTROL.enable starts from it. The dword in stage b and its
  // RING_HEAD update go first.
  wire        follow_head = ~decode_enable & ~dword_valid_s0 & ~decode_head_valid;

  assign beat_ready = take & (index == 3'd7);
  assign restart = follow_head | beat_exhausted;
  assign restart_offset = follow_head ? ring_head : read_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_offset <= 24'd0;
    end else if (follow_head) begin
      read_offset <= ring_head;
    end else if (take) begin
      read_offset <= offset_next;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      dword_s0              <= beat_data[{index, 5'd0}+:32];
      next_offset_s0        <= offset_next;
      address_s0            <= ring_base + {8'd0, read_offset};
      tail_distance_s0      <= {1'b0, ring_tail} - {1'b0, read_offset};
      tail_distance_wrap_s0 <= {1'b0, ring_tail} + ring_size - {1'b0, read_offset};
    end
  end

  // stage b: decode
  wire [7:0] opcode = dword_s0[7:0];
  wire is_nop = (opcode == OP_NOP);
  wire is_state = (opcode == OP_SET_STATE);
  wire is_draw = (opcode == OP_DRAW);
  wire is_end = (opcode == OP_END_FRAME);
  wire [15:0] nop_count = dword_s0[23:8];
  wire [7:0] state_first = dword_s0[15:8];
  wire [7:0] state_count = dword_s0[23:16];
  wire [2:0] topology = dword_s0[10:8];

  wire header_illegal = ~(is_nop | is_state | is_draw | is_end) |
      ((is_nop | is_state) & (dword_s0[31:24] != 8'd0)) | (is_draw & (dword_s0[31:11] != 21'd0)) |
      (is_end & (dword_s0[31:8] != 24'd0));
  wire [16:0] packet_dwords = is_nop ? ({1'b0, nop_count} + 17'd1) :
      is_state ? ({9'd0, state_count} + 17'd1) : is_draw ? 17'd2 : 17'd1;
  wire [24:0] tail_distance = tail_distance_s0[24] ? tail_distance_wrap_s0 : tail_distance_s0;
  wire header_past_tail = ({6'd0, packet_dwords, 2'b00} > tail_distance);
  wire header_range = (is_state & ((state_count == 8'd0) |
      (({1'b0, state_first} + {1'b0, state_count}) > STATE_END))) |
      (is_draw & (topology > TOPO_LAST));

  // state word ranges
  wire blend_factor_bad = (dword_s0[10:7] > BF_SRC_ALPHA_SATURATE) |
      (dword_s0[14:11] > BF_SRC_ALPHA_SATURATE) | (dword_s0[18:15] > BF_SRC_ALPHA_SATURATE) |
      (dword_s0[22:19] > BF_SRC_ALPHA_SATURATE);
  wire half_not_finite = (dword_s0[14:10] == 5'h1F) | (dword_s0[30:26] == 5'h1F);

  reg word_bad;

  always @(*) begin
    case (state_index)
      SW_RASTER: word_bad = (dword_s0[31:3] != 0) | (dword_s0[1:0] == 2'd3);
      SW_DEPTH: word_bad = (dword_s0[31:7] != 0);
      SW_STENCIL: word_bad = (dword_s0[31:28] != 0);
      SW_STENCIL_OPS: word_bad = (dword_s0[31:9] != 0);
      SW_BLEND: begin
        word_bad = (dword_s0[31:27] != 0) | (dword_s0[3:1] > BEQ_MAX) | (dword_s0[6:4] > BEQ_MAX) |
            blend_factor_bad;
      end
      SW_BLEND_CONST_RG, SW_BLEND_CONST_BA: word_bad = half_not_finite;
      SW_POINT_SIZE: begin
        word_bad = (dword_s0[15:0] < 16'h0100) | (dword_s0[15:0] > 16'h4000) |
            ((dword_s0[31:16] != 0) & ((dword_s0[31:16] < 16'h0100) | (dword_s0[31:16] > 16'h4000)));
      end
      SW_VP_SCALE_X, SW_VP_OFFSET_X, SW_VP_SCALE_Y, SW_VP_OFFSET_Y: begin
        word_bad = (dword_s0[30:23] == 8'hFF);
      end
      SW_RT_SIZE: word_bad = (dword_s0[15:11] != 0) | (dword_s0[31:27] != 0);
      SW_RT_FORMAT: word_bad = (dword_s0[31:3] != 0) | (dword_s0[1:0] == 2'd3);
      SW_RT_COLOR_BASE, SW_RT_DEPTH_BASE, SW_SCRATCH_COLOR_BASE, SW_SCRATCH_DEPTH_BASE: begin
        word_bad = (dword_s0[5:0] != 0);
      end
      SW_RT_COLOR_PITCH: begin
        word_bad = (dword_s0[4:0] != 0) | (dword_s0[31:16] != 0) |
            (dword_s0[15:0] < required_pitch);
      end
      default: word_bad = 1'b0;
    endcase
  end

  wire       draw_count_bad = (dword_s0[31:24] != 8'd0) | (dword_s0[23:0] == 24'd0);

  // outcome of the dword in stage b
  reg        fault_now;
  reg  [7:0] fault_code_now;
  reg        emit;
  reg  [1:0] emit_kind;
  reg  [4:0] emit_index;
  reg        packet_done;

  always @(*) begin
    fault_now      = 1'b0;
    fault_code_now = FAULT_NONE;
    emit           = 1'b0;
    emit_kind      = CTOK_STATE;
    emit_index     = state_index;
    packet_done    = 1'b0;
    case (packet)
      PACKET_HEADER: begin
        if (header_illegal) begin
          fault_now      = 1'b1;
          fault_code_now = FAULT_ILLEGAL_OPCODE;
        end else if (header_past_tail) begin
          fault_now      = 1'b1;
          fault_code_now = FAULT_PAST_TAIL;
        end else if (header_range) begin
          fault_now      = 1'b1;
          fault_code_now = FAULT_STATE_RANGE;
        end else if (is_end) begin
          emit        = 1'b1;
          emit_kind   = CTOK_END_FRAME;
          emit_index  = 5'd0;
          packet_done = 1'b1;
        end else if (is_nop) begin
          packet_done = (nop_count == 16'd0);
        end
      end
      PACKET_NOP: begin
        packet_done = (packet_left == 16'd1);
      end
      PACKET_STATE: begin
        if (word_bad) begin
          fault_now      = 1'b1;
          fault_code_now = FAULT_STATE_RANGE;
        end else begin
          emit        = 1'b1;
          packet_done = (packet_left == 16'd1);
        end
      end
      default: begin
        if (draw_count_bad) begin
          fault_now      = 1'b1;
          fault_code_now = FAULT_STATE_RANGE;
        end else begin
          emit        = 1'b1;
          emit_kind   = CTOK_DRAW;
          emit_index  = {2'd0, draw_topology};
          packet_done = 1'b1;
        end
      end
    endcase
  end

  wire token_ready;
  wire token_out_valid;
  wire stage_active = dword_valid_s0 & ~cmd_abort & ~halted;
  wire consume = stage_active & (fault_now | ~emit | token_ready);
  wire token_push = stage_active & ~fault_now & emit & token_ready;
  wire [31:0] emit_value = (emit_kind == CTOK_END_FRAME) ? 32'd0 :
      (emit_kind == CTOK_DRAW) ? {8'd0, dword_s0[23:0]} : dword_s0;

  assign stage_free = ~dword_valid_s0 | (consume & ~fault_now);

  // state reset after an abort
  // The state words return to their reset values at a fault clear. The units
  // that hold them see this as SET_STATE tokens of every word, sent ahead of
  // the first packet after the abort.
  reg [4:0] replay_index;
  wire replay_active = replay_pending & running & dword_ready;
  wire replay_push = replay_active & token_ready;
  wire [31:0] replay_value = (replay_index == SW_POINT_SIZE) ? POINT_SIZE_RESET : 32'd0;
  wire [CTOK_W-1:0] token_in = replay_push ? {replay_value, replay_index, CTOK_STATE} :
      {emit_value, emit_index, emit_kind};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_pending <= 1'b0;
      replay_index   <= 5'd0;
    end else if (cmd_abort) begin
      replay_pending <= 1'b1;
      replay_index   <= 5'd0;
    end else if (replay_push) begin
      replay_pending <= (replay_index != LAST_WORD);
      replay_index   <= (replay_index == LAST_WORD) ? 5'd0 : replay_index + 5'd1;
    end
  end

  chd_skid #(
      .WIDTH(CTOK_W)
  ) token_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (token_push | replay_push),
      .in_ready (token_ready),
      .in_data  (token_in),
      .out_valid(token_out_valid),
      .out_ready(cmd_tok_ready),
      .out_data (cmd_tok_data)
  );

  assign cmd_tok_valid = token_out_valid;

  // fault hold
  // A packet fault waits until clip and setup have finished everything ahead
  // of the packet, so faults reach the log in ring order. An abort started by
  // another fault meanwhile drops it.
  reg fault_held;
  reg [1:0] quiet_count;
  wire fault_release = fault_held & ~cmd_abort & (quiet_count == QUIET_WAIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_held  <= 1'b0;
      quiet_count <= 2'd0;
    end else begin
      if (cmd_abort || fault_release) begin
        fault_held <= 1'b0;
      end else if (consume && fault_now) begin
        fault_held <= 1'b1;
      end
      if (!fault_held || !ahead_quiet || token_out_valid) begin
        quiet_count <= 2'd0;
      end else if (quiet_count != QUIET_WAIT) begin
        quiet_count <= quiet_count + 2'd1;
      end
    end
  end

  // packet state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dword_valid_s0     <= 1'b0;
      halted             <= 1'b0;
      packet             <= PACKET_HEADER;
      packet_left        <= 16'd0;
      state_index        <= 5'd0;
      draw_topology      <= 3'd0;
      decode_head_valid  <= 1'b0;
      decode_head        <= 24'd0;
      decode_fault_valid <= 1'b0;
      decode_fault_code  <= FAULT_NONE;
      decode_fault_addr  <= 32'd0;
      decode_progress    <= 1'b0;
    end else begin
      decode_head_valid  <= consume & ~fault_now & packet_done;
      decode_fault_valid <= fault_release;
      decode_progress    <= consume | replay_push;
      if (consume) begin
        decode_head <= next_offset_s0;
      end
      if (consume && fault_now) begin
        decode_fault_code <= fault_code_now;
        decode_fault_addr <= address_s0;
      end

      if (cmd_abort) begin
        halted <= 1'b0;
      end else if (consume && fault_now) begin
        halted <= 1'b1;
      end

      if (cmd_abort || follow_head) begin
        dword_valid_s0 <= 1'b0;
        packet         <= PACKET_HEADER;
      end else begin
        if (take) begin
          dword_valid_s0 <= 1'b1;
        end else if (consume) begin
          dword_valid_s0 <= 1'b0;
        end
        if (consume) begin
          if (fault_now || packet_done) begin
            packet <= PACKET_HEADER;
          end else if (packet == PACKET_HEADER) begin
            packet        <= is_nop ? PACKET_NOP : is_state ? PACKET_STATE : PACKET_DRAW;
            packet_left   <= is_nop ? nop_count : {8'd0, state_count};
            state_index   <= state_first[4:0];
            draw_topology <= topology;
          end else begin
            packet_left <= packet_left - 16'd1;
            state_index <= state_index + 5'd1;
          end
        end
      end
    end
  end

  // render-target words kept for the pitch check
  wire [11:0] rt_width = {1'b0, rt_width_minus_one} + 12'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_width_minus_one <= 11'd0;
      rt_format          <= FMT_RGBA8;
      required_pitch     <= 16'd4;
    end else begin
      if (cmd_abort) begin
        rt_width_minus_one <= 11'd0;
      end else if (token_push && packet == PACKET_STATE && state_index == SW_RT_SIZE) begin
        rt_width_minus_one <= dword_s0[10:0];
      end
      if (cmd_abort) begin
        rt_format <= FMT_RGBA8;
      end else if (token_push && packet == PACKET_STATE && state_index == SW_RT_FORMAT) begin
        rt_format <= dword_s0[1:0];
      end
      case (rt_format)
        FMT_RGB565: required_pitch <= {3'd0, rt_width, 1'b0};
        FMT_RGBA16F: required_pitch <= {1'b0, rt_width, 3'b000};
        default: required_pitch <= {2'd0, rt_width, 2'b00};
      endcase
    end
  end

  assign decode_quiet = ~dword_valid_s0 & ~token_out_valid & ~fault_held &
      ((packet == PACKET_HEADER) | ~decode_enable | cmd_abort);

endmodule
