#include "shader_model.h"

namespace chd {

ShaderModel::ShaderModel(Env& env, const std::string& name, const ShaderBinding& bind)
    : Component(env, name), b_(bind) {
  slots_.resize(b_.lanes);
  req_ready_.assign(b_.lanes, false);
  rsp_fire_.assign(b_.lanes, false);
}

std::string ShaderModel::outstanding() const {
  if (outstanding_.empty()) return "";
  const auto& first = outstanding_.begin()->second;
  return strf("%zu quads at the shader (tag %u prim %u at %u,%u since cycle %llu)",
              outstanding_.size(), first.req.tag, first.req.prim, first.req.x, first.req.y,
              (unsigned long long)first.req.cycle);
}

void ShaderModel::reset() {
  outstanding_.clear();
  injections.clear();
  for (auto& s : slots_) s = Slot();
  b_.req_ready.set(0);
  b_.rsp_valid.set(0);
}

void ShaderModel::check_in_reset() {
  if (b_.req_valid.get() != 0) env_.error(name_ + ": shreq_valid high in reset");
  if (b_.rsp_ready.get() != 0) env_.error(name_ + ": shrsp_ready high in reset");
}

void ShaderModel::drive() {
  uint64_t ready_bits = 0;
  for (int l = 0; l < b_.lanes; ++l) {
    req_ready_[l] = !hold_requests && env_.rng.chance(p_req_ready);
    if (req_ready_[l]) ready_bits |= 1ULL << l;
  }
  b_.req_ready.set(ready_bits);

  // fill idle response lanes with random ready quads
  std::vector<uint32_t> ready;
  for (const auto& kv : outstanding_) {
    if (kv.second.lost || kv.second.ready_at > env_.cycle) continue;
    bool taken = false;
    for (const auto& s : slots_) taken |= s.valid && (s.mislabel ? mislabel_replaces && s.own_tag == kv.first : s.tag == kv.first);
    if (!taken) ready.push_back(kv.first);
  }
  uint64_t valid_bits = 0;
  for (int l = 0; l < b_.lanes; ++l) {
    Slot& s = slots_[l];
    for (size_t i = 0; i < injections.size() && !s.valid; ++i) {
      if (injections[i].lane != l || injections[i].cycle > env_.cycle) continue;
      ShaderInput in{};
      s.valid = true;
      s.tag = injections[i].tag;
      s.own_tag = injections[i].tag;
      s.mislabel = true;
      s.out = shader_fn(in);
      injections.erase(injections.begin() + (long)i);
    }
    if (!s.valid && mislabel_now > 0) {
      uint32_t bad = (uint32_t)env_.rng.range(0, 511);
      for (int tries = 0; tries < 2048 && outstanding_.count(bad); ++tries) bad = (uint32_t)env_.rng.range(0, 511);
      if (!outstanding_.count(bad)) {
        ShaderInput in{};
        --mislabel_now;
        ++mislabelled;
        s.valid = true;
        s.tag = bad;
        s.own_tag = bad;
        s.mislabel = true;
        s.out = shader_fn(in);
      }
    }
    if (!s.valid && !ready.empty() && env_.rng.chance(p_rsp_valid)) {
      const size_t pick = (size_t)env_.rng.range(0, (int64_t)ready.size() - 1);
      const uint32_t tag = ready[pick];
      ready.erase(ready.begin() + (long)pick);
      const Pending& p = outstanding_[tag];
      ShaderInput in;
      in.pass = p.req.pass;
      in.prim = p.req.prim;
      in.x = p.req.x;
      in.y = p.req.y;
      for (int i = 0; i < 8; ++i) in.bary[i] = p.req.bary[i];
      s.valid = true;
      s.tag = tag;
      s.mislabel = false;
      s.out = shader_fn(in);
      s.own_tag = tag;
      if (mislabel_count > 0 && (!mislabel_filter || mislabel_filter(p.req))) {
        if (mislabel_skip > 0) {
          --mislabel_skip;
        } else {
          // a tag that is not outstanding
          uint32_t bad = tag;
          for (int tries = 0; tries < 2048 && outstanding_.count(bad); ++tries)
            bad = (uint32_t)env_.rng.range(0, 511);
          if (!outstanding_.count(bad)) {
            --mislabel_count;
            ++mislabelled;
            s.tag = bad;
            s.mislabel = true;
          }
        }
      }
    }
    if (s.valid) {
      valid_bits |= 1ULL << l;
      uint32_t color[8], depth[3];
      shader_pack_color(s.out, color);
      shader_pack_depth(s.out, depth);
      b_.rsp_tag.set_bits(9 * l, 9, s.tag);
      for (int w = 0; w < 8; ++w) b_.rsp_color.set_bits(256 * l + 32 * w, 32, color[w]);
      b_.rsp_kill.set_bits(4 * l, 4, s.out.kill);
      for (int w = 0; w < 3; ++w) b_.rsp_depth.set_bits(96 * l + 32 * w, 32, depth[w]);
    }
  }
  b_.rsp_valid.set(valid_bits);
}

void ShaderModel::sample() {
  const uint64_t valid = b_.req_valid.get();
  req_fire_.clear();
  for (int l = 0; l < b_.lanes; ++l) {
    if (!((valid >> l) & 1u) || !req_ready_[l]) continue;
    ShaderRequest r;
    r.lane = l;
    r.cycle = env_.cycle;
    r.tag = (uint32_t)b_.req_tag.bits(9 * l, 9);
    r.x = (uint32_t)b_.req_x.bits(11 * l, 11);
    r.y = (uint32_t)b_.req_y.bits(11 * l, 11);
    r.coverage = (uint32_t)b_.req_coverage.bits(16 * l, 16);
    r.prim = (uint32_t)b_.req_prim.bits(11 * l, 11);
    r.pass = (uint32_t)b_.req_pass.bits(8 * l, 8);
    for (int i = 0; i < 8; ++i) r.bary[i] = (uint32_t)b_.req_bary.bits(256 * l + 32 * i, 32);
    req_fire_.push_back(r);
  }
  const uint64_t ready = b_.rsp_ready.get();
  for (int l = 0; l < b_.lanes; ++l) rsp_fire_[l] = slots_[l].valid && ((ready >> l) & 1u);
}

void ShaderModel::commit() {
  for (const ShaderRequest& r : req_fire_) {
    env_.progress();
    ++requests;
    if (requests == 1) first_request = env_.cycle;
    last_request = env_.cycle;
    if (outstanding_.count(r.tag))
      env_.error(strf("%s: request tag %u reused while outstanding (prim %u at %u,%u)",
                      name_.c_str(), r.tag, r.prim, r.x, r.y));
    if ((r.x & 1u) || (r.y & 1u))
      env_.error(strf("%s: quad at odd position %u,%u (tag %u)", name_.c_str(), r.x, r.y, r.tag));
    if (r.coverage == 0)
      env_.error(strf("%s: quad with no coverage at %u,%u (tag %u prim %u)", name_.c_str(), r.x,
                      r.y, r.tag, r.prim));
    for (int p = 0; p < 4; ++p) covered_pixels += ((r.coverage >> (4 * p)) & 15u) ? 1 : 0;
    Pending p;
    p.req = r;
    const int latency = latency_fn ? latency_fn(r) : (int)env_.rng.range(latency_min, latency_max);
    p.ready_at = env_.cycle + (uint64_t)latency;
    p.lost = false;
    if (lose_count > 0) {
      if (lose_skip > 0) {
        --lose_skip;
      } else {
        --lose_count;
        ++lost;
        p.lost = true;
        lost_tags.push_back(r.tag);
      }
    }
    outstanding_[r.tag] = p;
    if (keep_log) log.push_back(r);
    if (on_request) on_request(r);
  }
  for (int l = 0; l < b_.lanes; ++l) {
    if (!rsp_fire_[l]) continue;
    env_.progress();
    Slot& s = slots_[l];
    if (!s.mislabel) {
      if (on_response) on_response(outstanding_[s.tag].req, env_.cycle);
      outstanding_.erase(s.tag);
      ++responses;
    } else {
      mislabel_events.push_back({env_.cycle, s.tag});
      if (mislabel_replaces && outstanding_.count(s.own_tag) && !outstanding_[s.own_tag].lost) {
        outstanding_[s.own_tag].lost = true;
        ++lost;
        lost_tags.push_back(s.own_tag);
      }
    }
    s.valid = false;
  }
}

}  // namespace chd
