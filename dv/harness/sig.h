#ifndef CHD_SIG_H
#define CHD_SIG_H

#include <verilated.h>

#include <cstdint>
#include <cstring>

namespace chd {

// A handle on one Verilated port field of any width, so the harness can be
// bound to any model without including its header.
class Sig {
 public:
  Sig() = default;
  Sig(CData& v) : ptr_(&v), bytes_(1), words_(1) {}
  Sig(SData& v) : ptr_(&v), bytes_(2), words_(1) {}
  Sig(IData& v) : ptr_(&v), bytes_(4), words_(1) {}
  Sig(QData& v) : ptr_(&v), bytes_(8), words_(2) {}
  template <std::size_t N>
  Sig(VlWide<N>& v) : ptr_(&v[0]), bytes_(0), words_((int)N) {}

  bool bound() const { return ptr_ != nullptr; }
  int words() const { return words_; }

  uint32_t word(int i) const {
    if (!ptr_ || i >= words_) return 0;
    switch (bytes_) {
      case 1: return *static_cast<const uint8_t*>(ptr_);
      case 2: return *static_cast<const uint16_t*>(ptr_);
      case 4: return *static_cast<const uint32_t*>(ptr_);
      case 8: return (uint32_t)(*static_cast<const uint64_t*>(ptr_) >> (32 * i));
      default: return static_cast<const uint32_t*>(ptr_)[i];
    }
  }

  void set_word(int i, uint32_t v) {
    if (!ptr_ || i >= words_) return;
    switch (bytes_) {
      case 1: *static_cast<uint8_t*>(ptr_) = (uint8_t)v; break;
      case 2: *static_cast<uint16_t*>(ptr_) = (uint16_t)v; break;
      case 4: *static_cast<uint32_t*>(ptr_) = v; break;
      case 8: {
        uint64_t& q = *static_cast<uint64_t*>(ptr_);
        q = (q & ~(0xffffffffULL << (32 * i))) | ((uint64_t)v << (32 * i));
        break;
      }
      default: static_cast<uint32_t*>(ptr_)[i] = v;
    }
  }

  uint64_t get() const { return (uint64_t)word(0) | ((uint64_t)word(1) << 32); }
  operator uint64_t() const { return get(); }
  bool high() const { return (word(0) & 1u) != 0; }

  void set(uint64_t v) {
    set_word(0, (uint32_t)v);
    if (words_ > 1) set_word(1, (uint32_t)(v >> 32));
    for (int i = 2; i < words_; ++i) set_word(i, 0);
  }
  Sig& operator=(uint64_t v) = delete;

  // bit field of up to 64 bits
  uint64_t bits(int lsb, int n) const {
    uint64_t r = 0;
    for (int i = 0; i < n; ++i) {
      const int b = lsb + i;
      if ((word(b / 32) >> (b % 32)) & 1u) r |= 1ULL << i;
    }
    return r;
  }

  void set_bits(int lsb, int n, uint64_t v) {
    for (int i = 0; i < n; ++i) {
      const int b = lsb + i;
      uint32_t w = word(b / 32);
      if ((v >> i) & 1u) w |= 1u << (b % 32);
      else w &= ~(1u << (b % 32));
      set_word(b / 32, w);
    }
  }

  void get_words(uint32_t* out, int n, int first = 0) const {
    for (int i = 0; i < n; ++i) out[i] = word(first + i);
  }

  void set_words(const uint32_t* in, int n, int first = 0) {
    for (int i = 0; i < n; ++i) set_word(first + i, in[i]);
  }

  void clear() {
    for (int i = 0; i < words_; ++i) set_word(i, 0);
  }

 private:
  void* ptr_ = nullptr;
  int bytes_ = 0;
  int words_ = 0;
};

}  // namespace chd

#endif
