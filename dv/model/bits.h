// Wide bit vector helpers

#ifndef DFC_BITS_H
#define DFC_BITS_H

#include <cstdint>
#include <cstring>
#include <string>
#include <vector>

class Bits {
 public:
  explicit Bits(int width = 0) : width_(width), words_((width + 31) / 32, 0u) {}

  int width() const { return width_; }
  int words() const { return static_cast<int>(words_.size()); }
  uint32_t word(int i) const { return words_[i]; }
  void set_word(int i, uint32_t v) { words_[i] = v; }

  bool bit(int pos) const { return (words_[pos / 32] >> (pos % 32)) & 1u; }

  void set_bit(int pos, bool v) {
    if (v)
      words_[pos / 32] |= 1u << (pos % 32);
    else
      words_[pos / 32] &= ~(1u << (pos % 32));
  }

  uint64_t get(int lo, int n) const {
    uint64_t v = 0;
    for (int i = 0; i < n; ++i)
      if (bit(lo + i)) v |= uint64_t(1) << i;
    return v;
  }

  void set(int lo, int n, uint64_t v) {
    for (int i = 0; i < n; ++i) set_bit(lo + i, (v >> i) & 1u);
  }

  // Copy n bits of src starting at src_lo into this at lo
  void set_bits(int lo, const Bits& src, int src_lo, int n) {
    for (int i = 0; i < n; ++i) set_bit(lo + i, src.bit(src_lo + i));
  }

  uint8_t byte(int i) const { return static_cast<uint8_t>(get(8 * i, 8)); }
  void set_byte(int i, uint8_t v) { set(8 * i, 8, v); }

  bool operator==(const Bits& o) const { return width_ == o.width_ && words_ == o.words_; }
  bool operator!=(const Bits& o) const { return !(*this == o); }
  bool any() const {
    for (uint32_t w : words_)
      if (w) return true;
    return false;
  }

  std::string hex() const {
    static const char* digits = "0123456789abcdef";
    std::string s;
    for (int i = (width_ + 3) / 4 - 1; i >= 0; --i) s += digits[get(4 * i, 4)];
    return s;
  }

 private:
  int width_;
  std::vector<uint32_t> words_;
};

#endif
