#ifndef CHD_SHADER_MODEL_H
#define CHD_SHADER_MODEL_H

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "shader_fn.h"
#include "sim.h"

namespace chd {

struct ShaderBinding {
  int lanes = 2;
  Sig req_valid, req_ready, req_tag, req_x, req_y, req_coverage, req_bary, req_prim, req_pass;
  Sig rsp_valid, rsp_ready, rsp_tag, rsp_color, rsp_kill, rsp_depth;
};

#define CHD_BIND_SHADER(b, top, nlanes)                  \
  do {                                                   \
    (b).lanes = (nlanes);                                \
    (b).req_valid = chd::Sig((top)->shreq_valid);        \
    (b).req_ready = chd::Sig((top)->shreq_ready);        \
    (b).req_tag = chd::Sig((top)->shreq_tag);            \
    (b).req_x = chd::Sig((top)->shreq_x);                \
    (b).req_y = chd::Sig((top)->shreq_y);                \
    (b).req_coverage = chd::Sig((top)->shreq_coverage);  \
    (b).req_bary = chd::Sig((top)->shreq_bary);          \
    (b).req_prim = chd::Sig((top)->shreq_prim);          \
    (b).req_pass = chd::Sig((top)->shreq_pass);          \
    (b).rsp_valid = chd::Sig((top)->shrsp_valid);        \
    (b).rsp_ready = chd::Sig((top)->shrsp_ready);        \
    (b).rsp_tag = chd::Sig((top)->shrsp_tag);            \
    (b).rsp_color = chd::Sig((top)->shrsp_color);        \
    (b).rsp_kill = chd::Sig((top)->shrsp_kill);          \
    (b).rsp_depth = chd::Sig((top)->shrsp_depth);        \
  } while (0)

struct ShaderRequest {
  uint32_t tag, x, y, coverage, prim, pass;
  uint32_t bary[8];
  int lane;
  uint64_t cycle;
};

// shader core model: answers each quad after 64 to 256 cycles, in any order
// and on any lane, with shader_fn of the request
class ShaderModel : public Component {
 public:
  ShaderModel(Env& env, const std::string& name, const ShaderBinding& bind);

  int latency_min = 64;
  int latency_max = 256;
  double p_req_ready = 1.0;
  double p_rsp_valid = 1.0;
  // shreq_ready low on every lane while set
  bool hold_requests = false;
  // fault injection: after skip responses, answer count responses with a
  // tag that is not outstanding, or never answer count requests
  int mislabel_skip = 0, mislabel_count = 0;
  int lose_skip = 0, lose_count = 0;
  // a mislabelled response takes the place of its quad's own response, which
  // is then never sent; only quads that pass the filter, when one is set, are
  // mislabelled
  bool mislabel_replaces = false;
  // mislabelled responses sent on the next free lanes at once, with no quad
  // of their own, so a fault can be placed in a chosen clock
  int mislabel_now = 0;
  std::function<bool(const ShaderRequest&)> mislabel_filter;
  // a response with a chosen tag, presented on its lane from its cycle on
  // ahead of any other; like a mislabelled one it answers no quad and goes
  // into mislabel_events
  struct Injection {
    uint64_t cycle;
    uint32_t tag;
    int lane;
  };
  std::vector<Injection> injections;
  // a lost quad answered after all, from the next cycle on; false if the
  // tag is not that of a lost quad
  bool answer_lost(uint32_t tag) {
    auto it = outstanding_.find(tag);
    if (it == outstanding_.end() || !it->second.lost) return false;
    it->second.lost = false;
    it->second.ready_at = env_.cycle;
    return true;
  }

  // latency of a request in cycles; the default draws from [latency_min, latency_max]
  std::function<int(const ShaderRequest&)> latency_fn;
  std::vector<ShaderRequest> log;  // every accepted request, in acceptance order
  bool keep_log = true;
  std::function<void(const ShaderRequest&)> on_request;
  // a response of a quad's own tag taken by the block, with its request
  std::function<void(const ShaderRequest&, uint64_t)> on_response;
  uint64_t requests = 0, responses = 0, covered_pixels = 0;
  uint64_t first_request = 0, last_request = 0;
  int outstanding_count() const { return (int)outstanding_.size(); }
  // outstanding quads that will be answered and pass the filter
  int answerable_count(const std::function<bool(const ShaderRequest&)>& filter) const {
    int n = 0;
    for (const auto& kv : outstanding_) n += !kv.second.lost && filter(kv.second.req) ? 1 : 0;
    return n;
  }
  // outstanding quads that will be answered (lost ones excluded)
  int answerable_count() const {
    int n = 0;
    for (const auto& kv : outstanding_) n += kv.second.lost ? 0 : 1;
    return n;
  }
  std::vector<std::pair<uint64_t, uint32_t>> mislabel_events;  // cycle, tag sent
  std::vector<uint32_t> lost_tags;
  uint64_t mislabelled = 0, lost = 0;

  void drive() override;
  void sample() override;
  void commit() override;
  void reset() override;
  void check_in_reset() override;
  std::string outstanding() const override;

 private:
  struct Pending {
    ShaderRequest req;
    uint64_t ready_at;
    bool lost;
  };
  struct Slot {
    bool valid = false;
    uint32_t tag = 0;
    uint32_t own_tag = 0;
    bool mislabel = false;
    ShaderOutput out{};
  };
  ShaderBinding b_;
  std::map<uint32_t, Pending> outstanding_;  // by tag
  std::vector<Slot> slots_;
  std::vector<bool> req_ready_;
  std::vector<ShaderRequest> req_fire_;
  std::vector<bool> rsp_fire_;
};

}  // namespace chd

#endif
