#ifndef CHD_VSTREAM_H
#define CHD_VSTREAM_H

#include <cstdint>
#include <deque>
#include <string>

#include "sim.h"

namespace chd {

struct StreamBinding {
  Sig tvalid, tready, tdata, tuser, tlast;
};

#define CHD_BIND_STREAM(b, top, pfx)           \
  do {                                         \
    (b).tvalid = chd::Sig((top)->pfx##tvalid); \
    (b).tready = chd::Sig((top)->pfx##tready); \
    (b).tdata = chd::Sig((top)->pfx##tdata);   \
    (b).tuser = chd::Sig((top)->pfx##tuser);   \
    (b).tlast = chd::Sig((top)->pfx##tlast);   \
  } while (0)

struct StreamBeat {
  uint32_t xyzw[4];
  bool restart;
  bool last;
};

// vertex stream source with random valid gaps
class StreamDriver : public Component {
 public:
  StreamDriver(Env& env, const std::string& name, const StreamBinding& bind);

  double p_valid = 1.0;
  bool present_in_reset = false;

  void push(const StreamBeat& beat) { beats_.push_back(beat); }
  size_t pending() const { return beats_.size(); }
  uint64_t accepted() const { return accepted_; }
  uint64_t first_accept_cycle() const { return first_accept_; }
  uint64_t last_accept_cycle() const { return last_accept_; }
  // drops every beat not yet taken; a beat already presented stays until
  // taken unless the source is reset with the block
  void flush(bool source_reset = true) {
    if (source_reset || !presenting_) {
      beats_.clear();
      presenting_ = false;
    } else {
      beats_.erase(beats_.begin() + 1, beats_.end());
    }
  }

  void drive() override;
  void sample() override;
  void commit() override;
  void reset() override;
  void check_in_reset() override;
  std::string outstanding() const override;

 private:
  StreamBinding b_;
  std::deque<StreamBeat> beats_;
  bool presenting_ = false;
  bool fire_ = false;
  uint64_t accepted_ = 0;
  uint64_t first_accept_ = 0;
  uint64_t last_accept_ = 0;
};

}  // namespace chd

#endif
