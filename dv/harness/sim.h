#ifndef CHD_SIM_H
#define CHD_SIM_H

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "sig.h"

namespace chd {

std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

// +key=value arguments of the bench binary
class Args {
 public:
  Args() = default;
  Args(int argc, char** argv);
  bool has(const std::string& key) const { return values_.count(key) != 0; }
  std::string str(const std::string& key, const std::string& fallback = "") const;
  long long num(const std::string& key, long long fallback = 0) const;
  double real(const std::string& key, double fallback = 0.0) const;

 private:
  std::map<std::string, std::string> values_;
};

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t s) { engine_.seed(s); }
  uint64_t next() { return engine_(); }
  uint32_t u32() { return (uint32_t)engine_(); }
  // uniform in [lo, hi]
  int64_t range(int64_t lo, int64_t hi) {
    if (hi <= lo) return lo;
    return lo + (int64_t)(engine_() % (uint64_t)(hi - lo + 1));
  }
  double uniform() { return (double)(engine_() >> 11) * (1.0 / 9007199254740992.0); }
  double uniform(double lo, double hi) { return lo + (hi - lo) * uniform(); }
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && uniform() < p); }

 private:
  std::mt19937_64 engine_;
};

class Env;

// A harness agent. Each cycle the environment calls drive() to set the
// inputs, settles the model, calls sample() to see the handshakes that will
// complete at the coming edge, clocks the model and calls commit().
class Component {
 public:
  explicit Component(Env& env, std::string name);
  virtual ~Component() = default;
  const std::string& name() const { return name_; }
  virtual void drive() {}
  virtual void sample() {}
  virtual void commit() {}
  // called while rst_n is low; drop every transaction and drive zeros
  virtual void reset() {}
  // checks of the dut outputs while rst_n is low
  virtual void check_in_reset() {}
  // a readable list of what the agent still waits for, empty when nothing
  virtual std::string outstanding() const { return ""; }

 protected:
  Env& env_;
  std::string name_;
};

class Env {
 public:
  Env(int argc, char** argv);

  Args args;
  Rng rng;
  // stimulus draws from its own generator, so a scene depends on the seed only
  Rng scene_rng;
  uint64_t seed = 1;
  std::string test;

  // model hooks, set by the bench
  Sig clk;
  Sig rst_n;
  std::function<void()> eval;

  uint64_t cycle = 0;
  bool in_reset = false;

  // watchdog: a run fails when no agent reports progress for this many cycles
  uint64_t watchdog_cycles = 200000;
  uint64_t last_progress = 0;
  void progress() { last_progress = cycle; }

  void add(Component* c) { components_.push_back(c); }
  void tick();
  void ticks(uint64_t n) {
    for (uint64_t i = 0; i < n && !stopped_; ++i) tick();
  }
  // holds rst_n low for n cycles, agents reset alongside, then releases it
  // so that the next rising edge is the first one out of reset
  void reset(int n = 8);
  void assert_reset();
  void release_reset();

  // runs until pred() holds; false (with an error naming what was
  // outstanding) on the watchdog or after max_cycles
  bool run_until(const std::function<bool()>& pred, uint64_t max_cycles, const std::string& what);

  void error(const std::string& msg);
  void info(const std::string& msg) const;
  bool check(bool cond, const std::string& msg) {
    if (!cond) error(msg);
    return cond;
  }
  int errors() const { return errors_; }
  bool stopped() const { return stopped_; }
  // stops the simulation after a fatal error (a hang or a protocol breach)
  void stop() { stopped_ = true; }
  // lets diagnostics read registers after a stop; returns the old state
  bool resume() {
    const bool was = stopped_;
    stopped_ = false;
    last_progress = cycle;
    return was;
  }
  std::string outstanding() const;

  // prints the verdict and returns the exit code
  int finish();

  // per-test figures, printed by finish()
  void figure(const std::string& name, const std::string& value);

 private:
  std::vector<Component*> components_;
  std::vector<std::pair<std::string, std::string>> figures_;
  int errors_ = 0;
  int errors_printed_ = 0;
  bool stopped_ = false;
  bool reset_seen_ = false;
};

}  // namespace chd

#endif
