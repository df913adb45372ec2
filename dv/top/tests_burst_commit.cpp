// Bursts queued behind a commit

#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "dfc_defs.h"
#include "dfc_regs.h"

namespace {

const int kGroup = 5;
const int kStage = 0;
const int kRulesPerBurst = 4;
const uint32_t kDefaultMark = 0xDEF;
const int kSweep = 12;

// Rule i of a burst matches destination port first_port + i
struct BurstSpec {
  const char* name;
  int segment;
  int first_port;
  uint32_t first_mark;
  int rules;
};

const BurstSpec kP = {"P", 0, 1000, 0x100, kRulesPerBurst};
const BurstSpec kQ = {"Q", 1, 2000, 0x200, kRulesPerBurst};
const BurstSpec kB = {"B", 2, 3000, 0x300, kRulesPerBurst};
const BurstSpec kC = {"C", 1, 4000, 0x400, 1};

uint64_t ns_at(const Bench& bench, uint64_t cycle) {
  return static_cast<uint64_t>(static_cast<int64_t>(bench.time_base + cycle * 3125 / 1000) +
                               bench.time_adjust);
}

std::vector<WildcardRule> rules_of(const BurstSpec& s) {
  std::vector<WildcardRule> r;
  for (int i = 0; i < s.rules; ++i) {
    Action a = queue_action(static_cast<int>(s.first_mark) + i);
    a.mark_v = true;
    a.mark = s.first_mark + static_cast<uint32_t>(i);
    r.push_back({i, static_cast<uint64_t>(s.segment * 64 + i),
                 {pred_value(F_DPORT, static_cast<uint64_t>(s.first_port + i), 0xFFFF)}, a});
  }
  return r;
}

// One run of the sequence
struct Variant {
  bool prelude;     // P, Q and a NOP ahead of the commit
  bool follower;    // C streamed right behind B
  int pad;          // further NOPs ahead of the commit
  int target_k;     // cycles from B's last beat to the commit completion, -1 to calibrate
};

struct Observed {
  std::map<int, Bits> completions;  // by tag
  std::map<int, uint64_t> cycles;   // by tag
};

// Per-instance state of one run
struct Lane {
  Instance* in = nullptr;
  Observed seen;
  int commit_tag = 0;
  int burst_tag = 0;
  int burst_beats = 0;
  int follower_tag = 0;
  int repeat_tag = 0;
  int delete_tag = 0;
  int second_commit_tag = 0;
  uint64_t release_at = 0;  // cycle in which B's last beat is offered, 0 to hold it
  uint64_t last_beat = 0;   // cycle in which B's last beat was taken
  std::map<int, uint32_t> want_mark;  // by frame id
  std::map<int, int> frame_port;      // destination port by frame id
  std::vector<std::string> hits;
};

class BurstCommitTest {
 public:
  explicit BurstCommitTest(Bench& bench) : bench_(bench) {}
  void run();

 private:
  Bench& bench_;
  Lane lane_[2];
  uint64_t start_ = 0;  // first cycle after both resets
  uint64_t calibrated_[2] = {0, 0};  // commit completion, cycles after the commit was queued

  void observe();
  void step_watched();
  bool rings_idle_now() const;
  bool drained_now() const;
  bool wait_watched(const std::function<bool()>& done, uint64_t limit, const char* what);
  void reset_both();
  void emit_burst(Lane& lane, const BurstSpec& s, int* tag);
  int status_of(const Lane& lane, int tag, const char* what);
  void send_frames(bool second_phase, bool prelude, bool follower);
  void print_completions(const Lane& lane) const;
  bool run_once(const Variant& v, int* achieved_k);
};

// Note each completion as it is offered, which the bench then takes with tready high
void BurstCommitTest::observe() {
  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    InstancePins& pins = lane.in->pins;
    if (lane.in->in_reset || !*pins.cpl_tvalid) continue;
    Bits got(256);
    for (int i = 0; i < 8; ++i) got.set_word(i, (*pins.cpl_tdata)[i]);
    const int tag = static_cast<int>(got.get(DFC_CPL_TAG, 16));
    if (!lane.seen.completions.count(tag)) {
      lane.seen.completions[tag] = got;
      lane.seen.cycles[tag] = bench_.cycle;
    }
  }
}

void BurstCommitTest::step_watched() {
  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    RingModel& ring = lane.in->ring;

    // Hold B's last beat until its cycle
    const bool b_front = !ring.queue.empty() && ring.queue.front().tag == lane.burst_tag;
    if (b_front && ring.beats_taken() == lane.burst_beats - 1 && !ring.presenting()) {
      const bool release = lane.release_at && bench_.cycle >= lane.release_at;
      ring.valid_percent = release ? 100 : 0;
    } else {
      ring.valid_percent = 100;
    }
  }
  observe();
  const uint64_t now = bench_.cycle;
  bool b_pending[2];
  for (int w = 0; w < 2; ++w) {
    RingModel& ring = lane_[w].in->ring;
    b_pending[w] = !ring.queue.empty() && ring.queue.front().tag == lane_[w].burst_tag &&
                   ring.beats_taken() == lane_[w].burst_beats - 1;
  }
  bench_.step();
  for (int w = 0; w < 2; ++w) {
    RingModel& ring = lane_[w].in->ring;
    if (b_pending[w] && (ring.queue.empty() || ring.queue.front().tag != lane_[w].burst_tag))
      lane_[w].last_beat = now;
  }
}

bool BurstCommitTest::rings_idle_now() const {
  return lane_[0].in->ring.idle() && lane_[1].in->ring.idle();
}

bool BurstCommitTest::drained_now() const {
  for (const Lane& lane : lane_) {
    const Instance& in = *lane.in;
    if (!in.ring.idle() || !in.mac[0].idle() || !in.mac[1].idle() || !in.expected.empty() ||
        in.ingress.waiting(0) || in.ingress.waiting(1) || in.ingress.capturing(0) ||
        in.ingress.capturing(1))
      return false;
  }
  return true;
}

bool BurstCommitTest::wait_watched(const std::function<bool()>& done, uint64_t limit,
                                   const char* what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    step_watched();
  }
  bench_.error(std::string("timed out waiting for ") + what);
  return false;
}

// Reset both instances from a cycle on an 8-cycle boundary, so the time bus repeats its steps
void BurstCommitTest::reset_both() {
  while (bench_.cycle % 8) bench_.step();
  for (int w = 0; w < 2; ++w) {
    bench_.inst[w]->ring.queue.clear();
    bench_.reset_instance(w, 16);
  }
  start_ = bench_.cycle;
  for (int w = 0; w < 2; ++w) {
    lane_[w] = Lane();
    lane_[w].in = bench_.inst[w].get();
    for (int p = 0; p < 2; ++p) bench_.set_port_config(w, p, kGroup, 40 + p);
  }
}

void BurstCommitTest::emit_burst(Lane& lane, const BurstSpec& s, int* tag) {
  Driver& d = *lane.in->driver;
  std::vector<Driver::Row> rows;
  for (const WildcardRule& r : rules_of(s)) {
    const std::vector<Driver::Row> more = d.rule_rows(kStage, kGroup, r.preds, r.action);
    rows.insert(rows.end(), more.begin(), more.end());
  }
  if (static_cast<int>(rows.size()) != s.rules)
    bench_.error(std::string(lane.in->name) + ": burst " + s.name + " needs more rows than rules");
  d.write_rows(kStage, s.segment, 0, rows);
  const Command& c = d.out.back();

  // Check the header against the command table
  const Bits& h = c.beats[0];
  if (h.get(DFC_CMD_OPCODE, 8) != DFC_OP_WC_BURST ||
      h.get(DFC_CMD_BEATS, 8) != static_cast<uint64_t>(DFC_BEATS_BURST(s.rules)) ||
      h.get(DFC_ARG_WC_SEGMENT, 5) != static_cast<uint64_t>(s.segment) ||
      h.get(DFC_ARG_WC_FIRST, 6) != 0 || h.get(DFC_ARG_WC_COUNT, 7) != static_cast<uint64_t>(s.rules) ||
      c.beats.size() != static_cast<size_t>(DFC_BEATS_BURST(s.rules)))
    bench_.error(std::string(lane.in->name) + ": burst " + s.name + " header differs from the spec");
  *tag = c.tag;
}

// Status of a completion seen on m_cpl, checked against the bench's own record
int BurstCommitTest::status_of(const Lane& lane, int tag, const char* what) {
  const auto it = lane.seen.completions.find(tag);
  const auto bench_cycle = lane.in->completion_cycle.find(tag);
  if (it == lane.seen.completions.end() || bench_cycle == lane.in->completion_cycle.end()) {
    bench_.error(std::string(lane.in->name) + ": no completion for " + what);
    return -1;
  }
  if (bench_cycle->second != lane.seen.cycles.at(tag))
    bench_.error(std::string(lane.in->name) + ": completion of " + what +
                 " observed in another cycle than the handshake");
  return static_cast<int>(it->second.get(DFC_CPL_STATUS, 8));
}

void BurstCommitTest::print_completions(const Lane& lane) const {
  std::map<uint64_t, int> order;
  for (const auto& c : lane.seen.cycles) order[c.second] = c.first;
  std::printf("%s:   completions (tag opcode status, cycles after the resets):", lane.in->name);
  int n = 0;
  for (const auto& o : order) {
    const Bits& got = lane.seen.completions.at(o.second);
    std::printf("%s%d 0x%02x %d @%llu", n++ % 6 ? "; " : "\n      ", o.second,
                static_cast<unsigned>(got.get(DFC_CPL_OPCODE, 8)),
                static_cast<unsigned>(got.get(DFC_CPL_STATUS, 8)),
                static_cast<unsigned long long>(o.first - start_));
  }
  std::printf("\n");
}

// Frames on every rule value, with the mark the specification gives for the phase
void BurstCommitTest::send_frames(bool second_phase, bool prelude, bool follower) {
  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    std::vector<std::pair<int, uint32_t>> ports;
    for (const BurstSpec* s : {&kP, &kQ, &kB})
      for (int i = 0; i < s->rules; ++i) {
        uint32_t mark = kDefaultMark;
        if (s == &kB ? second_phase : prelude) mark = s->first_mark + static_cast<uint32_t>(i);
        ports.push_back({s->first_port + i, mark});
      }
    if (follower)
      ports.push_back({kC.first_port, second_phase && !prelude ? kC.first_mark : kDefaultMark});
    ports.push_back({6000, kDefaultMark});
    int port = 0;
    for (const auto& pm : ports) {
      const Frame f = bench_.make_frame(tcp_v4(0x0A000001, 0x0A010203, 1234,
                                               static_cast<uint16_t>(pm.first)));
      lane.want_mark[f.id] = pm.second;
      lane.frame_port[f.id] = pm.first;
      lane.in->send(f, port);
      port ^= 1;
    }
  }
}

// One reset, prelude, commit and B; returns false when B's timing was not reached
bool BurstCommitTest::run_once(const Variant& v, int* achieved_k) {
  reset_both();
  const int errors_before = bench_.errors;

  // Group profile and default, then the prelude bursts back to back
  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    Driver& d = *lane.in->driver;
    d.define_group(kStage, kGroup, {F_DPORT}, {}, false);
    d.set_default(kStage, kGroup, mark_action(kDefaultMark));
    if (v.prelude) {
      int tag = 0;
      emit_burst(lane, kP, &tag);
      emit_burst(lane, kQ, &tag);
      d.nop();
      std::vector<WildcardRule> shadow = rules_of(kP);
      const std::vector<WildcardRule> q = rules_of(kQ);
      shadow.insert(shadow.end(), q.begin(), q.end());
      d.shadow.stages[kStage][kGroup].rules = shadow;
    }
    for (int i = 0; i < v.pad; ++i) d.nop();
    lane.in->flush_driver();
    lane.in->on_result = [this, w](const Expected& e, const Result& got) {
      Lane& l = lane_[w];
      const auto it = l.want_mark.find(e.frame_id);
      if (it == l.want_mark.end()) return;
      const uint32_t mark = got.mark_v ? got.mark : 0;
      char line[120];
      std::snprintf(line, sizeof line, "dport %d mark 0x%x epoch %d", l.frame_port[e.frame_id],
                    mark, got.epoch);
      l.hits.push_back(line);
      if (!got.mark_v || got.mark != it->second) {
        char msg[160];
        std::snprintf(msg, sizeof msg, "%s: frame to dport %d got mark 0x%x, the spec gives 0x%x",
                      l.in->name, l.frame_port[e.frame_id], mark, it->second);
        bench_.error(msg);
      }
    };
  }
  wait_watched([&] { return rings_idle_now(); }, 4000, "the prelude");

  // Commit 2 us ahead, then B with its last beat held, and C behind it
  const uint64_t commit_cycle = bench_.cycle;
  const uint64_t t = ns_at(bench_, commit_cycle) + 2000;
  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    Driver& d = *lane.in->driver;
    d.commit(t);
    lane.commit_tag = d.out.back().tag;
    emit_burst(lane, kB, &lane.burst_tag);
    lane.burst_beats = DFC_BEATS_BURST(kB.rules);
    std::vector<WildcardRule> shadow = d.shadow.stages[kStage][kGroup].rules;
    const std::vector<WildcardRule> b = rules_of(kB);
    shadow.insert(shadow.end(), b.begin(), b.end());
    d.shadow.stages[kStage][kGroup].rules = shadow;
    if (v.follower) {
      emit_burst(lane, kC, &lane.follower_tag);
      if (!v.prelude) {
        const std::vector<WildcardRule> c = rules_of(kC);
        shadow.insert(shadow.end() - kB.rules, c.begin(), c.end());
        d.shadow.stages[kStage][kGroup].rules = shadow;
      }
    }
    if (v.target_k >= 0) lane.release_at = commit_cycle + calibrated_[w] - v.target_k;
    lane.in->flush_driver();
  }

  // Calibration holds B until the commit completes
  if (v.target_k < 0) {
    wait_watched(
        [&] {
          for (int w = 0; w < 2; ++w) {
            Lane& lane = lane_[w];
            if (!lane.release_at && lane.seen.completions.count(lane.commit_tag))
              lane.release_at = bench_.cycle + 4;
          }
          return rings_idle_now();
        },
        8000, "the commit and B");
  } else {
    wait_watched([&] { return rings_idle_now(); }, 8000, "the commit and B");
  }

  // Statuses of the commit, B and C
  bool timing_ok = true;
  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    const int commit_status = status_of(lane, lane.commit_tag, "the commit");
    const int b_status = status_of(lane, lane.burst_tag, "B");
    const int c_status = v.follower ? status_of(lane, lane.follower_tag, "C") : -2;
    const uint64_t done = lane.seen.cycles.count(lane.commit_tag) ? lane.seen.cycles[lane.commit_tag] : 0;
    const long k = static_cast<long>(done) - static_cast<long>(lane.last_beat);
    achieved_k[w] = static_cast<int>(k);
    if (v.target_k < 0) calibrated_[w] = done - commit_cycle;
    std::printf("%s: commit queued in cycle %llu (T %llu ns), B's last beat taken in cycle %llu, "
                "commit completion in cycle %llu, k %ld (aimed at %d)\n",
                lane.in->name, static_cast<unsigned long long>(commit_cycle),
                static_cast<unsigned long long>(t), static_cast<unsigned long long>(lane.last_beat),
                static_cast<unsigned long long>(done), k, v.target_k);
    std::printf("%s:   completions: commit status %d, B status %d", lane.in->name, commit_status,
                b_status);
    if (v.follower) std::printf(", C status %d", c_status);
    std::printf("\n");
    if (commit_status != DFC_ST_OK) bench_.error(std::string(lane.in->name) + ": commit not OK");
    if (b_status != DFC_ST_OK) bench_.error(std::string(lane.in->name) + ": B not OK");
    if (v.follower && v.prelude && c_status != DFC_ST_VISIBLE)
      bench_.error(std::string(lane.in->name) + ": C into visible rules not VISIBLE");
    if (v.follower && !v.prelude && c_status != DFC_ST_OK)
      bench_.error(std::string(lane.in->name) + ": C into invisible rules not OK");
    if (v.target_k >= 0 && k != v.target_k) timing_ok = false;
  }
  if (v.target_k < 0) {
    for (int w = 0; w < 2; ++w) {
      print_completions(lane_[w]);
      lane_[w].in->on_result = nullptr;
    }
    return true;
  }

  // Before any further commit only P and Q hit, and C changed nothing
  send_frames(false, v.prelude, v.follower);

  // A commit after those frames shows B's actions
  const uint64_t t2 = ns_at(bench_, bench_.cycle) + 600;
  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    lane.in->driver->commit(t2);
    lane.second_commit_tag = lane.in->driver->out.back().tag;
    lane.in->flush_driver();
  }
  wait_watched(
      [&] {
        return lane_[0].seen.completions.count(lane_[0].second_commit_tag) &&
               lane_[1].seen.completions.count(lane_[1].second_commit_tag);
      },
      4000, "the second commit");
  send_frames(true, v.prelude, v.follower);

  // The same burst again must be refused, and a delete finds B's rules visible in the shadow
  // epoch
  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    Driver& d = *lane.in->driver;
    emit_burst(lane, kB, &lane.repeat_tag);
    d.delete_rows(kStage, kB.segment, (1u << kB.rules) - 1);
    lane.delete_tag = d.out.back().tag;
    std::vector<WildcardRule> shadow = d.shadow.stages[kStage][kGroup].rules;
    shadow.resize(shadow.size() - static_cast<size_t>(kB.rules));
    d.shadow.stages[kStage][kGroup].rules = shadow;
    lane.in->flush_driver();
  }
  wait_watched([&] { return drained_now(); }, 4000, "the frames, the repeated B and the delete");

  for (int w = 0; w < 2; ++w) {
    Lane& lane = lane_[w];
    const int repeat_status = status_of(lane, lane.repeat_tag, "the repeated B");
    const int commit2_status = status_of(lane, lane.second_commit_tag, "the second commit");
    const int delete_status = status_of(lane, lane.delete_tag, "the delete");
    std::printf("%s:   then: second commit status %d, repeated B status %d, delete status %d\n",
                lane.in->name, commit2_status, repeat_status, delete_status);
    if (repeat_status != DFC_ST_VISIBLE)
      bench_.error(std::string(lane.in->name) + ": repeated B not VISIBLE");
    if (commit2_status != DFC_ST_OK) bench_.error(std::string(lane.in->name) + ": second commit not OK");
    if (delete_status != DFC_ST_OK) bench_.error(std::string(lane.in->name) + ": delete of B not OK");
    print_completions(lane);
    std::printf("%s:   hits:", lane.in->name);
    for (size_t i = 0; i < lane.hits.size(); ++i)
      std::printf("%s%s", i % 4 ? "; " : "\n      ", lane.hits[i].c_str());
    std::printf("\n");
    if (lane.hits.size() != lane.want_mark.size())
      bench_.error(std::string(lane.in->name) + ": a frame got no result");
    lane.in->on_result = nullptr;
  }
  std::printf("run %s: %s\n", v.target_k < 0 ? "calibration" : ("k " + std::to_string(v.target_k)).c_str(),
              bench_.errors == errors_before ? "pass" : "FAIL");
  return timing_ok;
}

void BurstCommitTest::run() {
  bench_.power_up();
  bench_.watchdog = bench_.cycle + 200000;
  for (int w = 0; w < 2; ++w) lane_[w].in = bench_.inst[w].get();

  // Seeds 1 to 4 line the engine up with P, Q and a NOP, stream C behind B and share the sweep
  // to keep each run short. Seeds 5 to 9 sweep every k with parts left out or NOPs added.
  struct Plan {
    bool prelude;
    bool follower;
    int pad;
    int first_k;
    int last_k;
  };
  static const Plan plans[9] = {{true, true, 0, 0, 3},        {true, true, 0, 4, 6},
                                {true, true, 0, 7, 9},        {true, true, 0, 10, kSweep},
                                {false, false, 0, 0, kSweep}, {true, false, 0, 0, kSweep},
                                {false, true, 0, 0, kSweep},  {true, true, 1, 0, kSweep},
                                {false, true, 3, 0, kSweep}};
  const Plan& plan = plans[(bench_.seed + 8) % 9];
  Variant v;
  v.prelude = plan.prelude;
  v.follower = plan.follower;
  v.pad = plan.pad;
  const int first_k = plan.first_k;
  const int last_k = plan.last_k;
  std::printf("%s P, Q and NOP ahead of the commit, %d more NOPs, %s C behind B, k from %d to %d\n",
              v.prelude ? "with" : "without", v.pad, v.follower ? "with" : "without", first_k,
              last_k);

  // Calibrate the commit completion with B held until after it
  int achieved[2];
  v.target_k = -1;
  run_once(v, achieved);
  for (int w = 0; w < 2; ++w)
    std::printf("%s: commit completes %llu cycles after it is queued\n", bench_.inst[w]->name,
                static_cast<unsigned long long>(calibrated_[w]));

  // Sweep B's last beat over the cycles before the commit completion
  std::vector<std::string> missed;
  std::vector<std::string> failed;
  for (int k = first_k; k <= last_k; ++k) {
    v.target_k = k;
    const int errors_before = bench_.errors;
    if (!run_once(v, achieved))
      for (int w = 0; w < 2; ++w)
        if (achieved[w] != k)
          missed.push_back(std::string(bench_.inst[w]->name) + " k " + std::to_string(k) +
                           " (got " + std::to_string(achieved[w]) + ")");
    if (bench_.errors != errors_before) failed.push_back(std::to_string(k));
  }
  for (const std::string& m : missed) bench_.error("B's last beat missed its cycle: " + m);
  std::printf("sweep: %zu of %d k values failed", failed.size(), last_k - first_k + 1);
  for (const std::string& k : failed) std::printf(" %s", k.c_str());
  std::printf("\n");

  for (int w = 0; w < 2; ++w) bench_.check_stats(w);
}

}  // namespace

bool run_burst_commit_test(Bench& bench, const std::string& name) {
  if (name != "burst_behind_commit_sweep") return false;
  BurstCommitTest test(bench);
  test.run();
  return true;
}
