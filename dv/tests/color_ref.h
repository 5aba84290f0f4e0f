// colour rules of the specification, for the blend and write-back benches
#pragma once

#include <cstdint>

#include "fp_ref.h"

namespace color_ref {

namespace fp = chd::fp;

inline uint16_t one_minus(uint16_t x) { return fp::hadd(fp::kHalfOne, fp::hneg(x)); }

inline int bytes_log2(int format) { return format == 0 ? 2 : format == 1 ? 1 : 3; }

inline uint64_t format_bits(int format) {
  return format == 0 ? 0xFFFFFFFFull : format == 1 ? 0xFFFFull : ~0ull;
}

// stored sample to fp16 r, g, b, a
inline void to_half(int format, uint64_t stored, uint16_t out[4]) {
  if (format == 0) {
    for (int c = 0; c < 4; ++c) out[c] = fp::unorm_to_half(uint32_t(stored >> (8 * c)) & 0xFF, 8);
  } else if (format == 1) {
    out[0] = fp::unorm_to_half(uint32_t(stored >> 11) & 31, 5);
    out[1] = fp::unorm_to_half(uint32_t(stored >> 5) & 63, 6);
    out[2] = fp::unorm_to_half(uint32_t(stored) & 31, 5);
    out[3] = fp::kHalfOne;
  } else {
    for (int c = 0; c < 4; ++c) out[c] = uint16_t(stored >> (16 * c));
  }
}

// fp16 r, g, b, a to a stored sample
inline uint64_t encode(int format, const uint16_t v[4]) {
  if (format == 0) {
    uint64_t out = 0;
    for (int c = 0; c < 4; ++c) out |= uint64_t(fp::half_to_unorm(v[c], 8)) << (8 * c);
    return out;
  }
  if (format == 1) {
    return (uint64_t(fp::half_to_unorm(v[0], 5)) << 11) | (uint64_t(fp::half_to_unorm(v[1], 6)) << 5) |
           uint64_t(fp::half_to_unorm(v[2], 5));
  }
  uint64_t out = 0;
  for (int c = 0; c < 4; ++c) out |= uint64_t(fp::half_store(v[c])) << (16 * c);
  return out;
}

inline uint64_t channel_bits(int format, int mask) {
  uint64_t bits = 0;
  for (int c = 0; c < 4; ++c) {
    if (!((mask >> c) & 1)) continue;
    if (format == 0) bits |= uint64_t(0xFF) << (8 * c);
    if (format == 1 && c == 0) bits |= 0x1Fu << 11;
    if (format == 1 && c == 1) bits |= 0x3Fu << 5;
    if (format == 1 && c == 2) bits |= 0x1Fu;
    if (format == 2) bits |= uint64_t(0xFFFF) << (16 * c);
  }
  return bits;
}

struct Draw {
  bool enable = false;
  int color_eq = 0, alpha_eq = 0, src_color = 1, dst_color = 0, src_alpha = 1, dst_alpha = 0;
  int write_mask = 15;
  uint16_t k[4] = {0, 0, 0, 0};

  // state record bits [70:0] as two words
  void state_bits(uint64_t random_low, uint64_t* low, uint64_t* high) const {
    uint64_t blend_bits = uint64_t(enable) | (uint64_t(color_eq) << 1) | (uint64_t(alpha_eq) << 4) |
                          (uint64_t(src_color) << 7) | (uint64_t(dst_color) << 11) |
                          (uint64_t(src_alpha) << 15) | (uint64_t(dst_alpha) << 19) |
                          (uint64_t(write_mask) << 23);
    *low = (random_low & ((uint64_t(1) << 44) - 1)) | ((blend_bits & ((uint64_t(1) << 20) - 1)) << 44);
    *high = blend_bits >> 20;
  }
};

inline uint16_t factor(int f, int c, const uint16_t s[4], const uint16_t d[4], const uint16_t k[4]) {
  switch (f) {
    case 0: return 0;
    case 1: return fp::kHalfOne;
    case 2: return s[c];
    case 3: return one_minus(s[c]);
    case 4: return d[c];
    case 5: return one_minus(d[c]);
    case 6: return s[3];
    case 7: return one_minus(s[3]);
    case 8: return d[3];
    case 9: return one_minus(d[3]);
    case 10: return k[c];
    case 11: return one_minus(k[c]);
    case 12: return k[3];
    case 13: return one_minus(k[3]);
    default: return c < 3 ? fp::hmin(s[3], one_minus(d[3])) : fp::kHalfOne;
  }
}

inline void blend(const Draw& draw, const uint16_t s[4], const uint16_t d[4], uint16_t out[4]) {
  for (int c = 0; c < 4; ++c) {
    if (!draw.enable) {
      out[c] = s[c];
      continue;
    }
    const bool alpha = c == 3;
    const int eq = alpha ? draw.alpha_eq : draw.color_eq;
    const uint16_t sf = factor(alpha ? draw.src_alpha : draw.src_color, c, s, d, draw.k);
    const uint16_t df = factor(alpha ? draw.dst_alpha : draw.dst_color, c, s, d, draw.k);
    const uint16_t ps = fp::hmul(s[c], sf);
    const uint16_t pd = fp::hmul(d[c], df);
    switch (eq) {
      case 0: out[c] = fp::hadd(ps, pd); break;
      case 1: out[c] = fp::hadd(ps, fp::hneg(pd)); break;
      case 2: out[c] = fp::hadd(pd, fp::hneg(ps)); break;
      case 3: out[c] = fp::hmin(s[c], d[c]); break;
      default: out[c] = fp::hmax(s[c], d[c]); break;
    }
  }
}

// one covered sample: blend and merge under the channel write mask
inline uint64_t apply(int format, const Draw& draw, const uint16_t src[4], uint64_t stored) {
  uint16_t dst[4], out[4];
  to_half(format, stored, dst);
  blend(draw, src, dst, out);
  const uint64_t bits = channel_bits(format, draw.write_mask);
  return (encode(format, out) & bits) | (stored & ~bits & format_bits(format));
}

// box resolve of four samples
inline uint64_t resolve(int format, const uint64_t s[4]) {
  if (format == 0) {
    uint64_t out = 0;
    for (int c = 0; c < 4; ++c) {
      uint32_t sum = 2;
      for (int i = 0; i < 4; ++i) sum += uint32_t(s[i] >> (8 * c)) & 0xFF;
      out |= uint64_t(sum >> 2) << (8 * c);
    }
    return out;
  }
  if (format == 1) {
    const int shift[3] = {11, 5, 0};
    const int bits[3] = {5, 6, 5};
    uint64_t out = 0;
    for (int c = 0; c < 3; ++c) {
      uint32_t sum = 2;
      for (int i = 0; i < 4; ++i) sum += uint32_t(s[i] >> shift[c]) & ((1u << bits[c]) - 1);
      out |= uint64_t(sum >> 2) << shift[c];
    }
    return out;
  }
  uint64_t out = 0;
  for (int c = 0; c < 4; ++c) {
    uint32_t v[4];
    for (int i = 0; i < 4; ++i) v[i] = fp::h2f(uint16_t(s[i] >> (16 * c)));
    const uint32_t sum = fp::fadd(fp::fadd(v[0], v[1]), fp::fadd(v[2], v[3]));
    out |= uint64_t(fp::half_store(fp::f2h(fp::fmul(sum, 0x3E800000u)))) << (16 * c);
  }
  return out;
}

}  // namespace color_ref
