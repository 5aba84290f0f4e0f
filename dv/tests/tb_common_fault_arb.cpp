#include "Vchd_fault_arb.h"
#include "unit_bench.h"

using unit::Bits;

namespace {

constexpr int kSources = 5;
constexpr int kWidth = 64;
constexpr int kDepth = 4;
constexpr int kSlack = 1;

struct Arbiter {
  unit::Bench& bench;
  Vchd_fault_arb& dut;
  std::deque<uint64_t> held[kSources];
  int last_served = 0;
  bool sent = false;
  uint64_t sent_record = 0;
  uint64_t serial = 0;
  long raised = 0;
  long delivered = 0;
  long all_at_once = 0;
  // with GATE_READY=0 every ready stays high in reset, and a report raised
  // then must not be kept
  bool gated = true;

  void reset() {
    const uint32_t every = (1u << kSources) - 1;
    dut.rst_n = 1;
    dut.eval();
    dut.rst_n = 0;
    dut.source_valid = gated ? 0 : every;
    dut.out_ready = 0;
    dut.eval();
    bench.check((gated ? dut.source_ready == 0 : dut.source_ready == every) && !dut.out_valid,
                "ready or valid wrong in reset");
    unit::rising_edge(bench.context(), dut);
    dut.source_valid = 0;
    dut.rst_n = 1;
    dut.eval();
    for (auto& queue : held) queue.clear();
    last_served = 0;
    sent = false;
  }

  // a record names its source and a serial number, so a swap shows
  uint64_t record_of(int source) { return (static_cast<uint64_t>(source) << 56) | (++serial & 0xffffffffffffull); }

  // raise: the sources that report this clock, each only while its ready is high
  void cycle(uint32_t raise, bool out_ready) {
    dut.out_ready = out_ready;
    dut.eval();

    // outputs of the previous clock's choice
    bench.check(dut.out_valid == sent, "out_valid " + std::to_string(dut.out_valid) + " expected " +
                                           std::to_string(sent));
    if (dut.out_valid && sent) {
      const uint64_t got = unit::get(dut.out_record, kWidth).low64();
      bench.check(got == sent_record, "record " + std::to_string(got >> 56) + "." +
                                          std::to_string(got & 0xffffff) + " expected " +
                                          std::to_string(sent_record >> 56) + "." +
                                          std::to_string(sent_record & 0xffffff));
      ++delivered;
    }

    uint32_t valid = 0;
    Bits records(kSources * kWidth);
    uint64_t pushed[kSources] = {0};
    for (int s = 0; s < kSources; ++s) {
      const bool ready = (dut.source_ready >> s) & 1u;
      bench.check(ready == (static_cast<int>(held[s].size()) < kDepth - kSlack),
                  "source " + std::to_string(s) + " ready " + std::to_string(ready) + " with " +
                      std::to_string(held[s].size()) + " held");
      if (((raise >> s) & 1u) && ready) {
        valid |= 1u << s;
        pushed[s] = record_of(s);
        records.place(s * kWidth, unit::from_u64(kWidth, pushed[s]));
      }
    }
    dut.source_valid = valid;
    unit::put(dut.source_record, records);
    dut.eval();
    if (valid == (1u << kSources) - 1) ++all_at_once;

    // round robin from the source after the last one served
    sent = false;
    if (out_ready) {
      for (int step = 1; step <= kSources && !sent; ++step) {
        const int s = (last_served + step) % kSources;
        if (held[s].empty()) continue;
        sent = true;
        sent_record = held[s].front();
        held[s].pop_front();
        last_served = s;
      }
    }
    for (int s = 0; s < kSources; ++s) {
      if ((valid >> s) & 1u) {
        held[s].push_back(pushed[s]);
        ++raised;
      }
    }
    unit::rising_edge(bench.context(), dut);
  }

  bool empty() const {
    for (const auto& queue : held)
      if (!queue.empty()) return false;
    return !sent;
  }
};

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_fault_arb dut{bench.context()};
  dut.clk = 0;
  dut.eval();
  Arbiter arb{bench, dut};
  arb.gated = bench.plusarg("gate_ready", "1") != "0";
  arb.reset();
  const uint32_t every = (1u << kSources) - 1;

  if (bench.test() == "all_sources") {
    // every source reports in one clock, from empty queues and from part-filled
    // ones, with the output taking one record a clock or stalling
    for (int round = 0; round < 200; ++round) {
      const int ahead = static_cast<int>(bench.below(3));
      for (int i = 0; i < ahead; ++i) arb.cycle(bench.next() & every, false);
      arb.cycle(every, bench.chance(50));
      for (int i = 0; i < 4; ++i) arb.cycle(bench.chance(30) ? every : 0, bench.chance(60));
      for (int i = 0; i < 4 * kSources * kDepth && !arb.empty(); ++i) arb.cycle(0, true);
    }
    bench.check(arb.all_at_once >= 200, "every source reported in one clock only " +
                                            std::to_string(arb.all_at_once) + " times");
  } else if (bench.test() == "random") {
    for (int phase = 0; phase < 100; ++phase) {
      const int load = static_cast<int>(bench.below(101));
      const int drain = static_cast<int>(bench.below(101));
      for (int i = 0; i < 200; ++i) {
        uint32_t raise = 0;
        for (int s = 0; s < kSources; ++s)
          if (bench.chance(load)) raise |= 1u << s;
        arb.cycle(raise, bench.chance(drain));
      }
    }
  } else {
    bench.check(false, "unknown test " + bench.test());
  }

  for (int i = 0; i < 4 * kSources * kDepth && !arb.empty(); ++i) arb.cycle(0, true);
  arb.cycle(0, true);
  bench.check(arb.empty() && dut.arb_quiet, "records left in the arbiter");
  bench.check(arb.delivered == arb.raised, std::to_string(arb.raised) + " reports raised, " +
                                               std::to_string(arb.delivered) + " sent");
  std::printf("%ld reports, %ld clocks with every source reporting\n", arb.raised, arb.all_at_once);
  dut.final();
  return bench.finish();
}
