// Cuckoo mover fill model

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "crc.h"
#include "mover.h"

namespace {

const int kSeeds[] = {1, 2, 3, 4, 5, 6, 7, 8};
const double kTargetFill = 0.95;

int failures = 0;

void expect(bool ok, const std::string& what) {
  std::printf("  %-60s %s\n", what.c_str(), ok ? "ok" : "FAILED");
  if (!ok) ++failures;
}

struct Key {
  uint8_t byte[40];
};

// Bucket of a key: CRC over key bytes 39 down to 0, low bits
int bucket_of(const Key& key, int table, int buckets) {
  uint8_t wire[40];
  for (int j = 0; j < 40; ++j) wire[j] = key.byte[39 - j];
  const uint32_t crc = table == 0 ? crc32_ieee_fast(wire, 40) : crc32_castagnoli_fast(wire, 40);
  return static_cast<int>(crc & static_cast<uint32_t>(buckets - 1));
}

struct FillFigures {
  int target = 0;
  int reached = 0;  // keys stored before the first refusal
  bool refused = false;
  int stash_at_target = 0;
  int stash_high_at_target = 0;
  int mover_inserts = 0;
  int max_reads = 0;
  int max_moves = 0;
  double reads_per_insert = 0;
  double moves_per_insert = 0;
  double reads_per_mover_insert = 0;
  bool revisit = false;
  bool placement_ok = true;
};

// Check that no bucket of a path appears twice
bool path_revisits(const MoverOutcome& out) {
  std::set<std::pair<int, int>> seen;
  for (const MoverMove& m : out.moves) {
    if (!seen.insert({m.to.table, m.to.bucket}).second) return true;
  }
  if (!out.moves.empty() && !seen.insert({out.place.table, out.place.bucket}).second) return true;
  return false;
}

// Fill one table with random keys until the first refusal or the table is full
FillFigures fill(int buckets, MoverTable::Policy policy, int budget, int seed) {
  FillFigures f;
  const int places = 2 * buckets * MoverTable::kWays;
  f.target = static_cast<int>(places * kTargetFill);
  MoverTable table(buckets, policy, budget);
  std::mt19937_64 rng(static_cast<uint64_t>(seed));
  std::vector<std::array<int, 2>> homes;
  long total_reads = 0;
  long total_moves = 0;
  long mover_reads = 0;
  int stash_high = 0;

  // Draw, store and measure each key
  while (table.stored() < places) {
    Key key;
    for (int j = 0; j < 40; j += 8) {
      const uint64_t word = rng();
      std::memcpy(&key.byte[j], &word, 8);
    }
    const int b0 = bucket_of(key, 0, buckets);
    const int b1 = bucket_of(key, 1, buckets);
    const MoverOutcome out = table.insert(static_cast<int64_t>(homes.size()), b0, b1, 1);
    if (out.refused) {
      f.refused = true;
      break;
    }
    homes.push_back({b0, b1});
    f.revisit = f.revisit || path_revisits(out);
    stash_high = std::max(stash_high, table.stash_used());
    if (table.stored() <= f.target) {
      total_reads += out.search_reads;
      total_moves += static_cast<long>(out.moves.size());
      if (out.walks) {
        ++f.mover_inserts;
        mover_reads += out.search_reads;
      }
      f.max_reads = std::max(f.max_reads, out.search_reads);
      f.max_moves = std::max(f.max_moves, static_cast<int>(out.moves.size()));
    }
    if (table.stored() == f.target) {
      f.stash_at_target = table.stash_used();
      f.stash_high_at_target = stash_high;
    }
  }
  f.reached = table.stored();
  const int counted = std::min(f.reached, f.target);
  f.reads_per_insert = counted ? static_cast<double>(total_reads) / counted : 0;
  f.moves_per_insert = counted ? static_cast<double>(total_moves) / counted : 0;
  f.reads_per_mover_insert = f.mover_inserts ? static_cast<double>(mover_reads) / f.mover_inserts : 0;

  // Every stored key sits once in one of its own buckets, with the other as its alternate
  std::vector<int> seen(homes.size(), 0);
  for (int t = 0; t < 2; ++t)
    for (int b = 0; b < buckets; ++b)
      for (int w = 0; w < MoverTable::kWays; ++w) {
        const MoverEntry& e = table.way(t, b, w);
        if (!e.vis) continue;
        if (e.id < 0 || e.id >= static_cast<int64_t>(homes.size())) {
          f.placement_ok = false;
          continue;
        }
        ++seen[e.id];
        if (homes[e.id][t] != b || homes[e.id][1 - t] != e.alt) f.placement_ok = false;
      }
  for (int i = 0; i < MoverTable::kStash; ++i)
    if (table.stash(i).vis && table.stash(i).id >= 0) ++seen[table.stash(i).id];
  for (int n : seen)
    if (n != 1) f.placement_ok = false;
  return f;
}

// Paths that could come back to a bucket of their own
void check_revisits(MoverTable::Policy policy, int budget, const std::string& name) {
  // Nine keys on one bucket pair: every way leads back, so the ninth goes to the stash
  MoverTable pair(1024, policy, budget);
  for (int i = 0; i < 8; ++i) pair.insert(i, 5, 7, 1);
  const MoverOutcome ninth = pair.insert(8, 5, 7, 1);
  expect(ninth.place.table == 2 && ninth.moves.empty(),
         name + ": key on a closed bucket pair is stashed");

  // Three ways of bucket 21 lead back to bucket 10 and one leads to bucket 11, and every way
  // of bucket 20 leads to bucket 10
  MoverTable open(1024, policy, budget);
  for (int i = 0; i < 8; ++i) open.insert(100 + i, 10, 21, 1);
  for (int w = 0; w < 4; ++w) open.way(1, 21, w).alt = w == 2 ? 11 : 10;
  for (int i = 0; i < 8; ++i) open.insert(300 + i, 30, 20, 1);
  for (int w = 0; w < 4; ++w) open.way(1, 20, w).alt = 10;
  const MoverOutcome out = open.insert(999, 10, 20, 1);
  bool through_way2 = false;
  for (const MoverMove& m : out.moves)
    if (m.from.table == 1 && m.from.bucket == 21)
      through_way2 = m.from.way == 2 && m.to.table == 0 && m.to.bucket == 11;
  expect(out.place.table != 2 && !path_revisits(out) && through_way2 &&
             open.way(0, 11, 0).alt == 21,
         name + ": the one way that leaves the path is taken");
}

// Commit move-back: stash entries in index order, table-0 bucket first
void check_move_back() {
  MoverTable pair(1024, MoverTable::kBreadth, MoverTable::kSearchReads);
  for (int i = 0; i < 11; ++i) pair.insert(i, 5, 7, 1);

  // Free table-0 way 2 and table-1 way 1, as deletes and the commit's copy would
  pair.way(0, 5, 2).vis = 0;
  pair.way(1, 7, 1).vis = 0;
  pair.move_back();
  const MoverEntry& first = pair.way(0, 5, 2);
  const MoverEntry& second = pair.way(1, 7, 1);
  expect(first.vis == 1 && first.id == 8 && first.alt == 7 && second.vis == 1 &&
             second.id == 9 && second.alt == 5,
         "move-back: stash entries 0 and 1 fill table 0, then table 1");
  expect(!pair.stash(0).vis && !pair.stash(1).vis && pair.stash(2).id == 10 &&
             pair.stash_used() == 1,
         "move-back: the third stash entry stays");
}

struct Candidate {
  const char* name;
  MoverTable::Policy policy;
  int budget;
  bool chosen;
};

}  // namespace

int main() {
  // Walks fall short of the target within eight moves, so the hardware runs the breadth-first
  // search with 64 bucket reads, the smallest budget here with a margin on every seed
  const Candidate candidates[] = {
      {"1 walk", MoverTable::kWalk, 1, false},
      {"4 walks", MoverTable::kWalk, 4, false},
      {"16 walks", MoverTable::kWalk, 16, false},
      {"breadth 16 reads", MoverTable::kBreadth, 16, false},
      {"breadth 32 reads", MoverTable::kBreadth, 32, false},
      {"breadth 48 reads", MoverTable::kBreadth, 48, false},
      {"breadth 64 reads", MoverTable::kBreadth, 64, true},
  };
  const struct {
    const char* name;
    int buckets;
  } instances[] = {{"receive", 1024}, {"transmit", 512}};

  check_move_back();
  for (const Candidate& c : candidates) {
    std::printf("%s%s: at most %d moves per path\n", c.name, c.chosen ? " (chosen)" : "",
                MoverTable::kMaxMoves);
    if (c.chosen) check_revisits(c.policy, c.budget, c.name);
    for (const auto& inst : instances) {
      const int places = 2 * inst.buckets * MoverTable::kWays;
      std::printf("  %s: target %d of %d places\n", inst.name,
                  static_cast<int>(places * kTargetFill), places);
      std::printf("    %4s %8s %8s %6s %6s %9s %9s %9s %6s %6s\n", "seed", "reached", "fill",
                  "stash", "high", "reads/ins", "moves/ins", "reads/mov", "maxrd", "maxmv");
      for (int seed : kSeeds) {
        const FillFigures f = fill(inst.buckets, c.policy, c.budget, seed);
        std::printf("    %4d %8d %7.2f%% %6d %6d %9.3f %9.3f %9.2f %6d %6d\n", seed, f.reached,
                    100.0 * f.reached / places, f.stash_at_target, f.stash_high_at_target,
                    f.reads_per_insert, f.moves_per_insert, f.reads_per_mover_insert, f.max_reads,
                    f.max_moves);
        if (!c.chosen) continue;
        const std::string tag = std::string(inst.name) + " seed " + std::to_string(seed);
        expect(f.reached >= f.target, tag + ": target reached with no refusal");
        expect(f.stash_high_at_target <= MoverTable::kStash, tag + ": stash within 16");
        expect(!f.revisit, tag + ": no path visits a bucket twice");
        expect(f.max_moves <= MoverTable::kMaxMoves, tag + ": at most eight moves");
        expect(f.placement_ok, tag + ": every key once, in its own buckets");
      }
    }
  }

  std::printf(failures ? "TEST FAILED\n" : "TEST PASSED\n");
  return failures ? 1 : 0;
}
