// The core takes setup tokens, so the tokens clip would send are made here
// from the model's vertex arithmetic; only unclipped triangle lists are used.

#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vchd_fe_core_bench.h"
#include "axi_mem.h"
#include "chd_model.h"
#include "scene.h"
#include "sim.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

using namespace chd;
namespace md = chd::model;

namespace {

const uint32_t kPassBase0 = 0x01000000;
const uint32_t kPassBase1 = 0x02000000;
const uint32_t kBinWinBase = 0x01000000;
const uint32_t kBinWinLimit = 0x03000000;

// token layout of chd_defs.vh
const int kStokW = 2 + 3 * 66 + 256 + 1;
const int kStokV0 = 2;
const int kStokSource = 2 + 3 * 66;
const int kStokNoCull = kStokSource + 256;
enum { kTokTri = 0, kTokState = 1, kTokEndFrame = 2, kTokDraw = 3 };

struct Token {
  std::vector<uint32_t> bits;
  Token() : bits((kStokW + 31) / 32, 0) {}
  void set(int lsb, int n, uint64_t v) {
    for (int i = 0; i < n; ++i) {
      const int b = lsb + i;
      if ((v >> i) & 1u) bits[b / 32] |= 1u << (b % 32);
      else bits[b / 32] &= ~(1u << (b % 32));
    }
  }
};

class TokenDriver : public Component {
 public:
  TokenDriver(Env& env, Sig valid, Sig ready, Sig data) : Component(env, "tokens"), v_(valid), r_(ready), d_(data) {}
  double p_valid = 0.9;
  std::deque<Token> queue;
  uint64_t sent = 0;

  void reset() override {
    presenting_ = false;
    v_.set(0);
  }
  void drive() override {
    if (queue.empty()) presenting_ = false;
    if (!presenting_ && !queue.empty() && env_.rng.chance(p_valid)) presenting_ = true;
    v_.set(presenting_ ? 1 : 0);
    if (presenting_) {
      for (int i = 0; i < (int)queue.front().bits.size(); ++i) d_.set_word(i, queue.front().bits[i]);
    }
  }
  void sample() override { fire_ = presenting_ && r_.high(); }
  void commit() override {
    if (fire_) {
      queue.pop_front();
      presenting_ = false;
      ++sent;
      env_.progress();
    }
  }
  std::string outstanding() const override {
    return queue.empty() ? "" : strf("%zu tokens not taken", queue.size());
  }

 private:
  Sig v_, r_, d_;
  bool presenting_ = false;
  bool fire_ = false;
};

struct Descriptor {
  int buffer = 0, number = 0, prims = 0;
  bool first = false, last = false;
  uint32_t base = 0;
  uint32_t rt[10] = {0};
};

struct HeldPass {
  Descriptor desc;
  int index = 0;
  int requested = 0;
  int received = 0;
  std::vector<std::vector<uint32_t>> rows;
  bool checked = false;
  uint64_t release_at = 0;
};

// takes descriptors, reads every coarse row of a pass and releases it
class BackEnd : public Component {
 public:
  BackEnd(Env& env, Vchd_fe_core_bench* top, int blocks, int row_words)
      : Component(env, "back end"), t_(top), blocks_(blocks), row_words_(row_words) {}
  double p_ready = 0.5;
  int max_held = 1;
  int accepted = 0, released = 0, frames_done = 0;
  void restart() {
    accepted = 0;
    released = 0;
    frames_done = 0;
  }
  std::function<void(HeldPass&)> on_pass;

  bool idle() const { return held_.empty() && outstanding_.empty() && !req_; }
  std::string outstanding() const override {
    return held_.empty() ? "" : strf("%zu passes held, first has %d/%d rows", held_.size(), held_.front().received,
                                     blocks_);
  }
  void reset() override {
    held_.clear();
    outstanding_.clear();
    req_ = false;
    t_->fe_pass_ready = 0;
    t_->be_release_valid = 0;
    t_->be_coarse_req_valid = 0;
  }
  void drive() override {
    if (t_->fe_abort) {
      held_.clear();
      req_ = false;
    }
    ready_ = (int)held_.size() < max_held && !t_->fe_abort && env_.rng.chance(p_ready);
    t_->fe_pass_ready = ready_;
    if (!req_ && outstanding_.size() < 4 && !t_->fe_abort && env_.rng.chance(0.8)) {
      for (auto& h : held_) {
        if (h.requested < blocks_) {
          req_ = true;
          req_buffer_ = h.desc.buffer;
          req_row_ = h.requested;
          req_pass_ = h.index;
          break;
        }
      }
    }
    t_->be_coarse_req_valid = req_;
    t_->be_coarse_req_buffer = req_buffer_;
    t_->be_coarse_req_row = req_row_;
    release_ = !held_.empty() && held_.front().checked && env_.cycle >= held_.front().release_at;
    t_->be_release_valid = release_;
    t_->be_release_buffer = release_ ? held_.front().desc.buffer : 0;
  }
  void sample() override {
    desc_fire_ = ready_ && t_->fe_pass_valid;
    if (desc_fire_) {
      d_ = Descriptor();
      d_.buffer = t_->fe_pass_buffer;
      d_.number = t_->fe_pass_number;
      d_.first = t_->fe_pass_first;
      d_.last = t_->fe_pass_last;
      d_.prims = t_->fe_pass_prims;
      d_.base = t_->fe_pass_base;
      for (int i = 0; i < 10; ++i) d_.rt[i] = t_->fe_pass_rt[i];
    }
    req_fire_ = req_ && t_->be_coarse_req_ready;
    rsp_fire_ = t_->fe_coarse_rsp_valid;
    if (rsp_fire_) {
      rsp_.assign(row_words_, 0);
      Sig s(t_->fe_coarse_rsp_data);
      s.get_words(rsp_.data(), row_words_);
    }
    if (t_->bin_frame_done) ++frames_done;
  }
  void commit() override {
    if (desc_fire_) {
      HeldPass h;
      h.desc = d_;
      h.index = accepted++;
      h.rows.assign(blocks_, {});
      held_.push_back(h);
      env_.progress();
    }
    if (req_fire_) {
      outstanding_.push_back({req_pass_, req_row_});
      for (auto& h : held_)
        if (h.index == req_pass_) ++h.requested;
      req_ = false;
      env_.progress();
    }
    if (rsp_fire_) {
      if (outstanding_.empty()) {
        env_.error("coarse response with no request");
      } else {
        auto r = outstanding_.front();
        outstanding_.pop_front();
        for (auto& h : held_) {
          if (t_->fe_abort) break;
          if (h.index != r.first) continue;
          h.rows[r.second] = rsp_;
          if (++h.received == blocks_ && !h.checked) {
            if (on_pass) on_pass(h);
            h.checked = true;
            h.release_at = env_.cycle + (uint64_t)env_.rng.range(1, 40);
          }
        }
      }
      env_.progress();
    }
    if (release_) {
      held_.pop_front();
      ++released;
      env_.progress();
    }
  }

 private:
  Vchd_fe_core_bench* t_;
  int blocks_, row_words_;
  std::deque<HeldPass> held_;
  std::deque<std::pair<int, int>> outstanding_;
  bool ready_ = false, desc_fire_ = false, req_fire_ = false, rsp_fire_ = false, req_ = false, release_ = false;
  int req_buffer_ = 0, req_row_ = 0, req_pass_ = 0;
  Descriptor d_;
  std::vector<uint32_t> rsp_;
};

std::string hex256(const md::Bits256& v) {
  return strf("%016llx_%016llx_%016llx_%016llx", (unsigned long long)v[3], (unsigned long long)v[2],
              (unsigned long long)v[1], (unsigned long long)v[0]);
}

md::Bits256 read256(const Memory& mem, uint64_t addr) {
  md::Bits256 v{};
  for (int i = 0; i < 4; ++i) v[i] = mem.read64(addr + 8 * i);
  return v;
}

class CoreBench {
 public:
  CoreBench(int argc, char** argv) : env(argc, argv) {
    build.tile_size = (int)env.args.num("tile_size", 32);
    build.pass_prims = (int)env.args.num("pass_prims", 2048);
    context = new VerilatedContext;
    context->commandArgs(argc, argv);
    top = new Vchd_fe_core_bench(context, "top");
    env.clk = Sig(top->clk);
    env.rst_n = Sig(top->rst_n);
    env.eval = [this] {
      top->eval();
#if VM_TRACE
      if (vcd && env.cycle >= trace_from) vcd->dump((uint64_t)(env.cycle * 2 + (top->clk ? 1 : 0)));
#endif
    };
#if VM_TRACE
    if (env.args.has("trace")) {
      Verilated::traceEverOn(true);
      vcd = new VerilatedVcdC;
      top->trace(vcd, 99);
      vcd->open("trace.vcd");
      trace_from = (uint64_t)env.args.num("trace", 0);
    }
#endif
    // the asynchronous reset acts on its falling edge in simulation, so start high
    top->rst_n = 1;
    top->eval();
    AxiBinding ab;
    CHD_BIND_AXI(ab, top, m_fe_);
    axi = new AxiSlave(env, "fe master", mem, ab);
    tokens = new TokenDriver(env, Sig(top->stok_valid), Sig(top->stok_ready), Sig(top->stok_data));
    row_words = (8 * build.groups() + 31) / 32;
    be = new BackEnd(env, top, build.blocks(), row_words);
    be->on_pass = [this](HeldPass& h) { check_pass(h); };
    const double p = env.args.real("ready", 0.7);
    axi->cfg.read_latency = (int)env.args.num("latency", 60);
    axi->cfg.write_latency = (int)env.args.num("latency", 60);
    axi->randomize(p, p);
    tokens->p_valid = env.args.real("stream", 0.9);
    const uint32_t region = build.region_bytes();
    axi->allow_writes(kPassBase0, kPassBase0 + build.fine_offset(), "records 0", 32);
    axi->allow_writes(kPassBase0 + build.fine_offset(), kPassBase0 + region, "fine 0", 8);
    axi->allow_writes(kPassBase1, kPassBase1 + build.fine_offset(), "records 1", 32);
    axi->allow_writes(kPassBase1 + build.fine_offset(), kPassBase1 + region, "fine 1", 8);
    env.watchdog_cycles = 50000;
    model.reset(new md::Model(build));
    vertex_model.reset(new md::Model(build));
    md::Registers r;
    r.pass_base[0] = kPassBase0;
    r.pass_base[1] = kPassBase1;
    r.bin_win_base = kBinWinBase;
    r.bin_win_limit = kBinWinLimit;
    r.ring_size = 0x100000;
    model->set_registers(r);
    vertex_model->set_registers(r);
    top->reg_pass_base0 = kPassBase0;
    top->reg_pass_base1 = kPassBase1;
    top->reg_bin_win_base = kBinWinBase;
    top->reg_bin_win_limit = kBinWinLimit;
    top->fe_abort = 0;
  }

  ~CoreBench() {
#if VM_TRACE
    if (vcd) vcd->close();
#endif
    top->final();
    delete top;
    delete context;
  }

  // tokens clip would send for a scene of triangle lists
  void make_tokens(const Scene& s) {
    size_t pos = 0, beat = 0;
    int draw_in_frame = 0;
    for (size_t end : s.packet_ends) {
      std::vector<uint32_t> p(s.dwords.begin() + pos, s.dwords.begin() + end);
      pos = end;
      const uint32_t op = p[0] & 0xff;
      if (op == 1) {
        const int first = (p[0] >> 8) & 0xff;
        for (size_t i = 1; i < p.size(); ++i) {
          Token t;
          t.set(0, 2, kTokState);
          t.set(2, 5, (uint64_t)(first + (int)i - 1));
          t.set(7, 32, p[i]);
          tokens->queue.push_back(t);
        }
        vertex_model->run(p, 0, {});
      } else if (op == 2) {
        const int topology = (p[0] >> 8) & 7;
        const uint32_t count = p[1];
        Token d;
        d.set(0, 2, kTokDraw);
        d.set(2, 5, (uint64_t)topology);
        d.set(7, 32, count);
        tokens->queue.push_back(d);
        std::vector<md::Beat> beats(s.beats.begin() + beat, s.beats.begin() + beat + count);
        beat += count;
        for (size_t i = 0; i + 2 < beats.size(); i += 3) triangle(&beats[i], (uint32_t)(i / 3), draw_in_frame);
        ++draw_in_frame;
      } else if (op == 3) {
        Token t;
        t.set(0, 2, kTokEndFrame);
        tokens->queue.push_back(t);
        draw_in_frame = 0;
      }
    }
  }

  void triangle(const md::Beat* b, uint32_t index, int draw) {
    md::Model::VertexResult r[3];
    uint32_t all = 0x7f;
    bool bad = false, clip = false;
    for (int k = 0; k < 3; ++k) {
      r[k] = vertex_model->transform(b[k]);
      bad |= r[k].bad;
      all &= r[k].outcode;
      clip |= (r[k].outcode & 0x70) != 0 || r[k].outside_guard;
    }
    if (bad || all || clip) return;
    Token t;
    t.set(0, 2, kTokTri);
    for (int k = 0; k < 3; ++k) {
      const int lsb = kStokV0 + 66 * k;
      t.set(lsb, 21, (uint64_t)(uint32_t)r[k].screen.x & 0x1fffff);
      t.set(lsb + 21, 21, (uint64_t)(uint32_t)r[k].screen.y & 0x1fffff);
      t.set(lsb + 42, 24, r[k].screen.z);
    }
    t.set(kStokSource, 24, index);
    t.set(kStokSource + 24, 8, (uint64_t)(draw & 0xff));
    for (int k = 0; k < 3; ++k) t.set(kStokSource + 32 + 32 * k, 32, b[k].w);
    t.set(kStokSource + 128 + 42 * 1, 21, 0x100000);
    t.set(kStokSource + 149 + 42 * 2, 21, 0x100000);
    t.set(kStokNoCull, 1, 0);
    tokens->queue.push_back(t);
  }

  void run(const Scene& s, uint64_t max_cycles, bool from_reset = true) {
    model->run(s.dwords, 0, s.beats);
    make_tokens(s);
    if (from_reset) env.reset(10);
    const size_t expected = model->passes().size();
    env.run_until(
        [&] {
          count();
          return be->released >= (int)expected && tokens->queue.empty() && be->idle() && top->core_quiet;
        },
        max_cycles, strf("%zu passes", expected));
    env.ticks(20);
    for (int i = 0; i < 20; ++i) {
      count();
      env.tick();
    }
    check_end();
  }

  void count() {
    prims += top->setup_count_prims;
    zero_area += top->setup_count_zero_area;
    face += top->setup_count_face;
    off_target += top->setup_count_off_target;
    passes += top->setup_count_passes;
    if ((top->setup_fault_valid || top->mask_fault_valid) && expect_faults) {
      if (faults_seen++ == 0) {
        fault_code = top->setup_fault_valid ? top->setup_fault_code : top->mask_fault_code;
        fault_addr = top->setup_fault_valid ? top->setup_fault_addr : top->mask_fault_addr;
      }
    } else if (top->setup_fault_valid || top->mask_fault_valid)
      env.error(strf("fault reported: setup %d code %d addr 0x%x, mask %d code %d addr 0x%x",
                     (int)top->setup_fault_valid, (int)top->setup_fault_code, (unsigned)top->setup_fault_addr,
                     (int)top->mask_fault_valid, (int)top->mask_fault_code, (unsigned)top->mask_fault_addr));
  }

  void check_end() {
    const md::Counters& c = model->counters();
    if (prims != c.prims || zero_area != c.zero_area || face != c.face || off_target != c.off_target ||
        passes != c.passes)
      env.error(strf("counts prims %u zero %u face %u off %u passes %u; model %u %u %u %u %u", prims, zero_area,
                     face, off_target, passes, c.prims, c.zero_area, c.face, c.off_target, c.passes));
    if (checked != (int)model->passes().size())
      env.error(strf("%d passes checked, model has %zu", checked, model->passes().size()));
    if (be->frames_done != frames)
      env.error(strf("%d frame-done pulses, expected %d", be->frames_done, frames));
    env.figure("passes", strf("%d", checked));
    env.figure("cycles", strf("%llu", (unsigned long long)env.cycle));
    env.figure("prims", strf("%u", prims));
    env.figure("write bursts", strf("%llu", (unsigned long long)axi->write_bursts));
    env.figure("read bursts", strf("%llu", (unsigned long long)axi->read_bursts));
  }

  void tile_of(int block, int k, int* tx, int* ty) const {
    *tx = (block % build.blocks_x()) * 4 + (k % 4);
    *ty = (block / build.blocks_x()) * 2 + (k / 4);
  }

  void check_pass(HeldPass& h) {
    int reported = 0;
    auto report = [&](const std::string& s) {
      if (reported++ < 12) env.error(s);
    };
    const auto& all = model->passes();
    if (h.index >= (int)all.size()) {
      report(strf("descriptor %d beyond the model's %zu passes", h.index, all.size()));
      return;
    }
    const md::Pass& pass = all[h.index];
    ++checked;
    const Descriptor& d = h.desc;
    if (h.index == 0) number_offset = (d.number - pass.number) & 0xff;
    if (d.number != ((pass.number + number_offset) & 0xff) || d.buffer != pass.buffer || d.first != pass.first || d.last != pass.last ||
        d.prims != (int)pass.prims.size() || d.base != pass.base)
      report(strf("pass %d descriptor: seen number %d buffer %d first %d last %d prims %d base 0x%x; expected %d %d "
                  "%d %d %zu 0x%x",
                  h.index, d.number, d.buffer, d.first, d.last, d.prims, d.base, pass.number, pass.buffer,
                  pass.first, pass.last, pass.prims.size(), pass.base));
    for (int i = 0; i < 10; ++i)
      if (d.rt[i] != pass.rt.words[i]) report(strf("pass %d rt word %d 0x%x, expected 0x%x", h.index, 12 + i,
                                                   d.rt[i], pass.rt.words[i]));
    const int groups = build.groups();
    for (int row = 0; row < build.blocks(); ++row) {
      const std::vector<uint64_t> want = pass.coarse_row(build, row);
      for (int k = 0; k < 8; ++k) {
        uint32_t seen = 0, expect = 0;
        for (int g = 0; g < groups; ++g) {
          const int bit = k * groups + g;
          if ((h.rows[row][bit / 32] >> (bit % 32)) & 1u) seen |= 1u << g;
          if ((want[bit / 64] >> (bit % 64)) & 1u) expect |= 1u << g;
        }
        int tx, ty;
        tile_of(row, k, &tx, &ty);
        if (seen != expect)
          report(strf("pass %d tile %d,%d coarse 0x%08x, expected 0x%08x", h.index, tx, ty, seen, expect));
        for (int g = 0; g < groups; ++g) {
          if (!((expect >> g) & 1u)) continue;
          const uint64_t got = mem.read64(pass.fine_address(build, g, row) + 8u * (uint32_t)k);
          const uint64_t w = pass.fine_word(build, tx, ty, g);
          if (got != w)
            report(strf("pass %d tile %d,%d group %d fine %016llx, expected %016llx", h.index, tx, ty, g,
                        (unsigned long long)got, (unsigned long long)w));
        }
      }
    }
    for (size_t id = 0; id < pass.prims.size(); ++id) {
      const md::Bits256 b0 = read256(mem, pass.record_address((int)id));
      const md::Bits256 b1 = read256(mem, pass.record_address((int)id) + 32);
      if (b0 != pass.prims[id].beat0())
        report(strf("pass %d id %zu beat 0 %s, expected %s", h.index, id, hex256(b0).c_str(),
                    hex256(pass.prims[id].beat0()).c_str()));
      if (b1 != pass.prims[id].beat1())
        report(strf("pass %d id %zu beat 1 %s, expected %s", h.index, id, hex256(b1).c_str(),
                    hex256(pass.prims[id].beat1()).c_str()));
    }
    for (size_t i = 0; i < pass.state_records.size(); ++i) {
      const md::Bits256 sr = read256(mem, pass.state_address(build, (int)i));
      if (sr != pass.state_records[i])
        report(strf("pass %d state record %zu %s, expected %s", h.index, i, hex256(sr).c_str(),
                    hex256(pass.state_records[i]).c_str()));
    }
  }

  Env env;
#if VM_TRACE
  VerilatedVcdC* vcd = nullptr;
  uint64_t trace_from = 0;
#endif
  VerilatedContext* context = nullptr;
  Vchd_fe_core_bench* top = nullptr;
  Memory mem;
  AxiSlave* axi = nullptr;
  TokenDriver* tokens = nullptr;
  BackEnd* be = nullptr;
  md::Build build;
  std::unique_ptr<md::Model> model;
  std::unique_ptr<md::Model> vertex_model;
  int row_words = 8;
  int number_offset = 0;
  bool expect_faults = false;
  int faults_seen = 0;
  int fault_code = 0;
  uint32_t fault_addr = 0;
  int checked = 0;
  int frames = 0;
  uint32_t prims = 0, zero_area = 0, face = 0, off_target = 0, passes = 0;
};

// scenes; the viewport stays that of a 2048x2048 target so the vertex
// arithmetic is the same in every frame, and RT_SIZE alone changes

void list_draw(Scene& s, Rng& rng, const TargetSetup& t, int n, double size) {
  std::vector<md::Beat> beats;
  for (int i = 0; i < n; ++i) {
    md::Beat tri[3];
    random_triangle(rng, t.width, t.height, size, tri);
    if (rng.chance(0.02)) tri[1] = tri[0];
    beats.insert(beats.end(), tri, tri + 3);
  }
  s.draw(kTriList, beats);
}

int test_tri_mix(CoreBench& b) {
  Rng& rng = b.env.rng;
  Scene s;
  TargetSetup t;
  const int frames = (int)b.env.args.num("frames", 3);
  const int per_frame = (int)b.env.args.num("prims", (int)(b.build.pass_prims * 1.5));
  for (int f = 0; f < frames; ++f) {
    s.set_state(0, t.words());
    if (f == 1) s.set_word(12, (uint32_t)rng.range(100, 2047) | ((uint32_t)rng.range(100, 2047) << 16));
    int made = 0;
    while (made < per_frame) {
      if (rng.chance(0.15)) s.set_word(0, (uint32_t)rng.range(0, 2) | (rng.chance(0.5) ? 4u : 0u));
      if (rng.chance(0.3)) s.set_word(1, (uint32_t)rng.range(0, 7) | ((uint32_t)rng.range(0, 3) << 3));
      if (rng.chance(0.1)) s.set_state(4, {(0xfu << 23) | (uint32_t)rng.range(0, 1), 0x3c003c00u, 0x00003800u});
      const int n = (int)rng.range(1, 120);
      list_draw(s, rng, t, n, rng.chance(0.1) ? 2000.0 : 300.0);
      made += n;
    }
    s.end_frame();
  }
  s.end_frame();
  b.frames = frames + 1;
  b.run(s, 4000000);
  return b.env.finish();
}

// a full-screen triangle spills the buffer, then small ones of the same
// group land on spilled blocks over stale memory
int test_spill(CoreBench& b) {
  Rng& rng = b.env.rng;
  b.mem.fill_random(kPassBase0, b.build.region_bytes(), rng);
  b.mem.fill_random(kPassBase1, b.build.region_bytes(), rng);
  Scene s;
  TargetSetup t;
  s.set_state(0, t.words());
  auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };
  for (int rep = 0; rep < 3; ++rep) {
    std::vector<md::Beat> list = {v(-4000, -4000, 0.5), v(4000, 1000, 0.5), v(1000, 4000, 0.5)};
    for (int i = 0; i < 100; ++i) {
      const double x = (double)rng.range(0, 2040), y = (double)rng.range(0, 2040);
      list.push_back(v(x, y, 0.3));
      list.push_back(v(x + rng.range(1, 80), y + rng.range(0, 10), 0.3));
      list.push_back(v(x + rng.range(0, 10), y + rng.range(1, 80), 0.3));
    }
    s.draw(kTriList, list);
  }
  s.end_frame();
  b.frames = 1;
  b.run(s, 4000000);
  return b.env.finish();
}

int test_state_256(CoreBench& b) {
  Rng& rng = b.env.rng;
  Scene s;
  TargetSetup t;
  s.set_state(0, t.words());
  for (int i = 0; i < 300; ++i) {
    s.set_word(1 + (int)rng.range(0, 5), (uint32_t)rng.range(0, 7));
    list_draw(s, rng, t, (int)rng.range(1, 2), 60.0);
  }
  s.end_frame();
  b.frames = 1;
  b.run(s, 4000000);
  return b.env.finish();
}

int test_empty_frames(CoreBench& b) {
  Rng& rng = b.env.rng;
  Scene s;
  TargetSetup t;
  s.set_state(0, t.words());
  s.end_frame();
  s.end_frame();
  list_draw(s, rng, t, 5, 100.0);
  s.end_frame();
  s.end_frame();
  b.frames = 4;
  b.run(s, 1000000);
  return b.env.finish();
}

// a mesh of small triangles, about two tiles each, walked row by row
int test_rate(CoreBench& b) {
  Scene s;
  TargetSetup t;
  s.set_state(0, t.words());
  const int count = (int)b.env.args.num("prims", 20000);
  const double cell = b.env.args.real("cell", 20.0);
  const int per_row = (int)(2000.0 / cell);
  std::vector<md::Beat> list;
  auto v = [&](double x, double y) { return pixel_vertex(x, y, 0.5, t); };
  for (int i = 0; i < count / 2; ++i) {
    const int row = (i / per_row) % (int)(2000.0 / cell);
    const int col = i % per_row;
    const double x = 10 + col * cell, y = 10 + row * cell;
    list.push_back(v(x, y));
    list.push_back(v(x + cell, y));
    list.push_back(v(x, y + cell));
    list.push_back(v(x + cell, y));
    list.push_back(v(x + cell, y + cell));
    list.push_back(v(x, y + cell));
    if (list.size() >= 3000) {
      s.draw(kTriList, list);
      list.clear();
    }
  }
  if (!list.empty()) s.draw(kTriList, list);
  s.end_frame();
  b.frames = 1;
  b.run(s, 2000000);
  const double per = (double)b.env.cycle / (double)count;
  b.env.figure("cycles per triangle", strf("%.2f", per));
  return b.env.finish();
}

// abort at a random point, drain, then bin a new scene after the abort
void big_scene(Scene& s, Rng& rng, int n) {
  TargetSetup t;
  s.set_state(0, t.words());
  int made = 0;
  while (made < n) {
    const int k = (int)rng.range(1, 120);
    list_draw(s, rng, t, k, rng.chance(0.1) ? 2000.0 : 300.0);
    made += k;
  }
  s.end_frame();
}

// drains an abort and returns the cycles from its start to quiet
uint64_t drain_abort(CoreBench& b) {
  b.top->fe_abort = 1;
  b.tokens->queue.clear();
  const uint64_t start = b.env.cycle;
  b.env.run_until([&] { return b.top->core_quiet && b.axi->quiet() && b.be->idle(); }, 5000, "abort drain");
  const uint64_t took = b.env.cycle - start;
  b.env.ticks(5);
  b.top->fe_abort = 0;
  b.env.ticks(2);
  b.env.figure("abort drain cycles", strf("%llu", (unsigned long long)took));
  if (took > 2000) b.env.error(strf("abort took %llu cycles to drain", (unsigned long long)took));
  return took;
}

void restart_model(CoreBench& b) {
  b.model.reset(new md::Model(b.build));
  md::Registers r;
  r.pass_base[0] = kPassBase0;
  r.pass_base[1] = kPassBase1;
  r.bin_win_base = kBinWinBase;
  r.bin_win_limit = kBinWinLimit;
  r.ring_size = 0x100000;
  b.model->set_registers(r);
  b.be->restart();
  b.checked = 0;
  b.prims = b.zero_area = b.face = b.off_target = b.passes = 0;
}

int test_abort(CoreBench& b) {
  Rng& rng = b.env.rng;
  for (int round = 0; round < 3; ++round) {
    Scene a;
    big_scene(a, rng, b.build.pass_prims * 2);
    restart_model(b);
    b.model->run(a.dwords, 0, a.beats);
    b.make_tokens(a);
    if (round == 0) b.env.reset(10);
    b.env.ticks((uint64_t)rng.range(200, 12000));
    drain_abort(b);
  }
  restart_model(b);
  Scene s;
  big_scene(s, rng, b.build.pass_prims + 300);
  b.frames = 1;
  b.run(s, 3000000, false);
  return b.env.finish();
}

// an error response on a record or fine-segment write is a bus fault
int test_fault_bus(CoreBench& b) {
  Rng& rng = b.env.rng;
  AxiErrorRule rule;
  rule.lo = kPassBase0;
  rule.hi = kPassBase0 + b.build.region_bytes();
  rule.reads = false;
  rule.requester = b.env.args.has("mask") ? 2 : 1;
  rule.skip = (int)rng.range(0, 20);
  rule.count = 1;
  rule.resp = rng.chance(0.5) ? 2 : 3;
  b.axi->error_rules.push_back(rule);
  b.expect_faults = true;
  Scene a;
  big_scene(a, rng, b.build.pass_prims / 2);
  b.model->run(a.dwords, 0, a.beats);
  b.make_tokens(a);
  b.env.reset(10);
  b.env.run_until([&] {
    b.count();
    return b.faults_seen > 0;
  }, 200000, "bus fault");
  if (b.fault_code != 7) b.env.error(strf("fault code %d, expected 7", b.fault_code));
  if (b.axi->error_events.empty()) {
    b.env.error("no error response was given");
  } else if (b.fault_addr != (uint32_t)b.axi->error_events[0].addr) {
    b.env.error(strf("fault address 0x%x, the error burst was at 0x%llx", b.fault_addr,
                     (unsigned long long)b.axi->error_events[0].addr));
  }
  b.axi->error_rules.clear();
  drain_abort(b);
  b.expect_faults = false;
  restart_model(b);
  Scene s;
  big_scene(s, rng, 500);
  b.frames = 1;
  b.run(s, 2000000, false);
  return b.env.finish();
}

// an error response on the last write of a pass: bin must not offer that pass
// to the back end between the fault report and the abort, which comes a few
// cycles later in the block and is held back here
int test_fault_last(CoreBench& b) {
  Rng& rng = b.env.rng;
  const int rounds = (int)b.env.args.num("rounds", 4);
  const int hold = (int)b.env.args.num("hold", 24);
  b.axi->cfg.reorder = false;
  Scene s;
  big_scene(s, rng, (int)b.env.args.num("prims", 40));
  uint64_t last_cycle = 0;
  b.axi->on_write = [&](const AxiWriteEvent& e) { last_cycle = e.cycle; };
  b.frames = 1;
  b.run(s, 2000000);
  // responses come back in issue order, so the pass's last burst answers last
  const int bursts = (int)b.axi->write_bursts;
  int on_last = 0;
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    restart_model(b);
    AxiErrorRule rule;
    rule.lo = kPassBase0;
    rule.hi = kPassBase0 + b.build.region_bytes();
    rule.reads = false;
    rule.skip = bursts - 1;
    rule.resp = rng.chance(0.5) ? 2 : 3;
    b.axi->error_rules.push_back(rule);
    b.expect_faults = true;
    b.faults_seen = 0;
    b.make_tokens(s);
    b.env.reset(10);
    b.env.run_until([&] {
      b.count();
      return b.faults_seen > 0;
    }, 200000, "bus fault on the last write");
    bool offered = false;
    for (int i = 0; i < hold && !b.env.stopped(); ++i) {
      offered |= b.top->fe_pass_valid != 0;
      b.count();
      b.env.tick();
    }
    if (b.fault_code != 7) b.env.error(strf("round %d: fault code %d, expected 7", round, b.fault_code));
    if (offered) b.env.error(strf("round %d: the pass was offered after its last write failed", round));
    if (!b.axi->error_events.empty() && b.axi->error_events.back().cycle >= last_cycle) ++on_last;
    b.axi->error_rules.clear();
    b.axi->error_events.clear();
    drain_abort(b);
    b.expect_faults = false;
  }
  b.env.figure("rounds with the error on the last write response", strf("%d of %d", on_last, rounds));
  if (on_last == 0) b.env.error("no round put the error on the pass's last write response");
  restart_model(b);
  Scene after;
  big_scene(after, rng, 200);
  b.frames = 1;
  b.run(after, 2000000, false);
  return b.env.finish();
}

// a pass region outside the bin window faults before any write
int test_window(CoreBench& b) {
  Rng& rng = b.env.rng;
  const uint32_t limit = kPassBase0 + b.build.region_bytes() - 64 * (uint32_t)rng.range(1, 100);
  b.top->reg_bin_win_limit = limit;
  b.expect_faults = true;
  Scene a;
  big_scene(a, rng, 50);
  b.model->run(a.dwords, 0, a.beats);
  b.make_tokens(a);
  b.env.reset(10);
  b.env.run_until([&] {
    b.count();
    return b.faults_seen > 0;
  }, 20000, "window fault");
  if (b.fault_code != 5 || b.fault_addr != limit)
    b.env.error(strf("fault code %d addr 0x%x, expected 5 at 0x%x", b.fault_code, b.fault_addr, limit));
  if (b.axi->write_bursts != 0) b.env.error(strf("%llu writes before the window fault",
                                                (unsigned long long)b.axi->write_bursts));
  drain_abort(b);
  b.expect_faults = false;
  b.top->reg_bin_win_limit = kBinWinLimit;
  restart_model(b);
  Scene s;
  big_scene(s, rng, 300);
  b.frames = 1;
  b.run(s, 2000000, false);
  return b.env.finish();
}

}  // namespace

int main(int argc, char** argv) {
  CoreBench bench(argc, argv);
  Env& env = bench.env;
  env.info(strf("fe core test %s seed %llu tile %d prims %d", env.test.c_str(), (unsigned long long)env.seed,
                bench.build.tile_size, bench.build.pass_prims));
  if (env.test == "tri_mix") return test_tri_mix(bench);
  if (env.test == "spill") return test_spill(bench);
  if (env.test == "state_256") return test_state_256(bench);
  if (env.test == "empty_frames") return test_empty_frames(bench);
  if (env.test == "rate") return test_rate(bench);
  if (env.test == "abort") return test_abort(bench);
  if (env.test == "fault_bus") return test_fault_bus(bench);
  if (env.test == "fault_last") return test_fault_last(bench);
  if (env.test == "window") return test_window(bench);
  env.error("unknown test '" + env.test + "'");
  return env.finish();
}
