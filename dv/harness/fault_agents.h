#ifndef CHD_FAULT_AGENTS_H
#define CHD_FAULT_AGENTS_H

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <utility>
#include <vector>

#include "axil.h"
#include "scene.h"
#include "sim.h"

namespace chd {

// pass descriptor as the back end of chd_fe takes it
struct FaultDescriptor {
  int buffer = 0;
  int number = 0;
  bool first = false;
  bool last = false;
  int prims = 0;
  uint32_t base = 0;
  uint32_t rt[10] = {0};
  uint64_t cycle = 0;
};

struct FaultHeldPass {
  FaultDescriptor desc;
  int index = 0;  // acceptance order since the last reset or fault clear
  bool read_rows = true;
  int requested = 0;
  int received = 0;
  std::vector<std::vector<uint32_t>> rows;
  bool checked = false;
  uint64_t release_at = 0;
};

// the back end of chd_fe: takes descriptors, reads the coarse rows of a pass,
// hands it to a checker and releases the buffer; on abort it drops what it
// holds and reports quiet once its coarse reads have returned
class FaultBackEnd : public Component {
 public:
  struct Binding {
    Sig pass_valid, pass_ready, pass_buffer, pass_number, pass_first, pass_last, pass_prims, pass_base,
        pass_rt;
    Sig release_valid, release_buffer;
    Sig req_valid, req_ready, req_buffer, req_row, rsp_valid, rsp_data;
    Sig fault_valid, fault_ready, fault_code, fault_pass, fault_prim, fault_addr;
    Sig abort, quiet, progress;
  };

  FaultBackEnd(Env& env, const Binding& b, int blocks, int row_words)
      : Component(env, "back end"), b_(b), blocks_(blocks), row_words_(row_words) {}

  double p_desc_ready = 0.6;
  double p_request = 0.9;
  double p_read_rows = 1.0;
  int release_delay_min = 1;
  int release_delay_max = 30;
  std::function<void(FaultHeldPass&)> on_pass;
  std::function<void(int buffer)> on_release;
  int accepted = 0;  // since the last clear_counts()
  int released = 0;
  int dropped = 0;
  uint64_t responses_unexpected = 0;

  // a back-end fault report, sent as a one-cycle pulse while the front end
  // has room for it
  struct Report {
    uint32_t code, pass, prim, addr;
  };
  void report_fault(const Report& r) { reports_.push_back(r); }
  size_t reports_pending() const { return reports_.size(); }

  bool idle() const { return held_.empty() && outstanding_.empty() && !req_present_; }
  void clear_counts() {
    accepted = 0;
    released = 0;
  }

  std::string outstanding() const override {
    if (held_.empty() && outstanding_.empty()) return "";
    if (held_.empty()) return strf("%zu coarse reads outstanding", outstanding_.size());
    const FaultHeldPass& h = held_.front();
    return strf("holding %zu passes (pass %d: %d/%d rows, %s)", held_.size(), h.desc.number, h.received,
                blocks_, h.checked ? "release pending" : "reading");
  }

  void reset() override {
    held_.clear();
    outstanding_.clear();
    reports_.clear();
    req_present_ = false;
    release_now_ = false;
    progress_ = false;
    fault_now_ = false;
    b_.pass_ready.set(0);
    b_.release_valid.set(0);
    b_.req_valid.set(0);
    b_.fault_valid.set(0);
    b_.quiet.set(1);
    b_.progress.set(0);
  }

  void check_in_reset() override {
    // be_coarse_req_ready faces the back end inside the block and is not
    // gated in reset
    if (b_.pass_valid.high()) env_.error("fe_pass_valid high in reset");
    if (b_.rsp_valid.high()) env_.error("fe_coarse_rsp_valid high in reset");
  }

  void drive() override {
    const bool abort = b_.abort.high();
    if (abort && !held_.empty()) {
      dropped += (int)held_.size();
      held_.clear();
    }
    desc_ready_ = held_.size() < 2 && !abort && env_.rng.chance(p_desc_ready);
    b_.pass_ready.set(desc_ready_);

    if (!req_present_ && outstanding_.size() < 4 && !abort && env_.rng.chance(p_request)) {
      for (auto& h : held_) {
        if (h.read_rows && h.requested < blocks_) {
          req_present_ = true;
          req_buffer_ = h.desc.buffer;
          req_row_ = h.requested;
          req_pass_ = h.index;
          break;
        }
      }
    }
    b_.req_valid.set(req_present_);
    b_.req_buffer.set((uint64_t)req_buffer_);
    b_.req_row.set((uint64_t)req_row_);

    release_now_ = false;
    if (!held_.empty() && held_.front().checked && env_.cycle >= held_.front().release_at) {
      release_now_ = true;
      b_.release_buffer.set((uint64_t)held_.front().desc.buffer);
    }
    b_.release_valid.set(release_now_);

    fault_now_ = !reports_.empty() && b_.fault_ready.high();
    b_.fault_valid.set(fault_now_);
    if (fault_now_) {
      b_.fault_code.set(reports_.front().code);
      b_.fault_pass.set(reports_.front().pass);
      b_.fault_prim.set(reports_.front().prim);
      b_.fault_addr.set(reports_.front().addr);
    }
    b_.quiet.set(idle() ? 1 : 0);
    b_.progress.set(progress_ ? 1 : 0);
    progress_ = false;
  }

  void sample() override {
    desc_fire_ = desc_ready_ && b_.pass_valid.high();
    if (desc_fire_) {
      d_ = FaultDescriptor();
      d_.buffer = (int)b_.pass_buffer.get();
      d_.number = (int)b_.pass_number.get();
      d_.first = b_.pass_first.high();
      d_.last = b_.pass_last.high();
      d_.prims = (int)b_.pass_prims.get();
      d_.base = (uint32_t)b_.pass_base.get();
      b_.pass_rt.get_words(d_.rt, 10);
      d_.cycle = env_.cycle;
    }
    req_fire_ = req_present_ && b_.req_ready.high();
    rsp_fire_ = b_.rsp_valid.high();
    if (rsp_fire_) {
      rsp_data_.assign(row_words_, 0);
      b_.rsp_data.get_words(rsp_data_.data(), row_words_);
    }
  }

  void commit() override {
    if (fault_now_) reports_.pop_front();
    if (desc_fire_) {
      FaultHeldPass h;
      h.desc = d_;
      h.index = accepted++;
      h.read_rows = env_.rng.chance(p_read_rows);
      h.rows.assign(blocks_, {});
      held_.push_back(h);
      progress_ = true;
      env_.progress();
      if (!h.read_rows) finish_reading(held_.back());
    }
    if (req_fire_) {
      outstanding_.push_back({req_pass_, req_row_});
      for (auto& h : held_) {
        if (h.index == req_pass_) ++h.requested;
      }
      req_present_ = false;
      progress_ = true;
      env_.progress();
    }
    if (rsp_fire_) {
      if (outstanding_.empty()) {
        ++responses_unexpected;
        env_.error("coarse response with no request outstanding");
      } else {
        const auto r = outstanding_.front();
        outstanding_.pop_front();
        for (auto& h : held_) {
          if (h.index != r.first) continue;
          h.rows[r.second] = rsp_data_;
          if (++h.received == blocks_) finish_reading(h);
        }
      }
      progress_ = true;
      env_.progress();
    }
    if (release_now_) {
      if (on_release) on_release(held_.front().desc.buffer);
      held_.pop_front();
      ++released;
      progress_ = true;
      env_.progress();
    }
  }

 private:
  void finish_reading(FaultHeldPass& h) {
    if (h.checked) return;
    if (on_pass) on_pass(h);
    h.checked = true;
    h.release_at = env_.cycle + (uint64_t)env_.rng.range(release_delay_min, release_delay_max);
  }

  Binding b_;
  int blocks_;
  int row_words_;
  std::deque<FaultHeldPass> held_;
  std::deque<std::pair<int, int>> outstanding_;
  std::deque<Report> reports_;
  bool desc_ready_ = false, desc_fire_ = false, req_fire_ = false, rsp_fire_ = false;
  bool req_present_ = false;
  int req_buffer_ = 0, req_row_ = 0, req_pass_ = 0;
  bool release_now_ = false;
  bool fault_now_ = false;
  bool progress_ = false;
  FaultDescriptor d_;
  std::vector<uint32_t> rsp_data_;
};

// times the fault and the end of the abort: the rising edges of irq and of
// fe_abort (when the bench sees it), and FAULT_STATUS polled through the
// register slave while armed, which bounds the cycle the first record was
// logged
class FaultProbe : public Component {
 public:
  FaultProbe(Env& env, AxilDriver& regs, Sig irq, Sig abort)
      : Component(env, "fault probe"), regs_(regs), irq_(irq), abort_(abort) {}

  bool polling = false;
  uint64_t irq_rise = 0;
  uint64_t abort_rise = 0;
  uint64_t logged_by = 0;      // completion of the first read that saw a record
  uint64_t clear_before = 0;   // issue of the last read that saw none before it
  int polls = 0;

  void arm() {
    irq_rise = abort_rise = logged_by = 0;
    clear_before = env_.cycle;
    handle_ = 0;
    polling = true;
  }
  void disarm() {
    polling = false;
    handle_ = 0;
  }

  void reset() override {
    irq_prev_ = false;
    abort_prev_ = false;
    handle_ = 0;
  }

  void commit() override {
    const bool irq = irq_.high();
    if (irq && !irq_prev_ && !irq_rise) irq_rise = env_.cycle;
    irq_prev_ = irq;
    if (abort_.bound()) {
      const bool a = abort_.high();
      if (a && !abort_prev_ && !abort_rise) abort_rise = env_.cycle;
      abort_prev_ = a;
    }
    if (!polling) return;
    if (handle_ && regs_.done(handle_)) {
      if (regs_.data(handle_) & 0xf) {
        if (!logged_by) logged_by = env_.cycle;
      } else if (!logged_by) {
        clear_before = issued_;
      }
      handle_ = 0;
    }
    if (!handle_ && !logged_by && regs_.idle()) {
      handle_ = regs_.read(0x060);
      issued_ = env_.cycle;
      ++polls;
    }
  }

 private:
  AxilDriver& regs_;
  Sig irq_;
  Sig abort_;
  bool irq_prev_ = false, abort_prev_ = false;
  int handle_ = 0;
  uint64_t issued_ = 0;
};

}  // namespace chd

#endif
