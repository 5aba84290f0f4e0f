module chd_wb_check (
    clk,
    rst_n,
    fe_abort,
    fe_rt_win_base,
    fe_rt_win_limit,
    check_valid,
    check_ready,
    check_set,
    check_slot,
    check_pass,
    check_x,
    check_y,
    check_first,
    check_last,
    check_depth_store,
    check_width_m1,
    check_height_m1,
    check_format,
    check_pitch,
    check_color_base,
    check_depth_base,
    check_scratch_color,
    check_scratch_depth,
    check_done_valid,
    check_done_set,
    check_done_slot,
    check_done_ok,
    check_done_addr,
    check_fault_valid,
    check_fault_pass,
    check_fault_addr,
    check_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SURFACES = 4;
  localparam WIDE_W = 34;
  localparam [11:0] TILE_EDGE = TILE_SIZE[11:0];
  localparam PIPE = 6;
  localparam [2:0] SAMPLE_LOG2 = (SAMPLES > 1) ? 3'd2 : 3'd0;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_ISSUE = 3'd1;
  localparam [2:0] STATE_WAIT = 3'd2;
  localparam [2:0] STATE_WALK = 3'd3;
  localparam [2:0] STATE_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire [31:0] fe_rt_win_base;
  input wire [31:0] fe_rt_win_limit;

  input wire check_valid;
  output wire check_ready;
  input wire check_set;
  input wire check_slot;
  input wire [7:0] check_pass;
  input wire [TILE_COORD_W-1:0] check_x;
  input wire [TILE_COORD_W-1:0] check_y;
  input wire check_first;
  input wire check_last;
  input wire check_depth_store;
  input wire [10:0] check_width_m1;
  input wire [10:0] check_height_m1;
  input wire [1:0] check_format;
  input wire [15:0] check_pitch;
  input wire [31:0] check_color_base;
  input wire [31:0] check_depth_base;
  input wire [31:0] check_scratch_color;
  input wire [31:0] check_scratch_depth;

  output reg check_done_valid;
  output reg check_done_set;
  output reg check_done_slot;
  output reg check_done_ok;
  output reg [SURFACES*32-1:0] check_done_addr;
  output reg check_fault_valid;
  output reg [7:0] check_fault_pass;
  output reg [31:0] check_fault_addr;
  output wire check_quiet;

  // tile under check
  reg [2:0] state;
  reg [1:0] surface;
  reg set_q;
  reg slot_q;
  reg [7:0] pass_q;
  reg [TILE_COORD_W-1:0] x_q;
  reg [TILE_COORD_W-1:0] y_q;
  reg first_q;
  reg last_q;
  reg depth_store_q;
  reg [10:0] width_m1_q;
  reg [10:0] height_m1_q;
  reg [1:0] format_q;
  reg [15:0] pitch_q;
  reg [31:0] color_base_q;
  reg [31:0] depth_base_q;
  reg [31:0] scratch_color_q;
  reg [31:0] scratch_depth_q;

  assign check_ready = (state == STATE_IDLE);

  // clipped tile extent
  wire [11:0] x0 = {1'b0, x_q, {TILE_SHIFT{1'b0}}};
  wire [11:0] y0 = {1'b0, y_q, {TILE_SHIFT{1'b0}}};
  wire [11:0] x_room = {1'b0, width_m1_q} + 12'd1 - x0;
  wire [11:0] y_room = {1'b0, height_m1_q} + 12'd1 - y0;
  wire [TILE_SHIFT:0] columns = (x_room >= TILE_EDGE) ? TILE_SIZE[TILE_SHIFT:0] : x_room[TILE_SHIFT:0];
  wire [TILE_SHIFT:0] rows = (y_room >= TILE_EDGE) ? TILE_SIZE[TILE_SHIFT:0] : y_room[TILE_SHIFT:0];
  wire [11:0] padded = ({1'b0, width_m1_q} | 12'h00F) + 12'd1;
  wire [2:0] format_log2 = (format_q == FMT_RGBA8) ? 3'd2 : (format_q == FMT_RGB565) ? 3'd1 : 3'd3;
  wire [16:0] color_samples_pitch = {5'd0, padded} << (SAMPLE_LOG2 + format_log2);
  wire [16:0] depth_samples_pitch = {5'd0, padded} << (SAMPLE_LOG2 + 3'd2);

  // the surface being issued: scratch colour load, scratch depth load,
  // colour or scratch colour store, depth store
  reg present;
  reg [31:0] base;
  reg [16:0] pitch;
  reg [2:0] element_log2;

  always @(*) begin
    case (surface)
      2'd0: begin
        present = ~first_q;
        base = scratch_color_q;
        pitch = color_samples_pitch;
        element_log2 = SAMPLE_LOG2 + format_log2;
      end
      2'd1: begin
        present = ~first_q;
        base = scratch_depth_q;
        pitch = depth_samples_pitch;
        element_log2 = SAMPLE_LOG2 + 3'd2;
      end
      2'd2: begin
        present = 1'b1;
        base = last_q ? color_base_q : scratch_color_q;
        pitch = last_q ? {1'b0, pitch_q} : color_samples_pitch;
        element_log2 = last_q ? format_log2 : SAMPLE_LOG2 + format_log2;
      end
      default: begin
        present = ~last_q | depth_store_q;
        base = last_q ? depth_base_q : scratch_depth_q;
        pitch = depth_samples_pitch;
        element_log2 = SAMPLE_LOG2 + 3'd2;
      end
    endcase
  end

  // address pipeline, one surface per cycle
  reg [PIPE-1:0] pipe_valid;
  reg [1:0] pipe_surface[0:PIPE-1];
  reg pipe_present[0:PIPE-1];
  reg [16:0] pipe_pitch[0:PIPE-1];
  reg [31:0] base_a;
  reg [23:0] y_pitch_a;
  reg [21:0] rows_pitch_a;
  reg [16:0] x_bytes_a;
  reg [10:0] row_bytes_a;
  reg [29:0] offset_b;
  reg [31:0] base_b;
  reg [21:0] rows_pitch_b;
  reg [10:0] row_bytes_b;
  reg [WIDE_W-1:0] start_c;
  reg [21:0] rows_pitch_c;
  reg [10:0] row_bytes_c;
  reg [WIDE_W-1:0] start_d;
  reg [WIDE_W-1:0] end_d;
  reg [WIDE_W-1:0] last_start_d;
  reg [10:0] row_bytes_d;
  reg [WIDE_W-1:0] start_e;
  reg [WIDE_W-1:0] end_e;
  reg [WIDE_W-1:0] last_end_e;
  reg fail_first_f;
  reg fail_f;
  reg [WIDE_W-1:0] start_f;
  reg [WIDE_W-1:0] end_f;
  wire issue = (state == STATE_ISSUE);

  // The window registers are written only while the block is idle, so they
  // are taken through a register to keep the port off the compare.
  reg [31:0] win_base_q;
  reg [31:0] win_limit_q;

  always @(posedge clk) begin
    win_base_q  <= fe_rt_win_base;
    win_limit_q <= fe_rt_win_limit;
  end

  wire [WIDE_W-1:0] window_base = {2'b00, win_base_q};
  wire [WIDE_W-1:0] window_limit = {2'b00, win_limit_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {PIPE{1'b0}};
    end else begin
      pipe_valid <= {pipe_valid[PIPE-2:0], issue};
    end
  end

  always @(posedge clk) begin : pipe_shift
    integer i;
    pipe_surface[0] <= surface;
    pipe_present[0] <= present;
    pipe_pitch[0]   <= pitch;
    for (i = 1; i < PIPE; i = i + 1) begin
      pipe_surface[i] <= pipe_surface[i-1];
      pipe_present[i] <= pipe_present[i-1];
      pipe_pitch[i]   <= pipe_pitch[i-1];
    end
    base_a <= base;
    y_pitch_a <= {{(24 - TILE_COORD_W) {1'b0}}, y_q} * {7'd0, pitch};
    rows_pitch_a <= {{(22 - TILE_SHIFT - 1) {1'b0}}, rows - 1'b1} * {5'd0, pitch};
    x_bytes_a <= {5'd0, x0} << element_log2;
    row_bytes_a <= {{(11 - TILE_SHIFT - 1) {1'b0}}, columns} << element_log2;
    offset_b <= ({6'd0, y_pitch_a} << TILE_SHIFT) + {13'd0, x_bytes_a};
    base_b <= base_a;
    rows_pitch_b <= rows_pitch_a;
    row_bytes_b <= row_bytes_a;
    start_c <= {2'b00, base_b} + {4'd0, offset_b};
    rows_pitch_c <= rows_pitch_b;
    row_bytes_c <= row_bytes_b;
    start_d <= start_c;
    end_d <= start_c + {23'd0, row_bytes_c};
    last_start_d <= start_c + {12'd0, rows_pitch_c};
    row_bytes_d <= row_bytes_c;
    start_e <= start_d;
    end_e <= end_d;
    last_end_e <= last_start_d + {23'd0, row_bytes_d};
    fail_first_f <= (start_e < window_base) | (end_e > window_limit);
    fail_f <= (start_e < window_base) | (end_e > window_limit) | (last_end_e > window_limit);
    start_f <= start_e;
    end_f <= end_e;
  end

  // results per surface
  reg [SURFACES-1:0] result_fail;
  reg [SURFACES-1:0] result_first;
  reg [WIDE_W-1:0] result_start[0:SURFACES-1];
  reg [WIDE_W-1:0] result_end[0:SURFACES-1];
  reg [16:0] result_pitch[0:SURFACES-1];
  wire result_valid = pipe_valid[PIPE-1];
  wire [1:0] result_surface = pipe_surface[PIPE-1];

  always @(posedge clk) begin
    if (result_valid) begin
      result_fail[result_surface]  <= fail_f & pipe_present[PIPE-1];
      result_first[result_surface] <= fail_first_f;
      result_start[result_surface] <= start_f;
      result_end[result_surface]   <= end_f;
      result_pitch[result_surface] <= pipe_pitch[PIPE-1];
    end
  end

  // first failing surface in order
  reg any_fail;
  reg [1:0] fail_surface;

  always @(*) begin : fail_search
    integer i;
    any_fail = 1'b0;
    fail_surface = 2'd0;
    for (i = SURFACES - 1; i >= 0; i = i - 1) begin
      if (result_fail[i]) begin
        any_fail = 1'b1;
        fail_surface = i[1:0];
      end
    end
  end

  // the first failing row of a surface whose first row passes
  reg [WIDE_W-1:0] walk_start;
  reg [WIDE_W-1:0] walk_end;
  reg [16:0] walk_pitch;
  reg found;
  reg [31:0] fault_address;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      surface <= 2'd0;
      check_done_valid <= 1'b0;
      check_fault_valid <= 1'b0;
      found <= 1'b0;
    end else begin
      check_done_valid  <= 1'b0;
      check_fault_valid <= 1'b0;
      case (state)
        STATE_IDLE: begin
          if (check_valid) begin
            state   <= STATE_ISSUE;
            surface <= 2'd0;
          end
        end
        STATE_ISSUE: begin
          surface <= surface + 2'd1;
          if (surface == 2'd3) begin
            state <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (result_valid && result_surface == 2'd3) begin
            state <= STATE_DONE;
          end
        end
        STATE_WALK: begin
          if (walk_end > window_limit) begin
            found <= 1'b1;
            state <= STATE_DONE;
          end
        end
        default: begin
          if (any_fail && !result_first[fail_surface] && !found) begin
            state <= STATE_WALK;
          end else begin
            state <= STATE_IDLE;
            found <= 1'b0;
            check_done_valid <= 1'b1;
            check_fault_valid <= any_fail & ~fe_abort;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin : check_capture
    integer i;
    if (state == STATE_IDLE && check_valid) begin
      set_q <= check_set;
      slot_q <= check_slot;
      pass_q <= check_pass;
      x_q <= check_x;
      y_q <= check_y;
      first_q <= check_first;
      last_q <= check_last;
      depth_store_q <= check_depth_store;
      width_m1_q <= check_width_m1;
      height_m1_q <= check_height_m1;
      format_q <= check_format;
      pitch_q <= check_pitch;
      color_base_q <= check_color_base;
      depth_base_q <= check_depth_base;
      scratch_color_q <= check_scratch_color;
      scratch_depth_q <= check_scratch_depth;
    end
    if (state == STATE_DONE && any_fail && !result_first[fail_surface] && !found) begin
      walk_start <= result_start[fail_surface] + {17'd0, result_pitch[fail_surface]};
      walk_end   <= result_end[fail_surface] + {17'd0, result_pitch[fail_surface]};
      walk_pitch <= result_pitch[fail_surface];
    end else if (state == STATE_WALK) begin
      if (walk_end > window_limit) begin
        fault_address <= walk_start[31:0];
      end else begin
        walk_start <= walk_start + {17'd0, walk_pitch};
        walk_end   <= walk_end + {17'd0, walk_pitch};
      end
    end
    if (state == STATE_DONE && any_fail && result_first[fail_surface]) begin
      fault_address <= result_start[fail_surface][31:0];
    end
    if (state == STATE_DONE) begin
      check_done_set  <= set_q;
      check_done_slot <= slot_q;
      check_done_ok   <= ~any_fail;
      for (i = 0; i < SURFACES; i = i + 1) begin
        check_done_addr[32*i+:32] <= result_start[i][31:0];
      end
      check_fault_pass <= pass_q;
    end
  end

  always @(*) begin
    check_fault_addr = fault_address;
  end

  assign check_quiet = (state == STATE_IDLE) & ~|pipe_valid;

endmodule
