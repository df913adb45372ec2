// Range cover check

#include <cstdio>
#include <cstdlib>

#include "range_cover.h"

namespace {

int failures = 0;

void expect(bool ok, const char* what) {
  std::printf("  %-48s %s\n", what, ok ? "ok" : "MISMATCH");
  if (!ok) ++failures;
}

// Check that a cover hits exactly the values of the range
bool covers_exactly(const std::vector<CoverEntry>& cover, uint64_t low, uint64_t high,
                    uint64_t span_low, uint64_t span_high) {
  for (uint64_t v = span_low; v <= span_high; ++v) {
    int hits = 0;
    for (const CoverEntry& e : cover)
      if ((v & ~e.wildcard) == e.value) ++hits;
    const bool inside = v >= low && v <= high;
    if (hits != (inside ? 1 : 0)) return false;
  }
  return true;
}

}  // namespace

int main() {
  std::printf("range cover: 192.168.0.84 to 192.168.0.96\n");
  const std::vector<CoverEntry> cover = range_cover(0xC0A80054u, 0xC0A80060u, 32);
  for (const CoverEntry& e : cover)
    std::printf("  entry 0x%08llX wildcard %llu\n", static_cast<unsigned long long>(e.value),
                static_cast<unsigned long long>(e.wildcard));
  expect(cover.size() == 3, "three entries");
  expect(cover.size() > 0 && cover[0].value == 0xC0A80054u && cover[0].wildcard == 3,
         "0xC0A80054 with mask 3");
  expect(cover.size() > 1 && cover[1].value == 0xC0A80058u && cover[1].wildcard == 7,
         "0xC0A80058 with mask 7");
  expect(cover.size() > 2 && cover[2].value == 0xC0A80060u && cover[2].wildcard == 0,
         "0xC0A80060 exact");
  expect(covers_exactly(cover, 0xC0A80054u, 0xC0A80060u, 0xC0A80000u, 0xC0A800FFu),
         "covers the range and nothing else");

  std::printf("range cover: random 16-bit ranges\n");
  std::srand(7);
  bool all_exact = true;
  for (int n = 0; n < 200; ++n) {
    uint64_t a = std::rand() & 0xFFFF;
    uint64_t b = std::rand() & 0xFFFF;
    if (a > b) std::swap(a, b);
    if (!covers_exactly(range_cover(a, b, 16), a, b, 0, 0xFFFF)) all_exact = false;
  }
  expect(all_exact, "200 ranges covered exactly");
  expect(covers_exactly(range_cover(0, 0xFFFF, 16), 0, 0xFFFF, 0, 0xFFFF), "full range");

  std::printf(failures ? "TEST FAILED\n" : "TEST PASSED\n");
  return failures ? 1 : 0;
}
