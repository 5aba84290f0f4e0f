#ifndef CHD_SCENE_H
#define CHD_SCENE_H

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <vector>

#include "chd_model.h"
#include "sim.h"

namespace chd {

namespace reg {
enum : uint32_t {
  kId = 0x000,
  kBuild = 0x004,
  kControl = 0x008,
  kStatus = 0x00C,
  kIrqStatus = 0x010,
  kIrqEnable = 0x014,
  kRingBase = 0x020,
  kRingSize = 0x024,
  kRingHead = 0x028,
  kRingTail = 0x02C,
  kPassBase0 = 0x030,
  kPassBase1 = 0x034,
  kBinWinBase = 0x038,
  kBinWinLimit = 0x03C,
  kRtWinBase = 0x040,
  kRtWinLimit = 0x044,
  kContext = 0x048,
  kFrameCount = 0x04C,
  kWatchdog = 0x050,
  kFaultStatus = 0x060,
  kFaultCode = 0x064,
  kFaultContext = 0x068,
  kFaultPrim = 0x06C,
  kFaultAddr = 0x070,
  kFaultPop = 0x074,
  kCntPrims = 0x080,
  kCntNan = 0x084,
  kCntCulled = 0x088,
  kCntClipped = 0x08C,
  kCntZeroArea = 0x090,
  kCntFace = 0x094,
  kCntOffTarget = 0x098,
  kCntPasses = 0x09C,
};
const uint32_t kIdValue = 0x43484454;
const uint32_t kStatusBusy = 1, kStatusIdle = 2, kStatusFault = 4, kStatusError = 8, kStatusDraining = 16;
const uint32_t kIrqFrameDone = 1, kIrqFault = 2, kIrqRingEmpty = 4;
}  // namespace reg

enum Topology { kTriList = 0, kTriStrip = 1, kTriFan = 2, kPointList = 3, kLineList = 4, kLineStrip = 5 };

inline uint32_t fbits(float f) {
  uint32_t b;
  std::memcpy(&b, &f, 4);
  return b;
}

inline float bitsf(uint32_t b) {
  float f;
  std::memcpy(&f, &b, 4);
  return f;
}

inline uint16_t half_bits(float f) {
  // exact for the simple values the tests use
  if (f == 0.0f) return std::signbit(f) ? 0x8000 : 0;
  const uint32_t b = fbits(f);
  const uint32_t sign = (b >> 16) & 0x8000u;
  const int e = (int)((b >> 23) & 0xff) - 127 + 15;
  if (e >= 31) return (uint16_t)(sign | 0x7c00u);
  if (e <= 0) return (uint16_t)sign;
  return (uint16_t)(sign | ((uint32_t)e << 10) | ((b >> 13) & 0x3ffu));
}

// command ring and vertex stream of a run
struct Scene {
  std::vector<uint32_t> dwords;
  std::vector<size_t> packet_ends;
  std::vector<model::Beat> beats;
  int frames = 0;
  int draws = 0;

  void packet(const std::vector<uint32_t>& p) {
    dwords.insert(dwords.end(), p.begin(), p.end());
    packet_ends.push_back(dwords.size());
  }
  void nop(int payload) {
    std::vector<uint32_t> p(1 + payload, 0xdeadbeefu);
    p[0] = (uint32_t)payload << 8;
    packet(p);
  }
  void set_state(int first, const std::vector<uint32_t>& words) {
    std::vector<uint32_t> p;
    p.push_back(0x01u | ((uint32_t)first << 8) | ((uint32_t)words.size() << 16));
    p.insert(p.end(), words.begin(), words.end());
    packet(p);
  }
  void set_word(int index, uint32_t value) { set_state(index, {value}); }
  void draw(int topology, std::vector<model::Beat> b) {
    if (b.empty()) return;
    for (auto& x : b) x.last = false;
    b.back().last = true;
    packet({0x02u | ((uint32_t)topology << 8), (uint32_t)b.size()});
    beats.insert(beats.end(), b.begin(), b.end());
    ++draws;
  }
  void end_frame() {
    packet({0x03u});
    ++frames;
  }
};

inline model::Beat restart_beat() {
  model::Beat b;
  b.restart = true;
  return b;
}

// render target and draw state used by most tests
struct TargetSetup {
  int width = 2048;
  int height = 2048;
  int format = 0;  // RGBA8
  bool depth_store = false;
  uint32_t color_base = 0x08000000;
  uint32_t depth_base = 0x0a000000;
  uint32_t scratch_color_base = 0x0c000000;
  uint32_t scratch_depth_base = 0x0e000000;
  uint32_t clear_rg = 0x00003c00;  // r 1.0, g 0
  uint32_t clear_ba = 0x3c003800;  // b 0.5, a 1.0
  uint32_t clear_depth = 0x00ffffff;

  int bytes() const { return format == 0 ? 4 : (format == 1 ? 2 : 8); }
  uint32_t pitch() const { return (uint32_t)((width * bytes() + 31) / 32 * 32); }
  uint32_t size_word() const { return (uint32_t)(width - 1) | ((uint32_t)(height - 1) << 16); }

  // state words 0..21
  std::vector<uint32_t> words() const {
    std::vector<uint32_t> w(22, 0);
    w[0] = 0;                                  // no cull
    w[1] = 1u | (1u << 3) | (1u << 4);         // less, test, write
    w[2] = 0;
    w[3] = 0;
    w[4] = 0xfu << 23;                         // write rgba
    w[5] = 0;
    w[6] = 0;
    w[7] = 0x0100;
    w[8] = fbits(width / 2.0f);
    w[9] = fbits(width / 2.0f);
    w[10] = fbits(height / 2.0f);
    w[11] = fbits(height / 2.0f);
    w[12] = size_word();
    w[13] = (uint32_t)format | (depth_store ? 4u : 0u);
    w[14] = color_base;
    w[15] = pitch();
    w[16] = depth_base;
    w[17] = scratch_color_base;
    w[18] = scratch_depth_base;
    w[19] = clear_rg;
    w[20] = clear_ba;
    w[21] = clear_depth;
    return w;
  }
};

// clip-space vertex that lands near pixel (px, py) under the viewport of
// TargetSetup (scale and offset of half the size), depth in [0, 1]
inline model::Beat clip_vertex(double px, double py, double depth, double w, int width, int height) {
  model::Beat b;
  const double hx = width / 2.0, hy = height / 2.0;
  b.x = fbits((float)((px - hx) / hx * w));
  b.y = fbits((float)((py - hy) / hy * w));
  b.z = fbits((float)(depth * w));
  b.w = fbits((float)w);
  return b;
}

// vertex at w = 1 whose screen position is exactly (px, py) under the
// viewport of TargetSetup, for positions on the 1/256 grid
inline model::Beat pixel_vertex(double px, double py, double depth, const TargetSetup& t) {
  return clip_vertex(px, py, depth, 1.0, t.width, t.height);
}

// vertex with the exact screen position x, y (pixels) under a unit viewport
// (scale 1, offset 0) and w = 1
inline model::Beat unit_vertex(float x, float y, float z) {
  model::Beat b;
  b.x = fbits(x);
  b.y = fbits(y);
  b.z = fbits(z);
  b.w = fbits(1.0f);
  return b;
}

inline model::Beat raw_vertex(uint32_t x, uint32_t y, uint32_t z, uint32_t w) {
  model::Beat b;
  b.x = x;
  b.y = y;
  b.z = z;
  b.w = w;
  return b;
}

// random triangle, small ones much more likely than large ones, always
// inside the guard band and between the near and far planes
inline void random_triangle(Rng& rng, int width, int height, double max_size, model::Beat out[3],
                            double margin = 64.0) {
  const double size = std::min(max_size, 2.0 + 400.0 * rng.uniform() * rng.uniform() * rng.uniform() *
                                                   (rng.chance(0.05) ? 8.0 : 1.0));
  const double cx = rng.uniform(-margin, width + margin);
  const double cy = rng.uniform(-margin, height + margin);
  for (int i = 0; i < 3; ++i) {
    const double px = std::min(4000.0, std::max(-4000.0, cx + rng.uniform(-size, size)));
    const double py = std::min(4000.0, std::max(-4000.0, cy + rng.uniform(-size, size)));
    const double w = rng.uniform(0.5, 3.0);
    const double z = rng.uniform(0.05, 0.95);
    out[i] = clip_vertex(px, py, z, w, width, height);
  }
}

// a corner that needs the clipper, placed around pixel (px, py): behind the
// near plane, past the far plane, behind the eye, at w close to zero, or
// beyond the guard band
inline model::Beat clipped_vertex(Rng& rng, double px, double py, int width, int height) {
  const double w = rng.uniform(0.5, 3.0);
  switch (rng.range(0, 4)) {
    case 0: {
      model::Beat b = clip_vertex(px, py, 0.5, w, width, height);
      b.z = fbits((float)(-rng.uniform(0.02, 2.0) * w));
      return b;
    }
    case 1: {
      model::Beat b = clip_vertex(px, py, 0.5, w, width, height);
      b.z = fbits((float)(rng.uniform(1.02, 3.0) * w));
      return b;
    }
    case 2: {
      model::Beat b = clip_vertex(px, py, 0.5, w, width, height);
      const double behind = -rng.uniform(0.05, 3.0);
      b.x = fbits((float)(bitsf(b.x) / w * -behind));
      b.y = fbits((float)(bitsf(b.y) / w * -behind));
      b.z = fbits((float)(rng.uniform(0.0, 1.0) * -behind));
      b.w = fbits((float)behind);
      return b;
    }
    case 3: {
      static const uint32_t tiny[] = {0x35800000u, 0x357fffffu, 0x35800001u, 0x34800000u, 0x30000000u,
                                      0x00000000u, 0x80000000u, 0xb5800000u, 0x00400000u};
      model::Beat b = clip_vertex(px, py, 0.5, 1.0, width, height);
      b.w = tiny[rng.range(0, (int64_t)(sizeof(tiny) / sizeof(tiny[0])) - 1)];
      b.z = fbits(bitsf(b.w) * 0.5f);
      return b;
    }
    default: {
      const double reach = rng.uniform(4100.0, 60000.0) * (rng.chance(0.5) ? 1.0 : -1.0);
      return rng.chance(0.5) ? clip_vertex(reach, py, rng.uniform(0.1, 0.9), w, width, height)
                             : clip_vertex(px, reach, rng.uniform(0.1, 0.9), w, width, height);
    }
  }
}

// random triangle that needs the clipper and keeps a corner inside the
// target, so part of it is usually drawn
inline void random_clipped_triangle(Rng& rng, int width, int height, model::Beat out[3]) {
  const double cx = rng.uniform(0, width), cy = rng.uniform(0, height);
  const double spread = rng.uniform(4.0, 200.0);
  const int keep = (int)rng.range(0, 2);
  const int clipped = (int)rng.range(1, 2);
  for (int i = 0; i < 3; ++i) {
    const double px = cx + rng.uniform(-spread, spread), py = cy + rng.uniform(-spread, spread);
    const bool cut = i != keep && (clipped == 2 || i == (keep + 1) % 3);
    out[i] = cut ? clipped_vertex(rng, px, py, width, height)
                 : clip_vertex(px, py, rng.uniform(0.05, 0.95), rng.uniform(0.5, 3.0), width, height);
  }
}

// beats of a draw of any topology with restarts, in which about clip_share
// of the vertices need the clipper; POINT_SIZE is drawn anew for points and
// lines. Returns the topology.
inline int random_mixed_beats(Scene& s, Rng& rng, const TargetSetup& t, int vertices, double clip_share,
                              std::vector<model::Beat>* out) {
  const int topology = (int)rng.range(0, 5);
  if (topology >= kPointList) {
    const uint32_t size = (uint32_t)rng.range(0x100, rng.chance(0.8) ? 0x800 : 0x4000);
    const uint32_t width = rng.chance(0.2) ? 0u : (uint32_t)rng.range(0x100, rng.chance(0.8) ? 0x600 : 0x4000);
    s.set_word(7, size | (width << 16));
  }
  std::vector<model::Beat>& beats = *out;
  beats.clear();
  double cx = rng.uniform(0, t.width), cy = rng.uniform(0, t.height);
  const double spread = rng.uniform(3.0, 120.0);
  for (int i = 0; i < vertices; ++i) {
    if (rng.chance(0.04)) beats.push_back(restart_beat());
    if (rng.chance(0.15)) {
      cx = rng.uniform(0, t.width);
      cy = rng.uniform(0, t.height);
    }
    double px, py;
    if (topology == kTriFan && (beats.empty() || beats.back().restart)) {
      px = cx;
      py = cy;
    } else if (topology == kTriFan) {
      const double a = 6.2831853 * rng.uniform();
      px = cx + spread * std::cos(a);
      py = cy + spread * std::sin(a);
    } else {
      px = cx + rng.uniform(-spread, spread);
      py = cy + rng.uniform(-spread, spread);
    }
    beats.push_back(rng.chance(clip_share)
                        ? clipped_vertex(rng, px, py, t.width, t.height)
                        : clip_vertex(px, py, rng.uniform(0.05, 0.95), rng.uniform(0.5, 3.0), t.width, t.height));
  }
  if (beats.empty() || beats.back().restart) beats.push_back(clip_vertex(cx, cy, 0.5, 1.0, t.width, t.height));
  return topology;
}

// beats of one draw of the random geometry scenes: three draws in ten are
// triangle lists in which every triangle needs the clipper, the others any
// topology with 12% of the vertices clipped. Returns the topology.
inline int random_geometry_beats(Scene& s, Rng& rng, const TargetSetup& t, int vertices,
                                 std::vector<model::Beat>* out) {
  if (rng.chance(0.3)) {
    out->clear();
    for (int i = 0; i < vertices / 3 + 1; ++i) {
      model::Beat tri[3];
      random_clipped_triangle(rng, t.width, t.height, tri);
      out->insert(out->end(), tri, tri + 3);
    }
    return kTriList;
  }
  return random_mixed_beats(s, rng, t, vertices, 0.12, out);
}

inline void random_geometry_draw(Scene& s, Rng& rng, const TargetSetup& t, int vertices) {
  std::vector<model::Beat> beats;
  const int topology = random_geometry_beats(s, rng, t, vertices, &beats);
  s.draw(topology, beats);
}

}  // namespace chd

#endif
