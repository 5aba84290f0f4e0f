module chd_blend_sample (
    clk,
    en,
    format,
    blend_enable,
    color_equation,
    alpha_equation,
    src_color_factor,
    dst_color_factor,
    src_alpha_factor,
    dst_alpha_factor,
    constant,
    src,
    dst,
    constant_one_minus,
    source_one_minus,
    result
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COLOR_SAMPLE_W = 64;
  localparam CHANNELS = 4;
  localparam FACTORS = 2 * CHANNELS;

  // stage indexes relative to the inputs
  localparam FACTOR_STAGE = HP_FROM_UNORM_LATENCY + HP_ADD_LATENCY;
  localparam PRODUCT_STAGE = FACTOR_STAGE + HP_MINMAX_LATENCY;
  localparam SUM_STAGE = PRODUCT_STAGE + HP_MUL_LATENCY;
  localparam RESULT_STAGE = SUM_STAGE + HP_ADD_LATENCY;
  localparam EXTREME_STAGE = PRODUCT_STAGE + HP_MINMAX_LATENCY;
  localparam PACK_STAGE = RESULT_STAGE + HP_TO_UNORM_LATENCY;
  localparam STATE_W = 2 + 1 + 3 + 3 + 4 * 4;
  localparam SHARED_SOURCE = (SAMPLES > 1) ? 1 : 0;
  localparam [15:0] HALF_ONE = 16'h3C00;

  input wire clk;
  input wire en;
  input wire [1:0] format;
  input wire blend_enable;
  input wire [2:0] color_equation;
  input wire [2:0] alpha_equation;
  input wire [3:0] src_color_factor;
  input wire [3:0] dst_color_factor;
  input wire [3:0] src_alpha_factor;
  input wire [3:0] dst_alpha_factor;
  input wire [COLOR_SAMPLE_W-1:0] constant;
  input wire [COLOR_SAMPLE_W-1:0] src;
  input wire [COLOR_SAMPLE_W-1:0] dst;

  // one-minus of the constant and of the source from the bank, given at the
  // factor stage; the source's is used only when a slice holds one pixel
  input wire [COLOR_SAMPLE_W-1:0] constant_one_minus;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [COLOR_SAMPLE_W-1:0] source_one_minus;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [COLOR_SAMPLE_W-1:0] result;

  genvar c;
  genvar f;

  // stage 0: destination to fp16
  reg [COLOR_SAMPLE_W-1:0] dst_unorm_s1;
  reg [COLOR_SAMPLE_W-1:0] dst_raw_s1;
  reg [COLOR_SAMPLE_W-1:0] src_s1;
  reg [COLOR_SAMPLE_W-1:0] constant_s1;
  reg [STATE_W-1:0] state_s1;
  wire dst_narrow = (format == FMT_RGB565);

  // v / (2^bits - 1) is v repeated without end after the binary point, so
  // the significand is that pattern read from its leading one and the tail
  // past the round bit is never zero. One converter per channel takes the 8
  // bits of rgba8 or the 5, 6 and 5 of rgb565, left-aligned.
  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_from_unorm
      localparam NARROW_BITS = (c == 1) ? 6 : 5;
      localparam NARROW_LSB = (c == 0) ? 11 : (c == 1) ? 5 : 0;
      localparam REPEATS = 32 / NARROW_BITS + 1;
      localparam [0:0] HAS_NARROW = (c < 3) ? 1'b1 : 1'b0;

      wire use_narrow = dst_narrow & HAS_NARROW;
      wire [7:0] wide = dst[8*c+:8];
      wire [NARROW_BITS-1:0] narrow = dst[NARROW_LSB+:NARROW_BITS];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REPEATS*NARROW_BITS-1:0] narrow_repeated = {REPEATS{narrow}};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [7:0] value = use_narrow ? {narrow, {(8 - NARROW_BITS) {1'b0}}} : wide;
      wire [31:0] pattern = use_narrow ? narrow_repeated[REPEATS*NARROW_BITS-1-:32] : {4{wide}};
      wire all_ones = use_narrow ? &narrow : &wide;
      reg [2:0] lz;
      integer i;

      always @(*) begin
        lz = 3'd0;
        for (i = 0; i < 8; i = i + 1) begin
          if (value[i]) begin
            lz = 3'd7 - i[2:0];
          end
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] aligned = pattern << lz;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [10:0] frac_rounded = {1'b0, aligned[30:21]} + {10'd0, aligned[20]};
      wire [ 4:0] exp_field = 5'd14 - {2'd0, lz} + {4'd0, frac_rounded[10]};

      always @(posedge clk) begin
        if (en) begin
          if (value == 8'd0) begin
            dst_unorm_s1[16*c+:16] <= 16'h0000;
          end else if (all_ones) begin
            dst_unorm_s1[16*c+:16] <= HALF_ONE;
          end else begin
            dst_unorm_s1[16*c+:16] <= {1'b0, exp_field, frac_rounded[9:0]};
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (en) begin
      dst_raw_s1 <= dst;
      src_s1 <= src;
      constant_s1 <= constant;
      state_s1 <= {
        format,
        blend_enable,
        color_equation,
        alpha_equation,
        src_color_factor,
        dst_color_factor,
        src_alpha_factor,
        dst_alpha_factor
      };
    end
  end

  wire [1:0] format_s1 = state_s1[STATE_W-1-:2];
  wire [COLOR_SAMPLE_W-1:0] dst_s1 = (format_s1 == FMT_RGBA8) ? dst_unorm_s1 :
      (format_s1 == FMT_RGB565) ? {HALF_ONE, dst_unorm_s1[47:0]} : dst_raw_s1;

  // state and operands carried down the pipeline
  reg [STATE_W-1:0] state_pipe[1:PACK_STAGE];
  reg [COLOR_SAMPLE_W-1:0] src_pipe[1:EXTREME_STAGE];
  reg [COLOR_SAMPLE_W-1:0] dst_pipe[1:PRODUCT_STAGE];
  reg [COLOR_SAMPLE_W-1:0] constant_pipe[1:FACTOR_STAGE];

  always @(*) begin
    state_pipe[1]    = state_s1;
    src_pipe[1]      = src_s1;
    dst_pipe[1]      = dst_s1;
    constant_pipe[1] = constant_s1;
  end

  always @(posedge clk) begin : operand_pipe
    integer s;
    if (en) begin
      for (s = 2; s <= PACK_STAGE; s = s + 1) begin
        state_pipe[s] <= state_pipe[s-1];
      end
      for (s = 2; s <= EXTREME_STAGE; s = s + 1) begin
        src_pipe[s] <= src_pipe[s-1];
      end
      for (s = 2; s <= PRODUCT_STAGE; s = s + 1) begin
        dst_pipe[s] <= dst_pipe[s-1];
      end
      for (s = 2; s <= FACTOR_STAGE; s = s + 1) begin
        constant_pipe[s] <= constant_pipe[s-1];
      end
    end
  end

  wire [COLOR_SAMPLE_W-1:0] src_product = src_pipe[PRODUCT_STAGE];
  wire [COLOR_SAMPLE_W-1:0] dst_product = dst_pipe[PRODUCT_STAGE];
  wire [15:0] src_alpha_factor_stage = src_pipe[FACTOR_STAGE][63:48];

  // operand of a factor, taken at the factor stage
  function [15:0] factor_base;
    input [3:0] code;
    input integer channel;
    input [COLOR_SAMPLE_W-1:0] source;
    input [COLOR_SAMPLE_W-1:0] destination;
    input [COLOR_SAMPLE_W-1:0] blend_constant;
    begin
      case (code)
        BF_SRC_COLOR: factor_base = source[16*channel+:16];
        BF_DST_COLOR: factor_base = destination[16*channel+:16];
        BF_SRC_ALPHA: factor_base = source[63:48];
        BF_CONSTANT_COLOR: factor_base = blend_constant[16*channel+:16];
        BF_CONSTANT_ALPHA: factor_base = blend_constant[63:48];
        default: factor_base = destination[63:48];
      endcase
    end
  endfunction

  // one-minus form of a factor; the saturate factor and the unused code
  // take 1 - dst alpha
  function [15:0] factor_one_minus;
    input [3:0] code;
    input integer channel;
    input [COLOR_SAMPLE_W-1:0] source;
    input [COLOR_SAMPLE_W-1:0] destination;
    input [COLOR_SAMPLE_W-1:0] blend_constant;
    begin
      case (code)
        BF_ONE_MINUS_SRC_COLOR: factor_one_minus = source[16*channel+:16];
        BF_ONE_MINUS_DST_COLOR: factor_one_minus = destination[16*channel+:16];
        BF_ONE_MINUS_SRC_ALPHA: factor_one_minus = source[63:48];
        BF_ONE_MINUS_CONSTANT_COLOR: factor_one_minus = blend_constant[16*channel+:16];
        BF_ONE_MINUS_CONSTANT_ALPHA: factor_one_minus = blend_constant[63:48];
        default: factor_one_minus = destination[63:48];
      endcase
    end
  endfunction

  // one-minus of each channel of the destination, and of the source unless
  // the bank makes it
  wire [COLOR_SAMPLE_W-1:0] dst_one_minus;
  wire [COLOR_SAMPLE_W-1:0] src_one_minus;

  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_one_minus
      chd_hp_add u_dst (
          .clk(clk),
          .en (en),
          .a  (HALF_ONE),
          .b  ({~dst_s1[16*c+15], dst_s1[16*c+:15]}),
          .y  (dst_one_minus[16*c+:16])
      );

      if (SHARED_SOURCE) begin : g_shared
        assign src_one_minus[16*c+:16] = source_one_minus[16*c+:16];
      end else begin : g_own
        chd_hp_add u_src (
            .clk(clk),
            .en (en),
            .a  (HALF_ONE),
            .b  ({~src_s1[16*c+15], src_s1[16*c+:15]}),
            .y  (src_one_minus[16*c+:16])
        );
      end
    end
  endgenerate

  // saturate: min(src alpha, 1 - dst alpha), one compare for r, g and b of
  // both factors
  wire [15:0] saturated;

  chd_hp_minmax u_saturate (
      .clk(clk),
      .en (en),
      .max(1'b0),
      .a  (src_alpha_factor_stage),
      .b  (dst_one_minus[63:48]),
      .y  (saturated)
  );

  // factors: sf of channel c at index c, df at index 4 + c
  wire [FACTORS*16-1:0] factor_value;

  generate
    for (f = 0; f < FACTORS; f = f + 1) begin : g_factor
      localparam CHANNEL = f % CHANNELS;
      localparam DESTINATION = f / CHANNELS;
      localparam ALPHA = (CHANNEL == 3) ? 1 : 0;

      localparam CODE_LSB = (ALPHA ? 0 : 8) + ((DESTINATION == 0) ? 4 : 0);

      wire [3:0] code = state_pipe[FACTOR_STAGE][CODE_LSB+:4];
      wire [15:0] base = factor_base(
          code, CHANNEL, src_pipe[FACTOR_STAGE], dst_pipe[FACTOR_STAGE], constant_pipe[FACTOR_STAGE]
      );
      wire [15:0] one_minus = factor_one_minus(
          code, CHANNEL, src_one_minus, dst_one_minus, constant_one_minus
      );
      reg [15:0] pick;
      reg [15:0] pick_s5;
      reg saturate_s5;

      always @(*) begin
        case (code)
          BF_ZERO: pick = 16'h0000;
          BF_ONE: pick = HALF_ONE;
          BF_SRC_COLOR, BF_DST_COLOR, BF_SRC_ALPHA, BF_DST_ALPHA, BF_CONSTANT_COLOR,
              BF_CONSTANT_ALPHA:
          pick = base;
          BF_SRC_ALPHA_SATURATE: pick = ALPHA ? HALF_ONE : one_minus;
          default: pick = one_minus;
        endcase
      end

      always @(posedge clk) begin
        if (en) begin
          pick_s5     <= pick;
          saturate_s5 <= ~ALPHA & (code == BF_SRC_ALPHA_SATURATE);
        end
      end

      assign factor_value[16*f+:16] = saturate_s5 ? saturated : pick_s5;
    end
  endgenerate

  // per channel: products, equation and conversion
  wire [COLOR_SAMPLE_W-1:0] blended;

  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_channel
      localparam ALPHA = (c == 3);

      localparam EQUATION_LSB = ALPHA ? 16 : 19;

      wire [2:0] equation_sum = state_pipe[SUM_STAGE][EQUATION_LSB+:3];
      wire [2:0] equation_product = state_pipe[PRODUCT_STAGE][EQUATION_LSB+:3];
      wire [2:0] equation_result = state_pipe[RESULT_STAGE][EQUATION_LSB+:3];
      wire [15:0] src_term;
      wire [15:0] dst_term;
      wire [15:0] sum;
      wire [15:0] extreme;
      reg [15:0] extreme_pipe[EXTREME_STAGE+1:RESULT_STAGE];
      integer k;

      chd_hp_mul u_src_product (
          .clk(clk),
          .en (en),
          .a  (src_product[16*c+:16]),
          .b  (factor_value[16*c+:16]),
          .y  (src_term)
      );

      chd_hp_mul u_dst_product (
          .clk(clk),
          .en (en),
          .a  (dst_product[16*c+:16]),
          .b  (factor_value[16*(CHANNELS+c)+:16]),
          .y  (dst_term)
      );

      chd_hp_add u_sum (
          .clk(clk),
          .en (en),
          .a  ({src_term[15] ^ (equation_sum == BEQ_REV_SUBTRACT), src_term[14:0]}),
          .b  ({dst_term[15] ^ (equation_sum == BEQ_SUBTRACT), dst_term[14:0]}),
          .y  (sum)
      );

      // min and max are taken at the products, the last stage that carries
      // both operands, and an unblended sample's source rides in their place
      chd_hp_minmax u_extreme (
          .clk(clk),
          .en (en),
          .max(equation_product == BEQ_MAX),
          .a  (src_product[16*c+:16]),
          .b  (dst_product[16*c+:16]),
          .y  (extreme)
      );

      always @(posedge clk) begin
        if (en) begin
          extreme_pipe[EXTREME_STAGE+1] <= state_pipe[EXTREME_STAGE][22] ? extreme :
              src_pipe[EXTREME_STAGE][16*c+:16];
          for (k = EXTREME_STAGE + 2; k <= RESULT_STAGE; k = k + 1) begin
            extreme_pipe[k] <= extreme_pipe[k-1];
          end
        end
      end

      assign blended[16*c+:16] = (~state_pipe[RESULT_STAGE][22] ||
          equation_result == BEQ_MIN || equation_result == BEQ_MAX) ? extreme_pipe[RESULT_STAGE] : sum;
    end
  endgenerate

  // conversion to the target format: one converter per channel serves
  // rgba8 and, at 5, 6 and 5 bits, rgb565. Below 1.0 the halved scaled value
  // stays under 2^(bits+1), so the 8-bit rounding gives the narrow result
  // with its upper bits zero.
  localparam SCALED_W = 11 + 8;
  wire narrow_result = (state_pipe[RESULT_STAGE][STATE_W-1-:2] == FMT_RGB565);
  wire narrow_round = (state_pipe[RESULT_STAGE+1][STATE_W-1-:2] == FMT_RGB565);
  wire [31:0] unorm;
  reg [COLOR_SAMPLE_W-1:0] half_pipe[RESULT_STAGE+1:PACK_STAGE];

  generate
    for (c = 0; c < CHANNELS; c = c + 1) begin : g_to_unorm
      localparam NARROW_BITS = (c == 1) ? 6 : 5;
      localparam [0:0] HAS_NARROW = (c < 3) ? 1'b1 : 1'b0;
      localparam [7:0] NARROW_ONES = (8'd1 << NARROW_BITS) - 8'd1;

      wire [15:0] value = blended[16*c+:16];
      wire value_nan = (value[14:10] == 5'h1F) & (value[9:0] != 0);
      wire value_low = value_nan | value[15];
      wire value_high = ~value_low & (value[14:0] >= 15'h3C00);
      wire [10:0] mant = {value[14:10] != 0, value[9:0]};
      wire [4:0] shift = (value[14:10] == 0) ? 5'd24 : 5'd25 - value[14:10];
      wire [SCALED_W-1:0] mant_shifted = (narrow_result & HAS_NARROW) ?
          {8'd0, mant} << NARROW_BITS : {mant, 8'd0};
      reg [SCALED_W-1:0] scaled_s0;
      reg [4:0] shift_s0;
      reg low_s0;
      reg high_s0;
      reg [7:0] unorm_s1;

      // stage 0: mant * (2^bits - 1)
      always @(posedge clk) begin
        if (en) begin
          scaled_s0 <= mant_shifted - {8'd0, mant};
          shift_s0  <= shift;
          low_s0    <= value_low;
          high_s0   <= value_high;
        end
      end

      // stage 1: floor(scaled * 2^-shift + 1/2)
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SCALED_W-1:0] half_down = scaled_s0 >> (shift_s0 - 5'd1);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [7:0] rounded = half_down[8:1] + {7'd0, half_down[0]};

      always @(posedge clk) begin
        if (en) begin
          if (low_s0) begin
            unorm_s1 <= 8'd0;
          end else if (high_s0) begin
            unorm_s1 <= (narrow_round & HAS_NARROW) ? NARROW_ONES : 8'hFF;
          end else begin
            unorm_s1 <= rounded;
          end
        end
      end

      assign unorm[8*c+:8] = unorm_s1;
    end
  endgenerate

  wire [15:0] unorm565 = {unorm[4:0], unorm[13:8], unorm[20:16]};

  // rgba16f keeps the value with denormals flushed and one quiet nan
  function [15:0] half_store;
    input [15:0] value;
    begin
      if (value[14:10] == 5'h1F && value[9:0] != 0) begin
        half_store = 16'h7E00;
      end else if (value[14:10] == 0) begin
        half_store = {value[15], 15'd0};
      end else begin
        half_store = value;
      end
    end
  endfunction

  always @(posedge clk) begin : half_shift
    integer s;
    if (en) begin
      half_pipe[RESULT_STAGE+1] <= {
        half_store(blended[63:48]),
        half_store(blended[47:32]),
        half_store(blended[31:16]),
        half_store(blended[15:0])
      };
      for (s = RESULT_STAGE + 2; s <= PACK_STAGE; s = s + 1) begin
        half_pipe[s] <= half_pipe[s-1];
      end
    end
  end

  wire [1:0] format_pack = state_pipe[PACK_STAGE][STATE_W-1-:2];

  always @(posedge clk) begin
    if (en) begin
      case (format_pack)
        FMT_RGBA8: result <= {32'd0, unorm};
        FMT_RGB565: result <= {48'd0, unorm565};
        default: result <= half_pipe[PACK_STAGE];
      endcase
    end
  end

endmodule
