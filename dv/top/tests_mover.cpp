// Top-level tests of the cuckoo mover

#include <algorithm>
#include <cstdio>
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

namespace {

const int kGroup = 2;
const int kStage = 0;
const int kMissMark = 0xDEF;
const int kBatch = 64;

Action flow_action(int index) { return queue_action(1 + index % 4000); }

// Flows with their bucket in each table; their frames carry ACK alone
struct Flow : FlowKey {
  int bucket[2] = {0, 0};
  bool committed = false;
};
const uint8_t kTcpFlags = 0x10;

// STASH_STAGE against the model's stash of each stage
void check_stash_stages(Bench& bench, Instance& in) {
  uint32_t by_stage = 0;
  for (int s = 0; s < in.stages; ++s)
    by_stage |= static_cast<uint32_t>(in.core.stash_used(s)) << (8 * s);
  bench.check_reg(in.which, DFC_REG_STASH_STAGE, by_stage, "STASH_STAGE");
}

class FillRun {
 public:
  FillRun(Bench& bench, Instance& in) : bench_(bench), in_(in) {}

  void run();

 private:
  Bench& bench_;
  Instance& in_;
  std::vector<Flow> flows_;
  std::set<uint32_t> sources_;
  std::map<uint32_t, size_t> by_source_;
  int mover_inserts_ = 0;
  int moves_ = 0;
  int moving_checks_ = 0;

  Flow draw_flow();
  MoverOutcome insert(const Flow& f);
  size_t flow_of(int64_t id) const;
  void commit();
  void background(int frames);
  void check_stash();
  void moving_flow(const Flow& f, size_t index, const MoverOutcome& planned);
};

Flow FillRun::draw_flow() {
  Flow f;
  do {
    f.src = 0x0A000000u | static_cast<uint32_t>(bench_.rng() & 0xFFFFFF);
  } while (!sources_.insert(f.src).second);
  f.dst = static_cast<uint32_t>(bench_.rng());
  f.sport = static_cast<uint16_t>(bench_.rng());
  f.dport = static_cast<uint16_t>(bench_.rng());
  const Bits key = in_.driver->flow_key(kStage, kGroup, flow_bytes(f));
  f.bucket[0] = in_.core.bucket(0, key);
  f.bucket[1] = in_.core.bucket(1, key);
  return f;
}

// Queue one insert and keep the flow. A refusal comes back as a refused outcome.
MoverOutcome FillRun::insert(const Flow& f) {
  const size_t index = flows_.size();
  in_.driver->add_flow(kStage, kGroup, flow_bytes(f), flow_action(static_cast<int>(index)));
  if (in_.driver->out.back().expected.status != DEF_ST_OK) {
    MoverOutcome refused;
    refused.refused = true;
    return refused;
  }
  flows_.push_back(f);
  by_source_[f.src] = index;
  const MoverOutcome& out = in_.core.last_insert();
  if (out.walks) ++mover_inserts_;
  moves_ += static_cast<int>(out.moves.size());
  return out;
}

// Flow index of a mover id, from the source address in key bytes 1 to 4
size_t FillRun::flow_of(int64_t id) const {
  const Bits& key = in_.core.exact_key(kStage, id);
  const uint32_t src = static_cast<uint32_t>(key.byte(1)) << 24 | key.byte(2) << 16 |
                       key.byte(3) << 8 | key.byte(4);
  return by_source_.at(src);
}

void FillRun::commit() {
  in_.driver->commit(bench_.time_ns() + 3000);
  in_.flush_driver();
  bench_.wait_until([&] { return in_.ring.idle(); }, 100000, "the commit");
  for (Flow& f : flows_) f.committed = true;
}

// Frames of committed flows and of no flow, on both ports
void FillRun::background(int frames) {
  std::vector<size_t> live;
  for (size_t i = 0; i < flows_.size(); ++i)
    if (flows_[i].committed) live.push_back(i);
  for (int n = 0; n < frames; ++n) {
    Flow f;
    if (!live.empty() && bench_.rng() % 4 != 0) {
      f = flows_[live[bench_.rng() % live.size()]];
    } else {
      f.src = 0x0B000000u | static_cast<uint32_t>(bench_.rng() & 0xFFFFFF);
      f.dst = static_cast<uint32_t>(bench_.rng());
      f.sport = static_cast<uint16_t>(bench_.rng());
      f.dport = static_cast<uint16_t>(bench_.rng());
    }
    in_.send(bench_.make_frame(flow_packet(f, kTcpFlags)), n % 2);
  }
}

void FillRun::check_stash() {
  const uint32_t used = bench_.read(in_.which, DFC_REG_STASH_USED);
  if (used > static_cast<uint32_t>(MoverTable::kStash))
    bench_.error(std::string(in_.name) + ": STASH_USED " + std::to_string(used) + " over 16");
  bench_.check_reg(in_.which, DFC_REG_STASH_USED, static_cast<uint32_t>(in_.core.stash_used()),
                   "STASH_USED");
  check_stash_stages(bench_, in_);
}

// Insert a key whose path moves a committed flow, with that flow in every slot of port 0
void FillRun::moving_flow(const Flow& f, size_t index, const MoverOutcome& planned) {
  bench_.drain();
  const Flow& moving = flows_[index];
  const int want_queue = flow_action(static_cast<int>(index)).queue;
  std::set<int> ids;
  std::vector<uint64_t> accepted;
  int wrong = 0;
  in_.on_result = [&](const Expected& e, const Result& got) {
    if (!ids.count(e.frame_id)) return;
    accepted.push_back(e.header.issue_cycle);
    if (got.fate != DFC_RFATE_QUEUE || got.queue != want_queue) ++wrong;
  };

  // Back-to-back frames of one beat with one idle cycle keep the port's queue from emptying.
  // Headers then wait in the queue, so the frame-start-to-result bound is not checked.
  MacModel& mac = in_.mac[0];
  mac.paced = false;
  mac.idle_gap = 1;
  in_.check_start_latency = false;
  for (int n = 0; n < 1500; ++n) {
    const Frame fr = bench_.make_frame(flow_packet(moving, kTcpFlags));
    ids.insert(fr.id);
    in_.send(fr, 0);
  }
  bench_.run(200);
  const uint64_t sent = bench_.cycle;
  const MoverOutcome out = insert(f);
  in_.flush_driver();
  bench_.wait_until([&] { return in_.ring.idle(); }, 20000, "the insert that moves a flow");
  const uint64_t completed = bench_.cycle;
  bench_.drain();
  mac.paced = true;
  mac.idle_gap = 0;
  in_.check_start_latency = true;
  in_.on_result = nullptr;

  // Compare the path with the probe
  bool same = !out.refused && out.moves.size() == planned.moves.size();
  for (size_t i = 0; same && i < out.moves.size(); ++i)
    same = out.moves[i].id == planned.moves[i].id;
  if (!same) bench_.error(std::string(in_.name) + ": the insert took another path than its probe");

  uint64_t gap = 0;
  for (size_t i = 1; i < accepted.size(); ++i) gap = std::max(gap, accepted[i] - accepted[i - 1]);
  std::printf("%s: flow %zu moved by %zu moves while looked up %zu times, longest gap %llu cycles, "
              "insert from cycle %llu to %llu\n",
              in_.name, index, out.moves.size(), accepted.size(),
              static_cast<unsigned long long>(gap), static_cast<unsigned long long>(sent),
              static_cast<unsigned long long>(completed));
  if (wrong) bench_.error(std::string(in_.name) + ": the moving flow missed " +
                          std::to_string(wrong) + " lookups");
  if (accepted.empty() || accepted.front() > sent || accepted.back() < completed)
    bench_.error(std::string(in_.name) + ": lookups of the moving flow do not span the insert");
  if (gap > 3) bench_.error(std::string(in_.name) + ": a slot of port 0 went without the flow");
  if (same && !wrong && !accepted.empty() && accepted.front() <= sent && accepted.back() >= completed &&
      gap <= 3)
    bench_.fcov.hit("corner.moving_flow_hit_every_slot");
  ++moving_checks_;
}

void FillRun::run() {
  Driver& d = *in_.driver;
  const int places = 2 * in_.ex_buckets * MoverTable::kWays;
  const int target = places * 95 / 100;
  const int check_fills[] = {places * 8 / 10, places * 88 / 100, places * 93 / 100};
  size_t next_check = 0;
  std::printf("%s: filling stage %d to %d of %d exact places\n", in_.name, kStage, target, places);

  // Group with an exact five-tuple and a marking default
  for (int p = 0; p < 2; ++p) bench_.set_port_config(in_.which, p, kGroup, 40 + p);
  d.define_group(kStage, kGroup, {}, five_tuple(), true);
  Action miss;
  miss.mark_v = true;
  miss.mark = kMissMark;
  d.set_default(kStage, kGroup, miss);
  d.flush();
  commit();

  // Insert in batches, with traffic and commits between them
  int batches = 0;
  while (static_cast<int>(flows_.size()) < target) {
    const int fill = static_cast<int>(flows_.size());

    // A flow moved under traffic at a few fill levels
    if (next_check < 3 && fill >= check_fills[next_check]) {
      for (int tries = 0; tries < 200; ++tries) {
        const Flow f = draw_flow();
        const Bits key = d.flow_key(kStage, kGroup, flow_bytes(f));
        const MoverOutcome out = in_.core.probe_insert(kStage, key);
        int64_t committed_move = -1;
        for (const MoverMove& m : out.moves)
          if (flows_[flow_of(m.id)].committed) committed_move = static_cast<int64_t>(flow_of(m.id));
        if (committed_move >= 0) {
          moving_flow(f, static_cast<size_t>(committed_move), out);
          break;
        }
        sources_.erase(f.src);
      }
      ++next_check;
      continue;
    }

    for (int n = 0; n < kBatch && static_cast<int>(flows_.size()) < target; ++n) {
      const Flow f = draw_flow();
      if (insert(f).refused) {
        bench_.error(std::string(in_.name) + ": the model refuses insert " +
                     std::to_string(flows_.size()));
        return;
      }
    }
    in_.flush_driver();
    background(24);
    bench_.wait_until([&] { return in_.ring.idle(); }, 400000, "a batch of inserts");
    if (++batches % 16 == 0) {
      commit();
      check_stash();
      std::printf("%s: %zu flows stored, %d through the mover, %d moves, stash %d, cycle %llu\n",
                  in_.name, flows_.size(), mover_inserts_, moves_, in_.core.stash_used(),
                  static_cast<unsigned long long>(bench_.cycle));
    }
  }
  commit();
  background(200);
  bench_.drain();

  // Figures and statistics
  std::printf("%s: %zu of %d places filled (%.2f%%), %d inserts through the mover, %d moves, "
              "stash %d, stash high %d, %d moving-flow checks\n",
              in_.name, flows_.size(), places, 100.0 * flows_.size() / places, mover_inserts_,
              moves_, in_.core.stash_used(), in_.core.stash_high, moving_checks_);
  check_stash();
  bench_.check_stats(in_.which);
  if (moving_checks_ < 3) bench_.error(std::string(in_.name) + ": fewer than three flows moved under traffic");
  const std::string figure = std::string("exact_fill ") + in_.name;
  bench_.report((figure + " percent of places").c_str(), 100.0 * flows_.size() / places, "%");
  bench_.report((figure + " stash high-water").c_str(), in_.core.stash_high, "entries");
}

// Keys of one instance for a one-move displacement: eight that share both buckets and one
// that shares only the table-0 bucket
struct DisplaceKeys {
  std::vector<Flow> pair;
  Flow single;
};

Flow displace_flow(Instance& in, uint32_t src) {
  Flow f;
  f.src = src;
  f.dst = 0x0A010203;
  f.sport = 80;
  f.dport = 8080;
  const Bits key = in.driver->flow_key(kStage, kGroup, flow_bytes(f));
  f.bucket[0] = in.core.bucket(0, key);
  f.bucket[1] = in.core.bucket(1, key);
  return f;
}

// Only the source address changes, and its bytes and key byte 0 are the last five that the CRC
// reads, so the register state over key bytes 39 to 5 is computed once
DisplaceKeys find_displace_keys(Instance& in, uint32_t base) {
  DisplaceKeys keys;
  const Bits first = in.driver->flow_key(kStage, kGroup, flow_bytes(displace_flow(in, base)));
  uint8_t head[35];
  for (int j = 0; j < 35; ++j) head[j] = first.byte(39 - j);
  const uint32_t state0 = crc32_ieee_update(0xFFFFFFFFu, head, 35);
  const uint32_t state1 = crc32_castagnoli_update(0xFFFFFFFFu, head, 35);
  const uint32_t mask = static_cast<uint32_t>(in.ex_buckets - 1);
  const Flow anchor = displace_flow(in, base);
  keys.pair.push_back(anchor);
  keys.single.src = 0;
  for (uint32_t src = base + 1; keys.pair.size() < 8 || keys.single.src == 0; ++src) {
    const uint8_t tail[5] = {static_cast<uint8_t>(src), static_cast<uint8_t>(src >> 8),
                             static_cast<uint8_t>(src >> 16), static_cast<uint8_t>(src >> 24),
                             first.byte(0)};
    const int b0 = static_cast<int>((crc32_ieee_update(state0, tail, 5) ^ 0xFFFFFFFFu) & mask);
    if (b0 != anchor.bucket[0]) continue;
    const uint32_t crc1 = crc32_castagnoli_update(state1, tail, 5) ^ 0xFFFFFFFFu;
    const int b1 = static_cast<int>(crc1 & mask);
    const bool both = b1 == anchor.bucket[1];
    if ((both && keys.pair.size() >= 8) || (!both && keys.single.src != 0)) continue;

    // Confirm with the model's own hash
    const Flow f = displace_flow(in, src);
    if (f.bucket[0] != b0 || f.bucket[1] != b1) {
      in.bench.error("fast key search disagrees with the model hash");
      break;
    }
    if (both)
      keys.pair.push_back(f);
    else
      keys.single = f;
  }
  return keys;
}

}  // namespace

// Instance named by +inst=rx or +inst=tx, else the given one
int chosen_instance(Bench& bench, int fallback) {
  const std::string choice = bench.context->commandArgsPlusMatch("inst=");
  if (choice.empty()) return fallback;
  if (choice == "+inst=rx") return kReceive;
  if (choice == "+inst=tx") return kTransmit;
  bench.error("unknown instance " + choice + ", expected +inst=rx or +inst=tx");
  return fallback;
}

// The transmit instance by default, because a fill of the receive instance runs for about
// 440,000 cycles
void test_exact_fill(Bench& bench) {
  bench.power_up();
  const int which = chosen_instance(bench, kTransmit);
  bench.watchdog = bench.cycle + 1000000;
  Instance& in = *bench.inst[which];
  FillRun run(bench, in);
  run.run();
  std::printf("%s: %llu results checked\n", in.name, static_cast<unsigned long long>(in.results));
}

void test_exact_displace(Bench& bench) {
  bench.power_up();
  bench.watchdog = bench.cycle + 300000;
  const int moved_queue = 3000;
  const int new_queue = 3001;
  DisplaceKeys keys[2];
  auto rings_idle = [&]() { return bench.inst[0]->ring.idle() && bench.inst[1]->ring.idle(); };
  auto flush_and_wait = [&](const char* what) {
    for (int w = 0; w < 2; ++w) bench.inst[w]->flush_driver();
    bench.wait_until(rings_idle, 40000, what);
  };

  // The model's completion is held to the planned one before the block's is checked against it
  auto expect_info = [&](Instance& in, const char* what, uint32_t info) {
    const Completion& want = in.driver->out.back().expected;
    std::printf("%s: %s expects %s\n", in.name, what, want.str().c_str());
    if (want.status == DEF_ST_OK && want.info == info) return;
    char planned[24];
    std::snprintf(planned, sizeof planned, "info 0x%x", info);
    bench.error(std::string(in.name) + ": the model predicts another outcome for " + what +
                " than status 0 " + planned);
  };

  // Group with an exact five-tuple and a marking default
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    for (int p = 0; p < 2; ++p) bench.set_port_config(w, p, kGroup, 40 + p);
    d.define_group(kStage, kGroup, {}, five_tuple(), true);
    Action miss;
    miss.mark_v = true;
    miss.mark = kMissMark;
    d.set_default(kStage, kGroup, miss);
    d.flush();
    d.commit(0);
    keys[w] = find_displace_keys(in, 0x0A100000u + static_cast<uint32_t>(w) * 0x00100000u);
    const DisplaceKeys& k = keys[w];
    std::printf("%s: eight keys on table-0 bucket %d and table-1 bucket %d, one more on the "
                "table-0 bucket with table-1 bucket %d\n",
                in.name, k.pair[0].bucket[0], k.pair[0].bucket[1], k.single.bucket[1]);
  }
  flush_and_wait("the group");

  // Fill both buckets of the last pair key, with the single key in table-0 way 3
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const DisplaceKeys& k = keys[w];
    const int b0 = k.pair[0].bucket[0];
    const int b1 = k.pair[0].bucket[1];
    for (int i = 0; i < 3; ++i) {
      d.add_flow(kStage, kGroup, flow_bytes(k.pair[i]), flow_action(i));
      expect_info(in, "a pair key insert", place_info(0, i, b0));
    }
    d.add_flow(kStage, kGroup, flow_bytes(k.single), queue_action(moved_queue));
    expect_info(in, "the single key insert", place_info(0, 3, b0));
    for (int i = 3; i < 7; ++i) {
      d.add_flow(kStage, kGroup, flow_bytes(k.pair[i]), flow_action(i));
      expect_info(in, "a pair key insert", place_info(1, i - 3, b1));
    }
    d.commit(0);
  }
  flush_and_wait("the inserts that fill both buckets");

  // Count lookups of the single key and of the last pair key, by frame
  std::map<int, int> looked_up;  // frame id to 0 (single key) or 1 (new key)
  int hits[2][2] = {};
  int misses[2][2] = {};
  for (int w = 0; w < 2; ++w)
    bench.inst[w]->on_result = [&, w](const Expected& e, const Result& got) {
      const auto it = looked_up.find(e.frame_id);
      if (it == looked_up.end()) return;
      const int want = it->second == 0 ? moved_queue : new_queue;
      if (got.fate == DFC_RFATE_QUEUE && got.queue == want)
        ++hits[w][it->second];
      else
        ++misses[w][it->second];
    };
  auto send_keys = [&](int rounds) {
    for (int w = 0; w < 2; ++w)
      for (int n = 0; n < rounds; ++n) {
        const DisplaceKeys& k = keys[w];
        for (size_t i = 0; i < k.pair.size(); ++i) {
          const Frame f = bench.make_frame(flow_packet(k.pair[i], kTcpFlags));
          if (i == 7) looked_up[f.id] = 1;
          bench.inst[w]->send(f, n % 2);
        }
        const Frame f = bench.make_frame(flow_packet(k.single, kTcpFlags));
        looked_up[f.id] = 0;
        bench.inst[w]->send(f, 1 - n % 2);
      }
  };
  auto check_lookups = [&](const char* when, bool new_stored, bool single_stored) {
    for (int w = 0; w < 2; ++w) {
      const char* name = bench.inst[w]->name;
      std::printf("%s: %s, single key %d hits %d misses, new key %d hits %d misses\n", name, when,
                  hits[w][0], misses[w][0], hits[w][1], misses[w][1]);
      if (single_stored ? (hits[w][0] == 0 || misses[w][0]) : (misses[w][0] == 0 || hits[w][0]))
        bench.error(std::string(name) + ": lookups of the moved key " + when);
      if (new_stored ? (hits[w][1] == 0 || misses[w][1]) : (misses[w][1] == 0 || hits[w][1]))
        bench.error(std::string(name) + ": lookups of the new key " + when);
      for (int i = 0; i < 2; ++i) hits[w][i] = misses[w][i] = 0;
    }
  };
  std::printf("lookups with both buckets full\n");
  send_keys(4);
  bench.drain();
  check_lookups("before the move", false, true);

  // Insert the last pair key, which moves the single key to its table-1 bucket, under traffic
  std::printf("insert with one move, the moved key looked up throughout\n");
  send_keys(8);
  bench.run(100);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const DisplaceKeys& k = keys[w];
    const int b0 = k.pair[0].bucket[0];
    in.driver->add_flow(kStage, kGroup, flow_bytes(k.pair[7]), queue_action(new_queue));
    expect_info(in, "the insert with one move", place_info(0, 3, b0));
    const MoverOutcome& out = in.core.last_insert();
    const bool one_move = out.moves.size() == 1 && out.moves[0].from.table == 0 &&
                          out.moves[0].from.bucket == b0 && out.moves[0].from.way == 3 &&
                          out.moves[0].to.table == 1 &&
                          out.moves[0].to.bucket == k.single.bucket[1] && out.moves[0].to.way == 0;
    if (!one_move) bench.error(std::string(in.name) + ": the model does not move the single key");
  }
  for (int w = 0; w < 2; ++w) bench.inst[w]->flush_driver();
  send_keys(8);
  bench.wait_until(rings_idle, 40000, "the insert with one move");
  bench.drain();
  check_lookups("around the move, before its commit", false, true);

  // Commit, then both keys hit
  for (int w = 0; w < 2; ++w) bench.inst[w]->driver->commit(0);
  flush_and_wait("the commit of the moved key");
  send_keys(4);
  bench.drain();
  check_lookups("after the commit", true, true);

  // A delete reports the moved key's new place, and a retry returns it there after a commit
  std::printf("delete the moved key, commit, and insert it again\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const DisplaceKeys& k = keys[w];
    in.driver->delete_flow(kStage, kGroup, flow_bytes(k.single));
    expect_info(in, "the delete of the moved key", place_info(1, 0, k.single.bucket[1]));
    in.driver->commit(0);
  }
  flush_and_wait("the delete and its commit");
  send_keys(4);
  bench.drain();
  check_lookups("after the delete", true, false);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const DisplaceKeys& k = keys[w];
    in.driver->add_flow(kStage, kGroup, flow_bytes(k.single), queue_action(moved_queue));
    expect_info(in, "the insert again", place_info(1, 0, k.single.bucket[1]));
    in.driver->commit(0);
  }
  flush_and_wait("the insert again and its commit");
  send_keys(4);
  bench.drain();
  check_lookups("after the insert again", true, true);

  for (int w = 0; w < 2; ++w) bench.inst[w]->on_result = nullptr;
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
}

namespace {

// A chain of full buckets that alternate between the tables, each way's entry leading to the
// next bucket, with an empty bucket at its far end and a second full bucket on the key's
// other side whose entries lead back to the chain's first bucket
struct Chain {
  int length = 0;                    // moves from the first bucket to the empty one
  std::vector<int> table;            // by level; the last level is in table 1
  std::vector<int> bucket;           // by level
  int side_table = 0;
  int side_bucket = 0;
  std::vector<std::vector<size_t>> stored;  // flows of each full level, by way
  std::vector<size_t> side;                 // flows of the side bucket, by way
  int key_bucket[2] = {0, 0};               // both buckets of a key that starts the search
};

struct PathFlow {
  Flow flow;
  bool stored = false;
  bool live = false;  // stored and committed, so every lookup must hit
};

class PathRun {
 public:
  PathRun(Bench& bench, Instance& in) : bench_(bench), in_(in) {}

  void find_keys(uint32_t base);
  void build(Chain& chain);
  size_t insert(const char* what, const Flow& f, int status, uint32_t info);
  void remove(const char* what, size_t index, uint32_t info);
  std::vector<size_t> path_of(const Chain& chain) const;

  Bench& bench_;
  Instance& in_;
  Chain eight;
  Chain nine;
  std::vector<PathFlow> flows;
  std::map<int, size_t> frame_flow;  // frame id to flow
  std::map<std::pair<int, int>, std::vector<uint32_t>> sources;  // by bucket pair
  int hits = 0;
  int wrong = 0;

  // Lookups that fill every slot while commands run
  std::vector<size_t> rotation;
  size_t next_in_rotation[2] = {0, 0};
  std::set<int> window_frames;
  std::vector<uint64_t> window_issue[2];

  Flow take(int bucket0, int bucket1);
  Action action_of(size_t index) const { return flow_action(static_cast<int>(index)); }
};

// Bucket pairs of a key and of the entries on each level
void plan_chain(Chain& chain, int length, std::vector<int> free_buckets[2]) {
  chain.length = length;
  const int first_table = length % 2 == 0 ? 1 : 0;
  for (int d = 0; d <= length; ++d) {
    const int t = first_table ^ (d & 1);
    chain.table.push_back(t);
    chain.bucket.push_back(free_buckets[t].back());
    free_buckets[t].pop_back();
  }
  chain.side_table = 1 - first_table;
  chain.side_bucket = free_buckets[chain.side_table].back();
  free_buckets[chain.side_table].pop_back();
  chain.key_bucket[first_table] = chain.bucket[0];
  chain.key_bucket[chain.side_table] = chain.side_bucket;
  chain.stored.assign(length, {});
}

// Pair of a level's entries: their own bucket and the next level's
std::pair<int, int> level_pair(const Chain& chain, int d) {
  return chain.table[d] == 0 ? std::make_pair(chain.bucket[d], chain.bucket[d + 1])
                             : std::make_pair(chain.bucket[d + 1], chain.bucket[d]);
}

// Source addresses for every pair the chains use, by one scan from base. Only the source
// address changes, and its bytes and key byte 0 are the last five that the CRC reads.
void PathRun::find_keys(uint32_t base) {
  std::map<std::pair<int, int>, int> wanted;
  for (const Chain* c : {&eight, &nine}) {
    for (int d = 0; d < c->length; ++d) wanted[level_pair(*c, d)] += MoverTable::kWays;
    wanted[std::make_pair(c->key_bucket[0], c->key_bucket[1])] += MoverTable::kWays + 1;
  }
  wanted[std::make_pair(nine.key_bucket[0], nine.key_bucket[1])] += MoverTable::kStash;
  std::vector<bool> first_wanted(static_cast<size_t>(in_.ex_buckets), false);
  for (const auto& w : wanted) first_wanted[static_cast<size_t>(w.first.first)] = true;

  const Bits first = in_.driver->flow_key(kStage, kGroup, flow_bytes(displace_flow(in_, base)));
  uint8_t head[35];
  for (int j = 0; j < 35; ++j) head[j] = first.byte(39 - j);
  const uint32_t state0 = crc32_ieee_update(0xFFFFFFFFu, head, 35);
  const uint32_t state1 = crc32_castagnoli_update(0xFFFFFFFFu, head, 35);
  const uint32_t mask = static_cast<uint32_t>(in_.ex_buckets - 1);
  size_t missing = 0;
  for (const auto& w : wanted) missing += static_cast<size_t>(w.second);
  uint32_t src = base;
  for (uint32_t n = 0; missing > 0 && n < (1u << 28); ++n, ++src) {
    const uint8_t tail[5] = {static_cast<uint8_t>(src), static_cast<uint8_t>(src >> 8),
                             static_cast<uint8_t>(src >> 16), static_cast<uint8_t>(src >> 24),
                             first.byte(0)};
    const int b0 = static_cast<int>((crc32_ieee_update(state0, tail, 5) ^ 0xFFFFFFFFu) & mask);
    if (!first_wanted[static_cast<size_t>(b0)]) continue;
    const int b1 = static_cast<int>((crc32_castagnoli_update(state1, tail, 5) ^ 0xFFFFFFFFu) & mask);
    const auto it = wanted.find(std::make_pair(b0, b1));
    if (it == wanted.end() || it->second == 0) continue;
    sources[it->first].push_back(src);
    --it->second;
    --missing;
  }
  if (missing) bench_.error(std::string(in_.name) + ": key search ended short of " +
                            std::to_string(missing) + " keys");
  std::printf("%s: keys for %zu bucket pairs found by scanning %u source addresses\n", in_.name,
              wanted.size(), src - base);
}

// Next unused key of a bucket pair, held to the model's own hash
Flow PathRun::take(int bucket0, int bucket1) {
  std::vector<uint32_t>& list = sources[std::make_pair(bucket0, bucket1)];
  if (list.empty()) {
    bench_.error(std::string(in_.name) + ": no key left for a bucket pair");
    return displace_flow(in_, 0);
  }
  const Flow f = displace_flow(in_, list.front());
  list.erase(list.begin());
  if (f.bucket[0] != bucket0 || f.bucket[1] != bucket1)
    bench_.error(std::string(in_.name) + ": fast key search disagrees with the model hash");
  return f;
}

// Queue one insert, holding the model's predicted completion to the planned one
size_t PathRun::insert(const char* what, const Flow& f, int status, uint32_t info) {
  const size_t index = flows.size();
  in_.driver->add_flow(kStage, kGroup, flow_bytes(f), action_of(index));
  const Completion& want = in_.driver->out.back().expected;
  if (want.status != status || (status == DEF_ST_OK && want.info != info)) {
    char planned[64];
    std::snprintf(planned, sizeof planned, "status %d info 0x%x", status, info);
    bench_.error(std::string(in_.name) + ": the model predicts " + want.str() + " for " + what +
                 ", planned " + planned);
  }
  flows.push_back(PathFlow{f, status == DEF_ST_OK, false});
  return index;
}

// Queue one delete, holding the model's predicted place to the planned one
void PathRun::remove(const char* what, size_t index, uint32_t info) {
  in_.driver->delete_flow(kStage, kGroup, flow_bytes(flows[index].flow));
  const Completion& want = in_.driver->out.back().expected;
  if (want.status != DEF_ST_OK || want.info != info) {
    char planned[32];
    std::snprintf(planned, sizeof planned, "info 0x%x", info);
    bench_.error(std::string(in_.name) + ": the model predicts " + want.str() + " for " + what +
                 ", planned " + planned);
  }
  flows[index].stored = false;
}

// Fill the levels from the far end, so each table-1 level goes in behind a full table-0
// bucket, then the side bucket
void PathRun::build(Chain& chain) {
  for (int d = chain.length - 1; d >= 0; --d) {
    const std::pair<int, int> pair = level_pair(chain, d);
    for (int w = 0; w < MoverTable::kWays; ++w)
      chain.stored[d].push_back(insert("a chain insert", take(pair.first, pair.second), DEF_ST_OK,
                                       place_info(chain.table[d], w, chain.bucket[d])));
  }
  for (int w = 0; w < MoverTable::kWays; ++w)
    chain.side.push_back(insert("a side bucket insert",
                                take(chain.key_bucket[0], chain.key_bucket[1]), DEF_ST_OK,
                                place_info(chain.side_table, w, chain.side_bucket)));
}

// Flows in way 0 of each full level, which a search from the key's buckets takes in turn
std::vector<size_t> PathRun::path_of(const Chain& chain) const {
  std::vector<size_t> path;
  for (int d = 0; d < chain.length; ++d) path.push_back(chain.stored[d][0]);
  return path;
}

// Both instances' commands done, with every lookup of a known flow checked by its result
class PathTest {
 public:
  explicit PathTest(Bench& bench) : bench_(bench) {}
  void run();

 private:
  Bench& bench_;
  std::unique_ptr<PathRun> runs_[2];

  void wait_rings(const char* what, uint64_t limit = 60000);
  void commit_and_wait(const char* what);
  void look_up_all(const char* what);
  void lookups_in_every_slot(const char* what);
};

void PathTest::wait_rings(const char* what, uint64_t limit) {
  for (int w = 0; w < 2; ++w) bench_.inst[w]->flush_driver();
  bench_.wait_until([&] { return bench_.inst[0]->ring.idle() && bench_.inst[1]->ring.idle(); },
                    limit, what);
}

void PathTest::commit_and_wait(const char* what) {
  for (int w = 0; w < 2; ++w) bench_.inst[w]->driver->commit(0);
  wait_rings(what);
  for (int w = 0; w < 2; ++w)
    for (PathFlow& f : runs_[w]->flows) f.live = f.stored;
}

// Every flow once on each port, after the pipeline has drained
void PathTest::look_up_all(const char* what) {
  for (int w = 0; w < 2; ++w) {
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
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    std::printf("%s: %s, %d lookups as expected, %d not\n", r.in_.name, what, r.hits, r.wrong);
    if (r.wrong || r.hits != static_cast<int>(2 * r.flows.size()))
      bench_.error(std::string(r.in_.name) + ": lookups " + what);
  }
}

// Lookups of each instance's rotation flows fill every slot of both ports from 200 cycles
// before the queued commands go out until 200 cycles after the last completes. One-beat frames
// with one idle cycle arrive faster than the port's slots, so its header queue never empties.
void PathTest::lookups_in_every_slot(const char* what) {
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    r.hits = r.wrong = 0;
    r.window_frames.clear();
    for (int p = 0; p < 2; ++p) {
      r.window_issue[p].clear();
      r.next_in_rotation[p] = static_cast<size_t>(p) * r.rotation.size() / 2;
      bench_.inst[w]->mac[p].paced = false;
      bench_.inst[w]->mac[p].idle_gap = 1;
    }
    bench_.inst[w]->check_start_latency = false;
  }
  auto feed = [&]() {
    for (int w = 0; w < 2; ++w) {
      PathRun& r = *runs_[w];
      for (int p = 0; p < 2; ++p)
        while (bench_.inst[w]->mac[p].backlog() < 8) {
          const size_t index = r.rotation[r.next_in_rotation[p]++ % r.rotation.size()];
          const Frame fr = bench_.make_frame(flow_packet(r.flows[index].flow, kTcpFlags));
          r.frame_flow[fr.id] = index;
          r.window_frames.insert(fr.id);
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

  run_fed(200);
  const uint64_t sent = bench_.cycle;
  for (int w = 0; w < 2; ++w) bench_.inst[w]->flush_driver();
  uint64_t n = 0;
  while (!(bench_.inst[0]->ring.idle() && bench_.inst[1]->ring.idle()) && n++ < 60000) run_fed(1);
  if (n >= 60000) bench_.error(std::string("timed out waiting for ") + what);
  uint64_t completed[2];
  for (int w = 0; w < 2; ++w) completed[w] = bench_.inst[w]->ring.last_completion_cycle;
  run_fed(200);
  bench_.drain();
  for (int w = 0; w < 2; ++w) {
    for (int p = 0; p < 2; ++p) {
      bench_.inst[w]->mac[p].paced = true;
      bench_.inst[w]->mac[p].idle_gap = 0;
    }
    bench_.inst[w]->check_start_latency = true;
  }

  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    const char* name = r.in_.name;
    std::printf("%s: %s, commands from cycle %llu to %llu, %d lookups of %zu flows as expected, "
                "%d not\n",
                name, what, static_cast<unsigned long long>(sent),
                static_cast<unsigned long long>(completed[w]), r.hits, r.rotation.size(), r.wrong);
    if (r.wrong) bench_.error(std::string(name) + ": lookups " + what);
    for (int p = 0; p < 2; ++p) {
      const std::vector<uint64_t>& issue = r.window_issue[p];
      uint64_t gap = 0;
      uint64_t gap_end = 0;
      for (size_t i = 1; i < issue.size(); ++i)
        if (issue[i] - issue[i - 1] > gap) {
          gap = issue[i] - issue[i - 1];
          gap_end = issue[i];
        }
      std::printf("%s: port %d accepted %zu of them from cycle %llu to %llu, longest gap %llu "
                  "cycles, up to cycle %llu\n",
                  name, p, issue.size(), static_cast<unsigned long long>(issue.empty() ? 0 : issue.front()),
                  static_cast<unsigned long long>(issue.empty() ? 0 : issue.back()),
                  static_cast<unsigned long long>(gap), static_cast<unsigned long long>(gap_end));
      if (issue.empty() || issue.front() >= sent || issue.back() <= completed[w])
        bench_.error(std::string(name) + ": lookups do not span " + what + " on port " +
                     std::to_string(p));
      if (gap > 3)
        bench_.error(std::string(name) + ": a slot of port " + std::to_string(p) +
                     " went without a lookup during " + what);
    }
  }
}

void PathTest::run() {
  bench_.power_up();
  bench_.watchdog = bench_.cycle + 200000;
  for (int w = 0; w < 2; ++w) runs_[w].reset(new PathRun(bench_, *bench_.inst[w]));

  // Group with an exact five-tuple and a marking default
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench_.inst[w];
    Driver& d = *in.driver;
    for (int p = 0; p < 2; ++p) bench_.set_port_config(w, p, kGroup, 40 + p);
    d.define_group(kStage, kGroup, {}, five_tuple(), true);
    Action miss;
    miss.mark_v = true;
    miss.mark = kMissMark;
    d.set_default(kStage, kGroup, miss);
    d.flush();
  }
  commit_and_wait("the group");

  // Check each result of a known flow: a live flow hits with its own queue, others miss
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    bench_.inst[w]->on_result = [&r](const Expected& e, const Result& got) {
      const auto it = r.frame_flow.find(e.frame_id);
      if (it == r.frame_flow.end()) return;
      if (r.window_frames.count(e.frame_id)) r.window_issue[e.header.port].push_back(e.header.issue_cycle);
      const bool hit = got.fate == DFC_RFATE_QUEUE &&
                       got.queue == r.action_of(it->second).queue && !got.mark_v;
      const bool miss = got.mark_v && got.mark == static_cast<uint32_t>(kMissMark);
      if (r.flows[it->second].live ? hit : miss)
        ++r.hits;
      else
        ++r.wrong;
    };
  }

  // Chains of eight and nine moves on distinct buckets, and keys for them
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    std::vector<int> free_buckets[2];
    for (int t = 0; t < 2; ++t) {
      for (int b = 0; b < r.in_.ex_buckets; ++b) free_buckets[t].push_back(b);
      std::shuffle(free_buckets[t].begin(), free_buckets[t].end(), bench_.rng);
    }
    plan_chain(r.eight, MoverTable::kMaxMoves, free_buckets);
    plan_chain(r.nine, MoverTable::kMaxMoves + 1, free_buckets);
    r.find_keys(0x0A200000u + static_cast<uint32_t>(w) * 0x10000000u);
  }

  // Fill both chains and commit
  std::printf("filling a chain of eight moves and one of nine on each instance\n");
  for (int w = 0; w < 2; ++w) {
    runs_[w]->build(runs_[w]->eight);
    runs_[w]->build(runs_[w]->nine);
  }
  commit_and_wait("the chain inserts and their commit");
  look_up_all("after the chains are filled");

  // An insert that moves eight flows, each looked up in every slot of both ports throughout
  std::printf("an insert with eight moves, the moved flows looked up in every slot\n");
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    const Chain& c = r.eight;
    const std::vector<size_t> path = r.path_of(c);
    r.insert("the insert with eight moves", r.take(c.key_bucket[0], c.key_bucket[1]), DEF_ST_OK,
             place_info(c.table[0], 0, c.bucket[0]));

    // Moves from the free end, each entry into the way that the move before it freed
    const MoverOutcome& out = r.in_.core.last_insert();
    bool planned = out.moves.size() == static_cast<size_t>(c.length);
    for (size_t i = 0; planned && i < out.moves.size(); ++i) {
      const int from = c.length - 1 - static_cast<int>(i);
      const MoverMove& m = out.moves[i];
      const Bits& key = r.in_.core.exact_key(kStage, m.id);
      const Flow& f = r.flows[path[static_cast<size_t>(from)]].flow;
      planned = key == r.in_.driver->flow_key(kStage, kGroup, flow_bytes(f)) &&
                m.from.table == c.table[from] && m.from.bucket == c.bucket[from] &&
                m.from.way == 0 && m.to.table == c.table[from + 1] &&
                m.to.bucket == c.bucket[from + 1] && m.to.way == 0;
    }
    std::printf("%s: the model moves %zu flows, %s the plan\n", r.in_.name, out.moves.size(),
                planned ? "as in" : "not as in");
    if (!planned) bench_.error(std::string(r.in_.name) + ": the model's path differs from the plan");
    r.rotation = path;
  }
  lookups_in_every_slot("the insert with eight moves");
  commit_and_wait("the commit after eight moves");
  look_up_all("after eight moves and a commit");

  // A delete of each moved flow reports the place its move gave it
  std::printf("delete each moved flow from its new place\n");
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    const Chain& c = r.eight;
    const std::vector<size_t> path = r.path_of(c);
    for (int d = 0; d < c.length; ++d)
      r.remove("the delete of a moved flow", path[static_cast<size_t>(d)],
               place_info(c.table[d + 1], 0, c.bucket[d + 1]));
  }
  commit_and_wait("the deletes and their commit");
  look_up_all("after the moved flows are deleted");

  // A ninth move is past the search, so the key goes to the stash, and the stash fills
  std::printf("an insert that needs nine moves goes to the stash\n");
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    const Chain& c = r.nine;
    r.insert("the insert that needs nine moves", r.take(c.key_bucket[0], c.key_bucket[1]),
             DEF_ST_OK, place_info(2, 0, 0));
    const MoverOutcome& out = r.in_.core.last_insert();
    if (!out.moves.empty() || out.walks != 1)
      bench_.error(std::string(r.in_.name) + ": the model searched or moved against the plan");
    r.rotation = r.path_of(c);
  }
  lookups_in_every_slot("the insert that needs nine moves");
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    for (int i = 1; i < MoverTable::kStash; ++i)
      r.insert("a stash insert", r.take(r.nine.key_bucket[0], r.nine.key_bucket[1]), DEF_ST_OK,
               place_info(2, 0, i));
  }
  commit_and_wait("the stash inserts and their commit");
  for (int w = 0; w < 2; ++w) check_stash_stages(bench_, *bench_.inst[w]);
  look_up_all("with the stash full");

  // With the stash full the same search ends in a refusal that changes nothing
  std::printf("an insert with the stash full is refused\n");
  for (int w = 0; w < 2; ++w) {
    PathRun& r = *runs_[w];
    r.insert("the insert with the stash full", r.take(r.nine.key_bucket[0], r.nine.key_bucket[1]),
             DEF_ST_STASH_FULL, 0);
  }
  lookups_in_every_slot("the refused insert");
  commit_and_wait("the commit after the refusal");
  for (int w = 0; w < 2; ++w) check_stash_stages(bench_, *bench_.inst[w]);
  look_up_all("after the refusal and a commit");

  for (int w = 0; w < 2; ++w) {
    bench_.inst[w]->on_result = nullptr;
    bench_.check_stats(w);
  }
}

}  // namespace

void test_exact_path8(Bench& bench) {
  PathTest test(bench);
  test.run();
}
