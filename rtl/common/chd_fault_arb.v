module chd_fault_arb (
    clk,
    rst_n,
    source_valid,
    source_record,
    source_ready,
    source_free,
    out_ready,
    out_valid,
    out_record,
    arb_quiet
);

  parameter SOURCES = 3;
  parameter WIDTH = 64;
  // per source, eight bits each, source 0 lowest
  parameter [SOURCES*8-1:0] DEPTH = {SOURCES{8'd4}};
  parameter [SOURCES*8-1:0] SLACK = {SOURCES{8'd1}};
  // a ready that faces no port of the block need not be low in reset
  parameter GATE_READY = 1;

  localparam INDEX_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  input wire clk;
  input wire rst_n;

  // one-cycle reports, each source held while its ready is low
  input wire [SOURCES-1:0] source_valid;
  input wire [SOURCES*WIDTH-1:0] source_record;
  output wire [SOURCES-1:0] source_ready;
  output wire [SOURCES-1:0] source_free;

  // one record a clock, sent only after a cycle of out_ready
  input wire out_ready;
  output reg out_valid;
  output reg [WIDTH-1:0] out_record;
  output wire arb_quiet;

  wire [SOURCES-1:0] held_valid;
  wire [SOURCES-1:0] held_pop;
  wire [SOURCES*WIDTH-1:0] held_record;
  wire [SOURCES-1:0] held_empty;

  // source queues
  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      localparam integer QUEUE_DEPTH = {24'd0, DEPTH[s*8+:8]};
      localparam LEVEL_W = $clog2(QUEUE_DEPTH) + 1;
      localparam [7:0] ROOM = DEPTH[s*8+:8] - SLACK[s*8+:8];

      wire [LEVEL_W-1:0] level;

      chd_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (1'b0),
          .push_valid(source_valid[s]),
          .push_ready(source_free[s]),
          .push_data (source_record[s*WIDTH+:WIDTH]),
          .pop_valid (held_valid[s]),
          .pop_ready (held_pop[s]),
          .pop_data  (held_record[s*WIDTH+:WIDTH]),
          .level     (level)
      );

      // the slack counts the reports a source may still push after its ready
      // falls
      wire room = ({{(8 - LEVEL_W) {1'b0}}, level} < ROOM);

      if (GATE_READY) begin : g_gated
        assign source_ready[s] = room & rst_n;
      end else begin : g_register
        assign source_ready[s] = room;
      end
      assign held_empty[s] = (level == {LEVEL_W{1'b0}});
    end
  endgenerate

  // round robin after the last source served
  reg [INDEX_W-1:0] last_served;
  reg found;
  reg [INDEX_W-1:0] chosen;
  integer offset;
  integer candidate;

  always @(*) begin
    found  = 1'b0;
    chosen = {INDEX_W{1'b0}};
    for (offset = SOURCES; offset > 0; offset = offset - 1) begin
      candidate = {{(32 - INDEX_W) {1'b0}}, last_served} + offset;
      if (candidate >= SOURCES) begin
        candidate = candidate - SOURCES;
      end
      if (held_valid[candidate]) begin
        found  = 1'b1;
        chosen = candidate[INDEX_W-1:0];
      end
    end
  end

  wire send = found & out_ready;

  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_pop
      localparam [INDEX_W-1:0] SOURCE = s;
      assign held_pop[s] = send & (chosen == SOURCE);
    end
  endgenerate

  // output record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_served <= {INDEX_W{1'b0}};
      out_valid   <= 1'b0;
    end else begin
      out_valid <= send;
      if (send) begin
        last_served <= chosen;
      end
    end
  end

  always @(posedge clk) begin
    if (send) begin
      out_record <= held_record[chosen*WIDTH+:WIDTH];
    end
  end

  assign arb_quiet = ~|source_valid & (&held_empty) & ~out_valid;

endmodule
