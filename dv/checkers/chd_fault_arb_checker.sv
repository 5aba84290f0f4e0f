module chd_fault_arb_checker #(
    parameter SOURCES = 3,
    parameter WIDTH = 64,
    parameter INDEX_W = 2,
    parameter GATE_READY = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [SOURCES-1:0] source_valid,
    input logic [SOURCES*WIDTH-1:0] source_record,
    input logic [SOURCES-1:0] source_ready,
    input logic [SOURCES-1:0] source_free,
    input logic out_ready,
    input logic out_valid,
    input logic [WIDTH-1:0] out_record,
    input logic arb_quiet,
    input logic [INDEX_W-1:0] last_served
);

  logic [WIDTH-1:0] expected[SOURCES][$];
  logic held_any;
  logic sent_extra;
  logic sent_wrong;

  // reference queues: a record out must be the oldest of the source served,
  // checked a clock later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SOURCES; s++) expected[s].delete();
      sent_extra <= 1'b0;
      sent_wrong <= 1'b0;
    end else begin
      sent_extra <= out_valid && expected[last_served].size() == 0;
      sent_wrong <= out_valid && expected[last_served].size() != 0 && expected[last_served][0] != out_record;
      if (out_valid && expected[last_served].size() != 0) void'(expected[last_served].pop_front());
      for (int s = 0; s < SOURCES; s++) begin
        if (source_valid[s]) expected[s].push_back(source_record[s*WIDTH+:WIDTH]);
      end
    end
  end

  always_comb begin
    held_any = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      if (expected[s].size() != 0) held_any = 1'b1;
    end
  end

  // nothing lost: every report finds room in its queue
  a_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (source_valid & ~source_free) == 0);

  // nothing duplicated, and each source in the order raised
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) !sent_extra);
  a_source_order :
  assert property (@(posedge clk) disable iff (!rst_n) !sent_wrong);

  // a quiet arbiter holds nothing
  a_quiet_empty :
  assert property (@(posedge clk) disable iff (!rst_n) arb_quiet |=> !held_any);

  // a record goes out only after a cycle of out_ready
  a_out_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(out_ready));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid && (source_ready == 0 || GATE_READY == 0));

  c_all_sources :
  cover property (@(posedge clk) disable iff (!rst_n) &source_valid);
  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) source_ready != {SOURCES{1'b1}});

endmodule

bind chd_fault_arb chd_fault_arb_checker #(
    .SOURCES(SOURCES),
    .WIDTH  (WIDTH),
    .INDEX_W(INDEX_W),
    .GATE_READY(GATE_READY)
) u_chd_fault_arb_checker (
    .*
);
