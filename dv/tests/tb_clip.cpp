#include <cstdio>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "Vchd_clip.h"
#include "chd_model.h"
#include "unit_bench.h"

namespace fp = chd::fp;
namespace model = chd::model;
using unit::Bits;

namespace {

// token layouts of the cmd-to-clip and clip-to-setup interfaces
constexpr int kCtokWidth = 39;
constexpr int kStokWidth = 457;
constexpr int kStokV0 = 2;
constexpr int kVertexWidth = 66;
constexpr int kStokSource = kStokV0 + 3 * kVertexWidth;
constexpr int kStokNoCull = kStokSource + 256;
constexpr int kCtokState = 0;
constexpr int kCtokDraw = 1;
constexpr int kCtokEnd = 2;
constexpr int kStokTri = 0;
constexpr int kStokState = 1;
constexpr int kStokEnd = 2;
constexpr int kStokDraw = 3;
constexpr uint32_t kWeightOne = 0x100000;

uint32_t bits_of(float f) {
  uint32_t b;
  std::memcpy(&b, &f, 4);
  return b;
}

uint32_t flush_denormal(uint32_t v) { return (v & 0x7F800000u) ? v : (v & 0x80000000u); }

struct Packet {
  std::vector<uint32_t> dwords;
  std::vector<model::Beat> beats;
};

Bits token_bits(int kind, int index, uint32_t value) {
  Bits b(kStokWidth);
  b.place(0, unit::from_u64(2, uint64_t(kind)));
  b.place(2, unit::from_u64(5, uint64_t(index)));
  b.place(7, unit::from_u64(32, value));
  return b;
}

class ClipBench {
 public:
  ClipBench(unit::Bench& bench, Vchd_clip& dut) : bench_(bench), dut_(dut), model_(build()) {
    model::Registers regs;
    regs.ring_base = 0x100000;
    regs.ring_size = 1u << 24;
    regs.pass_base[0] = 0x1000000;
    regs.pass_base[1] = 0x2000000;
    regs.bin_win_base = 0;
    regs.bin_win_limit = 0xFFFFF000u;
    regs.rt_win_base = 0;
    regs.rt_win_limit = 0xFFFFF000u;
    model_.set_registers(regs);
  }

  static model::Build build() {
    model::Build b;
    return b;
  }

  void reset(int cycles) {
    idle_inputs();
    dut_.rst_n = 1;
    dut_.eval();
    dut_.rst_n = 0;
    dut_.eval();
    for (int i = 0; i < cycles; ++i) {
      tick_raw();
      bench_.check(!dut_.cmd_tok_ready && !dut_.vs_tready && !dut_.clip_tok_valid,
                   "ready or valid high in reset");
    }
    dut_.rst_n = 1;
    dut_.eval();
  }

  // scenarios

  void run_random(int draws, bool edges) {
    set_viewport(1.0f, 0.0f, 1.0f, 0.0f);
    for (int d = 0; d < draws; ++d) {
      if (bench_.chance(30)) random_viewport();
      if (bench_.chance(20)) other_state();
      draw(int(bench_.below(6)), 1 + int(bench_.below(edges ? 30 : 80)), edges);
      if (bench_.chance(15)) end_frame();
    }
    end_frame();
    drain();
    compare_counters();
  }

  // a vertex exactly on each guard-band limit and on the w plane
  void run_edges() {
    set_viewport(1.0f, 0.0f, 1.0f, 0.0f);
    const float limits[] = {-4096.0f, 4095.99609375f, 4096.0f, -4096.00390625f, 0.0f, -0.0f};
    std::vector<model::Beat> beats;
    for (float lx : limits) {
      for (float ly : limits) {
        beats.push_back(vertex(lx, ly, 0.5f, 1.0f));
        beats.push_back(vertex(0.25f, 0.5f, 0.25f, 1.0f));
        beats.push_back(vertex(0.5f, 0.25f, 0.75f, 1.0f));
      }
    }
    const uint32_t ws[] = {0x35800000u, 0x357FFFFFu, 0x35800001u, 0x00000000u, 0x80000000u,
                           0x00400000u, 0xBF800000u, 0x7F800000u, 0x7FC00000u, 0x3F800000u};
    for (uint32_t w : ws) {
      beats.push_back({0, 0, 0, w, false, false});
      beats.push_back(vertex(0.1f, 0.1f, 0.1f, 1.0f));
      beats.push_back(vertex(0.2f, 0.1f, 0.1f, 1.0f));
    }
    // depth at the far plane, zero and negative zero
    const uint32_t zs[] = {0x3F800000u, 0x00000000u, 0x80000000u, 0x3F7FFFFFu, 0x3F800001u,
                           0xB3800000u, 0x00000001u};
    for (uint32_t z : zs) {
      beats.push_back({0, 0, z, 0x3F800000u, false, false});
      beats.push_back(vertex(0.1f, 0.1f, 0.1f, 1.0f));
      beats.push_back(vertex(0.2f, 0.1f, 0.1f, 1.0f));
    }
    beats.back().last = true;
    draw_beats(0, beats);
    set_viewport(1024.0f, 1024.0f, -1024.0f, 1024.0f);
    draw(1, 40, true);
    draw(2, 40, true);
    end_frame();
    drain();
    compare_counters();
  }

  // framing faults: an early tlast and a missing tlast, each followed by an abort
  void run_framing() {
    set_viewport(512.0f, 512.0f, 512.0f, 512.0f);
    draw(0, 12, false);
    drain();
    for (int round = 0; round < 2; ++round) {
      std::vector<model::Beat> beats;
      for (int i = 0; i < 9; ++i) beats.push_back(random_vertex(false));
      int fault_at = round == 0 ? 4 : 8;
      if (round == 0) beats[size_t(fault_at)].last = true;
      size_t count = beats.size();
      send_draw_token(0, uint32_t(count));
      for (const auto& b : beats) vertex_queue_.push_back(b);
      // extra beats of the broken draw that must be discarded
      for (int i = 0; i < 5; ++i) vertex_queue_.push_back(random_vertex(false));
      vertex_queue_.back().last = true;
      // what leaves before the abort depends on its timing, so it is not checked
      checking_ = false;
      int faults = 0;
      for (int i = 0; i < 400; ++i) {
        tick();
        if (dut_.clip_fault_valid) ++faults;
        if (faults && i % 50 == 49) dut_.cmd_abort = 1;
      }
      bench_.check(faults == 1, "framing fault count " + std::to_string(faults));
      bench_.check(vertex_queue_.empty(), "beats not discarded during the abort");
      bench_.check(dut_.clip_draining, "draining not shown during the abort");
      expected_.clear();
      received_ = 0;
      for (int i = 0; i < 50; ++i) tick();
      bench_.check(dut_.clip_quiet, "clip not quiet during the abort");
      dut_.cmd_abort = 0;
      for (int i = 0; i < 5; ++i) tick();
      checking_ = true;
      draw_index_ = 0;
    }
    // work after the fault clear
    set_viewport(512.0f, 512.0f, 512.0f, 512.0f);
    frame_draws_model_reset();
    draw(0, 30, false);
    drain_tokens_only();
  }

  // reset in mid-traffic, then normal work
  void run_reset() {
    set_viewport(300.0f, 400.0f, 300.0f, 400.0f);
    draw(1, 60, false);
    for (int i = 0; i < 40; ++i) tick();
    reset(3);
    token_queue_.clear();
    vertex_queue_.clear();
    expected_.clear();
    received_ = 0;
    draw_index_ = 0;
    frame_draws_model_reset();
    set_viewport(300.0f, 400.0f, 300.0f, 400.0f);
    draw(0, 30, false);
    drain_tokens_only();
  }

  long triangles() const { return triangles_; }

 private:
  unit::Bench& bench_;
  Vchd_clip& dut_;
  model::Model model_;
  std::deque<Bits> token_queue_;
  std::deque<model::Beat> vertex_queue_;
  std::deque<Bits> expected_;
  long received_ = 0;
  long triangles_ = 0;
  bool checking_ = true;
  int draw_index_ = 0;
  uint32_t ring_offset_ = 0;
  uint32_t count_nan_ = 0;
  uint32_t count_culled_ = 0;
  uint32_t count_clipped_ = 0;
  uint32_t model_nan_base_ = 0;
  uint32_t model_culled_base_ = 0;
  uint32_t model_clipped_base_ = 0;
  uint32_t scale_x_ = 0, offset_x_ = 0, scale_y_ = 0, offset_y_ = 0;

  void idle_inputs() {
    dut_.cmd_tok_valid = 0;
    unit::put(dut_.cmd_tok_data, Bits(kCtokWidth));
    dut_.vs_tvalid = 0;
    unit::put(dut_.vs_tdata, Bits(128));
    dut_.vs_tuser = 0;
    dut_.vs_tlast = 0;
    dut_.clip_tok_ready = 0;
    dut_.cmd_abort = 0;
  }

  void tick_raw() { unit::rising_edge(bench_.context(), dut_); }

  void tick() {
    bool token_fire = dut_.cmd_tok_valid && dut_.cmd_tok_ready;
    bool beat_fire = dut_.vs_tvalid && dut_.vs_tready;
    bool out_fire = dut_.clip_tok_valid && dut_.clip_tok_ready;
    if (out_fire) check_output(unit::get(dut_.clip_tok_data, kStokWidth));
    count_nan_ += dut_.clip_count_nan;
    count_culled_ += dut_.clip_count_culled;
    count_clipped_ += dut_.clip_count_clipped;
    tick_raw();
    if (token_fire) token_queue_.pop_front();
    if (beat_fire) vertex_queue_.pop_front();

    dut_.cmd_tok_valid = !token_queue_.empty() && bench_.chance(80);
    if (!token_queue_.empty()) unit::put(dut_.cmd_tok_data, token_queue_.front());
    dut_.vs_tvalid = !vertex_queue_.empty() && bench_.chance(85);
    if (!vertex_queue_.empty()) {
      const model::Beat& b = vertex_queue_.front();
      Bits data(128);
      data.words = {b.x, b.y, b.z, b.w};
      unit::put(dut_.vs_tdata, data);
      dut_.vs_tuser = b.restart;
      dut_.vs_tlast = b.last;
    }
    dut_.clip_tok_ready = bench_.chance(75);
    dut_.eval();
  }

  void check_output(const Bits& got) {
    if (!checking_) return;
    ++received_;
    if (expected_.empty()) {
      bench_.check(false, "unexpected setup token " + got.hex());
      return;
    }
    Bits want = expected_.front();
    expected_.pop_front();
    if (got != want) {
      bench_.check(false, "setup token " + std::to_string(received_) + "\n  got  " + got.hex() +
                              "\n  want " + want.hex());
    }
  }

  void drain() {
    for (int i = 0; i < 200000 && (!expected_.empty() || !token_queue_.empty() ||
                                   !vertex_queue_.empty());
         ++i)
      tick();
    for (int i = 0; i < 100; ++i) tick();
    bench_.check(expected_.empty(), "setup tokens missing: " + std::to_string(expected_.size()));
    bench_.check(dut_.clip_quiet, "clip not quiet after the work");
  }

  void drain_tokens_only() {
    drain();
  }

  void compare_counters() {
    model::Counters c = model_.counters();
    uint32_t nan = c.nan - model_nan_base_;
    uint32_t culled = c.culled - model_culled_base_;
    uint32_t clipped = c.clipped - model_clipped_base_;
    std::printf("counters: nan %u/%u culled %u/%u clipped %u/%u, triangles %ld\n", count_nan_, nan,
                count_culled_, culled, count_clipped_, clipped, triangles_);
    bench_.check(count_nan_ == nan, "nan count");
    bench_.check(count_culled_ == culled, "culled count");
    bench_.check(count_clipped_ == clipped, "clipped count");
  }

  void frame_draws_model_reset() {
    // the model does not see aborts; a new model keeps its counters apart
    model::Counters c = model_.counters();
    model_nan_base_ = c.nan;
    model_culled_base_ = c.culled;
    model_clipped_base_ = c.clipped;
    count_nan_ = count_culled_ = count_clipped_ = 0;
  }

  void run_model(const Packet& packet) {
    if (model_.faulted()) return;
    model_.run(packet.dwords, ring_offset_, packet.beats);
    ring_offset_ += 4 * uint32_t(packet.dwords.size());
  }

  void send_state(int index, uint32_t value) {
    Bits t(kCtokWidth);
    t.place(0, unit::from_u64(2, kCtokState));
    t.place(2, unit::from_u64(5, uint64_t(index)));
    t.place(7, unit::from_u64(32, value));
    token_queue_.push_back(t);
    expected_.push_back(token_bits(kStokState, index, value));
    run_model({{0x01u | uint32_t(index) << 8 | 1u << 16, value}, {}});
  }

  void send_draw_token(int topology, uint32_t count) {
    Bits t(kCtokWidth);
    t.place(0, unit::from_u64(2, kCtokDraw));
    t.place(2, unit::from_u64(5, uint64_t(topology)));
    t.place(7, unit::from_u64(32, count));
    token_queue_.push_back(t);
  }

  void end_frame() {
    Bits t(kCtokWidth);
    t.place(0, unit::from_u64(2, kCtokEnd));
    token_queue_.push_back(t);
    expected_.push_back(token_bits(kStokEnd, 0, 0));
    run_model({{0x03u}, {}});
    draw_index_ = 0;
  }

  void set_viewport(float sx, float ox, float sy, float oy) {
    send_state(8, bits_of(sx));
    send_state(9, bits_of(ox));
    send_state(10, bits_of(sy));
    send_state(11, bits_of(oy));
  }

  void random_viewport() {
    float sx = float(int(bench_.below(2048)) + 1) * (bench_.chance(20) ? -1.0f : 1.0f) * 0.5f;
    float sy = float(int(bench_.below(2048)) + 1) * (bench_.chance(50) ? -1.0f : 1.0f) * 0.5f;
    float ox = float(int(bench_.below(4096)) - 1024) + float(bench_.below(256)) / 256.0f;
    float oy = float(int(bench_.below(4096)) - 1024) + float(bench_.below(256)) / 256.0f;
    int which = int(bench_.below(4));
    // single words too, so that a change lands between the scale and offset stages
    if (which == 0) {
      set_viewport(sx, ox, sy, oy);
    } else if (which == 1) {
      send_state(8, bits_of(sx));
    } else if (which == 2) {
      send_state(11, bits_of(oy));
    } else {
      send_state(9, bits_of(ox));
      send_state(10, bits_of(sy));
    }
  }

  void other_state() {
    send_state(0, bench_.below(3));
    send_state(1, bench_.below(128));
  }

  model::Beat vertex(float x, float y, float z, float w) {
    return {bits_of(x), bits_of(y), bits_of(z), bits_of(w), false, false};
  }

  uint32_t special() {
    static const uint32_t values[] = {0x7FC00000u, 0xFF800000u, 0x7F800000u, 0x00000001u,
                                      0x80400000u, 0x00000000u, 0x80000000u, 0x7F7FFFFFu,
                                      0xFF7FFFFFu, 0x35800000u, 0x357FFFFFu, 0x00800000u};
    return values[bench_.below(sizeof values / sizeof values[0])];
  }

  model::Beat random_vertex(bool edges) {
    float w = 0.5f + float(bench_.below(1000)) / 250.0f;
    float x = (float(int(bench_.below(2001)) - 1000) / 1000.0f) * w * 1.2f;
    float y = (float(int(bench_.below(2001)) - 1000) / 1000.0f) * w * 1.2f;
    float z = (float(int(bench_.below(1201)) - 100) / 1000.0f) * w;
    model::Beat b = vertex(x, y, z, w);
    int pick = int(bench_.below(100));
    int rare = edges ? 40 : 8;
    if (pick < rare) {
      switch (bench_.below(6)) {
        case 0:
          b.x = special();
          break;
        case 1:
          b.y = special();
          break;
        case 2:
          b.z = special();
          break;
        case 3:
          b.w = special();
          break;
        case 4:
          b.w = bits_of(-w);
          break;
        default:
          b.x = bits_of(x * 3000.0f);
          b.y = bits_of(y * 3000.0f);
          break;
      }
    } else if (pick < rare + 5) {
      b.x = bench_.next();
      b.y = bench_.next();
      b.z = bench_.next();
      b.w = bench_.next();
    } else if (pick < rare + 10) {
      b.z = b.w;
      if (bench_.chance(50)) b.x = b.w;
      if (bench_.chance(50)) b.y = b.w ^ 0x80000000u;
    }
    return b;
  }

  void draw(int topology, int count, bool edges) {
    std::vector<model::Beat> beats;
    for (int i = 0; i < count; ++i) {
      model::Beat b = random_vertex(edges);
      if (bench_.chance(6)) b = model::Beat{bench_.next(), bench_.next(), 0, 0, true, false};
      beats.push_back(b);
    }
    beats.back().last = true;
    draw_beats(topology, beats);
  }

  void draw_beats(int topology, const std::vector<model::Beat>& beats) {
    send_draw_token(topology, uint32_t(beats.size()));
    expected_.push_back(token_bits(kStokDraw, topology, uint32_t(beats.size())));
    for (const auto& b : beats) vertex_queue_.push_back(b);
    expect_triangles(topology, beats);
    Packet packet{{0x02u | uint32_t(topology) << 8, uint32_t(beats.size())}, beats};
    run_model(packet);
    draw_index_ = (draw_index_ + 1) & 0xFF;
  }

  // primitive assembly and decisions from the specification, per-vertex
  // results from the model
  void expect_triangles(int topology, const std::vector<model::Beat>& beats) {
    std::vector<const model::Beat*> verts;
    uint32_t prim = 0;
    auto take = [&](std::initializer_list<size_t> idx) {
      std::vector<const model::Beat*> corners;
      for (size_t i : idx) corners.push_back(verts[i]);
      expect_primitive(topology, corners, prim);
      ++prim;
    };
    for (const auto& beat : beats) {
      if (beat.restart) {
        verts.clear();
        continue;
      }
      verts.push_back(&beat);
      size_t n = verts.size();
      switch (topology) {
        case 0:
          if (n % 3 == 0) take({n - 3, n - 2, n - 1});
          break;
        case 1:
          if (n >= 3) {
            size_t i = n - 3;
            if (i % 2 == 0)
              take({i, i + 1, i + 2});
            else
              take({i + 1, i, i + 2});
          }
          break;
        case 2:
          if (n >= 3) take({0, n - 2, n - 1});
          break;
        case 3:
          take({n - 1});
          break;
        case 4:
          if (n % 2 == 0) take({n - 2, n - 1});
          break;
        default:
          if (n >= 2) take({n - 2, n - 1});
          break;
      }
    }
  }

  void expect_primitive(int topology, const std::vector<const model::Beat*>& corners,
                        uint32_t prim) {
    std::vector<model::Model::VertexResult> r;
    for (const auto* b : corners) r.push_back(model_.transform(*b));
    bool bad = false;
    uint32_t all = 0x7F;
    bool clip = false;
    for (const auto& v : r) {
      bad = bad || v.bad;
      all &= v.outcode;
      clip = clip || (v.outcode & 0x70) || v.outside_guard;
    }
    if (bad || all || clip || topology >= 3) return;
    Bits t(kStokWidth);
    t.place(0, unit::from_u64(2, kStokTri));
    for (int k = 0; k < 3; ++k) {
      const model::ScreenVertex& v = r[size_t(k)].screen;
      int lsb = kStokV0 + k * kVertexWidth;
      t.place(lsb, unit::from_u64(21, uint64_t(uint32_t(v.x))));
      t.place(lsb + 21, unit::from_u64(21, uint64_t(uint32_t(v.y))));
      t.place(lsb + 42, unit::from_u64(24, v.z));
    }
    Bits source(256);
    source.place(0, unit::from_u64(24, prim));
    source.place(24, unit::from_u64(8, uint64_t(draw_index_)));
    for (int k = 0; k < 3; ++k) {
      source.place(32 + 32 * k, unit::from_u64(32, flush_denormal(corners[size_t(k)]->w)));
    }
    source.place(128 + 42 * 1, unit::from_u64(21, kWeightOne));
    source.place(149 + 42 * 2, unit::from_u64(21, kWeightOne));
    t.place(kStokSource, source);
    t.set_bit(kStokNoCull, false);
    expected_.push_back(t);
    ++triangles_;
  }
};

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_clip dut(bench.context());
  ClipBench clip(bench, dut);
  int draws = std::stoi(bench.plusarg("draws", "300"));

  clip.reset(4);
  if (bench.test() == "random") {
    clip.run_random(draws, false);
  } else if (bench.test() == "special") {
    clip.run_random(draws, true);
  } else if (bench.test() == "edges") {
    clip.run_edges();
  } else if (bench.test() == "framing") {
    clip.run_framing();
  } else if (bench.test() == "reset") {
    clip.run_reset();
  } else {
    bench.check(false, "unknown +test=" + bench.test());
  }
  std::printf("%ld triangles compared\n", clip.triangles());
  dut.final();
  return bench.finish();
}
