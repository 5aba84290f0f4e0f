module chd_zs_positions (
    clk,
    rst_n,
    lookup_load,
    lookup_pos,
    early_pos,
    early_count,
    late_inc,
    retire_pos,
    late_dec,
    drop_valid,
    drop_set,
    drop_quad_x,
    drop_quad_y,
    wr_valid,
    wr_addr,
    clear_valid,
    clear_set,
    clear_block,
    clear_load,
    clear_flag
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZS_ADDR_W = 2 * QUAD_COORD_W - 1;
  localparam POS_W = 1 + 2 * QUAD_COORD_W;
  localparam POSITIONS = 2 * TILE_QUADS;
  localparam RAMS = 4;
  localparam LATE_COUNT_W = 4;
  localparam CHANGE_W = $clog2(3 * LANES + 1);

  input wire clk;
  input wire rst_n;

  // late quads outstanding at each early lane's position, read as a beat
  // enters the early stage
  input wire lookup_load;
  input wire [LANES*POS_W-1:0] lookup_pos;
  input wire [LANES*POS_W-1:0] early_pos;
  output reg [LANES*LATE_COUNT_W-1:0] early_count;
  input wire [LANES-1:0] late_inc;
  input wire [LANES*POS_W-1:0] retire_pos;
  input wire [LANES-1:0] late_dec;

  // late quads order dropped on abort
  input wire [LANES-1:0] drop_valid;
  input wire [LANES-1:0] drop_set;
  input wire [LANES*QUAD_COORD_W-1:0] drop_quad_x;
  input wire [LANES*QUAD_COORD_W-1:0] drop_quad_y;

  // test writes to each buffer, which take a position out of the cleared state
  input wire [RAMS-1:0] wr_valid;
  input wire [RAMS*ZS_ADDR_W-1:0] wr_addr;

  // block clears and loads from wb
  input wire clear_valid;
  input wire clear_set;
  input wire [PIXEL_BLOCK_W-1:0] clear_block;
  input wire clear_load;
  output reg [POSITIONS-1:0] clear_flag;

  reg [LATE_COUNT_W-1:0] late_count[0:POSITIONS-1];

  genvar l;
  genvar r;

  // dropped quads by position
  wire [LANES*POS_W-1:0] drop_pos;

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_drop
      assign drop_pos[l*POS_W+:POS_W] = {
        drop_set[l],
        drop_quad_y[l*QUAD_COORD_W+:QUAD_COORD_W],
        drop_quad_x[l*QUAD_COORD_W+:QUAD_COORD_W]
      };
    end
  endgenerate

  // counts of the early stage, each with this cycle's changes at its position
  // applied, for the beat entering the stage or for the one that stays
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lookup
      wire [POS_W-1:0] enter_pos = lookup_pos[l*POS_W+:POS_W];
      wire [POS_W-1:0] stay_pos = early_pos[l*POS_W+:POS_W];
      wire [LATE_COUNT_W-1:0] enter_base = late_count[enter_pos];
      reg [LATE_COUNT_W-1:0] enter_count;
      reg [LATE_COUNT_W-1:0] stay_count;
      integer m;

      always @(*) begin
        enter_count = enter_base;
        stay_count  = early_count[l*LATE_COUNT_W+:LATE_COUNT_W];
        for (m = 0; m < LANES; m = m + 1) begin
          if (late_inc[m] && early_pos[m*POS_W+:POS_W] == enter_pos)
            enter_count = enter_count + 1'b1;
          if (late_dec[m] && retire_pos[m*POS_W+:POS_W] == enter_pos)
            enter_count = enter_count - 1'b1;
          if (drop_valid[m] && drop_pos[m*POS_W+:POS_W] == enter_pos)
            enter_count = enter_count - 1'b1;
          if (late_inc[m] && early_pos[m*POS_W+:POS_W] == stay_pos) stay_count = stay_count + 1'b1;
          if (late_dec[m] && retire_pos[m*POS_W+:POS_W] == stay_pos) stay_count = stay_count - 1'b1;
          if (drop_valid[m] && drop_pos[m*POS_W+:POS_W] == stay_pos) stay_count = stay_count - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          early_count[l*LATE_COUNT_W+:LATE_COUNT_W] <= {LATE_COUNT_W{1'b0}};
        end else begin
          early_count[l*LATE_COUNT_W+:LATE_COUNT_W] <= lookup_load ? enter_count : stay_count;
        end
      end
    end
  endgenerate

  generate
    for (r = 0; r < POSITIONS; r = r + 1) begin : g_position
      localparam [POS_W-1:0] POS = r;
      wire [PIXEL_BLOCK_W:0] set_block = {
        POS[POS_W-1], POS[2*QUAD_COORD_W-1:QUAD_COORD_W+2], POS[QUAD_COORD_W-1:2]
      };
      reg [CHANGE_W-1:0] inc_hits;
      reg [CHANGE_W-1:0] dec_hits;
      wire [LATE_COUNT_W-1:0] next_count;
      reg written;
      integer m;

      // the hits are counted apart and applied in one add
      always @(*) begin
        inc_hits = {CHANGE_W{1'b0}};
        dec_hits = {CHANGE_W{1'b0}};
        for (m = 0; m < LANES; m = m + 1) begin
          if (late_inc[m] && early_pos[m*POS_W+:POS_W] == POS) inc_hits = inc_hits + 1'b1;
          if (late_dec[m] && retire_pos[m*POS_W+:POS_W] == POS) dec_hits = dec_hits + 1'b1;
          if (drop_valid[m] && drop_pos[m*POS_W+:POS_W] == POS) dec_hits = dec_hits + 1'b1;
        end
        written = 1'b0;
        for (m = 0; m < RAMS; m = m + 1) begin
          if (wr_valid[m] && {m[1], wr_addr[m*ZS_ADDR_W+:ZS_ADDR_W], m[0]} == POS) written = 1'b1;
        end
      end

      assign next_count = late_count[r] + {{(LATE_COUNT_W - CHANGE_W) {1'b0}}, inc_hits} -
          {{(LATE_COUNT_W - CHANGE_W) {1'b0}}, dec_hits};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          late_count[r] <= {LATE_COUNT_W{1'b0}};
          clear_flag[r] <= 1'b0;
        end else begin
          late_count[r] <= next_count;
          if (clear_valid && {clear_set, clear_block} == set_block) begin
            clear_flag[r] <= ~clear_load;
          end else if (written) begin
            clear_flag[r] <= 1'b0;
          end
        end
      end
    end
  endgenerate

endmodule
