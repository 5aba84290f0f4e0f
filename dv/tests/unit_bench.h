// small helpers shared by the unit benches of rtl/common
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"

namespace unit {

// arbitrary-width value as 32-bit words, least significant first
struct Bits {
  std::vector<uint32_t> words;
  int width = 0;

  Bits() = default;
  explicit Bits(int bit_width) : words((bit_width + 31) / 32, 0), width(bit_width) {}

  bool operator==(const Bits& other) const { return width == other.width && words == other.words; }
  bool operator!=(const Bits& other) const { return !(*this == other); }

  void trim() {
    if (width % 32) words.back() &= (1u << (width % 32)) - 1u;
  }

  uint64_t low64() const {
    uint64_t value = words.empty() ? 0 : words[0];
    if (words.size() > 1) value |= static_cast<uint64_t>(words[1]) << 32;
    return value;
  }

  bool bit(int index) const { return (words[index / 32] >> (index % 32)) & 1u; }

  void set_bit(int index, bool value) {
    if (value) {
      words[index / 32] |= 1u << (index % 32);
    } else {
      words[index / 32] &= ~(1u << (index % 32));
    }
  }

  Bits slice(int low, int count) const {
    Bits out(count);
    for (int i = 0; i < count; ++i) out.set_bit(i, bit(low + i));
    return out;
  }

  void place(int low, const Bits& part) {
    for (int i = 0; i < part.width; ++i) set_bit(low + i, part.bit(i));
  }

  std::string hex() const {
    std::string text;
    char buffer[16];
    for (size_t i = words.size(); i-- > 0;) {
      std::snprintf(buffer, sizeof buffer, "%08x", words[i]);
      text += buffer;
    }
    return text;
  }
};

inline Bits from_u64(int width, uint64_t value) {
  Bits out(width);
  out.words[0] = static_cast<uint32_t>(value);
  if (out.words.size() > 1) out.words[1] = static_cast<uint32_t>(value >> 32);
  out.trim();
  return out;
}

// signal access for scalar and wide verilated ports
template <typename T>
inline void put(T& signal, const Bits& value) {
  signal = static_cast<T>(value.low64());
}
template <std::size_t N>
inline void put(VlWide<N>& signal, const Bits& value) {
  for (std::size_t i = 0; i < N; ++i) signal[i] = i < value.words.size() ? value.words[i] : 0;
}
template <typename T>
inline Bits get(const T& signal, int width) {
  return from_u64(width, static_cast<uint64_t>(signal));
}
template <std::size_t N>
inline Bits get(const VlWide<N>& signal, int width) {
  Bits out(width);
  for (std::size_t i = 0; i < out.words.size(); ++i) out.words[i] = signal[i];
  out.trim();
  return out;
}

// bit fields of flattened vector ports
template <typename T>
inline Bits get_field(const T& signal, int total_width, int low, int count) {
  return get(signal, total_width).slice(low, count);
}
template <typename T>
inline void put_field(T& signal, int total_width, int low, const Bits& value) {
  Bits whole = get(signal, total_width);
  whole.place(low, value);
  put(signal, whole);
}

// plusargs, seed, random stream and failure count
class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(true);
    test_ = plusarg("test", "random");
    seed_ = std::stoul(plusarg("seed", "1"));
    random_.seed(seed_);
  }

  VerilatedContext* context() { return context_.get(); }
  const std::string& test() const { return test_; }

  std::string plusarg(const char* name, const char* fallback) {
    std::string key = std::string("+") + name + "=";
    const char* match = context_->commandArgsPlusMatch(key.c_str() + 1);
    if (match && *match) return std::string(match).substr(key.size());
    return fallback;
  }

  uint32_t next() { return random_(); }
  bool chance(int percent) { return static_cast<int>(random_() % 100) < percent; }
  uint32_t below(uint32_t limit) { return limit ? random_() % limit : 0; }

  Bits random_bits(int width) {
    Bits out(width);
    for (auto& word : out.words) word = random_();
    out.trim();
    return out;
  }

  void check(bool condition, const std::string& what) {
    if (condition) return;
    ++errors_;
    if (errors_ <= 20) {
      std::printf("ERROR at %lld: %s\n", static_cast<long long>(context_->time()), what.c_str());
    }
  }

  int finish() {
    if (errors_ == 0) {
      std::printf("TEST PASSED\n");
      return 0;
    }
    std::printf("TEST FAILED with %d errors (test %s, seed %u)\n", errors_, test_.c_str(), seed_);
    return 1;
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::string test_;
  uint32_t seed_ = 1;
  std::mt19937 random_;
  int errors_ = 0;
};

// one clock cycle: inputs are driven with clk low, sampled at the rising edge
template <typename Model>
inline void rising_edge(VerilatedContext* context, Model& model) {
  model.clk = 1;
  model.eval();
  context->timeInc(1);
  model.clk = 0;
  model.eval();
  context->timeInc(1);
}

}  // namespace unit
