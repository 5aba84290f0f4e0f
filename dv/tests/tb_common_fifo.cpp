#include "Vchd_fifo.h"
#include "unit_bench.h"

using unit::Bits;

namespace {

constexpr int kWidth = 12;

struct Fifo {
  unit::Bench& bench;
  Vchd_fifo& dut;
  int depth;
  std::deque<Bits> expected;
  bool holding = false;
  Bits offered{kWidth};
  long pushed = 0;
  long popped = 0;

  void reset(int cycles) {
    // a falling edge is needed for the asynchronous reset to act at time zero
    dut.rst_n = 1;
    dut.eval();
    dut.rst_n = 0;
    dut.flush = 0;
    dut.push_valid = 0;
    dut.pop_ready = 0;
    dut.eval();
    for (int i = 0; i <= cycles; ++i) {
      bench.check(!dut.push_ready && !dut.pop_valid && dut.level == 0, "not quiet in reset");
      if (i < cycles) unit::rising_edge(bench.context(), dut);
    }
    expected.clear();
    holding = false;
    dut.rst_n = 1;
    dut.eval();
    bench.check(dut.push_ready, "not ready in the first cycle after reset");
  }

  void cycle(int push_percent, int pop_percent, int flush_percent) {
    if (!holding && bench.chance(push_percent)) {
      offered = bench.random_bits(kWidth);
      holding = true;
    }
    dut.push_valid = holding;
    unit::put(dut.push_data, offered);
    dut.pop_ready = bench.chance(pop_percent);
    dut.flush = bench.chance(flush_percent);
    dut.eval();

    bench.check(static_cast<size_t>(dut.level) == expected.size(),
                "level " + std::to_string(dut.level) + " expected " +
                    std::to_string(expected.size()));
    bench.check(dut.pop_valid == !expected.empty(), "pop_valid does not match the contents");
    if (dut.pop_valid && !expected.empty()) {
      Bits head = unit::get(dut.pop_data, kWidth);
      bench.check(head == expected.front(),
                  "pop_data " + head.hex() + " expected " + expected.front().hex());
    }

    bool push = dut.push_valid && dut.push_ready;
    bool pop = dut.pop_valid && dut.pop_ready;
    if (dut.flush) {
      expected.clear();
    } else {
      if (pop && !expected.empty()) {
        expected.pop_front();
        ++popped;
      }
      if (push) {
        expected.push_back(offered);
        ++pushed;
      }
    }
    if (push) holding = false;
    unit::rising_edge(bench.context(), dut);

    if (!dut.flush) {
      bench.check(dut.push_ready == (expected.size() < static_cast<size_t>(depth)),
                  "push_ready does not match the level");
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_fifo dut{bench.context()};
  // inputs start random, so the clock must be low before the first edge
  dut.clk = 0;
  dut.eval();
  int depth = std::stoi(bench.plusarg("depth", "0"));
  Fifo fifo{bench, dut, depth};
  bench.check(depth > 0, "+depth= must give the bench's DEPTH");
  fifo.reset(2);

  if (bench.test() == "random") {
    for (int phase = 0; phase < 200; ++phase) {
      int push = static_cast<int>(bench.below(101));
      int pop = static_cast<int>(bench.below(101));
      for (int i = 0; i < 100; ++i) fifo.cycle(push, pop, 1);
    }
  } else if (bench.test() == "fill") {
    // fill to full, hold, then drain while pushing, then empty
    for (int round = 0; round < 20; ++round) {
      for (int i = 0; i < depth + 4; ++i) fifo.cycle(100, 0, 0);
      bench.check(static_cast<int>(dut.level) == depth && !dut.push_ready, "did not fill");
      long before = fifo.popped;
      for (int i = 0; i < 4 * depth; ++i) fifo.cycle(100, 100, 0);
      bench.check(fifo.popped - before >= 4 * depth - 1, "full FIFO below one entry per clock");
      for (int i = 0; i < depth + 4; ++i) fifo.cycle(0, 100, 0);
      bench.check(dut.level == 0 && !dut.pop_valid, "did not empty");
    }
  } else if (bench.test() == "flush") {
    for (int i = 0; i < 20000; ++i) fifo.cycle(70, 40, 8);
  } else if (bench.test() == "reset") {
    for (int round = 0; round < 50; ++round) {
      int busy = 1 + bench.below(3 * depth);
      for (int i = 0; i < busy; ++i) fifo.cycle(80, 40, 0);
      fifo.reset(1 + bench.below(3));
      long before = fifo.pushed;
      for (int i = 0; i < 20; ++i) fifo.cycle(100, 100, 0);
      bench.check(fifo.pushed - before >= 18, "slow start after reset");
    }
  } else {
    bench.check(false, "unknown test " + bench.test());
  }

  for (int i = 0; i < depth + 4; ++i) fifo.cycle(0, 100, 0);
  bench.check(fifo.expected.empty(), "entries left in the FIFO");
  dut.final();
  return bench.finish();
}
