module chd_zs_blocks (
    clk,
    rst_n,
    widen_valid,
    widen_set,
    widen_block,
    widen_min,
    widen_max,
    clear_valid,
    clear_set,
    clear_block,
    clear_load,
    clear_value,
    inc_valid,
    inc_set,
    inc_block,
    dec_valid,
    dec_set,
    dec_block,
    late_valid,
    late_set,
    late_block,
    bound_min,
    bound_max,
    block_clear_value,
    block_idle
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter INC_PORTS = 2;
  parameter DEC_PORTS = 4;
  parameter LATE_PORTS = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZS_SAMPLE_W = DEPTH_W + STENCIL_W;
  localparam SET_BLOCKS = 2 * PIXEL_BLOCKS;

  // quads of one block in flight between the zs input and blend, at most
  // every tag plus the queues in front of and behind the order unit
  localparam BLOCK_COUNT_W = 11;
  localparam HIT_PORTS = (INC_PORTS > DEC_PORTS) ? INC_PORTS : DEC_PORTS;
  localparam HIT_COUNT_W = $clog2(HIT_PORTS + 1);
  localparam LATE_W = $clog2(LATE_PORTS + 1);

  input wire clk;
  input wire rst_n;

  // rast widens before the quads of a primitive leave it
  input wire widen_valid;
  input wire widen_set;
  input wire [PIXEL_BLOCK_W-1:0] widen_block;
  input wire [DEPTH_W-1:0] widen_min;
  input wire [DEPTH_W-1:0] widen_max;

  // wb prepares a block for the next tile
  input wire clear_valid;
  input wire clear_set;
  input wire [PIXEL_BLOCK_W-1:0] clear_block;
  input wire clear_load;
  input wire [ZS_SAMPLE_W-1:0] clear_value;

  // quads entering and leaving
  input wire [INC_PORTS-1:0] inc_valid;
  input wire [INC_PORTS-1:0] inc_set;
  input wire [INC_PORTS*PIXEL_BLOCK_W-1:0] inc_block;
  input wire [DEC_PORTS-1:0] dec_valid;
  input wire [DEC_PORTS-1:0] dec_set;
  input wire [DEC_PORTS*PIXEL_BLOCK_W-1:0] dec_block;

  // quads leaving whose valid comes late in the clock, at blocks known early
  input wire [LATE_PORTS-1:0] late_valid;
  input wire [LATE_PORTS-1:0] late_set;
  input wire [LATE_PORTS*PIXEL_BLOCK_W-1:0] late_block;

  output reg [SET_BLOCKS*DEPTH_W-1:0] bound_min;
  output reg [SET_BLOCKS*DEPTH_W-1:0] bound_max;
  output reg [SET_BLOCKS*ZS_SAMPLE_W-1:0] block_clear_value;
  output wire [SET_BLOCKS-1:0] block_idle;

  reg [BLOCK_COUNT_W-1:0] count[0:SET_BLOCKS-1];

  // The widening is registered before it meets the bounds, because each of
  // its depths fans out to a compare in every block. rast allows for the
  // extra clock when it tests a block.
  reg widen_valid_q;
  reg widen_set_q;
  reg [PIXEL_BLOCK_W-1:0] widen_block_q;
  reg [DEPTH_W-1:0] widen_min_q;
  reg [DEPTH_W-1:0] widen_max_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      widen_valid_q <= 1'b0;
    end else begin
      widen_valid_q <= widen_valid;
    end
  end

  always @(posedge clk) begin
    widen_set_q   <= widen_set;
    widen_block_q <= widen_block;
    widen_min_q   <= widen_min;
    widen_max_q   <= widen_max;
  end

  genvar b;
  generate
    for (b = 0; b < SET_BLOCKS; b = b + 1) begin : g_block
      localparam [PIXEL_BLOCK_W:0] INDEX = b;

      wire widen_hit = widen_valid_q & ({widen_set_q, widen_block_q} == INDEX);
      wire clear_hit = clear_valid & ({clear_set, clear_block} == INDEX);
      reg [DEPTH_W-1:0] next_min;
      reg [DEPTH_W-1:0] next_max;
      reg [BLOCK_COUNT_W-1:0] next_count;
      reg [HIT_COUNT_W-1:0] inc_hits;
      reg [HIT_COUNT_W-1:0] dec_hits;
      reg [BLOCK_COUNT_W-1:0] base_count;
      reg [LATE_PORTS-1:0] late_match;
      reg [LATE_W-1:0] late_hits;
      integer k;
      integer j;

      wire below = widen_min_q < bound_min[b*DEPTH_W+:DEPTH_W];
      wire above = widen_max_q > bound_max[b*DEPTH_W+:DEPTH_W];

      // Narrowed only at a clear, and a block to be loaded takes the full
      // range. A clear replaces the bounds whatever widening lands with it,
      // which keeps the clear inputs off the compares. The next tile's
      // widenings follow the block's ready bit, which wb raises with the clear
      // or after it, so such a widening is of the tile the block held before.
      always @(*) begin
        next_min = bound_min[b*DEPTH_W+:DEPTH_W];
        next_max = bound_max[b*DEPTH_W+:DEPTH_W];
        if (widen_hit && below) next_min = widen_min_q;
        if (widen_hit && above) next_max = widen_max_q;
        if (clear_hit) begin
          next_min = clear_load ? {DEPTH_W{1'b0}} : clear_value[DEPTH_W-1:0];
          next_max = clear_load ? DEPTH_MAX : clear_value[DEPTH_W-1:0];
        end
      end

      // the hits are counted on few bits and applied in one add, because a
      // chain of count-wide steps is too slow behind the early-stage fire
      always @(*) begin
        inc_hits = {HIT_COUNT_W{1'b0}};
        dec_hits = {HIT_COUNT_W{1'b0}};
        for (k = 0; k < INC_PORTS; k = k + 1) begin
          if (inc_valid[k] &&
              {inc_set[k], inc_block[k*PIXEL_BLOCK_W+:PIXEL_BLOCK_W]} == INDEX) begin
            inc_hits = inc_hits + 1'b1;
          end
        end
        for (k = 0; k < DEC_PORTS; k = k + 1) begin
          if (dec_valid[k] &&
              {dec_set[k], dec_block[k*PIXEL_BLOCK_W+:PIXEL_BLOCK_W]} == INDEX) begin
            dec_hits = dec_hits + 1'b1;
          end
        end
        base_count = count[b] + {{(BLOCK_COUNT_W - HIT_COUNT_W) {1'b0}}, inc_hits} -
            {{(BLOCK_COUNT_W - HIT_COUNT_W) {1'b0}}, dec_hits};
      end

      // The late decrements pick one of the counts made ahead of them, so
      // that their valids reach the count through a short select alone.
      always @(*) begin
        late_hits = {LATE_W{1'b0}};
        for (j = 0; j < LATE_PORTS; j = j + 1) begin
          late_match[j] = {late_set[j], late_block[j*PIXEL_BLOCK_W+:PIXEL_BLOCK_W]} == INDEX;
          if (late_valid[j] && late_match[j]) late_hits = late_hits + 1'b1;
        end
        next_count = base_count;
        for (j = 1; j <= LATE_PORTS; j = j + 1) begin
          if (late_hits == j[LATE_W-1:0]) next_count = base_count - j[BLOCK_COUNT_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bound_min[b*DEPTH_W+:DEPTH_W] <= {DEPTH_W{1'b0}};
          bound_max[b*DEPTH_W+:DEPTH_W] <= DEPTH_MAX;
          block_clear_value[b*ZS_SAMPLE_W+:ZS_SAMPLE_W] <= {ZS_SAMPLE_W{1'b0}};
          count[b] <= {BLOCK_COUNT_W{1'b0}};
        end else begin
          bound_min[b*DEPTH_W+:DEPTH_W] <= next_min;
          bound_max[b*DEPTH_W+:DEPTH_W] <= next_max;
          if (clear_hit && !clear_load) begin
            block_clear_value[b*ZS_SAMPLE_W+:ZS_SAMPLE_W] <= clear_value;
          end
          count[b] <= next_count;
        end
      end

      assign block_idle[b] = (count[b] == 0);
    end
  endgenerate

endmodule
