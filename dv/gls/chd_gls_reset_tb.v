`timescale 1ns / 1ps

module chd_gls_reset_tb;

  localparam real CLOCK_PERIOD = 1.739;
  localparam integer X_CYCLES = 2;
  localparam integer RESET_CYCLES = 16;
  localparam integer RUN_CYCLES = 64;

  reg clk;
  reg rst_n;
  integer errors;
  integer cycle;
  reg checking;

  task check_known;
    input [8*40-1:0] name;
    input parity;
    begin
      if (parity !== 1'b0 && parity !== 1'b1) begin
        if (errors < 20) begin
          $display("cycle %0d: %0s is unknown (%s)", cycle, name, rst_n ? "after reset" : "in reset");
        end
        errors = errors + 1;
      end
    end
  endtask

`include "chd_gls_ports.vh"

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2.0) clk = ~clk;
  end

  // Every flip-flop, rst_n and every input start unknown. The inputs are then
  // held idle, the reset is asserted, and it is released on a falling edge as
  // the synchronizer outside the block would.
  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'bx;
    repeat (X_CYCLES) @(negedge clk);
    hold_inputs_idle;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    check_control_outputs;
    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_control_outputs;
    end
    if (errors == 0) begin
      $display("%0d control outputs known in reset and for %0d cycles after it", CONTROL_OUTPUTS,
               RUN_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d unknown control output samples", errors);
    end
    $finish;
  end

endmodule
