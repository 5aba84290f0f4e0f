// unit bench of chd_order: tags, shader lanes, per-position retire order, faults and abort
#include <algorithm>
#include <map>
#include <set>

#include "Vchd_order.h"
#include "unit_bench.h"

using unit::Bits;

namespace {

constexpr int kTags = 512;
constexpr int kStateW = 71;
constexpr int kConstW = 64;
constexpr int kDepthW = 384;
constexpr int kBaryW = 256;
constexpr int kColorW = 256;
constexpr int kShaderDepthW = 96;
constexpr int kTimeLimit = 256;
constexpr int kFaultShaderTag = 9;
constexpr int kFaultShaderTimeout = 11;
constexpr int kKindPrim = 0;
constexpr int kKindBegin = 1;
constexpr int kKindEnd = 2;

int log2i(int value) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  return bits;
}

// one quad as the bench issued it and, later, as the shader answered it
struct Quad {
  int id = 0;
  int lane = 0;
  int set = 0;
  int quad_x = 0;
  int quad_y = 0;
  int pixel_x = 0;
  int pixel_y = 0;
  int prim = 0;
  int pass = 0;
  bool late = false;
  Bits coverage{16};
  Bits depth{kDepthW};
  Bits bary{kBaryW};
  Bits state{kStateW};
  Bits blend_const{kConstW};
  int latency = -1;  // fixed shader latency, or -1 for the bench's range
  int tag = -1;
  bool answered = false;
  bool given_up = false;
  Bits color{kColorW};
  Bits kill{4};
  Bits shader_depth{kShaderDepthW};
};

struct Beat {
  int kind = kKindPrim;
  int set = 0;
  int tile_x = 0;
  int tile_y = 0;
  int pass = 0;
  int prim = 0;
  Bits state{kStateW};
  Bits blend_const{kConstW};
  std::vector<int> quads;  // index per lane into quads, -1 when the lane is empty
};

struct Answer {
  int tag;
  long due;
};

struct Fault {
  int code;
  int addr;
  bool operator<(const Fault& other) const {
    return code != other.code ? code < other.code : addr < other.addr;
  }
};

class OrderBench {
 public:
  OrderBench(unit::Bench& bench, Vchd_order& dut) : bench_(bench), dut_(dut) {
    lanes_ = std::stoi(bench.plusarg("lanes", "2"));
    tile_ = std::stoi(bench.plusarg("tile", "32"));
    tile_coord_w_ = log2i(2048 / tile_);
    quad_coord_w_ = log2i(tile_ / 2);
    quads_per_axis_ = tile_ / 2;
  }

  // knobs
  int issue_percent = 100;
  int request_ready_percent = 100;
  int response_ready_percent = 100;
  int retire_ready_percent = 100;
  int positions = 0;  // 0: any position of the tile
  int latency_min = 64;
  int latency_max = 256;
  int lose_percent = 0;
  bool reverse_pairs = false;
  bool full_beats = false;
  int double_percent = 0;
  int early_percent = 0;

  long cycle_count = 0;
  long issued = 0;
  long retired = 0;
  long given_up = 0;
  long dropped = 0;
  long false_responses = 0;
  long early_responses = 0;

  void reset(int cycles) {
    dut_.rst_n = 1;
    dut_.eval();
    dut_.rst_n = 0;
    idle_inputs();
    dut_.eval();
    for (int i = 0; i < cycles; ++i) {
      check_reset_outputs();
      unit::rising_edge(bench_.context(), dut_);
    }
    check_reset_outputs();
    dut_.rst_n = 1;
    dut_.eval();
    quads_.clear();
    beats_.clear();
    for (auto& lane : requested_) lane.clear();
    by_position_.clear();
    at_shader_.clear();
    answers_.clear();
    held_lane_.assign(lanes_, -1);
    dropped_.clear();
    false_tags_.clear();
    round_given_up_.clear();
    round_timeouts_.clear();
    lost_.clear();
    expected_faults_.clear();
    abort_ = false;
    abort_cycles_ = 0;
    requested_.assign(lanes_, {});
  }

  void set_abort(bool on) {
    abort_ = on;
    abort_cycles_ = 0;
  }

  // one clock
  void cycle() {
    if (beats_.empty() && !abort_stop_) make_beat();
    drive_beat();
    drive_shader();
    dut_.zs_ret_ready = 0;
    for (int l = 0; l < lanes_; ++l) {
      if (bench_.chance(retire_ready_percent)) dut_.zs_ret_ready |= 1u << l;
    }
    dut_.fe_abort = abort_;
    dut_.eval();

    sample_beat();
    sample_requests();
    sample_responses();
    sample_retires();
    sample_drops();
    sample_faults();

    unit::rising_edge(bench_.context(), dut_);
    ++cycle_count;
    if (abort_) ++abort_cycles_;
  }

  bool drained() const {
    return beats_.empty() && answers_.empty() && false_tags_.empty() &&
           std::all_of(held_lane_.begin(), held_lane_.end(), [](int t) { return t < 0; });
  }

  bool lists_empty() const {
    for (auto& entry : by_position_) {
      if (!entry.second.empty()) return false;
    }
    return true;
  }

  // answer every quad the shader was told to lose, as a late response
  void answer_lost() {
    for (int tag : lost_) answers_.push_back({tag, cycle_count + 1 + (long)bench_.below(20)});
    lost_.clear();
  }

  void inject_false_response(int tag) { false_tags_.push_back(tag); }

  long lost_count() const { return static_cast<long>(lost_.size()); }

  void stop_issue(bool stop) { abort_stop_ = stop; }

  // a beat of set 0 with one quad per lane at the given columns of row quad_y,
  // each answered after its own latency; a column of -1 leaves the lane empty
  void script_beat(const std::vector<int>& quad_x, int quad_y, const std::vector<int>& latency) {
    Beat beat = new_beat(kKindPrim, 0);
    for (int l = 0; l < lanes_; ++l) {
      if (quad_x[l] < 0) continue;
      Quad quad = new_quad(beat, l, quad_x[l], quad_y);
      quad.latency = latency[l];
      quads_.push_back(quad);
      beat.quads[l] = quad.id;
    }
    beats_.push_back(beat);
  }

  void finish_checks() {
    bench_.check(lists_empty(), "quads never retired");
    bench_.check(expected_faults_.empty(),
                 "expected faults not reported: " + std::to_string(expected_faults_.size()));
    bench_.check(dut_.ord_quiet, "order not quiet at the end");
  }

  int tags_at_shader() const { return static_cast<int>(at_shader_.size()); }
  bool abort_stop_ = false;

 private:
  unit::Bench& bench_;
  Vchd_order& dut_;
  int lanes_ = 2;
  int tile_ = 32;
  int tile_coord_w_ = 6;
  int quad_coord_w_ = 4;
  int quads_per_axis_ = 16;

  std::vector<Quad> quads_;
  std::deque<Beat> beats_;
  std::vector<std::deque<int>> requested_;       // per lane, issued quads awaiting their request
  std::map<int, std::deque<int>> by_position_;   // issue order per position
  std::map<int, int> at_shader_;                 // tag -> quad
  std::vector<Answer> answers_;
  std::vector<int> held_lane_;
  std::vector<int> lost_;
  std::vector<int> false_tags_;
  std::multiset<Fault> expected_faults_;
  bool abort_ = false;
  long abort_cycles_ = 0;
  int next_prim_ = 0;
  int pass_ = 3;

  int position_key(int set, int x, int y) const {
    return (set * quads_per_axis_ + y) * quads_per_axis_ + x;
  }

  void idle_inputs() {
    dut_.zs_ord_valid = 0;
    dut_.shreq_ready = 0;
    dut_.shrsp_valid = 0;
    dut_.zs_ret_ready = 0;
    dut_.fe_abort = 0;
    dut_.ord_fault_ready = 1;
  }

  void check_reset_outputs() {
    bench_.check(!dut_.zs_ord_ready && !dut_.shreq_valid && !dut_.shrsp_ready && !dut_.ord_ret_valid &&
                     !dut_.ord_fault_valid && !dut_.ord_drop_valid,
                 "valid or ready high in reset");
  }

  // stimulus
  Beat new_beat(int kind, int set) {
    Beat beat;
    beat.kind = kind;
    beat.set = set;
    beat.tile_x = bench_.below(1u << tile_coord_w_);
    beat.tile_y = bench_.below(1u << tile_coord_w_);
    beat.pass = pass_;
    beat.prim = next_prim_++ & 2047;
    beat.state = bench_.random_bits(kStateW);
    beat.blend_const = bench_.random_bits(kConstW);
    beat.quads.assign(lanes_, -1);
    return beat;
  }

  Quad new_quad(const Beat& beat, int lane, int quad_x, int quad_y) {
    Quad quad;
    quad.id = static_cast<int>(quads_.size());
    quad.lane = lane;
    quad.set = beat.set;
    quad.quad_x = quad_x;
    quad.quad_y = quad_y;
    quad.pixel_x = beat.tile_x * tile_ + quad.quad_x * 2;
    quad.pixel_y = beat.tile_y * tile_ + quad.quad_y * 2;
    quad.prim = beat.prim;
    quad.pass = beat.pass;
    quad.late = bench_.chance(20);
    do {
      quad.coverage = bench_.random_bits(16);
    } while (quad.coverage.low64() == 0);
    quad.depth = bench_.random_bits(kDepthW);
    quad.bary = bench_.random_bits(kBaryW);
    quad.state = beat.state;
    quad.blend_const = beat.blend_const;
    return quad;
  }

  void make_beat() {
    if (!bench_.chance(issue_percent)) return;
    int token = bench_.below(40);
    int kind = token == 0 ? kKindBegin : token == 1 ? kKindEnd : kKindPrim;
    Beat beat = new_beat(kind, bench_.below(2));
    if (beat.kind == kKindPrim) {
      bool any = false;
      for (int l = 0; l < lanes_; ++l) {
        if (!full_beats && !bench_.chance(85) && !(l == lanes_ - 1 && !any)) continue;
        int columns = quads_per_axis_ / 2;
        int span = positions ? positions : quads_per_axis_ * columns;
        int slot = bench_.below(span);
        int column = slot % columns;
        int quad_y = (slot / columns) % quads_per_axis_;
        int parity = lanes_ > 1 ? l : bench_.below(2);
        Quad quad = new_quad(beat, l, column * 2 + parity, quad_y);
        quads_.push_back(quad);
        beat.quads[l] = quad.id;
        any = true;
      }
    }
    beats_.push_back(beat);
  }

  void drive_beat() {
    dut_.zs_ord_valid = 0;
    if (beats_.empty()) return;
    const Beat& beat = beats_.front();
    int lanes = lanes_;
    Bits quad_valid(lanes), quad_x(lanes * quad_coord_w_), quad_y(lanes * quad_coord_w_);
    Bits coverage(lanes * 16), depth(lanes * kDepthW), bary(lanes * kBaryW), late(lanes);
    for (int l = 0; l < lanes; ++l) {
      if (beat.quads[l] < 0) continue;
      const Quad& quad = quads_[beat.quads[l]];
      quad_valid.set_bit(l, true);
      quad_x.place(l * quad_coord_w_, unit::from_u64(quad_coord_w_, quad.quad_x));
      quad_y.place(l * quad_coord_w_, unit::from_u64(quad_coord_w_, quad.quad_y));
      coverage.place(l * 16, quad.coverage);
      depth.place(l * kDepthW, quad.depth);
      bary.place(l * kBaryW, quad.bary);
      late.set_bit(l, quad.late);
    }
    dut_.zs_ord_valid = 1;
    dut_.zs_ord_kind = beat.kind;
    dut_.zs_ord_set = beat.set;
    dut_.zs_ord_tile_x = beat.tile_x;
    dut_.zs_ord_tile_y = beat.tile_y;
    dut_.zs_ord_pass = beat.pass;
    dut_.zs_ord_prim = beat.prim;
    unit::put(dut_.zs_ord_state, beat.state);
    unit::put(dut_.zs_ord_blend_const, beat.blend_const);
    unit::put(dut_.zs_ord_quad_valid, quad_valid);
    unit::put(dut_.zs_ord_quad_x, quad_x);
    unit::put(dut_.zs_ord_quad_y, quad_y);
    unit::put(dut_.zs_ord_coverage, coverage);
    unit::put(dut_.zs_ord_depth, depth);
    unit::put(dut_.zs_ord_bary, bary);
    unit::put(dut_.zs_ord_late, late);
  }

  void sample_beat() {
    if (!(dut_.zs_ord_valid && dut_.zs_ord_ready)) return;
    Beat beat = beats_.front();
    beats_.pop_front();
    if (beat.kind != kKindPrim) return;
    for (int l = 0; l < lanes_; ++l) {
      if (beat.quads[l] < 0) continue;
      Quad& quad = quads_[beat.quads[l]];
      if (abort_) {
        dropped_.push_back(quad.id);
        continue;
      }
      requested_[lanes_ > 1 ? l : 0].push_back(quad.id);
      by_position_[position_key(quad.set, quad.quad_x, quad.quad_y)].push_back(quad.id);
      ++issued;
    }
  }

  // shader model: takes requests, answers later in any order on any lane
  void drive_shader() {
    dut_.shreq_ready = 0;
    for (int l = 0; l < lanes_; ++l) {
      if (bench_.chance(request_ready_percent)) dut_.shreq_ready |= 1u << l;
    }
    if (early_percent && bench_.chance(early_percent)) answer_early();

    // a lane keeps offering its response until it is taken
    Bits valid(lanes_), tags(lanes_ * 9), colors(lanes_ * kColorW), kills(lanes_ * 4),
        depths(lanes_ * kShaderDepthW);
    for (int l = 0; l < lanes_; ++l) {
      if (held_lane_[l] < 0) pick_answer(l);
      int tag = held_lane_[l];
      if (tag < 0) continue;
      valid.set_bit(l, true);
      tags.place(l * 9, unit::from_u64(9, tag & (kTags - 1)));
      auto found = at_shader_.find(tag);
      if (found != at_shader_.end() && tag < kTags) {
        const Quad& quad = quads_[found->second];
        colors.place(l * kColorW, quad.color);
        kills.place(l * 4, quad.kill);
        depths.place(l * kShaderDepthW, quad.shader_depth);
      } else {
        colors.place(l * kColorW, bench_.random_bits(kColorW));
      }
    }
    unit::put(dut_.shrsp_valid, valid);
    unit::put(dut_.shrsp_tag, tags);
    unit::put(dut_.shrsp_color, colors);
    unit::put(dut_.shrsp_kill, kills);
    unit::put(dut_.shrsp_depth, depths);
  }

  // a response with the tag of a waiting request, taken in the clock that the
  // request is taken or before it, when the tag is not yet outstanding
  void answer_early() {
    for (int l = 0; l < lanes_; ++l) {
      if (!((dut_.shreq_valid >> l) & 1)) continue;
      int tag = static_cast<int>(unit::get_field(dut_.shreq_tag, lanes_ * 9, l * 9, 9).low64());
      for (int k = 0; k < lanes_; ++k) {
        if (held_lane_[k] >= 0 || !((dut_.shrsp_ready >> k) & 1)) continue;
        if (bench_.chance(50)) {
          dut_.shreq_ready |= 1u << l;
        } else {
          dut_.shreq_ready &= ~(1u << l);
        }
        held_lane_[k] = tag + kTags;
        ++early_responses;
        return;
      }
    }
  }

  void pick_answer(int lane) {
    // false tags carry kTags added; they are offered only while nothing is outstanding
    if (!false_tags_.empty()) {
      int tag = false_tags_.back();
      false_tags_.pop_back();
      held_lane_[lane] = tag + kTags;
      return;
    }
    std::vector<size_t> due;
    for (size_t i = 0; i < answers_.size(); ++i) {
      if (answers_[i].due <= cycle_count) due.push_back(i);
    }
    if (due.empty()) return;
    size_t choice = reverse_pairs ? due.back() : due[bench_.below(due.size())];
    held_lane_[lane] = answers_[choice].tag;
    answers_.erase(answers_.begin() + choice);
  }

  void sample_requests() {
    for (int l = 0; l < lanes_; ++l) {
      if (!((dut_.shreq_valid >> l) & 1) || !((dut_.shreq_ready >> l) & 1)) continue;
      int tag = static_cast<int>(unit::get_field(dut_.shreq_tag, lanes_ * 9, l * 9, 9).low64());
      int x = static_cast<int>(unit::get_field(dut_.shreq_x, lanes_ * 11, l * 11, 11).low64());
      int y = static_cast<int>(unit::get_field(dut_.shreq_y, lanes_ * 11, l * 11, 11).low64());
      Bits coverage = unit::get_field(dut_.shreq_coverage, lanes_ * 16, l * 16, 16);
      Bits bary = unit::get_field(dut_.shreq_bary, lanes_ * kBaryW, l * kBaryW, kBaryW);
      int prim = static_cast<int>(unit::get_field(dut_.shreq_prim, lanes_ * 11, l * 11, 11).low64());
      int pass = static_cast<int>(unit::get_field(dut_.shreq_pass, lanes_ * 8, l * 8, 8).low64());
      if (requested_[l].empty()) {
        bench_.check(false, "shader request with no quad issued on lane " + std::to_string(l));
        continue;
      }
      Quad& quad = quads_[requested_[l].front()];
      requested_[l].pop_front();
      bench_.check(x == quad.pixel_x && y == quad.pixel_y,
                   "request position " + std::to_string(x) + "," + std::to_string(y) + " expected " +
                       std::to_string(quad.pixel_x) + "," + std::to_string(quad.pixel_y));
      bench_.check(coverage == quad.coverage && bary == quad.bary, "request coverage or bary");
      bench_.check(prim == quad.prim && pass == quad.pass, "request prim or pass");
      bench_.check(at_shader_.count(tag) == 0,
                   "tag " + std::to_string(tag) + " issued while the shader holds it");
      bench_.check(lanes_ == 1 || (tag & 1) == (quad.quad_x & 1), "tag bank is not the quad column");
      quad.tag = tag;
      quad.color = bench_.random_bits(kColorW);
      quad.kill = bench_.random_bits(4);
      quad.shader_depth = bench_.random_bits(kShaderDepthW);
      at_shader_[tag] = quad.id;
      if (lose_percent && bench_.chance(lose_percent)) {
        lost_.push_back(tag);
      } else {
        long latency = quad.latency >= 0 ? quad.latency
                                         : latency_min + bench_.below(latency_max - latency_min + 1);
        answers_.push_back({tag, cycle_count + latency});
      }
    }
  }

  void sample_responses() {
    for (int l = 0; l < lanes_; ++l) {
      if (!((dut_.shrsp_valid >> l) & 1) || !((dut_.shrsp_ready >> l) & 1)) continue;
      int tag = held_lane_[l];
      held_lane_[l] = -1;
      if (tag >= kTags) {
        expected_faults_.insert({kFaultShaderTag, tag - kTags});
        ++false_responses;
        continue;
      }
      auto found = at_shader_.find(tag);
      bench_.check(found != at_shader_.end(), "bench answered a tag it does not hold");
      if (found == at_shader_.end()) continue;
      Quad& quad = quads_[found->second];
      if (!quad.given_up) quad.answered = true;
      at_shader_.erase(found);
      // the same tag again in the next clock is no longer outstanding
      if (double_percent && bench_.chance(double_percent)) held_lane_[l] = tag + kTags;
    }
  }

  void sample_retires() {
    for (int l = 0; l < lanes_; ++l) {
      if (!((dut_.ord_ret_valid >> l) & 1) || !((dut_.zs_ret_ready >> l) & 1)) continue;
      int set = (dut_.ord_ret_set >> l) & 1;
      int x = static_cast<int>(
          unit::get_field(dut_.ord_ret_quad_x, lanes_ * quad_coord_w_, l * quad_coord_w_, quad_coord_w_)
              .low64());
      int y = static_cast<int>(
          unit::get_field(dut_.ord_ret_quad_y, lanes_ * quad_coord_w_, l * quad_coord_w_, quad_coord_w_)
              .low64());
      Bits coverage = unit::get_field(dut_.ord_ret_coverage, lanes_ * 16, l * 16, 16);
      bench_.check(lanes_ == 1 || (x & 1) == l, "retire lane is not the quad column");
      auto& order = by_position_[position_key(set, x, y)];
      if (order.empty()) {
        bench_.check(false, "retire at a position with nothing outstanding");
        continue;
      }
      Quad& quad = quads_[order.front()];
      order.pop_front();
      ++retired;
      std::string where = " (quad " + std::to_string(quad.id) + " tag " + std::to_string(quad.tag) + ")";
      bool late = (dut_.ord_ret_late >> l) & 1;
      bench_.check(late == quad.late, "retire late flag" + where);
      bench_.check(unit::get_field(dut_.ord_ret_depth, lanes_ * kDepthW, l * kDepthW, kDepthW) ==
                       quad.depth,
                   "retire depth" + where);
      bench_.check(unit::get_field(dut_.ord_ret_state, lanes_ * kStateW, l * kStateW, kStateW) ==
                           quad.state &&
                       unit::get_field(dut_.ord_ret_blend_const, lanes_ * kConstW, l * kConstW,
                                       kConstW) == quad.blend_const,
                   "retire state" + where);
      if (quad.answered) {
        bench_.check(coverage == quad.coverage, "retire coverage" + where);
        bench_.check(
            unit::get_field(dut_.ord_ret_color, lanes_ * kColorW, l * kColorW, kColorW) == quad.color &&
                unit::get_field(dut_.ord_ret_kill, lanes_ * 4, l * 4, 4) == quad.kill &&
                unit::get_field(dut_.ord_ret_shader_depth, lanes_ * kShaderDepthW,
                                l * kShaderDepthW, kShaderDepthW) == quad.shader_depth,
            "retire colour" + where);
      } else {
        // only a quad given up on may retire before its answer, with no coverage
        bool allowed = abort_ && abort_cycles_ >= kTimeLimit;
        bench_.check(allowed, "quad retired before its response" + where);
        bench_.check(coverage.low64() == 0, "quad given up on keeps coverage" + where);
        quad.given_up = true;
        ++given_up;
        round_given_up_.insert(quad.tag);
      }
    }
  }

  std::deque<int> dropped_;

  void sample_drops() {
    for (int l = 0; l < lanes_; ++l) {
      if (!((dut_.ord_drop_valid >> l) & 1)) continue;
      int x = static_cast<int>(
          unit::get_field(dut_.ord_drop_quad_x, lanes_ * quad_coord_w_, l * quad_coord_w_, quad_coord_w_)
              .low64());
      bench_.check(!dropped_.empty(), "drop report with no quad dropped");
      if (dropped_.empty()) continue;
      const Quad& quad = quads_[dropped_.front()];
      dropped_.pop_front();
      ++dropped;
      bench_.check(x == quad.quad_x, "drop report position");
    }
  }

  void sample_faults() {
    if (!dut_.ord_fault_valid) return;
    Fault fault{dut_.ord_fault_code, static_cast<int>(dut_.ord_fault_addr)};
    auto found = expected_faults_.find(fault);
    if (found != expected_faults_.end()) {
      expected_faults_.erase(found);
      return;
    }
    // one time-limit record per abort, checked when the abort is over
    if (fault.code == kFaultShaderTimeout) {
      round_timeouts_.push_back(fault.addr);
      return;
    }
    bench_.check(false, "unexpected fault code " + std::to_string(fault.code) + " addr " +
                            std::to_string(fault.addr));
  }

 public:
  std::set<int> round_given_up_;
  std::vector<int> round_timeouts_;

  // the abort reports the time limit once, with the tag of a quad it gave up on
  void settle_timeouts() {
    if (round_given_up_.empty()) {
      bench_.check(round_timeouts_.empty(), "time-limit fault with no quad given up");
    } else {
      bench_.check(round_timeouts_.size() == 1,
                   "time-limit faults: " + std::to_string(round_timeouts_.size()) + ", expected one");
      bench_.check(!round_timeouts_.empty() && round_given_up_.count(round_timeouts_[0]),
                   "time-limit fault names a tag that was not given up");
    }
    round_given_up_.clear();
    round_timeouts_.clear();
  }
};

}  // namespace

int main(int argc, char** argv) {
  unit::Bench bench(argc, argv);
  Vchd_order dut{bench.context()};
  dut.clk = 0;
  dut.eval();
  OrderBench order{bench, dut};
  order.reset(3);
  const std::string test = bench.test();

  auto run = [&](long cycles) {
    for (long i = 0; i < cycles; ++i) order.cycle();
  };
  auto drain = [&](long limit) {
    order.stop_issue(true);
    long waited = 0;
    while (!(order.drained() && order.lists_empty() && dut.ord_quiet) && waited < limit) {
      order.cycle();
      ++waited;
    }
    bench.check(waited < limit, "order did not drain");
    order.stop_issue(false);
  };

  if (test == "random") {
    order.request_ready_percent = 80;
    order.response_ready_percent = 80;
    order.retire_ready_percent = 70;
    order.issue_percent = 80;
    order.latency_min = 1;
    order.latency_max = 300;
    run(40000);
    drain(5000);
  } else if (test == "collide") {
    // few positions, so most quads wait behind an older one at their position
    order.positions = 3;
    order.latency_min = 1;
    order.latency_max = 120;
    order.retire_ready_percent = 60;
    run(30000);
    drain(5000);
  } else if (test == "reverse") {
    // one position, the shader always answers the newest request first
    order.positions = 1;
    order.reverse_pairs = true;
    order.latency_min = 1;
    order.latency_max = 8;
    run(20000);
    drain(5000);
  } else if (test == "false_tag") {
    order.latency_min = 1;
    order.latency_max = 100;
    for (int round = 0; round < 40; ++round) {
      run(200);
      drain(5000);
      order.stop_issue(true);
      for (int i = 0; i < 1 + (int)bench.below(3); ++i) order.inject_false_response(bench.below(512));
      run(20);
      order.stop_issue(false);
    }
    drain(5000);
  } else if (test == "double") {
    // a second response for one tag, right behind the first on its lane
    order.latency_min = 1;
    order.latency_max = 100;
    order.double_percent = 2;
    run(20000);
    order.double_percent = 0;
    drain(5000);
  } else if (test == "early") {
    // responses that come before their request is taken, or in its clock
    order.request_ready_percent = 60;
    order.latency_min = 1;
    order.latency_max = 100;
    order.early_percent = 3;
    run(20000);
    order.early_percent = 0;
    drain(5000);
    bench.check(order.early_responses > 100,
                "too few early responses: " + std::to_string(order.early_responses));
  } else if (test == "late_quiet") {
    // once an abort is over, the late answers of quads given up at the time
    // limit only free their tags and leave order quiet
    long busy = 0;
    long late = 0;
    for (int round = 0; round < 4; ++round) {
      order.latency_min = 20;
      order.latency_max = 200;
      run(2000);
      order.lose_percent = 5;
      run(300);
      order.lose_percent = 0;
      order.set_abort(true);
      long waited = 0;
      while (!(order.lists_empty() && dut.ord_quiet) && waited < 2000) {
        order.cycle();
        ++waited;
      }
      bench.check(waited < 2000, "abort did not finish");
      run(50);
      order.settle_timeouts();
      order.set_abort(false);
      order.stop_issue(true);
      waited = 0;
      while (!(order.drained() && dut.ord_quiet) && waited < 2000) {
        order.cycle();
        ++waited;
      }
      bench.check(waited < 2000, "order did not settle after the abort");
      late += order.lost_count();
      order.answer_lost();
      for (long i = 0; !order.drained() || i < 20; ++i) {
        order.cycle();
        if (!dut.ord_quiet) ++busy;
      }
      order.stop_issue(false);
    }
    bench.check(late > 20, "too few late answers: " + std::to_string(late));
    bench.check(busy == 0, "order left quiet in " + std::to_string(busy) + " clocks of " +
                               std::to_string(late) + " late answers");
    drain(5000);
  } else if (test == "abort") {
    // some responses never come before the time limit, later ones come late
    for (int round = 0; round < 6; ++round) {
      order.positions = round % 2 ? 4 : 0;
      order.latency_min = 20;
      order.latency_max = 200;
      run(2700);
      order.lose_percent = 3;
      run(300);
      order.set_abort(true);
      long waited = 0;
      while (!(order.lists_empty() && dut.ord_quiet) && waited < 2000) {
        order.cycle();
        ++waited;
      }
      bench.check(waited < 2000, "abort did not finish (lists " + std::to_string(order.lists_empty()) +
                                     ", quiet " + std::to_string(dut.ord_quiet) + ", at shader " +
                                     std::to_string(order.tags_at_shader()) + ")");
      run(50);
      order.settle_timeouts();
      order.lose_percent = 0;
      if (round % 2) order.answer_lost();
      run(300);
      order.set_abort(false);
    }
    order.answer_lost();
    drain(5000);
    order.settle_timeouts();
  } else if (test == "rate") {
    // no backpressure, the shader spread over its full latency range
    order.latency_min = 64;
    order.latency_max = 256;
    order.full_beats = true;
    run(3000);
    long issued = order.issued;
    long retired = order.retired;
    long cycles = order.cycle_count;
    run(20000);
    double issue_rate = double(order.issued - issued) / double(order.cycle_count - cycles);
    double retire_rate = double(order.retired - retired) / double(order.cycle_count - cycles);
    std::printf("order rate: %.3f issued, %.3f retired per clock\n", issue_rate, retire_rate);
    // tile tokens take one beat in twenty; the target is seven pixels of eight
    double lanes = std::stod(bench.plusarg("lanes", "2"));
    bench.check(issue_rate >= 0.875 * lanes, "issue rate below 7/8 of the lanes");
    bench.check(retire_rate >= 0.875 * lanes, "retire rate below 7/8 of the lanes");
    drain(5000);
  } else if (test == "pair_sweep") {
    // two quads of one position in each bank at every spacing of issue and
    // response within a window, alone and with a third quad at a second position
    // of the bank issued between them
    order.issue_percent = 0;
    bool two = std::stoi(bench.plusarg("lanes", "2")) > 1;
    std::vector<int> here = two ? std::vector<int>{0, 1} : std::vector<int>{0};
    std::vector<int> there = two ? std::vector<int>{2, 3} : std::vector<int>{2};
    for (int third = 0; third < 2; ++third) {
      for (int gap = 1; gap <= 6; ++gap) {
        for (int first = 1; first <= 14; ++first) {
          for (int second = 1; second <= 14; ++second) {
            order.script_beat(here, 0, {first, second});
            if (third) order.script_beat(there, 0, {second, first});
            run(gap);
            order.script_beat(here, 0, {second, first});
            drain(2000);
          }
        }
      }
    }
  } else if (test == "reset") {
    for (int round = 0; round < 10; ++round) {
      order.latency_min = 1;
      order.latency_max = 100;
      run(500 + bench.below(1500));
      order.reset(1 + bench.below(3));
    }
    run(2000);
    drain(5000);
  } else {
    bench.check(false, "unknown test " + test);
  }

  order.finish_checks();
  std::printf("order: %ld quads issued, %ld retired, %ld given up, %ld dropped, "
              "%ld false responses, %ld early responses in %ld cycles\n",
              order.issued, order.retired, order.given_up, order.dropped, order.false_responses,
              order.early_responses, order.cycle_count);
  dut.final();
  return bench.finish();
}
