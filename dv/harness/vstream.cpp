#include "vstream.h"

namespace chd {

StreamDriver::StreamDriver(Env& env, const std::string& name, const StreamBinding& bind)
    : Component(env, name), b_(bind) {}

std::string StreamDriver::outstanding() const {
  if (beats_.empty()) return "";
  return strf("%zu stream beats not taken (%llu taken)", beats_.size(),
              (unsigned long long)accepted_);
}

void StreamDriver::reset() {
  // a beat presented before the reset stays at the head; the source is not reset
  if (!present_in_reset) presenting_ = false;
}

void StreamDriver::check_in_reset() {
  if (b_.tready.high()) env_.error(name_ + ": tready high in reset");
}

void StreamDriver::drive() {
  if (!presenting_ && !beats_.empty()) {
    if (env_.in_reset ? present_in_reset : env_.rng.chance(p_valid)) presenting_ = true;
  }
  b_.tvalid.set(presenting_);
  if (presenting_) {
    const StreamBeat& beat = beats_.front();
    b_.tdata.set_words(beat.xyzw, 4);
    b_.tuser.set(beat.restart ? 1 : 0);
    b_.tlast.set(beat.last ? 1 : 0);
  } else {
    b_.tuser.set(0);
    b_.tlast.set(0);
  }
}

void StreamDriver::sample() { fire_ = presenting_ && b_.tready.high(); }

void StreamDriver::commit() {
  if (!fire_) return;
  env_.progress();
  if (accepted_ == 0) first_accept_ = env_.cycle;
  last_accept_ = env_.cycle;
  ++accepted_;
  beats_.pop_front();
  presenting_ = false;
}

}  // namespace chd
