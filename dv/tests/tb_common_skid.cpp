#include "Vchd_skid.h"
#include "unit_bench.h"

using unit::Bits;

namespace {

constexpr int kWidth = 16;

struct Skid {
  unit::Bench& bench;
  Vchd_skid& dut;
  std::deque<Bits> expected;
  bool holding = false;
  Bits offered{kWidth};
  // with GATE_READY=0 in_ready stays high in reset, and a beat offered then
  // must not be taken
  bool gated = true;
  long accepted = 0;
  long delivered = 0;

  void reset(int cycles) {
    // a falling edge is needed for the asynchronous reset to act at time zero
    dut.rst_n = 1;
    dut.eval();
    dut.rst_n = 0;
    dut.in_valid = !gated;
    unit::put(dut.in_data, bench.random_bits(kWidth));
    dut.out_ready = 0;
    dut.eval();
    bench.check((gated ? !dut.in_ready : true) && !dut.out_valid, "ready or valid high in reset");
    for (int i = 0; i < cycles; ++i) {
      dut.out_ready = bench.chance(50);
      unit::rising_edge(bench.context(), dut);
      bench.check((gated ? !dut.in_ready : dut.in_ready) && !dut.out_valid,
                  "ready or valid wrong in reset");
    }
    dut.in_valid = 0;
    dut.out_ready = 0;
    expected.clear();
    holding = false;
    dut.rst_n = 1;
    dut.eval();
    bench.check(dut.in_ready, "not ready in the first cycle after reset");
  }

  // in_percent and out_percent set the valid and ready rates
  void cycle(int in_percent, int out_percent) {
    if (!holding && bench.chance(in_percent)) {
      offered = bench.random_bits(kWidth);
      holding = true;
    }
    dut.in_valid = holding;
    unit::put(dut.in_data, offered);
    dut.out_ready = bench.chance(out_percent);
    dut.eval();

    if (dut.out_valid && dut.out_ready) {
      Bits got = unit::get(dut.out_data, kWidth);
      bench.check(!expected.empty(), "output beat with nothing held");
      if (!expected.empty()) {
        bench.check(got == expected.front(),
                    "out_data " + got.hex() + " expected " + expected.front().hex());
        expected.pop_front();
      }
      ++delivered;
    }
    if (dut.in_valid && dut.in_ready) {
      expected.push_back(offered);
      holding = false;
      ++accepted;
    }
    unit::rising_edge(bench.context(), dut);
  }
};

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_skid dut{bench.context()};
  // inputs start random, so the clock must be low before the first edge
  dut.clk = 0;
  dut.eval();
  Skid skid{bench, dut};
  skid.gated = bench.plusarg("gate_ready", "1") != "0";
  skid.reset(3);

  if (bench.test() == "random") {
    for (int i = 0; i < 20000; ++i) skid.cycle(bench.chance(50) ? 90 : 40, bench.chance(50) ? 90 : 30);
  } else if (bench.test() == "stream") {
    // one beat per clock once the output register is full
    for (int i = 0; i < 4; ++i) skid.cycle(100, 100);
    long before = skid.delivered;
    for (int i = 0; i < 1000; ++i) skid.cycle(100, 100);
    bench.check(skid.delivered - before == 1000, "stream below one beat per clock");
  } else if (bench.test() == "reset") {
    // reset in mid-traffic, then offer a beat in the first cycle after it
    for (int round = 0; round < 50; ++round) {
      int busy = 1 + bench.below(40);
      for (int i = 0; i < busy; ++i) skid.cycle(80, 50);
      skid.reset(1 + bench.below(3));
      long before = skid.delivered;
      for (int i = 0; i < 20; ++i) skid.cycle(100, 100);
      bench.check(skid.delivered - before >= 18, "slow start after reset");
    }
  } else {
    bench.check(false, "unknown test " + bench.test());
  }

  // drain
  for (int i = 0; i < 10; ++i) skid.cycle(0, 100);
  bench.check(skid.expected.empty(), "beats lost in the skid buffer");
  dut.final();
  return bench.finish();
}
