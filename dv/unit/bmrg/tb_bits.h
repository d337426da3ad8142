// Bit packing between C++ values and Verilator port storage
#pragma once
#include <cstdint>
#include <vector>

#include "verilated.h"

namespace tb {

// A little-endian bit vector of any width, as SystemVerilog packs it
class Bits {
 public:
  explicit Bits(int width = 0) : width_(width), words_((width + 31) / 32 + 1, 0) {}

  int width() const { return width_; }
  uint32_t word(int i) const { return i < int(words_.size()) ? words_[i] : 0; }
  void set_word(int i, uint32_t v) {
    if (i < int(words_.size())) words_[i] = v;
  }

  void set(int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; b++) {
      const int pos = lsb + b;
      const uint32_t bit = uint32_t(1) << (pos % 32);
      if ((value >> b) & 1)
        words_[pos / 32] |= bit;
      else
        words_[pos / 32] &= ~bit;
    }
  }

  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int b = 0; b < width; b++) {
      const int pos = lsb + b;
      value |= uint64_t((words_[pos / 32] >> (pos % 32)) & 1) << b;
    }
    return value;
  }

  // Signed field
  int64_t get_signed(int lsb, int width) const {
    const uint64_t v = get(lsb, width);
    const uint64_t sign = uint64_t(1) << (width - 1);
    return int64_t(v ^ sign) - int64_t(sign);
  }

  bool operator==(const Bits &o) const {
    const int n = (width_ + 31) / 32;
    for (int i = 0; i < n; i++) {
      uint32_t mask = 0xffffffffu;
      if (i == n - 1 && width_ % 32) mask = (uint32_t(1) << (width_ % 32)) - 1;
      if ((word(i) & mask) != (o.word(i) & mask)) return false;
    }
    return true;
  }

 private:
  int width_;
  std::vector<uint32_t> words_;
};

inline void put(CData &port, const Bits &b) { port = CData(b.word(0)); }
inline void put(SData &port, const Bits &b) { port = SData(b.word(0)); }
inline void put(IData &port, const Bits &b) { port = b.word(0); }
inline void put(QData &port, const Bits &b) { port = QData(b.word(0)) | (QData(b.word(1)) << 32); }
template <std::size_t N>
void put(VlWide<N> &port, const Bits &b) {
  for (std::size_t i = 0; i < N; i++) port[i] = b.word(int(i));
}

inline Bits take(CData port, int width) {
  Bits b(width);
  b.set_word(0, port);
  return b;
}
inline Bits take(SData port, int width) {
  Bits b(width);
  b.set_word(0, port);
  return b;
}
inline Bits take(IData port, int width) {
  Bits b(width);
  b.set_word(0, port);
  return b;
}
inline Bits take(QData port, int width) {
  Bits b(width);
  b.set_word(0, uint32_t(port));
  b.set_word(1, uint32_t(port >> 32));
  return b;
}
template <std::size_t N>
Bits take(const VlWide<N> &port, int width) {
  Bits b(width);
  for (std::size_t i = 0; i < N; i++) b.set_word(int(i), port[i]);
  return b;
}

// Build constants that the testbenches share with jmd_pkg
struct Build {
#ifdef JMD_REDUCED
  static constexpr int kCtxW = 2;
  static constexpr int kNtMax = 4;
  static constexpr int kKMax = 8;
#else
  static constexpr int kCtxW = 4;
  static constexpr int kNtMax = 8;
  static constexpr int kKMax = 16;
#endif
  static constexpr int kLevels = 2 * kNtMax;
  static constexpr int kLanes = kKMax / 4;
  static constexpr int kFrame = 4;
  static constexpr int kChildren = kKMax < 8 ? kKMax : 8;
  static constexpr int kZW = 20;
  static constexpr int kRW = 18;
  static constexpr int kR2W = 36;
  static constexpr int kSymW = 4;
  static constexpr int kMetricW = 22;
  static constexpr int64_t kMetricSat = (int64_t(1) << kMetricW) - 1;
  static constexpr int kSurvW = 1 + kMetricW + kLevels * kSymW;
  // vec_tag_t: ctx, bank, epoch, seq, grp_first, grp_last, blk_last, nt, mod, k
  static constexpr int kTagW = kCtxW + 1 + 4 + 4 + 1 + 1 + 1 + 4 + 2 + 2 + 1;
  static constexpr int kTagApri = 0;
  static constexpr int kTagK = 1;
  static constexpr int kTagMod = 3;
  static constexpr int kTagNt = 5;
  static constexpr int kTagBlkLast = 9;
  static constexpr int kTagBank = 20;
  static constexpr int kTagCtx = 21;
};

}  // namespace tb
