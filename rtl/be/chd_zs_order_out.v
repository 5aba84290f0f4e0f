module chd_zs_order_out (
    clk,
    rst_n,
    in_go,
    in_header,
    room,
    lane_valid,
    lane_coverage,
    lane_depth,
    lane_payload,
    drop,
    drop_set,
    drop_block,
    zs_ord_valid,
    zs_ord_ready,
    zs_ord_kind,
    zs_ord_set,
    zs_ord_tile_x,
    zs_ord_tile_y,
    zs_ord_pass,
    zs_ord_quad_valid,
    zs_ord_quad_x,
    zs_ord_quad_y,
    zs_ord_coverage,
    zs_ord_depth,
    zs_ord_bary,
    zs_ord_late,
    zs_ord_prim,
    zs_ord_state,
    zs_ord_blend_const,
    busy
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BLEND_CONST_W = 64;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_WORDS = 2 * QUEUE_DEPTH;
  localparam QUEUE_ADDR_W = $clog2(QUEUE_WORDS);
  localparam LEVEL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam [LEVEL_W-1:0] QUEUE_ROOM = QUEUE_DEPTH;
  localparam HEADER_W = 2 + 1 + 2 * TILE_COORD_W + 8 + PRIM_ID_W + SR_USED_W + BLEND_CONST_W;
  localparam QUAD_W = 2 * QUAD_COORD_W + QUAD_COVERAGE_W + QUAD_DEPTHS_W + QUAD_BARY_W;
  localparam ORDER_QUAD_W = 1 + 1 + QUAD_W;
  localparam ORDER_W = HEADER_W + LANES * ORDER_QUAD_W;
  localparam EARLY_PAYLOAD_W = 1 + 2 * QUAD_COORD_W + QUAD_BARY_W;

  input wire clk;
  input wire rst_n;

  // early beats entering the test pipes, two stages ahead of their quads
  input wire in_go;
  input wire [HEADER_W-1:0] in_header;
  output wire room;

  // early lanes leaving the test pipes
  input wire [LANES-1:0] lane_valid;
  input wire [LANES*QUAD_COVERAGE_W-1:0] lane_coverage;
  input wire [LANES*QUAD_DEPTHS_W-1:0] lane_depth;
  input wire [LANES*EARLY_PAYLOAD_W-1:0] lane_payload;

  // quads whose coverage the early test emptied
  output wire [LANES-1:0] drop;
  output wire drop_set;
  output wire [LANES*PIXEL_BLOCK_W-1:0] drop_block;

  // surviving quads to order
  output wire zs_ord_valid;
  input wire zs_ord_ready;
  output wire [1:0] zs_ord_kind;
  output wire zs_ord_set;
  output wire [TILE_COORD_W-1:0] zs_ord_tile_x;
  output wire [TILE_COORD_W-1:0] zs_ord_tile_y;
  output wire [7:0] zs_ord_pass;
  output wire [LANES-1:0] zs_ord_quad_valid;
  output wire [LANES*QUAD_COORD_W-1:0] zs_ord_quad_x;
  output wire [LANES*QUAD_COORD_W-1:0] zs_ord_quad_y;
  output wire [LANES*QUAD_COVERAGE_W-1:0] zs_ord_coverage;
  output wire [LANES*QUAD_DEPTHS_W-1:0] zs_ord_depth;
  output wire [LANES*QUAD_BARY_W-1:0] zs_ord_bary;
  output wire [LANES-1:0] zs_ord_late;
  output wire [PRIM_ID_W-1:0] zs_ord_prim;
  output wire [SR_USED_W-1:0] zs_ord_state;
  output wire [BLEND_CONST_W-1:0] zs_ord_blend_const;
  output wire busy;

  genvar l;

  // stages 1 and 2 of the beat header
  reg e_s1_valid;
  reg e_s2_valid;
  reg [HEADER_W-1:0] e_s1_header;
  reg [HEADER_W-1:0] e_s2_header;
  reg [LEVEL_W-1:0] early_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_s1_valid <= 1'b0;
      e_s2_valid <= 1'b0;
    end else begin
      e_s1_valid <= in_go;
      e_s2_valid <= e_s1_valid;
    end
  end

  always @(posedge clk) begin
    if (in_go) e_s1_header <= in_header;
    if (e_s1_valid) e_s2_header <= e_s1_header;
  end

  assign room = (early_level + e_s1_valid + e_s2_valid) < QUEUE_ROOM;

  wire [1:0] e_s2_kind = e_s2_header[HEADER_W-1-:2];
  assign drop_set = e_s2_header[HEADER_W-3];

  // quads left with no coverage go no further
  wire [LANES-1:0] keep;
  wire [LANES*ORDER_QUAD_W-1:0] out_quads;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [EARLY_PAYLOAD_W-1:0] payload = lane_payload[l*EARLY_PAYLOAD_W+:EARLY_PAYLOAD_W];
      wire late = payload[EARLY_PAYLOAD_W-1];
      wire [QUAD_COORD_W-1:0] quad_x = payload[QUAD_BARY_W+QUAD_COORD_W+:QUAD_COORD_W];
      wire [QUAD_COORD_W-1:0] quad_y = payload[QUAD_BARY_W+:QUAD_COORD_W];
      wire [QUAD_COVERAGE_W-1:0] coverage = lane_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W];

      assign keep[l] = lane_valid[l] & (late | (|coverage));
      assign drop[l] = lane_valid[l] & ~keep[l];
      assign drop_block[l*PIXEL_BLOCK_W+:PIXEL_BLOCK_W] = {
        quad_y[QUAD_COORD_W-1:2], quad_x[QUAD_COORD_W-1:2]
      };
      assign out_quads[l*ORDER_QUAD_W+:ORDER_QUAD_W] = {
        keep[l],
        late,
        quad_x,
        quad_y,
        coverage,
        lane_depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W],
        payload[QUAD_BARY_W-1:0]
      };
    end
  endgenerate

  // The early queue ram is read one clock ahead of the pop, so its output is
  // the head. It is written and read in every clock, which keeps its enables,
  // each on 33 macros, off the control paths. The word at the write pointer
  // never holds a queued beat, because the queue holds eight in sixteen words.
  // The ready from order only selects the read address, the read pointer or
  // the one after it. The read pointer takes its own increment rather than
  // that address, which is slow because it drives all 33 macros.
  wire early_push = e_s2_valid & ((e_s2_kind != TTOK_PRIM) | (|keep));
  wire early_pop = zs_ord_valid & zs_ord_ready;
  reg [QUEUE_ADDR_W-1:0] write_ptr;
  reg [QUEUE_ADDR_W-1:0] read_ptr;
  reg head_valid;
  wire [QUEUE_ADDR_W-1:0] read_ptr_plus = read_ptr + 1'b1;
  wire [QUEUE_ADDR_W-1:0] head_ptr = early_pop ? read_ptr_plus : read_ptr;
  wire [LEVEL_W-1:0] written_level = early_level - early_pop;
  wire [ORDER_W-1:0] early_pop_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {QUEUE_ADDR_W{1'b0}};
      read_ptr <= {QUEUE_ADDR_W{1'b0}};
      early_level <= {LEVEL_W{1'b0}};
      head_valid <= 1'b0;
    end else begin
      write_ptr <= write_ptr + early_push;
      read_ptr <= read_ptr + early_pop;
      early_level <= written_level + early_push;
      head_valid <= (written_level != 0);
    end
  end

  chd_ram_1r1w #(
      .WIDTH(ORDER_W),
      .DEPTH(QUEUE_WORDS),
      .LANE_WIDTH(ORDER_W)
  ) u_early_queue (
      .clk(clk),
      .wr_en(1'b1),
      .wr_addr(write_ptr),
      .wr_data({e_s2_header, out_quads}),
      .wr_mask(1'b1),
      .rd_en(1'b1),
      .rd_addr(head_ptr),
      .rd_data(early_pop_data)
  );

  assign zs_ord_valid = head_valid;

  // order side fields
  wire [LANES*ORDER_QUAD_W-1:0] order_quads;

  assign {
    zs_ord_kind,
    zs_ord_set,
    zs_ord_tile_x,
    zs_ord_tile_y,
    zs_ord_pass,
    zs_ord_prim,
    zs_ord_state,
    zs_ord_blend_const,
    order_quads
  } = early_pop_data;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_order_quad
      assign {
        zs_ord_quad_valid[l],
        zs_ord_late[l],
        zs_ord_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W],
        zs_ord_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
        zs_ord_coverage[l*QUAD_COVERAGE_W+:QUAD_COVERAGE_W],
        zs_ord_depth[l*QUAD_DEPTHS_W+:QUAD_DEPTHS_W],
        zs_ord_bary[l*QUAD_BARY_W+:QUAD_BARY_W]
      } = order_quads[l*ORDER_QUAD_W+:ORDER_QUAD_W];
    end
  endgenerate

  assign busy = e_s1_valid | e_s2_valid | (early_level != 0);

endmodule
