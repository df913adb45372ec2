// Top-level tests of the cuckoo mover

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "dfc_defs.h"
#include "dfc_regs.h"
#include "mover.h"

namespace {

const int kGroup = 2;
const int kStage = 0;
const int kMissMark = 0xDEF;
const int kBatch = 64;
const int kSearchReads = 64;

Action flow_action(int index) {
  Action a;
  a.fate = DFC_FATE_QUEUE;
  a.queue = 1 + index % 4000;
  return a;
}

// Outer IPv4 five-tuple, as the exact template reads it
std::vector<ExField> five_tuple() {
  return {{DEF_HV_OUTER + DEF_L_L3INFO, 1, 0x03},  {DEF_HV_OUTER + DEF_L_SRC + 12, 4, 0xFF},
          {DEF_HV_OUTER + DEF_L_DST + 12, 4, 0xFF}, {DEF_HV_OUTER + DEF_L_PROTO, 1, 0xFF},
          {DEF_HV_OUTER + DEF_L_SPORT, 2, 0xFF},    {DEF_HV_OUTER + DEF_L_DPORT, 2, 0xFF},
          {DEF_HV_OUTER + DEF_L_L4TYPE, 1, 0xFF}};
}

struct Flow {
  uint32_t src;
  uint32_t dst;
  uint16_t sport;
  uint16_t dport;
  int bucket[2];
  bool committed = false;
};

std::vector<uint8_t> flow_bytes(const Flow& f) {
  return {1u << DEF_L3I_IPV4,
          static_cast<uint8_t>(f.src >> 24),
          static_cast<uint8_t>(f.src >> 16),
          static_cast<uint8_t>(f.src >> 8),
          static_cast<uint8_t>(f.src),
          static_cast<uint8_t>(f.dst >> 24),
          static_cast<uint8_t>(f.dst >> 16),
          static_cast<uint8_t>(f.dst >> 8),
          static_cast<uint8_t>(f.dst),
          6,
          static_cast<uint8_t>(f.sport >> 8),
          static_cast<uint8_t>(f.sport),
          static_cast<uint8_t>(f.dport >> 8),
          static_cast<uint8_t>(f.dport),
          DEF_L4_TCP};
}

PacketSpec flow_packet(const Flow& f) {
  PacketSpec s;
  s.ip.version = 4;
  for (int i = 0; i < 4; ++i) {
    s.ip.src[12 + i] = static_cast<uint8_t>(f.src >> (24 - 8 * i));
    s.ip.dst[12 + i] = static_cast<uint8_t>(f.dst >> (24 - 8 * i));
  }
  s.l4.type = DEF_L4_TCP;
  s.l4.sport = f.sport;
  s.l4.dport = f.dport;
  s.l4.tcp_flags = 0x10;
  return s;
}

class FillRun {
 public:
  FillRun(Bench& bench, Instance& in)
      : bench_(bench), in_(in), table_(in.ex_buckets, MoverTable::kBreadth, kSearchReads) {}

  void run();

 private:
  Bench& bench_;
  Instance& in_;
  MoverTable table_;
  std::vector<Flow> flows_;
  std::set<uint32_t> sources_;
  int stash_high_ = 0;
  int mover_inserts_ = 0;
  int moves_ = 0;
  int moving_checks_ = 0;

  Flow draw_flow();
  MoverOutcome insert(const Flow& f, int index);
  void commit();
  void background(int frames);
  void check_stash();
  void moving_flow(const Flow& f, int index);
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

// Queue one insert. The command model has no mover, so the completion is predicted here by
// the mover model, and the command is counted for the statistics by hand.
MoverOutcome FillRun::insert(const Flow& f, int index) {
  Driver& d = *in_.driver;
  const int shadow = 1 - in_.core.active_epoch();
  const MoverOutcome out =
      table_.insert(index, f.bucket[0], f.bucket[1], static_cast<uint8_t>(1u << shadow));
  if (out.refused) return out;
  CoreModel* model = d.model;
  d.model = nullptr;
  d.add_flow(kStage, kGroup, flow_bytes(f), flow_action(index));
  d.model = model;
  Command& c = d.out.back();
  c.expected.opcode = DEF_OP_EX_INSERT;
  c.expected.status = DEF_ST_OK;
  c.expected.tag = c.tag;
  c.expected.info = out.info();
  ++in_.core.cmd_done;
  if (out.walks) ++mover_inserts_;
  moves_ += static_cast<int>(out.moves.size());
  stash_high_ = std::max(stash_high_, table_.stash_used());
  return out;
}

void FillRun::commit() {
  in_.driver->commit(bench_.time_ns() + 3000);
  in_.flush_driver();
  bench_.wait_until([&] { return in_.ring.idle(); }, 100000, "the commit");
  table_.view_copy(in_.core.active_epoch());
  for (Flow& f : flows_) f.committed = true;

  // Stash entries sit on full buckets, and a fill frees no way, so none can move back
  for (int i = 0; i < MoverTable::kStash; ++i) {
    const MoverEntry& e = table_.stash(i);
    if (!e.vis) continue;
    const Flow& f = flows_[static_cast<size_t>(e.id)];
    for (int t = 0; t < 2; ++t)
      for (int w = 0; w < MoverTable::kWays; ++w)
        if (!table_.way(t, f.bucket[t], w).vis)
          bench_.error("a stash entry could move back, which the fill does not model");
  }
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
    in_.send(bench_.make_frame(flow_packet(f)), n % 2);
  }
}

void FillRun::check_stash() {
  const uint32_t used = bench_.read(in_.which, DFC_REG_STASH_USED);
  if (used > static_cast<uint32_t>(MoverTable::kStash))
    bench_.error(std::string(in_.name) + ": STASH_USED " + std::to_string(used) + " over 16");
  bench_.check_reg(in_.which, DFC_REG_STASH_USED, static_cast<uint32_t>(table_.stash_used()),
                   "STASH_USED");
}

// Insert a key whose path moves a committed flow, with that flow in every slot of port 0
void FillRun::moving_flow(const Flow& f, int index) {
  bench_.drain();
  const Flow& moving = flows_[static_cast<size_t>(index)];
  const int want_queue = flow_action(index).queue;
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
    const Frame fr = bench_.make_frame(flow_packet(moving));
    ids.insert(fr.id);
    in_.send(fr, 0);
  }
  bench_.run(200);
  const uint64_t sent = bench_.cycle;
  const MoverOutcome out = insert(f, static_cast<int>(flows_.size()));
  flows_.push_back(f);
  in_.flush_driver();
  bench_.wait_until([&] { return in_.ring.idle(); }, 20000, "the insert that moves a flow");
  const uint64_t completed = bench_.cycle;
  bench_.drain();
  mac.paced = true;
  mac.idle_gap = 0;
  in_.check_start_latency = true;
  in_.on_result = nullptr;

  uint64_t gap = 0;
  for (size_t i = 1; i < accepted.size(); ++i) gap = std::max(gap, accepted[i] - accepted[i - 1]);
  std::printf("%s: flow %d moved by %zu moves while looked up %zu times, longest gap %llu cycles, "
              "insert from cycle %llu to %llu\n",
              in_.name, index, out.moves.size(), accepted.size(),
              static_cast<unsigned long long>(gap), static_cast<unsigned long long>(sent),
              static_cast<unsigned long long>(completed));
  if (wrong) bench_.error(std::string(in_.name) + ": the moving flow missed " +
                          std::to_string(wrong) + " lookups");
  if (accepted.empty() || accepted.front() > sent || accepted.back() < completed)
    bench_.error(std::string(in_.name) + ": lookups of the moving flow do not span the insert");
  if (gap > 3) bench_.error(std::string(in_.name) + ": a slot of port 0 went without the flow");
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
        MoverTable probe = table_;
        const MoverOutcome out = probe.insert(static_cast<int64_t>(fill), f.bucket[0],
                                              f.bucket[1], 1);
        int committed_move = -1;
        for (const MoverMove& m : out.moves)
          if (flows_[static_cast<size_t>(m.id)].committed) committed_move = static_cast<int>(m.id);
        if (committed_move >= 0) {
          moving_flow(f, committed_move);
          break;
        }
        sources_.erase(f.src);
      }
      ++next_check;
      continue;
    }

    for (int n = 0; n < kBatch && static_cast<int>(flows_.size()) < target; ++n) {
      const Flow f = draw_flow();
      const MoverOutcome out = insert(f, static_cast<int>(flows_.size()));
      if (out.refused) {
        bench_.error(std::string(in_.name) + ": the mover model refuses insert " +
                     std::to_string(flows_.size()));
        return;
      }
      flows_.push_back(f);
    }
    in_.flush_driver();
    background(24);
    bench_.wait_until([&] { return in_.ring.idle(); }, 400000, "a batch of inserts");
    if (++batches % 16 == 0) {
      commit();
      check_stash();
      std::printf("%s: %zu flows stored, %d through the mover, %d moves, stash %d, cycle %llu\n",
                  in_.name, flows_.size(), mover_inserts_, moves_, table_.stash_used(),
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
              moves_, table_.stash_used(), stash_high_, moving_checks_);
  check_stash();
  bench_.check_reg(in_.which, DFC_REG_STASH_HIGH, static_cast<uint32_t>(stash_high_),
                   "STASH_HIGH");
  bench_.check_reg(in_.which, DFC_REG_EX_REFUSED, 0, "EX_REFUSED");
  bench_.check_reg(in_.which, DFC_REG_CMD_DONE, in_.core.cmd_done, "CMD_DONE");
  bench_.check_reg(in_.which, DFC_REG_IRQ_STATUS, in_.irq_model, "IRQ_STATUS");
  for (int p = 0; p < 2; ++p) {
    const uint16_t base = DFC_REG_PORT_STATS(p);
    bench_.check_reg(in_.which, base + DFC_STAT_ACCEPTED, in_.ingress.accepted_count[p],
                     p ? "P1_ACCEPTED" : "P0_ACCEPTED");
    bench_.check_reg(in_.which, base + DFC_STAT_OVERFLOW, in_.ingress.overflow[p],
                     p ? "P1_OVERFLOW" : "P0_OVERFLOW");
  }
  if (moving_checks_ < 3) bench_.error(std::string(in_.name) + ": fewer than three flows moved under traffic");
  bench_.report("exact fill, percent of places", 100.0 * flows_.size() / places, "%");
  bench_.report("exact fill, stash high-water", stash_high_, "entries");
}

}  // namespace

// The transmit instance by default, because a fill of the receive instance runs for about
// 440,000 cycles; +fill=rx selects it
void test_exact_fill(Bench& bench) {
  bench.power_up();
  const std::string choice = bench.context->commandArgsPlusMatch("fill=");
  const int which = choice == "+fill=rx" ? kReceive : kTransmit;
  bench.watchdog = bench.cycle + 1000000;
  Instance& in = *bench.inst[which];
  FillRun run(bench, in);
  run.run();
  std::printf("%s: %llu results checked\n", in.name, static_cast<unsigned long long>(in.results));
}
