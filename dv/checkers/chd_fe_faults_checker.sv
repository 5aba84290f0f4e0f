module chd_fe_faults_checker #(
    parameter SOURCES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic abort_q,
    input logic setup_quiet,
    input logic [SOURCES-1:0] push,
    input logic [SOURCES-1:0] source_ready,
    input logic framing_pending,
    input logic fault_report,
    input logic fault_valid,
    input logic faults_quiet
);

  // a framing report waits for setup to be quiet three clocks, and never
  // enters behind the abort, so records of the command stream keep ring order
  a_framing_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      push[0] |-> framing_pending && !abort_q && $past(setup_quiet) && $past(setup_quiet, 2) &&
      $past(setup_quiet, 3));

  // the framing source is never held off from outside
  a_framing_ready :
  assert property (@(posedge clk) disable iff (!rst_n) source_ready[0]);

  // both flags show the clock before
  a_report :
  assert property (@(posedge clk) disable iff (!rst_n) fault_report == $past(|push));

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      faults_quiet |-> !fault_valid && !framing_pending && !push[0] && $past(push == 0));

  // setup and mask writes held on their response channels while their queues are
  // nearly full
  c_setup_held :
  cover property (@(posedge clk) disable iff (!rst_n) !source_ready[1]);
  c_mask_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) !source_ready[2]);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !fault_valid && !framing_pending);

endmodule

bind chd_fe_faults chd_fe_faults_checker #(.SOURCES(SOURCES)) u_chd_fe_faults_checker (.*);
