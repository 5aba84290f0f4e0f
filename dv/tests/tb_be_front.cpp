// unit bench of walk, pfetch and rast in a chain: passes of random triangles
// are binned by the reference model's rules into memory, and every quad that
// leaves rast is compared with an independent rasterization of the
// specification (coverage, sample depths, barycentrics), tile by tile
#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vchd_be_front_bench.h"
#include "axi_mem.h"
#include "chd_model.h"
#include "sim.h"

using chd::Sig;
using chd::strf;
namespace fp = chd::fp;
namespace cm = chd::model;

namespace {

constexpr int kPrim = 0;
constexpr int kBegin = 1;
constexpr int kEnd = 2;
constexpr uint32_t kDepthMax = 0xFFFFFF;

struct Config {
  int tile = 32;
  int prims = 2048;
  int samples = 4;
  int lanes = 2;
  int tiles_axis() const { return 2048 / tile; }
  int groups() const { return prims / 64; }
  int blocks_x() const { return tiles_axis() / 4; }
  int blocks() const { return tiles_axis() * tiles_axis() / 8; }
  int prim_w() const { return prims == 512 ? 9 : (prims == 1024 ? 10 : 11); }
  int coord_w() const { return tile == 16 ? 7 : 6; }
  int quad_w() const { return tile == 16 ? 3 : 4; }
  int pixel_blocks_axis() const { return tile / 8; }
  int pixel_blocks() const { return pixel_blocks_axis() * pixel_blocks_axis(); }
};

// one quad of a primitive in a tile, as the specification defines it
struct Quad {
  int prim = 0;
  int qx = 0;  // quad coordinates inside the tile
  int qy = 0;
  uint16_t coverage = 0;
  uint32_t depth[16] = {0};
  uint32_t bary[8] = {0};
};

struct PassData {
  int number = 0;
  int buffer = 0;
  bool first = false;
  bool last = false;
  uint32_t base = 0;
  cm::RtState rt;
  std::vector<cm::PrimRecord> prims;
  std::vector<cm::Bits256> states;
  // fine words by tile (tx, ty) and group
  std::map<std::pair<int, int>, std::vector<uint64_t>> fine;
};

bool depth_passes(uint32_t func, uint32_t a, uint32_t b) {
  switch (func) {
    case 0: return false;
    case 1: return a < b;
    case 2: return a == b;
    case 3: return a <= b;
    case 4: return a > b;
    case 5: return a != b;
    case 6: return a >= b;
    default: return true;
  }
}

// true when the test fails for every stored value in [lo, hi]
bool fails_everywhere(uint32_t func, uint32_t d, uint32_t lo, uint32_t hi) {
  switch (func) {
    case 0: return true;
    case 1: return d >= hi;
    case 2: return d < lo || d > hi;
    case 3: return d > hi;
    case 4: return d <= lo;
    case 5: return lo == hi && d == lo;
    case 6: return d < lo;
    default: return false;
  }
}

class FrontBench {
 public:
  FrontBench(chd::Env& env, Vchd_be_front_bench& top, const Config& cfg)
      : env_(env), top_(top), cfg_(cfg), model_(build(cfg)) {}

  static cm::Build build(const Config& c) {
    cm::Build b;
    b.tile_size = c.tile;
    b.pass_prims = c.prims;
    b.samples = c.samples;
    b.quads_per_clock = c.lanes;
    return b;
  }

  // scene building

  cm::Bits256 random_state() {
    cm::Bits256 s{};
    chd::Rng& r = env_.rng;
    uint32_t depth = uint32_t(r.range(0, 7));
    if (r.chance(0.8)) depth |= 1u << 3;
    if (r.chance(0.7)) depth |= 1u << 4;
    if (r.chance(0.1)) depth |= 1u << 5;
    if (r.chance(0.08)) depth |= 1u << 6;
    cm::set_bits(s, 0, 7, depth);
    uint32_t stencil = uint32_t(r.u32()) & 0x0FFFFFFEu;
    if (r.chance(0.3)) stencil |= 1u;
    cm::set_bits(s, 7, 28, stencil);
    uint32_t ops = r.chance(0.6) ? (uint32_t(r.range(0, 7)) << 6) : (r.u32() & 0x1FF);
    cm::set_bits(s, 35, 9, ops);
    cm::set_bits(s, 44, 27, r.u32() & 0x7FFFFFF);
    cm::set_bits(s, 128, 64, r.next());
    return s;
  }

  // a triangle of the given kind inside or around the render target
  bool random_triangle(const cm::RtState& rt, cm::PrimRecord* rec) {
    chd::Rng& r = env_.rng;
    int w = rt.width();
    int h = rt.height();
    for (int attempt = 0; attempt < 50; ++attempt) {
      cm::ScreenVertex v[3];
      int kind = int(r.range(0, 9));
      int cx = int(r.range(-16, w + 16)) * 256 + int(r.range(0, 255));
      int cy = int(r.range(-16, h + 16)) * 256 + int(r.range(0, 255));
      int span = kind < 5 ? 256 * 12 : (kind < 8 ? 256 * 80 : 256 * 700);
      for (int i = 0; i < 3; ++i) {
        v[i].x = std::clamp(cx + int(r.range(-span, span)), -(1 << 20), (1 << 20) - 1);
        v[i].y = std::clamp(cy + int(r.range(-span, span)), -(1 << 20), (1 << 20) - 1);
        v[i].z = uint32_t(r.range(0, kDepthMax));
      }
      if (kind == 9) {
        // vertices on pixel and sample grid lines exercise the top-left rule
        for (int i = 0; i < 3; ++i) {
          v[i].x &= ~0x1F;
          v[i].y &= ~0x1F;
        }
      }
      if (model_.setup(v, true, rt, rec) == 0) return true;
    }
    return false;
  }

  PassData make_pass(int number, int buffer, bool first, bool last, uint32_t base, int width,
                     int height, int count, int states) {
    PassData pass;
    pass.number = number & 0xFF;
    pass.buffer = buffer;
    pass.first = first;
    pass.last = last;
    pass.base = base;
    pass.rt.words[0] = uint32_t(width - 1) | (uint32_t(height - 1) << 16);
    for (int i = 1; i < 10; ++i) pass.rt.words[size_t(i)] = env_.rng.u32();
    for (int i = 0; i < states; ++i) pass.states.push_back(random_state());
    for (int id = 0; id < count; ++id) {
      cm::PrimRecord rec;
      if (!random_triangle(pass.rt, &rec)) break;
      rec.state_index = int(env_.rng.range(0, states - 1));
      if (id > 0 && env_.rng.chance(0.6)) rec.state_index = pass.prims.back().state_index;
      rec.state = pass.states[size_t(rec.state_index)];
      pass.prims.push_back(rec);
      for (const auto& t : model_.bin_tiles(rec, pass.rt)) {
        auto& words = pass.fine[t];
        words.resize(size_t(cfg_.groups()), 0);
        words[size_t(id / 64)] |= uint64_t(1) << (id % 64);
      }
    }
    return pass;
  }

  // pairs of one small flat triangle drawn twice: first with ALWAYS at a
  // depth level, then with LESS just below it (GREATER just above it when the
  // levels fall). The levels move away from every earlier one, so the second
  // triangle passes the block test only through the first one's widening,
  // which rast has sent a few clocks before.
  PassData make_pending_pass(int number, int buffer, bool first, bool last, uint32_t base, int width,
                             int height, int pairs) {
    chd::Rng& r = env_.rng;
    PassData pass;
    pass.number = number & 0xFF;
    pass.buffer = buffer;
    pass.first = first;
    pass.last = last;
    pass.base = base;
    pass.rt.words[0] = uint32_t(width - 1) | (uint32_t(height - 1) << 16);
    for (int i = 1; i < 10; ++i) pass.rt.words[size_t(i)] = r.u32();
    bool rising = r.chance(0.5);
    const uint32_t depth_bits[2] = {0x1F, rising ? 0x19u : 0x1Cu};  // ALWAYS, then LESS or GREATER
    for (uint32_t bits : depth_bits) {
      cm::Bits256 state{};
      cm::set_bits(state, 0, 7, bits);
      pass.states.push_back(state);
    }
    const int step = int(kDepthMax) / (pairs + 1);
    for (int k = 0; k < pairs && int(pass.prims.size()) + 2 <= cfg_.prims; ++k) {
      int level = rising ? (k + 1) * step : int(kDepthMax) - (k + 1) * step;
      int size = int(r.range(2, 12)) * 256;
      int cx = int(r.range(0, (width - 1) * 256));
      int cy = int(r.range(0, (height - 1) * 256));
      for (int copy = 0; copy < 2; ++copy) {
        uint32_t z = uint32_t(copy == 0 ? level : (rising ? level - step / 4 : level + step / 4));
        cm::ScreenVertex v[3];
        v[0].x = cx;
        v[0].y = cy;
        v[1].x = cx + size;
        v[1].y = cy;
        v[2].x = cx;
        v[2].y = cy + size;
        for (auto& vertex : v) vertex.z = z;
        cm::PrimRecord rec;
        if (model_.setup(v, true, pass.rt, &rec) != 0) break;
        rec.state_index = copy;
        rec.state = pass.states[size_t(copy)];
        int id = int(pass.prims.size());
        pass.prims.push_back(rec);
        for (const auto& t : model_.bin_tiles(rec, pass.rt)) {
          auto& words = pass.fine[t];
          words.resize(size_t(cfg_.groups()), 0);
          words[size_t(id / 64)] |= uint64_t(1) << (id % 64);
        }
      }
    }
    return pass;
  }

  // full-target opaque layers, two triangles each, for the rate measurement
  PassData make_layers(int number, uint32_t base, int width, int height, int layers) {
    PassData pass;
    pass.number = number & 0xFF;
    pass.buffer = number & 1;
    pass.first = true;
    pass.last = true;
    pass.base = base;
    pass.rt.words[0] = uint32_t(width - 1) | (uint32_t(height - 1) << 16);
    cm::Bits256 state{};
    cm::set_bits(state, 0, 7, 0x1F);  // ALWAYS, test and write
    pass.states.push_back(state);
    const int w = width * 256;
    const int h = height * 256;
    for (int layer = 0; layer < layers; ++layer) {
      const int corners[2][3][2] = {{{0, 0}, {w, 0}, {0, h}}, {{w, 0}, {w, h}, {0, h}}};
      for (int t = 0; t < 2; ++t) {
        cm::ScreenVertex v[3];
        for (int i = 0; i < 3; ++i) {
          v[i].x = corners[t][i][0];
          v[i].y = corners[t][i][1];
          v[i].z = uint32_t(0x100000 * (layer + 1));
        }
        cm::PrimRecord rec;
        if (model_.setup(v, true, pass.rt, &rec) != 0) continue;
        rec.state_index = 0;
        rec.state = state;
        int id = int(pass.prims.size());
        pass.prims.push_back(rec);
        for (const auto& tile : model_.bin_tiles(rec, pass.rt)) {
          auto& words = pass.fine[tile];
          words.resize(size_t(cfg_.groups()), 0);
          words[size_t(id / 64)] |= uint64_t(1) << (id % 64);
        }
      }
    }
    return pass;
  }

  // the pass region in memory; fine words outside the coarse bits hold garbage
  void store_pass(const PassData& pass, bool garbage) {
    cm::Build b = build(cfg_);
    if (garbage) {
      mem_.fill_random(pass.base + b.fine_offset(), size_t(b.groups()) * size_t(b.blocks()) * 64,
                       env_.rng);
    }
    for (size_t id = 0; id < pass.prims.size(); ++id) {
      cm::Bits256 beat = pass.prims[id].beat0();
      mem_.write(pass.base + 64u * uint32_t(id), beat.data(), 32);
      if (garbage) mem_.fill_random(pass.base + 64u * uint32_t(id) + 32, 32, env_.rng);
    }
    for (size_t i = 0; i < pass.states.size(); ++i) {
      mem_.write(pass.base + b.state_offset() + 32u * uint32_t(i), pass.states[i].data(), 32);
    }
    for (const auto& entry : pass.fine) {
      int tx = entry.first.first;
      int ty = entry.first.second;
      int block = (ty / 2) * cfg_.blocks_x() + tx / 4;
      int k = (ty % 2) * 4 + tx % 4;
      for (int g = 0; g < cfg_.groups(); ++g) {
        uint64_t word = entry.second[size_t(g)];
        if (!word) continue;
        mem_.write64(pass.base + b.fine_offset() + 64u * uint32_t(g * cfg_.blocks() + block) + 8u * uint32_t(k),
                     word);
      }
    }
  }

  uint32_t coarse_word(const PassData& pass, int tx, int ty) const {
    auto it = pass.fine.find({tx, ty});
    if (it == pass.fine.end()) return 0;
    uint32_t word = 0;
    for (int g = 0; g < cfg_.groups(); ++g) {
      if (it->second[size_t(g)]) word |= 1u << g;
    }
    return word;
  }

  std::vector<int> tile_ids(const PassData& pass, int tx, int ty) const {
    std::vector<int> ids;
    auto it = pass.fine.find({tx, ty});
    if (it == pass.fine.end()) return ids;
    for (int g = 0; g < cfg_.groups(); ++g) {
      for (int j = 0; j < 64; ++j) {
        if ((it->second[size_t(g)] >> j) & 1) ids.push_back(64 * g + j);
      }
    }
    return ids;
  }

  // rasterization of one primitive in one tile, written from the specification
  std::vector<Quad> raster(const PassData& pass, int id, int tx, int ty) const {
    std::vector<Quad> quads;
    const cm::PrimRecord& rec = pass.prims[size_t(id)];
    cm::Edge edges[3];
    cm::triangle_edges(rec.v, edges);
    int x0 = tx * cfg_.tile;
    int y0 = ty * cfg_.tile;
    int width = pass.rt.width();
    int height = pass.rt.height();
    int64_t dX = 256 * int64_t(x0) - rec.v[0].x;
    int64_t dY = 256 * int64_t(y0) - rec.v[0].y;
    uint32_t zt = fp::fadd(fp::fadd(fp::fmul(rec.dzdx, fp::i2f(dX)), fp::fmul(rec.dzdy, fp::i2f(dY))),
                           fp::i2f(rec.z0));
    const int64_t zt_max = (int64_t(1) << 47) - 1;
    const int64_t g_max = (int64_t(1) << 40) - 1;
    int64_t plane_z = fp::f2i_clamp(fp::fmul(zt, fp::pow2(16)), -zt_max, zt_max);
    int64_t plane_gx = fp::f2i_clamp(fp::fmul(rec.dzdx, fp::pow2(20)), -g_max, g_max);
    int64_t plane_gy = fp::f2i_clamp(fp::fmul(rec.dzdy, fp::pow2(20)), -g_max, g_max);
    for (int qy = 0; qy < cfg_.tile / 2; ++qy) {
      for (int qx = 0; qx < cfg_.tile / 2; ++qx) {
        Quad q;
        q.prim = id;
        q.qx = qx;
        q.qy = qy;
        for (int p = 0; p < 4; ++p) {
          int px = x0 + 2 * qx + (p & 1);
          int py = y0 + 2 * qy + (p >> 1);
          if (px >= width || py >= height) continue;
          for (int s = 0; s < cfg_.samples; ++s) {
            if (!cm::covers(edges, cfg_.samples, px, py, s)) continue;
            q.coverage |= uint16_t(1u << (4 * p + s));
            int sx;
            int sy;
            cm::sample_offset(cfg_.samples, s, &sx, &sy);
            int64_t u = int64_t(px - x0) * 16 + sx / 16;
            int64_t v = int64_t(py - y0) * 16 + sy / 16;
            int64_t z = (plane_z + plane_gx * u + plane_gy * v + (int64_t(1) << 15)) >> 16;
            q.depth[4 * p + s] = uint32_t(std::clamp<int64_t>(z, 0, kDepthMax));
          }
        }
        if (!q.coverage) continue;
        for (int p = 0; p < 4; ++p) {
          int64_t cx = 256 * int64_t(x0 + 2 * qx + (p & 1)) + 128;
          int64_t cy = 256 * int64_t(y0 + 2 * qy + (p >> 1)) + 128;
          const cm::ScreenVertex* v = rec.v;
          int64_t e20 = (int64_t(v[0].x) - v[2].x) * (cy - v[2].y) - (int64_t(v[0].y) - v[2].y) * (cx - v[2].x);
          int64_t e01 = (int64_t(v[1].x) - v[0].x) * (cy - v[0].y) - (int64_t(v[1].y) - v[0].y) * (cx - v[0].x);
          q.bary[2 * p] = fp::fmul(fp::i2f(e20), rec.rarea);
          q.bary[2 * p + 1] = fp::fmul(fp::i2f(e01), rec.rarea);
        }
        quads.push_back(q);
      }
    }
    return quads;
  }

  // tiles of a pass in block order
  std::vector<std::pair<int, int>> tile_order(const PassData& pass) const {
    std::vector<std::pair<int, int>> order;
    int tiles_x = (pass.rt.width() + cfg_.tile - 1) / cfg_.tile;
    int tiles_y = (pass.rt.height() + cfg_.tile - 1) / cfg_.tile;
    for (int by = 0; by < (tiles_y + 1) / 2; ++by) {
      for (int bx = 0; bx < (tiles_x + 3) / 4; ++bx) {
        for (int k = 0; k < 8; ++k) {
          int tx = bx * 4 + k % 4;
          int ty = by * 2 + k / 4;
          if (tx < tiles_x && ty < tiles_y) order.push_back({tx, ty});
        }
      }
    }
    return order;
  }

  // the run

  void queue_pass(const PassData& pass) {
    passes_.push_back(pass);
    PassData& p = passes_.back();
    for (const auto& t : tile_order(p)) expected_tiles_.push_back({&p, t});
    pending_descriptors_.push_back(&p);
  }

  void reset_inputs() {
    top_.fe_abort = 0;
    top_.fe_pass_valid = 0;
    top_.be_coarse_req_ready = 0;
    top_.fe_coarse_rsp_valid = 0;
    top_.rast_ready = 0;
    top_.wb_tile_credit_valid = 0;
    Sig(top_.wb_block_ready).set(0);
  }

  // per-cycle driving of every input
  void drive() {
    chd::Rng& r = env_.rng;
    top_.fe_abort = abort_ ? 1 : 0;

    // pass descriptors
    if (!pending_descriptors_.empty() && !abort_) {
      const PassData* p = pending_descriptors_.front();
      top_.fe_pass_valid = 1;
      top_.fe_pass_buffer = uint8_t(p->buffer);
      top_.fe_pass_number = uint8_t(p->number);
      top_.fe_pass_first = p->first;
      top_.fe_pass_last = p->last;
      top_.fe_pass_prims = uint16_t(p->prims.size());
      top_.fe_pass_base = p->base;
      Sig rt(top_.fe_pass_rt);
      for (int i = 0; i < 10; ++i) rt.set_bits(32 * i, 32, p->rt.words[size_t(i)]);
    } else {
      top_.fe_pass_valid = 0;
    }

    // coarse rows
    top_.be_coarse_req_ready = r.chance(coarse_ready_) ? 1 : 0;
    top_.fe_coarse_rsp_valid = 0;
    if (!coarse_queue_.empty() && coarse_queue_.front().first <= env_.cycle) {
      top_.fe_coarse_rsp_valid = 1;
      Sig data(top_.fe_coarse_rsp_data);
      const auto& row = coarse_queue_.front().second;
      for (int k = 0; k < 8; ++k) data.set_bits(k * cfg_.groups(), cfg_.groups(), row[size_t(k)]);
    }

    // bounds, ready bits, credits
    Sig bmin(top_.zs_bound_min);
    Sig bmax(top_.zs_bound_max);
    Sig ready(top_.wb_block_ready);
    int pb = cfg_.pixel_blocks();
    for (int s = 0; s < 2; ++s) {
      for (int k = 0; k < pb; ++k) {
        bmin.set_bits(24 * (s * pb + k), 24, bounds_min_[s][size_t(k)]);
        bmax.set_bits(24 * (s * pb + k), 24, bounds_max_[s][size_t(k)]);
        bool up = ready_at_[s][size_t(k)] != 0 && ready_at_[s][size_t(k)] <= env_.cycle;
        ready.set_bits(s * pb + k, 1, up ? 1 : 0);
      }
    }
    top_.wb_tile_credit_valid = 0;
    if (!credit_queue_.empty() && credit_queue_.front().first <= env_.cycle) {
      top_.wb_tile_credit_valid = 1;
      top_.wb_tile_credit_set = uint8_t(credit_queue_.front().second);
    }

    top_.rast_ready = r.chance(sink_ready_) ? 1 : 0;
  }

  // handshakes of the coming edge
  void sample() {
    if (top_.fe_pass_valid && top_.fe_pass_ready) {
      const PassData* p = pending_descriptors_.front();
      buffer_pass_[p->buffer] = p;
      pending_descriptors_.pop_front();
    }
    if (top_.be_coarse_req_valid && top_.be_coarse_req_ready) {
      const PassData* p = buffer_pass_[top_.be_coarse_req_buffer & 1];
      int row = top_.be_coarse_req_row;
      std::vector<uint32_t> words(8, 0);
      if (p) {
        int bx = row % cfg_.blocks_x();
        int by = row / cfg_.blocks_x();
        for (int k = 0; k < 8; ++k) words[size_t(k)] = coarse_word(*p, bx * 4 + k % 4, by * 2 + k / 4);
      } else {
        env_.error("coarse request for a buffer without a pass");
      }
      uint64_t due = std::max<uint64_t>(env_.cycle + uint64_t(env_.rng.range(1, coarse_latency_)),
                                        coarse_queue_.empty() ? 0 : coarse_queue_.back().first);
      coarse_queue_.push_back({due, words});
      ++coarse_outstanding_;
      env_.check(coarse_outstanding_ <= 4, "more than four coarse rows outstanding");
    }
    if (top_.fe_coarse_rsp_valid) {
      coarse_queue_.pop_front();
      --coarse_outstanding_;
    }
    if (top_.wb_tile_credit_valid) credit_queue_.pop_front();

    // zs registers a widening at this edge and applies it at the next
    if (top_.rast_widen_valid) {
      int s = top_.rast_widen_set & 1;
      int k = top_.rast_widen_block;
      if (verbose_) {
        std::printf("cycle %llu widen set %d block %d %06x..%06x\n", (unsigned long long)env_.cycle, s, k,
                    top_.rast_widen_min, top_.rast_widen_max);
      }
      widen_.push_back({s, k, top_.rast_widen_min, top_.rast_widen_max});
    }
    if (top_.rast_tile_done_valid) {
      int s = top_.rast_tile_done_set & 1;
      done_.push_back(s);
    }
    if (top_.pfetch_fault_valid) {
      ++faults_;
      last_fault_addr_ = top_.pfetch_fault_addr;
    }
    // rast sees the abort a clock late, so a beat taken as it rises is
    // discarded, as zs does
    if (top_.rast_valid && top_.rast_ready && !abort_) {
      if (!first_beat_) first_beat_ = env_.cycle;
      last_beat_ = env_.cycle;
      take_beat();
    }
  }

  void commit() {
    for (const auto& w : widen_held_) {
      bounds_min_[w.set][size_t(w.block)] = std::min(bounds_min_[w.set][size_t(w.block)], w.lo);
      bounds_max_[w.set][size_t(w.block)] = std::max(bounds_max_[w.set][size_t(w.block)], w.hi);
    }
    widen_held_.swap(widen_);
    widen_.clear();
    for (int s : done_) {
      for (auto& t : ready_at_[s]) t = 0;
      ++sets_[s].done;
    }
    done_.clear();
    // per set: the k-th tile is stored once it has ended and its blocks were
    // prepared; the set's next tile is prepared only after that store, as wb
    // shares one buffer set between them
    for (int set = 0; set < 2; ++set) {
      SetState& st = sets_[set];
      size_t k = st.stored;
      if (k < st.prepared.size() && k < st.ends.size() && st.ends[k] <= env_.cycle) {
        const Prepared& prep = st.prepared[k];
        uint64_t ready = 0;
        for (uint64_t t : prep.ready) ready = std::max(ready, t);
        if (ready <= env_.cycle) {
          ++st.stored;
          credit_queue_.push_back({env_.cycle + 1, set});
        }
      }
      if (st.prepared.size() == st.stored) prepare(set);
    }
  }

  // bounds for the set's next tile, and its blocks becoming ready over time
  void prepare(int s) {
    chd::Rng& r = env_.rng;
    int pb = cfg_.pixel_blocks();
    std::vector<uint32_t> lo(static_cast<size_t>(pb), 0);
    std::vector<uint32_t> hi(static_cast<size_t>(pb), 0);
    for (int k = 0; k < pb; ++k) {
      uint32_t a = uint32_t(r.range(0, kDepthMax));
      uint32_t b = uint32_t(r.range(0, kDepthMax));
      if (r.chance(wide_bounds_)) {
        a = 0;
        b = kDepthMax;
      } else if (r.chance(0.3)) {
        b = a;
      }
      lo[size_t(k)] = std::min(a, b);
      hi[size_t(k)] = std::max(a, b);
      bounds_min_[s][size_t(k)] = lo[size_t(k)];
      bounds_max_[s][size_t(k)] = hi[size_t(k)];
      // a tile already past rast's block stage gets no ready bits: a bit set
      // now would mean the set's next tile
      bool past = sets_[s].done > sets_[s].prepared.size();
      ready_at_[s][size_t(k)] = past ? 0 : env_.cycle + 2 + uint64_t(r.range(0, ready_delay_));
    }
    Prepared prep;
    prep.lo = lo;
    prep.hi = hi;
    if (verbose_) std::printf("cycle %llu prepare set %d\n", (unsigned long long)env_.cycle, s);
    for (int k = 0; k < pb; ++k) prep.ready.push_back(ready_at_[s][size_t(k)]);
    sets_[s].prepared.push_back(prep);
  }

  void restart_sets() {
    for (int s = 0; s < 2; ++s) {
      sets_[s] = SetState();
      prepare(s);
    }
  }

  // quads out of rast

  void take_beat() {
    int kind = top_.rast_kind;
    Sig rt(top_.rast_rt);
    if (kind == kBegin) {
      if (in_tile_) env_.error("TILE_BEGIN inside a tile");
      in_tile_ = true;
      got_.clear();
      got_order_.clear();
      cur_set_ = top_.rast_set & 1;
      if (expected_tiles_.empty()) {
        env_.error("TILE_BEGIN with no tile expected");
        return;
      }
      auto exp = expected_tiles_.front();
      cur_pass_ = exp.first;
      cur_tile_ = exp.second;
      env_.check(int(top_.rast_tile_x) == cur_tile_.first && int(top_.rast_tile_y) == cur_tile_.second,
                 strf("tile (%d,%d) begins, expected (%d,%d)", int(top_.rast_tile_x), int(top_.rast_tile_y),
                      cur_tile_.first, cur_tile_.second));
      env_.check(int(top_.rast_pass) == cur_pass_->number, "pass number on TILE_BEGIN");
      env_.check(int(top_.rast_buffer) == cur_pass_->buffer, "pass buffer on TILE_BEGIN");
      env_.check(bool(top_.rast_first) == cur_pass_->first && bool(top_.rast_last) == cur_pass_->last,
                 "frame flags on TILE_BEGIN");
      env_.check(uint32_t(rt.bits(0, 32)) == cur_pass_->rt.words[0], "render-target words on TILE_BEGIN");
      env_.check(!have_set_ || cur_set_ != last_set_, "tile buffer sets do not alternate");
      if (verbose_) {
        std::printf("cycle %llu begin tile (%d,%d) set %d\n", (unsigned long long)env_.cycle, cur_tile_.first,
                    cur_tile_.second, cur_set_);
      }
      have_set_ = true;
      last_set_ = cur_set_;
      tile_index_ = sets_[cur_set_].begins++;
      return;
    }
    if (kind == kEnd) {
      if (!in_tile_) {
        env_.error("TILE_END outside a tile");
        return;
      }
      in_tile_ = false;
      bool final_tile = expected_tiles_.size() == 1 || expected_tiles_[1].first != cur_pass_;
      env_.check(bool(top_.rast_final_tile) == final_tile, "final-tile flag on TILE_END");
      check_tile();
      expected_tiles_.pop_front();
      ++tiles_done_;
      sets_[cur_set_].ends.push_back(env_.cycle + uint64_t(env_.rng.range(1, store_delay_)));
      return;
    }
    if (!in_tile_) {
      env_.error("quads outside a tile");
      return;
    }
    Sig cov(top_.rast_coverage);
    Sig dep(top_.rast_depth);
    Sig bar(top_.rast_bary);
    Sig qx(top_.rast_quad_x);
    Sig qy(top_.rast_quad_y);
    Sig state(top_.rast_state);
    Sig blend(top_.rast_blend_const);
    int id = top_.rast_prim;
    int pb_axis = cfg_.pixel_blocks_axis();
    for (int l = 0; l < cfg_.lanes; ++l) {
      if (!((top_.rast_quad_valid >> l) & 1)) continue;
      Quad q;
      q.prim = id;
      q.qx = int(qx.bits(l * cfg_.quad_w(), cfg_.quad_w()));
      q.qy = int(qy.bits(l * cfg_.quad_w(), cfg_.quad_w()));
      q.coverage = uint16_t(cov.bits(16 * l, 16));
      for (int i = 0; i < 16; ++i) q.depth[i] = uint32_t(dep.bits(384 * l + 24 * i, 24));
      for (int i = 0; i < 8; ++i) q.bary[i] = uint32_t(bar.bits(256 * l + 32 * i, 32));
      if (cfg_.lanes == 2) env_.check((q.qx & 1) == l, "quad column parity does not match its lane");
      got_.push_back(q);
      got_order_.push_back(id);
      ++quads_;
      // the block must be ready, and its bounds must already hold what the primitive writes
      int block = (q.qy / 4) * pb_axis + q.qx / 4;
      const std::vector<Prepared>& preps = sets_[cur_set_].prepared;
      bool prepared = tile_index_ < preps.size();
      env_.check(prepared && preps[tile_index_].ready[size_t(block)] != 0 &&
                     preps[tile_index_].ready[size_t(block)] < env_.cycle,
                 strf("quad of prim %d in block %d before the block was ready", id, block));
      if (cur_pass_ && size_t(id) < cur_pass_->prims.size()) {
        const cm::PrimRecord& rec = cur_pass_->prims[size_t(id)];
        uint32_t depth_bits = uint32_t(cm::get_bits(rec.state, 0, 7));
        bool writes = (depth_bits & 0x18) == 0x18;
        bool shader_depth = (depth_bits >> 6) & 1;
        if (writes) {
          for (int i = 0; i < 16; ++i) {
            if (!((q.coverage >> i) & 1)) continue;
            uint32_t lo = shader_depth ? 0 : q.depth[i];
            uint32_t hi = shader_depth ? kDepthMax : q.depth[i];
            env_.check(bounds_min_[cur_set_][size_t(block)] <= lo && bounds_max_[cur_set_][size_t(block)] >= hi,
                       strf("prim %d writes depth %06x outside the widened bounds %06x..%06x of block %d in tile "
                            "(%d,%d)",
                            id, lo, bounds_min_[cur_set_][size_t(block)], bounds_max_[cur_set_][size_t(block)],
                            block, cur_tile_.first, cur_tile_.second));
          }
        }
        env_.check(state.bits(0, 64) == cm::get_bits(rec.state, 0, 64) &&
                       state.bits(64, 7) == cm::get_bits(rec.state, 64, 7),
                   strf("state bits of prim %d", id));
        env_.check(blend.bits(0, 64) == cm::get_bits(rec.state, 128, 64), "blend constant");
        env_.check(bool(top_.rast_late) == bool((depth_bits >> 5) & 3), "late flag");
      }
    }
  }

  // compare the tile with the specification; a block may be missing only
  // where the depth bounds of the tile show that every sample fails
  void check_tile() {
    const PassData& pass = *cur_pass_;
    int tx = cur_tile_.first;
    int ty = cur_tile_.second;
    int pb_axis = cfg_.pixel_blocks_axis();
    int pb = cfg_.pixel_blocks();
    for (size_t i = 1; i < got_order_.size(); ++i) {
      env_.check(got_order_[i] >= got_order_[i - 1], "primitives of a tile out of order");
    }
    std::map<std::tuple<int, int, int>, Quad> got;
    for (const Quad& q : got_) {
      auto key = std::make_tuple(q.prim, q.qx, q.qy);
      if (got.count(key)) env_.error(strf("prim %d quad (%d,%d) twice in tile (%d,%d)", q.prim, q.qx, q.qy, tx, ty));
      got[key] = q;
    }
    // the stored depths a block may hold: the prepared bounds widened by what
    // earlier primitives of the tile write there
    const std::vector<Prepared>& preps = sets_[cur_set_].prepared;
    bool prepared = tile_index_ < preps.size();
    std::vector<uint32_t> lo = prepared ? preps[tile_index_].lo : std::vector<uint32_t>(size_t(pb), 0);
    std::vector<uint32_t> hi = prepared ? preps[tile_index_].hi : std::vector<uint32_t>(size_t(pb), kDepthMax);
    for (int id : tile_ids(pass, tx, ty)) {
      const cm::PrimRecord& rec = pass.prims[size_t(id)];
      uint32_t depth_bits = uint32_t(cm::get_bits(rec.state, 0, 7));
      uint32_t stencil_bits = uint32_t(cm::get_bits(rec.state, 7, 28));
      uint32_t ops = uint32_t(cm::get_bits(rec.state, 35, 9));
      bool test = (depth_bits >> 3) & 1;
      bool writes = (depth_bits & 0x18) == 0x18;
      bool shader_depth = (depth_bits >> 6) & 1;
      bool stencil_keeps = !(stencil_bits & 1) || ((ops & 7) == 0 && ((ops >> 3) & 7) == 0);
      bool late = (depth_bits >> 5) & 3;
      // a late draw is shaded wherever it covers a sample, so it is never rejected
      bool may_reject = test && !late && stencil_keeps;
      uint32_t func = depth_bits & 7;
      std::vector<Quad> quads = raster(pass, id, tx, ty);
      std::vector<uint32_t> block_lo(size_t(pb), kDepthMax);
      std::vector<uint32_t> block_hi(size_t(pb), 0);
      std::vector<bool> block_missing(size_t(pb), false);
      std::vector<bool> block_rejectable(size_t(pb), true);
      for (const Quad& q : quads) {
        int block = (q.qy / 4) * pb_axis + q.qx / 4;
        auto it = got.find(std::make_tuple(id, q.qx, q.qy));
        for (int i = 0; i < 16; ++i) {
          if (!((q.coverage >> i) & 1)) continue;
          if (!fails_everywhere(func, q.depth[i], lo[size_t(block)], hi[size_t(block)])) {
            block_rejectable[size_t(block)] = false;
          }
          block_lo[size_t(block)] = std::min(block_lo[size_t(block)], shader_depth ? 0u : q.depth[i]);
          block_hi[size_t(block)] = std::max(block_hi[size_t(block)], shader_depth ? kDepthMax : q.depth[i]);
        }
        if (it == got.end()) {
          block_missing[size_t(block)] = true;
          if (verbose_) {
            std::printf("missing prim %d quad (%d,%d) block %d coverage %04x depth0 %06x\n", id, q.qx, q.qy, block,
                        q.coverage, q.depth[0]);
          }
          continue;
        }
        if (verbose_) std::printf("seen prim %d quad (%d,%d) block %d\n", id, q.qx, q.qy, block);
        const Quad& g = it->second;
        bool same = g.coverage == q.coverage;
        for (int i = 0; i < 16 && same; ++i) same = g.depth[i] == q.depth[i];
        for (int i = 0; i < 8 && same; ++i) same = g.bary[i] == q.bary[i];
        if (!same && mismatches_ < 10) {
          ++mismatches_;
          env_.error(strf("tile (%d,%d) prim %d quad (%d,%d): coverage %04x expected %04x, depth0 %06x/%06x, "
                          "b1 %08x/%08x b2 %08x/%08x",
                          tx, ty, id, q.qx, q.qy, g.coverage, q.coverage, g.depth[0], q.depth[0], g.bary[0],
                          q.bary[0], g.bary[1], q.bary[1]));
        } else if (!same) {
          env_.error("quad mismatch");
        }
        got.erase(it);
      }
      for (int k = 0; k < pb; ++k) {
        if (!block_missing[size_t(k)]) continue;
        if (may_reject && block_rejectable[size_t(k)]) {
          ++rejected_blocks_;
          // the whole block goes: no quad of it may have been sent
          for (const Quad& q : quads) {
            if ((q.qy / 4) * pb_axis + q.qx / 4 != k) continue;
            env_.check(got.find(std::make_tuple(id, q.qx, q.qy)) == got.end(), "part of a rejected block sent");
          }
        } else {
          env_.error(strf("tile (%d,%d) prim %d: quads of block %d missing (func %u, bounds %06x..%06x)", tx, ty,
                          id, k, func, lo[size_t(k)], hi[size_t(k)]));
        }
      }
      // a depth-writing primitive widens the blocks it was sent to; a rejected
      // block's samples all fail, so they write nothing
      for (int k = 0; k < pb; ++k) {
        if (!writes || block_missing[size_t(k)] || block_lo[size_t(k)] > block_hi[size_t(k)]) continue;
        lo[size_t(k)] = std::min(lo[size_t(k)], block_lo[size_t(k)]);
        hi[size_t(k)] = std::max(hi[size_t(k)], block_hi[size_t(k)]);
      }
    }
    for (const auto& left : got) {
      env_.error(strf("tile (%d,%d): unexpected quad of prim %d at (%d,%d) coverage %04x", tx, ty,
                      std::get<0>(left.first), std::get<1>(left.first), std::get<2>(left.first),
                      left.second.coverage));
    }
  }

  bool pending(const PassData* pass) const {
    for (const auto& t : expected_tiles_) {
      if (t.first == pass) return true;
    }
    return false;
  }

  bool finished() const {
    return expected_tiles_.empty() && pending_descriptors_.empty() && top_.walk_quiet && top_.pfetch_quiet &&
           top_.rast_quiet;
  }

  void abort_now() {
    abort_ = true;
    expected_tiles_.clear();
    pending_descriptors_.clear();
    in_tile_ = false;
    have_set_ = false;
    credit_queue_.clear();
    for (int s = 0; s < 2; ++s) {
      for (auto& t : ready_at_[s]) t = 0;
    }
  }

  void end_abort() {
    abort_ = false;
    restart_sets();
  }

  chd::Env& env_;
  Vchd_be_front_bench& top_;
  Config cfg_;
  cm::Model model_;
  chd::Memory mem_;

  std::deque<PassData> passes_;
  std::deque<const PassData*> pending_descriptors_;
  std::deque<std::pair<const PassData*, std::pair<int, int>>> expected_tiles_;
  const PassData* buffer_pass_[2] = {nullptr, nullptr};

  double coarse_ready_ = 0.8;
  int coarse_latency_ = 12;
  std::deque<std::pair<uint64_t, std::vector<uint32_t>>> coarse_queue_;
  int coarse_outstanding_ = 0;

  double sink_ready_ = 0.85;
  double wide_bounds_ = 0.3;
  int ready_delay_ = 30;
  int store_delay_ = 60;
  std::array<std::array<uint32_t, 16>, 2> bounds_min_{};
  std::array<std::array<uint32_t, 16>, 2> bounds_max_{};
  std::array<std::array<uint64_t, 16>, 2> ready_at_{};
  struct Prepared {
    std::vector<uint32_t> lo;
    std::vector<uint32_t> hi;
    std::vector<uint64_t> ready;
  };
  struct SetState {
    std::vector<Prepared> prepared;  // k-th preparation, for the set's k-th tile
    std::vector<uint64_t> ends;      // when the k-th tile's store may finish
    size_t begins = 0;
    size_t stored = 0;
    size_t done = 0;                 // tile-done pulses
  };
  SetState sets_[2];
  size_t tile_index_ = 0;
  struct Widen {
    int set;
    int block;
    uint32_t lo;
    uint32_t hi;
  };
  std::vector<Widen> widen_;
  std::vector<Widen> widen_held_;
  std::vector<int> done_;
  std::deque<std::pair<uint64_t, int>> credit_queue_;

  bool abort_ = false;
  bool in_tile_ = false;
  bool have_set_ = false;
  int last_set_ = 0;
  int cur_set_ = 0;
  const PassData* cur_pass_ = nullptr;
  std::pair<int, int> cur_tile_;
  std::vector<Quad> got_;
  std::vector<int> got_order_;

  bool verbose_ = false;
  uint64_t first_beat_ = 0;
  uint64_t last_beat_ = 0;
  uint64_t quads_ = 0;
  uint64_t tiles_done_ = 0;
  uint64_t rejected_blocks_ = 0;
  int mismatches_ = 0;
  int faults_ = 0;
  uint32_t last_fault_addr_ = 0;
};

// adapter so that the environment calls the bench each cycle
class Driver : public chd::Component {
 public:
  Driver(chd::Env& env, FrontBench& bench) : Component(env, "front"), bench_(bench) {}
  void drive() override { bench_.drive(); }
  void sample() override {
    bench_.sample();
    if (bench_.top_.rast_valid && bench_.top_.rast_ready) env_.progress();
    if (bench_.top_.be_coarse_req_valid && bench_.top_.be_coarse_req_ready) env_.progress();
  }
  void commit() override { bench_.commit(); }
  void reset() override { bench_.reset_inputs(); }
  void check_in_reset() override {
    env_.check(!bench_.top_.rast_valid && !bench_.top_.m_arvalid && !bench_.top_.be_coarse_req_valid &&
                   !(bench_.top_.fe_pass_valid && bench_.top_.fe_pass_ready),
               "outputs active in reset");
  }
  std::string outstanding() const override {
    return strf("%zu tiles expected, %zu descriptors", bench_.expected_tiles_.size(),
                bench_.pending_descriptors_.size());
  }

 private:
  FrontBench& bench_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  chd::Env env(argc, argv);
  auto top = std::make_unique<Vchd_be_front_bench>();
  env.clk = Sig(top->clk);
  env.rst_n = Sig(top->rst_n);
  env.eval = [&]() { top->eval(); };

  Config cfg;
  cfg.tile = int(env.args.num("tile", 32));
  cfg.prims = int(env.args.num("prims", 2048));
  cfg.samples = int(env.args.num("samples", 4));
  cfg.lanes = int(env.args.num("lanes", 2));

  FrontBench bench(env, *top, cfg);
  bench.verbose_ = env.args.num("verbose", 0) != 0;
  Driver driver(env, bench);

  chd::AxiBinding axi;
  axi.arvalid = Sig(top->m_arvalid);
  axi.arready = Sig(top->m_arready);
  axi.arid = Sig(top->m_arid);
  axi.araddr = Sig(top->m_araddr);
  axi.arlen = Sig(top->m_arlen);
  axi.arsize = Sig(top->m_arsize);
  axi.arburst = Sig(top->m_arburst);
  axi.rvalid = Sig(top->m_rvalid);
  axi.rready = Sig(top->m_rready);
  axi.rid = Sig(top->m_rid);
  axi.rdata = Sig(top->m_rdata);
  axi.rresp = Sig(top->m_rresp);
  axi.rlast = Sig(top->m_rlast);
  chd::AxiSlave slave(env, "be_axi", bench.mem_, axi);
  slave.cfg.read_latency = int(env.args.num("latency", 60));
  slave.randomize(0.8, 0.8);

  std::string test = env.test.empty() ? "random" : env.test;
  int count = int(env.args.num("count", 60));
  int width = int(env.args.num("width", 0));
  int height = int(env.args.num("height", 0));
  const uint32_t base0 = 0x01000000;
  const uint32_t base1 = 0x03000000;

  if (test == "stall") {
    bench.sink_ready_ = 0.3;
    bench.coarse_ready_ = 0.4;
    slave.randomize(0.4, 0.4);
  }
  if (test == "hiz" || test == "hiz_pending") bench.wide_bounds_ = 0.0;
  if (env.args.has("wide")) bench.wide_bounds_ = env.args.real("wide", 0.3);

  env.reset(8);
  bench.restart_sets();

  auto rand_size = [&](int fixed, int limit) { return fixed ? fixed : int(env.rng.range(1, limit)); };
  auto run_passes = [&](int passes, int first_number) {
    for (int i = 0; i < passes; ++i) {
      int number = first_number + i;
      int buffer = number & 1;
      bool first = i == 0;
      bool last = i == passes - 1;
      uint32_t base = buffer ? base1 : base0;
      PassData pass = test == "hiz_pending"
                          ? bench.make_pending_pass(number, buffer, first, last, base, rand_size(width, 24),
                                                    rand_size(height, 24), count / 2)
                          : bench.make_pass(number, buffer, first, last, base, rand_size(width, 240),
                                            rand_size(height, 180), count, int(env.rng.range(1, 6)));
      // a pass region is rewritten only after the back end is done with it
      if (i >= 2) {
        const PassData* older = &bench.passes_[bench.passes_.size() - 2];
        if (!env.run_until([&]() { return !bench.pending(older); }, 2000000, "previous pass on the buffer")) {
          break;
        }
      }
      bench.store_pass(pass, true);
      bench.queue_pass(pass);
    }
    env.run_until([&]() { return bench.finished(); }, 2000000, "every tile of the passes");
  };

  if (test == "random" || test == "stall" || test == "hiz" || test == "hiz_pending" || test == "size") {
    run_passes(int(env.args.num("passes", 2)), int(env.rng.range(0, 255)));
  } else if (test == "rate") {
    // two opaque layers over the whole target with a sink that never stalls:
    // rast must keep close to two quads a clock
    bench.sink_ready_ = 1.0;
    bench.ready_delay_ = 0;
    bench.store_delay_ = 1;
    bench.wide_bounds_ = 1.0;
    slave.randomize(1.0, 1.0);
    bench.restart_sets();
    PassData pass = bench.make_layers(0, base0, rand_size(width, 256), rand_size(height, 256),
                                      int(env.args.num("layers", 2)));
    bench.store_pass(pass, false);
    bench.queue_pass(pass);
    env.run_until([&]() { return bench.finished(); }, 2000000, "every tile of the layers");
    double span = double(bench.last_beat_ - bench.first_beat_ + 1);
    double rate = double(bench.quads_) / span;
    env.figure("rast_quads_per_clock", strf("%.3f", rate));
    double target = cfg.lanes * 7.0 / 8.0;
    env.check(rate >= target, strf("rast gives %.3f quads a clock, below %.3f", rate, target));
  } else if (test == "reuse") {
    // two passes on one buffer after each other: the same ids name other triangles
    int passes = int(env.args.num("passes", 4));
    for (int i = 0; i < passes; ++i) {
      PassData pass = bench.make_pass(250 + i, 0, i == 0, i == passes - 1, base0, rand_size(width, 160),
                                      rand_size(height, 120), count, 4);
      bench.store_pass(pass, true);
      bench.queue_pass(pass);
      env.run_until([&]() { return bench.finished(); }, 2000000, "pass on buffer 0");
    }
  } else if (test == "reset") {
    // reset in the middle of traffic, then a clean pass from the first cycle after it
    int rounds = int(env.args.num("rounds", 3));
    for (int round = 0; round < rounds && !env.stopped(); ++round) {
      PassData pass = bench.make_pass(round * 2, 0, true, false, base0, rand_size(width, 200),
                                      rand_size(height, 160), count, 3);
      bench.store_pass(pass, true);
      bench.queue_pass(pass);
      uint64_t stop_at = env.cycle + uint64_t(env.rng.range(20, 3000));
      env.run_until([&]() { return env.cycle >= stop_at || bench.finished(); }, 400000, "reset point");
      bench.abort_now();
      bench.abort_ = false;
      bench.coarse_queue_.clear();
      bench.coarse_outstanding_ = 0;
      env.reset(int(env.rng.range(1, 6)));
      bench.buffer_pass_[0] = bench.buffer_pass_[1] = nullptr;
      bench.restart_sets();
      PassData again = bench.make_pass(round * 2 + 1, 0, true, true, base0, rand_size(width, 200),
                                       rand_size(height, 160), count, 3);
      bench.store_pass(again, true);
      bench.queue_pass(again);
      env.run_until([&]() { return bench.finished(); }, 2000000, "pass after the reset");
    }
  } else if (test == "abort" || test == "bus_error") {
    int rounds = int(env.args.num("rounds", 3));
    for (int round = 0; round < rounds && !env.stopped(); ++round) {
      PassData pass = bench.make_pass(round * 2, 0, true, false, base0, rand_size(width, 200),
                                      rand_size(height, 160), count, 3);
      bench.store_pass(pass, true);
      if (test == "bus_error") {
        chd::AxiErrorRule rule;
        rule.lo = base0;
        rule.hi = base0 + 0x00400000;
        rule.writes = false;
        rule.skip = int(env.rng.range(0, 20));
        rule.count = 1;
        rule.resp = env.rng.chance(0.5) ? 2 : 3;
        slave.error_rules = {rule};
      }
      bench.queue_pass(pass);
      uint64_t stop_at = env.cycle + uint64_t(env.rng.range(50, 3000));
      if (test == "bus_error") {
        env.run_until([&]() { return bench.faults_ > 0 || bench.finished(); }, 400000, "bus fault");
      } else {
        env.run_until([&]() { return env.cycle >= stop_at || bench.finished(); }, 400000, "abort point");
      }
      bench.abort_now();
      uint64_t start = env.cycle;
      env.run_until([&]() {
        return top->walk_quiet && top->pfetch_quiet && top->rast_quiet && slave.quiet() && env.cycle > start + 2;
      },
                    5000, "quiet after abort");
      env.check(env.cycle - start < 2000, strf("abort took %llu cycles", (unsigned long long)(env.cycle - start)));
      env.ticks(3);
      bench.end_abort();
      slave.error_rules.clear();
      bench.buffer_pass_[0] = bench.buffer_pass_[1] = nullptr;
      // a clean pass after the abort must come out whole
      PassData again = bench.make_pass(round * 2 + 1, 0, true, true, base0, rand_size(width, 200),
                                       rand_size(height, 160), count, 3);
      bench.store_pass(again, true);
      bench.queue_pass(again);
      env.run_until([&]() { return bench.finished(); }, 2000000, "pass after the abort");
    }
    if (test == "bus_error") env.check(bench.faults_ > 0, "no bus fault reported");
  } else {
    env.error("unknown test " + test);
  }

  env.figure("tiles", strf("%llu", (unsigned long long)bench.tiles_done_));
  env.figure("quads", strf("%llu", (unsigned long long)bench.quads_));
  env.figure("blocks_rejected_by_depth", strf("%llu", (unsigned long long)bench.rejected_blocks_));
  env.figure("read_bursts", strf("%llu", (unsigned long long)slave.read_bursts));
  return env.finish();
}
