// Top-level tests at the table sizes of the harness

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "dfc_defs.h"
#include "dfc_regs.h"
#include "tests_post.h"

namespace {

const uint32_t kLpmBase = 0x0A000001;  // 10.0.0.1, one host address per LPM entry
const uint32_t kFlowBase = 0x0B000000;
const int kRangeBase[2] = {1000, 3000};
const int kRangeStep = 100;
const int kRangeWidth = 50;
const int kHashAll = kHashIpv4 | kHashIpv6 | kHashL4;

std::vector<ExField> five_tuple() {
  return {{DEF_HV_OUTER + DEF_L_L3INFO, 1, 0x03},   {DEF_HV_OUTER + DEF_L_SRC + 12, 4, 0xFF},
          {DEF_HV_OUTER + DEF_L_DST + 12, 4, 0xFF}, {DEF_HV_OUTER + DEF_L_PROTO, 1, 0xFF},
          {DEF_HV_OUTER + DEF_L_SPORT, 2, 0xFF},    {DEF_HV_OUTER + DEF_L_DPORT, 2, 0xFF},
          {DEF_HV_OUTER + DEF_L_L4TYPE, 1, 0xFF}};
}

std::vector<uint8_t> tuple_of(uint32_t src, uint32_t dst, uint16_t sport, uint16_t dport) {
  return {1u << DEF_L3I_IPV4,
          static_cast<uint8_t>(src >> 24),
          static_cast<uint8_t>(src >> 16),
          static_cast<uint8_t>(src >> 8),
          static_cast<uint8_t>(src),
          static_cast<uint8_t>(dst >> 24),
          static_cast<uint8_t>(dst >> 16),
          static_cast<uint8_t>(dst >> 8),
          static_cast<uint8_t>(dst),
          17,
          static_cast<uint8_t>(sport >> 8),
          static_cast<uint8_t>(sport),
          static_cast<uint8_t>(dport >> 8),
          static_cast<uint8_t>(dport),
          DEF_L4_UDP};
}

struct Flow {
  int stage;
  int group;
  uint32_t src;
  uint32_t dst;
  uint16_t sport;
  uint16_t dport;
  int port;
};

// What traffic each instance is given, and what its policy names
struct Plan {
  int last_group = 0;
  std::vector<Flow> flows;
  std::vector<CounterId> counters;
  std::vector<int> meters;
  std::vector<int> contexts;
  int range_rows = 0;
};

const char* status_name(int status) {
  static const char* const names[8] = {"OK",      "BAD_OPCODE", "BAD_BEATS", "BAD_ARG",
                                       "VISIBLE", "EXISTS",     "MISSING",   "STASH_FULL"};
  return status >= 0 && status < 8 ? names[status] : "unknown";
}

int range_low(int field, int entry) { return kRangeBase[field] + kRangeStep * entry; }

// Check that the model gives the last command the status that the specification gives it
void expect_last(Bench& bench, Instance& in, int want, const std::string& what) {
  const Command& sent = in.driver->out.back();
  if (sent.expected.status != want)
    bench.error(std::string(in.name) + ": the model gives " + status_name(sent.expected.status) +
                " for " + what + ", the specification " + status_name(want));
  in.flush_driver();
}

// Send a raw command whose status the specification gives, and check the model agrees
void command(Bench& bench, Instance& in, Command c, int want, const std::string& what) {
  c.what = what;
  in.driver->raw(c);
  const Command& sent = in.driver->out.back();
  if (sent.expected.status != want)
    bench.error(std::string(in.name) + ": the model gives " + status_name(sent.expected.status) +
                " for " + what + ", the specification " + status_name(want));
  in.post.note_command(sent, bench.cycle);
  in.flush_driver();
}

Command default_command(int stage, int group, const Action& a) {
  Command c = make_command(DEF_OP_DEFAULT, stage, 1, 0);
  c.beats[0].set(64, 4, static_cast<uint64_t>(group));
  c.beats[0].set_bits(96, a.bits(), 0, 96);
  return c;
}

Command lpm_command(bool write, int table, int entry, uint32_t value, int length, int cls) {
  Command c = make_command(write ? DEF_OP_LPM_WRITE : DEF_OP_LPM_DELETE, 0, 1, 0);
  c.beats[0].set(64, 4, static_cast<uint64_t>(table));
  c.beats[0].set(72, 5, static_cast<uint64_t>(entry));
  if (write) {
    c.beats[0].set(80, 8, static_cast<uint64_t>(length));
    c.beats[0].set(88, 8, static_cast<uint64_t>(cls));
    c.beats[0].set(96, 32, value);
  }
  return c;
}

Command range_command(bool write, int field, int entry, int cls, int low, int high) {
  Command c = make_command(write ? DEF_OP_RNG_WRITE : DEF_OP_RNG_DELETE, 0, 1, 0);
  c.beats[0].set(64, 1, static_cast<uint64_t>(field));
  c.beats[0].set(72, 4, static_cast<uint64_t>(entry));
  if (write) {
    c.beats[0].set(80, 8, static_cast<uint64_t>(cls));
    c.beats[0].set(96, 16, static_cast<uint64_t>(low));
    c.beats[0].set(112, 16, static_cast<uint64_t>(high));
  }
  return c;
}

// One rule of a burst, for a group that no header of these tests reaches in stage 0
Command burst_command(int stage, int segment, int first, const Action& a) {
  const int group = 2;
  Command c = make_command(DEF_OP_WC_BURST, stage, 3, 0);
  c.beats[0].set(64, 5, static_cast<uint64_t>(segment));
  c.beats[0].set(72, 6, static_cast<uint64_t>(first));
  c.beats[0].set(80, 7, 1);
  c.beats[1].set(0, 4, 0xA);
  c.beats[1].set(92, 4, static_cast<uint64_t>(group));
  c.beats[1].set(96, 4, 0xF);
  c.beats[1].set(96 + 92, 4, 0xF);
  c.beats[2].set_bits(0, a.bits(), 0, 96);
  return c;
}

Command insert_command(Driver& d, int stage, int group, const std::vector<uint8_t>& tuple,
                       const Action& a) {
  const Bits key = d.flow_key(stage, group, tuple);
  Command c = make_command(DEF_OP_EX_INSERT, stage, 2, 0);
  c.beats[0].set_bits(64, key, 0, 192);
  c.beats[1].set_bits(0, key, 192, 128);
  c.beats[1].set_bits(128, a.bits(), 0, 96);
  return c;
}

Command counter_read(int bank, int index, bool clear) {
  Command c = cnt_read_command(bank, 0, clear);
  c.beats[0].set(72, 12, static_cast<uint64_t>(index));
  return c;
}

Command meter_write(int meter_index, const MeterConfig& cfg) {
  Command c = mtr_config_command(0, cfg);
  c.beats[0].set(64, 16, static_cast<uint64_t>(meter_index));
  return c;
}

Command meter_read(int meter_index, bool config) {
  Command c = mtr_read_command(0, config);
  c.beats[0].set(64, 16, static_cast<uint64_t>(meter_index));
  return c;
}

Command rss_key(std::mt19937_64& rng, int context) {
  uint8_t key[kRssKeyBytes];
  for (uint8_t& b : key) b = static_cast<uint8_t>(rng());
  return rss_key_command(context, kHashAll, key);
}

Command rss_table(std::mt19937_64& rng, int context, int first) {
  int queues[16];
  for (int& q : queues) q = static_cast<int>(rng() % 4096);
  return rss_table_command(context, first, queues);
}

// Nibble selectors 0 to 3 take the class codes of both port range fields
Command range_profile(int stage, int group) {
  Bits prof(768);
  for (int k = 0; k < 4; ++k)
    prof.set(DEF_PROF_NSEL + DEF_WC_SEL_W * k, DEF_WC_SEL_W,
             static_cast<uint64_t>(2 * (DEF_SFV_CLS + DEF_CLS_SPORT) + k));
  Command c = make_command(DEF_OP_PROFILE, stage, 4, 0);
  c.beats[0].set(64, 4, static_cast<uint64_t>(group));
  for (int b = 0; b < 3; ++b) c.beats[1 + b].set_bits(0, prof, 256 * b, 256);
  return c;
}

Driver::Row range_row(int group, int field, int cls, const Action& a) {
  Driver::Row r;
  r.value.set(8 * field, 8, static_cast<uint64_t>(cls));
  r.mask.set(8 * field, 8, 0x1F);
  r.value.set(92, 4, static_cast<uint64_t>(group));
  r.mask.set(92, 4, 0xF);
  r.action = a;
  return r;
}

Action with_mark(Action a, uint32_t mark) {
  a.mark_v = true;
  a.mark = mark;
  return a;
}

// The policy every test starts from. Every size is used up to its last entry.
void load_plan(Bench& bench, Instance& in, Plan& plan) {
  Driver& d = *in.driver;
  const Sizes& z = in.sizes;
  const bool rx = in.which == kReceive;
  const int last = z.groups - 1;
  plan.last_group = last;
  std::printf(
      "%s: loading the policy (%d groups, %d LPM entries, %d range entries, %d counters, "
      "%d meters, %d RSS contexts, %d rules, %d buckets)\n",
      in.name, z.groups, z.lpm_entries, z.rng_entries, z.counters, z.meters, z.rss_contexts,
      z.wc_rules, z.ex_buckets);

  // Meters, RSS contexts and port configuration
  plan.meters = {0, z.meters - 1};
  issue(bench, in, mtr_config_command(0, meter(0.5, 2.0, 3000, 6000, false, false)));
  issue(bench, in, meter_write(z.meters - 1, meter(1.0, 4.0, 2000, 9000, false, true)));
  plan.contexts = {0, z.rss_contexts - 1};
  for (int context : plan.contexts) {
    issue(bench, in, rss_key(bench.rng, context));
    for (int first = 0; first < kRssEntries; first += 16)
      issue(bench, in, rss_table(bench.rng, context, first));
  }
  bench.set_port_config(in.which, 0, 0, 17);
  bench.set_port_config(in.which, 1, last, 21);

  // Group 0 of stage 0: one rule per LPM entry of the IPv4 source table and exact flows
  d.define_group(0, 0, {F_V4_SRC, F_DPORT, F_L4TYPE}, five_tuple(), true);
  for (int e = 0; e < z.lpm_entries; ++e)
    d.declare_prefix(F_V4_SRC, u128(kLpmBase + static_cast<uint32_t>(e)), 32);
  auto bank_of = [&](int stage, int e) { return rx ? stage : e % 4; };
  for (int e = 0; e < z.lpm_entries; ++e) {
    const bool top = e == z.lpm_entries - 1;
    Action a =
        counted(bank_of(0, e), top ? z.counters - 1 : e % z.counters, top ? z.meters - 1 : -1);
    a = with_mark(a, 0x100 + static_cast<uint32_t>(e));
    if (e == 2) {
      a.fate = DEF_FATE_RSS;
      a.queue = z.rss_contexts - 1;
    } else if (e == 3) {
      a.fate = DEF_FATE_RSS;
      a.queue = 0;
    } else if (e == 1 && rx) {
      a.jump_v = true;
      a.jump_stage = 3;
      a.jump_group = last;
    } else {
      a.fate = DEF_FATE_QUEUE;
      a.queue = 40 + e;
    }
    d.add_rule(0, 0, e, {pred_prefix(F_V4_SRC, u128(kLpmBase + static_cast<uint32_t>(e)), 32)}, a);
  }
  d.add_rule(0, 0, z.lpm_entries,
             {pred_value(F_L4TYPE, DEF_L4_UDP, 0xFF), pred_value(F_DPORT, 53, 0xFFFF)},
             rx ? with_mark(jump_action(1, last), 0x53) : with_mark(queue_action(53), 0x53));
  if (rx)
    d.set_default(0, 0, jump_action(3, last));
  else
    d.set_default(0, 0, counted(3, z.counters - 1, 0));
  for (int f = 0; f < 6; ++f) {
    const Flow flow{0,
                    0,
                    kFlowBase + static_cast<uint32_t>(f),
                    0x0C000001,
                    static_cast<uint16_t>(7000 + f),
                    static_cast<uint16_t>(9000 + f),
                    0};
    Action a = f == 0 ? counted(bank_of(0, 1), z.counters - 1, z.meters - 1) : queue_action(20 + f);
    if (f == 1) {
      a.fate = DEF_FATE_RSS;
      a.queue = z.rss_contexts - 1;
    }
    d.add_flow(0, 0, tuple_of(flow.src, flow.dst, flow.sport, flow.dport), a);
    plan.flows.push_back(flow);
  }

  // The last group of stage 0 looks up the port range classes, in the top rows of the last
  // searched segment, so the last of them is the last rule searched
  in.driver->flush();
  command(bench, in, range_profile(0, last), DEF_ST_OK, "range profile");
  std::vector<Driver::Row> rows;
  GroupState& g = d.shadow.stages[0][last];
  for (int field = 0; field < 2; ++field)
    for (int e = 0; e < z.rng_entries; ++e) {
      const int low = range_low(field, e);
      d.declare_range(field, e, e + 1, static_cast<uint16_t>(low),
                      static_cast<uint16_t>(low + kRangeWidth - 1));
      const bool top = e == z.rng_entries - 1;
      Action a = with_mark(counted(bank_of(0, e + 2), top ? z.counters - 1 : 100 % z.counters,
                                   top ? z.meters - 1 : -1),
                           0x200 + static_cast<uint32_t>(field << 8 | e));
      if (field == 1 && rx) {
        a.jump_v = true;
        a.jump_stage = 2;
        a.jump_group = last;
      } else {
        a.fate = DEF_FATE_QUEUE;
        a.queue = 60 + e;
      }
      rows.push_back(range_row(last, field, e + 1, a));
      WildcardRule rule;
      rule.priority = static_cast<int>(rows.size());
      rule.sequence = static_cast<uint64_t>(rows.size());
      rule.preds = {pred_range(field ? F_DPORT : F_SPORT, static_cast<uint64_t>(low),
                               static_cast<uint64_t>(low + kRangeWidth - 1))};
      rule.action = a;
      g.rules.push_back(rule);
    }
  plan.range_rows = static_cast<int>(rows.size());
  d.write_rows(0, z.wc_rules / 64 - 1, 64 - plan.range_rows, rows);
  d.set_default(0, last, rx ? jump_action(1, last) : queue_action(5));

  if (rx) {
    // Later stages, reached by jumps into their last group
    d.define_group(1, last, {F_TCPFLAGS, F_L4TYPE}, {}, false);
    d.add_rule(1, last, 1, {pred_value(F_TCPFLAGS, 0x02, 0x02)},
               with_mark(counted(1, z.counters - 1, -1), 0x1100));
    d.set_default(1, last, mark_action(0x33));
    d.define_group(2, last, {F_L4TYPE}, five_tuple(), true);
    Action rss = counted(2, z.counters - 1, -1);
    rss.fate = DEF_FATE_RSS;
    rss.queue = z.rss_contexts - 1;
    d.set_default(2, last, rss);
    d.define_group(3, last, {F_DPORT}, five_tuple(), true);
    d.add_rule(3, last, 1, {pred_range(F_DPORT, 80, 443)}, queue_action(13));
    d.set_default(3, last, counted(3, z.counters - 1, z.meters - 1));
    for (int f = 0; f < 4; ++f) {
      const int stage = f < 2 ? 2 : 3;
      const Flow flow{stage,
                      last,
                      kFlowBase + 0x100 + static_cast<uint32_t>(f),
                      0x0C000002,
                      static_cast<uint16_t>(stage == 2 ? 7100 + f : 7200 + f),
                      static_cast<uint16_t>(stage == 2 ? range_low(1, 0) : 9100 + f),
                      stage == 2 ? 1 : 0};
      d.add_flow(stage, last, tuple_of(flow.src, flow.dst, flow.sport, flow.dport),
                 with_mark(counted(stage, f, -1), 0x2000 + static_cast<uint32_t>(f)));
      plan.flows.push_back(flow);
    }
  }
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();

  // Counters the policy names, read back at the end
  for (int b = 0; b < 4; ++b) plan.counters.push_back({b, z.counters - 1});
  plan.counters.push_back({0, 0});
  plan.counters.push_back({bank_of(0, 1), 1 % z.counters});
}

// Frames that reach each entry, rule and flow of the plan, on both ports
void send_targets(Bench& bench, Instance& in, const Plan& plan, int rounds) {
  const Sizes& z = in.sizes;
  for (int round = 0; round < rounds; ++round) {
    for (int e = 0; e < z.lpm_entries; ++e)
      for (int p = 0; p < 2; ++p) {
        PacketSpec s =
            udp_v4(kLpmBase + static_cast<uint32_t>(e), 0x0C000003, static_cast<uint16_t>(5000 + e),
                   static_cast<uint16_t>(6000 + round), 64 + 8 * e);
        if (e % 2) s = tcp_v4(kLpmBase + static_cast<uint32_t>(e), 0x0C000003, 5000, 80);
        in.send(bench.make_frame(s), p);
      }
    for (int field = 0; field < 2; ++field)
      for (int e = 0; e < z.rng_entries; ++e) {
        const int low = range_low(field, e);
        const int inside = low + static_cast<int>(bench.rng() % kRangeWidth);
        const uint16_t sport = static_cast<uint16_t>(field == 0 ? inside : 200 + e);
        const uint16_t dport = static_cast<uint16_t>(field == 1 ? inside : 200 + e);
        in.send(bench.make_frame(udp_v4(0x0D000001, 0x0C000004, sport, dport, 90)), 1);
        in.send(bench.make_frame(tcp_v4(0x0D000002, 0x0C000004, sport, dport)), 0);
      }

    // Just outside every range
    for (int e = 0; e < z.rng_entries; ++e)
      in.send(bench.make_frame(udp_v4(0x0D000003, 0x0C000004,
                                      static_cast<uint16_t>(range_low(0, e) + kRangeWidth),
                                      static_cast<uint16_t>(range_low(1, e) - 1), 70)),
              1);
    for (const Flow& f : plan.flows)
      for (int p = 0; p < 2; ++p)
        in.send(bench.make_frame(udp_v4(f.src, f.dst, f.sport, f.dport, 100)),
                p == 0 ? f.port : 1 - f.port);
    in.send(bench.make_frame(udp_v4(0x0D000004, 0x0C000005, 1, 53, 64)), 0);
  }
}

void send_random(Bench& bench, Instance& in, int count) {
  TrafficMix mix;
  offer(bench, in, 0, count, mix);
  offer(bench, in, 1, count, mix);
}

void read_counters(Bench& bench, Instance& in, const Plan& plan) {
  for (const CounterId& c : plan.counters) read_counter(bench, in, c, false);
}

// SIZES and BUILD must give the sizes that the bench was built with
void check_identity(Bench& bench) {
  std::printf("harness sizes%s\n", harness_reduced() ? " (reduced)" : " (full)");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    bench.check_reg(w, DFC_REG_SIZES, static_cast<uint32_t>(in.wc_rules | in.ex_buckets << 16),
                    "SIZES");
    bench.check_reg(w, DFC_REG_BUILD, static_cast<uint32_t>(in.stages | w << 4 | in.latency << 8),
                    "BUILD");
  }
}

void start(Bench& bench, Plan* plans) {
  bench.power_up();
  check_identity(bench);
  for (int w = 0; w < 2; ++w) load_plan(bench, *bench.inst[w], plans[w]);
  for (int w = 0; w < 2; ++w) wait_commands(bench, *bench.inst[w]);
  bench.run(100);
  std::printf("policy committed at cycle %llu\n", static_cast<unsigned long long>(bench.cycle));
}

void finish(Bench& bench, Plan* plans) {
  bench.drain();
  std::printf("counters read back\n");
  for (int w = 0; w < 2; ++w) read_counters(bench, *bench.inst[w], plans[w]);
  std::vector<int> meters[2] = {plans[0].meters, plans[1].meters};
  read_back_meters(bench, meters);
  print_traffic(bench);
  print_post(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
  for (int w = 0; w < 2; ++w)
    if (bench.inst[w]->results == 0) bench.error(std::string(bench.inst[w]->name) + ": no results");
}

void test_reduced_smoke(Bench& bench) {
  Plan plans[2];
  start(bench, plans);
  throttle_ring(bench);
  std::printf("frames to every entry, rule and flow\n");
  for (int w = 0; w < 2; ++w) send_targets(bench, *bench.inst[w], plans[w], 2);
  bench.drain();
  std::printf("random frames\n");
  for (int w = 0; w < 2; ++w) send_random(bench, *bench.inst[w], 150);
  bench.drain();
  finish(bench, plans);
}

// Every size: its last entry is accepted and used, the first entry past it is BAD_ARG and
// changes nothing
void limit_commands(Bench& bench, Instance& in, Plan& plan) {
  const Sizes& z = in.sizes;
  Driver& d = *in.driver;
  const int last = plan.last_group;
  const int segments = z.wc_rules / 64 + 2;
  const bool rx = in.which == kReceive;
  auto bad = [&](Command c, const std::string& what) {
    command(bench, in, c, DEF_ST_BAD_ARG, what);
  };
  auto ok = [&](Command c, const std::string& what) { command(bench, in, c, DEF_ST_OK, what); };
  d.flush();

  std::printf("%s: the last group\n", in.name);
  ok(default_command(0, last, d.shadow.stages[0][last].default_action),
     "default of the last group");

  std::printf("%s: LPM entries\n", in.name);
  for (int table = 0; table < kLpmTables; ++table) {
    const int cls = 1;
    if (z.lpm_entries < 32) {
      bad(lpm_command(true, table, z.lpm_entries, 0x0A000001, 1, cls),
          "LPM write past the last entry");
      bad(lpm_command(true, table, 31, 0x0A000001, 1, cls), "LPM write to entry 31");
      bad(lpm_command(false, table, z.lpm_entries, 0, 0, 0), "LPM delete past the last entry");
    }
    if (table != F_V4_SRC)
      ok(lpm_command(true, table, z.lpm_entries - 1, 0, 0, cls), "LPM write to the last entry");
  }

  std::printf("%s: range entries\n", in.name);
  for (int field = 0; field < 2; ++field) {
    if (z.rng_entries < 16) {
      bad(range_command(true, field, z.rng_entries, 1, 0, 65535),
          "range write past the last entry");
      bad(range_command(true, field, 15, 1, 0, 65535), "range write to entry 15");
      bad(range_command(false, field, z.rng_entries, 0, 0, 0), "range delete past the last entry");
    }
    command(bench, in, range_command(true, field, z.rng_entries - 1, 9, 1, 2), DEF_ST_VISIBLE,
            "range write to the last entry, in use");
  }

  std::printf("%s: counters, meters and RSS contexts in actions\n", in.name);
  const int bank = 0;
  std::vector<std::pair<Action, std::string>> bad_actions;
  for (int index : {z.counters, 4095})
    if (index < 4096 && index >= z.counters)
      bad_actions.push_back({counted(bank, index, -1), "counter " + std::to_string(index)});
  for (int index : {z.meters, 1023})
    if (index < 1024 && index >= z.meters)
      bad_actions.push_back({counted(bank, 0, index), "meter " + std::to_string(index)});
  for (int context : {z.rss_contexts, 63, 64}) {
    Action a;
    a.fate = DEF_FATE_RSS;
    a.queue = context;
    if (context >= z.rss_contexts)
      bad_actions.push_back({a, "RSS context " + std::to_string(context)});
  }
  const int free_segment = segments - 1;
  for (const auto& bad_action : bad_actions) {
    const Action& a = bad_action.first;
    const std::string& what = bad_action.second;
    bad(default_command(0, 0, a), "default naming " + what);
    bad(burst_command(0, free_segment, 0, a), "burst naming " + what);
    bad(insert_command(d, 0, 0, tuple_of(0x0E000001, 0x0E000002, 1, 2), a),
        "insert naming " + what);
  }
  Action top = counted(bank, z.counters - 1, z.meters - 1);
  top.fate = DEF_FATE_RSS;
  top.queue = z.rss_contexts - 1;
  ok(burst_command(0, free_segment, 0, top), "burst with the last counter, meter and context");
  d.add_flow(0, 0, tuple_of(0x0E000001, 0x0E000003, 1, 2), top);
  expect_last(bench, in, DEF_ST_OK, "insert with the last counter, meter and context");
  plan.flows.push_back({0, 0, 0x0E000001, 0x0E000003, 1, 2, 0});
  if (rx) {
    Action jump = jump_action(3, last);
    ok(default_command(2, last, jump), "default jumping to the last group");
    d.shadow.stages[2][last].default_action = jump;
  }

  std::printf("%s: counter, meter and RSS commands\n", in.name);
  for (int index : {z.counters, 4095})
    if (index < 4096 && index >= z.counters)
      bad(counter_read(0, index, true),
          "counter read and clear of counter " + std::to_string(index));
  for (int index : {z.meters, 1023, 1024, 65535})
    if (index >= z.meters) {
      bad(meter_write(index, meter(3.0, 6.0, 500, 800, false, false)),
          "configuration of meter " + std::to_string(index));
      bad(meter_read(index, true), "read of meter " + std::to_string(index));
    }
  for (int context : {z.rss_contexts, 63})
    if (context < 64 && context >= z.rss_contexts) {
      bad(rss_key(bench.rng, context), "RSS key of context " + std::to_string(context));
      bad(rss_table(bench.rng, context, 0), "RSS table of context " + std::to_string(context));
    }
  ok(counter_read(rx ? 1 : 0, z.counters - 1, false), "read of the last counter");
  ok(meter_read(z.meters - 1, true), "read of the last meter");

  std::printf("%s: segments\n", in.name);
  bad(burst_command(0, segments, 0, queue_action(1)), "burst past the last segment");
  bad(burst_command(0, 31, 0, queue_action(1)), "burst to segment 31");
  Command del = make_command(DEF_OP_WC_DELETE, 0, 1, 0);
  del.beats[0].set(64, 5, static_cast<uint64_t>(segments));
  del.beats[0].set(128, 64, ~uint64_t(0));
  bad(del, "rule delete past the last segment");
  Command swap = make_command(DEF_OP_WC_SEGSWAP, 0, 1, 0);
  swap.beats[0].set(64, 5, 0);
  swap.beats[0].set(72, 5, static_cast<uint64_t>(segments));
  bad(swap, "swap with the first position past the last");
  swap.beats[0].set(64, 5, static_cast<uint64_t>(segments - 2));
  swap.beats[0].set(72, 5, static_cast<uint64_t>(segments - 1));
  ok(swap, "swap of the two spare positions");
  ok(swap, "swap of the two spare positions back");
}

// Rules up to the last of the stage, a spare segment swapped in, and the stash filled
void limit_tables(Bench& bench, Instance& in, const Plan& plan) {
  const Sizes& z = in.sizes;
  Driver& d = *in.driver;
  const int last = plan.last_group;
  const int segments = z.wc_rules / 64 + 2;
  const bool rx = in.which == kReceive;

  std::printf("%s: stage 0 filled to its last rule\n", in.name);
  const int filler = 1;
  d.define_group(0, filler, {F_SPORT, F_DPORT}, {}, false);
  const int spare = d.free_rules(0) - plan.range_rows;
  for (int r = 0; r < spare; ++r)
    d.add_rule(0, filler, r, {pred_value(F_SPORT, static_cast<uint64_t>(r), 0xFFFF)},
               queue_action(r & 0xFFF));
  d.flush();
  if (d.free_rules(0) != plan.range_rows)
    bench.error(std::string(in.name) + ": the filler rules did not reach the range rows");
  std::printf("%s: %d filler rules\n", in.name, spare);
  command(bench, in, burst_command(0, z.wc_rules / 64 - 1, 63, queue_action(1)), DEF_ST_VISIBLE,
          "burst into the last rule, in use");

  if (rx) {
    std::printf("%s: the last spare segment swapped into the last searched position\n", in.name);
    const std::vector<Pred> preds = {pred_value(F_L4TYPE, DEF_L4_UDP, 0xFF)};
    const Action a = with_mark(counted(1, z.counters - 1, z.meters - 1), 0x1200);
    d.write_rows(1, segments - 1, 0, d.rule_rows(1, last, preds, a));
    WildcardRule rule;
    rule.priority = 1000;
    rule.sequence = 1000;
    rule.preds = preds;
    rule.action = a;
    d.shadow.stages[1][last].rules.push_back(rule);
    d.swap_segments(1, z.wc_rules / 64 - 1, segments - 1);
  }

  std::printf("%s: keys of one bucket pair filling both buckets and the stash\n", in.name);
  const std::vector<std::vector<uint8_t>> keys = colliding_tuples(in, 0, 2 * 4 + 16 + 2);
  const uint32_t refused_before = in.core.ex_refused;
  for (size_t i = 0; i < keys.size(); ++i)
    d.add_flow(
        0, 0, keys[i],
        with_mark(queue_action(80 + static_cast<int>(i)), 0x3000 + static_cast<uint32_t>(i)));
  d.commit(bench.time_ns());
  in.flush_driver();
  wait_commands(bench, in);
  const uint32_t refused = in.core.ex_refused - refused_before;
  std::printf("%s: %u of %zu colliding keys refused, stash holds %d\n", in.name, refused,
              keys.size(), in.core.stash_used(0));
  if (refused < 2 || in.core.stash_used(0) != 16)
    bench.error(std::string(in.name) +
                ": the colliding keys did not fill both buckets and the stash");
  for (const std::vector<uint8_t>& k : keys)
    in.send(
        bench.make_frame(tcp_v4(static_cast<uint32_t>(k[1]) << 24 | k[2] << 16 | k[3] << 8 | k[4],
                                0x0A010203, 80, 8080)),
        0);
}

void test_reduced_limits(Bench& bench) {
  Plan plans[2];
  start(bench, plans);
  std::printf("frames before the limit commands\n");
  for (int w = 0; w < 2; ++w) send_targets(bench, *bench.inst[w], plans[w], 1);
  bench.drain();

  for (int w = 0; w < 2; ++w) limit_commands(bench, *bench.inst[w], plans[w]);
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->driver->commit(bench.time_ns() + 2000);
    bench.inst[w]->flush_driver();
  }
  for (int w = 0; w < 2; ++w) wait_commands(bench, *bench.inst[w]);
  bench.run(100);
  std::printf("frames after the limit commands\n");
  for (int w = 0; w < 2; ++w) send_targets(bench, *bench.inst[w], plans[w], 1);
  bench.drain();

  for (int w = 0; w < 2; ++w) limit_tables(bench, *bench.inst[w], plans[w]);
  bench.drain();
  std::printf("frames after the tables are full\n");
  for (int w = 0; w < 2; ++w) {
    send_targets(bench, *bench.inst[w], plans[w], 1);
    send_random(bench, *bench.inst[w], 60);
  }
  bench.drain();
  finish(bench, plans);
}

// Random commands around every size, with commits and traffic in between
class RandomMix {
 public:
  RandomMix(Bench& bench, Instance& in, Plan& plan)
      : bench_(bench), in_(in), plan_(plan), d_(*in.driver), z_(in.sizes), rng_(bench.rng) {}

  void step();
  uint64_t commands = 0;
  uint64_t past = 0;

 private:
  Bench& bench_;
  Instance& in_;
  Plan& plan_;
  Driver& d_;
  const Sizes& z_;
  std::mt19937_64& rng_;
  std::vector<std::vector<uint8_t>> flows_;
  int next_priority_ = 1000;

  int pick(int n) { return static_cast<int>(rng_() % static_cast<uint64_t>(n)); }
  bool chance(int percent) { return pick(100) < percent; }

  // An index below the size, or one past it up to twice the size within the field
  int index(int size, int field_limit) { return pick(std::min(2 * size, field_limit)); }
  Action action(int stage);
  void send(Command c, bool is_past, const std::string& what);
};

std::string describe(const Action& a) {
  std::string s;
  if (a.fate == DEF_FATE_RSS) s += " RSS context " + std::to_string(a.queue);
  if (a.cnt_v) s += " counter " + std::to_string(a.cnt >> 12) + "/" + std::to_string(a.cnt & 0xFFF);
  if (a.mtr_v) s += " meter " + std::to_string(a.mtr);
  if (a.jump_v) s += " jump " + std::to_string(a.jump_stage) + "/" + std::to_string(a.jump_group);
  return s.empty() ? std::string(" plain action") : s;
}

Action RandomMix::action(int stage) {
  Action a;
  a.fate = pick(4);
  if (a.fate == DEF_FATE_QUEUE) a.queue = pick(4096);
  if (a.fate == DEF_FATE_RSS)
    a.queue = chance(80) ? plan_.contexts[pick(2)] : index(z_.rss_contexts, 4096);
  if (chance(50)) a = with_mark(a, static_cast<uint32_t>(rng_()));
  if (chance(50)) {
    a.cnt_v = true;
    const int bank = in_.which == kReceive ? stage : pick(4);
    a.cnt = bank << 12 | (chance(70) ? plan_.counters[pick(2)].index : index(z_.counters, 4096));
  }
  if (chance(40)) {
    a.mtr_v = true;
    a.mtr = chance(80) ? plan_.meters[pick(2)] : index(z_.meters, 1024);
  }
  if (in_.which == kReceive && stage < 3 && a.fate != DEF_FATE_DROP && chance(30)) {
    a.jump_v = true;
    a.jump_stage = stage + 1 + pick(3 - stage);
    a.jump_group = pick(z_.groups);
  }
  return a;
}

void RandomMix::send(Command c, bool is_past, const std::string& what) {
  c.what = what;
  d_.raw(c);
  const Command& sent = d_.out.back();
  const bool refused = sent.expected.status == DEF_ST_BAD_ARG;
  if (refused != is_past)
    bench_.error(
        std::string(in_.name) + ": the model gives " + status_name(sent.expected.status) + " for " +
        what +
        (is_past ? ", which names an entry past its size" : ", whose arguments are all in range"));
  in_.post.note_command(sent, bench_.cycle);
  in_.flush_driver();
  ++commands;
  if (is_past) ++past;
}

void RandomMix::step() {
  const int stages = in_.stages;
  switch (pick(13)) {
    case 0: {
      // LPM tables that no template of the policy reads
      const int table = F_O_ETYPE + pick(6);
      const int entry = index(z_.lpm_entries, 32);
      const bool write = chance(60);
      send(lpm_command(write, table, entry, static_cast<uint32_t>(rng_()), pick(7), 1 + pick(7)),
           entry >= z_.lpm_entries,
           std::string(write ? "LPM write" : "LPM delete") + " of entry " + std::to_string(entry));
      break;
    }
    case 1: {
      // Range entries in use stay, so only writes reach them
      const int entry = index(z_.rng_entries, 16);
      const int low = pick(60000);
      if (chance(70) || entry < z_.rng_entries)
        send(range_command(true, pick(2), entry, 1 + pick(31), low, low + pick(100)),
             entry >= z_.rng_entries, "range write of entry " + std::to_string(entry));
      else
        send(range_command(false, pick(2), entry, 0, 0, 0), true,
             "range delete of entry " + std::to_string(entry));
      break;
    }
    case 2: {
      const int counter = index(z_.counters, 4096);
      send(counter_read(pick(4), counter, chance(30)), counter >= z_.counters,
           "read of counter " + std::to_string(counter));
      break;
    }
    case 3: {
      // Meters that actions name keep their configuration
      int m = index(z_.meters, 1 << 16);
      if (m == 0 || m == z_.meters - 1) m = z_.meters;
      send(meter_write(m, meter(0.1 + pick(40) / 10.0, 5.0, 64 + static_cast<uint32_t>(pick(9000)),
                                10000, chance(50), chance(50))),
           m >= z_.meters, "configuration of meter " + std::to_string(m));
      break;
    }
    case 4: {
      const int m = index(z_.meters, 1 << 16);
      send(meter_read(m, chance(50)), m >= z_.meters, "read of meter " + std::to_string(m));
      break;
    }
    case 5: {
      const int context = index(z_.rss_contexts, 64);
      if (chance(50))
        send(rss_key(rng_, context), context >= z_.rss_contexts,
             "RSS key of context " + std::to_string(context));
      else
        send(rss_table(rng_, context, 16 * pick(kRssEntries / 16)), context >= z_.rss_contexts,
             "RSS table of context " + std::to_string(context));
      break;
    }
    case 6: {
      const int stage = pick(stages);
      const int group = index(z_.groups, 16);
      const Action a = action(stage);
      const bool is_past = group >= z_.groups || (a.cnt_v && (a.cnt & 0xFFF) >= z_.counters) ||
                           (a.mtr_v && a.mtr >= z_.meters) ||
                           (a.fate == DEF_FATE_RSS && a.queue >= z_.rss_contexts);
      send(default_command(stage, group, a), is_past,
           "default of stage " + std::to_string(stage) + " group " + std::to_string(group) +
               " with" + describe(a));
      if (!is_past) d_.shadow.stages[stage][group].default_action = a;
      break;
    }
    case 7: {
      // Rules of group 0 behind the policy's own, while rows are left below the range rows
      const Action a = action(0);
      const bool is_past = (a.cnt_v && (a.cnt & 0xFFF) >= z_.counters) ||
                           (a.mtr_v && a.mtr >= z_.meters) ||
                           (a.fate == DEF_FATE_RSS && a.queue >= z_.rss_contexts);
      if (is_past) {
        send(burst_command(0, z_.wc_rules / 64, 0, a), true, "burst with" + describe(a));
      } else if (d_.free_rules(0) > plan_.range_rows) {
        d_.add_rule(0, 0, next_priority_++,
                    {pred_value(F_DPORT, static_cast<uint64_t>(pick(1 << 16)), 0xFFFF)}, a);
        d_.flush();
        expect_last(bench_, in_, DEF_ST_OK, "burst");
        ++commands;
      }
      break;
    }
    case 8: {
      const Action a = action(0);
      const bool is_past = (a.cnt_v && (a.cnt & 0xFFF) >= z_.counters) ||
                           (a.mtr_v && a.mtr >= z_.meters) ||
                           (a.fate == DEF_FATE_RSS && a.queue >= z_.rss_contexts);
      const std::vector<uint8_t> tuple = tuple_of(static_cast<uint32_t>(rng_()), 0x0C000009,
                                                  static_cast<uint16_t>(pick(1 << 16)), 53);
      if (is_past) {
        send(insert_command(d_, 0, 0, tuple, a), true, "insert with" + describe(a));
      } else {
        d_.add_flow(0, 0, tuple, a);
        in_.flush_driver();
        flows_.push_back(tuple);
        ++commands;
      }
      break;
    }
    case 9:
      if (!flows_.empty()) {
        const size_t i = static_cast<size_t>(pick(static_cast<int>(flows_.size())));
        d_.delete_flow(0, 0, flows_[i]);
        in_.flush_driver();
        flows_.erase(flows_.begin() + static_cast<long>(i));
        ++commands;
      }
      break;
    case 10:
      d_.commit(bench_.time_ns() + static_cast<uint64_t>(pick(3000)));
      in_.flush_driver();
      ++commands;
      break;
    case 11:
      send_targets(bench_, in_, plan_, 1);
      for (const std::vector<uint8_t>& t : flows_)
        if (chance(30)) {
          const uint32_t src = static_cast<uint32_t>(t[1]) << 24 | t[2] << 16 | t[3] << 8 | t[4];
          in_.send(bench_.make_frame(
                       udp_v4(src, 0x0C000009, static_cast<uint16_t>(t[10] << 8 | t[11]), 53, 80)),
                   pick(2));
        }
      break;
    default:
      send_random(bench_, in_, 10);
      break;
  }
}

void test_reduced_random(Bench& bench) {
  Plan plans[2];
  start(bench, plans);
  throttle_ring(bench);
  RandomMix rx(bench, bench.rx(), plans[kReceive]);
  RandomMix tx(bench, bench.tx(), plans[kTransmit]);
  const int steps = 400;
  std::printf("%d random steps on each instance\n", steps);
  for (int i = 0; i < steps; ++i) {
    rx.step();
    tx.step();
    bench.run(50 + bench.rng() % 200);
    if ((i + 1) % 100 == 0)
      std::printf("  step %d at cycle %llu, %llu and %llu commands, %d errors\n", i + 1,
                  static_cast<unsigned long long>(bench.cycle),
                  static_cast<unsigned long long>(rx.commands),
                  static_cast<unsigned long long>(tx.commands), bench.errors);
  }
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->driver->commit(bench.time_ns());
    bench.inst[w]->flush_driver();
  }
  bench.drain();
  for (int w = 0; w < 2; ++w) send_targets(bench, *bench.inst[w], plans[w], 1);
  std::printf(
      "rx: %llu commands, %llu past a size; tx: %llu commands, %llu past a size\n",
      static_cast<unsigned long long>(rx.commands), static_cast<unsigned long long>(rx.past),
      static_cast<unsigned long long>(tx.commands), static_cast<unsigned long long>(tx.past));
  finish(bench, plans);
}

}  // namespace

bool run_reduced_test(Bench& bench, const std::string& name) {
  if (name == "reduced_smoke")
    test_reduced_smoke(bench);
  else if (name == "reduced_limits")
    test_reduced_limits(bench);
  else if (name == "reduced_random")
    test_reduced_random(bench);
  else
    return false;
  return true;
}
