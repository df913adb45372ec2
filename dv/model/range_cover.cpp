// Range to prefix cover

#include "range_cover.h"

std::vector<CoverEntry> range_cover(uint64_t low, uint64_t high, int width) {
  std::vector<CoverEntry> out;
  const int top_bit = width - 1;
  uint64_t min = low;
  while (min <= high) {
    if (min == high) {
      out.push_back({min, 0});
      min += 1;
      continue;
    }

    // Take the widest aligned block that fits, else one exact value
    for (int i = top_bit; i >= 1; --i) {
      const uint64_t block = uint64_t(1) << i;
      if (min % block == 0 && min + block - 1 <= high) {
        out.push_back({min, block - 1});
        min += block;
        break;
      }
      if (i == 1) {
        out.push_back({min, 0});
        min += 1;
      }
    }
  }
  return out;
}
