module chd_setup_record (
    clk,
    rst_n,
    fe_abort,
    reg_pass_base0,
    reg_pass_base1,
    in_valid,
    in_ready,
    in_kind,
    in_buffer,
    in_id,
    in_state_new,
    in_state_index,
    in_state,
    in_area,
    in_dzx,
    in_dzy,
    in_xy,
    in_z0,
    in_source,
    beat_valid,
    beat_ready,
    beat_marker,
    beat_buffer,
    beat_addr,
    beat_data,
    record_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AREA_W = 2 * (FIX_W + 1) + 1;
  localparam DZN_W = (DEPTH_W + 1) + (FIX_W + 1) + 1;
  localparam XY_W = 6 * FIX_W;
  localparam SOURCE_W = 256;
  localparam DRAW_STATE_W = SR_USED_W + 64;
  localparam LATENCY = FP_I2F_LATENCY + FP_RECIP_LATENCY + FP_MUL_LATENCY;
  localparam SLOT_W = $clog2(LATENCY + 1);
  localparam SLOTS = 1 << SLOT_W;
  localparam SLOPE_DEPTH = 32;
  localparam SLOPE_ADDR_W = 5;
  localparam PAYLOAD_W = 1 + 1 + 1 + STATE_INDEX_W + DRAW_STATE_W + 3 * AXI_ADDR_W + XY_W +
      DEPTH_W + SOURCE_W;
  localparam [AXI_ADDR_W-1:0] STATE_OFFSET = PASS_STATE_OFFSET;
  localparam [AXI_ADDR_W-1:0] HALF_RECORD = RECORD_BYTES / 2;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire [AXI_ADDR_W-1:0] reg_pass_base0;
  input wire [AXI_ADDR_W-1:0] reg_pass_base1;

  input wire in_valid;
  output wire in_ready;
  input wire in_kind;
  input wire in_buffer;
  input wire [PRIM_ID_W-1:0] in_id;
  input wire in_state_new;
  input wire [STATE_INDEX_W-1:0] in_state_index;
  input wire [DRAW_STATE_W-1:0] in_state;
  input wire [AREA_W-1:0] in_area;
  input wire [DZN_W-1:0] in_dzx;
  input wire [DZN_W-1:0] in_dzy;
  input wire [XY_W-1:0] in_xy;
  input wire [DEPTH_W-1:0] in_z0;
  input wire [SOURCE_W-1:0] in_source;

  output wire beat_valid;
  input wire beat_ready;
  output wire beat_marker;
  output wire beat_buffer;
  output wire [AXI_ADDR_W-1:0] beat_addr;
  output wire [AXI_DATA_W-1:0] beat_data;
  output wire record_quiet;

  // the pipeline holds a fixed number of slots and moves as one
  reg [LATENCY-1:0] slot_valid;
  wire last_valid = slot_valid[LATENCY-1];
  wire last_done;
  wire advance = ~last_valid | last_done;
  wire push = in_valid & in_ready;

  assign in_ready = advance & ~fe_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {LATENCY{1'b0}};
    end else if (fe_abort) begin
      slot_valid <= {LATENCY{1'b0}};
    end else if (advance) begin
      slot_valid <= {slot_valid[LATENCY-2:0], push};
    end
  end

  // reciprocal area
  wire [FP32_W-1:0] area_float;
  wire [FP32_W-1:0] rarea_float;

  chd_fp_i2f #(
      .IN_W(AREA_W)
  ) u_area_float (
      .clk  (clk),
      .en   (advance),
      .value(in_area),
      .y    (area_float)
  );

  chd_fp_recip #(
      .TILE_SIZE      (TILE_SIZE),
      .PASS_PRIMS     (PASS_PRIMS),
      .SAMPLES        (SAMPLES),
      .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
  ) u_rarea (
      .clk(clk),
      .en (advance),
      .a  (area_float),
      .y  (rarea_float)
  );

  // depth slope numerators wait for the reciprocal
  wire [FP32_W-1:0] dzx_float;
  wire [FP32_W-1:0] dzy_float;

  chd_fp_i2f #(
      .IN_W(DZN_W)
  ) u_dzx_float (
      .clk  (clk),
      .en   (advance),
      .value(in_dzx),
      .y    (dzx_float)
  );

  chd_fp_i2f #(
      .IN_W(DZN_W)
  ) u_dzy_float (
      .clk  (clk),
      .en   (advance),
      .value(in_dzy),
      .y    (dzy_float)
  );

  // The numerators wait out the reciprocal in a RAM ring written at every
  // advance and read FP_RECIP_LATENCY - 1 entries behind, so the read
  // register moves with the pipeline.
  reg [SLOPE_ADDR_W-1:0] slope_write;
  wire [SLOPE_ADDR_W-1:0] slope_read = slope_write - (FP_RECIP_LATENCY - 1);
  wire [2*FP32_W-1:0] slope_delayed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_write <= {SLOPE_ADDR_W{1'b0}};
    end else if (advance) begin
      slope_write <= slope_write + 1'b1;
    end
  end

  chd_ram_1r1w #(
      .WIDTH     (2 * FP32_W),
      .DEPTH     (SLOPE_DEPTH),
      .LANE_WIDTH(2 * FP32_W)
  ) u_slope_delay (
      .clk    (clk),
      .wr_en  (advance),
      .wr_addr(slope_write),
      .wr_data({dzy_float, dzx_float}),
      .wr_mask(1'b1),
      .rd_en  (advance),
      .rd_addr(slope_read),
      .rd_data(slope_delayed)
  );

  reg [FP32_W-1:0] rarea_delay[0:FP_MUL_LATENCY-1];
  integer i;

  always @(posedge clk) begin
    if (advance) begin
      rarea_delay[0] <= rarea_float;
      for (i = 1; i < FP_MUL_LATENCY; i = i + 1) begin
        rarea_delay[i] <= rarea_delay[i-1];
      end
    end
  end

  wire [FP32_W-1:0] dzdx_float;
  wire [FP32_W-1:0] dzdy_float;

  chd_fp_mul u_dzdx (
      .clk(clk),
      .en (advance),
      .a  (slope_delayed[0+:FP32_W]),
      .b  (rarea_float),
      .y  (dzdx_float)
  );

  chd_fp_mul u_dzdy (
      .clk(clk),
      .en (advance),
      .a  (slope_delayed[FP32_W+:FP32_W]),
      .b  (rarea_float),
      .y  (dzdy_float)
  );

  // payload ring, written on entry and read as the slot reaches the end
  reg [SLOT_W-1:0] write_slot;
  reg [SLOT_W-1:0] read_slot;
  wire read_payload = advance & slot_valid[LATENCY-2];

  wire [AXI_ADDR_W-1:0] base = in_buffer ? reg_pass_base1 : reg_pass_base0;
  wire [AXI_ADDR_W-1:0] record_offset = {{(AXI_ADDR_W - PRIM_ID_W - 6) {1'b0}}, in_id, 6'd0};
  wire [AXI_ADDR_W-1:0] state_offset = STATE_OFFSET + {{(AXI_ADDR_W - STATE_INDEX_W - 5) {1'b0}},
      in_state_index, 5'd0};
  wire [AXI_ADDR_W-1:0] record_addr = base + record_offset;
  wire [AXI_ADDR_W-1:0] source_addr = base + (record_offset | HALF_RECORD);
  wire [AXI_ADDR_W-1:0] state_addr = base + state_offset;

  wire [PAYLOAD_W-1:0] payload_in = {
    in_kind,
    in_buffer,
    in_state_new,
    in_state_index,
    in_state,
    state_addr,
    source_addr,
    record_addr,
    in_xy,
    in_z0,
    in_source
  };
  wire [PAYLOAD_W-1:0] payload_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot <= {SLOT_W{1'b0}};
      read_slot  <= {SLOT_W{1'b0}};
    end else if (fe_abort) begin
      write_slot <= {SLOT_W{1'b0}};
      read_slot  <= {SLOT_W{1'b0}};
    end else begin
      if (push) begin
        write_slot <= write_slot + 1'b1;
      end
      if (read_payload) begin
        read_slot <= read_slot + 1'b1;
      end
    end
  end

  chd_ram_1r1w #(
      .WIDTH     (PAYLOAD_W),
      .DEPTH     (SLOTS),
      .LANE_WIDTH(PAYLOAD_W)
  ) u_payload (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_slot),
      .wr_data(payload_in),
      .wr_mask(1'b1),
      .rd_en  (read_payload),
      .rd_addr(read_slot),
      .rd_data(payload_out)
  );

  wire out_kind;
  wire out_buffer;
  wire out_state_new;
  wire [STATE_INDEX_W-1:0] out_state_index;
  wire [DRAW_STATE_W-1:0] out_state;
  wire [AXI_ADDR_W-1:0] out_state_addr;
  wire [AXI_ADDR_W-1:0] out_source_addr;
  wire [AXI_ADDR_W-1:0] out_record_addr;
  wire [XY_W-1:0] out_xy;
  wire [DEPTH_W-1:0] out_z0;
  wire [SOURCE_W-1:0] out_source;

  assign {
    out_kind,
    out_buffer,
    out_state_new,
    out_state_index,
    out_state,
    out_state_addr,
    out_source_addr,
    out_record_addr,
    out_xy,
    out_z0,
    out_source
  } = payload_out;

  // beats: state record when new, record beat 0, source beat; a flush is a marker
  localparam [1:0] PHASE_STATE = 2'd0;
  localparam [1:0] PHASE_RECORD = 2'd1;
  localparam [1:0] PHASE_SOURCE = 2'd2;

  reg [1:0] phase;
  wire [1:0] phase_now = (phase == PHASE_STATE && !out_state_new) ? PHASE_RECORD : phase;
  wire beat_fire = beat_valid & beat_ready;

  assign last_done = beat_fire & (out_kind | (phase_now == PHASE_SOURCE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_STATE;
    end else if (fe_abort || last_done) begin
      phase <= PHASE_STATE;
    end else if (beat_fire) begin
      phase <= phase_now + 1'b1;
    end
  end

  wire [RECORD_W-1:0] record_beat = {
    2'b00, out_state_index, rarea_delay[FP_MUL_LATENCY-1], dzdy_float, dzdx_float, out_z0, out_xy
  };
  wire [STATE_RECORD_W-1:0] state_beat = {
    64'd0, out_state[SR_USED_W+:64], {(128 - SR_USED_W) {1'b0}}, out_state[SR_USED_W-1:0]
  };

  assign beat_valid = last_valid & ~fe_abort;
  assign beat_marker = out_kind;
  assign beat_buffer = out_buffer;
  assign beat_addr = (phase_now == PHASE_STATE) ? out_state_addr :
      (phase_now == PHASE_RECORD) ? out_record_addr : out_source_addr;
  assign beat_data = (phase_now == PHASE_STATE) ? state_beat :
      (phase_now == PHASE_RECORD) ? record_beat : out_source;

  assign record_quiet = ~(|slot_valid);

endmodule
