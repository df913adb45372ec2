// Cuckoo mover policy

#ifndef DFC_MOVER_H
#define DFC_MOVER_H

#include <array>
#include <cstdint>
#include <vector>

// Search LFSR of the mover: 16-bit Galois, advanced once per draw
class MoverLfsr {
 public:
  static const uint16_t kSeed = 0xACE1;
  static const uint16_t kTaps = 0xB400;
  uint16_t state = kSeed;
  // Returns the low bits of the state, then advances
  int draw(int bits) {
    const int value = state & ((1 << bits) - 1);
    state = static_cast<uint16_t>((state >> 1) ^ ((state & 1u) ? kTaps : 0u));
    return value;
  }
};

struct MoverEntry {
  int64_t id = -1;  // caller's flow number
  int alt = 0;      // bucket in the other table
  uint8_t vis = 0;  // bit e: visible in epoch e
};

struct MoverPlace {
  int table = 0;  // 0 or 1, 2 for the stash
  int bucket = 0;
  int way = 0;
};

struct MoverMove {
  int64_t id;
  MoverPlace from;
  MoverPlace to;
};

struct MoverOutcome {
  bool refused = false;
  MoverPlace place;
  std::vector<MoverMove> moves;  // in execution order, from the free end
  int search_reads = 0;          // bucket reads of the search
  int walks = 0;                 // searches started
  uint32_t info() const {
    return static_cast<uint32_t>(place.table | place.way << 2 | place.bucket << 4);
  }
};

// Ways, stash and LFSR of one stage's exact table, placed as the hardware places them
class MoverTable {
 public:
  static const int kWays = 4;
  static const int kStash = 16;
  static const int kMaxMoves = 8;
  static const int kSearchReads = 64;  // bucket reads of the hardware's breadth-first search

  enum Policy { kWalk, kBreadth };

  // A walk policy takes the number of walks, a breadth-first one its bucket reads
  MoverTable(int buckets, Policy policy, int budget);

  // Insert a key that is not present, with its bucket in each table
  MoverOutcome insert(int64_t id, int bucket0, int bucket1, uint8_t vis);

  // Visibility copy of a commit: epoch's bits into the other epoch
  void view_copy(int epoch);

  // Move stash entries back after a commit's copy
  void move_back();

  int stash_used() const;
  int stored() const { return stored_; }
  const MoverEntry& way(int table, int bucket, int w) const { return table_[table][bucket][w]; }
  MoverEntry& way(int table, int bucket, int w) { return table_[table][bucket][w]; }
  const MoverEntry& stash(int i) const { return stash_[i]; }
  MoverEntry& stash(int i) { return stash_[i]; }

  int buckets;
  Policy policy;
  int budget;
  MoverLfsr lfsr;

 private:
  std::vector<std::array<MoverEntry, kWays>> table_[2];
  std::array<MoverEntry, kStash> stash_;
  std::array<int, kStash> stash_bucket1_{};  // a stash entry's alt holds its table-0 bucket
  int stored_ = 0;

  int lowest_free(int table, int bucket) const;
  bool walk(int start_table, int start_bucket, std::vector<MoverPlace>& path, int& reads);
  bool breadth(const int bucket[2], std::vector<MoverPlace>& path, int& reads);
};

#endif
