#include <algorithm>
#include <cstdio>
#include <string>

#include "chd_model.h"

namespace chd {
namespace model {

static std::string format(const char* fmt, long long a, long long b = 0, long long c = 0, long long d = 0) {
  char buffer[256];
  std::snprintf(buffer, sizeof buffer, fmt, a, b, c, d);
  return buffer;
}

std::string check_conservative(const Model& model, const Pass& pass) {
  const Build& b = model.build();
  const int tile = b.tile_size;
  const int width = pass.rt.width();
  const int height = pass.rt.height();
  for (size_t id = 0; id < pass.prims.size(); ++id) {
    const PrimRecord& rec = pass.prims[id];
    Edge edges[3];
    triangle_edges(rec.v, edges);
    int min_x = std::max(std::min({rec.v[0].x, rec.v[1].x, rec.v[2].x}) >> 8, 0);
    int max_x = std::min(std::max({rec.v[0].x, rec.v[1].x, rec.v[2].x}) >> 8, width - 1);
    int min_y = std::max(std::min({rec.v[0].y, rec.v[1].y, rec.v[2].y}) >> 8, 0);
    int max_y = std::min(std::max({rec.v[0].y, rec.v[1].y, rec.v[2].y}) >> 8, height - 1);
    for (int ty = min_y / tile; ty <= max_y / tile; ++ty) {
      for (int tx = min_x / tile; tx <= max_x / tile; ++tx) {
        if ((pass.fine_word(b, tx, ty, int(id) / 64) >> (id % 64)) & 1) continue;

        // the tile is not marked, so none of its samples may be covered
        int x0 = std::max(tx * tile, min_x);
        int x1 = std::min(tx * tile + tile - 1, max_x);
        int y0 = std::max(ty * tile, min_y);
        int y1 = std::min(ty * tile + tile - 1, max_y);
        for (int py = y0; py <= y1; ++py)
          for (int px = x0; px <= x1; ++px)
            for (int s = 0; s < b.samples; ++s)
              if (covers(edges, b.samples, px, py, s))
                return format("prim %lld covers pixel (%lld, %lld) of a tile without its bit, tile %lld", (long long)id,
                              px, py, (long long)(ty * b.tiles_per_axis() + tx));
      }
    }
  }
  return "";
}

std::string check_ascending(const std::vector<int>& ids) {
  for (size_t i = 1; i < ids.size(); ++i)
    if (ids[i] <= ids[i - 1]) return format("id %lld follows id %lld at position %lld", ids[i], ids[i - 1], (long long)i);
  return "";
}

std::string check_watertight(const ScreenVertex a[3], const ScreenVertex b[3], int samples, int x0, int y0, int x1,
                             int y1) {
  // find the shared edge: two vertices of a equal to two of b
  int shared_a[2];
  int found = 0;
  for (int i = 0; i < 3 && found < 2; ++i)
    for (int j = 0; j < 3; ++j)
      if (a[i].x == b[j].x && a[i].y == b[j].y) {
        shared_a[found++] = i;
        break;
      }
  if (found != 2) return "the triangles share no edge";

  Edge ea[3];
  Edge eb[3];
  triangle_edges(a, ea);
  triangle_edges(b, eb);
  const ScreenVertex& p = a[shared_a[0]];
  const ScreenVertex& q = a[shared_a[1]];
  int third_a = 3 - shared_a[0] - shared_a[1];
  const ScreenVertex* third_b = nullptr;
  for (int j = 0; j < 3; ++j)
    if (!((b[j].x == p.x && b[j].y == p.y) || (b[j].x == q.x && b[j].y == q.y))) third_b = &b[j];

  // line through p and q
  int64_t lx = int64_t(q.x) - p.x;
  int64_t ly = int64_t(q.y) - p.y;
  auto side = [&](int64_t x, int64_t y) { return lx * (y - p.y) - ly * (x - p.x); };
  int64_t sa = side(a[third_a].x, a[third_a].y);
  int64_t sb = side(third_b->x, third_b->y);
  bool opposite = (sa > 0 && sb < 0) || (sa < 0 && sb > 0);

  for (int py = y0; py <= y1; ++py) {
    for (int px = x0; px <= x1; ++px) {
      for (int s = 0; s < samples; ++s) {
        bool ca = covers(ea, samples, px, py, s);
        bool cb = covers(eb, samples, px, py, s);
        if (ca && cb) return format("pixel (%lld, %lld) sample %lld covered by both", px, py, s);
        if (!opposite || ca || cb) continue;
        int dx;
        int dy;
        sample_offset(samples, s, &dx, &dy);
        int64_t x = 256 * int64_t(px) + dx;
        int64_t y = 256 * int64_t(py) + dy;
        if (side(x, y) != 0) continue;
        // strictly between the shared vertices
        int64_t t = (x - p.x) * lx + (y - p.y) * ly;
        int64_t len = lx * lx + ly * ly;
        if (t > 0 && t < len)
          return format("pixel (%lld, %lld) sample %lld on the shared edge covered by neither", px, py, s);
      }
    }
  }
  return "";
}

}  // namespace model
}  // namespace chd
