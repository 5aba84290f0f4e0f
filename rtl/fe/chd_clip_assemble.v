module chd_clip_assemble (
    clk,
    rst_n,
    advance,
    flush,
    in_valid,
    in_side,
    in_x,
    in_y,
    in_z,
    in_outside_band,
    out_valid,
    out_data,
    out_kind,
    out_clip,
    out_clip_vertices,
    out_clip_segment,
    clip_count_nan,
    clip_count_culled,
    clip_count_clipped
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter SIDE_W = 49;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] ITEM_VERTEX = 2'd0;
  localparam [1:0] ITEM_RESTART = 2'd1;
  localparam [1:0] ITEM_TOKEN = 2'd2;
  localparam SIDE_TOKEN_KIND_LSB = 2;
  localparam SIDE_INDEX_LSB = 4;
  localparam SIDE_VALUE_LSB = 9;
  localparam SIDE_BAD = 41;
  localparam SIDE_OUTCODE_LSB = 42;
  localparam SIDE_RAW_LSB = 49;
  localparam RAW_W = 3 * FP32_W;
  localparam CLIP_CORNER_W = 4 * FP32_W;
  localparam OUTCODE_W = 7;
  localparam [OUTCODE_W-1:0] CLIP_PLANES = 7'b1110000;
  localparam PRIM_INDEX_W = 24;
  localparam DRAW_INDEX_W = 8;
  localparam [1:0] KIND_PASS = 2'd0;
  localparam [1:0] KIND_SEGMENT = 2'd1;
  localparam [1:0] KIND_POINT = 2'd2;
  localparam NARROW_LSB = FIX_W - 7;

  // a held vertex: x, y, z, w, bad, outcode, outside band, outside the
  // narrower band of points and lines, clip-space x, y, z
  localparam HELD_W = VERTEX_W + FP32_W + 1 + OUTCODE_W + 2 + RAW_W;
  localparam HELD_W_LSB = VERTEX_W;
  localparam HELD_BAD = VERTEX_W + FP32_W;
  localparam HELD_OUTCODE_LSB = HELD_BAD + 1;
  localparam HELD_BAND = HELD_OUTCODE_LSB + OUTCODE_W;
  localparam HELD_NARROW = HELD_BAND + 1;
  localparam HELD_RAW_LSB = HELD_NARROW + 1;

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire flush;
  input wire in_valid;
  input wire [SIDE_W-1:0] in_side;
  input wire [FIX_W-1:0] in_x;
  input wire [FIX_W-1:0] in_y;
  input wire [DEPTH_W-1:0] in_z;
  input wire in_outside_band;
  output reg out_valid;
  output reg [STOK_W-1:0] out_data;
  output reg [1:0] out_kind;
  output reg out_clip;
  output reg [3*CLIP_CORNER_W-1:0] out_clip_vertices;
  output reg out_clip_segment;
  output reg clip_count_nan;
  output reg clip_count_culled;
  output reg clip_count_clipped;

  wire [1:0] item = in_side[1:0];
  wire [1:0] token_kind = in_side[SIDE_TOKEN_KIND_LSB+:2];
  wire [4:0] token_index = in_side[SIDE_INDEX_LSB+:5];
  wire [31:0] token_value = in_side[SIDE_VALUE_LSB+:32];
  wire take = in_valid & advance;
  wire take_vertex = take & (item == ITEM_VERTEX);
  wire take_restart = take & (item == ITEM_RESTART);
  wire take_token = take & (item == ITEM_TOKEN);
  wire take_draw = take_token & (token_kind == CTOK_DRAW);
  wire take_end = take_token & (token_kind == CTOK_END_FRAME);

  // the corners of points and lines stay inside the guard band when their
  // vertices keep 64 pixels inside it
  function outside_narrow;
    input [FIX_W-1:0] value;
    begin
      if (value[FIX_W-1]) begin
        outside_narrow = (value[FIX_W-2:NARROW_LSB] == 0);
      end else begin
        outside_narrow = &value[FIX_W-2:NARROW_LSB];
      end
    end
  endfunction

  wire current_narrow = in_outside_band | outside_narrow(in_x) | outside_narrow(in_y);

  wire [HELD_W-1:0] current = {
    in_side[SIDE_RAW_LSB+:RAW_W],
    current_narrow,
    in_outside_band,
    in_side[SIDE_OUTCODE_LSB+:OUTCODE_W],
    in_side[SIDE_BAD],
    token_value,
    in_z,
    in_y,
    in_x
  };

  // assembly state
  reg [TOPO_W-1:0] topology;
  reg [1:0] vertex_count;
  reg [1:0] list_phase;
  reg odd_vertex;
  reg [HELD_W-1:0] held_a;
  reg [HELD_W-1:0] held_b;
  reg [PRIM_INDEX_W-1:0] prim_index;
  reg [DRAW_INDEX_W-1:0] draw_count;
  reg [DRAW_INDEX_W-1:0] draw_index;

  // which primitive the current vertex completes, and its corners
  reg make_triangle;
  reg make_small;
  reg make_point;
  reg [HELD_W-1:0] corner0;
  reg [HELD_W-1:0] corner1;
  reg [HELD_W-1:0] corner2;
  reg load_a;
  reg load_b;
  reg [HELD_W-1:0] next_a;
  reg [HELD_W-1:0] next_b;

  always @(*) begin
    make_triangle = 1'b0;
    make_small    = 1'b0;
    make_point    = 1'b0;
    corner0       = held_a;
    corner1       = held_b;
    corner2       = current;
    load_a        = 1'b0;
    load_b        = 1'b0;
    next_a        = current;
    next_b        = current;
    case (topology)
      TOPO_TRI_LIST: begin
        make_triangle = (list_phase == 2'd2);
        load_a        = (list_phase == 2'd0);
        load_b        = (list_phase == 2'd1);
      end
      TOPO_TRI_STRIP: begin
        make_triangle = (vertex_count == 2'd2);
        if (odd_vertex) begin
          corner0 = held_b;
          corner1 = held_a;
        end
        load_a = (vertex_count == 2'd0) | (vertex_count == 2'd2);
        load_b = (vertex_count != 2'd0);
        if (vertex_count == 2'd2) begin
          next_a = held_b;
        end
      end
      TOPO_TRI_FAN: begin
        make_triangle = (vertex_count == 2'd2);
        load_a        = (vertex_count == 2'd0);
        load_b        = (vertex_count != 2'd0);
      end
      TOPO_POINT_LIST: begin
        make_small = 1'b1;
        make_point = 1'b1;
        corner0    = current;
        corner1    = current;
      end
      TOPO_LINE_LIST: begin
        make_small = odd_vertex;
        corner1    = current;
        load_a     = ~odd_vertex;
      end
      default: begin
        make_small = (vertex_count != 2'd0);
        corner1    = current;
        load_a     = 1'b1;
      end
    endcase
  end

  // decisions; a point or line repeats its last vertex as the third corner
  wire [OUTCODE_W-1:0] outcode0 = corner0[HELD_OUTCODE_LSB+:OUTCODE_W];
  wire [OUTCODE_W-1:0] outcode1 = corner1[HELD_OUTCODE_LSB+:OUTCODE_W];
  wire [OUTCODE_W-1:0] outcode2 = corner2[HELD_OUTCODE_LSB+:OUTCODE_W];
  wire triangle_bad = corner0[HELD_BAD] | corner1[HELD_BAD] | corner2[HELD_BAD];
  wire triangle_culled = (outcode0 & outcode1 & outcode2) != 0;
  wire triangle_outside = make_small ?
      (corner0[HELD_NARROW] | corner1[HELD_NARROW] | corner2[HELD_NARROW]) :
      (corner0[HELD_BAND] | corner1[HELD_BAND] | corner2[HELD_BAND]);
  wire triangle_clipped = ((outcode0 | outcode1 | outcode2) & CLIP_PLANES) != 0 | triangle_outside;

  wire make_primitive = take_vertex & (make_triangle | make_small);
  wire primitive_bad = triangle_bad;
  wire primitive_culled = ~triangle_bad & triangle_culled;
  wire primitive_clipped = ~triangle_bad & ~triangle_culled & triangle_clipped;
  wire emit_triangle = make_primitive & ~triangle_bad & ~triangle_culled & ~triangle_clipped;
  wire emit_clip = make_primitive & ~make_point & primitive_clipped;
  wire [1:0] primitive_kind = ~make_small ? KIND_PASS : make_point ? KIND_POINT : KIND_SEGMENT;

  // setup token
  reg [255:0] source;
  reg [STOK_W-1:0] token;

  always @(*) begin
    source = 256'd0;
    source[SRC_NUMBER_LSB+:PRIM_INDEX_W] = prim_index;
    source[SRC_NUMBER_LSB+PRIM_INDEX_W+:DRAW_INDEX_W] = draw_index;
    source[SRC_W0_LSB+:FP32_W] = corner0[HELD_W_LSB+:FP32_W];
    source[SRC_W1_LSB+:FP32_W] = corner1[HELD_W_LSB+:FP32_W];
    source[SRC_W2_LSB+:FP32_W] = corner2[HELD_W_LSB+:FP32_W];
    source[SRC_WEIGHTS_LSB+2*SRC_WEIGHT_W+:SRC_WEIGHT_W] = SRC_WEIGHT_ONE;
    source[SRC_WEIGHTS_LSB+5*SRC_WEIGHT_W+:SRC_WEIGHT_W] = SRC_WEIGHT_ONE;

    token = {STOK_W{1'b0}};
    if (item == ITEM_TOKEN) begin
      case (token_kind)
        CTOK_STATE: token[STOK_KIND_LSB+:2] = STOK_STATE;
        CTOK_DRAW: token[STOK_KIND_LSB+:2] = STOK_DRAW;
        default: token[STOK_KIND_LSB+:2] = STOK_END_FRAME;
      endcase
      token[STOK_INDEX_LSB+:5]  = token_index;
      token[STOK_VALUE_LSB+:32] = token_value;
    end else begin
      token[STOK_KIND_LSB+:2] = STOK_TRI;
      token[STOK_V0_LSB+:VERTEX_W] = corner0[VERTEX_W-1:0];
      token[STOK_V1_LSB+:VERTEX_W] = corner1[VERTEX_W-1:0];
      token[STOK_V2_LSB+:VERTEX_W] = corner2[VERTEX_W-1:0];
      token[STOK_SOURCE_LSB+:256] = source;
    end
  end

  // clipper corners as {w, z, y, x}; a segment has no third corner
  wire [CLIP_CORNER_W-1:0] clip_corner0 = {
    corner0[HELD_W_LSB+:FP32_W], corner0[HELD_RAW_LSB+:RAW_W]
  };
  wire [CLIP_CORNER_W-1:0] clip_corner1 = {
    corner1[HELD_W_LSB+:FP32_W], corner1[HELD_RAW_LSB+:RAW_W]
  };
  wire [CLIP_CORNER_W-1:0] clip_corner2 = make_small ? {CLIP_CORNER_W{1'b0}} :
      {corner2[HELD_W_LSB+:FP32_W], corner2[HELD_RAW_LSB+:RAW_W]};

  // the output register holds while the stage is stalled
  always @(posedge clk) begin
    if (take_token || emit_triangle || emit_clip) begin
      out_data          <= token;
      out_kind          <= take_token ? KIND_PASS : primitive_kind;
      out_clip          <= ~take_token & emit_clip;
      out_clip_segment  <= ~take_token & make_small;
      out_clip_vertices <= {clip_corner2, clip_corner1, clip_corner0};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid          <= 1'b0;
      clip_count_nan     <= 1'b0;
      clip_count_culled  <= 1'b0;
      clip_count_clipped <= 1'b0;
    end else begin
      if (flush) begin
        out_valid <= 1'b0;
      end else if (advance) begin
        out_valid <= take_token | emit_triangle | emit_clip;
      end
      clip_count_nan     <= ~flush & make_primitive & primitive_bad;
      clip_count_culled  <= ~flush & make_primitive & primitive_culled;
      clip_count_clipped <= ~flush & make_primitive & primitive_clipped;
    end
  end

  // assembly registers
  always @(posedge clk) begin
    if (take_vertex && load_a) begin
      held_a <= next_a;
    end
    if (take_vertex && load_b) begin
      held_b <= next_b;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topology     <= TOPO_TRI_LIST;
      vertex_count <= 2'd0;
      list_phase   <= 2'd0;
      odd_vertex   <= 1'b0;
      prim_index   <= {PRIM_INDEX_W{1'b0}};
      draw_count   <= {DRAW_INDEX_W{1'b0}};
      draw_index   <= {DRAW_INDEX_W{1'b0}};
    end else if (flush) begin
      vertex_count <= 2'd0;
      list_phase   <= 2'd0;
      odd_vertex   <= 1'b0;
      draw_count   <= {DRAW_INDEX_W{1'b0}};
    end else begin
      if (take_draw || take_restart) begin
        vertex_count <= 2'd0;
        list_phase   <= 2'd0;
        odd_vertex   <= 1'b0;
      end else if (take_vertex) begin
        vertex_count <= (vertex_count == 2'd2) ? 2'd2 : vertex_count + 2'd1;
        list_phase   <= (list_phase == 2'd2) ? 2'd0 : list_phase + 2'd1;
        odd_vertex   <= ~odd_vertex;
      end
      if (take_draw) begin
        topology   <= token_index[TOPO_W-1:0];
        prim_index <= {PRIM_INDEX_W{1'b0}};
        draw_index <= draw_count;
        draw_count <= draw_count + 1'b1;
      end else if (take_end) begin
        draw_count <= {DRAW_INDEX_W{1'b0}};
      end
      if (make_primitive) begin
        prim_index <= prim_index + 1'b1;
      end
    end
  end

endmodule
