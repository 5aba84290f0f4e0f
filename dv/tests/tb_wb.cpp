// unit bench of chd_wb with chd_blend: block-by-block release, loads and
// stores of the sample surfaces, resolve, window checks, bus errors, abort
#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vchd_wb_bench.h"
#include "axi_mem.h"
#include "color_ref.h"
#include "sim.h"

using chd::Sig;
namespace fp = chd::fp;
namespace cr = color_ref;

namespace {

constexpr int kBegin = 1;
constexpr int kEnd = 2;
constexpr uint8_t kFill = 0xA5;

struct Target {
  int width = 0, height = 0, format = 0;
  bool depth_store = false;
  uint32_t color_base = 0, color_pitch = 0, depth_base = 0, scratch_color = 0, scratch_depth = 0;
  uint16_t clear[4] = {0, 0, 0, 0};
  uint32_t clear_depth = 0;
  uint32_t word(int i) const {
    switch (i) {
      case 0: return uint32_t(width - 1) | (uint32_t(height - 1) << 16);
      case 1: return uint32_t(format) | (depth_store ? 4u : 0u);
      case 2: return color_base;
      case 3: return color_pitch;
      case 4: return depth_base;
      case 5: return scratch_color;
      case 6: return scratch_depth;
      case 7: return uint32_t(clear[0]) | (uint32_t(clear[1]) << 16);
      case 8: return uint32_t(clear[2]) | (uint32_t(clear[3]) << 16);
      default: return clear_depth;
    }
  }
};

struct Quad {
  int tile = 0;
  int qx = 0, qy = 0;
  int coverage = 0;
  uint16_t color[16];
  cr::Draw draw;
  uint64_t state_low = 0, state_high = 0;
  uint32_t depth[16];
  uint64_t release = 0;
};

struct Tile {
  int frame = 0, pass = 0, number = 0, buffer = 0, serial = 0;
  bool first = false, last = false, final_tile = false;
  int tx = 0, ty = 0, set = 0;
  std::vector<std::vector<int>> block_quads;  // quad indexes per block, emission order
  std::vector<int> handed;                    // quad indexes in hand-over order
  bool begun = false, ended = false;
};

struct Frame {
  Target rt;
  int passes = 1;
};

struct Token {
  uint64_t due;
  int kind;
  int tile;
};

struct ZsRead {
  uint64_t due;
  int set, qx, qy;
};

struct Fault {
  uint64_t cycle;
  int code, pass;
  uint32_t addr;
};

int log2i(int v) {
  int b = 0;
  while ((1 << b) < v) ++b;
  return b;
}

uint16_t pick_half(chd::Rng& rng) {
  static const uint16_t kSpecial[] = {0x0000, 0x8000, 0x0001, 0x83FF, 0x3C00, 0xBC00, 0x7BFF, 0x7C00,
                                      0xFC00, 0x7E00, 0x4000, 0x3800, 0x3BFF, 0x2000, 0x0400, 0x5000};
  if (rng.chance(0.1)) return kSpecial[rng.range(0, 15)];
  return uint16_t(((rng.range(0, 6) + 8) << 10) | rng.range(0, 1023));
}

}  // namespace

class WbBench : public chd::Component {
 public:
  WbBench(chd::Env& env, Vchd_wb_bench& top, int tile, int samples, int lanes)
      : chd::Component(env, "wb_bench"), top_(top), tile_(tile), samples_(samples), lanes_(lanes) {
    qpa_ = tile / 2;
    blocks_axis_ = tile / 8;
    blocks_ = blocks_axis_ * blocks_axis_;
    coord_w_ = log2i(qpa_);
    tile_coord_w_ = log2i(2048 / tile);
    qs_ = 4 * samples;
    for (int s = 0; s < 2; ++s) {
      zs_[s].assign(size_t(qpa_ * qpa_), std::vector<uint32_t>(size_t(qs_), 0));
      zs_cleared_[s].assign(size_t(qpa_ * qpa_), false);
      zs_clear_value_[s].assign(size_t(blocks_), 0);
    }
    in_flight_.assign(size_t(2 * blocks_), 0);
    ready_seen_.assign(size_t(2 * blocks_), false);
  }

  // scene
  std::vector<Frame> frames;
  std::vector<Tile> tiles;
  std::vector<Quad> quads;
  int next_tile = 0;
  uint32_t window_base = 0, window_limit = 0xFFFFFFFFu;
  double p_valid = 0.9, p_zs_ready = 0.8;
  int max_delay = 60;
  // zs read latency; with a sweep period it steps through 2 to 13 cycles
  uint64_t zs_sweep = 0;
  bool abort = false;
  uint64_t abort_at = 0;  // raise fe_abort at this cycle when nonzero
  std::vector<Fault> faults;
  std::vector<int> releases;
  int credits[2] = {2, 2};
  int zs_breaches = 0;
  uint64_t trace_from = 0, trace_to = 0;
  struct Aw {
    uint32_t addr;
    int len, id;
  };
  std::vector<Aw> aw_log;

  bool rast_idle() const { return next_tile >= int(tiles.size()) && phase_ == 0; }
  bool lanes_empty() const {
    for (int l = 0; l < 2; ++l)
      if (!lane_[l].empty()) return false;
    return true;
  }

  void drive() override {
    top_.fe_abort = abort;
    top_.fe_rt_win_base = window_base;
    top_.fe_rt_win_limit = window_limit;
    // tile tokens that have reached zs
    top_.zs_tile_valid = 0;
    if (!tokens_.empty() && tokens_.front().due <= env_.cycle) {
      const Token& t = tokens_.front();
      const Tile& tl = tiles[size_t(t.tile)];
      const Target& rt = frames[size_t(tl.frame)].rt;
      top_.zs_tile_valid = 1;
      top_.zs_tile_kind = t.kind;
      top_.zs_tile_set = tl.set;
      top_.zs_tile_x = tl.tx;
      top_.zs_tile_y = tl.ty;
      top_.zs_tile_pass = tl.number;
      top_.zs_tile_first = tl.first;
      top_.zs_tile_last = tl.last;
      top_.zs_tile_buffer = tl.buffer;
      top_.zs_tile_final = tl.final_tile;
      Sig rt_sig(top_.zs_tile_rt);
      for (int w = 0; w < 10; ++w) rt_sig.set_word(w, rt.word(w));
    }
    top_.rast_tile_done_valid = done_pulse_;
    top_.rast_tile_done_set = done_set_;
    // retired quads
    Sig valid(top_.zs_blend_valid), set(top_.zs_blend_set), x(top_.zs_blend_quad_x), y(top_.zs_blend_quad_y);
    Sig cov(top_.zs_blend_coverage), color(top_.zs_blend_color), state(top_.zs_blend_state);
    Sig constant(top_.zs_blend_blend_const);
    valid.set(0);
    for (int l = 0; l < lanes_; ++l) {
      // a quad once offered stays offered until it is taken
      if (lane_[l].empty() || (!offered_[l] && !env_.rng.chance(p_valid))) continue;
      const Quad& q = quads[size_t(lane_[l].front())];
      if (q.release > env_.cycle) continue;
      valid.set_bits(l, 1, 1);
      set.set_bits(l, 1, uint64_t(tiles[size_t(q.tile)].set));
      x.set_bits(l * coord_w_, coord_w_, uint64_t(q.qx));
      y.set_bits(l * coord_w_, coord_w_, uint64_t(q.qy));
      cov.set_bits(l * 16, 16, uint64_t(q.coverage));
      for (int i = 0; i < 16; ++i) color.set_bits(l * 256 + 16 * i, 16, q.color[i]);
      state.set_bits(l * 71, 64, q.state_low);
      state.set_bits(l * 71 + 64, 7, q.state_high);
      for (int c = 0; c < 4; ++c) constant.set_bits(l * 64 + 16 * c, 16, q.draw.k[c]);
    }
    Sig idle(top_.zs_block_idle);
    for (int i = 0; i < 2 * blocks_; ++i) idle.set_bits(i, 1, in_flight_[size_t(i)] == 0);
    // depth tile buffer ports
    Sig rd_ready(top_.zs_wb_rd_ready), rd_valid(top_.zs_wb_rd_valid), rd_data(top_.zs_wb_rd_data);
    Sig wr_ready(top_.zs_wb_wr_ready);
    rd_valid.set(0);
    for (int b = 0; b < 2; ++b) {
      rd_ready.set_bits(b, 1, env_.rng.chance(p_zs_ready));
      wr_ready.set_bits(b, 1, env_.rng.chance(p_zs_ready));
      if (!zs_reads_[b].empty() && zs_reads_[b].front().due <= env_.cycle) {
        const ZsRead& r = zs_reads_[b].front();
        rd_valid.set_bits(b, 1, 1);
        const size_t word = size_t(r.qy * qpa_ + r.qx);
        for (int s = 0; s < qs_; ++s) {
          uint32_t v = zs_cleared_[r.set][word] ? zs_clear_value_[r.set][size_t(block_of(r.qx, r.qy))]
                                                : zs_[r.set][word][size_t(s)];
          rd_data.set_bits(b * qs_ * 32 + 32 * s, 32, v);
        }
      }
    }
  }

  void sample() override {
    Sig valid(top_.zs_blend_valid), ready(top_.blend_ready);
    for (int l = 0; l < lanes_; ++l) {
      lane_fire_[l] = valid.bits(l, 1) && ready.bits(l, 1);
      offered_[l] = valid.bits(l, 1) && !ready.bits(l, 1);
    }
    Sig rd_valid(top_.wb_zs_rd_valid), rd_ready(top_.zs_wb_rd_ready), rd_set(top_.wb_zs_rd_set);
    Sig rd_x(top_.wb_zs_rd_quad_x), rd_y(top_.wb_zs_rd_quad_y);
    Sig resp(top_.zs_wb_rd_valid);
    Sig wr_valid(top_.wb_zs_wr_valid), wr_ready(top_.zs_wb_wr_ready), wr_set(top_.wb_zs_wr_set);
    Sig wr_x(top_.wb_zs_wr_quad_x), wr_y(top_.wb_zs_wr_quad_y), wr_data(top_.wb_zs_wr_data);
    Sig wr_mask(top_.wb_zs_wr_mask);
    for (int b = 0; b < 2; ++b) {
      resp_fire_[b] = resp.bits(b, 1);
      rd_fire_[b] = rd_valid.bits(b, 1) && rd_ready.bits(b, 1);
      if (rd_fire_[b]) {
        const uint64_t latency = zs_sweep ? 2 + env_.cycle / zs_sweep % 12 : 2;
        rd_req_[b] = {env_.cycle + latency, int(rd_set.bits(b, 1)), int(rd_x.bits(b * coord_w_, coord_w_)),
                      int(rd_y.bits(b * coord_w_, coord_w_))};
        if ((rd_req_[b].qx & 1) != b) env_.error("zs store read on the wrong bank");
      }
      wr_fire_[b] = wr_valid.bits(b, 1) && wr_ready.bits(b, 1);
      if (wr_fire_[b]) {
        wr_set_[b] = int(wr_set.bits(b, 1));
        wr_x_[b] = int(wr_x.bits(b * coord_w_, coord_w_));
        wr_y_[b] = int(wr_y.bits(b * coord_w_, coord_w_));
        wr_mask_[b] = uint32_t(wr_mask.bits(b * qs_, qs_));
        for (int s = 0; s < qs_; ++s) wr_data_[b][s] = uint32_t(wr_data.bits(b * qs_ * 32 + 32 * s, 32));
      }
    }
    clear_fire_ = top_.wb_zs_clear_valid;
    clear_set_ = top_.wb_zs_clear_set;
    clear_block_ = top_.wb_zs_clear_block;
    clear_load_ = top_.wb_zs_clear_load;
    clear_value_ = top_.wb_zs_clear_value;
    credit_ = top_.wb_tile_credit_valid;
    credit_set_ = top_.wb_tile_credit_set;
    release_ = top_.be_release_valid;
    release_buffer_ = top_.be_release_buffer;
    fault_ = top_.wb_fault_valid;
    fault_code_ = top_.wb_fault_code;
    fault_pass_ = top_.wb_fault_pass;
    fault_addr_ = top_.wb_fault_addr;
    if (top_.wb_awvalid && top_.wb_awready) aw_log.push_back({top_.wb_awaddr, int(top_.wb_awlen), int(top_.wb_awid)});
    if (env_.cycle >= trace_from && env_.cycle < trace_to) {
      if (top_.wb_awvalid && top_.wb_awready)
        env_.info(chd::strf("aw 0x%x len %d", top_.wb_awaddr, top_.wb_awlen));
      if (top_.wb_wvalid && top_.wb_wready) env_.info(chd::strf("w last %d strb %08x", top_.wb_wlast, top_.wb_wstrb));
    }
    Sig ready_bits(top_.wb_block_ready);
    for (int i = 0; i < 2 * blocks_; ++i) ready_next_[size_t(i)] = ready_bits.bits(i, 1);
  }

  void commit() override {
    if (!tokens_.empty() && tokens_.front().due < env_.cycle) tokens_.pop_front();
    done_pulse_ = 0;
    // hand-over to blend
    for (int l = 0; l < lanes_; ++l) {
      if (!lane_fire_[l]) continue;
      const int qi = lane_[l].front();
      lane_[l].pop_front();
      const Quad& q = quads[size_t(qi)];
      Tile& t = tiles[size_t(q.tile)];
      t.handed.push_back(qi);
      --in_flight_[size_t(t.set * blocks_ + block_of(q.qx, q.qy))];
    }
    // depth tile buffer
    for (int b = 0; b < 2; ++b) {
      if (resp_fire_[b] && !zs_reads_[b].empty()) zs_reads_[b].pop_front();
      if (rd_fire_[b]) {
        check_idle(rd_req_[b].set, rd_req_[b].qx, rd_req_[b].qy, "zs store read");
        zs_reads_[b].push_back(rd_req_[b]);
      }
      if (wr_fire_[b]) {
        check_idle(wr_set_[b], wr_x_[b], wr_y_[b], "zs load write");
        auto& w = zs_[wr_set_[b]][size_t(wr_y_[b] * qpa_ + wr_x_[b])];
        for (int s = 0; s < qs_; ++s)
          if ((wr_mask_[b] >> s) & 1) w[size_t(s)] = wr_data_[b][s];
      }
    }
    if (clear_fire_) {
      check_block_idle(clear_set_, clear_block_, "zs clear");
      const int bx = clear_block_ % blocks_axis_, by = clear_block_ / blocks_axis_;
      for (int qy = by * 4; qy < by * 4 + 4; ++qy)
        for (int qx = bx * 4; qx < bx * 4 + 4; ++qx) zs_cleared_[clear_set_][size_t(qy * qpa_ + qx)] = !clear_load_;
      if (!clear_load_) zs_clear_value_[clear_set_][size_t(clear_block_)] = clear_value_;
    }
    if (credit_) {
      if (abort) env_.error("tile credit during the abort");
      ++credits[credit_set_];
      if (credits[credit_set_] > 2) env_.error("more than two tile credits for a set");
    }
    if (release_) {
      if (abort) env_.error("buffer released during the abort");
      releases.push_back(release_buffer_);
    }
    if (fault_) faults.push_back({env_.cycle, int(fault_code_), int(fault_pass_), fault_addr_});
    if (abort_at && env_.cycle >= abort_at) abort = true;
    if (abort) {
      credits[0] = credits[1] = 2;
      if (phase_ != 0) {
        phase_ = 0;
        ++next_tile;
      }
      next_tile = int(tiles.size());
    } else {
      rast();
    }
    ready_seen_ = ready_next_;
  }

  std::string outstanding() const override {
    return chd::strf("tile %d/%zu phase %d, lanes %zu/%zu, credits %d/%d, wb_quiet %d blend_quiet %d", next_tile,
                     tiles.size(), phase_, lane_[0].size(), lane_[1].size(), credits[0], credits[1], top_.wb_quiet,
                     top_.blend_quiet);
  }

  int block_of(int qx, int qy) const { return (qy / 4) * blocks_axis_ + qx / 4; }

 private:
  void check_idle(int set, int qx, int qy, const char* what) {
    check_block_idle(set, block_of(qx, qy), what);
  }
  void check_block_idle(int set, int block, const char* what) {
    if (in_flight_[size_t(set * blocks_ + block)] != 0) {
      ++zs_breaches;
      env_.error(chd::strf("%s of set %d block %d with quads in flight", what, set, block));
    }
  }

  // rast: tiles in order, a block's quads after its ready bit, two a clock
  void rast() {
    if (next_tile >= int(tiles.size())) return;
    Tile& t = tiles[size_t(next_tile)];
    if (phase_ == 0) {
      if (credits[t.set] == 0) return;
      // a pass buffer is handed over again only after its release
      if (int(releases.size()) < t.serial - 1) return;
      --credits[t.set];
      tokens_.push_back({env_.cycle + 2, kBegin, next_tile});
      t.begun = true;
      phase_ = 1;
      block_ = 0;
      quad_ = 0;
      return;
    }
    if (phase_ == 1) {
      while (block_ < blocks_ && quad_ >= int(t.block_quads[size_t(block_)].size())) {
        ++block_;
        quad_ = 0;
      }
      if (block_ >= blocks_) {
        tokens_.push_back({env_.cycle + 2, kEnd, next_tile});
        t.ended = true;
        done_pulse_ = 1;
        done_set_ = t.set;
        phase_ = 0;
        ++next_tile;
        return;
      }
      if (!ready_seen_[size_t(t.set * blocks_ + block_)]) return;
      const auto& list = t.block_quads[size_t(block_)];
      int used_lane_mask = 0;
      for (int n = 0; n < lanes_ && quad_ < int(list.size()); ++n) {
        Quad& q = quads[size_t(list[size_t(quad_)])];
        const int lane = lanes_ == 2 ? (q.qx & 1) : 0;
        if (used_lane_mask & (1 << lane)) break;
        used_lane_mask |= 1 << lane;
        q.release = env_.cycle + 1 + uint64_t(env_.rng.range(0, max_delay));
        if (!lane_[lane].empty()) q.release = std::max(q.release, quads[size_t(lane_[lane].back())].release);
        lane_[lane].push_back(list[size_t(quad_)]);
        ++in_flight_[size_t(t.set * blocks_ + block_)];
        // early depth test result written at once
        auto& w = zs_[t.set][size_t(q.qy * qpa_ + q.qx)];
        const size_t word = size_t(q.qy * qpa_ + q.qx);
        if (zs_cleared_[t.set][word]) {
          for (int s = 0; s < qs_; ++s) w[size_t(s)] = zs_clear_value_[t.set][size_t(block_)];
          zs_cleared_[t.set][word] = false;
        }
        for (int p = 0; p < 4; ++p)
          for (int s = 0; s < samples_; ++s) {
            const int bit = samples_ == 1 ? 4 * p : 4 * p + s;
            if ((q.coverage >> bit) & 1) w[size_t(p * samples_ + s)] = q.depth[p * samples_ + s];
          }
        ++quad_;
      }
    }
  }

  Vchd_wb_bench& top_;
  int tile_, samples_, lanes_, qpa_, blocks_axis_, blocks_, coord_w_, tile_coord_w_, qs_;
  int phase_ = 0, block_ = 0, quad_ = 0;
  std::deque<Token> tokens_;
  std::deque<int> lane_[2];
  std::vector<int> in_flight_;
  std::vector<bool> ready_seen_, ready_next_ = std::vector<bool>(64, false);
  std::vector<std::vector<uint32_t>> zs_[2];
  std::vector<bool> zs_cleared_[2];
  std::vector<uint32_t> zs_clear_value_[2];
  std::deque<ZsRead> zs_reads_[2];
  ZsRead rd_req_[2];
  bool offered_[2] = {false, false};
  bool lane_fire_[2] = {false, false}, rd_fire_[2] = {false, false}, resp_fire_[2] = {false, false};
  bool wr_fire_[2] = {false, false};
  int wr_set_[2] = {0, 0}, wr_x_[2] = {0, 0}, wr_y_[2] = {0, 0};
  uint32_t wr_mask_[2] = {0, 0}, wr_data_[2][16];
  bool clear_fire_ = false, clear_load_ = false;
  int clear_set_ = 0, clear_block_ = 0;
  uint32_t clear_value_ = 0;
  bool credit_ = false, release_ = false, fault_ = false;
  int credit_set_ = 0, release_buffer_ = 0;
  uint32_t fault_code_ = 0, fault_pass_ = 0, fault_addr_ = 0;
  int done_pulse_ = 0, done_set_ = 0;
};

namespace {

// sample surface layout of the specification
uint64_t sample_pitch(const Target& rt, int samples, int bytes) {
  return uint64_t((rt.width + 15) / 16 * 16) * uint64_t(samples) * uint64_t(bytes);
}

struct Reference {
  chd::Memory mem;
  std::vector<std::pair<uint64_t, uint64_t>> ranges;
};

void done_both_target(int index, Target& rt, chd::Rng& rng);

}  // namespace

int main(int argc, char** argv) {
  chd::Env env(argc, argv);
  auto top = std::make_unique<Vchd_wb_bench>();
  env.clk = Sig(top->clk);
  env.rst_n = Sig(top->rst_n);
  Vchd_wb_bench* model = top.get();
  env.eval = [model] { model->eval(); };

  const int tile = int(env.args.num("tile_size", 32));
  const int samples = int(env.args.num("samples", 4));
  const int lanes = int(env.args.num("quads_per_clock", 2));
  const std::string test = env.test.empty() ? "frames" : env.test;
  const int frame_count = int(env.args.num("frames", 3));
  const int max_size = int(env.args.num("max_size", 160));
  chd::Rng& rng = env.rng;

  chd::Memory mem;
  chd::AxiBinding bind;
  CHD_BIND_AXI(bind, model, wb_);
  chd::AxiSlave axi(env, "be_master", mem, bind);
  axi.cfg.read_latency = int(env.args.num("latency", 40));
  axi.cfg.write_latency = int(env.args.num("latency", 40));
  const double p_ready = env.args.real("ready", 0.8);
  axi.randomize(p_ready, p_ready);
  WbBench bench(env, *model, tile, samples, lanes);
  bench.p_valid = env.args.real("valid", 0.9);
  bench.max_delay = int(env.args.num("delay", 60));
  bench.trace_from = uint64_t(env.args.num("trace_from", 0));
  bench.trace_to = uint64_t(env.args.num("trace_to", 0));
  if (test == "done_both") bench.zs_sweep = uint64_t(env.args.num("sweep", 700));

  // frames, passes and tiles
  uint32_t next_base = 0x01000000u;
  auto place = [&](uint64_t bytes) {
    uint32_t base = next_base;
    next_base += uint32_t((bytes + 0x10000 + 4095) & ~uint64_t(4095)) + 0x40 * uint32_t(rng.range(0, 63));
    return base;
  };
  int pass_number = int(rng.range(0, 255));
  int serial = 0;
  int buffer = 0;
  std::vector<std::pair<uint64_t, uint64_t>> surfaces;
  for (int f = 0; f < frame_count; ++f) {
    Frame fr;
    Target& rt = fr.rt;
    rt.width = int(rng.range(1, max_size));
    rt.height = int(rng.range(1, max_size));
    if (test == "full" || rng.chance(0.2)) {
      rt.width = int(rng.range(1, 3)) * tile;
      rt.height = int(rng.range(1, 2)) * tile;
    }
    rt.format = int(rng.range(0, 2));
    if (env.args.has("format")) rt.format = int(env.args.num("format", 0));
    rt.depth_store = rng.chance(0.5);
    if (test == "done_both") done_both_target(f, rt, rng);
    const int bpp = 1 << cr::bytes_log2(rt.format);
    rt.color_pitch = uint32_t((rt.width * bpp + 31) / 32 * 32 + 32 * rng.range(0, 2));
    rt.color_base = place(uint64_t(rt.color_pitch) * uint64_t(rt.height)) + 0x40 * uint32_t(rng.range(0, 60));
    rt.depth_base = place(sample_pitch(rt, samples, 4) * uint64_t(rt.height)) + 0x40 * uint32_t(rng.range(0, 60));
    rt.scratch_color = place(sample_pitch(rt, samples, bpp) * uint64_t(rt.height)) + 0x40 * uint32_t(rng.range(0, 60));
    rt.scratch_depth = place(sample_pitch(rt, samples, 4) * uint64_t(rt.height)) + 0x40 * uint32_t(rng.range(0, 60));
    for (int c = 0; c < 4; ++c) rt.clear[c] = pick_half(rng);
    rt.clear_depth = rng.u32();
    fr.passes = int(rng.range(1, 3));
    if (env.args.has("passes")) fr.passes = int(env.args.num("passes", 1));
    surfaces.push_back({rt.color_base, uint64_t(rt.color_pitch) * uint64_t(rt.height)});
    surfaces.push_back({rt.depth_base, sample_pitch(rt, samples, 4) * uint64_t(rt.height)});
    surfaces.push_back({rt.scratch_color, sample_pitch(rt, samples, bpp) * uint64_t(rt.height)});
    surfaces.push_back({rt.scratch_depth, sample_pitch(rt, samples, 4) * uint64_t(rt.height)});
    bench.frames.push_back(fr);
    env.info(chd::strf("frame %d: %dx%d format %d depth store %d, %d passes, colour 0x%x pitch %u, depth 0x%x, "
                       "scratch 0x%x 0x%x",
                       f, rt.width, rt.height, rt.format, rt.depth_store, fr.passes, rt.color_base, rt.color_pitch,
                       rt.depth_base, rt.scratch_color, rt.scratch_depth));
    const int tiles_x = (rt.width + tile - 1) / tile, tiles_y = (rt.height + tile - 1) / tile;
    // walk order: blocks of 4x2 tiles row by row, the tiles of a block row by row
    std::vector<std::pair<int, int>> order;
    for (int by = 0; by < (tiles_y + 1) / 2; ++by)
      for (int bx = 0; bx < (tiles_x + 3) / 4; ++bx)
        for (int ty = by * 2; ty < std::min(tiles_y, by * 2 + 2); ++ty)
          for (int tx = bx * 4; tx < std::min(tiles_x, bx * 4 + 4); ++tx) order.push_back({tx, ty});
    for (int p = 0; p < fr.passes; ++p) {
      std::vector<cr::Draw> draws;
      for (int d = 0; d < 5; ++d) {
        cr::Draw draw;
        draw.enable = rng.chance(0.5);
        draw.color_eq = int(rng.range(0, 4));
        draw.alpha_eq = int(rng.range(0, 4));
        draw.src_color = int(rng.range(0, 14));
        draw.dst_color = int(rng.range(0, 14));
        draw.src_alpha = int(rng.range(0, 14));
        draw.dst_alpha = int(rng.range(0, 14));
        draw.write_mask = rng.chance(0.7) ? 15 : int(rng.range(0, 15));
        for (int c = 0; c < 4; ++c) {
          draw.k[c] = pick_half(rng);
          if ((draw.k[c] & 0x7C00) == 0x7C00) draw.k[c] = 0x3800;
        }
        draws.push_back(draw);
      }
      for (size_t i = 0; i < order.size(); ++i) {
        Tile t;
        t.frame = f;
        t.pass = p;
        t.number = pass_number & 0xFF;
        t.serial = serial;
        t.buffer = buffer;
        t.first = p == 0;
        t.last = p == fr.passes - 1;
        t.final_tile = i + 1 == order.size();
        t.tx = order[i].first;
        t.ty = order[i].second;
        t.set = int(bench.tiles.size() & 1);
        t.block_quads.assign(size_t(tile / 8 * tile / 8), {});
        const int index = int(bench.tiles.size());
        const int prims = int(rng.range(0, 4));
        for (int prim = 0; prim < prims; ++prim) {
          const cr::Draw& draw = draws[size_t(rng.range(0, int64_t(draws.size()) - 1))];
          // a box of quads inside the tile and the target
          const int qx0 = int(rng.range(0, tile / 2 - 1)), qy0 = int(rng.range(0, tile / 2 - 1));
          const int qx1 = std::min(tile / 2 - 1, qx0 + int(rng.range(0, 8)));
          const int qy1 = std::min(tile / 2 - 1, qy0 + int(rng.range(0, 8)));
          for (int qy = qy0; qy <= qy1; ++qy)
            for (int qx = qx0; qx <= qx1; ++qx) {
              Quad q;
              q.tile = index;
              q.qx = qx;
              q.qy = qy;
              int coverage = rng.chance(0.4) ? 0xFFFF : int(rng.u32() & 0xFFFF);
              if (samples == 1) coverage &= 0x1111;
              for (int pix = 0; pix < 4; ++pix) {
                const int px = t.tx * tile + 2 * qx + (pix & 1), py = t.ty * tile + 2 * qy + (pix >> 1);
                if (px >= rt.width || py >= rt.height) coverage &= ~(0xF << (4 * pix));
              }
              if (coverage == 0) continue;
              q.coverage = coverage;
              for (int c = 0; c < 16; ++c) q.color[c] = pick_half(rng);
              q.draw = draw;
              draw.state_bits(rng.next(), &q.state_low, &q.state_high);
              for (int s = 0; s < 16; ++s) q.depth[s] = rng.u32();
              const int block = (qy / 4) * (tile / 8) + qx / 4;
              t.block_quads[size_t(block)].push_back(int(bench.quads.size()));
              bench.quads.push_back(q);
            }
        }
        bench.tiles.push_back(t);
      }
      pass_number = (pass_number + 1) & 0xFF;
      buffer ^= 1;
      ++serial;
    }
  }

  // memory: every surface filled, writes allowed only there
  uint64_t lowest = ~0ull, highest = 0;
  for (auto& s : surfaces) {
    mem.fill(s.first, size_t(s.second), kFill);
    axi.allow_writes(s.first, s.first + s.second, "surface");
    lowest = std::min(lowest, s.first);
    highest = std::max(highest, s.first + s.second);
  }
  bench.window_base = uint32_t(lowest);
  bench.window_limit = uint32_t(highest);

  // a window that fails inside one tile of the last frame
  int window_tile = -1;
  if (test == "window") {
    const int first_of_last = [&] {
      for (size_t i = 0; i < bench.tiles.size(); ++i)
        if (bench.tiles[i].frame == frame_count - 1) return int(i);
      return 0;
    }();
    window_tile = first_of_last + int(rng.range(0, int64_t(bench.tiles.size()) - 1 - first_of_last));
    const Tile& t = bench.tiles[size_t(window_tile)];
    const Target& rt = bench.frames[size_t(t.frame)].rt;
    // the limit cuts the tile's last colour or scratch colour store row
    const int bpp = 1 << cr::bytes_log2(rt.format);
    const int rows = std::min(tile, rt.height - t.ty * tile);
    const int y = t.ty * tile + rows - 1;
    uint64_t addr = t.last ? rt.color_base + uint64_t(y) * rt.color_pitch + uint64_t(t.tx * tile) * bpp
                           : rt.scratch_color + uint64_t(y) * sample_pitch(rt, samples, bpp) +
                                 uint64_t(t.tx * tile) * samples * bpp;
    bench.window_limit = uint32_t(addr + 1);
  }
  if (test == "bus") {
    chd::AxiErrorRule rule;
    rule.reads = rng.chance(0.3);
    rule.writes = !rule.reads;
    rule.resp = rng.chance(0.5) ? 2 : 3;
    rule.skip = int(rng.range(0, 40));
    axi.error_rules.push_back(rule);
  }
  if (test == "abort") bench.abort_at = uint64_t(rng.range(200, 4000));

  // beats answered with an error are not written to memory
  std::map<uint64_t, uint32_t> errored_beats;
  const uint64_t trace_lo = uint64_t(env.args.num("trace_lo", 0)), trace_hi = uint64_t(env.args.num("trace_hi", 0));
  axi.on_write = [&](const chd::AxiWriteEvent& e) {
    if (e.resp != 0) errored_beats[e.addr] |= e.strb;
    if (e.addr >= trace_lo && e.addr < trace_hi)
      env.info(chd::strf("write 0x%llx strb %08x data %08x", (unsigned long long)e.addr, e.strb, e.data[0]));
  };
  env.reset(8);
  const uint64_t limit = uint64_t(env.args.num("cycles", 3000000));
  bool fault_seen = false;
  uint64_t fault_cycle = 0;
  env.run_until(
      [&] {
        if (!bench.faults.empty() && !fault_seen) {
          fault_seen = true;
          fault_cycle = env.cycle;
          bench.abort_at = env.cycle + 3;
        }
        const bool drained = bench.rast_idle() && bench.lanes_empty();
        if (bench.abort) {
          return drained && model->wb_quiet && model->blend_quiet && axi.quiet() &&
                 env.cycle > bench.abort_at + 20;
        }
        return drained && model->wb_quiet && model->blend_quiet && axi.quiet() &&
               int(bench.releases.size()) >= [&] {
                 int n = 0;
                 for (auto& fr : bench.frames) n += fr.passes;
                 return n;
               }();
      },
      limit, "all tiles stored");
  const uint64_t quiet_cycle = env.cycle;
  for (int i = 0; i < 10; ++i) env.tick();

  // reference: tiles in order, each from its clear or its loaded samples
  chd::Memory expect;
  for (auto& s : surfaces) expect.fill(s.first, size_t(s.second), kFill);
  std::vector<bool> stored(bench.tiles.size(), false);
  for (size_t ti = 0; ti < bench.tiles.size(); ++ti) {
    const Tile& t = bench.tiles[ti];
    if (!t.ended) continue;
    const Target& rt = bench.frames[size_t(t.frame)].rt;
    const int bpp = 1 << cr::bytes_log2(rt.format);
    const uint64_t cpitch = sample_pitch(rt, samples, bpp), dpitch = sample_pitch(rt, samples, 4);
    std::vector<uint64_t> color(size_t(tile * tile * samples));
    std::vector<uint32_t> depth(size_t(tile * tile * samples));
    for (int y = 0; y < tile; ++y)
      for (int x = 0; x < tile; ++x)
        for (int s = 0; s < samples; ++s) {
          const size_t i = size_t((y * tile + x) * samples + s);
          const int px = t.tx * tile + x, py = t.ty * tile + y;
          if (t.first || px >= rt.width || py >= rt.height) {
            color[i] = cr::encode(rt.format, rt.clear);
            depth[i] = rt.clear_depth;
          } else {
            uint64_t v = 0;
            for (int b = 0; b < bpp; ++b)
              v |= uint64_t(expect.read8(rt.scratch_color + uint64_t(py) * cpitch + uint64_t(px * samples + s) * bpp + b))
                   << (8 * b);
            color[i] = v;
            depth[i] = expect.read32(rt.scratch_depth + uint64_t(py) * dpitch + uint64_t(px * samples + s) * 4);
          }
        }
    for (int qi : t.handed) {
      const Quad& q = bench.quads[size_t(qi)];
      for (int p = 0; p < 4; ++p)
        for (int s = 0; s < samples; ++s) {
          const int bit = samples == 1 ? 4 * p : 4 * p + s;
          if (!((q.coverage >> bit) & 1)) continue;
          const int x = 2 * q.qx + (p & 1), y = 2 * q.qy + (p >> 1);
          const size_t i = size_t((y * tile + x) * samples + s);
          color[i] = cr::apply(rt.format, q.draw, &q.color[4 * p], color[i]);
          depth[i] = q.depth[p * samples + s];
        }
    }
    stored[ti] = true;
    for (int y = 0; y < tile; ++y)
      for (int x = 0; x < tile; ++x) {
        const int px = t.tx * tile + x, py = t.ty * tile + y;
        if (px >= rt.width || py >= rt.height) continue;
        const size_t i0 = size_t((y * tile + x) * samples);
        if (t.last) {
          uint64_t v = samples == 1 ? color[i0] : cr::resolve(rt.format, &color[i0]);
          for (int b = 0; b < bpp; ++b)
            expect.write8(rt.color_base + uint64_t(py) * rt.color_pitch + uint64_t(px) * bpp + b, uint8_t(v >> (8 * b)));
          if (rt.depth_store)
            for (int s = 0; s < samples; ++s)
              expect.write32(rt.depth_base + uint64_t(py) * dpitch + uint64_t(px * samples + s) * 4, depth[i0 + s]);
        } else {
          for (int s = 0; s < samples; ++s) {
            for (int b = 0; b < bpp; ++b)
              expect.write8(rt.scratch_color + uint64_t(py) * cpitch + uint64_t(px * samples + s) * bpp + b,
                            uint8_t(color[i0 + s] >> (8 * b)));
            expect.write32(rt.scratch_depth + uint64_t(py) * dpitch + uint64_t(px * samples + s) * 4, depth[i0 + s]);
          }
        }
      }
  }

  // compare every byte of the surfaces; after an abort a render-target tile
  // must be either complete or untouched
  int mismatches = 0;
  auto compare = [&](uint64_t addr, const char* what, int ti) {
    const uint8_t got = mem.read8(addr), want = expect.read8(addr);
    if (got == want) return true;
    if (++mismatches <= 4)
      env.error(chd::strf("%s byte 0x%llx of tile %d: got %02x want %02x", what, (unsigned long long)addr, ti, got, want));
    return false;
  };
  for (size_t ti = 0; ti < bench.tiles.size(); ++ti) {
    const Tile& t = bench.tiles[ti];
    const Target& rt = bench.frames[size_t(t.frame)].rt;
    const int bpp = 1 << cr::bytes_log2(rt.format);
    const bool last_frame_pass = t.last;
    if (bench.abort && !last_frame_pass) continue;
    const uint64_t dpitch = sample_pitch(rt, samples, 4), cpitch = sample_pitch(rt, samples, bpp);
    bool all_fill = true, all_match = true;
    for (int y = 0; y < tile; ++y)
      for (int x = 0; x < tile; ++x) {
        const int px = t.tx * tile + x, py = t.ty * tile + y;
        if (px >= rt.width || py >= rt.height) continue;
        std::vector<uint64_t> addrs;
        if (t.last) {
          for (int b = 0; b < bpp; ++b) addrs.push_back(rt.color_base + uint64_t(py) * rt.color_pitch + uint64_t(px) * bpp + b);
          if (rt.depth_store)
            for (int b = 0; b < 4 * samples; ++b) addrs.push_back(rt.depth_base + uint64_t(py) * dpitch + uint64_t(px * samples) * 4 + b);
        } else if (t.pass == bench.frames[size_t(t.frame)].passes - 2) {
          for (int b = 0; b < bpp * samples; ++b) addrs.push_back(rt.scratch_color + uint64_t(py) * cpitch + uint64_t(px * samples) * bpp + b);
          for (int b = 0; b < 4 * samples; ++b) addrs.push_back(rt.scratch_depth + uint64_t(py) * dpitch + uint64_t(px * samples) * 4 + b);
        }
        for (uint64_t a : addrs) {
          if (mem.read8(a) != kFill) all_fill = false;
          if (mem.read8(a) != expect.read8(a)) all_match = false;
        }
      }
    bool errored = false;
    for (int y = 0; y < tile && !errored; ++y)
      for (int x = 0; x < tile && !errored; ++x) {
        const int px = t.tx * tile + x, py = t.ty * tile + y;
        if (px >= rt.width || py >= rt.height || !t.last) continue;
        const uint64_t a = rt.color_base + uint64_t(py) * rt.color_pitch + uint64_t(px) * bpp;
        const uint64_t d = rt.depth_base + uint64_t(py) * dpitch + uint64_t(px * samples) * 4;
        for (uint64_t b : {a, d}) {
          auto it = errored_beats.find(b & ~uint64_t(31));
          if (it != errored_beats.end() && ((it->second >> (b & 31)) & 1)) errored = true;
        }
      }
    if (bench.abort) {
      if (!all_fill && !all_match && !errored) {
        int fill_bytes = 0, match_bytes = 0, other = 0, total = 0;
        for (int y = 0; y < tile; ++y)
          for (int x = 0; x < tile; ++x) {
            const int px = t.tx * tile + x, py = t.ty * tile + y;
            if (px >= rt.width || py >= rt.height) continue;
            for (int b = 0; b < bpp; ++b) {
              const uint64_t a = rt.color_base + uint64_t(py) * rt.color_pitch + uint64_t(px) * bpp + b;
              ++total;
              if (mem.read8(a) == expect.read8(a)) ++match_bytes;
              else if (mem.read8(a) == kFill) ++fill_bytes;
              else ++other;
            }
          }
        env.info(chd::strf("tile %zu colour: %d bytes, %d match, %d fill, %d other; handed %zu, ended %d, pass %d/%d",
                           ti, total, match_bytes, fill_bytes, other, t.handed.size(), t.ended, t.pass,
                           bench.frames[size_t(t.frame)].passes));
        env.error(chd::strf("render-target tile %zu (%d,%d) half written after the abort", ti, t.tx, t.ty));
      }
      continue;
    }
    if (!all_match) {
      const Target& trt = bench.frames[size_t(t.frame)].rt;
      env.info(chd::strf("tile %zu: frame %d pass %d/%d tile (%d,%d) set %d buffer %d, target %dx%d format %d depth %d",
                         ti, t.frame, t.pass, bench.frames[size_t(t.frame)].passes, t.tx, t.ty, t.set, t.buffer,
                         trt.width, trt.height, trt.format, trt.depth_store));
    }
    if (!all_match) {
      for (int y = 0; y < tile; ++y)
        for (int x = 0; x < tile; ++x) {
          const int px = t.tx * tile + x, py = t.ty * tile + y;
          if (px >= rt.width || py >= rt.height) continue;
          if (t.last) {
            for (int b = 0; b < bpp; ++b)
              compare(rt.color_base + uint64_t(py) * rt.color_pitch + uint64_t(px) * bpp + b, "colour", int(ti));
            if (rt.depth_store)
              for (int b = 0; b < 4 * samples; ++b)
                compare(rt.depth_base + uint64_t(py) * dpitch + uint64_t(px * samples) * 4 + b, "depth", int(ti));
          } else {
            for (int b = 0; b < bpp * samples; ++b)
              compare(rt.scratch_color + uint64_t(py) * cpitch + uint64_t(px * samples) * bpp + b, "scratch colour", int(ti));
            for (int b = 0; b < 4 * samples; ++b)
              compare(rt.scratch_depth + uint64_t(py) * dpitch + uint64_t(px * samples) * 4 + b, "scratch depth", int(ti));
          }
        }
    }
  }
  if (mismatches) env.error(chd::strf("%d bytes differ", mismatches));
  // nothing else was written: padding and surfaces of skipped stores keep the fill
  if (!bench.abort) {
    for (auto& s : surfaces)
      for (uint64_t a = s.first; a < s.first + s.second && mismatches < 12; ++a) compare(a, "surface", -1);
  }

  // store bursts: the tiles in order, each as one burst per pixel row of a
  // block and surface, or per pixel row of the tile for render-target
  // colour, from the tile's left edge; every row is split at 4 KB, and the
  // blocks of a tile may leave in any order
  if (!bench.abort && bench.faults.empty()) {
    std::vector<WbBench::Aw> want;
    std::vector<size_t> tile_end;
    int split_rows = 0;
    auto add_row = [&](uint64_t addr, uint64_t bytes) {
      uint64_t start = addr & ~uint64_t(31);
      const uint64_t end = addr + bytes;
      if ((start >> 12) != ((end - 1) >> 12)) ++split_rows;
      while (start < end) {
        const uint64_t page_end = (start | 4095) + 1;
        const uint64_t stop = std::min(end, page_end);
        want.push_back({uint32_t(start), int((stop - start + 31) / 32) - 1, 0});
        start = stop;
      }
    };
    for (const Tile& t : bench.tiles) {
      if (!t.ended) continue;
      const Target& rt = bench.frames[size_t(t.frame)].rt;
      const int bpp = 1 << cr::bytes_log2(rt.format);
      const uint64_t cpitch = sample_pitch(rt, samples, bpp), dpitch = sample_pitch(rt, samples, 4);
      const int baxis = tile / 8;
      const int tile_w = std::min(tile, rt.width - t.tx * tile);
      for (int by = 0; by < baxis; ++by)
        for (int bx = 0; bx < baxis; ++bx) {
          const int x0 = t.tx * tile + bx * 8, y0 = t.ty * tile + by * 8;
          const int nx = std::min(8, rt.width - x0), ny = std::min(8, rt.height - y0);
          if (nx <= 0 || ny <= 0) continue;
          const bool row_last = bx == baxis - 1 || x0 + 8 >= rt.width;
          for (int r = 0; r < ny; ++r) {
            const uint64_t y = uint64_t(y0 + r);
            if (t.last) {
              if (row_last) add_row(rt.color_base + y * rt.color_pitch + uint64_t(t.tx * tile) * bpp, uint64_t(tile_w) * bpp);
            } else {
              add_row(rt.scratch_color + y * cpitch + uint64_t(x0) * samples * bpp, uint64_t(nx) * samples * bpp);
            }
            if (!t.last || rt.depth_store)
              add_row((t.last ? rt.depth_base : rt.scratch_depth) + y * dpitch + uint64_t(x0) * samples * 4,
                      uint64_t(nx) * samples * 4);
          }
        }
      tile_end.push_back(want.size());
    }
    auto key = [](const WbBench::Aw& a) { return (uint64_t(a.addr) << 8) | uint64_t(a.len); };
    size_t from = 0;
    int bad_tiles = 0;
    for (size_t k = 0; k < tile_end.size() && tile_end[k] <= bench.aw_log.size(); ++k) {
      std::vector<uint64_t> got_keys, want_keys;
      for (size_t i = from; i < tile_end[k]; ++i) {
        got_keys.push_back(key(bench.aw_log[i]));
        want_keys.push_back(key(want[i]));
        if (bench.aw_log[i].id != 0) env.error(chd::strf("store burst %zu on id %d", i, bench.aw_log[i].id));
      }
      std::sort(got_keys.begin(), got_keys.end());
      std::sort(want_keys.begin(), want_keys.end());
      if (got_keys != want_keys && ++bad_tiles <= 2) {
        for (size_t i = 0; i < got_keys.size(); ++i)
          if (got_keys[i] != want_keys[i]) {
            env.error(chd::strf("stored tile %zu: burst 0x%llx len %d where 0x%llx len %d was expected", k,
                                (unsigned long long)(got_keys[i] >> 8), int(got_keys[i] & 255),
                                (unsigned long long)(want_keys[i] >> 8), int(want_keys[i] & 255)));
            break;
          }
      }
      from = tile_end[k];
    }
    env.check(want.size() == bench.aw_log.size(),
              chd::strf("%zu store bursts, %zu expected", bench.aw_log.size(), want.size()));
    env.figure("store_bursts", chd::strf("%zu", want.size()));
    env.figure("split_bursts", chd::strf("%d", split_rows));
  }

  // releases: one per pass in order, none after an abort
  int passes = 0;
  for (auto& fr : bench.frames) passes += fr.passes;
  if (!bench.abort) {
    env.check(int(bench.releases.size()) == passes,
              chd::strf("%zu releases for %d passes", bench.releases.size(), passes));
    for (size_t i = 0; i < bench.releases.size(); ++i)
      env.check(bench.releases[i] == int(i & 1), chd::strf("release %zu of buffer %d", i, bench.releases[i]));
  }

  // faults
  if (test == "window") {
    // the first tile in walk order with a row outside the window, surfaces in
    // the order scratch colour load, scratch depth load, colour store, depth store
    int fail_tile = -1;
    uint64_t fail_addr = 0;
    for (size_t ti = 0; ti < bench.tiles.size() && fail_tile < 0; ++ti) {
      const Tile& t = bench.tiles[ti];
      const Target& rt = bench.frames[size_t(t.frame)].rt;
      const int bpp = 1 << cr::bytes_log2(rt.format);
      struct Surface {
        bool used;
        uint64_t base, pitch, bytes;
      };
      const Surface list[4] = {
          {!t.first, rt.scratch_color, sample_pitch(rt, samples, bpp), uint64_t(samples * bpp)},
          {!t.first, rt.scratch_depth, sample_pitch(rt, samples, 4), uint64_t(samples * 4)},
          {true, t.last ? rt.color_base : rt.scratch_color, t.last ? rt.color_pitch : sample_pitch(rt, samples, bpp),
           uint64_t(t.last ? bpp : samples * bpp)},
          {!t.last || rt.depth_store, t.last ? rt.depth_base : rt.scratch_depth, sample_pitch(rt, samples, 4),
           uint64_t(samples * 4)}};
      const int x0 = t.tx * tile, x1 = std::min(rt.width, x0 + tile);
      const int y0 = t.ty * tile, y1 = std::min(rt.height, y0 + tile);
      for (int k = 0; k < 4 && fail_tile < 0; ++k) {
        if (!list[k].used) continue;
        for (int y = y0; y < y1; ++y) {
          const uint64_t start = list[k].base + uint64_t(y) * list[k].pitch + uint64_t(x0) * list[k].bytes;
          const uint64_t end = start + uint64_t(x1 - x0) * list[k].bytes;
          if (start < bench.window_base || end > bench.window_limit) {
            fail_tile = int(ti);
            fail_addr = start;
            break;
          }
        }
      }
    }
    env.check(!bench.faults.empty() && bench.faults[0].code == 6,
              chd::strf("render-target window fault expected, %zu faults seen", bench.faults.size()));
    if (!bench.faults.empty() && fail_tile >= 0) {
      env.check(bench.faults[0].addr == uint32_t(fail_addr),
                chd::strf("window fault address 0x%x, expected 0x%llx (tile %d)", bench.faults[0].addr,
                          (unsigned long long)fail_addr, fail_tile));
      env.check(bench.faults[0].pass == bench.tiles[size_t(fail_tile)].number, "window fault pass number");
    }
  } else if (test == "bus") {
    env.check(!bench.faults.empty() && bench.faults[0].code == 8, "bus fault expected");
    if (!bench.faults.empty() && !axi.error_events.empty())
      env.check(bench.faults[0].addr == uint32_t(axi.error_events[0].addr),
                chd::strf("bus fault address 0x%x, burst 0x%llx", bench.faults[0].addr,
                          (unsigned long long)axi.error_events[0].addr));
  } else {
    env.check(bench.faults.empty(), chd::strf("%zu unexpected faults, first code %d", bench.faults.size(),
                                              bench.faults.empty() ? 0 : bench.faults[0].code));
  }
  if (bench.abort) {
    const uint64_t start = fault_seen ? fault_cycle : bench.abort_at;
    env.figure("abort_cycles", chd::strf("%llu", (unsigned long long)(quiet_cycle - start)));
    env.check(quiet_cycle - start < 2000, "write-back and blend quiet within 2,000 cycles of the abort");
  }
  env.figure("tiles", chd::strf("%zu", bench.tiles.size()));
  env.figure("quads", chd::strf("%zu", bench.quads.size()));
  env.figure("write_beats", chd::strf("%llu", (unsigned long long)axi.write_beats));
  env.figure("read_beats", chd::strf("%llu", (unsigned long long)axi.read_beats));
  const int rc = env.finish();
  if (rc == 0) std::printf("TEST PASSED\n");
  // writes the coverage file in coverage builds
  top->final();
  return rc;
}

namespace {

// two staged blocks finishing in one clock: a block whose depth read returns
// late, followed by single-row blocks without depth that are read meanwhile.
// Frames alternate between depth store with a few rows and no depth store
// with one or two pixel rows, under the zs latency sweep.
void done_both_target(int index, Target& rt, chd::Rng& rng) {
  rt.depth_store = (index & 1) == 0;
  rt.width = int(rng.range(1, 64));
  rt.height = rt.depth_store ? int(rng.range(1, 40)) : int(rng.range(1, 2));
}

}  // namespace
