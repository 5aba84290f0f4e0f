#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <set>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

// the bench builds against chd_fe or chd_top, whichever Verilator made
#if __has_include("Vchd_top.h")
#include "Vchd_top.h"
#define CHD_FAULT_TOP 1
typedef Vchd_top Dut;
#else
#include "Vchd_fe.h"
#define CHD_FAULT_TOP 0
typedef Vchd_fe Dut;
#endif

#include "axi_mem.h"
#include "axil.h"
#include "chd_model.h"
#include "fault_agents.h"
#include "scene.h"
#include "sim.h"
#include "verilated.h"
#include "vstream.h"
#if CHD_FAULT_TOP
#include "shader_model.h"
#endif

using namespace chd;
namespace md = chd::model;

namespace {

const uint32_t kRingBase = 0x00100000;
const uint32_t kPassBase0 = 0x01000000;
const uint32_t kPassBase1 = 0x02000000;
const uint32_t kBinWinBase = 0x01000000;
const uint32_t kBinWinLimit = 0x03000000;
const uint32_t kSurfaceBase = 0x20000000;
const uint32_t kContext = 0x00c0ffee;
const uint32_t kNoPrim = 0xffff;

const char* code_name(uint32_t code) {
  static const char* names[] = {"none",          "illegal opcode", "past tail",    "state range",
                                "stream framing", "bin window",     "rt window",    "fe bus",
                                "be bus",         "shader tag",     "watchdog",     "shader time"};
  return code < 12 ? names[code] : "unknown";
}

std::string list_of(const std::vector<int>& v) {
  std::string s;
  for (int x : v) s += strf("%s%d", s.empty() ? "" : ",", x);
  return s.empty() ? "any" : s;
}

std::string hex_list(const std::vector<uint32_t>& v) {
  std::string s;
  for (uint32_t x : v) s += strf("%s0x%x", s.empty() ? "" : ",", x);
  return s.empty() ? "any" : s;
}

std::string hex256(const md::Bits256& v) {
  return strf("%016llx_%016llx_%016llx_%016llx", (unsigned long long)v[3], (unsigned long long)v[2],
              (unsigned long long)v[1], (unsigned long long)v[0]);
}

md::Bits256 read256(const Memory& mem, uint64_t addr) {
  md::Bits256 v{};
  for (int i = 0; i < 4; ++i) v[i] = mem.read64(addr + 8 * i);
  return v;
}

md::Beat beat_of(const md::Beat& b, bool last) {
  md::Beat r = b;
  r.last = last;
  return r;
}

// the fault record as read from the registers
struct Record {
  uint32_t status = 0;
  uint32_t code = 0;
  uint32_t pass = 0;
  uint32_t context = 0;
  uint32_t prim = 0;
  uint32_t addr = 0;
  int held() const { return (int)(status & 0xf); }
  int lost() const { return (int)((status >> 8) & 0xff); }
  std::string text() const {
    return strf("code %u (%s) pass %u context 0x%x prim 0x%x addr 0x%08x", code, code_name(code), pass, context,
                prim, addr);
  }
};

// what a test accepts for the first record of a fault
struct Expect {
  uint32_t code = 0;
  std::vector<uint32_t> addrs;  // empty: any
  std::vector<int> passes;      // empty: any
  std::vector<uint32_t> prims;  // empty: any
  uint64_t earliest = 0;        // cycle the fault cannot precede, 0 if unknown
  bool exact = false;           // earliest is the fault itself (an injected response)
  bool any_context = false;     // the record may carry an older CONTEXT
  std::string what;
};

// the register values a run programs
struct Setup {
  uint32_t ring_size = 0x4000;
  uint32_t ring_head = 0;
  uint32_t pass_base[2] = {kPassBase0, kPassBase1};
  uint32_t bin_lo = kBinWinBase;
  uint32_t bin_hi = kBinWinLimit;
  uint32_t rt_lo = 0;
  uint32_t rt_hi = 0xffffffc0u;
  uint32_t context = kContext;
  uint32_t watchdog = 0;
  uint32_t irq_enable = reg::kIrqFault;
};

class FaultBench {
 public:
  FaultBench(int argc, char** argv) : env(argc, argv) {
    build.tile_size = (int)env.args.num("tile_size", 32);
    build.pass_prims = (int)env.args.num("pass_prims", 2048);
    build.samples = (int)env.args.num("samples", 4);
    build.quads_per_clock = (int)env.args.num("quads_per_clock", 2);

    context = new VerilatedContext;
    context->commandArgs(argc, argv);
    top = new Dut(context, "top");
    env.clk = Sig(top->clk);
    env.rst_n = Sig(top->rst_n);
    env.eval = [this] { top->eval(); };

    AxiBinding fb;
    CHD_BIND_AXI(fb, top, m_fe_);
    fe_axi = new AxiSlave(env, "fe master", mem, fb);
    AxilBinding lb;
    CHD_BIND_AXIL(lb, top, s_axil_);
    regs = new AxilDriver(env, "registers", lb);
    StreamBinding sb;
    CHD_BIND_STREAM(sb, top, vs_);
    stream = new StreamDriver(env, "vertex stream", sb);
#if CHD_FAULT_TOP
    AxiBinding bb;
    CHD_BIND_AXI(bb, top, m_be_);
    be_axi = new AxiSlave(env, "be master", mem, bb);
    ShaderBinding shb;
    CHD_BIND_SHADER(shb, top, build.quads_per_clock);
    shader = new ShaderModel(env, "shader", shb);
    shader->p_req_ready = 0.9;
    shader->p_rsp_valid = 0.9;
    probe = new FaultProbe(env, *regs, Sig(top->irq), Sig());
#else
    FaultBackEnd::Binding bb;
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
    bb.fault_ready = Sig(top->be_fault_ready);
    bb.abort = Sig(top->fe_abort);
    bb.quiet = Sig(top->be_quiet);
    bb.progress = Sig(top->be_progress);
    row_words = (8 * build.groups() + 31) / 32;
    backend = new FaultBackEnd(env, bb, build.blocks(), row_words);
    backend->on_pass = [this](FaultHeldPass& h) { check_pass(h); };
    backend->on_release = [this](int buffer) {
      written[buffer].clear();
      write_error[buffer] = 0;
    };
    fe_axi->on_write = [this](const AxiWriteEvent& ev) {
      for (int b = 0; b < 2; ++b) {
        if (ev.addr < setup.pass_base[b] || ev.addr >= setup.pass_base[b] + build.region_bytes()) continue;
        if (ev.resp) {
          if (!write_error[b]) write_error[b] = ev.cycle;
        } else if (ev.addr < setup.pass_base[b] + build.state_offset()) {
          written[b].insert((uint32_t)(ev.addr - setup.pass_base[b]));
        }
      }
    };
    probe = new FaultProbe(env, *regs, Sig(top->irq), Sig(top->fe_abort));
#endif

    const int latency = (int)env.args.num("latency", 60);
    const double p = env.args.real("ready", 0.75);
    for (AxiSlave* s : masters()) {
      s->cfg.read_latency = latency;
      s->cfg.write_latency = latency;
      s->randomize(p, p);
      s->cfg.interleave = env.args.has("interleave");
    }
    stream->p_valid = env.args.real("stream", 0.8);
    regs->p_valid = 0.8;
    regs->p_ready = 0.8;
    env.watchdog_cycles = (uint64_t)env.args.num("watchdog", 100000);
    new_model_at(0, 0, nullptr);
  }

  ~FaultBench() {
    top->final();
    delete top;
    delete context;
  }

  std::vector<AxiSlave*> masters() const {
    std::vector<AxiSlave*> v{fe_axi};
    if (be_axi) v.push_back(be_axi);
    return v;
  }

  uint64_t violations() const {
    uint64_t n = 0;
    for (AxiSlave* s : masters()) n += s->violations;
    return n;
  }

  // ---------------------------------------------------------------- model

  md::Registers model_registers() const {
    md::Registers r;
    r.ring_base = kRingBase;
    r.ring_size = setup.ring_size;
    r.pass_base[0] = setup.pass_base[0];
    r.pass_base[1] = setup.pass_base[1];
    r.bin_win_base = setup.bin_lo;
    r.bin_win_limit = setup.bin_hi;
    r.rt_win_base = setup.rt_lo;
    r.rt_win_limit = setup.rt_hi;
    r.context = setup.context;
    return r;
  }

  // a fresh model whose next pass takes the given number and buffer, holding
  // the given state words, for a segment that follows work finished without
  // a fault
  void new_model_at(int number, int buffer, const md::StateVector* state) {
    model = make_model_at(number, buffer, state);
    seg_pass = (int)model->passes().size();
    seg_frame = (int)model->frames().size();
    fault_base = (int)model->faults().size();
    model_count_base = model->counters();
    seg_first_number = number & 0xff;
    seg_first_buffer = buffer;
  }

  std::unique_ptr<md::Model> make_model_at(int number, int buffer, const md::StateVector* state) {
    std::unique_ptr<md::Model> model(new md::Model(build));
    md::Registers wide = model_registers();
    wide.bin_win_base = 0;
    wide.bin_win_limit = 0xffffffffu;
    model->set_registers(wide);
    model->set_keep_requests(false);
    // state words one at a time, the pitch first while the size is still
    // 1x1; a word the model refuses can only be a reset value, and the clear
    // of that fault returns every word to its reset value, so the words taken
    // so far are sent again
    if (state) {
      std::vector<int> order{15};
      for (int i = 0; i < 22; ++i)
        if (i != 15) order.push_back(i);
      std::vector<int> taken;
      auto word = [&](int i) { return std::vector<uint32_t>{0x01u | ((uint32_t)i << 8) | (1u << 16), (*state)[(size_t)i]}; };
      for (int i : order) {
        if (model->run(word(i), 0, {})) {
          taken.push_back(i);
          continue;
        }
        model->clear_fault();
        for (int k : taken) model->run(word(k), 0, {});
      }
    }
    model->set_next_pass(number, buffer);
    model->set_registers(model_registers());
    return model;
  }

  // next pass number and buffer after everything the model has run, with no fault
  std::pair<int, int> model_next() const {
    if (model->passes().size() == (size_t)seg_pass) return {seg_first_number, seg_first_buffer};
    const md::Pass& p = model->passes().back();
    return {(p.number + 1) & 0xff, p.buffer ^ 1};
  }

  bool model_faulted() const { return (int)model->faults().size() > fault_base; }
  const md::Fault& model_fault() const { return model->faults()[(size_t)fault_base]; }

  // ------------------------------------------------------------ registers

  uint32_t rd(uint32_t addr, uint32_t* resp = nullptr) { return regs->read_now(addr, resp); }
  uint32_t wr(uint32_t addr, uint32_t value, uint32_t strb = 0xf) { return regs->write_now(addr, value, strb); }

  void program() {
    // fetching stops first, so that the ring pointers never enclose stale packets
    const std::pair<uint32_t, uint32_t> writes[] = {
        {reg::kControl, 0},                   {reg::kRingBase, kRingBase},          {reg::kRingSize, setup.ring_size},   {reg::kRingHead, setup.ring_head},
        {reg::kRingTail, setup.ring_head},    {reg::kPassBase0, setup.pass_base[0]}, {reg::kPassBase1, setup.pass_base[1]},
        {reg::kBinWinBase, setup.bin_lo},     {reg::kBinWinLimit, setup.bin_hi},   {reg::kRtWinBase, setup.rt_lo},
        {reg::kRtWinLimit, setup.rt_hi},      {reg::kContext, setup.context},      {reg::kWatchdog, setup.watchdog},
        {reg::kIrqEnable, setup.irq_enable},  {reg::kControl, 1}};
    std::vector<int> handles;
    for (const auto& w : writes) handles.push_back(regs->write(w.first, w.second));
    env.run_until([&] { return regs->done(handles.back()); }, 50000, "register setup");
    for (size_t i = 0; i < handles.size(); ++i) {
      if (regs->resp(handles[i]) != 0)
        env.error(strf("register setup: write of 0x%03x answered %u", writes[i].first, regs->resp(handles[i])));
    }
    ring_tail = setup.ring_head;
    set_fe_windows();
    model->set_registers(model_registers());
  }

  // pass regions inside the bin window; nothing else may be written by the front end
  void set_fe_windows() {
    std::vector<AxiRange> w;
    for (int b = 0; b < 2; ++b) {
      const uint64_t base = setup.pass_base[b];
      const uint64_t parts[3] = {base, base + build.fine_offset(), base + build.region_bytes()};
      for (int i = 0; i < 2; ++i) {
        const uint64_t lo = std::max<uint64_t>(parts[i], setup.bin_lo);
        const uint64_t hi = std::min<uint64_t>(parts[i + 1], setup.bin_hi);
        if (lo < hi) w.push_back({lo, hi, strf("%s of buffer %d", i ? "fine segments" : "records", b), i ? 8 : 32});
      }
    }
    reset_windows(fe_axi, w);
  }

  // the slave re-sorts its windows only when their count changes, so a new
  // list always holds more entries than the one it replaces
  static void reset_windows(AxiSlave* s, std::vector<AxiRange> w) {
    const size_t n = std::max(w.size(), s->write_windows.size() + 1);
    while (w.size() < n) w.push_back({0, 0, "unused", 1});
    s->write_windows = w;
  }

  void snapshot_counters() {
    for (int i = 0; i < 8; ++i) count_base[i] = rd(reg::kCntPrims + 4 * i);
    frame_base = rd(reg::kFrameCount);
    fault_status_base = rd(reg::kFaultStatus);
  }

  // ---------------------------------------------------------------- submit

  // hands a scene to the model and the block; packets go into the ring as
  // space allows, and every RING_HEAD read on the way is kept
  void submit(const Scene& scene, bool push_beats = true, size_t beat_limit = ~(size_t)0) {
    try {
      model->run(scene.dwords, ring_tail, scene.beats);
    } catch (const std::exception& e) {
      env.error(strf("model refused the scene: %s", e.what()));
    }
#if CHD_FAULT_TOP
    model->render();
    add_model_windows();
#endif
    if (push_beats) push_stream(scene.beats, 0, beat_limit);
    write_ring(scene);
  }

  void push_stream(const std::vector<md::Beat>& beats, size_t from = 0, size_t limit = ~(size_t)0) {
    for (size_t i = from; i < beats.size() && i < limit; ++i) {
      const md::Beat& b = beats[i];
      StreamBeat sb;
      sb.xyzw[0] = b.x;
      sb.xyzw[1] = b.y;
      sb.xyzw[2] = b.z;
      sb.xyzw[3] = b.w;
      sb.restart = b.restart;
      sb.last = b.last;
      stream->push(sb);
    }
  }

  void write_ring(const Scene& scene) {
    size_t pos = 0, packet = 0;
    boundaries.insert(ring_tail);
    while (pos < scene.dwords.size() && !env.stopped()) {
      const uint32_t head = rd(reg::kRingHead);
      heads_seen.push_back(head);
      const uint32_t used = (ring_tail + setup.ring_size - head) % setup.ring_size;
      const uint32_t space = setup.ring_size - 4 - used;
      size_t end = pos;
      while (packet < scene.packet_ends.size() && (scene.packet_ends[packet] - pos) * 4 <= space) {
        end = scene.packet_ends[packet];
        ++packet;
      }
      if (end == pos) {
        if (probe->irq_rise && (rd(reg::kStatus) & reg::kStatusFault)) break;
        env.ticks(100);
        continue;
      }
      for (size_t i = pos; i < end; ++i) {
        mem.write32(kRingBase + ring_tail, scene.dwords[i]);
        ring_tail = (ring_tail + 4) % setup.ring_size;
        if (std::binary_search(scene.packet_ends.begin(), scene.packet_ends.end(), i + 1)) boundaries.insert(ring_tail);
      }
      const uint32_t resp = wr(reg::kRingTail, ring_tail);
      if (resp != 0) env.error(strf("RING_TAIL write answered %u", resp));
      pos = end;
    }
  }

  // ------------------------------------------------------------- checking

  int pass_index_of(int accepted) const { return seg_pass + accepted; }

#if !CHD_FAULT_TOP
  void tile_of(int block, int k, int* tx, int* ty) const {
    *tx = (block % build.blocks_x()) * 4 + (k % 4);
    *ty = (block / build.blocks_x()) * 2 + (k / 4);
  }

  // a pass handed over: descriptor, coarse rows, records, state records and
  // fine words against the model
  void check_pass(FaultHeldPass& h) {
    const size_t index = (size_t)pass_index_of(h.index);
    const auto& passes = model->passes();
    int reported = 0;
    auto report = [&](const std::string& s) {
      if (reported++ < 8) env.error(s);
    };
    if (index >= passes.size()) {
      report(strf("pass descriptor %d (number %d, %d primitives) beyond the model's passes", h.index, h.desc.number,
                  h.desc.prims));
      return;
    }
    const md::Pass& pass = passes[index];
    ++passes_checked;
    const FaultDescriptor& d = h.desc;
    if (d.number != pass.number || d.buffer != pass.buffer || d.first != pass.first || d.last != pass.last ||
        d.prims != (int)pass.prims.size() || d.base != pass.base) {
      report(strf("pass descriptor: seen number %d buffer %d first %d last %d prims %d base 0x%08x; expected %d %d %d "
                  "%d %zu 0x%08x",
                  d.number, d.buffer, (int)d.first, (int)d.last, d.prims, d.base, pass.number, pass.buffer,
                  (int)pass.first, (int)pass.last, pass.prims.size(), pass.base));
    }
    for (int i = 0; i < 10; ++i) {
      if (d.rt[i] != pass.rt.words[i])
        report(strf("pass %d descriptor rt word %d: seen 0x%08x, expected 0x%08x", pass.number, 12 + i, d.rt[i],
                    pass.rt.words[i]));
    }
    // a pass one of whose writes failed is aborted, never handed over
    if (write_error[d.buffer] && write_error[d.buffer] <= d.cycle)
      report(strf("pass %d handed over in buffer %d %llu cycles after a write into that buffer was answered with an "
                  "error",
                  pass.number, d.buffer, (unsigned long long)(d.cycle - write_error[d.buffer])));
    // every record beat of the pass written to its own buffer since the
    // buffer was last released
    int unwritten = 0;
    for (int id = 0; id < d.prims; ++id) {
      for (uint32_t beat = 0; beat < 2; ++beat) {
        const uint32_t off = 64u * (uint32_t)id + 32u * beat;
        if (written[d.buffer].count(off)) continue;
        if (unwritten++ < 4)
          report(strf("pass %d buffer %d: record %d beat %u never written since the buffer was released%s", pass.number,
                      d.buffer, id, beat, written[d.buffer ^ 1].count(off) ? " (the other buffer got that offset)" : ""));
      }
    }
    for (int id = 0; id < (int)pass.prims.size() && id < d.prims; ++id) {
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
    if (dump) {
      std::string seen, want;
      for (int id = 0; id < d.prims && id < 40; ++id)
        seen += strf(" %u.%u", (uint32_t)(mem.read32(pass.record_address(id) + 32) >> 24),
                     mem.read32(pass.record_address(id) + 32) & 0xffffffu);
      for (int id = 0; id < (int)pass.prims.size() && id < 40; ++id)
        want += strf(" %u.%u", pass.prims[id].draw_in_frame, pass.prims[id].prim_in_draw);
      env.info(strf("pass %d (draw.primitive) block:%s", pass.number, seen.c_str()));
      env.info(strf("pass %d (draw.primitive) model:%s", pass.number, want.c_str()));
    }
    if (!h.read_rows) return;
    const int groups = build.groups();
    size_t fine_words = 0;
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
        int tx, ty;
        tile_of(row, k, &tx, &ty);
        if (seen != expect)
          report(strf("pass %d tile %d,%d: coarse word seen 0x%08x, expected 0x%08x", pass.number, tx, ty, seen, expect));
        for (int g = 0; g < groups; ++g) {
          if (!((expect >> g) & 1u)) continue;
          ++fine_words;
          const uint64_t v = mem.read64(pass.fine_address(build, g, row) + 8u * (uint32_t)k);
          const uint64_t w = pass.fine_word(build, tx, ty, g);
          if (v != w)
            report(strf("pass %d tile %d,%d group %d: fine word seen %016llx, expected %016llx", pass.number, tx, ty,
                        g, (unsigned long long)v, (unsigned long long)w));
        }
      }
    }
    if (verbose)
      env.info(strf("pass %d (buffer %d, %d primitives, %zu state records, %zu fine words) matches the model",
                    pass.number, pass.buffer, d.prims, pass.state_records.size(), fine_words));
  }
#endif

  // starts a segment: the block has been reset or its fault cleared, or has
  // finished everything before without a fault, and its next pass takes the
  // number and buffer given
  void begin_segment(int number, int buffer, const md::StateVector* carry) {
    const md::StateVector state = carry ? *carry : md::StateVector{};
    new_model_at(number, buffer, carry ? &state : nullptr);
#if CHD_FAULT_TOP
    shader_log_base = shader->log.size();
#endif
#if !CHD_FAULT_TOP
    backend->clear_counts();
#endif
    passes_checked = 0;
  }

  void submit_segment(const Scene& s, size_t beat_limit = ~(size_t)0) {
    submit(s, true, beat_limit);
  }

#if CHD_FAULT_TOP
  std::set<std::tuple<uint32_t, uint32_t, uint32_t, uint32_t>> windows_added;

  void add_rows(uint32_t base, uint32_t pitch, uint32_t row_bytes, int rows, int granule, const char* name) {
    if (!windows_added.insert(std::make_tuple(base, pitch, row_bytes, (uint32_t)rows)).second) return;
    for (int y = 0; y < rows; ++y) {
      const uint64_t lo = base + (uint64_t)y * pitch;
      be_axi->allow_writes(lo, lo + row_bytes, name, granule);
    }
  }

  // every surface a frame with this render-target state may write
  void add_rt_windows(const md::RtState& rt) {
    const int w = rt.width(), h = rt.height(), bytes = rt.pixel_bytes();
    add_rows(rt.color_base(), rt.color_pitch(), (uint32_t)(w * bytes), h, bytes, "colour");
    const uint32_t sc = rt.sample_pitch(build, bytes), sd = rt.sample_pitch(build, 4);
    add_rows(rt.scratch_color_base(), sc, (uint32_t)(w * build.samples * bytes), h, bytes, "scratch colour");
    add_rows(rt.scratch_depth_base(), sd, (uint32_t)(w * build.samples * 4), h, 4, "scratch depth");
    if (rt.depth_store()) add_rows(rt.depth_base(), sd, (uint32_t)(w * build.samples * 4), h, 4, "depth");
  }

  void add_model_windows() {
    for (const auto& f : model->frames()) add_rt_windows(f.rt);
  }

  void add_target_windows(const TargetSetup& t) {
    md::RtState rt;
    const std::vector<uint32_t> w = t.words();
    for (int i = 0; i < 10; ++i) rt.words[i] = w[12 + i];
    add_rt_windows(rt);
  }

  bool check_surface(const md::Surface& s, int bytes, const char* name, int frame) {
    if (!s.valid) return true;
    uint64_t bad = 0;
    int shown = 0;
    s.for_each_byte([&](uint32_t addr, uint8_t want) {
      const uint8_t got = mem.read8(addr);
      if (got == want) return;
      ++bad;
      if (shown < 4) {
        ++shown;
        const uint32_t off = addr - s.base;
        env.error(strf("frame %d %s: pixel %u,%u byte %u seen 0x%02x, expected 0x%02x", frame, name,
                       (off % s.pitch) / (uint32_t)bytes, off / s.pitch, (off % s.pitch) % (uint32_t)bytes, got, want));
      }
    });
    if (bad > (uint64_t)shown) env.error(strf("frame %d %s: %llu bytes differ in all", frame, name, (unsigned long long)bad));
    return bad == 0;
  }
#endif

  // --------------------------------------------------------------- waiting

  // runs until every pass and frame the model expects of the segment is done
  // and the block is idle with the ring empty
  bool wait_done(uint64_t max_cycles, const std::string& what) {
    const uint64_t start = env.cycle;
    const int passes = (int)model->passes().size() - seg_pass;
    int frames = 0;
    for (size_t i = (size_t)seg_frame; i < model->frames().size(); ++i) frames += model->frames()[i].ended ? 1 : 0;
    uint32_t status = 0, irq = 0, fc = 0;
    while (!env.stopped()) {
      env.ticks(100);
#if CHD_FAULT_TOP
      const bool quiet = stream->pending() == 0 && shader->answerable_count() == 0;
#else
      const bool quiet = stream->pending() == 0 && backend->released >= passes && backend->idle();
#endif
      if (quiet) {
        status = rd(reg::kStatus);
        irq = rd(reg::kIrqStatus);
        fc = rd(reg::kFrameCount) - frame_base;
        if ((status & reg::kStatusIdle) && (irq & reg::kIrqRingEmpty) && fc >= (uint32_t)frames) {
          env.ticks(10);
          return true;
        }
        if (status & reg::kStatusFault) {
          const Record r = read_record();
          env.error(strf("%s: unexpected fault, %s", what.c_str(), r.text().c_str()));
          return false;
        }
      }
      if (env.cycle - start > max_cycles) {
        env.error(strf("%s: not done after %llu cycles (STATUS 0x%x IRQ_STATUS 0x%x CONTROL 0x%x RING_HEAD 0x%x "
                       "RING_TAIL 0x%x, %u of %d frames, %d passes expected); outstanding: %s",
                       what.c_str(), (unsigned long long)max_cycles, status, irq, rd(reg::kControl), rd(reg::kRingHead),
                       rd(reg::kRingTail), fc, frames, passes, env.outstanding().c_str()));
#if !CHD_FAULT_TOP
        env.info(strf("back end: %d descriptors taken, %d released; fe_pass_valid %d fe_abort %d; CNT_PRIMS +%u "
                      "CNT_PASSES +%u; stream beats taken %llu",
                      backend->accepted, backend->released, (int)top->fe_pass_valid, (int)top->fe_abort,
                      rd(reg::kCntPrims) - count_base[0], rd(reg::kCntPasses) - count_base[7],
                      (unsigned long long)stream->accepted()));
#endif
        return false;
      }
    }
    return false;
  }

  // after wait_done: the segment's counters, frames and passes against the model
  void check_segment(const std::string& what) {
    if (env.stopped()) return;
#if CHD_FAULT_TOP
    // the pass number also shows in the shader's colours, so this only names the cause
    if (shader->log.size() > shader_log_base) {
      const uint32_t seen = shader->log[shader_log_base].pass;
      bool known = false;
      for (size_t i = (size_t)seg_pass; i < model->passes().size(); ++i) known = known || (uint32_t)model->passes()[i].number == seen;
      if (!known)
        env.error(strf("%s: first shader request of the segment in pass %u, which the model does not have (first pass %d)",
                       what.c_str(), seen, seg_first_number));
    }
    // memory holds the last frame written to a surface, so earlier frames
    // that share its bytes are not compared
    std::vector<std::pair<uint64_t, uint64_t>> claimed;
    for (size_t i = model->frames().size(); i-- > (size_t)seg_frame;) {
      const md::Frame& f = model->frames()[i];
      if (!f.ended || !f.color.valid) continue;
      const uint64_t lo = f.color.base, hi = lo + (uint64_t)f.color.pitch * (uint64_t)f.color.rows;
      bool overlap = false;
      for (const auto& c : claimed) overlap |= lo < c.second && c.first < hi;
      claimed.push_back({lo, hi});
      if (overlap) continue;
      if (!check_surface(f.color, f.rt.pixel_bytes(), "colour", (int)i)) {
        for (int pi : f.passes) {
          const md::Pass& p = model->passes()[(size_t)pi];
          for (size_t k = 0; k < p.state_records.size() && k < 6; ++k)
            env.info(strf("frame %zu pass %d state record %zu: %s", i, p.number, k, hex256(p.state_records[k]).c_str()));
        }
      }
      if (f.depth.valid) check_surface(f.depth, 4, "depth", (int)i);
    }
#else
    const int passes = (int)model->passes().size() - seg_pass;
    if (passes_checked != passes)
      env.error(strf("%s: %d passes handed over and checked, the model has %d", what.c_str(), passes_checked, passes));
#endif
    check_counters(what);
    int frames = 0;
    for (size_t i = (size_t)seg_frame; i < model->frames().size(); ++i) frames += model->frames()[i].ended ? 1 : 0;
    const uint32_t fc = rd(reg::kFrameCount) - frame_base;
    if (fc != (uint32_t)frames) env.error(strf("%s: FRAME_COUNT grew by %u, expected %d", what.c_str(), fc, frames));
    // no record is added and the lost count stays as it was
    const uint32_t fs = rd(reg::kFaultStatus);
    if (fs != fault_status_base)
      env.error(strf("%s: FAULT_STATUS 0x%x after a run without faults, 0x%x before it", what.c_str(), fs,
                     fault_status_base));
    const uint32_t head = rd(reg::kRingHead);
    if (head != ring_tail) env.error(strf("%s: RING_HEAD 0x%x at the end, RING_TAIL 0x%x", what.c_str(), head, ring_tail));
  }

  // the counters' growth over the segment against the model's
  void check_counters(const std::string& what) {
    const md::Counters& c = model->counters();
    const md::Counters& b = model_count_base;
    const uint32_t want[8] = {c.prims - b.prims,         c.nan - b.nan,   c.culled - b.culled, c.clipped - b.clipped,
                              c.zero_area - b.zero_area, c.face - b.face, c.off_target - b.off_target,
                              c.passes - b.passes};
    static const char* names[8] = {"CNT_PRIMS", "CNT_NAN",  "CNT_CULLED",     "CNT_CLIPPED",
                                   "CNT_ZERO_AREA", "CNT_FACE", "CNT_OFF_TARGET", "CNT_PASSES"};
    for (int i = 0; i < 8; ++i) {
      const uint32_t got = rd(reg::kCntPrims + 4 * i) - count_base[i];
      if (got != want[i]) env.error(strf("%s: %s grew by %u, the model counts %u", what.c_str(), names[i], got, want[i]));
    }
  }

  Record read_record() {
    Record r;
    r.status = rd(reg::kFaultStatus);
    const uint32_t code = rd(reg::kFaultCode);
    r.code = code & 0xff;
    r.pass = (code >> 8) & 0xff;
    r.context = rd(reg::kFaultContext);
    r.prim = rd(reg::kFaultPrim);
    r.addr = rd(reg::kFaultAddr);
    return r;
  }

  bool matches(const Record& r, const Expect& e) const {
    if (r.code != e.code || (!e.any_context && r.context != setup.context)) return false;
    if (!e.addrs.empty() && std::find(e.addrs.begin(), e.addrs.end(), r.addr) == e.addrs.end()) return false;
    if (!e.passes.empty() && std::find(e.passes.begin(), e.passes.end(), (int)r.pass) == e.passes.end()) return false;
    if (!e.prims.empty() && std::find(e.prims.begin(), e.prims.end(), r.prim) == e.prims.end()) return false;
    return true;
  }

  std::string expect_text(const Expect& e) const {
    return strf("code %u (%s) pass %s context 0x%x prim %s addr %s", e.code, code_name(e.code), list_of(e.passes).c_str(),
                setup.context, hex_list(e.prims).c_str(), hex_list(e.addrs).c_str());
  }

  // the model's first fault as an expectation; faults of cmd and clip are
  // raised in ring order, so the pass they name is the model's
  Expect model_expect() const {
    Expect e;
    const md::Fault& f = model_fault();
    e.code = f.code;
    e.addrs.push_back(f.addr);
    e.addrs.insert(e.addrs.end(), f.alt_addr.begin(), f.alt_addr.end());
    e.passes = {f.pass};
    e.prims.push_back(f.prim);
    return e;
  }

  // a front-end bus error on a burst of a pass region: every pass of the
  // segment in the burst's buffer that holds the item at its address, each
  // with the primitive the burst names (the lowest record it writes, the
  // primitive after its first state record, or 64 g for its first segment)
  std::vector<Expect> region_expects(uint32_t addr) const {
    std::vector<Expect> v;
    for (size_t i = (size_t)seg_pass; i < model->passes().size(); ++i) {
      const md::Pass& p = model->passes()[i];
      if (addr < p.base || addr >= p.base + build.region_bytes()) continue;
      const uint32_t off = addr - p.base;
      int prim = -1;
      if (off < build.state_offset()) {
        if (off / 64 < p.prims.size()) prim = (int)(off / 64);
      } else if (off < build.fine_offset()) {
        const int index = (int)((off - build.state_offset()) / 32);
        for (size_t id = 0; id < p.prims.size() && prim < 0; ++id)
          if (p.prims[id].state_index == index) prim = (int)id;
      } else {
        const int segment = (int)((off - build.fine_offset()) / 64);
        const int g = segment / build.blocks(), block = segment % build.blocks();
        bool used = false;
        for (int k = 0; k < 8; ++k) {
          const int tx = (block % build.blocks_x()) * 4 + k % 4, ty = (block / build.blocks_x()) * 2 + k / 4;
          used = used || p.fine_word(build, tx, ty, g) != 0;
        }
        if (used) prim = 64 * g;
      }
      if (prim < 0) continue;
      Expect e;
      e.code = 7;
      e.addrs = {addr};
      e.passes = {p.number};
      e.prims = {(uint32_t)prim};
      v.push_back(e);
    }
    return v;
  }

  // after a fault: the abort ends within 2,000 cycles with the block idle,
  // STATUS and IRQ_STATUS show it, nothing is outstanding on the masters,
  // and the oldest record is one of those expected
  bool await_fault(const std::vector<Expect>& expects, uint64_t max_cycles, Record* out = nullptr,
                   uint64_t* fault_cycle = nullptr) {
    const std::string what = expects.empty() ? std::string("fault") : expects[0].what;
    if (!env.run_until([&] { return probe->irq_rise != 0; }, max_cycles, what + ": fault interrupt")) return false;
    // fe_abort rises with the fault; without it the fault came after the
    // last poll that found no record, and no later than an injected response,
    // so the time taken is over- rather than underestimated
    uint64_t t = probe->abort_rise;
    if (!t) {
      t = probe->clear_before;
      for (const Expect& e : expects) {
        if (e.exact && e.earliest && e.earliest < t) t = e.earliest;
      }
      for (const Expect& e : expects) {
        if (!e.exact && e.earliest && t < e.earliest) t = e.earliest;
      }
    }
    if (!t || t > probe->irq_rise) t = probe->irq_rise;
    const uint64_t took = probe->irq_rise - t;
    abort_cycles_max = std::max(abort_cycles_max, took);
    if (fault_cycle) *fault_cycle = t;
    if (took > 2000)
      env.error(strf("%s: the abort took %llu cycles from the fault (cycle %llu) to the interrupt", what.c_str(),
                     (unsigned long long)took, (unsigned long long)t));
    probe->disarm();
    const uint32_t status = rd(reg::kStatus);
    if (!(status & reg::kStatusDraining))
      env.error(strf("%s: STATUS 0x%x after the abort without draining, which holds until the clear", what.c_str(),
                     status));
    if ((rd(reg::kControl) & 1u) && !control_poked)
      env.error(what + ": CONTROL.enable still set after the fault, which clears it");
    if ((status & (reg::kStatusFault | reg::kStatusIdle)) != (reg::kStatusFault | reg::kStatusIdle) ||
        (status & reg::kStatusBusy)) {
      // how long it stays so, and whether clip is discarding beats meanwhile
      const uint64_t from = env.cycle, beats = stream->accepted();
      uint32_t later = status;
      while (!env.stopped() && env.cycle - from < 5000 && (later & (reg::kStatusBusy | reg::kStatusIdle)) != reg::kStatusIdle)
        later = rd(reg::kStatus);
      env.error(strf("%s: STATUS 0x%x %llu cycles after the fault interrupt, expected fault and idle, not busy; it "
                     "reads 0x%x %llu cycles later, %llu stream beats discarded in between (%zu still queued)",
                     what.c_str(), status, (unsigned long long)(from - probe->irq_rise), later,
                     (unsigned long long)(env.cycle - from), (unsigned long long)(stream->accepted() - beats),
                     stream->pending()));
    }
    const uint32_t irq = rd(reg::kIrqStatus);
    if (!(irq & reg::kIrqFault)) env.error(strf("%s: IRQ_STATUS 0x%x without fault", what.c_str(), irq));
    for (AxiSlave* s : masters()) {
      if (!s->quiet()) env.error(strf("%s: %s has bursts outstanding with the block idle: %s", what.c_str(),
                                      s->name().c_str(), s->outstanding().c_str()));
    }
#if !CHD_FAULT_TOP
    if (!backend->idle()) env.error(what + ": the back end still holds a pass after the abort");
#endif
    const Record r = read_record();
    if (out) *out = r;
    if (r.held() < 1) {
      env.error(strf("%s: FAULT_STATUS 0x%x holds no record", what.c_str(), r.status));
      return false;
    }
    bool ok = false;
    for (const Expect& e : expects) ok = ok || matches(r, e);
    if (!ok && !expects.empty()) {
      std::string want;
      for (const Expect& e : expects) want += (want.empty() ? "" : " or ") + expect_text(e);
      env.error(strf("%s: fault record %s; expected %s", what.c_str(), r.text().c_str(), want.c_str()));
    }
    if (verbose) env.info(strf("%s: %s, abort %llu cycles", what.c_str(), r.text().c_str(), (unsigned long long)took));
    return ok;
  }

  // software's side of a fault: drain the vertex source, drop the records,
  // clear the fault; the caller then programs the ring and restarts. While
  // clip discards the beats STATUS reads fault, idle and draining on every
  // read, never busy
  void recover(bool flush_source) {
    const uint64_t beats = stream->pending();
    if (flush_source) stream->flush(false);
    const uint32_t want = reg::kStatusFault | reg::kStatusIdle | reg::kStatusDraining;
    uint32_t first_bad = 0;
    int bad = 0, reads = 0;
    const uint64_t start = env.cycle;
    while (stream->pending() && !env.stopped()) {
      const uint32_t status = rd(reg::kStatus);
      ++reads;
      if (status != want && !bad++) first_bad = status;
      if (env.cycle - start > 200000) {
        env.error(strf("the block took %llu of %llu queued stream beats in 200,000 cycles during the fault",
                       (unsigned long long)(beats - stream->pending()), (unsigned long long)beats));
        stream->flush(true);
        break;
      }
    }
    if (bad)
      env.error(strf("STATUS 0x%x on %d of %d reads while clip discarded %llu beats, expected 0x%x (fault, idle, "
                     "draining)",
                     first_bad, bad, reads, (unsigned long long)beats, want));
    const uint32_t status = rd(reg::kStatus);
    if (!(status & reg::kStatusFault)) env.error(strf("STATUS 0x%x lost fault before the clear", status));
    // popping leaves the lost count alone; the clear zeroes it and keeps the records
    const uint32_t before = rd(reg::kFaultStatus);
    for (int n = (int)(before & 0xf), i = 0; n > 0 && i < 10 && !env.stopped(); ++i) {
      wr(reg::kFaultPop, 0x1234);
      const uint32_t fs = rd(reg::kFaultStatus);
      const int m = (int)(fs & 0xf);
      if (m != n - 1) env.error(strf("FAULT_POP: %d records held before, %d after", n, m));
      if ((fs & 0xff00u) != (before & 0xff00u))
        env.error(strf("FAULT_POP changed the lost count: FAULT_STATUS 0x%x, 0x%x before", fs, before));
      n = m;
    }
    if ((rd(reg::kControl) & 1u) && !control_poked) env.error("CONTROL.enable set before the fault clear");
    uint32_t resp = wr(reg::kControl, 2);
    if (resp) env.error(strf("CONTROL fault clear answered %u", resp));
    // with the source drained and fetching disabled by the fault, nothing is left to do
    const uint32_t after = rd(reg::kStatus);
    if (after != reg::kStatusIdle) {
      const uint64_t from = env.cycle;
      env.run_until([&] { return rd(reg::kStatus) == reg::kStatusIdle; }, 5000, "STATUS idle after the fault clear");
      env.error(strf("STATUS 0x%x after CONTROL.fault_clear with the source drained, expected 0x2 (idle); idle %llu "
                     "cycles later",
                     after, (unsigned long long)(env.cycle - from)));
    }
    if (rd(reg::kControl) & 2u) env.error("CONTROL.fault_clear reads back as one");
    const uint32_t fs = rd(reg::kFaultStatus);
    if (fs != 0) env.error(strf("FAULT_STATUS 0x%x after popping every record and the clear, expected 0", fs));
    resp = wr(reg::kIrqStatus, 7);
    if (resp) env.error(strf("IRQ_STATUS write answered %u", resp));
    if (rd(reg::kIrqStatus) & reg::kIrqFault) env.error("IRQ_STATUS.fault survives a write of one");
    for (AxiSlave* s : masters()) s->error_rules.clear();
    // the abort freed both buffers
    for (int i = 0; i < 2; ++i) {
      written[i].clear();
      write_error[i] = 0;
    }
    env.ticks(3);
    if (top->irq) env.error("irq high after the fault clear with IRQ_STATUS cleared");
    probe->irq_rise = 0;
    control_poked = false;
    if (verbose) env.info(strf("fault cleared at cycle %llu, STATUS 0x%x", (unsigned long long)env.cycle, after));
  }

  // restarts after recover(): new ring pointers and a new frame from the
  // reset state, whose first pass is number 0 in buffer 0
  void restart(const Scene& s, const std::string& what) {
    setup.ring_head = (uint32_t)env.rng.range(0, setup.ring_size / 4 - 1) * 4;
    program();
    snapshot_counters();
    begin_segment(0, 0, nullptr);
    submit_segment(s);
    if (wait_done(2000000, what + " restart")) check_segment(what + " restart");
    ++restarts;
  }

  Env env;
  VerilatedContext* context = nullptr;
  Dut* top = nullptr;
  Memory mem;
  AxiSlave* fe_axi = nullptr;
  AxiSlave* be_axi = nullptr;
  AxilDriver* regs = nullptr;
  StreamDriver* stream = nullptr;
  FaultProbe* probe = nullptr;
#if CHD_FAULT_TOP
  ShaderModel* shader = nullptr;
  size_t shader_log_base = 0;
#else
  FaultBackEnd* backend = nullptr;
#endif
  md::Build build;
  Setup setup;
  std::unique_ptr<md::Model> model;
  int row_words = 8;
  uint32_t ring_tail = 0;
  std::set<uint32_t> boundaries;
  std::vector<uint32_t> heads_seen;

  // the current segment: from a reset or a fault clear on
  int seg_pass = 0;
  int seg_frame = 0;
  int fault_base = 0;
  int seg_first_number = 0;
  int seg_first_buffer = 0;
  md::Counters model_count_base;
  uint32_t count_base[8] = {0};
  uint32_t frame_base = 0;
  uint32_t fault_status_base = 0;
  bool control_poked = false;  // CONTROL written by a register poke during the run
  int passes_checked = 0;

  uint64_t abort_cycles_max = 0;
  int restarts = 0;
  bool verbose = true;
  bool dump = false;
  std::set<uint32_t> written[2];  // record offsets written per buffer since its release
  uint64_t write_error[2] = {0, 0};  // first error response on a write into the buffer since then
  int surfaces = 0;
};

// ------------------------------------------------------------ scene pieces

// render target of a test: the whole 2048x2048 range for the front end,
// a small target for the whole block
TargetSetup target_for(FaultBench& b, int index) {
  TargetSetup t;
  Rng& rng = b.env.rng;
#if CHD_FAULT_TOP
  t.width = (int)rng.range(24, 96);
  t.height = (int)rng.range(16, 80);
  t.format = (int)rng.range(0, 2);
#else
  t.width = rng.chance(0.5) ? 2048 : (int)rng.range(100, 2048);
  t.height = rng.chance(0.5) ? 2048 : (int)rng.range(100, 2048);
  t.format = (int)rng.range(0, 2);
#endif
  if (b.env.args.has("width")) t.width = (int)b.env.args.num("width", 2048);
  if (b.env.args.has("height")) t.height = (int)b.env.args.num("height", 2048);
  if (b.env.args.has("format")) t.format = (int)b.env.args.num("format", 0);
  // every target of a run gets surfaces of its own
  (void)index;
  const uint32_t base = kSurfaceBase + (uint32_t)(b.surfaces++ % 160) * 0x00800000u;
  t.color_base = base;
  t.depth_base = base + 0x00200000;
  t.scratch_color_base = base + 0x00400000;
  t.scratch_depth_base = base + 0x00600000;
  return t;
}

void triangles(Scene& s, Rng& rng, const TargetSetup& t, int n, double size) {
  std::vector<md::Beat> list;
  for (int i = 0; i < n; ++i) {
    md::Beat tri[3];
    random_triangle(rng, t.width, t.height, size, tri, 4.0);
    if (rng.chance(0.5)) std::swap(tri[1], tri[2]);
    list.insert(list.end(), tri, tri + 3);
  }
  s.draw(kTriList, list);
}

// a frame that must render exactly: full state (all but word 0 when the
// raster word is carried across a fault), a few draws, END_FRAME
Scene clean_frame(FaultBench& b, const TargetSetup& t, int draws, bool skip_raster = false) {
  Scene s;
  std::vector<uint32_t> w = t.words();
  if (skip_raster) s.set_state(1, std::vector<uint32_t>(w.begin() + 1, w.end()));
  else s.set_state(0, w);
  Rng& rng = b.env.rng;
#if CHD_FAULT_TOP
  const double size = 40.0;
#else
  const double size = 300.0;
#endif
  const double size_arg = b.env.args.real("size", size);
  for (int i = 0; i < draws; ++i) {
    if (rng.chance(0.4)) s.set_word(1, 1u | (1u << 3) | (1u << 4) | ((uint32_t)rng.range(0, 1) << 0));
    triangles(s, rng, t, (int)rng.range(3, 25), size_arg);
  }
  if (b.env.args.has("dump")) {
    b.env.info(strf("frame %dx%d format %d, %zu beats", t.width, t.height, t.format, s.beats.size()));
    for (size_t i = 0; i + 2 < s.beats.size(); i += 3) {
      std::string line;
      for (int k = 0; k < 3; ++k) {
        const md::Model::VertexResult r = b.model->transform(s.beats[i + k]);
        line += strf(" (%.2f,%.2f)", r.screen.x / 256.0, r.screen.y / 256.0);
      }
      b.env.info("  tri" + line);
    }
  }
  s.end_frame();
  return s;
}

// ------------------------------------------------------------------ tests

// runs a clean frame from the current state and checks it
bool run_clean(FaultBench& b, const TargetSetup& t, const std::string& what, bool new_segment = true) {
  if (new_segment) {
    const auto next = b.model_next();
    b.snapshot_counters();
    b.begin_segment(next.first, next.second, &b.model->state());
  }
#if CHD_FAULT_TOP
  b.add_target_windows(t);
  b.shader_log_base = b.shader->log.size();
#endif
  b.submit_segment(clean_frame(b, t, 2));
  if (!b.wait_done(2000000, what)) return false;
  b.check_segment(what);
  return true;
}

// submits a scene that must fault as the model predicts, checks the record
// and the abort, recovers and restarts with a clean frame. Faults of the
// command stream and framing faults are raised in ring order, so the log
// holds that one record, the counters hold exactly the work ahead of it, and
// RING_HEAD rests on a faulting packet. The restart leaves RASTER out when
// skip_raster is set, and must then draw with its reset value.
void fault_case(FaultBench& b, const Scene& s, const std::string& what, bool separate, bool skip_raster = false) {
  Rng& rng = b.env.rng;
  if (separate) {
    // everything before has finished, so the block's pass count is the model's
    const auto next = b.model_next();
    b.snapshot_counters();
    b.begin_segment(next.first, next.second, &b.model->state());
  }
  b.probe->arm();
  b.submit_segment(s);
  if (!b.model_faulted()) {
    b.env.error(what + ": test scene does not fault in the model");
    return;
  }
  Expect e = b.model_expect();
  e.what = what;
  Record r;
  b.await_fault({e}, 400000, &r);
  if (b.env.stopped()) return;
  if (r.held() != 1 || r.lost() != 0)
    b.env.error(strf("%s: FAULT_STATUS 0x%x, expected the one record and none lost", what.c_str(), r.status));
  if (e.code <= 4) b.check_counters(what + " at the fault");
  if (e.code <= 3) {
    const uint32_t head = b.rd(reg::kRingHead);
    if (head != b.model_fault().packet_offset)
      b.env.error(strf("%s: RING_HEAD 0x%x after the fault, expected 0x%x, the faulting packet", what.c_str(), head,
                       b.model_fault().packet_offset));
  }
  b.recover(true);
  TargetSetup t = target_for(b, (int)rng.range(0, 63));
#if CHD_FAULT_TOP
  b.add_target_windows(t);
#endif
  b.restart(clean_frame(b, t, 2, skip_raster), what);
}

// the pieces every fault case starts from
Scene frame_prefix(FaultBench& b, const TargetSetup& t, int draws) {
  Scene s;
  s.set_state(0, t.words());
  for (int i = 0; i < draws; ++i) triangles(s, b.env.rng, t, (int)b.env.rng.range(2, 10), 80.0);
  return s;
}

int test_illegal_opcode(FaultBench& b) {
  const uint32_t ops[] = {0x04, 0x05, 0x10, 0x7f, 0x80, 0xfe, 0xff};
  int i = 0;
  for (uint32_t op : ops) {
    TargetSetup t = target_for(b, i);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool in_frame = (i++ % 2) == 1;
    Scene s = in_frame ? frame_prefix(b, t, 2) : Scene();
    s.packet({op | ((uint32_t)b.env.rng.range(0, 0xffffff) << 8)});
    s.end_frame();
    fault_case(b, s, strf("opcode 0x%02x%s", op, in_frame ? " in a frame" : ""), true);
  }
  return b.env.finish();
}

int test_reserved_header(FaultBench& b) {
  struct Case {
    uint32_t header;
    std::vector<uint32_t> payload;
    const char* name;
  } cases[] = {
      {0x01000000u | (2u << 8), {0, 0}, "NOP [31:24]"},
      {0x80000000u, {}, "NOP [31]"},
      {0x01u | (0u << 8) | (1u << 16) | (1u << 24), {0}, "SET_STATE [31:24]"},
      {0x02u | (1u << 11), {3}, "DRAW [11]"},
      {0x02u | (1u << 31), {3}, "DRAW [31]"},
      {0x03u | (1u << 8), {}, "END_FRAME [8]"},
      {0x03u | (1u << 31), {}, "END_FRAME [31]"},
  };
  int i = 0;
  for (const Case& c : cases) {
    TargetSetup t = target_for(b, i);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool in_frame = (i++ % 2) == 0;
    Scene s = in_frame ? frame_prefix(b, t, 1) : Scene();
    std::vector<uint32_t> p{c.header};
    p.insert(p.end(), c.payload.begin(), c.payload.end());
    s.packet(p);
    s.end_frame();
    fault_case(b, s, strf("reserved header bits, %s", c.name), true);
  }
  return b.env.finish();
}

int test_past_tail(FaultBench& b) {
  struct Case {
    std::vector<uint32_t> dwords;  // the ring ends after these
    const char* name;
  } cases[] = {
      {{0x00u | (5u << 8), 1, 2}, "NOP of 5 with 2 written"},
      {{0x00u | (0xffffu << 8)}, "NOP of 65535 with none written"},
      {{0x01u | (0u << 8) | (3u << 16), 0, 0}, "SET_STATE of 3 with 2 written"},
      {{0x01u | (10u << 8) | (30u << 16), 0}, "SET_STATE of 30 past word 21 and past the tail"},
      {{0x02u}, "DRAW without its count"},
  };
  int i = 0;
  for (const Case& c : cases) {
    TargetSetup t = target_for(b, i);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool in_frame = (i++ % 2) == 1;
    Scene s = in_frame ? frame_prefix(b, t, 1) : Scene();
    s.dwords.insert(s.dwords.end(), c.dwords.begin(), c.dwords.end());
    s.packet_ends.push_back(s.dwords.size());
    fault_case(b, s, strf("packet past the tail, %s", c.name), true);
  }
  return b.env.finish();
}

int test_set_state_range(FaultBench& b) {
  struct Case {
    uint32_t first, count;
  } cases[] = {{20, 3}, {0, 23}, {5, 0}, {21, 2}, {22, 1}, {31, 1}, {255, 1}, {12, 11}};
  int i = 0;
  for (const Case& c : cases) {
    TargetSetup t = target_for(b, i);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool in_frame = (i++ % 2) == 1;
    Scene s = in_frame ? frame_prefix(b, t, 1) : Scene();
    std::vector<uint32_t> p{0x01u | (c.first << 8) | (c.count << 16)};
    const std::vector<uint32_t> w = t.words();
    for (uint32_t k = 0; k < c.count; ++k) p.push_back(w[(c.first + k) % 22]);
    s.packet(p);
    s.end_frame();
    fault_case(b, s, strf("SET_STATE first %u count %u", c.first, c.count), true);
  }
  return b.env.finish();
}

struct BadWord {
  int word;
  uint32_t value;
  const char* name;
};

std::vector<BadWord> bad_words(const TargetSetup& t) {
  const uint32_t need = (uint32_t)t.width * (uint32_t)t.bytes();
  return {
      {0, 3, "cull 3"},
      {0, 8, "RASTER [3]"},
      {0, 0x80000000u, "RASTER [31]"},
      {1, 0x80, "DEPTH [7]"},
      {2, 0x10000000u, "STENCIL [28]"},
      {3, 0x200, "STENCIL_OPS [9]"},
      {4, (5u << 1) | (0xfu << 23), "colour equation 5"},
      {4, (7u << 4), "alpha equation 7"},
      {4, (15u << 7), "source colour factor 15"},
      {4, (15u << 11), "destination colour factor 15"},
      {4, (15u << 15), "source alpha factor 15"},
      {4, (15u << 19), "destination alpha factor 15"},
      {4, (1u << 27), "BLEND [27]"},
      {5, 0x00007c00u, "BLEND_CONST R infinite"},
      {5, 0x7e000000u, "BLEND_CONST G NaN"},
      {6, 0x0000fc00u, "BLEND_CONST B minus infinity"},
      {6, 0x7c013c00u, "BLEND_CONST A NaN"},
      {7, 0x00ff, "POINT_SIZE below 1"},
      {7, 0x4001, "POINT_SIZE above 64"},
      {7, 0x10100, "POINT_SIZE [16]"},
      {8, 0x7f800000u, "VP_SCALE_X infinite"},
      {9, 0x7fc00000u, "VP_OFFSET_X NaN"},
      {10, 0xff800000u, "VP_SCALE_Y minus infinity"},
      {11, 0xffc00001u, "VP_OFFSET_Y NaN"},
      {12, t.size_word() | 0x800u, "RT_SIZE [11]"},
      {12, t.size_word() | 0x08000000u, "RT_SIZE [27]"},
      {13, 3, "RT_FORMAT 3"},
      {13, 8, "RT_FORMAT [3]"},
      {14, t.color_base | 0x20u, "RT_COLOR_BASE [5]"},
      {15, t.pitch() | 0x10u, "RT_COLOR_PITCH not a multiple of 32"},
      {15, (need - 1) / 32 * 32, "RT_COLOR_PITCH below width times bytes"},
      {15, 0x10000, "RT_COLOR_PITCH 2^16"},
      {16, t.depth_base | 0x1u, "RT_DEPTH_BASE [0]"},
      {17, t.scratch_color_base | 0x8u, "SCRATCH_COLOR_BASE [3]"},
      {18, t.scratch_depth_base | 0x20u, "SCRATCH_DEPTH_BASE [5]"},
  };
}

// every range-checked state word with a value out of range; the words ahead
// of it in the packet are applied, RASTER culling back faces among them, and
// the fault clear returns them to their reset values, which the restart sees
// for RASTER
int test_state_words(FaultBench& b) {
  const int only = (int)b.env.args.num("word", -1);
  int i = 0;
  TargetSetup t = target_for(b, 0);
  for (const BadWord& bw : bad_words(t)) {
    if (only >= 0 && bw.word != only) continue;
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool in_frame = (i++ % 2) == 1;
    Scene s = in_frame ? frame_prefix(b, t, 1) : Scene();
    // from RASTER up to the bad word, RASTER culling back faces
    std::vector<uint32_t> w = t.words();
    w[0] = 2;
    std::vector<uint32_t> words(w.begin(), w.begin() + bw.word);
    words.push_back(bw.value);
    if (bw.word + 1 < 22) words.push_back(w[bw.word + 1]);
    s.set_state(0, words);
    s.end_frame();
    fault_case(b, s, strf("state word %d, %s", bw.word, bw.name), true, bw.word > 0);
  }
  return b.env.finish();
}

// RT_COLOR_PITCH against the size and format held when it is written
int test_pitch(FaultBench& b) {
  for (int format = 0; format < 3; ++format) {
    TargetSetup t = target_for(b, format);
    t.format = format;
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    Scene s;
    std::vector<uint32_t> w = t.words();
    s.set_state(0, w);
    // a pitch that a later, larger size makes too small is not a fault
    TargetSetup wide = t;
    wide.width = std::min(2048, t.width * 2);
    s.set_word(12, wide.size_word());
    s.set_word(12, t.size_word());
    triangles(s, b.env.rng, t, 4, 30.0);
    // too small by one pixel for this format, checked against the size held now
    s.set_word(12, wide.size_word());
    const uint32_t need = (uint32_t)wide.width * (uint32_t)t.bytes();
    s.set_word(15, (need - 1) & ~31u);
    s.end_frame();
    fault_case(b, s, strf("RT_COLOR_PITCH 0x%x for width %d format %d", (need - 1) & ~31u, wide.width, format),
               true);
  }
  return b.env.finish();
}

int test_draw_bad(FaultBench& b) {
  struct Case {
    uint32_t topology, count;
    const char* name;
  } cases[] = {{6, 3, "topology 6"}, {7, 3, "topology 7"}, {0, 0, "beat count 0"},
               {1, 0x01000000u, "beat count 2^24"}, {2, 0xffffffffu, "beat count 2^32 - 1"}};
  int i = 0;
  for (const Case& c : cases) {
    TargetSetup t = target_for(b, i);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool in_frame = (i++ % 2) == 0;
    Scene s = in_frame ? frame_prefix(b, t, 2) : Scene();
    s.packet({0x02u | (c.topology << 8), c.count});
    s.end_frame();
    fault_case(b, s, strf("DRAW with %s", c.name), true);
  }
  return b.env.finish();
}

// a draw whose TLAST is early or missing; the rest of the stream, further
// draws included, is discarded until the fault is cleared
int test_framing(FaultBench& b) {
  Rng& rng = b.env.rng;
  for (int variant = 0; variant < 6; ++variant) {
    TargetSetup t = target_for(b, variant);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    Scene s = frame_prefix(b, t, variant % 2);
    std::vector<md::Beat> beats;
    const int count = (int)rng.range(6, 60);
    for (int k = 0; k < count; ++k) {
      md::Beat tri[3];
      if (k % 3 == 0) random_triangle(rng, t.width, t.height, 60.0, tri, 4.0);
      beats.push_back(tri[k % 3]);
    }
    std::string name;
    int k = 0;
    switch (variant) {
      case 0:
      case 1:
        k = (int)rng.range(0, count - 2);
        for (auto& x : beats) x.last = false;
        beats[k].last = true;
        name = strf("TLAST on beat %d of %d", k + 1, count);
        break;
      case 2:
        for (auto& x : beats) x.last = false;
        beats[0].last = true;
        name = strf("TLAST on the first beat of %d", count);
        break;
      default: {
        for (auto& x : beats) x.last = false;
        const int extra = variant - 3;
        for (int j = 0; j <= extra; ++j) {
          md::Beat x = beats[(size_t)j];
          x.last = j == extra;
          if (variant == 5 && j == 0) x.restart = true;
          beats.push_back(x);
        }
        name = strf("no TLAST on beat %d, then %d more through TLAST", count, extra + 1);
        break;
      }
    }
    s.packet({0x02u | ((uint32_t)(variant % 3) << 8), (uint32_t)count});
    s.beats.insert(s.beats.end(), beats.begin(), beats.end());
    // a further draw queued in the ring and on the stream
    triangles(s, rng, t, 10, 60.0);
    s.end_frame();
    fault_case(b, s, "stream framing, " + name, true);
  }
  return b.env.finish();
}

// the pass region fails the bin-window check: of the first pass, or of a
// later pass in buffer 1; nothing of the failing region is written
int test_bin_window(FaultBench& b) {
  const uint32_t region = b.build.region_bytes();
  for (int variant = 0; variant < 3; ++variant) {
    TargetSetup t = target_for(b, variant);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    Scene s;
    std::string name;
    const auto next = b.model_next();
    b.snapshot_counters();
    if (variant == 0) {
      b.setup.bin_lo = kPassBase0 + 0x1000;
      name = "buffer 0 starts below the window";
    } else if (variant == 1) {
      b.setup.bin_hi = kPassBase1 + region - 32;
      name = "buffer 1 ends past the window";
    } else {
      b.setup.bin_lo = kPassBase1 + region;
      b.setup.bin_hi = kPassBase1 + region + 0x100000;
      name = "both buffers outside the window";
    }
    // pass buffers restart at 0 only after reset or a fault; aim at the one wanted
    b.program();
    b.begin_segment(next.first, next.second, &b.model->state());
    if (variant != 2 && next.second == 1) s.end_frame();
    s.set_state(0, t.words());
    triangles(s, b.env.rng, t, 6, 60.0);
    s.end_frame();
    if (variant == 1) {
      triangles(s, b.env.rng, t, 6, 60.0);
      s.end_frame();
    }
    b.probe->arm();
    b.submit_segment(s);
    if (!b.model_faulted() || b.model_fault().code != 5) {
      b.env.error("bin window: test scene does not make the model fault with code 5");
      return b.env.finish();
    }
    Expect e = b.model_expect();
    e.what = "bin window, " + name;
    b.await_fault({e}, 400000);
    if (b.env.stopped()) break;
    b.recover(true);
    b.setup.bin_lo = kBinWinBase;
    b.setup.bin_hi = kBinWinLimit;
    TargetSetup t2 = target_for(b, 10 + variant);
#if CHD_FAULT_TOP
    b.add_target_windows(t2);
#endif
    b.restart(clean_frame(b, t2, 2), e.what);
  }
  return b.env.finish();
}

// SLVERR or DECERR on a ring read, a record write or a fine-segment write
int test_bus(FaultBench& b) {
  Rng& rng = b.env.rng;
  const std::string kind = b.env.args.str("kind", "ring");
  const uint32_t resp = (uint32_t)b.env.args.num("resp", 2);
  const int rounds = (int)b.env.args.num("rounds", 3);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    TargetSetup t = target_for(b, round);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool idle_start = kind == "ring" && round == 0;
    const bool states = kind == "state";
    // a clean frame first, so the error meets a block with history
    run_clean(b, t, strf("%s round %d, frame ahead", kind.c_str(), round));
    const int base_number = b.model_next().first;
    AxiErrorRule rule;
    rule.resp = resp;
    rule.count = 1;
    if (kind == "ring") {
      rule.requester = 0;
      rule.writes = false;
      rule.skip = idle_start ? 0 : (int)rng.range(1, 3);
    } else if (kind == "record") {
      rule.requester = 1;
      rule.reads = false;
      rule.skip = (int)rng.range(0, 12);
    } else if (kind == "lone_record") {
      // the only record writes of a one-triangle pass; the flush may not
      // hand the pass over once one of them has failed
      rule.requester = 1;
      rule.reads = false;
      rule.skip = (int)rng.range(0, 1);
    } else if (kind == "state") {
      // the state records of buffer 0
      rule.requester = 1;
      rule.reads = false;
      rule.lo = b.setup.pass_base[0] + b.build.state_offset();
      rule.hi = b.setup.pass_base[0] + b.build.fine_offset();
      rule.skip = (int)rng.range(0, 1);
    } else {
      rule.requester = 2;
      rule.reads = false;
      rule.skip = (int)rng.range(0, CHD_FAULT_TOP ? 2 : 40);
    }
    b.fe_axi->error_rules.push_back(rule);
    Scene s;
    s.set_state(0, t.words());
    if (kind == "lone_record") {
      std::vector<md::Beat> tri = {pixel_vertex(10, 10, 0.5, t), pixel_vertex(30, 12, 0.5, t),
                                   pixel_vertex(12, 28, 0.5, t)};
      s.draw(kTriList, tri);
    } else {
      for (int i = 0; i < 12; ++i) {
        s.nop((int)rng.range(0, 12));
        if (states) s.set_word(1, (uint32_t)rng.range(0, 7) | (1u << 3) | (1u << 4));
        triangles(s, rng, t, (int)rng.range(5, 30), 200.0);
        if (i % 5 == 4) s.end_frame();
      }
    }
    s.end_frame();
    b.snapshot_counters();
    const auto next = b.model_next();
    b.begin_segment(next.first, next.second, &b.model->state());
    b.probe->arm();
    b.submit_segment(s);
    if (!b.env.run_until([&] { return !b.fe_axi->error_events.empty(); }, 600000, "the injected bus error")) break;
    const AxiErrorEvent ev = b.fe_axi->error_events.front();
    b.fe_axi->error_events.clear();
    Expect e;
    e.code = 7;
    e.addrs = {(uint32_t)ev.addr};
    e.earliest = ev.cycle;
    e.exact = true;
    e.what = strf("%s %s of 0x%08llx", resp == 2 ? "SLVERR" : "DECERR", kind == "ring" ? "on a ring read" :
                  kind == "fine" ? "on a fine-segment write" : states ? "on a state-record write" : "on a record write",
                  (unsigned long long)ev.addr);
    std::vector<Expect> expects;
    if (kind == "ring") {
      e.prims = {kNoPrim};
      if (idle_start) e.passes = {base_number};
      expects.push_back(e);
    } else {
      // the pass that the burst belongs to and the primitive it names; the
      // front end's own bench also knows which pass binds into the buffer
      int number = -1;
#if !CHD_FAULT_TOP
      const int buffer = ev.addr >= kPassBase1 ? 1 : 0;
      for (size_t i = (size_t)b.pass_index_of(b.backend->accepted); i < b.model->passes().size() && number < 0; ++i) {
        if (b.model->passes()[i].buffer == buffer) number = b.model->passes()[i].number;
      }
#endif
      for (Expect x : b.region_expects((uint32_t)ev.addr)) {
        if (number >= 0 && x.passes[0] != number) continue;
        x.earliest = e.earliest;
        x.exact = true;
        x.what = e.what;
        expects.push_back(x);
      }
      if (expects.empty()) {
        b.env.error(strf("%s: no pass of the model writes that address", e.what.c_str()));
        break;
      }
    }
    Record r;
    b.await_fault(expects, 4000, &r);
    if (b.env.stopped()) break;
    b.env.info(strf("%s: record %s", e.what.c_str(), r.text().c_str()));
    b.recover(true);
    TargetSetup t2 = target_for(b, 20 + round);
#if CHD_FAULT_TOP
    b.add_target_windows(t2);
#endif
    b.restart(clean_frame(b, t2, 2), e.what);
  }
  return b.env.finish();
}

// every write burst of one requester errs: several faults in one abort; the
// first record is the first error and none is lost unseen
int test_multi_bus(FaultBench& b) {
  Rng& rng = b.env.rng;
  TargetSetup t = target_for(b, 1);
#if CHD_FAULT_TOP
  b.add_target_windows(t);
#endif
  AxiErrorRule rule;
  rule.requester = 2;
  rule.reads = false;
  rule.count = -1;
  rule.skip = (int)rng.range(0, 10);
  rule.resp = 3;
  b.fe_axi->error_rules.push_back(rule);
  AxiErrorRule records = rule;
  records.requester = 1;
  records.resp = 2;
  records.skip = (int)rng.range(10, 40);
  b.fe_axi->error_rules.push_back(records);
  Scene s;
  s.set_state(0, t.words());
  for (int i = 0; i < 6; ++i) triangles(s, rng, t, 40, 400.0);
  s.end_frame();
  const auto next = b.model_next();
  b.snapshot_counters();
  b.begin_segment(next.first, next.second, &b.model->state());
  b.probe->arm();
  b.submit_segment(s);
  if (!b.env.run_until([&] { return !b.fe_axi->error_events.empty(); }, 2000000, "the first bus error"))
    return b.env.finish();
  const AxiErrorEvent ev = b.fe_axi->error_events.front();
  Expect e;
  e.code = 7;
  e.addrs = {(uint32_t)ev.addr};
  e.earliest = ev.cycle;
  e.exact = true;
  e.what = "errors on every fine-segment and record write";
  std::vector<Expect> expects;
  for (Expect x : b.region_expects((uint32_t)ev.addr)) {
    x.earliest = e.earliest;
    x.exact = true;
    x.what = e.what;
    expects.push_back(x);
  }
  if (expects.empty()) expects.push_back(e);
  Record r;
  b.await_fault(expects, 4000, &r);
  if (b.env.stopped()) return b.env.finish();
  // every error response is a fault: logged in the order taken, or counted lost
  const std::vector<AxiErrorEvent> events = b.fe_axi->error_events;
  b.env.info(strf("%zu error responses taken by the block, %d records held, %d lost", events.size(), r.held(), r.lost()));
  if (r.held() + r.lost() != (int)events.size())
    b.env.error(strf("%zu bus errors, but FAULT_STATUS holds %d records and counts %d lost", events.size(), r.held(),
                     r.lost()));
  if (r.held() > 8) b.env.error(strf("FAULT_STATUS holds %d records, the FIFO has eight", r.held()));
  for (int i = 0; i < r.held() && i < (int)events.size() && !b.env.stopped(); ++i) {
    const Record x = b.read_record();
    bool ok = false;
    for (const AxiErrorEvent& other : events) {
      if (other.cycle != events[(size_t)i].cycle || other.addr != x.addr) continue;
      for (const Expect& want : b.region_expects((uint32_t)other.addr)) ok = ok || b.matches(x, want);
    }
    if (!ok)
      b.env.error(strf("record %d: %s, expected the error on 0x%08llx at cycle %llu with its pass and primitive", i,
                       x.text().c_str(), (unsigned long long)events[(size_t)i].addr,
                       (unsigned long long)events[(size_t)i].cycle));
    b.wr(reg::kFaultPop, 0);
  }
  b.fe_axi->error_events.clear();
  b.recover(true);
  TargetSetup t2 = target_for(b, 2);
#if CHD_FAULT_TOP
  b.add_target_windows(t2);
#endif
  b.restart(clean_frame(b, t2, 2), "multiple bus errors");
  return b.env.finish();
}

// a vertex stream that stops in mid-draw: no fault while WATCHDOG is 0, a
// watchdog fault once it is small
int test_watchdog(FaultBench& b) {
  Rng& rng = b.env.rng;
  const uint32_t period = (uint32_t)b.env.args.num("period", 400);
  for (int variant = 0; variant < 2 && !b.env.stopped(); ++variant) {
    TargetSetup t = target_for(b, variant);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool armed = variant == 1;
    b.setup.watchdog = armed ? period : 0;
    const auto next = b.model_next();
    b.program();
    b.snapshot_counters();
    b.begin_segment(next.first, next.second, &b.model->state());
    Scene s;
    s.set_state(0, t.words());
    triangles(s, rng, t, 40, 60.0);
    s.end_frame();
    const size_t stop = (size_t)rng.range(30, 90);
    b.probe->arm();
    b.submit(s, true, stop);
    b.env.run_until([&] { return b.stream->pending() == 0; }, 100000, "the stream up to the stop");
    const uint64_t last_beat = b.stream->last_accept_cycle();
    if (!armed) {
      b.env.ticks(4000);
      if (b.probe->irq_rise || (b.rd(reg::kFaultStatus) & 0xf))
        b.env.error("a fault with WATCHDOG 0 while the stream stopped for 4,000 cycles");
      const uint32_t status = b.rd(reg::kStatus);
      if ((status & reg::kStatusIdle) || !(status & reg::kStatusBusy))
        b.env.error(strf("STATUS 0x%x while a draw waits for its beats, expected busy", status));
      b.push_stream(s.beats, stop);
      if (b.wait_done(400000, "watchdog disabled")) b.check_segment("watchdog disabled");
      b.probe->disarm();
      continue;
    }
    Expect e;
    e.code = 10;
    e.addrs = {0};
    e.prims = {kNoPrim};
    e.passes = {b.model->passes()[(size_t)b.seg_pass].number};
    e.earliest = last_beat + period;
    e.what = strf("watchdog %u, stream stopped after beat %zu", period, stop);
    Record r;
    uint64_t fault_cycle = 0;
    b.await_fault({e}, 200000, &r, &fault_cycle);
    if (b.env.stopped()) break;
    if (b.probe->irq_rise < last_beat + period)
      b.env.error(strf("watchdog fault %llu cycles after the last beat, WATCHDOG is %u",
                       (unsigned long long)(b.probe->irq_rise - last_beat), period));
    const uint64_t quiet_from = std::max(last_beat, std::max(b.fe_axi->last_activity, b.be_axi ? b.be_axi->last_activity : 0));
    b.env.info(strf("watchdog fault logged by cycle %llu, %llu cycles after the last beat and %llu after the last "
                    "memory handshake",
                    (unsigned long long)b.probe->logged_by, (unsigned long long)(b.probe->logged_by - last_beat),
                    (unsigned long long)(b.probe->logged_by - std::min(quiet_from, b.probe->logged_by))));
    b.recover(true);
    b.setup.watchdog = 0;
    TargetSetup t2 = target_for(b, 9);
#if CHD_FAULT_TOP
    b.add_target_windows(t2);
#endif
    b.restart(clean_frame(b, t2, 2), e.what);
  }
  return b.env.finish();
}

// more faults than the FIFO holds: eight records kept in order across fault
// clears, a fault while they are held counted as lost, FAULT_POP drops the
// oldest and keeps the lost count, and the clear zeroes it
int test_lost(FaultBench& b) {
  const int faults = (int)b.env.args.num("faults", 11);
  std::vector<Record> want;
  const auto next = b.model_next();
  b.snapshot_counters();
  b.begin_segment(next.first, next.second, &b.model->state());
  int lost = 0;
  for (int i = 0; i < faults && !b.env.stopped(); ++i) {
    if (i) {
      b.setup.ring_head = (uint32_t)b.env.rng.range(0, b.setup.ring_size / 4 - 1) * 4;
      b.setup.context = kContext + (uint32_t)i;
      b.program();
    }
    b.probe->arm();
    Scene s;
    const uint32_t op = 0x10u + (uint32_t)i;
    s.nop(i % 3);
    s.packet({op});
    b.write_ring(s);
    // the first fault names the pass that comes next; after a clear that is pass 0
    Record w;
    w.code = 1;
    w.pass = i ? 0u : (uint32_t)next.first;
    w.context = b.setup.context;
    w.prim = kNoPrim;
    w.addr = kRingBase + (b.setup.ring_head + 4u * (uint32_t)(1 + i % 3)) % b.setup.ring_size;
    want.push_back(w);
    Expect e;
    e.code = 1;
    e.any_context = true;
    e.what = strf("fault %d of %d", i + 1, faults);
    Record r;
    b.await_fault({e}, 100000, &r);
    // each clear zeroes the lost count, so at most the latest fault is lost
    const int held = std::min(i + 1, 8);
    lost = i + 1 > 8 ? 1 : 0;
    if (r.held() != held || r.lost() != lost)
      b.env.error(strf("after %d faults FAULT_STATUS 0x%x: %d held %d lost, expected %d and %d", i + 1, r.status,
                       r.held(), r.lost(), held, lost));
    if (r.code != want[0].code || r.addr != want[0].addr || r.context != want[0].context || r.pass != want[0].pass ||
        r.prim != want[0].prim)
      b.env.error(strf("after %d faults the oldest record is %s, expected %s", i + 1, r.text().c_str(),
                       want[0].text().c_str()));
    b.stream->flush(false);
    // the last fault stays set while the records are popped
    if (i + 1 == faults) break;
    // the fault is cleared without popping, so the records pile up
    b.wr(reg::kControl, 2);
    b.wr(reg::kIrqStatus, 7);
    if (b.rd(reg::kStatus) & reg::kStatusFault) b.env.error("STATUS.fault set after the clear");
    const uint32_t fs = b.rd(reg::kFaultStatus);
    if (fs != (uint32_t)held) b.env.error(strf("FAULT_STATUS 0x%x after the clear, expected 0x%x: records kept, none lost", fs, held));
    b.probe->irq_rise = 0;
  }
  for (int i = 0; i < 8 && i < faults && !b.env.stopped(); ++i) {
    const Record r = b.read_record();
    const Record& w = want[(size_t)i];
    if (r.code != w.code || r.addr != w.addr || r.context != w.context || r.pass != w.pass || r.prim != w.prim)
      b.env.error(strf("record %d: %s, expected %s", i, r.text().c_str(), w.text().c_str()));
    if (r.held() != std::min(faults, 8) - i || r.lost() != lost)
      b.env.error(strf("record %d: %d held %d lost, expected %d and %d", i, r.held(), r.lost(), std::min(faults, 8) - i,
                       lost));
    b.wr(reg::kFaultPop, (uint32_t)i, (uint32_t)(1u << (i % 4)));
  }
  const uint32_t fs = b.rd(reg::kFaultStatus);
  if (fs != (uint32_t)lost << 8) b.env.error(strf("FAULT_STATUS 0x%x after popping every record, expected 0x%x", fs, lost << 8));
  b.wr(reg::kFaultPop, 0);
  if (b.rd(reg::kFaultStatus) != (uint32_t)lost << 8) b.env.error("FAULT_POP on an empty FIFO changed FAULT_STATUS");
  const uint32_t prim = b.rd(reg::kFaultPrim), code = b.rd(reg::kFaultCode);
  b.env.info(strf("empty FIFO reads FAULT_CODE 0x%x FAULT_PRIM 0x%x", code, prim));
  b.setup.context = kContext;
  b.recover(true);
  TargetSetup t = target_for(b, 3);
#if CHD_FAULT_TOP
  b.add_target_windows(t);
#endif
  b.restart(clean_frame(b, t, 2), "after the lost records");
  return b.env.finish();
}

// an abort in mid-draw with further draws queued on the stream; the block
// discards them until the clear, software lets them drain, and the new frame
// must not use them (the first draw after the clear opens a new frame)
int test_mid_draw(FaultBench& b) {
  Rng& rng = b.env.rng;
  const int rounds = (int)b.env.args.num("rounds", 4);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    TargetSetup t = target_for(b, round);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const bool decode = round % 2 == 1;
    const auto next = b.model_next();
    b.snapshot_counters();
    b.begin_segment(next.first, next.second, &b.model->state());
    b.stream->p_valid = 0.25;
    Scene s;
    s.set_state(0, t.words());
    triangles(s, rng, t, 200, 60.0);
    Scene queued;
    for (int i = 0; i < 3; ++i) triangles(queued, rng, t, 60, 60.0);
    if (decode) {
      s.nop(2);
      s.packet({0x04u});
    } else {
      AxiErrorRule rule;
      rule.requester = 1;
      rule.reads = false;
      rule.skip = (int)rng.range(3, 12);
      rule.resp = 2 + (uint32_t)(round / 2 % 2);
      b.fe_axi->error_rules.push_back(rule);
      s.end_frame();
    }
    b.probe->arm();
    b.submit_segment(s);
    b.push_stream(queued.beats);
    Expect e;
    if (decode) {
      e = b.model_expect();
      e.what = "illegal opcode while the draw streams";
    } else {
      if (!b.env.run_until([&] { return !b.fe_axi->error_events.empty(); }, 300000, "the record write error")) break;
      const AxiErrorEvent ev = b.fe_axi->error_events.front();
      b.fe_axi->error_events.clear();
      e.code = 7;
      e.addrs = {(uint32_t)ev.addr};
      e.earliest = ev.cycle;
      e.exact = true;
      e.passes = {b.model->passes()[(size_t)b.seg_pass].number};
      for (const Expect& x : b.region_expects((uint32_t)ev.addr))
        if (x.passes == e.passes) e.prims = x.prims;
      if (e.prims.empty()) b.env.error(strf("the first pass of the model writes nothing at 0x%08llx", (unsigned long long)ev.addr));
      e.what = strf("record write error at 0x%08llx while the draw streams", (unsigned long long)ev.addr);
    }
    Record r;
    b.await_fault({e}, 400000, &r);
    if (b.env.stopped()) break;
    const size_t left = b.stream->pending();
    b.env.info(strf("%s: %zu beats left on the stream at the abort", e.what.c_str(), left));
    if (left < 60) b.env.info("fewer beats left than one queued draw; the abort came late in the stream");
    b.stream->p_valid = 0.9;
    b.recover(false);
    TargetSetup t2 = target_for(b, 30 + round);
#if CHD_FAULT_TOP
    b.add_target_windows(t2);
#endif
    b.restart(clean_frame(b, t2, 3), e.what);
  }
  return b.env.finish();
}

#if CHD_FAULT_TOP
// the first back-end burst that touches one of the ranges once armed, taken
// at its address handshake, from any requester or from one alone
class BurstWatch : public Component {
 public:
  BurstWatch(Env& env, Dut* top) : Component(env, "burst watch"), top_(top) {}

  uint64_t seen = 0;
  uint64_t addr = 0;
  std::function<void()> on_seen;
  // called once, this many cycles after the burst was seen
  uint64_t close_after = 0;
  std::function<void()> on_close;
  // requester field of the burst's ID to watch, or -1 for every requester
  int requester = -1;

  void arm(uint64_t lo, uint64_t hi, bool write) { arm({{lo, hi}}, write); }

  void arm(const std::vector<std::pair<uint64_t, uint64_t>>& ranges, bool write) {
    ranges_ = ranges;
    write_ = write;
    armed_ = true;
    seen = 0;
  }

  void sample() override {
    if (!armed_) return;
    const bool fire = write_ ? (top_->m_be_awvalid && top_->m_be_awready) : (top_->m_be_arvalid && top_->m_be_arready);
    if (!fire) return;
    const uint32_t id = write_ ? top_->m_be_awid : top_->m_be_arid;
    if (requester >= 0 && ((id >> 2) & 3u) != (uint32_t)requester) return;
    const uint64_t a = write_ ? top_->m_be_awaddr : top_->m_be_araddr;
    const uint64_t end = a + 32 * ((uint64_t)(write_ ? top_->m_be_awlen : top_->m_be_arlen) + 1);
    for (const auto& r : ranges_) {
      if (end <= r.first || a >= r.second) continue;
      seen = env_.cycle;
      addr = a;
      armed_ = false;
      if (on_seen) on_seen();
      return;
    }
  }

  void commit() override {
    if (!seen || !on_close || env_.cycle < seen + close_after) return;
    on_close();
    on_close = nullptr;
  }

 private:
  Dut* top_;
  std::vector<std::pair<uint64_t, uint64_t>> ranges_;
  bool write_ = true;
  bool armed_ = false;
};

// a target whose four surfaces lie back to back, with the render-target
// window set to exactly their span
TargetSetup packed_target(FaultBench& b, int width, int height, int format) {
  TargetSetup t;
  t.width = width;
  t.height = height;
  t.format = format;
  t.depth_store = true;
  const uint32_t sample_pixels = (uint32_t)((width + 15) / 16 * 16 * b.build.samples);
  auto align = [](uint32_t v) { return (v + 63u) & ~63u; };
  t.color_base = kSurfaceBase + (uint32_t)(b.surfaces++ % 160) * 0x00800000u;
  t.depth_base = align(t.color_base + t.pitch() * (uint32_t)height);
  t.scratch_color_base = align(t.depth_base + sample_pixels * 4u * (uint32_t)height);
  t.scratch_depth_base = align(t.scratch_color_base + sample_pixels * (uint32_t)t.bytes() * (uint32_t)height);
  b.setup.rt_lo = t.color_base;
  b.setup.rt_hi = t.scratch_depth_base + sample_pixels * 4u * (uint32_t)(height - 1) + (uint32_t)(width * b.build.samples * 4);
  return t;
}

// right triangles of two to twelve pixels on the pixel grid inside the box,
// which setup always accepts with culling off
void grid_triangles(Scene& s, Rng& rng, const TargetSetup& t, int count, int x0, int y0) {
  std::vector<md::Beat> list;
  for (int i = 0; i < count; ++i) {
    const int d = (int)rng.range(2, 12);
    const double x = (double)rng.range(x0, t.width - 1 - d), y = (double)rng.range(y0, t.height - 1 - d);
    const double z = rng.uniform(0.05, 0.95);
    list.push_back(pixel_vertex(x, y, z, t));
    list.push_back(pixel_vertex(x + d, y, z, t));
    list.push_back(pixel_vertex(x, y + d, z, t));
    if (rng.chance(0.5)) std::swap(list[list.size() - 1], list[list.size() - 2]);
  }
  s.draw(kTriList, list);
}

// a frame of two passes: the first full to PASS_PRIMS anywhere, the last
// with its primitives right of the first two tiles when they are to stay
// empty, so that those tiles only load and store in the last pass
Scene two_pass_frame(FaultBench& b, const TargetSetup& t, bool empty_tiles) {
  Rng& rng = b.env.rng;
  Scene s;
  s.set_state(0, t.words());
  for (int made = 0; made < b.build.pass_prims;) {
    if (rng.chance(0.3)) {
      // alpha blend on part of the draws, so the loaded samples matter
      s.set_word(4, rng.chance(0.5) ? (0xfu << 23) : (0xfu << 23) | 1u | (6u << 7) | (7u << 11) | (1u << 15) | (7u << 19));
    }
    const int n = std::min(b.build.pass_prims - made, (int)rng.range(16, 96));
    grid_triangles(s, rng, t, n, 0, 0);
    made += n;
  }
  if (empty_tiles) grid_triangles(s, rng, t, 48, 2 * b.build.tile_size + 1, 0);
  else grid_triangles(s, rng, t, 400, 0, 0);
  s.end_frame();
  return s;
}

struct AbortRun {
  TargetSetup target;
  std::vector<uint8_t> old_color, old_depth;  // surface bytes before the frame, as the model lays them out
  uint64_t fault_cycle = 0;
  uint64_t store_beats_after = 0;  // scratch beats whose write response came after the fault
  Record record;
};

std::vector<uint8_t> surface_bytes(const Memory& mem, const md::Surface& s) {
  std::vector<uint8_t> v(s.data.size());
  for (int row = 0; row < s.rows; ++row)
    for (uint32_t i = 0; i < s.row_bytes; ++i) v[(size_t)row * s.row_bytes + i] = mem.read8(s.base + (uint64_t)row * s.pitch + i);
  return v;
}

// every tile of a render-target surface holds the model's bytes or its old
// bytes throughout; returns the tiles written, and the tiles written in part
// are errors
int whole_tiles(FaultBench& b, const md::Surface& s, int width, const std::vector<uint8_t>& old, const char* name,
                std::set<int>* written) {
  if (!s.valid) return 0;
  const std::vector<uint8_t> now = surface_bytes(b.mem, s);
  const int ts = b.build.tile_size, tiles_x = (width + ts - 1) / ts, tiles_y = (s.rows + ts - 1) / ts;
  const uint32_t pixel = s.row_bytes / (uint32_t)width;
  int count = 0, half = 0;
  for (int ty = 0; ty < tiles_y; ++ty) {
    for (int tx = 0; tx < tiles_x; ++tx) {
      bool all_model = true, all_old = true;
      int model_bytes = 0, old_bytes = 0, other_bytes = 0;
      for (int y = ty * ts; y < std::min(s.rows, (ty + 1) * ts); ++y) {
        for (uint32_t x = (uint32_t)(tx * ts) * pixel; x < std::min((uint32_t)((tx + 1) * ts) * pixel, s.row_bytes); ++x) {
          const size_t i = (size_t)y * s.row_bytes + x;
          all_model = all_model && now[i] == s.data[i];
          all_old = all_old && now[i] == old[i];
          model_bytes += now[i] == s.data[i] ? 1 : 0;
          old_bytes += now[i] == old[i] && now[i] != s.data[i] ? 1 : 0;
          other_bytes += now[i] != old[i] && now[i] != s.data[i] ? 1 : 0;
        }
      }
      if (!all_old) {
        ++count;
        if (written) written->insert(ty * tiles_x + tx);
      }
      if (!all_model && !all_old && half++ < 4)
        b.env.error(strf("%s tile %d,%d half-written by the abort: %d bytes as the model, %d as before, %d neither", name,
                         tx, ty, model_bytes, old_bytes, other_bytes));
    }
  }
  return count;
}

// the frame of a back-end abort test: prefilled surfaces, 75% write
// acceptance, a window exactly around the surfaces
void start_abort_frame(FaultBench& b, AbortRun& run, const Scene& s) {
  b.be_axi->cfg.p_wready = 0.75;
  b.program();
  const auto next = b.model_next();
  b.snapshot_counters();
  b.begin_segment(next.first, next.second, &b.model->state());
  b.add_target_windows(run.target);
  const TargetSetup& t = run.target;
  const uint32_t depth_pitch = (uint32_t)((t.width + 15) / 16 * 16 * b.build.samples * 4);
  b.mem.fill_random(t.color_base, (size_t)t.pitch() * (size_t)t.height, b.env.rng);
  b.mem.fill_random(t.depth_base, (size_t)depth_pitch * (size_t)t.height, b.env.rng);
  const uint64_t scratch_lo = t.scratch_color_base, scratch_hi = b.setup.rt_hi;
  b.be_axi->on_write = [&b, &run, scratch_lo, scratch_hi](const AxiWriteEvent& ev) {
    if (run.fault_cycle && ev.cycle > run.fault_cycle && ev.addr >= scratch_lo && ev.addr < scratch_hi) ++run.store_beats_after;
  };
  b.probe->arm();
  b.submit_segment(s);
  const md::Frame& f = b.model->frames()[(size_t)b.seg_frame];
  run.old_color = surface_bytes(b.mem, f.color);
  run.old_depth = surface_bytes(b.mem, f.depth);
  if ((int)b.model->passes().size() - b.seg_pass != 2 || (int)f.passes.size() != 2)
    b.env.error(strf("test scene: %d passes, expected one frame of two", (int)b.model->passes().size() - b.seg_pass));
}

// the abort after a back-end fault at run.fault_cycle: the record, idle with
// the interrupt within 2,000 cycles, nothing outstanding, and no tile of the
// colour or depth store surface written in part
void finish_abort_frame(FaultBench& b, AbortRun& run, const Expect& e, std::set<int>* color_written) {
  b.await_fault({e}, 4000, &run.record);
  if (b.env.stopped()) return;
  b.env.figure("abort_cycles", strf("%llu", (unsigned long long)(b.probe->irq_rise - run.fault_cycle)));
  b.env.ticks(400);
  b.env.figure("scratch_beats_after_fault", strf("%llu", (unsigned long long)run.store_beats_after));
  const md::Frame& f = b.model->frames()[(size_t)b.seg_frame];
  const int color = whole_tiles(b, f.color, f.rt.width(), run.old_color, "colour surface", color_written);
  const int depth = whole_tiles(b, f.depth, f.rt.width(), run.old_depth, "depth store surface", nullptr);
  b.env.info(strf("%d colour and %d depth store tiles written before the abort ended", color, depth));
  b.be_axi->on_write = nullptr;
}

void restart_after_abort(FaultBench& b, const AbortRun& run, const std::string& what) {
  b.recover(true);
  b.setup.rt_lo = 0;
  b.setup.rt_hi = 0xffffffc0u;
  TargetSetup t2 = target_for(b, 40);
  b.add_target_windows(t2);
  (void)run;
  b.restart(clean_frame(b, t2, 2), what);
}

// an abort at the start of the first multisample store of a frame's first
// pass (1,536 beats a tile in RGBA16F at 4x with 32-pixel tiles), or of the
// first resolve store of its last pass, from a shader tag, a pfetch read or
// the store's own first burst
int test_store_abort(FaultBench& b) {
  const bool resolve = b.env.args.str("where", "scratch") == "resolve";
  const std::string source = b.env.args.str("source", "shader");
  AbortRun run;
  run.target = packed_target(b, (int)b.env.args.num("width", 128), (int)b.env.args.num("height", 64), 2);
  const TargetSetup& t = run.target;
  const Scene s = two_pass_frame(b, t, false);
  const uint64_t lo = resolve ? t.color_base : t.scratch_color_base;
  const uint64_t hi = resolve ? t.color_base + (uint64_t)t.pitch() * t.height : t.scratch_depth_base;
  BurstWatch* watch = new BurstWatch(b.env, b.top);
  if (source == "store") {
    AxiErrorRule rule;
    rule.requester = 1;
    rule.reads = false;
    rule.lo = lo;
    rule.hi = hi;
    rule.resp = 3;
    b.be_axi->error_rules.push_back(rule);
  }
  watch->on_seen = [&b, &source] {
    if (source == "shader") {
      b.shader->mislabel_skip = 0;
      b.shader->mislabel_count = 1;
    } else if (source == "read") {
      AxiErrorRule rule;
      rule.requester = 0;
      rule.writes = false;
      rule.resp = 2;
      b.be_axi->error_rules.push_back(rule);
    }
  };
  watch->arm(lo, hi, true);
  start_abort_frame(b, run, s);
  const std::string what = strf("%s at the start of the first %s store", source.c_str(), resolve ? "resolve" : "scratch");
  if (!b.env.run_until([&] { return watch->seen != 0; }, 4000000, "the first store burst")) return b.env.finish();
  b.env.info(strf("first store burst 0x%08llx at cycle %llu", (unsigned long long)watch->addr,
                  (unsigned long long)watch->seen));
  Expect e;
  e.exact = true;
  e.what = what;
  if (source == "shader") {
    if (!b.env.run_until([&] { return !b.shader->mislabel_events.empty(); }, 4000, "the mislabelled response"))
      return b.env.finish();
    run.fault_cycle = b.shader->mislabel_events.front().first;
    e.code = 9;
    e.addrs = {b.shader->mislabel_events.front().second};
  } else {
    if (!b.env.run_until([&] { return !b.be_axi->error_events.empty(); }, 4000, "the error response"))
      return b.env.finish();
    run.fault_cycle = b.be_axi->error_events.front().cycle;
    e.code = 8;
    e.addrs = {(uint32_t)b.be_axi->error_events.front().addr};
  }
  e.earliest = run.fault_cycle;
  b.env.info(strf("%s: fault %llu cycles after the first store burst", what.c_str(),
                  (unsigned long long)(run.fault_cycle - watch->seen)));
  finish_abort_frame(b, run, e, nullptr);
  const md::Frame& f = b.model->frames()[(size_t)b.seg_frame];
  if (!resolve && (surface_bytes(b.mem, f.color) != run.old_color || surface_bytes(b.mem, f.depth) != run.old_depth))
    b.env.error("the colour or depth store surface was written in a frame aborted in its first pass");
  if (b.rd(reg::kFrameCount) != b.frame_base) b.env.error("FRAME_COUNT advanced by an aborted frame");
  restart_after_abort(b, run, what);
  return b.env.finish();
}

// the clipped byte range of every row of tile (tx, ty) on a surface, from
// row first_row of the tile on
std::vector<std::pair<uint64_t, uint64_t>> tile_rows(const FaultBench& b, const TargetSetup& t, uint32_t base,
                                                     uint32_t pitch, int pixel_bytes, int tx, int ty, int first_row) {
  std::vector<std::pair<uint64_t, uint64_t>> rows;
  const int ts = b.build.tile_size;
  const int x0 = tx * ts, x1 = std::min(t.width, x0 + ts);
  for (int y = ty * ts + first_row; y < std::min(t.height, (ty + 1) * ts); ++y) {
    const uint64_t row = base + (uint64_t)y * pitch;
    rows.push_back({row + (uint64_t)(x0 * pixel_bytes), row + (uint64_t)(x1 * pixel_bytes)});
  }
  return rows;
}

// a bus error on a scratch load of the second of two tiles that have no
// primitive in the last pass of an RGBA16F multisample frame: neither tile
// may be left half-written, and one still loading is never stored. With
// +last_burst the error comes on the last beat of the tile's last load
// burst, so every other load of the tile has returned good data. With
// +store_pair as well, the write responses of wb are held from the first
// render-target or depth store burst of the last pass, which is answered
// SLVERR, and released as the failing load beat is presented, so that the
// two errors reach wb together
int test_empty_load_abort(FaultBench& b) {
  AbortRun run;
  run.target = packed_target(b, (int)b.env.args.num("width", 128), (int)b.env.args.num("height", 64), 2);
  const TargetSetup& t = run.target;
  const Scene s = two_pass_frame(b, t, true);
  const int ts = b.build.tile_size;
  const uint32_t row_bytes = (uint32_t)(ts * b.build.samples * t.bytes());
  const uint32_t pitch = (uint32_t)((t.width + 15) / 16 * 16 * b.build.samples * t.bytes());
  const bool last_burst = b.env.args.has("last_burst");
  const int row = (int)b.env.args.num("row", b.env.rng.range(0, ts - 1));
  AxiErrorRule rule;
  rule.requester = 1;
  rule.writes = false;
  rule.resp = (uint32_t)b.env.args.num("resp", 3);
  int bursts = 0;
  int matched = 0;
  if (last_burst) {
    // the block rows of tile 1,0 on both scratch surfaces, one burst per
    // pixel row of a block and surface, split at 4 KB
    const uint32_t depth_pitch = (uint32_t)((t.width + 15) / 16 * 16 * b.build.samples * 4);
    auto add = [&](uint32_t base, uint32_t surface_pitch, int sample_bytes) {
      for (const auto& r : tile_rows(b, t, base, surface_pitch, b.build.samples * sample_bytes, 1, 0, 0)) {
        for (uint64_t lo = r.first; lo < r.second; lo += (uint64_t)(8 * b.build.samples * sample_bytes)) {
          const uint64_t hi = std::min<uint64_t>(r.second, lo + (uint64_t)(8 * b.build.samples * sample_bytes));
          bursts += (int)(((hi - 1) >> 12) - ((lo & ~31ull) >> 12)) + 1;
        }
      }
    };
    add(t.scratch_color_base, pitch, t.bytes());
    add(t.scratch_depth_base, depth_pitch, 4);
    std::vector<std::pair<uint64_t, uint64_t>> ranges =
        tile_rows(b, t, t.scratch_color_base, pitch, b.build.samples * t.bytes(), 1, 0, 0);
    for (const auto& r : tile_rows(b, t, t.scratch_depth_base, depth_pitch, b.build.samples * 4, 1, 0, 0))
      ranges.push_back(r);
    rule.match = [ranges, &matched](uint64_t addr, int len, uint32_t) {
      const uint64_t end = addr + 32ull * (uint64_t)len;
      for (const auto& r : ranges) {
        if (end > r.first && addr < r.second) {
          ++matched;
          return true;
        }
      }
      return false;
    };
    rule.skip = bursts - 1;
    rule.last_beat = true;
  } else {
    rule.lo = t.scratch_color_base + (uint64_t)row * pitch + row_bytes;
    rule.hi = rule.lo + row_bytes;
  }
  b.be_axi->error_rules.push_back(rule);
  const bool store_pair = last_burst && b.env.args.has("store_pair");
  uint64_t read_error_presented = 0, hold_from = 0;
  if (store_pair) {
    AxiErrorRule store_rule;
    store_rule.requester = 1;
    store_rule.reads = false;
    store_rule.lo = t.color_base;
    store_rule.hi = t.scratch_color_base;
    store_rule.resp = 2;
    b.be_axi->error_rules.push_back(store_rule);
    b.be_axi->cfg.p_bvalid = 1.0;
    BurstWatch* store_watch = new BurstWatch(b.env, b.top);
    store_watch->on_seen = [&b, &read_error_presented, &hold_from] {
      if (read_error_presented) return;
      hold_from = b.env.cycle;
      b.be_axi->hold_b_requester = 1;
    };
    store_watch->arm(t.color_base, t.scratch_color_base, true);
    b.be_axi->on_read_present = [&b, &read_error_presented](uint32_t id, uint32_t resp) {
      if (!resp || read_error_presented || ((id >> 2) & 3u) != 1u) return;
      read_error_presented = b.env.cycle;
      b.be_axi->hold_b_requester = -1;
    };
  }
  start_abort_frame(b, run, s);
  std::vector<AxiWriteEvent> failed_beats;
  if (store_pair) {
    // beats answered with an error land as well, so the tile they belong to can be checked whole
    auto counting = b.be_axi->on_write;
    b.be_axi->on_write = [&b, counting](const AxiWriteEvent& ev) {
      if (counting) counting(ev);
      if (!ev.resp) return;
      for (int i = 0; i < 32; ++i)
        if ((ev.strb >> i) & 1u) b.mem.write8(ev.addr + (uint64_t)i, (uint8_t)(ev.data[i / 4] >> (8 * (i % 4))));
    };
  }
  const md::Pass& last = b.model->passes()[(size_t)b.seg_pass + 1];
  if (!last.tile_ids(b.build, 0, 0).empty() || !last.tile_ids(b.build, 1, 0).empty() ||
      (int)b.model->passes()[(size_t)b.seg_pass].prims.size() != b.build.pass_prims)
    b.env.error("test scene: the last pass has primitives in tile 0 or 1, or the first pass is not full");
  const char* resp_name = rule.resp == 3 ? "DECERR" : "SLVERR";
  const std::string what =
      last_burst ? strf("%s on the last beat of the last of the %d scratch load bursts of tile 1,0 in the last pass",
                        resp_name, bursts)
                 : strf("%s on the scratch colour load of row %d of tile 1,0 in the last pass", resp_name, row);
  if (!b.env.run_until([&] { return !b.be_axi->error_events.empty(); }, 4000000, "the scratch-load error"))
    return b.env.finish();
  const AxiErrorEvent ev = b.be_axi->error_events.front();
  run.fault_cycle = ev.cycle;
  Expect e;
  e.code = 8;
  e.addrs = {(uint32_t)ev.addr};
  e.earliest = ev.cycle;
  e.exact = true;
  e.what = what;
  std::vector<Expect> expects = {e};
  if (store_pair) {
    // the other error may be taken in the same clock or the next few
    b.env.ticks(8);
    for (const AxiErrorEvent& other : b.be_axi->error_events) {
      if (other.write == ev.write) continue;
      Expect second = e;
      second.addrs = {(uint32_t)other.addr};
      second.earliest = other.cycle;
      expects.push_back(second);
      run.fault_cycle = std::min(run.fault_cycle, other.cycle);
    }
  }
  std::set<int> written;
  if (store_pair) {
    b.await_fault(expects, 4000, &run.record);
    if (b.env.stopped()) return b.env.finish();
    b.env.figure("abort_cycles", strf("%llu", (unsigned long long)(b.probe->irq_rise - run.fault_cycle)));
    b.env.ticks(400);
    const md::Frame& f = b.model->frames()[(size_t)b.seg_frame];
    whole_tiles(b, f.color, f.rt.width(), run.old_color, "colour surface", &written);
    whole_tiles(b, f.depth, f.rt.width(), run.old_depth, "depth store surface", nullptr);
    b.be_axi->on_write = nullptr;
    b.be_axi->on_read_present = nullptr;
    uint64_t read_taken = 0, write_taken = 0;
    for (const AxiErrorEvent& x : b.be_axi->error_events) (x.write ? write_taken : read_taken) = x.cycle;
    b.env.figure("pair", strf("write responses held from cycle %llu, failing load beat presented at %llu and taken "
                              "at %llu, failing write response taken at %llu, record %s held %d lost %d",
                              (unsigned long long)hold_from, (unsigned long long)read_error_presented,
                              (unsigned long long)read_taken, (unsigned long long)write_taken,
                              run.record.text().c_str(), run.record.held(), run.record.lost()));
    if (!hold_from || !write_taken || !read_taken)
      b.env.error("test scene: the store error was not held until the failing load beat");
    else if (read_taken != write_taken)
      b.env.error(strf("test scene: the failing load beat and write response were taken %lld cycles apart",
                       (long long)read_taken - (long long)write_taken));
  } else {
    finish_abort_frame(b, run, e, &written);
  }
  if (last_burst) {
    b.env.figure("tile_load_bursts", strf("%d bursts of tile 1,0 issued, %d expected", matched, bursts));
    if (matched != bursts)
      b.env.error(strf("test scene: %d load bursts of tile 1,0 issued, expected %d, so the error was not on the last",
                       matched, bursts));
  }
  if (written.count(1))
    b.env.error("tile 1,0 was stored although its load had failed");
  b.env.info(strf("tile 0,0 %s", written.count(0) ? "written" : "left unwritten"));
  restart_after_abort(b, run, what);
  return b.env.finish();
}

// read data of wb's loads refused (rvalid high, rready low) for a run of
// clocks, which happens only while a load write waits for a tile RAM
class LoadHoldWatch : public Component {
 public:
  LoadHoldWatch(Env& env, Dut* top) : Component(env, "load hold watch"), top_(top) {}

  int threshold = 1;
  int skip = 0;  // runs that reach the threshold and are passed over
  bool armed = false;
  uint64_t seen = 0;
  int longest = 0;
  std::function<void()> on_seen;
  // the run of refused clocks in each clock from the trigger on
  std::map<uint64_t, int> runs;

  void sample() override {
    const bool held = top_->m_be_rvalid && !top_->m_be_rready && ((top_->m_be_rid >> 2) & 3u) == 1u;
    run_ = held ? run_ + 1 : 0;
    if (seen && env_.cycle < seen + 200) runs[env_.cycle] = run_;
    if (!armed) return;
    longest = std::max(longest, run_);
    if (run_ != threshold) return;
    if (skip > 0) {
      --skip;
      return;
    }
    armed = false;
    seen = env_.cycle;
    if (on_seen) on_seen();
  }

 private:
  Dut* top_;
  int run_ = 0;
};

// a wrong shader tag in the last pass of a two-pass RGBA16F frame whose
// tiles are drawn with blended layers, sent once wb's load read data has
// been refused for hold clocks in a row, so the abort starts while a load
// write waits for a tile RAM that blend or zs is writing. Each hold of the
// list is tried in rounds, passing over skip runs that reach it and one more
// in every retry, until data is still refused in some clock from the wrong
// tag to the abort's arrival. Every round checks the record, the abort
// within 2,000 cycles and whole tiles, and restarts with a two-pass frame,
// whose loads show that wb's counts of load writes and done pulses were left
// matched
int test_load_offer_abort(FaultBench& b) {
  Rng& rng = b.env.rng;
  std::vector<int> holds;
  {
    const std::string list = b.env.args.str("holds", std::to_string(b.env.args.num("hold", 4)));
    size_t at = 0;
    while (at < list.size()) {
      const size_t comma = list.find(',', at);
      holds.push_back(std::atoi(list.substr(at, comma == std::string::npos ? std::string::npos : comma - at).c_str()));
      at = comma == std::string::npos ? list.size() : comma + 1;
    }
  }
  const int first_skip = (int)b.env.args.num("skip", 0);
  const int tries = (int)b.env.args.num("tries", 4);
  // armed from the last pass's first shader request, or with +after_store
  // from its first resolve store, so that a started tile must be completed
  const bool after_store = b.env.args.has("after_store");
  LoadHoldWatch* watch = new LoadHoldWatch(b.env, b.top);
  watch->on_seen = [&b] { b.shader->mislabel_now = 1; };
  BurstWatch* store_watch = new BurstWatch(b.env, b.top);
  store_watch->on_seen = [watch] { watch->armed = true; };
  std::string reached;

  for (int hold : holds) {
    bool hit = false;
    for (int attempt = 0; attempt < tries && !hit && !b.env.stopped(); ++attempt) {
      AbortRun run;
      run.target = packed_target(b, (int)b.env.args.num("width", 128), (int)b.env.args.num("height", 64), 2);
      const TargetSetup& t = run.target;
      Scene s;
      s.set_state(0, t.words());
      for (int made = 0; made < b.build.pass_prims;) {
        const int n = std::min(b.build.pass_prims - made, (int)rng.range(16, 96));
        grid_triangles(s, rng, t, n, 0, 0);
        made += n;
      }
      const uint32_t over = (0xfu << 23) | 1u | (6u << 7) | (7u << 11) | (1u << 15) | (7u << 19);
      s.set_state(1, {0u, 0u, 0u, over});
      for (int layer = 0; layer < (int)b.env.args.num("layers", 3); ++layer) {
        const double w = t.width, h = t.height;
        s.draw(kTriList, {pixel_vertex(0, 0, 0.5, t), pixel_vertex(w, 0, 0.5, t), pixel_vertex(0, h, 0.5, t),
                          pixel_vertex(w, 0, 0.5, t), pixel_vertex(w, h, 0.5, t), pixel_vertex(0, h, 0.5, t)});
      }
      s.end_frame();

      watch->threshold = hold;
      watch->skip = first_skip + attempt;
      watch->armed = false;
      watch->seen = 0;
      watch->longest = 0;
      watch->runs.clear();
      if (after_store) {
        store_watch->arm(t.color_base, t.color_base + (uint64_t)t.pitch() * (uint64_t)t.height, true);
      } else {
        b.shader->on_request = [&b, watch](const ShaderRequest& q) {
          if (!watch->armed && !watch->seen && b.seg_pass + 1 < (int)b.model->passes().size() &&
              q.pass == (uint32_t)(b.model->passes()[(size_t)b.seg_pass + 1].number & 0xff))
            watch->armed = true;
        };
      }
      const size_t events = b.shader->mislabel_events.size();
      start_abort_frame(b, run, s);
      const int skip = first_skip + attempt;
      const std::string what = strf("wrong shader tag once load data had been refused for %d clocks (skip %d)", hold,
                                    skip);
      if (!b.env.run_until([&] { return watch->seen != 0; }, 4000000, "load data refused for the set run of clocks")) {
        b.env.error(strf("test scene: load data refused for at most %d clocks in a row in the last pass",
                         watch->longest));
        return b.env.finish();
      }
      if (!b.env.run_until([&] { return b.shader->mislabel_events.size() > events; }, 4000, "the mislabelled response"))
        return b.env.finish();
      run.fault_cycle = b.shader->mislabel_events[events].first;
      Expect e;
      e.exact = true;
      e.what = what;
      e.code = 9;
      e.addrs = {b.shader->mislabel_events[events].second};
      e.earliest = run.fault_cycle;
      std::set<int> written;
      finish_abort_frame(b, run, e, &written);
      if (b.env.stopped()) return b.env.finish();
      if (after_store && written.empty())
        b.env.error("test scene: no colour tile was written, so none had started its resolve store");

      // the abort reaches wb at most 6 clocks after the fault
      std::string after;
      for (uint64_t c = run.fault_cycle - 1; c <= run.fault_cycle + 8; ++c)
        after += strf(" %d", watch->runs.count(c) ? watch->runs[c] : -1);
      for (uint64_t c = run.fault_cycle - 1; c <= run.fault_cycle + 6; ++c)
        hit = hit || (watch->runs.count(c) && watch->runs[c] > 0);
      b.env.info(strf("hold %d skip %d: wrong tag at cycle %llu, %s; load data refused in a row from its clock:%s",
                      hold, skip, (unsigned long long)run.fault_cycle,
                      hit ? "reached" : "missed, so the round is repeated", after.c_str()));
      b.shader->on_request = nullptr;
      b.recover(true);
      b.setup.rt_lo = 0;
      b.setup.rt_hi = 0xffffffc0u;
      TargetSetup t2 = target_for(b, 40);
      t2.depth_store = true;
      b.add_target_windows(t2);
      b.restart(two_pass_frame(b, t2, false), what);
      if (hit) reached += strf(" %d (skip %d)", hold, skip);
    }
    if (!hit && !b.env.stopped())
      b.env.error(strf("test scene: no round of hold %d placed the abort while load data was refused", hold));
  }
  b.env.figure("holds_reached", "refused-run lengths at the wrong tag:" + reached);
  return b.env.finish();
}

// two write-back fault sources within a few clocks of each other in a
// two-pass RGBA16F frame at 4x. With pair=load_store, once the first scratch
// load of tile number tile in the last pass is issued (with arm=store its
// first resolve store), every load and store
// of wb for the next span cycles is answered SLVERR, so load and
// write-response faults arrive together; span is shorter than the memory
// latency, so every failing burst is issued before the first fault. With
// pair=window_store the window ends 32 bytes short of the scratch depth
// surface, so the last tile of the first pass fails its check, while the
// scratch stores of the tile ahead of it are answered SLVERR (of its last
// rows pixel rows, the whole tile by default, or with block=k only 8x8 block k
// of it). With pair=window_last the colour surface goes last and the window
// ends 32 bytes short of it, so the last tile fails its check in the last
// pass, and loads and stores are answered SLVERR for span cycles from the
// first resolve store of tile number tile (arm=store). The memory latency
// of these runs is chosen so that the errors land within a few clocks of the
// window fault. Every fault must be held as a record or counted lost, the
// abort clean and the restart exact.
int test_wb_pair(FaultBench& b) {
  const std::string pair = b.env.args.str("pair", "load_store");
  const int arm_tile = (int)b.env.args.num("tile", 1);
  const int error_rows = (int)b.env.args.num("rows", b.build.tile_size);
  const int span = (int)b.env.args.num("span", 24);
  AbortRun run;
  run.target = packed_target(b, (int)b.env.args.num("width", 128), (int)b.env.args.num("height", 64), 2);
  const int ts = b.build.tile_size, samples = b.build.samples;
  if (pair == "window_last") {
    // the colour surface goes last, so that only the last tile's resolve
    // store reaches the end of the window
    TargetSetup& m = run.target;
    const uint32_t sample_pixels = (uint32_t)((m.width + 15) / 16 * 16 * samples), rows = (uint32_t)m.height;
    auto align = [](uint32_t v) { return (v + 63u) & ~63u; };
    m.scratch_color_base = m.color_base;
    m.scratch_depth_base = align(m.scratch_color_base + sample_pixels * (uint32_t)m.bytes() * rows);
    m.depth_base = align(m.scratch_depth_base + sample_pixels * 4u * rows);
    m.color_base = align(m.depth_base + sample_pixels * 4u * rows);
    b.setup.rt_lo = m.scratch_color_base;
    b.setup.rt_hi = m.color_base + m.pitch() * (rows - 1) + (uint32_t)(m.width * m.bytes());
  }
  const TargetSetup& t = run.target;
  const Scene s = two_pass_frame(b, t, false);
  const uint32_t color_pitch = (uint32_t)((t.width + 15) / 16 * 16 * samples * t.bytes());
  const uint32_t depth_pitch = (uint32_t)((t.width + 15) / 16 * 16 * samples * 4);
  const int tiles_x = (t.width + ts - 1) / ts, tiles_y = (t.height + ts - 1) / ts;
  const uint32_t window_hi = b.setup.rt_hi;
  uint32_t window_addr = 0;
  int ahead_x = -1, ahead_y = -1;

  BurstWatch* watch = new BurstWatch(b.env, b.top);
  watch->requester = 1;
  if (pair == "load_store" || pair == "window_last") {
    watch->on_seen = [&b] {
      for (bool write : {false, true}) {
        AxiErrorRule rule;
        rule.requester = 1;
        rule.reads = !write;
        rule.writes = write;
        rule.count = -1;
        rule.resp = 2;
        b.be_axi->error_rules.push_back(rule);
      }
    };
    watch->close_after = (uint64_t)span;
    if (span > 0) watch->on_close = [&b] { b.be_axi->error_rules.clear(); };
    if (b.env.args.str("arm", "load") == "store")
      watch->arm(tile_rows(b, t, t.color_base, t.pitch(), t.bytes(), arm_tile % tiles_x, arm_tile / tiles_x, 0), true);
    else
      watch->arm(tile_rows(b, t, t.scratch_color_base, color_pitch, samples * t.bytes(), arm_tile % tiles_x,
                           arm_tile / tiles_x, 0),
                 false);
    if (pair == "window_last") {
      if (tiles_x > 4 || tiles_y > 2) b.env.error("test scene: the target must fit in one block of tiles");
      b.setup.rt_hi = window_hi - 32;
      window_addr = t.color_base + (uint32_t)(t.height - 1) * t.pitch() + (uint32_t)((tiles_x - 1) * ts * t.bytes());
    }
  } else if (pair == "window_store") {
    // the last tile in block order is the bottom-right one while the target
    // fits in one block, and only its last scratch depth row reaches the cut
    if (tiles_x > 4 || tiles_y > 2) b.env.error("test scene: the target must fit in one block of tiles");
    b.setup.rt_hi = window_hi - 32;
    const int last_x = tiles_x - 1, last_y = tiles_y - 1;
    window_addr = t.scratch_depth_base + (uint32_t)(t.height - 1) * depth_pitch + (uint32_t)(last_x * ts * samples * 4);
    const int ahead = tiles_x * last_y + last_x - (int)b.env.args.num("ahead", 1);
    ahead_x = ahead % tiles_x;
    ahead_y = ahead / tiles_x;
    std::vector<std::pair<uint64_t, uint64_t>> rows =
        tile_rows(b, t, t.scratch_color_base, color_pitch, samples * t.bytes(), ahead_x, ahead_y, ts - error_rows);
    const auto depth_rows = tile_rows(b, t, t.scratch_depth_base, depth_pitch, samples * 4, ahead_x, ahead_y,
                                      ts - error_rows);
    rows.insert(rows.end(), depth_rows.begin(), depth_rows.end());
    // with block=k only the rows of 8x8 block k of that tile, in raster order
    const int block = (int)b.env.args.num("block", -1);
    if (block >= 0) {
      rows.clear();
      const int x0 = ahead_x * ts + block % (ts / 8) * 8, y0 = ahead_y * ts + block / (ts / 8) * 8;
      for (int y = y0; y < std::min(t.height, y0 + 8); ++y) {
        const uint64_t color_row = t.scratch_color_base + (uint64_t)y * color_pitch;
        const uint64_t depth_row = t.scratch_depth_base + (uint64_t)y * depth_pitch;
        rows.push_back({color_row + (uint64_t)(x0 * samples * t.bytes()), color_row + (uint64_t)((x0 + 8) * samples * t.bytes())});
        rows.push_back({depth_row + (uint64_t)(x0 * samples * 4), depth_row + (uint64_t)((x0 + 8) * samples * 4)});
      }
    }
    for (const auto& r : rows) {
      AxiErrorRule rule;
      rule.requester = 1;
      rule.reads = false;
      rule.lo = r.first;
      rule.hi = r.second;
      rule.count = -1;
      rule.resp = 2;
      b.be_axi->error_rules.push_back(rule);
    }
  } else {
    b.env.error("unknown pair '" + pair + "'");
    return b.env.finish();
  }

  if (b.env.args.has("write_latency")) b.be_axi->cfg.write_latency = (int)b.env.args.num("write_latency", 60);
  start_abort_frame(b, run, s);
  // no write at or past the end of the window, nor below its start
  uint64_t outside = 0;
  const uint64_t window_lo = b.setup.rt_lo, window_end = b.setup.rt_hi;
  // a burst answered with an error leaves memory as it was, so its beats are
  // kept and applied before the whole-tile check, which asks whether every
  // burst of a started tile was issued
  std::vector<AxiWriteEvent> failed_beats;
  // first write response of each 8x8 block of the tile ahead's scratch colour, to retune the scene
  std::vector<uint64_t> block_answered((size_t)(ts / 8) * (ts / 8), 0);
  auto scratch_count = b.be_axi->on_write;
  b.be_axi->on_write = [&, scratch_count](const AxiWriteEvent& ev) {
    if (scratch_count) scratch_count(ev);
    if (ahead_x >= 0 && ev.addr >= t.scratch_color_base && ev.addr < t.scratch_color_base + (uint64_t)color_pitch * t.height) {
      const uint64_t off = ev.addr - t.scratch_color_base;
      const int x = (int)(off % color_pitch) / (samples * t.bytes()) - ahead_x * ts, y = (int)(off / color_pitch) - ahead_y * ts;
      if (x >= 0 && x < ts && y >= 0 && y < ts) {
        uint64_t& first_answer = block_answered[(size_t)(y / 8 * (ts / 8) + x / 8)];
        if (!first_answer) first_answer = ev.cycle;
      }
    }
    if (ev.resp) failed_beats.push_back(ev);
    if (ev.strb && (ev.addr < window_lo || ev.addr + 32 > window_end)) {
      for (int i = 0; i < 32; ++i) {
        const uint64_t byte = ev.addr + (uint64_t)i;
        if (((ev.strb >> i) & 1u) && (byte < window_lo || byte >= window_end)) {
          ++outside;
          break;
        }
      }
    }
  };
  const md::Pass& first = b.model->passes()[(size_t)b.seg_pass];
  const md::Pass& last = b.model->passes()[(size_t)b.seg_pass + 1];
  if (!b.env.run_until([&] { return b.probe->irq_rise != 0; }, 8000000, "the fault interrupt")) return b.env.finish();

  // the write-back errors taken, and the expectations of their records
  std::vector<AxiErrorEvent> events;
  int reads = 0, writes = 0;
  for (const AxiErrorEvent& ev : b.be_axi->error_events) {
    if (((ev.id >> 2) & 3u) != 1u) continue;
    events.push_back(ev);
    (ev.write ? writes : reads) += 1;
  }
  b.env.info(strf("errors armed at cycle %llu, first error taken at cycle %llu, first record logged between cycles "
                  "%llu and %llu",
                  (unsigned long long)watch->seen, (unsigned long long)(events.empty() ? 0 : events.front().cycle),
                  (unsigned long long)b.probe->clear_before, (unsigned long long)b.probe->logged_by));
  std::vector<Expect> expects;
  for (const AxiErrorEvent& ev : events) {
    Expect e;
    e.code = 8;
    e.addrs = {(uint32_t)ev.addr};
    e.passes = {first.number, last.number};
    e.prims = {kNoPrim};
    e.earliest = ev.cycle;
    e.exact = true;
    e.what = "write-back fault pair (" + pair + ")";
    expects.push_back(e);
  }
  if (pair != "load_store") {
    Expect e;
    e.code = 6;
    e.addrs = {window_addr};
    e.passes = {pair == "window_store" ? first.number : last.number};
    e.prims = {kNoPrim};
    e.what = "write-back fault pair (" + pair + ")";
    expects.push_back(e);
  }
  run.fault_cycle = events.empty() ? b.probe->clear_before : std::min(events.front().cycle, b.probe->clear_before);
  Record r;
  b.await_fault(expects, 4000, &r);
  if (b.env.stopped()) return b.env.finish();
  b.env.figure("abort_cycles", strf("%llu", (unsigned long long)(b.probe->irq_rise - run.fault_cycle)));

  // every held record is a distinct fault of the pair, and with the lost
  // count they add up to every fault raised
  std::vector<bool> used(expects.size(), false);
  std::vector<Record> held;
  for (int i = 0; i < r.held() && i < 8 && !b.env.stopped(); ++i) {
    const Record x = b.read_record();
    held.push_back(x);
    bool ok = false;
    for (size_t k = 0; k < expects.size() && !ok; ++k) {
      if (used[k] || !b.matches(x, expects[k])) continue;
      used[k] = true;
      ok = true;
    }
    if (!ok) b.env.error(strf("record %d: %s is none of the faults raised, or one of them twice", i, x.text().c_str()));
    b.wr(reg::kFaultPop, 0);
  }
  const int window_faults = pair != "load_store" && used.back() ? 1 : 0;
  const int raised = (int)events.size() + window_faults;
  std::string codes;
  for (const Record& x : held) codes += strf("%s%u", codes.empty() ? "" : ",", x.code);
  b.env.info(strf("%d load and %d write-response errors taken by wb, window fault %s; %d records held (codes %s), %d "
                  "lost",
                  reads, writes, window_faults ? "logged" : "not logged", r.held(), codes.c_str(), r.lost()));
  if (r.held() + r.lost() != raised)
    b.env.error(strf("%d write-back faults raised (%d load errors, %d write-response errors, %d window faults), but "
                     "FAULT_STATUS holds %d records and counts %d lost",
                     raised, reads, writes, window_faults, r.held(), r.lost()));
  if (r.held() > 8 || (raised >= 8 && r.held() != 8))
    b.env.error(strf("FAULT_STATUS holds %d records of %d faults raised, the log has eight", r.held(), raised));

  // how close the two sources came
  long long gap = -1;
  if (pair == "load_store" || (pair == "window_last" && !window_faults)) {
    for (const AxiErrorEvent& x : events)
      for (const AxiErrorEvent& y : events)
        if (!x.write && y.write) {
          const long long d = std::llabs((long long)x.cycle - (long long)y.cycle);
          if (gap < 0 || d < gap) gap = d;
        }
  } else if (window_faults && !events.empty()) {
    // the oldest record's fault lies between the last poll that found no
    // record and the first that found one; a window fault logged behind a
    // bus error was raised before that error's abort took effect
    const uint64_t lo = held.front().code == 6 ? b.probe->clear_before : events.front().cycle;
    const uint64_t hi = held.front().code == 6 ? b.probe->logged_by : events.front().cycle;
    for (const AxiErrorEvent& y : events) {
      const long long d = y.cycle < lo ? (long long)(lo - y.cycle) : (y.cycle > hi ? (long long)(y.cycle - hi) : 0);
      if (gap < 0 || d < gap) gap = d;
    }
  }
  if (ahead_x >= 0) {
    std::string answered;
    for (size_t k = 0; k < block_answered.size(); ++k)
      if (block_answered[k]) answered += strf(" %zu:%llu", k, (unsigned long long)block_answered[k]);
    b.env.info(strf("first write response of each block of tile %d,%d, by block:%s", ahead_x, ahead_y,
                    answered.empty() ? " none" : answered.c_str()));
  }
  b.env.figure("fault_sources", strf("%d load errors, %d write-response errors, %d window faults", reads, writes,
                                     window_faults));
  b.env.figure("closest_pair_cycles", gap < 0 ? std::string("none") : strf("%lld", gap));
  b.env.figure("records_held_lost", strf("%d, %d", r.held(), r.lost()));
  if (gap < 0) b.env.error("test scene: the two fault sources did not both fault");

  b.env.ticks(400);
  for (const AxiWriteEvent& ev : failed_beats) {
    for (int i = 0; i < 32; ++i)
      if ((ev.strb >> i) & 1u) b.mem.write8(ev.addr + (uint64_t)i, (uint8_t)(ev.data[i / 4] >> (8 * (i % 4))));
  }
  if (outside) b.env.error(strf("%llu write beats outside the render-target window", (unsigned long long)outside));
  const md::Frame& f = b.model->frames()[(size_t)b.seg_frame];
  const int color = whole_tiles(b, f.color, f.rt.width(), run.old_color, "colour surface", nullptr);
  const int depth = whole_tiles(b, f.depth, f.rt.width(), run.old_depth, "depth store surface", nullptr);
  b.env.info(strf("%d colour and %d depth store tiles written before the abort ended", color, depth));
  if (pair == "window_store" && (color || depth))
    b.env.error("the colour or depth store surface was written in a frame aborted in its first pass");
  if (b.rd(reg::kFrameCount) != b.frame_base) b.env.error("FRAME_COUNT advanced by an aborted frame");
  b.be_axi->on_write = nullptr;
  restart_after_abort(b, run, "write-back fault pair (" + pair + ")");
  return b.env.finish();
}
#endif

#if !CHD_FAULT_TOP
// a back-end fault report reaches the log unchanged, with CONTEXT added
int test_be_report(FaultBench& b) {
  Rng& rng = b.env.rng;
  TargetSetup t = target_for(b, 4);
  Scene s;
  s.set_state(0, t.words());
  for (int i = 0; i < 8; ++i) triangles(s, rng, t, 30, 200.0);
  s.end_frame();
  const auto next = b.model_next();
  b.snapshot_counters();
  b.begin_segment(next.first, next.second, &b.model->state());
  b.probe->arm();
  b.stream->p_valid = 0.3;
  b.submit_segment(s);
  b.env.ticks((uint64_t)rng.range(200, 1500));
  FaultBackEnd::Report rep{8, (uint32_t)rng.range(0, 255), (uint32_t)rng.range(0, 2047), (uint32_t)rng.u32() & ~31u};
  b.backend->report_fault(rep);
  const uint64_t at = b.env.cycle;
  Expect e;
  e.code = 8;
  e.passes = {(int)rep.pass};
  e.prims = {rep.prim};
  e.addrs = {rep.addr};
  e.earliest = at;
  e.exact = true;
  e.what = "back-end fault report";
  Record r;
  b.await_fault({e}, 4000, &r);
  b.stream->p_valid = 0.8;
  b.recover(true);
  TargetSetup t2 = target_for(b, 5);
  b.restart(clean_frame(b, t2, 2), e.what);
  return b.env.finish();
}
#endif

// faults of the command stream and framing faults are raised in ring order,
// with the stream slowed so that cmd decodes far ahead of clip: a bad packet
// behind a draw whose framing fails raises nothing, a fault behind END_FRAMEs
// still in the pipeline names the pass after the last of them, and a bad
// packet behind a draw whose beats never come waits for the watchdog
int test_order(FaultBench& b) {
  Rng& rng = b.env.rng;
  const int variants = (int)b.env.args.num("variants", 9);
  for (int variant = 0; variant < variants && !b.env.stopped(); ++variant) {
    TargetSetup t = target_for(b, variant);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    Scene s = frame_prefix(b, t, 1);
    const size_t prefix_beats = s.beats.size();
    std::vector<uint32_t> packet;
    std::string bad;
    switch (variant % 4) {
      case 0:
        packet = {0x04u};
        bad = "illegal opcode";
        break;
      case 1:
        packet = {0x01u | (5u << 8) | (0u << 16)};
        bad = "SET_STATE of no word";
        break;
      case 2:
        packet = {0x02u | (6u << 8), 3};
        bad = "DRAW of topology 6";
        break;
      default:
        packet = {0x01u | (7u << 8) | (1u << 16), 0x00ffu};
        bad = "POINT_SIZE 0xff";
        break;
    }
    std::string name;
    b.stream->p_valid = 0.15;
    if (variant == 8) {
      // the draw's beats are withheld, so only the watchdog can end it
      triangles(s, rng, t, 10, 60.0);
      s.packet(packet);
      s.end_frame();
      b.setup.watchdog = 3000;
      b.program();
      const auto next = b.model_next();
      b.snapshot_counters();
      b.begin_segment(next.first, next.second, &b.model->state());
      b.probe->arm();
      b.submit_segment(s, prefix_beats);
      b.env.run_until([&] { return b.stream->pending() == 0; }, 400000, "the beats ahead of the withheld draw");
      Expect e;
      e.code = 10;
      e.addrs = {0};
      e.prims = {kNoPrim};
      e.passes = {b.model->passes().size() > (size_t)b.seg_pass ? b.model->passes()[(size_t)b.seg_pass].number : next.first};
      e.earliest = b.stream->last_accept_cycle() + 3000;
      e.what = "a draw without beats ahead of a " + bad;
      Record r;
      b.await_fault({e}, 200000, &r);
      if (b.env.stopped()) break;
      if (r.held() != 1 || r.lost() != 0)
        b.env.error(strf("%s: FAULT_STATUS 0x%x, expected the watchdog record alone", e.what.c_str(), r.status));
      b.recover(true);
      b.setup.watchdog = 0;
      TargetSetup t2 = target_for(b, 20);
#if CHD_FAULT_TOP
      b.add_target_windows(t2);
#endif
      b.restart(clean_frame(b, t2, 2), e.what);
      break;
    }
    if (variant < 4) {
      // a draw whose TLAST comes early or late, the bad packet right behind it
      std::vector<md::Beat> beats;
      const int count = (int)rng.range(9, 45);
      for (int k = 0; k < count; ++k) {
        md::Beat tri[3];
        if (k % 3 == 0) random_triangle(rng, t.width, t.height, 60.0, tri, 4.0);
        beats.push_back(tri[k % 3]);
      }
      for (auto& x : beats) x.last = false;
      if (variant % 2 == 0) {
        beats[(size_t)rng.range(3, count - 2)].last = true;
      } else {
        md::Beat x = beats[0];
        x.last = true;
        beats.push_back(x);
      }
      s.packet({0x02u, (uint32_t)count});
      s.beats.insert(s.beats.end(), beats.begin(), beats.end());
      name = strf("%s TLAST on a draw of %d, then a %s", variant % 2 == 0 ? "early" : "late", count, bad.c_str());
    } else {
      // frames ended, one of them empty, ahead of the bad packet
      s.end_frame();
      const int frames = (int)rng.range(1, 3);
      for (int k = 0; k < frames; ++k) {
        if (k != 0) triangles(s, rng, t, (int)rng.range(2, 8), 60.0);
        s.end_frame();
      }
      name = strf("a %s behind %d END_FRAMEs", bad.c_str(), frames + 1);
    }
    s.packet(packet);
    s.end_frame();
    fault_case(b, s, name, true);
    b.stream->p_valid = 0.8;
  }
  b.stream->p_valid = 0.8;
  return b.env.finish();
}

// state words after reset and after a fault clear: a frame that leaves
// POINT_SIZE out draws its points at the reset size of one pixel, also after
// a faulting frame that had set another size
Scene points_frame(FaultBench& b, const TargetSetup& t, uint32_t point_size) {
  Rng& rng = b.env.rng;
  Scene s;
  const std::vector<uint32_t> w = t.words();
  s.set_state(0, std::vector<uint32_t>(w.begin(), w.begin() + 7));
  s.set_state(8, std::vector<uint32_t>(w.begin() + 8, w.end()));
  if (point_size) s.set_word(7, point_size);
  std::vector<md::Beat> points;
  for (int i = 0; i < 40; ++i)
    points.push_back(pixel_vertex(rng.uniform(2, t.width - 2), rng.uniform(2, t.height - 2), rng.uniform(0.1, 0.9), t));
  s.draw(kPointList, points);
  triangles(s, rng, t, 6, 40.0);
  s.end_frame();
  return s;
}

int test_reset_state(FaultBench& b) {
  TargetSetup t = target_for(b, 0);
#if CHD_FAULT_TOP
  b.add_target_windows(t);
#endif
  const auto next = b.model_next();
  b.snapshot_counters();
  b.begin_segment(next.first, next.second, nullptr);
  b.submit_segment(points_frame(b, t, 0));
  if (b.wait_done(2000000, "points after reset")) b.check_segment("points after reset");

  TargetSetup t1 = target_for(b, 1);
#if CHD_FAULT_TOP
  b.add_target_windows(t1);
#endif
  Scene f = points_frame(b, t1, 0x0400);
  f.dwords.pop_back();
  f.packet_ends.pop_back();
  f.packet({0x05u});
  const auto after = b.model_next();
  b.snapshot_counters();
  b.begin_segment(after.first, after.second, &b.model->state());
  b.probe->arm();
  b.submit_segment(f);
  if (!b.model_faulted()) {
    b.env.error("test scene: no fault in the model");
    return b.env.finish();
  }
  Expect e = b.model_expect();
  e.what = "illegal opcode after four-pixel points";
  b.await_fault({e}, 400000);
  if (b.env.stopped()) return b.env.finish();
  b.recover(true);
  TargetSetup t2 = target_for(b, 2);
#if CHD_FAULT_TOP
  b.add_target_windows(t2);
#endif
  b.restart(points_frame(b, t2, 0), "points after the fault clear");
  return b.env.finish();
}

// clean frames submitted one at a time with the block idle in between; the
// frames every restart relies on, without a fault
int test_frames(FaultBench& b) {
  const int frames = (int)b.env.args.num("frames", 12);
  for (int i = 0; i < frames && !b.env.stopped(); ++i) {
    TargetSetup t = target_for(b, i);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    if (b.env.args.has("empty")) {
      // a frame with no primitive right behind one that draws, on the same
      // target: the surface must end with the clear colour
      const auto next = b.model_next();
      b.snapshot_counters();
      b.begin_segment(next.first, next.second, &b.model->state());
#if CHD_FAULT_TOP
      b.add_target_windows(t);
#endif
      Scene e = clean_frame(b, t, 2);
      e.end_frame();
      b.submit_segment(e);
      if (b.wait_done(400000, strf("frame %d and an empty frame", i)))
        b.check_segment(strf("frame %d and an empty frame", i));
    } else if (!run_clean(b, t, strf("frame %d", i))) {
      break;
    }
    b.env.ticks((uint64_t)b.env.rng.range(0, 300));
  }
  return b.env.finish();
}

// ---------------------------------------------------------------- registers

int test_regs(FaultBench& b) {
  Rng& rng = b.env.rng;
  struct Reset {
    uint32_t reg, value;
  };
  const std::vector<Reset> resets = {
      {reg::kId, reg::kIdValue},  {reg::kControl, 0},      {reg::kStatus, 2},       {reg::kIrqStatus, 0},
      {reg::kIrqEnable, 0},       {reg::kRingBase, 0},     {reg::kRingSize, 0},     {reg::kRingHead, 0},
      {reg::kRingTail, 0},        {reg::kPassBase0, 0},    {reg::kPassBase1, 0},    {reg::kBinWinBase, 0},
      {reg::kBinWinLimit, 0},     {reg::kRtWinBase, 0},    {reg::kRtWinLimit, 0},   {reg::kContext, 0},
      {reg::kFrameCount, 0},      {reg::kWatchdog, 0x10000}, {reg::kFaultStatus, 0}, {reg::kFaultCode, 0},
      {reg::kFaultContext, 0},    {reg::kFaultPrim, 0},    {reg::kFaultAddr, 0},    {reg::kCntPrims, 0},
      {reg::kCntNan, 0},          {reg::kCntCulled, 0},    {reg::kCntClipped, 0},   {reg::kCntZeroArea, 0},
      {reg::kCntFace, 0},         {reg::kCntOffTarget, 0}, {reg::kCntPasses, 0},    {0x018, 0},
      {0x01c, 0},                 {0x054, 0},              {0x05c, 0},              {0x078, 0},
      {0x07c, 0},                 {0x0a0, 0},              {0x100, 0},              {0x7fc, 0},
      {0xffc, 0}};
  auto check_resets = [&](const char* when) {
    for (const auto& r : resets) {
      uint32_t resp = 0;
      const uint32_t v = b.rd(r.reg, &resp);
      if (v != r.value || resp != 0)
        b.env.error(strf("%s: register 0x%03x reads 0x%08x resp %u, expected 0x%08x OKAY", when, r.reg, v, resp,
                         r.value));
    }
  };

  // an access in the first cycle after reset: a write, then a read of it
  b.env.assert_reset();
  b.env.ticks(4);
  b.regs->present_during_reset(true);
  const int first_write = b.regs->write(reg::kContext, 0x0badf00d);
  b.env.ticks(2);
  b.env.release_reset();
  const uint64_t released = b.env.cycle;
  b.env.run_until([&] { return b.regs->done(first_write); }, 1000, "the write in the first cycle after reset");
  b.regs->present_during_reset(false);
  if (b.regs->resp(first_write) != 0) b.env.error(strf("write in the first cycle after reset answered %u", b.regs->resp(first_write)));
  if (b.rd(reg::kContext) != 0x0badf00d) b.env.error("the write in the first cycle after reset was lost");
  b.env.info(strf("first-cycle write completed %llu cycles after reset", (unsigned long long)(b.env.cycle - released)));

  // again with a read in the first cycle, then every reset value
  b.env.assert_reset();
  b.env.ticks(3);
  b.regs->present_during_reset(true);
  const int first_read = b.regs->read(reg::kStatus);
  b.env.ticks(1);
  b.env.release_reset();
  b.env.run_until([&] { return b.regs->done(first_read); }, 1000, "the read in the first cycle after reset");
  b.regs->present_during_reset(false);
  if (b.regs->data(first_read) != 2 || b.regs->resp(first_read) != 0)
    b.env.error(strf("STATUS read in the first cycle after reset: 0x%x resp %u", b.regs->data(first_read),
                     b.regs->resp(first_read)));
  check_resets("after reset");

  // BUILD fields
  int log2p = 0;
  while ((512 << log2p) < b.build.pass_prims) ++log2p;
  const uint32_t build_reg = b.rd(reg::kBuild);
  const uint32_t want_build = (uint32_t)b.build.tile_size | ((uint32_t)log2p << 8) |
                              ((uint32_t)b.build.samples << 12) | ((uint32_t)b.build.quads_per_clock << 16);
  if (build_reg != want_build) b.env.error(strf("BUILD 0x%08x, expected 0x%08x", build_reg, want_build));

  // read and write registers while idle
  struct Rw {
    uint32_t reg;
    std::vector<uint32_t> values;
  };
  const std::vector<Rw> rws = {
      {reg::kRingSize, {0x20, 0x01000000, 0x00012340}},
      {reg::kRingBase, {0xffffffe0u, 0x12345660, 0x00000020}},
      {reg::kRingHead, {0x00012334, 0x4, 0x0}},
      {reg::kRingTail, {0x00012338, 0x8, 0x0}},
      {reg::kPassBase0, {0xfffff000u, 0x5a5a5000, 0x00001000}},
      {reg::kPassBase1, {0xa5a5a000u, 0x00fff000, 0x00000000}},
      {reg::kBinWinBase, {0xffffffffu, 0x13572468, 0x00000001}},
      {reg::kBinWinLimit, {0x87654321u, 0xfffffffeu, 0x0}},
      {reg::kRtWinBase, {0xdeadbeefu, 0x1, 0x0}},
      {reg::kRtWinLimit, {0xcafef00du, 0x80000000u, 0x0}},
      {reg::kContext, {0xffffffffu, 0x00000000, 0x13579bdf}},
      {reg::kWatchdog, {0xffffffffu, 0x0, 0x10000}},
      {reg::kIrqEnable, {0x7, 0x5, 0x2, 0x0}},
  };
  for (const auto& r : rws) {
    for (uint32_t v : r.values) {
      const uint32_t resp = b.wr(r.reg, v);
      const uint32_t got = b.rd(r.reg);
      if (resp != 0 || got != v)
        b.env.error(strf("register 0x%03x written 0x%08x while idle: resp %u, reads 0x%08x", r.reg, v, resp, got));
    }
  }
  // partial strobes
  b.wr(reg::kContext, 0x11223344);
  b.wr(reg::kContext, 0xaabbccdd, 0x5);
  if (b.rd(reg::kContext) != 0x11bb33dd) b.env.error(strf("CONTEXT after a strobe 0x5 write: 0x%08x", b.rd(reg::kContext)));
  b.wr(reg::kWatchdog, 0x00000000);
  b.wr(reg::kWatchdog, 0x12345678, 0x8);
  if (b.rd(reg::kWatchdog) != 0x12000000) b.env.error(strf("WATCHDOG after a strobe 0x8 write: 0x%08x", b.rd(reg::kWatchdog)));
  b.wr(reg::kPassBase1, 0x00000000);
  b.wr(reg::kPassBase1, 0xabcde000u, 0x6);
  if (b.rd(reg::kPassBase1) != 0x00cde000u) b.env.error(strf("PASS_BASE1 after a strobe 0x6 write: 0x%08x", b.rd(reg::kPassBase1)));
  b.wr(reg::kContext, 0);
  b.wr(reg::kContext, 0xffffffffu, 0x0);
  if (b.rd(reg::kContext) != 0) b.env.error("a write with no strobe changed CONTEXT");

  // the alignment bits of the ring and the pass regions are dropped when written
  const uint32_t aligned[][3] = {{reg::kRingBase, 0x1234567fu, 0x12345660u}, {reg::kRingSize, 0xffffffffu, 0x01ffffe0u},
                                 {reg::kRingHead, 0xffffffffu, 0x00fffffcu}, {reg::kRingTail, 0x00012347u, 0x00012344u},
                                 {reg::kPassBase0, 0x12345fffu, 0x12345000u}, {reg::kPassBase1, 0xfedcba98u, 0xfedcb000u}};
  for (const auto& a : aligned) {
    const uint32_t resp = b.wr(a[0], a[1]);
    const uint32_t got = b.rd(a[0]);
    if (resp != 0 || got != a[2])
      b.env.error(strf("register 0x%03x written 0x%08x: resp %u, reads 0x%08x, expected 0x%08x", a[0], a[1], resp, got,
                       a[2]));
  }

  // RING_HEAD with fetching enabled is ignored and answered SLVERR, also while idle
  b.wr(reg::kRingSize, 0x1000);
  b.wr(reg::kRingHead, 0x40);
  b.wr(reg::kRingTail, 0x40);
  b.wr(reg::kControl, 1);
  {
    const uint32_t resp = b.wr(reg::kRingHead, 0x80);
    const uint32_t head = b.rd(reg::kRingHead), status = b.rd(reg::kStatus);
    if (resp != 2 || head != 0x40)
      b.env.error(strf("RING_HEAD written with CONTROL.enable set (STATUS 0x%x): resp %u, reads 0x%x, expected SLVERR and "
                       "0x40",
                       status, resp, head));
  }
  b.wr(reg::kControl, 0);

  // read-only registers ignore writes; unmapped writes are OKAY and change nothing
  const uint32_t ro[] = {reg::kId, reg::kBuild, reg::kStatus, reg::kFrameCount, reg::kFaultStatus, reg::kFaultCode,
                         reg::kFaultContext, reg::kFaultPrim, reg::kFaultAddr, reg::kCntPrims, reg::kCntPasses};
  for (uint32_t a : ro) {
    const uint32_t before = b.rd(a);
    const uint32_t resp = b.wr(a, ~before);
    const uint32_t after = b.rd(a);
    if (after != before) b.env.error(strf("read-only register 0x%03x changed by a write: 0x%x -> 0x%x", a, before, after));
    if (resp != 0 && resp != 2) b.env.error(strf("write to read-only register 0x%03x answered %u", a, resp));
  }
  for (uint32_t a : {0x018u, 0x058u, 0x0a4u, 0x200u, 0xff8u}) {
    const uint32_t resp = b.wr(a, 0x5555aaaau);
    uint32_t rresp = 9;
    const uint32_t v = b.rd(a, &rresp);
    if (resp != 0 || v != 0 || rresp != 0)
      b.env.error(strf("unmapped 0x%03x: write answered %u, reads 0x%x resp %u", a, resp, v, rresp));
  }

  // CONTROL: fault clear reads as zero, with or without a fault
  b.wr(reg::kRingHead, 0);
  b.wr(reg::kRingTail, 0);
  b.wr(reg::kControl, 3);
  if (b.rd(reg::kControl) != 1) b.env.error(strf("CONTROL written 3 reads 0x%x, expected 1", b.rd(reg::kControl)));
  b.wr(reg::kControl, 0);
  if (b.rd(reg::kStatus) != 2) b.env.error(strf("STATUS 0x%x with an empty ring, expected idle only", b.rd(reg::kStatus)));

  // registers locked while busy: a draw waits for beats that are withheld
  b.setup.irq_enable = 0;
  b.program();
  b.snapshot_counters();
  b.begin_segment(0, 0, nullptr);
  TargetSetup t = target_for(b, 0);
#if CHD_FAULT_TOP
  b.add_target_windows(t);
#endif
  Scene s = clean_frame(b, t, 2);
  b.submit(s, false);
  b.env.run_until([&] { return (b.rd(reg::kStatus) & reg::kStatusBusy) != 0; }, 20000, "STATUS busy");
  const uint32_t busy_status = b.rd(reg::kStatus);
  if ((busy_status & reg::kStatusIdle) || !(busy_status & reg::kStatusBusy))
    b.env.error(strf("STATUS 0x%x while a draw waits for its beats, expected busy and not idle", busy_status));
  if (b.rd(reg::kIrqStatus) & reg::kIrqRingEmpty)
    b.env.error("IRQ_STATUS.ring_empty set while a draw waits for its beats");
  struct Locked {
    uint32_t reg, value;
  } locked[] = {{reg::kRingBase, 0x00200000}, {reg::kRingSize, 0x8000},     {reg::kRingHead, 0x40},
                {reg::kPassBase0, 0x03000000}, {reg::kPassBase1, 0x04000000}, {reg::kBinWinBase, 0},
                {reg::kBinWinLimit, 0x10},    {reg::kRtWinBase, 0x10},      {reg::kRtWinLimit, 0x20},
                {reg::kContext, 0x77},        {reg::kWatchdog, 0x5}};
  for (const auto& l : locked) {
    const uint32_t before = b.rd(l.reg);
    const uint32_t resp = b.wr(l.reg, l.value, rng.chance(0.5) ? 0xf : 0x1);
    const uint32_t after = b.rd(l.reg);
    if (resp != 2) b.env.error(strf("write to locked register 0x%03x while busy answered %u, expected SLVERR", l.reg, resp));
    if (after != before) b.env.error(strf("locked register 0x%03x changed while busy: 0x%x -> 0x%x", l.reg, before, after));
  }
  // the registers that stay writable
  uint32_t resp = b.wr(reg::kIrqEnable, 0x4);
  if (resp != 0 || b.rd(reg::kIrqEnable) != 4) b.env.error(strf("IRQ_ENABLE write while busy answered %u", resp));
  resp = b.wr(reg::kIrqStatus, 0);
  if (resp != 0) b.env.error(strf("IRQ_STATUS write while busy answered %u", resp));
  resp = b.wr(reg::kRingTail, b.ring_tail);
  if (resp != 0) b.env.error(strf("RING_TAIL write while busy answered %u", resp));
  resp = b.wr(reg::kControl, 1);
  if (resp != 0) b.env.error(strf("CONTROL write while busy answered %u", resp));
  resp = b.wr(reg::kFaultPop, 0);
  if (resp != 0) b.env.error(strf("FAULT_POP write while busy answered %u", resp));
  b.env.ticks(200);
  if (b.top->irq) b.env.error("irq high with ring empty enabled while a draw waits");
  b.push_stream(s.beats);
  if (b.wait_done(1000000, "frame after the locked writes")) b.check_segment("frame after the locked writes");
  b.env.ticks(4);
  if (!b.top->irq) b.env.error("irq low with IRQ_STATUS.ring_empty and its enable set");

  // IRQ_STATUS is write-one-to-clear; irq is the OR of the enabled bits
  const uint32_t irq_status = b.rd(reg::kIrqStatus);
  if (irq_status != (reg::kIrqFrameDone | reg::kIrqRingEmpty))
    b.env.error(strf("IRQ_STATUS 0x%x after a frame, expected frame done and ring empty", irq_status));
  for (uint32_t en = 0; en < 8; ++en) {
    b.wr(reg::kIrqEnable, en);
    b.env.ticks(4);
    const bool want = (irq_status & en) != 0;
    if ((b.top->irq != 0) != want)
      b.env.error(strf("irq %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", (int)b.top->irq, irq_status, en));
  }
  b.wr(reg::kIrqEnable, 7);
  b.wr(reg::kIrqStatus, 0);
  if (b.rd(reg::kIrqStatus) != irq_status) b.env.error("IRQ_STATUS changed by a write of zero");
  b.wr(reg::kIrqStatus, reg::kIrqFrameDone | 0xfffffff8u);
  if (b.rd(reg::kIrqStatus) != reg::kIrqRingEmpty)
    b.env.error(strf("IRQ_STATUS 0x%x after clearing frame done", b.rd(reg::kIrqStatus)));
  b.env.ticks(4);
  if (!b.top->irq) b.env.error("irq low with ring empty still set and enabled");
  b.wr(reg::kIrqStatus, reg::kIrqRingEmpty);
  if (b.rd(reg::kIrqStatus) != 0) b.env.error(strf("IRQ_STATUS 0x%x after clearing both", b.rd(reg::kIrqStatus)));
  b.env.ticks(4);
  if (b.top->irq) b.env.error("irq high with IRQ_STATUS clear");

  // ring empty is raised again once new work is consumed, and the fault bit
  // with its own enable
  run_clean(b, target_for(b, 1), "second frame");
  if (!(b.rd(reg::kIrqStatus) & reg::kIrqRingEmpty)) b.env.error("IRQ_STATUS.ring_empty not raised by the second frame");
  b.wr(reg::kIrqStatus, 7);
  b.setup.irq_enable = reg::kIrqFault;
  b.wr(reg::kIrqEnable, reg::kIrqFault);
  const uint32_t prims_before = b.rd(reg::kCntPrims);
  {
    Scene f;
    f.packet({0xeeu});
    fault_case(b, f, "illegal opcode in the register test", true);
  }
  if (b.rd(reg::kCntPrims) < prims_before) b.env.error("CNT_PRIMS went down across a fault clear");

  // ring wrap: a small ring filled many times over; RING_HEAD only ever
  // stops on a packet boundary
  b.wr(reg::kControl, 0);
  b.setup.ring_size = 256;
  b.setup.ring_head = 0xe0;
  b.setup.irq_enable = 7;
  b.program();
  b.boundaries.clear();
  b.heads_seen.clear();
  {
    const auto next = b.model_next();
    b.snapshot_counters();
    b.begin_segment(next.first, next.second, &b.model->state());
    TargetSetup t2 = target_for(b, 2);
#if CHD_FAULT_TOP
    b.add_target_windows(t2);
#endif
    Scene w;
    w.set_state(0, t2.words());
    for (int i = 0; i < 40; ++i) {
      if (rng.chance(0.5)) w.nop((int)rng.range(0, 20));
      if (rng.chance(0.3)) w.set_state((int)rng.range(0, 3), {0, 1u | (1u << 3) | (1u << 4)});
      triangles(w, rng, t2, (int)rng.range(1, 4), 50.0);
      if (i % 13 == 12) w.end_frame();
    }
    w.end_frame();
    b.submit_segment(w);
    if (b.wait_done(2000000, "ring wrap")) b.check_segment("ring wrap");
    int off = 0;
    for (uint32_t h : b.heads_seen) off += b.boundaries.count(h) ? 0 : 1;
    if (off) b.env.error(strf("%d of %zu RING_HEAD reads were not on a packet boundary", off, b.heads_seen.size()));
    b.env.info(strf("ring wrap: %zu dwords through a 256-byte ring, %zu RING_HEAD reads, %zu distinct",
                    w.dwords.size(), b.heads_seen.size(),
                    std::set<uint32_t>(b.heads_seen.begin(), b.heads_seen.end()).size()));
  }

  // reset clears the counters and every register
  b.env.reset(6);
  check_resets("after the second reset");
  return b.env.finish();
}

// ------------------------------------------------------------------- fuzz

struct FuzzStats {
  int streams = 0;
  int faulted = 0;
  int predicted = 0;
  int injected = 0;
  int pokes = 0;
  int restarts = 0;
  std::map<uint32_t, int> first_codes;
  std::map<uint32_t, int> predicted_codes;
  std::vector<std::string> misses;
  uint64_t cycles = 0;
};

uint32_t random_half(Rng& rng) {
  for (;;) {
    const uint32_t h = rng.u32() & 0xffff;
    if (((h >> 10) & 0x1f) != 0x1f) return h;
  }
}

uint32_t valid_word(Rng& rng, int word, const TargetSetup& t) {
  switch (word) {
    case 0: return (uint32_t)rng.range(0, 2) | (rng.chance(0.5) ? 4u : 0u);
    case 1: return (uint32_t)rng.range(0, 127);
    case 2: return rng.u32() & 0x0fffffffu;
    case 3: return rng.u32() & 0x1ffu;
    case 4:
      return (uint32_t)rng.range(0, 1) | ((uint32_t)rng.range(0, 4) << 1) | ((uint32_t)rng.range(0, 4) << 4) |
             ((uint32_t)rng.range(0, 14) << 7) | ((uint32_t)rng.range(0, 14) << 11) |
             ((uint32_t)rng.range(0, 14) << 15) | ((uint32_t)rng.range(0, 14) << 19) | ((rng.u32() & 15u) << 23);
    case 5:
    case 6: return random_half(rng) | (random_half(rng) << 16);
    case 7: return (uint32_t)rng.range(0x100, 0x4000);
    default: {
      const std::vector<uint32_t> w = t.words();
      if (word >= 8 && word <= 11 && rng.chance(0.1)) {
        const uint32_t specials[] = {0x00000001u, 0x80000000u, 0x7f7fffffu, 0xc1200000u, 0x3a800000u, 0};
        return specials[rng.range(0, 5)];
      }
      if (word >= 19) return rng.u32();
      return w[(size_t)word];
    }
  }
}

uint32_t special_float(Rng& rng) {
  const uint32_t v[] = {0x7fc00000u, 0xffc00000u, 0x7f800001u, 0x7fbfffffu, 0x7f800000u, 0xff800000u,
                        0x00000001u, 0x807fffffu, 0x00400000u, 0x7f7fffffu, 0xff7fffffu, 0x7e967699u,
                        0x00000000u, 0x80000000u, 0xbf800000u, 0x4f000000u, 0xcf000000u, 0x35800000u};
  return v[rng.range(0, (int64_t)(sizeof(v) / sizeof(v[0])) - 1)];
}

const double kWildVertices = 0.05;

md::Beat fuzz_vertex(Rng& rng, const TargetSetup& t) {
  md::Beat b;
  if (rng.chance(0.85)) {
    const double w = rng.chance(0.9) ? rng.uniform(0.5, 3.0) : rng.uniform(-2.0, 0.5);
    b = clip_vertex(rng.uniform(-200.0, t.width + 200.0), rng.uniform(-200.0, t.height + 200.0),
                    rng.uniform(-0.1, 1.1), w, t.width, t.height);
  } else {
    b = clip_vertex(rng.uniform(0, t.width), rng.uniform(0, t.height), 0.5, 1.0, t.width, t.height);
    uint32_t* c[4] = {&b.x, &b.y, &b.z, &b.w};
    const int n = (int)rng.range(1, 4);
    for (int i = 0; i < n; ++i) *c[rng.range(0, 3)] = special_float(rng);
  }
  return b;
}

struct FuzzStream {
  Scene scene;
  TargetSetup target;
  bool bus = false;
  AxiErrorRule rule;
  bool be_bus = false;
  std::vector<std::pair<uint32_t, uint32_t>> pokes;  // address, value; value ~0 is a read
  std::string summary;
};

FuzzStream make_stream(uint64_t seed, int index, bool top_level) {
  Rng rng(seed * 0x2545f4914f6cdd1dULL + 7);
  FuzzStream f;
  TargetSetup& t = f.target;
  if (top_level) {
    t.width = (int)rng.range(8, 128);
    t.height = (int)rng.range(8, 96);
  } else {
    t.width = rng.chance(0.3) ? 2048 : (int)rng.range(1, 2048);
    t.height = rng.chance(0.3) ? 2048 : (int)rng.range(1, 2048);
  }
  t.format = (int)rng.range(0, 2);
  // 16 MB per stream, a 2 MB slot per render target
  const uint32_t base = kSurfaceBase + (uint32_t)(index % 100) * 0x01000000u;
  int slot = 0;
  auto place = [&](TargetSetup& x) {
    const uint32_t b = base + (uint32_t)(slot++ % 8) * 0x00200000u;
    x.color_base = b;
    x.depth_base = b + 0x00080000;
    x.scratch_color_base = b + 0x00100000;
    x.scratch_depth_base = b + 0x00180000;
  };
  place(t);
  Scene& s = f.scene;
  std::vector<uint32_t> words = t.words();
  for (int i = 0; i < 12; ++i) words[(size_t)i] = valid_word(rng, i, t);
  words[8] = t.words()[8];
  words[10] = t.words()[10];
  s.set_state(0, words);
  const int packets = (int)rng.range(1, 12);
  bool truncated = false;
  std::string sum;
  for (int i = 0; i < packets && !truncated; ++i) {
    const double r = rng.uniform();
    if (r < 0.45) {
      // the random geometry scenes' draws, with a few vertices anywhere or
      // holding NaN, infinity, denormal or extreme values
      std::vector<md::Beat> beats;
      const int topology = random_geometry_beats(s, rng, t, (int)rng.range(1, 60), &beats);
      for (auto& x : beats)
        if (!x.restart && rng.chance(kWildVertices)) x = fuzz_vertex(rng, t);
      const int count = (int)beats.size();
      for (auto& x : beats) x.last = false;
      beats.back().last = true;
      if (rng.chance(0.035) && count > 1) {
        beats.back().last = false;
        beats[(size_t)rng.range(0, count - 2)].last = true;
        sum += "E";
      } else if (rng.chance(0.025)) {
        beats.back().last = false;
        const int extra = (int)rng.range(1, 3);
        for (int k = 0; k < extra; ++k) {
          md::Beat x = fuzz_vertex(rng, t);
          x.last = k == extra - 1;
          beats.push_back(x);
        }
        sum += "M";
      } else {
        sum += "D";
      }
      s.packet({0x02u | ((uint32_t)topology << 8), (uint32_t)count});
      s.beats.insert(s.beats.end(), beats.begin(), beats.end());
    } else if (r < 0.65) {
      const int first = (int)rng.range(0, 11);
      const int count = (int)rng.range(1, 12 - first);
      std::vector<uint32_t> v;
      for (int k = 0; k < count; ++k) v.push_back(valid_word(rng, first + k, t));
      if (rng.chance(0.08)) {
        const std::vector<BadWord> bad = bad_words(t);
        const BadWord& bw = bad[(size_t)rng.range(0, (int64_t)bad.size() - 1)];
        s.set_state(bw.word, {bw.value});
        sum += "x";
      } else {
        s.set_state(first, v);
        sum += "s";
      }
      if (rng.chance(0.1)) {
        std::vector<uint32_t> v2;
        for (int k = 19; k < 22; ++k) v2.push_back(valid_word(rng, k, t));
        s.set_state(19, v2);
      }
    } else if (r < 0.73) {
      std::vector<uint32_t> p(1 + (size_t)rng.range(0, 8));
      for (auto& x : p) x = rng.u32();
      p[0] = (uint32_t)(p.size() - 1) << 8;
      s.packet(p);
      sum += "n";
    } else if (r < 0.86) {
      s.end_frame();
      sum += "F";
    } else if (r < 0.885) {
      if (rng.chance(0.5)) {
        s.packet({(uint32_t)rng.range(4, 255) | (rng.u32() & 0xffffff00u)});
      } else {
        const uint32_t hdr[] = {0x00u | (1u << 24), 0x01u | (1u << 16) | (1u << 27), 0x02u | (1u << (11 + rng.range(0, 20))),
                                0x03u | (1u << (8 + rng.range(0, 23)))};
        s.packet({hdr[rng.range(0, 3)], 0, 0});
      }
      sum += "I";
    } else if (r < 0.91) {
      const uint32_t topology = rng.chance(0.5) ? (uint32_t)rng.range(6, 7) : (uint32_t)rng.range(0, 5);
      const uint32_t count = topology >= 6 ? 3u : (rng.chance(0.5) ? 0u : (uint32_t)rng.range(1 << 24, 0xffffffff));
      s.packet({0x02u | (topology << 8), count});
      sum += "T";
    } else if (r < 0.93) {
      const uint32_t first = (uint32_t)rng.range(0, 30), count = rng.chance(0.3) ? 0u : (uint32_t)rng.range(23 - std::min<uint32_t>(first, 22), 30);
      std::vector<uint32_t> p{0x01u | (first << 8) | (count << 16)};
      for (uint32_t k = 0; k < count; ++k) p.push_back(0);
      s.packet(p);
      sum += "R";
    } else if (r < 0.945) {
      // a packet cut short by the tail
      const int kind = (int)rng.range(0, 2);
      if (kind == 0) s.dwords.push_back((uint32_t)rng.range(2, 40) << 8);
      else if (kind == 1) s.dwords.push_back(0x01u | (3u << 16));
      else s.dwords.push_back(0x02u);
      s.packet_ends.push_back(s.dwords.size());
      truncated = true;
      sum += "P";
    } else {
      // a new render target
      TargetSetup t2 = t;
      place(t2);
      if (top_level) {
        t2.width = (int)rng.range(8, 128);
        t2.height = (int)rng.range(8, 96);
      } else {
        t2.width = (int)rng.range(1, 2048);
        t2.height = (int)rng.range(1, 2048);
      }
      t2.format = (int)rng.range(0, 2);
      std::vector<uint32_t> w2 = t2.words();
      s.set_state(12, std::vector<uint32_t>(w2.begin() + 12, w2.end()));
      sum += "t";
    }
  }
  if (!truncated) s.end_frame();
  if (rng.chance(0.15)) {
    f.bus = true;
    f.rule.resp = rng.chance(0.5) ? 2 : 3;
    f.rule.skip = (int)rng.range(0, 25);
    f.rule.count = rng.chance(0.8) ? 1 : 2;
    f.be_bus = top_level && rng.chance(0.4);
    f.rule.requester = f.be_bus ? (int)rng.range(0, 1) : (int)rng.range(0, 2);
    sum += f.be_bus ? "+be" : "+fe";
  }
  if (rng.chance(0.3)) {
    const int n = (int)rng.range(1, 6);
    for (int i = 0; i < n; ++i) {
      const uint32_t choices[] = {reg::kId, reg::kStatus, reg::kIrqEnable, reg::kContext, reg::kWatchdog, 0x0f0, 0x3fc,
                                  reg::kCntPrims, reg::kFaultStatus, reg::kControl};
      const uint32_t a = choices[rng.range(0, 9)];
      f.pokes.push_back({a, rng.chance(0.5) ? ~0u : rng.u32()});
    }
    sum += "+p";
  }
  f.summary = sum;
  return f;
}

// one fuzzed stream from a clean block; returns false when the block must be reset
bool run_stream(FaultBench& b, FuzzStats& st, uint64_t seed, int index) {
  const FuzzStream f = make_stream(seed, index, CHD_FAULT_TOP != 0);
  const int errors_before = b.env.errors();
  const uint64_t viol_before = b.violations();
  const uint64_t start = b.env.cycle;
  std::string miss;
  auto add_miss = [&](const std::string& m) {
    if (miss.empty()) miss = m;
  };
  ++st.streams;

  const auto next = b.model_next();
  b.snapshot_counters();
  b.begin_segment(next.first, next.second, nullptr);
#if CHD_FAULT_TOP
  // the surfaces of earlier streams are no longer written
  b.windows_added.clear();
  FaultBench::reset_windows(b.be_axi, {});
#endif
  b.dump = b.env.args.num("dump_stream", 0) == (long long)seed;
  if (b.dump) {
    std::string d;
    for (uint32_t w : f.scene.dwords) d += strf(" %08x", w);
    b.env.info(strf("stream %llu [%s] %zu beats, dwords:%s", (unsigned long long)seed, f.summary.c_str(),
                    f.scene.beats.size(), d.c_str()));
  }
#if CHD_FAULT_TOP
  if (b.dump) {
    const uint32_t watch = f.target.color_base;
    b.be_axi->on_write = [&b, watch](const AxiWriteEvent& ev) {
      if (ev.addr <= watch && watch < ev.addr + 32 && ((ev.strb >> (watch - ev.addr)) & 1u))
        b.env.info(strf("  be write response at cycle %llu: id %u addr 0x%llx strobes 0x%08x resp %u first dword 0x%08x",
                        (unsigned long long)ev.cycle, ev.id, (unsigned long long)ev.addr, ev.strb, ev.resp,
                        ev.data[(watch - ev.addr) / 4]));
    };
    b.be_axi->on_read = [&b, watch](uint64_t addr, uint32_t id, int len, uint32_t resp) {
      if (addr <= watch && watch < addr + 32ull * (uint64_t)len)
        b.env.info(strf("  be read of 0x%llx (%d beats) id %u done at cycle %llu resp %u", (unsigned long long)addr, len,
                        id, (unsigned long long)b.env.cycle, resp));
    };
  } else {
    b.be_axi->on_write = nullptr;
    b.be_axi->on_read = nullptr;
  }
#endif
  if (b.dump) {
    md::Model m(b.build);
    m.run(std::vector<uint32_t>(f.scene.dwords.begin(), f.scene.dwords.begin() + 23), 0, {});
    for (size_t i = 0; i < f.scene.beats.size(); ++i) {
      const md::Beat& x = f.scene.beats[i];
      const md::Model::VertexResult r = m.transform(x);
      b.env.info(strf("  beat %zu: %08x %08x %08x %08x%s%s -> bad %d outcode 0x%x guard %d screen %d,%d z %u", i, x.x,
                      x.y, x.z, x.w, x.restart ? " restart" : "", x.last ? " last" : "", (int)r.bad, r.outcode,
                      (int)r.outside_guard, r.screen.x, r.screen.y, r.screen.z));
    }
  }
  for (AxiSlave* s : b.masters()) s->error_events.clear();
  if (f.bus) {
    (f.be_bus ? b.be_axi : b.fe_axi)->error_rules.push_back(f.rule);
    ++st.injected;
  }
  b.probe->arm();
  b.submit(f.scene);
  const bool predicted = b.model_faulted();
  Expect model_e;
  if (predicted) {
    ++st.predicted;
    model_e = b.model_expect();
    ++st.predicted_codes[model_e.code];
    if (b.env.args.has("list"))
      b.env.info(strf("stream %llu [%s] predicts %s", (unsigned long long)seed, f.summary.c_str(),
                      b.expect_text(model_e).c_str()));
  }

  // pokes: reads anywhere, writes that leave the run undisturbed
  std::vector<int> poke_handles;
  for (const auto& p : f.pokes) {
    ++st.pokes;
    if (p.second == ~0u) {
      poke_handles.push_back(b.regs->read(p.first));
    } else if (p.first == reg::kIrqEnable) {
      // irq times the abort, so it stays the fault alone
      poke_handles.push_back(b.regs->write(p.first, reg::kIrqFault));
    } else if (p.first == reg::kContext) {
      poke_handles.push_back(b.regs->write(p.first, b.setup.context));
    } else if (p.first == reg::kWatchdog) {
      poke_handles.push_back(b.regs->write(p.first, b.setup.watchdog));
    } else if (p.first == reg::kControl) {
      // a fault clears CONTROL.enable, which this write may set again
      b.control_poked = true;
      poke_handles.push_back(b.regs->write(p.first, 1));
    } else {
      poke_handles.push_back(b.regs->write(p.first, p.second));
    }
  }

  // until the fault interrupt, or the stream done with the block idle
  const int passes = (int)b.model->passes().size() - b.seg_pass;
  bool done = false;
  const uint64_t limit = 300000;
  while (!b.env.stopped() && !done) {
    b.env.ticks(50);
    if (b.probe->irq_rise) break;
    if (b.env.cycle - start > limit) {
      add_miss(strf("hang: neither a fault nor the end of the stream after %llu cycles (STATUS 0x%x); outstanding: %s",
                    (unsigned long long)limit, b.rd(reg::kStatus), b.env.outstanding().c_str()));
      break;
    }
    // with a fault predicted, beats past it stay queued and passes are dropped
    bool quiet = predicted || b.stream->pending() == 0;
#if CHD_FAULT_TOP
    quiet = quiet && b.shader->answerable_count() == 0;
#else
    quiet = quiet && (predicted || b.backend->released >= passes) && b.backend->idle();
#endif
    if (!quiet || (predicted && b.env.cycle - start < 5000)) continue;
    const uint32_t status = b.rd(reg::kStatus);
    const uint32_t irq = b.rd(reg::kIrqStatus);
    int frames = 0;
    for (size_t i = (size_t)b.seg_frame; i < b.model->frames().size(); ++i) frames += b.model->frames()[i].ended ? 1 : 0;
    if (b.probe->irq_rise) break;
    if ((status & reg::kStatusIdle) && (irq & reg::kIrqRingEmpty) && !(status & reg::kStatusFault) &&
        (predicted || b.rd(reg::kFrameCount) - b.frame_base >= (uint32_t)frames))
      done = true;
  }
  for (const int h : poke_handles) {
    b.env.run_until([&] { return b.regs->done(h); }, 20000, "register poke");
  }
  for (size_t i = 0; i < f.pokes.size(); ++i) {
    const auto& p = f.pokes[i];
    const uint32_t resp = b.regs->resp(poke_handles[i]), data = b.regs->data(poke_handles[i]);
    if (p.second == ~0u) {
      if (resp != 0) add_miss(strf("poke: read of 0x%03x answered %u", p.first, resp));
      if (p.first == reg::kId && data != reg::kIdValue) add_miss(strf("poke: ID read 0x%x", data));
      if ((p.first == 0x0f0 || p.first == 0x3fc) && data != 0) add_miss(strf("poke: unmapped 0x%03x read 0x%x", p.first, data));
    } else if ((p.first == 0x0f0 || p.first == 0x3fc || p.first == reg::kIrqEnable || p.first == reg::kControl) &&
               resp != 0) {
      add_miss(strf("poke: write of 0x%03x answered %u", p.first, resp));
    }
  }
  if (b.rd(reg::kContext) != b.setup.context) add_miss("poke: CONTEXT changed");
  b.wr(reg::kIrqEnable, b.setup.irq_enable);

  if (b.dump) {
    b.env.info(strf("rule: requester %d skip %d count %d resp %u; %llu injected on fe; %zu error events", f.rule.requester,
                    f.rule.skip, f.rule.count, f.rule.resp, (unsigned long long)b.fe_axi->errors_injected,
                    b.fe_axi->error_events.size()));
    for (const AxiErrorEvent& ev : b.fe_axi->error_events)
      b.env.info(strf("  error event cycle %llu addr 0x%llx id %u %s resp %u", (unsigned long long)ev.cycle,
                      (unsigned long long)ev.addr, ev.id, ev.write ? "write" : "read", ev.resp));
  }
  // bus errors the block took, with the code each should log
  std::vector<std::pair<AxiErrorEvent, uint32_t>> events;
  for (const AxiErrorEvent& ev : b.fe_axi->error_events) events.push_back({ev, 7u});
  if (b.be_axi)
    for (const AxiErrorEvent& ev : b.be_axi->error_events) events.push_back({ev, 8u});
  std::sort(events.begin(), events.end(), [](const std::pair<AxiErrorEvent, uint32_t>& x,
                                              const std::pair<AxiErrorEvent, uint32_t>& y) {
    return x.first.cycle < y.first.cycle;
  });
  bool reset_after = false;
  if (b.probe->irq_rise) {
    ++st.faulted;
    std::vector<Expect> expects;
    if (predicted) {
      model_e.what = strf("stream %llu", (unsigned long long)seed);
      expects.push_back(model_e);
    }
    for (const auto& ev : events) {
      Expect e;
      e.code = ev.second;
      e.addrs = {(uint32_t)ev.first.addr};
      e.earliest = ev.first.cycle;
      e.exact = true;
      e.what = strf("stream %llu", (unsigned long long)seed);
      const int requester = (int)((ev.first.id >> 2) & 3);
      const uint32_t addr = (uint32_t)ev.first.addr;
      const bool region = (addr >= b.setup.pass_base[0] && addr < b.setup.pass_base[0] + b.build.region_bytes()) ||
                          (addr >= b.setup.pass_base[1] && addr < b.setup.pass_base[1] + b.build.region_bytes());
      if (ev.second == 7 && region) {
        // pass and primitive by the burst
        for (Expect x : b.region_expects(addr)) {
          x.earliest = e.earliest;
          x.exact = true;
          x.what = e.what;
          expects.push_back(x);
        }
        continue;
      }
      if (ev.second == 8 && requester == 0 && region) {
        const uint32_t base = addr >= b.setup.pass_base[1] && addr < b.setup.pass_base[1] + b.build.region_bytes()
                                  ? b.setup.pass_base[1]
                                  : b.setup.pass_base[0];
        // a record read names its primitive, other reads of the back end none
        e.prims = {addr - base < b.build.state_offset() ? (addr - base) / 64 : kNoPrim};
      } else {
        e.prims = {kNoPrim};
      }
      expects.push_back(e);
    }
    if (expects.empty()) {
      Expect any;
      any.code = 0xff;
      any.what = strf("stream %llu", (unsigned long long)seed);
      expects.push_back(any);
    }
    Record r;
    b.verbose = false;
    const int before = b.env.errors();
    b.await_fault(expects, 10, &r);
    b.verbose = true;
    ++st.first_codes[r.code];
    if (!predicted && events.empty()) add_miss(strf("unexpected fault: %s", r.text().c_str()));
    else if (b.env.errors() != before) add_miss(strf("fault record or abort wrong: %s", r.text().c_str()));
    // every bus error is logged or counted lost; the predicted fault is
    // raised only when it comes first, since no fault of cmd or clip is
    // raised during an abort
    const bool predicted_first = predicted && b.matches(r, model_e);
    const int faults = (int)events.size() + (predicted_first ? 1 : 0);
    if (r.held() + r.lost() != faults) {
      std::string held;
      for (int i = 0; i < r.held() && !b.env.stopped(); ++i) {
        held += "; " + b.read_record().text();
        b.wr(reg::kFaultPop, 0);
      }
      add_miss(strf("faults not all logged: %zu bus errors%s, %d records held and %d lost%s", events.size(),
                    predicted_first ? " and the predicted fault" : "", r.held(), r.lost(), held.c_str()));
    }
    b.recover(true);
    // the restart from the reset state is predicted exactly; the aborted
    // stream's surfaces are written no more, and may overlap the restart's
    TargetSetup t2 = target_for(b, index);
#if CHD_FAULT_TOP
    b.windows_added.clear();
    FaultBench::reset_windows(b.be_axi, {});
    b.add_target_windows(t2);
#endif
    const int restart_errors = b.env.errors();
    b.restart(clean_frame(b, t2, 2), strf("stream %llu", (unsigned long long)seed));
    ++st.restarts;
    if (b.env.errors() != restart_errors) add_miss("the restart after the fault differs from the model");
  } else if (done) {
    if (predicted) add_miss(strf("predicted fault %s not raised", b.expect_text(model_e).c_str()));
    else if (!events.empty()) add_miss(strf("%zu bus errors taken without a fault", events.size()));
    else b.check_segment(strf("stream %llu", (unsigned long long)seed));
  } else {
    reset_after = true;
  }
  b.probe->disarm();
  if (b.violations() != viol_before) add_miss(strf("%llu memory rule breaches or writes outside the windows",
                                                  (unsigned long long)(b.violations() - viol_before)));
  if (miss.empty() && b.env.errors() != errors_before) add_miss("checks failed, see the errors above");
  if (!miss.empty()) {
    st.misses.push_back(strf("stream %llu [%s]: %s", (unsigned long long)seed, f.summary.c_str(), miss.c_str()));
    reset_after = true;
  }
  for (AxiSlave* s : b.masters()) s->error_rules.clear();
  st.cycles += b.env.cycle - start;
  return !reset_after;
}

int test_fuzz(FaultBench& b) {
  const uint64_t first = (uint64_t)b.env.args.num("first", 1);
  const int count = (int)b.env.args.num("count", 100);
  FuzzStats st;
  b.setup.watchdog = 20000;
  b.verbose = false;
#if !CHD_FAULT_TOP
  b.backend->p_read_rows = b.env.args.real("rows", 0.3);
#endif
  bool fresh = true;
  for (int i = 0; i < count && !b.env.stopped(); ++i) {
    if (fresh) {
      b.stream->flush(true);
      b.env.reset(6);
      for (int k = 0; k < 2; ++k) {
        b.written[k].clear();
        b.write_error[k] = 0;
      }
      b.setup.ring_size = 0x1000;
      b.setup.ring_head = (uint32_t)b.env.rng.range(0, 1023) * 4;
      b.program();
      b.new_model_at(0, 0, nullptr);
      b.seg_first_number = 0;
    }
    fresh = !run_stream(b, st, first + (uint64_t)i, i);
  }
  b.env.figure("fuzz_streams", strf("%d (seeds %llu to %llu)", st.streams, (unsigned long long)first,
                                    (unsigned long long)(first + (uint64_t)count - 1)));
  b.env.figure("fuzz_faulted", strf("%d (model predicted %d, bus errors injected in %d, register pokes %d)", st.faulted,
                                    st.predicted, st.injected, st.pokes));
  b.env.figure("fuzz_restarts_compared", strf("%d", st.restarts));
  std::string codes;
  for (const auto& kv : st.first_codes) codes += strf("%s%u %s: %d", codes.empty() ? "" : ", ", kv.first, code_name(kv.first), kv.second);
  b.env.figure("fuzz_first_record_codes", codes.empty() ? "none" : codes);
  codes.clear();
  for (const auto& kv : st.predicted_codes) codes += strf("%s%u %s: %d", codes.empty() ? "" : ", ", kv.first, code_name(kv.first), kv.second);
  b.env.figure("fuzz_predicted_codes", codes.empty() ? "none" : codes);
  b.env.figure("fuzz_abort_cycles_max", strf("%llu", (unsigned long long)b.abort_cycles_max));
  b.env.figure("fuzz_cycles", strf("%llu", (unsigned long long)st.cycles));
  b.env.figure("fuzz_misses", strf("%zu", st.misses.size()));
  for (const auto& m : st.misses) std::printf("MISS %s\n", m.c_str());
  if (!st.misses.empty()) b.env.error(strf("%zu of %d streams missed", st.misses.size(), st.streams));
  return b.env.finish();
}

// assembled primitives of a scene by topology and by the planes that send
// them to the clipper, classified with the model's vertex transform under the
// state words set so far. A stream is followed up to the first packet or draw
// that would fault.
struct GeometryShare {
  uint64_t prims = 0;
  uint64_t points = 0;
  uint64_t lines = 0;
  uint64_t bad = 0;
  uint64_t culled = 0;
  uint64_t clipped = 0;
  uint64_t near = 0;
  uint64_t far = 0;
  uint64_t w_plane = 0;
  uint64_t guard = 0;
  int scenes = 0;
  int cut = 0;

  void primitive(int topology, const std::vector<md::Model::VertexResult>& corners) {
    const bool small = topology >= kPointList;
    const int32_t narrow_lo = -(1 << 20) + (1 << 14), narrow_hi = (1 << 20) - (1 << 14) - 1;
    bool any_bad = false, outside = false;
    uint32_t all = 0x7f, any = 0;
    for (const auto& v : corners) {
      any_bad = any_bad || v.bad;
      all &= v.outcode;
      any |= v.outcode;
      const bool narrow = v.screen.x < narrow_lo || v.screen.x > narrow_hi || v.screen.y < narrow_lo ||
                          v.screen.y > narrow_hi;
      outside = outside || (v.outside_guard && !(v.outcode & 64)) || (small && narrow);
    }
    ++prims;
    points += topology == kPointList;
    lines += topology == kLineList || topology == kLineStrip;
    if (any_bad) {
      ++bad;
    } else if (all) {
      ++culled;
    } else if ((any & (16 | 32 | 64)) || outside) {
      ++clipped;
      near += (any & 16) != 0;
      far += (any & 32) != 0;
      w_plane += (any & 64) != 0;
      guard += outside;
    }
  }

  void add(const md::Build& build, const Scene& s) {
    ++scenes;
    md::Model m(build);
    size_t start = 0, beat = 0;
    for (const size_t end : s.packet_ends) {
      const std::vector<uint32_t> p(s.dwords.begin() + (ptrdiff_t)start, s.dwords.begin() + (ptrdiff_t)end);
      const uint32_t offset = (uint32_t)start * 4;
      start = end;
      const uint32_t op = p[0] & 0xffu;
      if ((op == 0 && (p[0] >> 24) == 0) || p[0] == 0x03u) continue;
      if (op == 1) {
        if (m.run(p, offset, {})) continue;
        ++cut;
        return;
      }
      const int topology = (int)((p[0] >> 8) & 0xffu);
      if (op != 2 || p.size() != 2 || (p[0] >> 16) != 0 || topology > kLineStrip || p[1] == 0 ||
          beat + p[1] > s.beats.size()) {
        ++cut;
        return;
      }
      const size_t last = beat + p[1] - 1;
      std::vector<md::Model::VertexResult> v;
      for (; beat <= last; ++beat) {
        const md::Beat& x = s.beats[beat];
        if (x.last != (beat == last)) {
          ++cut;
          return;
        }
        if (x.restart) {
          v.clear();
          continue;
        }
        v.push_back(m.transform(x));
        const size_t n = v.size();
        if ((topology == kTriList && n % 3 == 0) || ((topology == kTriStrip || topology == kTriFan) && n >= 3))
          primitive(topology, {topology == kTriFan ? v[0] : v[n - 3], v[n - 2], v[n - 1]});
        else if (topology == kPointList)
          primitive(topology, {v[n - 1]});
        else if ((topology == kLineList && n % 2 == 0) || (topology == kLineStrip && n >= 2))
          primitive(topology, {v[n - 2], v[n - 1]});
      }
    }
  }

  static std::string share(uint64_t part, uint64_t whole) {
    return strf("%.1f%%", whole ? 100.0 * (double)part / (double)whole : 0.0);
  }
  std::string text() const {
    return strf("%llu primitives: %s points, %s lines, %s to the clipper (near %s, far %s, w plane %s, guard band "
                "%s), %s NaN or infinite, %s culled",
                (unsigned long long)prims, share(points, prims).c_str(), share(lines, prims).c_str(),
                share(clipped, prims).c_str(), share(near, prims).c_str(), share(far, prims).c_str(),
                share(w_plane, prims).c_str(), share(guard, prims).c_str(), share(bad, prims).c_str(),
                share(culled, prims).c_str());
  }
};

// the fuzzed streams of the fuzz tests of this bench's level against scenes
// made as the random geometry tests make them (geom_random at the top level,
// fe_geom_mix on the front end). Each share of points, lines and clipped
// primitives must lie within a fifth of the geometry scenes' share.
int test_share(FaultBench& b) {
  const bool top = CHD_FAULT_TOP != 0;
  GeometryShare fuzz, geometry;
  const std::string seeds = b.env.args.str("seeds", top ? "10001-12000,15001-15200,16001-16200" : "1-2000,5001-5300");
  int index = 0;
  for (size_t at = 0; at < seeds.size();) {
    size_t comma = seeds.find(',', at);
    if (comma == std::string::npos) comma = seeds.size();
    const std::string range = seeds.substr(at, comma - at);
    at = comma + 1;
    const size_t dash = range.find('-');
    const uint64_t lo = std::strtoull(range.c_str(), nullptr, 10);
    const uint64_t hi = dash == std::string::npos ? lo : std::strtoull(range.c_str() + dash + 1, nullptr, 10);
    if (lo == 0 || hi < lo) {
      b.env.error("bad +seeds range '" + range + "'");
      return b.env.finish();
    }
    for (uint64_t seed = lo; seed <= hi; ++seed) fuzz.add(b.build, make_stream(seed, index++, top).scene);
  }

  Rng& rng = b.env.scene_rng;
  const int scenes = (int)b.env.args.num("scenes", 200);
  for (int i = 0; i < scenes; ++i) {
    TargetSetup t;
    if (top) {
      t.width = (int)rng.range(40, 256);
      t.height = (int)rng.range(30, 200);
    } else if (i % 3 == 1) {
      t.width = (int)rng.range(200, 2048);
      t.height = (int)rng.range(200, 2048);
    }
    Scene s;
    s.set_state(0, t.words());
    for (int made = 0; made < 450;) {
      const int n = (int)rng.range(3, top ? 60 : 90);
      random_geometry_draw(s, rng, t, n);
      made += n;
    }
    s.end_frame();
    geometry.add(b.build, s);
  }

  b.env.figure("share_fuzz", strf("%d streams (%d followed to a fault), %s", fuzz.scenes, fuzz.cut,
                                   fuzz.text().c_str()));
  b.env.figure("share_geometry", strf("%d scenes (%d cut short), %s", geometry.scenes, geometry.cut,
                                       geometry.text().c_str()));
  if (geometry.cut) b.env.error("a geometry scene holds a packet that faults");
  const std::tuple<const char*, uint64_t, uint64_t> shares[] = {
      {"points", fuzz.points, geometry.points},   {"lines", fuzz.lines, geometry.lines},
      {"clipped", fuzz.clipped, geometry.clipped}, {"near", fuzz.near, geometry.near},
      {"far", fuzz.far, geometry.far},            {"w plane", fuzz.w_plane, geometry.w_plane},
      {"guard band", fuzz.guard, geometry.guard}};
  for (const auto& x : shares) {
    const double mine = (double)std::get<1>(x) / (double)std::max<uint64_t>(fuzz.prims, 1);
    const double theirs = (double)std::get<2>(x) / (double)std::max<uint64_t>(geometry.prims, 1);
    if (!(mine >= 0.8 * theirs && mine <= 1.25 * theirs) || theirs == 0.0)
      b.env.error(strf("%s: %.2f%% of the fuzzed primitives against %.2f%% of the geometry scenes'", std::get<0>(x),
                       100.0 * mine, 100.0 * theirs));
  }
  return b.env.finish();
}

}  // namespace

#if CHD_FAULT_TOP
// every back-end read and write answered SLVERR for span cycles from the
// first scratch colour store of tile number tile, so pfetch, wb's stores and
// wb's loads report in bursts within a few clocks of each other and their
// queues fill. Every fault must be logged up to eight or counted lost, and
// the records of each source must be its oldest faults in the order raised.
int test_be_burst(FaultBench& b) {
  const int arm_tile = (int)b.env.args.num("tile", 1);
  const int span = (int)b.env.args.num("span", 48);
  AbortRun run;
  run.target = packed_target(b, (int)b.env.args.num("width", 128), (int)b.env.args.num("height", 64), 2);
  const TargetSetup& t = run.target;
  const Scene s = two_pass_frame(b, t, false);
  const int ts = b.build.tile_size, samples = b.build.samples;
  const int tiles_x = (t.width + ts - 1) / ts;
  const uint32_t color_pitch = (uint32_t)((t.width + 15) / 16 * 16 * samples * t.bytes());

  BurstWatch* watch = new BurstWatch(b.env, b.top);
  watch->requester = 1;
  watch->on_seen = [&b] {
    for (int requester : {0, 1}) {
      AxiErrorRule rule;
      rule.requester = requester;
      rule.count = -1;
      rule.resp = 2;
      b.be_axi->error_rules.push_back(rule);
    }
  };
  watch->close_after = (uint64_t)span;
  watch->on_close = [&b] { b.be_axi->error_rules.clear(); };
  watch->arm(tile_rows(b, t, t.scratch_color_base, color_pitch, samples * t.bytes(), arm_tile % tiles_x,
                       arm_tile / tiles_x, 0),
             true);

  start_abort_frame(b, run, s);
  const md::Pass& first = b.model->passes()[(size_t)b.seg_pass];
  const md::Pass& last = b.model->passes()[(size_t)b.seg_pass + 1];
  if (!b.env.run_until([&] { return b.probe->irq_rise != 0; }, 8000000, "the fault interrupt")) return b.env.finish();

  // the errors taken, by source: pfetch reads, wb stores, wb loads
  const char* names[3] = {"pfetch read", "wb store", "wb load"};
  std::vector<AxiErrorEvent> events[3];
  size_t total = 0;
  for (const AxiErrorEvent& ev : b.be_axi->error_events) {
    const uint32_t requester = (ev.id >> 2) & 3u;
    if (requester > 1) continue;
    events[requester == 0 ? 0 : ev.write ? 1 : 2].push_back(ev);
    ++total;
  }
  std::vector<Expect> expects;
  for (int k = 0; k < 3; ++k) {
    for (const AxiErrorEvent& ev : events[k]) {
      Expect e;
      e.code = 8;
      e.addrs = {(uint32_t)ev.addr};
      e.passes = {first.number, last.number};
      if (k) e.prims = {kNoPrim};
      e.earliest = ev.cycle;
      e.exact = true;
      e.what = "back-end error burst";
      expects.push_back(e);
    }
  }
  run.fault_cycle = b.probe->clear_before;
  Record r;
  b.await_fault(expects, 4000, &r);
  if (b.env.stopped()) return b.env.finish();

  // each record is the oldest fault of its source not yet logged
  size_t next[3] = {0, 0, 0};
  std::string sources;
  for (int i = 0; i < r.held() && i < 8 && !b.env.stopped(); ++i) {
    const Record x = b.read_record();
    int found = -1;
    for (int k = 0; k < 3 && found < 0; ++k) {
      if (next[k] < events[k].size() && x.code == 8 && x.addr == (uint32_t)events[k][next[k]].addr) found = k;
    }
    if (found < 0) {
      b.env.error(strf("record %d: %s is not the oldest unlogged fault of any source", i, x.text().c_str()));
    } else {
      ++next[found];
      sources += strf("%s%s", sources.empty() ? "" : ", ", names[found]);
    }
    b.wr(reg::kFaultPop, 0);
  }
  b.env.info(strf("%zu pfetch, %zu store and %zu load errors taken; records from %s; %d held, %d lost",
                  events[0].size(), events[1].size(), events[2].size(), sources.c_str(), r.held(), r.lost()));
  if (r.held() + r.lost() != (int)total)
    b.env.error(strf("%zu back-end faults raised, but FAULT_STATUS holds %d records and counts %d lost", total,
                     r.held(), r.lost()));
  if (r.held() != (int)std::min<size_t>(total, 8))
    b.env.error(strf("FAULT_STATUS holds %d records of %zu faults raised, the log has eight", r.held(), total));

  // how close pfetch and wb came
  long long gap = -1;
  for (const AxiErrorEvent& x : events[0])
    for (int k = 1; k < 3; ++k)
      for (const AxiErrorEvent& y : events[k]) {
        const long long d = std::llabs((long long)x.cycle - (long long)y.cycle);
        if (gap < 0 || d < gap) gap = d;
      }
  b.env.figure("fault_sources", strf("%zu pfetch, %zu store, %zu load", events[0].size(), events[1].size(),
                                     events[2].size()));
  b.env.figure("closest_pair_cycles", gap < 0 ? std::string("none") : strf("%lld", gap));
  b.env.figure("records_held_lost", strf("%d, %d", r.held(), r.lost()));
  if (gap < 0) b.env.error("test scene: pfetch and wb did not both fault");

  b.be_axi->on_write = nullptr;
  restart_after_abort(b, run, "back-end error burst");
  return b.env.finish();
}
#endif

#if CHD_FAULT_TOP
// requests as the block first presents them, and the responses and
// register accesses it takes
class ShaderWatch : public Component {
 public:
  struct Offer {
    uint64_t cycle;  // from base
    int lane;
    uint32_t tag, x, y, prim, pass;
    bool operator==(const Offer& o) const {
      return cycle == o.cycle && lane == o.lane && tag == o.tag && x == o.x && y == o.y && prim == o.prim &&
             pass == o.pass;
    }
    std::string text() const {
      return strf("tag %u on lane %d at %u,%u (prim %u pass %u) from clock %llu", tag, lane, x, y, prim, pass,
                  (unsigned long long)cycle);
    }
  };
  struct Answer {
    uint64_t cycle;
    int lane;
    uint32_t tag;
  };

  ShaderWatch(Env& env, Dut* top, int lanes)
      : Component(env, "shader watch"),
        lanes_(lanes),
        req_valid_(top->shreq_valid),
        req_ready_(top->shreq_ready),
        req_tag_(top->shreq_tag),
        req_x_(top->shreq_x),
        req_y_(top->shreq_y),
        req_prim_(top->shreq_prim),
        req_pass_(top->shreq_pass),
        rsp_valid_(top->shrsp_valid),
        rsp_ready_(top->shrsp_ready),
        rsp_tag_(top->shrsp_tag),
        ar_valid_(top->s_axil_arvalid),
        ar_ready_(top->s_axil_arready),
        aw_valid_(top->s_axil_awvalid),
        aw_ready_(top->s_axil_awready),
        w_valid_(top->s_axil_wvalid),
        w_ready_(top->s_axil_wready) {
    held_.assign(lanes, false);
  }

  uint64_t base = 0;
  std::vector<Offer> offers;
  std::vector<Answer> answers;
  // register reads by their address handshake, writes by the later of address and data
  std::vector<uint64_t> reads, writes;

  void restart() {
    base = env_.cycle;
    offers.clear();
    answers.clear();
    reads.clear();
    writes.clear();
  }

  void reset() override {
    held_.assign(lanes_, false);
    aw_.clear();
    w_.clear();
  }

  void sample() override {
    const uint64_t valid = req_valid_.get(), ready = req_ready_.get();
    for (int l = 0; l < lanes_; ++l) {
      const bool v = (valid >> l) & 1u;
      if (v && !held_[l]) {
        offers.push_back({env_.cycle - base, l, (uint32_t)req_tag_.bits(9 * l, 9), (uint32_t)req_x_.bits(11 * l, 11),
                          (uint32_t)req_y_.bits(11 * l, 11), (uint32_t)req_prim_.bits(11 * l, 11),
                          (uint32_t)req_pass_.bits(8 * l, 8)});
      }
      held_[l] = v && !((ready >> l) & 1u);
    }
    const uint64_t taken = rsp_valid_.get() & rsp_ready_.get();
    for (int l = 0; l < lanes_; ++l)
      if ((taken >> l) & 1u) answers.push_back({env_.cycle, l, (uint32_t)rsp_tag_.bits(9 * l, 9)});

    if (ar_valid_.high() && ar_ready_.high()) reads.push_back(env_.cycle);
    if (aw_valid_.high() && aw_ready_.high()) aw_.push_back(env_.cycle);
    if (w_valid_.high() && w_ready_.high()) w_.push_back(env_.cycle);
    while (!aw_.empty() && !w_.empty()) {
      writes.push_back(std::max(aw_.front(), w_.front()));
      aw_.erase(aw_.begin());
      w_.erase(w_.begin());
    }
  }

 private:
  int lanes_;
  Sig req_valid_, req_ready_, req_tag_, req_x_, req_y_, req_prim_, req_pass_;
  Sig rsp_valid_, rsp_ready_, rsp_tag_;
  Sig ar_valid_, ar_ready_, aw_valid_, aw_ready_, w_valid_, w_ready_;
  std::vector<bool> held_;
  std::vector<uint64_t> aw_, w_;
};

// a bench started with plusargs of another build would bind the wrong lanes
bool check_build(FaultBench& b) {
  int prims_code = 0;
  for (int p = b.build.pass_prims; p > 512; p /= 2) ++prims_code;
  const uint32_t want = (uint32_t)b.build.tile_size | ((uint32_t)prims_code << 8) | ((uint32_t)b.build.samples << 12) |
                        ((uint32_t)b.build.quads_per_clock << 16);
  const uint32_t got = b.rd(reg::kBuild);
  if (got == want) return true;
  b.env.error(strf("BUILD reads 0x%08x but the bench was started for 0x%08x; give the test its build's +tile_size, "
                   "+pass_prims, +samples and +quads_per_clock",
                   got, want));
  return false;
}

// register accesses back to back, and every quad answered well inside the
// abort's time limit, so that a shader fault is the abort's only record
void steady_traffic(FaultBench& b) {
  b.regs->p_valid = 1.0;
  b.regs->p_ready = 1.0;
  b.shader->p_rsp_valid = 1.0;
  b.shader->latency_max = 200;
}

TargetSetup small_target(FaultBench& b) {
  TargetSetup t = target_for(b, 0);
  t.width = 16;
  t.height = 16;
  t.format = 0;
  return t;
}

Scene one_triangle(const TargetSetup& t, double size) {
  Scene s;
  s.set_state(0, t.words());
  s.draw(kTriList, {pixel_vertex(1, 1, 0.5, t), pixel_vertex(1 + size, 1, 0.5, t), pixel_vertex(1, 1 + size, 0.5, t)});
  s.end_frame();
  return s;
}

// clocks from a shader fault to its record and STATUS.draining, the register
// reads that see them included
const uint64_t kAbortStartClocks = 40;

struct AbortStart {
  uint64_t draining = 0;
  uint64_t record = 0;
  bool seen() const { return draining && record; }
};

void poll_abort_start(FaultBench& b, AbortStart& a, uint64_t until) {
  while (!b.env.stopped() && b.env.cycle <= until && !a.seen()) {
    if (!a.draining && (b.rd(reg::kStatus) & reg::kStatusDraining)) a.draining = b.env.cycle;
    if (!a.record && (b.rd(reg::kFaultStatus) & 0xfu)) a.record = b.env.cycle;
  }
}

std::string clocks_after(uint64_t seen, uint64_t from) {
  return seen ? strf("after %llu clocks", (unsigned long long)(seen - from)) : std::string("never");
}

// a response taken on lane 0 in cycle n with a tag that is not outstanding:
// the record and the abort at once, then the abort as for any fault. Returns
// false when no fault came, which leaves nothing further to check
bool expect_tag_fault(FaultBench& b, ShaderWatch& watch, uint64_t n, uint32_t tag, const std::string& what) {
  bool taken = false;
  for (const auto& a : watch.answers) taken = taken || (a.cycle == n && a.lane == 0 && a.tag == tag);
  if (!taken) {
    b.env.error(strf("%s: test stimulus: the response with tag %u was not taken on lane 0 in clock %llu", what.c_str(),
                     tag, (unsigned long long)n));
    return false;
  }
  std::vector<int> passes;
  for (size_t i = b.shader_log_base; i < b.shader->log.size(); ++i)
    if (b.shader->log[i].cycle <= n) passes = {(int)b.shader->log[i].pass};

  AbortStart start;
  poll_abort_start(b, start, n + kAbortStartClocks);
  if (!start.seen() || start.record > n + kAbortStartClocks || start.draining > n + kAbortStartClocks) {
    poll_abort_start(b, start, n + 3000);
    b.env.error(strf("%s: response with tag %u taken in clock %llu while the tag was not outstanding; expected its "
                     "record (code 9) and the abort (STATUS.draining) within %llu clocks, the record seen %s and "
                     "draining %s",
                     what.c_str(), tag, (unsigned long long)n, (unsigned long long)kAbortStartClocks,
                     clocks_after(start.record, n).c_str(), clocks_after(start.draining, n).c_str()));
    if (!start.record) {
      b.env.info(strf("%s: no fault by clock %llu: STATUS 0x%x FAULT_STATUS 0x%x, FRAME_COUNT +%u", what.c_str(),
                      (unsigned long long)b.env.cycle, b.rd(reg::kStatus), b.rd(reg::kFaultStatus),
                      b.rd(reg::kFrameCount) - b.frame_base));
      return false;
    }
  }
  b.env.figure("record_after_response", clocks_after(start.record, n));
  b.env.figure("draining_after_response", clocks_after(start.draining, n));

  Expect e;
  e.code = 9;
  e.addrs = {tag};
  e.prims = {kNoPrim};
  e.passes = passes;
  e.earliest = n;
  e.exact = true;
  e.what = what;
  Record r;
  if (!b.await_fault({e}, 4000, &r)) return !b.env.stopped();
  if (r.held() != 1 || r.lost() != 0)
    b.env.error(strf("%s: FAULT_STATUS 0x%x, expected the one record and none lost", what.c_str(), r.status));
  return true;
}

// the tile cannot have started its store, since one of its quads was still
// at the shader when the abort began
void check_unwritten(FaultBench& b, const std::vector<uint8_t>& old, const std::string& what) {
  const md::Frame& f = b.model->frames()[(size_t)b.seg_frame];
  if (surface_bytes(b.mem, f.color) != old) b.env.error(what + ": the aborted frame wrote its colour surface");
}

// a request's tag taken back as a response in the very clock the request is
// accepted; the tag becomes outstanding only after that clock
int test_tag_at_request(FaultBench& b) {
  if (!check_build(b)) return b.env.finish();
  steady_traffic(b);
  ShaderWatch* watch = new ShaderWatch(b.env, b.top, b.build.quads_per_clock);
  const TargetSetup t = small_target(b);
  b.add_target_windows(t);
  const auto next = b.model_next();
  b.snapshot_counters();
  b.begin_segment(next.first, next.second, &b.model->state());
  b.mem.fill_random(t.color_base, (size_t)t.pitch() * (size_t)t.height, b.env.rng);
  b.shader->hold_requests = true;
  b.shader->p_req_ready = 1.0;
  b.submit_segment(one_triangle(t, 14));
  const std::vector<uint8_t> old = surface_bytes(b.mem, b.model->frames()[(size_t)b.seg_frame].color);
  if (!b.env.run_until([&] { return (b.top->shreq_valid & 1u) != 0; }, 200000, "the first shader request"))
    return b.env.finish();
  b.env.ticks(16);

  // ready rises in clock n with the response of the same tag beside it
  const uint32_t tag = (uint32_t)Sig(b.top->shreq_tag).bits(0, 9);
  const uint64_t n = b.env.cycle;
  const std::string what = strf("response with tag %u in the clock its request is accepted", tag);
  b.shader->injections.push_back({n, tag, 0});
  b.shader->hold_requests = false;
  b.shader->latency_fn = [&b, tag, n](const ShaderRequest& r) {
    return r.tag == tag && r.cycle == n ? 150 : (int)b.env.rng.range(b.shader->latency_min, b.shader->latency_max);
  };
  b.probe->arm();
  b.probe->disarm();
  b.env.tick();
  bool accepted = false;
  for (size_t i = b.shader_log_base; i < b.shader->log.size(); ++i)
    accepted = accepted || (b.shader->log[i].cycle == n && b.shader->log[i].tag == tag && b.shader->log[i].lane == 0);
  if (!accepted) {
    b.env.error(strf("test stimulus: the request with tag %u held on lane 0 was not accepted in clock %llu", tag,
                     (unsigned long long)n));
    return b.env.finish();
  }
  b.env.info(strf("request and response with tag %u accepted together on lane 0 in clock %llu", tag,
                  (unsigned long long)n));

  const bool faulted = expect_tag_fault(b, *watch, n, tag, what);

  // the tag is outstanding until its own answer and is not offered before it
  b.env.run_until([&] {
    for (const auto& a : watch->answers)
      if (a.cycle > n && a.tag == tag) return true;
    return false;
  }, 4000, "the answer of the held request");
  uint64_t answered = 0;
  for (const auto& a : watch->answers)
    if (!answered && a.cycle > n && a.tag == tag) answered = a.cycle;
  for (const auto& o : watch->offers) {
    const uint64_t at = watch->base + o.cycle;
    if (o.tag == tag && at > n && (!answered || at < answered))
      b.env.error(strf("%s: tag %u offered again on lane %d in clock %llu, %llu clocks later, while its request was "
                       "unanswered (answered in clock %llu)",
                       what.c_str(), tag, o.lane, (unsigned long long)at, (unsigned long long)(at - n),
                       (unsigned long long)answered));
  }
  b.shader->latency_fn = nullptr;
  if (!faulted || b.env.stopped()) {
    const md::Frame& f = b.model->frames()[(size_t)b.seg_frame];
    if (!b.env.stopped() && b.rd(reg::kFrameCount) != b.frame_base)
      b.env.info(strf("%s: the frame completed, its colour surface %s the model", what.c_str(),
                      b.check_surface(f.color, f.rt.pixel_bytes(), "colour", b.seg_frame) ? "matching" : "not matching"));
    return b.env.finish();
  }
  check_unwritten(b, old, what);
  b.recover(true);
  TargetSetup t2 = target_for(b, 1);
  b.add_target_windows(t2);
  b.restart(clean_frame(b, t2, 2), what);
  return b.env.finish();
}

// a reset and the generator state of an earlier run, so that the run
// repeats it clock for clock
void repeat_run(FaultBench& b, ShaderWatch& watch, uint64_t seed) {
  b.stream->flush(true);
  b.env.reset(6);
  for (int k = 0; k < 2; ++k) {
    b.written[k].clear();
    b.write_error[k] = 0;
  }
  b.env.rng.seed(seed);
  watch.restart();
  b.program();
  b.snapshot_counters();
  b.begin_segment(0, 0, nullptr);
}

// a response whose tag the block is about to offer, taken in the clock
// before the request appears. A first run records when each request is
// offered; the second repeats it and answers the chosen request's tag early
int test_tag_before_request(FaultBench& b) {
  if (!check_build(b)) return b.env.finish();
  steady_traffic(b);
  ShaderWatch* watch = new ShaderWatch(b.env, b.top, b.build.quads_per_clock);
  const TargetSetup t = small_target(b);
  b.add_target_windows(t);
  const Scene s = one_triangle(t, 14);
  const uint64_t seed = b.env.rng.next();

  repeat_run(b, *watch, seed);
  b.submit_segment(s);
  if (!b.wait_done(400000, "first run")) return b.env.finish();
  b.check_segment("first run");
  const std::vector<ShaderWatch::Offer> first = watch->offers;
  if (b.shader->log.size() <= b.shader_log_base || first.empty()) {
    b.env.error("test scene: no quad reached the shader");
    return b.env.finish();
  }

  // a request offered before any response can be due, so that lane 0 is
  // free. The first is left out, so that the fault comes after a pass has
  // had quads taken for shading, which its record names
  const uint64_t accepted = b.shader->log[b.shader_log_base].cycle - watch->base;
  const size_t wanted = (size_t)b.env.args.num("request", 4);
  size_t pick = first.size();
  for (size_t i = 1; i < first.size() && i <= wanted; ++i) {
    bool reused = false;
    for (size_t k = 0; k < i; ++k) reused = reused || first[k].tag == first[i].tag;
    if (!reused && first[i].cycle < accepted + (uint64_t)b.shader->latency_min) pick = i;
  }
  if (pick == first.size()) {
    b.env.error("test scene: no request after the first is offered before the first response is due");
    return b.env.finish();
  }
  const ShaderWatch::Offer target = first[pick];
  const uint32_t tag = target.tag;
  const uint64_t early = target.cycle - 1;
  b.env.info(strf("first run: request %zu offered %s", pick, target.text().c_str()));

  repeat_run(b, *watch, seed);
  const uint64_t n = watch->base + early;
  b.shader->injections.push_back({n, tag, 0});
  b.probe->arm();
  b.probe->disarm();
  b.submit_segment(s);
  if (!b.env.run_until([&] { return b.env.cycle > n; }, 400000, "the clock of the early response"))
    return b.env.finish();
  b.probe->clear_before = n;

  // everything up to the response as in the first run
  std::vector<ShaderWatch::Offer> before, again;
  for (const auto& o : first)
    if (o.cycle <= early) before.push_back(o);
  for (const auto& o : watch->offers)
    if (o.cycle <= early) again.push_back(o);
  if (before != again) {
    size_t i = 0;
    while (i < before.size() && i < again.size() && before[i] == again[i]) ++i;
    b.env.error(strf("the second run departs from the first before the injected response: request %zu offered %s, "
                     "first run %s",
                     i, i < again.size() ? again[i].text().c_str() : "nothing",
                     i < before.size() ? before[i].text().c_str() : "nothing"));
    return b.env.finish();
  }
  const std::string what = strf("response with tag %u one clock before its request", tag);
  b.env.info(strf("%s: response in clock %llu, %zu requests offered before it as in the first run", what.c_str(),
                  (unsigned long long)n, again.size()));
  b.env.run_until([&] { return b.env.cycle > n + 1; }, 10, "the clock after the response");
  for (const auto& o : watch->offers)
    if (o.cycle == early + 1 && o.tag == tag) b.env.info(strf("%s: request offered %s", what.c_str(), o.text().c_str()));

  if (!expect_tag_fault(b, *watch, n, tag, what) || b.env.stopped()) return b.env.finish();
  b.recover(true);
  TargetSetup t2 = target_for(b, 1);
  b.add_target_windows(t2);
  b.restart(clean_frame(b, t2, 2), what);
  return b.env.finish();
}

// quads retired at the shader time limit after a watchdog abort, answered
// one at a time once the fault is cleared, while software reads STATUS and
// writes registers that are written only while the block is idle
int test_late_responses(FaultBench& b) {
  if (!check_build(b)) return b.env.finish();
  steady_traffic(b);
  ShaderWatch* watch = new ShaderWatch(b.env, b.top, b.build.quads_per_clock);
  const TargetSetup t = small_target(b);
  b.add_target_windows(t);
  b.setup.watchdog = (uint32_t)b.env.args.num("period", 400);
  const auto next = b.model_next();
  b.program();
  b.snapshot_counters();
  b.begin_segment(next.first, next.second, &b.model->state());
  b.shader->lose_count = 1 << 20;
  b.probe->arm();
  b.submit_segment(one_triangle(t, 8));

  // the watchdog's record, then one for the time limit naming a lost quad
  Expect e;
  e.code = 10;
  e.addrs = {0};
  e.prims = {kNoPrim};
  e.passes = {b.model_next().first};
  e.what = strf("watchdog %u with every quad at the shader", b.setup.watchdog);
  Record r;
  if (!b.await_fault({e}, 40000, &r) || b.env.stopped()) return b.env.finish();
  b.shader->lose_count = 0;
  const std::vector<uint32_t> owed = b.shader->lost_tags;
  if (owed.empty()) {
    b.env.error("test scene: no quad reached the shader");
    return b.env.finish();
  }
  if (r.held() != 2 || r.lost() != 0) {
    b.env.error(strf("%s: FAULT_STATUS 0x%x, expected two records (watchdog and shader time limit) and none lost",
                     e.what.c_str(), r.status));
  } else {
    b.wr(reg::kFaultPop, 0);
    const Record limit = b.read_record();
    const uint32_t pass = b.shader->log[b.shader_log_base].pass;
    if (limit.code != 11 || std::find(owed.begin(), owed.end(), limit.addr) == owed.end() || limit.prim != kNoPrim ||
        limit.pass != pass || limit.context != b.setup.context)
      b.env.error(strf("%s: second record %s, expected code 11 (shader time) pass %u context 0x%x prim 0xffff with "
                       "the tag of a quad at the shader",
                       e.what.c_str(), limit.text().c_str(), pass, b.setup.context));
  }
  b.recover(true);

  // each owed response alone, the register accesses started 0 to 3 clocks
  // after it with a STATUS read, a CONTEXT write or a RING_HEAD write first
  enum Access { kStatusRead, kContextWrite, kHeadWrite, kReadBack };
  const std::vector<Access> orders[3] = {
      {kStatusRead, kContextWrite, kStatusRead, kHeadWrite, kStatusRead, kReadBack},
      {kContextWrite, kStatusRead, kHeadWrite, kStatusRead, kReadBack, kStatusRead},
      {kHeadWrite, kStatusRead, kContextWrite, kStatusRead, kReadBack, kStatusRead}};
  const uint32_t want = reg::kStatusIdle;
  int reads = 0, writes = 0, busy = 0, ignored = 0;
  int refused[2] = {0, 0};
  uint32_t first_busy = 0;
  const uint64_t from = b.env.cycle;
  for (size_t i = 0; i < owed.size() && !b.env.stopped(); ++i) {
    if (!b.shader->answer_lost(owed[i])) b.env.error(strf("tag %u is not owed by the shader", owed[i]));
    b.env.ticks((i / 3) % 4);
    const uint32_t context = 0x5a5a0000u | (uint32_t)i;
    const uint32_t head = (uint32_t)((0x40u * (i + 1)) % b.setup.ring_size);
    std::vector<int> status_reads;
    int context_write = 0, head_write = 0;
    int context_read = 0, head_read = 0;
    for (Access a : orders[i % 3]) {
      if (a == kStatusRead) {
        status_reads.push_back(b.regs->read(reg::kStatus));
      } else if (a == kContextWrite) {
        context_write = b.regs->write(reg::kContext, context);
      } else if (a == kHeadWrite) {
        head_write = b.regs->write(reg::kRingHead, head);
      } else {
        context_read = b.regs->read(reg::kContext);
        head_read = b.regs->read(reg::kRingHead);
      }
    }
    const int last = std::max(status_reads.back(), head_read);
    if (!b.env.run_until([&] { return b.regs->done(last); }, 2000, "the register accesses")) break;
    for (int h : status_reads) {
      ++reads;
      if (b.regs->data(h) != want && !busy++) first_busy = b.regs->data(h);
    }
    writes += 2;
    refused[0] += b.regs->resp(context_write) != 0 ? 1 : 0;
    refused[1] += b.regs->resp(head_write) != 0 ? 1 : 0;
    if (b.regs->data(context_read) != context) ++ignored;
    if (b.regs->data(head_read) != head) ++ignored;
    b.env.ticks(60);
  }

  // the window after each late response that the accesses met
  int answered = 0, near_reads = 0, near_writes = 0;
  for (const auto& a : watch->answers) {
    if (a.cycle < from) continue;
    ++answered;
    for (uint64_t c : watch->reads) near_reads += c >= a.cycle && c <= a.cycle + 2 ? 1 : 0;
    for (uint64_t c : watch->writes) near_writes += c >= a.cycle && c <= a.cycle + 2 ? 1 : 0;
  }
  b.env.figure("late_responses", strf("%d of %zu owed", answered, owed.size()));
  b.env.figure("status_reads_checked", strf("%d, %d within 2 clocks of a response", reads, near_reads));
  b.env.figure("register_writes_checked", strf("%d, %d within 2 clocks of a response", writes, near_writes));
  if (answered != (int)owed.size())
    b.env.error(strf("%d of the %zu owed responses were taken", answered, owed.size()));
  if (!reads || !writes || !near_reads || !near_writes)
    b.env.error("test stimulus: the register accesses did not meet the late responses");
  if (busy)
    b.env.error(strf("STATUS 0x%x on %d of %d reads while late responses arrived after the fault clear, expected "
                     "0x%x (idle)",
                     first_busy, busy, reads, want));
  if (refused[0] || refused[1] || ignored)
    b.env.error(strf("of %d writes each of CONTEXT and RING_HEAD with the block idle while late responses arrived, "
                     "%d and %d answered with an error, and %d values not read back",
                     writes / 2, refused[0], refused[1], ignored));
  const uint32_t status = b.rd(reg::kStatus), faults = b.rd(reg::kFaultStatus), irq = b.rd(reg::kIrqStatus);
  if (status != want || faults != 0 || (irq & reg::kIrqFault))
    b.env.error(strf("after the late responses STATUS 0x%x FAULT_STATUS 0x%x IRQ_STATUS 0x%x, expected 0x%x, 0 and "
                     "no fault",
                     status, faults, irq, want));

  b.setup.watchdog = 0;
  TargetSetup t2 = target_for(b, 1);
  b.add_target_windows(t2);
  b.restart(clean_frame(b, t2, 2), "after the late responses");
  return b.env.finish();
}
#endif

// ------------------------------------------------- report queues and fills

// a small triangle inside tile (tx, ty)
std::vector<md::Beat> tile_triangle(const FaultBench& b, const TargetSetup& t, int tx, int ty) {
  const double x = tx * b.build.tile_size, y = ty * b.build.tile_size;
  return {pixel_vertex(x + 3, y + 3, 0.5, t), pixel_vertex(x + 13, y + 4, 0.5, t), pixel_vertex(x + 4, y + 12, 0.5, t)};
}

// tile (0, 0) of a mask block
std::vector<md::Beat> block_triangle(const FaultBench& b, const TargetSetup& t, int block) {
  return tile_triangle(b, t, (block % b.build.blocks_x()) * 4, (block / b.build.blocks_x()) * 2);
}

// a new segment in which the first scene leaves its pass open, everything
// of it answered
bool open_pass(FaultBench& b, int round, const Scene& s, const std::string& what) {
  if (round) {
    b.setup.ring_head = (uint32_t)b.env.rng.range(0, b.setup.ring_size / 4 - 1) * 4;
    b.program();
  }
  b.snapshot_counters();
  b.begin_segment(0, 0, nullptr);
  b.submit_segment(s);
  const uint64_t start = b.env.cycle;
  while (!b.env.stopped()) {
    b.env.ticks(200);
    if (b.stream->pending() == 0 && b.rd(reg::kRingHead) == b.ring_tail && b.fe_axi->quiet() &&
        b.env.cycle - b.fe_axi->last_activity > 300)
      break;
    if (b.env.cycle - start > 60000) {
      b.env.error(what + ": the front end did not settle with its pass open");
      return false;
    }
  }
  if (b.model->passes().size() != (size_t)b.seg_pass + 1 || b.model->passes().back().flushed) {
    b.env.error(what + ": the scene does not leave one pass open in the model");
    return false;
  }
  return !b.env.stopped();
}

// waits until the front-end master has been still for a while, its held
// responses aside
void settle(FaultBench& b, const std::string& what) {
  const uint64_t start = b.env.cycle;
  while (!b.env.stopped() && (b.env.cycle - b.fe_axi->last_activity < 300 || b.stream->pending())) {
    b.env.ticks(50);
    if (b.env.cycle - start > 400000) {
      b.env.error(what + ": the front end did not settle");
      return;
    }
  }
  if (b.probe->irq_rise) b.env.error(what + ": a fault before the held responses were released");
}

// the bus error of one burst of the open pass, as the model places it
Expect error_expect(FaultBench& b, const md::Pass& p, const AxiErrorEvent& ev, const std::string& what) {
  Expect e;
  e.code = 7;
  e.addrs = {(uint32_t)ev.addr};
  e.passes = {p.number};
  for (const Expect& x : b.region_expects((uint32_t)ev.addr))
    if (x.passes[0] == p.number) e.prims = x.prims;
  if (e.prims.empty()) b.env.error(strf("%s: no primitive of the model at 0x%08llx", what.c_str(), (unsigned long long)ev.addr));
  e.earliest = ev.cycle;
  e.exact = true;
  e.what = what;
  return e;
}

// after the abort: every record held is one of those expected, each at most
// once, the required ones are all there and none is lost
void check_records(FaultBench& b, const std::vector<Expect>& required, const std::vector<Expect>& optional,
                   const std::string& what) {
  std::vector<Expect> all = required;
  all.insert(all.end(), optional.begin(), optional.end());
  Record r;
  b.await_fault(all, 20000, &r);
  if (b.env.stopped()) return;
  std::vector<int> seen(all.size(), 0);
  std::string order;
  const int held = r.held();
  for (int i = 0; i < held && i < 8 && !b.env.stopped(); ++i) {
    const Record x = b.read_record();
    int found = -1;
    for (size_t k = 0; k < all.size() && found < 0; ++k)
      if (!seen[k] && b.matches(x, all[k])) found = (int)k;
    if (found < 0) {
      b.env.error(strf("%s: record %d %s is none of those expected", what.c_str(), i, x.text().c_str()));
    } else {
      seen[(size_t)found] = 1;
      order += strf("%s%s", order.empty() ? "" : ", ", code_name(all[(size_t)found].code));
    }
    b.wr(reg::kFaultPop, 0);
  }
  for (size_t k = 0; k < required.size(); ++k)
    if (!seen[k]) b.env.error(strf("%s: no record of %s", what.c_str(), b.expect_text(required[k]).c_str()));
  if (r.lost() != 0) b.env.error(strf("%s: FAULT_STATUS counts %d lost with %d records held", what.c_str(), r.lost(), held));
  b.env.info(strf("%s: %d records (%s), %d lost", what.c_str(), held, order.c_str(), r.lost()));
}

// back to the programmed window and the memory's random timing
void end_round(FaultBench& b) {
  b.fe_axi->hold_b_requester = -1;
  b.recover(true);
  b.setup.bin_hi = kBinWinLimit;
  const int latency = (int)b.env.args.num("latency", 60);
  const double p = b.env.args.real("ready", 0.75);
  b.fe_axi->cfg.read_latency = latency;
  b.fe_axi->cfg.write_latency = latency;
  b.fe_axi->randomize(p, p);
  b.stream->p_valid = b.env.args.real("stream", 0.8);
}

// a pass whose last record write fails after its fine segments are all
// answered: with the record responses held, the mask's flush finishes first,
// and the error is the last response of the pass, so the pass is binned while
// the report is still on its way to the abort. It must never be handed over.
int test_record_handover(FaultBench& b) {
  const int rounds = (int)b.env.args.num("rounds", 4);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    const std::string what = strf("record handover round %d", round);
    TargetSetup t = target_for(b, round);
    t.width = 256;
    t.height = 128;
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    const auto next = round ? std::make_pair(0, 0) : b.model_next();
    if (round) {
      b.setup.ring_head = (uint32_t)b.env.rng.range(0, b.setup.ring_size / 4 - 1) * 4;
      b.program();
    }
    b.snapshot_counters();
    b.begin_segment(next.first, next.second, round ? nullptr : &b.model->state());
    const int count = (int)b.env.rng.range(3, 40);
    Scene s;
    s.set_state(0, t.words());
    std::vector<md::Beat> list;
    for (int i = 0; i < count; ++i) {
      const std::vector<md::Beat> tri = tile_triangle(b, t, (int)b.env.rng.range(0, 7), (int)b.env.rng.range(0, 3));
      list.insert(list.end(), tri.begin(), tri.end());
    }
    s.draw(kTriList, list);
    s.end_frame();
    AxiErrorRule rule;
    rule.requester = 1;
    rule.reads = false;
    rule.lo = b.setup.pass_base[next.second] + 64u * (uint32_t)(count - 1);
    rule.hi = rule.lo + 64;
    rule.count = 1;
    b.fe_axi->error_rules.push_back(rule);
    b.fe_axi->hold_b_requester = 1;
    b.fe_axi->error_events.clear();
#if !CHD_FAULT_TOP
    const int accepted = b.backend->accepted;
#endif
    b.probe->arm();
    b.submit_segment(s);
    const md::Pass& p = b.model->passes()[(size_t)b.seg_pass];
    if ((int)p.prims.size() != count || p.base != b.setup.pass_base[next.second])
      b.env.error(what + ": the model does not bin every triangle into the expected buffer");
    settle(b, what);
    b.fe_axi->hold_b_requester = -1;
    if (!b.env.run_until([&] { return !b.fe_axi->error_events.empty(); }, 5000, what + ": the error response")) break;
    check_records(b, {error_expect(b, p, b.fe_axi->error_events.front(), what)}, {}, what);
#if !CHD_FAULT_TOP
    if (b.backend->accepted != accepted) b.env.error(what + ": the pass was handed over after its record write failed");
#endif
    b.recover(true);
  }
  TargetSetup t = target_for(b, 98);
#if CHD_FAULT_TOP
  b.add_target_windows(t);
#endif
  if (!b.env.stopped()) b.restart(clean_frame(b, t, 2), "record handover");
  return b.env.finish();
}

// setup's record-write report queue: the last record burst of a pass is
// answered with an error as the next pass fails its bin-window check at the
// grant, buffer 1 ending past the window. The next pass's triangles reach the
// stream +first clocks after the ring, and one clock later each round, which
// moves the grant across the error.
int test_setup_queue(FaultBench& b) {
  const int first = (int)b.env.args.num("first", 0);
  const int rounds = (int)b.env.args.num("rounds", 6);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    const int delay = first + round;
    const std::string what = strf("record error at the grant, next pass %d clocks behind", delay);
    TargetSetup t = target_for(b, round);
    t.width = 128;
    t.height = 128;
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    if (round) b.setup.ring_head = (uint32_t)b.env.rng.range(0, b.setup.ring_size / 4 - 1) * 4;
    b.setup.bin_hi = kPassBase1 + b.build.region_bytes() - 32;
    b.program();
    b.snapshot_counters();
    b.begin_segment(0, 0, nullptr);
    const int count = (int)b.env.args.num("prims", 6);
    Scene s;
    s.set_state(0, t.words());
    for (int i = 0; i < count; ++i) s.draw(kTriList, tile_triangle(b, t, i % 4, i / 4 % 4));
    s.end_frame();
    for (int i = 0; i < 3; ++i) s.draw(kTriList, tile_triangle(b, t, i, 1));
    s.end_frame();
    AxiErrorRule rule;
    rule.requester = 1;
    rule.reads = false;
    rule.lo = kPassBase0 + 64u * (uint32_t)(count - 1);
    rule.hi = rule.lo + 64;
    rule.count = 1;
    b.fe_axi->error_rules.push_back(rule);
    b.fe_axi->randomize(1.0, 1.0);
    b.fe_axi->cfg.write_latency = (int)b.env.args.num("write_latency", 20);
    b.stream->p_valid = 1.0;
    b.regs->p_valid = 1.0;
    b.regs->p_ready = 1.0;
    b.fe_axi->error_events.clear();
    b.probe->arm();
    b.submit(s, true, (size_t)(3 * count));
    b.env.ticks((uint64_t)delay);
    b.push_stream(s.beats, (size_t)(3 * count));
    if (!b.model_faulted() || b.model_fault().code != 5) {
      b.env.error(what + ": the scene does not make the model fault with code 5");
      break;
    }
    Expect window = b.model_expect();
    window.what = what;
    if (!b.env.run_until([&] { return b.probe->irq_rise != 0; }, 400000, what + ": the fault")) break;
    // the grant is not made once an earlier error has started the abort
    std::vector<Expect> required;
    const md::Pass& p = b.model->passes()[(size_t)b.seg_pass];
    for (const AxiErrorEvent& ev : b.fe_axi->error_events) required.push_back(error_expect(b, p, ev, what));
    if (required.empty()) required.push_back(window);
    check_records(b, required, {window}, what);
    b.setup.bin_hi = kBinWinLimit;
    b.regs->p_valid = 0.8;
    b.regs->p_ready = 0.8;
    end_round(b);
  }
  TargetSetup t = target_for(b, 97);
#if CHD_FAULT_TOP
  b.add_target_windows(t);
#endif
  if (!b.env.stopped()) b.restart(clean_frame(b, t, 2), "record error at the grant");
  return b.env.finish();
}

// cmd's ring-read report queue: an illegal opcode ends the ring when it is
// decoded, and the ring is extended +delay clocks after it was written. The
// read of the new beats is answered with an error after the read latency
// given by +first, one clock longer each round, which moves the error across
// the decode fault.
int test_cmd_queue(FaultBench& b) {
  const int first = (int)b.env.args.num("first", 0);
  const int rounds = (int)b.env.args.num("rounds", 6);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    const int latency = first + round;
    const std::string what = strf("ring-read error at a decode fault, read latency %d", latency);
    if (round) {
      b.setup.ring_head = (uint32_t)b.env.rng.range(0, b.setup.ring_size / 128 - 1) * 128;
      b.program();
    }
    b.snapshot_counters();
    b.begin_segment(0, 0, nullptr);
    Scene s;
    s.nop(2);
    s.packet({0x30u});
    Scene more;
    for (int i = 0; i < 4; ++i) more.nop(6);
    const uint32_t opcode_at = b.ring_tail + 12u;
    AxiErrorRule rule;
    rule.requester = 0;
    rule.writes = false;
    rule.lo = kRingBase + ((opcode_at + 32u) & ~31u) % b.setup.ring_size;
    rule.hi = rule.lo + 32;
    rule.count = 1;
    b.fe_axi->error_rules.push_back(rule);
    b.fe_axi->randomize(1.0, 1.0);
    b.fe_axi->cfg.read_latency = (int)b.env.args.num("read_latency", 20);
    b.fe_axi->error_events.clear();
    b.regs->p_valid = 1.0;
    b.regs->p_ready = 1.0;
    b.probe->arm();
    b.submit_segment(s);
    b.env.ticks((uint64_t)b.env.args.num("delay", 62));
    b.fe_axi->cfg.read_latency = latency;
    b.write_ring(more);
    if (!b.model_faulted() || b.model_fault().code != 1) {
      b.env.error(what + ": the scene does not make the model fault with code 1");
      break;
    }
    Expect decode = b.model_expect();
    decode.what = what;
    if (!b.env.run_until([&] { return b.probe->irq_rise != 0; }, 100000, what + ": the fault")) break;
    // the decode fault is not raised once the read error has started the abort
    std::vector<Expect> required;
    for (const AxiErrorEvent& ev : b.fe_axi->error_events) {
      Expect e;
      e.code = 7;
      e.addrs = {(uint32_t)ev.addr};
      e.prims = {kNoPrim};
      e.passes = {0};
      e.what = what;
      required.push_back(e);
    }
    check_records(b, required, {decode}, what);
    b.regs->p_valid = 0.8;
    b.regs->p_ready = 0.8;
    end_round(b);
  }
  if (!b.env.stopped()) {
    TargetSetup t = target_for(b, 96);
#if CHD_FAULT_TOP
    b.add_target_windows(t);
#endif
    b.restart(clean_frame(b, t, 2), "ring-read error at a decode fault");
  }
  return b.env.finish();
}

#if CHD_FAULT_TOP
// the block must be the build the bench was told of, or nothing else compares
bool build_matches(FaultBench& b) {
  int log2p = 0;
  while ((512 << log2p) < b.build.pass_prims) ++log2p;
  const uint32_t want = (uint32_t)b.build.tile_size | ((uint32_t)log2p << 8) | ((uint32_t)b.build.samples << 12) |
                        ((uint32_t)b.build.quads_per_clock << 16);
  const uint32_t seen = b.rd(reg::kBuild);
  if (seen == want) return true;
  b.env.error(strf("BUILD 0x%08x, but the bench runs the model of 0x%08x; its plusargs name another build", seen, want));
  return false;
}

// a triangle-list DRAW of count beats whose TLAST comes on beat last
void framing_draw(Scene& s, Rng& rng, const TargetSetup& t, int count, int last) {
  s.packet({0x02u, (uint32_t)count});
  for (int k = 0; k < count; ++k) {
    md::Beat tri[3];
    if (k % 3 == 0) random_triangle(rng, t.width, t.height, 40.0, tri, 4.0);
    md::Beat v = tri[k % 3];
    v.last = k == last;
    s.beats.push_back(v);
  }
}

// the ring at RING_HEAD 0 starts with a bad packet or a badly framed draw;
// after the fault clear software writes a new frame at RING_HEAD, moves
// RING_TAIL past it and sets CONTROL.enable, leaving RING_HEAD as the block
// kept it. The frame must be fetched from RING_HEAD and render as the model
// has it.
void restart_at_head(FaultBench& b, const std::string& fault, bool fresh) {
  Rng& rng = b.env.rng;
  const std::string what = "restart at RING_HEAD after " + fault;
  if (fresh) {
    b.stream->flush(true);
    b.env.reset(6);
    for (int k = 0; k < 2; ++k) {
      b.written[k].clear();
      b.write_error[k] = 0;
    }
  }
  b.setup.ring_size = 0x10000;
  b.setup.ring_head = 0;
  b.program();
  b.wr(reg::kControl, 0);
  b.snapshot_counters();
  b.begin_segment(0, 0, nullptr);

  // faulting ring
  TargetSetup t = target_for(b, 0);
  b.add_target_windows(t);
  Scene s;
  if (fault == "opcode") {
    s.packet({0x000000feu});
  } else if (fault == "state") {
    s.packet({0x01u | (1u << 16), 3u});
  } else {
    const int count = (int)rng.range(6, 12);
    const int last = (int)rng.range(1, count - 2);
    framing_draw(s, rng, t, count, last);
    // enough draws behind it that cmd stops decoding short of RING_TAIL
    for (int i = 0; i < (int)b.env.args.num("draws", 24); ++i) triangles(s, rng, t, 1, 40.0);
  }
  triangles(s, rng, t, 4, 40.0);
  s.end_frame();
  b.probe->arm();
  b.submit_segment(s);
  b.wr(reg::kControl, 1);
  if (!b.model_faulted()) {
    b.env.error(what + ": the test ring does not fault in the model");
    return;
  }
  Expect e = b.model_expect();
  e.what = what;
  Record r;
  b.await_fault({e}, 100000, &r);
  if (b.env.stopped()) return;

  // RING_HEAD rests on the faulting packet, or after a framing fault past
  // every packet cmd decoded
  const uint32_t fault_head = b.rd(reg::kRingHead);
  if (fault == "framing") {
    if (fault_head < 8 || fault_head > b.ring_tail || !b.boundaries.count(fault_head))
      b.env.error(strf("%s: RING_HEAD 0x%x after the fault, expected a packet boundary from 0x8 to RING_TAIL 0x%x",
                       what.c_str(), fault_head, b.ring_tail));
  } else if (fault_head != b.model_fault().packet_offset) {
    b.env.error(strf("%s: RING_HEAD 0x%x after the fault, expected 0x%x, the faulting packet", what.c_str(), fault_head,
                     b.model_fault().packet_offset));
  }
  b.env.info(strf("%s: RING_HEAD 0x%x after the fault, RING_TAIL 0x%x", what.c_str(), fault_head, b.ring_tail));
  b.recover(true);
  const uint32_t head = b.rd(reg::kRingHead);
  if (head != fault_head)
    b.env.error(strf("%s: RING_HEAD 0x%x after the fault clear, 0x%x before it", what.c_str(), head, fault_head));

  // new frame at RING_HEAD
  TargetSetup t2 = target_for(b, 1);
  b.add_target_windows(t2);
  const std::vector<uint32_t> w = t2.words();
  Scene f;
  f.set_state(12, std::vector<uint32_t>(w.begin() + 12, w.end()));
  f.set_state(0, std::vector<uint32_t>(w.begin(), w.begin() + 12));
  std::vector<md::Beat> list;
  for (int i = 0; i < 3; ++i) {
    md::Beat tri[3];
    random_triangle(rng, t2.width, t2.height, 40.0, tri, 4.0);
    list.insert(list.end(), tri, tri + 3);
  }
  list.push_back(pixel_vertex(2, 2, 0.5, t2));
  list.push_back(pixel_vertex(t2.width - 2, 3, 0.5, t2));
  list.push_back(pixel_vertex(3, t2.height - 2, 0.5, t2));
  f.draw(kTriList, list);
  f.end_frame();

  std::vector<std::pair<uint64_t, int>> ring_reads;
  b.fe_axi->on_read = [&ring_reads](uint64_t addr, uint32_t id, int len, uint32_t resp) {
    (void)resp;
    if ((id >> 2) == 0) ring_reads.push_back({addr, len});
  };
  const uint64_t beats_before = b.stream->accepted();
  const size_t shades_before = b.shader->log.size();
  b.ring_tail = head;
  b.snapshot_counters();
  b.begin_segment(0, 0, nullptr);
  b.submit_segment(f);
  b.wr(reg::kControl, 1);
  const uint64_t enabled = b.env.cycle;

  // first ring read, which must cover RING_HEAD
  const uint64_t limit = 20000;
  while (!b.env.stopped() && b.env.cycle - enabled < limit && ring_reads.empty()) b.env.ticks(1);
  b.fe_axi->on_read = nullptr;
  if (b.env.stopped()) return;
  if (ring_reads.empty()) {
    const uint32_t status = b.rd(reg::kStatus), control = b.rd(reg::kControl);
    const uint32_t now_head = b.rd(reg::kRingHead), tail = b.rd(reg::kRingTail);
    b.env.error(strf("%s: no ring read after restart in %llu cycles from CONTROL.enable (%d reads outstanding); "
                     "RING_HEAD 0x%x RING_TAIL 0x%x STATUS 0x%x CONTROL 0x%x; last front-end master transfer %llu "
                     "cycles ago, last back-end %llu, %llu stream beats and %zu shader requests taken since",
                     what.c_str(), (unsigned long long)limit, b.fe_axi->outstanding_reads(), now_head, tail, status,
                     control, (unsigned long long)(b.env.cycle - b.fe_axi->last_activity),
                     (unsigned long long)(b.env.cycle - b.be_axi->last_activity),
                     (unsigned long long)(b.stream->accepted() - beats_before), b.shader->log.size() - shades_before));
    return;
  }
  const uint64_t at = kRingBase + head;
  const uint64_t lo = ring_reads.front().first, hi = lo + 32u * (uint64_t)ring_reads.front().second;
  if (at < lo || at >= hi)
    b.env.error(strf("%s: first ring read after restart covers 0x%llx to 0x%llx, but RING_HEAD is at 0x%llx", what.c_str(),
                     (unsigned long long)lo, (unsigned long long)hi, (unsigned long long)at));
  if (!b.wait_done(80000, what)) return;
  b.check_segment(what);
  const uint32_t irq = b.rd(reg::kIrqStatus);
  if (!(irq & reg::kIrqFrameDone)) b.env.error(strf("%s: IRQ_STATUS 0x%x without frame done", what.c_str(), irq));
  b.env.info(strf("%s: frame fetched from 0x%x and matches the model", what.c_str(), head));
}

int test_restart_head(FaultBench& b) {
  if (!build_matches(b)) return b.env.finish();
  std::vector<std::string> faults{"opcode", "state", "framing"};
  if (b.env.args.has("fault")) faults = {b.env.args.str("fault")};
  bool fresh = false;
  for (const std::string& f : faults) {
    if (b.env.stopped()) break;
    if (f != "opcode" && f != "state" && f != "framing") {
      b.env.error("unknown +fault=" + f);
      break;
    }
    restart_at_head(b, f, fresh);
    fresh = true;
  }
  return b.env.finish();
}

// draws of 3 to 9 beats whose TLAST comes early, one a round with a fault
// clear and restart between; STATUS is read back to back through each abort
// and every read with fault set must also show idle and draining, and
// neither busy nor error
int test_status_abort(FaultBench& b) {
  if (!build_matches(b)) return b.env.finish();
  Rng& rng = b.env.rng;
  const int rounds = (int)b.env.args.num("rounds", 10);
  const uint32_t want = reg::kStatusFault | reg::kStatusIdle | reg::kStatusDraining;
  int reads = 0, checked = 0, bad = 0;
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    const int count = 3 + round % 7;
    const int last = (int)rng.range(0, count - 2);
    const std::string what = strf("round %d, TLAST on beat %d of %d", round, last + 1, count);
    if (round) {
      b.setup.ring_head = (uint32_t)rng.range(0, b.setup.ring_size / 4 - 1) * 4;
      b.program();
    }
    b.snapshot_counters();
    b.begin_segment(0, 0, nullptr);
    TargetSetup t = target_for(b, round);
    b.add_target_windows(t);
    Scene s;
    s.set_state(0, t.words());
    framing_draw(s, rng, t, count, last);
    triangles(s, rng, t, 3, 40.0);
    s.end_frame();

    b.regs->p_valid = 1.0;
    b.regs->p_ready = 1.0;
    b.probe->irq_rise = 0;
    b.submit_segment(s);
    if (!b.model_faulted() || b.model_fault().code != 4) {
      b.env.error(what + ": the test ring does not make the model raise a framing fault");
      break;
    }

    // back-to-back reads until well past the end of the abort
    const uint64_t start = b.env.cycle;
    int after = 0, round_checked = 0;
    bool seen_fault = false;
    while (!b.env.stopped() && after < 48) {
      const uint32_t status = b.rd(reg::kStatus);
      ++reads;
      if (status & reg::kStatusFault) {
        ++checked;
        ++round_checked;
        if (status != want) {
          if (bad++ < 8)
            b.env.error(strf("%s: STATUS 0x%x with fault set, expected 0x%x (fault, idle, draining)", what.c_str(),
                             status, want));
        }
        seen_fault = true;
      } else if (seen_fault && bad++ < 8) {
        b.env.error(strf("%s: STATUS 0x%x lost fault before the clear", what.c_str(), status));
      }
      if (seen_fault && b.probe->irq_rise) ++after;
      if (b.env.cycle - start > 20000) {
        b.env.error(strf("%s: %s in 20,000 cycles (STATUS 0x%x)", what.c_str(),
                         seen_fault ? "no fault interrupt" : "no fault seen in STATUS", status));
        break;
      }
    }
    b.regs->p_valid = 0.8;
    b.regs->p_ready = 0.8;
    if (b.env.stopped() || !seen_fault) break;

    const Record r = b.read_record();
    Expect e = b.model_expect();
    if (r.held() != 1 || !b.matches(r, e))
      b.env.error(strf("%s: FAULT_STATUS 0x%x, oldest record %s; expected one record of %s", what.c_str(), r.status,
                       r.text().c_str(), b.expect_text(e).c_str()));
    b.env.info(strf("%s: %d STATUS reads with fault set", what.c_str(), round_checked));
    b.recover(true);
  }
  b.env.figure("status_reads", strf("%d", reads));
  b.env.figure("status_reads_with_fault", strf("%d", checked));
  b.env.info(strf("%d STATUS reads, %d with fault set checked, %d wrong", reads, checked, bad));
  if (checked < rounds) b.env.error(strf("only %d STATUS reads with fault set over %d rounds", checked, rounds));
  if (!b.env.stopped()) {
    TargetSetup t = target_for(b, 95);
    b.add_target_windows(t);
    b.restart(clean_frame(b, t, 2), "framing faults read through STATUS");
  }
  return b.env.finish();
}

// one port of chd_top and its width in bits
struct Port {
  std::string name;
  Sig sig;
  int width;
};

std::vector<uint32_t> words_of(const Sig& s) {
  std::vector<uint32_t> v((size_t)s.words());
  s.get_words(v.data(), s.words());
  return v;
}

std::string hex_words(const std::vector<uint32_t>& v) {
  std::string s = "0x";
  for (size_t i = v.size(); i-- > 0;) s += strf(i + 1 == v.size() ? "%x" : "%08x", v[i]);
  return s;
}

// the ports of the block in reset and in the first cycle after it, and the
// outputs held while the inputs change within a cycle
class PortWatch : public Component {
 public:
  PortWatch(Env& env, Dut* top, int lanes) : Component(env, "port watch"), wiggle_rng_(env.seed * 31 + 7) {
    auto in = [&](const std::string& name, Sig s, int width) { inputs_.push_back({name, s, width}); };
    auto out = [&](const std::string& name, Sig s, int width, bool control = false) {
      outputs_.push_back({name, s, width});
      if (control) controls_.push_back({name, s, width});
    };

    in("vs_tvalid", Sig(top->vs_tvalid), 1);
    in("vs_tdata", Sig(top->vs_tdata), 128);
    in("vs_tuser", Sig(top->vs_tuser), 1);
    in("vs_tlast", Sig(top->vs_tlast), 1);
    out("vs_tready", Sig(top->vs_tready), 1, true);

    in("s_axil_awvalid", Sig(top->s_axil_awvalid), 1);
    in("s_axil_awaddr", Sig(top->s_axil_awaddr), 12);
    in("s_axil_wvalid", Sig(top->s_axil_wvalid), 1);
    in("s_axil_wdata", Sig(top->s_axil_wdata), 32);
    in("s_axil_wstrb", Sig(top->s_axil_wstrb), 4);
    in("s_axil_bready", Sig(top->s_axil_bready), 1);
    in("s_axil_arvalid", Sig(top->s_axil_arvalid), 1);
    in("s_axil_araddr", Sig(top->s_axil_araddr), 12);
    in("s_axil_rready", Sig(top->s_axil_rready), 1);
    out("s_axil_awready", Sig(top->s_axil_awready), 1, true);
    out("s_axil_wready", Sig(top->s_axil_wready), 1, true);
    out("s_axil_bvalid", Sig(top->s_axil_bvalid), 1, true);
    out("s_axil_bresp", Sig(top->s_axil_bresp), 2);
    out("s_axil_arready", Sig(top->s_axil_arready), 1, true);
    out("s_axil_rvalid", Sig(top->s_axil_rvalid), 1, true);
    out("s_axil_rdata", Sig(top->s_axil_rdata), 32);
    out("s_axil_rresp", Sig(top->s_axil_rresp), 2);

#define CHD_WATCH_MASTER(pfx)                                \
  in(#pfx "awready", Sig(top->pfx##awready), 1);             \
  in(#pfx "wready", Sig(top->pfx##wready), 1);               \
  in(#pfx "bvalid", Sig(top->pfx##bvalid), 1);               \
  in(#pfx "bid", Sig(top->pfx##bid), 4);                     \
  in(#pfx "bresp", Sig(top->pfx##bresp), 2);                 \
  in(#pfx "arready", Sig(top->pfx##arready), 1);             \
  in(#pfx "rvalid", Sig(top->pfx##rvalid), 1);               \
  in(#pfx "rid", Sig(top->pfx##rid), 4);                     \
  in(#pfx "rdata", Sig(top->pfx##rdata), 256);               \
  in(#pfx "rresp", Sig(top->pfx##rresp), 2);                 \
  in(#pfx "rlast", Sig(top->pfx##rlast), 1);                 \
  out(#pfx "awvalid", Sig(top->pfx##awvalid), 1, true);      \
  out(#pfx "awid", Sig(top->pfx##awid), 4);                  \
  out(#pfx "awaddr", Sig(top->pfx##awaddr), 32);             \
  out(#pfx "awlen", Sig(top->pfx##awlen), 8);                \
  out(#pfx "awsize", Sig(top->pfx##awsize), 3);              \
  out(#pfx "awburst", Sig(top->pfx##awburst), 2);            \
  out(#pfx "wvalid", Sig(top->pfx##wvalid), 1, true);        \
  out(#pfx "wdata", Sig(top->pfx##wdata), 256);              \
  out(#pfx "wstrb", Sig(top->pfx##wstrb), 32);               \
  out(#pfx "wlast", Sig(top->pfx##wlast), 1);                \
  out(#pfx "bready", Sig(top->pfx##bready), 1, true);        \
  out(#pfx "arvalid", Sig(top->pfx##arvalid), 1, true);      \
  out(#pfx "arid", Sig(top->pfx##arid), 4);                  \
  out(#pfx "araddr", Sig(top->pfx##araddr), 32);             \
  out(#pfx "arlen", Sig(top->pfx##arlen), 8);                \
  out(#pfx "arsize", Sig(top->pfx##arsize), 3);              \
  out(#pfx "arburst", Sig(top->pfx##arburst), 2);            \
  out(#pfx "rready", Sig(top->pfx##rready), 1, true)
    CHD_WATCH_MASTER(m_fe_);
    CHD_WATCH_MASTER(m_be_);
#undef CHD_WATCH_MASTER

    in("shreq_ready", Sig(top->shreq_ready), lanes);
    in("shrsp_valid", Sig(top->shrsp_valid), lanes);
    in("shrsp_tag", Sig(top->shrsp_tag), 9 * lanes);
    in("shrsp_color", Sig(top->shrsp_color), 256 * lanes);
    in("shrsp_kill", Sig(top->shrsp_kill), 4 * lanes);
    in("shrsp_depth", Sig(top->shrsp_depth), 96 * lanes);
    out("shreq_valid", Sig(top->shreq_valid), lanes, true);
    out("shreq_tag", Sig(top->shreq_tag), 9 * lanes);
    out("shreq_x", Sig(top->shreq_x), 11 * lanes);
    out("shreq_y", Sig(top->shreq_y), 11 * lanes);
    out("shreq_coverage", Sig(top->shreq_coverage), 16 * lanes);
    out("shreq_bary", Sig(top->shreq_bary), 256 * lanes);
    out("shreq_prim", Sig(top->shreq_prim), 11 * lanes);
    out("shreq_pass", Sig(top->shreq_pass), 8 * lanes);
    out("shrsp_ready", Sig(top->shrsp_ready), lanes, true);
    out("irq", Sig(top->irq), 1, true);
  }

  // inputs changed between two evaluations within every cycle while set
  bool wiggle = false;
  uint64_t wiggles = 0;
  uint64_t reset_cycles = 0;
  uint64_t first_cycles = 0;

  void reset() override { reported_.clear(); }

  void check_in_reset() override {
    ++reset_cycles;
    after_reset_ = true;
    check_low("in reset");
    if (wiggle) wiggle_inputs();
  }

  void sample() override {
    if (after_reset_) {
      ++first_cycles;
      check_low("in the first cycle after reset");
      after_reset_ = false;
    }
    if (wiggle) wiggle_inputs();
  }

  // releases rst_n with clk low and checks that no output follows it before the next edge
  void release() {
    env_.clk.set(0);
    env_.eval();
    const std::vector<std::vector<uint32_t>> before = snapshot();
    env_.release_reset();
    const std::vector<std::vector<uint32_t>> after = snapshot();
    for (size_t i = 0; i < outputs_.size(); ++i) {
      if (before[i] != after[i])
        env_.error(strf("%s changed from %s to %s as rst_n rose, before the first edge after reset",
                        outputs_[i].name.c_str(), hex_words(before[i]).c_str(), hex_words(after[i]).c_str()));
    }
  }

 private:
  void check_low(const char* when) {
    for (const Port& p : controls_) {
      if (p.sig.get() == 0 || !reported_.insert(p.name + when).second) continue;
      env_.error(strf("%s is 0x%llx %s", p.name.c_str(), (unsigned long long)p.sig.get(), when));
    }
  }

  std::vector<std::vector<uint32_t>> snapshot() const {
    std::vector<std::vector<uint32_t>> v;
    for (const Port& p : outputs_) v.push_back(words_of(p.sig));
    return v;
  }

  static void set_masked(Port& p, const std::vector<uint32_t>& value) {
    for (int i = 0; i < p.sig.words(); ++i) {
      const int bits = std::min(32, std::max(0, p.width - 32 * i));
      const uint32_t mask = bits == 32 ? ~0u : (1u << bits) - 1;
      p.sig.set_word(i, value[(size_t)i] & mask);
    }
  }

  void compare(const std::vector<std::vector<uint32_t>>& base, const char* how) {
    const std::vector<std::vector<uint32_t>> now = snapshot();
    for (size_t i = 0; i < outputs_.size(); ++i) {
      if (now[i] == base[i] || !reported_.insert(outputs_[i].name + how).second) continue;
      env_.error(strf("%s changed from %s to %s within the cycle when the inputs were %s%s", outputs_[i].name.c_str(),
                      hex_words(base[i]).c_str(), hex_words(now[i]).c_str(), how,
                      env_.in_reset ? " in reset" : ""));
    }
  }

  // new input values, evaluated with clk low and no edge between, then the
  // inputs put back so that the edge sees what the agents drove
  void wiggle_inputs() {
    const std::vector<std::vector<uint32_t>> base = snapshot();
    std::vector<std::vector<uint32_t>> driven;
    for (const Port& p : inputs_) driven.push_back(words_of(p.sig));

    for (Port& p : inputs_) {
      std::vector<uint32_t> value((size_t)p.sig.words());
      for (uint32_t& w : value) w = wiggle_rng_.u32();
      set_masked(p, value);
    }
    env_.eval();
    compare(base, "drawn at random");

    for (size_t i = 0; i < inputs_.size(); ++i) {
      std::vector<uint32_t> value = driven[i];
      for (uint32_t& w : value) w = ~w;
      set_masked(inputs_[i], value);
    }
    env_.eval();
    compare(base, "inverted");

    for (size_t i = 0; i < inputs_.size(); ++i) inputs_[i].sig.set_words(driven[i].data(), inputs_[i].sig.words());
    env_.eval();
    const std::vector<std::vector<uint32_t>> back = snapshot();
    if (back != base) {
      env_.error("the outputs did not return once the inputs were put back, so the model cannot be evaluated twice "
                 "within a cycle");
      env_.stop();
    }
    ++wiggles;
  }

  Rng wiggle_rng_;
  std::vector<Port> inputs_, outputs_, controls_;
  std::set<std::string> reported_;
  bool after_reset_ = false;
};

// a register write and a read presented together from a chosen cycle,
// reset included, each held until taken
class EarlyAccess : public Component {
 public:
  EarlyAccess(Env& env, Dut* top, AxilDriver& regs) : Component(env, "early access"), regs_(regs) {
    CHD_BIND_AXIL(b_, top, s_axil_);
  }

  struct Step {
    bool done = false;
    uint64_t cycle = 0;
  };
  Step aw, w, ar, bresp_step, rdata_step;
  uint32_t bresp = 0, rresp = 0, rdata = 0;

  void start(uint32_t write_addr, uint32_t write_data, uint32_t read_addr) {
    if (!regs_.idle()) env_.error(name_ + ": the register driver still has accesses queued");
    regs_.pause(true);
    aw = w = ar = bresp_step = rdata_step = Step();
    write_addr_ = write_addr;
    write_data_ = write_data;
    read_addr_ = read_addr;
    active_ = true;
  }
  bool done() const { return bresp_step.done && rdata_step.done; }
  void finish() {
    active_ = false;
    b_.awvalid.set(0);
    b_.wvalid.set(0);
    b_.arvalid.set(0);
    regs_.pause(false);
  }

  void drive() override {
    if (!active_) return;
    b_.awvalid.set(!aw.done);
    b_.awaddr.set(write_addr_);
    b_.wvalid.set(!w.done);
    b_.wdata.set(write_data_);
    b_.wstrb.set(0xf);
    b_.arvalid.set(!ar.done);
    b_.araddr.set(read_addr_);
    b_.bready.set(1);
    b_.rready.set(1);
  }

  void sample() override {
    if (!active_) return;
    take(aw, b_.awvalid.high() && b_.awready.high());
    take(w, b_.wvalid.high() && b_.wready.high());
    take(ar, b_.arvalid.high() && b_.arready.high());
    if (b_.bvalid.high()) {
      if (!aw.done || !w.done || bresp_step.done || aw.cycle == env_.cycle || w.cycle == env_.cycle)
        env_.error(name_ + ": bvalid with no write waiting for its response");
      else
        bresp = (uint32_t)b_.bresp.get();
      take(bresp_step, true);
    }
    if (b_.rvalid.high()) {
      if (!ar.done || rdata_step.done || ar.cycle == env_.cycle) {
        env_.error(name_ + ": rvalid with no read waiting for its data");
      } else {
        rdata = (uint32_t)b_.rdata.get();
        rresp = (uint32_t)b_.rresp.get();
      }
      take(rdata_step, true);
    }
  }

 private:
  // a handshake completes on the coming edge, in the cycle sampled now
  void take(Step& s, bool fire) {
    if (s.done || !fire) return;
    s.done = true;
    s.cycle = env_.cycle;
  }

  AxilBinding b_;
  AxilDriver& regs_;
  bool active_ = false;
  uint32_t write_addr_ = 0, write_data_ = 0, read_addr_ = 0;
};

// whether a master has a burst part way through its data beats
class BurstTrack : public Component {
 public:
  BurstTrack(Env& env, const std::string& name, const AxiBinding& bind) : Component(env, name), b_(bind) {}

  bool mid_burst() const { return write_beats_ > 0 || !read_beats_.empty(); }
  std::string text() const {
    std::string s = write_beats_ ? strf("write burst after %d beats", write_beats_) : "";
    for (const auto& r : read_beats_) s += strf("%sread burst of id %u after %d beats", s.empty() ? "" : ", ", r.first, r.second);
    return s.empty() ? "no burst under way" : s;
  }

  void reset() override {
    write_beats_ = 0;
    read_beats_.clear();
    w_fire_ = r_fire_ = false;
  }

  void sample() override {
    w_fire_ = b_.wvalid.high() && b_.wready.high();
    w_last_ = b_.wlast.high();
    r_fire_ = b_.rvalid.high() && b_.rready.high();
    r_last_ = b_.rlast.high();
    r_id_ = (uint32_t)b_.rid.get();
  }

  void commit() override {
    if (w_fire_) write_beats_ = w_last_ ? 0 : write_beats_ + 1;
    if (r_fire_) {
      if (r_last_) read_beats_.erase(r_id_);
      else ++read_beats_[r_id_];
    }
  }

 private:
  AxiBinding b_;
  int write_beats_ = 0;
  std::map<uint32_t, int> read_beats_;
  bool w_fire_ = false, w_last_ = false, r_fire_ = false, r_last_ = false;
  uint32_t r_id_ = 0;
};

// asserts rst_n for the given cycles while every source presents a
// transfer from the first of them: a CONTEXT write and an ID read on the
// register slave and the first beat of the next frame on the vertex stream.
// The memory and the shader are reset with the block and present nothing.
// Then the write, the read and a readback of CONTEXT are checked.
void reset_presenting(FaultBench& b, PortWatch& watch, EarlyAccess& access, const Scene& next, int cycles,
                      const std::string& what) {
  const uint32_t context = 0x5e700000u | (uint32_t)b.env.rng.range(0, 0xfffff);
  const uint64_t checks = watch.first_cycles;
  b.env.assert_reset();
  b.stream->flush(true);
  b.stream->present_in_reset = true;
  b.push_stream(next.beats);
  access.start(reg::kContext, context, reg::kId);
  b.env.ticks((uint64_t)cycles);
  watch.release();
  b.stream->present_in_reset = false;
  const uint64_t released = b.env.cycle;
  const uint64_t beats = b.stream->accepted();

  b.env.run_until([&] { return access.done(); }, 1000, what + ": the register write and read presented in reset");
  if (b.env.stopped()) return;
  access.finish();
  if (watch.first_cycles != checks + 1)
    b.env.error(strf("%s: the first cycle after reset was not checked", what.c_str()));
  const EarlyAccess& e = access;
  for (const auto& s : {std::make_pair("write address", e.aw), std::make_pair("write data", e.w),
                        std::make_pair("read address", e.ar)}) {
    if (s.second.cycle <= released)
      b.env.error(strf("%s: the %s was taken on the first edge after reset", what.c_str(), s.first));
  }
  if (e.bresp != 0) b.env.error(strf("%s: the CONTEXT write presented in reset answered %u", what.c_str(), e.bresp));
  if (e.rdata != reg::kIdValue || e.rresp != 0)
    b.env.error(strf("%s: the ID read presented in reset returned 0x%08x resp %u, expected 0x%08x OKAY", what.c_str(),
                     e.rdata, e.rresp, reg::kIdValue));
  const uint32_t readback = b.rd(reg::kContext);
  if (readback != context)
    b.env.error(strf("%s: CONTEXT reads 0x%08x after the write presented in reset, expected 0x%08x", what.c_str(),
                     readback, context));
  if (b.stream->accepted() != beats)
    b.env.error(strf("%s: a stream beat was taken with no draw open", what.c_str()));
  auto edge = [&](const EarlyAccess::Step& s) { return (unsigned long long)(s.cycle - released + 1); };
  b.env.info(strf("%s: %d cycles of reset; write address, write data and read address taken on edges %llu, %llu and "
                  "%llu after reset, the write response and the read data on edges %llu and %llu",
                  what.c_str(), cycles, edge(e.aw), edge(e.w), edge(e.ar), edge(e.bresp_step), edge(e.rdata_step)));
}

// the frame whose first beat was presented in reset, from the reset state,
// checked against the model
void frame_after_reset(FaultBench& b, const TargetSetup& t, const Scene& next, const std::string& what) {
  if (b.env.stopped()) return;
  const uint64_t beats = b.stream->accepted();
  for (int k = 0; k < 2; ++k) {
    b.written[k].clear();
    b.write_error[k] = 0;
  }
  b.setup.ring_head = (uint32_t)b.env.rng.range(0, b.setup.ring_size / 4 - 1) * 4;
  b.program();
  b.snapshot_counters();
  b.begin_segment(0, 0, nullptr);
  b.add_target_windows(t);
  b.submit(next, false);
  if (!b.wait_done(2000000, what)) return;
  b.check_segment(what);
  if (b.stream->accepted() - beats != next.beats.size())
    b.env.error(strf("%s: %llu stream beats taken, the frame has %zu", what.c_str(),
                     (unsigned long long)(b.stream->accepted() - beats), next.beats.size()));
  b.env.info(strf("%s: frame of %zu beats from the one presented in reset checked against the model", what.c_str(),
                  next.beats.size()));
}

// resets from idle, of one, two and a random number of cycles, each with
// every source presenting, then the frame whose first beat waited
int test_reset_first_cycle(FaultBench& b) {
  if (!build_matches(b)) return b.env.finish();
  EarlyAccess access(b.env, b.top, *b.regs);
  PortWatch watch(b.env, b.top, b.build.quads_per_clock);
  const int rounds = (int)b.env.args.num("rounds", 3);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    const std::string what = strf("reset %d from idle", round);
    TargetSetup t = target_for(b, round);
    const Scene s = clean_frame(b, t, 2);
    const int cycles = round < 2 ? round + 1 : (int)b.env.rng.range(3, 12);
    reset_presenting(b, watch, access, s, cycles, what);
    frame_after_reset(b, t, s, what);
    b.env.ticks((uint64_t)b.env.rng.range(0, 40));
  }
  if (watch.first_cycles != (uint64_t)rounds)
    b.env.error(strf("%llu first cycles after reset checked, expected %d", (unsigned long long)watch.first_cycles, rounds));
  return b.env.finish();
}

// resets with both masters in mid-burst and shader requests outstanding,
// taken at a random one of the clocks that meet all three
int test_reset_mid_traffic(FaultBench& b) {
  if (!build_matches(b)) return b.env.finish();
  EarlyAccess access(b.env, b.top, *b.regs);
  PortWatch watch(b.env, b.top, b.build.quads_per_clock);
  AxiBinding fb, bb;
  CHD_BIND_AXI(fb, b.top, m_fe_);
  CHD_BIND_AXI(bb, b.top, m_be_);
  BurstTrack fe(b.env, "front-end bursts", fb);
  BurstTrack be(b.env, "back-end bursts", bb);
  const int rounds = (int)b.env.args.num("rounds", 2);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    const std::string what = strf("reset %d in mid-traffic", round);

    // frames of many small triangles, so that the binner writes records
    // while the back end stores the frame before
    Scene busy;
    for (int f = 0; f < 6; ++f) {
      TargetSetup t = target_for(b, 10 * round + f);
      b.add_target_windows(t);
      busy.set_state(0, t.words());
      for (int d = 0; d < 4; ++d) triangles(busy, b.env.rng, t, (int)b.env.rng.range(60, 120), 8.0);
      busy.end_frame();
    }
    const auto next = b.model_next();
    b.snapshot_counters();
    b.begin_segment(next.first, next.second, &b.model->state());
    b.submit_segment(busy);

    const int wanted = (int)b.env.rng.range(1, 40);
    int met = 0, fe_mid = 0, be_mid = 0, shading = 0;
    uint64_t quiet = 0;
    const uint64_t start = b.env.cycle;
    while (!b.env.stopped()) {
      fe_mid += fe.mid_burst();
      be_mid += be.mid_burst();
      shading += b.shader->outstanding_count() > 0;
      if (fe.mid_burst() && be.mid_burst() && b.shader->outstanding_count() > 0 && ++met == wanted) break;
      const bool idle = b.stream->pending() == 0 && b.shader->outstanding_count() == 0 && b.fe_axi->quiet() &&
                        b.be_axi->quiet();
      quiet = idle ? quiet + 1 : 0;
      if (b.env.cycle - start > 1000000 || quiet > 2000) {
        b.env.error(strf("%s: test scene: both masters in mid-burst with shader requests outstanding in %d clocks, "
                         "%d wanted (front end in mid-burst in %d, back end in %d, requests outstanding in %d)",
                         what.c_str(), met, wanted, fe_mid, be_mid, shading));
        return b.env.finish();
      }
      b.env.tick();
    }
    if (b.env.stopped()) break;
    b.env.info(strf("%s: front end %s; back end %s; %d shader requests outstanding; %zu stream beats not taken",
                    what.c_str(), fe.text().c_str(), be.text().c_str(), b.shader->outstanding_count(),
                    b.stream->pending()));

    TargetSetup t = target_for(b, 10 * round + 9);
    const Scene s = clean_frame(b, t, 2);
    reset_presenting(b, watch, access, s, (int)b.env.rng.range(1, 12), what);
    frame_after_reset(b, t, s, what);
  }
  return b.env.finish();
}

// every input changed twice between evaluations in each cycle of a reset
// with the sources presenting and of the frame after it, with no output
// allowed to follow; the inputs are put back before the edge, so the frame
// must still match the model
int test_registered_outputs(FaultBench& b) {
  if (!build_matches(b)) return b.env.finish();
  EarlyAccess access(b.env, b.top, *b.regs);
  PortWatch watch(b.env, b.top, b.build.quads_per_clock);
  const int frames = (int)b.env.args.num("frames", 2);
  watch.wiggle = true;
  for (int f = 0; f < frames && !b.env.stopped(); ++f) {
    const std::string what = strf("frame %d with the inputs changed within each cycle", f);
    TargetSetup t = target_for(b, f);
    const Scene s = clean_frame(b, t, 2);
    reset_presenting(b, watch, access, s, (int)b.env.rng.range(1, 6), what);
    frame_after_reset(b, t, s, what);
  }
  watch.wiggle = false;
  b.env.figure("cycles_with_inputs_changed", strf("%llu", (unsigned long long)watch.wiggles));
  return b.env.finish();
}
#endif

#if !CHD_FAULT_TOP
// report queues held full: the held error responses of one front-end source
// are released in the clock that the back end starts a report every clock, so
// the arbiter serves each of the two half the time, their queues fill, and
// the source waits on its response channel until its queue has room. Every
// fault is logged or counted lost, and the records are each source's oldest.
int test_held_reports(FaultBench& b) {
  const int reports = (int)b.env.args.num("reports", 40);
  for (int round = 0; round < 2 && !b.env.stopped(); ++round) {
    const bool records = round == 0;
    const std::string what = records ? "record errors held against back-end reports" :
                                       "segment errors held against back-end reports";
    TargetSetup t = target_for(b, round);
    t.width = 2048;
    t.height = 512;
    const int requester = records ? 1 : 2;
    Scene first;
    first.set_state(0, t.words());
    if (records) {
      // a state record ahead of every record, so every beat is a burst
      for (int i = 0; i < 12; ++i) {
        first.set_word(1, 1u | (1u << 3) | (1u << 4));
        first.draw(kTriList, tile_triangle(b, t, 0, 0));
      }
    } else {
      for (int i = 0; i < 40; ++i) first.draw(kTriList, block_triangle(b, t, i));
      for (int id = 40; id < 64; ++id) first.draw(kTriList, block_triangle(b, t, 0));
    }
    if (!open_pass(b, round, first, what)) break;
    const md::Pass& p = b.model->passes().back();
    AxiErrorRule rule;
    rule.requester = requester;
    rule.reads = false;
    rule.count = -1;
    b.fe_axi->error_rules.push_back(rule);
    b.fe_axi->randomize(1.0, 1.0);
    b.fe_axi->hold_b_requester = requester;
    b.fe_axi->error_events.clear();
    Scene second;
    if (records) {
      for (int i = 0; i < 12; ++i) {
        second.set_word(1, 1u | (1u << 3) | (1u << 4));
        second.draw(kTriList, tile_triangle(b, t, 0, 0));
      }
    } else {
      second.draw(kTriList, block_triangle(b, t, 0));
    }
    b.probe->arm();
    b.submit_segment(second);
    settle(b, what);
    std::vector<FaultBackEnd::Report> sent;
    for (int i = 0; i < reports; ++i) {
      sent.push_back({8, (uint32_t)p.number, kNoPrim, 0x40000000u + 32u * (uint32_t)i});
      b.backend->report_fault(sent.back());
    }
    b.fe_axi->hold_b_requester = -1;
    if (!b.env.run_until([&] { return b.probe->irq_rise != 0; }, 20000, what + ": the fault interrupt")) break;
    Record r;
    b.await_fault({}, 20000, &r);
    if (b.env.stopped()) break;
    const std::vector<AxiErrorEvent> events = b.fe_axi->error_events;
    const int total = (int)events.size() + reports;
    size_t next_error = 0, next_report = 0;
    for (int i = 0; i < r.held() && i < 8 && !b.env.stopped(); ++i) {
      const Record x = b.read_record();
      bool ok = false;
      if (next_error < events.size()) {
        for (const Expect& e : b.region_expects((uint32_t)events[next_error].addr))
          if (e.passes[0] == p.number && b.matches(x, e)) ok = true;
        if (ok) ++next_error;
      }
      if (!ok && next_report < sent.size() && x.code == 8 && x.addr == sent[next_report].addr && x.pass == p.number &&
          x.prim == kNoPrim) {
        ok = true;
        ++next_report;
      }
      if (!ok) b.env.error(strf("%s: record %d %s is not the oldest unlogged fault of either source", what.c_str(), i,
                                x.text().c_str()));
      b.wr(reg::kFaultPop, 0);
    }
    b.env.info(strf("%s: %zu error responses and %d back-end reports, %d held, %d lost", what.c_str(), events.size(),
                    reports, r.held(), r.lost()));
    if (r.held() + r.lost() != total)
      b.env.error(strf("%s: %d faults raised, FAULT_STATUS holds %d and counts %d lost", what.c_str(), total, r.held(),
                       r.lost()));
    if (events.size() < 8) b.env.error(strf("%s: only %zu error responses taken", what.c_str(), events.size()));
    end_round(b);
  }
  TargetSetup t = target_for(b, 95);
  if (!b.env.stopped()) b.restart(clean_frame(b, t, 2), "held report queues");
  return b.env.finish();
}
#endif

// the address of every front-end write burst of one requester, at its
// address handshake
class WriteWatch : public Component {
 public:
  WriteWatch(Env& env, Dut* top, int requester) : Component(env, "write watch"), top_(top), requester_(requester) {}

  std::vector<uint32_t> addrs;

  void sample() override {
    if (!top_->m_fe_awvalid || !top_->m_fe_awready) return;
    if ((((uint32_t)top_->m_fe_awid >> 2) & 3u) == (uint32_t)requester_) addrs.push_back((uint32_t)top_->m_fe_awaddr);
  }

 private:
  Dut* top_;
  int requester_;
};

// a fill that finds no word to merge: the block it fills was spilled by an
// eviction answered with an error, and the eviction chosen for the fill's own
// entry is answered with an error in the next clock, so the fill starts before
// the abort and its block has no coarse bit set
int test_empty_fill(FaultBench& b) {
  const int rounds = (int)b.env.args.num("rounds", 3);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    const std::string what = strf("fill behind failed evictions, round %d", round);
    TargetSetup t = target_for(b, round);
    t.width = 2048;
    t.height = 2048;
    // 128 blocks of group 0, so half of them are spilled and answered
    Scene first;
    first.set_state(0, t.words());
    first.draw(kTriList, {pixel_vertex(0.5, 0.5, 0.5, t), pixel_vertex(2047, 0.5, 0.5, t), pixel_vertex(0.5, 511, 0.5, t)});
    first.draw(kTriList, {pixel_vertex(2047, 0.5, 0.5, t), pixel_vertex(2047, 511, 0.5, t), pixel_vertex(0.5, 511, 0.5, t)});
    if (!open_pass(b, round, first, what)) break;
    const md::Pass& p = b.model->passes().back();
    // from here every fine-segment write fails, its response held
    WriteWatch* watch = new WriteWatch(b.env, b.top, 2);
    const std::vector<uint32_t>& segments = watch->addrs;
    AxiErrorRule rule;
    rule.requester = 2;
    rule.reads = false;
    rule.count = -1;
    b.fe_axi->error_rules.push_back(rule);
    b.fe_axi->randomize(1.0, 1.0);
    b.fe_axi->hold_b_requester = 2;
    b.fe_axi->error_events.clear();
    b.probe->arm();
    // a miss on a block never touched spills a resident block
    Scene miss;
    miss.draw(kTriList, block_triangle(b, t, 20 * b.build.blocks_x() + 3));
    b.submit_segment(miss);
    if (!b.env.run_until([&] { return !segments.empty(); }, 20000, what + ": the spill")) break;
    const int spilled = (int)(((segments[0] & ~63u) - p.fine_address(b.build, 0, 0)) / 64u);
    // a miss on the spilled block fills it behind a second spill
    Scene again;
    again.draw(kTriList, block_triangle(b, t, spilled));
    b.submit_segment(again);
    if (!b.env.run_until([&] { return segments.size() >= 2; }, 20000, what + ": the second spill")) break;
    settle(b, what);
    b.fe_axi->hold_b_requester = -1;
    if (!b.env.run_until([&] { return b.probe->irq_rise != 0; }, 20000, what + ": the fault")) break;
    std::vector<Expect> required;
    for (const AxiErrorEvent& ev : b.fe_axi->error_events) required.push_back(error_expect(b, p, ev, what));
    if (required.size() < 2) b.env.error(strf("%s: %zu error responses, expected both spills'", what.c_str(), required.size()));
    check_records(b, required, {}, what);
    b.env.info(strf("%s: block %d spilled, then filled", what.c_str(), spilled));
    end_round(b);
  }
  TargetSetup t = target_for(b, 94);
#if CHD_FAULT_TOP
  b.add_target_windows(t);
#endif
  if (!b.env.stopped()) b.restart(clean_frame(b, t, 2), "fill behind failed evictions");
  return b.env.finish();
}

#if !CHD_FAULT_TOP
// the fill reads of one requester at their address handshake, and the clocks
// in which its read data waits on rready
class ReadWatch : public Component {
 public:
  ReadWatch(Env& env, Dut* top, int requester) : Component(env, "read watch"), top_(top), requester_(requester) {}

  std::vector<uint32_t> addrs;
  uint64_t waits = 0;
  uint64_t longest = 0;
  int outstanding = 0;
  int most = 0;

  void clear() {
    addrs.clear();
    waits = longest = run_ = 0;
    most = outstanding;
  }

  void sample() override {
    if (top_->m_fe_arvalid && top_->m_fe_arready && (((uint32_t)top_->m_fe_arid >> 2) & 3u) == (uint32_t)requester_) {
      addrs.push_back((uint32_t)top_->m_fe_araddr);
      most = std::max(most, ++outstanding);
    }
    if (top_->m_fe_rvalid && top_->m_fe_rready && top_->m_fe_rlast &&
        (((uint32_t)top_->m_fe_rid >> 2) & 3u) == (uint32_t)requester_)
      --outstanding;
    if (top_->m_fe_rvalid && !top_->m_fe_rready && (((uint32_t)top_->m_fe_rid >> 2) & 3u) == (uint32_t)requester_) {
      ++waits;
      longest = std::max(longest, ++run_);
    } else {
      run_ = 0;
    }
  }

 private:
  Dut* top_;
  int requester_;
  uint64_t run_ = 0;
};

// fill errors against the other front-end sources: a pass is left open with
// half of its group-0 blocks spilled, and one triangle for each of +fills
// spilled blocks misses, so mask issues fills up to its limit and holds the
// records behind them. Every fill read past the first +skip and every write
// of +third (mask, setup or none) fails with its response held, and the holds
// are released as the back end starts +reports reports, one a clock. Every
// fault is logged or counted lost and each record is its source's oldest.
// mask's read report queue holds rready low only with seven reports in it, and
// the fills outstanding at the abort bound the reports it can get, so the
// fills outstanding, the fill errors and the clocks in which fill data waited
// on rready are printed.
int test_mask_read_held(FaultBench& b) {
  const int rounds = (int)b.env.args.num("rounds", 2);
  const int fills = std::min((int)b.env.args.num("fills", 48), 62);
  const std::string third = b.env.args.str("third", "setup");
  const int third_requester = third == "setup" ? 1 : third == "mask" ? 2 : -1;
  WriteWatch* spills = new WriteWatch(b.env, b.top, 2);
  ReadWatch* reads = new ReadWatch(b.env, b.top, 2);
  for (int round = 0; round < rounds && !b.env.stopped(); ++round) {
    const std::string against = third_requester < 0 ? std::string() : third + " writes and ";
    const std::string what = strf("fill errors held against %sback-end reports, round %d", against.c_str(), round);
    TargetSetup t = target_for(b, round);
    t.width = 2048;
    t.height = 2048;

    // 128 blocks of group 0, of which those past the buffer's 64 entries are spilled
    Scene first;
    first.set_state(0, t.words());
    first.draw(kTriList, {pixel_vertex(0.5, 0.5, 0.5, t), pixel_vertex(2047, 0.5, 0.5, t), pixel_vertex(0.5, 511, 0.5, t)});
    first.draw(kTriList, {pixel_vertex(2047, 0.5, 0.5, t), pixel_vertex(2047, 511, 0.5, t), pixel_vertex(0.5, 511, 0.5, t)});
    spills->addrs.clear();
    if (!open_pass(b, round, first, what)) break;
    const md::Pass& p = b.model->passes().back();
    std::vector<int> spilled;
    for (uint32_t a : spills->addrs) {
      const int block = (int)(((a & ~63u) - p.fine_address(b.build, 0, 0)) / 64u);
      if (block >= 0 && block < b.build.blocks() && std::find(spilled.begin(), spilled.end(), block) == spilled.end())
        spilled.push_back(block);
    }
    if ((int)spilled.size() < fills) {
      b.env.error(strf("%s: %zu blocks spilled, %d fills asked for", what.c_str(), spilled.size(), fills));
      break;
    }
    for (size_t i = spilled.size(); i > 1; --i)
      std::swap(spilled[i - 1], spilled[(size_t)b.env.rng.range(0, (int64_t)i - 1)]);

    // every fill read and every write of the third source fails, held
    AxiErrorRule fill_rule;
    fill_rule.requester = 2;
    fill_rule.writes = false;
    fill_rule.skip = (int)b.env.args.num("skip", 0);
    fill_rule.count = -1;
    b.fe_axi->error_rules.push_back(fill_rule);
    if (third_requester >= 0) {
      AxiErrorRule write_rule;
      write_rule.requester = third_requester;
      write_rule.reads = false;
      write_rule.count = -1;
      b.fe_axi->error_rules.push_back(write_rule);
    }
    b.fe_axi->randomize(1.0, 1.0);
    b.fe_axi->hold_r_requester = 2;
    b.fe_axi->hold_b_requester = third_requester;
    b.fe_axi->error_events.clear();
    reads->clear();

    // one miss on each chosen spilled block, each spilling a resident one;
    // with setup as the third source a state record ahead of every record
    // makes each record a burst of its own
    Scene second;
    for (int i = 0; i < fills; ++i) {
      if (third_requester == 1) second.set_word(1, 1u | (1u << 3) | (1u << 4));
      second.draw(kTriList, block_triangle(b, t, spilled[(size_t)i]));
    }
    b.probe->arm();
    b.submit_segment(second);

    // the stream stops behind the waiting fills, so the wait ends once neither
    // the stream nor the master has moved for 300 clocks
    const uint64_t start = b.env.cycle;
    uint64_t beats = b.stream->accepted(), moved = start;
    while (!b.env.stopped() && (b.env.cycle - moved < 300 || b.env.cycle - b.fe_axi->last_activity < 300)) {
      b.env.ticks(50);
      if (b.stream->accepted() != beats) {
        beats = b.stream->accepted();
        moved = b.env.cycle;
      }
      if (b.env.cycle - start > 50000) {
        b.env.error(what + ": the front-end master did not settle");
        break;
      }
    }
    if (b.probe->irq_rise) b.env.error(what + ": a fault before the held responses were released");
    const size_t issued = reads->addrs.size();
    b.env.info(strf("%s: %zu fill reads issued with their data held, %d outstanding at most, %zu stream beats waiting",
                    what.c_str(), issued, reads->most, b.stream->pending()));
    b.fe_axi->cfg.read_latency = 2;
    b.fe_axi->cfg.write_latency = 2;

    const int reports = (int)b.env.args.num("reports", 3 * fills + 16);
    std::vector<FaultBackEnd::Report> sent;
    for (int i = 0; i < reports; ++i) {
      sent.push_back({8, (uint32_t)p.number, kNoPrim, 0x40000000u + 32u * (uint32_t)i});
      b.backend->report_fault(sent.back());
    }
    b.fe_axi->hold_r_requester = -1;
    b.fe_axi->hold_b_requester = -1;
    if (!b.env.run_until([&] { return b.probe->irq_rise != 0; }, 20000, what + ": the fault interrupt")) break;
    Record r;
    b.await_fault({}, 20000, &r);
    if (b.env.stopped()) break;
    if (!b.env.run_until([&] { return b.backend->reports_pending() == 0; }, 20000, what + ": the back-end reports"))
      break;
    r = b.read_record();

    // each record is the oldest unlogged fault of one source
    const std::vector<AxiErrorEvent> events = b.fe_axi->error_events;
    std::vector<AxiErrorEvent> fill_errors, write_errors;
    for (const AxiErrorEvent& ev : events) (ev.write ? write_errors : fill_errors).push_back(ev);
    const int total = (int)events.size() + reports;
    size_t next_fill = 0, next_write = 0, next_report = 0;
    int fill_records = 0;
    auto oldest = [&](const std::vector<AxiErrorEvent>& list, size_t& next, const Record& x) {
      if (next >= list.size()) return false;
      for (const Expect& e : b.region_expects((uint32_t)list[next].addr))
        if (e.passes[0] == p.number && b.matches(x, e)) {
          ++next;
          return true;
        }
      return false;
    };
    for (int i = 0; i < r.held() && i < 8 && !b.env.stopped(); ++i) {
      const Record x = b.read_record();
      bool ok = oldest(fill_errors, next_fill, x);
      if (ok) ++fill_records;
      if (!ok) ok = oldest(write_errors, next_write, x);
      if (!ok && next_report < sent.size() && x.code == 8 && x.addr == sent[next_report].addr && x.pass == p.number &&
          x.prim == kNoPrim) {
        ok = true;
        ++next_report;
      }
      if (!ok) b.env.error(strf("%s: record %d %s is not the oldest unlogged fault of any source", what.c_str(), i,
                                x.text().c_str()));
      b.wr(reg::kFaultPop, 0);
    }
    b.env.info(strf("%s: %zu fill errors, %zu write errors and %d back-end reports, %d held (%d of fills), %d "
                    "lost; fill data waited on rready %llu clocks, %llu in a row at most",
                    what.c_str(), fill_errors.size(), write_errors.size(), reports, r.held(),
                    fill_records, r.lost(), (unsigned long long)reads->waits, (unsigned long long)reads->longest));
    b.env.figure(strf("round%d_fills_outstanding_most", round), strf("%d", reads->most));
    b.env.figure(strf("round%d_fill_errors", round), strf("%zu", fill_errors.size()));
    b.env.figure(strf("round%d_rready_low_clocks", round), strf("%llu", (unsigned long long)reads->waits));
    if (r.held() + r.lost() != total)
      b.env.error(strf("%s: %d faults raised, FAULT_STATUS holds %d and counts %d lost", what.c_str(), total, r.held(),
                       r.lost()));
    const size_t answered = std::min(reads->addrs.size(), (size_t)fill_rule.skip);
    if (fill_errors.size() != reads->addrs.size() - answered)
      b.env.error(strf("%s: %zu fill errors taken of %zu fills issued, %zu of them answered without one", what.c_str(),
                       fill_errors.size(), reads->addrs.size(), answered));
    if (third_requester != 2 && issued == 0) b.env.error(what + ": no fill issued with the fill data held");
    end_round(b);
    b.fe_axi->hold_r_requester = -1;
  }
  TargetSetup t = target_for(b, 93);
  if (!b.env.stopped()) b.restart(clean_frame(b, t, 2), "held fill reports");
  return b.env.finish();
}
#endif

int main(int argc, char** argv) {
  FaultBench bench(argc, argv);
  Env& env = bench.env;
  env.info(strf("%s fault test %s seed %llu build tile %d prims %d samples %d lanes %d",
                CHD_FAULT_TOP ? "chd_top" : "chd_fe", env.test.c_str(), (unsigned long long)env.seed,
                bench.build.tile_size, bench.build.pass_prims, bench.build.samples, bench.build.quads_per_clock));
  env.reset(10);
  if (env.test == "regs") return test_regs(bench);
  if (env.test == "fuzz") return test_fuzz(bench);
  if (env.test == "share") return test_share(bench);
  bench.program();
  if (env.test == "frames") return test_frames(bench);
  if (env.test == "illegal_opcode") return test_illegal_opcode(bench);
  if (env.test == "reserved_header") return test_reserved_header(bench);
  if (env.test == "past_tail") return test_past_tail(bench);
  if (env.test == "set_state_range") return test_set_state_range(bench);
  if (env.test == "state_words") return test_state_words(bench);
  if (env.test == "pitch") return test_pitch(bench);
  if (env.test == "draw_bad") return test_draw_bad(bench);
  if (env.test == "framing") return test_framing(bench);
  if (env.test == "bin_window") return test_bin_window(bench);
  if (env.test == "bus") return test_bus(bench);
  if (env.test == "multi_bus") return test_multi_bus(bench);
  if (env.test == "watchdog") return test_watchdog(bench);
  if (env.test == "lost") return test_lost(bench);
  if (env.test == "mid_draw") return test_mid_draw(bench);
  if (env.test == "order") return test_order(bench);
  if (env.test == "reset_state") return test_reset_state(bench);
  if (env.test == "record_handover") return test_record_handover(bench);
  if (env.test == "empty_fill") return test_empty_fill(bench);
  if (env.test == "setup_queue") return test_setup_queue(bench);
  if (env.test == "cmd_queue") return test_cmd_queue(bench);
#if CHD_FAULT_TOP
  if (env.test == "restart_head") return test_restart_head(bench);
  if (env.test == "status_abort") return test_status_abort(bench);
  if (env.test == "store_abort") return test_store_abort(bench);
  if (env.test == "empty_load_abort") return test_empty_load_abort(bench);
  if (env.test == "load_offer_abort") return test_load_offer_abort(bench);
  if (env.test == "wb_pair") return test_wb_pair(bench);
  if (env.test == "tag_at_request") return test_tag_at_request(bench);
  if (env.test == "tag_before_request") return test_tag_before_request(bench);
  if (env.test == "late_responses") return test_late_responses(bench);
  if (env.test == "be_burst") return test_be_burst(bench);
  if (env.test == "reset_first_cycle") return test_reset_first_cycle(bench);
  if (env.test == "reset_mid_traffic") return test_reset_mid_traffic(bench);
  if (env.test == "registered_outputs") return test_registered_outputs(bench);
#endif
#if !CHD_FAULT_TOP
  if (env.test == "be_report") return test_be_report(bench);
  if (env.test == "held_reports") return test_held_reports(bench);
  if (env.test == "mask_read_held") return test_mask_read_held(bench);
#endif
  env.error("unknown test '" + env.test + "'");
  return env.finish();
}
