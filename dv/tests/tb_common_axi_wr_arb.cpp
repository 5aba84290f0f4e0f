#include <map>

#include "Vchd_axi_wr_arb.h"
#include "unit_bench.h"

using unit::Bits;

namespace {

constexpr int kIdWidth = 2;
constexpr int kDataWidth = 256;
constexpr int kStrbWidth = 32;

struct Burst {
  int requester = 0;
  int id = 0;
  uint32_t address = 0;
  int length = 0;
  std::vector<Bits> data;
  std::vector<Bits> strobes;
  int response = 0;
};

struct Requester {
  std::deque<Burst> aw_pending;
  std::deque<Burst> w_pending;
  int w_beat = 0;
  bool aw_holding = false;
  bool w_holding = false;
  std::map<int, std::deque<int>> responses;
  long issued = 0;
  long answered = 0;
};

struct WriteBench {
  unit::Bench& bench;
  Vchd_axi_wr_arb& dut;
  int requesters;
  int index_width;
  std::vector<Requester> side;
  std::vector<std::deque<Burst>> expected_aw;
  std::deque<Burst> slave_w;
  struct Beat {
    Bits data;
    Bits strobes;
    bool last;
  };
  std::deque<Beat> slave_beats;
  std::deque<Burst> slave_done;
  bool b_holding = false;
  Burst b_current;
  long master_w_beats = 0;
  int max_length = 7;
  int aw_percent = 40;
  int w_percent = 80;
  int bready_percent = 70;
  int awready_percent = 60;
  int wready_percent = 70;
  int bvalid_percent = 50;
  bool aw_waits_for_w = false;

  WriteBench(unit::Bench& b, Vchd_axi_wr_arb& d, int count)
      : bench(b), dut(d), requesters(count), side(count), expected_aw(count) {
    index_width = 0;
    while ((1 << index_width) < requesters) ++index_width;
  }

  int master_id_width() const { return kIdWidth + index_width; }

  void reset(int cycles) {
    // a falling edge is needed for the asynchronous reset to act at time zero
    dut.rst_n = 1;
    dut.eval();
    dut.rst_n = 0;
    dut.req_awvalid = 0;
    dut.req_wvalid = 0;
    dut.req_bready = 0;
    dut.m_awready = 0;
    dut.m_wready = 0;
    dut.m_bvalid = 0;
    dut.eval();
    for (int i = 0; i <= cycles; ++i) {
      bench.check(!dut.req_awready && !dut.req_wready && !dut.req_bvalid && !dut.m_awvalid &&
                      !dut.m_wvalid && !dut.m_bready,
                  "ready or valid high in reset");
      if (i < cycles) unit::rising_edge(bench.context(), dut);
    }
    for (auto& requester : side) {
      requester = Requester();
    }
    for (auto& list : expected_aw) list.clear();
    slave_w.clear();
    slave_beats.clear();
    slave_done.clear();
    b_holding = false;
    dut.rst_n = 1;
    dut.eval();
    bench.check(dut.req_awready == (1u << requesters) - 1, "not ready in the first cycle after reset");
  }

  Burst make_burst(int requester) {
    Burst burst;
    burst.requester = requester;
    burst.id = static_cast<int>(bench.below(1 << kIdWidth));
    burst.address = bench.next() & ~0x1fu;
    burst.length = static_cast<int>(bench.below(max_length + 1));
    for (int beat = 0; beat <= burst.length; ++beat) {
      burst.data.push_back(bench.random_bits(kDataWidth));
      burst.strobes.push_back(bench.random_bits(kStrbWidth));
    }
    burst.response = static_cast<int>(bench.below(4));
    return burst;
  }

  void drive_requesters() {
    for (int i = 0; i < requesters; ++i) {
      Requester& r = side[i];
      if (!r.aw_holding && bench.chance(aw_percent) && r.aw_pending.size() < 6) {
        Burst burst = make_burst(i);
        r.aw_pending.push_back(burst);
        r.w_pending.push_back(burst);
      }
      if (!r.aw_holding && !r.aw_pending.empty()) r.aw_holding = true;
      const bool aw = r.aw_holding;
      dut.req_awvalid = (dut.req_awvalid & ~(1u << i)) | (aw ? 1u << i : 0u);
      if (aw) {
        const Burst& burst = r.aw_pending.front();
        unit::put_field(dut.req_awid, requesters * kIdWidth, i * kIdWidth,
                        unit::from_u64(kIdWidth, burst.id));
        unit::put_field(dut.req_awaddr, requesters * 32, i * 32, unit::from_u64(32, burst.address));
        unit::put_field(dut.req_awlen, requesters * 8, i * 8, unit::from_u64(8, burst.length));
        unit::put_field(dut.req_awsize, requesters * 3, i * 3, unit::from_u64(3, 5));
        unit::put_field(dut.req_awburst, requesters * 2, i * 2, unit::from_u64(2, 1));
      }

      // W beats may be offered before their AW is accepted
      if (!r.w_holding && !r.w_pending.empty() && bench.chance(w_percent)) r.w_holding = true;
      const bool w = r.w_holding;
      dut.req_wvalid = (dut.req_wvalid & ~(1u << i)) | (w ? 1u << i : 0u);
      if (w) {
        const Burst& burst = r.w_pending.front();
        unit::put_field(dut.req_wdata, requesters * kDataWidth, i * kDataWidth,
                        burst.data[r.w_beat]);
        unit::put_field(dut.req_wstrb, requesters * kStrbWidth, i * kStrbWidth,
                        burst.strobes[r.w_beat]);
        const bool last = r.w_beat == burst.length;
        dut.req_wlast = (dut.req_wlast & ~(1u << i)) | (last ? 1u << i : 0u);
      }
      const bool bready = bench.chance(bready_percent);
      dut.req_bready = (dut.req_bready & ~(1u << i)) | (bready ? 1u << i : 0u);
    }
  }

  void drive_slave() {
    // a slave may wait for WVALID before it asserts AWREADY
    dut.m_awready = bench.chance(awready_percent) && (!aw_waits_for_w || dut.m_wvalid);
    dut.m_wready = bench.chance(wready_percent);
    if (!b_holding && !slave_done.empty() && bench.chance(bvalid_percent)) {
      // any completed burst whose master id has no older one waiting
      std::vector<size_t> choices;
      for (size_t k = 0; k < slave_done.size(); ++k) {
        bool older = false;
        for (size_t j = 0; j < k; ++j) {
          older |= master_id(slave_done[j]) == master_id(slave_done[k]);
        }
        if (!older) choices.push_back(k);
      }
      size_t pick = choices[bench.below(choices.size())];
      b_current = slave_done[pick];
      slave_done.erase(slave_done.begin() + static_cast<long>(pick));
      b_holding = true;
    }
    dut.m_bvalid = b_holding;
    if (b_holding) {
      unit::put(dut.m_bid, unit::from_u64(master_id_width(), master_id(b_current)));
      dut.m_bresp = b_current.response;
    }
  }

  int master_id(const Burst& burst) const { return (burst.requester << kIdWidth) | burst.id; }

  void sample() {
    // requester handshakes
    for (int i = 0; i < requesters; ++i) {
      Requester& r = side[i];
      if (((dut.req_awvalid >> i) & 1) && ((dut.req_awready >> i) & 1)) {
        expected_aw[i].push_back(r.aw_pending.front());
        r.aw_pending.pop_front();
        r.aw_holding = false;
        ++r.issued;
      }
      if (((dut.req_wvalid >> i) & 1) && ((dut.req_wready >> i) & 1)) {
        if (r.w_beat == r.w_pending.front().length) {
          r.w_pending.pop_front();
          r.w_beat = 0;
        } else {
          ++r.w_beat;
        }
        r.w_holding = false;
      }
      if (((dut.req_bvalid >> i) & 1) && ((dut.req_bready >> i) & 1)) {
        int id = static_cast<int>(
            unit::get_field(dut.req_bid, requesters * kIdWidth, i * kIdWidth, kIdWidth).low64());
        int response =
            static_cast<int>(unit::get_field(dut.req_bresp, requesters * 2, i * 2, 2).low64());
        auto& queue = r.responses[id];
        bench.check(!queue.empty(), "B for requester " + std::to_string(i) + " id " +
                                        std::to_string(id) + " with no burst waiting");
        if (!queue.empty()) {
          bench.check(queue.front() == response, "B response mismatch");
          queue.pop_front();
        }
        ++r.answered;
      }
    }

    // master handshakes
    if (dut.m_awvalid && dut.m_awready) {
      int id = static_cast<int>(unit::get(dut.m_awid, master_id_width()).low64());
      int requester = id >> kIdWidth;
      bench.check(requester < requesters, "AW names no requester");
      if (requester < requesters) {
        auto& list = expected_aw[requester];
        bench.check(!list.empty(), "AW the requester never sent");
        if (!list.empty()) {
          const Burst& burst = list.front();
          bench.check((id & ((1 << kIdWidth) - 1)) == burst.id && dut.m_awaddr == burst.address &&
                          dut.m_awlen == burst.length && dut.m_awsize == 5 && dut.m_awburst == 1,
                      "AW fields changed on the way");
          slave_w.push_back(burst);
          list.pop_front();
        }
      }
    }
    // W beats may lead their AW, so they are matched to bursts in AW order
    if (dut.m_wvalid && dut.m_wready) {
      ++master_w_beats;
      slave_beats.push_back(
          {unit::get(dut.m_wdata, kDataWidth), unit::get(dut.m_wstrb, kStrbWidth), dut.m_wlast != 0});
    }
    while (!slave_w.empty() && !slave_beats.empty()) {
      Burst& burst = slave_w.front();
      const Beat& beat = slave_beats.front();
      bench.check(beat.data == burst.data.front(), "W data from the wrong burst or beat");
      bench.check(beat.strobes == burst.strobes.front(), "W strobes");
      bench.check(beat.last == (burst.data.size() == 1), "WLAST on the wrong beat");
      slave_beats.pop_front();
      burst.data.erase(burst.data.begin());
      burst.strobes.erase(burst.strobes.begin());
      if (burst.data.empty()) {
        slave_done.push_back(burst);
        slave_w.pop_front();
      }
    }
    if (dut.m_bvalid && dut.m_bready) {
      side[b_current.requester].responses[b_current.id].push_back(b_current.response);
      b_holding = false;
    }
  }

  void cycle() {
    drive_requesters();
    drive_slave();
    dut.eval();
    sample();
    unit::rising_edge(bench.context(), dut);
  }

  long outstanding() const {
    long count = 0;
    for (const auto& r : side) count += r.issued - r.answered;
    return count;
  }
};

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_axi_wr_arb dut{bench.context()};
  // inputs start random, so the clock must be low before the first edge
  dut.clk = 0;
  dut.eval();
  const int requesters = std::stoi(bench.plusarg("requesters", "0"));
  bench.check(requesters > 0, "+requesters= must give the bench's REQUESTERS");
  if (requesters <= 0) return bench.finish();
  WriteBench run(bench, dut, requesters);
  run.reset(2);

  if (bench.test() == "random") {
    for (int i = 0; i < 30000; ++i) run.cycle();
  } else if (bench.test() == "stream") {
    // every requester busy and every ready high: one W beat per clock
    run.aw_percent = run.w_percent = run.bready_percent = 100;
    run.awready_percent = run.wready_percent = run.bvalid_percent = 100;
    run.max_length = 3;
    for (int i = 0; i < 200; ++i) run.cycle();
    long before = run.master_w_beats;
    for (int i = 0; i < 2000; ++i) run.cycle();
    long beats = run.master_w_beats - before;
    bench.check(beats >= 1900, "W rate " + std::to_string(beats) + " beats in 2000 clocks");
  } else if (bench.test() == "aw_stall") {
    // W beats ready long before the memory takes their AW
    run.aw_percent = run.w_percent = run.wready_percent = 100;
    run.awready_percent = 10;
    for (int i = 0; i < 20000; ++i) run.cycle();
  } else if (bench.test() == "aw_waits_for_w") {
    run.aw_waits_for_w = true;
    for (int i = 0; i < 20000; ++i) run.cycle();
  } else if (bench.test() == "reset") {
    for (int round = 0; round < 40; ++round) {
      int busy = 1 + bench.below(300);
      for (int i = 0; i < busy; ++i) run.cycle();
      run.reset(1 + bench.below(3));
    }
  } else {
    bench.check(false, "unknown test " + bench.test());
  }

  // drain every burst
  run.aw_percent = 0;
  run.w_percent = run.bready_percent = run.awready_percent = run.wready_percent = 100;
  run.bvalid_percent = 100;
  for (int i = 0; i < 2000 && run.outstanding() > 0; ++i) run.cycle();
  bench.check(run.slave_beats.empty(), "W beats without their AW");
  bench.check(run.outstanding() == 0,
              std::to_string(run.outstanding()) + " bursts without a write response");
  dut.final();
  return bench.finish();
}
