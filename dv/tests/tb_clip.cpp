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
constexpr uint32_t kFpOne = 0x3F800000;
constexpr uint32_t kSegmentBand = 0x457C0000;  // 4032.0, the band planes of a clipped line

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
      // the token ready faces cmd inside the block, so only the stream
      // port must show a low ready in reset
      bench_.check(!dut_.vs_tready && !dut_.clip_tok_valid, "ready or valid high in reset");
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

  // points and lines: every topology with restarts, sizes at their limits,
  // major-axis ties and the edges of the narrower band
  void run_prims(int draws) {
    // 8192 pixels per unit, so the band edges lie inside the frustum
    const float scale = 8192.0f;
    set_viewport(scale, 0.0f, scale, 0.0f);
    auto pixel = [&](double px, double py, float z) {
      return vertex(float(px / scale), float(py / scale), z, 1.0f);
    };
    const double edge = 4032.0, step = 1.0 / 256.0;
    const double limits[] = {-edge - step, -edge, edge - step, edge, 100.25, -4095.0};
    const uint32_t sizes[] = {0x01000100u, 0x40004000u, 0x00000101u, 0x3FFF3FFFu,
                              0x0180017Fu, 0x00004000u, 0x40000100u};
    for (uint32_t size : sizes) {
      send_state(7, size);
      std::vector<model::Beat> points;
      for (double lx : limits) {
        for (double ly : limits) points.push_back(pixel(lx, ly, 0.5f));
      }
      points.push_back(restart_beat());
      points.push_back(pixel(17.5, 33.0 + step, 0.25f));
      points.back().last = true;
      draw_beats(3, points);

      // ties, zero length and both majors, in a list with a restart after
      // an odd vertex
      std::vector<model::Beat> lines;
      const double ends[][4] = {{10, 10, 20, 20},       {10, 10, 0, 20},   {5, 5, 5, 5},
                                {0, 0, 30, 7.5},        {0, 0, 7.5, 30},   {40, 3, -40, -3},
                                {3, 40, -3, -40},       {-edge, 0, edge - step, 1},
                                {0, -edge, 1, edge - step}, {100, 100, 100 + step, 100}};
      for (const auto& e : ends) {
        lines.push_back(pixel(e[0], e[1], 0.125f));
        lines.push_back(pixel(e[2], e[3], 0.875f));
      }
      lines.push_back(pixel(1, 2, 0.5f));
      lines.push_back(restart_beat());
      lines.push_back(pixel(edge - step, 0, 0.5f));
      lines.push_back(pixel(edge, 0, 0.5f));
      lines.push_back(pixel(-edge, 0, 0.5f));
      lines.push_back(pixel(0, -edge - step, 0.5f));
      lines.back().last = true;
      draw_beats(4, lines);

      // a strip around a square, restarted, then one of a single vertex
      std::vector<model::Beat> strip;
      const double path[][2] = {{0, 0}, {64, 0}, {64, 64}, {0, 64}, {0, 0}, {32.5, 96.25}};
      for (const auto& q : path) strip.push_back(pixel(q[0], q[1], 0.5f));
      strip.push_back(restart_beat());
      strip.push_back(pixel(edge - step, edge - step, 0.0f));
      strip.push_back(pixel(-edge, -edge, 1.0f));
      strip.push_back(pixel(-edge, edge, 0.5f));
      strip.push_back(restart_beat());
      strip.push_back(pixel(8, 8, 0.5f));
      strip.back().last = true;
      draw_beats(5, strip);
    }
    end_frame();

    // random draws of every topology with sizes changing between them
    set_viewport(1024.0f, 1024.0f, -1024.0f, 1024.0f);
    for (int d = 0; d < draws; ++d) {
      if (bench_.chance(40)) random_sizes();
      if (bench_.chance(10)) random_viewport();
      draw(3 + int(bench_.below(3)), 1 + int(bench_.below(40)), bench_.chance(20));
      if (bench_.chance(20)) draw(int(bench_.below(3)), 1 + int(bench_.below(20)), false);
    }
    end_frame();
    drain();
    compare_counters();
    std::printf("%ld point and line triangles compared, %ld lines clipped\n", expanded_, clipped_lines_);
    bench_.check(expanded_ > 0, "no point or line triangle compared");
  }

  // the clipper: each plane alone, a floor reaching behind the eye, shared
  // edges in both orders, overflow, then random triangles across every plane
  void run_clip(int draws) {
    set_viewport(1024.0f, 1024.0f, -1024.0f, 1024.0f);
    std::vector<model::Beat> beats;
    auto tri = [&](model::Beat a, model::Beat b, model::Beat c) {
      beats.push_back(a);
      beats.push_back(b);
      beats.push_back(c);
    };

    // reversed depth with an infinite far plane: z is the near distance and
    // w the eye depth, so the corner behind the eye has w = -1
    tri(vertex(-40.0f, -1.0f, 0.1f, 50.0f), vertex(40.0f, -1.0f, 0.1f, 50.0f),
        vertex(0.0f, -1.0f, 0.1f, -1.0f));
    tri(vertex(-2.0f, -1.0f, 0.1f, 2.0f), vertex(0.0f, -1.0f, 0.1f, -1.0f),
        vertex(2.0f, -1.0f, 0.1f, 2.0f));

    // one plane at a time: w, near, far, x low, x high, y low, y high
    tri(vertex(0.1f, 0.1f, 0.0f, -0.5f), vertex(0.5f, 0.1f, 0.5f, 1.0f),
        vertex(0.1f, 0.5f, 0.5f, 1.0f));
    tri(vertex(0.1f, 0.1f, -0.5f, 1.0f), vertex(0.5f, 0.1f, 0.5f, 1.0f),
        vertex(0.1f, 0.5f, 0.5f, 1.0f));
    tri(vertex(0.1f, 0.1f, 1.5f, 1.0f), vertex(0.5f, 0.1f, 0.5f, 1.0f),
        vertex(0.1f, 0.5f, 0.5f, 1.0f));
    tri(vertex(-9.0f, 0.1f, 0.5f, 1.0f), vertex(0.5f, 0.1f, 0.5f, 1.0f),
        vertex(0.1f, 0.5f, 0.5f, 1.0f));
    tri(vertex(9.0f, 0.1f, 0.5f, 1.0f), vertex(0.5f, 0.1f, 0.5f, 1.0f),
        vertex(0.1f, 0.5f, 0.5f, 1.0f));
    tri(vertex(0.1f, -9.0f, 0.5f, 1.0f), vertex(0.5f, 0.1f, 0.5f, 1.0f),
        vertex(0.1f, 0.5f, 0.5f, 1.0f));
    tri(vertex(0.1f, 9.0f, 0.5f, 1.0f), vertex(0.5f, 0.1f, 0.5f, 1.0f),
        vertex(0.1f, 0.5f, 0.5f, 1.0f));

    // every plane at once, for the largest polygon
    tri(vertex(-30.0f, -6.0f, -1.0f, 1.0f), vertex(30.0f, -6.0f, 3.0f, 2.0f),
        vertex(0.0f, 40.0f, 0.5f, -0.25f));
    tri(vertex(-12.0f, 12.0f, 1.2f, 1.0f), vertex(12.0f, 11.0f, -0.3f, 1.0f),
        vertex(0.5f, -30.0f, 0.5f, 0.5f));
    // six planes cut this one down to nine vertices
    tri(vertex(29.9671059f, 27.7587814f, -1.95099115f, 1.99587345f),
        vertex(-20.1101456f, -20.9056358f, 1.29770315f, 2.16888618f),
        vertex(-10.6745424f, 4.96995449f, 2.50911045f, 2.4531548f));

    // a shared edge through the near plane, then through a band plane, taken
    // in both directions by its two triangles
    tri(vertex(0.2f, 0.3f, -0.4f, 1.0f), vertex(0.6f, -0.2f, 0.7f, 1.5f),
        vertex(-0.5f, -0.5f, 0.5f, 1.0f));
    tri(vertex(0.6f, -0.2f, 0.7f, 1.5f), vertex(0.2f, 0.3f, -0.4f, 1.0f),
        vertex(0.9f, 0.6f, 0.3f, 1.0f));
    tri(vertex(7.5f, 0.3f, 0.4f, 1.0f), vertex(0.6f, -0.2f, 0.7f, 1.5f),
        vertex(0.5f, 0.9f, 0.5f, 1.0f));
    tri(vertex(0.6f, -0.2f, 0.7f, 1.5f), vertex(7.5f, 0.3f, 0.4f, 1.0f),
        vertex(0.9f, -0.9f, 0.3f, 1.0f));

    // wholly outside one plane after another has cut it, and overflow
    tri(vertex(0.1f, 0.1f, -0.5f, 1.0f), vertex(9.0f, 0.1f, -0.5f, 1.0f),
        vertex(9.0f, 9.0f, 0.5f, 1.0f));
    tri(vertex(3e38f, 0.1f, 0.5f, 1.0f), vertex(0.5f, 0.1f, 0.5f, 1.0f),
        vertex(0.1f, 0.5f, -0.5f, 1.0f));
    tri(vertex(0.1f, 0.1f, -3e38f, 1.0f), vertex(0.5f, 0.1f, 3e38f, 1.0f),
        vertex(0.1f, 0.5f, 0.5f, 1.0f));
    // zero area and a repeated corner
    tri(vertex(0.1f, 0.1f, -0.5f, 1.0f), vertex(0.2f, 0.2f, 0.5f, 1.0f),
        vertex(0.3f, 0.3f, 0.5f, 1.0f));
    tri(vertex(0.1f, 0.1f, -0.5f, 1.0f), vertex(0.1f, 0.1f, -0.5f, 1.0f),
        vertex(0.3f, 0.3f, 0.5f, 1.0f));
    beats.back().last = true;
    long fans_before = fan_triangles_;
    draw_beats(0, beats);
    bench_.check(fan_triangles_ - fans_before >= 2, "the floor reaching behind the eye is not drawn");

    measure_clip_cost();

    // random triangles, each corner beyond a plane now and then, in every
    // topology and with the viewport changing
    for (int d = 0; d < draws; ++d) {
      if (bench_.chance(20)) random_viewport();
      std::vector<model::Beat> wide;
      int count = 3 + int(bench_.below(24));
      for (int i = 0; i < count; ++i) wide.push_back(wide_vertex());
      wide.back().last = true;
      draw_beats(int(bench_.below(3)), wide);
      if (bench_.chance(10)) end_frame();
    }
    end_frame();
    drain();
    compare_counters();
    bench_.check(planes_cut_ == 0x7F, "a plane never cut a triangle");
    bench_.check(fan_triangles_ > 0, "no clipped triangle compared");
    bench_.check(max_polygon_ >= 9, "no polygon of nine vertices");
  }

  // cycles per triangle with the ports always ready: a list of triangles that
  // need no clipping, then one whose triangles each cross the near plane
  void measure_clip_cost() {
    const int count = 64;
    double per[2];
    for (int pass = 0; pass < 2; ++pass) {
      std::vector<model::Beat> beats;
      for (int i = 0; i < count; ++i) {
        float shift = float(i) / 256.0f;
        beats.push_back(vertex(0.1f + shift, 0.1f, pass ? -0.25f : 0.25f, 1.0f));
        beats.push_back(vertex(0.5f + shift, 0.1f, 0.5f, 1.0f));
        beats.push_back(vertex(0.1f + shift, 0.5f, 0.5f, 1.0f));
      }
      beats.back().last = true;
      drain();
      steady_ = true;
      long start = cycles_;
      draw_beats(0, beats);
      while (!expected_.empty() && cycles_ - start < 100000) tick();
      per[pass] = double(cycles_ - start) / count;
      steady_ = false;
    }
    std::printf("FIGURE clip_unclipped_cost %.2f clocks per triangle that needs no clipping\n", per[0]);
    std::printf("FIGURE clip_near_cost %.1f clocks per triangle cut by the near plane\n", per[1]);
  }

  model::Beat wide_vertex() {
    float w = bench_.chance(15) ? -float(bench_.below(100)) / 50.0f : float(bench_.below(1000)) / 200.0f + 0.01f;
    float reach = bench_.chance(30) ? 12.0f : 1.5f;
    float x = (float(int(bench_.below(2001)) - 1000) / 1000.0f) * reach * (w < 0 ? -w : w);
    float y = (float(int(bench_.below(2001)) - 1000) / 1000.0f) * reach * (w < 0 ? -w : w);
    float z = (float(int(bench_.below(1601)) - 300) / 1000.0f) * w;
    return vertex(x, y, z, w);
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
      // the fault follows a clipped primitive ahead of it out of clip, which
      // can take a few hundred clocks when many planes cut it
      for (int i = 0; i < 800; ++i) {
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

  // draws that rely on the reset value of the viewport words
  void run_reset_words() {
    send_state(8, bits_of(300.0f));
    send_state(10, bits_of(-200.0f));
    draw(0, 30, false);
    send_state(9, bits_of(400.0f));
    draw(1, 30, false);
    end_frame();
    drain();
    compare_counters();
  }

  long triangles() const { return triangles_; }
  long expanded() const { return expanded_; }

 private:
  unit::Bench& bench_;
  Vchd_clip& dut_;
  model::Model model_;
  std::deque<Bits> token_queue_;
  std::deque<model::Beat> vertex_queue_;
  std::deque<Bits> expected_;
  long received_ = 0;
  long triangles_ = 0;
  long expanded_ = 0;
  long clipped_lines_ = 0;
  // what the clipped triangles came to, and which planes cut them
  long fan_triangles_ = 0;
  long cycles_ = 0;
  bool steady_ = false;
  long clip_kept_ = 0;
  long clip_empty_ = 0;
  long clip_dropped_ = 0;
  uint32_t planes_cut_ = 0;
  int max_polygon_ = 0;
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
  // POINT_SIZE as reset, and the decisions of the bench's own assembly
  uint32_t point_size_ = 0x100;
  uint32_t line_width_ = 0x100;
  uint32_t want_nan_ = 0;
  uint32_t want_culled_ = 0;
  uint32_t want_clipped_ = 0;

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

    ++cycles_;
    dut_.cmd_tok_valid = !token_queue_.empty() && (steady_ || bench_.chance(80));
    if (!token_queue_.empty()) unit::put(dut_.cmd_tok_data, token_queue_.front());
    dut_.vs_tvalid = !vertex_queue_.empty() && (steady_ || bench_.chance(85));
    if (!vertex_queue_.empty()) {
      const model::Beat& b = vertex_queue_.front();
      Bits data(128);
      data.words = {b.x, b.y, b.z, b.w};
      unit::put(dut_.vs_tdata, data);
      dut_.vs_tuser = b.restart;
      dut_.vs_tlast = b.last;
    }
    dut_.clip_tok_ready = steady_ || bench_.chance(75);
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
    for (int i = 0; i < 2000000 && (!expected_.empty() || !token_queue_.empty() ||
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

  // the counts of the bench's own decisions, which cover points and lines
  void compare_counters() {
    std::printf("counters: nan %u/%u culled %u/%u clipped %u/%u, triangles %ld\n", count_nan_,
                want_nan_, count_culled_, want_culled_, count_clipped_, want_clipped_, triangles_);
    bench_.check(count_nan_ == want_nan_, "nan count");
    bench_.check(count_culled_ == want_culled_, "culled count");
    bench_.check(count_clipped_ == want_clipped_, "clipped count");
    std::printf("clipper: kept %ld empty %ld dropped %ld, fan triangles %ld, planes cut 0x%02x, "
                "largest polygon %d\n",
                clip_kept_, clip_empty_, clip_dropped_, fan_triangles_, planes_cut_, max_polygon_);
  }

  void frame_draws_model_reset() {
    // the model does not see aborts; a new model keeps its counters apart
    model::Counters c = model_.counters();
    model_nan_base_ = c.nan;
    model_culled_base_ = c.culled;
    model_clipped_base_ = c.clipped;
    count_nan_ = count_culled_ = count_clipped_ = 0;
    want_nan_ = want_culled_ = want_clipped_ = 0;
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
    if (index == 7) {
      // the bench applies POINT_SIZE itself; the per-vertex model does not use it
      point_size_ = value & 0xFFFF;
      line_width_ = (value >> 16) ? value >> 16 : 0x100;
      return;
    }
    run_model({{0x01u | uint32_t(index) << 8 | 1u << 16, value}, {}});
  }

  void random_sizes() {
    uint32_t point = bench_.chance(30) ? 0x100 + bench_.below(0x300) : 0x100 + bench_.below(0x3F01);
    uint32_t line = bench_.chance(25) ? 0 : 0x100 + bench_.below(bench_.chance(50) ? 0x300 : 0x3F01);
    if (bench_.chance(10)) point = bench_.chance(50) ? 0x100 : 0x4000;
    if (bench_.chance(10)) line = bench_.chance(50) ? 0x100 : 0x4000;
    send_state(7, point | line << 16);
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
    if (bench_.chance(60)) random_sizes();
  }

  model::Beat vertex(float x, float y, float z, float w) {
    return {bits_of(x), bits_of(y), bits_of(z), bits_of(w), false, false};
  }

  model::Beat restart_beat() { return model::Beat{bench_.next(), bench_.next(), 0, 0, true, false}; }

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
    const bool small = topology >= 3;
    bool bad = false;
    uint32_t all = 0x7F;
    bool clip = false;
    for (const auto& v : r) {
      bad = bad || v.bad;
      all &= v.outcode;
      clip = clip || (v.outcode & 0x70) || v.outside_guard;
      if (small) clip = clip || outside_narrow(v.screen.x) || outside_narrow(v.screen.y);
    }
    if (bad) {
      ++want_nan_;
      return;
    }
    if (all) {
      ++want_culled_;
      return;
    }
    if (clip) {
      ++want_clipped_;
      if (!small) expect_clipped(corners, prim);
      if (topology >= 4) expect_clipped_line(corners, prim);
      return;
    }
    if (small) {
      const bool point = topology == 3;
      End e[2];
      for (int k = 0; k < 2; ++k) {
        size_t i = point ? 0 : size_t(k);
        e[k].x = r[i].screen.x;
        e[k].y = r[i].screen.y;
        e[k].z = r[i].screen.z;
        e[k].w = flush_denormal(corners[i]->w);
        e[k].weight1 = (point || k == 0) ? 0 : kWeightOne;
      }
      expect_expanded(point, e, prim);
      return;
    }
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

  // a triangle through the clipper: the model's clipping functions, then the
  // fan in order
  void expect_clipped(const std::vector<const model::Beat*>& corners, uint32_t prim) {
    std::vector<model::ClipVertex> poly(3);
    for (size_t k = 0; k < 3; ++k) {
      poly[k].x = flush_denormal(corners[k]->x);
      poly[k].y = flush_denormal(corners[k]->y);
      poly[k].z = flush_denormal(corners[k]->z);
      poly[k].w = flush_denormal(corners[k]->w);
    }
    poly[1].b1 = kFpOne;
    poly[2].b2 = kFpOne;
    const model::Viewport vp = model_.viewport();
    model::ClipTrace trace;
    model::ClipOutcome outcome = model::clip_polygon(&poly, false, vp, model::kGuardBand, &trace);
    planes_cut_ |= trace.planes_cut;
    if (trace.max_vertices > max_polygon_) max_polygon_ = trace.max_vertices;
    if (outcome == model::ClipOutcome::kEmpty) {
      ++clip_empty_;
      return;
    }
    if (outcome == model::ClipOutcome::kDropped) {
      ++clip_dropped_;
      return;
    }
    std::vector<model::ClipCorner> out(poly.size());
    for (size_t i = 0; i < poly.size(); ++i) {
      if (!model::clip_corner(poly[i], vp, &out[i])) {
        ++clip_dropped_;
        return;
      }
    }
    ++clip_kept_;
    for (size_t k = 1; k + 1 < out.size(); ++k) {
      const model::ClipCorner* fan[3] = {&out[0], &out[k], &out[k + 1]};
      Bits t(kStokWidth);
      t.place(0, unit::from_u64(2, kStokTri));
      Bits source(256);
      source.place(0, unit::from_u64(24, prim));
      source.place(24, unit::from_u64(8, uint64_t(draw_index_)));
      for (int i = 0; i < 3; ++i) {
        const model::ClipCorner& c = *fan[i];
        int lsb = kStokV0 + i * kVertexWidth;
        t.place(lsb, unit::from_u64(21, uint64_t(uint32_t(c.screen.x))));
        t.place(lsb + 21, unit::from_u64(21, uint64_t(uint32_t(c.screen.y))));
        t.place(lsb + 42, unit::from_u64(24, c.screen.z));
        source.place(32 + 32 * i, unit::from_u64(32, c.w));
        source.place(128 + 42 * i, unit::from_u64(21, c.weight1));
        source.place(149 + 42 * i, unit::from_u64(21, c.weight2));
      }
      t.place(kStokSource, source);
      t.set_bit(kStokNoCull, false);
      expected_.push_back(t);
      ++triangles_;
      ++fan_triangles_;
    }
  }

  // points and lines keep 64 pixels inside the guard band
  static bool outside_narrow(int32_t v) { return v < -(1 << 20) + (1 << 14) || v > (1 << 20) - (1 << 14) - 1; }

  static int32_t clamp_fix(int64_t v) {
    return int32_t(v < -(1 << 20) ? -(1 << 20) : (v > (1 << 20) - 1 ? (1 << 20) - 1 : v));
  }

  struct End {
    int64_t x = 0, y = 0;
    uint32_t z = 0, w = 0, weight1 = 0, weight2 = 0;
  };

  // a line through the clipper as a segment, with the band planes at 4032
  // pixels, then expanded from its clipped ends
  void expect_clipped_line(const std::vector<const model::Beat*>& corners, uint32_t prim) {
    std::vector<model::ClipVertex> segment(2);
    for (size_t k = 0; k < 2; ++k) {
      segment[k].x = flush_denormal(corners[k]->x);
      segment[k].y = flush_denormal(corners[k]->y);
      segment[k].z = flush_denormal(corners[k]->z);
      segment[k].w = flush_denormal(corners[k]->w);
    }
    segment[1].b1 = kFpOne;
    const model::Viewport vp = model_.viewport();
    if (model::clip_polygon(&segment, true, vp, kSegmentBand) != model::ClipOutcome::kKept) return;
    End e[2];
    for (size_t k = 0; k < 2; ++k) {
      model::ClipCorner c;
      if (!model::clip_corner(segment[k], vp, &c)) return;
      e[k].x = c.screen.x;
      e[k].y = c.screen.y;
      e[k].z = c.screen.z;
      e[k].w = c.w;
      e[k].weight1 = c.weight1;
      e[k].weight2 = c.weight2;
    }
    ++clipped_lines_;
    expect_expanded(false, e, prim);
  }

  // points and lines from the specification: the quadrilateral q0..q3, sent
  // as (q0, q1, q2) and (q0, q2, q3) without face culling
  void expect_expanded(bool point, const End* e, uint32_t prim) {
    const int64_t size = point ? point_size_ : line_width_;
    const int64_t h = size >> 1;
    int64_t qx[4], qy[4];
    if (point) {
      qx[0] = qx[3] = e[0].x - h;
      qx[1] = qx[2] = e[0].x - h + size;
      qy[0] = qy[1] = e[0].y - h;
      qy[2] = qy[3] = e[0].y - h + size;
    } else {
      int64_t dx = e[1].x - e[0].x, dy = e[1].y - e[0].y;
      bool x_major = (dx < 0 ? -dx : dx) >= (dy < 0 ? -dy : dy);
      int64_t* along = x_major ? qx : qy;
      int64_t* across = x_major ? qy : qx;
      int64_t a0 = x_major ? e[0].x : e[0].y, a1 = x_major ? e[1].x : e[1].y;
      int64_t c0 = x_major ? e[0].y : e[0].x, c1 = x_major ? e[1].y : e[1].x;
      along[0] = along[3] = a0;
      along[1] = along[2] = a1;
      across[0] = c0 - h;
      across[1] = c1 - h;
      across[2] = c1 - h + size;
      across[3] = c0 - h + size;
    }
    const int quad_corner[2][3] = {{0, 1, 2}, {0, 2, 3}};
    const int end_of[4] = {0, 1, 1, 0};
    for (int tri = 0; tri < 2; ++tri) {
      Bits t(kStokWidth);
      t.place(0, unit::from_u64(2, kStokTri));
      Bits source(256);
      source.place(0, unit::from_u64(24, prim));
      source.place(24, unit::from_u64(8, uint64_t(draw_index_)));
      for (int k = 0; k < 3; ++k) {
        int q = quad_corner[tri][k];
        const End& end = e[end_of[q]];
        int lsb = kStokV0 + k * kVertexWidth;
        t.place(lsb, unit::from_u64(21, uint64_t(uint32_t(clamp_fix(qx[q])))));
        t.place(lsb + 21, unit::from_u64(21, uint64_t(uint32_t(clamp_fix(qy[q])))));
        t.place(lsb + 42, unit::from_u64(24, end.z));
        source.place(32 + 32 * k, unit::from_u64(32, end.w));
        source.place(128 + 42 * k, unit::from_u64(21, end.weight1));
        source.place(149 + 42 * k, unit::from_u64(21, end.weight2));
      }
      t.place(kStokSource, source);
      t.set_bit(kStokNoCull, true);
      expected_.push_back(t);
      ++triangles_;
      ++expanded_;
    }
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
  } else if (bench.test() == "reset_words") {
    clip.run_reset_words();
  } else if (bench.test() == "clip") {
    clip.run_clip(draws);
  } else if (bench.test() == "prims") {
    clip.run_prims(draws);
  } else {
    bench.check(false, "unknown +test=" + bench.test());
  }
  std::printf("%ld triangles compared\n", clip.triangles());
  dut.final();
  return bench.finish();
}
