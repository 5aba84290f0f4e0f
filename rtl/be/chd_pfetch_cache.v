module chd_pfetch_cache (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_lookup,
    in_key,
    in_slot_meta,
    in_meta,
    in_pass,
    in_base,
    miss_valid,
    miss_ready,
    miss_addr,
    miss_key,
    miss_pass,
    fill_valid,
    fill_data,
    out_valid,
    out_ready,
    out_lookup,
    out_data,
    out_slot_meta,
    out_meta,
    idle
);

  parameter LINES = 64;
  parameter KEY_W = 11;
  parameter DATA_W = 256;
  parameter SLOT_META_W = 11;
  parameter META_W = 2;
  parameter QUEUE_DEPTH = 32;
  parameter MISS_DEPTH = 16;
  parameter [31:0] ADDR_OFFSET = 32'd0;
  parameter ADDR_SHIFT = 6;

  localparam LINE_W = $clog2(LINES);
  localparam HIGH_W = (KEY_W > LINE_W) ? KEY_W - LINE_W : 1;
  localparam PASS_W = 8;
  localparam MISS_COUNT_W = $clog2(MISS_DEPTH + 1);
  localparam ENTRY_W = 2 + 2 + 1 + 1 + 2 * LINE_W + 2 * SLOT_META_W + META_W;
  localparam MISS_W = 32 + KEY_W + PASS_W;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // lookups, up to two per entry, slot 0 first
  input wire in_valid;
  output wire in_ready;
  input wire [1:0] in_lookup;
  input wire [2*KEY_W-1:0] in_key;
  input wire [2*SLOT_META_W-1:0] in_slot_meta;
  input wire [META_W-1:0] in_meta;
  input wire [PASS_W-1:0] in_pass;
  input wire [31:0] in_base;

  // reads for misses, and their data in the same order
  output wire miss_valid;
  input wire miss_ready;
  output wire [31:0] miss_addr;
  output wire [KEY_W-1:0] miss_key;
  output wire [PASS_W-1:0] miss_pass;
  input wire fill_valid;
  input wire [DATA_W-1:0] fill_data;

  // results in entry order
  output wire out_valid;
  input wire out_ready;
  output wire [1:0] out_lookup;
  output wire [2*DATA_W-1:0] out_data;
  output wire [2*SLOT_META_W-1:0] out_slot_meta;
  output wire [META_W-1:0] out_meta;
  output wire idle;

  // lookup stage
  reg l_valid;
  reg [1:0] l_lookup;
  reg [2*KEY_W-1:0] l_key;
  reg [2*SLOT_META_W-1:0] l_slot_meta;
  reg [META_W-1:0] l_meta;
  reg [PASS_W-1:0] l_pass;
  reg [31:0] l_base;

  // tags are written at lookup time, so a later lookup sees every allocation ahead of it
  reg [LINES-1:0] tag_valid;
  reg [HIGH_W-1:0] tag_high[0:LINES-1];
  reg [PASS_W-1:0] tag_pass[0:LINES-1];
  reg [PASS_W-1:0] last_pass;

  wire [KEY_W-1:0] key0 = l_key[0+:KEY_W];
  wire [KEY_W-1:0] key1 = l_key[KEY_W+:KEY_W];
  wire [LINE_W-1:0] line0 = key0[LINE_W-1:0];
  wire [LINE_W-1:0] line1 = key1[LINE_W-1:0];
  wire [HIGH_W-1:0] high0;
  wire [HIGH_W-1:0] high1;

  generate
    if (KEY_W > LINE_W) begin : g_high
      assign high0 = key0[KEY_W-1:LINE_W];
      assign high1 = key1[KEY_W-1:LINE_W];
    end else begin : g_no_high
      assign high0 = 1'b0;
      assign high1 = 1'b0;
    end
  endgenerate

  wire match0 = tag_valid[line0] & (tag_high[line0] == high0) & (tag_pass[line0] == l_pass);
  wire match1 = tag_valid[line1] & (tag_high[line1] == high1) & (tag_pass[line1] == l_pass);
  wire same_line = l_lookup[0] & (line1 == line0);
  wire same_key = same_line & (high1 == high0);
  wire hit0 = l_lookup[0] & match0;
  wire hit1 = l_lookup[1] & (same_line ? same_key : match1);
  wire miss0 = l_lookup[0] & ~hit0;
  wire miss1 = l_lookup[1] & ~hit1;

  // two misses are split over two cycles, slot 0 first
  wire split = miss0 & miss1;
  wire [1:0] take_lookup = split ? 2'b01 : l_lookup;
  wire take_miss = miss0 | miss1;
  wire [KEY_W-1:0] take_miss_key = miss0 ? key0 : key1;
  wire [LINE_W-1:0] take_miss_line = miss0 ? line0 : line1;
  wire [HIGH_W-1:0] take_miss_high = miss0 ? high0 : high1;
  wire take_forward = ~split & miss0 & same_key & l_lookup[1];

  reg [MISS_COUNT_W-1:0] misses_out;
  wire queue_ready;
  wire miss_push_ready;
  wire fill_take;
  wire credit = (misses_out < MISS_DEPTH);

  // a pass change holds the lookup one cycle while the tags clear
  wire pass_change = l_valid & (l_pass != last_pass);
  wire l_fire = l_valid & ~pass_change & queue_ready & (~take_miss | (miss_push_ready & credit));
  wire l_done = l_fire & ~split;

  assign in_ready = ~l_valid | l_done;

  wire in_fire = in_valid & in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_valid    <= 1'b0;
      tag_valid  <= {LINES{1'b0}};
      misses_out <= {MISS_COUNT_W{1'b0}};
      last_pass  <= {PASS_W{1'b0}};
    end else if (flush) begin
      l_valid    <= 1'b0;
      tag_valid  <= {LINES{1'b0}};
      misses_out <= {MISS_COUNT_W{1'b0}};
    end else begin
      if (in_fire) begin
        l_valid <= 1'b1;
      end else if (l_done) begin
        l_valid <= 1'b0;
      end
      if (pass_change) begin
        tag_valid <= {LINES{1'b0}};
        last_pass <= l_pass;
      end else if (l_fire && take_miss) begin
        tag_valid[take_miss_line] <= 1'b1;
      end
      if ((l_fire && take_miss) != fill_take) begin
        misses_out <= fill_take ? misses_out - 1'b1 : misses_out + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      l_lookup    <= in_lookup;
      l_key       <= in_key;
      l_slot_meta <= in_slot_meta;
      l_meta      <= in_meta;
      l_pass      <= in_pass;
      l_base      <= in_base;
    end else if (l_fire && split) begin
      l_lookup <= 2'b10;
    end
    if (l_fire && take_miss) begin
      tag_high[take_miss_line] <= take_miss_high;
      tag_pass[take_miss_line] <= l_pass;
    end
  end

  // miss reads
  wire [31:0] take_miss_addr = l_base + ADDR_OFFSET +
      ({{(32 - KEY_W) {1'b0}}, take_miss_key} << ADDR_SHIFT);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(2):0] miss_level;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fifo #(
      .WIDTH     (MISS_W),
      .DEPTH     (2),
      .GATE_READY(0)
  ) u_miss (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(l_fire & take_miss),
      .push_ready(miss_push_ready),
      .push_data ({take_miss_addr, take_miss_key, l_pass}),
      .pop_valid (miss_valid),
      .pop_ready (miss_ready),
      .pop_data  ({miss_addr, miss_key, miss_pass}),
      .level     (miss_level)
  );

  // entries waiting for their data
  wire q_valid;
  wire [1:0] q_lookup;
  wire [1:0] q_hit;
  wire q_miss;
  wire q_forward;
  wire [LINE_W-1:0] q_line0;
  wire [LINE_W-1:0] q_line1;
  wire [2*SLOT_META_W-1:0] q_slot_meta;
  wire [META_W-1:0] q_meta;
  wire q_pop;
  wire [$clog2(QUEUE_DEPTH):0] queue_level;

  chd_fifo_ram #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH),
      .GATE_READY(0)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .push_valid(l_fire),
      .push_ready(queue_ready),
      .push_data({
        take_lookup, hit1 & ~split, hit0, take_miss, take_forward, line1, line0, l_slot_meta, l_meta
      }),
      .pop_valid(q_valid),
      .pop_ready(q_pop),
      .pop_data({q_lookup, q_hit, q_miss, q_forward, q_line1, q_line0, q_slot_meta, q_meta}),
      .level(queue_level)
  );

  // fills in miss order; the miss count bounds them, so push_ready is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire fill_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fill_head_valid;
  wire [DATA_W-1:0] fill_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(MISS_DEPTH):0] fill_level;
  /* verilator lint_on UNUSEDSIGNAL */

  chd_fifo_ram #(
      .WIDTH     (DATA_W),
      .DEPTH     (MISS_DEPTH),
      .GATE_READY(0)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(fill_valid & ~flush),
      .push_ready(fill_ready),
      .push_data (fill_data),
      .pop_valid (fill_head_valid),
      .pop_ready (fill_take),
      .pop_data  (fill_head),
      .level     (fill_level)
  );

  // head stage: read hits, write the fill, data in the next cycle
  reg h_valid;
  reg [1:0] h_lookup;
  reg [1:0] h_hit;
  reg h_forward;
  reg [DATA_W-1:0] h_fill;
  reg [2*SLOT_META_W-1:0] h_slot_meta;
  reg [META_W-1:0] h_meta;

  wire h_free = ~h_valid | out_ready;

  assign q_pop = q_valid & h_free & (~q_miss | fill_head_valid) & ~flush;
  assign fill_take = q_pop & q_miss;

  wire [LINE_W-1:0] fill_line = (q_lookup[0] & ~q_hit[0]) ? q_line0 : q_line1;
  wire [DATA_W-1:0] ram_data0;
  wire [DATA_W-1:0] ram_data1;

  // two copies give two reads per clock
  chd_ram_1r1w #(
      .WIDTH     (DATA_W),
      .DEPTH     (LINES),
      .LANE_WIDTH(DATA_W)
  ) u_data0 (
      .clk    (clk),
      .wr_en  (fill_take),
      .wr_addr(fill_line),
      .wr_data(fill_head),
      .wr_mask(1'b1),
      .rd_en  (q_pop & q_hit[0]),
      .rd_addr(q_line0),
      .rd_data(ram_data0)
  );

  chd_ram_1r1w #(
      .WIDTH     (DATA_W),
      .DEPTH     (LINES),
      .LANE_WIDTH(DATA_W)
  ) u_data1 (
      .clk    (clk),
      .wr_en  (fill_take),
      .wr_addr(fill_line),
      .wr_data(fill_head),
      .wr_mask(1'b1),
      .rd_en  (q_pop & q_hit[1]),
      .rd_addr(q_line1),
      .rd_data(ram_data1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
    end else if (flush) begin
      h_valid <= 1'b0;
    end else if (h_free) begin
      h_valid <= q_pop;
    end
  end

  always @(posedge clk) begin
    if (q_pop) begin
      h_lookup    <= q_lookup;
      h_hit       <= q_hit;
      h_forward   <= q_forward;
      h_fill      <= fill_head;
      h_slot_meta <= q_slot_meta;
      h_meta      <= q_meta;
    end
  end

  assign out_valid = h_valid;
  assign out_lookup = h_lookup;
  assign out_data[0+:DATA_W] = h_hit[0] ? ram_data0 : h_fill;
  assign out_data[DATA_W+:DATA_W] = (h_hit[1] & ~h_forward) ? ram_data1 : h_fill;
  assign out_slot_meta = h_slot_meta;
  assign out_meta = h_meta;

  assign idle = ~l_valid & ~q_valid & ~h_valid & ~miss_valid & (queue_level == 0);

endmodule
