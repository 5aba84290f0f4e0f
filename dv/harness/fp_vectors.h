#ifndef CHD_FP_VECTORS_H
#define CHD_FP_VECTORS_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "chd_model.h"
#include "fp_ref.h"

// Checks of the reference model's FP32 operations and per-vertex arithmetic
// against dv/tests/cases/fp32_vertex_vectors.txt (scripts/gen_fp_vectors.py).

namespace chd {

struct FpVectorResult {
  int checked = 0;
  int failed = 0;
  int lines = 0;
  std::vector<std::string> messages;  // first failures

  void fail(const std::string& line, const std::string& detail) {
    ++failed;
    if (messages.size() < 20) messages.push_back(detail + "  <- " + line);
  }
};

inline uint32_t fpv_hex(const std::string& s) { return (uint32_t)std::strtoul(s.c_str(), nullptr, 16); }

inline std::string fpv_find(const std::string& name) {
  const char* roots[] = {"", "../", "../../", "../../../", "../../../../", "../../../../../"};
  for (const char* r : roots) {
    const std::string p = std::string(r) + "dv/tests/cases/" + name;
    std::ifstream f(p);
    if (f.good()) return p;
  }
  return "";
}

// FP32 operations of chd::fp
inline void check_fp_ops(const std::string& line, FpVectorResult& res) {
  std::istringstream in(line);
  std::string op;
  in >> op;
  char buf[160];
  if (op == "fmul" || op == "fadd") {
    std::string a, b, r;
    in >> a >> b >> r;
    const uint32_t got = op == "fmul" ? fp::fmul(fpv_hex(a), fpv_hex(b)) : fp::fadd(fpv_hex(a), fpv_hex(b));
    ++res.checked;
    if (got != fpv_hex(r)) {
      std::snprintf(buf, sizeof buf, "%s: model 0x%08x, vectors 0x%08x", op.c_str(), got, fpv_hex(r));
      res.fail(line, buf);
    }
  } else if (op == "recip") {
    std::string a, r;
    in >> a >> r;
    const uint32_t got = fp::recip(fpv_hex(a));
    ++res.checked;
    if (got != fpv_hex(r)) {
      std::snprintf(buf, sizeof buf, "recip: model 0x%08x, vectors 0x%08x", got, fpv_hex(r));
      res.fail(line, buf);
    }
  } else if (op == "f2i") {
    std::string a, r;
    in >> a >> r;
    int64_t got = 0;
    bool huge = false;
    const bool ok = fp::f2i(fpv_hex(a), &got, &huge);
    ++res.checked;
    if (r == "none") {
      if (ok) res.fail(line, "f2i: model gives an integer for NaN or infinity");
    } else {
      const long long want = std::strtoll(r.c_str(), nullptr, 10);
      const bool big = want >= (1LL << 62) || want <= -(1LL << 62);
      if (!ok || (!big && got != want) || (big && !huge)) {
        std::snprintf(buf, sizeof buf, "f2i: model %s%lld, vectors %lld", ok ? "" : "none ",
                      (long long)got, want);
        res.fail(line, buf);
      }
    }
  } else if (op == "i2f") {
    std::string n, r;
    in >> n >> r;
    const uint32_t got = fp::i2f((int64_t)std::strtoll(n.c_str(), nullptr, 10));
    ++res.checked;
    if (got != fpv_hex(r)) {
      std::snprintf(buf, sizeof buf, "i2f: model 0x%08x, vectors 0x%08x", got, fpv_hex(r));
      res.fail(line, buf);
    }
  }
}

// per-vertex arithmetic of the model, run through SET_STATE for each viewport
inline void check_vertex(const std::string& line, model::Model& m, uint32_t& ring_offset,
                         uint32_t viewport[4], FpVectorResult& res) {
  std::istringstream in(line);
  std::string tag;
  in >> tag;
  uint32_t v[4], vp[4];
  for (auto& x : v) {
    std::string s;
    in >> s;
    x = fpv_hex(s);
  }
  for (auto& x : vp) {
    std::string s;
    in >> s;
    x = fpv_hex(s);
  }
  std::string colon, bad, outcode, rw, xn, yn, zn, xs, ys, guard, X, Y, Z;
  in >> colon >> bad >> outcode >> rw >> xn >> yn >> zn >> xs >> ys >> guard >> X >> Y >> Z;

  if (vp[0] != viewport[0] || vp[1] != viewport[1] || vp[2] != viewport[2] || vp[3] != viewport[3]) {
    const std::vector<uint32_t> packet = {0x01u | (8u << 8) | (4u << 16), vp[0], vp[1], vp[2], vp[3]};
    m.run(packet, ring_offset, {});
    ring_offset += 4u * (uint32_t)packet.size();
    for (int i = 0; i < 4; ++i) viewport[i] = vp[i];
  }

  model::Beat beat;
  beat.x = v[0];
  beat.y = v[1];
  beat.z = v[2];
  beat.w = v[3];
  const model::Model::VertexResult r = m.transform(beat);
  ++res.checked;
  std::string detail;
  char buf[200];
  if ((int)r.bad != std::atoi(bad.c_str())) {
    std::snprintf(buf, sizeof buf, "bad: model %d", (int)r.bad);
    detail += buf;
  } else if (!r.bad) {
    const uint32_t want_code = fpv_hex(outcode);
    if (r.outcode != want_code) {
      std::snprintf(buf, sizeof buf, "outcode: model %02x, vectors %02x; ", r.outcode, want_code);
      detail += buf;
    }
    if (guard != "-") {
      const bool want_out = guard == "1";
      if (r.outside_guard != want_out) {
        std::snprintf(buf, sizeof buf, "guard: model %d, vectors %d; ", (int)r.outside_guard, (int)want_out);
        detail += buf;
      }
      if (!want_out && !r.outside_guard) {
        const long wx = std::atol(X.c_str()), wy = std::atol(Y.c_str());
        if (r.screen.x != wx || r.screen.y != wy) {
          std::snprintf(buf, sizeof buf, "X,Y: model %d,%d, vectors %ld,%ld; ", r.screen.x, r.screen.y, wx, wy);
          detail += buf;
        }
      }
      const unsigned long wz = std::strtoul(Z.c_str(), nullptr, 10);
      if (!(want_code & 0x40) && r.screen.z != wz) {
        std::snprintf(buf, sizeof buf, "Z: model %u, vectors %lu; ", r.screen.z, wz);
        detail += buf;
      }
    }
  }
  if (!detail.empty()) res.fail(line, detail);

  // the step values through chd::fp in the order of the specification
  if (rw != "-") {
    const uint32_t f_rw = fp::recip(v[3]);
    const uint32_t f_xn = fp::fmul(v[0], f_rw), f_yn = fp::fmul(v[1], f_rw), f_zn = fp::fmul(v[2], f_rw);
    const uint32_t f_xs = fp::fadd(fp::fmul(f_xn, vp[0]), vp[1]);
    const uint32_t f_ys = fp::fadd(fp::fmul(f_yn, vp[2]), vp[3]);
    const uint32_t got[6] = {f_rw, f_xn, f_yn, f_zn, f_xs, f_ys};
    const std::string* want[6] = {&rw, &xn, &yn, &zn, &xs, &ys};
    const char* names[6] = {"rw", "xn", "yn", "zn", "xs", "ys"};
    ++res.checked;
    for (int i = 0; i < 6; ++i) {
      if (got[i] != fpv_hex(*want[i])) {
        std::snprintf(buf, sizeof buf, "%s through chd::fp: 0x%08x, vectors %s", names[i], got[i],
                      want[i]->c_str());
        res.fail(line, buf);
        break;
      }
    }
  }
}

// clipper polygons of the model against the vectors
inline void check_clip(const std::string& line, FpVectorResult& res) {
  std::istringstream in(line);
  std::string tag, kind, word;
  in >> tag >> kind;
  const bool segment = kind == "S";
  uint32_t vp[4];
  for (auto& x : vp) {
    in >> word;
    x = fpv_hex(word);
  }
  std::vector<model::ClipVertex> poly;
  while (in >> word && word != ":") {
    model::ClipVertex v;
    v.x = model::flush_denormal(fpv_hex(word));
    in >> word;
    v.y = model::flush_denormal(fpv_hex(word));
    in >> word;
    v.z = model::flush_denormal(fpv_hex(word));
    in >> word;
    v.w = model::flush_denormal(fpv_hex(word));
    poly.push_back(v);
  }
  if (poly.size() > 1) poly[1].b1 = fp::kOne;
  if (poly.size() > 2) poly[2].b2 = fp::kOne;
  std::string outcome;
  size_t count = 0;
  in >> outcome >> count;
  std::vector<uint32_t> want;
  while (in >> word) want.push_back(fpv_hex(word));

  const model::Viewport viewport{vp[0], vp[1], vp[2], vp[3]};
  const model::ClipOutcome got =
      model::clip_polygon(&poly, segment, viewport, segment ? model::kGuardBandSegment : model::kGuardBand);
  const char* got_name = got == model::ClipOutcome::kKept ? "kept" : (got == model::ClipOutcome::kEmpty ? "empty" : "dropped");
  ++res.checked;
  char buf[200];
  if (outcome != got_name) {
    std::snprintf(buf, sizeof buf, "clip: model %s, vectors %s", got_name, outcome.c_str());
    res.fail(line, buf);
    return;
  }
  if (got != model::ClipOutcome::kKept) return;
  if (poly.size() != count || want.size() != 6 * count) {
    std::snprintf(buf, sizeof buf, "clip: model %zu vertices, vectors %zu", poly.size(), count);
    res.fail(line, buf);
    return;
  }
  for (size_t i = 0; i < count; ++i) {
    const uint32_t seen[6] = {poly[i].x, poly[i].y, poly[i].z, poly[i].w, poly[i].b1, poly[i].b2};
    for (int c = 0; c < 6; ++c) {
      if (seen[c] != want[6 * i + size_t(c)]) {
        std::snprintf(buf, sizeof buf, "clip: vertex %zu component %d model 0x%08x, vectors 0x%08x", i, c, seen[c],
                      want[6 * i + size_t(c)]);
        res.fail(line, buf);
        return;
      }
    }
  }
}

// divide, viewport and fixed point of a clipped corner
inline void check_corner(const std::string& line, FpVectorResult& res) {
  std::istringstream in(line);
  std::string tag, word;
  in >> tag;
  uint32_t v[6], vp[4];
  for (auto& x : v) {
    in >> word;
    x = fpv_hex(word);
  }
  for (auto& x : vp) {
    in >> word;
    x = fpv_hex(word);
  }
  in >> word;
  std::string first;
  in >> first;
  model::ClipVertex cv;
  cv.x = v[0];
  cv.y = v[1];
  cv.z = v[2];
  cv.w = v[3];
  cv.b1 = v[4];
  cv.b2 = v[5];
  model::ClipCorner corner;
  const bool kept = model::clip_corner(cv, model::Viewport{vp[0], vp[1], vp[2], vp[3]}, &corner);
  ++res.checked;
  char buf[200];
  if (first == "drop") {
    if (kept) res.fail(line, "corner: model keeps a corner the vectors drop");
    return;
  }
  if (!kept) {
    res.fail(line, "corner: model drops the corner");
    return;
  }
  long long want_x = std::atoll(first.c_str()), want_y, want_z, want_w1, want_w2;
  std::string w_hex;
  in >> want_y >> want_z >> w_hex >> want_w1 >> want_w2;
  if (corner.screen.x != want_x || corner.screen.y != want_y || (long long)corner.screen.z != want_z ||
      corner.w != fpv_hex(w_hex) || (long long)corner.weight1 != want_w1 || (long long)corner.weight2 != want_w2) {
    std::snprintf(buf, sizeof buf, "corner: model %d %d %u %08x %u %u", corner.screen.x, corner.screen.y,
                  corner.screen.z, corner.w, corner.weight1, corner.weight2);
    res.fail(line, buf);
  }
}

// returns false when the file is missing; res holds the tally
inline bool check_fp_vector_file(model::Model* m, FpVectorResult& res,
                                 const std::string& name = "fp32_vertex_vectors.txt") {
  const std::string path = fpv_find(name);
  if (path.empty()) return false;
  std::ifstream f(path);
  std::string line;
  uint32_t ring_offset = 0;
  uint32_t viewport[4] = {0xffffffffu, 0xffffffffu, 0xffffffffu, 0xffffffffu};
  bool first = true;
  while (std::getline(f, line)) {
    if (first) {
      first = false;
      if (line.find("gen_fp_vectors.py") == std::string::npos) {
        res.fail(line, "first line does not name the generator");
      }
    }
    if (line.empty() || line[0] == '#') continue;
    ++res.lines;
    if (line.compare(0, 7, "vertex ") == 0) {
      if (m) check_vertex(line, *m, ring_offset, viewport, res);
    } else if (line.compare(0, 5, "clip ") == 0) {
      check_clip(line, res);
    } else if (line.compare(0, 7, "corner ") == 0) {
      check_corner(line, res);
    } else {
      check_fp_ops(line, res);
    }
  }
  return true;
}

}  // namespace chd

#endif
