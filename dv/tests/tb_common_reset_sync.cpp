#include "Vchd_reset_sync.h"
#include "unit_bench.h"

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_reset_sync dut{bench.context()};
  // inputs start random, so the clock must be low before the first edge
  dut.clk = 0;
  dut.rst_n_in = 1;
  dut.eval();
  if (bench.test() != "random") bench.check(false, "unknown test " + bench.test());

  // the output must drop with the input, between clock edges, and rise on
  // the second rising edge after the input rises
  int high_edges = 0;
  bool started = false;
  for (int i = 0; i < 5000; ++i) {
    if (bench.chance(10)) {
      bool level = bench.chance(60);
      if (!level || !dut.rst_n_in) high_edges = 0;
      dut.rst_n_in = level;
      dut.eval();
      if (!level) {
        started = true;
        bench.check(!dut.rst_n_out, "output did not follow the input low at once");
      }
    }
    unit::rising_edge(bench.context(), dut);
    if (dut.rst_n_in) ++high_edges;
    if (started) {
      bool expected = dut.rst_n_in && high_edges >= 2;
      bench.check(dut.rst_n_out == expected,
                  "rst_n_out " + std::to_string(dut.rst_n_out) + " after " +
                      std::to_string(high_edges) + " edges with the input high");
    }
  }
  bench.check(started, "reset never asserted");
  dut.final();
  return bench.finish();
}
