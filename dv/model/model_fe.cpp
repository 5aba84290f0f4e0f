#include <algorithm>
#include <stdexcept>

#include "chd_model.h"

namespace chd {
namespace model {

using namespace chd::fp;

uint32_t Build::build_register() const {
  uint32_t log_prims = pass_prims == 512 ? 0 : (pass_prims == 1024 ? 1 : 2);
  return uint32_t(tile_size) | (log_prims << 8) | (uint32_t(samples) << 12) | (uint32_t(quads_per_clock) << 16);
}

void set_bits(Bits256& v, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint64_t mask = uint64_t(1) << (bit % 64);
    if ((value >> i) & 1)
      v[bit / 64] |= mask;
    else
      v[bit / 64] &= ~mask;
  }
}

uint64_t get_bits(const Bits256& v, int lsb, int width) {
  uint64_t r = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    r |= ((v[bit / 64] >> (bit % 64)) & 1) << i;
  }
  return r;
}

Bits256 PrimRecord::beat0() const {
  Bits256 r{};
  const uint64_t mask21 = (uint64_t(1) << 21) - 1;
  for (int k = 0; k < 3; ++k) {
    set_bits(r, 42 * k, 21, uint64_t(int64_t(v[k].x)) & mask21);
    set_bits(r, 42 * k + 21, 21, uint64_t(int64_t(v[k].y)) & mask21);
  }
  set_bits(r, 126, 24, z0);
  set_bits(r, 150, 32, dzdx);
  set_bits(r, 182, 32, dzdy);
  set_bits(r, 214, 32, rarea);
  set_bits(r, 246, 8, uint64_t(state_index));
  return r;
}

Bits256 PrimRecord::beat1() const {
  Bits256 r{};
  set_bits(r, 0, 24, prim_in_draw & 0xFFFFFF);
  set_bits(r, 24, 8, draw_in_frame & 0xFF);
  for (int k = 0; k < 3; ++k) {
    set_bits(r, 32 + 32 * k, 32, corner_w[k]);
    set_bits(r, 128 + 42 * k, 21, weight1[k]);
    set_bits(r, 149 + 42 * k, 21, weight2[k]);
  }
  return r;
}

// pass contents

uint64_t Pass::fine_word(const Build& b, int tx, int ty, int g) const {
  size_t tile = size_t(ty) * size_t(b.tiles_per_axis()) + size_t(tx);
  if (tile >= fine.size() / size_t(b.groups())) return 0;
  return fine[tile * size_t(b.groups()) + size_t(g)];
}

uint32_t Pass::coarse_word(const Build& b, int tx, int ty) const {
  uint32_t word = 0;
  for (int g = 0; g < b.groups(); ++g)
    if (fine_word(b, tx, ty, g)) word |= 1u << g;
  return word;
}

std::vector<uint64_t> Pass::coarse_row(const Build& b, int block) const {
  int groups = b.groups();
  std::vector<uint64_t> row(size_t((8 * groups + 63) / 64), 0);
  int bx = block % b.blocks_x();
  int by = block / b.blocks_x();
  for (int k = 0; k < 8; ++k) {
    int tx = bx * 4 + k % 4;
    int ty = by * 2 + k / 4;
    uint32_t word = coarse_word(b, tx, ty);
    for (int g = 0; g < groups; ++g) {
      if ((word >> g) & 1) {
        int bit = k * groups + g;
        row[size_t(bit / 64)] |= uint64_t(1) << (bit % 64);
      }
    }
  }
  return row;
}

std::vector<int> Pass::tile_ids(const Build& b, int tx, int ty) const {
  std::vector<int> ids;
  for (int g = 0; g < b.groups(); ++g) {
    uint64_t word = fine_word(b, tx, ty, g);
    for (int j = 0; j < 64; ++j)
      if ((word >> j) & 1) ids.push_back(64 * g + j);
  }
  return ids;
}

void Pass::for_each_write(const Build& b, const std::function<void(uint32_t, uint8_t)>& fn) const {
  auto emit256 = [&](uint32_t addr, const Bits256& v) {
    for (int i = 0; i < 32; ++i) fn(addr + uint32_t(i), uint8_t(v[size_t(i / 8)] >> (8 * (i % 8))));
  };
  for (size_t id = 0; id < prims.size(); ++id) {
    emit256(record_address(int(id)), prims[id].beat0());
    emit256(record_address(int(id)) + 32, prims[id].beat1());
  }
  for (size_t i = 0; i < state_records.size(); ++i) emit256(state_address(b, int(i)), state_records[i]);
  int tiles = b.tiles_per_axis();
  for (int ty = 0; ty < tiles; ++ty) {
    for (int tx = 0; tx < tiles; ++tx) {
      int block = (ty / 2) * b.blocks_x() + tx / 4;
      int k = (ty % 2) * 4 + tx % 4;
      for (int g = 0; g < b.groups(); ++g) {
        uint64_t word = fine_word(b, tx, ty, g);
        if (!word) continue;
        uint32_t addr = fine_address(b, g, block) + 8u * uint32_t(k);
        for (int i = 0; i < 8; ++i) fn(addr + uint32_t(i), uint8_t(word >> (8 * i)));
      }
    }
  }
}

// model

Model::Model(const Build& build) : build_(build), shader_(shader_fn) {
  state_.fill(0);
  state_[kPointSize] = 0x100;
}

uint32_t Model::ring_address(uint32_t dword_index) const {
  uint32_t offset = pending_offset_ + 4u * dword_index;
  if (regs_.ring_size) offset %= regs_.ring_size;
  return regs_.ring_base + offset;
}

void Model::fault(uint8_t code, uint32_t addr, uint16_t prim) {
  if (faulted_) return;
  Fault f;
  f.code = code;
  f.pass = uint8_t(pass_number_ & 0xFF);
  f.prim = prim;
  f.addr = addr;
  f.context = regs_.context;
  f.packet_offset = packet_offset_;
  faults_.push_back(f);
  faulted_ = true;
}

static bool half_finite(uint32_t h) { return ((h >> 10) & 0x1F) != 0x1F; }

bool Model::state_word_ok(int index, uint32_t value) const {
  switch (index) {
    case kRaster:
      return (value >> 3) == 0 && (value & 3) != 3;
    case kDepth:
      return (value >> 7) == 0;
    case kStencil:
      return (value >> 28) == 0;
    case kStencilOps:
      return (value >> 9) == 0;
    case kBlend: {
      if (value >> 27) return false;
      uint32_t color_eq = (value >> 1) & 7;
      uint32_t alpha_eq = (value >> 4) & 7;
      if (color_eq > 4 || alpha_eq > 4) return false;
      for (int shift = 7; shift <= 19; shift += 4)
        if (((value >> shift) & 15) > 14) return false;
      return true;
    }
    case kBlendConstRg:
    case kBlendConstBa:
      return half_finite(value & 0xFFFF) && half_finite(value >> 16);
    case kPointSize: {
      const uint32_t size = value & 0xFFFF;
      const uint32_t width = value >> 16;
      return size >= 0x100 && size <= 0x4000 && (width == 0 || (width >= 0x100 && width <= 0x4000));
    }
    case kVpScaleX:
    case kVpOffsetX:
    case kVpScaleY:
    case kVpOffsetY:
      return ((value >> 23) & 0xFF) != 0xFF;
    case kRtSize:
      return (value & 0xF800F800u) == 0;
    case kRtFormat:
      return (value >> 3) == 0 && (value & 3) != 3;
    case kRtColorBase:
    case kRtDepthBase:
    case kScratchColorBase:
    case kScratchDepthBase:
      return (value & 0x3F) == 0;
    case kRtColorPitch: {
      // checked against the render-target size and format held when it is written
      RtState rt;
      for (int i = 0; i < 10; ++i) rt.words[size_t(i)] = state_[size_t(12 + i)];
      uint32_t bytes = (state_[kRtFormat] & 3) == 0 ? 4 : ((state_[kRtFormat] & 3) == 1 ? 2 : 8);
      return (value % 32) == 0 && value < 0x10000 && value >= uint32_t(rt.width()) * bytes;
    }
    default:
      return true;
  }
}

void Model::latch_frame() {
  if (frame_open_) return;
  frame_open_ = true;
  for (int i = 0; i < 10; ++i) frame_rt_.words[size_t(i)] = state_[size_t(12 + i)];
  Frame frame;
  frame.index = int(frames_.size());
  frame.rt = frame_rt_;
  frames_.push_back(frame);
  current_frame_ = frame.index;
  draw_in_frame_ = 0;
}

void Model::open_pass() {
  if (pass_open_ || faulted_) return;
  Pass pass;
  pass.index = int(passes_.size());
  pass.number = int(pass_number_ & 0xFF);
  pass.buffer = next_buffer_;
  pass.frame = current_frame_;
  pass.first = frames_[size_t(current_frame_)].passes.empty();
  pass.base = regs_.pass_base[next_buffer_];
  pass.rt = frame_rt_;
  pass_started_ = true;

  uint64_t lo = pass.base;
  uint64_t hi = lo + build_.region_bytes();
  if (lo < regs_.bin_win_base || hi > regs_.bin_win_limit) {
    uint32_t first_bad = lo < regs_.bin_win_base ? pass.base : std::max(pass.base, regs_.bin_win_limit);
    fault(5, first_bad);
    return;
  }

  next_buffer_ ^= 1;
  frames_[size_t(current_frame_)].passes.push_back(pass.index);
  passes_.push_back(std::move(pass));
  pass_open_ = true;
  state_dirty_ = true;
}

void Model::end_pass(bool last) {
  if (!pass_open_) return;
  Pass& pass = passes_.back();
  pass.flushed = true;
  pass.last = last;
  ++counters_.passes;
  ++pass_number_;
  pass_open_ = false;
  pass_started_ = false;
}

// per-vertex arithmetic

Model::VertexResult Model::transform(const Beat& beat) const {
  VertexResult r;
  uint32_t x = flush_denormal(beat.x);
  uint32_t y = flush_denormal(beat.y);
  uint32_t z = flush_denormal(beat.z);
  uint32_t w = flush_denormal(beat.w);
  r.bad = !is_finite(x) || !is_finite(y) || !is_finite(z) || !is_finite(w);
  if (r.bad) return r;

  if (flt(x, fneg(w))) r.outcode |= 1;
  if (fgt(x, w)) r.outcode |= 2;
  if (flt(y, fneg(w))) r.outcode |= 4;
  if (fgt(y, w)) r.outcode |= 8;
  if (flt(z, 0)) r.outcode |= 16;
  if (fgt(z, w)) r.outcode |= 32;
  if (flt(w, pow2(-20))) r.outcode |= 64;
  if (r.outcode & 64) {
    r.outside_guard = true;
    return r;
  }

  uint32_t rw = recip(w);
  uint32_t xn = fmul(x, rw);
  uint32_t yn = fmul(y, rw);
  uint32_t zn = fmul(z, rw);
  uint32_t xs = fadd(fmul(xn, state_[kVpScaleX]), state_[kVpOffsetX]);
  uint32_t ys = fadd(fmul(yn, state_[kVpScaleY]), state_[kVpOffsetY]);

  int64_t sx = 0;
  int64_t sy = 0;
  bool okx = f2i(fmul(xs, pow2(8)), &sx);
  bool oky = f2i(fmul(ys, pow2(8)), &sy);
  const int64_t lo = -(int64_t(1) << 20);
  const int64_t hi = (int64_t(1) << 20) - 1;
  r.outside_guard = !okx || !oky || sx < lo || sx > hi || sy < lo || sy > hi;
  if (!r.outside_guard) {
    r.screen.x = int32_t(sx);
    r.screen.y = int32_t(sy);
  }
  r.screen.z = uint32_t(f2i_clamp(fmul(zn, 0x4B7FFFFFu), 0, 16777215));
  return r;
}

// triangle setup

int Model::setup(const ScreenVertex v[3], bool no_cull, const RtState& rt, PrimRecord* rec) const {
  int64_t dx1 = int64_t(v[1].x) - v[0].x;
  int64_t dy1 = int64_t(v[1].y) - v[0].y;
  int64_t dx2 = int64_t(v[2].x) - v[0].x;
  int64_t dy2 = int64_t(v[2].y) - v[0].y;
  int64_t area2 = dx1 * dy2 - dx2 * dy1;
  if (area2 == 0) return 1;

  bool negative_front = (state_[kRaster] >> 2) & 1;
  bool front = (area2 > 0 && !negative_front) || (area2 < 0 && negative_front);
  uint32_t cull = state_[kRaster] & 3;
  if (!no_cull && ((cull == 1 && front) || (cull == 2 && !front))) return 2;

  int32_t min_x = std::min({v[0].x, v[1].x, v[2].x}) >> 8;
  int32_t max_x = std::max({v[0].x, v[1].x, v[2].x}) >> 8;
  int32_t min_y = std::min({v[0].y, v[1].y, v[2].y}) >> 8;
  int32_t max_y = std::max({v[0].y, v[1].y, v[2].y}) >> 8;
  if (max_x < 0 || min_x > rt.width() - 1 || max_y < 0 || min_y > rt.height() - 1) return 3;

  for (int k = 0; k < 3; ++k) rec->v[k] = v[k];
  rec->area2 = area2;
  rec->no_cull = no_cull;
  rec->z0 = v[0].z;
  rec->rarea = recip(i2f(area2));
  int64_t dz1 = int64_t(v[1].z) - int64_t(v[0].z);
  int64_t dz2 = int64_t(v[2].z) - int64_t(v[0].z);
  rec->dzdx = fmul(i2f(dz1 * dy2 - dz2 * dy1), rec->rarea);
  rec->dzdy = fmul(i2f(dz2 * dx1 - dz1 * dx2), rec->rarea);
  return 0;
}

// binning

void triangle_edges(const ScreenVertex v[3], Edge edges[3]) {
  int64_t dx1 = int64_t(v[1].x) - v[0].x;
  int64_t dy1 = int64_t(v[1].y) - v[0].y;
  int64_t dx2 = int64_t(v[2].x) - v[0].x;
  int64_t dy2 = int64_t(v[2].y) - v[0].y;
  int64_t area2 = dx1 * dy2 - dx2 * dy1;
  int64_t s = area2 > 0 ? 1 : -1;
  for (int e = 0; e < 3; ++e) {
    const ScreenVertex& p = v[e];
    const ScreenVertex& q = v[(e + 1) % 3];
    int64_t ex = int64_t(q.x) - p.x;
    int64_t ey = int64_t(q.y) - p.y;
    // E(P) = ex (Py - py) - ey (Px - px)
    edges[e].a = -s * ey;
    edges[e].b = s * ex;
    edges[e].c = s * (ey * p.x - ex * p.y);
    edges[e].top_left = edges[e].a > 0 || (edges[e].a == 0 && edges[e].b > 0);
  }
}

std::vector<std::pair<int, int>> Model::bin_tiles(const PrimRecord& rec, const RtState& rt) const {
  std::vector<std::pair<int, int>> tiles;
  int shift = build_.tile_shift();
  int tile = build_.tile_size;
  int tiles_x = (rt.width() + tile - 1) / tile;
  int tiles_y = (rt.height() + tile - 1) / tile;
  int32_t min_x = std::min({rec.v[0].x, rec.v[1].x, rec.v[2].x}) >> 8;
  int32_t max_x = std::max({rec.v[0].x, rec.v[1].x, rec.v[2].x}) >> 8;
  int32_t min_y = std::min({rec.v[0].y, rec.v[1].y, rec.v[2].y}) >> 8;
  int32_t max_y = std::max({rec.v[0].y, rec.v[1].y, rec.v[2].y}) >> 8;
  int tx0 = std::max(min_x >> shift, 0);
  int tx1 = std::min(max_x >> shift, tiles_x - 1);
  int ty0 = std::max(min_y >> shift, 0);
  int ty1 = std::min(max_y >> shift, tiles_y - 1);
  if (tx0 > tx1 || ty0 > ty1) return tiles;

  bool small = tx1 - tx0 < 2 && ty1 - ty0 < 2;
  Edge edges[3];
  triangle_edges(rec.v, edges);
  int64_t span = 256 * int64_t(tile);
  for (int ty = ty0; ty <= ty1; ++ty) {
    for (int tx = tx0; tx <= tx1; ++tx) {
      bool mark = true;
      if (!small) {
        for (int e = 0; e < 3 && mark; ++e) {
          int64_t best = INT64_MIN;
          for (int corner = 0; corner < 4; ++corner) {
            int64_t px = span * tx + ((corner & 1) ? span : 0);
            int64_t py = span * ty + ((corner & 2) ? span : 0);
            best = std::max(best, edges[e].at(px, py));
          }
          mark = best >= 0;
        }
      }
      if (mark) tiles.push_back({tx, ty});
    }
  }
  return tiles;
}

// primitives to setup, ids and records

void Model::emit_triangle(const ScreenVertex v[3], bool no_cull, const uint32_t w[3],
                          const uint32_t weight1[3], const uint32_t weight2[3]) {
  if (faulted_) return;
  PrimRecord rec;
  int result = setup(v, no_cull, frame_rt_, &rec);
  if (result == 1) {
    ++counters_.zero_area;
    return;
  }
  if (result == 2) {
    ++counters_.face;
    return;
  }
  if (result == 3) {
    ++counters_.off_target;
    return;
  }

  // lazy pass ends: only a primitive that needs an id or a state index ends a pass
  open_pass();
  if (faulted_) return;
  if (int(passes_.back().prims.size()) == build_.pass_prims) {
    end_pass(false);
    open_pass();
    if (faulted_) return;
  }
  if (state_dirty_ && passes_.back().state_records.size() == 256) {
    end_pass(false);
    open_pass();
    if (faulted_) return;
  }

  Bits256 state{};
  set_bits(state, 0, 7, state_[kDepth] & 0x7F);
  set_bits(state, 7, 28, state_[kStencil] & 0xFFFFFFF);
  set_bits(state, 35, 9, state_[kStencilOps] & 0x1FF);
  set_bits(state, 44, 27, state_[kBlend] & 0x7FFFFFF);
  set_bits(state, 128, 32, state_[kBlendConstRg]);
  set_bits(state, 160, 32, state_[kBlendConstBa]);

  Pass& pass = passes_.back();
  if (state_dirty_) {
    pass.state_records.push_back(state);
    state_dirty_ = false;
  }
  rec.state = pass.state_records.back();
  rec.state_index = int(pass.state_records.size()) - 1;
  rec.prim_in_draw = prim_in_draw_;
  rec.draw_in_frame = draw_in_frame_ - 1;
  for (int k = 0; k < 3; ++k) {
    rec.corner_w[k] = w[k];
    rec.weight1[k] = weight1[k];
    rec.weight2[k] = weight2[k];
  }

  int id = int(pass.prims.size());
  int groups = build_.groups();
  int tiles = build_.tiles_per_axis();
  if (pass.fine.empty()) pass.fine.assign(size_t(tiles) * size_t(tiles) * size_t(groups), 0);
  for (const auto& t : bin_tiles(rec, frame_rt_)) {
    size_t index = (size_t(t.second) * size_t(tiles) + size_t(t.first)) * size_t(groups) + size_t(id / 64);
    pass.fine[index] |= uint64_t(1) << (id % 64);
  }
  pass.prims.push_back(rec);
  ++counters_.prims;
}

static const uint32_t kWeightOne = 0x100000;

void Model::primitive(int topology, const std::vector<const Beat*>& verts) {
  ++clip_stats_.assembled;
  std::vector<VertexResult> r;
  for (const Beat* b : verts) r.push_back(transform(*b));

  // points and lines keep their expansion inside the guard band
  const bool small = topology >= 3;
  const int32_t narrow_lo = -(1 << 20) + (1 << 14);
  const int32_t narrow_hi = (1 << 20) - (1 << 14) - 1;
  auto outside_narrow = [&](const VertexResult& v) {
    return v.screen.x < narrow_lo || v.screen.x > narrow_hi || v.screen.y < narrow_lo || v.screen.y > narrow_hi;
  };

  bool bad = false;
  uint32_t all = 0x7F;
  bool to_clipper = false;
  for (const auto& v : r) {
    bad = bad || v.bad;
    all &= v.outcode;
    to_clipper = to_clipper || (v.outcode & (16 | 32 | 64)) || v.outside_guard || (small && outside_narrow(v));
  }
  if (bad) {
    ++counters_.nan;
    return;
  }
  if (all) {
    ++counters_.culled;
    return;
  }
  if (to_clipper) {
    ++counters_.clipped;
    if (topology == 3) return;
    if (small)
      clip_segment(verts);
    else
      clip_triangle(verts);
    return;
  }

  if (small) {
    ClipCorner end[2];
    for (size_t k = 0; k < verts.size(); ++k) {
      end[k].screen = r[k].screen;
      end[k].w = flush_denormal(verts[k]->w);
    }
    end[1].weight1 = kWeightOne;
    if (topology == 3)
      expand(end[0], end[0], true);
    else
      expand(end[0], end[1], false);
    return;
  }

  ScreenVertex v[3] = {r[0].screen, r[1].screen, r[2].screen};
  uint32_t w[3] = {flush_denormal(verts[0]->w), flush_denormal(verts[1]->w), flush_denormal(verts[2]->w)};
  uint32_t w1[3] = {0, kWeightOne, 0};
  uint32_t w2[3] = {0, 0, kWeightOne};
  emit_triangle(v, false, w, w1, w2);
}

// primitive assembly

void Model::assemble_draw(int topology, const std::vector<Beat>& beats) {
  std::vector<const Beat*> verts;
  prim_in_draw_ = 0;
  auto take = [&](std::initializer_list<size_t> idx) {
    std::vector<const Beat*> prim;
    for (size_t i : idx) prim.push_back(verts[i]);
    primitive(topology, prim);
    ++prim_in_draw_;
  };
  for (const Beat& beat : beats) {
    if (faulted_) return;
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

// command decode

bool Model::run(const std::vector<uint32_t>& dwords, uint32_t ring_offset, const std::vector<Beat>& beats) {
  pending_offset_ = ring_offset;
  pending_beats_.insert(pending_beats_.end(), beats.begin(), beats.end());
  size_t n = dwords.size();
  size_t i = 0;
  while (i < n && !faulted_) {
    uint32_t header = dwords[i];
    uint32_t addr = ring_address(uint32_t(i));
    packet_offset_ = addr - regs_.ring_base;
    uint32_t op = header & 0xFF;
    if (op == 0x00) {
      if (header >> 24) return fault(1, addr), false;
      size_t len = (header >> 8) & 0xFFFF;
      if (i + 1 + len > n) return fault(2, addr), false;
      i += 1 + len;
    } else if (op == 0x01) {
      if (header >> 24) return fault(1, addr), false;
      uint32_t first = (header >> 8) & 0xFF;
      uint32_t count = (header >> 16) & 0xFF;
      if (i + 1 + count > n) return fault(2, addr), false;
      if (count < 1 || count > 22 || first + count > 22) return fault(3, addr), false;
      for (uint32_t k = 0; k < count; ++k) {
        uint32_t word = first + k;
        uint32_t value = dwords[i + 1 + k];
        if (!state_word_ok(int(word), value)) return fault(3, ring_address(uint32_t(i + 1 + k))), false;
        state_[word] = value;
        if (word >= 1 && word <= 6) state_dirty_ = true;
      }
      i += 1 + count;
    } else if (op == 0x02) {
      if (header >> 11) return fault(1, addr), false;
      if (i + 2 > n) return fault(2, addr), false;
      uint32_t topology = (header >> 8) & 7;
      uint32_t count = dwords[i + 1];
      if (topology > 5) return fault(3, addr), false;
      if (count == 0 || count >= (1u << 24)) return fault(3, ring_address(uint32_t(i + 1))), false;
      latch_frame();
      ++draw_in_frame_;

      // stream framing: the counted last beat carries tlast and no earlier one does
      if (beat_pos_ + count > pending_beats_.size())
        throw std::runtime_error("model: the stream holds fewer beats than the draws need");
      std::vector<Beat> draw;
      bool framing = false;
      for (uint32_t k = 0; k < count; ++k) {
        const Beat& beat = pending_beats_[beat_pos_ + k];
        bool counted_last = k + 1 == count;
        if (beat.last != counted_last) {
          framing = true;
          break;
        }
        draw.push_back(beat);
      }
      assemble_draw(int(topology), draw);
      if (framing) {
        // the beats up to the fault are taken, the rest of the draw is dropped
        size_t k = beat_pos_ + draw.size();
        while (k < pending_beats_.size() && !pending_beats_[k].last) ++k;
        beat_pos_ = std::min(k + 1, pending_beats_.size());
        return fault(4, 0), false;
      }
      beat_pos_ += count;
      i += 2;
    } else if (op == 0x03) {
      if (header >> 8) return fault(1, addr), false;
      latch_frame();
      open_pass();
      if (faulted_) return false;
      end_pass(true);
      frames_[size_t(current_frame_)].ended = true;
      frame_open_ = false;
      i += 1;
    } else {
      return fault(1, addr), false;
    }
  }
  return !faulted_;
}

void Model::clear_fault() {
  faulted_ = false;
  pass_number_ = 0;
  pass_started_ = false;
  pass_open_ = false;
  if (frame_open_) frame_open_ = false;
  next_buffer_ = 0;
  state_.fill(0);
  state_[kPointSize] = 0x100;
  state_dirty_ = true;
  window_fault_ = false;
  // frames not rendered by now were abandoned by the abort
  rendered_frames_ = int(frames_.size());
  pending_beats_.clear();
  beat_pos_ = 0;
}

void Model::set_next_pass(int number, int buffer) {
  pass_number_ = uint32_t(number) & 0xFF;
  next_buffer_ = buffer & 1;
}

}  // namespace model
}  // namespace chd
