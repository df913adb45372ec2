// Command ring and update edge tests

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>

#include "bench.h"
#include "crc.h"
#include "dfc_defs.h"
#include "dfc_regs.h"
#include "tests_post.h"

namespace {

const uint64_t kNoCycle = ~uint64_t(0);

uint64_t time_at(const Bench& bench, uint64_t cycle) {
  return static_cast<uint64_t>(static_cast<int64_t>(bench.time_base + cycle * 3125 / 1000) +
                               bench.time_adjust);
}

uint64_t ns_ahead(const Bench& bench, uint64_t cycles) { return time_at(bench, bench.cycle + cycles); }

Action marked(uint32_t mark) {
  Action a;
  a.mark_v = true;
  a.mark = mark;
  return a;
}

Action with_jump(Action a, int stage, int group) {
  a.jump_v = true;
  a.jump_stage = stage;
  a.jump_group = group;
  return a;
}

std::vector<ExField> five_tuple() {
  return {{DEF_HV_OUTER + DEF_L_L3INFO, 1, 0x03},  {DEF_HV_OUTER + DEF_L_SRC + 12, 4, 0xFF},
          {DEF_HV_OUTER + DEF_L_DST + 12, 4, 0xFF}, {DEF_HV_OUTER + DEF_L_PROTO, 1, 0xFF},
          {DEF_HV_OUTER + DEF_L_SPORT, 2, 0xFF},    {DEF_HV_OUTER + DEF_L_DPORT, 2, 0xFF},
          {DEF_HV_OUTER + DEF_L_L4TYPE, 1, 0xFF}};
}

std::vector<uint8_t> tuple_of(uint32_t src, uint32_t dst, uint16_t sport, uint16_t dport) {
  return {1u << DEF_L3I_IPV4, static_cast<uint8_t>(src >> 24), static_cast<uint8_t>(src >> 16),
          static_cast<uint8_t>(src >> 8), static_cast<uint8_t>(src), static_cast<uint8_t>(dst >> 24),
          static_cast<uint8_t>(dst >> 16), static_cast<uint8_t>(dst >> 8), static_cast<uint8_t>(dst),
          6, static_cast<uint8_t>(sport >> 8), static_cast<uint8_t>(sport),
          static_cast<uint8_t>(dport >> 8), static_cast<uint8_t>(dport), DEF_L4_TCP};
}

// Mask tuple bytes as the model keys flows
std::vector<uint8_t> masked_tuple(const std::vector<uint8_t>& t) {
  std::vector<uint8_t> out;
  size_t j = 0;
  for (const ExField& f : five_tuple())
    for (int i = 0; i < f.bytes; ++i, ++j) out.push_back(t.at(j) & f.mask);
  return out;
}

PacketSpec tuple_frame(const std::vector<uint8_t>& t) {
  const uint32_t src = static_cast<uint32_t>(t[1]) << 24 | t[2] << 16 | t[3] << 8 | t[4];
  const uint32_t dst = static_cast<uint32_t>(t[5]) << 24 | t[6] << 16 | t[7] << 8 | t[8];
  return tcp_v4(src, dst, static_cast<uint16_t>(t[10] << 8 | t[11]),
                static_cast<uint16_t>(t[12] << 8 | t[13]));
}

PacketSpec dport_frame(Bench& bench, uint16_t dport) {
  PacketSpec s = tcp_v4(0x0C000000u + static_cast<uint32_t>(bench.rng() % 4096), 0x0C100001,
                        static_cast<uint16_t>(1024 + bench.rng() % 4000), dport);
  s.length = 64 + static_cast<int>(bench.rng() % 64);
  return s;
}

// Line-rate frames on every tap
class Traffic {
 public:
  using Source = std::function<PacketSpec(int which, int port)>;
  Traffic(Bench& bench, Source source) : bench_(bench), source_(std::move(source)) {}

  void pump() {
    for (int w = 0; w < 2; ++w)
      for (int p = 0; p < 2; ++p) {
        Instance& in = *bench_.inst[w];
        if (!on[w] || in.in_reset || in.mac[p].backlog() >= 2) continue;
        in.send(bench_.make_frame(source_(w, p)), p);
      }
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
      pump();
      bench_.step();
    }
  }

  bool until(const std::function<bool()>& done, uint64_t limit, const char* what) {
    return bench_.wait_until(
        [&] {
          pump();
          return done();
        },
        limit, what);
  }

  void rings(uint64_t limit = 30000) {
    until([&] { return rings_idle(bench_); }, limit, "commands to complete");
  }

  void stop() { on[0] = on[1] = false; }

  bool on[2] = {true, true};

 private:
  Bench& bench_;
  Source source_;
};

// Shadow wildcard rules of one group
struct WcGroup {
  int stage = 0;
  int group = 0;
  int searched = 0;
  std::vector<int> map;                 // position to physical segment
  std::map<int, WildcardRule> rules;    // physical segment * 64 + rule

  void init(const Instance& in, int s, int g) {
    stage = s;
    group = g;
    searched = in.wc_rules / 64;
    rules.clear();
    map.resize(searched + 2);
    for (size_t i = 0; i < map.size(); ++i) map[i] = static_cast<int>(i);
  }

  void add(int segment, int rule, const Pred& p, const Action& a) {
    rules[segment * 64 + rule] = WildcardRule{0, 0, {p}, a};
  }

  void remove(int segment, uint64_t mask) {
    for (int r = 0; r < 64; ++r)
      if (mask >> r & 1u) rules.erase(segment * 64 + r);
  }

  // Copy searched rules in search order
  void publish(Driver& d) const {
    std::vector<WildcardRule> list;
    for (int pos = 0; pos < searched; ++pos)
      for (int r = 0; r < 64; ++r) {
        auto it = rules.find(map[pos] * 64 + r);
        if (it != rules.end()) list.push_back(it->second);
      }
    d.shadow.stages[stage][group].rules = list;
  }
};

Command burst_command(Driver& d, const WcGroup& g, int segment, int first,
                      const std::vector<std::pair<Pred, Action>>& rules) {
  const int n = static_cast<int>(rules.size());
  Command c = make_command(DEF_OP_WC_BURST, g.stage, 1 + 2 * n, 0);
  c.what = "burst";
  c.beats[0].set(DEF_CMD_WC_SEGMENT, 5, segment);
  c.beats[0].set(DEF_CMD_WC_FIRST_RULE, 6, first);
  c.beats[0].set(DEF_CMD_WC_N, 7, n);
  for (int r = 0; r < n; ++r) {
    const std::vector<Driver::Row> rows = d.rule_rows(g.stage, g.group, {rules[r].first}, rules[r].second);
    if (rows.size() != 1) {
      std::printf("ERROR a burst rule needs %zu rows\nTEST FAILED\n", rows.size());
      std::exit(1);
    }
    c.beats[2 * r + 1].set_bits(0, rows[0].value, 0, 96);
    c.beats[2 * r + 1].set_bits(96, rows[0].mask, 0, 96);
    c.beats[2 * r + 2].set_bits(0, rows[0].action.bits(), 0, 96);
  }
  c.rules = n;
  return c;
}

// Send a burst and track its rules
int send_burst(Instance& in, WcGroup& g, int segment, int first,
               const std::vector<std::pair<Pred, Action>>& rules) {
  Driver& d = *in.driver;
  d.raw(burst_command(d, g, segment, first, rules));
  const Command& sent = d.out.back();
  if (sent.expected.status == DEF_ST_OK) {
    for (size_t r = 0; r < rules.size(); ++r)
      g.add(segment, first + static_cast<int>(r), rules[r].first, rules[r].second);
    g.publish(d);
  }
  return sent.expected.status;
}

void send_delete(Instance& in, WcGroup& g, int segment, uint64_t mask) {
  Driver& d = *in.driver;
  d.delete_rows(g.stage, segment, mask);
  if (d.out.back().expected.status == DEF_ST_OK) {
    g.remove(segment, mask);
    g.publish(d);
  }
}

void send_swap(Instance& in, WcGroup& g, int a, int b) {
  Driver& d = *in.driver;
  d.swap_segments(g.stage, a, b);
  if (d.out.back().expected.status == DEF_ST_OK) {
    std::swap(g.map[a], g.map[b]);
    g.publish(d);
  }
}

// Build one rule per destination port
std::vector<std::pair<Pred, Action>> port_rules(int first_port, int count, uint32_t mark) {
  std::vector<std::pair<Pred, Action>> out;
  for (int i = 0; i < count; ++i)
    out.push_back({pred_value(F_DPORT, static_cast<uint64_t>(first_port + i), 0xFFFF),
                   marked(mark + static_cast<uint32_t>(i))});
  return out;
}

// Place the test group in a later receive stage
int group_stage(Instance& in, int receive_stage, int group) {
  if (in.which == kTransmit || receive_stage == 0) return 0;
  in.driver->define_group(0, group, {}, {}, false);
  in.driver->set_default(0, group, jump_action(receive_stage, group));
  return receive_stage;
}

Command raw_command(int opcode, int stage, int beats, int sent) {
  Command c = make_command(opcode, stage, beats, 0);
  c.beats.resize(static_cast<size_t>(std::max(sent, 1)), Bits(256));
  return c;
}

void expect_status(Bench& bench, Instance& in, int status, const char* what) {
  const Command& c = in.driver->out.back();
  if (c.expected.status != status) {
    char msg[200];
    std::snprintf(msg, sizeof msg, "%s: the model gives status %d for %s, the test wants %d",
                  in.name, c.expected.status, what, status);
    bench.error(msg);
  }
}

void finish(Bench& bench, Traffic& traffic) {
  traffic.stop();
  bench.drain();
  for (int w = 0; w < 2; ++w) bench.inst[w]->on_result = nullptr;
  print_traffic(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
}

using SetupStep = std::function<void(int which, Instance& in)>;

// Test group and first epoch of an update test
struct GroupSetup {
  GroupSetup(uint64_t watchdog_cycles, int test_group, int first_queue, uint32_t mark)
      : watchdog(watchdog_cycles),
        group(test_group),
        queue(first_queue),
        default_action([mark](const Instance&) { return marked(mark); }) {}

  uint64_t watchdog;
  int group;
  int queue;               // of port 0, port 1 takes the next
  int receive_stage = 0;   // of the group in the receive instance
  bool port_rules = true;  // wildcard rules on the destination port
  bool tuple_flows = false;
  WcGroup* wc = nullptr;
  std::function<Action(const Instance&)> default_action;

  // Per-instance steps around the default and the commit
  SetupStep before_default;
  SetupStep before_commit;
  SetupStep after_commit;
};

// Power up, point both ports at the group and commit it on both instances
void start_group(Bench& bench, const GroupSetup& setup) {
  bench.power_up();
  bench.watchdog = bench.cycle + setup.watchdog;
  const std::vector<Field> fields =
      setup.port_rules ? std::vector<Field>{F_DPORT} : std::vector<Field>{};
  const std::vector<ExField> tuple = setup.tuple_flows ? five_tuple() : std::vector<ExField>{};
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    for (int p = 0; p < 2; ++p) bench.set_port_config(w, p, setup.group, setup.queue + p);
    const int stage = group_stage(in, setup.receive_stage, setup.group);
    if (setup.wc) setup.wc[w].init(in, stage, setup.group);
    d.define_group(stage, setup.group, fields, tuple, setup.tuple_flows);
    if (setup.before_default) setup.before_default(w, in);
    d.set_default(stage, setup.group, setup.default_action(in));
    if (setup.before_commit) setup.before_commit(w, in);
    d.commit(0);
    in.flush_driver();
    if (setup.after_commit) setup.after_commit(w, in);
  }
}

// Framing and argument limits

void test_update_framing(Bench& bench) {
  const int group = 6;
  WcGroup wc[2];
  GroupSetup setup(30000, group, 30, 0xD00);
  setup.receive_stage = 1;
  setup.wc = wc;
  setup.before_commit = [&](int w, Instance& in) {
    send_burst(in, wc[w], 0, 0, port_rules(0x3000, 8, 0x300));
  };
  start_group(bench, setup);
  Traffic traffic(bench, [&](int, int) {
    return dport_frame(bench, static_cast<uint16_t>(0x3000 + bench.rng() % 24));
  });
  traffic.rings();
  std::printf("rules 0 to 7 of segment 0 committed on both instances\n");

  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const int stage = wc[w].stage;
    const int segments = in.wc_rules / 64 + 2;
    Command c;

    // Send a NOP of 257 beats, where an 8-bit beat count would wrap to 1
    c = raw_command(DEF_OP_NOP, 0, 1, 257);
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_BEATS, "a NOP of 257 beats");
    d.raw(raw_command(DEF_OP_NOP, 0, 0, 1));
    expect_status(bench, in, DEF_ST_BAD_BEATS, "a NOP with a beat count of 0");
    d.nop();

    // Send unknown opcodes
    c = raw_command(0x33, 0, 1, 300);
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_OPCODE, "an unknown opcode of 300 beats");
    d.raw(raw_command(0x00, 0, 3, 3));
    d.raw(raw_command(0x51, 0, 1, 1));
    d.raw(raw_command(0x72, 0, 1, 1));

    // Send misframed and oversized bursts
    c = burst_command(d, wc[w], 0, 10, port_rules(0x3100, 1, 0x310));
    c.beats.resize(259, Bits(256));
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_BEATS, "a one-rule burst of 259 beats");
    c = burst_command(d, wc[w], 1, 0, port_rules(0x3200, 64, 0x400));
    c.beats.resize(60);
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_BEATS, "a 64-rule burst cut at beat 60");
    c = burst_command(d, wc[w], 1, 0, port_rules(0x3200, 2, 0x400));
    c.beats.resize(7, Bits(256));
    d.raw(c);
    c = burst_command(d, wc[w], 1, 0, port_rules(0x3200, 2, 0x400));
    c.beats[0].set(DEF_CMD_BEATS, 8, 7);
    c.beats.resize(7, Bits(256));
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_BEATS, "a burst whose beat count disagrees with N");
    for (int n : {65, 100, 127}) {
      c = raw_command(DEF_OP_WC_BURST, stage, 1 + 2 * n, 1 + 2 * n);
      c.beats[0].set(DEF_CMD_WC_SEGMENT, 5, 1);
      c.beats[0].set(DEF_CMD_WC_N, 7, n);
      d.raw(c);
      expect_status(bench, in, DEF_ST_BAD_ARG, "a burst of more than 64 rules");
    }
    c = burst_command(d, wc[w], 1, 1, port_rules(0x3200, 64, 0x400));
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_ARG, "a 64-rule burst from rule 1");
    c = burst_command(d, wc[w], segments, 0, port_rules(0x3200, 1, 0x400));
    d.raw(c);
    c = burst_command(d, wc[w], 31, 0, port_rules(0x3200, 1, 0x400));
    d.raw(c);

    // Check BAD_ARG before VISIBLE
    {
      std::vector<std::pair<Pred, Action>> rules = port_rules(0x3300, 2, 0x500);
      rules[1].second = with_jump(rules[1].second, stage, 1);
      d.raw(burst_command(d, wc[w], 0, 6, rules));
      expect_status(bench, in, DEF_ST_BAD_ARG, "a burst over a visible rule with a bad action");
      d.raw(burst_command(d, wc[w], 0, 6, port_rules(0x3300, 2, 0x500)));
      expect_status(bench, in, DEF_ST_VISIBLE, "a burst over a visible rule");
    }

    // Send stages past the instance's
    for (int s = in.stages; s < 4; ++s) {
      d.raw(raw_command(DEF_OP_PROFILE, s, 4, 4));
      c = raw_command(DEF_OP_DEFAULT, s, 1, 1);
      d.raw(c);
      c = burst_command(d, wc[w], 2, 0, port_rules(0x3400, 1, 0x600));
      c.beats[0].set(DEF_CMD_STAGE, 2, s);
      d.raw(c);
      c = raw_command(DEF_OP_WC_DELETE, s, 1, 1);
      c.beats[0].set(DEF_CMD_WC_RULE_MASK, 64, 1);
      d.raw(c);
      d.raw(raw_command(DEF_OP_WC_SEGSWAP, s, 1, 1));
      d.raw(raw_command(DEF_OP_EX_INSERT, s, 2, 2));
      d.raw(raw_command(DEF_OP_EX_DELETE, s, 2, 2));
      expect_status(bench, in, DEF_ST_BAD_ARG, "a delete in a stage past the instance's");
    }

    // Delete visible rules with a missing one
    c = raw_command(DEF_OP_WC_DELETE, stage, 1, 1);
    c.beats[0].set(DEF_CMD_WC_SEGMENT, 5, 0);
    c.beats[0].set(DEF_CMD_WC_RULE_MASK, 64, 0x1FF);
    d.raw(c);
    expect_status(bench, in, DEF_ST_MISSING, "a delete of eight visible rules and a missing one");
    c.beats[0].set(DEF_CMD_WC_RULE_MASK, 64, uint64_t(0xFF) | uint64_t(1) << 63);
    d.raw(c);

    // Check BAD_BEATS before BAD_ARG and extreme tags
    if (in.stages < 4) {
      d.raw(raw_command(DEF_OP_PROFILE, 3, 4, 3));
      expect_status(bench, in, DEF_ST_BAD_BEATS, "a short profile for a stage past the instance's");
    }
    d.raw(make_command(DEF_OP_NOP, 0, 1, 0xFFFF));
    d.raw(make_command(DEF_OP_NOP, 0, 1, 0x8000));
    c = make_command(0x0F, 0, 1, 0xFFFF);
    d.raw(c);

    // Set stage and reserved header bits
    c = raw_command(DEF_OP_NOP, 3, 1, 1);
    c.beats[0].set(34, 30, 0x3FFFFFFF);
    d.raw(c);
    expect_status(bench, in, DEF_ST_OK, "a NOP with stage and reserved bits set");
    c = raw_command(DEF_OP_RNG_WRITE, 3, 1, 1);
    c.beats[0].set(DEF_CMD_RNG_FIELD, 1, 1);
    c.beats[0].set(DEF_CMD_RNG_ENTRY, 4, 15);
    c.beats[0].set(DEF_CMD_RNG_CLASS, 8, 31);
    c.beats[0].set(DEF_CMD_RNG_LOW, 16, 0xFFFF);
    c.beats[0].set(DEF_CMD_RNG_HIGH, 16, 0xFFFF);
    d.raw(c);
    expect_status(bench, in, DEF_ST_OK, "a range of one value at the top entry");

    // Send arguments at their limits
    c = raw_command(DEF_OP_PROFILE, 0, 4, 4);
    c.beats[0].set(DEF_CMD_GROUP, 4, 13);
    c.beats[1].set(DEF_PROF_BSEL + 8 * 38, 8, DEF_KSP_BYTES - 1);
    d.raw(c);
    expect_status(bench, in, DEF_ST_OK, "a profile whose last selector names the last key-space byte");
    c = raw_command(DEF_OP_LPM_WRITE, 0, 1, 1);
    c.beats[0].set(DEF_CMD_LPM_TABLE, 4, 11);
    c.beats[0].set(DEF_CMD_LPM_ENTRY, 5, 31);
    c.beats[0].set(DEF_CMD_LPM_LENGTH, 8, 128);
    c.beats[0].set(DEF_CMD_LPM_CLASS, 8, 63);
    d.raw(c);
    expect_status(bench, in, DEF_ST_OK, "a full-length prefix in the last entry");
    c.beats[0].set(DEF_CMD_LPM_TABLE, 4, 5);
    c.beats[0].set(DEF_CMD_LPM_ENTRY, 5, 0);
    c.beats[0].set(DEF_CMD_LPM_LENGTH, 8, 6);
    c.beats[0].set(DEF_CMD_LPM_CLASS, 8, 7);
    c.tag = 0;
    d.raw(c);
    expect_status(bench, in, DEF_ST_OK, "a DSCP prefix of 6 bits with class 7");
    c.beats[0].set(DEF_CMD_LPM_LENGTH, 8, 7);
    c.tag = 0;
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_ARG, "a DSCP prefix of 7 bits");
    {
      Action a;
      a.fate = DFC_FATE_QUEUE;
      a.queue = 0xFFF;
      c = raw_command(DEF_OP_DEFAULT, stage, 1, 1);
      c.beats[0].set(DEF_CMD_GROUP, 4, 12);
      c.beats[0].set_bits(DEF_CMD_DEF_ACTION, a.bits(), 0, 96);
      d.raw(c);
      expect_status(bench, in, DEF_ST_OK, "a queue action to queue 4095");
      a.fate = DFC_FATE_RSS;
      a.queue = 63;
      c.beats[0].set_bits(DEF_CMD_DEF_ACTION, a.bits(), 0, 96);
      c.tag = 0;
      d.raw(c);
      expect_status(bench, in, DEF_ST_OK, "an RSS action on context 63");
      d.shadow.stages[stage][12].default_action = a;
    }

    // Swap a position with itself and the spares
    d.swap_segments(stage, 0, 0);
    d.swap_segments(stage, segments - 1, segments - 2);
    std::swap(wc[w].map[segments - 1], wc[w].map[segments - 2]);

    // Set reserved header and action bits on a default and on burst actions
    {
      Action a = marked(0xD01);
      a.edit_v = true;
      a.edit = 0xFFF;
      c = raw_command(DEF_OP_DEFAULT, stage, 1, 1);
      c.beats[0].set(34, 30, 0x2AAAAAAA);
      c.beats[0].set(DEF_CMD_GROUP, 4, group);
      c.beats[0].set_bits(DEF_CMD_DEF_ACTION, a.bits(), 0, 96);
      c.beats[0].set(DEF_CMD_DEF_ACTION + 93, 3, 7);
      d.raw(c);
      expect_status(bench, in, DEF_ST_OK, "a default with reserved bits set");
      d.shadow.stages[stage][group].default_action = a;
    }

    // Add good rules and commit
    const std::vector<std::pair<Pred, Action>> good = port_rules(0x3008, 8, 0x308);
    c = burst_command(d, wc[w], 0, 8, good);
    for (int r = 0; r < 8; ++r) c.beats[2 * r + 2].set(93, 3, static_cast<uint64_t>(r));
    d.raw(c);
    expect_status(bench, in, DEF_ST_OK, "a burst whose actions have reserved bits set");
    for (int r = 0; r < 8; ++r) wc[w].add(0, 8 + r, good[r].first, good[r].second);
    wc[w].publish(d);
    d.commit(ns_ahead(bench, 400));
    in.flush_driver();
    std::printf("%s: %zu commands queued\n", in.name, in.ring.queue.size());
  }
  traffic.rings();
  traffic.run(300);
  finish(bench, traffic);
}

// Wildcard burst edges

void test_update_bursts(Bench& bench) {
  const int group = 7;
  WcGroup wc[2];
  std::vector<uint16_t> ports;
  for (int p = 0x1100; p < 0x1140; ++p) ports.push_back(static_cast<uint16_t>(p));
  for (int p = 0x1200; p < 0x1240; ++p) ports.push_back(static_cast<uint16_t>(p));
  for (int p = 0x1300; p < 0x1328; ++p) ports.push_back(static_cast<uint16_t>(p));
  for (int p = 0x1500; p < 0x1510; ++p) ports.push_back(static_cast<uint16_t>(p));
  for (int p : {0x1F00, 0x1F01, 0x1F02, 0x1700, 0x110F, 0x1110}) ports.push_back(static_cast<uint16_t>(p));
  Traffic traffic(bench, [&](int, int) { return dport_frame(bench, ports[bench.rng() % ports.size()]); });

  GroupSetup setup(60000, group, 40, 0xDEF);
  setup.receive_stage = 2;
  setup.wc = wc;
  start_group(bench, setup);
  traffic.rings();

  // Write bursts at segment edges
  std::printf("bursts of 1, 2, 17 and 64 rules at the segment edges\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    WcGroup& g = wc[w];
    send_burst(in, g, 0, 63, {{pred_value(F_DPORT, 0x1100, 0xFFF0), marked(0x163)}});
    send_burst(in, g, 1, 0, port_rules(0x1100, 64, 0x1000));
    send_burst(in, g, 2, 15, port_rules(0x1200 + 15, 17, 0x2000 + 15));
    send_burst(in, g, 2, 32, port_rules(0x1200 + 32, 1, 0x2000 + 32));
    {
      std::vector<std::pair<Pred, Action>> rules = port_rules(0x1200 + 16, 2, 0x2F00);
      rules[1].first = pred_value(F_DPORT, 0x1200 + 48, 0xFFFF);
      send_burst(in, g, 2, 47, rules);
    }
    send_burst(in, g, g.searched - 1, 62, port_rules(0x1F00, 2, 0x1F00));
    in.driver->commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(400);

  // Overlap, abort and rewrite bursts
  std::printf("overlapping and aborted bursts, deletes and a burst over a deleted rule\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    WcGroup& g = wc[w];
    const int stage = g.stage;
    send_burst(in, g, 3, 10, port_rules(0x1300 + 10, 10, 0x3000 + 10));
    send_burst(in, g, 3, 15, port_rules(0x1300 + 15, 10, 0x3800 + 15));
    expect_status(bench, in, DEF_ST_VISIBLE, "an overlapping burst");
    send_burst(in, g, 3, 20, port_rules(0x1300 + 20, 5, 0x3000 + 20));
    Command c = burst_command(d, g, 3, 30, port_rules(0x1300 + 30, 4, 0x3A00));
    c.beats.resize(5);
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_BEATS, "a burst cut after two rules");
    std::vector<std::pair<Pred, Action>> bad = port_rules(0x1300 + 30, 4, 0x3B00);
    bad[3].second = with_jump(bad[3].second, stage, 2);
    d.raw(burst_command(d, g, 3, 30, bad));
    expect_status(bench, in, DEF_ST_BAD_ARG, "a burst whose last action jumps back");
    send_burst(in, g, 3, 30, port_rules(0x1300 + 30, 4, 0x3000 + 30));
    send_delete(in, g, 0, uint64_t(1) << 63);
    send_burst(in, g, 0, 63, {{pred_value(F_DPORT, 0x1100, 0xFFF0), marked(0x263)}});
    expect_status(bench, in, DEF_ST_VISIBLE, "a burst over a rule deleted before the commit");
    send_delete(in, g, 0, uint64_t(1) << 63);
    expect_status(bench, in, DEF_ST_MISSING, "a second delete of one rule");
    send_delete(in, g, 1, 0xF);
    d.commit(ns_ahead(bench, 700));
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(300);

  // Queue overlapping bursts behind a commit
  // The second burst must see the first in command order, although the first is visible only
  // after the copy.
  std::printf("overlapping bursts queued behind a commit\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    WcGroup& g = wc[w];
    d.commit(ns_ahead(bench, 900));
    send_burst(in, g, 4, 0, port_rules(0x1500, 8, 0x5000));
    send_burst(in, g, 4, 4, port_rules(0x1500 + 4, 8, 0x5800 + 4));
    expect_status(bench, in, DEF_ST_VISIBLE, "a burst overlapping one that waits for the copy");
    send_burst(in, g, 4, 8, port_rules(0x1500 + 8, 4, 0x5000 + 8));
    send_burst(in, g, 0, 63, {{pred_value(F_DPORT, 0x1100, 0xFFF0), marked(0x363)}});
    send_burst(in, g, 1, 0, port_rules(0x1100, 4, 0x6000));
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(400);
  finish(bench, traffic);
}

// Timed commits across every stage

void test_update_commits(Bench& bench) {
  const int group = 6;
  const std::vector<uint8_t> flow_a = tuple_of(0x0A000001, 0x0A100001, 1000, 2000);
  const std::vector<uint8_t> flow_b = tuple_of(0x0A000002, 0x0A100001, 1000, 2001);
  WcGroup wc[2];

  // Give each stage its own merged field, so a header that mixes epochs shows
  auto stage_action = [](int instance_stages, int stage, int version) {
    Action a;
    if (stage == 1) {
      a.edit_v = true;
      a.edit = 0x10 + version;
    } else if (stage == 2) {
      a.fate = DFC_FATE_QUEUE;
      a.queue = 0x20 + version;
    } else if (stage == 3 && version == 1) {
      a.fate = DFC_FATE_DROP;
    }
    if (stage + 1 < instance_stages && !(stage == 3 && version == 1)) a = with_jump(a, stage + 1, 6);
    return a;
  };
  auto chained = [&](int stages, Action a) { return stages > 1 ? with_jump(a, 1, group) : a; };

  GroupSetup setup(60000, group, 50, 0xA0);
  setup.tuple_flows = true;
  setup.wc = wc;
  setup.default_action = [&](const Instance& in) { return chained(in.stages, marked(0xA0)); };
  setup.before_default = [&](int, Instance& in) {
    for (int s = 1; s < in.stages; ++s) {
      in.driver->define_group(s, group, {}, {}, false);
      in.driver->set_default(s, group, stage_action(in.stages, s, 0));
    }
  };
  setup.before_commit = [&](int w, Instance& in) {
    in.driver->add_flow(0, group, flow_a, chained(in.stages, marked(0xA1)));
    send_burst(in, wc[w], 0, 0, {{pred_value(F_DPORT, 80, 0xFFFF), chained(in.stages, marked(0xA8))}});
  };
  start_group(bench, setup);
  Traffic traffic(bench, [&](int, int) {
    switch (bench.rng() % 4) {
      case 0: return tuple_frame(flow_a);
      case 1: return tuple_frame(flow_b);
      case 2: return dport_frame(bench, 80);
      default: return dport_frame(bench, static_cast<uint16_t>(81 + bench.rng() % 3));
    }
  });
  traffic.rings();
  traffic.run(200);

  // Write epoch B in every stage
  std::printf("epoch B written in every stage\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const int spare = wc[w].searched;
    d.delete_flow(0, group, flow_a);
    d.add_flow(0, group, flow_b, chained(in.stages, marked(0xB1)));
    d.set_default(0, group, chained(in.stages, marked(0xB0)));
    send_burst(in, wc[w], spare, 0, {{pred_value(F_DPORT, 80, 0xFFFF), chained(in.stages, marked(0xB8))}});
    send_swap(in, wc[w], 0, spare);
    for (int s = 1; s < in.stages; ++s) d.set_default(s, group, stage_action(in.stages, s, 1));
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(100);

  // Commit at a frame's stamp, then 1 ns later
  const uint64_t edge = bench.cycle + 1100;
  const uint64_t t1 = time_at(bench, edge);
  const uint64_t t2 = t1 + 1;
  std::printf("commits at %llu and %llu ns back to back, frames stamped at the first\n",
              static_cast<unsigned long long>(t1), static_cast<unsigned long long>(t2));
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.driver->commit(t1);
    in.driver->commit(t2);
    in.flush_driver();
    in.mac[0].start_at = edge + 1;
    in.mac[1].start_at = edge;
  }

  // Check epochs before the first completion
  uint64_t first_done[2] = {kNoCycle, kNoCycle};
  // The ring records a commit only when it takes it, so the first one lands at this index.
  const size_t first_index[2] = {bench.inst[0]->commits.size(), bench.inst[1]->commits.size()};
  int epoch_before[2];
  int stamped_edge = 0;
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    epoch_before[w] = in.core.active_epoch();
    in.on_result = [&, w](const Expected& e, const Result& got) {
      Instance& self = *bench.inst[w];
      const bool taken = self.commits.size() > first_index[w];
      const CommitRecord c1 = taken ? self.commits[first_index[w]] : CommitRecord{};
      if (taken && c1.complete && e.header.issue_cycle > c1.complete_cycle) return;
      const int want = epoch_before[w] ^ (e.header.ts >= t1 ? 1 : 0);
      if (e.header.ts == t1) ++stamped_edge;
      if (got.epoch != want) {
        char msg[200];
        std::snprintf(msg, sizeof msg, "%s: header stamped %llu ns issued in cycle %llu before the first commit completed has epoch %d, not %d (first commit taken in cycle %llu, its time reached in cycle %llu)",
                      self.name, static_cast<unsigned long long>(e.header.ts),
                      static_cast<unsigned long long>(e.header.issue_cycle), got.epoch, want,
                      static_cast<unsigned long long>(c1.accept_cycle),
                      static_cast<unsigned long long>(c1.reached_cycle));
        bench.error(msg);
      }
    };
  }
  const uint64_t uncertain_before = bench.inst[0]->uncertain_epochs + bench.inst[1]->uncertain_epochs;
  traffic.until([&] {
    for (int w = 0; w < 2; ++w) {
      const Instance& in = *bench.inst[w];
      if (in.commits.size() <= first_index[w]) continue;
      const CommitRecord& c1 = in.commits[first_index[w]];
      if (c1.complete && first_done[w] == kNoCycle) first_done[w] = c1.complete_cycle;
    }
    return first_done[0] != kNoCycle && first_done[1] != kNoCycle;
  }, 6000, "the first of two commits");
  const uint64_t uncertain_first = bench.inst[0]->uncertain_epochs + bench.inst[1]->uncertain_epochs - uncertain_before;
  traffic.rings();
  for (int w = 0; w < 2; ++w) {
    const Instance& in = *bench.inst[w];
    const CommitRecord& c1 = in.commits[first_index[w]];
    const CommitRecord& c2 = in.commits[first_index[w] + 1];
    std::printf("%s: commit times reached in cycle %llu, completions in cycles %llu and %llu\n", in.name,
                static_cast<unsigned long long>(c1.reached_cycle),
                static_cast<unsigned long long>(c1.complete_cycle),
                static_cast<unsigned long long>(c2.complete_cycle));
  }
  traffic.run(200);
  for (int w = 0; w < 2; ++w) bench.inst[w]->on_result = nullptr;
  std::printf("%d headers stamped exactly at the first commit, %llu headers allowed either epoch before it completed\n",
              stamped_edge, static_cast<unsigned long long>(uncertain_first));
  if (stamped_edge == 0) bench.error("no header was stamped at the first commit's time");

  // Commit twice in the past
  std::printf("epoch C and two commits in the past back to back\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    d.delete_flow(0, group, flow_b);
    d.add_flow(0, group, flow_a, chained(in.stages, marked(0xC1)));
    send_delete(in, wc[w], wc[w].map[0], 1);
    for (int s = 1; s < in.stages; ++s) d.set_default(s, group, stage_action(in.stages, s, 2));
    d.commit(time_at(bench, bench.cycle) - 5000);
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);

  // Commit ahead, then earlier
  std::printf("a commit followed by one with an earlier time\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    d.set_default(0, group, chained(in.stages, marked(0xD0)));
    d.commit(ns_ahead(bench, 800));
    d.set_default(0, group, chained(in.stages, marked(0xE0)));
    d.commit(ns_ahead(bench, 600));
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);
  finish(bench, traffic);
  for (int w = 0; w < 2; ++w)
    std::printf("%s: %llu headers allowed either epoch in the whole run\n", bench.inst[w]->name,
                static_cast<unsigned long long>(bench.inst[w]->uncertain_epochs));
}

// Exact insert and delete edges

void test_update_exact(Bench& bench) {
  const int group = 9;
  std::vector<std::vector<uint8_t>> keys;
  for (int i = 0; i < 6; ++i) keys.push_back(tuple_of(0x0B000001u + static_cast<uint32_t>(i), 0x0B100001, 3000, 4000));
  std::vector<std::vector<uint8_t>> shared[2];

  GroupSetup setup(60000, group, 60, 0xD9);
  setup.port_rules = false;
  setup.tuple_flows = true;
  setup.after_commit = [&](int w, Instance& in) {
    shared[w] = colliding_tuples(in, group, 2 * DEF_EX_WAYS + DEF_EX_STASH + 1);
    std::printf("%s: %zu keys share both buckets\n", in.name, shared[w].size());
  };
  start_group(bench, setup);
  Traffic traffic(bench, [&](int w, int) {
    if (bench.rng() % 2) return tuple_frame(keys[bench.rng() % keys.size()]);
    const std::vector<std::vector<uint8_t>>& s = shared[w];
    return tuple_frame(s[bench.rng() % s.size()]);
  });
  traffic.rings();

  // Insert twice and delete a missing key
  std::printf("duplicate insert and missing delete\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    d.add_flow(0, group, keys[0], marked(0x100));
    d.add_flow(0, group, keys[0], marked(0x101));
    expect_status(bench, in, DEF_ST_EXISTS, "a second insert of a key");
    d.delete_flow(0, group, keys[5]);
    expect_status(bench, in, DEF_ST_MISSING, "a delete of a key never inserted");
    d.add_flow(0, group, keys[1], marked(0x110));
    d.add_flow(0, group, keys[2], marked(0x120));
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);

  // Reinsert deleted keys before the commit
  std::printf("deletes and reinserts of one key before a commit\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    d.delete_flow(0, group, keys[0]);
    d.add_flow(0, group, keys[0], marked(0x102));
    d.add_flow(0, group, keys[0], marked(0x103));
    expect_status(bench, in, DEF_ST_EXISTS, "an insert of a key reinserted before the commit");
    d.delete_flow(0, group, keys[0]);
    d.add_flow(0, group, keys[0], marked(0x104));

    // Delete with a bad action
    Action bad = with_jump(marked(0x1), 0, 1);
    Bits key = d.flow_key(0, group, keys[1]);
    Command c = make_command(DEF_OP_EX_DELETE, 0, 2, 0);
    c.beats[0].set_bits(64, key, 0, 192);
    c.beats[1].set_bits(0, key, 192, 128);
    c.beats[1].set_bits(128, bad.bits(), 0, 96);
    d.raw(c);
    expect_status(bench, in, DEF_ST_OK, "a delete carrying a bad action");
    d.shadow.stages[0][group].flows.erase(masked_tuple(keys[1]));
    c = make_command(DEF_OP_EX_INSERT, 0, 2, 0);
    key = d.flow_key(0, group, keys[2]);
    c.beats[0].set_bits(64, key, 0, 192);
    c.beats[1].set_bits(0, key, 192, 128);
    c.beats[1].set_bits(128, bad.bits(), 0, 96);
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_ARG, "an insert of a present key with a bad action");

    // Insert keys that differ from a flow's only in bits no lookup key sets
    Bits base = d.flow_key(0, group, keys[4]);
    Bits low_nibble = base;
    low_nibble.set(312, 4, 0xF);
    Bits high_byte = base;
    high_byte.set(200, 1, 1);
    auto exact = [&](int opcode, const Bits& k) {
      Command e = make_command(opcode, 0, 2, 0);
      e.beats[0].set_bits(64, k, 0, 192);
      e.beats[1].set_bits(0, k, 192, 128);
      e.beats[1].set_bits(128, marked(0x1FF).bits(), 0, 96);
      d.raw(e);
    };
    d.add_flow(0, group, keys[4], marked(0x140));
    exact(DEF_OP_EX_INSERT, low_nibble);
    expect_status(bench, in, DEF_ST_OK, "a key that differs in the low nibble of byte 39");
    exact(DEF_OP_EX_INSERT, high_byte);
    expect_status(bench, in, DEF_ST_OK, "a key that differs in byte 25");
    exact(DEF_OP_EX_INSERT, low_nibble);
    expect_status(bench, in, DEF_ST_EXISTS, "a second insert of a key with the low nibble set");
    exact(DEF_OP_EX_DELETE, high_byte);
    exact(DEF_OP_EX_DELETE, high_byte);
    expect_status(bench, in, DEF_ST_MISSING, "a second delete of a key with byte 25 set");

    // Reinsert an uncommitted key
    d.add_flow(0, group, keys[3], marked(0x130));
    d.delete_flow(0, group, keys[3]);
    d.add_flow(0, group, keys[3], marked(0x131));
    d.commit(ns_ahead(bench, 700));
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);

  // Fill the ways and the stash
  std::printf("keys that share both buckets fill the ways and the stash\n");
  const int stored = 2 * DEF_EX_WAYS + DEF_EX_STASH;
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const std::vector<std::vector<uint8_t>>& s = shared[w];
    for (int i = 0; i < stored; ++i) d.add_flow(0, group, s[i], marked(0x400 + static_cast<uint32_t>(i)));
    d.add_flow(0, group, s[5], marked(0x4FF));
    expect_status(bench, in, DEF_ST_EXISTS, "a duplicate of a key in a way");
    d.add_flow(0, group, s[20], marked(0x4FF));
    expect_status(bench, in, DEF_ST_EXISTS, "a duplicate of a key in the stash");
    d.add_flow(0, group, s[stored], marked(0x4FF));
    expect_status(bench, in, DEF_ST_STASH_FULL, "an insert past a full stash");
    d.delete_flow(0, group, s[20]);
    d.add_flow(0, group, s[20], marked(0x520));
    expect_status(bench, in, DEF_ST_OK, "a reinsert into a stash entry no commit has seen");
    d.add_flow(0, group, s[stored], marked(0x4FF));
    expect_status(bench, in, DEF_ST_STASH_FULL, "an insert past a full stash again");
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const std::vector<std::vector<uint8_t>>& s = shared[w];
    d.delete_flow(0, group, s[21]);
    d.delete_flow(0, group, s[2]);
    d.delete_flow(0, group, s[6]);
    d.add_flow(0, group, s[stored], marked(0x530));
    expect_status(bench, in, DEF_ST_STASH_FULL, "an insert before the commit that frees a place");
    d.commit(ns_ahead(bench, 500));
    d.add_flow(0, group, s[stored], marked(0x531));
    expect_status(bench, in, DEF_ST_OK, "an insert after the commit that frees a place");
    d.add_flow(0, group, s[21], marked(0x532));
    expect_status(bench, in, DEF_ST_OK, "a reinsert after the commit");
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);

  // Delete the moved-back keys
  std::printf("deletes of the keys that the move-back placed\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const std::vector<std::vector<uint8_t>>& s = shared[w];
    for (int i : {8, 9, 10, stored, 21}) d.delete_flow(0, group, s[i]);
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);
  finish(bench, traffic);
}

// Completion back-pressure

void queue_mixed(Bench& bench, Instance& in, WcGroup& g, int count, int* next_rule, int* next_key,
                 int group) {
  Driver& d = *in.driver;
  for (int i = 0; i < count; ++i) {
    switch (bench.rng() % 8) {
      case 0:
        d.nop();
        break;
      case 1:
        d.set_default(0, group, marked(0x700 + static_cast<uint32_t>(bench.rng() % 256)));
        break;
      case 2:
        d.raw(raw_command(0x44, 0, 1, 1));
        break;
      case 3:
        if (*next_rule < 64) {
          send_burst(in, g, 1, *next_rule, port_rules(0x4000 + *next_rule, 1, 0x4000 + static_cast<uint32_t>(*next_rule)));
          ++*next_rule;
        } else {
          d.nop();
        }
        break;
      case 4:
        d.add_flow(0, group, tuple_of(0x0D000000u + static_cast<uint32_t>(*next_key), 0x0D100001, 5000, 0x4000),
                   marked(0x800 + static_cast<uint32_t>(*next_key)));
        ++*next_key;
        break;
      case 5: {
        Command c = raw_command(DEF_OP_LPM_DELETE, 0, 1, 1);
        c.beats[0].set(DEF_CMD_LPM_TABLE, 4, bench.rng() % 12);
        c.beats[0].set(DEF_CMD_LPM_ENTRY, 5, bench.rng() % 32);
        d.raw(c);
        break;
      }
      case 6: {
        Command c = raw_command(DEF_OP_NOP, 0, 2, 1);
        d.raw(c);
        break;
      }
      default:
        send_delete(in, g, 2, uint64_t(1) << (bench.rng() % 64));
        break;
    }
  }
}

void test_update_backpressure(Bench& bench) {
  const int group = 4;
  WcGroup wc[2];
  int next_rule[2] = {0, 0};
  int next_key[2] = {0, 0};
  GroupSetup setup(60000, group, 70, 0x4D);
  setup.tuple_flows = true;
  setup.wc = wc;
  start_group(bench, setup);
  Traffic traffic(bench, [&](int, int) {
    if (bench.rng() % 2)
      return tuple_frame(tuple_of(0x0D000000u + static_cast<uint32_t>(bench.rng() % 40), 0x0D100001, 5000, 0x4000));
    return dport_frame(bench, static_cast<uint16_t>(0x4000 + bench.rng() % 64));
  });
  traffic.rings();

  // Stall the completions
  std::printf("completions stalled with commands queued\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.ring.ready_percent = 0;
    queue_mixed(bench, in, wc[w], 20, &next_rule[w], &next_key[w], group);
    in.driver->commit(ns_ahead(bench, 600));
    queue_mixed(bench, in, wc[w], 20, &next_rule[w], &next_key[w], group);
    in.flush_driver();
  }
  uint64_t taken[2] = {0, 0};
  const uint64_t given[2] = {bench.inst[0]->ring.completions, bench.inst[1]->ring.completions};
  traffic.run(1200);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    taken[w] = in.ring.waiting.size();
    std::printf("%s: %llu commands taken and %zu left on the ring with completions stalled, tready %d\n",
                in.name, static_cast<unsigned long long>(taken[w]), in.ring.queue.size(),
                *in.pins.cmd_tready);
    if (in.ring.completions != given[w]) bench.error(std::string(in.name) + ": completion taken while tready was low");
    if (taken[w] == 0) bench.error(std::string(in.name) + ": no command taken with completions stalled");
  }

  // Release half the completions
  std::printf("completions released one cycle in two\n");
  for (int w = 0; w < 2; ++w) bench.inst[w]->ring.ready_percent = 50;
  traffic.rings();
  for (int w = 0; w < 2; ++w) {
    queue_mixed(bench, *bench.inst[w], wc[w], 40, &next_rule[w], &next_key[w], group);
    bench.inst[w]->driver->commit(0);
    bench.inst[w]->flush_driver();
  }
  traffic.rings();

  // Send commands back to back
  std::printf("single-beat commands back to back\n");
  const int count = 90;
  uint64_t first_taken[2] = {kNoCycle, kNoCycle};
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.ring.ready_percent = 100;
    in.ring.valid_percent = 100;
    for (int i = 0; i < count; ++i) {
      switch (i % 6) {
        case 0: in.driver->nop(); break;
        case 1: in.driver->raw(raw_command(0x45, 0, 3, 3)); break;
        case 2: in.driver->set_default(0, group, marked(0x900 + static_cast<uint32_t>(i))); break;
        case 3: in.driver->define_group(0, group, {F_DPORT}, five_tuple(), true); break;
        case 4:
          in.driver->add_flow(0, group, tuple_of(0x0D000000u + static_cast<uint32_t>(next_key[w]), 0x0D100001, 5000, 0x4000),
                              marked(0x800 + static_cast<uint32_t>(next_key[w])));
          ++next_key[w];
          break;
        default: in.driver->raw(raw_command(DEF_OP_NOP, 0, 1, 2)); break;
      }
    }
    in.driver->commit(0);
    in.flush_driver();
    first_taken[w] = bench.cycle;
  }
  const uint64_t before[2] = {bench.inst[0]->ring.completions, bench.inst[1]->ring.completions};
  traffic.rings();
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const uint64_t done = in.ring.completions - before[w];
    std::printf("%s: %llu completions in %llu cycles\n", in.name, static_cast<unsigned long long>(done),
                static_cast<unsigned long long>(in.ring.last_completion_cycle - first_taken[w]));
    if (done != static_cast<uint64_t>(count + 1)) bench.error(std::string(in.name) + ": completions lost");
  }
  traffic.run(200);
  finish(bench, traffic);
}

// Reset with a commit armed

void test_update_reset_armed(Bench& bench) {
  const int group = 5;
  WcGroup wc[2];
  GroupSetup setup(60000, group, 80, 0x51);
  setup.wc = wc;
  setup.before_commit = [&](int w, Instance& in) {
    send_burst(in, wc[w], 0, 0, port_rules(0x2000, 4, 0x2000));
  };
  start_group(bench, setup);
  Traffic traffic(bench, [&](int, int) {
    const int port = static_cast<int>(bench.rng() % 16);
    return dport_frame(bench, static_cast<uint16_t>((port < 8 ? 0x2000 : 0x2100 - 8) + port));
  });
  traffic.rings();

  for (int victim = 0; victim < 2; ++victim) {
    Instance& in = *bench.inst[victim];
    Instance& other = *bench.inst[1 - victim];
    std::printf("%s: commit armed, then a burst cut by a reset\n", in.name);

    // Arm a commit on both instances
    const uint64_t t = ns_ahead(bench, 1600);
    for (Instance* i : {&in, &other}) {
      i->driver->set_default(0, group, marked(0x52 + static_cast<uint32_t>(victim)));
      i->driver->commit(t);
      i->flush_driver();
    }
    traffic.run(700);
    send_burst(in, wc[victim], 1, 0, port_rules(0x2100, 64, 0x2100));
    in.flush_driver();
    traffic.until([&] { return in.ring.beats_taken() >= 7 || in.ring.queue.empty(); }, 2000,
                  "the burst's seventh beat");
    std::printf("%s: reset after %d beats of the burst, commit time %llu ns\n", in.name,
                in.ring.beats_taken(), static_cast<unsigned long long>(t));
    if (in.commits.empty() || in.commits.back().complete)
      bench.error(std::string(in.name) + ": the commit was not pending at the reset");
    const int cut = in.ring.beats_taken();
    in.ring.queue.erase(in.ring.queue.begin() + (cut > 0 ? 1 : 0), in.ring.queue.end());
    for (int i = 0; i < 3; ++i) {
      traffic.pump();
      bench.step();
    }
    bench.reset_instance(victim, 4);

    // Rewrite the rules after the reset
    WcGroup& g = wc[victim];
    g.init(in, 0, 0);
    Driver& d = *in.driver;
    d.define_group(0, 0, {F_DPORT}, {}, false);
    send_burst(in, g, 1, 0, port_rules(0x2100, 8, 0x2180));
    in.flush_driver();

    // Pass the cancelled commit's time
    traffic.until([&] { return bench.stamp_ns() > t + 600; }, 4000, "the cancelled commit's time");
    bench.check_reg(victim, DFC_REG_COMMITS, 0, "COMMITS");
    d.commit(ns_ahead(bench, 300));
    in.flush_driver();
    traffic.rings();
    traffic.run(300);
    for (int p = 0; p < 2; ++p) bench.set_port_config(victim, p, group, 90 + p);
    d.define_group(0, group, {F_DPORT}, {}, false);
    WcGroup again;
    again.init(in, 0, group);
    send_burst(in, again, 2, 0, port_rules(0x2000, 8, 0x2900));
    d.commit(0);
    in.flush_driver();
    traffic.rings();
    traffic.run(200);
    wc[victim] = again;
  }
  finish(bench, traffic);
}


// Commit during a long capture

void test_update_commit_capture(Bench& bench) {
  const int group = 3;
  const int gap = 150;
  WcGroup wc[2];
  GroupSetup setup(30000, group, 20, 0x31);
  setup.wc = wc;
  setup.after_commit = [](int, Instance& in) { in.check_start_latency = false; };
  start_group(bench, setup);
  Traffic traffic(bench, [&](int, int) {
    return dport_frame(bench, static_cast<uint16_t>(0x5000 + bench.rng() % 2));
  });
  traffic.rings();
  traffic.run(100);

  // Write the new epoch
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.driver->set_default(0, group, marked(0x32));
    send_burst(in, wc[w], 0, 0, port_rules(0x5000, 1, 0x5000));
    in.flush_driver();
  }
  traffic.rings();

  // Gap a frame stamped before the commit
  // Its header must keep the old epoch and hold the switch, while port 1 keeps a full queue.
  const uint64_t edge = bench.cycle + 1000;
  const uint64_t t = time_at(bench, edge);
  std::printf("commit at %llu ns; a frame stamped before it waits %d cycles for its second beat\n",
              static_cast<unsigned long long>(t), gap);
  int gapped_id[2] = {-1, -1};
  uint64_t gapped_issue[2] = {kNoCycle, kNoCycle};
  int epoch_old[2];
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.driver->commit(t);
    in.flush_driver();
    epoch_old[w] = in.core.active_epoch() ^ 1;
    in.on_result = [&, w](const Expected& e, const Result& got) {
      if (e.frame_id == gapped_id[w]) gapped_issue[w] = e.header.issue_cycle;
      if (e.header.ts < t && got.epoch != epoch_old[w]) {
        char msg[200];
        std::snprintf(msg, sizeof msg, "%s: header stamped %llu ns, before the commit time, issued in cycle %llu has the new epoch",
                      bench.inst[w]->name, static_cast<unsigned long long>(e.header.ts),
                      static_cast<unsigned long long>(e.header.issue_cycle));
        bench.error(msg);
      }
    };
  }
  traffic.until([&] { return bench.cycle >= edge - 40; }, 2000, "the gapped frame's start");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    traffic.on[w] = false;
    PacketSpec spec = dport_frame(bench, 0x5000);
    spec.length = 150;
    Frame f = bench.make_frame(spec);
    f.beat_gap = gap;
    gapped_id[w] = f.id;
    in.send(f, 0);
    in.mac[0].start_at = edge - 20;
    in.mac[1].paced = false;
  }

  // Overdrive port 1
  const uint64_t overdrive_end = edge + 80;
  bench.wait_until([&] {
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      if (bench.cycle < overdrive_end && in.mac[1].backlog() < 2)
        in.send(bench.make_frame(dport_frame(bench, static_cast<uint16_t>(0x5000 + bench.rng() % 2))), 1);
    }
    return bench.cycle >= overdrive_end;
  }, 2000, "the overdrive");
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->mac[1].paced = true;
    traffic.on[w] = true;
  }
  traffic.rings();
  traffic.run(200);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const CommitRecord& c = in.commits.back();
    std::printf("%s: gapped header issued in cycle %llu, commit time reached in cycle %llu, commit completed in cycle %llu\n",
                in.name, static_cast<unsigned long long>(gapped_issue[w]),
                static_cast<unsigned long long>(c.reached_cycle),
                static_cast<unsigned long long>(c.complete_cycle));
    if (gapped_issue[w] == kNoCycle)
      bench.error(std::string(in.name) + ": the gapped frame got no result");
    else if (c.complete_cycle < gapped_issue[w] + static_cast<uint64_t>(in.latency))
      bench.error(std::string(in.name) + ": the commit completed less than L after a header stamped before its time was issued");
  }
  finish(bench, traffic);
}

// Commit times past 2^32 and 2^63

void test_update_commit_time(Bench& bench) {
  const int group = 2;
  GroupSetup setup(30000, group, 10, 0x21);
  setup.port_rules = false;
  start_group(bench, setup);
  Traffic traffic(bench, [&](int, int) { return dport_frame(bench, 0x6000); });
  traffic.rings();

  // Step the time bus near 2^32 ns
  const uint64_t wrap = uint64_t(1) << 32;
  bench.time_adjust += static_cast<int64_t>(wrap - 3000) - static_cast<int64_t>(bench.time_ns());
  traffic.run(50);
  std::printf("time bus at %llu ns\n", static_cast<unsigned long long>(bench.time_ns()));

  // Commit just past 2^32 ns
  const uint64_t past_wrap = wrap + 1000;
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.driver->set_default(0, group, marked(0x22));
    in.driver->commit(past_wrap);
    in.flush_driver();
  }
  traffic.rings();
  std::printf("commit at %llu ns completed at %llu ns\n", static_cast<unsigned long long>(past_wrap),
              static_cast<unsigned long long>(bench.time_ns()));
  traffic.run(100);

  // Commit at unreachable times
  const uint64_t far[2] = {uint64_t(1) << 63, ~uint64_t(0)};
  int far_tag[2] = {0, 0};
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.driver->set_default(0, group, marked(0x23));
    in.driver->commit(far[w]);
    far_tag[w] = in.driver->out.back().tag;
    in.driver->nop();
    in.flush_driver();
  }
  traffic.run(1500);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const bool done = in.completion_cycle.count(far_tag[w]) != 0;
    std::printf("%s: commit at %llu ns %s\n", in.name, static_cast<unsigned long long>(far[w]),
                done ? "completed" : "still waiting");
    if (done) bench.error(std::string(in.name) + ": a commit whose time is not reached completed");
    bench.check_reg(w, DFC_REG_COMMITS, 2, "COMMITS");
  }

  // Cancel by reset and commit again
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.ring.queue.clear();
    bench.reset_instance(w, 2);
    for (int p = 0; p < 2; ++p) bench.set_port_config(w, p, group, 12 + p);
    in.driver->define_group(0, group, {}, {}, false);
    in.driver->set_default(0, group, marked(0x24));
    in.driver->commit(ns_ahead(bench, 300));
    in.flush_driver();
    traffic.run(100);
  }
  traffic.rings();
  traffic.run(200);
  finish(bench, traffic);
}

// Full bursts back to back

void test_update_burst_banks(Bench& bench) {
  const int group = 8;
  WcGroup wc[2];
  Traffic traffic(bench, [&](int, int) {
    return dport_frame(bench, static_cast<uint16_t>(0x7000 + bench.rng() % 0x400));
  });
  GroupSetup setup(40000, group, 60, 0x8DE);
  setup.receive_stage = 3;
  setup.wc = wc;
  start_group(bench, setup);
  traffic.rings();

  std::printf("three 64-rule bursts back to back with single, cut, refused and partial bursts\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    WcGroup& g = wc[w];
    send_burst(in, g, 1, 0, port_rules(0x7000, 64, 0x70000));
    send_burst(in, g, 2, 0, port_rules(0x7100, 1, 0x71000));
    send_burst(in, g, 2, 63, port_rules(0x7100 + 63, 1, 0x71000 + 63));
    send_burst(in, g, 3, 0, port_rules(0x7200, 64, 0x72000));
    Command c = burst_command(d, g, 4, 0, port_rules(0x7300, 64, 0x7F000));
    c.beats.resize(100);
    d.raw(c);
    expect_status(bench, in, DEF_ST_BAD_BEATS, "a 64-rule burst cut at beat 100");
    send_burst(in, g, 4, 47, port_rules(0x7300 + 47, 17, 0x73000 + 47));
    send_burst(in, g, 1, 0, port_rules(0x7000, 64, 0x7E000));
    expect_status(bench, in, DEF_ST_VISIBLE, "a 64-rule burst over the first one");
    std::vector<std::pair<Pred, Action>> bad = port_rules(0x7200, 64, 0x7D000);
    bad[63].second = with_jump(bad[63].second, g.stage, 1);
    d.raw(burst_command(d, g, 5, 0, bad));
    expect_status(bench, in, DEF_ST_BAD_ARG, "a 64-rule burst whose last action jumps back");
    send_burst(in, g, 5, 0, port_rules(0x7300, 47, 0x75000));
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings(40000);
  traffic.run(600);
  finish(bench, traffic);
}

// Copy in the middle of bursts

void test_update_burst_copy(Bench& bench) {
  const int group = 10;
  WcGroup wc[2];
  Traffic traffic(bench, [&](int, int) {
    return dport_frame(bench, static_cast<uint16_t>(0x8000 + bench.rng() % 0x140));
  });
  GroupSetup setup(30000, group, 100, 0xA0D);
  setup.receive_stage = 1;
  setup.wc = wc;
  setup.before_commit = [&](int w, Instance& in) {
    send_burst(in, wc[w], 2, 0, port_rules(0x8100, 64, 0x81000));
  };
  start_group(bench, setup);
  traffic.rings();
  traffic.run(200);

  // Queue bursts behind a near commit
  // Two go into invisible rules and run while the commit waits, and one into deleted rules.
  std::printf("a commit 0.3 us ahead with three 64-rule bursts queued behind it\n");
  int commit_tag[2] = {0, 0};
  int burst_tags[2][3] = {};
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    send_delete(in, wc[w], 2, ~uint64_t(0));
    in.flush_driver();
  }
  traffic.rings();
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    WcGroup& g = wc[w];
    d.commit(ns_ahead(bench, 100));
    commit_tag[w] = d.out.back().tag;
    send_burst(in, g, 0, 0, port_rules(0x8000, 64, 0x80000));
    burst_tags[w][0] = d.out.back().tag;
    send_burst(in, g, 1, 0, port_rules(0x8040, 64, 0x80040));
    burst_tags[w][1] = d.out.back().tag;
    send_burst(in, g, 2, 0, port_rules(0x8100, 64, 0x82000));
    burst_tags[w][2] = d.out.back().tag;
    d.set_default(g.stage, group, marked(0xA0E));
    in.flush_driver();
  }
  traffic.rings();
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    std::printf("%s: commit completed in cycle %llu, bursts in cycles %llu, %llu and %llu\n", in.name,
                static_cast<unsigned long long>(in.completion_cycle[commit_tag[w]]),
                static_cast<unsigned long long>(in.completion_cycle[burst_tags[w][0]]),
                static_cast<unsigned long long>(in.completion_cycle[burst_tags[w][1]]),
                static_cast<unsigned long long>(in.completion_cycle[burst_tags[w][2]]));
  }
  traffic.run(300);

  // Commit the bursts
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->driver->commit(0);
    bench.inst[w]->flush_driver();
  }
  traffic.rings();
  traffic.run(400);
  finish(bench, traffic);
}

// Commit queued behind long bursts

void test_update_commit_behind(Bench& bench) {
  const int group = 11;
  WcGroup wc[2];
  Traffic traffic(bench, [&](int, int) {
    return dport_frame(bench, static_cast<uint16_t>(0x9000 + bench.rng() % 0x80));
  });
  GroupSetup setup(30000, group, 110, 0xB01);
  setup.receive_stage = 2;
  setup.wc = wc;
  start_group(bench, setup);
  traffic.rings();
  traffic.run(100);

  int last_tag[2] = {0, 0};
  int epoch_old[2] = {0, 0};
  for (int round = 0; round < 2; ++round) {
    std::printf("round %d: a default, two 64-rule bursts and a commit in the past\n", round);
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      Driver& d = *in.driver;
      WcGroup& g = wc[w];
      d.set_default(g.stage, group, marked(0xB02 + static_cast<uint32_t>(round)));
      send_burst(in, g, 2 * round, 0, port_rules(0x9000 + 0x40 * round, 64, 0x90000 + 0x100 * static_cast<uint32_t>(round)));
      send_burst(in, g, 2 * round + 1, 0, port_rules(0x9020 + 0x40 * round, 64, 0x98000 + 0x100 * static_cast<uint32_t>(round)));
      last_tag[w] = d.out.back().tag;
      epoch_old[w] = in.core.active_epoch();
      d.commit(round ? time_at(bench, bench.cycle) : 0);
      in.flush_driver();
    }
    for (int w = 0; w < 2; ++w)
      bench.inst[w]->on_result = [&, w](const Expected& e, const Result& got) {
        Instance& self = *bench.inst[w];
        auto done = self.completion_cycle.find(last_tag[w]);
        const bool before = done == self.completion_cycle.end() || e.header.issue_cycle <= done->second;
        if (before && got.epoch != epoch_old[w]) {
          char msg[160];
          std::snprintf(msg, sizeof msg, "%s: header issued in cycle %llu, before the burst ahead of the commit completed, has the new epoch",
                        self.name, static_cast<unsigned long long>(e.header.issue_cycle));
          bench.error(msg);
        }
      };
    traffic.rings();
    traffic.run(300);
  }
  finish(bench, traffic);
}

// Commands behind pending bursts

void test_update_burst_pending(Bench& bench) {
  const int group = 12;
  WcGroup wc[2];
  Traffic traffic(bench, [&](int, int) {
    return dport_frame(bench, static_cast<uint16_t>(0xA000 + bench.rng() % 0xC0));
  });
  GroupSetup setup(30000, group, 120, 0xC0D);
  setup.receive_stage = 3;
  setup.wc = wc;
  start_group(bench, setup);
  traffic.rings();

  // Delete and rewrite a pending burst
  std::printf("a burst behind a commit, a delete of half its rules and a burst into them\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    WcGroup& g = wc[w];
    d.commit(ns_ahead(bench, 150));
    send_burst(in, g, 0, 0, port_rules(0xA000, 64, 0xA0000));
    send_delete(in, g, 0, 0xFFFFFFFFull);
    expect_status(bench, in, DEF_ST_OK, "a delete of rules whose burst waited for the copy");
    send_burst(in, g, 0, 0, port_rules(0xA000, 32, 0xA8000));
    expect_status(bench, in, DEF_ST_OK, "a burst into the rules just deleted");
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(300);

  // Commit right behind a pending burst
  std::printf("commit, 64-rule burst and commit back to back\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    WcGroup& g = wc[w];
    d.commit(ns_ahead(bench, 150));
    send_burst(in, g, 1, 0, port_rules(0xA040, 64, 0xB0000));
    d.commit(0);
    send_burst(in, g, 2, 0, port_rules(0xA080, 64, 0xB8000));
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(300);
  finish(bench, traffic);
}

// Displacement of deleted and uncommitted exact entries

// Buckets of a tuple whose source address alone varies, from the CRC state over key bytes 39 to 5
class TupleHash {
 public:
  TupleHash(Instance& in, int group) : in_(in), group_(group) {
    const Bits key = in.driver->flow_key(0, group, tuple_of(0, kDst, kSport, kDport));
    uint8_t head[35];
    for (int j = 0; j < 35; ++j) head[j] = key.byte(39 - j);
    state_[0] = crc32_ieee_update(0xFFFFFFFFu, head, 35);
    state_[1] = crc32_castagnoli_update(0xFFFFFFFFu, head, 35);
    first_ = key.byte(0);
  }

  int bucket(int table, uint32_t src) const {
    const uint8_t tail[5] = {static_cast<uint8_t>(src), static_cast<uint8_t>(src >> 8),
                             static_cast<uint8_t>(src >> 16), static_cast<uint8_t>(src >> 24), first_};
    const uint32_t crc = table ? crc32_castagnoli_update(state_[1], tail, 5) : crc32_ieee_update(state_[0], tail, 5);
    return static_cast<int>((crc ^ 0xFFFFFFFFu) & static_cast<uint32_t>(in_.ex_buckets - 1));
  }

  // Next source from *src on whose buckets meet the wants (-1 for any) and avoid the others
  uint32_t find(uint32_t* src, int want0, int want1, const std::vector<int>& avoid1) const {
    for (;; ++*src) {
      const int b0 = bucket(0, *src);
      const int b1 = bucket(1, *src);
      if ((want0 >= 0 && b0 != want0) || (want1 >= 0 && b1 != want1)) continue;
      if (std::find(avoid1.begin(), avoid1.end(), b1) != avoid1.end()) continue;
      const Bits key = in_.driver->flow_key(0, group_, tuple_of(*src, kDst, kSport, kDport));
      if (in_.core.bucket(0, key) != b0 || in_.core.bucket(1, key) != b1) {
        in_.bench.error("fast bucket search disagrees with the model hash");
        return (*src)++;
      }
      return (*src)++;
    }
  }

  std::vector<uint8_t> tuple(uint32_t src) const { return tuple_of(src, kDst, kSport, kDport); }

  static const uint32_t kDst = 0x0E100001;
  static const uint16_t kSport = 7000;
  static const uint16_t kDport = 7001;

 private:
  Instance& in_;
  int group_;
  uint32_t state_[2];
  uint8_t first_;
};

void test_update_exact_moves(Bench& bench) {
  const int group = 14;
  std::vector<std::vector<uint8_t>> flows[2];
  GroupSetup setup(30000, group, 14, 0xE0D);
  setup.port_rules = false;
  setup.tuple_flows = true;
  start_group(bench, setup);
  Traffic traffic(bench, [&](int w, int) {
    if (flows[w].empty()) return dport_frame(bench, 7001);
    return tuple_frame(flows[w][bench.rng() % flows[w].size()]);
  });

  // Key x fills its table-0 bucket with a, and its table-1 bucket with q by way of p
  std::printf("keys whose buckets the insert of x finds full, with one free place a move away\n");
  uint32_t x_src[2];
  uint32_t y_src[2];
  std::vector<uint32_t> a_src[2];
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const TupleHash hash(in, group);
    uint32_t src = 0x0E000000;
    x_src[w] = hash.find(&src, -1, -1, {});
    const int x0 = hash.bucket(0, x_src[w]);
    const int x1 = hash.bucket(1, x_src[w]);
    y_src[w] = hash.find(&src, x0, x1, {});
    std::vector<int> used1 = {x1};
    for (int i = 0; i < DEF_EX_WAYS; ++i) {
      a_src[w].push_back(hash.find(&src, x0, -1, used1));
      used1.push_back(hash.bucket(1, a_src[w].back()));
    }
    uint32_t p0 = hash.find(&src, -1, -1, used1);
    while (hash.bucket(0, p0) == x0) p0 = hash.find(&src, -1, -1, used1);
    const int c = hash.bucket(0, p0);
    std::vector<uint32_t> fill = {p0};
    for (int i = 1; i < DEF_EX_WAYS; ++i) fill.push_back(hash.find(&src, c, -1, used1));
    for (int i = 0; i < DEF_EX_WAYS; ++i) fill.push_back(hash.find(&src, c, x1, {}));
    std::printf("%s: x in buckets %d and %d, fill bucket %d\n", in.name, x0, x1, c);
    for (size_t i = 0; i < a_src[w].size(); ++i)
      d.add_flow(0, group, hash.tuple(a_src[w][i]), marked(0xA00 + static_cast<uint32_t>(i)));
    for (size_t i = 0; i < fill.size(); ++i)
      d.add_flow(0, group, hash.tuple(fill[i]), marked(0xF00 + static_cast<uint32_t>(i)));
    d.commit(0);
    in.flush_driver();
    for (uint32_t f : a_src[w]) flows[w].push_back(hash.tuple(f));
    for (uint32_t f : fill) flows[w].push_back(hash.tuple(f));
    flows[w].push_back(hash.tuple(x_src[w]));
    flows[w].push_back(hash.tuple(y_src[w]));
  }
  traffic.rings();
  traffic.run(200);

  // Delete the entry in way 0, then insert x so that the mover displaces the deleted entry
  std::printf("a deleted entry displaced by the mover, then its key inserted again\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const TupleHash hash(in, group);
    d.delete_flow(0, group, hash.tuple(a_src[w][0]));
    d.add_flow(0, group, hash.tuple(x_src[w]), marked(0xB00));
    std::printf("%s: insert of x makes %d moves\n", in.name, d.out.back().moves);
    d.add_flow(0, group, hash.tuple(a_src[w][0]), marked(0xA10));
    d.delete_flow(0, group, hash.tuple(a_src[w][1]));
    d.add_flow(0, group, hash.tuple(y_src[w]), marked(0xB01));
    std::printf("%s: insert of y makes %d moves\n", in.name, d.out.back().moves);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.driver->commit(ns_ahead(bench, 300));
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);

  // Delete the keys wherever the moves left them
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    const TupleHash hash(in, group);
    for (uint32_t f : {a_src[w][0], a_src[w][2], x_src[w], y_src[w]}) d.delete_flow(0, group, hash.tuple(f));
    d.commit(0);
    in.flush_driver();
  }
  traffic.rings();
  traffic.run(200);
  finish(bench, traffic);
}

// Segment swaps that reorder searched positions

void test_update_segment_order(Bench& bench) {
  const int group = 13;
  WcGroup wc[2];
  Traffic traffic(bench, [&](int, int) {
    return dport_frame(bench, static_cast<uint16_t>(0xB000 + bench.rng() % 6));
  });

  // Rules on the same ports at a higher index in earlier segments, and in a spare
  std::printf("matching rules in segments 0, 1, 2 and a spare\n");
  GroupSetup setup(30000, group, 130, 0xD0D);
  setup.receive_stage = 1;
  setup.wc = wc;
  setup.before_commit = [&](int w, Instance& in) {
    WcGroup& g = wc[w];
    send_burst(in, g, 0, 60, port_rules(0xB000, 4, 0xB00));
    send_burst(in, g, 1, 5, port_rules(0xB000, 4, 0xB10));
    send_burst(in, g, 2, 0, port_rules(0xB001, 4, 0xB20));
    send_burst(in, g, g.searched, 30, port_rules(0xB000, 6, 0xB30));
  };
  start_group(bench, setup);
  traffic.rings();
  traffic.run(200);

  // Swap positions in one epoch and across commits, with the commits ahead of the traffic
  const int swaps[][2] = {{0, 1}, {0, 2}, {1, 2}, {1, 2}, {2, -1}, {0, 3}};
  for (int step = 0; step < 6; step += 2) {
    std::printf("swaps %d and %d, then a commit\n", step, step + 1);
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      WcGroup& g = wc[w];
      for (int k = step; k < step + 2; ++k) {
        const int b = swaps[k][1] < 0 ? g.searched : swaps[k][1];
        send_swap(in, g, swaps[k][0], b);
      }
      in.driver->commit(ns_ahead(bench, 300));
      in.flush_driver();
    }
    traffic.rings();
    traffic.run(150);
  }
  finish(bench, traffic);
}
}  // namespace

bool run_update_edge_test(Bench& bench, const std::string& name) {
  if (name == "update_framing")
    test_update_framing(bench);
  else if (name == "update_bursts")
    test_update_bursts(bench);
  else if (name == "update_commits")
    test_update_commits(bench);
  else if (name == "update_exact")
    test_update_exact(bench);
  else if (name == "update_backpressure")
    test_update_backpressure(bench);
  else if (name == "update_reset_armed")
    test_update_reset_armed(bench);
  else if (name == "update_commit_capture")
    test_update_commit_capture(bench);
  else if (name == "update_commit_time")
    test_update_commit_time(bench);
  else if (name == "update_burst_banks")
    test_update_burst_banks(bench);
  else if (name == "update_burst_copy")
    test_update_burst_copy(bench);
  else if (name == "update_commit_behind")
    test_update_commit_behind(bench);
  else if (name == "update_burst_pending")
    test_update_burst_pending(bench);
  else if (name == "update_exact_moves")
    test_update_exact_moves(bench);
  else if (name == "update_segment_order")
    test_update_segment_order(bench);
  else
    return false;
  return true;
}
