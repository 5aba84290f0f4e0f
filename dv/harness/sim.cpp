#include "sim.h"

#include <cstdarg>
#include <cstdio>
#include <cstdlib>

namespace chd {

std::string strf(const char* fmt, ...) {
  char buffer[2048];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(buffer, sizeof(buffer), fmt, ap);
  va_end(ap);
  return buffer;
}

Args::Args(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.empty() || a[0] != '+') continue;
    const size_t eq = a.find('=');
    if (eq == std::string::npos) values_[a.substr(1)] = "1";
    else values_[a.substr(1, eq - 1)] = a.substr(eq + 1);
  }
}

std::string Args::str(const std::string& key, const std::string& fallback) const {
  auto it = values_.find(key);
  return it == values_.end() ? fallback : it->second;
}

long long Args::num(const std::string& key, long long fallback) const {
  auto it = values_.find(key);
  return it == values_.end() ? fallback : std::strtoll(it->second.c_str(), nullptr, 0);
}

double Args::real(const std::string& key, double fallback) const {
  auto it = values_.find(key);
  return it == values_.end() ? fallback : std::strtod(it->second.c_str(), nullptr);
}

Component::Component(Env& env, std::string name) : env_(env), name_(std::move(name)) {
  env.add(this);
}

Env::Env(int argc, char** argv) : args(argc, argv) {
  seed = (uint64_t)args.num("seed", 1);
  rng.seed(seed * 0x9e3779b97f4a7c15ULL + 17);
  scene_rng.seed(seed * 0xc2b2ae3d27d4eb4fULL + 5);
  test = args.str("test", "");
  watchdog_cycles = (uint64_t)args.num("watchdog", (long long)watchdog_cycles);
}

void Env::tick() {
  if (stopped_) return;
  for (Component* c : components_) c->drive();
  clk.set(0);
  eval();
  if (in_reset) {
    for (Component* c : components_) c->check_in_reset();
  } else {
    for (Component* c : components_) c->sample();
  }
  clk.set(1);
  eval();
  ++cycle;
  if (!in_reset) {
    for (Component* c : components_) c->commit();
  }
  if (!in_reset && watchdog_cycles && cycle - last_progress > watchdog_cycles) {
    error(strf("watchdog: no progress for %llu cycles; outstanding: %s",
               (unsigned long long)watchdog_cycles, outstanding().c_str()));
    stop();
  }
}

void Env::assert_reset() {
  if (!reset_seen_) {
    // the first assertion needs a falling edge, or flops keep their random
    // initial values until the first clock
    reset_seen_ = true;
    clk.set(0);
    rst_n.set(1);
    eval();
  }
  in_reset = true;
  rst_n.set(0);
  for (Component* c : components_) c->reset();
  clk.set(0);
  eval();
}

void Env::release_reset() {
  // released with the clock low, so the next edge is the first one out of reset
  clk.set(0);
  rst_n.set(1);
  eval();
  in_reset = false;
  last_progress = cycle;
}

void Env::reset(int n) {
  assert_reset();
  for (int i = 0; i < n; ++i) {
    for (Component* c : components_) c->reset();
    tick();
  }
  release_reset();
}

bool Env::run_until(const std::function<bool()>& pred, uint64_t max_cycles,
                    const std::string& what) {
  const uint64_t start = cycle;
  while (!stopped_) {
    if (pred()) return true;
    if (cycle - start >= max_cycles) {
      error(strf("timeout after %llu cycles waiting for %s; outstanding: %s",
                 (unsigned long long)max_cycles, what.c_str(), outstanding().c_str()));
      stop();
      return false;
    }
    tick();
    if (stopped_) {
      info(strf("stopped while waiting for %s", what.c_str()));
    }
  }
  return false;
}

std::string Env::outstanding() const {
  std::string s;
  for (const Component* c : components_) {
    const std::string o = c->outstanding();
    if (o.empty()) continue;
    if (!s.empty()) s += "; ";
    s += c->name() + ": " + o;
  }
  return s.empty() ? "nothing" : s;
}

void Env::error(const std::string& msg) {
  ++errors_;
  if (errors_printed_ < 40) {
    ++errors_printed_;
    std::printf("ERROR [%s cycle %llu] %s\n", test.c_str(), (unsigned long long)cycle, msg.c_str());
  } else if (errors_printed_ == 40) {
    ++errors_printed_;
    std::printf("ERROR further errors not printed\n");
  }
  std::fflush(stdout);
}

void Env::info(const std::string& msg) const {
  std::printf("[%s cycle %llu] %s\n", test.c_str(), (unsigned long long)cycle, msg.c_str());
  std::fflush(stdout);
}

void Env::figure(const std::string& name, const std::string& value) {
  figures_.emplace_back(name, value);
}

int Env::finish() {
  for (const auto& f : figures_) std::printf("FIGURE %s %s\n", f.first.c_str(), f.second.c_str());
  std::printf("test %s seed=%llu cycles=%llu errors=%d\n", test.c_str(), (unsigned long long)seed,
              (unsigned long long)cycle, errors_);
  if (errors_ == 0 && !stopped_) {
    std::printf("TEST PASSED\n");
    return 0;
  }
  std::printf("TEST FAILED\n");
  return 1;
}

}  // namespace chd
