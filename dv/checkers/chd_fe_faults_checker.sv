module chd_fe_faults_checker #(
    parameter SOURCES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [SOURCES-1:0] source_valid,
    input logic [SOURCES-1:0] queue_room,
    input logic fault_valid,
    input logic [1:0] source_dropped,
    input logic [2:0] fault_dropped
);

  // a report refused by a full queue, or lost before it, is counted the next cycle
  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      1 |=> fault_dropped == 3'($countones($past(source_valid & ~queue_room))) + 3'($past(source_dropped)));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !fault_valid);

endmodule

bind chd_fe_faults chd_fe_faults_checker #(.SOURCES(SOURCES)) u_chd_fe_faults_checker (.*);
