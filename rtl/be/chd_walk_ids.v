module chd_walk_ids (
    clk,
    rst_n,
    fe_abort,
    tile_valid,
    tile_pop,
    tile_info,
    tile_word,
    pfetch_fine_valid,
    pfetch_fine_ready,
    pfetch_fine_word,
    token_valid,
    token_ready,
    token_kind,
    token_id,
    token_id_valid,
    token_tile_x,
    token_tile_y,
    token_set,
    token_buffer,
    token_final,
    idle
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TILE_INFO_W = 2 * TILE_COORD_W + 3;
  localparam GROUP_META_W = 2 + TILE_INFO_W;
  localparam FINE_META_W = GROUP_W + GROUP_META_W;
  localparam ID_SLOTS = 2;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;

  // tiles from the coarse side
  input wire tile_valid;
  output wire tile_pop;
  input wire [TILE_INFO_W-1:0] tile_info;
  input wire [COARSE_WORD_W-1:0] tile_word;

  // fine words from pfetch
  input wire pfetch_fine_valid;
  output wire pfetch_fine_ready;
  input wire [FINE_WORD_W-1:0] pfetch_fine_word;

  // ids with their tile
  output wire token_valid;
  input wire token_ready;
  output wire [1:0] token_kind;
  output wire [ID_SLOTS*PRIM_ID_W-1:0] token_id;
  output wire [ID_SLOTS-1:0] token_id_valid;
  output wire [TILE_COORD_W-1:0] token_tile_x;
  output wire [TILE_COORD_W-1:0] token_tile_y;
  output wire token_set;
  output wire token_buffer;
  output wire token_final;
  output wire idle;

  // each tile enters the group iterator as begin marker, coarse word, end marker
  localparam [1:0] PHASE_BEGIN = 2'd0;
  localparam [1:0] PHASE_WORD = 2'd1;
  localparam [1:0] PHASE_END = 2'd2;

  reg [1:0] phase;
  wire group_iter_ready;
  wire split_fire = tile_valid & group_iter_ready & ~fe_abort;
  reg [1:0] split_kind;

  always @(*) begin
    case (phase)
      PHASE_BEGIN: split_kind = TTOK_TILE_BEGIN;
      PHASE_WORD:  split_kind = TTOK_PRIM;
      default:     split_kind = TTOK_TILE_END;
    endcase
  end

  assign tile_pop = split_fire & (phase == PHASE_END);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_BEGIN;
    end else if (fe_abort) begin
      phase <= PHASE_BEGIN;
    end else if (split_fire) begin
      phase <= (phase == PHASE_END) ? PHASE_BEGIN : phase + 1'b1;
    end
  end

  // group iterator
  wire group_valid;
  wire [GROUP_W-1:0] group_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire group_index_valid;
  wire group_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire group_marker;
  wire [GROUP_META_W-1:0] group_meta;
  wire group_iter_idle;
  wire fine_iter_ready;

  // fine words from pfetch
  wire word_valid;
  wire [FINE_WORD_W-1:0] word_data;
  wire word_pop;

  chd_skid #(
      .WIDTH(FINE_WORD_W),
      .GATE_READY(0)
  ) u_word_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pfetch_fine_valid),
      .in_ready (pfetch_fine_ready),
      .in_data  (pfetch_fine_word),
      .out_valid(word_valid),
      .out_ready(word_pop | fe_abort),
      .out_data (word_data)
  );

  wire join_ready = fine_iter_ready & (group_marker | word_valid) & ~fe_abort;

  assign word_pop = group_valid & ~group_marker & join_ready;

  chd_walk_iter #(
      .WIDTH (COARSE_WORD_W),
      .SLOTS (1),
      .META_W(GROUP_META_W)
  ) u_group_iter (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (fe_abort),
      .in_valid       (split_fire),
      .in_ready       (group_iter_ready),
      .in_word        (tile_word),
      .in_marker      (phase != PHASE_WORD),
      .in_meta        ({split_kind, tile_info}),
      .out_valid      (group_valid),
      .out_ready      (join_ready),
      .out_index      (group_index),
      .out_index_valid(group_index_valid),
      .out_marker     (group_marker),
      .out_last       (group_last),
      .out_meta       (group_meta),
      .idle           (group_iter_idle)
  );

  // fine iterator, two ids per clock
  wire [ID_SLOTS*6-1:0] fine_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire fine_marker;
  wire fine_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FINE_META_W-1:0] fine_meta;
  wire fine_iter_idle;

  chd_walk_iter #(
      .WIDTH (FINE_WORD_W),
      .SLOTS (ID_SLOTS),
      .META_W(FINE_META_W)
  ) u_fine_iter (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (fe_abort),
      .in_valid       (group_valid & join_ready),
      .in_ready       (fine_iter_ready),
      .in_word        (word_data),
      .in_marker      (group_marker),
      .in_meta        ({group_index, group_meta}),
      .out_valid      (token_valid),
      .out_ready      (token_ready),
      .out_index      (fine_index),
      .out_index_valid(token_id_valid),
      .out_marker     (fine_marker),
      .out_last       (fine_last),
      .out_meta       (fine_meta),
      .idle           (fine_iter_idle)
  );

  // token assembly
  wire [GROUP_W-1:0] token_group = fine_meta[FINE_META_W-1-:GROUP_W];

  assign token_kind = fine_meta[TILE_INFO_W+:2];
  assign token_tile_x = fine_meta[TILE_INFO_W-1-:TILE_COORD_W];
  assign token_tile_y = fine_meta[3+:TILE_COORD_W];
  assign token_set = fine_meta[2];
  assign token_buffer = fine_meta[1];
  assign token_final = fine_meta[0];

  genvar slot;
  generate
    for (slot = 0; slot < ID_SLOTS; slot = slot + 1) begin : g_id
      if (GROUPS > 1) begin : g_grouped
        assign token_id[slot*PRIM_ID_W+:PRIM_ID_W] = {token_group, fine_index[slot*6+:6]};
      end else begin : g_single
        assign token_id[slot*PRIM_ID_W+:PRIM_ID_W] = fine_index[slot*6+:6];
      end
    end
  endgenerate

  assign idle = group_iter_idle & fine_iter_idle & ~word_valid;

endmodule
