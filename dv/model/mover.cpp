// Cuckoo mover policy

#include "mover.h"

#include <cstddef>

MoverTable::MoverTable(int bucket_count, Policy search, int search_budget)
    : buckets(bucket_count), policy(search), budget(search_budget) {
  for (int t = 0; t < 2; ++t) table_[t].assign(buckets, std::array<MoverEntry, kWays>{});
}

int MoverTable::lowest_free(int table, int bucket) const {
  for (int w = 0; w < kWays; ++w)
    if (!table_[table][bucket][w].vis) return w;
  return -1;
}

int MoverTable::stash_used() const {
  int n = 0;
  for (const MoverEntry& e : stash_)
    if (e.vis) ++n;
  return n;
}

void MoverTable::view_copy(int epoch) {
  auto copy = [epoch](MoverEntry& e) {
    const uint8_t bit = (e.vis >> epoch) & 1u;
    e.vis = static_cast<uint8_t>(bit ? 3u : 0u);
  };
  for (int t = 0; t < 2; ++t)
    for (auto& bucket : table_[t])
      for (MoverEntry& e : bucket) copy(e);
  for (MoverEntry& e : stash_) copy(e);
}

// Stash entries in index order, each into the lowest free way of its table-0 bucket, else of
// its table-1 bucket
void MoverTable::move_back() {
  for (int i = 0; i < kStash; ++i) {
    MoverEntry& entry = stash_[i];
    if (!entry.vis) continue;
    const int bucket[2] = {entry.alt, stash_bucket1_[i]};
    for (int t = 0; t < 2; ++t) {
      const int w = lowest_free(t, bucket[t]);
      if (w < 0) continue;
      MoverEntry moved = entry;
      moved.alt = bucket[1 - t];
      table_[t][bucket[t]][w] = moved;
      entry = MoverEntry{};
      break;
    }
  }
}

// One random walk. Each step reads a bucket; a full bucket gives up one way, drawn by the LFSR,
// whose entry leads to its alternate bucket. Ways leading back to a bucket of the path are
// skipped, and the walk fails when every way does or after eight moves.
bool MoverTable::walk(int start_table, int start_bucket, std::vector<MoverPlace>& path,
                      int& reads) {
  path.clear();
  MoverPlace here{start_table, start_bucket, 0};
  for (int step = 0;; ++step) {
    ++reads;
    const int free_way = lowest_free(here.table, here.bucket);
    if (step > 0 && free_way >= 0) {
      here.way = free_way;
      path.push_back(here);
      return true;
    }
    if (step == kMaxMoves) return false;

    // Ways whose alternate bucket is not on the path yet
    bool open[kWays];
    bool any = false;
    for (int w = 0; w < kWays; ++w) {
      const int alt = table_[here.table][here.bucket][w].alt;
      open[w] = true;
      for (const MoverPlace& p : path)
        if (p.table != here.table && p.bucket == alt) open[w] = false;
      any = any || open[w];
    }
    const int first = lfsr.draw(2);
    if (!any) return false;
    int victim = first;
    while (!open[victim]) victim = (victim + 1) % kWays;

    here.way = victim;
    path.push_back(here);
    here = MoverPlace{1 - here.table, table_[here.table][here.bucket][victim].alt, 0};
  }
}

// Breadth-first search from both buckets of the key. Buckets are read in the order they were
// found, ways in order, and a bucket already listed is not listed again, so no path visits a
// bucket twice. The search stops at the first listed bucket with a free way or after the budget.
bool MoverTable::breadth(const int bucket[2], std::vector<MoverPlace>& path, int& reads) {
  struct Node {
    int table;
    int bucket;
    int parent;
    int way;
    int depth;
  };
  std::vector<Node> nodes = {{0, bucket[0], -1, 0, 0}, {1, bucket[1], -1, 0, 0}};
  for (std::size_t head = 0; head < nodes.size() && reads < budget; ++head) {
    const Node node = nodes[head];
    ++reads;
    const int free_way = lowest_free(node.table, node.bucket);
    if (node.depth > 0 && free_way >= 0) {
      path.clear();
      path.push_back(MoverPlace{node.table, node.bucket, free_way});
      for (Node n = node; n.parent >= 0; n = nodes[n.parent])
        path.insert(path.begin(), MoverPlace{nodes[n.parent].table, nodes[n.parent].bucket, n.way});
      return true;
    }
    if (node.depth == kMaxMoves) continue;

    // List the alternate bucket of each way
    for (int w = 0; w < kWays; ++w) {
      const int alt = table_[node.table][node.bucket][w].alt;
      bool listed = false;
      for (const Node& n : nodes) listed = listed || (n.table != node.table && n.bucket == alt);
      if (!listed && static_cast<int>(nodes.size()) < budget)
        nodes.push_back(Node{1 - node.table, alt, static_cast<int>(head), w, node.depth + 1});
    }
  }
  return false;
}

MoverOutcome MoverTable::insert(int64_t id, int bucket0, int bucket1, uint8_t vis) {
  MoverOutcome out;
  const int bucket[2] = {bucket0, bucket1};
  MoverEntry entry;
  entry.id = id;
  entry.vis = vis;

  // Lowest free way of table 0, then table 1
  for (int t = 0; t < 2; ++t) {
    const int w = lowest_free(t, bucket[t]);
    if (w >= 0) {
      entry.alt = bucket[1 - t];
      table_[t][bucket[t]][w] = entry;
      out.place = MoverPlace{t, bucket[t], w};
      ++stored_;
      return out;
    }
  }

  // Displacement search: walks, each after the first from the other table, or one breadth-first
  std::vector<MoverPlace> path;
  int start = -1;
  const int searches = policy == kWalk ? budget : 1;
  for (int n = 0; n < searches; ++n) {
    ++out.walks;
    if (policy == kBreadth) {
      if (!breadth(bucket, path, out.search_reads)) continue;
      start = path[0].table;
    } else {
      start = n == 0 ? lfsr.draw(1) : 1 - start;
      if (!walk(start, bucket[start], path, out.search_reads)) continue;
    }

    // Execute from the free end, each copy written before its old way is reused
    for (std::size_t i = path.size() - 1; i > 0; --i) {
      const MoverPlace& from = path[i - 1];
      const MoverPlace& to = path[i];
      MoverEntry moved = table_[from.table][from.bucket][from.way];
      moved.alt = from.bucket;
      table_[to.table][to.bucket][to.way] = moved;
      out.moves.push_back(MoverMove{moved.id, from, to});
    }
    entry.alt = bucket[1 - start];
    table_[path[0].table][path[0].bucket][path[0].way] = entry;
    out.place = path[0];
    ++stored_;
    return out;
  }

  // Lowest free stash entry
  for (int i = 0; i < kStash; ++i)
    if (!stash_[i].vis) {
      entry.alt = bucket0;
      stash_[i] = entry;
      stash_bucket1_[i] = bucket1;
      out.place = MoverPlace{2, i, 0};
      ++stored_;
      return out;
    }
  out.refused = true;
  return out;
}
