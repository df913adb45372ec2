// Top-level update stress test

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "dfc_defs.h"
#include "dfc_regs.h"
#include "tests_random.h"

namespace random_test {

namespace {

const char* const kOpNames[OP_COUNT] = {
    "burst",         "rule delete",   "burst into visible", "delete of missing",
    "segment replace", "spare swap",  "profile",            "default",
    "flow insert",   "region insert", "flow delete",        "LPM write",
    "LPM delete",    "range write",   "range delete",       "counter read",
    "counter clear", "meter config",  "meter read",         "RSS key",
    "RSS table",     "commit",        "bad opcode"};

// Class-code tables that no template of the policy selects, so their entries change no result
const int kFreeTables[] = {0, 3, 4, 5, 11};

// Commands kept queued on each ring, so the update slots never wait for the host
const size_t kQueued = 4;

const uint64_t kStressCycles = 30000;

}  // namespace

void RandomPolicy::stress_step(Side& side) {
  Instance& in = *side.in;
  Driver& d = *in.driver;
  // A commit holds every later command but invisible bursts for about a thousand cycles, so
  // it goes into one deck in three
  if (side.deck.empty()) {
    for (int op = 0; op < OP_COUNT; ++op)
      if (op != OP_COMMIT || side.decks % 3 == 0) side.deck.push_back(op);
    std::shuffle(side.deck.begin(), side.deck.end(), rng_);
    ++side.decks;
  }
  const int op = side.deck.back();
  side.deck.pop_back();
  in.flush_driver();
  const size_t before = in.ring.queue.size();
  const int stage = pick(in.stages);
  Managed& m = side.managed[static_cast<size_t>(stage)];
  const int segments = in.core.segments();

  switch (op) {
    case OP_BURST:
      add_rules(side, stage, chance(30) ? 1 : 2 + pick(16));
      ++side.bursts;
      break;
    case OP_RULE_DELETE: {
      std::vector<size_t> live;
      for (size_t i = 0; i < side.targets.size(); ++i)
        if (side.targets[i].live && side.targets[i].rule_id >= 0) live.push_back(i);
      if (live.empty()) break;
      Target& t = side.targets[live[static_cast<size_t>(pick(static_cast<int>(live.size())))]];
      d.delete_rule(t.rule_id);
      t.live = false;
      ++side.rule_deletes;
      break;
    }
    case OP_BURST_VISIBLE: {
      // One row over a live row of the managed segment is refused whole
      if (m.live_rows == 0) break;
      const std::vector<Pred> none;
      std::vector<Driver::Row> rows = d.rule_rows(m.stage, kManagedGroup, none, Action());
      d.write_rows(m.stage, m.live_segment, pick(static_cast<int>(m.live_rows)), rows);
      break;
    }
    case OP_DELETE_MISSING: {
      // The last physical segment is never written. An empty mask is refused as an argument.
      const int kind = pick(3);
      if (kind == 0)
        d.delete_rows(stage, segments - 1, rng_() | 1);
      else if (kind == 1)
        d.delete_rows(stage, pick(segments), 0);
      else
        d.delete_flow(stage, side.region_groups[static_cast<size_t>(stage)],
                      std::vector<uint8_t>(DEF_EX_SEL_N, static_cast<uint8_t>(rng_())));
      break;
    }
    case OP_SEGMENT_REPLACE:
      if (m.stale) {
        d.delete_rows(m.stage, m.free_segment,
                      m.stale_rows >= 64 ? ~uint64_t(0) : (uint64_t(1) << m.stale_rows) - 1);
        m.stale = false;
      } else {
        write_managed(side, m, true);
        ++side.replacements;
      }
      break;
    case OP_SPARE_SWAP: {
      // Swap the two spares, which are not searched, or name a position past the map
      if (chance(15)) {
        d.swap_segments(stage, segments, pick(segments));
        break;
      }
      const int other = m.spare == m.position + 1 ? m.position + 2 : m.position + 1;
      d.swap_segments(stage, m.spare, other);
      m.spare = other;
      break;
    }
    case OP_PROFILE: {
      // The same profile again, or a selector past the key space
      if (chance(15)) {
        Command c = make_command(DEF_OP_PROFILE, stage, 4, 0);
        c.beats[0].set(64, 4, pick(16));
        const int bit = DEF_PROF_BSEL + 8 * pick(DEF_EX_SEL_N);
        c.beats[1 + bit / 256].set(bit % 256, 8, 176 + pick(80));
        d.raw(c);
        break;
      }
      const std::vector<int>& list = side.groups[stage];
      const int g = list[static_cast<size_t>(pick(static_cast<int>(list.size())))];
      const GroupInfo& gi = side.group(stage, g);
      d.define_group(stage, g, gi.fields,
                     gi.exact_kind >= 0 ? exact_template(gi.exact_kind) : std::vector<ExField>(),
                     gi.exact_kind >= 0);
      break;
    }
    case OP_DEFAULT: {
      const std::vector<int>& list = side.groups[stage];
      const int g = list[static_cast<size_t>(pick(static_cast<int>(list.size())))];
      if (chance(15)) {
        // A jump back to the own stage is refused
        Action a = random_action(side, stage);
        a.jump_v = true;
        a.jump_stage = stage;
        Command c = make_command(DEF_OP_DEFAULT, stage, 1, 0);
        c.beats[0].set(64, 4, g);
        c.beats[0].set_bits(96, a.bits(), 0, 96);
        d.raw(c);
        break;
      }
      d.set_default(stage, g, random_action(side, stage));
      break;
    }
    case OP_FLOW_INSERT:
      if (!retry_refused_flow(side)) {
        const std::vector<int>& list = side.groups[stage];
        add_flow(side, stage, list[static_cast<size_t>(pick(static_cast<int>(list.size())))]);
      }
      break;
    case OP_REGION_INSERT:
      add_region_flow(side, stage);
      break;
    case OP_FLOW_DELETE: {
      std::vector<size_t> live;
      for (size_t i = 0; i < side.flows.size(); ++i)
        if (side.flows[i].live) live.push_back(i);
      if (live.empty()) break;
      Flow& f = side.flows[live[static_cast<size_t>(pick(static_cast<int>(live.size())))]];
      d.delete_flow(f.stage, f.group, f.values);
      if (d.out.back().expected.status == DEF_ST_OK) {
        f.live = false;
        if (f.group == side.region_groups[static_cast<size_t>(f.stage)])
          side.deleted_since_refusal = true;
      }
      ++side.flow_deletes;
      break;
    }
    case OP_LPM_WRITE:
    case OP_LPM_DELETE: {
      const int table = kFreeTables[pick(5)];
      const Field f = static_cast<Field>(table);
      const int width = field_info(f).width;
      Command c = make_command(op == OP_LPM_WRITE ? DEF_OP_LPM_WRITE : DEF_OP_LPM_DELETE, 0, 1, 0);
      c.beats[0].set(64, 4, chance(5) ? 12 + pick(4) : table);
      c.beats[0].set(72, 5, pick(DEF_LPM_ENTRIES));
      if (op == OP_LPM_WRITE) {
        c.beats[0].set(80, 8, chance(5) ? width + 1 : pick(width + 1));
        c.beats[0].set(88, 8, chance(5) ? 0 : 1 + pick((1 << field_info(f).class_width) - 1));
        c.beats[0].set(96, 64, rng_());
        if (width > 64) c.beats[0].set(160, 64, rng_());
      }
      post_command(side, c);
      break;
    }
    case OP_RANGE_WRITE:
    case OP_RANGE_DELETE: {
      Command c = make_command(op == OP_RANGE_WRITE ? DEF_OP_RNG_WRITE : DEF_OP_RNG_DELETE, 0, 1, 0);
      c.beats[0].set(64, 1, pick(2));
      c.beats[0].set(72, 4, pick(16));
      if (op == OP_RANGE_WRITE) {
        const uint16_t low = static_cast<uint16_t>(rng_());
        const uint16_t high = chance(10) ? static_cast<uint16_t>(rng_())
                                         : static_cast<uint16_t>(low + pick(0x10000 - low));
        c.beats[0].set(80, 8, chance(5) ? 32 * pick(2) : 1 + pick(31));
        c.beats[0].set(96, 16, low);
        c.beats[0].set(112, 16, high);
      }
      post_command(side, c);
      break;
    }
    case OP_COUNTER_READ:
    case OP_COUNTER_CLEAR: {
      const int bank = pick(4);
      const int index = chance(80) ? side.counters[bank][static_cast<size_t>(pick(kCounterPool))]
                                   : pick(kCounters);
      post_command(side, cnt_read_command(bank, index, op == OP_COUNTER_CLEAR));
      ++side.reads;
      break;
    }
    case OP_METER_CONFIG: {
      MeterConfig cfg;
      cfg.enable = !chance(20);
      cfg.aware = chance(50);
      cfg.drop_red = chance(50);
      cfg.cir = static_cast<uint32_t>(rng_());
      cfg.pir = static_cast<uint32_t>(rng_());
      cfg.cbs = chance(10) ? 0 : static_cast<uint32_t>(1 + pick(100000));
      cfg.pbs = static_cast<uint32_t>(1 + pick(100000));
      write_meter(side, any_meter(side), chance(50) ? cfg : line_rate_meter());
      break;
    }
    case OP_METER_READ: {
      // Or one with an index bit past 1,023 set, which is refused
      if (chance(10)) {
        Command c = mtr_read_command(any_meter(side), chance(50));
        c.beats[0].set(DEF_CMD_MTR_METER + 10 + pick(6), 1, 1);
        post_command(side, c);
        break;
      }
      read_meter(side, any_meter(side), chance(50));
      break;
    }
    case OP_RSS_KEY: {
      uint8_t key[kRssKeyBytes];
      for (uint8_t& k : key) k = static_cast<uint8_t>(rng_());
      const int type = chance(10) ? 16 << pick(4) : pick(16);
      post_command(side, rss_key_command(side.contexts[static_cast<size_t>(pick(5))], type, key));
      break;
    }
    case OP_RSS_TABLE: {
      int queues[16];
      for (int& q : queues) q = pick(4096);
      const int first = chance(10) ? 1 + pick(kRssEntries - 1) : 16 * pick(8);
      post_command(side, rss_table_command(side.contexts[static_cast<size_t>(pick(5))], first, queues));
      break;
    }
    case OP_COMMIT: {
      const int kind = pick(10);
      commit(side, kind < 7 ? 2 : kind < 9 ? 1 : 0);
      break;
    }
    default: {
      Command c = make_command(chance(50) ? 0x7E : DEF_OP_NOP, 0, 1, 0);
      d.raw(c);
      break;
    }
  }

  in.flush_driver();
  for (size_t i = before; i < in.ring.queue.size(); ++i) {
    side.op_of_tag[in.ring.queue[i].tag] = op;
    if (in.ring.queue[i].expected.status != DEF_ST_OK) ++side.op_errors[op];
  }
  ++side.ops[op];
  if (side.last_op >= 0) side.pair_seen[side.last_op][op] = true;
  side.last_op = op;
}

void RandomPolicy::stress_report() {
  for (int w = 0; w < 2; ++w) {
    const Side& side = side_[w];

    // Cycles from one completion to the next, charged to the later command's operation
    uint64_t busy[OP_COUNT] = {};
    std::vector<std::pair<uint64_t, int>> done;
    for (const auto& entry : side.in->completion_cycle) {
      auto op = side.op_of_tag.find(entry.first);
      if (op != side.op_of_tag.end()) done.push_back({entry.second, op->second});
    }
    std::sort(done.begin(), done.end());
    for (size_t i = 1; i < done.size(); ++i)
      busy[done[i].second] += done[i].first - done[i - 1].first;

    int pairs = 0;
    for (int a = 0; a < OP_COUNT; ++a)
      for (int b = 0; b < OP_COUNT; ++b) pairs += side.pair_seen[a][b];
    std::printf("%s: %llu commands completed, %d of %d ordered pairs of operations seen\n",
                side.in->name, static_cast<unsigned long long>(side.in->ring.completions), pairs,
                OP_COUNT * OP_COUNT);
    for (int op = 0; op < OP_COUNT; ++op) {
      std::printf("  %-18s %6llu, %llu refused as expected, %llu cycles\n", kOpNames[op],
                  static_cast<unsigned long long>(side.ops[op]),
                  static_cast<unsigned long long>(side.op_errors[op]),
                  static_cast<unsigned long long>(busy[op]));
      if (!side.ops[op]) bench_.error(std::string(side.in->name) + ": no " + kOpNames[op] + " was sent");
    }
  }
}

void RandomPolicy::run_stress() {
  bench_.watchdog = 400000;
  setup(0.1, false);

  // Every kind of command, queued back to back on both rings under line-rate traffic
  std::printf("update stress for %llu cycles from cycle %llu\n",
              static_cast<unsigned long long>(kStressCycles),
              static_cast<unsigned long long>(bench_.cycle));
  const uint64_t end = bench_.cycle + kStressCycles;
  while (bench_.cycle < end) {
    for (int w = 0; w < 2; ++w)
      while (side_[w].in->ring.queue.size() < kQueued) stress_step(side_[w]);
    run_for(1);
  }
  final_checks();
  stress_report();
}

}  // namespace random_test
