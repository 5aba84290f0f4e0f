#include <cstdio>
#include <deque>
#include <string>

#include "Vchd_hp_bench.h"
#include "fp_ref.h"
#include "unit_bench.h"

namespace fp = chd::fp;

namespace {

constexpr int kMulLatency = 2;
constexpr int kAddLatency = 3;
constexpr int kMinmaxLatency = 1;
constexpr int kFromUnormLatency = 1;
constexpr int kToUnormLatency = 2;
constexpr int kToFp32Latency = 1;
constexpr int kFromFp32Latency = 2;

struct Expect {
  uint16_t a, b;
  uint32_t wide;
  bool max;
  uint16_t mul, add, minmax, from8, from6, from5;
  uint32_t to8, to6, to5, to_fp32;
  uint16_t from_fp32;
};

Expect expect(uint16_t a, uint16_t b, uint32_t wide, bool max) {
  Expect e;
  e.a = a;
  e.b = b;
  e.wide = wide;
  e.max = max;
  e.mul = fp::hmul(a, b);
  e.add = fp::hadd(a, b);
  e.minmax = max ? fp::hmax(a, b) : fp::hmin(a, b);
  e.from8 = fp::unorm_to_half(a & 0xFF, 8);
  e.from6 = fp::unorm_to_half(a & 0x3F, 6);
  e.from5 = fp::unorm_to_half(a & 0x1F, 5);
  e.to8 = fp::half_to_unorm(a, 8);
  e.to6 = fp::half_to_unorm(a, 6);
  e.to5 = fp::half_to_unorm(a, 5);
  e.to_fp32 = fp::h2f(a);
  e.from_fp32 = fp::f2h(wide);
  return e;
}

// fp16 operand with a bias towards the values that take special paths
uint16_t pick_half(unit::Bench& bench) {
  static const uint16_t kSpecial[] = {0x0000, 0x8000, 0x0001, 0x83FF, 0x03FF, 0x0400, 0x8400, 0x3C00,
                                      0xBC00, 0x7BFF, 0xFBFF, 0x7C00, 0xFC00, 0x7E00, 0x7C01, 0xFFFF,
                                      0x3BFF, 0x3C01, 0x4000, 0x0401, 0x3800, 0x1400, 0x5BFF};
  switch (bench.below(8)) {
    case 0:
      return kSpecial[bench.below(sizeof kSpecial / sizeof kSpecial[0])];
    case 1:
      // near the flush and overflow limits
      return uint16_t((bench.below(2) << 15) | ((bench.below(3) + (bench.chance(50) ? 1 : 28)) << 10) |
                      bench.below(1024));
    default:
      return uint16_t(bench.next());
  }
}

uint16_t near_half(unit::Bench& bench, uint16_t a) {
  // operands of near equal magnitude exercise cancellation
  uint16_t b = uint16_t(a ^ 0x8000);
  b = uint16_t(b + int(bench.below(9)) - 4);
  return b;
}

uint32_t pick_wide(unit::Bench& bench) {
  static const uint32_t kSpecial[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u, 0x7FC00000u,
                                      0x7F800001u, 0x00000001u, 0x477FE000u, 0x477FEFFFu, 0x477FF000u,
                                      0x38800000u, 0x387FFFFFu, 0x387FF000u, 0x387FEFFFu, 0x33800000u,
                                      0x3F800000u, 0x3F801000u, 0x3F803000u, 0x3F802000u};
  switch (bench.below(6)) {
    case 0:
      return kSpecial[bench.below(sizeof kSpecial / sizeof kSpecial[0])];
    case 1:
      // exponents around the fp16 range, ties included
      return (bench.below(2) << 31) | ((bench.below(40) + 100) << 23) |
             (bench.chance(30) ? (bench.next() & 0x7FE000u) | 0x1000u : (bench.next() & 0x7FFFFFu));
    default:
      return bench.next();
  }
}

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_hp_bench dut(bench.context());
  const std::string test = bench.test();
  const long count = std::stol(bench.plusarg("count", "300000"));
  const int en_percent = std::stoi(bench.plusarg("en", "80"));

  std::deque<Expect> history;
  long checked = 0;
  long step = 0;

  auto compare = [&](const char* name, int latency, uint32_t got, uint32_t want, const Expect& e) {
    if (got == want) return;
    bench.check(false, std::string(name) + " latency " + std::to_string(latency) + ": a=" +
                           unit::from_u64(16, e.a).hex() + " b=" + unit::from_u64(16, e.b).hex() +
                           " wide=" + unit::from_u64(32, e.wide).hex() + " got " +
                           unit::from_u64(32, got).hex() + " want " + unit::from_u64(32, want).hex());
  };

  dut.clk = 0;
  dut.en = 0;
  dut.eval();

  while (step < count + 8) {
    uint16_t a;
    uint16_t b;
    uint32_t wide;
    bool max = bench.chance(50);
    if (test == "exhaustive") {
      // every fp16 pattern as a, and every 16-bit unorm, once each
      a = uint16_t(step);
      b = pick_half(bench);
      wide = (uint32_t(step) << 13) | (bench.next() & 0x1FFFu);
      if (step >= 65536) {
        a = pick_half(bench);
        wide = pick_wide(bench);
      }
    } else {
      a = pick_half(bench);
      b = bench.chance(20) ? near_half(bench, a) : pick_half(bench);
      wide = pick_wide(bench);
    }
    bool en = bench.chance(en_percent);
    dut.a = a;
    dut.b = b;
    dut.wide = wide;
    dut.max = max;
    dut.en = en;
    unit::rising_edge(bench.context(), dut);
    if (!en) continue;
    ++step;
    history.push_back(expect(a, b, wide, max));
    if (history.size() > 8) history.pop_front();
    const int n = int(history.size());
    auto at = [&](int latency) -> const Expect* { return n >= latency ? &history[size_t(n - latency)] : nullptr; };
    if (const Expect* e = at(kMulLatency)) compare("hmul", kMulLatency, dut.mul_y, e->mul, *e);
    if (const Expect* e = at(kAddLatency)) compare("hadd", kAddLatency, dut.add_y, e->add, *e);
    if (const Expect* e = at(kMinmaxLatency)) compare(e->max ? "hmax" : "hmin", kMinmaxLatency, dut.minmax_y, e->minmax, *e);
    if (const Expect* e = at(kFromUnormLatency)) {
      compare("unorm8_to_half", kFromUnormLatency, dut.from8_y, e->from8, *e);
      compare("unorm6_to_half", kFromUnormLatency, dut.from6_y, e->from6, *e);
      compare("unorm5_to_half", kFromUnormLatency, dut.from5_y, e->from5, *e);
    }
    if (const Expect* e = at(kToUnormLatency)) {
      compare("half_to_unorm8", kToUnormLatency, dut.to8_y, e->to8, *e);
      compare("half_to_unorm6", kToUnormLatency, dut.to6_y, e->to6, *e);
      compare("half_to_unorm5", kToUnormLatency, dut.to5_y, e->to5, *e);
    }
    if (const Expect* e = at(kToFp32Latency)) compare("h2f", kToFp32Latency, dut.to_fp32_y, e->to_fp32, *e);
    if (const Expect* e = at(kFromFp32Latency)) compare("f2h", kFromFp32Latency, dut.from_fp32_y, e->from_fp32, *e);
    ++checked;
  }
  std::printf("%ld enabled cycles checked\n", checked);
  return bench.finish();
}
