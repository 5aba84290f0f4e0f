#include <algorithm>
#include <cmath>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <vector>

#include "Vchd_top.h"
#include "axi_mem.h"
#include "axil.h"
#include "chd_model.h"
#include "ring_feed.h"
#include "scene.h"
#include "shader_model.h"
#include "sim.h"
#include "verilated.h"
#include "vstream.h"

using namespace chd;
namespace md = chd::model;

namespace {

const uint32_t kRingBase = 0x00100000;
const uint32_t kPassBase0 = 0x01000000;
const uint32_t kPassBase1 = 0x02000000;
const uint32_t kBinWinBase = 0x01000000;
const uint32_t kBinWinLimit = 0x03000000;
const uint32_t kSurfaceBase = 0x20000000;
const uint32_t kFrameStride = 0x04000000;

const uint32_t kDepthOff = 0;
const uint32_t kDepthLess = 1u | 8u | 16u;
const uint32_t kDepthGreater = 4u | 8u | 16u;
const uint32_t kWriteAll = 0xfu << 23;

class GeomBench {
 public:
  GeomBench(int argc, char** argv) : env(argc, argv) {
    build.tile_size = (int)env.args.num("tile_size", 32);
    build.pass_prims = (int)env.args.num("pass_prims", 2048);
    build.samples = (int)env.args.num("samples", 4);
    build.quads_per_clock = (int)env.args.num("quads_per_clock", 2);

    context = new VerilatedContext;
    context->commandArgs(argc, argv);
    top = new Vchd_top(context, "top");
    env.clk = Sig(top->clk);
    env.rst_n = Sig(top->rst_n);
    env.eval = [this] { top->eval(); };

    AxiBinding fb, bb;
    CHD_BIND_AXI(fb, top, m_fe_);
    CHD_BIND_AXI(bb, top, m_be_);
    fe_axi = new AxiSlave(env, "fe master", mem, fb);
    be_axi = new AxiSlave(env, "be master", mem, bb);
    AxilBinding lb;
    CHD_BIND_AXIL(lb, top, s_axil_);
    regs = new AxilDriver(env, "registers", lb);
    StreamBinding sb;
    CHD_BIND_STREAM(sb, top, vs_);
    stream = new StreamDriver(env, "vertex stream", sb);
    ShaderBinding shb;
    CHD_BIND_SHADER(shb, top, build.quads_per_clock);
    shader = new ShaderModel(env, "shader", shb);

    const int latency = (int)env.args.num("latency", 100);
    const double p = env.args.real("ready", 0.7);
    for (AxiSlave* s : {fe_axi, be_axi}) {
      s->cfg.read_latency = latency;
      s->cfg.write_latency = latency;
      s->randomize(p, p);
    }
    const uint32_t region = build.region_bytes();
    fe_axi->allow_writes(kPassBase0, kPassBase0 + build.fine_offset(), "records of buffer 0", 32);
    fe_axi->allow_writes(kPassBase0 + build.fine_offset(), kPassBase0 + region, "fine segments of buffer 0", 8);
    fe_axi->allow_writes(kPassBase1, kPassBase1 + build.fine_offset(), "records of buffer 1", 32);
    fe_axi->allow_writes(kPassBase1 + build.fine_offset(), kPassBase1 + region, "fine segments of buffer 1", 8);
    stream->p_valid = env.args.real("stream", 0.8);
    shader->p_req_ready = env.args.real("shader_ready", 0.9);
    shader->p_rsp_valid = env.args.real("shader_valid", 0.9);
    regs->p_valid = 0.7;
    regs->p_ready = 0.8;
    env.watchdog_cycles = 200000;

    model.reset(new md::Model(build));
    md::Registers r;
    r.ring_base = kRingBase;
    r.ring_size = ring_size;
    r.pass_base[0] = kPassBase0;
    r.pass_base[1] = kPassBase1;
    r.bin_win_base = kBinWinBase;
    r.bin_win_limit = kBinWinLimit;
    r.rt_win_base = kSurfaceBase;
    r.rt_win_limit = 0xf0000000u;
    r.context = 0x70;
    model->set_registers(r);
  }

  ~GeomBench() {
    top->final();
    delete top;
    delete context;
  }

  TargetSetup target_for(int frame, int width, int height, int format) const {
    TargetSetup t;
    t.width = width;
    t.height = height;
    t.format = format;
    const uint32_t base = kSurfaceBase + (uint32_t)frame * kFrameStride;
    t.color_base = base;
    t.depth_base = base + 0x01000000;
    t.scratch_color_base = base + 0x02000000;
    t.scratch_depth_base = base + 0x03000000;
    return t;
  }

  void program() {
    regs->write(reg::kRingBase, kRingBase);
    regs->write(reg::kRingSize, ring_size);
    regs->write(reg::kRingHead, 0);
    regs->write(reg::kRingTail, 0);
    regs->write(reg::kPassBase0, kPassBase0);
    regs->write(reg::kPassBase1, kPassBase1);
    regs->write(reg::kBinWinBase, kBinWinBase);
    regs->write(reg::kBinWinLimit, kBinWinLimit);
    regs->write(reg::kRtWinBase, kSurfaceBase);
    regs->write(reg::kRtWinLimit, 0xf0000000u);
    regs->write(reg::kContext, 0x70);
    regs->write(reg::kWatchdog, 0);
    regs->write(reg::kIrqEnable, 7);
    const int last = regs->write(reg::kControl, 1);
    env.run_until([&] { return regs->done(last); }, 50000, "register setup");
  }

  // the model renders the scene first, so the write windows of the back end
  // are the exact rows of every surface it must write
  void submit(const Scene& scene) {
    model->run(scene.dwords, 0, scene.beats);
    model->render();
    frames_expected = (int)model->frame_count();
    for (const auto& f : model->frames()) {
      add_surface_windows(f.color, f.rt.pixel_bytes(), "colour");
      add_surface_windows(f.depth, 4, "depth");
      add_surface_windows(f.scratch_color, f.rt.pixel_bytes(), "scratch colour");
      add_surface_windows(f.scratch_depth, 4, "scratch depth");
    }
    feed_scene(env, *stream, *regs, mem, scene, kRingBase, ring_size, ring_tail, 500);
  }

  void add_surface_windows(const md::Surface& s, int granule, const char* name) {
    if (!s.valid) return;
    for (int row = 0; row < s.rows; ++row) {
      const uint64_t lo = s.base + (uint64_t)row * s.pitch;
      be_axi->allow_writes(lo, lo + s.row_bytes, name, granule);
    }
  }

  void summarize() {
    const md::Counters& c = model->counters();
    const md::ClipStats& k = model->clip_stats();
    env.info(strf("model: %zu passes %zu frames, prims %u nan %u culled %u clipped %u zero-area %u face %u "
                  "off-target %u",
                  model->passes().size(), model->frames().size(), c.prims, c.nan, c.culled, c.clipped, c.zero_area,
                  c.face, c.off_target));
    env.info(strf("model clipper: %llu kept (%llu segments), %llu empty, %llu dropped, %llu fan triangles, planes "
                  "cut 0x%02x, largest polygon %d",
                  (unsigned long long)k.kept, (unsigned long long)k.segments, (unsigned long long)k.empty,
                  (unsigned long long)k.dropped, (unsigned long long)k.fan_triangles, k.planes_cut, k.max_vertices));
  }

  bool wait_done(uint64_t max_cycles) {
    const uint64_t start = env.cycle;
    uint32_t frames = 0, status = 0, irq = 0;
    while (!env.stopped()) {
      env.ticks(500);
      if (stream->pending() || shader->answerable_count()) {
        if (env.cycle - start > max_cycles) break;
        continue;
      }
      status = regs->read_now(reg::kStatus);
      frames = regs->read_now(reg::kFrameCount);
      irq = regs->read_now(reg::kIrqStatus);
      if (status & reg::kStatusFault) {
        env.error(strf("fault raised: FAULT_CODE 0x%x FAULT_ADDR 0x%x FAULT_PRIM 0x%x", regs->read_now(reg::kFaultCode),
                       regs->read_now(reg::kFaultAddr), regs->read_now(reg::kFaultPrim)));
        env.stop();
        return false;
      }
      if ((status & reg::kStatusIdle) && frames >= (uint32_t)frames_expected && (irq & reg::kIrqRingEmpty)) {
        env.ticks(20);
        return true;
      }
      if (env.cycle - start > max_cycles) break;
    }
    if (!env.stopped()) {
      env.error(strf("not done after %llu cycles: FRAME_COUNT %u of %d, STATUS 0x%x, IRQ_STATUS 0x%x; "
                     "outstanding: %s",
                     (unsigned long long)max_cycles, frames, frames_expected, status, irq, env.outstanding().c_str()));
      env.stop();
    }
    return false;
  }

  void check_surface(const md::Surface& s, int bytes, const char* name, int frame) {
    if (!s.valid) return;
    uint64_t bad = 0;
    int shown = 0;
    s.for_each_byte([&](uint32_t addr, uint8_t want) {
      const uint8_t got = mem.read8(addr);
      if (got == want) return;
      ++bad;
      if (shown < 6) {
        ++shown;
        const uint32_t off = addr - s.base;
        env.error(strf("frame %d %s: pixel %u,%u byte %u seen 0x%02x, expected 0x%02x", frame, name,
                       (off % s.pitch) / (uint32_t)bytes, off / s.pitch, (off % s.pitch) % (uint32_t)bytes, got,
                       want));
      }
    });
    if (bad > (uint64_t)shown)
      env.error(strf("frame %d %s: %llu bytes differ in all", frame, name, (unsigned long long)bad));
  }

  // every shader request against the model's list for its pass and position
  void check_requests() {
    std::map<std::tuple<uint32_t, uint32_t, uint32_t, uint32_t>, std::pair<const md::Request*, bool>> want;
    size_t mandatory = 0;
    for (const auto& f : model->frames()) {
      for (const auto& r : f.requests) {
        want[std::make_tuple(r.pass & 0xffu, r.prim, r.x, r.y)] = {&r, false};
        if (!(r.coverage == 0 && r.may_be_untested)) ++mandatory;
      }
    }
    int shown = 0;
    uint64_t bad = 0;
    auto report = [&](const std::string& s) {
      ++bad;
      if (shown++ < 10) env.error(s);
    };
    for (const ShaderRequest& q : shader->log) {
      auto it = want.find(std::make_tuple(q.pass, q.prim, q.x, q.y));
      if (it == want.end()) {
        report(strf("unexpected shader request: pass %u prim %u quad %u,%u coverage 0x%04x", q.pass, q.prim, q.x, q.y,
                    q.coverage));
        continue;
      }
      const md::Request& r = *it->second.first;
      if (it->second.second) {
        report(strf("second shader request for pass %u prim %u quad %u,%u", q.pass, q.prim, q.x, q.y));
        continue;
      }
      it->second.second = true;
      bool ok;
      if (r.late)
        ok = q.coverage == r.raster_coverage;
      else if (r.may_be_untested)
        ok = (r.coverage & ~q.coverage) == 0 && (q.coverage & ~r.raster_coverage) == 0;
      else
        ok = q.coverage == r.coverage;
      if (!ok)
        report(strf("pass %u prim %u quad %u,%u: coverage seen 0x%04x, expected 0x%04x", q.pass, q.prim, q.x, q.y,
                    q.coverage, r.coverage));
      for (int i = 0; i < 8; ++i) {
        if (q.bary[i] != r.bary[i]) {
          report(strf("pass %u prim %u quad %u,%u: barycentric %d seen 0x%08x, expected 0x%08x", q.pass, q.prim, q.x,
                      q.y, i, q.bary[i], r.bary[i]));
          break;
        }
      }
    }
    size_t missing = 0;
    for (const auto& kv : want) {
      const md::Request& r = *kv.second.first;
      if (kv.second.second || (r.coverage == 0 && r.may_be_untested)) continue;
      ++missing;
      if (missing <= 5)
        report(strf("missing shader request: pass %u prim %u quad %u,%u coverage 0x%04x", r.pass, r.prim, r.x, r.y,
                    r.coverage));
    }
    if (bad > 10 || missing > 5)
      env.error(strf("%llu request mismatches in all, %zu requests missing", (unsigned long long)bad, missing));
    env.info(strf("%zu shader requests seen, %zu expected", shader->log.size(), mandatory));
  }

  // setup records against the model, bit for bit, while no pass buffer has
  // been used twice
  void check_records() {
    if (model->passes().size() > 2) return;
    int shown = 0;
    for (const auto& pass : model->passes()) {
      for (size_t id = 0; id < pass.prims.size(); ++id) {
        const md::Bits256 want[2] = {pass.prims[id].beat0(), pass.prims[id].beat1()};
        for (int beat = 0; beat < 2; ++beat) {
          md::Bits256 got{};
          const uint32_t addr = pass.record_address((int)id) + 32u * (uint32_t)beat;
          for (int i = 0; i < 4; ++i) got[(size_t)i] = mem.read64(addr + 8u * (uint32_t)i);
          if (got != want[beat] && shown++ < 6)
            env.error(strf("pass %d id %zu record beat %d: seen %016llx %016llx %016llx %016llx, expected %016llx "
                           "%016llx %016llx %016llx (words from the top)",
                           pass.number, id, beat, (unsigned long long)got[3], (unsigned long long)got[2],
                           (unsigned long long)got[1], (unsigned long long)got[0], (unsigned long long)want[beat][3],
                           (unsigned long long)want[beat][2], (unsigned long long)want[beat][1],
                           (unsigned long long)want[beat][0]));
        }
      }
    }
  }

  void check_all() {
    if (env.stopped()) return;
    for (const auto& f : model->frames()) {
      check_surface(f.color, f.rt.pixel_bytes(), "colour", f.index);
      check_surface(f.depth, 4, "depth store", f.index);
      check_surface(f.scratch_color, f.rt.pixel_bytes(), "scratch colour", f.index);
      check_surface(f.scratch_depth, 4, "scratch depth", f.index);
    }
    check_requests();
    check_records();
    const md::Counters& c = model->counters();
    const struct {
      uint32_t reg;
      uint32_t want;
      const char* name;
    } items[] = {{reg::kCntPrims, c.prims, "CNT_PRIMS"},          {reg::kCntNan, c.nan, "CNT_NAN"},
                 {reg::kCntCulled, c.culled, "CNT_CULLED"},       {reg::kCntClipped, c.clipped, "CNT_CLIPPED"},
                 {reg::kCntZeroArea, c.zero_area, "CNT_ZERO_AREA"}, {reg::kCntFace, c.face, "CNT_FACE"},
                 {reg::kCntOffTarget, c.off_target, "CNT_OFF_TARGET"}, {reg::kCntPasses, c.passes, "CNT_PASSES"}};
    for (const auto& it : items) {
      const uint32_t got = regs->read_now(it.reg);
      if (got != it.want) env.error(strf("%s %u, expected %u", it.name, got, it.want));
    }
    const uint32_t frames = regs->read_now(reg::kFrameCount);
    if (frames != model->frame_count()) env.error(strf("FRAME_COUNT %u, expected %u", frames, model->frame_count()));
    const uint32_t fault_status = regs->read_now(reg::kFaultStatus);
    if (fault_status != 0)
      env.error(strf("FAULT_STATUS 0x%x: code 0x%x addr 0x%x", fault_status, regs->read_now(reg::kFaultCode),
                     regs->read_now(reg::kFaultAddr)));
    const uint32_t irq = regs->read_now(reg::kIrqStatus);
    if ((irq & 7u) != (reg::kIrqFrameDone | reg::kIrqRingEmpty))
      env.error(strf("IRQ_STATUS 0x%x, expected frame done and ring empty", irq));
  }

  // a property of the test scene that the model must show, or the test does
  // not reach its case
  void expect_scene(bool ok, const std::string& what) {
    if (!ok) env.error("test scene: " + what);
  }

  Env env;
  VerilatedContext* context = nullptr;
  Vchd_top* top = nullptr;
  Memory mem;
  AxiSlave* fe_axi = nullptr;
  AxiSlave* be_axi = nullptr;
  AxilDriver* regs = nullptr;
  StreamDriver* stream = nullptr;
  ShaderModel* shader = nullptr;
  md::Build build;
  std::unique_ptr<md::Model> model;
  uint32_t ring_size = 0x40000;
  uint32_t ring_tail = 0;
  int frames_expected = 0;
};

bool run(GeomBench& b, const Scene& s, uint64_t max_cycles) {
  b.program();
  b.submit(s);
  b.summarize();
  if (!b.wait_done(max_cycles)) return false;
  b.check_all();
  return true;
}

// full state for a frame: target words, no culling, the given depth and an
// opaque write of every channel
void begin_frame(Scene& s, const TargetSetup& t, uint32_t depth) {
  std::vector<uint32_t> w = t.words();
  w[1] = depth;
  w[4] = kWriteAll;
  s.set_state(0, w);
}

uint16_t random_half(Rng& rng) {
  static const float values[] = {0.0f, 0.25f, 0.5f, 0.75f, 1.0f, 0.125f, 0.875f, 2.0f};
  return half_bits(values[rng.range(0, 7)]);
}

void random_draw_state(Scene& s, Rng& rng) {
  const uint32_t cull = (uint32_t)rng.range(0, 2) | (rng.chance(0.5) ? 4u : 0u);
  uint32_t depth = (uint32_t)rng.range(0, 7) | (rng.chance(0.85) ? 8u : 0u) | (rng.chance(0.7) ? 16u : 0u);
  if (rng.chance(0.1)) depth |= 32u;
  uint32_t blend = (rng.chance(0.8) ? 0xfu : (uint32_t)rng.range(0, 15)) << 23;
  if (rng.chance(0.4))
    blend |= 1u | ((uint32_t)rng.range(0, 4) << 1) | ((uint32_t)rng.range(0, 4) << 4) |
             ((uint32_t)rng.range(0, 14) << 7) | ((uint32_t)rng.range(0, 14) << 11) |
             ((uint32_t)rng.range(0, 14) << 15) | ((uint32_t)rng.range(0, 14) << 19);
  const uint32_t rg = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
  const uint32_t ba = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
  s.set_state(0, {cull, depth, 0u, (uint32_t)rng.range(0, 511), blend, rg, ba});
}

md::Beat raw(double x, double y, double z, double w) {
  md::Beat b;
  b.x = fbits((float)x);
  b.y = fbits((float)y);
  b.z = fbits((float)z);
  b.w = fbits((float)w);
  return b;
}

// clip-space vertex at pixel (px, py) with depth z / w and the given w
md::Beat at(const TargetSetup& t, double px, double py, double depth, double w) {
  return clip_vertex(px, py, depth, w, t.width, t.height);
}

// the corners of a triangle rotated, so each corner in turn is the first
void rotations(std::vector<md::Beat>& list, const md::Beat a, const md::Beat b, const md::Beat c) {
  const md::Beat v[3] = {a, b, c};
  for (int r = 0; r < 3; ++r)
    for (int k = 0; k < 3; ++k) list.push_back(v[(r + k) % 3]);
}

int finish_test(GeomBench& b, uint32_t planes, int min_kept) {
  const md::ClipStats& k = b.model->clip_stats();
  b.expect_scene((k.planes_cut & planes) == planes,
                 strf("the clipper cut planes 0x%02x, the test needs 0x%02x", k.planes_cut, planes));
  b.expect_scene((int)k.kept >= min_kept, strf("%llu clipped primitives drawn, the test needs %d",
                                               (unsigned long long)k.kept, min_kept));
  return b.env.finish();
}

const uint32_t kPlaneW = 1, kPlaneNear = 2, kPlaneFar = 4, kPlaneGuard = 8 | 16 | 32 | 64;

// triangles crossing the near plane with one and two corners behind it, each
// corner first in turn, between unclipped ones
int test_near(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup t = b.target_for(0, 192, 160, 0);
  begin_frame(s, t, kDepthLess);
  std::vector<md::Beat> list;
  for (int i = 0; i < 12; ++i) {
    const double cx = rng.uniform(20, 170), cy = rng.uniform(20, 140), r = rng.uniform(10, 60);
    const double w0 = rng.uniform(0.5, 3), w1 = rng.uniform(0.5, 3), w2 = rng.uniform(0.5, 3);
    md::Beat a = at(t, cx - r, cy - r, rng.uniform(0.1, 0.9), w0);
    md::Beat c = at(t, cx + r, cy, rng.uniform(0.1, 0.9), w1);
    md::Beat d = at(t, cx, cy + r, rng.uniform(0.1, 0.9), w2);
    a.z = fbits((float)(-rng.uniform(0.05, 1.5) * w0));
    if (i % 2) d.z = fbits((float)(-rng.uniform(0.05, 1.5) * w2));
    rotations(list, a, c, d);
    md::Beat plain[3];
    random_triangle(rng, t.width, t.height, 30.0, plain);
    list.insert(list.end(), plain, plain + 3);
  }
  // wholly behind the near plane, and touching it at z = -0
  list.push_back(raw(0.1, 0.1, -0.2, 1.0));
  list.push_back(raw(0.5, 0.1, -0.3, 1.0));
  list.push_back(raw(0.1, 0.5, -0.1, 1.0));
  md::Beat z0 = at(t, 40, 40, 0.5, 1.0);
  z0.z = 0x80000000u;
  list.push_back(z0);
  list.push_back(at(t, 90, 40, 0.5, 1.0));
  list.push_back(at(t, 40, 90, 0.5, 1.0));
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 4000000);
  return finish_test(b, kPlaneNear, 20);
}

// triangles reaching past the far plane
int test_far(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup t = b.target_for(0, 160, 128, 2);
  begin_frame(s, t, kDepthLess);
  std::vector<md::Beat> list;
  for (int i = 0; i < 12; ++i) {
    const double cx = rng.uniform(20, 140), cy = rng.uniform(20, 110), r = rng.uniform(10, 60);
    const double w0 = rng.uniform(0.5, 3), w2 = rng.uniform(0.5, 3);
    md::Beat a = at(t, cx - r, cy - r, 0.5, w0);
    md::Beat c = at(t, cx + r, cy, rng.uniform(0.1, 0.9), rng.uniform(0.5, 3));
    md::Beat d = at(t, cx, cy + r, rng.uniform(0.1, 0.9), w2);
    a.z = fbits((float)(rng.uniform(1.05, 4.0) * w0));
    if (i % 2) d.z = fbits((float)(rng.uniform(1.05, 4.0) * w2));
    rotations(list, a, c, d);
  }
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 4000000);
  return finish_test(b, kPlaneFar, 20);
}

// corners behind the eye (w < 0) with a part in front, and a triangle
// wholly behind
int test_behind(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup t = b.target_for(0, 192, 128, 0);
  begin_frame(s, t, kDepthLess);
  std::vector<md::Beat> list;
  for (int i = 0; i < 10; ++i) {
    const double cx = rng.uniform(30, 160), cy = rng.uniform(30, 100);
    md::Beat a = at(t, cx, cy, rng.uniform(0.2, 0.8), rng.uniform(0.5, 2));
    const double wb = -rng.uniform(0.1, 2.0), wc = i % 2 ? -rng.uniform(0.1, 2.0) : rng.uniform(0.5, 2);
    md::Beat c = raw(rng.uniform(-1, 1) * std::fabs(wb), rng.uniform(-1, 1) * std::fabs(wb), 0.3 * std::fabs(wb), wb);
    md::Beat d = wc < 0 ? raw(rng.uniform(-1, 1), rng.uniform(-1, 1), 0.2, wc)
                        : at(t, rng.uniform(0, 192), rng.uniform(0, 128), 0.4, wc);
    rotations(list, a, c, d);
  }
  list.push_back(raw(0.2, 0.1, 0.1, -1.0));
  list.push_back(raw(0.6, 0.1, 0.1, -0.5));
  list.push_back(raw(0.1, 0.7, 0.1, -2.0));
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 4000000);
  return finish_test(b, kPlaneW, 15);
}

// corners beyond +-4096 pixels with a visible part, and one triangle over
// the whole target with every corner outside the band
int test_guard(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup t = b.target_for(0, 256, 192, 1);
  begin_frame(s, t, kDepthLess);
  std::vector<md::Beat> list;
  rotations(list, at(t, -20000, -30000, 0.9, 1.5), at(t, 70000, 0, 0.9, 1.0), at(t, 0, 90000, 0.9, 2.0));
  for (int i = 0; i < 12; ++i) {
    const double cx = rng.uniform(0, 256), cy = rng.uniform(0, 192);
    const double far = rng.uniform(4100, 200000) * (rng.chance(0.5) ? 1 : -1);
    md::Beat a = i % 2 ? at(t, far, cy + rng.uniform(-50, 50), rng.uniform(0.1, 0.5), rng.uniform(0.5, 3))
                       : at(t, cx + rng.uniform(-50, 50), far, rng.uniform(0.1, 0.5), rng.uniform(0.5, 3));
    rotations(list, a, at(t, cx, cy, rng.uniform(0.1, 0.5), rng.uniform(0.5, 3)),
              at(t, cx + rng.uniform(-40, 40), cy + rng.uniform(-40, 40), rng.uniform(0.1, 0.5), 1.0));
  }
  // exactly on the band edges
  list.push_back(at(t, -4096, 20, 0.3, 1.0));
  list.push_back(at(t, 4096, 60, 0.3, 1.0));
  list.push_back(at(t, 100, 4096, 0.3, 1.0));
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 4000000);
  return finish_test(b, kPlaneGuard, 30);
}

// DR: the reversed-depth floor. Depth is n / w_eye (z = n, w = w_eye), the
// far plane z <= w is the near plane of the eye, and a floor corner behind
// the eye at w = -1 must be cut there and the floor mostly drawn
int test_floor(GeomBench& b) {
  Scene s;
  TargetSetup t = b.target_for(0, 128, 96, 0);
  t.clear_depth = 0;
  begin_frame(s, t, kDepthGreater);
  const float n = 0.05f;
  s.set_state(8, {fbits(64.0f), fbits(64.0f), fbits(-48.0f), fbits(48.0f)});
  auto floor_vertex = [&](float x, float w) {
    md::Beat v;
    v.x = fbits(x);
    v.y = fbits(-1.0f);
    v.z = fbits(n);
    v.w = fbits(w);
    return v;
  };
  s.draw(kTriList, {floor_vertex(-40, 20), floor_vertex(40, 20), floor_vertex(0, -1), floor_vertex(40, 20),
                    floor_vertex(-40, 20), floor_vertex(-30, 40)});
  s.draw(kTriFan, {floor_vertex(0, -1), floor_vertex(-60, 30), floor_vertex(-20, 30), floor_vertex(20, 30),
                   floor_vertex(60, 30)});
  s.end_frame();
  run(b, s, 4000000);

  // the horizon is at row 48 + 48 / 20 = 50.4; the rows below it are floor
  const md::Frame& f = b.model->frames()[0];
  std::vector<int> hit((size_t)(t.width * t.height), 0);
  for (const auto& r : f.requests)
    for (int p = 0; p < 4; ++p)
      if ((r.coverage >> (4 * p)) & 15u) hit[(size_t)(((int)r.y + (p >> 1)) * t.width + (int)r.x + (p & 1))] = 1;
  int drawn = 0, rows = 0;
  for (int y = 52; y < t.height; ++y)
    for (int x = 0; x < t.width; ++x, ++rows) drawn += hit[(size_t)(y * t.width + x)];
  b.env.figure("floor pixels below the horizon drawn by the model", strf("%d of %d", drawn, rows));
  b.expect_scene(drawn * 10 >= rows * 9, strf("the model draws %d of %d floor pixels", drawn, rows));
  b.expect_scene(b.model->counters().nan == 0, "a floor triangle dropped as NaN or infinite");
  return finish_test(b, kPlaneFar | kPlaneW, 3);
}

// w at and around 2^-20, zero of both signs, a denormal and negative tiny w
int test_wzero(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup t = b.target_for(0, 128, 128, 0);
  begin_frame(s, t, kDepthLess);
  const uint32_t ws[] = {0x35800000u, 0x357fffffu, 0x35800001u, 0x35000000u, 0x34800000u, 0x00000000u,
                         0x80000000u, 0x00000001u, 0x80000001u, 0xb5800000u, 0x2f800000u, 0x36000000u};
  std::vector<md::Beat> list;
  for (uint32_t w : ws) {
    const double cx = rng.uniform(20, 108), cy = rng.uniform(20, 108);
    md::Beat a = at(t, cx, cy, 0.5, 1.0);
    md::Beat c = raw(rng.uniform(-1, 1), rng.uniform(-1, 1), 0, 1);
    c.x = fbits(bitsf(c.x) * 1e-6f);
    c.y = fbits(bitsf(c.y) * 1e-6f);
    c.z = fbits(std::fabs(bitsf(w)) * 0.5f);
    c.w = w;
    rotations(list, a, c, at(t, cx + rng.uniform(-30, 30), cy + rng.uniform(-30, 30), 0.5, 1.5));
  }
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 4000000);
  return finish_test(b, kPlaneW, 10);
}

// the largest polygon: a triangle around the guard-band square cuts three of
// its corners, and the near and far planes each cut one more vertex
void worst_triangle(Rng& rng, const TargetSetup& t, md::Beat out[3]) {
  const double reach = 4096.0 / (t.width / 2.0);
  const double radius = rng.uniform(2.05, 2.6) * reach;
  const double turn = rng.uniform(0, 6.2831853);
  double x[3], y[3];
  for (int k = 0; k < 3; ++k) {
    x[k] = radius * std::cos(turn + 2.0943951 * k);
    y[k] = radius * std::sin(turn + 2.0943951 * k);
  }
  std::vector<md::ClipVertex> ring(3);
  for (int k = 0; k < 3; ++k) {
    ring[(size_t)k].x = fbits((float)x[k]);
    ring[(size_t)k].y = fbits((float)y[k]);
    ring[(size_t)k].z = fbits(0.5f);
    ring[(size_t)k].w = fbits(1.0f);
  }
  const md::Viewport vp{fbits(t.width / 2.0f), fbits(t.width / 2.0f), fbits(t.height / 2.0f), fbits(t.height / 2.0f)};
  md::clip_polygon(&ring, false, vp, md::kGuardBand);
  const double angle = rng.uniform(0, 6.2831853);
  std::vector<double> along;
  for (const auto& v : ring) along.push_back(bitsf(v.x) * std::cos(angle) + bitsf(v.y) * std::sin(angle));
  std::sort(along.begin(), along.end());
  const double near = along[0] + rng.uniform(0.2, 0.8) * (along[1] - along[0]);
  const double far = along.back() - rng.uniform(0.2, 0.8) * (along.back() - along[along.size() - 2]);
  for (int k = 0; k < 3; ++k) {
    const double depth = (x[k] * std::cos(angle) + y[k] * std::sin(angle) - near) / (far - near);
    out[k] = raw(x[k], y[k], depth, 1.0);
  }
}

int test_worst(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup t = b.target_for(0, 128, 128, 0);
  begin_frame(s, t, kDepthLess);
  std::vector<md::Beat> list;
  int nine = 0;
  for (int i = 0; i < 8; ++i) {
    md::Beat tri[3];
    worst_triangle(rng, t, tri);
    std::vector<md::ClipVertex> poly(3);
    for (int k = 0; k < 3; ++k) {
      poly[(size_t)k].x = tri[k].x;
      poly[(size_t)k].y = tri[k].y;
      poly[(size_t)k].z = tri[k].z;
      poly[(size_t)k].w = tri[k].w;
    }
    const md::Viewport vp{fbits(64.0f), fbits(64.0f), fbits(64.0f), fbits(64.0f)};
    md::clip_polygon(&poly, false, vp, md::kGuardBand);
    nine += poly.size() == 9;
    list.insert(list.end(), tri, tri + 3);
  }
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 4000000);
  b.env.figure("nine-vertex polygons in the scene", strf("%d of 8", nine));
  b.expect_scene(b.model->clip_stats().max_vertices == 9,
                 strf("the largest polygon has %d vertices, the test aims at 9", b.model->clip_stats().max_vertices));
  return finish_test(b, kPlaneNear | kPlaneFar | kPlaneGuard, 8);
}

// a strip receding through the near plane and fans around a corner behind
// it, with restarts
int test_strips_fans(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup t = b.target_for(0, 192, 160, 0);
  begin_frame(s, t, kDepthLess);
  for (int d = 0; d < 4; ++d) {
    std::vector<md::Beat> strip;
    for (int run = 0; run < 3; ++run) {
      const double x0 = rng.uniform(-2, 0), x1 = rng.uniform(0.3, 2);
      const int steps = (int)rng.range(4, 14);
      for (int i = 0; i <= steps; ++i) {
        // z runs from behind the near plane to the middle of the depth range
        const double w = rng.uniform(0.8, 1.2);
        const double depth = -0.6 + 1.2 * i / steps;
        const double y = -1.0 + 2.0 * i / steps;
        strip.push_back(raw(x0 * w, y * w, depth * w, w));
        strip.push_back(raw(x1 * w, y * w, depth * w, w));
      }
      strip.push_back(restart_beat());
    }
    strip.pop_back();
    s.draw(kTriStrip, strip);

    std::vector<md::Beat> fan;
    for (int run = 0; run < 2; ++run) {
      const double cx = rng.uniform(40, 150), cy = rng.uniform(40, 120);
      md::Beat centre = at(t, cx, cy, 0.5, 1.0);
      centre.z = fbits(-0.5f);
      fan.push_back(centre);
      const int spokes = (int)rng.range(5, 12);
      for (int i = 0; i <= spokes; ++i) {
        const double a = 6.2831853 * i / spokes;
        fan.push_back(at(t, cx + 60 * std::cos(a), cy + 60 * std::sin(a), rng.uniform(0.2, 0.9), 1.0));
      }
      fan.push_back(restart_beat());
    }
    s.draw(kTriFan, fan);
    s.set_word(1, d % 2 ? kDepthLess : kDepthOff);
  }
  s.end_frame();
  run(b, s, 6000000);
  return finish_test(b, kPlaneNear, 30);
}

// every topology with restarts: triangle lists, strips and fans, point
// lists, line lists and line strips, some of them clipped
int test_prim_types(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup t = b.target_for(0, 160, 128, 0);
  begin_frame(s, t, kDepthLess);
  for (int topology = 0; topology < 6; ++topology) {
    for (int k = 0; k < 3; ++k) {
      const uint32_t size = (uint32_t)rng.range(0x100, 0x1000);
      const uint32_t width = k == 0 ? 0u : (uint32_t)rng.range(0x100, 0x800);
      s.set_word(7, size | (width << 16));
      std::vector<md::Beat> beats;
      const int count = (int)rng.range(6, 24);
      double cx = rng.uniform(10, 150), cy = rng.uniform(10, 118);
      for (int i = 0; i < count; ++i) {
        if (i && rng.chance(0.15)) beats.push_back(restart_beat());
        const double px = cx + rng.uniform(-30, 30), py = cy + rng.uniform(-30, 30);
        beats.push_back(rng.chance(0.2) ? clipped_vertex(rng, px, py, t.width, t.height)
                                        : at(t, px, py, rng.uniform(0.1, 0.9), rng.uniform(0.5, 2.5)));
      }
      s.draw(topology, beats);
    }
  }
  // lines on the diagonal tie, of zero length, and crossing the near plane
  s.set_word(7, 0x03000200u);
  md::Beat behind = at(t, 30, 90, 0.5, 1.0);
  behind.z = fbits(-0.5f);
  s.draw(kLineList, {at(t, 10, 10, 0.5, 1), at(t, 50, 50, 0.5, 1), at(t, 70, 20, 0.4, 1), at(t, 70, 20, 0.4, 1),
                     behind, at(t, 120, 40, 0.5, 1)});
  s.end_frame();
  run(b, s, 4000000);
  const md::ClipStats& k = b.model->clip_stats();
  b.expect_scene(k.segments > 0, "no clipped line is drawn");
  return finish_test(b, kPlaneNear, 5);
}

// random frames with every topology and random draw state, about a third of
// the primitives needing the clipper
int test_random(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const int frames = (int)b.env.args.num("frames", 3);
  const int vertices = (int)b.env.args.num("vertices", 450);
  for (int f = 0; f < frames; ++f) {
    TargetSetup t = b.target_for(f, (int)rng.range(40, 256), (int)rng.range(30, 200), (int)rng.range(0, 2));
    t.depth_store = rng.chance(0.5);
    t.clear_depth = (uint32_t)rng.range(0, 0xffffff);
    begin_frame(s, t, kDepthLess);
    int made = 0;
    while (made < vertices) {
      random_draw_state(s, rng);
      const int n = (int)rng.range(3, 60);
      random_geometry_draw(s, rng, t, n);
      made += n;
    }
    s.end_frame();
  }
  run(b, s, 20000000);
  b.env.figure("primitives sent to the clipper", strf("%u of %llu assembled", b.model->counters().clipped,
                                                      (unsigned long long)b.model->clip_stats().assembled));
  return finish_test(b, kPlaneW | kPlaneNear | kPlaneFar | kPlaneGuard, 30);
}

// watertightness: meshes whose triangles share edges, clipped and unclipped,
// and fans around one vertex. Every sample well inside the mesh must be
// covered by exactly one triangle and no sample by two, counted from the
// shader requests with the depth test off

struct Vec4 {
  double x, y, z, w;
};

Vec4 mix(const Vec4& a, const Vec4& b, double t) {
  return {a.x + t * (b.x - a.x), a.y + t * (b.y - a.y), a.z + t * (b.z - a.z), a.w + t * (b.w - a.w)};
}

md::Beat beat_of(const Vec4& v) { return raw(v.x, v.y, v.z, v.w); }

struct Mesh {
  std::string name;
  std::vector<Vec4> outline;  // convex, in the mesh's plane
  std::vector<std::pair<int, std::vector<md::Beat>>> draws;
};

// a planar grid over the parallelogram (o, o + a, o + a + b, o + b), with
// the inner vertices moved inside their cells
Mesh grid_mesh(Rng& rng, const std::string& name, const Vec4& o, const Vec4& a, const Vec4& b, int n, bool strips) {
  Mesh m;
  m.name = name;
  auto point = [&](double u, double v) {
    return Vec4{o.x + u * a.x + v * b.x, o.y + u * a.y + v * b.y, o.z + u * a.z + v * b.z, o.w + u * a.w + v * b.w};
  };
  m.outline = {point(0, 0), point(1, 0), point(1, 1), point(0, 1)};
  std::vector<md::Beat> vertex((size_t)((n + 1) * (n + 1)));
  for (int j = 0; j <= n; ++j)
    for (int i = 0; i <= n; ++i) {
      double u = (double)i / n, v = (double)j / n;
      if (i > 0 && i < n) u += rng.uniform(-0.3, 0.3) / n;
      if (j > 0 && j < n) v += rng.uniform(-0.3, 0.3) / n;
      vertex[(size_t)(j * (n + 1) + i)] = beat_of(point(u, v));
    }
  auto at_grid = [&](int i, int j) { return vertex[(size_t)(j * (n + 1) + i)]; };
  std::vector<md::Beat> beats;
  for (int j = 0; j < n; ++j) {
    if (strips) {
      for (int i = 0; i <= n; ++i) {
        beats.push_back(at_grid(i, j));
        beats.push_back(at_grid(i, j + 1));
      }
      if (j + 1 < n) beats.push_back(restart_beat());
    } else {
      for (int i = 0; i < n; ++i) {
        const bool flip = rng.chance(0.5);
        const md::Beat p = at_grid(i, j), q = at_grid(i + 1, j), r = at_grid(i + 1, j + 1), u = at_grid(i, j + 1);
        const std::vector<md::Beat> two = flip ? std::vector<md::Beat>{p, q, u, q, r, u}
                                               : std::vector<md::Beat>{p, q, r, p, r, u};
        beats.insert(beats.end(), two.begin(), two.end());
      }
    }
  }
  m.draws.push_back({strips ? kTriStrip : kTriList, beats});
  return m;
}

// a fan around the centre of an ellipse c + cos(t) a + sin(t) b, closed on
// its first spoke
Mesh fan_mesh(Rng& rng, const std::string& name, const Vec4& c, const Vec4& a, const Vec4& b, int spokes) {
  Mesh m;
  m.name = name;
  std::vector<md::Beat> beats = {beat_of(c)};
  double start = rng.uniform(0, 6.2831853);
  std::vector<md::Beat> ring;
  for (int k = 0; k < spokes; ++k) {
    const double t = start + 6.2831853 * k / spokes;
    const Vec4 p{c.x + std::cos(t) * a.x + std::sin(t) * b.x, c.y + std::cos(t) * a.y + std::sin(t) * b.y,
                 c.z + std::cos(t) * a.z + std::sin(t) * b.z, c.w + std::cos(t) * a.w + std::sin(t) * b.w};
    m.outline.push_back(p);
    ring.push_back(beat_of(p));
  }
  beats.insert(beats.end(), ring.begin(), ring.end());
  beats.push_back(ring.front());
  m.draws.push_back({kTriFan, beats});
  return m;
}

// the outline clipped by the near, far and w planes, on screen in pixels
std::vector<std::pair<double, double>> visible_outline(const Mesh& m, const TargetSetup& t) {
  std::vector<Vec4> poly = m.outline;
  auto cut = [&](auto dist) {
    std::vector<Vec4> out;
    for (size_t i = 0; i < poly.size(); ++i) {
      const Vec4& p = poly[i];
      const Vec4& q = poly[(i + 1) % poly.size()];
      const double dp = dist(p), dq = dist(q);
      if (dp >= 0) out.push_back(p);
      if ((dp < 0) != (dq < 0)) out.push_back(mix(p, q, dp / (dp - dq)));
    }
    poly = out;
  };
  cut([](const Vec4& v) { return v.w - 1.0 / 1048576.0; });
  cut([](const Vec4& v) { return v.z; });
  cut([](const Vec4& v) { return v.w - v.z; });
  std::vector<std::pair<double, double>> screen;
  for (const Vec4& v : poly)
    screen.push_back({v.x / v.w * t.width / 2.0 + t.width / 2.0, v.y / v.w * t.height / 2.0 + t.height / 2.0});
  return screen;
}

// distance of a point into a convex polygon, positive inside
double inside_distance(const std::vector<std::pair<double, double>>& poly, double x, double y) {
  if (poly.size() < 3) return -1e30;
  // orientation from the sharpest turn: corners near w = 0 project millions
  // of pixels away, and a shoelace sum would cancel
  double turn = 0;
  for (size_t i = 0; i < poly.size(); ++i) {
    const auto& p = poly[i];
    const auto& q = poly[(i + 1) % poly.size()];
    const auto& r = poly[(i + 2) % poly.size()];
    const double ax = q.first - p.first, ay = q.second - p.second, bx = r.first - q.first, by = r.second - q.second;
    const double norm = std::sqrt((ax * ax + ay * ay) * (bx * bx + by * by));
    if (norm == 0) continue;
    const double sine = (ax * by - ay * bx) / norm;
    if (std::fabs(sine) > std::fabs(turn)) turn = sine;
  }
  const double orient = turn > 0 ? 1.0 : -1.0;
  double best = 1e30;
  for (size_t i = 0; i < poly.size(); ++i) {
    const auto& p = poly[i];
    const auto& q = poly[(i + 1) % poly.size()];
    const double ex = q.first - p.first, ey = q.second - p.second;
    const double len = std::sqrt(ex * ex + ey * ey);
    if (len == 0) continue;
    best = std::min(best, orient * (ex * (y - p.second) - ey * (x - p.first)) / len);
  }
  return best;
}

struct Hits {
  int checked = 0;
  int inside = 0;
  int failures = 0;
};

// hits per sample of one frame from a list of quads
template <typename Quads>
Hits check_mesh(GeomBench& b, const Mesh& m, const TargetSetup& t, const Quads& quads, const char* source) {
  const int n = b.build.samples;
  std::vector<int> hits((size_t)(t.width * t.height * n), 0);
  for (const auto& q : quads)
    for (int p = 0; p < 4; ++p) {
      const int px = (int)q.x + (p & 1), py = (int)q.y + (p >> 1);
      for (int s = 0; s < n; ++s)
        if ((q.coverage >> (4 * p + s)) & 1u) ++hits[(size_t)((py * t.width + px) * n + s)];
    }
  const auto outline = visible_outline(m, t);
  const double margin = 1.0;
  Hits h;
  for (int py = 0; py < t.height; ++py)
    for (int px = 0; px < t.width; ++px)
      for (int s = 0; s < n; ++s) {
        int dx, dy;
        md::sample_offset(n, s, &dx, &dy);
        const double d = inside_distance(outline, px + dx / 256.0, py + dy / 256.0);
        const int count = hits[(size_t)((py * t.width + px) * n + s)];
        ++h.checked;
        h.inside += d > margin;
        const bool bad = count > 1 || (d > margin && count != 1) || (d < -margin && count != 0);
        if (bad && h.failures++ < 6)
          b.env.error(strf("%s, %s: sample %d of pixel %d,%d covered %d times, %.2f pixels %s the outline", m.name.c_str(),
                           source, s, px, py, count, std::fabs(d), d > 0 ? "inside" : "outside"));
      }
  return h;
}

int test_watertight(GeomBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  std::vector<Mesh> meshes;
  const int cells = (int)b.env.args.num("cells", 9);
  // unclipped, with w changing across the mesh
  meshes.push_back(grid_mesh(rng, "unclipped grid", {-1.3, -1.2, 0.2, 1.0}, {2.9, 0.3, 0.3, 0.6},
                             {0.2, 2.6, 0.1, 0.4}, cells, false));
  meshes.push_back(grid_mesh(rng, "unclipped strips", {-0.9, -1.4, 0.3, 1.5}, {2.5, 0.5, 0.2, 0.3},
                             {-0.4, 3.2, 0.3, 0.9}, cells, true));
  // a floor receding through the near plane
  meshes.push_back(grid_mesh(rng, "grid through the near plane", {-1.5, -1.3, -0.8, 1.0}, {3.0, 0.0, 0.0, 0.0},
                             {0.0, 2.5, 1.6, 0.3}, cells, false));
  meshes.push_back(grid_mesh(rng, "strips through the near plane", {-1.4, 1.2, 1.1, 1.2}, {2.9, 0.1, -0.1, 0.1},
                             {0.2, -2.6, -1.9, -0.2}, cells, true));
  meshes.push_back(grid_mesh(rng, "grid through the far plane", {-1.2, -1.2, 0.3, 1.0}, {2.6, 0.1, 1.4, 0.2},
                             {0.1, 2.5, 0.2, 0.1}, cells, false));
  // a floor just below the eye (y = -0.02, z = w / 2) running from w = 1.05
  // to w = -0.95, so corners inside the view volume lie next to corners
  // behind the eye and the w plane cuts the triangles between them
  meshes.push_back(grid_mesh(rng, "grid behind the eye", {-1.0, -0.02, 0.525, 1.05}, {0.0, 0.0, -1.0, -2.0},
                             {2.0, 0.0, 0.0, 0.0}, cells, false));
  // far beyond the guard band on every side
  meshes.push_back(grid_mesh(rng, "grid past the guard band", {-300.0, -280.0, 0.4, 1.0}, {600.0, 20.0, 0.2, 0.0},
                             {-15.0, 560.0, 0.1, 0.0}, 3, false));
  // fans around one vertex, in front of and through the near plane
  meshes.push_back(fan_mesh(rng, "fan", {0.07, -0.03, 0.5, 1.0}, {0.9, 0.2, 0.1, 0.2}, {-0.1, 0.8, 0.2, -0.1}, 24));
  meshes.push_back(fan_mesh(rng, "fan through the near plane", {0.1, 0.05, 0.05, 1.0}, {1.2, 0.1, 0.4, 0.1},
                            {0.0, 1.1, 0.0, 0.0}, 17));
  meshes.push_back(fan_mesh(rng, "fan through the near and far planes", {-0.05, 0.1, 0.5, 1.0}, {1.0, 0.0, 0.9, 0.0},
                            {0.1, 1.0, 0.0, 0.2}, 31));

  std::vector<TargetSetup> targets;
  for (size_t i = 0; i < meshes.size(); ++i) {
    TargetSetup t = b.target_for((int)i, 96 + 32 * (int)(i % 3), 80 + 16 * (int)(i % 4), 0);
    begin_frame(s, t, kDepthOff);
    for (const auto& d : meshes[i].draws) s.draw(d.first, d.second);
    s.end_frame();
    targets.push_back(t);
  }
  run(b, s, 20000000);
  if (b.env.stopped()) return b.env.finish();

  // quads of each frame, from the block and from the model
  std::map<uint32_t, int> frame_of_pass;
  for (const auto& p : b.model->passes()) frame_of_pass[(uint32_t)p.number & 0xffu] = p.frame;
  std::vector<std::vector<ShaderRequest>> seen(meshes.size());
  for (const ShaderRequest& q : b.shader->log) {
    auto it = frame_of_pass.find(q.pass);
    if (it != frame_of_pass.end() && it->second < (int)meshes.size()) seen[(size_t)it->second].push_back(q);
  }
  for (size_t i = 0; i < meshes.size(); ++i) {
    const Hits model_hits = check_mesh(b, meshes[i], targets[i], b.model->frames()[i].requests, "model");
    const Hits block_hits = check_mesh(b, meshes[i], targets[i], seen[i], "block");
    b.env.info(strf("%s: %d samples, %d well inside, %d failures in the model's quads, %d in the block's",
                    meshes[i].name.c_str(), block_hits.checked, block_hits.inside, model_hits.failures,
                    block_hits.failures));
    b.expect_scene(block_hits.inside > block_hits.checked / 8,
                   strf("%s covers too little of its target", meshes[i].name.c_str()));
  }
  return finish_test(b, kPlaneW | kPlaneNear | kPlaneFar | kPlaneGuard, 20);
}

}  // namespace

int main(int argc, char** argv) {
  GeomBench bench(argc, argv);
  Env& env = bench.env;
  env.info(strf("chd_top geometry test %s seed %llu build tile %d prims %d samples %d lanes %d", env.test.c_str(),
                (unsigned long long)env.seed, bench.build.tile_size, bench.build.pass_prims, bench.build.samples,
                bench.build.quads_per_clock));
  env.reset(10);
  if (env.test == "near") return test_near(bench);
  if (env.test == "far") return test_far(bench);
  if (env.test == "behind") return test_behind(bench);
  if (env.test == "guard") return test_guard(bench);
  if (env.test == "floor") return test_floor(bench);
  if (env.test == "wzero") return test_wzero(bench);
  if (env.test == "worst") return test_worst(bench);
  if (env.test == "strips_fans") return test_strips_fans(bench);
  if (env.test == "prim_types") return test_prim_types(bench);
  if (env.test == "random") return test_random(bench);
  if (env.test == "watertight") return test_watertight(bench);
  env.error("unknown test '" + env.test + "'");
  return env.finish();
}
