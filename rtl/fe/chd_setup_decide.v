module chd_setup_decide (
    clk,
    rst_n,
    fe_abort,
    reg_pass_base0,
    reg_pass_base1,
    reg_bin_win_base,
    reg_bin_win_limit,
    token_advance,
    next_box,
    token_valid,
    token_kind,
    token_no_cull,
    token_zero,
    token_negative,
    token_box,
    token_edges,
    token_state_index,
    token_state_value,
    token_consume,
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
    record_valid,
    record_ready,
    record_kind,
    record_buffer,
    record_id,
    record_state_new,
    record_state_index,
    record_state,
    decide_fault_valid,
    decide_fault_pass,
    decide_fault_addr,
    decide_buffer_pass,
    decide_current_pass,
    setup_count_prims,
    setup_count_zero_area,
    setup_count_face,
    setup_count_off_target,
    setup_count_passes,
    decide_quiet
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
  localparam RT_WORDS = 10;
  localparam RT_W = RT_WORDS * 32;
  localparam DRAW_STATE_W = SR_USED_W + 64;
  localparam STATE_COUNT_W = STATE_INDEX_W + 1;
  localparam [STATE_COUNT_W-1:0] STATE_FULL = STATE_RECORDS;
  localparam [PRIM_COUNT_W-1:0] PRIMS_FULL = PASS_PRIMS[PRIM_COUNT_W-1:0];
  localparam [32:0] REGION_BYTES = {1'b0, PASS_REGION_BYTES[31:0]};

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  input wire [AXI_ADDR_W-1:0] reg_pass_base0;
  input wire [AXI_ADDR_W-1:0] reg_pass_base1;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_base;
  input wire [AXI_ADDR_W-1:0] reg_bin_win_limit;

  // token one stage back, moving up on token_advance
  input wire token_advance;
  input wire [BOX_W-1:0] next_box;

  // token in the last front stage
  input wire token_valid;
  input wire [1:0] token_kind;
  input wire token_no_cull;
  input wire token_zero;
  input wire token_negative;
  input wire [BOX_W-1:0] token_box;
  input wire [3*EDGE_W-1:0] token_edges;
  input wire [4:0] token_state_index;
  input wire [31:0] token_state_value;
  output wire token_consume;

  output wire setup_grant_valid;
  input wire bin_grant_ready;
  input wire bin_grant_buffer;

  output wire btok_valid;
  input wire btok_ready;
  output wire btok_kind;
  output wire btok_buffer;
  output wire [PRIM_ID_W-1:0] btok_id;
  output wire [BOX_W-1:0] btok_box;
  output wire [21:0] btok_rt_max;
  output wire [3*EDGE_W-1:0] btok_edges;
  output wire [7:0] btok_number;
  output wire btok_first;
  output wire btok_last;
  output wire [PRIM_COUNT_W-1:0] btok_prims;
  output wire [AXI_ADDR_W-1:0] btok_base;
  output wire [RT_W-1:0] btok_rt;

  output wire record_valid;
  input wire record_ready;
  output wire record_kind;
  output wire record_buffer;
  output wire [PRIM_ID_W-1:0] record_id;
  output wire record_state_new;
  output wire [STATE_INDEX_W-1:0] record_state_index;
  output wire [DRAW_STATE_W-1:0] record_state;

  output wire decide_fault_valid;
  output wire [7:0] decide_fault_pass;
  output wire [AXI_ADDR_W-1:0] decide_fault_addr;
  output wire [15:0] decide_buffer_pass;
  output wire [7:0] decide_current_pass;

  output reg setup_count_prims;
  output reg setup_count_zero_area;
  output reg setup_count_face;
  output reg setup_count_off_target;
  output reg setup_count_passes;
  output wire decide_quiet;

  // draw state
  reg [2:0] raster;
  reg [DRAW_STATE_W-1:0] draw_state;
  reg [RT_W-1:0] rt_current;
  reg [RT_W-1:0] rt_frame;
  reg rt_latched;
  reg state_dirty;
  reg off_target;

  // pass control
  reg pass_open;
  reg pass_buffer;
  reg pass_first;
  reg frame_first;
  reg faulted;
  reg [7:0] pass_number;
  reg [7:0] pass_counter;
  reg [7:0] buffer_pass[0:1];
  reg [PRIM_COUNT_W-1:0] pass_count;
  reg [STATE_COUNT_W-1:0] state_count;
  reg state_written;
  reg sent_bin;
  reg sent_record;

  // region checks, kept ready for the grant
  reg [1:0] region_ok;
  reg [AXI_ADDR_W-1:0] region_fail_addr[0:1];

  wire [AXI_ADDR_W-1:0] pass_base[0:1];
  assign pass_base[0] = reg_pass_base0;
  assign pass_base[1] = reg_pass_base1;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_region
      wire [32:0] region_end = {1'b0, pass_base[b]} + REGION_BYTES;
      wire below = pass_base[b] < reg_bin_win_base;
      wire above = region_end > {1'b0, reg_bin_win_limit};
      wire start_above = pass_base[b] >= reg_bin_win_limit;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          region_ok[b] <= 1'b0;
          region_fail_addr[b] <= {AXI_ADDR_W{1'b0}};
        end else begin
          region_ok[b] <= ~below & ~above;
          region_fail_addr[b] <= (below | start_above) ? pass_base[b] : reg_bin_win_limit;
        end
      end
    end
  endgenerate

  // triangle decisions
  wire is_tri = token_kind == STOK_TRI;
  wire is_state = token_kind == STOK_STATE;
  wire is_end_frame = token_kind == STOK_END_FRAME;
  wire is_draw = token_kind == STOK_DRAW;

  wire [1:0] cull_mode = raster[1:0];
  wire front_facing = token_negative ? raster[2] : ~raster[2];
  wire face_culled = ~token_no_cull &
      (((cull_mode == CULL_FRONT) & front_facing) | ((cull_mode == CULL_BACK) & ~front_facing));

  wire reject_zero = is_tri & token_zero;
  wire reject_face = is_tri & ~token_zero & face_culled;
  wire reject_off = is_tri & ~token_zero & ~face_culled & off_target;
  wire accept = is_tri & ~token_zero & ~face_culled & ~off_target;

  wire state_needed = ~state_written | state_dirty;
  wire pass_full = (pass_count == PRIMS_FULL) | (state_needed & (state_count == STATE_FULL));

  // actions
  wire active = token_valid & ~faulted & ~fe_abort;
  wire want_pass = active & (accept | is_end_frame) & ~pass_open;
  wire do_flush = active & pass_open & ((accept & pass_full) | is_end_frame);
  wire do_emit = active & pass_open & accept & ~pass_full;
  wire do_send = do_flush | do_emit;

  wire bin_fire = btok_valid & btok_ready;
  wire record_fire = record_valid & record_ready;
  wire bin_done = sent_bin | bin_fire;
  wire record_done = sent_record | record_fire;
  wire send_done = do_send & bin_done & record_done;

  wire grant = setup_grant_valid & bin_grant_ready;
  wire simple = active & (is_state | is_draw | (is_tri & ~accept));

  assign setup_grant_valid = want_pass;
  assign token_consume = simple | (do_emit & send_done) | (do_flush & is_end_frame & send_done) |
      (token_valid & fe_abort);

  // bin token
  assign btok_valid = do_send & ~sent_bin;
  assign btok_kind = do_flush ? BTOK_FLUSH : BTOK_PRIM;
  assign btok_buffer = pass_buffer;
  assign btok_id = pass_count[PRIM_ID_W-1:0];
  assign btok_box = token_box;
  assign btok_rt_max = {rt_frame[26:16], rt_frame[10:0]};
  assign btok_edges = token_edges;
  assign btok_number = pass_number;
  assign btok_first = pass_first;
  assign btok_last = is_end_frame;
  assign btok_prims = pass_count;
  assign btok_base = pass_base[pass_buffer];
  assign btok_rt = rt_latched ? rt_frame : rt_current;

  // record stream
  wire [STATE_INDEX_W-1:0] state_index_now = state_count[STATE_INDEX_W-1:0] - {
    {(STATE_INDEX_W - 1) {1'b0}}, ~state_needed
  };

  assign record_valid = do_send & ~sent_record;
  assign record_kind = do_flush;
  assign record_buffer = pass_buffer;
  assign record_id = pass_count[PRIM_ID_W-1:0];
  assign record_state_new = state_needed;
  assign record_state_index = state_index_now;
  assign record_state = draw_state;

  // faults
  wire window_fault = grant & ~region_ok[bin_grant_buffer];

  assign decide_fault_valid  = window_fault;
  assign decide_fault_pass   = pass_counter;
  assign decide_fault_addr   = region_fail_addr[bin_grant_buffer];
  assign decide_buffer_pass  = {buffer_pass[1], buffer_pass[0]};
  assign decide_current_pass = pass_open ? pass_number : pass_counter;

  // draw state and the render target of the frame
  wire state_consume = token_consume & ~fe_abort & is_state;
  wire latch_rt = active & (is_draw | is_end_frame) & ~rt_latched;
  wire frame_ends = do_flush & is_end_frame & send_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raster <= 3'd0;
      draw_state <= {DRAW_STATE_W{1'b0}};
      rt_frame <= {RT_W{1'b0}};
      rt_latched <= 1'b0;
      state_dirty <= 1'b0;
    end else begin
      if (state_consume) begin
        case (token_state_index)
          SW_RASTER: raster <= token_state_value[2:0];
          SW_DEPTH: draw_state[0+:7] <= token_state_value[6:0];
          SW_STENCIL: draw_state[7+:28] <= token_state_value[27:0];
          SW_STENCIL_OPS: draw_state[35+:9] <= token_state_value[8:0];
          SW_BLEND: draw_state[44+:27] <= token_state_value[26:0];
          SW_BLEND_CONST_RG: draw_state[SR_USED_W+:32] <= token_state_value;
          SW_BLEND_CONST_BA: draw_state[SR_USED_W+32+:32] <= token_state_value;
          default: ;
        endcase
      end

      if (state_consume && token_state_index >= SW_DEPTH && token_state_index <= SW_BLEND_CONST_BA)
      begin
        state_dirty <= 1'b1;
      end else if (do_emit && send_done && state_needed) begin
        state_dirty <= 1'b0;
      end

      if (fe_abort) begin
        rt_latched <= 1'b0;
      end else if (latch_rt) begin
        rt_frame   <= rt_current;
        rt_latched <= 1'b1;
      end else if (frame_ends) begin
        rt_latched <= 1'b0;
      end
    end
  end

  // render-target test, a stage early
  function misses_target;
    input [BOX_W-1:0] box;
    input [10:0] width;
    input [10:0] height;
    reg signed [PIXEL_W-1:0] x0;
    reg signed [PIXEL_W-1:0] y0;
    reg signed [PIXEL_W-1:0] width_max;
    reg signed [PIXEL_W-1:0] height_max;
    begin
      x0 = box[0*PIXEL_W+:PIXEL_W];
      y0 = box[1*PIXEL_W+:PIXEL_W];
      width_max = {2'b00, width};
      height_max = {2'b00, height};
      misses_target = box[3*PIXEL_W-1] | box[4*PIXEL_W-1] | (x0 > width_max) | (y0 > height_max);
    end
  endfunction

  // the box test is registered as the token enters the last stage, to keep
  // the compare off the grant output. A draw in the last stage can latch a new
  // render target on that same clock, and the test must then use rt_current.
  wire next_off_frame = misses_target(next_box, rt_frame[10:0], rt_frame[26:16]);
  wire next_off_current = misses_target(next_box, rt_current[10:0], rt_current[26:16]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_target <= 1'b0;
    end else if (token_advance) begin
      off_target <= latch_rt ? next_off_current : next_off_frame;
    end
  end

  // render-target words, held until the frame latches them
  genvar word;
  generate
    for (word = 0; word < RT_WORDS; word = word + 1) begin : g_rt_word
      localparam [4:0] INDEX = SW_RT_SIZE + word;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rt_current[word*32+:32] <= 32'd0;
        end else if (state_consume && token_state_index == INDEX) begin
          rt_current[word*32+:32] <= token_state_value;
        end
      end
    end
  endgenerate

  // passes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open <= 1'b0;
      pass_buffer <= 1'b0;
      pass_first <= 1'b0;
      frame_first <= 1'b1;
      faulted <= 1'b0;
      pass_number <= 8'd0;
      pass_counter <= 8'd0;
      buffer_pass[0] <= 8'd0;
      buffer_pass[1] <= 8'd0;
      pass_count <= {PRIM_COUNT_W{1'b0}};
      state_count <= {STATE_COUNT_W{1'b0}};
      state_written <= 1'b0;
      sent_bin <= 1'b0;
      sent_record <= 1'b0;
    end else if (fe_abort) begin
      pass_open <= 1'b0;
      frame_first <= 1'b1;
      faulted <= 1'b0;
      pass_counter <= 8'd0;
      sent_bin <= 1'b0;
      sent_record <= 1'b0;
    end else begin
      if (grant) begin
        if (region_ok[bin_grant_buffer]) begin
          pass_open <= 1'b1;
          pass_buffer <= bin_grant_buffer;
          pass_first <= frame_first;
          frame_first <= 1'b0;
          pass_number <= pass_counter;
          buffer_pass[bin_grant_buffer] <= pass_counter;
          pass_count <= {PRIM_COUNT_W{1'b0}};
          state_count <= {STATE_COUNT_W{1'b0}};
          state_written <= 1'b0;
        end else begin
          faulted <= 1'b1;
        end
        pass_counter <= pass_counter + 1'b1;
      end

      if (send_done) begin
        sent_bin <= 1'b0;
        sent_record <= 1'b0;
      end else begin
        sent_bin <= sent_bin | bin_fire;
        sent_record <= sent_record | record_fire;
      end

      if (do_flush && send_done) begin
        pass_open <= 1'b0;
        if (is_end_frame) begin
          frame_first <= 1'b1;
        end
      end

      if (do_emit && send_done) begin
        pass_count <= pass_count + 1'b1;
        if (state_needed) begin
          state_count   <= state_count + 1'b1;
          state_written <= 1'b1;
        end
      end
    end
  end

  // counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_count_prims <= 1'b0;
      setup_count_zero_area <= 1'b0;
      setup_count_face <= 1'b0;
      setup_count_off_target <= 1'b0;
      setup_count_passes <= 1'b0;
    end else begin
      setup_count_prims <= do_emit & send_done;
      setup_count_zero_area <= active & reject_zero;
      setup_count_face <= active & reject_face;
      setup_count_off_target <= active & reject_off;
      setup_count_passes <= do_flush & send_done;
    end
  end

  assign decide_quiet = ~sent_bin & ~sent_record;

endmodule
