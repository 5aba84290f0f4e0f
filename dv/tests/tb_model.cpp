#include <ctime>
#include <cstdio>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "chd_model.h"
#include "fp_vectors.h"
#include "model_fp_checks.h"
#include "sim.h"

using namespace chd::model;
using chd::ShaderInput;
using chd::ShaderOutput;
namespace fp = chd::fp;

namespace {

int g_failures = 0;
int g_checks = 0;

void expect(bool ok, const std::string& what) {
  ++g_checks;
  if (!ok) {
    if (g_failures < 40) std::printf("FAIL %s\n", what.c_str());
    ++g_failures;
  }
}

template <typename T>
void expect_eq(T got, T want, const std::string& what) {
  ++g_checks;
  if (got != want) {
    if (g_failures < 40)
      std::printf("FAIL %s: got 0x%llx want 0x%llx\n", what.c_str(), (unsigned long long)got,
                  (unsigned long long)want);
    ++g_failures;
  }
}

uint32_t bits(float f) {
  uint32_t b;
  std::memcpy(&b, &f, 4);
  return b;
}

// clip space with w = 2048 and a viewport scale of 2048 puts x and y at
// pixel coordinates exactly, so vertices given in 1/256 pixel are exact
constexpr float kW = 2048.0f;

Beat vertex(double px, double py, double depth = 0.0) {
  Beat b;
  b.x = bits(float(px));
  b.y = bits(float(py));
  b.z = bits(float(depth * kW));
  b.w = bits(kW);
  return b;
}

Beat restart() {
  Beat b;
  b.restart = true;
  return b;
}

struct Target {
  int width = 64;
  int height = 64;
  int format = 0;
  bool depth_store = false;
  uint32_t clear_rg = 0;
  uint32_t clear_ba = 0;
  uint32_t clear_depth = 0xFFFFFF;
  int bytes() const { return format == 0 ? 4 : (format == 1 ? 2 : 8); }
};

struct Program {
  std::vector<uint32_t> dwords;
  std::vector<Beat> beats;

  void set(int first, const std::vector<uint32_t>& values) {
    dwords.push_back(0x01u | (uint32_t(first) << 8) | (uint32_t(values.size()) << 16));
    dwords.insert(dwords.end(), values.begin(), values.end());
  }
  void draw(int topology, std::vector<Beat> vs) {
    dwords.push_back(0x02u | (uint32_t(topology) << 8));
    dwords.push_back(uint32_t(vs.size()));
    vs.back().last = true;
    beats.insert(beats.end(), vs.begin(), vs.end());
  }
  void end_frame() { dwords.push_back(0x03u); }

  // every state word, viewport at pixel scale, opaque draws with all channels
  void standard(const Target& t) {
    uint32_t pitch = uint32_t((t.width * t.bytes() + 31) / 32 * 32);
    set(0, {0, 0, 0, 0, 0xFu << 23, 0, 0, 0x100, bits(kW), 0, bits(kW), 0,
            uint32_t(t.width - 1) | (uint32_t(t.height - 1) << 16), uint32_t(t.format) | (t.depth_store ? 4u : 0u),
            0x10000000u, pitch, 0x20000000u, 0x30000000u, 0x40000000u, t.clear_rg, t.clear_ba, t.clear_depth});
  }
};

Registers standard_registers() {
  Registers r;
  r.ring_base = 0x00100000;
  r.ring_size = 0x00100000;
  r.pass_base[0] = 0x01000000;
  r.pass_base[1] = 0x02000000;
  r.bin_win_base = 0x01000000;
  r.bin_win_limit = 0x03000000;
  r.rt_win_base = 0x10000000;
  r.rt_win_limit = 0x50000000;
  r.context = 0x5A;
  return r;
}

Build build_from(const chd::Args& args) {
  Build b;
  b.tile_size = int(args.num("tile", 32));
  b.pass_prims = int(args.num("prims", 2048));
  b.samples = int(args.num("samples", 4));
  b.quads_per_clock = int(args.num("quads", 2));
  return b;
}

Model run_program(const Build& b, const Program& p, chd::model::Shader shader = nullptr) {
  Model m(b);
  m.set_registers(standard_registers());
  if (shader) m.set_shader(shader);
  m.run(p.dwords, 0, p.beats);
  m.render();
  return m;
}

ShaderOutput constant_shader(uint16_t r, uint16_t g, uint16_t b, uint16_t a) {
  ShaderOutput out{};
  for (int p = 0; p < 4; ++p) {
    out.color[4 * p] = r;
    out.color[4 * p + 1] = g;
    out.color[4 * p + 2] = b;
    out.color[4 * p + 3] = a;
  }
  return out;
}

const Request* find_request(const Frame& f, uint32_t prim, uint32_t x, uint32_t y) {
  for (const auto& r : f.requests)
    if (r.prim == prim && r.x == x && r.y == y) return &r;
  return nullptr;
}

uint64_t surface_value(const Surface& s, int row, uint32_t offset, int bytes) {
  uint64_t v = 0;
  for (int i = 0; i < bytes; ++i) v |= uint64_t(*s.at(row, offset + uint32_t(i))) << (8 * i);
  return v;
}

// fp

void test_fp() {
  chd::model_test::Tally t;
  chd::model_test::check_fp32(t);
  chd::model_test::check_fp16(t);
  g_checks += t.checks;
  g_failures += t.failures;

  Build b;
  Model m(b);
  chd::FpVectorResult vectors;
  bool found = chd::check_fp_vector_file(&m, vectors);
  expect(found, "fp32 vector file dv/tests/cases/fp32_vertex_vectors.txt is present");
  for (const auto& s : vectors.messages) std::printf("FAIL vectors %s\n", s.c_str());
  g_checks += vectors.checked;
  g_failures += vectors.failed;
  std::printf("fp: %d vector lines\n", vectors.lines);
}

// coverage worked by hand

void test_raster() {
  auto tri = [](int x0, int y0, int x1, int y1, int x2, int y2, ScreenVertex v[3]) {
    v[0] = {x0, y0, 0};
    v[1] = {x1, y1, 0};
    v[2] = {x2, y2, 0};
  };
  ScreenVertex a[3];
  Edge ea[3];

  // legs on the axes, hypotenuse x + y = 4 pixels through no sample
  tri(0, 0, 1024, 0, 0, 1024, a);
  triangle_edges(a, ea);
  expect(ea[0].top_left && !ea[1].top_left && ea[2].top_left, "top and left edges of a right triangle");
  for (int py = 0; py < 8; ++py)
    for (int px = 0; px < 8; ++px) {
      expect(covers(ea, 1, px, py, 0) == (px + py <= 2), "one-sample coverage of the axis triangle");
      // 4x: s0 and s2 reach one pixel further along the diagonal than s1 and s3
      expect(covers(ea, 4, px, py, 0) == (px + py <= 3), "sample 0 of the axis triangle");
      expect(covers(ea, 4, px, py, 1) == (px + py <= 2), "sample 1 of the axis triangle");
      expect(covers(ea, 4, px, py, 2) == (px + py <= 3), "sample 2 of the axis triangle");
      expect(covers(ea, 4, px, py, 3) == (px + py <= 2), "sample 3 of the axis triangle");
    }

  // edges through the pixel centres: top and left included, the others not
  ScreenVertex b[3];
  ScreenVertex c[3];
  Edge eb[3];
  Edge ec[3];
  tri(128, 128, 1152, 128, 128, 1152, b);
  tri(1152, 128, 1152, 1152, 128, 1152, c);
  triangle_edges(b, eb);
  triangle_edges(c, ec);
  int union_count = 0;
  for (int py = 0; py < 8; ++py)
    for (int px = 0; px < 8; ++px) {
      bool in_b = covers(eb, 1, px, py, 0);
      bool in_c = covers(ec, 1, px, py, 0);
      expect(in_b == (px + py <= 3), "top-left rule on sample-aligned top and left edges");
      expect(in_c == (px + py >= 4 && px <= 3 && py <= 3), "bottom and right edges excluded");
      union_count += in_b + in_c;
    }
  expect_eq(union_count, 16, "two triangles of a 4x4 square cover it exactly once");
  expect(check_watertight(b, c, 1, 0, 0, 7, 7).empty(), "watertight square diagonal");
  expect(check_watertight(b, c, 4, 0, 0, 7, 7).empty(), "watertight square diagonal at 4x");

  // clockwise winding covers the same samples
  ScreenVertex bw[3] = {b[0], b[2], b[1]};
  Edge ebw[3];
  triangle_edges(bw, ebw);
  for (int py = 0; py < 8; ++py)
    for (int px = 0; px < 8; ++px)
      expect(covers(ebw, 1, px, py, 0) == covers(eb, 1, px, py, 0), "winding does not change coverage");

  // the same axis triangle through the whole model at 4x
  Build build;
  build.samples = 4;
  Target t;
  t.width = 8;
  t.height = 8;
  Program p;
  p.standard(t);
  p.draw(0, {vertex(0, 0), vertex(4, 0), vertex(0, 4)});
  p.end_frame();
  Model m = run_program(build, p);
  expect_eq(m.frames().size(), size_t(1), "one frame");
  const Frame& f = m.frames()[0];
  expect_eq(f.requests.size(), size_t(3), "three quads shaded");
  const Request* q0 = find_request(f, 0, 0, 0);
  const Request* q1 = find_request(f, 0, 2, 0);
  const Request* q2 = find_request(f, 0, 0, 2);
  expect(q0 && q1 && q2, "quads (0,0), (2,0), (0,2) requested");
  if (q0 && q1 && q2) {
    expect_eq(q0->coverage, uint16_t(0xFFFF), "quad (0,0) coverage");
    expect_eq(q1->coverage, uint16_t(0x055F), "quad (2,0) coverage");
    expect_eq(q2->coverage, uint16_t(0x055F), "quad (0,2) coverage");
    // pixel (0,0): centre (128,128) is 1/8 along both legs
    expect_eq(q0->bary[0], 0x3E000000u, "b1 of pixel (0,0)");
    expect_eq(q0->bary[1], 0x3E000000u, "b2 of pixel (0,0)");
    // pixel (3,1) of quad (2,0): centre (896, 384)
    expect_eq(q1->bary[6], bits(896.0f / 1024.0f), "b1 of pixel (3,1)");
    expect_eq(q1->bary[7], bits(384.0f / 1024.0f), "b2 of pixel (3,1)");
  }

  // render-target clipping: a target 3 pixels wide cuts quad (2,0) to its left column
  Target narrow = t;
  narrow.width = 3;
  Program pn;
  pn.standard(narrow);
  pn.draw(0, {vertex(0, 0), vertex(4, 0), vertex(0, 4)});
  pn.end_frame();
  Model mn = run_program(build, pn);
  const Request* qn = find_request(mn.frames()[0], 0, 2, 0);
  expect(qn && qn->coverage == 0x050F, "coverage clipped to the render target");
}

// depth of one sample worked by hand

void test_depth() {
  Build build;
  build.samples = 4;
  Target t;
  t.width = 64;
  t.height = 32;
  t.depth_store = true;
  t.clear_depth = 0x7F000000u | 0xFFFFFF;
  Program p;
  p.standard(t);
  p.set(1, {0x1F});  // always, test, write
  // Z = 0 at x = 0 and 2^24 - 1 at x = 2048 pixels: dz/dx = (2^24 - 1) / 2^19
  p.draw(0, {vertex(0, 0, 0.0), vertex(2048, 0, 1.0), vertex(0, 2048, 0.0)});
  p.end_frame();
  Model m = run_program(build, p);
  const Pass& pass = m.passes()[0];
  expect_eq(pass.prims.size(), size_t(1), "one primitive");
  const PrimRecord& rec = pass.prims[0];
  expect_eq(rec.v[1].x, 524288, "X1 of 2048 pixels");
  expect_eq(rec.v[1].z, 16777215u, "Z1 at z = w");
  expect_eq(rec.area2, int64_t(1) << 38, "doubled area");
  expect_eq(rec.rarea, 0x2C800000u, "rarea = 2^-38");
  expect_eq(rec.dzdx, 0x41FFFFFFu, "dzdx = 32 - 2^-19");
  expect_eq(rec.dzdy & 0x7FFFFFFFu, 0u, "dzdy = 0");

  const Frame& f = m.frames()[0];
  expect(f.depth.valid, "depth store written");
  uint32_t pitch = uint32_t(64 * 4 * 4);
  expect_eq(f.depth.pitch, pitch, "depth surface pitch");
  // pixel (1,0) sample 0 in tile 0: u = 22, v = 2 sixteenths, Gx = 33554430
  // (33554430 * 22 + 2^15) >> 16 = 11264
  expect_eq(uint32_t(surface_value(f.depth, 0, (1 * 4 + 0) * 4, 4)), 0x7F000000u | 11264u, "depth of pixel (1,0) s0");
  // pixel (33,0) sample 0 in tile 1: Zt = (2^24 - 1) * 2^10, u = 22
  // (17179868160 + 33554430 * 22 + 2^15) >> 16 = 273408
  expect_eq(uint32_t(surface_value(f.depth, 0, (33 * 4 + 0) * 4, 4)), 0x7F000000u | 273408u,
            "depth of pixel (33,0) s0");

  // every depth and stencil function against a flat triangle at Z = 2^22
  const uint32_t flat = 4194304;  // f2i(0.25 * (2^24 - 1))
  const uint32_t stored[3] = {flat - 1, flat, flat + 1};
  for (uint32_t func = 0; func < 8; ++func) {
    for (int k = 0; k < 3; ++k) {
      Target td = t;
      td.width = 8;
      td.height = 8;
      td.clear_depth = stored[k];
      Program pd;
      pd.standard(td);
      pd.set(1, {func | 0x18});
      pd.draw(0, {vertex(-1, -1, 0.25), vertex(20, -1, 0.25), vertex(-1, 20, 0.25)});
      pd.end_frame();
      Model md = run_program(build, pd);
      const Frame& fd = md.frames()[0];
      bool want = func == 7 || (func == 1 && flat < stored[k]) || (func == 2 && flat == stored[k]) ||
                  (func == 3 && flat <= stored[k]) || (func == 4 && flat > stored[k]) ||
                  (func == 5 && flat != stored[k]) || (func == 6 && flat >= stored[k]);
      uint32_t depth = uint32_t(surface_value(fd.depth, 3, (3 * 4 + 1) * 4, 4)) & 0xFFFFFF;
      expect_eq(depth, want ? flat : stored[k], "depth function " + std::to_string(func) + " case " + std::to_string(k));
      expect_eq(fd.requests.size(), size_t(want ? 16 : 0), "early quads shaded only when they pass");
    }
  }

  // stencil: two overlapping layers increment, a third draws where the count is 2
  Target ts;
  ts.width = 8;
  ts.height = 8;
  ts.depth_store = true;
  ts.clear_depth = 0x00FFFFFF;
  Program ps;
  ps.standard(ts);
  ps.set(2, {1u | (7u << 1) | (0u << 4) | (0xFFu << 12) | (0xFFu << 20), 3u << 6});  // always, incr_sat on pass
  ps.draw(0, {vertex(0, 0), vertex(8, 0), vertex(0, 8)});    // x + y < 8
  ps.draw(0, {vertex(0, 0), vertex(8, 0), vertex(8, 8)});    // y < x
  ps.set(2, {1u | (2u << 1) | (2u << 4) | (0xFFu << 12) | (0x0Fu << 20), 0});  // equal 2
  ps.set(4, {0xFu << 23});
  ps.draw(0, {vertex(-1, -1), vertex(20, -1), vertex(-1, 20)});
  ps.end_frame();
  Model ms = run_program(build, ps);
  const Frame& fs = ms.frames()[0];
  int drawn = 0;
  for (const auto& r : fs.requests)
    if (r.prim == 2) drawn += __builtin_popcount(r.coverage);
  int both = 0;
  for (int py = 0; py < 8; ++py)
    for (int px = 0; px < 8; ++px)
      for (int s = 0; s < 4; ++s) {
        int dx;
        int dy;
        sample_offset(4, s, &dx, &dy);
        int x = 256 * px + dx;
        int y = 256 * py + dy;
        bool in_first = x + y < 2048;
        bool in_second = y < x;
        uint32_t ds = uint32_t(surface_value(fs.depth, py, uint32_t((px * 4 + s) * 4), 4));
        expect_eq(ds >> 24, uint32_t(in_first + in_second), "stencil count");
        both += in_first && in_second;
      }
  expect_eq(drawn, both, "samples drawn where the stencil equals 2");
}

// blend results worked by hand

void test_blend() {
  Build build;
  build.samples = 4;
  auto full = [](Program& p) { p.draw(0, {vertex(-1, -1), vertex(20, -1), vertex(-1, 20)}); };
  auto shader = [](const ShaderInput&) { return constant_shader(0x3800, 0x3C00, 0x0000, 0x3400); };

  // rgba8, src alpha / one minus src alpha over (1.0, 0, 128/255, 1.0)
  {
    Target t;
    t.width = 4;
    t.height = 4;
    t.clear_rg = 0x3C00;
    t.clear_ba = 0x3800 | (0x3C00u << 16);
    Program p;
    p.standard(t);
    p.set(4, {1u | (6u << 7) | (7u << 11) | (1u << 15) | (0u << 19) | (0xFu << 23)});
    full(p);
    p.end_frame();
    Model m = run_program(build, p, shader);
    const Frame& f = m.frames()[0];
    expect_eq(uint32_t(surface_value(f.color, 2, 2 * 4, 4)), 223u | (64u << 8) | (96u << 16) | (64u << 24),
              "rgba8 alpha blend");
  }

  // rgb565, one + one over zero, then again with only red written
  {
    Target t;
    t.width = 4;
    t.height = 4;
    t.format = 1;
    Program p;
    p.standard(t);
    p.set(4, {1u | (1u << 7) | (1u << 11) | (1u << 15) | (1u << 19) | (0xFu << 23)});
    full(p);
    p.end_frame();
    Model m = run_program(build, p, shader);
    expect_eq(uint32_t(surface_value(m.frames()[0].color, 1, 2 * 2, 2)), 0x87E0u, "rgb565 additive");
  }

  // rgba16f, blending off, red and alpha written over (0.25, 0.5, 0.75, 1.0)
  {
    Target t;
    t.width = 4;
    t.height = 4;
    t.format = 2;
    t.clear_rg = 0x3400 | (0x3800u << 16);
    t.clear_ba = 0x3A00 | (0x3C00u << 16);
    Program p;
    p.standard(t);
    p.set(4, {0x9u << 23});
    full(p);
    p.end_frame();
    Model m = run_program(build, p, shader);
    expect_eq(surface_value(m.frames()[0].color, 3, 3 * 8, 8), uint64_t(0x3400'3A00'3800'3800ull), "rgba16f write mask");
  }

  // partial coverage resolves: pixel (3,0) of the axis triangle holds s0 and s2
  for (int format = 0; format < 3; ++format) {
    Target t;
    t.width = 8;
    t.height = 8;
    t.format = format;
    Program p;
    p.standard(t);
    p.draw(0, {vertex(0, 0), vertex(4, 0), vertex(0, 4)});
    p.end_frame();
    Model m = run_program(build, p, shader);
    uint64_t pixel = surface_value(m.frames()[0].color, 0, uint32_t(3 * t.bytes()), t.bytes());
    if (format == 0) expect_eq(pixel, uint64_t(64 | (128 << 8) | (0 << 16) | (32 << 24)), "rgba8 box resolve");
    if (format == 1) expect_eq(pixel, uint64_t((8 << 11) | (32 << 5)), "rgb565 box resolve");
    if (format == 2) expect_eq(pixel, uint64_t(0x3000'0000'3800'3400ull), "rgba16f box resolve");
  }

  // min and max ignore the factors, subtract and reverse subtract
  {
    Target t;
    t.width = 4;
    t.height = 4;
    t.format = 2;
    t.clear_rg = 0x3A00 | (0x3400u << 16);  // 0.75, 0.25
    t.clear_ba = 0x3800 | (0x3C00u << 16);  // 0.5, 1.0
    Program p;
    p.standard(t);
    // color min, alpha reverse subtract with one and one
    p.set(4, {1u | (3u << 1) | (2u << 4) | (1u << 7) | (1u << 11) | (1u << 15) | (1u << 19) | (0xFu << 23)});
    full(p);
    p.end_frame();
    Model m = run_program(build, p, shader);
    // min(0.5, 0.75), min(1, 0.25), min(0, 0.5), 1 - 0.25
    expect_eq(surface_value(m.frames()[0].color, 0, 0, 8), uint64_t(0x3A00'0000'3400'3800ull), "min and reverse subtract");
  }
}

// every stencil operation on each of the three paths, worked by hand

void test_stencil() {
  Build build;
  build.samples = 1;
  struct Case {
    uint32_t clear;
    uint32_t write_mask;
    uint32_t want[8];
  };
  // ref 0x5A; ops keep, zero, replace, incr_sat, decr_sat, invert, incr_wrap, decr_wrap
  const Case cases[3] = {
      {0x33, 0xF0, {0x33, 0x03, 0x53, 0x33, 0x33, 0xC3, 0x33, 0x33}},
      {0xFF, 0xFF, {0xFF, 0x00, 0x5A, 0xFF, 0xFE, 0x00, 0x00, 0xFE}},
      {0x00, 0xFF, {0x00, 0x00, 0x5A, 0x01, 0x00, 0xFF, 0x01, 0xFF}},
  };
  for (const Case& c : cases) {
    for (uint32_t op = 0; op < 8; ++op) {
      for (int path = 0; path < 3; ++path) {
        Target t;
        t.width = 2;
        t.height = 2;
        t.depth_store = true;
        t.clear_depth = (c.clear << 24) | 0x400000;
        // path 0 fails stencil, path 1 fails depth, path 2 passes both
        uint32_t stencil_func = path == 0 ? 0u : 7u;
        uint32_t depth_func = path == 1 ? 0u : 7u;
        Program p;
        p.standard(t);
        p.set(1, {depth_func | 0x18});
        p.set(2, {1u | (stencil_func << 1) | (0x5Au << 4) | (0xFFu << 12) | (c.write_mask << 20),
                  op << (3 * path)});
        p.draw(0, {vertex(-1, -1, 0.75), vertex(20, -1, 0.75), vertex(-1, 20, 0.75)});
        p.end_frame();
        Model m = run_program(build, p);
        uint32_t ds = uint32_t(surface_value(m.frames()[0].depth, 1, 4, 4));
        std::string what = "stencil op " + std::to_string(op) + " path " + std::to_string(path);
        expect_eq(ds >> 24, c.want[op], what);
        expect_eq(ds & 0xFFFFFF, path == 2 ? 12582911u : 0x400000u, what + " depth");
        expect_eq(m.frames()[0].requests.size(), size_t(path == 2 ? 1 : 0), what + " shaded");
      }
    }
  }

  // read mask applies to both sides, write mask keeps the other bits
  Target t;
  t.width = 2;
  t.height = 2;
  t.depth_store = true;
  t.clear_depth = 0xA5000000u;
  Program p;
  p.standard(t);
  p.set(2, {1u | (2u << 1) | (0x35u << 4) | (0x0Fu << 12) | (0x0Fu << 20), 2u << 6});
  p.draw(0, {vertex(-1, -1), vertex(20, -1), vertex(-1, 20)});
  p.end_frame();
  Model m = run_program(build, p);
  expect_eq(uint32_t(surface_value(m.frames()[0].depth, 0, 0, 4)) >> 24, 0xA5u, "equal under the read mask, replace");
}

// late draws: discard and shader depth, and early quads behind them

void test_late() {
  Build build;
  build.samples = 4;
  Target t;
  t.width = 4;
  t.height = 4;
  t.depth_store = true;
  t.clear_depth = 0x00ABCDEF;
  auto shader = [](const ShaderInput&) {
    ShaderOutput out = constant_shader(0x3C00, 0x3C00, 0x3C00, 0x3C00);
    out.kill = 0x2;
    for (int p = 0; p < 4; ++p) out.depth[p] = 0x123450u + uint32_t(p);
    return out;
  };
  auto full = [](Program& p) { p.draw(0, {vertex(-1, -1, 0.5), vertex(20, -1, 0.5), vertex(-1, 20, 0.5)}); };

  // discard: pixel 1 of every quad keeps the clear colour and depth
  {
    Program p;
    p.standard(t);
    p.set(1, {0x3F});
    full(p);
    p.set(1, {0x18});  // never, test and write, tested early
    full(p);
    p.end_frame();
    Model m = run_program(build, p, shader);
    const Frame& f = m.frames()[0];
    for (int y = 0; y < 4; ++y)
      for (int x = 0; x < 4; ++x) {
        bool killed = (x % 2) == 1 && (y % 2) == 0;
        uint32_t color = uint32_t(surface_value(f.color, y, uint32_t(4 * x), 4));
        uint32_t depth = uint32_t(surface_value(f.depth, y, uint32_t(16 * x), 4));
        expect_eq(color, killed ? 0u : 0xFFFFFFFFu, "discarded pixel colour");
        expect_eq(depth, killed ? 0x00ABCDEFu : 8388608u, "discarded pixel depth");
      }
    int late = 0;
    int optional = 0;
    for (const auto& r : f.requests) {
      if (r.prim == 0) late += r.late && r.coverage == 0xFFFF && r.raster_coverage == 0xFFFF;
      if (r.prim == 1) optional += !r.late && r.may_be_untested && r.coverage == 0;
    }
    expect_eq(late, 4, "late quads carry their raster coverage");
    expect_eq(optional, 4, "failing early quads behind late ones are optional requests");
  }

  // shader depth: every sample takes its pixel's depth, the kill bits are ignored
  {
    Program p;
    p.standard(t);
    p.set(1, {0x5F});
    full(p);
    p.end_frame();
    Model m = run_program(build, p, shader);
    const Frame& f = m.frames()[0];
    for (int y = 0; y < 4; ++y)
      for (int x = 0; x < 4; ++x)
        for (int s = 0; s < 4; ++s) {
          uint32_t want = 0x123450u + uint32_t((x % 2) + 2 * (y % 2));
          expect_eq(uint32_t(surface_value(f.depth, y, uint32_t(16 * x + 4 * s), 4)), want, "shader depth");
        }
  }
}

// front end: records, passes, state records, assembly, counters, faults

void test_fe(const Build& build) {
  Target t;
  t.width = 256;
  t.height = 128;

  {
    Program p;
    p.standard(t);
    p.set(1, {0x1B});
    p.set(4, {0x7FFFFFFu & ((0xFu << 23) | 1u)});
    p.draw(0, {vertex(10, 10, 0.5), vertex(40.5, 12, 0.25), vertex(12, 50.25, 0.75), vertex(100, 10),
               vertex(120, 10), vertex(100, 30)});
    p.end_frame();
    Model m = run_program(build, p);
    expect_eq(m.passes().size(), size_t(1), "one pass");
    const Pass& pass = m.passes()[0];
    expect(pass.first && pass.last && pass.flushed, "first and last pass of the frame");
    expect_eq(pass.number, 0, "pass number 0");
    expect_eq(pass.buffer, 0, "buffer 0 first");
    expect_eq(pass.prims.size(), size_t(2), "two triangles");
    expect_eq(pass.state_records.size(), size_t(1), "one state record");
    expect_eq(get_bits(pass.state_records[0], 0, 7), uint64_t(0x1B), "state record depth field");
    expect_eq(get_bits(pass.state_records[0], 44, 27), uint64_t((0xFu << 23) | 1u), "state record blend field");
    const PrimRecord& r0 = pass.prims[0];
    Bits256 beat0 = r0.beat0();
    expect_eq(get_bits(beat0, 0, 21), uint64_t(2560), "X0");
    expect_eq(get_bits(beat0, 21, 21), uint64_t(2560), "Y0");
    expect_eq(get_bits(beat0, 42, 21), uint64_t(10368), "X1");
    expect_eq(get_bits(beat0, 105, 21), uint64_t(12864), "Y2");
    expect_eq(get_bits(beat0, 126, 24), uint64_t(8388608), "Z0 = f2i(0.5 * (2^24 - 1))");
    expect_eq(get_bits(beat0, 214, 32), uint64_t(r0.rarea), "rarea field");
    expect_eq(get_bits(beat0, 246, 8), uint64_t(0), "state index");
    expect_eq(get_bits(beat0, 254, 2), uint64_t(0), "beat 0 top bits");
    Bits256 beat1 = pass.prims[1].beat1();
    expect_eq(get_bits(beat1, 0, 24), uint64_t(1), "second primitive of the draw");
    expect_eq(get_bits(beat1, 24, 8), uint64_t(0), "first draw of the frame");
    expect_eq(get_bits(beat1, 32, 32), uint64_t(bits(kW)), "corner w");
    expect_eq(get_bits(beat1, 128 + 42, 21), uint64_t(0x100000), "corner 1 weight of vertex 1");
    expect_eq(get_bits(beat1, 149 + 84, 21), uint64_t(0x100000), "corner 2 weight of vertex 2");
    expect_eq(get_bits(beat1, 149, 21), uint64_t(0), "corner 0 weight of vertex 2");
    expect_eq(m.counters().prims, 2u, "CNT_PRIMS");
    expect_eq(m.counters().passes, 1u, "CNT_PASSES");

    // fine word and coarse bit of a tile, and where the word is written
    {
      Program q;
      q.standard(t);
      int tx = 5 * 32 / build.tile_size;
      int ty = 3 * 32 / build.tile_size;
      double px = tx * build.tile_size + 4;
      double py = ty * build.tile_size + 4;
      q.draw(0, {vertex(px, py), vertex(px + 8, py), vertex(px, py + 8)});
      q.end_frame();
      Model mq = run_program(build, q);
      const Pass& pq = mq.passes()[0];
      int block = (ty / 2) * build.blocks_x() + tx / 4;
      int k = (ty % 2) * 4 + tx % 4;
      expect_eq(pq.fine_word(build, tx, ty, 0), uint64_t(1), "fine word of the tile");
      expect_eq(pq.coarse_word(build, tx, ty), 1u, "coarse word of the tile");
      std::vector<uint64_t> row = pq.coarse_row(build, block);
      expect_eq((row[size_t(k * build.groups() / 64)] >> (k * build.groups() % 64)) & 1, uint64_t(1),
                "coarse row bit of the tile");
      uint32_t fine_addr = pq.base + uint32_t(build.pass_prims) * 64 + 8192 + 64u * uint32_t(block) + 8u * uint32_t(k);
      std::map<uint32_t, uint8_t> writes;
      pq.for_each_write(build, [&](uint32_t a, uint8_t v) { writes[a] = v; });
      expect(writes.count(fine_addr) && writes[fine_addr] == 1, "fine word written at its segment");
      expect_eq(writes.size(), size_t(64 + 32 + 8), "record, state record and one fine word written");
      expect(writes.count(pq.base + uint32_t(build.pass_prims) * 64), "state record 0 written");
    }

    // negative coordinates pack as 21-bit two's complement
    PrimRecord neg;
    neg.v[0] = {-1048576, -1, 0};
    Bits256 nb = neg.beat0();
    expect_eq(get_bits(nb, 0, 21), uint64_t(0x100000), "X0 = -2^20");
    expect_eq(get_bits(nb, 21, 21), uint64_t(0x1FFFFF), "Y0 = -1");
  }

  // a strip crossing the pass size continues in the next pass
  {
    Program p;
    p.standard(t);
    std::vector<Beat> strip;
    int triangles = build.pass_prims + 1;
    for (int i = 0; i < triangles + 2; ++i) strip.push_back(vertex(4 + (i / 2) * 0.0625, 4 + (i % 2) * 3));
    p.draw(1, strip);
    p.end_frame();
    Model m = run_program(build, p);
    expect_eq(m.passes().size(), size_t(2), "strip splits into two passes");
    if (m.passes().size() == 2) {
      const Pass& a = m.passes()[0];
      const Pass& b = m.passes()[1];
      expect(a.first && !a.last && !b.first && b.last, "frame flags of a split frame");
      expect_eq(a.prims.size(), size_t(build.pass_prims), "first pass full");
      expect_eq(b.prims.size(), size_t(1), "one primitive in the second pass");
      expect_eq(a.buffer + b.buffer, 1, "buffers alternate");
      expect_eq(b.number, 1, "pass number 1");
      expect_eq(b.state_records.size(), size_t(1), "the next pass writes its own state record");
      expect_eq(b.prims[0].prim_in_draw, uint32_t(build.pass_prims), "strip index continues");
      // assembly state intact: odd triangle swaps its first two vertices
      int i = build.pass_prims;
      const PrimRecord& r = b.prims[0];
      bool odd = i % 2;
      int first = odd ? i + 1 : i;
      expect_eq(r.v[0].x, int32_t(256 * (4 + (first / 2) * 0.0625)), "strip vertex order across the pass end");
    }
    expect_eq(m.counters().passes, 2u, "CNT_PASSES after the split");
    std::string conservative = check_conservative(m, m.passes()[0]);
    expect(conservative.empty(), "strip binning conservative " + conservative);
  }

  // 256 state indexes end a pass; words 0 and 7 do not take a state index
  {
    Program p;
    p.standard(t);
    for (int i = 0; i < 257; ++i) {
      p.set(1, {uint32_t(i & 7)});
      p.set(0, {0});
      p.draw(0, {vertex(1, 1), vertex(9, 1), vertex(1, 9)});
    }
    p.end_frame();
    Model m = run_program(build, p);
    bool enough = build.pass_prims >= 256;
    if (enough) {
      expect_eq(m.passes().size(), size_t(2), "state indexes run out");
      expect_eq(m.passes()[0].state_records.size(), size_t(256), "256 state records");
      expect_eq(m.passes()[1].prims[0].state_index, 0, "first state index of the next pass");
      expect_eq(get_bits(m.passes()[1].prims[0].beat0(), 246, 8), uint64_t(0), "state index field");
      expect_eq(m.passes()[0].prims[255].state_index, 255, "last state index");
    }
  }

  // empty frames, draw index in the frame
  {
    Program p;
    p.standard(t);
    p.end_frame();
    p.end_frame();
    p.draw(0, {vertex(1, 1), vertex(9, 1), vertex(1, 9)});
    p.draw(0, {vertex(1, 1), vertex(9, 1), vertex(1, 9)});
    p.end_frame();
    Model m = run_program(build, p);
    expect_eq(m.passes().size(), size_t(3), "two empty passes and one");
    expect_eq(m.frames().size(), size_t(3), "three frames");
    expect(m.passes()[0].prims.empty() && m.passes()[0].first && m.passes()[0].last, "empty pass");
    expect_eq(m.passes()[2].buffer, 0, "third pass back on buffer 0");
    expect_eq(m.passes()[2].prims[1].draw_in_frame, 1u, "second draw of the frame");
    expect_eq(m.frame_count(), 3u, "FRAME_COUNT");
  }

  // assembly: strip with restart, fan, list leftovers
  {
    Program p;
    p.standard(t);
    auto v = [](int i) { return vertex(10 + 10 * i, 10 + (i * i * 7) % 23, 0); };
    p.draw(1, {v(0), v(1), v(2), v(3), restart(), v(4), v(5), v(6)});
    p.draw(2, {v(0), v(1), v(2), v(3), v(4)});
    p.draw(0, {v(0), v(1), v(2), v(3), v(4)});
    p.end_frame();
    Model m = run_program(build, p);
    const auto& prims = m.passes()[0].prims;
    expect_eq(prims.size(), size_t(2 + 1 + 3 + 1), "assembled triangle count");
    auto is = [&](size_t id, int a, int b, int c) {
      if (id >= prims.size()) return false;
      return prims[id].v[0].x == 256 * (10 + 10 * a) && prims[id].v[1].x == 256 * (10 + 10 * b) &&
             prims[id].v[2].x == 256 * (10 + 10 * c);
    };
    expect(is(0, 0, 1, 2) && is(1, 2, 1, 3), "strip order");
    expect(is(2, 4, 5, 6), "strip restarts");
    expect_eq(prims.size() > 2 ? prims[2].prim_in_draw : 0u, 2u, "index in draw counts across the restart");
    expect(is(3, 0, 1, 2) && is(4, 0, 2, 3) && is(5, 0, 3, 4), "fan order");
    expect(is(6, 0, 1, 2), "list drops leftovers");
  }

  // counters
  {
    Program p;
    p.standard(t);
    p.set(0, {2});  // cull back faces
    uint32_t nan = 0x7FC00000u;
    Beat bad = vertex(5, 5);
    bad.y = nan;
    p.draw(0, {vertex(1, 1), bad, vertex(1, 9)});                          // nan
    p.draw(0, {vertex(-2100, 1), vertex(-2090, 1), vertex(-2100, 9)});     // all left of -w
    p.draw(0, {vertex(1, 1, -0.5), vertex(9, 1, 0.5), vertex(1, 9, 0.5)});  // near: clipper
    p.draw(0, {vertex(1, 1), vertex(5, 5), vertex(9, 9)});                  // zero area
    p.draw(0, {vertex(1, 1), vertex(1, 9), vertex(9, 1)});                  // back face
    p.draw(0, {vertex(300, 1), vertex(309, 1), vertex(300, 9)});            // off target
    p.draw(0, {vertex(1, 1), vertex(9, 1), vertex(1, 9)});                  // drawn
    p.end_frame();
    Model m = run_program(build, p);
    const Counters& c = m.counters();
    expect_eq(c.nan, 1u, "CNT_NAN");
    expect_eq(c.culled, 1u, "CNT_CULLED");
    expect_eq(c.clipped, 1u, "CNT_CLIPPED");
    expect_eq(c.zero_area, 1u, "CNT_ZERO_AREA");
    expect_eq(c.face, 1u, "CNT_FACE");
    expect_eq(c.off_target, 1u, "CNT_OFF_TARGET");
    expect_eq(c.prims, 3u, "CNT_PRIMS counts the two fan triangles of the clipped one and the drawn one");
    expect_eq(uint32_t(m.passes()[0].prims.size()), 3u, "the near plane cuts one corner off, leaving a fan of two");
  }

  // faults
  auto fault_of = [&](const Program& p, Registers r, uint32_t offset = 0) {
    Model m(build);
    m.set_registers(r);
    m.run(p.dwords, offset, p.beats);
    return m.faults().empty() ? Fault{0xFF, 0, 0, 0, 0, {}} : m.faults()[0];
  };
  Registers r = standard_registers();
  {
    Program p;
    p.dwords = {0x00000000u, 0x00000007u};
    Fault f = fault_of(p, r);
    expect_eq(f.code, uint8_t(1), "illegal opcode");
    expect_eq(f.addr, r.ring_base + 4, "illegal opcode address");
    expect_eq(f.context, 0x5Au, "fault context");
    expect_eq(f.prim, uint16_t(0xFFFF), "no primitive");
  }
  {
    Program p;
    p.dwords = {0x01000000u};
    expect_eq(fault_of(p, r).code, uint8_t(1), "NOP reserved field");
    p.dwords = {0x00000803u};
    expect_eq(fault_of(p, r).code, uint8_t(1), "END_FRAME reserved field");
    p.dwords = {0x00000500u, 1, 2};
    Fault f = fault_of(p, r);
    expect(f.code == 2 && f.addr == r.ring_base, "packet past the tail");
    p.dwords = {0x00010001u, 3};
    f = fault_of(p, r);
    expect(f.code == 3 && f.addr == r.ring_base + 4, "cull mode out of range");
    p.dwords = {0x00021501u, 0, 0};
    f = fault_of(p, r);
    expect(f.code == 3 && f.addr == r.ring_base, "state words past word 21");
    p.dwords = {0x00000602u, 3};
    f = fault_of(p, r);
    expect(f.code == 3 && f.addr == r.ring_base, "illegal topology");
    p.dwords = {0x00000002u, 0};
    f = fault_of(p, r);
    expect(f.code == 3 && f.addr == r.ring_base + 4, "zero beat count");
    p.dwords = {0x00010401u, 0x0000000Au};
    expect_eq(fault_of(p, r).code, uint8_t(3), "blend equation 5 out of range");
    p.dwords = {0x00010401u, 0x00000780u};
    expect_eq(fault_of(p, r).code, uint8_t(3), "blend factor 15 out of range");
    p.dwords = {0x00010501u, 0x7C00u};
    expect_eq(fault_of(p, r).code, uint8_t(3), "infinite blend constant");
    p.dwords = {0x00010701u, 0x4001u};
    expect_eq(fault_of(p, r).code, uint8_t(3), "point size too large");
    p.dwords = {0x00010801u, 0x7F800000u};
    expect_eq(fault_of(p, r).code, uint8_t(3), "infinite viewport");
    // the ring wraps: a fault at the last dword before the wrap and one after
    Registers small = r;
    small.ring_size = 64;
    p.dwords = {0, 0, 0x000000FFu};
    f = fault_of(p, small, 56);
    expect(f.code == 1 && f.addr == small.ring_base + 0, "ring address wraps");
  }
  {
    Program p;
    p.standard(t);
    std::vector<Beat> beats = {vertex(1, 1), vertex(9, 1), vertex(1, 9)};
    p.draw(0, beats);
    p.beats[p.beats.size() - 2].last = true;
    Fault f = fault_of(p, r);
    expect(f.code == 4 && f.addr == 0, "tlast before the counted last beat");
  }
  {
    Program p;
    p.standard(t);
    p.draw(0, {vertex(1, 1), vertex(9, 1), vertex(1, 9)});
    Registers bad = r;
    bad.bin_win_limit = bad.pass_base[0] + 4096;
    Fault f = fault_of(p, bad);
    expect(f.code == 5 && f.addr == bad.bin_win_limit, "bin window fault address");
  }
}

// random meshes: conservative binning, watertight edges, each sample once

struct Mesh {
  std::vector<Beat> vertices;
  std::vector<int> index;  // triangle list
};

Mesh grid_mesh(std::mt19937_64& rng, int width, int height, int cells_x, int cells_y, int quantum) {
  Mesh mesh;
  std::uniform_int_distribution<int> jitter(-2, 2);
  double step_x = double(width + 8) / cells_x;
  double step_y = double(height + 8) / cells_y;
  for (int j = 0; j <= cells_y; ++j) {
    for (int i = 0; i <= cells_x; ++i) {
      // quantized positions put many edges exactly through sample points
      double x = -4 + i * step_x;
      double y = -4 + j * step_y;
      if (i > 0 && i < cells_x) x += jitter(rng) * step_x / 10;
      if (j > 0 && j < cells_y) y += jitter(rng) * step_y / 10;
      x = std::floor(x * 256 / quantum) * quantum / 256;
      y = std::floor(y * 256 / quantum) * quantum / 256;
      mesh.vertices.push_back(vertex(x, y, 0.5));
    }
  }
  auto at = [&](int i, int j) { return j * (cells_x + 1) + i; };
  for (int j = 0; j < cells_y; ++j) {
    for (int i = 0; i < cells_x; ++i) {
      bool flip = rng() & 1;
      int a = at(i, j), b = at(i + 1, j), c = at(i, j + 1), d = at(i + 1, j + 1);
      if (flip) {
        mesh.index.insert(mesh.index.end(), {a, b, d, a, d, c});
      } else {
        mesh.index.insert(mesh.index.end(), {a, b, c, b, d, c});
      }
    }
  }
  return mesh;
}

void test_invariants(const Build& build, uint64_t seed) {
  std::mt19937_64 rng(seed);
  const int size = 2048;
  Target t;
  t.width = size - int(rng() % 100);
  t.height = size - int(rng() % 100);
  t.format = 2;
  Mesh mesh = grid_mesh(rng, t.width, t.height, 48, 40, int(rng() % 2 ? 16 : 32));

  Program p;
  p.standard(t);
  // additive one + one: each covered sample adds 1.0, so a count of two shows up
  p.set(4, {1u | (1u << 7) | (1u << 11) | (1u << 15) | (1u << 19) | (0xFu << 23)});
  std::vector<Beat> beats;
  for (int i : mesh.index) beats.push_back(mesh.vertices[size_t(i)]);
  p.draw(0, beats);
  // one triangle over the whole target
  p.draw(0, {vertex(-3000, -10), vertex(4000, -10), vertex(1000, 4000)});
  p.end_frame();

  // processor time, so that other jobs on the machine do not count
  std::clock_t start = std::clock();
  Model m(build);
  m.set_registers(standard_registers());
  m.set_shader([](const ShaderInput&) { return constant_shader(0x3C00, 0, 0, 0); });
  m.run(p.dwords, 0, p.beats);
  m.render();
  double seconds = double(std::clock() - start) / CLOCKS_PER_SEC;
  std::printf("invariants: %zu passes, %u primitives, %.2f s\n", m.passes().size(), m.counters().prims, seconds);

  for (const Pass& pass : m.passes()) {
    std::string c = check_conservative(m, pass);
    expect(c.empty(), "conservative binning: " + c);
    int tiles_x = (t.width + build.tile_size - 1) / build.tile_size;
    int tiles_y = (t.height + build.tile_size - 1) / build.tile_size;
    for (int ty = 0; ty < tiles_y; ++ty)
      for (int tx = 0; tx < tiles_x; ++tx) {
        std::string a = check_ascending(pass.tile_ids(build, tx, ty));
        expect(a.empty(), "ascending ids: " + a);
        uint32_t coarse = pass.coarse_word(build, tx, ty);
        for (int g = 0; g < build.groups(); ++g)
          expect(((coarse >> g) & 1) == (pass.fine_word(build, tx, ty, g) != 0), "coarse bit follows the fine word");
      }
    // the last triangle covers every tile of the target
    if (&pass == &m.passes().back()) {
      int id = int(pass.prims.size()) - 1;
      for (int ty = 0; ty < tiles_y; ++ty)
        for (int tx = 0; tx < tiles_x; ++tx)
          expect((pass.fine_word(build, tx, ty, id / 64) >> (id % 64)) & 1, "full-screen triangle in every tile");
    }
  }

  // every sample of the target is covered by exactly one mesh triangle plus the big one
  const Frame& f = m.frames()[0];
  size_t wrong = 0;
  for (uint64_t sample : f.color_samples)
    if ((sample & 0xFFFF) != 0x4000) ++wrong;
  expect_eq(wrong, size_t(0), "samples covered other than once by the mesh");

  // shared edges of neighbouring triangles
  int pairs = 0;
  for (size_t k = 0; k + 5 < mesh.index.size() && pairs < 300; k += 6 * (1 + rng() % 7)) {
    ScreenVertex a[3];
    ScreenVertex b[3];
    for (int i = 0; i < 3; ++i) {
      a[i] = m.transform(mesh.vertices[size_t(mesh.index[k + size_t(i)])]).screen;
      b[i] = m.transform(mesh.vertices[size_t(mesh.index[k + 3 + size_t(i)])]).screen;
    }
    int x0 = std::max(0, std::min({a[0].x, a[1].x, a[2].x, b[0].x, b[1].x, b[2].x}) >> 8);
    int y0 = std::max(0, std::min({a[0].y, a[1].y, a[2].y, b[0].y, b[1].y, b[2].y}) >> 8);
    int x1 = std::max({a[0].x, a[1].x, a[2].x, b[0].x, b[1].x, b[2].x}) >> 8;
    int y1 = std::max({a[0].y, a[1].y, a[2].y, b[0].y, b[1].y, b[2].y}) >> 8;
    std::string w = check_watertight(a, b, build.samples, x0, y0, x1, y1);
    expect(w.empty(), "watertight: " + w);
    ++pairs;
  }
  expect(seconds < 60, "model speed: a 4000-triangle frame at 2048x2048 in under a minute of processor time");
}

// a frame split over passes renders as it does in one pass when the shader
// ignores pass and primitive

void test_passes(uint64_t seed) {
  std::mt19937_64 rng(seed);
  Target t;
  t.width = 300;
  t.height = 200;
  t.format = int(rng() % 3);
  Program p;
  p.standard(t);
  p.set(1, {0x1Bu});  // less-equal, test and write
  p.set(4, {1u | (6u << 7) | (7u << 11) | (1u << 15) | (1u << 19) | (0xFu << 23)});
  std::uniform_real_distribution<double> pos(-20, 320);
  std::uniform_real_distribution<double> depth(0.1, 0.9);
  std::vector<Beat> beats;
  for (int i = 0; i < 1500; ++i) {
    double x = pos(rng);
    double y = pos(rng) * 0.7;
    double d = depth(rng);
    beats.push_back(vertex(std::floor(x * 16) / 16, std::floor(y * 16) / 16, d));
    beats.push_back(vertex(std::floor((x + 30 * (rng() % 100) / 100.0) * 16) / 16, std::floor(y * 16) / 16 + 3, d));
    beats.push_back(vertex(std::floor(x * 16) / 16 + 5, std::floor((y + 25) * 16) / 16, depth(rng)));
  }
  p.draw(0, beats);
  p.end_frame();

  auto shader = [](const ShaderInput& in) {
    ShaderOutput out{};
    for (int q = 0; q < 4; ++q)
      for (int c = 0; c < 4; ++c)
        out.color[4 * q + c] = uint16_t(0x2000 + ((in.x * 7 + in.y * 13 + uint32_t(q) * 5 + uint32_t(c) * 3) & 0x17FF));
    return out;
  };
  Build one;
  Build many;
  many.pass_prims = 512;
  Model a = run_program(one, p, shader);
  Model b = run_program(many, p, shader);
  expect_eq(a.passes().size(), size_t(1), "one pass at 2048 ids");
  expect(b.passes().size() >= 3, "several passes at 512 ids");
  expect(b.frames()[0].scratch_color.valid && b.frames()[0].scratch_depth.valid, "scratch surfaces stored");
  expect(a.frames()[0].color.data == b.frames()[0].color.data, "split frame resolves as one pass");
  expect(a.frames()[0].depth_samples == b.frames()[0].depth_samples, "split frame depth as one pass");
}

// clipper and point and line expansion

// hits of every sample of a width x height target in a frame's requests
std::vector<int> sample_hits(const Frame& f, int samples, int width, int height) {
  std::vector<int> hits(size_t(width * height * samples), 0);
  for (const auto& r : f.requests) {
    for (int p = 0; p < 4; ++p) {
      const int px = int(r.x) + (p & 1), py = int(r.y) + (p >> 1);
      for (int s = 0; s < samples; ++s)
        if ((r.coverage >> (4 * p + s)) & 1) ++hits[size_t((py * width + px) * samples + s)];
    }
  }
  return hits;
}

void test_clip(const Build& build) {
  Target t;
  const int n = build.samples;
  auto sample_at = [&](int px, int py, int s, int64_t* x, int64_t* y) {
    int dx, dy;
    sample_offset(n, s, &dx, &dy);
    *x = 256 * int64_t(px) + dx;
    *y = 256 * int64_t(py) + dy;
  };

  // a point covers exactly its square, a size of 3.5 pixels at a quarter-pixel centre
  {
    Program p;
    p.standard(t);
    p.set(7, {0x380});
    p.draw(3, {vertex(20.25, 30.75, 0.5)});
    p.end_frame();
    Model m = run_program(build, p);
    expect_eq(uint32_t(m.passes()[0].prims.size()), 2u, "a point is two triangles");
    expect(m.passes()[0].prims.size() == 2 && m.passes()[0].prims[0].no_cull && m.passes()[0].prims[1].no_cull,
           "point triangles are never face-culled");
    const std::vector<int> hits = sample_hits(m.frames()[0], n, t.width, t.height);
    const int64_t x = 256 * 20 + 64, y = 256 * 30 + 192, h = 0x380 >> 1;
    bool exact = true;
    for (int py = 0; py < t.height; ++py)
      for (int px = 0; px < t.width; ++px)
        for (int s = 0; s < n; ++s) {
          int64_t sx, sy;
          sample_at(px, py, s, &sx, &sy);
          const bool in = sx >= x - h && sx < x - h + 0x380 && sy >= y - h && sy < y - h + 0x380;
          exact = exact && hits[size_t((py * t.width + px) * n + s)] == (in ? 1 : 0);
        }
    expect(exact, "point covers the samples of its square once each");
  }

  // lines: x-major, y-major and the 45-degree tie, two pixels wide; the
  // diagonal of the two triangles covers nothing twice
  {
    Program p;
    p.standard(t);
    p.set(7, {0x02000100});
    p.draw(5, {vertex(5.5, 5.5), vertex(40.25, 17.75), vertex(33.0, 60.0), vertex(3.0, 30.0)});
    p.end_frame();
    Model m = run_program(build, p);
    const Pass& pass = m.passes()[0];
    expect_eq(uint32_t(pass.prims.size()), 6u, "three lines of a strip are six triangles");
    if (pass.prims.size() == 6) {
      const ScreenVertex* a = pass.prims[0].v;
      expect(a[0].x == 256 * 5 + 128 && a[0].y == 256 * 5 + 128 - 256 && a[1].x == 256 * 40 + 64 &&
                 a[1].y == 256 * 17 + 192 - 256 && a[2].y == 256 * 17 + 192 + 256,
             "x-major line widened in y from its ends");
      const ScreenVertex* b = pass.prims[2].v;
      expect(b[0].x == 256 * 40 + 64 - 256 && b[0].y == 256 * 17 + 192 && b[2].x == 256 * 33 + 256,
             "y-major line widened in x");
      const ScreenVertex* c = pass.prims[4].v;
      expect(c[0].y == 256 * 60 - 256 && c[0].x == 256 * 33, "a 45-degree line is x-major");
      expect_eq(pass.prims[1].weight1[2], 0u, "corner Q3 takes the first end's weight");
      expect_eq(pass.prims[0].weight1[1], 0x100000u, "corner Q1 takes the second end's weight");
      for (int k = 0; k < 3; ++k)
        expect(check_watertight(pass.prims[2 * k].v, pass.prims[2 * k + 1].v, n, 0, 0, t.width - 1, t.height - 1)
                   .empty(),
               "the two triangles of a line share their diagonal watertight");
    }
    expect_eq(m.counters().clipped, 0u, "lines inside the band are not clipped");
  }

  // a triangle with one corner behind the near plane becomes a fan of two
  // whose new corners lie on z = 0
  {
    Program p;
    p.standard(t);
    p.draw(0, {vertex(4, 4, -1.0), vertex(60, 8, 1.0), vertex(8, 60, 1.0)});
    p.end_frame();
    Model m = run_program(build, p);
    expect_eq(m.counters().clipped, 1u, "near-plane triangle counted in CNT_CLIPPED");
    const Pass& pass = m.passes()[0];
    expect_eq(uint32_t(pass.prims.size()), 2u, "fan of two");
    if (pass.prims.size() == 2) {
      const PrimRecord& a = pass.prims[0];
      const PrimRecord& b = pass.prims[1];
      // corners P0 = cut on (V0, V1), V1, V2, cut on (V2, V0): fan (P0 P1 P2), (P0 P2 P3)
      expect(a.v[0].x == 256 * 32 && a.v[0].y == 256 * 6, "cut of the edge (V0, V1) at its midpoint");
      expect(b.v[2].x == 256 * 6 && b.v[2].y == 256 * 32, "cut of the edge (V2, V0) at its midpoint");
      expect(a.v[0].z == 0 && b.v[2].z == 0, "new corners at depth 0");
      expect_eq(a.weight1[0], 0x80000u, "weight of source vertex 1 at the first cut is one half");
      expect_eq(b.weight2[2], 0x80000u, "weight of source vertex 2 at the second cut is one half");
      expect(a.prim_in_draw == 0 && b.prim_in_draw == 0, "fan triangles carry their source's index");
    }
  }

  // two triangles sharing an edge that crosses the near plane, the edge given
  // in opposite directions, get the same cut
  {
    Program p;
    p.standard(t);
    const Beat q0 = vertex(10.3, 3.7, -0.7), q1 = vertex(50.1, 55.9, 0.9);
    p.draw(0, {q0, q1, vertex(60.2, 2.1, 0.8), q1, q0, vertex(2.5, 61.4, 0.3)});
    p.end_frame();
    Model m = run_program(build, p);
    const Pass& pass = m.passes()[0];
    int shared = 0;
    for (size_t i = 0; i < pass.prims.size(); ++i)
      for (size_t j = 0; j < pass.prims.size(); ++j)
        for (int a = 0; a < 3; ++a)
          for (int b = 0; b < 3; ++b)
            if (pass.prims[i].prim_in_draw == 0 && pass.prims[j].prim_in_draw == 1 &&
                pass.prims[i].v[a].x == pass.prims[j].v[b].x && pass.prims[i].v[a].y == pass.prims[j].v[b].y &&
                pass.prims[i].v[a].z == 0)
              ++shared;
    expect(shared > 0, "the cut of the shared edge is the same corner in both triangles");
    const std::vector<int> hits = sample_hits(m.frames()[0], n, t.width, t.height);
    int twice = 0;
    for (int h : hits) twice += h > 1;
    expect_eq(twice, 0, "no sample covered twice across the clipped shared edge");
  }

  // the reversed-depth floor: a corner behind the eye at w = -1 is cut by the
  // far plane (z <= w) and most of the floor is drawn
  {
    Program p;
    p.standard(t);
    p.set(8, {bits(32.0f), bits(32.0f), bits(-32.0f), bits(32.0f)});
    auto floor_vertex = [](float x, float w) {
      Beat b;
      b.x = bits(x);
      b.y = bits(-1.0f);
      b.z = bits(0.05f);
      b.w = bits(w);
      return b;
    };
    p.draw(0, {floor_vertex(-40, 20), floor_vertex(40, 20), floor_vertex(0, -1)});
    p.end_frame();
    Model m = run_program(build, p);
    expect_eq(m.counters().clipped, 1u, "floor triangle sent to the clipper");
    expect_eq(m.counters().nan, 0u, "floor triangle not dropped as infinite");
    const std::vector<int> hits = sample_hits(m.frames()[0], n, t.width, t.height);
    int covered = 0, below = 0;
    for (int py = 34; py < t.height; ++py)
      for (int px = 0; px < t.width; ++px) {
        ++below;
        covered += hits[size_t((py * t.width + px) * n)] ? 1 : 0;
      }
    expect(covered * 10 > below * 7, "the floor covers most of the target below its horizon");
  }

  // points and lines against the band and the planes
  {
    Program p;
    p.standard(t);
    // a viewport twice as wide puts a point inside the clip volume at 4040 pixels
    p.set(8, {bits(2 * kW), 0});
    p.draw(3, {vertex(2020, 10), vertex(5, 10, -0.5), vertex(5, 10, 0.5)});
    p.set(8, {bits(kW), 0});
    p.draw(4, {vertex(10, 10, 0.5), vertex(4050, 30, 0.5), vertex(10, 10, -0.5), vertex(40, 40, 1.0)});
    p.end_frame();
    Model m = run_program(build, p);
    expect_eq(m.counters().clipped, 3u, "a point past 4032 pixels and two clipped lines counted");
    expect_eq(m.counters().culled, 1u, "a point in front of the near plane culled");
    expect_eq(uint32_t(m.passes()[0].prims.size()), 6u, "one point and two clipped lines drawn");
    if (m.passes()[0].prims.size() == 6) {
      const PrimRecord& r = m.passes()[0].prims[2];
      expect(r.v[1].x == 4032 * 256 && r.v[2].x == 4032 * 256, "line clipped at 4032 pixels");
      const PrimRecord& s = m.passes()[0].prims[4];
      expect(s.v[0].z == 0 && s.weight1[0] == 0x55555u, "line cut by the near plane a third of the way");
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  chd::Args args(argc, argv);
  std::string test = args.str("test", "all");
  uint64_t seed = uint64_t(args.num("seed", 1));
  Build build = build_from(args);
  bool all = test == "all";
  bool known = false;

  if (all || test == "fp") known = true, test_fp();
  if (all || test == "raster") known = true, test_raster();
  if (all || test == "depth") known = true, test_depth();
  if (all || test == "blend") known = true, test_blend();
  if (all || test == "late") known = true, test_late();
  if (all || test == "stencil") known = true, test_stencil();
  if (all || test == "fe") known = true, test_fe(build);
  if (all || test == "invariants") known = true, test_invariants(build, seed);
  if (all || test == "passes") known = true, test_passes(seed);
  if (all || test == "clip") known = true, test_clip(build);

  if (!known) {
    std::printf("unknown test %s\n", test.c_str());
    return 1;
  }
  std::printf("%d checks, %d failures\n", g_checks, g_failures);
  if (g_failures) {
    std::printf("TEST FAILED\n");
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
