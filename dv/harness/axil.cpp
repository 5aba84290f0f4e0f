#include "axil.h"

namespace chd {

static const uint32_t kResetLost = 0xff;

AxilDriver::AxilDriver(Env& env, const std::string& name, const AxilBinding& bind)
    : Component(env, name), b_(bind) {}

int AxilDriver::write(uint32_t addr, uint32_t data, uint32_t strb) {
  const int h = next_handle_++;
  queue_.push_back(Op{h, true, addr, data, strb});
  results_[h] = Result();
  return h;
}

int AxilDriver::read(uint32_t addr) {
  const int h = next_handle_++;
  queue_.push_back(Op{h, false, addr, 0, 0});
  results_[h] = Result();
  return h;
}

bool AxilDriver::done(int handle) const {
  auto it = results_.find(handle);
  return it != results_.end() && it->second.done;
}

uint32_t AxilDriver::data(int handle) const {
  auto it = results_.find(handle);
  return it == results_.end() ? 0 : it->second.data;
}

uint32_t AxilDriver::resp(int handle) const {
  auto it = results_.find(handle);
  return it == results_.end() ? kResetLost : it->second.resp;
}

uint32_t AxilDriver::read_now(uint32_t addr, uint32_t* resp_out) {
  const int h = read(addr);
  env_.run_until([&] { return done(h); }, 20000, strf("register read 0x%03x", addr));
  if (resp_out) *resp_out = resp(h);
  return data(h);
}

uint32_t AxilDriver::write_now(uint32_t addr, uint32_t data_value, uint32_t strb) {
  const int h = write(addr, data_value, strb);
  env_.run_until([&] { return done(h); }, 20000, strf("register write 0x%03x", addr));
  return resp(h);
}

std::string AxilDriver::outstanding() const {
  std::string s;
  if (active_) {
    s = strf("%s 0x%03x started at cycle %llu (%s%s%s%s)", op_.write ? "write" : "read", op_.addr,
             (unsigned long long)started_, aw_pending_ ? "aw " : "", w_pending_ ? "w " : "",
             ar_pending_ ? "ar " : "", resp_pending_ ? "response" : "");
  }
  if (!queue_.empty()) s += strf("%s%zu accesses queued", s.empty() ? "" : ", ", queue_.size());
  return s;
}

void AxilDriver::present(const Op& op) {
  op_ = op;
  active_ = true;
  started_ = env_.cycle;
  if (op.write) {
    aw_pending_ = w_pending_ = true;
    aw_delay_ = split_aw_w ? (int)env_.rng.range(0, 2) : 0;
    w_delay_ = split_aw_w ? (int)env_.rng.range(0, 2) : 0;
  } else {
    ar_pending_ = true;
  }
  resp_pending_ = true;
}

void AxilDriver::reset() {
  if (active_) {
    results_[op_.handle].done = true;
    results_[op_.handle].resp = kResetLost;
  }
  active_ = false;
  aw_pending_ = w_pending_ = ar_pending_ = resp_pending_ = false;
  bvalid_prev_ = rvalid_prev_ = false;
  b_.awvalid.set(0);
  b_.wvalid.set(0);
  b_.arvalid.set(0);
  b_.bready.set(0);
  b_.rready.set(0);
}

void AxilDriver::check_in_reset() {
  if (b_.awready.high() || b_.wready.high() || b_.arready.high() || b_.bvalid.high() ||
      b_.rvalid.high())
    env_.error(name_ + ": ready or valid high in reset");
}

void AxilDriver::drive() {
  if (paused_) return;
  if (!active_ && !queue_.empty() && (!env_.in_reset || early_) &&
      (env_.in_reset || env_.rng.chance(p_valid))) {
    present(queue_.front());
    queue_.pop_front();
    if (env_.in_reset) aw_delay_ = w_delay_ = 0;
  }
  bool awv = false, wv = false, arv = false;
  if (active_ && op_.write) {
    if (aw_pending_) {
      if (aw_delay_ > 0) --aw_delay_;
      else awv = true;
    }
    if (w_pending_) {
      if (w_delay_ > 0) --w_delay_;
      else wv = true;
    }
  }
  if (active_ && !op_.write && ar_pending_) arv = true;
  b_.awvalid.set(awv);
  b_.awaddr.set(op_.addr);
  b_.wvalid.set(wv);
  b_.wdata.set(op_.data);
  b_.wstrb.set(op_.strb);
  b_.arvalid.set(arv);
  b_.araddr.set(op_.addr);
  ready_ = env_.rng.chance(p_ready);
  b_.bready.set(ready_);
  b_.rready.set(ready_);
}

void AxilDriver::sample() {
  if (paused_) return;
  aw_fire_ = b_.awvalid.high() && b_.awready.high();
  w_fire_ = b_.wvalid.high() && b_.wready.high();
  ar_fire_ = b_.arvalid.high() && b_.arready.high();
  const bool bv = b_.bvalid.high();
  const bool rv = b_.rvalid.high();
  const uint32_t rdata = (uint32_t)b_.rdata.get();
  if (bvalid_prev_ && !bv) env_.error(name_ + ": bvalid dropped before bready");
  if (rvalid_prev_ && (!rv || rdata != rdata_prev_))
    env_.error(name_ + ": rvalid dropped or rdata changed before rready");
  b_fire_ = bv && ready_;
  r_fire_ = rv && ready_;
  if (bv && !(active_ && op_.write && !aw_pending_ && !w_pending_ && resp_pending_))
    env_.error(strf("%s: bvalid with no write waiting for a response", name_.c_str()));
  if (rv && !(active_ && !op_.write && !ar_pending_ && resp_pending_))
    env_.error(strf("%s: rvalid with no read waiting for data", name_.c_str()));
  bvalid_prev_ = bv && !ready_;
  rvalid_prev_ = rv && !ready_;
  rdata_prev_ = rdata;
  b_resp_ = (uint32_t)b_.bresp.get();
  r_resp_ = (uint32_t)b_.rresp.get();
  r_data_ = rdata;
}

void AxilDriver::commit() {
  if (paused_) return;
  // register traffic is the test's own polling, so it does not count as progress
  if (aw_fire_) aw_pending_ = false;
  if (w_fire_) w_pending_ = false;
  if (ar_fire_) ar_pending_ = false;
  if (active_ && op_.write && b_fire_ && resp_pending_) {
    results_[op_.handle].done = true;
    results_[op_.handle].resp = b_resp_;
    active_ = false;
    resp_pending_ = false;
  }
  if (active_ && !op_.write && r_fire_ && resp_pending_) {
    results_[op_.handle].done = true;
    results_[op_.handle].resp = r_resp_;
    results_[op_.handle].data = r_data_;
    active_ = false;
    resp_pending_ = false;
  }
}

}  // namespace chd
