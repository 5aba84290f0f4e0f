#ifndef CHD_SHADER_FN_H
#define CHD_SHADER_FN_H

#include <cstdint>

// The shader of the testbench. Colour, kill and depth are a pure function of
// the request fields (pass, prim, x, y, bary), so the reference model and the
// shader model compute the same response. Barycentrics take part in the hash,
// so a request with wrong barycentrics shows up as a colour mismatch.

namespace chd {

struct ShaderInput {
  uint32_t pass;     // pass number, 8 bits
  uint32_t prim;     // primitive id in the pass
  uint32_t x;        // top-left pixel of the quad, even
  uint32_t y;
  uint32_t bary[8];  // pixel p: b1 in bary[2p], b2 in bary[2p+1], fp32 bits
};

struct ShaderOutput {
  uint16_t color[16];  // pixel p: r, g, b, a fp16 in color[4p .. 4p+3]
  uint8_t kill;        // bit p discards pixel p under shader discard
  uint32_t depth[4];   // unorm24 per pixel, used under shader depth
};

inline uint64_t shader_mix(uint64_t h) {
  h ^= h >> 30;
  h *= 0xbf58476d1ce4e5b9ULL;
  h ^= h >> 27;
  h *= 0x94d049bb133111ebULL;
  h ^= h >> 31;
  return h;
}

inline uint64_t shader_hash(const ShaderInput& in) {
  uint64_t h = 0x43484454c0ffee01ULL;
  h = shader_mix(h ^ ((uint64_t)(in.pass & 0xffu) << 32) ^ (in.prim & 0xffffu));
  h = shader_mix(h ^ ((uint64_t)(in.x & 0xffffu) << 16) ^ (in.y & 0xffffu));
  for (int i = 0; i < 8; i += 2) {
    h = shader_mix(h ^ ((uint64_t)in.bary[i] << 32) ^ in.bary[i + 1]);
  }
  return h;
}

// fp16 channel value: mostly in (0, 1), with a few values past 1, negative,
// denormal, infinite or NaN so the format rules are exercised
inline uint16_t shader_channel(uint64_t h) {
  static const uint16_t special[16] = {0x0000, 0x8000, 0x3c00, 0x0001, 0x83ff, 0x7bff,
                                       0x7c00, 0xfc00, 0x7e00, 0x7d01, 0x4000, 0xbc00,
                                       0x3800, 0x3bff, 0x3c01, 0x1400};
  const uint32_t select = (uint32_t)(h & 63u);
  if (select == 0) return special[(h >> 6) & 15u];
  const uint32_t mantissa = (uint32_t)((h >> 10) & 0x3ffu);
  const uint32_t exponent = 8u + (uint32_t)((h >> 20) % 7u);  // 2^-7 .. just below 1
  return (uint16_t)((exponent << 10) | mantissa);
}

inline ShaderOutput shader_fn(const ShaderInput& in) {
  ShaderOutput out;
  const uint64_t base = shader_hash(in);
  for (int p = 0; p < 4; ++p) {
    for (int c = 0; c < 4; ++c) {
      out.color[4 * p + c] = shader_channel(shader_mix(base ^ (uint64_t)(4 * p + c + 1)));
    }
  }
  const uint64_t extra = shader_mix(base ^ 0x5a5a5a5a00000000ULL);
  out.kill = 0;
  for (int p = 0; p < 4; ++p) {
    if (((extra >> (2 * p)) & 3u) == 0) out.kill |= (uint8_t)(1u << p);
  }
  for (int p = 0; p < 4; ++p) {
    out.depth[p] = (uint32_t)(shader_mix(extra ^ (uint64_t)(p + 1)) & 0xffffffu);
  }
  return out;
}

// port packing: color[255:0] as 8 words, depth[95:0] as 3 words
inline void shader_pack_color(const ShaderOutput& out, uint32_t words[8]) {
  for (int p = 0; p < 4; ++p) {
    words[2 * p] = (uint32_t)out.color[4 * p] | ((uint32_t)out.color[4 * p + 1] << 16);
    words[2 * p + 1] = (uint32_t)out.color[4 * p + 2] | ((uint32_t)out.color[4 * p + 3] << 16);
  }
}

inline void shader_pack_depth(const ShaderOutput& out, uint32_t words[3]) {
  words[0] = words[1] = words[2] = 0;
  for (int p = 0; p < 4; ++p) {
    for (int b = 0; b < 24; ++b) {
      const int bit = 24 * p + b;
      if ((out.depth[p] >> b) & 1u) words[bit / 32] |= 1u << (bit % 32);
    }
  }
}

}  // namespace chd

#endif
