#include <algorithm>
#include <set>

#include "chd_model.h"

namespace chd {
namespace model {

using namespace chd::fp;

void sample_offset(int samples, int s, int* dx, int* dy) {
  static const int kFour[4][2] = {{96, 32}, {224, 96}, {32, 160}, {160, 224}};
  if (samples == 1) {
    *dx = 128;
    *dy = 128;
  } else {
    *dx = kFour[s][0];
    *dy = kFour[s][1];
  }
}

bool covers(const Edge edges[3], int samples, int px, int py, int s) {
  int dx;
  int dy;
  sample_offset(samples, s, &dx, &dy);
  int64_t x = 256 * int64_t(px) + dx;
  int64_t y = 256 * int64_t(py) + dy;
  return edges[0].inside(x, y) && edges[1].inside(x, y) && edges[2].inside(x, y);
}

void Surface::for_each_byte(const std::function<void(uint32_t, uint8_t)>& fn) const {
  if (!valid) return;
  for (int row = 0; row < rows; ++row) {
    uint32_t addr = base + uint32_t(row) * pitch;
    for (uint32_t i = 0; i < row_bytes; ++i) fn(addr + i, data[size_t(row) * row_bytes + i]);
  }
}

namespace {

bool compare(uint32_t func, uint32_t a, uint32_t b) {
  switch (func) {
    case 0:
      return false;
    case 1:
      return a < b;
    case 2:
      return a == b;
    case 3:
      return a <= b;
    case 4:
      return a > b;
    case 5:
      return a != b;
    case 6:
      return a >= b;
    default:
      return true;
  }
}

uint32_t stencil_op(uint32_t op, uint32_t value, uint32_t ref) {
  switch (op) {
    case 0:
      return value;
    case 1:
      return 0;
    case 2:
      return ref;
    case 3:
      return value == 255 ? 255 : value + 1;
    case 4:
      return value == 0 ? 0 : value - 1;
    case 5:
      return ~value & 0xFF;
    case 6:
      return (value + 1) & 0xFF;
    default:
      return (value - 1) & 0xFF;
  }
}

// draw state fields of a state record
struct DrawState {
  uint32_t depth_func, depth_test, depth_write, discard, shader_depth;
  uint32_t stencil_en, stencil_func, stencil_ref, stencil_read, stencil_write;
  uint32_t op_sfail, op_zfail, op_zpass;
  uint32_t blend_en, color_eq, alpha_eq, src_color, dst_color, src_alpha, dst_alpha, write_mask;
  uint16_t constant[4];

  explicit DrawState(const Bits256& s) {
    depth_func = uint32_t(get_bits(s, 0, 3));
    depth_test = uint32_t(get_bits(s, 3, 1));
    depth_write = uint32_t(get_bits(s, 4, 1));
    discard = uint32_t(get_bits(s, 5, 1));
    shader_depth = uint32_t(get_bits(s, 6, 1));
    stencil_en = uint32_t(get_bits(s, 7, 1));
    stencil_func = uint32_t(get_bits(s, 8, 3));
    stencil_ref = uint32_t(get_bits(s, 11, 8));
    stencil_read = uint32_t(get_bits(s, 19, 8));
    stencil_write = uint32_t(get_bits(s, 27, 8));
    op_sfail = uint32_t(get_bits(s, 35, 3));
    op_zfail = uint32_t(get_bits(s, 38, 3));
    op_zpass = uint32_t(get_bits(s, 41, 3));
    blend_en = uint32_t(get_bits(s, 44, 1));
    color_eq = uint32_t(get_bits(s, 45, 3));
    alpha_eq = uint32_t(get_bits(s, 48, 3));
    src_color = uint32_t(get_bits(s, 51, 4));
    dst_color = uint32_t(get_bits(s, 55, 4));
    src_alpha = uint32_t(get_bits(s, 59, 4));
    dst_alpha = uint32_t(get_bits(s, 63, 4));
    write_mask = uint32_t(get_bits(s, 67, 4));
    for (int c = 0; c < 4; ++c) constant[c] = uint16_t(get_bits(s, 128 + 16 * c, 16));
  }
  bool late() const { return discard || shader_depth; }
};

// one covered sample through stencil and depth; returns true when it survives
bool test_sample(const DrawState& st, uint32_t depth, uint32_t* stored) {
  uint32_t stencil = *stored >> 24;
  uint32_t zstored = *stored & 0xFFFFFF;
  auto apply = [&](uint32_t op) {
    if (!st.stencil_en) return;
    uint32_t next = stencil_op(op, stencil, st.stencil_ref);
    stencil = (stencil & ~st.stencil_write & 0xFF) | (next & st.stencil_write);
  };
  bool survive = true;
  if (st.stencil_en &&
      !compare(st.stencil_func, st.stencil_ref & st.stencil_read, stencil & st.stencil_read)) {
    apply(st.op_sfail);
    survive = false;
  } else if (st.depth_test && !compare(st.depth_func, depth, zstored)) {
    apply(st.op_zfail);
    survive = false;
  } else {
    apply(st.op_zpass);
    if (st.depth_write && st.depth_test) zstored = depth;
  }
  *stored = (stencil << 24) | zstored;
  return survive;
}

// format conversions of one stored sample

void to_half(int format, uint64_t stored, uint16_t out[4]) {
  if (format == 0) {
    for (int c = 0; c < 4; ++c) out[c] = unorm_to_half(uint32_t(stored >> (8 * c)) & 0xFF, 8);
  } else if (format == 1) {
    out[0] = unorm_to_half(uint32_t(stored >> 11) & 31, 5);
    out[1] = unorm_to_half(uint32_t(stored >> 5) & 63, 6);
    out[2] = unorm_to_half(uint32_t(stored) & 31, 5);
    out[3] = kHalfOne;
  } else {
    for (int c = 0; c < 4; ++c) out[c] = uint16_t(stored >> (16 * c));
  }
}

// converts and merges the channels of the write mask into the stored sample
uint64_t from_half(int format, const uint16_t in[4], uint32_t write_mask, uint64_t stored) {
  uint64_t out = stored;
  if (format == 0) {
    for (int c = 0; c < 4; ++c) {
      if (!((write_mask >> c) & 1)) continue;
      out &= ~(uint64_t(0xFF) << (8 * c));
      out |= uint64_t(half_to_unorm(in[c], 8)) << (8 * c);
    }
  } else if (format == 1) {
    const int shift[3] = {11, 5, 0};
    const int bits[3] = {5, 6, 5};
    for (int c = 0; c < 3; ++c) {
      if (!((write_mask >> c) & 1)) continue;
      uint64_t mask = ((uint64_t(1) << bits[c]) - 1) << shift[c];
      out = (out & ~mask) | (uint64_t(half_to_unorm(in[c], bits[c])) << shift[c]);
    }
  } else {
    for (int c = 0; c < 4; ++c) {
      if (!((write_mask >> c) & 1)) continue;
      out &= ~(uint64_t(0xFFFF) << (16 * c));
      out |= uint64_t(half_store(in[c])) << (16 * c);
    }
  }
  return out;
}

uint16_t factor(uint32_t f, int c, const uint16_t src[4], const uint16_t dst[4], const uint16_t k[4]) {
  switch (f) {
    case 0:
      return 0;
    case 1:
      return kHalfOne;
    case 2:
      return src[c];
    case 3:
      return hadd(kHalfOne, hneg(src[c]));
    case 4:
      return dst[c];
    case 5:
      return hadd(kHalfOne, hneg(dst[c]));
    case 6:
      return src[3];
    case 7:
      return hadd(kHalfOne, hneg(src[3]));
    case 8:
      return dst[3];
    case 9:
      return hadd(kHalfOne, hneg(dst[3]));
    case 10:
      return k[c];
    case 11:
      return hadd(kHalfOne, hneg(k[c]));
    case 12:
      return k[3];
    case 13:
      return hadd(kHalfOne, hneg(k[3]));
    default:
      return c < 3 ? hmin(src[3], hadd(kHalfOne, hneg(dst[3]))) : kHalfOne;
  }
}

uint16_t equation(uint32_t eq, uint16_t s, uint16_t d, uint16_t sf, uint16_t df) {
  switch (eq) {
    case 0:
      return hadd(hmul(s, sf), hmul(d, df));
    case 1:
      return hadd(hmul(s, sf), hneg(hmul(d, df)));
    case 2:
      return hadd(hmul(d, df), hneg(hmul(s, sf)));
    case 3:
      return hmin(s, d);
    default:
      return hmax(s, d);
  }
}

void blend(const DrawState& st, const uint16_t src[4], const uint16_t dst[4], uint16_t out[4]) {
  if (!st.blend_en) {
    for (int c = 0; c < 4; ++c) out[c] = src[c];
    return;
  }
  for (int c = 0; c < 4; ++c) {
    bool alpha = c == 3;
    uint32_t eq = alpha ? st.alpha_eq : st.color_eq;
    uint16_t sf = factor(alpha ? st.src_alpha : st.src_color, c, src, dst, st.constant);
    uint16_t df = factor(alpha ? st.dst_alpha : st.dst_color, c, src, dst, st.constant);
    out[c] = equation(eq, src[c], dst[c], sf, df);
  }
}

// blending is pure, so repeated operands are served from a direct-mapped
// table; it only saves time
class BlendCache {
 public:
  BlendCache() : entries_(kSize) {}

  void run(const DrawState& st, const uint16_t src[4], const uint16_t dst[4], uint16_t out[4]) {
    if (!st.blend_en) {
      blend(st, src, dst, out);
      return;
    }
    uint64_t s = pack(src);
    uint64_t d = pack(dst);
    uint64_t k = pack(st.constant);
    uint32_t b = st.color_eq | (st.alpha_eq << 3) | (st.src_color << 6) | (st.dst_color << 10) |
                 (st.src_alpha << 14) | (st.dst_alpha << 18);
    uint64_t h = s * 0x9E3779B97F4A7C15ull ^ d * 0xC2B2AE3D27D4EB4Full ^ k * 0x165667B19E3779F9ull ^ b;
    h ^= h >> 29;
    Entry& e = entries_[size_t(h & (kSize - 1))];
    if (!(e.valid && e.src == s && e.dst == d && e.constant == k && e.state == b)) {
      blend(st, src, dst, out);
      e = {s, d, k, pack(out), b, true};
      return;
    }
    for (int c = 0; c < 4; ++c) out[c] = uint16_t(e.result >> (16 * c));
  }

 private:
  static constexpr size_t kSize = size_t(1) << 16;
  struct Entry {
    uint64_t src;
    uint64_t dst;
    uint64_t constant;
    uint64_t result;
    uint32_t state;
    bool valid;
  };
  static uint64_t pack(const uint16_t v[4]) {
    return uint64_t(v[0]) | (uint64_t(v[1]) << 16) | (uint64_t(v[2]) << 32) | (uint64_t(v[3]) << 48);
  }
  std::vector<Entry> entries_;
};

uint64_t clear_value(int format, const RtState& rt) {
  uint16_t color[4] = {uint16_t(rt.clear_color_rg()), uint16_t(rt.clear_color_rg() >> 16),
                       uint16_t(rt.clear_color_ba()), uint16_t(rt.clear_color_ba() >> 16)};
  return from_half(format, color, 0xF, 0);
}

uint64_t resolve_pixel(int format, int samples, const uint64_t* s) {
  if (samples == 1) return s[0];
  if (format == 0) {
    uint64_t out = 0;
    for (int c = 0; c < 4; ++c) {
      uint32_t sum = 2;
      for (int i = 0; i < 4; ++i) sum += uint32_t(s[i] >> (8 * c)) & 0xFF;
      out |= uint64_t(sum >> 2) << (8 * c);
    }
    return out;
  }
  if (format == 1) {
    const int shift[3] = {11, 5, 0};
    const int bits[3] = {5, 6, 5};
    uint64_t out = 0;
    for (int c = 0; c < 3; ++c) {
      uint32_t sum = 2;
      for (int i = 0; i < 4; ++i) sum += uint32_t(s[i] >> shift[c]) & ((1u << bits[c]) - 1);
      out |= uint64_t(sum >> 2) << shift[c];
    }
    return out;
  }
  uint64_t out = 0;
  for (int c = 0; c < 4; ++c) {
    uint32_t v[4];
    for (int i = 0; i < 4; ++i) v[i] = h2f(uint16_t(s[i] >> (16 * c)));
    uint32_t sum = fadd(fadd(v[0], v[1]), fadd(v[2], v[3]));
    out |= uint64_t(half_store(f2h(fmul(sum, 0x3E800000u)))) << (16 * c);
  }
  return out;
}

void put_bytes(uint8_t* dst, uint64_t value, int bytes) {
  for (int i = 0; i < bytes; ++i) dst[i] = uint8_t(value >> (8 * i));
}

}  // namespace

void Model::render() {
  while (rendered_frames_ < int(frames_.size())) {
    Frame& frame = frames_[size_t(rendered_frames_)];
    if (!frame.ended) break;
    render_frame(frame);
    ++rendered_frames_;
    if (window_fault_) break;
    ++frames_done_;
  }
}

void Model::render_frame(Frame& frame) {
  const RtState& rt = frame.rt;
  const int width = rt.width();
  const int height = rt.height();
  const int samples = build_.samples;
  const int format = rt.format();
  const int bytes = rt.pixel_bytes();
  const int tile = build_.tile_size;
  const int tiles_x = (width + tile - 1) / tile;
  const int tiles_y = (height + tile - 1) / tile;
  const size_t count = size_t(width) * size_t(height) * size_t(samples);
  BlendCache blend_cache;

  std::vector<uint64_t>& color = frame.color_samples;
  std::vector<uint32_t>& ds = frame.depth_samples;
  color.assign(count, 0);
  ds.assign(count, 0);
  auto index = [&](int px, int py, int s) { return (size_t(py) * size_t(width) + size_t(px)) * size_t(samples) + size_t(s); };

  const uint32_t color_pitch_samples = rt.sample_pitch(build_, bytes);
  const uint32_t depth_pitch_samples = rt.sample_pitch(build_, 4);

  for (int pass_index : frame.passes) {
    const Pass& pass = passes_[size_t(pass_index)];
    if (pass.first) {
      std::fill(color.begin(), color.end(), clear_value(format, rt));
      std::fill(ds.begin(), ds.end(), rt.clear_depth());
    }

    for (int by = 0; by < (tiles_y + 1) / 2; ++by) {
      for (int bx = 0; bx < (tiles_x + 3) / 4; ++bx) {
        for (int k = 0; k < 8; ++k) {
          int tx = bx * 4 + k % 4;
          int ty = by * 2 + k / 4;
          if (tx >= tiles_x || ty >= tiles_y) continue;
          int x0 = tx * tile;
          int y0 = ty * tile;
          int x1 = std::min(x0 + tile, width) - 1;
          int y1 = std::min(y0 + tile, height) - 1;

          // window check over every surface the tile loads or stores
          std::vector<uint32_t> failing;
          auto check = [&](uint32_t base, uint32_t pitch, uint32_t pixel_bytes) {
            for (int y = y0; y <= y1; ++y) {
              uint64_t lo = uint64_t(base) + uint64_t(y) * pitch + uint64_t(x0) * pixel_bytes;
              uint64_t hi = uint64_t(base) + uint64_t(y) * pitch + uint64_t(x1 + 1) * pixel_bytes;
              if (lo < regs_.rt_win_base || hi > regs_.rt_win_limit) failing.push_back(uint32_t(lo));
            }
          };
          if (!pass.first) {
            check(rt.scratch_color_base(), color_pitch_samples, uint32_t(samples * bytes));
            check(rt.scratch_depth_base(), depth_pitch_samples, uint32_t(samples * 4));
          }
          if (pass.last) {
            check(rt.color_base(), rt.color_pitch(), uint32_t(bytes));
            if (rt.depth_store()) check(rt.depth_base(), depth_pitch_samples, uint32_t(samples * 4));
          } else {
            check(rt.scratch_color_base(), color_pitch_samples, uint32_t(samples * bytes));
            check(rt.scratch_depth_base(), depth_pitch_samples, uint32_t(samples * 4));
          }
          if (!failing.empty()) {
            if (!faulted_) {
              uint32_t saved = pass_number_;
              pass_number_ = uint32_t(pass.number);
              fault(6, failing[0]);
              pass_number_ = saved;
              faults_.back().alt_addr.assign(failing.begin() + 1, failing.end());
            }
            window_fault_ = true;
            return;
          }

          std::set<int> late_positions;
          for (int id : pass.tile_ids(build_, tx, ty)) {
            const PrimRecord& rec = pass.prims[size_t(id)];
            DrawState st(rec.state);
            Edge edges[3];
            triangle_edges(rec.v, edges);

            // tile depth plane in fixed point
            int64_t dX = 256 * int64_t(x0) - rec.v[0].x;
            int64_t dY = 256 * int64_t(y0) - rec.v[0].y;
            uint32_t zt = fadd(fadd(fmul(rec.dzdx, i2f(dX)), fmul(rec.dzdy, i2f(dY))), i2f(rec.z0));
            const int64_t zt_max = (int64_t(1) << 47) - 1;
            const int64_t g_max = (int64_t(1) << 40) - 1;
            int64_t plane_z = f2i_clamp(fmul(zt, pow2(16)), -zt_max, zt_max);
            int64_t plane_gx = f2i_clamp(fmul(rec.dzdx, pow2(20)), -g_max, g_max);
            int64_t plane_gy = f2i_clamp(fmul(rec.dzdy, pow2(20)), -g_max, g_max);

            int32_t min_x = std::max(std::min({rec.v[0].x, rec.v[1].x, rec.v[2].x}) >> 8, x0);
            int32_t max_x = std::min(std::max({rec.v[0].x, rec.v[1].x, rec.v[2].x}) >> 8, x1);
            int32_t min_y = std::max(std::min({rec.v[0].y, rec.v[1].y, rec.v[2].y}) >> 8, y0);
            int32_t max_y = std::min(std::max({rec.v[0].y, rec.v[1].y, rec.v[2].y}) >> 8, y1);

            for (int qy = min_y & ~1; qy <= max_y; qy += 2) {
              for (int qx = min_x & ~1; qx <= max_x; qx += 2) {
                uint16_t raster = 0;
                uint32_t depth[16] = {0};
                for (int p = 0; p < 4; ++p) {
                  int px = qx + (p & 1);
                  int py = qy + (p >> 1);
                  if (px >= width || py >= height) continue;
                  for (int s = 0; s < samples; ++s) {
                    if (!covers(edges, samples, px, py, s)) continue;
                    raster |= uint16_t(1u << (4 * p + s));
                    int sx;
                    int sy;
                    sample_offset(samples, s, &sx, &sy);
                    int64_t u = int64_t(px - x0) * 16 + sx / 16;
                    int64_t v = int64_t(py - y0) * 16 + sy / 16;
                    int64_t z = (plane_z + plane_gx * u + plane_gy * v + (int64_t(1) << 15)) >> 16;
                    depth[4 * p + s] = uint32_t(std::clamp<int64_t>(z, 0, 16777215));
                  }
                }
                if (!raster) continue;

                Request req;
                req.pass_index = pass_index;
                req.pass = uint32_t(pass.number);
                req.prim = uint32_t(id);
                req.x = uint32_t(qx);
                req.y = uint32_t(qy);
                req.raster_coverage = raster;
                req.late = st.late();
                for (int p = 0; p < 4; ++p) {
                  int64_t cx = 256 * int64_t(qx + (p & 1)) + 128;
                  int64_t cy = 256 * int64_t(qy + (p >> 1)) + 128;
                  const ScreenVertex* v = rec.v;
                  int64_t e20 = (int64_t(v[0].x) - v[2].x) * (cy - v[2].y) - (int64_t(v[0].y) - v[2].y) * (cx - v[2].x);
                  int64_t e01 = (int64_t(v[1].x) - v[0].x) * (cy - v[0].y) - (int64_t(v[1].y) - v[0].y) * (cx - v[0].x);
                  req.bary[2 * p] = fmul(i2f(e20), rec.rarea);
                  req.bary[2 * p + 1] = fmul(i2f(e01), rec.rarea);
                }
                int position = (qy - y0) / 2 * (tile / 2) + (qx - x0) / 2;

                auto run_tests = [&](uint16_t coverage, const uint32_t* z) {
                  uint16_t left = 0;
                  for (int p = 0; p < 4; ++p) {
                    for (int s = 0; s < samples; ++s) {
                      int bit = 4 * p + s;
                      if (!((coverage >> bit) & 1)) continue;
                      uint32_t& stored = ds[index(qx + (p & 1), qy + (p >> 1), s)];
                      if (test_sample(st, z[bit], &stored)) left |= uint16_t(1u << bit);
                    }
                  }
                  return left;
                };

                uint16_t final_coverage;
                ShaderOutput out;
                if (!st.late()) {
                  final_coverage = run_tests(raster, depth);
                  req.coverage = final_coverage;
                  req.may_be_untested = late_positions.count(position) != 0;
                  if (keep_requests_ && (final_coverage || req.may_be_untested)) frame.requests.push_back(req);
                  if (!final_coverage) continue;
                  ShaderInput in;
                  in.pass = req.pass;
                  in.prim = req.prim;
                  in.x = req.x;
                  in.y = req.y;
                  for (int i = 0; i < 8; ++i) in.bary[i] = req.bary[i];
                  out = shader_(in);
                } else {
                  req.coverage = raster;
                  if (keep_requests_) frame.requests.push_back(req);
                  late_positions.insert(position);
                  ShaderInput in;
                  in.pass = req.pass;
                  in.prim = req.prim;
                  in.x = req.x;
                  in.y = req.y;
                  for (int i = 0; i < 8; ++i) in.bary[i] = req.bary[i];
                  out = shader_(in);
                  uint16_t coverage = raster;
                  uint32_t z[16];
                  for (int bit = 0; bit < 16; ++bit) z[bit] = depth[bit];
                  for (int p = 0; p < 4; ++p) {
                    if (st.discard && ((out.kill >> p) & 1)) coverage &= uint16_t(~(0xFu << (4 * p)));
                    if (st.shader_depth)
                      for (int s = 0; s < 4; ++s) z[4 * p + s] = out.depth[p] & 0xFFFFFF;
                  }
                  final_coverage = run_tests(coverage, z);
                }

                for (int p = 0; p < 4; ++p) {
                  for (int s = 0; s < samples; ++s) {
                    if (!((final_coverage >> (4 * p + s)) & 1)) continue;
                    uint64_t& stored = color[index(qx + (p & 1), qy + (p >> 1), s)];
                    uint16_t dst[4];
                    uint16_t result[4];
                    to_half(format, stored, dst);
                    blend_cache.run(st, &out.color[4 * p], dst, result);
                    stored = from_half(format, result, st.write_mask, stored);
                  }
                }
              }
            }
          }
        }
      }
    }

    if (!pass.last) {
      frame.scratch_color.init(rt.scratch_color_base(), color_pitch_samples, uint32_t(width * samples * bytes), height);
      frame.scratch_depth.init(rt.scratch_depth_base(), depth_pitch_samples, uint32_t(width * samples * 4), height);
      for (int y = 0; y < height; ++y) {
        for (int x = 0; x < width; ++x) {
          for (int s = 0; s < samples; ++s) {
            uint32_t n = uint32_t(x * samples + s);
            put_bytes(frame.scratch_color.at(y, n * uint32_t(bytes)), color[index(x, y, s)], bytes);
            put_bytes(frame.scratch_depth.at(y, n * 4), ds[index(x, y, s)], 4);
          }
        }
      }
      continue;
    }

    // resolve and depth store
    frame.color.init(rt.color_base(), rt.color_pitch(), uint32_t(width * bytes), height);
    for (int y = 0; y < height; ++y)
      for (int x = 0; x < width; ++x)
        put_bytes(frame.color.at(y, uint32_t(x * bytes)), resolve_pixel(format, samples, &color[index(x, y, 0)]), bytes);
    if (rt.depth_store()) {
      frame.depth.init(rt.depth_base(), depth_pitch_samples, uint32_t(width * samples * 4), height);
      for (int y = 0; y < height; ++y)
        for (int x = 0; x < width; ++x)
          for (int s = 0; s < samples; ++s)
            put_bytes(frame.depth.at(y, uint32_t((x * samples + s) * 4)), ds[index(x, y, s)], 4);
    }
  }
}

}  // namespace model
}  // namespace chd
