#ifndef CHD_AXIL_H
#define CHD_AXIL_H

#include <cstdint>
#include <deque>
#include <map>
#include <string>

#include "sim.h"

namespace chd {

struct AxilBinding {
  Sig awvalid, awready, awaddr, wvalid, wready, wdata, wstrb, bvalid, bready, bresp;
  Sig arvalid, arready, araddr, rvalid, rready, rdata, rresp;
};

#define CHD_BIND_AXIL(b, top, pfx)              \
  do {                                          \
    (b).awvalid = chd::Sig((top)->pfx##awvalid); \
    (b).awready = chd::Sig((top)->pfx##awready); \
    (b).awaddr = chd::Sig((top)->pfx##awaddr);   \
    (b).wvalid = chd::Sig((top)->pfx##wvalid);   \
    (b).wready = chd::Sig((top)->pfx##wready);   \
    (b).wdata = chd::Sig((top)->pfx##wdata);     \
    (b).wstrb = chd::Sig((top)->pfx##wstrb);     \
    (b).bvalid = chd::Sig((top)->pfx##bvalid);   \
    (b).bready = chd::Sig((top)->pfx##bready);   \
    (b).bresp = chd::Sig((top)->pfx##bresp);     \
    (b).arvalid = chd::Sig((top)->pfx##arvalid); \
    (b).arready = chd::Sig((top)->pfx##arready); \
    (b).araddr = chd::Sig((top)->pfx##araddr);   \
    (b).rvalid = chd::Sig((top)->pfx##rvalid);   \
    (b).rready = chd::Sig((top)->pfx##rready);   \
    (b).rdata = chd::Sig((top)->pfx##rdata);     \
    (b).rresp = chd::Sig((top)->pfx##rresp);     \
  } while (0)

// AXI4-Lite master, one access at a time in submission order
class AxilDriver : public Component {
 public:
  AxilDriver(Env& env, const std::string& name, const AxilBinding& bind);

  double p_valid = 1.0;  // chance of starting a queued access in a cycle
  double p_ready = 1.0;  // bready and rready
  bool split_aw_w = true;  // present address and data in different cycles at random

  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xf);
  int read(uint32_t addr);
  bool done(int handle) const;
  uint32_t data(int handle) const;
  uint32_t resp(int handle) const;
  bool idle() const { return queue_.empty() && !active_; }

  // blocking helpers that run the simulation
  uint32_t read_now(uint32_t addr, uint32_t* resp_out = nullptr);
  uint32_t write_now(uint32_t addr, uint32_t data, uint32_t strb = 0xf);

  // a queued access whose valid is raised while rst_n is still low, so that
  // it is presented on the first edge after reset
  void present_during_reset(bool on) { early_ = on; }

  // while paused the driver leaves every line to the test, which drives the
  // bus itself; nothing may be queued or under way when it pauses
  void pause(bool on) {
    paused_ = on;
    bvalid_prev_ = rvalid_prev_ = false;
  }

  void drive() override;
  void sample() override;
  void commit() override;
  void reset() override;
  void check_in_reset() override;
  std::string outstanding() const override;

 private:
  struct Op {
    int handle;
    bool write;
    uint32_t addr, data, strb;
  };
  struct Result {
    bool done = false;
    uint32_t data = 0;
    uint32_t resp = 0;
  };
  void present(const Op& op);

  AxilBinding b_;
  std::deque<Op> queue_;
  std::map<int, Result> results_;
  int next_handle_ = 1;
  bool active_ = false;
  Op op_{};
  bool aw_pending_ = false, w_pending_ = false, ar_pending_ = false, resp_pending_ = false;
  bool aw_fire_ = false, w_fire_ = false, ar_fire_ = false, b_fire_ = false, r_fire_ = false;
  bool ready_ = false;
  bool early_ = false;
  bool paused_ = false;
  int aw_delay_ = 0, w_delay_ = 0;
  uint32_t r_data_ = 0, r_resp_ = 0, b_resp_ = 0;
  uint64_t started_ = 0;
  // slave-side rules: response held until taken
  bool bvalid_prev_ = false, rvalid_prev_ = false;
  uint32_t rdata_prev_ = 0;
};

}  // namespace chd

#endif
