#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vchd_fp_bench.h"
#include "fp_ref.h"
#include "unit_bench.h"

namespace fp = chd::fp;

namespace {

using u128 = unsigned __int128;

struct Operands {
  uint32_t a;
  uint32_t b;
  uint64_t value;  // 50-bit two's complement
};

struct F2iShape {
  const char* name;
  int width;
  int scale;
};

constexpr F2iShape kScreen = {"f2i_screen", 22, 8};
constexpr F2iShape kDepth = {"f2i_depth", 26, 0};
constexpr F2iShape kPlane = {"f2i_plane", 48, 16};
constexpr F2iShape kStep = {"f2i_step", 41, 20};
constexpr F2iShape kShapes[] = {kScreen, kDepth, kPlane, kStep};

constexpr uint64_t kValueMask = (uint64_t(1) << 50) - 1;

int64_t sign_extend(uint64_t raw, int width) {
  uint64_t sign = uint64_t(1) << (width - 1);
  raw &= (sign << 1) - 1;
  return int64_t(raw ^ sign) - int64_t(sign);
}

int msb(u128 v) {
  int n = -1;
  while (v) {
    v >>= 1;
    ++n;
  }
  return n;
}

// true when rounding v to 24 significant bits is an exact tie
bool is_tie(u128 v) {
  int width = msb(v) + 1;
  if (width <= 24) return false;
  int shift = width - 24;
  u128 rem = v & ((u128(1) << shift) - 1);
  return rem == (u128(1) << (shift - 1));
}

// expected results of the converter, written from the rule rather than
// through the model's f2i so that the two can be compared
struct F2iResult {
  uint64_t y;
  bool out_of_range;
};

F2iResult expect_f2i(uint32_t a, const F2iShape& shape) {
  int64_t limit = (int64_t(1) << (shape.width - 1)) - 1;
  uint64_t mask = (uint64_t(1) << shape.width) - 1;
  fp::Unpacked u = fp::unpack(a, fp::kFp32);
  if (u.cls == fp::Class::kNan) return {0, true};
  int64_t rounded = 0;
  bool huge = false;
  if (u.cls == fp::Class::kInf) {
    huge = true;
  } else if (u.cls == fp::Class::kNormal) {
    int exp = u.exp + shape.scale;
    if (exp + 24 > 62) {
      huge = true;
    } else if (exp >= 0) {
      rounded = int64_t(u.mant << exp);
    } else if (-exp > 40) {
      rounded = 0;
    } else {
      int shift = -exp;
      uint64_t q = u.mant >> shift;
      uint64_t rem = u.mant & ((uint64_t(1) << shift) - 1);
      uint64_t half = uint64_t(1) << (shift - 1);
      if (rem > half || (rem == half && (q & 1))) ++q;
      rounded = int64_t(q);
    }
    if (u.sign) rounded = -rounded;
  }
  if (huge) {
    int64_t y = u.sign ? -limit : limit;
    return {uint64_t(y) & mask, true};
  }
  bool out = rounded > limit || rounded < -limit - 1;
  int64_t y = rounded > limit ? limit : (rounded < -limit ? -limit : rounded);
  return {uint64_t(y) & mask, out};
}

struct Expected {
  uint32_t mul;
  uint32_t add;
  uint32_t recip;
  uint32_t i2f_wide;
  uint32_t i2f_narrow;
  F2iResult f2i[4];
};

Expected expect(const Operands& in) {
  Expected e;
  e.mul = fp::fmul(in.a, in.b);
  e.add = fp::fadd(in.a, in.b);
  e.recip = fp::recip(in.a);
  e.i2f_wide = fp::i2f(sign_extend(in.value, 50));
  e.i2f_narrow = fp::i2f(sign_extend(in.value, 22));
  for (int i = 0; i < 4; ++i) e.f2i[i] = expect_f2i(in.a, kShapes[i]);
  return e;
}

class FpBench {
 public:
  FpBench(unit::Bench& bench, Vchd_fp_bench& dut) : bench_(bench), dut_(dut) {
    search_min_normal_products();
  }

  void run_edges() {
    std::vector<uint32_t> values = edge_values();
    for (uint32_t a : values) {
      for (uint32_t b : values) {
        step(true, {a, b, random_value()});
      }
    }
    for (const auto& pair : special_pairs_) step(true, {pair.first, pair.second, random_value()});
    for (uint64_t v : edge_integers()) step(true, {random_float(), random_float(), v});
    drain();
  }

  void run_random(long count) {
    for (long i = 0; i < count; ++i) {
      Operands in = random_operands();
      step(bench_.chance(85), in);
    }
    drain();
  }

  void check_latencies() {
    latency_ = {dut_.mul_latency, dut_.add_latency, dut_.i2f_latency, dut_.f2i_latency,
                dut_.recip_latency};
    std::printf("latencies: mul %d add %d i2f %d f2i %d recip %d\n", latency_[0], latency_[1],
                latency_[2], latency_[3], latency_[4]);
  }

  void report_coverage(bool require_all) {
    static const char* required[] = {"denormal input", "fmul tie", "fmul flush", "fmul round to 2^-126",
                                     "fmul exact 2^-126", "fmul round to overflow", "fmul overflow",
                                     "fadd tie", "fadd exact cancel", "fadd flush", "fadd overflow",
                                     "fadd far subtract", "fadd -0 + -0", "recip flush", "i2f tie",
                                     "i2f most negative"};
    for (const char* name : required) coverage_[name] += 0;
    for (const F2iShape& shape : kShapes) {
      for (const char* item : {" below range", " above range", " most negative", " tie"})
        coverage_[std::string(shape.name) + item] += 0;
    }
    for (const auto& item : coverage_) {
      std::printf("cover %-28s %ld\n", item.first.c_str(), item.second);
      if (require_all) bench_.check(item.second > 0, "no case hit: " + item.first);
    }
  }

  long checks() const { return checks_; }

 private:
  unit::Bench& bench_;
  Vchd_fp_bench& dut_;
  std::vector<int> latency_;
  std::vector<Expected> history_;
  long checks_ = 0;
  std::map<std::string, long> coverage_;
  std::vector<std::pair<uint32_t, uint32_t>> special_pairs_;

  void step(bool enable, const Operands& in) {
    dut_.en = enable;
    dut_.a = in.a;
    dut_.b = in.b;
    dut_.value = in.value & kValueMask;
    unit::rising_edge(bench_.context(), dut_);
    if (enable) {
      history_.push_back(expect(in));
      classify(in);
    }
    compare();
  }

  void drain() {
    int longest = 0;
    for (int l : latency_) longest = l > longest ? l : longest;
    for (int i = 0; i < longest; ++i) step(true, {0, 0, 0});
  }

  const Expected* at(int latency) const {
    if (int(history_.size()) < latency) return nullptr;
    return &history_[history_.size() - latency];
  }

  void expect_word(uint64_t got, uint64_t want, const char* what) {
    ++checks_;
    if (got != want) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: got 0x%" PRIx64 " want 0x%" PRIx64, what, got, want);
      bench_.check(false, text);
    }
  }

  void compare() {
    if (const Expected* e = at(latency_[0])) expect_word(dut_.mul_y, e->mul, "fmul");
    if (const Expected* e = at(latency_[1])) expect_word(dut_.add_y, e->add, "fadd");
    if (const Expected* e = at(latency_[2])) {
      expect_word(dut_.i2f_wide_y, e->i2f_wide, "i2f 50-bit");
      expect_word(dut_.i2f_narrow_y, e->i2f_narrow, "i2f 22-bit");
    }
    if (const Expected* e = at(latency_[3])) {
      expect_word(dut_.f2i_screen_y, e->f2i[0].y, "f2i screen");
      expect_word(dut_.f2i_screen_out_of_range, e->f2i[0].out_of_range, "f2i screen range");
      expect_word(dut_.f2i_depth_y, e->f2i[1].y, "f2i depth");
      expect_word(dut_.f2i_depth_out_of_range, e->f2i[1].out_of_range, "f2i depth range");
      expect_word(dut_.f2i_plane_y, e->f2i[2].y, "f2i plane");
      expect_word(dut_.f2i_plane_out_of_range, e->f2i[2].out_of_range, "f2i plane range");
      expect_word(dut_.f2i_step_y, e->f2i[3].y, "f2i step");
      expect_word(dut_.f2i_step_out_of_range, e->f2i[3].out_of_range, "f2i step range");
    }
    if (const Expected* e = at(latency_[4])) expect_word(dut_.recip_y, e->recip, "recip");
  }

  // case coverage, judged on exact values
  void classify(const Operands& in) {
    fp::Unpacked x = fp::unpack(in.a, fp::kFp32);
    fp::Unpacked y = fp::unpack(in.b, fp::kFp32);
    bool normal = x.cls == fp::Class::kNormal && y.cls == fp::Class::kNormal;
    if ((in.a & 0x7F800000u) == 0 && (in.a & 0x7FFFFFu)) ++coverage_["denormal input"];
    if (normal) {
      u128 product = u128(x.mant) * y.mant;
      int top = msb(product) + x.exp + y.exp;
      uint32_t result = fp::fmul(in.a, in.b);
      if (is_tie(product)) ++coverage_["fmul tie"];
      if (top < -126 && (result & 0x7FFFFFFFu) == 0) ++coverage_["fmul flush"];
      if (top < -126 && (result & 0x7FFFFFFFu) == 0x00800000u) ++coverage_["fmul round to 2^-126"];
      if (top >= -126 && (result & 0x7FFFFFFFu) == 0x00800000u) ++coverage_["fmul exact 2^-126"];
      if (top < 128 && (result & 0x7FFFFFFFu) == 0x7F800000u) ++coverage_["fmul round to overflow"];
      if (top >= 128) ++coverage_["fmul overflow"];

      uint32_t sum = fp::fadd(in.a, in.b);
      int d = x.exp > y.exp ? x.exp - y.exp : y.exp - x.exp;
      if (d < 60) {
        fp::Unpacked big = x.exp >= y.exp ? x : y;
        fp::Unpacked small = x.exp >= y.exp ? y : x;
        __int128 s = __int128(u128(big.mant) << d) * (big.sign ? -1 : 1) +
                     __int128(small.mant) * (small.sign ? -1 : 1);
        u128 mag = s < 0 ? u128(-s) : u128(s);
        if (s == 0) ++coverage_["fadd exact cancel"];
        if (mag && is_tie(mag)) ++coverage_["fadd tie"];
        if (mag && msb(mag) + small.exp < -126) ++coverage_["fadd flush"];
      }
      if ((sum & 0x7FFFFFFFu) == 0x7F800000u) ++coverage_["fadd overflow"];
      if (x.sign != y.sign && d > 24) ++coverage_["fadd far subtract"];
    }
    if ((in.a & 0x7FFFFFFFu) == 0 && (in.b & 0x7FFFFFFFu) == 0 && (in.a >> 31) && (in.b >> 31))
      ++coverage_["fadd -0 + -0"];
    if (x.cls == fp::Class::kNormal && (fp::recip(in.a) & 0x7FFFFFFFu) == 0)
      ++coverage_["recip flush"];
    int64_t wide = sign_extend(in.value, 50);
    u128 wide_mag = wide < 0 ? u128(-wide) : u128(wide);
    if (is_tie(wide_mag)) ++coverage_["i2f tie"];
    if (wide == -(int64_t(1) << 49)) ++coverage_["i2f most negative"];
    for (const F2iShape& shape : kShapes) {
      F2iResult r = expect_f2i(in.a, shape);
      std::string name = shape.name;
      if (r.out_of_range && !fp::is_nan(in.a)) {
        ++coverage_[name + ((in.a >> 31) ? " below range" : " above range")];
      }
      int64_t low = -(int64_t(1) << (shape.width - 1));
      if (!r.out_of_range && sign_extend(r.y, shape.width) == low + 1 && fp::is_finite(in.a)) {
        int64_t exact;
        fp::f2i(fp::fmul(in.a, fp::pow2(shape.scale)), &exact);
        if (exact == low) ++coverage_[name + " most negative"];
      }
      if (x.cls == fp::Class::kNormal) {
        int exp = x.exp + shape.scale;
        if (exp < 0 && exp > -40 && (x.mant & ((uint64_t(1) << -exp) - 1)) == (uint64_t(1) << (-exp - 1)))
          ++coverage_[name + " tie"];
      }
    }
  }

  // operand pairs whose product lies within half a place below 2^-126 or
  // 2^128, so that only the rounding carries it to the limit
  void search_min_normal_products() {
    for (int n = 0; n < 20000 && special_pairs_.size() < 32; ++n) {
      uint64_t i = bench_.below(1u << 23);
      uint64_t ma = (uint64_t(1) << 23) | i;
      uint64_t target = uint64_t(1) << 47;
      uint64_t mb = (target - 1) / ma;
      if (mb < (uint64_t(1) << 23) || mb >= (uint64_t(1) << 24)) continue;
      u128 product = u128(ma) * mb;
      if (target - uint64_t(product) > (uint64_t(1) << 22)) continue;
      uint32_t s = bench_.chance(50) ? 0x80000000u : 0u;
      uint32_t a_low = (uint32_t(126) << 23) | uint32_t(ma & 0x7FFFFF);
      uint32_t b_low = (uint32_t(1) << 23) | uint32_t(mb & 0x7FFFFF);
      uint32_t a_high = (uint32_t(191) << 23) | uint32_t(ma & 0x7FFFFF);
      uint32_t b_high = (uint32_t(190) << 23) | uint32_t(mb & 0x7FFFFF);
      special_pairs_.push_back({a_low | s, b_low});
      special_pairs_.push_back({a_high, b_high | s});
    }
  }

  std::vector<uint32_t> edge_values() {
    return {0x00000000u, 0x80000000u, 0x00000001u, 0x807FFFFFu, 0x00400000u, 0x00800000u,
            0x80800000u, 0x00800001u, 0x00FFFFFFu, 0x01000000u, 0x3F800000u, 0xBF800000u,
            0x3F7FFFFFu, 0x3F800001u, 0x3FFFFFFFu, 0x40000000u, 0xC0000000u, 0x3F000000u,
            0x3FC00000u, 0x33800000u, 0x34000000u, 0x35800000u, 0x4B000000u, 0x4B7FFFFFu,
            0x4B800000u, 0xCB000001u, 0x49800000u, 0xC9800000u, 0x497FFFF8u, 0x49800004u,
            0xC9800004u, 0x1F800000u, 0x20000000u, 0x5F800000u, 0x5F000000u, 0x7F000000u,
            0x7F7FFFFFu, 0xFF7FFFFFu, 0x73000000u, 0x7F800000u, 0xFF800000u, 0x7FC00000u,
            0xFFC00000u, 0x7F800001u, 0x7FBFFFFFu, 0x4B7FFFFFu, 0x3EFFFFFFu, 0x3F000001u,
            0x3FC00001u, 0x40200000u, 0x40400000u, 0x40600000u, 0xBFC00000u, 0x4E800000u,
            0xCE800000u, 0x567FFFFFu, 0xD6800000u, 0x56800000u, 0x52FFFFFFu, 0xD3000000u};
  }

  std::vector<uint64_t> edge_integers() {
    std::vector<uint64_t> out;
    int64_t list[] = {0,
                      1,
                      -1,
                      2,
                      -2,
                      (int64_t(1) << 24) - 1,
                      int64_t(1) << 24,
                      (int64_t(1) << 24) + 1,
                      (int64_t(1) << 25) + 1,
                      (int64_t(1) << 25) + 3,
                      (int64_t(1) << 25) - 1,
                      (int64_t(1) << 49) - 1,
                      -(int64_t(1) << 49),
                      -(int64_t(1) << 49) + 1,
                      (int64_t(1) << 21) - 1,
                      -(int64_t(1) << 21),
                      0x2AAAAAAAAAAAALL,
                      -0x1555555555555LL,
                      (int64_t(0xFFFFFF) << 25) | (int64_t(1) << 24),
                      (int64_t(0xFFFFFE) << 25) | (int64_t(1) << 24)};
    for (int64_t v : list) out.push_back(uint64_t(v) & kValueMask);
    return out;
  }

  uint64_t random_value() {
    switch (bench_.below(5)) {
      case 0:
        return (uint64_t(bench_.next()) << 32 | bench_.next()) & kValueMask;
      case 1: {
        int width = 1 + bench_.below(50);
        uint64_t v = (uint64_t(bench_.next()) << 32 | bench_.next()) & ((uint64_t(1) << width) - 1);
        return (bench_.chance(50) ? uint64_t(-int64_t(v)) : v) & kValueMask;
      }
      case 2: {
        // ties and near ties at the 24-bit rounding point
        int shift = 1 + bench_.below(25);
        uint64_t head = (uint64_t(1) << 23) | bench_.below(1u << 23);
        uint64_t low = uint64_t(1) << (shift - 1);
        int64_t adjust = int64_t(bench_.below(3)) - 1;
        uint64_t v = (head << shift) + low + uint64_t(adjust);
        v &= (uint64_t(1) << 49) - 1;
        return (bench_.chance(50) ? uint64_t(-int64_t(v)) : v) & kValueMask;
      }
      case 3: {
        int width = 1 + bench_.below(22);
        uint64_t v = bench_.next() & ((uint64_t(1) << width) - 1);
        return (bench_.chance(50) ? uint64_t(-int64_t(v)) : v) & kValueMask;
      }
      default: {
        std::vector<uint64_t> edges = edge_integers();
        return edges[bench_.below(edges.size())];
      }
    }
  }

  uint32_t random_mantissa() {
    switch (bench_.below(6)) {
      case 0:
        return 0;
      case 1:
        return 0x7FFFFF;
      case 2:
        return bench_.next() & 0x7FFFFF & ~((1u << bench_.below(23)) - 1);
      case 3:
        return 1u << bench_.below(23);
      default:
        return bench_.next() & 0x7FFFFF;
    }
  }

  uint32_t make(bool sign, int exponent, uint32_t mantissa) {
    if (exponent < 0) exponent = 0;
    if (exponent > 255) exponent = 255;
    return (sign ? 0x80000000u : 0u) | (uint32_t(exponent) << 23) | (mantissa & 0x7FFFFF);
  }

  uint32_t random_float() {
    static const int centers[] = {0, 1, 2, 40, 64, 100, 120, 127, 140, 150, 170, 190, 250, 254, 255};
    switch (bench_.below(4)) {
      case 0:
        return bench_.next();
      default: {
        int exponent = centers[bench_.below(sizeof centers / sizeof centers[0])] +
                       int(bench_.below(7)) - 3;
        return make(bench_.chance(50), exponent, random_mantissa());
      }
    }
  }

  // halfway and near-limit values for the converters
  uint32_t random_f2i_operand() {
    const F2iShape& shape = kShapes[bench_.below(4)];
    bool sign = bench_.chance(50);
    if (bench_.chance(50)) {
      // n + 1/2 scaled down, n of up to 22 bits so the value is exact
      uint32_t n = bench_.below(1u << (1 + bench_.below(22)));
      double v = (double(n) + 0.5) / double(uint64_t(1) << shape.scale);
      float f = float(v);
      uint32_t bits;
      std::memcpy(&bits, &f, 4);
      return bits | (sign ? 0x80000000u : 0u);
    }
    // around 2^(width-1) after scaling
    int exponent = 127 + shape.width - 1 - shape.scale + int(bench_.below(3)) - 1;
    uint32_t mantissa = bench_.chance(50) ? (0x7FFFFFu - bench_.below(4)) : bench_.below(4);
    return make(sign, exponent, mantissa);
  }

  Operands random_operands() {
    Operands in;
    in.value = random_value();
    switch (bench_.below(8)) {
      case 0:
        in.a = bench_.next();
        in.b = bench_.next();
        break;
      case 1: {
        // close magnitudes for cancellation and alignment ties
        in.a = random_float();
        int ea = int((in.a >> 23) & 0xFF);
        in.b = make(bench_.chance(50), ea - int(bench_.below(30)) + 2, random_mantissa());
        break;
      }
      case 2: {
        // products near 2^-126 and 2^128
        in.a = random_float();
        int ea = int((in.a >> 23) & 0xFF);
        int target = bench_.chance(50) ? 1 : 254;
        in.b = make(bench_.chance(50), target + 127 - ea + int(bench_.below(5)) - 2,
                    random_mantissa());
        break;
      }
      case 3:
        if (!special_pairs_.empty()) {
          auto pair = special_pairs_[bench_.below(special_pairs_.size())];
          in.a = pair.first;
          in.b = pair.second;
          break;
        }
        in.a = random_float();
        in.b = random_float();
        break;
      case 4:
      case 5:
        in.a = random_f2i_operand();
        in.b = random_float();
        break;
      default:
        in.a = random_float();
        in.b = random_float();
        break;
    }
    return in;
  }
};

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_fp_bench dut(bench.context());
  long count = std::stol(bench.plusarg("count", "200000"));

  dut.clk = 0;
  dut.en = 0;
  dut.eval();

  FpBench fp_bench(bench, dut);
  fp_bench.check_latencies();
  if (bench.test() == "edge") {
    fp_bench.run_edges();
    fp_bench.report_coverage(false);
  } else if (bench.test() == "random") {
    fp_bench.run_edges();
    fp_bench.run_random(count);
    fp_bench.report_coverage(true);
  } else {
    bench.check(false, "unknown +test=" + bench.test());
  }
  std::printf("%ld comparisons\n", fp_bench.checks());
  dut.final();
  return bench.finish();
}
