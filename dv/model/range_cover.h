// Range to prefix cover

#ifndef DFC_RANGE_COVER_H
#define DFC_RANGE_COVER_H

#include <cstdint>
#include <vector>

struct CoverEntry {
  uint64_t value;
  uint64_t wildcard;  // low bits that are not compared
};

// Cover [low, high] of a field of the given width with value and wildcard pairs
std::vector<CoverEntry> range_cover(uint64_t low, uint64_t high, int width);

#endif
