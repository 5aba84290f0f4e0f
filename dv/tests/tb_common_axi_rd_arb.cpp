#include <map>

#include "Vchd_axi_rd_arb.h"
#include "unit_bench.h"

using unit::Bits;

namespace {

constexpr int kIdWidth = 2;
constexpr int kDataWidth = 256;

struct Burst {
  int requester = 0;
  int id = 0;
  uint32_t address = 0;
  int length = 0;
  int beat = 0;
  int response = 0;
};

// read data is a function of address and beat, so both ends agree on it
Bits beat_data(uint32_t address, int beat) {
  Bits out(kDataWidth);
  uint64_t state = (static_cast<uint64_t>(address) << 8) ^ static_cast<uint64_t>(beat);
  for (size_t i = 0; i < out.words.size(); ++i) {
    state += 0x9e3779b97f4a7c15ULL;
    uint64_t mix = state;
    mix = (mix ^ (mix >> 30)) * 0xbf58476d1ce4e5b9ULL;
    mix = (mix ^ (mix >> 27)) * 0x94d049bb133111ebULL;
    out.words[i] = static_cast<uint32_t>(mix ^ (mix >> 31));
  }
  return out;
}

struct Requester {
  std::deque<Burst> ar_pending;
  bool ar_holding = false;
  std::map<int, std::deque<Burst>> waiting;
  long issued = 0;
  long finished = 0;
};

struct ReadBench {
  unit::Bench& bench;
  Vchd_axi_rd_arb& dut;
  int requesters;
  int index_width = 0;
  std::vector<Requester> side;
  std::vector<std::deque<Burst>> expected_ar;
  std::vector<Burst> slave_active;
  bool r_holding = false;
  size_t r_pick = 0;
  long master_r_beats = 0;
  int max_length = 7;
  int ar_percent = 40;
  int rready_percent = 70;
  int arready_percent = 60;
  int rvalid_percent = 70;

  ReadBench(unit::Bench& b, Vchd_axi_rd_arb& d, int count)
      : bench(b), dut(d), requesters(count), side(count), expected_ar(count) {
    while ((1 << index_width) < requesters) ++index_width;
  }

  int master_id_width() const { return kIdWidth + index_width; }
  static int master_id(const Burst& burst) { return (burst.requester << kIdWidth) | burst.id; }

  void reset(int cycles) {
    // a falling edge is needed for the asynchronous reset to act at time zero
    dut.rst_n = 1;
    dut.eval();
    dut.rst_n = 0;
    dut.req_arvalid = 0;
    dut.req_rready = 0;
    dut.m_arready = 0;
    dut.m_rvalid = 0;
    dut.eval();
    for (int i = 0; i <= cycles; ++i) {
      bench.check(!dut.req_arready && !dut.req_rvalid && !dut.m_arvalid && !dut.m_rready,
                  "ready or valid high in reset");
      if (i < cycles) unit::rising_edge(bench.context(), dut);
    }
    for (auto& requester : side) requester = Requester();
    for (auto& list : expected_ar) list.clear();
    slave_active.clear();
    r_holding = false;
    dut.rst_n = 1;
    dut.eval();
    bench.check(dut.req_arready == (1u << requesters) - 1, "not ready in the first cycle after reset");
  }

  void drive() {
    for (int i = 0; i < requesters; ++i) {
      Requester& r = side[i];
      // a requester keeps at most eight bursts outstanding
      if (!r.ar_holding && r.ar_pending.empty() && r.issued - r.finished < 8 &&
          bench.chance(ar_percent)) {
        Burst burst;
        burst.requester = i;
        burst.id = static_cast<int>(bench.below(1 << kIdWidth));
        burst.address = bench.next() & ~0x1fu;
        burst.length = static_cast<int>(bench.below(max_length + 1));
        r.ar_pending.push_back(burst);
      }
      if (!r.ar_pending.empty()) r.ar_holding = true;
      dut.req_arvalid = (dut.req_arvalid & ~(1u << i)) | (r.ar_holding ? 1u << i : 0u);
      if (r.ar_holding) {
        const Burst& burst = r.ar_pending.front();
        unit::put_field(dut.req_arid, requesters * kIdWidth, i * kIdWidth,
                        unit::from_u64(kIdWidth, burst.id));
        unit::put_field(dut.req_araddr, requesters * 32, i * 32, unit::from_u64(32, burst.address));
        unit::put_field(dut.req_arlen, requesters * 8, i * 8, unit::from_u64(8, burst.length));
        unit::put_field(dut.req_arsize, requesters * 3, i * 3, unit::from_u64(3, 5));
        unit::put_field(dut.req_arburst, requesters * 2, i * 2, unit::from_u64(2, 1));
      }
      const bool rready = bench.chance(rready_percent);
      dut.req_rready = (dut.req_rready & ~(1u << i)) | (rready ? 1u << i : 0u);
    }

    // the slave interleaves bursts of different ids and keeps each id in order
    dut.m_arready = bench.chance(arready_percent);
    if (!r_holding && !slave_active.empty() && bench.chance(rvalid_percent)) {
      std::vector<size_t> choices;
      for (size_t k = 0; k < slave_active.size(); ++k) {
        bool older = false;
        for (size_t j = 0; j < k; ++j) {
          older |= master_id(slave_active[j]) == master_id(slave_active[k]);
        }
        if (!older) choices.push_back(k);
      }
      r_pick = choices[bench.below(choices.size())];
      r_holding = true;
    }
    dut.m_rvalid = r_holding;
    if (r_holding) {
      const Burst& burst = slave_active[r_pick];
      unit::put(dut.m_rid, unit::from_u64(master_id_width(), master_id(burst)));
      unit::put(dut.m_rdata, beat_data(burst.address, burst.beat));
      dut.m_rresp = burst.response;
      dut.m_rlast = burst.beat == burst.length;
    }
  }

  void sample() {
    for (int i = 0; i < requesters; ++i) {
      Requester& r = side[i];
      if (((dut.req_arvalid >> i) & 1) && ((dut.req_arready >> i) & 1)) {
        expected_ar[i].push_back(r.ar_pending.front());
        r.waiting[r.ar_pending.front().id].push_back(r.ar_pending.front());
        r.ar_pending.pop_front();
        r.ar_holding = false;
        ++r.issued;
      }
      if (((dut.req_rvalid >> i) & 1) && ((dut.req_rready >> i) & 1)) {
        int id = static_cast<int>(
            unit::get_field(dut.req_rid, requesters * kIdWidth, i * kIdWidth, kIdWidth).low64());
        auto& queue = r.waiting[id];
        bench.check(!queue.empty(), "R for requester " + std::to_string(i) + " id " +
                                        std::to_string(id) + " with no burst waiting");
        if (!queue.empty()) {
          Burst& burst = queue.front();
          Bits data = unit::get_field(dut.req_rdata, requesters * kDataWidth, i * kDataWidth,
                                      kDataWidth);
          bench.check(data == beat_data(burst.address, burst.beat),
                      "R data of the wrong burst or beat");
          bool last = (dut.req_rlast >> i) & 1;
          bench.check(last == (burst.beat == burst.length), "RLAST on the wrong beat");
          if (last || burst.beat == burst.length) {
            queue.pop_front();
            ++r.finished;
          } else {
            ++burst.beat;
          }
        }
      }
    }

    if (dut.m_arvalid && dut.m_arready) {
      int id = static_cast<int>(unit::get(dut.m_arid, master_id_width()).low64());
      int requester = id >> kIdWidth;
      bench.check(requester < requesters, "AR names no requester");
      if (requester < requesters) {
        auto& list = expected_ar[requester];
        bench.check(!list.empty(), "AR the requester never sent");
        if (!list.empty()) {
          Burst burst = list.front();
          bench.check((id & ((1 << kIdWidth) - 1)) == burst.id && dut.m_araddr == burst.address &&
                          dut.m_arlen == burst.length && dut.m_arsize == 5 && dut.m_arburst == 1,
                      "AR fields changed on the way");
          burst.response = static_cast<int>(bench.below(4));
          burst.beat = 0;
          slave_active.push_back(burst);
          list.pop_front();
        }
      }
    }
    if (dut.m_rvalid && dut.m_rready) {
      ++master_r_beats;
      Burst& burst = slave_active[r_pick];
      if (burst.beat == burst.length) {
        slave_active.erase(slave_active.begin() + static_cast<long>(r_pick));
      } else {
        ++burst.beat;
      }
      r_holding = false;
    }
  }

  void cycle() {
    drive();
    dut.eval();
    sample();
    unit::rising_edge(bench.context(), dut);
  }

  long outstanding() const {
    long count = 0;
    for (const auto& r : side) count += r.issued - r.finished;
    return count;
  }
};

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_axi_rd_arb dut{bench.context()};
  // inputs start random, so the clock must be low before the first edge
  dut.clk = 0;
  dut.eval();
  const int requesters = std::stoi(bench.plusarg("requesters", "0"));
  bench.check(requesters > 0, "+requesters= must give the bench's REQUESTERS");
  if (requesters <= 0) return bench.finish();
  ReadBench run(bench, dut, requesters);
  run.reset(2);

  if (bench.test() == "random") {
    for (int i = 0; i < 30000; ++i) run.cycle();
  } else if (bench.test() == "stream") {
    // every ready high: one R beat per clock
    run.ar_percent = run.rready_percent = run.arready_percent = run.rvalid_percent = 100;
    for (int i = 0; i < 200; ++i) run.cycle();
    long before = run.master_r_beats;
    for (int i = 0; i < 2000; ++i) run.cycle();
    long beats = run.master_r_beats - before;
    bench.check(beats >= 1900, "R rate " + std::to_string(beats) + " beats in 2000 clocks");
  } else if (bench.test() == "reset") {
    for (int round = 0; round < 40; ++round) {
      int busy = 1 + bench.below(300);
      for (int i = 0; i < busy; ++i) run.cycle();
      run.reset(1 + bench.below(3));
    }
  } else {
    bench.check(false, "unknown test " + bench.test());
  }

  run.ar_percent = 0;
  run.rready_percent = run.arready_percent = run.rvalid_percent = 100;
  for (int i = 0; i < 3000 && run.outstanding() > 0; ++i) run.cycle();
  bench.check(run.outstanding() == 0,
              std::to_string(run.outstanding()) + " bursts without all their read data");
  dut.final();
  return bench.finish();
}
