module chd_fe_faults #(
    parameter SOURCES = 4
) (
    input wire clk,
    input wire rst_n,

    // one-cycle reports, source 0 lowest
    input wire [   SOURCES-1:0] source_valid,
    input wire [ SOURCES*8-1:0] source_code,
    input wire [ SOURCES*8-1:0] source_pass,
    input wire [SOURCES*16-1:0] source_prim,
    input wire [SOURCES*32-1:0] source_addr,
    // reports a source lost before they reached it
    input wire [         1:0] source_dropped,

    // one record per clock to the fault log
    output reg         fault_valid,
    output reg  [ 7:0] fault_code,
    output reg  [ 7:0] fault_pass,
    output reg  [15:0] fault_prim,
    output reg  [31:0] fault_addr,
    output reg  [ 2:0] fault_dropped,
    output wire        faults_quiet
);

  localparam RECORD_W = 8 + 8 + 16 + 32;
  localparam DEPTH = 8;
  localparam INDEX_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  // every source queues its own reports, so reports of one cycle are never
  // merged; the queues are served in turn
  wire [SOURCES-1:0] held_valid;
  wire [SOURCES-1:0] held_pop;
  wire [SOURCES*RECORD_W-1:0] held_record;
  wire [SOURCES-1:0] held_empty;
  wire [SOURCES-1:0] queue_room;
  reg [INDEX_W-1:0] last_served;

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      wire [$clog2(DEPTH):0] level;

      // a full queue drops the report and counts it as lost
      wire push_ready;

      assign queue_room[s] = push_ready;

      chd_fifo #(
          .WIDTH(RECORD_W),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .flush(1'b0),
          .push_valid(source_valid[s]),
          .push_ready(push_ready),
          .push_data({
            source_code[s*8+:8], source_pass[s*8+:8], source_prim[s*16+:16], source_addr[s*32+:32]
          }),
          .pop_valid(held_valid[s]),
          .pop_ready(held_pop[s]),
          .pop_data(held_record[s*RECORD_W+:RECORD_W]),
          .level(level)
      );

      assign held_empty[s] = level == 0;
    end
  endgenerate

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

  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_pop
      localparam [INDEX_W-1:0] SOURCE = s;
      assign held_pop[s] = found & (chosen == SOURCE);
    end
  endgenerate

  // reports refused by a full queue
  wire [SOURCES-1:0] refused = source_valid & ~queue_room;
  reg [2:0] refused_count;
  integer r;

  always @(*) begin
    refused_count = {1'b0, source_dropped};
    for (r = 0; r < SOURCES; r = r + 1) begin
      refused_count = refused_count + {2'b00, refused[r]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_dropped <= 3'd0;
    end else begin
      fault_dropped <= refused_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_served <= {INDEX_W{1'b0}};
      fault_valid <= 1'b0;
      fault_code  <= 8'd0;
      fault_pass  <= 8'd0;
      fault_prim  <= 16'd0;
      fault_addr  <= 32'd0;
    end else begin
      fault_valid <= found;
      if (found) begin
        last_served <= chosen;
        {fault_code, fault_pass, fault_prim, fault_addr} <= held_record[chosen*RECORD_W+:RECORD_W];
      end
    end
  end

  // a report arriving this cycle counts, since its unit may already read quiet
  assign faults_quiet = ~(|source_valid) & (source_dropped == 2'd0) & (&held_empty) & ~fault_valid &
      (fault_dropped == 3'd0);

endmodule
