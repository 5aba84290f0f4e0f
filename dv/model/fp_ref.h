#ifndef CHD_FP_REF_H
#define CHD_FP_REF_H

#include <cstdint>

namespace chd {
namespace fp {

// every operation is computed exactly on integer significands and rounded
// once on the bit pattern; nothing here goes through host floating point

struct Format {
  int precision;
  int frac_bits;
  int exp_max_field;
  int bias;
  int emin;
  int emax;
  uint32_t quiet_nan;
};

constexpr Format kFp32 = {24, 23, 255, 127, -126, 127, 0x7FC00000u};
constexpr Format kFp16 = {11, 10, 31, 15, -14, 15, 0x7E00u};

enum class Class { kZero, kNormal, kInf, kNan };

struct Unpacked {
  Class cls;
  bool sign;
  uint64_t mant;  // value = mant * 2^exp, hidden bit included
  int exp;
};

inline uint32_t sign_bit(const Format& f) { return 1u << (f.frac_bits + (f.precision == 24 ? 8 : 5)); }

inline Unpacked unpack(uint32_t bits, const Format& f) {
  int exp_bits = f.precision == 24 ? 8 : 5;
  Unpacked u;
  u.sign = (bits >> (f.frac_bits + exp_bits)) & 1u;
  int e = (bits >> f.frac_bits) & f.exp_max_field;
  uint64_t frac = bits & ((1u << f.frac_bits) - 1u);
  u.mant = 0;
  u.exp = 0;
  if (e == 0) {
    // denormal inputs are taken as zero of the same sign
    u.cls = Class::kZero;
  } else if (e == f.exp_max_field) {
    u.cls = frac ? Class::kNan : Class::kInf;
  } else {
    u.cls = Class::kNormal;
    u.mant = (uint64_t(1) << f.frac_bits) | frac;
    u.exp = e - f.bias - f.frac_bits;
  }
  return u;
}

inline uint32_t pack_zero(bool sign, const Format& f) { return sign ? sign_bit(f) : 0u; }

inline uint32_t pack_inf(bool sign, const Format& f) {
  return pack_zero(sign, f) | (uint32_t(f.exp_max_field) << f.frac_bits);
}

inline int msb64(uint64_t v) { return v ? 63 - __builtin_clzll(v) : -1; }

// round a nonzero exact value mant * 2^exp to the format: nearest even with
// an unbounded exponent, then flush below the minimum normal and overflow
inline uint32_t round_pack(bool sign, uint64_t mant, int exp, const Format& f) {
  if (mant == 0) return pack_zero(sign, f);
  int width = msb64(mant) + 1;
  if (width > f.precision) {
    int shift = width - f.precision;
    uint64_t rem = mant & ((uint64_t(1) << shift) - 1);
    uint64_t half = uint64_t(1) << (shift - 1);
    mant >>= shift;
    exp += shift;
    if (rem > half || (rem == half && (mant & 1))) {
      ++mant;
      if (mant >> f.precision) {
        mant >>= 1;
        ++exp;
      }
    }
  } else {
    int shift = f.precision - width;
    mant <<= shift;
    exp -= shift;
  }
  int e = exp + f.precision - 1;
  if (e < f.emin) return pack_zero(sign, f);
  if (e > f.emax) return pack_inf(sign, f);
  uint32_t field = uint32_t(e + f.bias);
  uint32_t frac = uint32_t(mant) & ((1u << f.frac_bits) - 1u);
  return pack_zero(sign, f) | (field << f.frac_bits) | frac;
}

inline uint32_t mul_fmt(uint32_t a, uint32_t b, const Format& f) {
  Unpacked x = unpack(a, f);
  Unpacked y = unpack(b, f);
  bool sign = x.sign != y.sign;
  if (x.cls == Class::kNan || y.cls == Class::kNan) return f.quiet_nan;
  if (x.cls == Class::kInf || y.cls == Class::kInf) {
    if (x.cls == Class::kZero || y.cls == Class::kZero) return f.quiet_nan;
    return pack_inf(sign, f);
  }
  if (x.cls == Class::kZero || y.cls == Class::kZero) return pack_zero(sign, f);
  return round_pack(sign, x.mant * y.mant, x.exp + y.exp, f);
}

inline uint32_t add_fmt(uint32_t a, uint32_t b, const Format& f) {
  Unpacked x = unpack(a, f);
  Unpacked y = unpack(b, f);
  if (x.cls == Class::kNan || y.cls == Class::kNan) return f.quiet_nan;
  if (x.cls == Class::kInf && y.cls == Class::kInf) {
    if (x.sign != y.sign) return f.quiet_nan;
    return pack_inf(x.sign, f);
  }
  if (x.cls == Class::kInf) return pack_inf(x.sign, f);
  if (y.cls == Class::kInf) return pack_inf(y.sign, f);
  if (x.cls == Class::kZero && y.cls == Class::kZero) return pack_zero(x.sign && y.sign, f);
  if (x.cls == Class::kZero) return round_pack(y.sign, y.mant, y.exp, f);
  if (y.cls == Class::kZero) return round_pack(x.sign, x.mant, x.exp, f);

  if (x.exp < y.exp) {
    Unpacked t = x;
    x = y;
    y = t;
  }

  // an operand smaller than a quarter of the result's last place only
  // steers the rounding, so it is kept as one unit below that
  int limit = f.precision + 3;
  int d = x.exp - y.exp;
  uint64_t big;
  uint64_t small;
  int exp;
  if (d < limit) {
    big = x.mant << d;
    small = y.mant;
    exp = y.exp;
  } else {
    big = x.mant << limit;
    small = 1;
    exp = x.exp - limit;
  }
  int64_t sum = (x.sign ? -int64_t(big) : int64_t(big)) + (y.sign ? -int64_t(small) : int64_t(small));
  if (sum == 0) return pack_zero(false, f);
  bool sign = sum < 0;
  return round_pack(sign, uint64_t(sign ? -sum : sum), exp, f);
}

// fp32

constexpr uint32_t kOne = 0x3F800000u;
constexpr uint32_t kTwo = 0x40000000u;
constexpr uint32_t kNan = 0x7FC00000u;

inline uint32_t fneg(uint32_t a) { return a ^ 0x80000000u; }
inline uint32_t fmul(uint32_t a, uint32_t b) { return mul_fmt(a, b, kFp32); }
inline uint32_t fadd(uint32_t a, uint32_t b) { return add_fmt(a, b, kFp32); }

inline bool is_nan(uint32_t a) { return unpack(a, kFp32).cls == Class::kNan; }
inline bool is_inf(uint32_t a) { return unpack(a, kFp32).cls == Class::kInf; }
inline bool is_finite(uint32_t a) {
  Class c = unpack(a, kFp32).cls;
  return c == Class::kZero || c == Class::kNormal;
}

// 2^k as fp32, for k in [-126, 127]
inline uint32_t pow2(int k) { return uint32_t(k + 127) << 23; }

inline uint32_t i2f(int64_t n) {
  if (n == 0) return 0;
  bool sign = n < 0;
  uint64_t mag = sign ? uint64_t(0) - uint64_t(n) : uint64_t(n);
  return round_pack(sign, mag, 0, kFp32);
}

// exact comparison after the denormal flush; nan compares unordered
inline bool fordered(uint32_t a, uint32_t b) { return !is_nan(a) && !is_nan(b); }

inline int fcompare(uint32_t a, uint32_t b) {
  Unpacked x = unpack(a, kFp32);
  Unpacked y = unpack(b, kFp32);
  auto rank = [](const Unpacked& u) -> int {
    int r = u.cls == Class::kZero ? 0 : (u.cls == Class::kInf ? 2 : 1);
    return u.sign ? -r : r;
  };
  int rx = rank(x);
  int ry = rank(y);
  if (rx != ry) return rx < ry ? -1 : 1;
  if (rx != 1 && rx != -1) return 0;

  // both finite nonzero of one sign: normalized, so exponent first
  int mag_cmp;
  if (x.exp != y.exp)
    mag_cmp = x.exp < y.exp ? -1 : 1;
  else
    mag_cmp = x.mant < y.mant ? -1 : (x.mant > y.mant ? 1 : 0);
  return rx > 0 ? mag_cmp : -mag_cmp;
}

inline bool flt(uint32_t a, uint32_t b) { return fordered(a, b) && fcompare(a, b) < 0; }
inline bool fgt(uint32_t a, uint32_t b) { return fordered(a, b) && fcompare(a, b) > 0; }

// nearest integer, ties to even; false for nan or infinity. Magnitudes past
// 2^62 saturate there and set *huge, which no caller's clamp can reach.
inline bool f2i(uint32_t a, int64_t* out, bool* huge = nullptr) {
  Unpacked u = unpack(a, kFp32);
  if (huge) *huge = false;
  if (u.cls == Class::kNan || u.cls == Class::kInf) return false;
  if (u.cls == Class::kZero) {
    *out = 0;
    return true;
  }
  uint64_t mag;
  if (u.exp >= 0) {
    if (u.exp + 24 > 62) {
      mag = uint64_t(1) << 62;
      if (huge) *huge = true;
    } else {
      mag = u.mant << u.exp;
    }
  } else {
    int shift = -u.exp;
    if (shift > 40) {
      mag = 0;
    } else {
      uint64_t q = u.mant >> shift;
      uint64_t rem = u.mant & ((uint64_t(1) << shift) - 1);
      uint64_t half = uint64_t(1) << (shift - 1);
      if (rem > half || (rem == half && (q & 1))) ++q;
      mag = q;
    }
  }
  *out = u.sign ? -int64_t(mag) : int64_t(mag);
  return true;
}

// f2i clamped to [lo, hi]; infinity clamps by its sign and nan gives zero
// before the clamp
inline int64_t f2i_clamp(uint32_t a, int64_t lo, int64_t hi) {
  int64_t v;
  if (!f2i(a, &v)) {
    if (is_nan(a))
      v = 0;
    else
      v = (a >> 31) ? lo : hi;
  }
  if (v < lo) v = lo;
  if (v > hi) v = hi;
  return v;
}

// recip seed table

inline uint32_t recip_seed(int i) {
  // round(2^24 / (256 + i + 0.5)) = round(2^25 / (513 + 2i)); never a tie
  uint64_t den = 513 + 2 * uint64_t(i);
  uint64_t num = uint64_t(1) << 26;
  uint64_t twice = num / den;  // floor(2^26 / den)
  return uint32_t((twice + 1) >> 1);
}

inline uint32_t recip(uint32_t a) {
  Unpacked u = unpack(a, kFp32);
  if (u.cls == Class::kNan) return kNan;
  if (u.cls == Class::kInf) return pack_zero(u.sign, kFp32);
  if (u.cls == Class::kZero) return pack_inf(u.sign, kFp32);

  uint32_t frac = a & 0x7FFFFFu;
  int e = int((a >> 23) & 0xFF) - 127;
  uint32_t x = 0x3F800000u | frac;
  uint32_t r0 = round_pack(false, recip_seed(frac >> 15), -16, kFp32);

  uint32_t t1 = fmul(x, r0);
  uint32_t r1 = fmul(r0, fadd(kTwo, fneg(t1)));
  uint32_t t2 = fmul(x, r1);
  uint32_t r2 = fmul(r1, fadd(kTwo, fneg(t2)));

  Unpacked r = unpack(r2, kFp32);
  if (r.cls != Class::kNormal) return r2 ^ (u.sign ? 0x80000000u : 0u);
  return round_pack(u.sign, r.mant, r.exp - e, kFp32);
}

// fp16

constexpr uint16_t kHalfOne = 0x3C00;
constexpr uint16_t kHalfNan = 0x7E00;

inline uint16_t hneg(uint16_t a) { return a ^ 0x8000u; }
inline uint16_t hmul(uint16_t a, uint16_t b) { return uint16_t(mul_fmt(a, b, kFp16)); }
inline uint16_t hadd(uint16_t a, uint16_t b) { return uint16_t(add_fmt(a, b, kFp16)); }
inline bool h_is_nan(uint16_t a) { return (a & 0x7C00u) == 0x7C00u && (a & 0x3FFu); }

// fp16 ordering for min and max: denormals are taken as zero, -0 equals +0,
// and a nan makes every comparison false
inline bool hlt(uint16_t a, uint16_t b) {
  if (h_is_nan(a) || h_is_nan(b)) return false;
  auto value = [](uint16_t h) -> int32_t {
    Unpacked u = unpack(h, kFp16);
    int32_t mag;
    if (u.cls == Class::kZero)
      mag = 0;
    else if (u.cls == Class::kInf)
      mag = 0x7FFFFFFF;
    else
      mag = int32_t(h & 0x7FFFu);
    return u.sign ? -mag : mag;
  };
  return value(a) < value(b);
}

// denormal fp16 taken as zero of the same sign
inline uint16_t h_flush(uint16_t h) { return (h & 0x7C00u) ? h : uint16_t(h & 0x8000u); }

// min and max return the flushed operand
inline uint16_t hmin(uint16_t a, uint16_t b) { return hlt(a, b) ? h_flush(a) : h_flush(b); }
inline uint16_t hmax(uint16_t a, uint16_t b) { return hlt(b, a) ? h_flush(a) : h_flush(b); }

// exact fp16 value as fp32 (fp16 denormals included, they are normal fp32)
inline uint32_t h2f(uint16_t h) {
  uint32_t sign = uint32_t(h & 0x8000u) << 16;
  int e = (h >> 10) & 0x1F;
  uint32_t frac = h & 0x3FFu;
  if (e == 0x1F) return frac ? kNan : (sign | 0x7F800000u);
  if (e == 0) {
    if (!frac) return sign;
    return round_pack(sign != 0, frac, -24, kFp32);
  }
  return sign | (uint32_t(e - 15 + 127) << 23) | (frac << 13);
}

// fp32 rounded to fp16 under the fp16 rules
inline uint16_t f2h(uint32_t a) {
  Unpacked u = unpack(a, kFp32);
  if (u.cls == Class::kNan) return kHalfNan;
  if (u.cls == Class::kInf) return uint16_t(pack_inf(u.sign, kFp16));
  if (u.cls == Class::kZero) return uint16_t(pack_zero(u.sign, kFp16));
  return uint16_t(round_pack(u.sign, u.mant, u.exp, kFp16));
}

// unorm c of n bits to fp16: c / (2^n - 1) rounded to nearest even
inline uint16_t unorm_to_half(uint32_t c, int n) {
  if (c == 0) return 0;
  uint64_t den = (uint64_t(1) << n) - 1;
  if (c >= den) return kHalfOne;
  // find e with 2^e <= c/den < 2^(e+1), then q = c * 2^(10-e) / den
  int e = -1;
  while ((uint64_t(c) << (-e)) < den) --e;
  int shift = 10 - e;
  uint64_t num = uint64_t(c) << shift;
  uint64_t q = num / den;
  uint64_t rem = num % den;
  // remainder compare against den/2 exactly: 2*rem vs den
  if (2 * rem > den || (2 * rem == den && (q & 1))) ++q;
  int exp = -shift;
  if (q >> 11) {
    q >>= 1;
    ++exp;
  }
  return uint16_t(round_pack(false, q, exp, kFp16));
}

// fp16 to unorm n: nan to 0, clamp to [0, 1], floor(v (2^n - 1) + 1/2)
inline uint32_t half_to_unorm(uint16_t h, int n) {
  uint32_t max = (1u << n) - 1;
  if (h_is_nan(h)) return 0;
  if (h & 0x8000u) return 0;
  int e = (h >> 10) & 0x1F;
  if (e == 0x1F) return max;
  if (h >= kHalfOne) return max;
  uint64_t mant;
  int exp;
  if (e == 0) {
    mant = h & 0x3FFu;
    exp = -24;
  } else {
    mant = (h & 0x3FFu) | 0x400u;
    exp = e - 15 - 10;
  }
  // value = mant * 2^exp with exp < 0; floor(mant * max * 2^exp + 1/2)
  int shift = -exp;
  uint64_t scaled = mant * max;
  uint64_t result = (scaled + (uint64_t(1) << (shift - 1))) >> shift;
  return uint32_t(result);
}

// fp16 held in an rgba16f sample: denormals flushed, nan canonical
inline uint16_t half_store(uint16_t h) { return h_is_nan(h) ? kHalfNan : h_flush(h); }

}  // namespace fp
}  // namespace chd

#endif
