module chd_walk_iter #(
    parameter WIDTH  = 64,
    parameter SLOTS  = 2,
    parameter META_W = 1
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           flush,
    input  wire                           in_valid,
    output wire                           in_ready,
    input  wire [              WIDTH-1:0] in_word,
    input  wire                           in_marker,
    input  wire [             META_W-1:0] in_meta,
    output wire                           out_valid,
    input  wire                           out_ready,
    output reg  [SLOTS*$clog2(WIDTH)-1:0] out_index,
    output wire [              SLOTS-1:0] out_index_valid,
    output wire                           out_marker,
    output wire                           out_last,
    output wire [             META_W-1:0] out_meta,
    output wire                           idle
);

  localparam INDEX_W = $clog2(WIDTH);
  localparam [WIDTH-1:0] ONE = {{(WIDTH - 1) {1'b0}}, 1'b1};

  // stage 1: remaining bits
  reg                        word_valid_s1;
  reg  [          WIDTH-1:0] word_s1;
  reg                        marker_s1;
  reg  [         META_W-1:0] meta_s1;

  // stage 2: lowest bits as one-hot masks
  reg                        valid_s2;
  reg  [    SLOTS*WIDTH-1:0] hot_s2;
  reg                        marker_s2;
  reg                        last_s2;
  reg  [         META_W-1:0] meta_s2;

  // isolate the lowest set bits of the remaining word
  wire [(SLOTS+1)*WIDTH-1:0] remain;
  wire [    SLOTS*WIDTH-1:0] hot_s1;

  assign remain[0+:WIDTH] = marker_s1 ? {WIDTH{1'b0}} : word_s1;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire [WIDTH-1:0] current = remain[s*WIDTH+:WIDTH];
      assign hot_s1[s*WIDTH+:WIDTH]     = current & (~current + ONE);
      assign remain[(s+1)*WIDTH+:WIDTH] = current & ~hot_s1[s*WIDTH+:WIDTH];
    end
  endgenerate

  wire [WIDTH-1:0] rest_s1 = remain[SLOTS*WIDTH+:WIDTH];

  wire empty_s1 = ~marker_s1 & (word_s1 == {WIDTH{1'b0}});
  wire done_s1 = (rest_s1 == {WIDTH{1'b0}});
  wire free_s2 = ~valid_s2 | out_ready;
  wire step_s1 = word_valid_s1 & (free_s2 | empty_s1);
  wire emit_s1 = step_s1 & ~empty_s1;

  assign in_ready = ~word_valid_s1 | (step_s1 & done_s1);

  wire in_fire = in_valid & in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s1 <= 1'b0;
      valid_s2      <= 1'b0;
    end else if (flush) begin
      word_valid_s1 <= 1'b0;
      valid_s2      <= 1'b0;
    end else begin
      if (in_fire) begin
        word_valid_s1 <= 1'b1;
      end else if (step_s1 && done_s1) begin
        word_valid_s1 <= 1'b0;
      end
      if (free_s2) begin
        valid_s2 <= emit_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      word_s1   <= in_word;
      marker_s1 <= in_marker;
      meta_s1   <= in_meta;
    end else if (step_s1) begin
      word_s1 <= rest_s1;
    end
    if (free_s2 && emit_s1) begin
      hot_s2    <= hot_s1;
      marker_s2 <= marker_s1;
      last_s2   <= done_s1;
      meta_s2   <= meta_s1;
    end
  end

  // encode the one-hot masks
  integer slot_e;
  integer bit_e;
  always @(*) begin
    out_index = {SLOTS * INDEX_W{1'b0}};
    for (slot_e = 0; slot_e < SLOTS; slot_e = slot_e + 1) begin
      for (bit_e = 0; bit_e < WIDTH; bit_e = bit_e + 1) begin
        if (hot_s2[slot_e*WIDTH+bit_e]) begin
          out_index[slot_e*INDEX_W+:INDEX_W] = out_index[slot_e*INDEX_W+:INDEX_W] |
              bit_e[INDEX_W-1:0];
        end
      end
    end
  end

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_index_valid
      assign out_index_valid[s] = (hot_s2[s*WIDTH+:WIDTH] != {WIDTH{1'b0}});
    end
  endgenerate

  assign out_valid  = valid_s2;
  assign out_marker = marker_s2;
  assign out_last   = last_s2;
  assign out_meta   = meta_s2;
  assign idle       = ~word_valid_s1 & ~valid_s2;

endmodule
