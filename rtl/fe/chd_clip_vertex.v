module chd_clip_vertex (
    clk,
    rst_n,
    flush,
    in_valid,
    in_room,
    in_side,
    in_x,
    in_y,
    in_z,
    in_w,
    clip_issue,
    clip_x,
    clip_y,
    clip_z,
    clip_w,
    clip_scale_x,
    clip_scale_y,
    clip_offset_x,
    clip_offset_y,
    clip_quotient,
    clip_out_x,
    clip_out_y,
    clip_out_z,
    clip_out_bad,
    out_valid,
    out_ready,
    out_side,
    out_x,
    out_y,
    out_z,
    out_outside_band,
    occupied
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter SIDE_W = 48;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // side word: [1:0] item, [3:2] token kind, [8:4] token index, [40:9] token value or w,
  // then the vertex flags
  localparam [1:0] ITEM_TOKEN = 2'd2;
  localparam SIDE_TOKEN_KIND_LSB = 2;
  localparam SIDE_INDEX_LSB = 4;
  localparam SIDE_VALUE_LSB = 9;

  // positions of the vertex arithmetic, in cycles after the input
  localparam DIVIDE_AT = FP_RECIP_LATENCY;
  localparam SCALE_AT = DIVIDE_AT + FP_MUL_LATENCY;
  localparam OFFSET_AT = SCALE_AT + FP_MUL_LATENCY;
  localparam CONVERT_AT = OFFSET_AT + FP_ADD_LATENCY;
  localparam DEPTH_AT = SCALE_AT + FP_MUL_LATENCY + FP_F2I_LATENCY;
  localparam BAND_AT = CONVERT_AT + FP_F2I_LATENCY;
  localparam DEPTH_DELAY = BAND_AT + 1 - DEPTH_AT;
  localparam LAST_AT = BAND_AT + 1;
  localparam SCREEN_W = FIX_W + 1;
  localparam DEPTH_F2I_W = DEPTH_W + 2;
  localparam [31:0] DEPTH_SCALE = 32'h4B7FFFFF;
  localparam [SCREEN_W-1:0] BAND_LOW = {2'b11, {(FIX_W - 1) {1'b0}}};
  localparam [SCREEN_W-1:0] BAND_HIGH = {2'b00, {(FIX_W - 1) {1'b1}}};

  // viewport words carried by state tokens
  localparam WORD_W = 2;
  localparam [WORD_W-1:0] WORD_SCALE_X = 2'd0;
  localparam [WORD_W-1:0] WORD_SCALE_Y = 2'd1;
  localparam [WORD_W-1:0] WORD_OFFSET_X = 2'd2;
  localparam [WORD_W-1:0] WORD_OFFSET_Y = 2'd3;

  // queue of the items in flight: side words from the input, results from
  // the last stage; it holds more than the pipeline, so the stream keeps
  // its rate while the output is ready
  localparam QUEUE_DEPTH = 64;
  localparam QUEUE_ADDR_W = 6;
  localparam RESULT_W = 2 * FIX_W + DEPTH_W + 1;
  localparam LANE_DEPTH = 32;
  localparam LANE_ADDR_W = 5;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  output wire in_room;
  input wire [SIDE_W-1:0] in_side;
  input wire [FP32_W-1:0] in_x;
  input wire [FP32_W-1:0] in_y;
  input wire [FP32_W-1:0] in_z;
  input wire [FP32_W-1:0] in_w;
  input wire clip_issue;
  input wire [FP32_W-1:0] clip_x;
  input wire [FP32_W-1:0] clip_y;
  input wire [FP32_W-1:0] clip_z;
  input wire [FP32_W-1:0] clip_w;
  input wire [FP32_W-1:0] clip_scale_x;
  input wire [FP32_W-1:0] clip_scale_y;
  input wire [FP32_W-1:0] clip_offset_x;
  input wire [FP32_W-1:0] clip_offset_y;
  output wire [FP32_W-1:0] clip_quotient;
  output wire [FIX_W-1:0] clip_out_x;
  output wire [FIX_W-1:0] clip_out_y;
  output wire [DEPTH_W-1:0] clip_out_z;
  output wire clip_out_bad;
  output wire out_valid;
  input wire out_ready;
  output wire [SIDE_W-1:0] out_side;
  output wire [FIX_W-1:0] out_x;
  output wire [FIX_W-1:0] out_y;
  output wire [DEPTH_W-1:0] out_z;
  output wire out_outside_band;
  output wire occupied;

  // the clipper has the input slot whenever it issues, and the stream
  // enters while the queue has room for it
  reg [QUEUE_ADDR_W:0] queued;

  assign in_room = ~clip_issue & (queued < QUEUE_DEPTH);

  // viewport word of a state token, carried with the token value in the x lane
  wire in_token = (in_side[1:0] == ITEM_TOKEN) & (in_side[SIDE_TOKEN_KIND_LSB+:2] == CTOK_STATE);
  wire [4:0] in_index = in_side[SIDE_INDEX_LSB+:5];
  wire in_word = in_token & ((in_index == SW_VP_SCALE_X) | (in_index == SW_VP_SCALE_Y) |
      (in_index == SW_VP_OFFSET_X) | (in_index == SW_VP_OFFSET_Y));
  wire [WORD_W-1:0] in_word_kind = (in_index == SW_VP_SCALE_X) ? WORD_SCALE_X :
      (in_index == SW_VP_SCALE_Y) ? WORD_SCALE_Y :
      (in_index == SW_VP_OFFSET_X) ? WORD_OFFSET_X : WORD_OFFSET_Y;

  // operands of the arithmetic
  wire [FP32_W-1:0] lane_x = clip_issue ? clip_x : in_token ? in_side[SIDE_VALUE_LSB+:FP32_W] : in_x;
  wire [FP32_W-1:0] lane_y = clip_issue ? clip_y : in_y;
  wire [FP32_W-1:0] lane_z = clip_issue ? clip_z : in_z;
  wire [FP32_W-1:0] lane_w = clip_issue ? clip_w : in_w;

  // item positions: stream and clipper flags with reset, operands without
  reg [LAST_AT-1:0] valid_at;
  reg [LAST_AT:1] clip_at;
  reg [OFFSET_AT:1] word_at;
  reg [WORD_W-1:0] word_kind_at[1:OFFSET_AT];
  reg [FP32_W-1:0] value_at[DIVIDE_AT+1:OFFSET_AT];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_at <= {LAST_AT{1'b0}};
      clip_at  <= {LAST_AT{1'b0}};
      word_at  <= {OFFSET_AT{1'b0}};
    end else if (flush) begin
      valid_at <= {LAST_AT{1'b0}};
      clip_at  <= {LAST_AT{1'b0}};
      word_at  <= {OFFSET_AT{1'b0}};
    end else begin
      valid_at <= {valid_at[LAST_AT-2:0], in_valid};
      clip_at  <= {clip_at[LAST_AT-1:1], clip_issue};
      word_at  <= {word_at[OFFSET_AT-1:1], in_valid & in_word};
    end
  end

  // x, y and z wait out the reciprocal in a RAM ring written every clock and
  // read DIVIDE_AT - 1 entries behind, so each comes out with its own w
  reg [LANE_ADDR_W-1:0] lane_write;
  wire [LANE_ADDR_W-1:0] lane_read = lane_write - (DIVIDE_AT - 1);
  wire [3*FP32_W-1:0] lanes_delayed;
  wire [FP32_W-1:0] x_delayed = lanes_delayed[0+:FP32_W];
  wire [FP32_W-1:0] y_delayed = lanes_delayed[FP32_W+:FP32_W];
  wire [FP32_W-1:0] z_delayed = lanes_delayed[2*FP32_W+:FP32_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_write <= {LANE_ADDR_W{1'b0}};
    end else begin
      lane_write <= lane_write + 1'b1;
    end
  end

  chd_ram_1r1w #(
      .WIDTH     (3 * FP32_W),
      .DEPTH     (LANE_DEPTH),
      .LANE_WIDTH(3 * FP32_W)
  ) lane_delay (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(lane_write),
      .wr_data({lane_z, lane_y, lane_x}),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr(lane_read),
      .rd_data(lanes_delayed)
  );

  always @(posedge clk) begin
    word_kind_at[1] <= in_word_kind;
    for (i = 2; i <= OFFSET_AT; i = i + 1) begin
      word_kind_at[i] <= word_kind_at[i-1];
    end
    value_at[DIVIDE_AT+1] <= x_delayed;
    for (i = DIVIDE_AT + 2; i <= OFFSET_AT; i = i + 1) begin
      value_at[i] <= value_at[i-1];
    end
  end

  // viewport words follow the ring order: each is taken up when its state
  // token passes the stage that reads it
  reg [FP32_W-1:0] scale_x;
  reg [FP32_W-1:0] scale_y;
  reg [FP32_W-1:0] offset_x;
  reg [FP32_W-1:0] offset_y;

  wire scale_word = word_at[SCALE_AT];
  wire offset_word = word_at[OFFSET_AT];
  wire [WORD_W-1:0] scale_kind = word_kind_at[SCALE_AT];
  wire [WORD_W-1:0] offset_kind = word_kind_at[OFFSET_AT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_x  <= {FP32_W{1'b0}};
      scale_y  <= {FP32_W{1'b0}};
      offset_x <= {FP32_W{1'b0}};
      offset_y <= {FP32_W{1'b0}};
    end else begin
      if (scale_word && scale_kind == WORD_SCALE_X) begin
        scale_x <= value_at[SCALE_AT];
      end
      if (scale_word && scale_kind == WORD_SCALE_Y) begin
        scale_y <= value_at[SCALE_AT];
      end
      if (offset_word && offset_kind == WORD_OFFSET_X) begin
        offset_x <= value_at[OFFSET_AT];
      end
      if (offset_word && offset_kind == WORD_OFFSET_Y) begin
        offset_y <= value_at[OFFSET_AT];
      end
    end
  end

  // perspective divide; the clipper's intersections use the x quotient
  wire [FP32_W-1:0] w_reciprocal;
  wire [FP32_W-1:0] x_ndc;
  wire [FP32_W-1:0] y_ndc;
  wire [FP32_W-1:0] z_ndc;

  chd_fp_recip #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) divide (
      .clk(clk),
      .en (1'b1),
      .a  (lane_w),
      .y  (w_reciprocal)
  );

  chd_fp_mul divide_x (
      .clk(clk),
      .en (1'b1),
      .a  (x_delayed),
      .b  (w_reciprocal),
      .y  (x_ndc)
  );

  chd_fp_mul divide_y (
      .clk(clk),
      .en (1'b1),
      .a  (y_delayed),
      .b  (w_reciprocal),
      .y  (y_ndc)
  );

  chd_fp_mul divide_z (
      .clk(clk),
      .en (1'b1),
      .a  (z_delayed),
      .b  (w_reciprocal),
      .y  (z_ndc)
  );

  assign clip_quotient = x_ndc;

  // viewport, from the clipper's own words for its corners
  wire [FP32_W-1:0] x_scaled;
  wire [FP32_W-1:0] y_scaled;
  wire [FP32_W-1:0] z_scaled;
  wire [FP32_W-1:0] x_screen;
  wire [FP32_W-1:0] y_screen;

  chd_fp_mul scale_x_mul (
      .clk(clk),
      .en (1'b1),
      .a  (x_ndc),
      .b  (clip_at[SCALE_AT] ? clip_scale_x : scale_x),
      .y  (x_scaled)
  );

  chd_fp_mul scale_y_mul (
      .clk(clk),
      .en (1'b1),
      .a  (y_ndc),
      .b  (clip_at[SCALE_AT] ? clip_scale_y : scale_y),
      .y  (y_scaled)
  );

  chd_fp_mul scale_z_mul (
      .clk(clk),
      .en (1'b1),
      .a  (z_ndc),
      .b  (DEPTH_SCALE),
      .y  (z_scaled)
  );

  chd_fp_add offset_x_add (
      .clk(clk),
      .en (1'b1),
      .a  (x_scaled),
      .b  (clip_at[OFFSET_AT] ? clip_offset_x : offset_x),
      .y  (x_screen)
  );

  chd_fp_add offset_y_add (
      .clk(clk),
      .en (1'b1),
      .a  (y_scaled),
      .b  (clip_at[OFFSET_AT] ? clip_offset_y : offset_y),
      .y  (y_screen)
  );

  // fixed point; one extra bit keeps -2^20 exact for the band test
  wire [   SCREEN_W-1:0] x_fixed;
  wire [   SCREEN_W-1:0] y_fixed;
  wire                   x_out_of_range;
  wire                   y_out_of_range;
  wire [DEPTH_F2I_W-1:0] z_fixed;

  chd_fp_f2i #(
      .OUT_W(SCREEN_W),
      .SCALE(FIX_FRAC)
  ) fix_x (
      .clk         (clk),
      .en          (1'b1),
      .a           (x_screen),
      .y           (x_fixed),
      .out_of_range(x_out_of_range)
  );

  chd_fp_f2i #(
      .OUT_W(SCREEN_W),
      .SCALE(FIX_FRAC)
  ) fix_y (
      .clk         (clk),
      .en          (1'b1),
      .a           (y_screen),
      .y           (y_fixed),
      .out_of_range(y_out_of_range)
  );

  // the depth range check uses the clamped value, so the flag is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  chd_fp_f2i #(
      .OUT_W(DEPTH_F2I_W),
      .SCALE(0)
  ) fix_z (
      .clk         (clk),
      .en          (1'b1),
      .a           (z_scaled),
      .y           (z_fixed),
      .out_of_range()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // depth clamp, then held until the band test
  wire z_negative = z_fixed[DEPTH_F2I_W-1];
  wire z_above = ~z_negative & (z_fixed[DEPTH_F2I_W-2:DEPTH_W] != 0);
  wire [DEPTH_W-1:0] z_clamped = z_negative ? {DEPTH_W{1'b0}} :
      z_above ? DEPTH_MAX : z_fixed[DEPTH_W-1:0];
  reg [DEPTH_W-1:0] depth_at[1:DEPTH_DELAY];
  integer d;

  always @(posedge clk) begin
    depth_at[1] <= z_clamped;
    for (d = 2; d <= DEPTH_DELAY; d = d + 1) begin
      depth_at[d] <= depth_at[d-1];
    end
  end

  // a NaN or infinite screen position drops a clipped primitive
  reg [FP_F2I_LATENCY:1] bad_at;

  always @(posedge clk) begin
    bad_at <= {bad_at[FP_F2I_LATENCY-1:1], (x_screen[30:23] == 8'hFF) | (y_screen[30:23] == 8'hFF)};
  end

  // guard band for the stream; a clipped corner on a band plane can round
  // just past the band, so it is clamped instead
  wire x_below = $signed(x_fixed) < $signed(BAND_LOW);
  wire x_beyond = $signed(x_fixed) > $signed(BAND_HIGH);
  wire y_below = $signed(y_fixed) < $signed(BAND_LOW);
  wire y_beyond = $signed(y_fixed) > $signed(BAND_HIGH);
  wire clip_last = clip_at[BAND_AT];
  reg [FIX_W-1:0] last_x;
  reg [FIX_W-1:0] last_y;
  reg last_band;
  reg last_bad;

  always @(posedge clk) begin
    last_x <= (clip_last && x_below) ? BAND_LOW[FIX_W-1:0] :
        (clip_last && x_beyond) ? BAND_HIGH[FIX_W-1:0] : x_fixed[FIX_W-1:0];
    last_y <= (clip_last && y_below) ? BAND_LOW[FIX_W-1:0] :
        (clip_last && y_beyond) ? BAND_HIGH[FIX_W-1:0] : y_fixed[FIX_W-1:0];
    last_band <= x_out_of_range | x_below | x_beyond | y_out_of_range | y_below | y_beyond;
    last_bad <= bad_at[FP_F2I_LATENCY];
  end

  assign clip_out_x   = last_x;
  assign clip_out_y   = last_y;
  assign clip_out_z   = depth_at[DEPTH_DELAY];
  assign clip_out_bad = last_bad;

  // queue pointers; the read port follows the head, so a popped entry's
  // successor is read in the same cycle
  reg [QUEUE_ADDR_W-1:0] side_tail;
  reg [QUEUE_ADDR_W-1:0] result_tail;
  reg [QUEUE_ADDR_W-1:0] head;
  reg [QUEUE_ADDR_W:0] ready_count;
  reg result_written;
  reg [RESULT_W-1:0] written_result;
  wire pop = out_valid & out_ready;
  wire result_write = valid_at[LAST_AT-1];
  wire [QUEUE_ADDR_W-1:0] head_next = head + {{(QUEUE_ADDR_W - 1) {1'b0}}, pop};
  wire [RESULT_W-1:0] last_result = {last_band, clip_out_z, last_y, last_x};
  wire [RESULT_W-1:0] read_result;

  // a result can be read from the queue two cycles after it leaves the last
  // stage; until then the head is passed on from the last stage or from the
  // copy of the result just written, so the queue adds no latency
  wire from_queue = (ready_count != 0);
  wire from_written = ~from_queue & result_written;
  wire from_last = ~from_queue & ~result_written & result_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued         <= {(QUEUE_ADDR_W + 1) {1'b0}};
      side_tail      <= {QUEUE_ADDR_W{1'b0}};
      result_tail    <= {QUEUE_ADDR_W{1'b0}};
      head           <= {QUEUE_ADDR_W{1'b0}};
      ready_count    <= {(QUEUE_ADDR_W + 1) {1'b0}};
      result_written <= 1'b0;
    end else if (flush) begin
      queued         <= {(QUEUE_ADDR_W + 1) {1'b0}};
      side_tail      <= {QUEUE_ADDR_W{1'b0}};
      result_tail    <= {QUEUE_ADDR_W{1'b0}};
      head           <= {QUEUE_ADDR_W{1'b0}};
      ready_count    <= {(QUEUE_ADDR_W + 1) {1'b0}};
      result_written <= 1'b0;
    end else begin
      queued <= queued + {{QUEUE_ADDR_W{1'b0}}, in_valid} - {{QUEUE_ADDR_W{1'b0}}, pop};
      if (in_valid) begin
        side_tail <= side_tail + 1'b1;
      end
      if (result_write) begin
        result_tail <= result_tail + 1'b1;
      end
      head <= head_next;
      ready_count <= ready_count + {{QUEUE_ADDR_W{1'b0}}, result_written & ~(pop & from_written)} -
          {{QUEUE_ADDR_W{1'b0}}, pop & from_queue};
      result_written <= result_write & ~(pop & from_last);
    end
  end

  always @(posedge clk) begin
    written_result <= last_result;
  end

  chd_ram_1r1w #(
      .WIDTH     (SIDE_W),
      .DEPTH     (QUEUE_DEPTH),
      .LANE_WIDTH(SIDE_W)
  ) side_queue (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(side_tail),
      .wr_data(in_side),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr(head_next),
      .rd_data(out_side)
  );

  chd_ram_1r1w #(
      .WIDTH     (RESULT_W),
      .DEPTH     (QUEUE_DEPTH),
      .LANE_WIDTH(RESULT_W)
  ) result_queue (
      .clk    (clk),
      .wr_en  (result_write),
      .wr_addr(result_tail),
      .wr_data(last_result),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr(head_next),
      .rd_data(read_result)
  );

  wire [RESULT_W-1:0] head_result = from_queue ? read_result :
      from_written ? written_result : last_result;

  assign out_valid = from_queue | from_written | from_last;
  assign out_x = head_result[0+:FIX_W];
  assign out_y = head_result[FIX_W+:FIX_W];
  assign out_z = head_result[2*FIX_W+:DEPTH_W];
  assign out_outside_band = head_result[2*FIX_W+DEPTH_W];
  assign occupied = (queued != 0);

endmodule
