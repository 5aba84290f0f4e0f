// coverage builds only (scripts/run_tests.py --coverage); writes the file
// named by +verilator+coverage+file+ when the testbench calls final()
module chd_coverage_dump;
  final $c("Verilated::threadContextp()->coveragep()->write();");
endmodule

bind `CHD_COVERAGE_TOP chd_coverage_dump coverage_dump ();
