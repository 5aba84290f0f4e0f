#ifndef CHD_MODEL_FP_CHECKS_H
#define CHD_MODEL_FP_CHECKS_H

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>

#include "../model/fp_ref.h"

namespace chd {
namespace model_test {

struct Tally {
  int failures = 0;
  int checks = 0;
  void expect(bool ok, const char* what, uint32_t got, uint32_t want) {
    ++checks;
    if (!ok) {
      if (failures < 20) std::printf("FAIL %s: got 0x%08x want 0x%08x\n", what, got, want);
      ++failures;
    }
  }
  void equal(uint32_t got, uint32_t want, const char* what) { expect(got == want, what, got, want); }
};

inline uint32_t host_bits(float f) {
  uint32_t b;
  std::memcpy(&b, &f, 4);
  return b;
}

inline float host_float(uint32_t b) {
  float f;
  std::memcpy(&f, &b, 4);
  return f;
}

// host ieee results agree with the block's rules wherever inputs and
// result are normal or the result overflows
inline bool host_comparable(uint32_t r) {
  uint32_t e = (r >> 23) & 0xFF;
  return e >= 2;
}

inline uint32_t random_normal(std::mt19937_64& rng, int exp_lo, int exp_hi) {
  std::uniform_int_distribution<int> exp(exp_lo, exp_hi);
  uint32_t sign = uint32_t(rng() & 1) << 31;
  return sign | (uint32_t(exp(rng) + 127) << 23) | uint32_t(rng() & 0x7FFFFF);
}

inline void check_fp32(Tally& t) {
  using namespace chd::fp;
  std::mt19937_64 rng(7);

  for (int i = 0; i < 200000; ++i) {
    uint32_t a = random_normal(rng, -70, 70);
    uint32_t b = random_normal(rng, -70, 70);
    if (i % 4 == 1) b = random_normal(rng, -10, 10) ^ (a & 0x80000000u) ^ 0x80000000u;
    if (i % 4 == 2) b = ((a & 0xFF800000u) ^ 0x80000000u) | uint32_t(rng() & 0x7FFFFF);
    uint32_t want_mul = host_bits(host_float(a) * host_float(b));
    uint32_t want_add = host_bits(host_float(a) + host_float(b));
    if (host_comparable(want_mul)) t.equal(fmul(a, b), want_mul, "fmul random");
    if (host_comparable(want_add)) t.equal(fadd(a, b), want_add, "fadd random");
  }

  // wide exponent gaps only round
  for (int i = 0; i < 20000; ++i) {
    uint32_t a = random_normal(rng, -60, 60);
    uint32_t b = random_normal(rng, -126, 127);
    uint32_t want = host_bits(host_float(a) + host_float(b));
    if (host_comparable(want)) t.equal(fadd(a, b), want, "fadd gap");
  }

  // denormal inputs, flush, overflow, nan
  t.equal(fmul(0x00000001u, 0x3F800000u), 0x00000000u, "denormal times one");
  t.equal(fmul(0x80400000u, 0x3F800000u), 0x80000000u, "negative denormal times one");
  t.equal(fadd(0x00400000u, 0x00400000u), 0x00000000u, "denormal sum");
  t.equal(fadd(0x00400000u, 0x3F800000u), 0x3F800000u, "denormal plus one");
  t.equal(fmul(pow2(-100), pow2(-30)), 0x00000000u, "flush");
  t.equal(fmul(fneg(pow2(-100)), pow2(-30)), 0x80000000u, "flush keeps sign");
  t.equal(fmul(0x3F800001u, 0x007FFFFFu), 0x00000000u, "denormal operand");
  t.equal(fmul(0x3F7FFFFFu, 0x00800001u), 0x00800000u, "rounds onto min normal");
  t.equal(fmul(0x3F7FFFFFu, 0x00800000u), 0x00000000u, "just below min normal");
  t.equal(fmul(0x7F7FFFFFu, 0x40000000u), 0x7F800000u, "overflow");
  t.equal(fmul(0x7F7FFFFFu, 0xC0000000u), 0xFF800000u, "negative overflow");
  t.equal(fadd(0x7F7FFFFFu, 0x73800000u), 0x7F800000u, "add rounds to overflow");
  t.equal(fadd(0x7F7FFFFFu, 0x73000000u), 0x7F800000u, "add tie rounds to even overflow");
  t.equal(fadd(0x7F7FFFFFu, 0x72800000u), 0x7F7FFFFFu, "add quarter ulp stays");
  t.equal(fmul(0x7F800000u, 0x00000000u), kNan, "inf times zero");
  t.equal(fmul(0x7F800000u, 0x00000001u), kNan, "inf times denormal");
  t.equal(fadd(0x7F800000u, 0xFF800000u), kNan, "inf minus inf");
  t.equal(fadd(0x7F812345u, 0x3F800000u), kNan, "nan is canonical");
  t.equal(fmul(0xFFC00001u, 0x3F800000u), kNan, "negative nan is canonical");
  t.equal(fadd(0x3F800000u, 0xBF800000u), 0x00000000u, "exact zero is +0");
  t.equal(fadd(0xBF800000u, 0x3F800000u), 0x00000000u, "exact zero is +0 reversed");
  t.equal(fadd(0x80000000u, 0x80000000u), 0x80000000u, "-0 + -0");
  t.equal(fadd(0x80000000u, 0x00000000u), 0x00000000u, "-0 + +0");
  t.equal(fadd(0x80000001u, 0x80000000u), 0x80000000u, "-denormal + -0");
  t.equal(fadd(0x00000001u, 0x80000000u), 0x00000000u, "+denormal + -0");
  t.equal(fadd(0xBF800000u, 0x00000000u), 0xBF800000u, "x + 0");
  t.equal(fmul(0x80000000u, 0x3F800000u), 0x80000000u, "-0 times one");
  t.equal(fadd(0x4B800000u, 0x3F800000u), 0x4B800000u, "2^24 + 1 tie to even");
  t.equal(fadd(0x4B800001u, 0x3F800000u), 0x4B800002u, "2^24 + 2 + 1 tie to even up");

  // i2f
  t.equal(i2f(0), 0x00000000u, "i2f 0");
  t.equal(i2f(1), 0x3F800000u, "i2f 1");
  t.equal(i2f(-3), 0xC0400000u, "i2f -3");
  t.equal(i2f(16777217), 0x4B800000u, "i2f 2^24+1");
  t.equal(i2f(16777219), 0x4B800002u, "i2f 2^24+3");
  t.equal(i2f(INT64_MIN), 0xDF000000u, "i2f int64 min");
  t.equal(i2f(INT64_MAX), 0x5F000000u, "i2f int64 max");
  for (int i = 0; i < 20000; ++i) {
    int64_t n = int64_t(rng()) >> (rng() % 63);
    t.equal(i2f(n), host_bits(float(n)), "i2f random");
  }

  // f2i
  int64_t v = 99;
  auto f2i_value = [&](uint32_t a) -> uint32_t {
    v = 12345;
    bool ok = f2i(a, &v);
    return ok ? uint32_t(v) : 0xDEADBEEFu;
  };
  t.equal(f2i_value(0x40200000u), 2, "f2i 2.5");
  t.equal(f2i_value(0x40600000u), 4, "f2i 3.5");
  t.equal(f2i_value(0xC0200000u), uint32_t(-2), "f2i -2.5");
  t.equal(f2i_value(0x3F000000u), 0, "f2i 0.5");
  t.equal(f2i_value(0x3FC00000u), 2, "f2i 1.5");
  t.equal(f2i_value(0x3F000001u), 1, "f2i just above 0.5");
  t.equal(f2i_value(0xBF000001u), uint32_t(-1), "f2i just below -0.5");
  t.equal(f2i_value(0x00000001u), 0, "f2i denormal");
  t.equal(f2i_value(0x7FC00000u), 0xDEADBEEFu, "f2i nan");
  t.equal(f2i_value(0xFF800000u), 0xDEADBEEFu, "f2i -inf");
  t.equal(uint32_t(f2i_clamp(0xFF800000u, -5, 7)), uint32_t(-5), "clamp -inf");
  t.equal(uint32_t(f2i_clamp(0x7F800000u, -5, 7)), 7, "clamp inf");
  t.equal(uint32_t(f2i_clamp(0x7FC00000u, -5, 7)), 0, "clamp nan");
  t.equal(uint32_t(f2i_clamp(0x7FC00000u, 3, 7)), 3, "clamp nan into range");
  t.equal(uint32_t(f2i_clamp(0x7F7FFFFFu, -5, 7)), 7, "clamp max float");
  t.equal(uint32_t(f2i_clamp(0xFF7FFFFFu, -5, 7)), uint32_t(-5), "clamp -max float");
  for (int i = 0; i < 20000; ++i) {
    uint32_t a = random_normal(rng, -3, 40);
    int64_t got = 0;
    f2i(a, &got);
    double want = std::nearbyint(double(host_float(a)));
    t.expect(double(got) == want, "f2i random", uint32_t(got), uint32_t(int64_t(want)));
  }

  // recip seed formula end points and results
  t.equal(recip_seed(0), 65408, "seed 0");
  t.equal(recip_seed(255), 32800, "seed 255");
  for (int i = 0; i < 256; ++i) {
    double exact = 16777216.0 / (256.0 + i + 0.5);
    t.expect(recip_seed(i) == uint32_t(std::lround(exact)) && recip_seed(i) < 65536, "seed table",
             recip_seed(i), uint32_t(std::lround(exact)));
  }
  t.equal(recip(0x3F800000u), 0x3F800000u, "recip 1");
  t.equal(recip(0xC0000000u), 0xBF000000u, "recip -2");
  t.equal(recip(pow2(-126)), pow2(126), "recip min normal");
  t.equal(recip(pow2(127)), 0x00000000u, "recip 2^127 flushes");
  t.equal(recip(0xFF7FFFFFu), 0x80000000u, "recip -max flushes");
  // two newton steps in rounded fp32 land within two ulps of the true value
  for (int i = 0; i < 50000; ++i) {
    uint32_t a = random_normal(rng, -100, 100);
    uint32_t got = recip(a);
    double want = 1.0 / double(host_float(a));
    double ulp = std::ldexp(1.0, std::ilogb(want) - 23);
    double err = std::fabs(double(host_float(got)) - want);
    t.expect(err <= 2 * ulp, "recip accuracy", got, host_bits(float(want)));
  }
}

inline uint16_t host_half_bits(double d) {
  _Float16 h = (_Float16)d;
  uint16_t b;
  std::memcpy(&b, &h, 2);
  return b;
}

inline double half_value(uint16_t h) {
  _Float16 f;
  std::memcpy(&f, &h, 2);
  return double(f);
}

inline bool half_normal_or_inf(uint16_t h) {
  uint16_t e = (h >> 10) & 0x1F;
  return e >= 1 && !(e == 0x1F && (h & 0x3FF));
}

inline void check_fp16(Tally& t) {
  using namespace chd::fp;
  std::mt19937_64 rng(11);

  // products and sums of fp16 values are exact in double, so the host's
  // single rounding to fp16 is the reference where the result is normal
  for (int i = 0; i < 200000; ++i) {
    uint16_t a = uint16_t(rng());
    uint16_t b = uint16_t(rng());
    if (!half_normal_or_inf(a) || !half_normal_or_inf(b)) continue;
    double product = half_value(a) * half_value(b);
    double sum = half_value(a) + half_value(b);
    const double min_normal = std::ldexp(1.0, -14);
    if (std::fabs(product) >= min_normal) t.equal(hmul(a, b), host_half_bits(product), "hmul random");
    if (std::fabs(sum) >= min_normal) t.equal(hadd(a, b), host_half_bits(sum), "hadd random");
  }

  t.equal(hmul(0x0001, 0x3C00), 0x0000, "half denormal input");
  t.equal(hmul(0x0400, 0x3800), 0x0000, "half flush");
  t.equal(hmul(0x8400, 0x3800), 0x8000, "half flush keeps sign");
  t.equal(hmul(0x7BFF, 0x4000), 0x7C00, "half overflow");
  t.equal(hadd(0x7C00, 0xFC00), kHalfNan, "half inf minus inf");
  t.equal(hadd(0x3C00, 0xBC00), 0x0000, "half exact zero");
  t.equal(hadd(0x8000, 0x8000), 0x8000, "half -0 + -0");
  t.equal(hmul(0x7D00, 0x3C00), kHalfNan, "half nan canonical");
  t.equal(hadd(0x3C00, 0x1000), 0x3C00, "half one plus tiny");
  t.equal(hmul(0x2B2F, 0x9474), 0x8000, "half rounds below min normal then flushes");
  t.equal(hmin(0x3C00, 0x4000), 0x3C00, "hmin");
  t.equal(hmax(0x3C00, 0x4000), 0x4000, "hmax");
  t.equal(hmin(0x7E00, 0x4000), 0x4000, "hmin nan source takes dst");
  t.equal(hmin(0x4000, 0x7E00), 0x7E00, "hmin nan dst stays");

  // unorm to fp16, every code of every width
  const int widths[3] = {5, 6, 8};
  for (int n : widths) {
    uint32_t max = (1u << n) - 1;
    for (uint32_t c = 0; c <= max; ++c) {
      uint16_t want = host_half_bits(double(c) / double(max));
      t.equal(unorm_to_half(c, n), want, "unorm to half");
    }
  }

  // fp16 to unorm, every fp16 value
  for (int n : widths) {
    uint32_t max = (1u << n) - 1;
    for (uint32_t h = 0; h < 65536; ++h) {
      double v = half_value(uint16_t(h));
      uint32_t want;
      if (std::isnan(v))
        want = 0;
      else {
        if (v < 0) v = 0;
        if (v > 1) v = 1;
        want = uint32_t(std::floor(v * max + 0.5));
      }
      t.equal(half_to_unorm(uint16_t(h), n), want, "half to unorm");
    }
  }
  t.equal(half_to_unorm(0x3800, 8), 128, "0.5 to unorm8 rounds half up");
  t.equal(half_to_unorm(0x3800, 5), 16, "0.5 to unorm5");

  // fp16 and fp32 conversions
  for (uint32_t h = 0; h < 65536; ++h) {
    double v = half_value(uint16_t(h));
    if (std::isnan(v)) {
      t.equal(h2f(uint16_t(h)), kNan, "h2f nan");
      continue;
    }
    t.equal(h2f(uint16_t(h)), host_bits(float(v)), "h2f");
    if (half_normal_or_inf(uint16_t(h)) || (h & 0x7FFF) == 0)
      t.equal(f2h(h2f(uint16_t(h))), h, "f2h round trip");
  }
  t.equal(f2h(0x33800000u), 0x0000, "f2h below fp16 normal");
  t.equal(f2h(0x387FF000u), 0x0400, "f2h rounds up onto min normal");
  t.equal(f2h(0x477FF000u), 0x7C00, "f2h rounds up to overflow");
  t.equal(f2h(0x477FEFFFu), 0x7BFF, "f2h below overflow");
  t.equal(f2h(0x7F812345u), kHalfNan, "f2h nan");
  t.equal(half_store(0xFE01), kHalfNan, "stored nan");
}

}  // namespace model_test
}  // namespace chd

#endif
