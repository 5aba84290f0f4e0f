#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vchd_fe.h"
#include "axi_mem.h"
#include "axil.h"
#include "chd_model.h"
#include "fp_vectors.h"
#include "ring_feed.h"
#include "scene.h"
#include "sim.h"
#include "verilated.h"
#include "vstream.h"

using namespace chd;
namespace md = chd::model;

namespace {

const uint32_t kRingBase = 0x00100000;
const uint32_t kPassBase0 = 0x01000000;
const uint32_t kPassBase1 = 0x02000000;
const uint32_t kBinWinBase = 0x01000000;
const uint32_t kBinWinLimit = 0x03000000;

// pass descriptor as the back end takes it
struct Descriptor {
  int buffer = 0;
  int number = 0;
  bool first = false;
  bool last = false;
  int prims = 0;
  uint32_t base = 0;
  uint32_t rt[10] = {0};
  uint64_t cycle = 0;
};

struct HeldPass {
  Descriptor desc;
  int index = 0;  // order of acceptance
  int requested = 0;
  int received = 0;
  std::vector<std::vector<uint32_t>> rows;
  bool checked = false;
  uint64_t release_at = 0;
};

// the back end as the front end sees it: takes pass descriptors, reads every
// coarse row of the pass, hands the pass to a checker and releases the buffer
class BackEndStub : public Component {
 public:
  struct Binding {
    Sig pass_valid, pass_ready, pass_buffer, pass_number, pass_first, pass_last, pass_prims, pass_base,
        pass_rt;
    Sig release_valid, release_buffer;
    Sig req_valid, req_ready, req_buffer, req_row, rsp_valid, rsp_data;
    Sig fault_valid, fault_code, fault_pass, fault_prim, fault_addr;
    Sig abort, quiet, progress, irq;
  };

  BackEndStub(Env& env, const Binding& b, int blocks, int row_words)
      : Component(env, "back end"), b_(b), blocks_(blocks), row_words_(row_words) {}

  double p_desc_ready = 0.5;
  double p_request = 0.8;
  int release_delay_min = 1;
  int release_delay_max = 40;
  int max_held = 1;
  std::function<void(HeldPass&)> on_pass;
  int accepted = 0;
  int released = 0;
  int dropped = 0;
  uint64_t last_desc_cycle = 0;

  bool idle() const { return held_.empty() && outstanding_.empty() && !req_present_; }

  std::string outstanding() const override {
    if (held_.empty()) return "";
    const HeldPass& h = held_.front();
    return strf("holding %zu passes (pass %d: %d/%d rows read, %s)", held_.size(), h.desc.number,
                h.received, blocks_, h.checked ? "checked, release pending" : "reading");
  }

  void reset() override {
    held_.clear();
    outstanding_.clear();
    req_present_ = false;
    release_now_ = false;
    progress_ = false;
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
    if (b_.irq.high()) env_.error("irq high in reset");
  }

  void drive() override {
    if (b_.abort.high() && !held_.empty()) {
      // the front end frees both buffers; passes held here are dropped unreleased
      dropped += (int)held_.size();
      held_.clear();
    }
    desc_ready_ = (int)held_.size() < max_held && !b_.abort.high() && env_.rng.chance(p_desc_ready);
    b_.pass_ready.set(desc_ready_);

    // coarse row requests, in pass order, at most four outstanding
    if (!req_present_ && outstanding_.size() < 4 && !b_.abort.high() && env_.rng.chance(p_request)) {
      for (auto& h : held_) {
        if (h.requested < blocks_) {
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
    b_.quiet.set(idle() ? 1 : 0);
    b_.progress.set(progress_ ? 1 : 0);
    progress_ = false;
  }

  void sample() override {
    desc_fire_ = desc_ready_ && b_.pass_valid.high();
    if (desc_fire_) {
      d_ = Descriptor();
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
    if (desc_fire_) {
      HeldPass h;
      h.desc = d_;
      h.index = accepted++;
      h.rows.assign(blocks_, {});
      held_.push_back(h);
      last_desc_cycle = env_.cycle;
      progress_ = true;
      env_.progress();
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
        env_.error("coarse response with no request outstanding");
      } else {
        const auto r = outstanding_.front();
        outstanding_.pop_front();
        for (auto& h : held_) {
          if (h.index != r.first) continue;
          h.rows[r.second] = rsp_data_;
          ++h.received;
          if (h.received == blocks_ && !h.checked) {
            if (on_pass) on_pass(h);
            h.checked = true;
            h.release_at = env_.cycle + (uint64_t)env_.rng.range(release_delay_min, release_delay_max);
          }
        }
      }
      progress_ = true;
      env_.progress();
    }
    if (release_now_) {
      held_.pop_front();
      ++released;
      progress_ = true;
      env_.progress();
    }
  }

 private:
  Binding b_;
  int blocks_;
  int row_words_;
  std::deque<HeldPass> held_;
  std::deque<std::pair<int, int>> outstanding_;
  bool desc_ready_ = false, desc_fire_ = false, req_fire_ = false, rsp_fire_ = false;
  bool req_present_ = false;
  int req_buffer_ = 0, req_row_ = 0, req_pass_ = 0;
  bool release_now_ = false;
  bool progress_ = false;
  Descriptor d_;
  std::vector<uint32_t> rsp_data_;
};

std::string hex256(const md::Bits256& v) {
  return strf("%016llx_%016llx_%016llx_%016llx", (unsigned long long)v[3], (unsigned long long)v[2],
              (unsigned long long)v[1], (unsigned long long)v[0]);
}

md::Bits256 read256(const Memory& mem, uint64_t addr) {
  md::Bits256 v{};
  for (int i = 0; i < 4; ++i) v[i] = mem.read64(addr + 8 * i);
  return v;
}

class FeBench {
 public:
  FeBench(int argc, char** argv) : env(argc, argv) {
    build.tile_size = (int)env.args.num("tile_size", 32);
    build.pass_prims = (int)env.args.num("pass_prims", 2048);
    build.samples = (int)env.args.num("samples", 4);
    build.quads_per_clock = (int)env.args.num("quads_per_clock", 2);

    context = new VerilatedContext;
    context->commandArgs(argc, argv);
    top = new Vchd_fe(context, "top");
    env.clk = Sig(top->clk);
    env.rst_n = Sig(top->rst_n);
    env.eval = [this] { top->eval(); };

    AxiBinding ab;
    CHD_BIND_AXI(ab, top, m_fe_);
    axi = new AxiSlave(env, "fe master", mem, ab);
    AxilBinding lb;
    CHD_BIND_AXIL(lb, top, s_axil_);
    regs = new AxilDriver(env, "registers", lb);
    StreamBinding sb;
    CHD_BIND_STREAM(sb, top, vs_);
    stream = new StreamDriver(env, "vertex stream", sb);

    BackEndStub::Binding bb;
    bb.pass_valid = Sig(top->fe_pass_valid);
    bb.pass_ready = Sig(top->fe_pass_ready);
    bb.pass_buffer = Sig(top->fe_pass_buffer);
    bb.pass_number = Sig(top->fe_pass_number);
    bb.pass_first = Sig(top->fe_pass_first);
    bb.pass_last = Sig(top->fe_pass_last);
    bb.pass_prims = Sig(top->fe_pass_prims);
    bb.pass_base = Sig(top->fe_pass_base);
    bb.pass_rt = Sig(top->fe_pass_rt);
    bb.release_valid = Sig(top->be_release_valid);
    bb.release_buffer = Sig(top->be_release_buffer);
    bb.req_valid = Sig(top->be_coarse_req_valid);
    bb.req_ready = Sig(top->be_coarse_req_ready);
    bb.req_buffer = Sig(top->be_coarse_req_buffer);
    bb.req_row = Sig(top->be_coarse_req_row);
    bb.rsp_valid = Sig(top->fe_coarse_rsp_valid);
    bb.rsp_data = Sig(top->fe_coarse_rsp_data);
    bb.fault_valid = Sig(top->be_fault_valid);
    bb.fault_code = Sig(top->be_fault_code);
    bb.fault_pass = Sig(top->be_fault_pass);
    bb.fault_prim = Sig(top->be_fault_prim);
    bb.fault_addr = Sig(top->be_fault_addr);
    bb.abort = Sig(top->fe_abort);
    bb.quiet = Sig(top->be_quiet);
    bb.progress = Sig(top->be_progress);
    bb.irq = Sig(top->irq);
    row_words = (8 * build.groups() + 31) / 32;
    be = new BackEndStub(env, bb, build.blocks(), row_words);
    be->on_pass = [this](HeldPass& h) { check_pass(h); };

    axi->cfg.read_latency = (int)env.args.num("latency", 100);
    axi->cfg.write_latency = (int)env.args.num("latency", 100);
    const double p = env.args.real("ready", 0.7);
    axi->randomize(p, p);
    axi->cfg.interleave = env.args.has("interleave");
    axi->on_write = [this](const AxiWriteEvent& ev) { watch_write(ev); };
    const uint32_t region = build.region_bytes();
    axi->allow_writes(kPassBase0, kPassBase0 + build.fine_offset(), "records of buffer 0", 32);
    axi->allow_writes(kPassBase0 + build.fine_offset(), kPassBase0 + region, "fine segments of buffer 0", 8);
    axi->allow_writes(kPassBase1, kPassBase1 + build.fine_offset(), "records of buffer 1", 32);
    axi->allow_writes(kPassBase1 + build.fine_offset(), kPassBase1 + region, "fine segments of buffer 1", 8);
    stream->p_valid = env.args.real("stream", 0.8);
    regs->p_valid = 0.7;
    regs->p_ready = 0.8;
    env.watchdog_cycles = 100000;
    target.width = 2048;
    target.height = 2048;
    dry = env.args.has("dry");
    new_model();
  }

  ~FeBench() {
    top->final();
    delete top;
    delete context;
  }

  void new_model() {
    model.reset(new md::Model(build));
    mregs = md::Registers();
    mregs.ring_base = kRingBase;
    mregs.ring_size = ring_size;
    mregs.pass_base[0] = kPassBase0;
    mregs.pass_base[1] = kPassBase1;
    mregs.bin_win_base = kBinWinBase;
    mregs.bin_win_limit = kBinWinLimit;
    mregs.rt_win_base = 0;
    mregs.rt_win_limit = 0xffffffc0u;
    mregs.context = context_value;
    model->set_registers(mregs);
    pass_base_index = 0;
    ring_fed = 0;
  }

  // model only: the passes the scene makes
  void summarize() {
    const md::Counters& c = model->counters();
    env.info(strf("model: %zu passes, prims %u nan %u culled %u clipped %u zero-area %u face %u off-target %u",
                  model->passes().size(), c.prims, c.nan, c.culled, c.clipped, c.zero_area, c.face, c.off_target));
    for (const auto& p : model->passes()) {
      uint64_t marks = 0;
      for (uint64_t w : p.fine) marks += (uint64_t)__builtin_popcountll(w);
      env.info(strf("  pass %d buffer %d first %d last %d flushed %d prims %zu states %zu tile marks %llu",
                    p.number, p.buffer, (int)p.first, (int)p.last, (int)p.flushed, p.prims.size(),
                    p.state_records.size(), (unsigned long long)marks));
    }
    if (!model->faults().empty())
      env.info(strf("  model fault code %d addr 0x%x", model->faults()[0].code, model->faults()[0].addr));
  }

  // registers ahead of the first submission
  void program() {
    if (dry) return;
    regs->write(reg::kRingBase, kRingBase);
    regs->write(reg::kRingSize, ring_size);
    regs->write(reg::kRingHead, ring_head);
    regs->write(reg::kRingTail, ring_head);
    regs->write(reg::kPassBase0, kPassBase0);
    regs->write(reg::kPassBase1, kPassBase1);
    regs->write(reg::kBinWinBase, kBinWinBase);
    regs->write(reg::kBinWinLimit, kBinWinLimit);
    regs->write(reg::kRtWinBase, 0);
    regs->write(reg::kRtWinLimit, 0xffffffc0u);
    regs->write(reg::kContext, context_value);
    regs->write(reg::kWatchdog, 0);
    regs->write(reg::kIrqEnable, irq_enable);
    const int last = regs->write(reg::kControl, 1);
    env.run_until([&] { return regs->done(last); }, 50000, "register setup");
    ring_tail = ring_head;
  }

  // hands the scene to the model and to the block; packets are written into
  // the ring as space allows
  void submit(const Scene& scene, size_t skip_beats = 0) {
    model->run(scene.dwords, ring_tail, scene.beats);
    if (dry) return;
    feed_scene(env, *stream, *regs, mem, scene, kRingBase, ring_size, ring_tail, 200, skip_beats);
  }

  // runs until every pass the model expects has been released and the block is idle
  bool wait_done(uint64_t max_cycles) {
    const size_t expected = model->passes().size();
    if (dry) {
      summarize();
      env.stop();
      return false;
    }
    bool ok = env.run_until(
        [&] { return be->released >= (int)expected && stream->pending() == 0 && be->idle(); }, max_cycles,
        strf("%zu passes (%d released)", expected, be->released));
    if (!ok) return false;
    uint32_t status = 0;
    ok = env.run_until(
        [&] {
          status = regs->read_now(reg::kStatus);
          return (status & reg::kStatusIdle) != 0;
        },
        20000, "status idle");
    env.ticks(50);
    if (be->accepted != (int)expected)
      env.error(strf("%d passes handed over, model expects %zu", be->accepted, expected));
    return ok;
  }

  void check_counters() {
    const md::Counters& c = model->counters();
    struct Item {
      uint32_t reg;
      uint32_t want;
      const char* name;
    } items[] = {{reg::kCntPrims, c.prims, "CNT_PRIMS"},       {reg::kCntNan, c.nan, "CNT_NAN"},
                 {reg::kCntCulled, c.culled, "CNT_CULLED"},    {reg::kCntClipped, c.clipped, "CNT_CLIPPED"},
                 {reg::kCntZeroArea, c.zero_area, "CNT_ZERO_AREA"}, {reg::kCntFace, c.face, "CNT_FACE"},
                 {reg::kCntOffTarget, c.off_target, "CNT_OFF_TARGET"},
                 {reg::kCntPasses, c.passes, "CNT_PASSES"}};
    for (const auto& it : items) {
      const uint32_t got = regs->read_now(it.reg);
      if (got != it.want + counter_base[(it.reg - reg::kCntPrims) / 4])
        env.error(strf("%s: expected %u, seen %u", it.name, it.want + counter_base[(it.reg - reg::kCntPrims) / 4],
                       got));
    }
    const uint32_t frames = regs->read_now(reg::kFrameCount) - frame_base;
    if (frames != (uint32_t)frames_expected)
      env.error(strf("FRAME_COUNT: expected %d, seen %u", frames_expected, frames));
    const uint32_t fault_status = regs->read_now(reg::kFaultStatus);
    if (fault_status != 0) env.error(strf("FAULT_STATUS 0x%x after a run without faults", fault_status));
    const uint32_t irq_status = regs->read_now(reg::kIrqStatus);
    const uint32_t want_irq = (frames_expected ? reg::kIrqFrameDone : 0) | reg::kIrqRingEmpty;
    if ((irq_status & 7u) != want_irq)
      env.error(strf("IRQ_STATUS: expected 0x%x, seen 0x%x", want_irq, irq_status));
    env.ticks(2);
    if (!top->irq) env.error("irq low with IRQ_STATUS and IRQ_ENABLE set");
    if (top->fe_rt_win_base != 0 || top->fe_rt_win_limit != 0xffffffc0u)
      env.error(strf("fe_rt_win_base/limit 0x%08x/0x%08x, registers hold 0x00000000/0xffffffc0",
                     (uint32_t)top->fe_rt_win_base, (uint32_t)top->fe_rt_win_limit));
    const uint32_t status = regs->read_now(reg::kStatus);
    if ((status & 0x1fu) != reg::kStatusIdle) env.error(strf("STATUS 0x%x at the end, expected idle only", status));
  }

  // tile of block b, position k
  void tile_of(int block, int k, int* tx, int* ty) const {
    *tx = (block % build.blocks_x()) * 4 + (k % 4);
    *ty = (block / build.blocks_x()) * 2 + (k / 4);
  }

  int binning_pass_for(int buffer) const {
    const auto& passes = model->passes();
    for (size_t i = (size_t)be->accepted + pass_base_index; i < passes.size(); ++i) {
      if (passes[i].buffer == buffer) return (int)i;
    }
    return -1;
  }

  // every write the front end makes, checked against the model as it lands
  void watch_write(const AxiWriteEvent& ev) {
    if (ev.resp != 0) return;
    int buffer = -1;
    uint64_t offset = 0;
    if (ev.addr >= kPassBase0 && ev.addr < kPassBase0 + build.region_bytes()) {
      buffer = 0;
      offset = ev.addr - kPassBase0;
    } else if (ev.addr >= kPassBase1 && ev.addr < kPassBase1 + build.region_bytes()) {
      buffer = 1;
      offset = ev.addr - kPassBase1;
    } else {
      return;  // the window monitor reports it
    }
    const int index = binning_pass_for(buffer);
    if (index < 0) {
      if (write_reports++ < 10)
        env.error(strf("write of 0x%llx in buffer %d while the model has no pass binning into it",
                       (unsigned long long)ev.addr, buffer));
      return;
    }
    const md::Pass& pass = model->passes()[index];
    md::Bits256 data{};
    for (int i = 0; i < 4; ++i) data[i] = (uint64_t)ev.data[2 * i] | ((uint64_t)ev.data[2 * i + 1] << 32);
    if (offset < build.state_offset()) {
      const int id = (int)(offset / 64);
      const int beat = (int)((offset / 32) % 2);
      if (id >= (int)pass.prims.size()) {
        if (write_reports++ < 10)
          env.error(strf("pass %d: record write for id %d, the pass has %zu primitives", pass.number, id,
                         pass.prims.size()));
        return;
      }
      const md::PrimRecord& rec = pass.prims[id];
      const md::Bits256 want = beat == 0 ? rec.beat0() : rec.beat1();
      if (data != want && write_reports++ < 10)
        env.error(strf("pass %d id %d record beat %d written as %s, expected %s", pass.number, id, beat,
                       hex256(data).c_str(), hex256(want).c_str()));
      return;
    }
    if (offset < build.fine_offset()) {
      const int i = (int)((offset - build.state_offset()) / 32);
      if (i >= (int)pass.state_records.size()) {
        if (write_reports++ < 10)
          env.error(strf("pass %d: state record %d written, the pass has %zu", pass.number, i,
                         pass.state_records.size()));
        return;
      }
      if (data != pass.state_records[i] && write_reports++ < 10)
        env.error(strf("pass %d state record %d written as %s, expected %s", pass.number, i, hex256(data).c_str(),
                       hex256(pass.state_records[i]).c_str()));
      return;
    }
    const uint64_t fine = offset - build.fine_offset();
    const int segment = (int)(fine / 64);
    const int g = segment / build.blocks();
    const int block = segment % build.blocks();
    const int first_word = (int)((fine % 64) / 8);
    for (int w = 0; w < 4; ++w) {
      const uint32_t strobes = (ev.strb >> (8 * w)) & 0xffu;
      if (!strobes) continue;
      const int k = first_word + w;
      int tx, ty;
      tile_of(block, k, &tx, &ty);
      const uint64_t value = data[w];
      if (value == 0 && write_reports++ < 10)
        env.error(strf("pass %d: zero fine word written for tile %d,%d group %d", pass.number, tx, ty, g));
      const uint64_t want = pass.fine_word(build, tx, ty, g);
      if ((value & ~want) != 0 && write_reports++ < 10)
        env.error(strf("pass %d tile %d,%d group %d: fine word written as %016llx, holds bits outside the "
                       "pass's %016llx",
                       pass.number, tx, ty, g, (unsigned long long)value, (unsigned long long)want));
    }
  }

  // coarse rows and memory of one pass against the model
  void check_pass(HeldPass& h) {
    const size_t index = (size_t)h.index + pass_base_index;
    const auto& passes = model->passes();
    int reported = 0;
    auto report = [&](const std::string& s) {
      if (reported++ < 12) env.error(s);
    };
    if (index >= passes.size()) {
      report(strf("pass descriptor %d (number %d, %d primitives) beyond the model's %zu passes", h.index,
                  h.desc.number, h.desc.prims, passes.size()));
      return;
    }
    const md::Pass& pass = passes[index];
    ++passes_checked;
    const Descriptor& d = h.desc;
    if (number_free && h.index == 0) number_offset = (d.number - pass.number) & 0xff;
    if (d.number != ((pass.number + number_offset) & 0xff) || d.buffer != pass.buffer || d.first != pass.first || d.last != pass.last ||
        d.prims != (int)pass.prims.size() || d.base != pass.base) {
      report(strf("pass %zu descriptor: seen number %d buffer %d first %d last %d prims %d base 0x%08x; "
                  "expected %d %d %d %d %zu 0x%08x",
                  index, d.number, d.buffer, (int)d.first, (int)d.last, d.prims, d.base, pass.number,
                  pass.buffer, (int)pass.first, (int)pass.last, pass.prims.size(), pass.base));
    }
    for (int i = 0; i < 10; ++i) {
      if (d.rt[i] != pass.rt.words[i])
        report(strf("pass %d descriptor rt word %d: seen 0x%08x, expected 0x%08x", pass.number, 12 + i, d.rt[i],
                    pass.rt.words[i]));
    }
    if (!pass.flushed) report(strf("pass %d handed over while the model has it open", pass.number));

    // coarse rows
    const int groups = build.groups();
    std::vector<uint32_t> coarse((size_t)build.blocks() * 8, 0);
    for (int row = 0; row < build.blocks(); ++row) {
      const std::vector<uint32_t>& got = h.rows[row];
      const std::vector<uint64_t> want = pass.coarse_row(build, row);
      for (int k = 0; k < 8; ++k) {
        uint32_t seen = 0, expect = 0;
        for (int g = 0; g < groups; ++g) {
          const int bit = k * groups + g;
          if ((got[bit / 32] >> (bit % 32)) & 1u) seen |= 1u << g;
          if ((want[bit / 64] >> (bit % 64)) & 1u) expect |= 1u << g;
        }
        coarse[(size_t)row * 8 + k] = seen;
        if (seen != expect) {
          int tx, ty;
          tile_of(row, k, &tx, &ty);
          report(strf("pass %d tile %d,%d (row %d): coarse word seen 0x%08x, expected 0x%08x", pass.number, tx, ty,
                      row, seen, expect));
        }
      }
    }

    // records and state records
    const int ids = std::min((int)pass.prims.size(), d.prims);
    for (int id = 0; id < ids; ++id) {
      const md::Bits256 b0 = read256(mem, pass.record_address(id));
      const md::Bits256 b1 = read256(mem, pass.record_address(id) + 32);
      if (b0 != pass.prims[id].beat0())
        report(strf("pass %d id %d record beat 0: seen %s, expected %s", pass.number, id, hex256(b0).c_str(),
                    hex256(pass.prims[id].beat0()).c_str()));
      if (b1 != pass.prims[id].beat1())
        report(strf("pass %d id %d record beat 1: seen %s, expected %s", pass.number, id, hex256(b1).c_str(),
                    hex256(pass.prims[id].beat1()).c_str()));
    }
    for (size_t i = 0; i < pass.state_records.size(); ++i) {
      const md::Bits256 s = read256(mem, pass.state_address(build, (int)i));
      if (s != pass.state_records[i])
        report(strf("pass %d state record %zu: seen %s, expected %s", pass.number, i, hex256(s).c_str(),
                    hex256(pass.state_records[i]).c_str()));
    }

    // fine words where the block's coarse bit is set, and the block's own
    // masks checked for conservative binning
    md::Pass seen = pass;
    const int tiles = build.tiles_per_axis();
    std::fill(seen.fine.begin(), seen.fine.end(), 0);
    for (int row = 0; row < build.blocks(); ++row) {
      for (int k = 0; k < 8; ++k) {
        const uint32_t cw = coarse[(size_t)row * 8 + k];
        if (!cw) continue;
        int tx, ty;
        tile_of(row, k, &tx, &ty);
        for (int g = 0; g < groups; ++g) {
          if (!((cw >> g) & 1u)) continue;
          const uint64_t got = mem.read64(pass.fine_address(build, g, row) + 8u * (uint32_t)k);
          seen.fine[((size_t)ty * tiles + tx) * groups + g] = got;
          if (got == 0) report(strf("pass %d tile %d,%d group %d: coarse bit set, fine word zero", pass.number, tx,
                                    ty, g));
          const uint64_t want = pass.fine_word(build, tx, ty, g);
          if (got != want)
            report(strf("pass %d tile %d,%d group %d: fine word seen %016llx, expected %016llx", pass.number, tx, ty,
                        g, (unsigned long long)got, (unsigned long long)want));
        }
      }
    }
    const std::string conservative = md::check_conservative(*model, seen);
    if (!conservative.empty()) report(strf("pass %d binning not conservative: %s", pass.number, conservative.c_str()));
    if (reported > 12) env.info(strf("pass %d: %d further mismatches not printed", pass.number, reported - 12));
    size_t fine_words = 0;
    for (uint32_t cw : coarse) fine_words += (size_t)__builtin_popcount(cw);
    env.info(strf("pass %d (buffer %d, %d primitives): %d rows, %zu fine words, %d records and %zu state records "
                  "compared",
                  pass.number, pass.buffer, d.prims, build.blocks(), fine_words, ids, pass.state_records.size()));
  }

  void finish_checks() {
    if (passes_checked != (int)model->passes().size() - pass_base_index)
      env.error(strf("%d passes checked, the model has %zu", passes_checked,
                     model->passes().size() - (size_t)pass_base_index));
    for (const auto& p : model->passes())
      if (!p.flushed) env.error(strf("model pass %d never flushed (scene ends without END_FRAME)", p.number));
  }

  Env env;
  VerilatedContext* context = nullptr;
  Vchd_fe* top = nullptr;
  Memory mem;
  AxiSlave* axi = nullptr;
  AxilDriver* regs = nullptr;
  StreamDriver* stream = nullptr;
  BackEndStub* be = nullptr;
  md::Build build;
  md::Registers mregs;
  std::unique_ptr<md::Model> model;
  TargetSetup target;
  int row_words = 8;
  uint32_t ring_size = 0x10000;
  uint32_t ring_head = 0;
  uint32_t ring_tail = 0;
  uint32_t context_value = 0x5eed;
  size_t ring_fed = 0;
  int pass_base_index = 0;
  int passes_checked = 0;
  int frames_expected = 0;
  int write_reports = 0;
  uint32_t counter_base[8] = {0};
  uint32_t frame_base = 0;
  bool dry = false;
  bool number_free = false;
  int number_offset = 0;
  uint32_t irq_enable = 7;
};

// scene pieces

void full_state(Scene& s, const TargetSetup& t) { s.set_state(0, t.words()); }

std::vector<md::Beat> strip_of(Rng& rng, int width, int height, int count, double size) {
  std::vector<md::Beat> v;
  double x = rng.uniform(0, width), y = rng.uniform(0, height);
  double dx = rng.uniform(-1, 1), dy = rng.uniform(-1, 1);
  for (int i = 0; i < count + 2; ++i) {
    const double side = (i & 1) ? 1.0 : -1.0;
    const double px = x + side * size * -dy, py = y + side * size * dx;
    v.push_back(clip_vertex(px, py, rng.uniform(0.1, 0.9), rng.uniform(0.6, 2.5), width, height));
    x += dx * size * 0.7;
    y += dy * size * 0.7;
    if (x < -50 || x > width + 50) dx = -dx;
    if (y < -50 || y > height + 50) dy = -dy;
  }
  return v;
}

std::vector<md::Beat> fan_of(Rng& rng, int width, int height, int count, double size) {
  std::vector<md::Beat> v;
  const double cx = rng.uniform(0, width), cy = rng.uniform(0, height);
  v.push_back(clip_vertex(cx, cy, 0.5, 1.0, width, height));
  for (int i = 0; i < count + 1; ++i) {
    const double a = 6.2831853 * i / (count + 1) * rng.uniform(0.9, 1.0);
    const double r = size * rng.uniform(0.5, 1.0);
    v.push_back(clip_vertex(cx + r * std::cos(a), cy + r * std::sin(a), rng.uniform(0.1, 0.9), rng.uniform(0.6, 2.5),
                            width, height));
  }
  return v;
}

// a draw of random topology with about n triangles and some restarts
void random_draw(Scene& s, Rng& rng, const TargetSetup& t, int n) {
  const int topology = (int)rng.range(0, 2);
  std::vector<md::Beat> beats;
  if (topology == kTriList) {
    for (int i = 0; i < n; ++i) {
      md::Beat tri[3];
      random_triangle(rng, t.width, t.height, 300.0, tri);
      if (rng.chance(0.01)) tri[1] = tri[0];  // zero area
      beats.insert(beats.end(), tri, tri + 3);
      if (rng.chance(0.03)) beats.push_back(restart_beat());
    }
    if (rng.chance(0.3)) beats.push_back(beats.front());  // leftover vertex
  } else {
    int left = n;
    while (left > 0) {
      const int run = (int)std::min<int64_t>(left, rng.range(1, 60));
      auto part = topology == kTriStrip ? strip_of(rng, t.width, t.height, run, rng.uniform(4, 60))
                                        : fan_of(rng, t.width, t.height, run, rng.uniform(4, 200));
      beats.insert(beats.end(), part.begin(), part.end());
      left -= run;
      if (left > 0) beats.push_back(restart_beat());
    }
  }
  s.draw(topology, beats);
}

void run_scene(FeBench& b, Scene& s, uint64_t max_cycles) {
  b.program();
  b.submit(s);
  b.wait_done(max_cycles);
  if (!b.env.stopped()) {
    b.check_counters();
    b.finish_checks();
  }
}

// tests

int test_tri_mix(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const int frames = 3;
  const int per_frame = (int)b.env.args.num("prims", (int)(b.build.pass_prims * 1.8));
  for (int f = 0; f < frames; ++f) {
    TargetSetup t = b.target;
    if (f == 1) {
      t.width = (int)rng.range(200, 2048);
      t.height = (int)rng.range(200, 2048);
    }
    full_state(s, t);
    int made = 0;
    while (made < per_frame) {
      if (rng.chance(0.15)) s.set_word(0, (uint32_t)rng.range(0, 2) | (rng.chance(0.5) ? 4u : 0u));
      if (rng.chance(0.3)) s.set_word(1, (uint32_t)rng.range(0, 7) | ((uint32_t)rng.range(0, 3) << 3));
      if (rng.chance(0.1)) s.set_state(4, {(0xfu << 23) | (uint32_t)rng.range(0, 1), 0x3c003c00u, 0x00003800u});
      if (rng.chance(0.05)) s.nop((int)rng.range(0, 5));
      const int n = (int)rng.range(1, 120);
      random_draw(s, rng, t, n);
      made += n;
    }
    s.end_frame();
  }
  b.frames_expected = frames;
  run_scene(b, s, 3000000);
  return b.env.finish();
}

// every topology with restarts and a fair share of primitives that need the
// clipper, records compared bit for bit
int test_geom_mix(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const int frames = 3;
  const int per_frame = (int)b.env.args.num("vertices", 2000);
  for (int f = 0; f < frames; ++f) {
    TargetSetup t = b.target;
    if (f == 1) {
      t.width = (int)rng.range(200, 2048);
      t.height = (int)rng.range(200, 2048);
    }
    full_state(s, t);
    int made = 0;
    while (made < per_frame) {
      if (rng.chance(0.15)) s.set_word(0, (uint32_t)rng.range(0, 2) | (rng.chance(0.5) ? 4u : 0u));
      if (rng.chance(0.3)) s.set_word(1, (uint32_t)rng.range(0, 7) | ((uint32_t)rng.range(0, 3) << 3));
      const int n = (int)rng.range(3, 90);
      random_geometry_draw(s, rng, t, n);
      made += n;
    }
    s.end_frame();
  }
  b.frames_expected = frames;
  run_scene(b, s, 4000000);
  const md::ClipStats& k = b.model->clip_stats();
  b.env.figure("primitives sent to the clipper", strf("%u of %llu assembled", b.model->counters().clipped,
                                                      (unsigned long long)k.assembled));
  if (k.kept < 100 || k.segments == 0)
    b.env.error(strf("test scene: %llu clipped primitives drawn and %llu clipped lines, the test needs 100 and one",
                     (unsigned long long)k.kept, (unsigned long long)k.segments));
  return b.env.finish();
}

int test_pass_full_strip(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup& t = b.target;
  full_state(s, t);
  const int n = b.build.pass_prims;
  // a list that leaves room for exactly part of a strip, then the strip runs over the boundary
  const int before = n - 37;
  std::vector<md::Beat> list;
  for (int i = 0; i < before; ++i) {
    md::Beat tri[3];
    random_triangle(rng, t.width, t.height, 40.0, tri, -40.0);
    list.insert(list.end(), tri, tri + 3);
  }
  s.draw(kTriList, list);
  std::vector<md::Beat> strip;
  const int strip_count = 90;
  for (int i = 0; i < strip_count + 2; ++i) {
    const double px = 100 + 9.0 * (i / 2), py = 400 + ((i & 1) ? 20.0 : 0.0);
    strip.push_back(clip_vertex(px, py, 0.25 + 0.001 * i, 1.0 + 0.01 * i, t.width, t.height));
  }
  s.draw(kTriStrip, strip);
  // a fan that crosses the next boundary
  const int before2 = n - (strip_count - 37) - 11;
  list.clear();
  for (int i = 0; i < before2; ++i) {
    md::Beat tri[3];
    random_triangle(rng, t.width, t.height, 40.0, tri, -40.0);
    list.insert(list.end(), tri, tri + 3);
  }
  s.draw(kTriList, list);
  std::vector<md::Beat> fan;
  fan.push_back(clip_vertex(1000, 1000, 0.5, 1.0, t.width, t.height));
  for (int i = 0; i < 42; ++i) {
    const double a = 6.2831853 * i / 42.0;
    fan.push_back(clip_vertex(1000 + 300 * std::cos(a), 1000 + 300 * std::sin(a), 0.4, 1.5, t.width, t.height));
  }
  s.draw(kTriFan, fan);
  s.end_frame();
  b.frames_expected = 1;
  run_scene(b, s, 2000000);
  // the boundaries fall where they were aimed only when nothing was culled
  const auto& passes = b.model->passes();
  if (passes.size() < 3 || (int)passes[0].prims.size() != n || (int)passes[1].prims.size() != n) {
    b.env.error(strf("scene did not fill two passes exactly (model passes %zu, first %zu)", passes.size(),
                     passes.empty() ? (size_t)0 : passes[0].prims.size()));
  }
  return b.env.finish();
}

int test_state_256(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup& t = b.target;
  full_state(s, t);
  const int draws = 256 + 24;
  for (int i = 0; i < draws; ++i) {
    // words 1 to 6 each start a state record; word 0 does not
    const int word = (int)rng.range(1, 6);
    uint32_t value = 0;
    switch (word) {
      case 1: value = (uint32_t)(i % 8) | ((uint32_t)(i / 8 % 4) << 3); break;
      case 2: value = 1u | ((uint32_t)(i % 8) << 1) | ((uint32_t)(i & 0xff) << 4) | (0xffu << 12) | (0xffu << 20); break;
      case 3: value = (uint32_t)(i * 37 % 512); break;
      case 4: value = (0xfu << 23) | 1u | ((uint32_t)(i % 5) << 1) | ((uint32_t)(i % 15) << 7); break;
      default: value = ((uint32_t)half_bits((float)(i % 7) / 8.0f) << 16) | half_bits(0.25f); break;
    }
    s.set_word(word, value);
    std::vector<md::Beat> list;
    const int tris = (int)rng.range(1, b.build.pass_prims >= 1024 ? 3 : 1);
    for (int k = 0; k < tris; ++k) {
      md::Beat tri[3];
      random_triangle(rng, t.width, t.height, 100.0, tri, -50.0);
      list.insert(list.end(), tri, tri + 3);
    }
    s.draw(kTriList, list);
  }
  s.end_frame();
  b.frames_expected = 1;
  run_scene(b, s, 2000000);
  const auto& passes = b.model->passes();
  if (passes.empty() || passes[0].state_records.size() != 256)
    b.env.error(strf("the first pass holds %zu state records, the test aims at 256",
                     passes.empty() ? (size_t)0 : passes[0].state_records.size()));
  return b.env.finish();
}

// DR-10: NaN, infinite, zero, denormal and negative w, and huge coordinates
int test_bad_w(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup& t = b.target;
  full_state(s, t);
  const uint32_t one = 0x3f800000, half = 0x3f000000;
  const uint32_t specials[] = {0x7fc00000, 0xffc00000, 0x7f800001, 0x7f800000, 0xff800000};
  const uint32_t ws[] = {0x00000000, 0x80000000, 0x00000001, 0x807fffff, 0xbf800000, 0xc2c80000,
                         0x35800000 - 1, 0x35000000};
  std::vector<md::Beat> list;
  auto good = [&](double px, double py) { return clip_vertex(px, py, 0.5, 1.0, t.width, t.height); };
  // deterministic cases first: dropped or culled whole
  for (uint32_t sp : specials) {
    for (int comp = 0; comp < 4; ++comp) {
      md::Beat v = good(100 + comp * 50, 100);
      uint32_t* c[4] = {&v.x, &v.y, &v.z, &v.w};
      *c[comp] = sp;
      list.push_back(v);
      list.push_back(good(140 + comp * 50, 100));
      list.push_back(good(120 + comp * 50, 140));
    }
  }
  for (uint32_t w : ws) {
    for (int i = 0; i < 3; ++i) list.push_back(raw_vertex(half, half, 0x3e800000, w));
    for (int i = 0; i < 3; ++i) list.push_back(raw_vertex(0x00000001 + i, 0x80000001, 0, w));
  }
  for (int i = 0; i < 3; ++i) list.push_back(raw_vertex(0x7f7fffff, 0x3f000000 + i, half, one));  // all right of x = w
  for (int i = 0; i < 3; ++i) list.push_back(raw_vertex(0xff7fffff - i, 0xff7fffff, half, one));
  // denormal coordinates with a healthy w: flushed to zero, screen centre
  list.push_back(raw_vertex(0x00000001, 0x80000001, 0x00000010, one));
  list.push_back(good(1500, 1024));
  list.push_back(good(1024, 1500));
  for (int i = 0; i < 30; ++i) {
    md::Beat tri[3];
    random_triangle(rng, t.width, t.height, 100.0, tri);
    list.insert(list.end(), tri, tri + 3);
  }
  s.draw(kTriList, list);
  s.end_frame();

  // second frame: primitives that go to the clipper (w zero, negative, huge
  // coordinates against good vertices), compared with the model's fans
  full_state(s, t);
  list.clear();
  for (int i = 0; i < 20; ++i) {
    md::Beat tri[3];
    random_triangle(rng, t.width, t.height, 100.0, tri);
    list.insert(list.end(), tri, tri + 3);
  }
  for (uint32_t w : ws) {
    list.push_back(raw_vertex(half, half, 0x3e800000, w));
    list.push_back(good(900, 900));
    list.push_back(good(1000, 950));
  }
  list.push_back(raw_vertex(0x7f7fffff, half, half, one));
  list.push_back(good(900, 900));
  list.push_back(good(1000, 950));
  list.push_back(raw_vertex(0xff7fffff, 0x7f7fffff, half, 0x7f7fffff));
  list.push_back(good(900, 900));
  list.push_back(good(1000, 950));
  s.draw(kTriList, list);
  s.end_frame();
  b.frames_expected = 2;
  run_scene(b, s, 2000000);
  const md::Counters& c = b.model->counters();
  b.env.info(strf("model counts: prims %u nan %u culled %u clipped %u zero-area %u", c.prims, c.nan, c.culled,
                  c.clipped, c.zero_area));
  return b.env.finish();
}

// DR-11: vertices at -4096 and just below 4096 pixels in both axes
int test_guard_edges(FeBench& b) {
  Scene s;
  const TargetSetup& t = b.target;
  full_state(s, t);
  const double lo = -4096.0, hi = 4096.0 - 1.0 / 256.0;
  auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };
  std::vector<md::Beat> list = {
      v(lo, lo, 0.5), v(hi, lo, 0.5), v(lo, hi, 0.5),
      v(hi, hi, 0.25), v(lo, hi, 0.25), v(hi, lo, 0.25),
      v(lo, lo, 0.1), v(hi, 1000, 0.2), v(1000, hi, 0.3),
      v(lo, 10, 0.5), v(20, 12, 0.5), v(15, 30, 0.5),
      v(2040, hi, 0.5), v(2047.5, 2040, 0.5), v(2030, 2030, 0.5),
      v(hi, 2000, 0.7), v(2000, 2047, 0.7), v(1990, 1990, 0.7),
      v(lo, lo, 0.6), v(hi, lo + 1.0 / 256.0, 0.6), v(lo + 3.0 / 256.0, lo + 2.0 / 256.0, 0.6),
      v(hi, hi, 0.6), v(hi - 1.0 / 256.0, lo, 0.6), v(lo, hi - 5.0 / 256.0, 0.6),
      // just past the band: clipper, placed last
      v(4096.0, 100, 0.5), v(100, 110, 0.5), v(110, 120, 0.5),
  };
  s.draw(kTriList, list);
  s.end_frame();
  b.frames_expected = 1;
  run_scene(b, s, 2000000);
  const md::Counters& c = b.model->counters();
  if (c.prims < 7 || c.clipped != 1)
    b.env.error(strf("test scene: %u primitives accepted and %u clipped, expected at least 7 and 1", c.prims,
                     c.clipped));
  return b.env.finish();
}

// DR-01: a triangle over every tile spills the write-combining buffer, then
// small triangles of the same group hit spilled blocks over stale memory
int test_full_screen_spill(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  const uint32_t region = b.build.region_bytes();
  b.mem.fill_random(kPassBase0, region, rng);
  b.mem.fill_random(kPassBase1, region, rng);
  Scene s;
  const TargetSetup& t = b.target;
  full_state(s, t);
  auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, t); };
  for (int rep = 0; rep < 2; ++rep) {
    std::vector<md::Beat> list = {v(-4096, -4096, 0.5), v(4095, 1000, 0.5), v(1000, 4095, 0.5)};
    for (int i = 0; i < 62; ++i) {
      const double x = (double)rng.range(0, 2040), y = (double)rng.range(0, 2040);
      const double size = (double)rng.range(2, 60);
      list.push_back(v(x, y, 0.3));
      list.push_back(v(x + size, y + 1, 0.3));
      list.push_back(v(x + 2, y + size, 0.3));
    }
    // and past the first group
    for (int i = 0; i < 100; ++i) {
      const double x = (double)rng.range(0, 2040), y = (double)rng.range(0, 2040);
      list.push_back(v(x, y, 0.6));
      list.push_back(v(x + 30, y + 3, 0.6));
      list.push_back(v(x + 5, y + 25, 0.6));
    }
    s.draw(kTriList, list);
    s.end_frame();
  }
  b.frames_expected = 2;
  run_scene(b, s, 3000000);
  const auto& passes = b.model->passes();
  if (!passes.empty()) {
    int tiles = 0;
    for (int ty = 0; ty < b.build.tiles_per_axis(); ++ty)
      for (int tx = 0; tx < b.build.tiles_per_axis(); ++tx) tiles += (passes[0].fine_word(b.build, tx, ty, 0) & 1u) ? 1 : 0;
    b.env.info(strf("the first triangle is binned to %d tiles", tiles));
    if (tiles != b.build.tiles_per_axis() * b.build.tiles_per_axis())
      b.env.error(strf("test scene: the first triangle covers %d tiles, not all", tiles));
  }
  return b.env.finish();
}

// DR-07: triangles in the bottom half of a 2048x2048 target
int test_bottom_half(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  const TargetSetup& t = b.target;
  full_state(s, t);
  std::vector<md::Beat> list;
  const int n = (int)b.env.args.num("prims", 1500);
  for (int i = 0; i < n; ++i) {
    const double cx = rng.uniform(0, 2048), cy = rng.uniform(1024, 2048);
    const double size = rng.uniform(2, rng.chance(0.1) ? 400 : 40);
    for (int k = 0; k < 3; ++k)
      list.push_back(clip_vertex(cx + rng.uniform(-size, size), std::max(1024.0, cy + rng.uniform(-size, size)),
                                 rng.uniform(0.1, 0.9), rng.uniform(0.7, 2.0), t.width, t.height));
  }
  s.draw(kTriList, list);
  s.end_frame();
  b.frames_expected = 1;
  run_scene(b, s, 3000000);
  return b.env.finish();
}

// binner rate on a generated mesh of strips
int test_binner_rate(FeBench& b) {
  Scene s;
  TargetSetup t = b.target;
  full_state(s, t);
  const int triangles = (int)b.env.args.num("triangles", 20000);
  const double cell = b.env.args.real("cell", b.build.tile_size * 13.0 / 32.0);
  const int per_row = 100;
  const int rows = (triangles + 2 * per_row - 1) / (2 * per_row);
  const double x0 = 37.0, y0 = 23.0;
  std::vector<md::Beat> beats;
  for (int r = 0; r < rows; ++r) {
    for (int c = 0; c <= per_row; ++c) {
      const double x = x0 + c * cell;
      const double w = 1.0 + 0.002 * ((c * 7 + r * 3) % 50);
      beats.push_back(clip_vertex(x, y0 + r * cell, 0.3 + 0.001 * c, w, t.width, t.height));
      beats.push_back(clip_vertex(x, y0 + (r + 1) * cell, 0.3 + 0.001 * c, w, t.width, t.height));
    }
    if (r % 10 == 9 || r == rows - 1) {
      s.draw(kTriStrip, beats);
      beats.clear();
    } else {
      beats.push_back(restart_beat());
    }
  }
  s.end_frame();
  b.frames_expected = 1;
  b.stream->p_valid = 1.0;
  b.be->p_desc_ready = 1.0;
  b.be->p_request = 1.0;
  b.be->release_delay_min = 1;
  b.be->release_delay_max = 4;
  b.program();
  const uint64_t start_cycle = b.env.cycle;
  b.submit(s);
  b.wait_done(3000000);
  if (!b.env.stopped()) {
    b.check_counters();
    b.finish_checks();
  }
  const md::Counters& c = b.model->counters();
  uint64_t tile_marks = 0;
  for (const auto& p : b.model->passes()) {
    for (uint64_t w : p.fine) tile_marks += (uint64_t)__builtin_popcountll(w);
  }
  const uint64_t first = b.stream->first_accept_cycle();
  const uint64_t last = b.be->last_desc_cycle;
  const double cycles = (double)(last > first ? last - first : 1);
  const double rate = c.prims / cycles;
  b.env.figure("binner_triangles", strf("%u", c.prims));
  b.env.figure("binner_tiles_per_triangle", strf("%.2f", c.prims ? (double)tile_marks / c.prims : 0.0));
  b.env.figure("binner_cycles", strf("%.0f (from the first vertex to the last pass handed over; %llu with setup)",
                                     cycles, (unsigned long long)(last - start_cycle)));
  b.env.figure("binner_rate", strf("%.3f triangles per clock, %.2f clocks per triangle (target 1 per 3 clocks)", rate,
                                   rate > 0 ? 1.0 / rate : 0.0));
  if (rate < 1.0 / 3.0)
    b.env.error(strf("binner takes %.2f clocks per triangle, above the target of 3", rate > 0 ? 1.0 / rate : 0.0));
  return b.env.finish();
}

// reset alone in mid-traffic, an access on every port in the first cycle
// after it, then a clean run on a fresh model
int test_reset_mid(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  Scene s;
  full_state(s, b.target);
  for (int i = 0; i < 24; ++i) random_draw(s, rng, b.target, 200);
  s.end_frame();
  b.program();
  b.submit(s);
  b.env.ticks((uint64_t)rng.range(1000, 30000));
  b.env.info(strf("reset with %d passes handed over, %zu beats waiting", b.be->accepted, b.stream->pending()));

  Scene s2;
  full_state(s2, b.target);
  for (int i = 0; i < 6; ++i) random_draw(s2, rng, b.target, 150);
  s2.end_frame();

  b.env.assert_reset();
  b.stream->flush();
  first_access_after_reset(b.env, *b.stream, *b.regs, s2.beats[0], 5, 3);
  const uint32_t status = b.regs->read_now(reg::kStatus);
  if (status != reg::kStatusIdle) b.env.error(strf("STATUS after reset 0x%x, expected 0x2", status));
  const uint32_t control = b.regs->read_now(reg::kControl);
  if (control != 0) b.env.error(strf("CONTROL after reset 0x%x", control));
  const uint32_t prims = b.regs->read_now(reg::kCntPrims);
  if (prims != 0) b.env.error(strf("CNT_PRIMS after reset %u", prims));
  // the new scene; its first beat was presented from reset on
  b.be->accepted = b.be->released = 0;
  b.passes_checked = 0;
  b.new_model();
  b.ring_head = 0;
  b.frames_expected = 1;
  b.program();
  b.submit(s2, 1);
  b.wait_done(2000000);
  if (!b.env.stopped()) {
    b.check_counters();
    b.finish_checks();
  }
  return b.env.finish();
}

// a bus error on one requester's traffic: fault record, abort within 2,000
// cycles, no write outside the windows, then a clean restart
int test_fault_bus(FeBench& b) {
  Rng& rng = b.env.scene_rng;
  const std::string kind = b.env.args.str("kind", "mask");
  const uint32_t resp = (uint32_t)b.env.args.num("resp", 2);
  const bool spill = b.env.args.str("scene", "random") == "spill";
  const int ts = b.build.tile_size;
  // with 64 entries the buffer spills block n - 64 as the full-screen
  // triangle reaches block n, so this block is about the last one spilled
  const int block = (int)b.env.args.num("block", b.build.blocks() - 65);
  Scene s;
  full_state(s, b.target);
  if (spill) {
    // the full-screen triangle spills the block and a small triangle misses on
    // it again while the failing write of its segment is outstanding
    auto v = [&](double x, double y, double z) { return pixel_vertex(x, y, z, b.target); };
    const double x = (block % b.build.blocks_x()) * 4 * ts + 3, y = (block / b.build.blocks_x()) * 2 * ts + 3;
    std::vector<md::Beat> list = {v(-4096, -4096, 0.5), v(4095, 1000, 0.5), v(1000, 4095, 0.5),
                                  v(x, y, 0.3),         v(x + 9, y + 1, 0.3), v(x + 1, y + 9, 0.3)};
    for (int i = 0; i < 20; ++i) {
      const double px = (double)rng.range(0, 2040), py = (double)rng.range(0, 2040);
      list.push_back(v(px, py, 0.6));
      list.push_back(v(px + 20, py + 2, 0.6));
      list.push_back(v(px + 3, py + 20, 0.6));
    }
    s.draw(kTriList, list);
  } else {
    for (int i = 0; i < 24; ++i) random_draw(s, rng, b.target, 150);
  }
  s.end_frame();
  full_state(s, b.target);
  for (int i = 0; i < 10; ++i) random_draw(s, rng, b.target, 150);
  s.end_frame();

  AxiErrorRule rule;
  rule.resp = resp;
  rule.count = 1;
  if (spill) {
    rule.requester = 2;
    rule.lo = kPassBase0 + b.build.fine_offset() + 64u * (uint32_t)block;
    rule.hi = rule.lo + 64;
  } else if (kind == "ring") {
    rule.requester = 0;
    rule.writes = false;
    rule.skip = 0;
  } else if (kind == "record") {
    rule.requester = 1;
    rule.reads = false;
    rule.skip = (int)rng.range(5, 200);
  } else {
    rule.requester = 2;
    rule.skip = (int)rng.range(5, 300);
  }
  b.axi->error_rules.push_back(rule);
  b.irq_enable = reg::kIrqFault;
  b.program();
  b.submit(s);
  if (!b.env.run_until([&] { return !b.axi->error_events.empty(); }, 3000000, "the injected bus error"))
    return b.env.finish();
  const AxiErrorEvent ev = b.axi->error_events.front();
  b.env.info(strf("%s error on %s of 0x%08llx (id %u) at cycle %llu", resp == 2 ? "SLVERR" : "DECERR",
                  ev.write ? "a write" : "a read", (unsigned long long)ev.addr, ev.id, (unsigned long long)ev.cycle));
  if (!b.env.run_until([&] { return b.top->irq != 0; }, 2000, "fault interrupt within 2,000 cycles of the error"))
    return b.env.finish();
  b.env.figure("abort_cycles", strf("%llu", (unsigned long long)(b.env.cycle - ev.cycle)));
  const uint32_t status = b.regs->read_now(reg::kStatus);
  if ((status & (reg::kStatusFault | reg::kStatusIdle)) != (reg::kStatusFault | reg::kStatusIdle) ||
      (status & reg::kStatusBusy))
    b.env.error(strf("STATUS 0x%x after the abort, expected fault and idle", status));
  const uint32_t fs = b.regs->read_now(reg::kFaultStatus);
  const uint32_t code = b.regs->read_now(reg::kFaultCode);
  const uint32_t addr = b.regs->read_now(reg::kFaultAddr);
  const uint32_t ctx = b.regs->read_now(reg::kFaultContext);
  if ((fs & 0xf) != 1 || (code & 0xff) != 7 || addr != (uint32_t)ev.addr || ctx != b.context_value)
    b.env.error(strf("fault record: status 0x%x code 0x%x addr 0x%08x context 0x%x; expected 1 record, code 7, "
                     "addr 0x%08llx, context 0x%x",
                     fs, code, addr, ctx, (unsigned long long)ev.addr, b.context_value));
  if (!b.be->idle()) b.env.error("back end still holds a pass after the abort");

  // the primitive a bus error names, from the failing burst's address
  const uint32_t prim = b.regs->read_now(reg::kFaultPrim) & 0xffff;
  const uint32_t base = ev.addr >= kPassBase1 ? kPassBase1 : kPassBase0;
  const uint32_t offset = (uint32_t)ev.addr - base;
  int64_t want_prim = -1;
  if (kind == "ring") {
    want_prim = 0xffff;
  } else if (offset >= b.build.fine_offset()) {
    want_prim = (int64_t)((offset - b.build.fine_offset()) / 64 / (uint32_t)b.build.blocks()) * 64;
  } else if (offset < b.build.state_offset()) {
    want_prim = offset / 64;
  }
  if (want_prim >= 0 && prim != (uint32_t)want_prim)
    b.env.error(strf("FAULT_PRIM 0x%x for a bus error at 0x%08llx, expected 0x%llx", prim,
                     (unsigned long long)ev.addr, (unsigned long long)want_prim));

  // software stops and drains its source, clears the fault and restarts
  // the source delivers what it holds and clip discards it
  b.env.run_until([&] { return b.stream->pending() == 0; }, 200000, "stream drain during the fault");
  b.regs->write_now(reg::kFaultPop, 0);
  if ((b.regs->read_now(reg::kFaultStatus) & 0xf) != 0) b.env.error("FAULT_POP left a record");
  for (int i = 0; i < 8; ++i) b.counter_base[i] = b.regs->read_now(reg::kCntPrims + 4 * i);
  b.frame_base = b.regs->read_now(reg::kFrameCount);
  b.regs->write_now(reg::kControl, 2);
  b.regs->write_now(reg::kIrqStatus, 7);
  if (b.regs->read_now(reg::kStatus) & reg::kStatusFault) b.env.error("STATUS fault still set after the clear");
  b.axi->error_rules.clear();
  b.be->accepted = b.be->released = 0;
  b.passes_checked = 0;
  b.number_free = true;
  b.new_model();
  b.ring_head = (uint32_t)rng.range(0, 1000) * 4;
  b.irq_enable = 7;
  Scene s2;
  full_state(s2, b.target);
  for (int i = 0; i < 8; ++i) random_draw(s2, rng, b.target, 150);
  s2.end_frame();
  b.frames_expected = 1;
  b.program();
  b.submit(s2);
  b.wait_done(2000000);
  if (!b.env.stopped()) {
    b.check_counters();
    b.finish_checks();
  }
  return b.env.finish();
}

// register file basics
int test_regs(FeBench& b) {
  struct Reset {
    uint32_t reg, value;
  } resets[] = {{reg::kId, reg::kIdValue},    {reg::kControl, 0},   {reg::kStatus, 2},     {reg::kIrqStatus, 0},
                {reg::kIrqEnable, 0},         {reg::kRingBase, 0},  {reg::kRingSize, 0},   {reg::kRingHead, 0},
                {reg::kRingTail, 0},          {reg::kPassBase0, 0}, {reg::kPassBase1, 0},  {reg::kBinWinBase, 0},
                {reg::kBinWinLimit, 0},       {reg::kRtWinBase, 0}, {reg::kRtWinLimit, 0}, {reg::kContext, 0},
                {reg::kFrameCount, 0},        {reg::kWatchdog, 0x10000}, {reg::kFaultStatus, 0},
                {reg::kFaultCode, 0},         {reg::kFaultContext, 0},   {reg::kFaultPrim, 0},
                {reg::kFaultAddr, 0},         {reg::kCntPrims, 0},  {reg::kCntPasses, 0},  {0x0fc, 0},
                {0x7f0, 0}};
  for (const auto& r : resets) {
    uint32_t resp = 0;
    const uint32_t v = b.regs->read_now(r.reg, &resp);
    if (v != r.value || resp != 0)
      b.env.error(strf("register 0x%03x after reset: 0x%08x resp %u, expected 0x%08x OKAY", r.reg, v, resp, r.value));
  }
  int log2p = 0;
  while ((512 << log2p) < b.build.pass_prims) ++log2p;
  const uint32_t want_build = (uint32_t)b.build.tile_size | ((uint32_t)log2p << 8) |
                              ((uint32_t)b.build.samples << 12) | ((uint32_t)b.build.quads_per_clock << 16);
  const uint32_t build_reg = b.regs->read_now(reg::kBuild);
  if (build_reg != want_build) b.env.error(strf("BUILD 0x%08x, expected 0x%08x", build_reg, want_build));
  // read back, partial strobes, unmapped writes
  b.regs->write_now(reg::kContext, 0x11223344);
  b.regs->write_now(reg::kContext, 0xaabbccdd, 0x5);
  uint32_t v = b.regs->read_now(reg::kContext);
  if (v != 0x11bb33dd) b.env.error(strf("CONTEXT after a strobe 0x5 write: 0x%08x, expected 0x11bb33dd", v));
  const uint32_t resp = b.regs->write_now(0x0f8, 0x12345678);
  if (resp != 0) b.env.error(strf("write to an unmapped offset answered %u", resp));
  v = b.regs->read_now(reg::kWatchdog);
  b.regs->write_now(reg::kId, 0);
  if (b.regs->read_now(reg::kId) != reg::kIdValue) b.env.error("ID changed by a write");

  // the registers drop the alignment bits
  const struct {
    uint32_t reg, write, read;
  } aligned[] = {{reg::kRingBase, 0x1234567f, 0x12345660}, {reg::kRingSize, 0xffe0103f, 0x01e01020},
                 {reg::kRingHead, 0x00012337, 0x00012334}, {reg::kRingTail, 0xff00004b, 0x00000048},
                 {reg::kPassBase0, 0x01234fff, 0x01234000}, {reg::kPassBase1, 0x0abcd123, 0x0abcd000}};
  for (const auto& a : aligned) {
    const uint32_t wr = b.regs->write_now(a.reg, a.write);
    const uint32_t rd = b.regs->read_now(a.reg);
    if (wr != 0 || rd != a.read)
      b.env.error(strf("register 0x%03x written 0x%08x: answered %u, reads 0x%08x, expected OKAY and 0x%08x", a.reg,
                       a.write, wr, rd, a.read));
  }

  // RING_HEAD takes no write while fetching is enabled, even with the ring empty
  b.regs->write_now(reg::kRingHead, 0x40);
  b.regs->write_now(reg::kRingTail, 0x40);
  b.regs->write_now(reg::kControl, 1);
  uint32_t head_resp = b.regs->write_now(reg::kRingHead, 0x80);
  if (head_resp != 2 || b.regs->read_now(reg::kRingHead) != 0x40)
    b.env.error(strf("RING_HEAD written with CONTROL.enable set: answered %u, reads 0x%x; expected SLVERR, 0x40",
                     head_resp, b.regs->read_now(reg::kRingHead)));
  b.regs->write_now(reg::kControl, 0);
  head_resp = b.regs->write_now(reg::kRingHead, 0x80);
  if (head_resp != 0 || b.regs->read_now(reg::kRingHead) != 0x80)
    b.env.error(strf("RING_HEAD written with CONTROL.enable clear: answered %u, reads 0x%x; expected OKAY, 0x80",
                     head_resp, b.regs->read_now(reg::kRingHead)));
  return b.env.finish();
}

// the model's FP32 arithmetic against the softfloat vectors
int test_fp_vectors(FeBench& b) {
  md::Model m(b.build);
  FpVectorResult r;
  if (!check_fp_vector_file(&m, r)) {
    b.env.error("dv/tests/cases/fp32_vertex_vectors.txt not found");
    return b.env.finish();
  }
  for (const auto& msg : r.messages) b.env.error(msg);
  if (r.failed > (int)r.messages.size()) b.env.error(strf("%d mismatches in all", r.failed));
  b.env.info(strf("%d vector lines, %d checks, %d failed", r.lines, r.checked, r.failed));
  return b.env.finish();
}

}  // namespace

int main(int argc, char** argv) {
  FeBench bench(argc, argv);
  Env& env = bench.env;
  env.info(strf("chd_fe test %s seed %llu build tile %d prims %d samples %d lanes %d", env.test.c_str(),
                (unsigned long long)env.seed, bench.build.tile_size, bench.build.pass_prims, bench.build.samples,
                bench.build.quads_per_clock));
  if (env.test == "fp_vectors") return test_fp_vectors(bench);
  if (!bench.dry) env.reset(10);
  if (env.test == "tri_mix") return test_tri_mix(bench);
  if (env.test == "geom_mix") return test_geom_mix(bench);
  if (env.test == "pass_full_strip") return test_pass_full_strip(bench);
  if (env.test == "state_256") return test_state_256(bench);
  if (env.test == "bad_w") return test_bad_w(bench);
  if (env.test == "guard_edges") return test_guard_edges(bench);
  if (env.test == "full_screen_spill") return test_full_screen_spill(bench);
  if (env.test == "bottom_half") return test_bottom_half(bench);
  if (env.test == "binner_rate") return test_binner_rate(bench);
  if (env.test == "reset_mid") return test_reset_mid(bench);
  if (env.test == "regs") return test_regs(bench);
  if (env.test == "fault_bus") return test_fault_bus(bench);
  env.error("unknown test '" + env.test + "'");
  return env.finish();
}
