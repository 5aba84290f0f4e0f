module chd_fe_faults_checker #(
    parameter SOURCES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [SOURCES-1:0] source_valid,
    input logic [SOURCES-1:0] queue_room,
    input logic fault_valid
);

  // every report finds room in its queue
  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (source_valid & ~queue_room) == 0);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !fault_valid);

endmodule

bind chd_fe_faults chd_fe_faults_checker #(.SOURCES(SOURCES)) u_chd_fe_faults_checker (.*);
