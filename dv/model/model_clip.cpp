#include <algorithm>
#include <cstdlib>

#include "chd_model.h"

namespace chd {
namespace model {

using namespace chd::fp;

namespace {

const uint32_t kWPlane = 0x35800000u;  // 2^-20
const int kMaxVertices = 10;

enum Plane { kPlaneW, kPlaneNear, kPlaneFar, kPlaneXLow, kPlaneXHigh, kPlaneYLow, kPlaneYHigh, kPlanes };

uint32_t distance(const ClipVertex& v, int plane, const Viewport& vp, uint32_t band) {
  switch (plane) {
    case kPlaneW:
      return fadd(v.w, fneg(kWPlane));
    case kPlaneNear:
      return v.z;
    case kPlaneFar:
      return fadd(v.w, fneg(v.z));
    case kPlaneXLow:
      return fadd(fmul(v.x, vp.scale_x), fmul(v.w, fadd(vp.offset_x, band)));
    case kPlaneXHigh:
      return fadd(fmul(v.x, fneg(vp.scale_x)), fmul(v.w, fadd(band, fneg(vp.offset_x))));
    case kPlaneYLow:
      return fadd(fmul(v.y, vp.scale_y), fmul(v.w, fadd(vp.offset_y, band)));
    default:
      return fadd(fmul(v.y, fneg(vp.scale_y)), fmul(v.w, fadd(band, fneg(vp.offset_y))));
  }
}

// d < 0, so a zero of either sign is inside
bool outside(uint32_t d) { return (d >> 31) && (d & 0x7FFFFFFFu); }

bool key_less(const ClipVertex& a, const ClipVertex& b) {
  if (a.x != b.x) return a.x < b.x;
  if (a.y != b.y) return a.y < b.y;
  if (a.z != b.z) return a.z < b.z;
  return a.w < b.w;
}

// intersection of the edge (a, b) with a plane; false when it is not finite
bool intersect(const ClipVertex& a, uint32_t da, const ClipVertex& b, uint32_t db, ClipVertex* out) {
  const bool a_first = !key_less(b, a);
  const ClipVertex& e = a_first ? a : b;
  const ClipVertex& f = a_first ? b : a;
  const uint32_t de = a_first ? da : db;
  const uint32_t df = a_first ? db : da;

  const uint32_t q = fadd(de, fneg(df));
  if (!is_finite(q)) return false;
  const uint32_t t = fmul(de, recip(q));
  auto lerp = [&](uint32_t ce, uint32_t cf) { return fadd(ce, fmul(t, fadd(cf, fneg(ce)))); };
  out->x = lerp(e.x, f.x);
  out->y = lerp(e.y, f.y);
  out->z = lerp(e.z, f.z);
  out->w = lerp(e.w, f.w);
  out->b1 = lerp(e.b1, f.b1);
  out->b2 = lerp(e.b2, f.b2);
  return is_finite(out->x) && is_finite(out->y) && is_finite(out->z) && is_finite(out->w) && is_finite(out->b1) &&
         is_finite(out->b2);
}

}  // namespace

ClipOutcome clip_polygon(std::vector<ClipVertex>* polygon, bool segment, const Viewport& vp, uint32_t band,
                         ClipTrace* trace) {
  std::vector<ClipVertex>& poly = *polygon;
  for (int plane = 0; plane < kPlanes; ++plane) {
    const size_t n = poly.size();
    std::vector<uint32_t> d(n);
    int out_count = 0;
    for (size_t i = 0; i < n; ++i) {
      d[i] = distance(poly[i], plane, vp, band);
      if (!is_finite(d[i])) return ClipOutcome::kDropped;
      if (outside(d[i])) ++out_count;
    }
    if (out_count == 0) continue;
    if (out_count == int(n)) {
      poly.clear();
      return ClipOutcome::kEmpty;
    }
    if (trace) trace->planes_cut |= 1u << plane;

    std::vector<ClipVertex> next;
    if (segment) {
      ClipVertex cut;
      if (!intersect(poly[0], d[0], poly[1], d[1], &cut)) return ClipOutcome::kDropped;
      next.push_back(outside(d[0]) ? cut : poly[0]);
      next.push_back(outside(d[1]) ? cut : poly[1]);
    } else {
      for (size_t i = 0; i < n; ++i) {
        const size_t j = (i + 1) % n;
        if (!outside(d[i])) next.push_back(poly[i]);
        if (outside(d[i]) != outside(d[j])) {
          ClipVertex cut;
          if (!intersect(poly[i], d[i], poly[j], d[j], &cut)) return ClipOutcome::kDropped;
          next.push_back(cut);
        }
      }
      if (int(next.size()) > kMaxVertices) return ClipOutcome::kDropped;
    }
    poly.swap(next);
    if (trace) trace->max_vertices = std::max(trace->max_vertices, int(poly.size()));
  }
  return ClipOutcome::kKept;
}

bool clip_corner(const ClipVertex& v, const Viewport& vp, ClipCorner* corner) {
  const uint32_t rw = recip(v.w);
  const uint32_t xn = fmul(v.x, rw);
  const uint32_t yn = fmul(v.y, rw);
  const uint32_t zn = fmul(v.z, rw);
  const uint32_t xs = fadd(fmul(xn, vp.scale_x), vp.offset_x);
  const uint32_t ys = fadd(fmul(yn, vp.scale_y), vp.offset_y);
  if (!is_finite(xs) || !is_finite(ys)) return false;

  const int64_t lo = -(int64_t(1) << 20);
  const int64_t hi = (int64_t(1) << 20) - 1;
  corner->screen.x = int32_t(f2i_clamp(fmul(xs, pow2(8)), lo, hi));
  corner->screen.y = int32_t(f2i_clamp(fmul(ys, pow2(8)), lo, hi));
  corner->screen.z = uint32_t(f2i_clamp(fmul(zn, 0x4B7FFFFFu), 0, 16777215));
  corner->w = v.w;
  corner->weight1 = uint32_t(f2i_clamp(fmul(v.b1, pow2(20)), 0, int64_t(1) << 20));
  corner->weight2 = uint32_t(f2i_clamp(fmul(v.b2, pow2(20)), 0, int64_t(1) << 20));
  return true;
}

// a triangle sent to the clipper, emitted as a fan of triangles

void Model::clip_triangle(const std::vector<const Beat*>& verts) {
  std::vector<ClipVertex> poly(3);
  for (int k = 0; k < 3; ++k) {
    poly[size_t(k)].x = flush_denormal(verts[size_t(k)]->x);
    poly[size_t(k)].y = flush_denormal(verts[size_t(k)]->y);
    poly[size_t(k)].z = flush_denormal(verts[size_t(k)]->z);
    poly[size_t(k)].w = flush_denormal(verts[size_t(k)]->w);
  }
  poly[1].b1 = kOne;
  poly[2].b2 = kOne;

  const Viewport vp = viewport();
  ClipTrace trace;
  const ClipOutcome outcome = clip_polygon(&poly, false, vp, kGuardBand, &trace);
  clip_stats_.planes_cut |= trace.planes_cut;
  clip_stats_.max_vertices = std::max(clip_stats_.max_vertices, trace.max_vertices);
  if (outcome == ClipOutcome::kEmpty) {
    ++clip_stats_.empty;
    return;
  }
  if (outcome == ClipOutcome::kDropped) {
    ++clip_stats_.dropped;
    return;
  }

  std::vector<ClipCorner> corners(poly.size());
  for (size_t i = 0; i < poly.size(); ++i) {
    if (!clip_corner(poly[i], vp, &corners[i])) {
      ++clip_stats_.dropped;
      return;
    }
  }
  ++clip_stats_.kept;
  for (size_t k = 1; k + 1 < corners.size(); ++k) {
    const ClipCorner* fan[3] = {&corners[0], &corners[k], &corners[k + 1]};
    ScreenVertex v[3];
    uint32_t w[3], w1[3], w2[3];
    for (int i = 0; i < 3; ++i) {
      v[i] = fan[i]->screen;
      w[i] = fan[i]->w;
      w1[i] = fan[i]->weight1;
      w2[i] = fan[i]->weight2;
    }
    ++clip_stats_.fan_triangles;
    emit_triangle(v, false, w, w1, w2);
  }
}

// a line sent to the clipper, expanded from its clipped ends

void Model::clip_segment(const std::vector<const Beat*>& verts) {
  std::vector<ClipVertex> ends(2);
  for (int k = 0; k < 2; ++k) {
    ends[size_t(k)].x = flush_denormal(verts[size_t(k)]->x);
    ends[size_t(k)].y = flush_denormal(verts[size_t(k)]->y);
    ends[size_t(k)].z = flush_denormal(verts[size_t(k)]->z);
    ends[size_t(k)].w = flush_denormal(verts[size_t(k)]->w);
  }
  ends[1].b1 = kOne;

  const Viewport vp = viewport();
  ClipTrace trace;
  const ClipOutcome outcome = clip_polygon(&ends, true, vp, kGuardBandSegment, &trace);
  clip_stats_.planes_cut |= trace.planes_cut;
  if (outcome == ClipOutcome::kEmpty) {
    ++clip_stats_.empty;
    return;
  }
  if (outcome == ClipOutcome::kDropped) {
    ++clip_stats_.dropped;
    return;
  }
  ClipCorner corner[2];
  for (int k = 0; k < 2; ++k) {
    if (!clip_corner(ends[size_t(k)], vp, &corner[k])) {
      ++clip_stats_.dropped;
      return;
    }
  }
  ++clip_stats_.kept;
  ++clip_stats_.segments;
  expand(corner[0], corner[1], false);
}

// points and lines as two screen-space triangles

void Model::expand(const ClipCorner& a, const ClipCorner& b, bool point) {
  const int64_t size = state_[kPointSize] & 0xFFFF;
  const int64_t width = (state_[kPointSize] >> 16) ? (state_[kPointSize] >> 16) : 256;
  const int64_t x0 = a.screen.x, y0 = a.screen.y, x1 = b.screen.x, y1 = b.screen.y;
  int64_t qx[4], qy[4];
  if (point) {
    const int64_t h = size >> 1;
    qx[0] = x0 - h;
    qy[0] = y0 - h;
    qx[1] = x0 - h + size;
    qy[1] = y0 - h;
    qx[2] = x0 - h + size;
    qy[2] = y0 - h + size;
    qx[3] = x0 - h;
    qy[3] = y0 - h + size;
  } else if (std::llabs(x1 - x0) >= std::llabs(y1 - y0)) {
    const int64_t h = width >> 1;
    qx[0] = x0;
    qy[0] = y0 - h;
    qx[1] = x1;
    qy[1] = y1 - h;
    qx[2] = x1;
    qy[2] = y1 - h + width;
    qx[3] = x0;
    qy[3] = y0 - h + width;
  } else {
    const int64_t h = width >> 1;
    qx[0] = x0 - h;
    qy[0] = y0;
    qx[1] = x1 - h;
    qy[1] = y1;
    qx[2] = x1 - h + width;
    qy[2] = y1;
    qx[3] = x0 - h + width;
    qy[3] = y0;
  }

  const int64_t lo = -(int64_t(1) << 20);
  const int64_t hi = (int64_t(1) << 20) - 1;
  const ClipCorner* from[4] = {&a, &b, &b, &a};
  ScreenVertex q[4];
  for (int k = 0; k < 4; ++k) {
    q[k].x = int32_t(std::min(std::max(qx[k], lo), hi));
    q[k].y = int32_t(std::min(std::max(qy[k], lo), hi));
    q[k].z = from[k]->screen.z;
  }

  static const int kCorners[2][3] = {{0, 1, 2}, {0, 2, 3}};
  for (const auto& tri : kCorners) {
    ScreenVertex v[3];
    uint32_t w[3], w1[3], w2[3];
    for (int i = 0; i < 3; ++i) {
      v[i] = q[tri[i]];
      w[i] = from[tri[i]]->w;
      w1[i] = from[tri[i]]->weight1;
      w2[i] = from[tri[i]]->weight2;
    }
    emit_triangle(v, true, w, w1, w2);
  }
}

}  // namespace model
}  // namespace chd
