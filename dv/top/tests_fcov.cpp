// Top-level tests of rare coverage bins

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "crc.h"
#include "dfc_defs.h"
#include "dfc_regs.h"
#include "flows.h"
#include "mover.h"
#include "tests_post.h"

int chosen_instance(Bench& bench, int fallback);

namespace {

const int kMissMark = 0xDEF;
const int kWays = MoverTable::kWays;
const int kStash = MoverTable::kStash;

// Flows differ by their source address only, and their frames carry PSH and ACK
using Flow = FlowKey;
const uint8_t kTcpFlags = 0x18;

// Instances a test drives: the one named by +inst=rx or +inst=tx, else both
std::vector<int> instances_of(Bench& bench) {
  if (!*bench.context->commandArgsPlusMatch("inst=")) return {kReceive, kTransmit};
  return {chosen_instance(bench, kReceive)};
}

// Value of +name=value; the simulator returns the whole argument
std::string plus_value(Bench& bench, const char* name) {
  const std::string prefix = std::string("+") + name + "=";
  const std::string arg = bench.context->commandArgsPlusMatch((std::string(name) + "=").c_str());
  return arg.size() > prefix.size() ? arg.substr(prefix.size()) : std::string();
}

// Source addresses of flows on chosen bucket pairs of one stage and group, found by one scan.
// Only the source address changes, and its bytes and key byte 0 are the last five that the
// CRC reads, so the register state over key bytes 39 to 5 is computed once.
class KeySearch {
 public:
  KeySearch(Instance& in, int stage, int group) : in_(in), stage_(stage), group_(group) {}

  void want(int bucket0, int bucket1, int count) {
    wanted_[std::make_pair(bucket0, bucket1)] += count;
  }

  // Pair of the flow at base, for keys that share both buckets
  std::pair<int, int> pair_of(uint32_t src) const {
    Flow f;
    f.src = src;
    const Bits key = in_.driver->flow_key(stage_, group_, flow_bytes(f));
    return std::make_pair(in_.core.bucket(0, key), in_.core.bucket(1, key));
  }

  void run(uint32_t base) {
    Flow first;
    first.src = base;
    const Bits key = in_.driver->flow_key(stage_, group_, flow_bytes(first));
    uint8_t head[35];
    for (int j = 0; j < 35; ++j) head[j] = key.byte(39 - j);
    const uint32_t state0 = crc32_ieee_update(0xFFFFFFFFu, head, 35);
    const uint32_t state1 = crc32_castagnoli_update(0xFFFFFFFFu, head, 35);
    const uint32_t mask = static_cast<uint32_t>(in_.ex_buckets - 1);
    std::vector<bool> first_wanted(static_cast<size_t>(in_.ex_buckets), false);
    size_t missing = 0;
    for (const auto& w : wanted_) {
      first_wanted[static_cast<size_t>(w.first.first)] = true;
      missing += static_cast<size_t>(w.second);
    }
    uint32_t src = base;
    for (uint32_t n = 0; missing > 0 && n < (1u << 28); ++n, ++src) {
      const uint8_t tail[5] = {static_cast<uint8_t>(src), static_cast<uint8_t>(src >> 8),
                               static_cast<uint8_t>(src >> 16), static_cast<uint8_t>(src >> 24),
                               key.byte(0)};
      const int b0 = static_cast<int>((crc32_ieee_update(state0, tail, 5) ^ 0xFFFFFFFFu) & mask);
      if (!first_wanted[static_cast<size_t>(b0)]) continue;
      const int b1 =
          static_cast<int>((crc32_castagnoli_update(state1, tail, 5) ^ 0xFFFFFFFFu) & mask);
      const auto it = wanted_.find(std::make_pair(b0, b1));
      if (it == wanted_.end() || it->second == 0) continue;
      found_[it->first].push_back(src);
      --it->second;
      --missing;
    }
    if (missing)
      in_.bench.error(std::string(in_.name) + ": key search ended " + std::to_string(missing) +
                      " keys short");
    std::printf("%s: stage %d keys for %zu bucket pairs found by scanning %u source addresses\n",
                in_.name, stage_, wanted_.size(), src - base);
  }

  // Next unused flow of a pair, held to the model's own hash
  Flow take(int bucket0, int bucket1) {
    std::vector<uint32_t>& list = found_[std::make_pair(bucket0, bucket1)];
    Flow f;
    if (list.empty()) {
      in_.bench.error(std::string(in_.name) + ": no key left for a bucket pair");
      return f;
    }
    f.src = list.front();
    list.erase(list.begin());
    if (pair_of(f.src) != std::make_pair(bucket0, bucket1))
      in_.bench.error(std::string(in_.name) + ": fast key search disagrees with the model hash");
    return f;
  }

 private:
  Instance& in_;
  int stage_;
  int group_;
  std::map<std::pair<int, int>, int> wanted_;
  std::map<std::pair<int, int>, std::vector<uint32_t>> found_;
};

// Frames of chosen flows in every slot of both ports while commands run. One-beat frames with
// one idle cycle arrive faster than a port's slots, so its header queue never empties and some
// headers are refused, which the bench expects.
class SlotFill {
 public:
  explicit SlotFill(Bench& bench) : bench_(bench) {}

  // Flows for one port of one instance, by the caller's index
  std::vector<size_t> flows[2][2];
  std::vector<uint64_t> issue[2][2];  // acceptance cycles of this window's frames
  std::function<Flow(int which, size_t index)> flow_of;
  std::function<void(int which, int frame_id, size_t index)> on_frame;
  bool spanned[2][2] = {{false, false}, {false, false}};  // every slot of the port, throughout

  // Run the queued commands of the given instances with every slot filled, from 200 cycles
  // before they go out to 200 cycles after the last completes
  void run(const std::vector<int>& which, const char* what) {
    size_t next[2][2] = {{0, 0}, {0, 0}};
    for (int w : which) {
      for (int p = 0; p < 2; ++p) {
        issue[w][p].clear();
        spanned[w][p] = false;
        bench_.inst[w]->mac[p].paced = false;
        bench_.inst[w]->mac[p].idle_gap = 1;
      }
      bench_.inst[w]->check_start_latency = false;
      window_[w].clear();
    }
    auto feed = [&]() {
      for (int w : which)
        for (int p = 0; p < 2; ++p) {
          if (flows[w][p].empty()) continue;
          while (bench_.inst[w]->mac[p].backlog() < 8) {
            const size_t index = flows[w][p][next[w][p]++ % flows[w][p].size()];
            const Frame fr = bench_.make_frame(flow_packet(flow_of(w, index), kTcpFlags));
            on_frame(w, fr.id, index);
            window_[w].insert(fr.id);
            bench_.inst[w]->send(fr, p);
          }
        }
    };
    auto run_fed = [&](uint64_t cycles) {
      for (uint64_t n = 0; n < cycles; ++n) {
        feed();
        bench_.step();
      }
    };
    auto idle = [&]() {
      for (int w : which)
        if (!bench_.inst[w]->ring.idle()) return false;
      return true;
    };

    run_fed(200);
    const uint64_t sent = bench_.cycle;
    for (int w : which) bench_.inst[w]->flush_driver();
    uint64_t n = 0;
    while (!idle() && n++ < 60000) run_fed(1);
    if (!idle()) bench_.error(std::string("timed out waiting for ") + what);
    uint64_t completed[2] = {0, 0};
    for (int w : which) completed[w] = bench_.inst[w]->ring.last_completion_cycle;
    run_fed(200);
    bench_.drain();
    for (int w : which) {
      for (int p = 0; p < 2; ++p) {
        bench_.inst[w]->mac[p].paced = true;
        bench_.inst[w]->mac[p].idle_gap = 0;
      }
      bench_.inst[w]->check_start_latency = true;
    }

    // A port's slots are never more than three cycles apart
    for (int w : which) {
      const char* name = bench_.inst[w]->name;
      for (int p = 0; p < 2; ++p) {
        if (flows[w][p].empty()) continue;
        const std::vector<uint64_t>& cycles = issue[w][p];
        uint64_t gap = 0;
        uint64_t gap_end = 0;
        for (size_t i = 1; i < cycles.size(); ++i)
          if (cycles[i] - cycles[i - 1] > gap) {
            gap = cycles[i] - cycles[i - 1];
            gap_end = cycles[i];
          }
        std::printf("%s: %s, port %d accepted %zu lookups from cycle %llu to %llu around commands "
                    "from %llu to %llu, longest gap %llu cycles up to %llu\n",
                    name, what, p, cycles.size(),
                    static_cast<unsigned long long>(cycles.empty() ? 0 : cycles.front()),
                    static_cast<unsigned long long>(cycles.empty() ? 0 : cycles.back()),
                    static_cast<unsigned long long>(sent),
                    static_cast<unsigned long long>(completed[w]),
                    static_cast<unsigned long long>(gap), static_cast<unsigned long long>(gap_end));
        const bool span = !cycles.empty() && cycles.front() < sent && cycles.back() > completed[w];
        if (!span)
          bench_.error(std::string(name) + ": lookups do not span " + what + " on port " +
                       std::to_string(p));
        if (gap > 3)
          bench_.error(std::string(name) + ": a slot of port " + std::to_string(p) +
                       " went without a lookup during " + what);
        spanned[w][p] = span && gap <= 3;
      }
    }
  }

  // Note the acceptance of a result's header when it belongs to the current window
  void note(int which, const Expected& e) {
    if (window_[which].count(e.frame_id))
      issue[which][e.header.port].push_back(e.header.issue_cycle);
  }

 private:
  Bench& bench_;
  std::set<int> window_[2];
};

// Displacement paths

const int kPathGroup = 2;

// A chain of full buckets that alternate between the tables, each way's entry leading to the
// next level's bucket, with an empty bucket at the far end. The key's other bucket is full of
// entries that lead back to level 0, so the search has one way out.
struct Chain {
  int stage = 0;
  int length = 0;
  std::vector<int> table;   // by level; level length is the free bucket, in table 1
  std::vector<int> bucket;  // by level
  int side_table = 0;
  int side_bucket = 0;
  int key_bucket[2] = {0, 0};
  std::vector<std::vector<size_t>> stored;  // flows of each full level, by way
  std::vector<size_t> side;
  size_t key = 0;  // flow whose insert walks the chain

  void plan(int moves, std::vector<int> free_buckets[2]) {
    length = moves;

    // The level before the free bucket lives in table 0, because its entries go in there
    // first; levels alternate back from it
    for (int d = 0; d <= length; ++d) {
      const int t = (length - d) % 2 == 0 ? 1 : 0;
      table.push_back(t);
      bucket.push_back(free_buckets[t].back());
      free_buckets[t].pop_back();
    }
    side_table = 1 - table[0];
    side_bucket = free_buckets[side_table].back();
    free_buckets[side_table].pop_back();
    key_bucket[table[0]] = bucket[0];
    key_bucket[side_table] = side_bucket;
    stored.assign(static_cast<size_t>(length), {});
  }

  // Both buckets of the entries of a full level: their own and the next level's
  std::pair<int, int> level_pair(int d) const {
    return table[d] == 0 ? std::make_pair(bucket[d], bucket[d + 1])
                         : std::make_pair(bucket[d + 1], bucket[d]);
  }
};

struct PathFlow {
  Flow flow;
  int stage = 0;
  bool stored = false;
  bool live = false;  // stored and committed, so every lookup hits
};

class PathRun {
 public:
  PathRun(Bench& bench, Instance& in) : bench_(bench), in_(in) {
    for (int s = 0; s < in.stages; ++s) keys_.emplace_back(new KeySearch(in, s, kPathGroup));
  }

  Bench& bench_;
  Instance& in_;
  std::vector<Chain> chains;
  std::vector<PathFlow> flows;
  std::map<int, size_t> frame_flow;
  int hits = 0;
  int wrong = 0;

  Action action_of(size_t index) const { return queue_action(1 + static_cast<int>(index % 4000)); }

  // The chains take the stages in turn
  void plan(const std::vector<int>& lengths) {
    std::vector<int> free_buckets[2];
    for (int t = 0; t < 2; ++t) {
      for (int b = 0; b < in_.ex_buckets; ++b) free_buckets[t].push_back(b);
      std::shuffle(free_buckets[t].begin(), free_buckets[t].end(), bench_.rng);
    }
    for (int length : lengths) {
      Chain c;
      c.stage = static_cast<int>(chains.size()) % in_.stages;
      c.plan(length, free_buckets);
      KeySearch& keys = *keys_[static_cast<size_t>(c.stage)];
      for (int d = 0; d < length; ++d) {
        const std::pair<int, int> pair = c.level_pair(d);
        keys.want(pair.first, pair.second, kWays);
      }
      keys.want(c.key_bucket[0], c.key_bucket[1], kWays + 1);
      chains.push_back(c);
      used_[c.stage] = true;
    }
  }

  void find_keys(uint32_t base) {
    for (const auto& u : used_)
      keys_[static_cast<size_t>(u.first)]->run(base + static_cast<uint32_t>(u.first) * 0x02000000u);
  }

  // Queue one insert, holding the model's predicted completion to the planned one
  size_t insert(const char* what, int stage, const Flow& f, uint32_t info) {
    const size_t index = flows.size();
    in_.driver->add_flow(stage, kPathGroup, flow_bytes(f), action_of(index));
    check_planned(what, DEF_ST_OK, info);
    flows.push_back(PathFlow{f, stage, true, false});
    return index;
  }

  void remove(const char* what, size_t index, uint32_t info) {
    in_.driver->delete_flow(flows[index].stage, kPathGroup, flow_bytes(flows[index].flow));
    check_planned(what, DEF_ST_OK, info);
    flows[index].stored = false;
  }

  // Fill each chain from its far end, so each table-1 level goes in behind its full table-0
  // bucket, then the side bucket
  void build() {
    for (Chain& c : chains) {
      KeySearch& keys = *keys_[static_cast<size_t>(c.stage)];
      for (int d = c.length - 1; d >= 0; --d) {
        const std::pair<int, int> pair = c.level_pair(d);
        for (int w = 0; w < kWays; ++w)
          c.stored[d].push_back(insert("a chain insert", c.stage,
                                       keys.take(pair.first, pair.second),
                                       place_info(c.table[d], w, c.bucket[d])));
      }
      for (int w = 0; w < kWays; ++w)
        c.side.push_back(insert("a side bucket insert", c.stage,
                                keys.take(c.key_bucket[0], c.key_bucket[1]),
                                place_info(c.side_table, w, c.side_bucket)));
    }
  }

  // Insert the key that walks a chain; the model must plan the same moves from the free end
  void walk(Chain& c) {
    const Flow key = keys_[static_cast<size_t>(c.stage)]->take(c.key_bucket[0], c.key_bucket[1]);
    c.key = insert("the insert that walks the chain", c.stage, key,
                   place_info(c.table[0], 0, c.bucket[0]));
    const MoverOutcome& out = in_.core.last_insert();
    bool planned = out.moves.size() == static_cast<size_t>(c.length);
    for (size_t i = 0; planned && i < out.moves.size(); ++i) {
      const int from = c.length - 1 - static_cast<int>(i);
      const MoverMove& m = out.moves[i];
      const Bits& moved = in_.core.exact_key(c.stage, m.id);
      const Flow& f = flows[c.stored[from][0]].flow;
      planned = moved == in_.driver->flow_key(c.stage, kPathGroup, flow_bytes(f)) &&
                m.from.table == c.table[from] && m.from.bucket == c.bucket[from] &&
                m.from.way == 0 && m.to.table == c.table[from + 1] &&
                m.to.bucket == c.bucket[from + 1] && m.to.way == 0;
    }
    std::printf("%s: the model moves %zu flows for a chain of %d in stage %d, %s the plan\n",
                in_.name, out.moves.size(), c.length, c.stage, planned ? "as in" : "not as in");
    if (!planned) bench_.error(std::string(in_.name) + ": the model's path differs from the plan");
  }

  // Flows on the path, by level
  std::vector<size_t> path(const Chain& c) const {
    std::vector<size_t> out;
    for (int d = 0; d < c.length; ++d) out.push_back(c.stored[d][0]);
    return out;
  }

  void commit_done() {
    for (PathFlow& f : flows) f.live = f.stored;
  }

  // A live flow hits with its own queue, any other flow takes the marking default
  void check(const Expected& e, const Result& got) {
    const auto it = frame_flow.find(e.frame_id);
    if (it == frame_flow.end()) return;
    const bool hit = got.fate == DFC_RFATE_QUEUE && got.queue == action_of(it->second).queue &&
                     !got.mark_v;
    const bool miss = got.mark_v && got.mark == static_cast<uint32_t>(kMissMark);
    if (flows[it->second].live ? hit : miss) {
      ++hits;
    } else {
      ++wrong;
      if (wrong <= 4)
        std::printf("%s: flow %zu (%s) got %s\n", in_.name, it->second,
                    flows[it->second].live ? "live" : "not live", got.str().c_str());
    }
  }

 private:
  std::vector<std::unique_ptr<KeySearch>> keys_;  // by stage
  std::map<int, bool> used_;                      // stages that hold a chain

  void check_planned(const char* what, int status, uint32_t info) {
    const Completion& want = in_.driver->out.back().expected;
    if (want.status == status && want.info == info) return;
    char planned[48];
    std::snprintf(planned, sizeof planned, "status %d info 0x%x", status, info);
    bench_.error(std::string(in_.name) + ": the model predicts " + want.str() + " for " + what +
                 ", planned " + planned);
  }
};

class PathTest {
 public:
  explicit PathTest(Bench& bench) : bench_(bench), fill_(bench) {}
  void run();

 private:
  Bench& bench_;
  SlotFill fill_;
  std::vector<int> which_;
  std::unique_ptr<PathRun> runs_[2];

  void wait_rings(const char* what);
  void commit_and_wait(const char* what);
  void look_up_all(const char* what);
};

void PathTest::wait_rings(const char* what) {
  for (int w : which_) bench_.inst[w]->flush_driver();
  bench_.wait_until(
      [&] {
        for (int w : which_)
          if (!bench_.inst[w]->ring.idle()) return false;
        return true;
      },
      100000, what);
}

void PathTest::commit_and_wait(const char* what) {
  for (int w : which_) bench_.inst[w]->driver->commit(0);
  wait_rings(what);
  for (int w : which_) runs_[w]->commit_done();
}

// Every flow once on each port, after the pipeline has drained
void PathTest::look_up_all(const char* what) {
  for (int w : which_) {
    PathRun& r = *runs_[w];
    r.hits = r.wrong = 0;
    for (size_t i = 0; i < r.flows.size(); ++i)
      for (int p = 0; p < 2; ++p) {
        const Frame fr = bench_.make_frame(flow_packet(r.flows[i].flow, kTcpFlags));
        r.frame_flow[fr.id] = i;
        bench_.inst[w]->send(fr, p);
      }
  }
  bench_.drain();
  for (int w : which_) {
    PathRun& r = *runs_[w];
    std::printf("%s: %s, %d lookups as expected, %d not\n", r.in_.name, what, r.hits, r.wrong);
    if (r.wrong || r.hits != static_cast<int>(2 * r.flows.size()))
      bench_.error(std::string(r.in_.name) + ": lookups " + what);
  }
}

void PathTest::run() {
  bench_.power_up();
  which_ = instances_of(bench_);
  std::vector<int> lengths = {5, 6, 7};
  const std::string moves = plus_value(bench_, "moves");
  if (!moves.empty()) {
    const int n = std::atoi(moves.c_str());
    if (n < 1 || n > MoverTable::kMaxMoves) {
      bench_.error("+moves= must be 1 to 8");
      return;
    }
    lengths = {n};
  }
  bench_.watchdog = bench_.cycle + 150000 * lengths.size();

  // Define the group in every stage, each default jumping to the next and the last marking
  for (int w : which_) {
    Instance& in = *bench_.inst[w];
    for (int p = 0; p < 2; ++p) bench_.set_port_config(w, p, kPathGroup, 40 + p);
    for (int s = 0; s < in.stages; ++s) {
      const bool last = s + 1 == in.stages;
      in.driver->define_group(s, kPathGroup, {}, five_tuple(), true);
      in.driver->set_default(s, kPathGroup,
                             last ? mark_action(kMissMark) : jump_action(s + 1, kPathGroup));
    }
    in.driver->flush();
    runs_[w].reset(new PathRun(bench_, in));
    in.on_result = [this, w](const Expected& e, const Result& got) {
      runs_[w]->check(e, got);
      fill_.note(w, e);
    };
  }
  commit_and_wait("the group");

  // Plan chains on distinct buckets and find their keys
  for (int w : which_) {
    runs_[w]->plan(lengths);
    runs_[w]->find_keys(0x0A400000u + static_cast<uint32_t>(w) * 0x10000000u);
  }
  std::printf("filling chains of");
  for (int n : lengths) std::printf(" %d", n);
  std::printf(" moves\n");
  for (int w : which_) runs_[w]->build();
  commit_and_wait("the chain inserts and their commit");
  look_up_all("after the chains are filled");

  // Walk each chain under lookups in every slot. Port 0 carries one moved flow alone, and port
  // 1 the others and the new key in turn.
  fill_.flow_of = [this](int w, size_t index) { return runs_[w]->flows[index].flow; };
  fill_.on_frame = [this](int w, int frame_id, size_t index) {
    runs_[w]->frame_flow[frame_id] = index;
  };
  for (size_t i = 0; i < lengths.size(); ++i) {
    char what[64];
    std::snprintf(what, sizeof what, "the insert with %d moves", lengths[i]);
    std::printf("%s, the moved flows looked up in every slot\n", what);
    for (int w : which_) {
      PathRun& r = *runs_[w];
      Chain& c = r.chains[i];
      r.walk(c);
      const std::vector<size_t> path = r.path(c);
      const size_t alone = static_cast<size_t>(bench_.rng() % path.size());
      fill_.flows[w][0].assign(1, path[alone]);
      fill_.flows[w][1].clear();
      for (size_t d = 0; d < path.size(); ++d)
        if (d != alone) fill_.flows[w][1].push_back(path[d]);
      fill_.flows[w][1].push_back(c.key);
      std::printf("%s: level %zu of %d alone on port 0\n", r.in_.name, alone, c.length);
    }
    for (int w : which_) runs_[w]->hits = runs_[w]->wrong = 0;
    fill_.run(which_, what);
    for (int w : which_) {
      PathRun& r = *runs_[w];
      std::printf("%s: %s, %d lookups as expected, %d not\n", r.in_.name, what, r.hits, r.wrong);
      if (r.wrong) bench_.error(std::string(r.in_.name) + ": lookups during " + what);
      if (!r.wrong && fill_.spanned[w][0]) bench_.fcov.hit("corner.moving_flow_hit_every_slot");
    }
    commit_and_wait("the commit after the walk");
    char after[80];
    std::snprintf(after, sizeof after, "after %d moves and a commit", lengths[i]);
    look_up_all(after);
  }

  // Delete each moved flow, which reports the place its move gave it
  std::printf("delete each moved flow from its new place\n");
  for (int w : which_) {
    PathRun& r = *runs_[w];
    for (const Chain& c : r.chains) {
      const std::vector<size_t> path = r.path(c);
      for (int d = 0; d < c.length; ++d)
        r.remove("the delete of a moved flow", path[static_cast<size_t>(d)],
                 place_info(c.table[d + 1], 0, c.bucket[d + 1]));
    }
  }
  commit_and_wait("the deletes and their commit");
  look_up_all("after the moved flows are deleted");

  for (int w : which_) {
    bench_.inst[w]->on_result = nullptr;
    bench_.check_stats(w);
  }
}

// Stash entries held in every stage at once

const int kStashGroup = 4;
const int kStashKeys = 2 * kWays + kStash + 2;

// Places of keys that share both buckets in one stage, kept by the specification's rules: the
// lowest free way of table 0, then of table 1, then the lowest free stash entry (no search can
// help, because every entry leads back to the same two buckets). A delete frees its place only
// at the next commit, which then moves stash entries back in index order.
class SharedBuckets {
 public:
  SharedBuckets() {
    for (int t = 0; t < 2; ++t) std::fill(way_[t], way_[t] + kWays, -1);
    std::fill(stash_, stash_ + kStash, -1);
  }

  // Returns the completion's place (table, way, entry), or table -1 for STASH_FULL
  MoverPlace insert(int key) {
    MoverPlace place;
    for (int t = 0; t < 2; ++t)
      for (int w = 0; w < kWays; ++w)
        if (way_[t][w] < 0) {
          way_[t][w] = key;
          place.table = t;
          place.way = w;
          return place;
        }
    for (int i = 0; i < kStash; ++i)
      if (stash_[i] < 0) {
        stash_[i] = key;
        place.table = 2;
        place.bucket = i;
        return place;
      }
    place.table = -1;
    return place;
  }

  MoverPlace remove(int key) {
    MoverPlace place = where(key);
    deleted_.insert(key);
    return place;
  }

  void commit() {
    for (int t = 0; t < 2; ++t)
      for (int w = 0; w < kWays; ++w)
        if (deleted_.count(way_[t][w])) way_[t][w] = -1;
    for (int i = 0; i < kStash; ++i)
      if (deleted_.count(stash_[i])) stash_[i] = -1;
    deleted_.clear();
    for (int i = 0; i < kStash; ++i) {
      if (stash_[i] < 0) continue;
      for (int t = 0; t < 2 && stash_[i] >= 0; ++t)
        for (int w = 0; w < kWays; ++w)
          if (way_[t][w] < 0) {
            way_[t][w] = stash_[i];
            stash_[i] = -1;
            break;
          }
    }
  }

  MoverPlace where(int key) const {
    MoverPlace place;
    place.table = -1;
    for (int t = 0; t < 2; ++t)
      for (int w = 0; w < kWays; ++w)
        if (way_[t][w] == key) {
          place.table = t;
          place.way = w;
        }
    for (int i = 0; i < kStash; ++i)
      if (stash_[i] == key) {
        place.table = 2;
        place.bucket = i;
      }
    return place;
  }

  // Entries visible in either epoch, deleted ones included until the commit
  int stash_used() const {
    return static_cast<int>(std::count_if(stash_, stash_ + kStash, [](int k) { return k >= 0; }));
  }

  bool stored(int key) const { return where(key).table >= 0 && !deleted_.count(key); }
  std::vector<int> stash_keys() const {
    std::vector<int> keys;
    for (int k : stash_)
      if (k >= 0 && !deleted_.count(k)) keys.push_back(k);
    return keys;
  }

 private:
  int way_[2][kWays];
  int stash_[kStash];
  std::set<int> deleted_;
};

class StashTest {
 public:
  explicit StashTest(Bench& bench) : bench_(bench) {}
  void run();

 private:
  struct StageKeys {
    Flow flow[kStashKeys];
    int bucket[2] = {0, 0};
    SharedBuckets plan;
    bool live[kStashKeys] = {};
  };

  Bench& bench_;
  std::vector<int> which_;
  std::vector<StageKeys> stages_[2];
  std::map<int, std::pair<int, int>> frame_key_[2];  // frame id to stage and key
  int hits_[2] = {0, 0};
  int wrong_[2] = {0, 0};
  bool feeding_ = false;
  uint32_t refused_[2] = {0, 0};

  int queue_of(int stage, int key) const { return 100 * (stage + 1) + key; }
  int group_of(int stage) const { return kStashGroup + stage; }
  void insert(int w, int stage, int key);
  void remove(int w, int stage, int key);
  void check_planned(int w, const char* what, int status, const MoverPlace& place, int bucket[2]);
  void step_fed();
  void wait_rings(const char* what);
  void commit_and_wait(const char* what);
  void look_up_all(const char* what);
  void check_stash(const char* when);
};

// The model's completion is held to the planned one before the block's is checked against it
void StashTest::check_planned(int w, const char* what, int status, const MoverPlace& place,
                              int bucket[2]) {
  Instance& in = *bench_.inst[w];
  const Completion& want = in.driver->out.back().expected;
  uint32_t info = 0;
  if (status == DEF_ST_OK)
    info = place.table == 2 ? place_info(2, 0, place.bucket)
                            : place_info(place.table, place.way, bucket[place.table]);
  if (want.status == status && (status != DEF_ST_OK || want.info == info)) return;
  char planned[48];
  std::snprintf(planned, sizeof planned, "status %d info 0x%x", status, info);
  bench_.error(std::string(in.name) + ": the model predicts " + want.str() + " for " + what +
               ", planned " + planned);
}

void StashTest::insert(int w, int stage, int key) {
  StageKeys& k = stages_[w][static_cast<size_t>(stage)];
  bench_.inst[w]->driver->add_flow(stage, group_of(stage), flow_bytes(k.flow[key]),
                                   queue_action(queue_of(stage, key)));
  const MoverPlace place = k.plan.insert(key);
  if (place.table < 0) ++refused_[w];
  check_planned(w, "an insert", place.table < 0 ? DEF_ST_STASH_FULL : DEF_ST_OK, place, k.bucket);
}

void StashTest::remove(int w, int stage, int key) {
  StageKeys& k = stages_[w][static_cast<size_t>(stage)];
  bench_.inst[w]->driver->delete_flow(stage, group_of(stage), flow_bytes(k.flow[key]));
  const MoverPlace place = k.plan.remove(key);
  check_planned(w, "a delete", DEF_ST_OK, place, k.bucket);
}

// Frames of random keys of every stage on both ports, checked by the bench against the model
void StashTest::step_fed() {
  if (feeding_)
    for (int w : which_)
      for (int p = 0; p < 2; ++p) {
        Instance& in = *bench_.inst[w];
        if (in.mac[p].backlog() >= 2) continue;
        const size_t stage = static_cast<size_t>(bench_.rng() % stages_[w].size());
        const int key = static_cast<int>(bench_.rng() % kStashKeys);
        PacketSpec s = flow_packet(stages_[w][stage].flow[key], kTcpFlags);
        s.length = 64 + static_cast<int>(bench_.rng() % 64);
        in.send(bench_.make_frame(s), p);
      }
  bench_.step();
}

void StashTest::wait_rings(const char* what) {
  for (int w : which_) bench_.inst[w]->flush_driver();
  for (uint64_t n = 0;; ++n) {
    bool idle = true;
    for (int w : which_) idle = idle && bench_.inst[w]->ring.idle();
    if (idle) return;
    if (n >= 100000) {
      bench_.error(std::string("timed out waiting for ") + what);
      return;
    }
    step_fed();
  }
}

void StashTest::commit_and_wait(const char* what) {
  for (int w : which_) {
    bench_.inst[w]->driver->commit(0);
    for (StageKeys& k : stages_[w]) {
      k.plan.commit();
      for (int i = 0; i < kStashKeys; ++i) k.live[i] = k.plan.stored(i);
    }
  }
  wait_rings(what);
}

// Every key of every stage once on each port, after the pipeline has drained. A stored key
// hits in its own stage with its own queue, and any other key runs through the defaults.
void StashTest::look_up_all(const char* what) {
  feeding_ = false;
  bench_.drain();
  for (int w : which_) {
    hits_[w] = wrong_[w] = 0;
    frame_key_[w].clear();
    for (size_t s = 0; s < stages_[w].size(); ++s)
      for (int i = 0; i < kStashKeys; ++i)
        for (int p = 0; p < 2; ++p) {
          const Frame fr = bench_.make_frame(flow_packet(stages_[w][s].flow[i], kTcpFlags));
          frame_key_[w][fr.id] = std::make_pair(static_cast<int>(s), i);
          bench_.inst[w]->send(fr, p);
        }
  }
  bench_.drain();
  for (int w : which_) {
    const char* name = bench_.inst[w]->name;
    const int want = static_cast<int>(2 * stages_[w].size() * kStashKeys);
    std::printf("%s: %s, %d lookups as expected, %d not\n", name, what, hits_[w], wrong_[w]);
    if (wrong_[w] || hits_[w] != want) bench_.error(std::string(name) + ": lookups " + what);
    frame_key_[w].clear();
  }
  feeding_ = true;
}

// STASH_STAGE holds each stage's entries and STASH_USED their sum, read against the plan and
// the model
void StashTest::check_stash(const char* when) {
  for (int w : which_) {
    Instance& in = *bench_.inst[w];
    int planned = 0;
    uint32_t by_stage = 0;
    std::printf("%s: %s, stash entries by stage", in.name, when);
    for (size_t s = 0; s < stages_[w].size(); ++s) {
      const int used = stages_[w][s].plan.stash_used();
      std::printf(" %d", used);
      if (in.core.stash_used(static_cast<int>(s)) != used)
        bench_.error(std::string(in.name) + ": the model holds " +
                     std::to_string(in.core.stash_used(static_cast<int>(s))) +
                     " stash entries in stage " + std::to_string(s) + ", planned " +
                     std::to_string(used));
      planned += used;
      by_stage |= static_cast<uint32_t>(used) << (8 * s);
    }
    std::printf(", %d in all\n", planned);
    if (in.core.stash_used() != planned)
      bench_.error(std::string(in.name) + ": the model holds " +
                   std::to_string(in.core.stash_used()) + " stash entries, planned " +
                   std::to_string(planned));
    bench_.check_reg(w, DFC_REG_STASH_STAGE, by_stage, "STASH_STAGE");
    bench_.check_reg(w, DFC_REG_STASH_USED, static_cast<uint32_t>(planned), "STASH_USED");
    bench_.check_reg(w, DFC_REG_EX_REFUSED, refused_[w], "EX_REFUSED");
  }
}

void StashTest::run() {
  bench_.power_up();
  bench_.watchdog = bench_.cycle + 400000;
  which_ = instances_of(bench_);

  // Define a group in every stage with an exact five-tuple. Each default jumps to the next
  // stage's group, and the last one marks.
  for (int w : which_) {
    Instance& in = *bench_.inst[w];
    Driver& d = *in.driver;
    for (int p = 0; p < 2; ++p) bench_.set_port_config(w, p, group_of(0), 60 + p);
    for (int s = 0; s < in.stages; ++s) {
      d.define_group(s, group_of(s), {}, five_tuple(), true);
      const bool last = s + 1 == in.stages;
      d.set_default(s, group_of(s),
                    last ? mark_action(kMissMark) : jump_action(s + 1, group_of(s + 1)));
    }
    d.flush();
    in.on_result = [this, w](const Expected& e, const Result& got) {
      const auto it = frame_key_[w].find(e.frame_id);
      if (it == frame_key_[w].end()) return;
      const StageKeys& k = stages_[w][static_cast<size_t>(it->second.first)];
      const bool live = k.live[it->second.second];
      const bool hit = got.fate == DFC_RFATE_QUEUE && !got.mark_v &&
                       got.queue == queue_of(it->second.first, it->second.second);
      const bool miss = got.mark_v && got.mark == static_cast<uint32_t>(kMissMark);
      if (live ? hit : miss) {
        ++hits_[w];
      } else if (++wrong_[w] <= 4) {
        std::printf("%s: stage %d key %d (%s) got %s\n", bench_.inst[w]->name, it->second.first,
                    it->second.second, live ? "stored" : "not stored", got.str().c_str());
      }
    };

    // Find keys that share both buckets, on other buckets in every stage
    stages_[w].resize(static_cast<size_t>(in.stages));
    for (int s = 0; s < in.stages; ++s) {
      StageKeys& k = stages_[w][static_cast<size_t>(s)];
      KeySearch search(in, s, group_of(s));
      const uint32_t base = 0x0A000000u + static_cast<uint32_t>(w) * 0x20000000u +
                            static_cast<uint32_t>(s) * 0x04000000u;
      const std::pair<int, int> pair = search.pair_of(base);
      k.bucket[0] = pair.first;
      k.bucket[1] = pair.second;
      search.want(pair.first, pair.second, kStashKeys);
      search.run(base);
      for (int i = 0; i < kStashKeys; ++i) k.flow[i] = search.take(pair.first, pair.second);
      std::printf("%s: stage %d keys share table-0 bucket %d and table-1 bucket %d\n", in.name, s,
                  pair.first, pair.second);
    }
  }
  commit_and_wait("the groups");
  feeding_ = true;
  check_stash("after the groups");

  // Fill the ways of every stage, then the stashes an entry at a time, the stages interleaved,
  // so the registers are read at every stash fill
  std::printf("fill every stage's ways and stash, the stages interleaved\n");
  const int stored = 2 * kWays + kStash;
  for (int i = 0; i < stored; ++i) {
    for (int w : which_)
      for (size_t s = 0; s < stages_[w].size(); ++s) insert(w, static_cast<int>(s), i);
    if (i >= 2 * kWays - 1) {
      wait_rings("a round of inserts");
      check_stash("after a round of inserts");
    }
  }
  commit_and_wait("the inserts and their commit");
  look_up_all("with every stash full");

  // Refuse one more insert in every stage with every stash full
  std::printf("an insert refused in every stage\n");
  for (int w : which_)
    for (size_t s = 0; s < stages_[w].size(); ++s) insert(w, static_cast<int>(s), stored);
  wait_rings("the refused inserts");
  check_stash("after the refusals");

  // Delete a stash entry, a table-0 way, a stash entry and a table-1 way, or nothing, by stage.
  // Retries before the commit are refused again, because a delete frees its place only at the
  // commit.
  std::printf("delete by stage, and retry before the commit\n");
  for (int w : which_)
    for (size_t s = 0; s < stages_[w].size(); ++s) {
      const int pattern = w == kReceive ? static_cast<int>(s) : 2;
      if (pattern == 0) remove(w, static_cast<int>(s), 2 * kWays + 3);
      if (pattern == 1) remove(w, static_cast<int>(s), 1);
      if (pattern == 2) {
        remove(w, static_cast<int>(s), 2 * kWays + 5);
        remove(w, static_cast<int>(s), kWays + 2);
      }
      insert(w, static_cast<int>(s), stored);
    }
  wait_rings("the deletes and the retries");
  check_stash("after the deletes, before the commit");
  commit_and_wait("the commit after the deletes");
  check_stash("after the commit that frees the deleted places");
  look_up_all("after the deletes and their commit");

  // Retry after the commit, into the freed stash entries, while the last stage still refuses
  std::printf("retry after the commit\n");
  for (int w : which_)
    for (size_t s = 0; s < stages_[w].size(); ++s) {
      insert(w, static_cast<int>(s), stored);
      insert(w, static_cast<int>(s), stored + 1);
    }
  commit_and_wait("the retries and their commit");
  check_stash("after the retries and their commit");
  look_up_all("after the retries");

  // Empty the stash of the first stage and commit
  std::printf("delete every stash entry of stage 0\n");
  for (int w : which_)
    for (int key : stages_[w][0].plan.stash_keys()) remove(w, 0, key);
  wait_rings("the stash deletes");
  check_stash("after the stash deletes, before the commit");
  commit_and_wait("the commit after the stash deletes");
  check_stash("after the commit that empties stage 0's stash");
  look_up_all("with stage 0's stash empty");

  feeding_ = false;
  bench_.drain();
  for (int w : which_) {
    bench_.inst[w]->on_result = nullptr;
    bench_.check_stats(w);
  }
}

// TCP inside IPv6 VXLAN over IPv6, beside frames that differ in one point

const int kProtoGroup = 0;
const int kRssContext = 7;
const uint32_t kVni = 0x5A17C3;
const uint16_t kTcpSport = 1234;
const uint16_t kTcpDport = 443;
const uint16_t kUdpSport = 5353;
const uint16_t kUdpDport = 53;

// Each kind of frame, with the outcome the specification gives it
struct ProtoKind {
  const char* name;
  int outer_version;
  int vlans;
  int l4;
  int addresses;  // 0 A to B, 1 A to C, 2 random in the prefix, 3 random outside it
  bool parse_error;
  int fate;
  int queue;     // fate queue
  uint32_t mark; // 0 for none
};

// Outer Ethernet, IPv6, UDP, VXLAN, inner Ethernet and IPv6 take 124 bytes, so the inner TCP
// ports and flags (14 bytes) end past the 128-byte window and the TCP header is a parse error.
// UDP ports (4 bytes) end exactly at the window, and one outer VLAN tag pushes them past it.
const ProtoKind kProtoKinds[] = {
    {"v6 vxlan v6 tcp, exact on the addresses", 6, 0, DEF_L4_TCP, 0, true, DFC_RFATE_QUEUE, 300, 0},
    {"v6 vxlan v6 tcp, rule on the tunnel", 6, 0, DEF_L4_TCP, 2, true, DFC_RFATE_RSS, 0, 0x502},
    {"v6 vxlan v6 tcp, source outside the prefix", 6, 0, DEF_L4_TCP, 3, true, DFC_RFATE_PASS, 0,
     kMissMark},
    {"v6 vlan vxlan v6 tcp", 6, 1, DEF_L4_TCP, 0, true, DFC_RFATE_QUEUE, 300, 0},
    {"v4 vxlan v6 tcp, exact on the tuple", 4, 0, DEF_L4_TCP, 0, false, DFC_RFATE_QUEUE, 301, 0},
    {"v6 vxlan v6 udp, exact on the tuple", 6, 0, DEF_L4_UDP, 1, false, DFC_RFATE_QUEUE, 302, 0},
    {"v6 vxlan v6 udp, rule on the port", 6, 0, DEF_L4_UDP, 2, false, DFC_RFATE_RSS, 0, 0x501},
    {"v6 vlan vxlan v6 udp", 6, 1, DEF_L4_UDP, 1, true, DFC_RFATE_RSS, 0, 0x502},
    {"v6 vxlan v6 icmp6", 6, 0, DEF_L4_ICMP6, 2, false, DFC_RFATE_RSS, 0, 0x502},
};
const int kProtoKindCount = static_cast<int>(sizeof kProtoKinds / sizeof kProtoKinds[0]);

// Inner addresses and both L4 ports, with the L4 type
std::vector<ExField> inner_tuple() {
  return {{DEF_HV_INNER + DEF_L_SRC, 16, 0xFF},
          {DEF_HV_INNER + DEF_L_DST, 16, 0xFF},
          {DEF_HV_INNER + DEF_L_SPORT, 2, 0xFF},
          {DEF_HV_INNER + DEF_L_DPORT, 2, 0xFF},
          {DEF_HV_INNER + DEF_L_L4TYPE, 1, 0xFF}};
}

class ProtoTest {
 public:
  explicit ProtoTest(Bench& bench) : bench_(bench) {}
  void run();

 private:
  Bench& bench_;
  std::vector<int> which_;
  uint8_t address_[3][16] = {};  // A, B and C, all in 2001:db8::/32
  std::map<int, int> frame_kind_[2];
  int seen_[2][kProtoKindCount] = {};
  int wrong_[2] = {0, 0};

  std::vector<uint8_t> tuple_of(int a, int b, uint16_t sport, uint16_t dport, int l4) const;
  PacketSpec frame_of(const ProtoKind& k);
  void check(int w, const Expected& e, const Result& got);
};

std::vector<uint8_t> ProtoTest::tuple_of(int a, int b, uint16_t sport, uint16_t dport,
                                         int l4) const {
  std::vector<uint8_t> t(address_[a], address_[a] + 16);
  t.insert(t.end(), address_[b], address_[b] + 16);
  t.push_back(static_cast<uint8_t>(sport >> 8));
  t.push_back(static_cast<uint8_t>(sport));
  t.push_back(static_cast<uint8_t>(dport >> 8));
  t.push_back(static_cast<uint8_t>(dport));
  t.push_back(static_cast<uint8_t>(l4));
  return t;
}

PacketSpec ProtoTest::frame_of(const ProtoKind& k) {
  PacketSpec s;
  s.l2.vlans = k.vlans;
  s.l2.tci[0] = 0x0123;
  s.ip.version = k.outer_version;
  if (k.outer_version == 6) {
    s.ip.src[0] = 0xFD;
    s.ip.src[15] = 1;
    s.ip.dst[0] = 0xFD;
    s.ip.dst[15] = 2;
  } else {
    s.ip.src[12] = 10;
    s.ip.src[15] = 1;
    s.ip.dst[12] = 10;
    s.ip.dst[15] = 2;
  }
  s.l4.type = DEF_L4_UDP;
  s.l4.sport = static_cast<uint16_t>(49152 + bench_.rng() % 16384);
  s.tunnel.type = DEF_TUN_VXLAN;
  s.tunnel.id = kVni;
  s.tunnel.inner = INNER_ETH;
  s.inner_ip.version = 6;
  const int dst = k.addresses == 1 ? 2 : 1;
  std::copy(address_[0], address_[0] + 16, s.inner_ip.src);
  std::copy(address_[dst], address_[dst] + 16, s.inner_ip.dst);
  if (k.addresses >= 2) {
    for (int i = 4; i < 16; ++i) s.inner_ip.src[i] = static_cast<uint8_t>(bench_.rng());
    for (int i = 0; i < 16; ++i) s.inner_ip.dst[i] = static_cast<uint8_t>(bench_.rng());
    if (k.addresses == 3) s.inner_ip.src[1] ^= 0x40;
  }
  s.inner_l4.type = k.l4;
  if (k.l4 == DEF_L4_TCP) {
    s.inner_l4.sport = kTcpSport;
    s.inner_l4.dport = kTcpDport;
    s.inner_l4.tcp_flags = 0x02;
  } else if (k.l4 == DEF_L4_UDP) {
    s.inner_l4.sport = k.addresses == 2 ? static_cast<uint16_t>(bench_.rng()) : kUdpSport;
    s.inner_l4.dport = kUdpDport;
  } else {
    s.inner_l4.icmp_type = 128;
  }
  s.length = bench_.rng() % 2 ? 64 : 160 + static_cast<int>(bench_.rng() % 300);
  return s;
}

// Flags, fate, queue and mark as the kind says; the bench holds the whole record to the model
void ProtoTest::check(int w, const Expected& e, const Result& got) {
  const auto it = frame_kind_[w].find(e.frame_id);
  if (it == frame_kind_[w].end()) return;
  const ProtoKind& k = kProtoKinds[it->second];
  const bool parse_error = got.flags >> DEF_RF_PARSE_ERR & 1;
  const bool tunnel = got.flags >> DEF_RF_TUNNEL & 1;
  bool right = parse_error == k.parse_error && tunnel && got.fate == k.fate;
  if (k.fate == DFC_RFATE_QUEUE) right = right && got.queue == k.queue;
  right = right && (k.mark ? got.mark_v && got.mark == k.mark : !got.mark_v);
  if (right) {
    ++seen_[w][it->second];
  } else if (++wrong_[w] <= 8) {
    std::printf("%s: %s got %s\n", bench_.inst[w]->name, k.name, got.str().c_str());
  }
}

void ProtoTest::run() {
  bench_.power_up();
  bench_.watchdog = bench_.cycle + 100000;
  which_ = instances_of(bench_);
  for (int a = 0; a < 3; ++a) {
    address_[a][0] = 0x20;
    address_[a][1] = 0x01;
    address_[a][2] = 0x0D;
    address_[a][3] = 0xB8;
    for (int i = 4; i < 16; ++i) address_[a][i] = static_cast<uint8_t>(bench_.rng());
  }
  U128 prefix;
  prefix.hi = 0x20010DB8ull << 32;

  // Store exact flows on the inner tuple, rules on the tunnel and the inner source, and an RSS
  // context over the inner IPv6 addresses and ports
  for (int w : which_) {
    Instance& in = *bench_.inst[w];
    Driver& d = *in.driver;
    for (int p = 0; p < 2; ++p) bench_.set_port_config(w, p, kProtoGroup, 70 + p);
    d.declare_prefix(F_V6_SRC, prefix, 32);
    d.declare_prefix(F_TUN_ID, u128(kVni), 32);
    d.define_group(0, kProtoGroup, {F_TUN_TYPE, F_TUN_ID, F_V6_SRC, F_L4TYPE, F_DPORT},
                   inner_tuple(), true);
    Action rss;
    rss.fate = DFC_FATE_RSS;
    rss.queue = kRssContext;
    rss.mark_v = true;
    rss.mark = 0x501;
    d.add_rule(0, kProtoGroup, 1,
               {pred_value(F_TUN_TYPE, DEF_TUN_VXLAN, 0xFF), pred_prefix(F_TUN_ID, u128(kVni), 32),
                pred_prefix(F_V6_SRC, prefix, 32), pred_value(F_L4TYPE, DEF_L4_UDP, 0xFF),
                pred_value(F_DPORT, kUdpDport, 0xFFFF)},
               rss);
    rss.mark = 0x502;
    d.add_rule(0, kProtoGroup, 2,
               {pred_value(F_TUN_TYPE, DEF_TUN_VXLAN, 0xFF), pred_prefix(F_TUN_ID, u128(kVni), 32),
                pred_prefix(F_V6_SRC, prefix, 32)},
               rss);
    d.set_default(0, kProtoGroup, mark_action(kMissMark));
    d.flush();

    // A parse error clears the inner L4 fields, so the TCP frames over IPv6 key on the
    // addresses alone
    d.add_flow(0, kProtoGroup, tuple_of(0, 1, 0, 0, DEF_L4_NONE), queue_action(300));
    d.add_flow(0, kProtoGroup, tuple_of(0, 1, kTcpSport, kTcpDport, DEF_L4_TCP), queue_action(301));
    d.add_flow(0, kProtoGroup, tuple_of(0, 2, kUdpSport, kUdpDport, DEF_L4_UDP), queue_action(302));
    d.commit(0);
    in.flush_driver();

    uint8_t key[kRssKeyBytes];
    for (uint8_t& byte : key) byte = static_cast<uint8_t>(bench_.rng());
    issue(bench_, in, rss_key_command(kRssContext, kHashIpv6 | kHashL4 | kHashInner, key));
    for (int first = 0; first < kRssEntries; first += 16) {
      int queues[16];
      for (int& q : queues) q = static_cast<int>(bench_.rng() % 4096);
      issue(bench_, in, rss_table_command(kRssContext, first, queues));
    }
    in.on_result = [this, w](const Expected& e, const Result& got) { check(w, e, got); };
  }
  bench_.wait_until(
      [&] {
        for (int w : which_)
          if (!bench_.inst[w]->ring.idle()) return false;
        return true;
      },
      20000, "the rules");

  // Send every kind on both ports in a shuffled order, paced and then back to back
  const int rounds = 8;
  std::vector<int> order;
  for (int r = 0; r < rounds; ++r)
    for (int k = 0; k < kProtoKindCount; ++k) order.push_back(k);
  for (int pass = 0; pass < 2; ++pass) {
    std::printf("%s frames of %d kinds on both ports\n", pass ? "back-to-back" : "paced",
                kProtoKindCount);
    for (int w : which_)
      for (int p = 0; p < 2; ++p) {
        bench_.inst[w]->mac[p].paced = pass == 0;
        std::shuffle(order.begin(), order.end(), bench_.rng);
        for (int k : order) {
          const Frame fr = bench_.make_frame(frame_of(kProtoKinds[k]));
          frame_kind_[w][fr.id] = k;
          bench_.inst[w]->send(fr, p);
        }
      }
    bench_.drain();
  }

  for (int w : which_) {
    Instance& in = *bench_.inst[w];
    in.mac[0].paced = in.mac[1].paced = true;
    in.on_result = nullptr;
    for (int k = 0; k < kProtoKindCount; ++k) {
      std::printf("%s: %-48s %d of %d as specified\n", in.name, kProtoKinds[k].name, seen_[w][k],
                  4 * rounds);
      if (seen_[w][k] != 4 * rounds)
        bench_.error(std::string(in.name) + ": " + kProtoKinds[k].name + " not as specified");
    }
    bench_.check_stats(w);
  }
}

// Tunnels on moved UDP ports, and GRE with and without its key

const int kTunnelGroup = 1;
const uint32_t kGreKey = 0x00C0FFEE;

// One kind of frame: a tunnel on a UDP port (GRE takes none), or plain UDP to a port
struct PortKind {
  const char* name;
  int tunnel;
  uint16_t port;
  bool gre_key;
  bool gre_checksum;
  int queue;  // 0 for the marking default
};

class TunnelPortTest {
 public:
  explicit TunnelPortTest(Bench& bench) : bench_(bench) {}
  void run();

 private:
  Bench& bench_;
  std::vector<int> which_;
  std::vector<PortKind> kinds_;
  std::map<int, size_t> frame_kind_[2];
  std::vector<int> seen_[2];
  int wrong_[2] = {0, 0};

  PacketSpec frame_of(const PortKind& k);
  void write_ports(uint16_t vxlan, uint16_t geneve, uint16_t gtpu);
  void send_kinds(const char* what, const std::vector<PortKind>& kinds);
};

PacketSpec TunnelPortTest::frame_of(const PortKind& k) {
  PacketSpec s;
  s.ip.version = bench_.rng() % 2 ? 4 : 6;
  s.ip.src[15] = 1;
  s.ip.dst[15] = 2;
  s.l4.type = DEF_L4_UDP;
  s.l4.sport = static_cast<uint16_t>(49152 + bench_.rng() % 16384);
  s.l4.dport = k.port;
  if (k.tunnel) {
    TunnelSpec& t = s.tunnel;
    t.type = k.tunnel;
    t.udp_port = k.port;
    t.id = k.tunnel == DEF_TUN_GRE ? kGreKey : static_cast<uint32_t>(bench_.rng() & 0xFFFFFF);
    t.gre_key = k.gre_key;
    t.gre_checksum = k.gre_checksum;
    t.inner = k.tunnel == DEF_TUN_VXLAN ? INNER_ETH : INNER_IPV4;
    s.inner_ip.version = 4;
    s.inner_ip.src[15] = 3;
    s.inner_ip.dst[15] = 4;
    s.inner_l4.type = DEF_L4_TCP;
    s.inner_l4.sport = static_cast<uint16_t>(bench_.rng());
    s.inner_l4.dport = 80;
  }
  return s;
}

// Write the three ports and wait past the 32 cycles after the last B response
void TunnelPortTest::write_ports(uint16_t vxlan, uint16_t geneve, uint16_t gtpu) {
  for (int w : which_) {
    bench_.write(w, DFC_REG_VXLAN_PORT, vxlan);
    bench_.write(w, DFC_REG_GENEVE_PORT, geneve);
    bench_.write(w, DFC_REG_GTPU_PORT, gtpu);
    bench_.check_reg(w, DFC_REG_VXLAN_PORT, vxlan, "VXLAN_PORT");
    bench_.check_reg(w, DFC_REG_GENEVE_PORT, geneve, "GENEVE_PORT");
    bench_.check_reg(w, DFC_REG_GTPU_PORT, gtpu, "GTPU_PORT");
  }
  bench_.run(2 * DEF_SLOT_FRAME);
}

// Every kind on both ports, looked up after the queues drain
void TunnelPortTest::send_kinds(const char* what, const std::vector<PortKind>& kinds) {
  std::printf("%s\n", what);
  const size_t first = kinds_.size();
  kinds_.insert(kinds_.end(), kinds.begin(), kinds.end());
  for (int w : which_) {
    seen_[w].resize(kinds_.size(), 0);
    for (int round = 0; round < 4; ++round)
      for (int p = 0; p < 2; ++p)
        for (size_t k = first; k < kinds_.size(); ++k) {
          const Frame fr = bench_.make_frame(frame_of(kinds_[k]));
          frame_kind_[w][fr.id] = k;
          bench_.inst[w]->send(fr, p);
        }
  }
  bench_.drain();
  for (int w : which_)
    for (size_t k = first; k < kinds_.size(); ++k) {
      std::printf("%s: %-40s %d of 8 as specified\n", bench_.inst[w]->name, kinds_[k].name,
                  seen_[w][k]);
      if (seen_[w][k] != 8)
        bench_.error(std::string(bench_.inst[w]->name) + ": " + kinds_[k].name + " " + what);
    }
}

void TunnelPortTest::run() {
  bench_.power_up();
  bench_.watchdog = bench_.cycle + 100000;
  which_ = instances_of(bench_);

  // Write a rule per tunnel type, and one for GRE without its key on a zero tunnel ID
  for (int w : which_) {
    Instance& in = *bench_.inst[w];
    Driver& d = *in.driver;
    for (int p = 0; p < 2; ++p) bench_.set_port_config(w, p, kTunnelGroup, 80 + p);
    d.declare_prefix(F_TUN_ID, u128(0), 32);
    d.define_group(0, kTunnelGroup, {F_TUN_TYPE, F_TUN_ID}, {}, false);
    d.add_rule(0, kTunnelGroup, 1,
               {pred_value(F_TUN_TYPE, DEF_TUN_GRE, 0xFF), pred_prefix(F_TUN_ID, u128(0), 32)},
               queue_action(13));
    d.add_rule(0, kTunnelGroup, 2, {pred_value(F_TUN_TYPE, DEF_TUN_GRE, 0xFF)}, queue_action(14));
    d.add_rule(0, kTunnelGroup, 3, {pred_value(F_TUN_TYPE, DEF_TUN_GENEVE, 0xFF)},
               queue_action(10));
    d.add_rule(0, kTunnelGroup, 4, {pred_value(F_TUN_TYPE, DEF_TUN_GTPU, 0xFF)}, queue_action(11));
    d.add_rule(0, kTunnelGroup, 5, {pred_value(F_TUN_TYPE, DEF_TUN_VXLAN, 0xFF)},
               queue_action(12));
    d.set_default(0, kTunnelGroup, mark_action(kMissMark));
    d.flush();
    d.commit(0);
    in.flush_driver();

    // The tunnel flag and the rule hit follow the kind; the bench checks the whole record
    in.on_result = [this, w](const Expected& e, const Result& got) {
      const auto it = frame_kind_[w].find(e.frame_id);
      if (it == frame_kind_[w].end()) return;
      const PortKind& k = kinds_[it->second];
      const bool tunnel = got.flags >> DEF_RF_TUNNEL & 1;
      bool right = tunnel == (k.tunnel != 0) && !(got.flags >> DEF_RF_PARSE_ERR & 1);
      if (k.queue)
        right = right && got.fate == DFC_RFATE_QUEUE && got.queue == k.queue && !got.mark_v;
      else
        right = right && got.mark_v && got.mark == static_cast<uint32_t>(kMissMark);
      if (right)
        ++seen_[w][it->second];
      else if (++wrong_[w] <= 8)
        std::printf("%s: %s got %s\n", bench_.inst[w]->name, k.name, got.str().c_str());
    };
  }
  bench_.wait_until(
      [&] {
        for (int w : which_)
          if (!bench_.inst[w]->ring.idle()) return false;
        return true;
      },
      20000, "the rules");

  const uint16_t vxlan = DFC_VXLAN_PORT_RESET;
  const uint16_t geneve = DFC_GENEVE_PORT_RESET;
  const uint16_t gtpu = DFC_GTPU_PORT_RESET;
  const uint16_t moved[3] = {4790, 6082, 2153};
  const std::vector<PortKind> gre = {
      {"gre with key", DEF_TUN_GRE, 0, true, false, 14},
      {"gre without key", DEF_TUN_GRE, 0, false, false, 13},
      {"gre with checksum, without key", DEF_TUN_GRE, 0, false, true, 13},
      {"gre with checksum and key", DEF_TUN_GRE, 0, true, true, 14},
  };
  send_kinds("tunnels on the ports after reset, plain UDP on the moved ones",
             {{"vxlan on its reset port", DEF_TUN_VXLAN, vxlan, false, false, 12},
              {"geneve on its reset port", DEF_TUN_GENEVE, geneve, false, false, 10},
              {"gtpu on its reset port", DEF_TUN_GTPU, gtpu, false, false, 11},
              {"udp on the port vxlan will take", 0, moved[0], false, false, 0},
              {"udp on the port geneve will take", 0, moved[1], false, false, 0},
              {"udp on the port gtpu will take", 0, moved[2], false, false, 0}});
  send_kinds("gre with and without its key", gre);

  std::printf("move every tunnel port\n");
  write_ports(moved[0], moved[1], moved[2]);
  send_kinds("tunnels on the moved ports, plain UDP on the reset ones",
             {{"vxlan on its moved port", DEF_TUN_VXLAN, moved[0], false, false, 12},
              {"geneve on its moved port", DEF_TUN_GENEVE, moved[1], false, false, 10},
              {"gtpu on its moved port", DEF_TUN_GTPU, moved[2], false, false, 11},
              {"udp on the vxlan reset port", 0, vxlan, false, false, 0},
              {"udp on the geneve reset port", 0, geneve, false, false, 0},
              {"udp on the gtpu reset port", 0, gtpu, false, false, 0}});

  // Write the low byte of each port alone, which leaves its high byte
  std::printf("write the low byte of each port alone\n");
  const uint16_t low[3] = {static_cast<uint16_t>((moved[0] & 0xFF00) | 0x5A),
                           static_cast<uint16_t>((moved[1] & 0xFF00) | 0xA5),
                           static_cast<uint16_t>((moved[2] & 0xFF00) | 0x3C)};
  for (int w : which_) {
    bench_.write(w, DFC_REG_VXLAN_PORT, 0xFFFF005Au, 0x1);
    bench_.write(w, DFC_REG_GENEVE_PORT, 0xFFFF00A5u, 0x1);
    bench_.write(w, DFC_REG_GTPU_PORT, 0xFFFF003Cu, 0x1);
    bench_.check_reg(w, DFC_REG_VXLAN_PORT, low[0], "VXLAN_PORT");
    bench_.check_reg(w, DFC_REG_GENEVE_PORT, low[1], "GENEVE_PORT");
    bench_.check_reg(w, DFC_REG_GTPU_PORT, low[2], "GTPU_PORT");
  }
  bench_.run(2 * DEF_SLOT_FRAME);
  send_kinds("tunnels on the ports written by their low byte",
             {{"vxlan on its low-byte port", DEF_TUN_VXLAN, low[0], false, false, 12},
              {"geneve on its low-byte port", DEF_TUN_GENEVE, low[1], false, false, 10},
              {"gtpu on its low-byte port", DEF_TUN_GTPU, low[2], false, false, 11},
              {"udp on the port vxlan left", 0, moved[0], false, false, 0}});

  std::printf("return every tunnel port to its reset value\n");
  write_ports(vxlan, geneve, gtpu);
  send_kinds("tunnels on the ports after reset again",
             {{"vxlan on its reset port again", DEF_TUN_VXLAN, vxlan, false, false, 12},
              {"geneve on its reset port again", DEF_TUN_GENEVE, geneve, false, false, 10},
              {"gtpu on its reset port again", DEF_TUN_GTPU, gtpu, false, false, 11},
              {"udp on the port geneve left", 0, moved[1], false, false, 0}});

  for (int w : which_) {
    bench_.inst[w]->on_result = nullptr;
    if (wrong_[w]) bench_.error(std::string(bench_.inst[w]->name) + ": results not as specified");
    bench_.check_stats(w);
  }
}

}  // namespace

void test_exact_paths(Bench& bench) {
  PathTest test(bench);
  test.run();
}

void test_stash_stages(Bench& bench) {
  StashTest test(bench);
  test.run();
}

void test_proto_v6_vxlan(Bench& bench) {
  ProtoTest test(bench);
  test.run();
}

void test_tunnel_ports(Bench& bench) {
  TunnelPortTest test(bench);
  test.run();
}

bool run_fcov_test(Bench& bench, const std::string& name) {
  if (name == "exact_paths")
    test_exact_paths(bench);
  else if (name == "stash_stages")
    test_stash_stages(bench);
  else if (name == "proto_v6_vxlan")
    test_proto_v6_vxlan(bench);
  else if (name == "tunnel_ports")
    test_tunnel_ports(bench);
  else
    return false;
  return true;
}
