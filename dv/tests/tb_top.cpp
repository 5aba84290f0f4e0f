#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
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
const uint32_t kFrameStride = 0x08000000;

// blend words: source alpha over, and one plus one, each writing RGBA
const uint32_t kBlendOver = (0xfu << 23) | 1u | (6u << 7) | (7u << 11) | (1u << 15) | (7u << 19);
const uint32_t kBlendAdd = (0xfu << 23) | 1u | (1u << 7) | (1u << 11) | (1u << 15) | (1u << 19);

class TopBench {
 public:
  TopBench(int argc, char** argv) : env(argc, argv) {
    build.tile_size = (int)env.args.num("tile_size", 32);
    build.pass_prims = (int)env.args.num("pass_prims", 2048);
    build.samples = (int)env.args.num("samples", 4);
    build.quads_per_clock = (int)env.args.num("quads_per_clock", 2);
    dry = env.args.has("dry");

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
      s->cfg.interleave = env.args.has("interleave");
    }
    const uint32_t region = build.region_bytes();
    fe_axi->allow_writes(kPassBase0, kPassBase0 + build.fine_offset(), "records of buffer 0", 32);
    fe_axi->allow_writes(kPassBase0 + build.fine_offset(), kPassBase0 + region, "fine segments of buffer 0", 8);
    fe_axi->allow_writes(kPassBase1, kPassBase1 + build.fine_offset(), "records of buffer 1", 32);
    fe_axi->allow_writes(kPassBase1 + build.fine_offset(), kPassBase1 + region, "fine segments of buffer 1", 8);
    stream->p_valid = env.args.real("stream", 0.8);
    shader->p_req_ready = env.args.real("shader_ready", 0.9);
    shader->p_rsp_valid = env.args.real("shader_valid", 0.9);
    shader->latency_min = (int)env.args.num("shader_min", 64);
    shader->latency_max = (int)env.args.num("shader_max", 256);
    regs->p_valid = 0.7;
    regs->p_ready = 0.8;
    env.watchdog_cycles = 200000;
    new_model();
  }

  ~TopBench() {
    top->final();
    delete top;
    delete context;
  }

  void new_model() {
    model.reset(new md::Model(build));
    md::Registers r;
    r.ring_base = kRingBase;
    r.ring_size = ring_size;
    r.pass_base[0] = kPassBase0;
    r.pass_base[1] = kPassBase1;
    r.bin_win_base = kBinWinBase;
    r.bin_win_limit = kBinWinLimit;
    r.rt_win_base = rt_win_base;
    r.rt_win_limit = rt_win_limit;
    r.context = 0x70;
    model->set_registers(r);
    frames_checked = 0;
  }

  // surfaces of frame f, apart from every other frame's
  TargetSetup target_for(int frame, int width, int height, int format) const {
    TargetSetup t;
    t.width = width;
    t.height = height;
    t.format = format;
    const uint32_t base = kSurfaceBase + (uint32_t)frame * kFrameStride;
    t.color_base = base;
    t.depth_base = base + 0x02000000;
    t.scratch_color_base = base + 0x04000000;
    t.scratch_depth_base = base + 0x06000000;
    return t;
  }

  void program() {
    if (dry) return;
    regs->write(reg::kRingBase, kRingBase);
    regs->write(reg::kRingSize, ring_size);
    regs->write(reg::kRingHead, ring_head);
    regs->write(reg::kRingTail, ring_head);
    regs->write(reg::kPassBase0, kPassBase0);
    regs->write(reg::kPassBase1, kPassBase1);
    regs->write(reg::kBinWinBase, kBinWinBase);
    regs->write(reg::kBinWinLimit, kBinWinLimit);
    regs->write(reg::kRtWinBase, rt_win_base);
    regs->write(reg::kRtWinLimit, rt_win_limit);
    regs->write(reg::kContext, 0x70);
    regs->write(reg::kWatchdog, watchdog_value);
    regs->write(reg::kIrqEnable, irq_enable);
    const int last = regs->write(reg::kControl, 1);
    env.run_until([&] { return regs->done(last); }, 50000, "register setup");
    ring_tail = ring_head;
  }

  // the model renders the scene first, so the write windows of the back end
  // are the exact rows of every surface it must write
  void submit(const Scene& scene, size_t skip_beats = 0) {
    model->run(scene.dwords, ring_tail, scene.beats);
    model->render();
    frames_expected = (int)model->frame_count();
    if (dry) return;
    for (const auto& f : model->frames()) {
      add_surface_windows(f.color, f.rt.pixel_bytes(), "colour");
      add_surface_windows(f.depth, 4, "depth");
      add_surface_windows(f.scratch_color, f.rt.pixel_bytes(), "scratch colour");
      add_surface_windows(f.scratch_depth, 4, "scratch depth");
    }
    feed_scene(env, *stream, *regs, mem, scene, kRingBase, ring_size, ring_tail, 500, skip_beats);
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
    env.info(strf("model: %zu passes %zu frames, prims %u nan %u culled %u clipped %u zero-area %u face %u "
                  "off-target %u",
                  model->passes().size(), model->frames().size(), c.prims, c.nan, c.culled, c.clipped, c.zero_area,
                  c.face, c.off_target));
    for (const auto& f : model->frames()) {
      size_t optional = 0;
      uint64_t pixels = 0;
      for (const auto& r : f.requests) {
        if (r.coverage == 0 && r.may_be_untested) ++optional;
        for (int p = 0; p < 4; ++p) pixels += ((r.coverage >> (4 * p)) & 15u) ? 1 : 0;
      }
      env.info(strf("  frame %d: %dx%d format %d, %zu passes, %zu requests (%zu optional), %llu "
                    "pixels shaded",
                    f.index, f.rt.width(), f.rt.height(), f.rt.format(), f.passes.size(),
                    f.requests.size(), optional, (unsigned long long)pixels));
    }
  }

  // runs until every frame is done and the block is idle
  bool wait_done(uint64_t max_cycles) {
    if (dry) {
      summarize();
      env.stop();
      return false;
    }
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
      report_activity();
      env.stop();
    }
    return false;
  }

  void report_activity() {
    const bool was_stopped = env.resume();
    const uint32_t prims = regs->read_now(reg::kCntPrims), passes = regs->read_now(reg::kCntPasses);
    const uint32_t faults = regs->read_now(reg::kFaultStatus), status = regs->read_now(reg::kStatus);
    const uint32_t head = regs->read_now(reg::kRingHead), tail = regs->read_now(reg::kRingTail);
    const uint32_t fcode = regs->read_now(reg::kFaultCode), faddr = regs->read_now(reg::kFaultAddr);
    if (was_stopped) env.stop();
    env.info(strf("activity: %llu stream beats taken; fe master %llu/%llu read/write bursts; be master %llu/%llu; "
                  "%llu shader requests, %llu responses; CNT_PRIMS %u CNT_PASSES %u FAULT_STATUS 0x%x STATUS 0x%x "
                  "RING_HEAD 0x%x RING_TAIL 0x%x FAULT_CODE 0x%x FAULT_ADDR 0x%x",
                  (unsigned long long)stream->accepted(), (unsigned long long)fe_axi->read_bursts,
                  (unsigned long long)fe_axi->write_bursts, (unsigned long long)be_axi->read_bursts,
                  (unsigned long long)be_axi->write_bursts, (unsigned long long)shader->requests,
                  (unsigned long long)shader->responses, prims, passes, faults, status, head, tail, fcode, faddr));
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
        env.error(strf("frame %d %s: pixel %u,%u byte %u seen 0x%02x, expected 0x%02x (addr 0x%08x)", frame, name,
                       (off % s.pitch) / (uint32_t)bytes, off / s.pitch, (off % s.pitch) % (uint32_t)bytes, got, want,
                       addr));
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
      if (r.late) ok = q.coverage == r.raster_coverage;
      else if (r.may_be_untested) ok = (r.coverage & ~q.coverage) == 0 && (q.coverage & ~r.raster_coverage) == 0;
      else ok = q.coverage == r.coverage;
      if (!ok)
        report(strf("pass %u prim %u quad %u,%u: coverage seen 0x%04x, expected 0x%04x (raster 0x%04x, %s%s)", q.pass,
                    q.prim, q.x, q.y, q.coverage, r.coverage, r.raster_coverage, r.late ? "late" : "early",
                    r.may_be_untested ? ", may be untested" : ""));
      for (int i = 0; i < 8; ++i) {
        if (q.bary[i] != r.bary[i]) {
          report(strf("pass %u prim %u quad %u,%u: barycentric %d seen 0x%08x, expected 0x%08x", q.pass, q.prim, q.x,
                      q.y, i, q.bary[i], r.bary[i]));
          break;
        }
      }
    }
    if (env.args.has("dump")) {
      FILE* f = std::fopen("requests.txt", "w");
      for (const ShaderRequest& q : shader->log)
        std::fprintf(f, "dut pass %u prim %u quad %u,%u cov %04x tag %u cycle %llu\n", q.pass, q.prim, q.x, q.y,
                     q.coverage, q.tag, (unsigned long long)q.cycle);
      for (const auto& fr : model->frames())
        for (const auto& r : fr.requests)
          std::fprintf(f, "model pass %u prim %u quad %u,%u cov %04x raster %04x late %d untested %d\n", r.pass,
                       r.prim, r.x, r.y, r.coverage, r.raster_coverage, (int)r.late, (int)r.may_be_untested);
      std::fclose(f);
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

  void check_all() {
    if (env.stopped()) return;
    for (const auto& f : model->frames()) {
      check_surface(f.color, f.rt.pixel_bytes(), "colour", f.index);
      check_surface(f.depth, 4, "depth store", f.index);
      check_surface(f.scratch_color, f.rt.pixel_bytes(), "scratch colour", f.index);
      check_surface(f.scratch_depth, 4, "scratch depth", f.index);
    }
    check_requests();
    const md::Counters& c = model->counters();
    const uint32_t prims = regs->read_now(reg::kCntPrims);
    const uint32_t passes = regs->read_now(reg::kCntPasses);
    if (prims != c.prims) env.error(strf("CNT_PRIMS %u, expected %u", prims, c.prims));
    if (passes != c.passes) env.error(strf("CNT_PASSES %u, expected %u", passes, c.passes));
    const uint32_t frames = regs->read_now(reg::kFrameCount);
    if (frames != model->frame_count()) env.error(strf("FRAME_COUNT %u, expected %u", frames, model->frame_count()));
    const uint32_t fault_status = regs->read_now(reg::kFaultStatus);
    if (fault_status != 0) {
      env.error(strf("FAULT_STATUS 0x%x: code 0x%x addr 0x%x", fault_status, regs->read_now(reg::kFaultCode),
                     regs->read_now(reg::kFaultAddr)));
    }
    const uint32_t irq = regs->read_now(reg::kIrqStatus);
    if ((irq & 7u) != (reg::kIrqFrameDone | reg::kIrqRingEmpty))
      env.error(strf("IRQ_STATUS 0x%x, expected frame done and ring empty", irq));
    if (!top->irq) env.error("irq low with enabled status bits set");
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
  uint32_t ring_size = 0x10000;
  uint32_t ring_head = 0;
  uint32_t ring_tail = 0;
  uint32_t rt_win_base = kSurfaceBase;
  uint32_t rt_win_limit = 0xf0000000u;
  uint32_t irq_enable = 7;
  uint32_t watchdog_value = 0;
  int frames_expected = 0;
  int frames_checked = 0;
  bool dry = false;
  std::map<uint32_t, uint8_t> prefill;
};

void run(TopBench& b, const Scene& s, uint64_t max_cycles) {
  b.program();
  b.submit(s);
  if (b.wait_done(max_cycles)) b.check_all();
}

uint16_t random_half(Rng& rng) {
  static const float values[] = {0.0f, 0.25f, 0.5f, 0.75f, 1.0f, 0.125f, 0.875f, 2.0f};
  return half_bits(values[rng.range(0, 7)]);
}

// draw state with every field drawn at random, depth function given
void random_draw_state(Scene& s, Rng& rng, int depth_func) {
  const uint32_t cull = (uint32_t)rng.range(0, 2) | (rng.chance(0.5) ? 4u : 0u);
  uint32_t depth = (uint32_t)depth_func | (rng.chance(0.85) ? 8u : 0u) | (rng.chance(0.7) ? 16u : 0u);
  if (rng.chance(0.12)) depth |= 32u;  // shader discard
  if (rng.chance(0.06)) depth |= 64u;  // shader depth
  uint32_t stencil = 0;
  if (rng.chance(0.3)) {
    stencil = 1u | ((uint32_t)rng.range(0, 7) << 1) | ((uint32_t)rng.range(0, 255) << 4) |
              ((uint32_t)rng.range(0, 255) << 12) | ((uint32_t)rng.range(0, 255) << 20);
  }
  const uint32_t ops = (uint32_t)rng.range(0, 511);
  uint32_t blend = (rng.chance(0.8) ? 0xfu : (uint32_t)rng.range(0, 15)) << 23;
  if (rng.chance(0.4)) {
    blend |= 1u | ((uint32_t)rng.range(0, 4) << 1) | ((uint32_t)rng.range(0, 4) << 4) |
             ((uint32_t)rng.range(0, 14) << 7) | ((uint32_t)rng.range(0, 14) << 11) |
             ((uint32_t)rng.range(0, 14) << 15) | ((uint32_t)rng.range(0, 14) << 19);
  }
  const uint32_t rg = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
  const uint32_t ba = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
  s.set_state(0, {cull, depth, stencil, ops, blend, rg, ba});
}

void random_draw(Scene& s, Rng& rng, const TargetSetup& t, int n, double max_size) {
  const int topology = (int)rng.range(0, 2);
  std::vector<md::Beat> beats;
  if (topology == kTriList) {
    for (int i = 0; i < n; ++i) {
      md::Beat tri[3];
      random_triangle(rng, t.width, t.height, max_size, tri, 16.0);
      beats.insert(beats.end(), tri, tri + 3);
      if (rng.chance(0.03)) beats.push_back(restart_beat());
    }
  } else {
    // fans and strips around random centres
    int left = n;
    while (left > 0) {
      const int run_length = (int)std::min<int64_t>(left, rng.range(1, 24));
      const double cx = rng.uniform(0, t.width), cy = rng.uniform(0, t.height);
      const double r = rng.uniform(3, max_size);
      for (int i = 0; i < run_length + 2; ++i) {
        double px, py;
        if (topology == kTriFan) {
          const double a = 6.2831853 * i / (run_length + 2);
          px = i == 0 ? cx : cx + r * std::cos(a);
          py = i == 0 ? cy : cy + r * std::sin(a);
        } else {
          px = cx + r * 0.3 * (i / 2) - r;
          py = cy + ((i & 1) ? r * 0.4 : 0.0);
        }
        beats.push_back(clip_vertex(px, py, rng.uniform(0.05, 0.95), rng.uniform(0.6, 2.5), t.width, t.height));
      }
      left -= run_length;
      if (left > 0) beats.push_back(restart_beat());
    }
  }
  s.draw(topology, beats);
}

void begin_frame(Scene& s, const TargetSetup& t) { s.set_state(0, t.words()); }

// random scenes with every depth function, formats and target sizes
int test_random(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const int frames = (int)b.env.args.num("frames", 3);
  const int prims = (int)b.env.args.num("prims", 250);
  for (int f = 0; f < frames; ++f) {
    TargetSetup t = b.target_for(f, (int)rng.range(40, 300), (int)rng.range(30, 260), (int)rng.range(0, 2));
    t.depth_store = rng.chance(0.5);
    t.clear_rg = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
    t.clear_ba = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
    t.clear_depth = (uint32_t)rng.range(0, 0xffffff) | ((uint32_t)rng.range(0, 255) << 24);
    begin_frame(s, t);
    int made = 0, func = 0;
    while (made < prims) {
      random_draw_state(s, rng, func);
      func = (func + 1) % 8;
      const int n = (int)rng.range(1, 30);
      random_draw(s, rng, t, n, 80.0);
      made += n;
    }
    s.end_frame();
  }
  run(b, s, 8000000);
  return b.env.finish();
}

// frames whose primitives fill more than one pass
int test_multipass(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const int prims = (int)b.env.args.num("prims", b.build.pass_prims * 8 / 5 + 100);
  TargetSetup t = b.target_for(0, 192, 160, (int)b.env.args.num("format", 0));
  t.depth_store = true;
  begin_frame(s, t);
  int made = 0;
  while (made < prims) {
    random_draw_state(s, rng, (int)rng.range(0, 7));
    s.set_word(0, 0);
    const int n = (int)rng.range(5, 60);
    random_draw(s, rng, t, n, 40.0);
    made += n;
  }
  s.end_frame();
  TargetSetup t2 = b.target_for(1, 100, 70, 2);
  t2.depth_store = true;
  begin_frame(s, t2);
  s.set_state(0, {0u, 3u | 8u | 16u, 0u, 0u, kBlendOver});
  random_draw(s, rng, t2, 40, 30.0);
  s.end_frame();
  run(b, s, 20000000);
  if (b.model->frames().empty() || b.model->frames()[0].passes.size() < 2)
    b.env.error("test scene: the first frame does not span two passes");
  return b.env.finish();
}

// four triangles meeting at a tile corner, every sample inside their square
// covered exactly once
int test_tile_corner(TopBench& b) {
  Scene s;
  TargetSetup t = b.target_for(0, 128, 128, 0);
  begin_frame(s, t);
  // additive blending and no depth test, so a sample drawn twice shows
  s.set_state(1, {0u, 0u, 0u, kBlendAdd});
  const double c = 2.0 * b.build.tile_size, d = 27.0 + 3.0 / 256.0;
  auto v = [&](double x, double y) { return pixel_vertex(x, y, 0.5, t); };
  std::vector<md::Beat> list = {v(c, c), v(c - d, c - d), v(c + d, c - d), v(c, c), v(c + d, c - d), v(c + d, c + d),
                                v(c, c), v(c + d, c + d), v(c - d, c + d), v(c, c), v(c - d, c + d), v(c - d, c - d)};
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 2000000);
  if (b.env.stopped() || b.dry) return b.env.finish();

  // coverage of each sample over the four primitives, from the requests
  std::map<std::pair<int, int>, int> count;
  for (const ShaderRequest& q : b.shader->log) {
    for (int p = 0; p < 4; ++p) {
      for (int sm = 0; sm < b.build.samples; ++sm) {
        if (!((q.coverage >> (4 * p + sm)) & 1u)) continue;
        int dx, dy;
        md::sample_offset(b.build.samples, sm, &dx, &dy);
        const int px = (int)q.x + (p & 1), py = (int)q.y + (p >> 1);
        count[{256 * px + dx, 256 * py + dy}]++;
      }
    }
  }
  const int cx = (int)(c * 256), half = (int)(d * 256);
  int bad = 0;
  for (int py = (int)(c - d) - 1; py <= (int)(c + d) + 1; ++py) {
    for (int px = (int)(c - d) - 1; px <= (int)(c + d) + 1; ++px) {
      for (int sm = 0; sm < b.build.samples; ++sm) {
        int dx, dy;
        md::sample_offset(b.build.samples, sm, &dx, &dy);
        const int sx = 256 * px + dx, sy = 256 * py + dy;
        const bool inside = std::abs(sx - cx) < half && std::abs(sy - cx) < half;
        const int n = count.count({sx, sy}) ? count[{sx, sy}] : 0;
        if ((inside && n != 1) || n > 1) {
          if (bad++ < 8)
            b.env.error(strf("sample %d of pixel %d,%d covered %d times around the tile corner", sm, px, py, n));
        }
      }
    }
  }
  return b.env.finish();
}

// one triangle over all 4,096 tiles of a 2048x2048 target
int test_all_tiles(TopBench& b) {
  Scene s;
  TargetSetup t = b.target_for(0, 2048, 2048, 0);
  begin_frame(s, t);
  s.set_state(1, {1u | 8u | 16u});
  auto v = [&](double x, double y) { return pixel_vertex(x, y, 0.5, t); };
  s.draw(kTriList, {v(-4096, -4096), v(4095, 1000), v(1000, 4095)});
  s.end_frame();
  run(b, s, 40000000);
  return b.env.finish();
}

// PASS_PRIMS triangles in one tile: its coarse word and fine words all ones
int test_mask_all_ones(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  TargetSetup t = b.target_for(0, 96, 64, 0);
  begin_frame(s, t);
  random_draw_state(s, rng, 3);
  s.set_word(0, 0);
  std::vector<md::Beat> list;
  const double x0 = b.build.tile_size, y0 = 0.0, ts = b.build.tile_size;
  for (int i = 0; i < b.build.pass_prims; ++i) {
    if (i % 300 == 299) {
      s.draw(kTriList, list);
      list.clear();
      random_draw_state(s, rng, (int)rng.range(0, 7));
      s.set_word(0, 0);
    }
    const double cx = x0 + rng.uniform(1, ts - 1), cy = y0 + rng.uniform(1, ts - 1);
    const double r = rng.uniform(0.8, 6.0);
    list.push_back(pixel_vertex(cx, cy, rng.uniform(0.1, 0.9), t));
    list.push_back(pixel_vertex(std::min(x0 + ts - 0.01, cx + r), cy + 0.3, rng.uniform(0.1, 0.9), t));
    list.push_back(pixel_vertex(cx - 0.2, std::min(ts - 0.01, cy + r), rng.uniform(0.1, 0.9), t));
  }
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 20000000);
  if (!b.model->passes().empty() && (int)b.model->passes()[0].prims.size() != b.build.pass_prims)
    b.env.error(strf("test scene: the first pass holds %zu primitives", b.model->passes()[0].prims.size()));
  return b.env.finish();
}

// two quads at one position, answered in reverse order, blended
int test_reverse_return(TopBench& b) {
  Scene s;
  TargetSetup t = b.target_for(0, 64, 64, 0);
  begin_frame(s, t);
  // src alpha over, no depth test
  s.set_state(1, {0u, 0u, 0u, kBlendOver});
  std::vector<md::Beat> list;
  for (int i = 0; i < 4; ++i) {
    list.push_back(pixel_vertex(10, 10, 0.5, t));
    list.push_back(pixel_vertex(12, 10, 0.5, t));
    list.push_back(pixel_vertex(10, 12, 0.5, t));
  }
  s.draw(kTriList, list);
  s.end_frame();
  b.shader->latency_fn = [](const ShaderRequest& r) { return 256 - 60 * (int)(r.prim & 3); };
  run(b, s, 2000000);
  if (b.dry || b.env.stopped()) return b.env.finish();
  // the responses really went back in reverse
  if (b.shader->log.size() != 4) b.env.error(strf("%zu shader requests, expected 4", b.shader->log.size()));
  return b.env.finish();
}

// DR-03: two passes in which every ID is another triangle with another state
int test_id_reuse(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  TargetSetup t = b.target_for(0, 256, 192, 0);
  begin_frame(s, t);
  const int total = 2 * b.build.pass_prims;
  int made = 0;
  while (made < total) {
    random_draw_state(s, rng, (int)rng.range(1, 7));
    s.set_word(0, 0);
    const int n = std::min(total - made, (int)rng.range(4, 40));
    std::vector<md::Beat> list;
    for (int i = 0; i < n; ++i) {
      const double cx = rng.uniform(0, t.width), cy = rng.uniform(0, t.height), r = rng.uniform(2, 14);
      list.push_back(clip_vertex(cx - r, cy - r, rng.uniform(0.1, 0.9), rng.uniform(0.7, 2), t.width, t.height));
      list.push_back(clip_vertex(cx + r, cy - r * rng.uniform(0.5, 1.0), rng.uniform(0.1, 0.9), 1.0, t.width,
                                 t.height));
      list.push_back(clip_vertex(cx, cy + r, rng.uniform(0.1, 0.9), rng.uniform(0.7, 2), t.width, t.height));
    }
    s.draw(kTriList, list);
    made += n;
  }
  s.end_frame();
  run(b, s, 20000000);
  const auto& passes = b.model->passes();
  if (passes.size() != 2 || (int)passes[0].prims.size() != b.build.pass_prims ||
      (int)passes[1].prims.size() != b.build.pass_prims)
    b.env.error("test scene: the two passes are not full");
  return b.env.finish();
}

// DR-02: depth bounds while quads that will write depth are at the shader
int test_hiz_in_flight(TopBench& b) {
  Scene s;
  struct Case {
    uint32_t base_func;
    double base_z;
    uint32_t a_func;
    bool a_discard;
    double a_z;
    uint32_t b_func;
    double b_z;
  } cases[] = {
      {1, 0.3, 7, true, 0.9, 1, 0.6},   // late ALWAYS then LESS
      {1, 0.3, 7, false, 0.9, 1, 0.6},  // early ALWAYS then LESS
      {1, 0.6, 1, false, 0.3, 4, 0.45}, // LESS then GREATER
      {1, 0.6, 1, true, 0.3, 4, 0.45},  // late LESS then GREATER
  };
  int f = 0;
  for (const Case& c : cases) {
    TargetSetup t = b.target_for(f++, 96, 80, 0);
    begin_frame(s, t);
    auto rect = [&](double x0, double y0, double x1, double y1, double z) {
      return std::vector<md::Beat>{pixel_vertex(x0, y0, z, t), pixel_vertex(x1, y0, z, t), pixel_vertex(x0, y1, z, t),
                                   pixel_vertex(x1, y0, z, t), pixel_vertex(x1, y1, z, t), pixel_vertex(x0, y1, z, t)};
    };
    s.set_word(1, c.base_func | 8u | 16u);
    s.draw(kTriList, rect(0, 0, 96, 80, c.base_z));
    s.set_word(1, c.a_func | 8u | 16u | (c.a_discard ? 32u : 0u));
    s.draw(kTriList, rect(8, 8, 72, 64, c.a_z));
    s.set_word(1, c.b_func | 8u | 16u);
    s.draw(kTriList, rect(4, 4, 80, 72, c.b_z));
    s.end_frame();
  }
  run(b, s, 4000000);
  return b.env.finish();
}

// DR-05: targets that are not a multiple of the tile size, window exactly the surface
int test_odd_target(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const int width = (int)b.env.args.num("width", 1920);
  const int height = (int)b.env.args.num("height", 720);
  const int format = (int)b.env.args.num("format", 0);
  TargetSetup t = b.target_for(0, width, height, format);
  b.rt_win_base = t.color_base;
  b.rt_win_limit = t.color_base + (uint32_t)(height - 1) * t.pitch() + (uint32_t)(width * t.bytes());
  b.new_model();
  b.mem.fill_random(t.color_base, (size_t)t.pitch() * height + 4096, rng);
  Scene s;
  begin_frame(s, t);
  s.set_word(1, 1u | 8u | 16u);
  // triangles across the right and bottom edges, and one over the whole target
  auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };
  s.draw(kTriList, {v(-100, -100, 0.9), v(width + 300, -50, 0.9), v(-50, height + 300, 0.9)});
  std::vector<md::Beat> list;
  for (int i = 0; i < 150; ++i) {
    const double cx = rng.chance(0.5) ? width - rng.uniform(-20, 40) : rng.uniform(0, width);
    const double cy = rng.chance(0.5) ? height - rng.uniform(-20, 40) : rng.uniform(0, height);
    const double r = rng.uniform(2, 50);
    list.push_back(v(cx - r, cy - r, rng.uniform(0.1, 0.8)));
    list.push_back(v(cx + r, cy - 0.5 * r, rng.uniform(0.1, 0.8)));
    list.push_back(v(cx, cy + r, rng.uniform(0.1, 0.8)));
  }
  s.draw(kTriList, list);
  s.end_frame();
  run(b, s, 30000000);
  if (!b.dry && b.model->passes().size() != 1) b.env.error("test scene needs exactly one pass");
  return b.env.finish();
}

// reset alone in mid-traffic, first-cycle accesses, then a clean frame
int test_reset_mid(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  TargetSetup t = b.target_for(0, 200, 150, 0);
  begin_frame(s, t);
  for (int i = 0; i < 8; ++i) {
    random_draw_state(s, rng, (int)rng.range(0, 7));
    random_draw(s, rng, t, 40, 60.0);
  }
  s.end_frame();
  b.program();
  b.submit(s);
  b.env.ticks((uint64_t)rng.range(3000, 20000));
  b.env.info(strf("reset with %llu shader requests made, %zu beats waiting", (unsigned long long)b.shader->requests,
                  b.stream->pending()));

  Scene s2;
  TargetSetup t2 = b.target_for(1, 160, 120, 1);
  begin_frame(s2, t2);
  for (int i = 0; i < 4; ++i) {
    random_draw_state(s2, rng, (int)rng.range(0, 7));
    random_draw(s2, rng, t2, 30, 50.0);
  }
  s2.end_frame();

  b.env.assert_reset();
  b.stream->flush();
  b.shader->log.clear();
  first_access_after_reset(b.env, *b.stream, *b.regs, s2.beats[0], 6, 2);
  const uint32_t status = b.regs->read_now(reg::kStatus);
  if (status != reg::kStatusIdle) b.env.error(strf("STATUS after reset 0x%x, expected 0x2", status));
  if (b.regs->read_now(reg::kFrameCount) != 0) b.env.error("FRAME_COUNT not cleared by reset");

  b.new_model();
  b.ring_head = 0;
  b.program();
  b.submit(s2, 1);
  if (b.wait_done(8000000)) b.check_all();
  return b.env.finish();
}

// back-end rate on overlapping full-screen opaque layers, two unless given
int test_rate(TopBench& b) {
  const int width = (int)b.env.args.num("width", 512);
  const int height = (int)b.env.args.num("height", 512);
  const int format = (int)b.env.args.num("format", 0);
  const int layers = (int)b.env.args.num("layers", 2);
  Scene s;
  TargetSetup t = b.target_for(0, width, height, format);
  begin_frame(s, t);
  s.set_word(1, 1u | 8u | 16u);
  auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };
  for (int layer = 0; layer < layers; ++layer) {
    const double z = layers > 1 ? 0.7 - 0.4 * layer / (layers - 1) : 0.5;
    s.draw(kTriList, {v(0, 0, z), v(width, 0, z), v(0, height, z), v(width, 0, z), v(width, height, z),
                      v(0, height, z)});
  }
  s.end_frame();
  b.stream->p_valid = 1.0;
  b.shader->p_req_ready = 1.0;
  b.shader->p_rsp_valid = 1.0;
  run(b, s, 20000000);
  if (b.dry || b.env.stopped()) return b.env.finish();
  const uint64_t span = b.shader->last_request > b.shader->first_request
                            ? b.shader->last_request - b.shader->first_request
                            : 1;
  const double rate = (double)b.shader->covered_pixels / (double)span;
  const double peak = 4.0 * b.build.quads_per_clock;
  const double target = peak * 7.0 / 8.0;
  // one write beat carries 32 bytes of resolved pixels, each written once for every layer drawn over it
  const double bytes = format == 2 ? 8.0 : format == 1 ? 2.0 : 4.0;
  const double write_bound = 32.0 / bytes * layers * b.be_axi->cfg.p_wready;
  const bool has_target = !b.env.args.has("no_target");
  b.env.figure("backend_pixels", strf("%llu", (unsigned long long)b.shader->covered_pixels));
  b.env.figure("backend_cycles", strf("%llu (first to last shader request)", (unsigned long long)span));
  if (has_target)
    b.env.figure("backend_rate", strf("%.2f pixels per clock, format %d, %dx%d, %d layers (target %.1f of %.0f, write "
                                      "bound %.1f)",
                                      rate, format, width, height, layers, target, peak, write_bound));
  else
    b.env.figure("backend_rate", strf("%.2f pixels per clock, format %d, %dx%d, %d layers (write bound %.1f, no target)",
                                      rate, format, width, height, layers, write_bound));
  if (has_target && rate < target)
    b.env.error(strf("back-end rate %.2f pixels per clock, below the target of %.1f", rate, target));
  const AxiConfig& m = b.be_axi->cfg;
  b.env.figure("backend_memory",
               strf("write latency %d, awready %.2f, wready %.2f, bvalid %.2f, %d bursts outstanding at most",
                    m.write_latency, m.p_awready, m.p_wready, m.p_bvalid, m.max_outstanding));
  return b.env.finish();
}

// read bursts outstanding on a master and read beats refused, summed over the
// cycles it is armed
struct ReadTally {
  uint64_t cycles = 0, outstanding = 0, idle = 0, refused = 0;
  int peak = 0;
};

class ReadProbe : public Component {
 public:
  ReadProbe(Env& env, const AxiSlave& slave, Sig rvalid, Sig rready)
      : Component(env, "read probe"), slave_(slave), rvalid_(rvalid), rready_(rready) {}
  void sample() override {
    if (!armed) return;
    const int n = slave_.outstanding_reads();
    ++tally.cycles;
    tally.outstanding += (uint64_t)n;
    tally.peak = std::max(tally.peak, n);
    if (n == 0) ++tally.idle;
    if (rvalid_.get() && !rready_.get()) ++tally.refused;
  }
  bool armed = false;
  ReadTally tally;

 private:
  const AxiSlave& slave_;
  Sig rvalid_, rready_;
};

// back-end rate of a pass that loads its tiles. The first pass holds
// PASS_PRIMS small triangles, behind the layers but for one in front in
// every tile, so the second pass loads every tile and the front triangles
// show whether the loads came back. The layers go in the second pass, the
// last one unless +middle is given. With +middle the second pass also stores
// its samples for a third: hidden triangles drawn after the layers, each with
// a state record of its own, use up the pass's state indexes, and the third
// pass draws one more front triangle in every tile. The rate is taken over
// the second pass's shader requests.
int test_load_rate(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const int width = (int)b.env.args.num("width", 128);
  const int height = (int)b.env.args.num("height", 128);
  const int format = (int)b.env.args.num("format", 0);
  const int layers = (int)b.env.args.num("layers", 16);
  const bool middle = b.env.args.has("middle");
  const int state_indexes = 256;
  const int tile = b.build.tile_size;
  Scene s;
  TargetSetup t = b.target_for(0, width, height, format);
  t.depth_store = true;
  begin_frame(s, t);
  s.set_word(1, 1u | 8u | 16u);
  auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };

  // one small triangle in every tile at depth z
  auto front_triangles = [&](double z) {
    std::vector<md::Beat> list;
    for (int ty = 0; ty * tile < height; ++ty) {
      for (int tx = 0; tx * tile < width; ++tx) {
        const double cx = tx * tile + rng.uniform(0.3, 0.7) * std::min(tile, width - tx * tile);
        const double cy = ty * tile + rng.uniform(0.3, 0.7) * std::min(tile, height - ty * tile);
        list.push_back(v(cx - 2, cy - 2, z));
        list.push_back(v(cx + 2, cy - 1, z));
        list.push_back(v(cx, cy + 2, z));
      }
    }
    return list;
  };

  // first pass
  std::vector<md::Beat> list = front_triangles(0.05);
  for (int made = (int)list.size() / 3; made < b.build.pass_prims; ++made) {
    const double cx = rng.uniform(0, width), cy = rng.uniform(0, height), r = rng.uniform(1, 6);
    list.push_back(v(cx - r, cy - r, rng.uniform(0.75, 0.95)));
    list.push_back(v(cx + r, cy - 0.5 * r, rng.uniform(0.75, 0.95)));
    list.push_back(v(cx - 0.5 * r, cy + r, rng.uniform(0.75, 0.95)));
  }
  s.draw(kTriList, list);

  // second pass, nearer layers in turn
  for (int layer = 0; layer < layers; ++layer) {
    const double z = layers > 1 ? 0.7 - 0.4 * layer / (layers - 1) : 0.5;
    s.draw(kTriList, {v(0, 0, z), v(width, 0, z), v(0, height, z), v(width, 0, z), v(width, height, z),
                      v(0, height, z)});
  }

  // hidden triangles up to the last state index, then the third pass
  if (middle) {
    for (int i = 1; i < state_indexes; ++i) {
      s.set_word(5, (uint32_t)i);
      const double cx = rng.uniform(2, width - 2), cy = rng.uniform(2, height - 2);
      s.draw(kTriList, {v(cx - 1.5, cy - 1.5, 0.9), v(cx + 1.5, cy - 1, 0.9), v(cx, cy + 1.5, 0.9)});
    }
    s.set_word(5, 0);
    s.draw(kTriList, front_triangles(0.02));
  }
  s.end_frame();

  // requests of the second pass, and the back-end bus beats over their span
  bool seen_first = false;
  uint32_t first_pass = 0;
  int measured = -1;
  uint64_t first = 0, last = 0, pixels = 0, last_before = 0;
  uint64_t reads_at_first = 0, reads_at_last = 0, writes_at_first = 0, writes_at_last = 0;
  uint64_t bursts_at_first = 0, bursts_at_last = 0;
  ReadProbe probe(b.env, *b.be_axi, Sig(b.top->m_be_rvalid), Sig(b.top->m_be_rready));
  ReadTally reads;
  b.shader->on_request = [&](const ShaderRequest& q) {
    if (!seen_first) {
      seen_first = true;
      first_pass = q.pass;
      const std::vector<int>& passes = b.model->frames()[0].passes;
      measured = passes.size() > 1 ? b.model->passes()[passes[1]].number : 256;
    }
    if (q.pass != (uint32_t)measured) {
      if (first == 0) last_before = q.cycle;
      return;
    }
    if (first == 0) {
      first = q.cycle;
      reads_at_first = b.be_axi->read_beats;
      writes_at_first = b.be_axi->write_beats;
      bursts_at_first = b.be_axi->read_bursts;
      probe.armed = true;
    }
    last = q.cycle;
    reads_at_last = b.be_axi->read_beats;
    writes_at_last = b.be_axi->write_beats;
    bursts_at_last = b.be_axi->read_bursts;
    reads = probe.tally;
    for (int p = 0; p < 4; ++p) pixels += ((q.coverage >> (4 * p)) & 15u) ? 1 : 0;
  };
  b.stream->p_valid = 1.0;
  b.shader->p_req_ready = 1.0;
  b.shader->p_rsp_valid = 1.0;
  run(b, s, 20000000);
  if (b.dry || b.env.stopped()) return b.env.finish();
  const std::vector<int>& passes = b.model->frames()[0].passes;
  const size_t want_passes = middle ? 3 : 2;
  if (passes.size() != want_passes) {
    b.env.error(strf("test scene spans %zu passes, not %zu", passes.size(), want_passes));
    return b.env.finish();
  }
  if (middle && (int)b.model->passes()[passes[1]].state_records.size() != state_indexes)
    b.env.error(strf("test scene: the second pass holds %zu state records, not %d",
                     b.model->passes()[passes[1]].state_records.size(), state_indexes));
  if (first_pass != (uint32_t)b.model->passes()[passes[0]].number || first == 0) {
    b.env.error("no shader request of the second pass, or the first request not of the first pass");
    return b.env.finish();
  }

  // bounds of the memory model: the sample loads on the read channel, and on
  // the write channel the sample stores of a middle pass, or the resolved
  // pixels and the depth store of a last one
  const double span = last > first ? (double)(last - first) : 1.0;
  const double rate = (double)pixels / span;
  const double peak = 4.0 * b.build.quads_per_clock;
  const double target = peak * 7.0 / 8.0;
  const double bytes = format == 2 ? 8.0 : format == 1 ? 2.0 : 4.0;
  const double samples = b.build.samples;
  const double read_bound = 32.0 / (samples * (bytes + 4.0)) * layers * b.be_axi->cfg.p_rvalid;
  const double stored = middle ? samples * (bytes + 4.0) : bytes + samples * 4.0;
  const double write_bound = 32.0 / stored * layers * b.be_axi->cfg.p_wready;
  const char* kind = middle ? "middle pass of three, loading and storing its tiles" : "last pass of two, loading its tiles";
  b.env.figure("load_pass_pixels", strf("%llu", (unsigned long long)pixels));
  b.env.figure("load_pass_cycles", strf("%.0f (first to last shader request of the second pass)", span));
  b.env.figure("load_pass_gap", strf("%llu cycles from the last shader request of the first pass to the first of "
                                     "the second",
                                     (unsigned long long)(first - last_before)));
  b.env.figure("load_pass_rate",
               strf("%.2f pixels per clock, format %d, %dx%d, %d layers, %s (target %.1f of %.0f, the single-pass "
                    "figure, read bound %.1f, write bound %.1f)",
                    rate, format, width, height, layers, kind, target, peak, read_bound, write_bound));
  const uint64_t bursts = bursts_at_last - bursts_at_first;
  const double cycles = reads.cycles ? (double)reads.cycles : 1.0;
  b.env.figure("load_pass_bus",
               strf("%.2f read and %.2f write beats per clock over the span, read bursts of %.1f beats with %.1f "
                    "outstanding on average and %d at most at read latency %d, none outstanding in %.0f%% of the "
                    "cycles, read data refused in %.0f%%",
                    (double)(reads_at_last - reads_at_first) / span, (double)(writes_at_last - writes_at_first) / span,
                    bursts ? (double)(reads_at_last - reads_at_first) / (double)bursts : 0.0,
                    (double)reads.outstanding / cycles, reads.peak, b.be_axi->cfg.read_latency,
                    100.0 * (double)reads.idle / cycles, 100.0 * (double)reads.refused / cycles));
  if (rate < target)
    b.env.error(strf("back-end rate %.2f pixels per clock in a %s pass, below the target of %.1f", rate,
                     middle ? "middle" : "loading", target));
  return b.env.finish();
}

// waits for the abort to finish after a fault at cycle start, checks the
// fault record (its pass, and FAULT_STATUS exactly, when given), then
// restarts with a small frame, which starts from the reset state in pass 0
// and is compared with the model
void fault_and_restart(TopBench& b, uint64_t start, uint32_t code, const std::vector<uint32_t>& addrs,
                       const std::vector<std::pair<int, int>>& exempt_pixels = {}, uint32_t prim = 0xffff,
                       int pass = -1, int fault_status = -1) {
  Rng& rng = b.env.scene_rng;
  if (!b.env.run_until([&] { return b.top->irq != 0; }, 2000, "fault interrupt within 2,000 cycles of the fault"))
    return;
  b.env.figure("abort_cycles", strf("%llu", (unsigned long long)(b.env.cycle - start)));
  const uint32_t status = b.regs->read_now(reg::kStatus);
  if ((status & (reg::kStatusFault | reg::kStatusIdle)) != (reg::kStatusFault | reg::kStatusIdle) ||
      (status & reg::kStatusBusy))
    b.env.error(strf("STATUS 0x%x after the abort, expected fault and idle", status));
  const uint32_t irq_status = b.regs->read_now(reg::kIrqStatus);
  if (!(irq_status & reg::kIrqFault)) b.env.error(strf("IRQ_STATUS 0x%x after the abort, fault not set", irq_status));
  const uint32_t fs = b.regs->read_now(reg::kFaultStatus);
  const uint32_t code_word = b.regs->read_now(reg::kFaultCode);
  const uint32_t got_code = code_word & 0xff, got_pass = (code_word >> 8) & 0xff;
  const uint32_t got_addr = b.regs->read_now(reg::kFaultAddr);
  const bool addr_ok = addrs.empty() || std::find(addrs.begin(), addrs.end(), got_addr) != addrs.end();
  const uint32_t got_prim = b.regs->read_now(reg::kFaultPrim);
  const uint32_t got_context = b.regs->read_now(reg::kFaultContext);
  if ((fs & 0xf) < 1 || got_code != code || !addr_ok || got_prim != prim)
    b.env.error(strf("fault record: status 0x%x code %u prim 0x%x addr 0x%08x; expected code %u prim 0x%x addr 0x%08x",
                     fs, got_code, got_prim, got_addr, code, prim, addrs.empty() ? 0u : addrs[0]));
  if (fault_status >= 0 && fs != (uint32_t)fault_status)
    b.env.error(strf("FAULT_STATUS 0x%x after the abort, expected 0x%x", fs, fault_status));
  if (pass >= 0 && got_pass != (uint32_t)pass)
    b.env.error(strf("fault record names pass %u, expected pass %d", got_pass, pass));
  if (got_context != 0x70) b.env.error(strf("fault record context 0x%x, expected CONTEXT 0x70", got_context));
  if (b.be_axi->outstanding_reads() || b.be_axi->outstanding_writes() || b.fe_axi->outstanding_reads() ||
      b.fe_axi->outstanding_writes())
    b.env.error("memory traffic outstanding with the block idle after the abort");

  // render-target tiles are complete or untouched
  for (const auto& f : b.model->frames()) {
    const md::Surface& c = f.color;
    if (!c.valid) continue;
    const int bytes = f.rt.pixel_bytes(), ts = b.build.tile_size;
    int half = 0, complete = 0;
    for (int ty = 0; ty * ts < c.rows; ++ty) {
      for (int tx = 0; tx * ts * bytes < (int)c.row_bytes; ++tx) {
        bool all_model = true, all_old = true;
        for (int y = ty * ts; y < std::min(c.rows, (ty + 1) * ts); ++y) {
          for (int x = tx * ts * bytes; x < std::min((int)c.row_bytes, (tx + 1) * ts * bytes); ++x) {
            const uint32_t addr = c.base + (uint32_t)y * c.pitch + (uint32_t)x;
            const uint8_t got = b.mem.read8(addr);
            if (got != *c.at(y, (uint32_t)x)) all_model = false;
            if (got != b.prefill[addr]) all_old = false;
          }
        }
        bool exempt = false;
        for (const auto& p : exempt_pixels) exempt |= p.first / ts == tx && p.second / ts == ty;
        if (all_model && !all_old) ++complete;
        if (!all_model && !all_old && !exempt && half++ < 4)
          b.env.error(strf("frame %d tile %d,%d of the render target half-written by the abort", f.index, tx, ty));
      }
    }
    b.env.info(strf("frame %d: %d render-target tiles stored before the abort", f.index, complete));
  }

  // software stops and drains its source, clears the fault and restarts
  // the source delivers what it holds and clip discards it
  b.env.run_until([&] { return b.stream->pending() == 0; }, 200000, "stream drain during the fault");
  while ((b.regs->read_now(reg::kFaultStatus) & 0xf) != 0 && !b.env.stopped()) b.regs->write_now(reg::kFaultPop, 0);
  const uint32_t frames_before = b.regs->read_now(reg::kFrameCount);
  b.env.info(strf("%llu stream beats taken when the fault is cleared, STATUS 0x%x",
                  (unsigned long long)b.stream->accepted(), b.regs->read_now(reg::kStatus)));
  b.regs->write_now(reg::kControl, 2);
  b.regs->write_now(reg::kIrqStatus, 7);
  b.env.ticks(20);
  const uint32_t cleared = b.regs->read_now(reg::kStatus);
  if (cleared != reg::kStatusIdle)
    b.env.error(strf("STATUS 0x%x after the fault clear with the source drained, expected idle only", cleared));
  if (b.top->irq) b.env.error(strf("irq still high after IRQ_STATUS was cleared, IRQ_STATUS 0x%x",
                                   b.regs->read_now(reg::kIrqStatus)));
  b.be_axi->error_rules.clear();
  b.fe_axi->error_rules.clear();
  b.shader->mislabel_count = 0;
  b.shader->lose_count = 0;
  b.shader->log.clear();
  uint32_t counts[8];
  for (int i = 0; i < 8; ++i) counts[i] = b.regs->read_now(reg::kCntPrims + 4 * i);
  Scene s;
  TargetSetup t = b.target_for(5, 120, 90, 0);
  begin_frame(s, t);
  s.set_state(0, {0u, 7u | 8u | 16u, 0u, 0u, 0xfu << 23, 0u, 0u});
  random_draw(s, rng, t, 30, 40.0);
  s.end_frame();
  b.ring_head = (uint32_t)rng.range(0, 1000) * 4;
  b.new_model();
  b.irq_enable = 7;
  b.watchdog_value = 0;
  b.env.info(strf("restart scene: %zu dwords, %zu beats", s.dwords.size(), s.beats.size()));
  b.program();
  b.submit(s);
  b.frames_expected = (int)frames_before + (int)b.model->frame_count();
  const uint64_t begin = b.env.cycle;
  if (!b.wait_done(2000000)) return;
  b.env.info(strf("restarted frame done in %llu cycles", (unsigned long long)(b.env.cycle - begin)));
  for (const auto& f : b.model->frames()) {
    b.check_surface(f.color, f.rt.pixel_bytes(), "restart colour", f.index);
    b.check_surface(f.depth, 4, "restart depth store", f.index);
  }
  b.check_requests();
  const md::Counters& c = b.model->counters();
  const uint32_t prims = b.regs->read_now(reg::kCntPrims) - counts[0];
  const uint32_t passes = b.regs->read_now(reg::kCntPasses) - counts[7];
  if (prims != c.prims || passes != c.passes)
    b.env.error(strf("restart: CNT_PRIMS grew by %u and CNT_PASSES by %u, the model counts %u and %u", prims, passes,
                     c.prims, c.passes));
  const uint32_t frames = b.regs->read_now(reg::kFrameCount);
  if (frames != frames_before + b.model->frame_count())
    b.env.error(strf("FRAME_COUNT %u after the restart, expected %u", frames, frames_before + b.model->frame_count()));
  if (b.regs->read_now(reg::kFaultStatus) != 0) b.env.error("a fault was logged after the restart");
}

void save_prefill(TopBench& b) {
  for (const auto& f : b.model->frames()) {
    const md::Surface& c = f.color;
    if (!c.valid) continue;
    for (int y = 0; y < c.rows; ++y)
      for (uint32_t x = 0; x < c.row_bytes; ++x) {
        const uint32_t addr = c.base + (uint32_t)y * c.pitch + x;
        b.prefill[addr] = b.mem.read8(addr);
      }
  }
}

// a bus error on a fine-word read of the rendering pass while the next pass
// bins, or in the last pass of a frame while its tiles are stored; with
// +region=records on a setup-record read, whose record names the primitive.
// The error is the only fault, so exactly one record is held
int test_fault_fine_read(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const bool last = b.env.args.str("where", "first") == "last";
  const bool records = b.env.args.str("region", "fine") == "records";
  Scene s;
  TargetSetup t = b.target_for(0, 256, 192, 0);
  b.mem.fill_random(t.color_base, (size_t)t.pitch() * t.height, rng);
  begin_frame(s, t);
  const int prims = last ? 300 : b.build.pass_prims + b.build.pass_prims / 2;
  int made = 0;
  while (made < prims) {
    random_draw_state(s, rng, (int)rng.range(0, 7));
    s.set_word(0, 0);
    const int n = (int)rng.range(5, 40);
    random_draw(s, rng, t, n, 12.0);
    made += n;
  }
  s.end_frame();
  AxiErrorRule rule;
  rule.requester = 0;
  rule.writes = false;
  rule.lo = kPassBase0 + (records ? 0 : b.build.fine_offset());
  rule.hi = kPassBase0 + (records ? b.build.state_offset() : b.build.region_bytes());
  rule.resp = (uint32_t)b.env.args.num("resp", 2);
  rule.skip = (int)rng.range(last ? 20 : 2, last ? 40 : 30);
  b.be_axi->error_rules.push_back(rule);

  // answered front-end writes to pass buffer 1: the first, and the records
  uint64_t buffer1_first = 0, buffer1_records = 0;
  const uint64_t buffer1_lo = kPassBase1, buffer1_hi = kPassBase1 + b.build.region_bytes();
  const uint64_t records_hi = kPassBase1 + b.build.state_offset();
  b.fe_axi->on_write = [&](const AxiWriteEvent& w) {
    if (w.addr < buffer1_lo || w.addr >= buffer1_hi) return;
    if (buffer1_first == 0) buffer1_first = w.cycle;
    if (w.addr < records_hi && w.strb) ++buffer1_records;
  };
  b.irq_enable = reg::kIrqFault;
  b.program();
  b.submit(s);
  save_prefill(b);
  b.env.info(strf("scene: %zu dwords, %zu beats", s.dwords.size(), s.beats.size()));
  if (!b.env.run_until([&] { return !b.be_axi->error_events.empty(); }, 8000000, "the injected fine-read error"))
    return b.env.finish();
  const AxiErrorEvent ev = b.be_axi->error_events.front();
  b.fe_axi->on_write = nullptr;
  if (b.top->irq) b.env.error("irq high before the injected error was taken");
  b.env.info(strf("error on the read of 0x%08llx (id %u) at cycle %llu, %d passes binned so far",
                  (unsigned long long)ev.addr, ev.id, (unsigned long long)ev.cycle,
                  (int)b.regs->read_now(reg::kCntPasses)));

  // the next pass has begun binning and has records still to write
  const auto& passes = b.model->passes();
  if (!last && !records) {
    const uint64_t beats_of_records = passes.size() > 1 ? 2 * passes[1].prims.size() : 0;
    b.env.info(strf("pass 1: first front-end write answered at cycle %llu, %llu of its %llu record beats answered "
                    "before the error",
                    (unsigned long long)buffer1_first, (unsigned long long)buffer1_records,
                    (unsigned long long)beats_of_records));
    if (buffer1_first == 0 || buffer1_records >= beats_of_records)
      b.env.error("test scene: the error did not come while the next pass was binning");
  }
  fault_and_restart(b, ev.cycle, 8, {(uint32_t)ev.addr}, {}, records ? (uint32_t)(ev.addr - kPassBase0) / 64 : 0xffffu,
                    passes.empty() ? 0 : passes[0].number, 1);
  return b.env.finish();
}

// a shader response with a tag that is not outstanding
int test_fault_shader_tag(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  TargetSetup t = b.target_for(0, 160, 128, 0);
  b.mem.fill_random(t.color_base, (size_t)t.pitch() * t.height, rng);
  begin_frame(s, t);
  for (int i = 0; i < 10; ++i) {
    random_draw_state(s, rng, (int)rng.range(0, 7));
    random_draw(s, rng, t, 30, 40.0);
  }
  s.end_frame();
  b.shader->mislabel_skip = (int)rng.range(20, 400);
  b.shader->mislabel_count = 1;
  b.irq_enable = reg::kIrqFault;
  b.program();
  b.submit(s);
  save_prefill(b);
  if (!b.env.run_until([&] { return !b.shader->mislabel_events.empty(); }, 8000000, "the mislabelled response"))
    return b.env.finish();
  const auto ev = b.shader->mislabel_events.front();
  b.env.info(strf("response with tag %u, not outstanding, at cycle %llu", ev.second, (unsigned long long)ev.first));
  fault_and_restart(b, ev.first, 9, {ev.second});
  return b.env.finish();
}

// a shader response that never comes: the watchdog ends the frame and the
// tag stays out of use
int test_fault_lost_response(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  TargetSetup t = b.target_for(0, 160, 128, 0);
  begin_frame(s, t);
  for (int i = 0; i < 10; ++i) {
    random_draw_state(s, rng, (int)rng.range(0, 7));
    random_draw(s, rng, t, 30, 40.0);
  }
  s.end_frame();
  b.shader->lose_skip = (int)rng.range(20, 400);
  b.shader->lose_count = 1;
  b.irq_enable = reg::kIrqFault;
  b.watchdog_value = 4000;
  b.program();
  b.submit(s);
  save_prefill(b);
  if (!b.env.run_until([&] { return !b.shader->lost_tags.empty(); }, 8000000, "the lost response")) return b.env.finish();
  b.env.info(strf("tag %u will never be answered", b.shader->lost_tags.front()));
  b.env.watchdog_cycles = 400000;
  // the fault comes from the watchdog (code 10) after WATCHDOG cycles without progress
  if (!b.env.run_until([&] { return b.top->irq != 0; }, 400000, "watchdog fault")) return b.env.finish();
  std::vector<std::pair<int, int>> exempt;
  for (const ShaderRequest& q : b.shader->log) {
    if (q.tag == b.shader->lost_tags.front()) exempt.push_back({(int)q.x, (int)q.y});
  }
  // the watchdog record first, and code 11 once for the abort with the tag
  // of the first quad retired without a response
  b.env.ticks(3000);
  const uint32_t held = b.regs->read_now(reg::kFaultStatus) & 0xf;
  std::vector<std::pair<uint32_t, uint32_t>> records;
  for (uint32_t i = 0; i + 1 < held; ++i) {
    records.push_back({b.regs->read_now(reg::kFaultCode) & 0xff, b.regs->read_now(reg::kFaultAddr)});
    b.regs->write_now(reg::kFaultPop, 0);
  }
  std::string seen;
  for (const auto& r : records) seen += strf(" (%u, 0x%x)", r.first, r.second);
  const bool first_ok = !records.empty() && records[0].first == 10;
  int time_limit = 0;
  for (const auto& r : records) time_limit += r.first == 11 ? 1 : 0;
  if (!first_ok || time_limit > 1)
    b.env.error(strf("fault records (code, addr):%s; expected the watchdog first and at most one code 11 before the "
                     "last record",
                     seen.c_str()));
  // the last record left for the common checks: code 11 unless it came earlier
  fault_and_restart(b, b.env.cycle, time_limit ? 10 : 11, time_limit ? std::vector<uint32_t>{} : std::vector<uint32_t>{b.shader->lost_tags.front()}, exempt);
  return b.env.finish();
}

std::vector<md::Beat> rect_beats(const TargetSetup& t, double x0, double y0, double x1, double y1, double z) {
  return {pixel_vertex(x0, y0, z, t), pixel_vertex(x1, y0, z, t), pixel_vertex(x0, y1, z, t),
          pixel_vertex(x1, y0, z, t), pixel_vertex(x1, y1, z, t), pixel_vertex(x0, y1, z, t)};
}

uint32_t stencil_word(uint32_t func, uint32_t ref, uint32_t read_mask, uint32_t write_mask) {
  return 1u | (func << 1) | (ref << 4) | (read_mask << 12) | (write_mask << 20);
}

uint32_t stencil_ops(uint32_t fail, uint32_t depth_fail, uint32_t pass) { return fail | (depth_fail << 3) | (pass << 6); }

// stencil updates of samples hidden behind a nearer occluder: a stencil
// function that never passes in frame 0, depth-fail INCR_SAT under LESS in
// frame 1, then a probe that colours only the samples holding the expected
// stencil value
int test_stencil_behind(TopBench& b) {
  const uint32_t kLess = 1, kEqual = 2, kNever = 0, kAlways = 7;
  const uint32_t kKeep = 0, kZero = 1, kReplace = 2, kIncrSat = 3;
  Scene s;
  for (int variant = 0; variant < 2; ++variant) {
    TargetSetup t = b.target_for(variant, 64, 64, variant == 0 ? 0 : 2);
    t.depth_store = true;
    t.clear_depth = 0x00ffffffu | (0x10u << 24);
    begin_frame(s, t);
    auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };

    // occluder with slanted edges, so edge pixels are partly covered
    s.set_state(1, {kLess | 8u | 16u, 0u, 0u});
    s.draw(kTriList, {v(6.3, 5.1, 0.2), v(59.2, 9.7, 0.2), v(21.4, 60.6, 0.2)});

    // behind it, over the left part of the target in frame 0 and all of it in frame 1
    if (variant == 0) {
      s.set_state(1, {kLess | 8u | 16u, stencil_word(kNever, 0x40, 0xff, 0xff), stencil_ops(kIncrSat, kZero, kReplace)});
      s.draw(kTriList, rect_beats(t, 0, 0, 40, 64, 0.8));
    } else {
      s.set_state(1, {kLess | 8u | 16u, stencil_word(kAlways, 0x40, 0xff, 0xff), stencil_ops(kZero, kIncrSat, kReplace)});
      s.draw(kTriList, rect_beats(t, 0, 0, 64, 64, 0.8));
      s.draw(kTriList, rect_beats(t, 2, 3, 62, 61, 0.8));
    }

    // probe in front without depth test or stencil write
    const uint32_t hidden = variant == 0 ? 0x11u : 0x12u;
    s.set_state(1, {0u, stencil_word(kEqual, hidden, 0xff, 0x00), stencil_ops(kKeep, kKeep, kKeep)});
    s.draw(kTriList, rect_beats(t, 0, 0, 64, 64, 0.1));
    s.end_frame();
  }
  run(b, s, 2000000);
  if (b.dry || b.env.stopped()) return b.env.finish();

  // the scene really leaves the hidden samples with an updated stencil
  for (const auto& f : b.model->frames()) {
    int updated = 0;
    for (uint32_t d : f.depth_samples) updated += (d >> 24) > 0x10u ? 1 : 0;
    if (updated == 0) b.env.error(strf("test scene: no stencil update in frame %d", f.index));
  }
  return b.env.finish();
}

// a shader-depth draw whose plane lies behind the occluder, with the
// shader's per-pixel depth nearer for part of the pixels
int test_shader_depth(TopBench& b) {
  const uint32_t kLess = 1;
  Scene s;
  for (int variant = 0; variant < 2; ++variant) {
    TargetSetup t = b.target_for(variant, 64, 64, variant == 0 ? 0 : 2);
    t.depth_store = true;
    begin_frame(s, t);
    s.set_state(1, {kLess | 8u | 16u});
    s.draw(kTriList, rect_beats(t, 8, 8, 56, 56, 0.5));
    // frame 1 adds shader discard to shader depth
    s.set_state(1, {kLess | 8u | 16u | 64u | (variant == 1 ? 32u : 0u)});
    auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };
    s.draw(kTriList, {v(1.5, 2.25, 0.8), v(63.0, 4.5, 0.85), v(30.75, 63.0, 0.9)});
    s.end_frame();
  }
  run(b, s, 2000000);
  if (b.dry || b.env.stopped()) return b.env.finish();

  // samples inside the occluder that the shader's depth brought forward
  for (const auto& f : b.model->frames()) {
    const int width = f.rt.width(), samples = b.build.samples;
    std::map<uint32_t, int> histogram;
    for (int y = 12; y < 40; ++y)
      for (int x = 12; x < 40; ++x)
        for (int sm = 0; sm < samples; ++sm) histogram[f.depth_samples[((size_t)y * width + x) * samples + sm]]++;
    int occluder = 0;
    uint32_t mode = 0;
    for (const auto& kv : histogram)
      if (kv.second > occluder) {
        occluder = kv.second;
        mode = kv.first;
      }
    int nearer = 0;
    for (const auto& kv : histogram) nearer += (kv.first & 0xffffffu) < (mode & 0xffffffu) ? kv.second : 0;
    b.env.info(strf("frame %d: %d samples inside the occluder brought forward by shader depth", f.index, nearer));
    if (nearer == 0) b.env.error(strf("test scene: no shader-depth sample in front of the occluder in frame %d", f.index));
  }
  return b.env.finish();
}

// two-pass RGBA16F frame for the back-end bus-error tests
Scene two_pass_scene(TopBench& b, TargetSetup& t) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  t = b.target_for(0, 128, 64, 2);
  t.depth_store = true;
  b.mem.fill_random(t.color_base, (size_t)t.pitch() * t.height, rng);
  begin_frame(s, t);
  const int prims = b.build.pass_prims + b.build.pass_prims / 2;
  int made = 0;
  while (made < prims) {
    random_draw_state(s, rng, (int)rng.range(0, 7));
    s.set_word(0, 0);
    const int n = (int)rng.range(5, 40);
    random_draw(s, rng, t, n, 12.0);
    made += n;
  }
  s.end_frame();
  for (AxiSlave* a : {b.fe_axi, b.be_axi}) a->cfg.p_wready = 0.75;
  return s;
}

// the abort must end with the fault interrupt within 2,000 cycles of the
// error response
bool wait_abort(TopBench& b, uint64_t error_cycle) {
  const uint64_t spent = b.env.cycle - error_cycle;
  const uint64_t budget = spent < 2000 ? 2000 - spent : 1;
  return b.env.run_until([&] { return b.top->irq != 0; }, budget,
                         "fault interrupt within 2,000 cycles of the error response");
}

// DECERR on a scratch colour load of the last pass
int test_fault_load_last(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  TargetSetup t;
  Scene s = two_pass_scene(b, t);
  const uint32_t scratch_pitch = (uint32_t)((t.width + 15) / 16 * 16 * b.build.samples * t.bytes());
  AxiErrorRule rule;
  rule.requester = 1;
  rule.writes = false;
  rule.lo = t.scratch_color_base;
  rule.hi = t.scratch_color_base + (uint64_t)scratch_pitch * t.height;
  rule.resp = 3;
  rule.skip = (int)b.env.args.num("skip", rng.range(200, 450));
  b.be_axi->error_rules.push_back(rule);
  b.irq_enable = reg::kIrqFault;
  b.program();
  b.submit(s);
  if (b.model->passes().size() != 2) b.env.error(strf("test scene: %zu passes, expected 2", b.model->passes().size()));
  save_prefill(b);
  if (!b.env.run_until([&] { return !b.be_axi->error_events.empty(); }, 8000000, "the injected scratch-load error"))
    return b.env.finish();
  const AxiErrorEvent ev = b.be_axi->error_events.front();
  b.env.info(strf("DECERR on the scratch colour read of 0x%08llx (id %u) at cycle %llu, skip %d",
                  (unsigned long long)ev.addr, ev.id, (unsigned long long)ev.cycle, rule.skip));
  if (!wait_abort(b, ev.cycle)) return b.env.finish();
  fault_and_restart(b, ev.cycle, 8, {(uint32_t)ev.addr});
  return b.env.finish();
}

// DECERR on the first scratch store of the first pass; the last pass never
// runs, so neither the colour nor the depth store surface is written
int test_fault_store_scratch(TopBench& b) {
  TargetSetup t;
  Scene s = two_pass_scene(b, t);
  const uint32_t scratch_depth_pitch = (uint32_t)((t.width + 15) / 16 * 16 * b.build.samples * 4);
  AxiErrorRule rule;
  rule.requester = 1;
  rule.reads = false;
  rule.lo = t.scratch_color_base;
  rule.hi = t.scratch_depth_base + (uint64_t)scratch_depth_pitch * t.height;
  rule.resp = 3;
  rule.skip = 0;
  b.be_axi->error_rules.push_back(rule);
  auto target_writes = std::make_shared<uint64_t>(0);
  const uint64_t color_lo = t.color_base, color_hi = color_lo + (uint64_t)t.pitch() * t.height;
  const uint64_t depth_lo = t.depth_base, depth_hi = depth_lo + (uint64_t)scratch_depth_pitch * t.height;
  b.be_axi->on_write = [=](const AxiWriteEvent& w) {
    if ((w.addr >= color_lo && w.addr < color_hi) || (w.addr >= depth_lo && w.addr < depth_hi)) ++*target_writes;
  };
  b.irq_enable = reg::kIrqFault;
  b.program();
  b.submit(s);
  if (b.model->passes().size() != 2) b.env.error(strf("test scene: %zu passes, expected 2", b.model->passes().size()));
  save_prefill(b);
  if (!b.env.run_until([&] { return !b.be_axi->error_events.empty(); }, 8000000, "the injected scratch-store error"))
    return b.env.finish();
  const AxiErrorEvent ev = b.be_axi->error_events.front();
  b.env.info(strf("DECERR on the scratch store of 0x%08llx (id %u) at cycle %llu, %u passes binned",
                  (unsigned long long)ev.addr, ev.id, (unsigned long long)ev.cycle,
                  b.regs->read_now(reg::kCntPasses)));
  if (!ev.write) b.env.error("the injected error was not on a write");
  if (!wait_abort(b, ev.cycle)) return b.env.finish();
  if (*target_writes)
    b.env.error(strf("%llu writes to the colour or depth store surface of a frame aborted in its first pass",
                     (unsigned long long)*target_writes));
  b.be_axi->on_write = nullptr;
  if (b.regs->read_now(reg::kFrameCount) != 0) b.env.error("FRAME_COUNT advanced by a frame aborted in its first pass");
  fault_and_restart(b, ev.cycle, 8, {(uint32_t)ev.addr});
  return b.env.finish();
}

// blend words of the bottom-edge layers: alpha over, additive, and a random
// equation with random factors and write mask
uint32_t layer_blend(Rng& rng) {
  switch (rng.range(0, 2)) {
    case 0:
      return kBlendOver;
    case 1:
      return kBlendAdd;
    default:
      return ((uint32_t)rng.range(1, 15) << 23) | 1u | ((uint32_t)rng.range(0, 4) << 1) |
             ((uint32_t)rng.range(0, 4) << 4) | ((uint32_t)rng.range(0, 14) << 7) | ((uint32_t)rng.range(0, 14) << 11) |
             ((uint32_t)rng.range(0, 14) << 15) | ((uint32_t)rng.range(0, 14) << 19);
  }
}

// small triangles whose boxes reach the last two pixel rows or the last
// block column
void edge_triangles(Scene& s, Rng& rng, const TargetSetup& t, int count) {
  std::vector<md::Beat> list;
  for (int i = 0; i < count; ++i) {
    const bool right = rng.chance(0.3);
    const double cx = right ? t.width - rng.uniform(0.5, (double)(t.width % 8 + 2)) : rng.uniform(0.5, t.width - 0.5);
    const double cy = right ? rng.uniform(0.5, t.height - 0.5) : t.height - rng.uniform(0.25, 3.0);
    const double size = rng.uniform(0.8, 3.5);
    for (int k = 0; k < 3; ++k)
      list.push_back(
          pixel_vertex(cx + rng.uniform(-size, size), cy + rng.uniform(-size, size), rng.uniform(0.05, 0.95), t));
  }
  s.draw(kTriList, list);
}

// targets whose last row of 8x8 blocks is one quad row high and whose last
// block column is partial, under layers of opaque and blended geometry across
// the bottom edge. The first frame spans two passes, so its scratch surfaces
// hold every sample of the first pass, and the depth store holds every
// sample of the last pass of each frame.
int test_bottom_edge(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  struct Size {
    int width, height, format;
  };
  // 34 rows also leave a last tile row two pixels high
  const Size sizes[] = {{117, 90, 0}, {45, 34, 2}, {203, 66, 1}};
  const int layers = (int)b.env.args.num("layers", 10);
  Scene s;
  for (int f = 0; f < 3; ++f) {
    TargetSetup t = b.target_for(f, sizes[f].width, sizes[f].height, sizes[f].format);
    t.depth_store = true;
    t.clear_rg = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
    t.clear_ba = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
    t.clear_depth = (uint32_t)rng.range(0x400000, 0xffffff) | ((uint32_t)rng.range(0, 255) << 24);
    begin_frame(s, t);
    const double w = t.width, h = t.height;

    if (f == 0) {
      // more than a pass, as a few of them miss the target or have no area
      for (int made = 0; made < b.build.pass_prims + 300;) {
        if (rng.chance(0.3)) {
          const uint32_t blend = rng.chance(0.5) ? layer_blend(rng) : 0xfu << 23;
          s.set_state(1, {(uint32_t)rng.range(1, 7) | 8u | 16u, 0u, 0u, blend});
        }
        const int n = (int)rng.range(20, 120);
        edge_triangles(s, rng, t, n);
        made += n;
      }
    }

    for (int layer = 0; layer < layers; ++layer) {
      if (layer % 4 == 3) {
        random_draw_state(s, rng, (int)rng.range(0, 7));
        s.set_word(0, 0);
      } else if (layer % 2 == 0) {
        s.set_state(1, {(rng.chance(0.5) ? 1u : 3u) | 8u | 16u, 0u, 0u, 0xfu << 23});
      } else {
        s.set_state(1, {(rng.chance(0.7) ? 3u | 8u : 0u), 0u, 0u, layer_blend(rng)});
      }
      const double z = rng.uniform(0.1, 0.9);
      const double x0 = rng.uniform(-6.0, 0.4 * w), x1 = rng.uniform(0.6 * w, w + 6.0);
      const double y0 = h - rng.uniform(0.3, 12.0), y1 = h + rng.uniform(-0.4, 5.0);
      std::vector<md::Beat> list = rect_beats(t, x0, y0, x1, y1, z);
      // slanted edges through the last quad row and the last block column
      for (int i = 0; i < 6; ++i) {
        const double cx = rng.chance(0.3) ? w - rng.uniform(-2.0, 6.0) : rng.uniform(0.0, w);
        list.push_back(pixel_vertex(cx - rng.uniform(2.0, 20.0), h - rng.uniform(0.0, 2.5), rng.uniform(0.1, 0.9), t));
        list.push_back(pixel_vertex(cx + rng.uniform(2.0, 20.0), h - rng.uniform(-1.0, 2.5), rng.uniform(0.1, 0.9), t));
        list.push_back(pixel_vertex(cx + rng.uniform(-8.0, 8.0), h - rng.uniform(1.5, 10.0), z, t));
        if (rng.chance(0.5)) std::swap(list[list.size() - 1], list[list.size() - 2]);
      }
      s.draw(kTriList, list);
    }
    s.end_frame();
  }
  run(b, s, 20000000);
  if (!b.dry && (b.model->frames().empty() || b.model->frames()[0].passes.size() != 2))
    b.env.error("test scene: the first frame does not span two passes");
  return b.env.finish();
}

// store write beats of the back-end master per frame, and the answer cycle of
// every shader request, seen at the ports
class StoreProbe : public Component {
 public:
  StoreProbe(Env& env, Vchd_top* top, int frames)
      : Component(env, "store probe"), top_(top), beats(frames), answers() {}

  void sample() override {
    aw_fire_ = top_->m_be_awvalid && top_->m_be_awready;
    w_fire_ = top_->m_be_wvalid && top_->m_be_wready;
    aw_addr_ = top_->m_be_awaddr;
    aw_len_ = (int)top_->m_be_awlen + 1;
    rsp_fire_ = top_->shrsp_valid & top_->shrsp_ready;
    rsp_tag_ = Sig(top_->shrsp_tag).bits(0, 18);
  }

  void commit() override {
    if (aw_fire_) bursts_.push_back({frame_of(aw_addr_), aw_len_});
    if (w_fire_) early_.push_back(env_.cycle);

    // write data follows the address order of its one ID
    while (!bursts_.empty() && !early_.empty()) {
      const int frame = bursts_.front().first;
      if (frame >= 0 && frame < (int)beats.size()) beats[frame].push_back(early_.front());
      early_.pop_front();
      if (--bursts_.front().second == 0) bursts_.pop_front();
    }

    for (int lane = 0; lane < 2; ++lane) {
      if (!((rsp_fire_ >> lane) & 1u)) continue;
      auto it = requests.find((uint32_t)((rsp_tag_ >> (9 * lane)) & 511u));
      if (it == requests.end()) continue;
      answers.push_back({it->second, env_.cycle});
      requests.erase(it);
    }
  }

  static int frame_of(uint64_t addr) {
    if (addr < kSurfaceBase) return -1;
    return (int)((addr - kSurfaceBase) / kFrameStride);
  }

  std::map<uint32_t, ShaderRequest> requests;  // by tag, until answered
  std::vector<std::vector<uint64_t>> beats;    // write beat cycles per frame
  std::vector<std::pair<ShaderRequest, uint64_t>> answers;

 private:
  Vchd_top* top_;
  bool aw_fire_ = false, w_fire_ = false;
  uint64_t aw_addr_ = 0;
  int aw_len_ = 0;
  uint32_t rsp_fire_ = 0;
  uint64_t rsp_tag_ = 0;
  std::deque<std::pair<int, int>> bursts_;
  std::deque<uint64_t> early_;
};

// tiles of a target in walk order: 4x2-tile blocks row by row, the tiles of
// a block row by row
std::vector<std::pair<int, int>> walk_tiles(int width, int height, int tile) {
  const int tiles_x = (width + tile - 1) / tile, tiles_y = (height + tile - 1) / tile;
  std::vector<std::pair<int, int>> order;
  for (int by = 0; by * 2 < tiles_y; ++by)
    for (int bx = 0; bx * 4 < tiles_x; ++bx)
      for (int ty = by * 2; ty < std::min(tiles_y, by * 2 + 2); ++ty)
        for (int tx = bx * 4; tx < std::min(tiles_x, bx * 4 + 4); ++tx) order.push_back({tx, ty});
  return order;
}

// pairs of frames back to back: a frame with depth store whose height is 30
// modulo 32, then a color-only RGBA16F frame whose first tile holds one small
// triangle. The quads of the depth frame's last tile are answered late, or
// the write channel is slow, so that the color frame's first tile is answered
// while the depth frame's last tile still has rows to store. Store beats
// beyond what the store buffer and the resolve pipeline hold show that, as
// does an answer lead with +answer_lead
int test_reserve_depth(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  struct Size {
    int width, height, format;
  };
  const Size depth_sizes[] = {{128, 62, 2}, {96, 94, 0}, {160, 30, 1}, {64, 62, 2}};
  const Size color_sizes[] = {{128, 64, 2}, {96, 96, 2}, {64, 64, 2}, {160, 32, 2}};
  const int pairs = (int)b.env.args.num("pairs", 4);
  const int late = (int)b.env.args.num("late", 256);
  const int early = (int)b.env.args.num("early", 64);
  const int late_step = (int)b.env.args.num("late_step", 32);
  const int layers = (int)b.env.args.num("layers", 1);
  const bool need_lead = b.env.args.has("answer_lead");
  const int tile = b.build.tile_size;
  const uint64_t store_buffer_beats = 128, resolve_beats = 12;
  Scene s;
  for (int k = 0; k < pairs; ++k) {
    const Size& d = depth_sizes[k % 4];
    TargetSetup t = b.target_for(2 * k, d.width, d.height, d.format);
    t.depth_store = true;
    t.clear_depth = (uint32_t)rng.range(0xe00000, 0xffffff) | ((uint32_t)rng.range(0, 255) << 24);
    begin_frame(s, t);
    s.set_state(1, {1u | 8u | 16u, 0u, 0u, 0xfu << 23});
    for (int layer = 0; layer < layers; ++layer)
      s.draw(kTriList, rect_beats(t, 0, 0, t.width, t.height, 0.8 - 0.5 * layer / layers));
    for (int i = 0; i < 4; ++i) {
      random_draw_state(s, rng, (int)rng.range(0, 7));
      s.set_word(0, 0);
      random_draw(s, rng, t, 12, 24.0);
    }
    s.set_state(1, {3u | 8u, 0u, 0u, kBlendOver});
    s.draw(kTriList, rect_beats(t, 0, t.height - rng.uniform(4.0, 12.0), t.width, t.height, 0.3));
    s.end_frame();

    // color only, with one small triangle in the first tile
    const Size& c = color_sizes[k % 4];
    TargetSetup u = b.target_for(2 * k + 1, c.width, c.height, c.format);
    begin_frame(s, u);
    s.set_state(1, {1u | 8u | 16u, 0u, 0u, 0xfu << 23});
    const double cx = rng.uniform(4.0, tile - 4.0), cy = rng.uniform(4.0, tile - 4.0);
    s.draw(kTriList, {pixel_vertex(cx - 3, cy - 2, 0.5, u), pixel_vertex(cx + 3, cy - 1, 0.5, u),
                      pixel_vertex(cx, cy + 3, 0.5, u)});
    std::vector<md::Beat> list;
    for (int i = 0; i < 24; ++i) {
      const double x = rng.uniform(tile, u.width), y = rng.uniform(0, u.height), r = rng.uniform(2, 16);
      list.push_back(pixel_vertex(x - r, y - r, rng.uniform(0.1, 0.9), u));
      list.push_back(pixel_vertex(x + r, y - 0.5 * r, rng.uniform(0.1, 0.9), u));
      list.push_back(pixel_vertex(x - 0.5 * r, y + r, rng.uniform(0.1, 0.9), u));
    }
    s.draw(kTriList, list);
    s.set_state(1, {0u, 0u, 0u, kBlendOver});
    s.draw(kTriList, rect_beats(u, tile, 0, u.width, u.height, 0.2));
    s.end_frame();
  }

  // roles of the passes, known once the model has run the scene
  StoreProbe probe(b.env, b.top, 2 * pairs);
  std::map<uint32_t, int> frame_of_pass;
  auto learn_passes = [&] {
    if (!frame_of_pass.empty()) return;
    for (const auto& f : b.model->frames())
      for (int p : f.passes) frame_of_pass[b.model->passes()[p].number & 0xffu] = f.index;
  };
  auto last_tile = [&](int frame) {
    const Size& d = depth_sizes[(frame / 2) % 4];
    return walk_tiles(d.width, d.height, tile).back();
  };
  b.shader->on_request = [&](const ShaderRequest& q) { probe.requests[q.tag] = q; };
  b.shader->latency_fn = [&](const ShaderRequest& q) -> int {
    learn_passes();
    auto it = frame_of_pass.find(q.pass);
    if (it == frame_of_pass.end()) return (int)b.env.rng.range(64, 256);
    const int frame = it->second;
    if (frame % 2) return early;
    const std::pair<int, int> last = last_tile(frame);
    if ((int)q.x / tile == last.first && (int)q.y / tile == last.second)
      return std::max(64, late - late_step * (frame / 2));
    return (int)b.env.rng.range(64, 256);
  };
  if (b.env.args.has("wready")) b.be_axi->cfg.p_wready = b.env.args.real("wready", 0.7);
  if (b.env.args.has("write_latency")) b.be_axi->cfg.write_latency = (int)b.env.args.num("write_latency", 100);
  run(b, s, 20000000);
  if (b.dry || b.env.stopped()) return b.env.finish();
  learn_passes();

  const auto& frames = b.model->frames();
  for (int f = 0; f < (int)frames.size(); ++f) {
    if (frames[f].passes.size() != 1) b.env.error(strf("test scene: frame %d spans %zu passes", f, frames[f].passes.size()));
  }
  int reached = 0;
  for (int k = 0; k < pairs; ++k) {
    const int depth = 2 * k, color = 2 * k + 1;
    const std::pair<int, int> last = last_tile(depth);
    uint64_t depth_last_answer = 0, color_first_tile = 0;
    for (const auto& a : probe.answers) {
      auto it = frame_of_pass.find(a.first.pass);
      if (it == frame_of_pass.end()) continue;
      const int tx = (int)a.first.x / tile, ty = (int)a.first.y / tile;
      if (it->second == depth && tx == last.first && ty == last.second)
        depth_last_answer = std::max(depth_last_answer, a.second);
      if (it->second == color && tx == 0 && ty == 0) color_first_tile = std::max(color_first_tile, a.second);
    }
    const std::vector<uint64_t>& depth_beats = probe.beats[depth];
    const std::vector<uint64_t>& color_beats = probe.beats[color];
    if (depth_last_answer == 0 || color_first_tile == 0 || depth_beats.empty() || color_beats.empty()) {
      b.env.error(strf("test scene: pair %d has no answer in the depth frame's last tile or the color frame's first "
                       "tile, or a frame without stores",
                       k));
      continue;
    }
    uint64_t after = 0;
    for (uint64_t c : depth_beats) after += c > color_first_tile ? 1 : 0;
    const long long lead = (long long)depth_last_answer - (long long)color_first_tile;
    const long long gap = (long long)color_beats.front() - (long long)depth_beats.back();
    const bool overlap = need_lead ? lead > 0 : after > store_buffer_beats + resolve_beats;
    reached += overlap ? 1 : 0;
    const Size& d = depth_sizes[k % 4];
    const Size& c = color_sizes[k % 4];
    b.env.figure(strf("reserve_pair_%d", k),
                 strf("%dx%d format %d with depth store, then %dx%d RGBA16F: first tile of the color frame answered "
                      "at cycle %llu, last tile (%d,%d) of the depth frame at %llu (lead %lld), %llu of the depth "
                      "frame's %zu store beats written after the first, color stores %lld cycles after the last "
                      "depth-frame beat",
                      d.width, d.height, d.format, c.width, c.height, (unsigned long long)color_first_tile,
                      last.first, last.second, (unsigned long long)depth_last_answer, lead, (unsigned long long)after,
                      depth_beats.size(), gap));
    if (gap <= 0)
      b.env.error(strf("pair %d: a store beat of the color frame at cycle %llu before the last of the depth frame at "
                       "%llu",
                       k, (unsigned long long)color_beats.front(), (unsigned long long)depth_beats.back()));
    if (!overlap && need_lead)
      b.env.error(strf("test scene: in pair %d the color frame's first tile was not answered before the depth "
                       "frame's last tile",
                       k));
    if (!overlap && !need_lead)
      b.env.error(strf("test scene: in pair %d no more than %llu depth-frame store beats followed the color frame's "
                       "first tile, so the last tile may have been in the store buffer",
                       k, (unsigned long long)(store_buffer_beats + resolve_beats)));
  }
  const AxiConfig& m = b.be_axi->cfg;
  b.env.figure("reserve_overlap",
               strf("%d of %d pairs by %s, %d opaque layers in the depth frame, write latency %d, wready %.2f, "
                    "shader latency %d falling by %d a pair in the depth frame's last tile and %d in the color frame",
                    reached, pairs, need_lead ? "answer lead" : "store beats after", layers, m.write_latency,
                    m.p_wready, late, late_step, early));
  return b.env.finish();
}

// clear values and clear flags of the two tile buffer sets on a one-tile
// target, whose tile takes the sets in turn. Each frame has a clear color of
// its own. A partial frame draws over part of block (1,1), 48 blended layers
// of it at a few quad positions, and its quads are answered late, and the
// one-pass frame after it draws one small triangle in
// block (0,0) and is answered early, so its tile is prepared in the other set
// before the partial frame's block (1,1) is copied. A loading frame draws
// over the whole target in its first pass and ends the pass with hidden
// triangles that use up its state indexes, so its second pass loads the tile
// into the set that the frame two tiles before it cleared, and draws only in
// block (0,0).
int test_clear_sets(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const int size = b.build.tile_size;
  const int slow = (int)b.env.args.num("slow", 256);
  const int fast = (int)b.env.args.num("fast", 64);
  const int state_indexes = 256;
  enum Kind { kPartial, kSmall, kLoading };
  const std::vector<Kind> plan = {kPartial, kSmall, kLoading, kPartial, kLoading, kPartial, kSmall};
  Scene s;
  for (int f = 0; f < (int)plan.size(); ++f) {
    TargetSetup t = b.target_for(f, size, size, (int)b.env.args.num("format", f % 3));
    t.depth_store = f % 2 == 0;
    t.clear_rg = (uint32_t)half_bits(0.125f * (float)(f + 1)) | ((uint32_t)half_bits(1.0f - 0.125f * (float)f) << 16);
    t.clear_ba = (uint32_t)half_bits(0.0625f * (float)(f + 2)) | ((uint32_t)half_bits(0.5f + 0.0625f * (float)f) << 16);
    begin_frame(s, t);
    auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };
    switch (plan[f]) {
      case kPartial: {
        // triangles that the depth test never passes make the frame slow to bin, so the pass before it is
        // released and the next frame can bin while this one renders
        s.set_state(1, {8u, 0u, 0u, 0xfu << 23});
        std::vector<md::Beat> hidden;
        for (int i = 0; i < 400; ++i) {
          const double x = rng.uniform(2, size - 2), y = rng.uniform(2, size - 2);
          for (const md::Beat& corner : {v(x - 1.5, y - 1.5, 0.9), v(x + 1.5, y - 1, 0.9), v(x, y + 1.5, 0.9)})
            hidden.push_back(corner);
        }
        s.draw(kTriList, hidden);
        s.set_state(1, {1u | 8u | 16u, 0u, 0u, 0xfu << 23});
        s.draw(kTriList, {v(9.3, 8.6, 0.5), v(15.2, 13.7, 0.5), v(8.4, 15.9, 0.5)});
        s.set_state(1, {0u, 0u, 0u, kBlendOver});
        for (int i = 0; i < 48; ++i) {
          const double x = rng.uniform(8.5, 12.0), y = rng.uniform(8.5, 12.0), r = rng.uniform(1.5, 3.5);
          s.draw(kTriList, {v(x, y, 0.4), v(x + r, y + 0.5 * r, 0.4), v(x + 0.3 * r, y + r, 0.4)});
        }
        break;
      }
      case kSmall:
        s.set_state(1, {1u | 8u | 16u, 0u, 0u, 0xfu << 23});
        s.draw(kTriList, {v(1.2, 1.6, 0.5), v(6.7, 2.3, 0.5), v(2.1, 6.8, 0.5)});
        break;
      case kLoading:
        s.set_state(1, {1u | 8u | 16u, 0u, 0u, 0xfu << 23});
        s.draw(kTriList, rect_beats(t, 0, 0, size, size, 0.5));
        for (int i = 1; i < state_indexes; ++i) {
          s.set_word(5, (uint32_t)i);
          const double x = rng.uniform(2, size - 2), y = rng.uniform(2, size - 2);
          s.draw(kTriList, {v(x - 1.5, y - 1.5, 0.9), v(x + 1.5, y - 1, 0.9), v(x, y + 1.5, 0.9)});
        }
        s.set_state(4, {kBlendOver, 0u});
        s.draw(kTriList, {v(0.6, 0.7, 0.3), v(7.4, 1.3, 0.3), v(1.2, 7.6, 0.3)});
        break;
    }
    s.end_frame();
  }

  // frame and pass within the frame of every pass number, once the model has run
  std::map<uint32_t, std::pair<int, int>> role;
  auto learn = [&] {
    if (!role.empty()) return;
    for (const auto& fr : b.model->frames())
      for (size_t k = 0; k < fr.passes.size(); ++k)
        role[b.model->passes()[fr.passes[k]].number & 0xffu] = {fr.index, (int)k};
  };
  std::vector<uint64_t> first_request(plan.size(), 0), last_answer(plan.size(), 0);
  b.shader->latency_fn = [&](const ShaderRequest& q) -> int {
    learn();
    auto it = role.find(q.pass);
    if (it == role.end()) return (int)b.env.rng.range(64, 256);
    const int f = it->second.first;
    int latency = (int)b.env.rng.range(64, 256);
    if (plan[f] == kPartial || (plan[f] == kLoading && it->second.second == 1))
      latency = (int)b.env.rng.range(std::max(64, slow - 16), slow);
    else if (plan[f] == kSmall)
      latency = fast;
    if (!first_request[f]) first_request[f] = b.env.cycle;
    last_answer[f] = std::max(last_answer[f], b.env.cycle + (uint64_t)latency);
    return latency;
  };
  run(b, s, 4000000);
  if (b.dry || b.env.stopped()) return b.env.finish();

  // the scene as planned: one tile, and two passes in every loading frame
  const auto& frames = b.model->frames();
  if (frames.size() != plan.size()) {
    b.env.error(strf("test scene: %zu frames, not %zu", frames.size(), plan.size()));
    return b.env.finish();
  }
  int tile = 0;
  for (int f = 0; f < (int)plan.size(); ++f) {
    const size_t want = plan[f] == kLoading ? 2 : 1;
    if (frames[f].passes.size() != want)
      b.env.error(strf("test scene: frame %d spans %zu passes, not %zu", f, frames[f].passes.size(), want));
    if (plan[f] == kLoading)
      b.env.info(strf("frame %d loads its tile (tile %d, set %d) after frame %d cleared that set with another color",
                      f, tile + 1, (tile + 1) % 2, f - (plan[f - 1] == kLoading ? 2 : 1)));
    tile += (int)frames[f].passes.size();
  }

  // a frame's tile prepared in the other set before the frame before it had
  // its last answer, and so before its last block was copied
  for (int f = 1; f < (int)plan.size(); ++f) {
    if (plan[f] != kSmall || plan[f - 1] != kPartial) continue;
    const long long lead = (long long)last_answer[f - 1] - (long long)first_request[f];
    b.env.figure(strf("clear_pair_%d", f),
                 strf("first request of frame %d at cycle %llu, last answer of frame %d due at %llu (lead %lld)", f,
                      (unsigned long long)first_request[f], f - 1, (unsigned long long)last_answer[f - 1], lead));
    if (lead <= 0)
      b.env.error(strf("test scene: frame %d had no request before the last answer of frame %d", f, f - 1));
  }
  return b.env.finish();
}

// the last quad to retire in every 8x8 block is a late one, answered at the
// end of the shader's range while the quads before it are answered early, so
// each block's copy waits on a quad that order has retired and zs has still
// to test. Every frame has several tiles per set, so copies are pending
// throughout. Frame 0 ends with an RGBA8 rectangle under shader discard,
// frame 1 with one small RGBA16F triangle per block under shader depth,
// frame 2 with a blended RGB565 rectangle under both, and frame 3 repeats
// frame 0 in the first of two passes, whose hidden triangles follow the late
// draw and become late themselves.
int test_late_last(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const int width = (int)b.env.args.num("width", 96), height = (int)b.env.args.num("height", 64);
  const int slow = (int)b.env.args.num("slow", 256);
  const uint32_t kLess = 1, kDiscard = 32, kShaderDepth = 64;
  Scene s;
  for (int f = 0; f < 4; ++f) {
    const int format = f == 1 ? 2 : f == 2 ? 1 : 0;
    TargetSetup t = b.target_for(f, width, height, format);
    t.depth_store = true;
    t.clear_rg = (uint32_t)random_half(rng) | ((uint32_t)random_half(rng) << 16);
    begin_frame(s, t);
    auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };
    s.set_state(1, {kLess | 8u | 16u, 0u, 0u, 0xfu << 23});
    s.draw(kTriList, rect_beats(t, 0, 0, width, height, 0.6));
    random_draw(s, rng, t, 24, 20.0);
    s.set_state(0, {0u});
    if (f == 1) {
      s.set_state(1, {kLess | 8u | 16u | kShaderDepth, 0u, 0u, 0xfu << 23});
      std::vector<md::Beat> list;
      for (int by = 0; by * 8 < height; ++by) {
        for (int bx = 0; bx * 8 < width; ++bx) {
          const double x = bx * 8 + rng.uniform(1.0, 4.0), y = by * 8 + rng.uniform(1.0, 4.0);
          list.push_back(v(x, y, 0.3));
          list.push_back(v(x + 3.2, y + 0.7, 0.3));
          list.push_back(v(x + 0.6, y + 3.1, 0.3));
        }
      }
      s.draw(kTriList, list);
    } else if (f == 2) {
      s.set_state(1, {kLess | 8u | 16u | kDiscard | kShaderDepth, 0u, 0u, kBlendOver});
      s.draw(kTriList, rect_beats(t, 0, 0, width, height, 0.3));
    } else {
      s.set_state(1, {kLess | 8u | 16u | kDiscard, 0u, 0u, 0xfu << 23});
      s.draw(kTriList, rect_beats(t, 0, 0, width, height, 0.3));
    }
    if (f == 3) {
      for (int i = 1; i < 256; ++i) {
        s.set_word(5, (uint32_t)i);
        const double x = rng.uniform(2, width - 2), y = rng.uniform(2, height - 2);
        s.draw(kTriList, {v(x - 1.5, y - 1.5, 0.9), v(x + 1.5, y - 1, 0.9), v(x, y + 1.5, 0.9)});
      }
      s.set_state(4, {0xfu << 23, 0u});
      random_draw(s, rng, t, 12, 16.0);
    }
    s.end_frame();
  }

  // late quads answered at the end of the range, the others early
  std::set<std::pair<uint32_t, uint32_t>> late;
  auto learn = [&] {
    if (!late.empty()) return;
    for (const auto& fr : b.model->frames())
      for (const auto& r : fr.requests)
        if (r.late || r.may_be_untested) late.insert({r.pass & 0xffu, r.prim});
  };
  std::map<std::tuple<uint32_t, uint32_t, uint32_t>, std::pair<uint64_t, bool>> last_in_block;
  b.shader->latency_fn = [&](const ShaderRequest& q) -> int {
    learn();
    const bool is_late = late.count({q.pass, q.prim}) != 0;
    const int latency = is_late ? (int)b.env.rng.range(slow - 24, slow) : (int)b.env.rng.range(64, 96);
    auto& last = last_in_block[std::make_tuple(q.pass, q.x / 8, q.y / 8)];
    const uint64_t due = b.env.cycle + (uint64_t)latency;
    if (due >= last.first) last = {due, is_late};
    return latency;
  };
  run(b, s, 4000000);
  if (b.dry || b.env.stopped()) return b.env.finish();

  const auto& frames = b.model->frames();
  if (frames.size() != 4 || frames[3].passes.size() != 2) {
    b.env.error("test scene: not four frames, or the last not of two passes");
    return b.env.finish();
  }
  std::map<uint32_t, std::pair<int, int>> per_pass;
  for (const auto& kv : last_in_block) {
    auto& c = per_pass[std::get<0>(kv.first)];
    ++c.first;
    c.second += kv.second.second ? 1 : 0;
  }
  for (const auto& fr : frames) {
    const uint32_t number = (uint32_t)b.model->passes()[fr.passes[0]].number & 0xffu;
    const std::pair<int, int> c = per_pass[number];
    b.env.figure(strf("late_last_frame_%d", fr.index),
                 strf("%d of %d blocks of the first pass have a late quad due last", c.second, c.first));
    if (c.second * 4 < c.first * 3)
      b.env.error(strf("test scene: in frame %d a late quad is due last in only %d of %d blocks", fr.index, c.second,
                       c.first));
  }
  return b.env.finish();
}

// draws with blending off and a partial write mask over edge pixels whose
// samples hold two colors: for every write mask from 1 to 14, opaque
// triangles with slanted edges, then a rectangle over the whole target with
// blending off and that mask, in RGBA8, RGBA16F and RGB565 frames
int test_write_masks(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const int size = (int)b.env.args.num("size", 64);
  const int formats[] = {0, 2, 1};
  Scene s;
  for (int f = 0; f < 3; ++f) {
    TargetSetup t = b.target_for(f, size, size, formats[f]);
    begin_frame(s, t);
    for (uint32_t mask = 1; mask < 15; ++mask) {
      s.set_state(1, {0u, 0u, 0u, 0xfu << 23});
      std::vector<md::Beat> list;
      for (int i = 0; i < 8; ++i) {
        md::Beat tri[3];
        random_triangle(rng, size, size, 40.0, tri, 0.0);
        list.insert(list.end(), tri, tri + 3);
      }
      s.draw(kTriList, list);
      s.set_word(4, mask << 23);
      s.draw(kTriList, rect_beats(t, 0, 0, size, size, 0.5));
    }
    s.end_frame();
  }
  run(b, s, 4000000);
  if (b.dry || b.env.stopped()) return b.env.finish();

  // pixels left with samples of two colors, in R alone after the last mask
  if (b.build.samples > 1) {
    for (const auto& fr : b.model->frames()) {
      int mixed = 0;
      for (size_t p = 0; p + 4 <= fr.color_samples.size(); p += 4)
        mixed += fr.color_samples[p] != fr.color_samples[p + 1] || fr.color_samples[p] != fr.color_samples[p + 2] ||
                         fr.color_samples[p] != fr.color_samples[p + 3]
                     ? 1
                     : 0;
      b.env.figure(strf("mixed_pixels_frame_%d", fr.index), strf("%d", mixed));
      if (mixed == 0) b.env.error(strf("test scene: no pixel of frame %d ends with samples of two colors", fr.index));
    }
  }
  return b.env.finish();
}

// depth word fields and depth functions
const uint32_t kDepthTest = 8, kDepthWrite = 16, kShaderDiscard = 32, kShaderDepthOut = 64;
enum : uint32_t { kCmpNever, kCmpLess, kCmpEqual, kCmpLequal, kCmpGreater, kCmpNotEqual, kCmpGequal, kCmpAlways };

struct Corners {
  double x[3], y[3];
};

enum Site { kSiteQuad, kSiteBlock, kSitePair };

// a small triangle of a site, placed from the origin (ox, oy) of a tile: inside
// quad (2,2), inside block (0,0), or across the edge of blocks (0,1) and (1,1)
// over their facing quad columns
Corners site_triangle(Rng& rng, int site, double ox, double oy) {
  Corners c;
  auto set = [&](int i, double x, double y) {
    c.x[i] = ox + x;
    c.y[i] = oy + y;
  };
  switch (site) {
    case kSiteQuad:
      set(0, 4.0 + rng.uniform(0.0, 0.3), 4.0 + rng.uniform(0.0, 0.3));
      set(1, 6.0 - rng.uniform(0.0, 0.3), 4.0 + rng.uniform(0.0, 0.6));
      set(2, 4.0 + rng.uniform(0.0, 0.6), 6.0 - rng.uniform(0.0, 0.3));
      break;
    case kSiteBlock:
      if (rng.chance(0.5)) {
        set(0, rng.uniform(0.0, 1.0), rng.uniform(0.0, 1.0));
        set(1, rng.uniform(7.0, 8.0), rng.uniform(0.0, 2.0));
        set(2, rng.uniform(0.0, 2.0), rng.uniform(7.0, 8.0));
      } else {
        set(0, 8.0 - rng.uniform(0.0, 1.0), 8.0 - rng.uniform(0.0, 1.0));
        set(1, rng.uniform(0.0, 1.0), 8.0 - rng.uniform(0.0, 2.0));
        set(2, 8.0 - rng.uniform(0.0, 2.0), rng.uniform(0.0, 1.0));
      }
      break;
    default:
      set(0, rng.uniform(4.0, 6.0), 8.0 + rng.uniform(0.0, 1.0));
      set(1, rng.uniform(10.0, 12.0), 8.0 + rng.uniform(0.0, 2.0));
      set(2, 8.0 + rng.uniform(-1.0, 1.0), 8.0 + rng.uniform(5.0, 7.5));
  }
  return c;
}

// the two triangles of an axis-aligned rectangle
std::vector<Corners> rect_corners(double x0, double y0, double x1, double y1) {
  return {{{x0, x1, x0}, {y0, y0, y1}}, {{x1, x1, x0}, {y0, y1, y1}}};
}

// draws of a one-pass frame of the hierarchical-reject scenes, each with its
// own depth word. Primitive IDs follow the triangles, as none is culled, and
// the scene lists the IDs it needs visible.
struct HizFrame {
  Scene* scene = nullptr;
  TargetSetup target;
  int prims = 0;
  int draws = 0;
  std::vector<int> needed;

  void draw(uint32_t depth_word, const std::vector<Corners>& corners, double z, bool visible) {
    scene->set_word(1, depth_word);
    std::vector<md::Beat> list;
    for (const Corners& c : corners) {
      if (visible) needed.push_back(prims);
      ++prims;
      for (int i = 0; i < 3; ++i) list.push_back(pixel_vertex(c.x[i], c.y[i], z, target));
    }
    scene->draw(kTriList, list);
    ++draws;
  }
};

// coverage of every primitive in the model's requests, by pass number and ID
std::map<std::pair<uint32_t, uint32_t>, int> model_coverage(TopBench& b) {
  std::map<std::pair<uint32_t, uint32_t>, int> covered;
  for (const auto& f : b.model->frames())
    for (const auto& r : f.requests) covered[{r.pass & 0xffu, r.prim}] += __builtin_popcount(r.coverage);
  return covered;
}

// every frame one pass, and every primitive the scene needs visible covers a
// sample in the model
void check_hiz_frames(TopBench& b, const std::vector<HizFrame>& frames) {
  const auto& model_frames = b.model->frames();
  if (model_frames.size() != frames.size()) {
    b.env.error(strf("test scene: %zu frames, not %zu", model_frames.size(), frames.size()));
    return;
  }
  const auto covered = model_coverage(b);
  for (size_t f = 0; f < frames.size(); ++f) {
    if (model_frames[f].passes.size() != 1) {
      b.env.error(strf("test scene: frame %zu spans %zu passes", f, model_frames[f].passes.size()));
      continue;
    }
    const md::Pass& pass = b.model->passes()[model_frames[f].passes[0]];
    if ((int)pass.prims.size() != frames[f].prims)
      b.env.error(strf("test scene: frame %zu holds %zu primitives, not %d", f, pass.prims.size(), frames[f].prims));
    int hidden = 0;
    for (int id : frames[f].needed) {
      auto it = covered.find({(uint32_t)pass.number & 0xffu, (uint32_t)id});
      if (it != covered.end() && it->second > 0) continue;
      if (hidden++ < 4) b.env.error(strf("test scene: primitive %d of frame %zu is hidden in the model", id, f));
    }
    b.env.figure(strf("hiz_frame_%zu", f), strf("%d draws, %d primitives, %zu needed visible", frames[f].draws,
                                                frames[f].prims, frames[f].needed.size()));
  }
}

// depth steps over one site of both tiles of a two-tile target, so that the
// tiles take the two tile buffer sets. Frame 0 clears depth to 0 and its
// writers (GREATER, GEQUAL) climb a level each step. Each is followed at once
// by a checker (LESS or LEQUAL between or at the levels, or EQUAL at the new
// one) that passes only against the new level, so it is visible only if the
// writer's widening has reached the bounds. Frame 1 clears to 0xffffff and
// mirrors it with LESS and LEQUAL writers and GREATER, GEQUAL and EQUAL
// checkers. Each frame opens with a writer and a NOTEQUAL draw at the clear
// depth, which the clear bounds alone would reject. A share of the writers
// use shader discard and are tested late.
int test_hiz_steps(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const std::string site_name = b.env.args.str("site", "block");
  const int site = site_name == "quad" ? kSiteQuad : site_name == "pair" ? kSitePair : kSiteBlock;
  const int steps = (int)b.env.args.num("steps", 100);
  const double late_share = b.env.args.real("late", 0.25);
  const int tile = b.build.tile_size;
  Scene s;
  std::vector<HizFrame> frames;
  for (int f = 0; f < 2; ++f) {
    const bool up = f == 0;
    HizFrame frame;
    frame.scene = &s;
    frame.target = b.target_for(f, 2 * tile, tile, up ? 0 : 2);
    frame.target.depth_store = true;
    frame.target.clear_depth = up ? 0x000000u : 0xffffffu;
    begin_frame(s, frame.target);
    auto level = [&](int k) {
      const double a = 0.01 + 0.98 * k / steps;
      return up ? a : 1.0 - a;
    };
    const uint32_t writer_strict = up ? kCmpGreater : kCmpLess, writer_inclusive = up ? kCmpGequal : kCmpLequal;
    const uint32_t checker_strict = up ? kCmpLess : kCmpGreater, checker_inclusive = up ? kCmpLequal : kCmpGequal;
    const uint32_t write = kDepthTest | kDepthWrite;
    auto shapes = [&] {
      std::vector<Corners> corners;
      for (int k = 0; k < 2; ++k) corners.push_back(site_triangle(rng, site, k * tile, 0.0));
      return corners;
    };

    std::vector<Corners> corners = shapes();
    frame.draw(writer_strict | write, corners, level(0), true);
    frame.draw(kCmpNotEqual | write, corners, up ? 0.0 : 1.0, true);
    for (int k = 1; k <= steps; ++k) {
      corners = shapes();
      const bool late = rng.chance(late_share);
      frame.draw((k % 2 ? writer_strict : writer_inclusive) | write | (late ? kShaderDiscard : 0u), corners, level(k),
                 !late);
      const double now = level(k), before = level(k - 1), mid = 0.5 * (now + before);
      switch (k % 5) {
        case 0:
          frame.draw(checker_strict | write, corners, mid, !late);
          break;
        case 1:
          frame.draw(checker_strict | write, corners, before, !late);
          break;
        case 2:
          frame.draw(checker_inclusive | write, corners, now, !late);
          break;
        case 3:
          frame.draw(kCmpEqual | write, corners, now, !late);
          break;
        default:
          frame.draw(checker_inclusive | write, corners, mid, !late);
      }
    }
    s.end_frame();
    frames.push_back(frame);
  }
  run(b, s, 4000000);
  if (b.dry || b.env.stopped()) return b.env.finish();
  check_hiz_frames(b, frames);
  return b.env.finish();
}

// a shader-depth draw, which may write any depth, in every 8x8 block of a
// 64x64 target, each followed at once by an early draw at the same place
// that passes only against depths the clear bounds exclude: LESS, LEQUAL or
// NOTEQUAL at 0 after a clear to 0, GREATER, GEQUAL or NOTEQUAL at 1.0 after
// a clear to 0xffffff. The shader-depth draws sometimes also discard.
int test_hiz_shader_depth(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const int tile = b.build.tile_size;
  const int size = 64, per_side = size / tile, blocks = tile / 8;
  Scene s;
  std::vector<HizFrame> frames;
  for (int f = 0; f < 4; ++f) {
    const bool up = f % 2 == 0;
    HizFrame frame;
    frame.scene = &s;
    frame.target = b.target_for(f, size, size, f < 2 ? 0 : 2);
    frame.target.depth_store = true;
    frame.target.clear_depth = up ? 0x000000u : 0xffffffu;
    begin_frame(s, frame.target);
    const uint32_t write = kDepthTest | kDepthWrite;
    int turn = 0;
    for (int by = 0; by < blocks; ++by) {
      for (int bx = 0; bx < blocks; ++bx) {
        std::vector<Corners> corners;
        for (int ty = 0; ty < per_side; ++ty)
          for (int tx = 0; tx < per_side; ++tx)
            corners.push_back(site_triangle(rng, kSiteBlock, tx * tile + bx * 8, ty * tile + by * 8));
        const uint32_t shader_func = rng.chance(0.5) ? kCmpAlways : up ? kCmpGreater : kCmpLess;
        const bool discard = rng.chance(0.3);
        frame.draw(shader_func | write | kShaderDepthOut | (discard ? kShaderDiscard : 0u), corners, 0.5, false);
        switch (turn++ % 3) {
          case 0:
            frame.draw((up ? kCmpLess : kCmpGreater) | write, corners, 0.5, true);
            break;
          case 1:
            frame.draw((up ? kCmpLequal : kCmpGequal) | write, corners, up ? 0.25 : 0.75, true);
            break;
          default:
            frame.draw(kCmpNotEqual | write, corners, up ? 0.0 : 1.0, true);
        }
      }
    }
    s.end_frame();
    frames.push_back(frame);
  }
  run(b, s, 4000000);
  if (b.dry || b.env.stopped()) return b.env.finish();
  check_hiz_frames(b, frames);
  return b.env.finish();
}

// tiles of a target in the order walk visits them: blocks of 4x2 tiles row by
// row, the tiles of a block row by row
std::vector<std::pair<int, int>> walk_order(int tiles_x, int tiles_y) {
  std::vector<std::pair<int, int>> order;
  for (int by = 0; by < (tiles_y + 1) / 2; ++by)
    for (int bx = 0; bx < (tiles_x + 3) / 4; ++bx)
      for (int k = 0; k < 8; ++k) {
        const int tx = bx * 4 + k % 4, ty = by * 2 + k / 4;
        if (tx < tiles_x && ty < tiles_y) order.push_back({tx, ty});
      }
  return order;
}

// rounds of one tile each. Block (0,0) is first written whole at one depth,
// and a color-only filler over the tile below the block then keeps rast busy
// for a number of clocks that grows from round to round (+gap_lo to +gap_hi,
// the two frames taking alternate half steps). A writer at a new depth and a
// checker that passes only against it follow in the block, so the writer
// arrives at about the time the block's earlier quads retire and zs may
// narrow the bounds to the first depth. Frame 0 clears depth to 0 and writes
// upwards, frame 1 clears to 0xffffff and writes downwards. In walk order
// every round's tile is followed by a spacer tile of color-only quads
// (+spacer), so that the round's tile has been copied out before the next
// round needs its blocks. Frame 0 puts its rounds on even tiles and frame 1
// on odd ones, so both tile buffer sets hold rounds. The time from the
// block's last response to the writer's first request is printed for every
// round.
int test_hiz_narrow(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const int tile = b.build.tile_size;
  const int lanes = b.build.quads_per_clock;
  const int gap_lo = (int)b.env.args.num("gap_lo", 0), gap_hi = (int)b.env.args.num("gap_hi", 64);
  const int spacer_quads = (int)b.env.args.num("spacer", tile == 32 ? 400 : 192);
  const int row_quads = tile / 2, filler_quads = row_quads * ((tile - 8) / 2), tile_quads = row_quads * row_quads;
  const int spacer_layers = (spacer_quads + tile_quads - 1) / tile_quads;
  const int widest = 2 + 2 * (gap_hi * lanes / filler_quads + 2) + 2 + 2 * spacer_layers;
  const int rounds = std::min((int)b.env.args.num("rounds", 32), (b.build.pass_prims - 8) / widest) / 2 * 2;
  const int tiles_x = 4, tiles_y = rounds / 2;
  const double inset = 1.0 / 16.0;
  struct Round {
    int frame, gap, block, writer;
  };
  std::vector<Round> plan;
  Scene s;
  std::vector<HizFrame> frames;
  const auto order = walk_order(tiles_x, tiles_y);
  for (int f = 0; f < 2; ++f) {
    const bool up = f == 0;
    HizFrame frame;
    frame.scene = &s;
    frame.target = b.target_for(f, tiles_x * tile, tiles_y * tile, up ? 0 : 1);
    frame.target.clear_depth = up ? 0x000000u : 0xffffffu;
    begin_frame(s, frame.target);
    const uint32_t write = kDepthTest | kDepthWrite;
    for (int i = 0; i < (int)order.size(); ++i) {
      const double ox = order[(size_t)i].first * tile, oy = order[(size_t)i].second * tile;
      if (i % 2 != f) {
        std::vector<Corners> spacer;
        for (int l = 0; l < spacer_layers; ++l)
          for (const Corners& c : rect_corners(ox, oy, ox + tile - inset, oy + tile - inset)) spacer.push_back(c);
        frame.draw(0u, spacer, 0.5, false);
        continue;
      }
      const int r = i / 2;
      const int gap = gap_lo + (gap_hi - gap_lo) * (2 * r + f) / std::max(1, 2 * rounds - 1);
      const double first = (up ? 0.3 : 0.7) + rng.uniform(-0.05, 0.05), second = up ? 0.7 : 0.3;
      Round round{f, gap, frame.prims, 0};
      frame.draw((up ? kCmpGreater : kCmpLess) | write, rect_corners(ox, oy, ox + 8, oy + 8), first, true);

      const int quads = gap * lanes, layers = quads / filler_quads, rows = quads % filler_quads / row_quads,
                part = quads % row_quads;
      std::vector<Corners> filler;
      for (int l = 0; l < layers; ++l)
        for (const Corners& c : rect_corners(ox, oy + 8, ox + tile - inset, oy + tile - inset)) filler.push_back(c);
      if (rows)
        for (const Corners& c : rect_corners(ox, oy + 8, ox + tile - inset, oy + 8 + 2 * rows)) filler.push_back(c);
      if (part)
        for (const Corners& c : rect_corners(ox, oy + 8 + 2 * rows, ox + 2 * part, oy + 10 + 2 * rows))
          filler.push_back(c);
      if (!filler.empty()) frame.draw(0u, filler, 0.5, false);

      const std::vector<Corners> corners = {site_triangle(rng, kSiteBlock, ox, oy)};
      round.writer = frame.prims;
      frame.draw((up ? kCmpGreater : kCmpLess) | write, corners, second, true);
      frame.draw((up ? kCmpLess : kCmpGreater) | write, corners, 0.5, true);
      plan.push_back(round);
    }
    s.end_frame();
    frames.push_back(frame);
  }

  // first request and last response of every primitive
  std::map<std::pair<uint32_t, uint32_t>, uint64_t> first_request, last_response;
  b.shader->on_request = [&](const ShaderRequest& q) {
    first_request.emplace(std::make_pair(q.pass, q.prim), q.cycle);
  };
  b.shader->on_response = [&](const ShaderRequest& q, uint64_t cycle) {
    uint64_t& last = last_response[{q.pass, q.prim}];
    last = std::max(last, cycle);
  };
  run(b, s, 4000000);
  if (b.dry || b.env.stopped()) return b.env.finish();
  check_hiz_frames(b, frames);
  if (b.env.errors()) return b.env.finish();

  std::string list;
  std::vector<long long> leads;
  for (const Round& r : plan) {
    const uint32_t pass = (uint32_t)b.model->passes()[b.model->frames()[r.frame].passes[0]].number & 0xffu;
    const uint64_t block_done =
        std::max(last_response[{pass, (uint32_t)r.block}], last_response[{pass, (uint32_t)r.block + 1}]);
    const auto writer = first_request.find({pass, (uint32_t)r.writer});
    if (writer == first_request.end() || block_done == 0) {
      b.env.error(strf("frame %d: no request of the writer or no response of the block in the round of gap %d", r.frame,
                       r.gap));
      continue;
    }
    const long long lead = (long long)writer->second - (long long)block_done;
    leads.push_back(lead);
    list += strf(" %d:%lld", r.gap, lead);
  }
  b.env.figure("narrow_leads", "gap in clocks:cycles from the block's last response to the writer's first request," +
                                   list);
  const long long near = std::count_if(leads.begin(), leads.end(), [](long long l) { return l >= 0 && l <= 48; });
  b.env.figure("narrow_near", strf("%lld of %zu rounds have the writer's first request 0 to 48 cycles after the "
                                   "block's last response",
                                   near, leads.size()));
  if (near < 8)
    b.env.error("test scene: fewer than 8 rounds have the writer's first request 0 to 48 cycles after the block's "
                "last response");
  return b.env.finish();
}

// late and early quads on the same few positions at a high rate, to press
// zs's retire path. Every draw puts one to three small triangles into the 2x3
// quads on either side of the edge between blocks (0,0) and (1,0), in both
// tiles of a two-tile target. Half the draws are tested early and the others
// late, by shader discard, shader depth or both, under every depth function
// but NEVER, with flat depths from five levels (so that EQUAL meets stored
// depths) or sloped ones, and blended in two draws of five. The three frames
// clear depth to 0, to 0xffffff and to a level between.
int test_retire_mix(TopBench& b) {
  Rng& rng = b.env.scene_rng;
  const int tile = b.build.tile_size;
  const int draws = (int)b.env.args.num("draws", std::min(200, (b.build.pass_prims - 16) / 6));
  const double levels[] = {0.2, 0.35, 0.5, 0.65, 0.8};
  const uint32_t functions[] = {kCmpLess,   kCmpLess,   kCmpGreater, kCmpGreater, kCmpLequal,
                                kCmpGequal, kCmpAlways, kCmpEqual,   kCmpNotEqual};
  Scene s;
  for (int f = 0; f < 3; ++f) {
    TargetSetup t = b.target_for(f, 2 * tile, tile, f);
    t.depth_store = true;
    t.clear_depth = f == 0 ? 0x000000u : f == 1 ? 0xffffffu : 0x800000u;
    begin_frame(s, t);
    for (int d = 0; d < draws; ++d) {
      const double mode = rng.uniform();
      uint32_t depth = functions[rng.range(0, 8)] | (rng.chance(0.95) ? kDepthTest : 0u) |
                       (rng.chance(0.85) ? kDepthWrite : 0u);
      if (mode >= 0.5 && mode < 0.7) depth |= kShaderDiscard;
      if (mode >= 0.7 && mode < 0.85) depth |= kShaderDepthOut;
      if (mode >= 0.85) depth |= kShaderDiscard | kShaderDepthOut;
      const uint32_t blend = rng.chance(0.4) ? (rng.chance(0.5) ? kBlendOver : kBlendAdd) : 0xfu << 23;
      s.set_state(1, {depth, 0u, 0u, blend});
      std::vector<md::Beat> list;
      for (int k = 0; k < 2; ++k) {
        for (int n = (int)rng.range(1, 3); n > 0; --n) {
          const double cx = k * tile + rng.uniform(6.5, 9.5), cy = rng.uniform(2.5, 7.5);
          const double size = rng.uniform(1.0, 2.5);
          const bool flat = rng.chance(0.7);
          const double z = levels[rng.range(0, 4)];
          for (int i = 0; i < 3; ++i) {
            const double x = std::min(10.0 + k * tile, std::max(6.0 + k * tile, cx + rng.uniform(-size, size)));
            const double y = std::min(8.0, std::max(2.0, cy + rng.uniform(-size, size)));
            list.push_back(pixel_vertex(x, y, flat ? z : rng.uniform(0.1, 0.9), t));
          }
        }
      }
      s.draw(kTriList, list);
    }
    s.end_frame();
  }
  run(b, s, 4000000);
  if (b.dry || b.env.stopped()) return b.env.finish();

  // the mix as planned: one pass a frame, and early quads that met late ones
  size_t late = 0, met = 0, all = 0;
  for (const auto& fr : b.model->frames()) {
    if (fr.passes.size() != 1) b.env.error(strf("test scene: frame %d spans %zu passes", fr.index, fr.passes.size()));
    for (const auto& r : fr.requests) {
      ++all;
      late += r.late ? 1 : 0;
      met += !r.late && r.may_be_untested ? 1 : 0;
    }
  }
  b.env.figure("retire_mix", strf("%zu requests in the model, %zu late, %zu early ones behind a late quad", all, late,
                                  met));
  if (late * 4 < all || met * 10 < all)
    b.env.error("test scene: fewer than a quarter of the requests late or a tenth early behind a late quad");
  return b.env.finish();
}

}  // namespace

int main(int argc, char** argv) {
  TopBench bench(argc, argv);
  Env& env = bench.env;
  env.info(strf("chd_top test %s seed %llu build tile %d prims %d samples %d lanes %d", env.test.c_str(),
                (unsigned long long)env.seed, bench.build.tile_size, bench.build.pass_prims, bench.build.samples,
                bench.build.quads_per_clock));
  if (!bench.dry) env.reset(10);
  if (env.test == "random") return test_random(bench);
  if (env.test == "multipass") return test_multipass(bench);
  if (env.test == "tile_corner") return test_tile_corner(bench);
  if (env.test == "all_tiles") return test_all_tiles(bench);
  if (env.test == "mask_all_ones") return test_mask_all_ones(bench);
  if (env.test == "reverse_return") return test_reverse_return(bench);
  if (env.test == "id_reuse") return test_id_reuse(bench);
  if (env.test == "hiz_in_flight") return test_hiz_in_flight(bench);
  if (env.test == "odd_target") return test_odd_target(bench);
  if (env.test == "reset_mid") return test_reset_mid(bench);
  if (env.test == "rate") return test_rate(bench);
  if (env.test == "load_rate") return test_load_rate(bench);
  if (env.test == "fault_fine_read") return test_fault_fine_read(bench);
  if (env.test == "fault_shader_tag") return test_fault_shader_tag(bench);
  if (env.test == "fault_lost_response") return test_fault_lost_response(bench);
  if (env.test == "stencil_behind") return test_stencil_behind(bench);
  if (env.test == "shader_depth") return test_shader_depth(bench);
  if (env.test == "fault_load_last") return test_fault_load_last(bench);
  if (env.test == "fault_store_scratch") return test_fault_store_scratch(bench);
  if (env.test == "bottom_edge") return test_bottom_edge(bench);
  if (env.test == "reserve_depth") return test_reserve_depth(bench);
  if (env.test == "clear_sets") return test_clear_sets(bench);
  if (env.test == "late_last") return test_late_last(bench);
  if (env.test == "write_masks") return test_write_masks(bench);
  if (env.test == "hiz_steps") return test_hiz_steps(bench);
  if (env.test == "hiz_shader_depth") return test_hiz_shader_depth(bench);
  if (env.test == "hiz_narrow") return test_hiz_narrow(bench);
  if (env.test == "retire_mix") return test_retire_mix(bench);
  env.error("unknown test '" + env.test + "'");
  return env.finish();
}
