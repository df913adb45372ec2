// Top-level tests of counters, meters and RSS

#include <cstdio>
#include <cstring>

#include "tests_post.h"

#include "dfc_defs.h"
#include "dfc_regs.h"

uint32_t rate(double bytes_per_ns) {
  return static_cast<uint32_t>(bytes_per_ns * (1u << kTokenFraction) + 0.5);
}

MeterConfig meter(double cir, double pir, uint32_t cbs, uint32_t pbs, bool aware, bool drop_red) {
  MeterConfig m;
  m.enable = true;
  m.aware = aware;
  m.drop_red = drop_red;
  m.cir = rate(cir);
  m.pir = rate(pir);
  m.cbs = cbs;
  m.pbs = pbs;
  return m;
}

PacketSpec udp_v4(uint32_t src, uint32_t dst, uint16_t sport, uint16_t dport, int length) {
  PacketSpec s;
  s.ip.version = 4;
  for (int i = 0; i < 4; ++i) {
    s.ip.src[12 + i] = static_cast<uint8_t>(src >> (24 - 8 * i));
    s.ip.dst[12 + i] = static_cast<uint8_t>(dst >> (24 - 8 * i));
  }
  s.l4.type = DEF_L4_UDP;
  s.l4.sport = sport;
  s.l4.dport = dport;
  s.length = length;
  return s;
}

void issue(Bench& bench, Instance& in, Command c) {
  in.driver->raw(c);
  in.post.note_command(in.driver->out.back(), bench.cycle);
  in.flush_driver();
}

void wait_ring(Bench& bench, Instance& in) {
  bench.wait_until([&] { return in.ring.idle(); }, 200000, "commands to complete");
}

bool rings_idle(Bench& bench) { return bench.rx().ring.idle() && bench.tx().ring.idle(); }

void read_counter(Bench& bench, Instance& in, const CounterId& c, bool clear) {
  issue(bench, in, cnt_read_command(c.bank, c.index, clear));
}

void read_meter(Bench& bench, Instance& in, int meter, bool config) {
  issue(bench, in, mtr_read_command(meter, config));
}

void read_back_meters(Bench& bench, const std::vector<int>* meters) {
  std::printf("meters read back\n");
  uint64_t checked[2];
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    checked[w] = in.post.meter_reads_checked;
    for (int m : meters[w]) {
      read_meter(bench, in, m, true);
      read_meter(bench, in, m, false);
    }
  }
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the meter reads");
  bench.drain();
  check_reads_settled(bench);
  for (int w = 0; w < 2; ++w) {
    const Instance& in = *bench.inst[w];
    const uint64_t done = in.post.meter_reads_checked - checked[w];
    std::printf("  %s: %llu meter reads checked\n", in.name, static_cast<unsigned long long>(done));
    if (done != 2 * meters[w].size())
      bench.error(std::string(in.name) + ": " + std::to_string(2 * meters[w].size()) +
                  " meter reads sent, " + std::to_string(done) + " checked");
  }
}

bool macs_idle(Bench& bench) {
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p)
      if (!bench.inst[w]->mac[p].idle()) return false;
  return true;
}

Action counted(int bank, int index, int meter_index) {
  Action a;
  a.cnt_v = true;
  a.cnt = bank << 12 | index;
  if (meter_index >= 0) {
    a.mtr_v = true;
    a.mtr = meter_index;
  }
  return a;
}

void print_post(Bench& bench) {
  for (int w = 0; w < 2; ++w) {
    const Instance& in = *bench.inst[w];
    std::printf("%s: %llu results, %llu metered (green %llu, yellow %llu, red %llu), %llu dropped "
                "red, %llu RSS hashes, %llu counter reads checked, %llu meter reads checked (%llu "
                "with more than one state allowed)\n",
                in.name, static_cast<unsigned long long>(in.results),
                static_cast<unsigned long long>(in.post.metered),
                static_cast<unsigned long long>(in.post.colors[DEF_COLOR_GREEN]),
                static_cast<unsigned long long>(in.post.colors[DEF_COLOR_YELLOW]),
                static_cast<unsigned long long>(in.post.colors[DEF_COLOR_RED]),
                static_cast<unsigned long long>(in.post.meter_drops),
                static_cast<unsigned long long>(in.post.rss_hashed),
                static_cast<unsigned long long>(in.post.reads_checked),
                static_cast<unsigned long long>(in.post.meter_reads_checked),
                static_cast<unsigned long long>(in.post.meter_reads_in_doubt));
  }
}

void check_reads_settled(Bench& bench) {
  for (int w = 0; w < 2; ++w)
    if (bench.inst[w]->post.pending_reads())
      bench.error(std::string(bench.inst[w]->name) + ": counter or meter reads left unchecked");
}

namespace {

// Colors of the results of one destination port, in result order
struct ColorLog {
  std::map<int, std::vector<int>> by_dport;
  std::map<int, int> fates;
};

void log_colors(Bench& bench, ColorLog* logs) {
  for (int w = 0; w < 2; ++w) {
    ColorLog* log = &logs[w];
    bench.inst[w]->on_result = [log](const Expected& e, const Result& got) {
      const int dport = static_cast<int>(hv_get(e.hv, DEF_HV_OUTER + DEF_L_DPORT, 2));
      log->by_dport[dport].push_back(got.color);
      ++log->fates[got.fate];
    };
  }
}

// Counters and meters

const int kDefaultMeter = 7;
const int kMeterA = 100;
const int kMeterB = 1023;
const int kMeterC = 512;
const int kSlowMeter = 300;
const uint16_t kPortA = 1;
const uint16_t kPortB = 2;
const uint16_t kPortC = 3;
const uint16_t kPortSlow = 4;
const uint16_t kPortOther = 9;
const std::vector<int> kUsedMeters = {kDefaultMeter, kMeterA, kMeterB, kMeterC, kSlowMeter};

// Every header takes the group default unless its destination port selects meter A, B, C or
// the slow meter. The receive instance counts once more in stage 1, where port C overrides
// the meter.
std::vector<CounterId> load_metering(Bench& bench, Instance& in) {
  Driver& d = *in.driver;
  std::vector<CounterId> used;
  if (in.which == kReceive) {
    d.define_group(0, 0, {F_DPORT}, {}, false);
    d.define_group(1, 0, {F_DPORT}, {}, false);
    const int ports[3] = {kPortA, kPortB, kPortSlow};
    const int meters[3] = {kMeterA, kMeterB, kSlowMeter};
    for (int i = 0; i < 3; ++i) {
      Action a = counted(0, 1 + i, meters[i]);
      a.fate = DFC_FATE_QUEUE;
      a.queue = 10 + i;
      a.jump_v = true;
      a.jump_stage = 1;
      a.jump_group = 0;
      d.add_rule(0, 0, i + 1, {pred_value(F_DPORT, ports[i], 0xFFFF)}, a);
      used.push_back({0, 1 + i});
    }
    Action def = counted(0, 0, kDefaultMeter);
    def.fate = DFC_FATE_QUEUE;
    def.queue = 4;
    def.jump_v = true;
    def.jump_stage = 1;
    def.jump_group = 0;
    d.set_default(0, 0, def);
    d.add_rule(1, 0, 1, {pred_value(F_DPORT, kPortC, 0xFFFF)}, counted(1, 3, kMeterC));
    d.set_default(1, 0, counted(1, kCounters - 1, -1));
    used.push_back({0, 0});
    used.push_back({1, 3});
    used.push_back({1, kCounters - 1});
  } else {
    d.define_group(0, 0, {F_DPORT}, {}, false);
    const int ports[4] = {kPortA, kPortB, kPortC, kPortSlow};
    const int meters[4] = {kMeterA, kMeterB, kMeterC, kSlowMeter};
    for (int i = 0; i < 4; ++i) {
      Action a = counted(2, 100 + i, meters[i]);
      a.fate = DFC_FATE_QUEUE;
      a.queue = 20 + i;
      d.add_rule(0, 0, i + 1, {pred_value(F_DPORT, ports[i], 0xFFFF)}, a);
      used.push_back({2, 100 + i});
    }
    d.set_default(0, 0, counted(3, 77, kDefaultMeter));
    used.push_back({3, 77});
  }
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();
  return used;
}

void configure_meters(Bench& bench, Instance& in) {
  // Line-rate 64-byte frames bring about 19 bytes per ns, so these rates give all three colors
  issue(bench, in, mtr_config_command(kDefaultMeter, meter(5.0, 10.0, 3000, 6000, false, false)));

  // Refused bursts of 0 leave the meter as it was
  issue(bench, in, mtr_config_command(kDefaultMeter, meter(1.0, 1.0, 0, 6000, false, true)));
  issue(bench, in, mtr_config_command(kDefaultMeter, meter(1.0, 1.0, 3000, 0, false, true)));
  issue(bench, in, mtr_config_command(kMeterA, meter(2.0, 4.0, 1500, 3000, false, true)));
  issue(bench, in, mtr_config_command(kMeterB, meter(3.0, 6.0, 2000, 4000, true, false)));
  issue(bench, in, mtr_config_command(kMeterC, meter(1.5, 3.0, 1000, 2000, true, true)));
  MeterConfig slow;
  slow.enable = true;
  slow.pir = rate(1.0);
  slow.pbs = 100000;
  slow.cir = rate(0.001);
  slow.cbs = 10000;
  issue(bench, in, mtr_config_command(kSlowMeter, slow));
}

void set_dscp_colors(Bench& bench) {
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    for (int i = 0; i < 4; ++i) {
      const uint32_t value = static_cast<uint32_t>(bench.rng());
      bench.write(w, DFC_REG_DSCP_COLOR(i), value);
      in.post.dscp_color[i] = value;
    }
  }
  bench.run(2 * DEF_SLOT_FRAME);
}

// Frames of one port spread over the given destination ports, with random DSCP
void offer_ports(Bench& bench, Instance& in, int port, int count, const std::vector<uint16_t>& dports,
                 int length = 64) {
  for (int i = 0; i < count; ++i) {
    PacketSpec s = udp_v4(0x0A000001 + static_cast<uint32_t>(bench.rng() % 64), 0x0A010001,
                          static_cast<uint16_t>(1000 + i), dports[i % dports.size()], length);
    s.ip.tos = static_cast<uint8_t>((bench.rng() % 64) << 2);
    in.send(bench.make_frame(s), port);
  }
}

// Run while reading counters every few hundred cycles, with and without clear, and a meter
void run_with_reads(Bench& bench, const std::vector<CounterId>* used, int rounds) {
  for (int round = 0; round < rounds; ++round) {
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      const std::vector<CounterId>& list = used[w];
      read_counter(bench, in, list[round % list.size()], round % 3 == 2);
      read_meter(bench, in, kUsedMeters[round % kUsedMeters.size()], round % 2);
    }
    bench.run(300 + bench.rng() % 200);
  }
}

// Slow committed bucket: 1,000-byte frames 1 ms apart on each instance
void slow_bucket_run(Bench& bench, int frames, uint64_t* next_ts, ColorLog* logs, const char* what) {
  std::printf("%s: %d frames of 1,000 bytes, 1 ms apart\n", what, frames);
  for (int w = 0; w < 2; ++w) logs[w].by_dport[kPortSlow].clear();
  for (int i = 0; i < frames; ++i) {
    bench.time_adjust += static_cast<int64_t>(*next_ts) - static_cast<int64_t>(bench.time_ns());
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      in.send(bench.make_frame(udp_v4(0x0A000001, 0x0A010001, 5000, kPortSlow, 1000)), w);
    }
    bench.run(200);
    *next_ts += 1000000;
  }
  bench.drain();
  for (int w = 0; w < 2; ++w) {
    const std::vector<int>& colors = logs[w].by_dport[kPortSlow];
    int green = 0;
    for (int c : colors) green += c == DEF_COLOR_GREEN;
    std::printf("  %s: %d of %zu green\n", bench.inst[w]->name, green, colors.size());
    if (colors.size() != static_cast<size_t>(frames) || green != frames)
      bench.error(std::string(bench.inst[w]->name) + ": " + what + " did not stay green");
  }
}

void test_counters_meters(Bench& bench) {
  // Start far enough from zero for the time bus to step back by a second
  bench.time_base = 5000000000ull;
  bench.power_up();
  ColorLog logs[2];
  log_colors(bench, logs);

  std::printf("counters read 0 after reset\n");
  for (int w = 0; w < 2; ++w)
    for (int bank = 0; bank < 4; ++bank) {
      read_counter(bench, *bench.inst[w], {bank, static_cast<int>(bench.rng() % kCounters)}, false);
      read_counter(bench, *bench.inst[w], {bank, 0}, true);
    }
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);

  std::printf("rules, meters and the DSCP color table\n");
  std::vector<CounterId> used[2];
  for (int w = 0; w < 2; ++w) used[w] = load_metering(bench, *bench.inst[w]);
  for (int w = 0; w < 2; ++w) configure_meters(bench, *bench.inst[w]);
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  set_dscp_colors(bench);
  bench.run(2000);

  std::printf("every frame on one counter and one meter at line rate, with reads\n");
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) offer_ports(bench, *bench.inst[w], p, 3000, {kPortOther});
  run_with_reads(bench, used, 12);
  bench.wait_until([&] { return macs_idle(bench); }, 100000, "the line-rate frames");
  bench.drain();

  std::printf("meters A, B, A at line rate, and the stage 1 meter override\n");
  for (int w = 0; w < 2; ++w) {
    offer_ports(bench, *bench.inst[w], 0, 3000, {kPortA, kPortB, kPortA, kPortC});
    offer_ports(bench, *bench.inst[w], 1, 3000, {kPortB, kPortA, kPortOther, kPortC});
  }
  run_with_reads(bench, used, 12);
  bench.wait_until([&] { return macs_idle(bench); }, 100000, "the A, B, A frames");
  bench.drain();

  std::printf("long frames that fill the window at line rate\n");
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p)
      offer_ports(bench, *bench.inst[w], p, 400, {kPortA, kPortB, kPortOther}, 200 + 40 * p);
  run_with_reads(bench, used, 6);
  bench.wait_until([&] { return macs_idle(bench); }, 100000, "the long frames");
  bench.drain();

  std::printf("a timestamp 500 ns behind the meter time keeps the meter time\n");
  for (int w = 0; w < 2; ++w) offer_ports(bench, *bench.inst[w], 0, 40, {kPortA});
  bench.run(40);
  bench.time_adjust -= 500;
  for (int w = 0; w < 2; ++w) offer_ports(bench, *bench.inst[w], 1, 40, {kPortA});
  bench.drain();

  uint64_t next_ts = bench.time_ns() + 1000000;
  slow_bucket_run(bench, 24, &next_ts, logs, "slow committed bucket");
  std::printf("time bus stepped back by 1 s\n");
  next_ts -= 1000000000ull;
  slow_bucket_run(bench, 24, &next_ts, logs, "refill after the step back");

  std::printf("final reads with clear, then reads of zero\n");
  for (int w = 0; w < 2; ++w)
    for (const CounterId& c : used[w]) read_counter(bench, *bench.inst[w], c, true);
  for (int w = 0; w < 2; ++w)
    for (const CounterId& c : used[w]) read_counter(bench, *bench.inst[w], c, false);
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the final reads");
  bench.drain();
  check_reads_settled(bench);
  const std::vector<int> meters[2] = {kUsedMeters, kUsedMeters};
  read_back_meters(bench, meters);

  std::printf("counters read 0 and meters unconfigured after a reset of the receive instance\n");
  bench.check_stats(kReceive);
  bench.reset_instance(kReceive, 8);
  for (const CounterId& c : used[kReceive]) read_counter(bench, bench.rx(), c, false);
  wait_ring(bench, bench.rx());
  bench.drain();
  check_reads_settled(bench);
  const std::vector<int> reset_meters[2] = {kUsedMeters, {}};
  read_back_meters(bench, reset_meters);

  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.on_result = nullptr;
    if (in.post.colors[DEF_COLOR_GREEN] == 0 || in.post.colors[DEF_COLOR_YELLOW] == 0 ||
        in.post.colors[DEF_COLOR_RED] == 0 || in.post.meter_drops == 0)
      bench.error(std::string(in.name) + ": the traffic did not reach every color and a red drop");
    if (w == kTransmit) bench.check_stats(w);
  }
  print_post(bench);
}

// Meter configuration time

const int kTimedMeter = 600;
const int kTimedRounds = 16;
const uint16_t kPortTimed = 5;

// A stingy meter turns red within a few frames and a generous one stays green a while, so the
// colors show on which side of the write each header fell
MeterConfig timed_meter(int round) {
  if (round % 4 == 3) {
    MeterConfig off;
    return off;
  }
  if (round % 2 == 0) return meter(0.5, 1.0, 64, 200, round % 4 == 2, false);
  return meter(8.0, 16.0, 3000, 6000, false, round % 3 == 0);
}

void test_meter_config_time(Bench& bench) {
  bench.power_up();
  std::printf("one rule naming the timed meter on each instance\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    d.define_group(0, 0, {F_DPORT}, {}, false);
    Action a = counted(in.which == kReceive ? 0 : 2, 5, kTimedMeter);
    a.fate = DFC_FATE_QUEUE;
    a.queue = 50;
    d.add_rule(0, 0, 1, {pred_value(F_DPORT, kPortTimed, 0xFFFF)}, a);
    d.flush();
    d.commit(bench.time_ns());
    in.flush_driver();
    issue(bench, in, mtr_config_command(kTimedMeter, timed_meter(1)));
  }
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  set_dscp_colors(bench);

  // Write the meter while 64-byte frames on both ports reach it, and read it right behind the
  // write, so headers fall on both sides of the write's slot with timestamps a few ns from the
  // meter time it sets
  uint64_t in_flight[2];
  uint64_t near[2];
  for (int w = 0; w < 2; ++w) {
    in_flight[w] = bench.inst[w]->post.written_in_flight;
    near[w] = bench.inst[w]->post.near_write_time;
  }
  for (int round = 0; round < kTimedRounds; ++round) {
    const MeterConfig cfg = timed_meter(round);
    std::printf("round %d: meter %s under line-rate traffic\n", round,
                cfg.enable ? "written" : "disabled");
    for (int w = 0; w < 2; ++w)
      for (int p = 0; p < 2; ++p) offer_ports(bench, *bench.inst[w], p, 80, {kPortTimed});
    bench.run(40 + bench.rng() % 60);
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      issue(bench, in, mtr_config_command(kTimedMeter, cfg));
      read_meter(bench, in, kTimedMeter, false);
      read_meter(bench, in, kTimedMeter, true);
    }
    bench.wait_until([&] { return macs_idle(bench); }, 100000, "the timed frames");
    bench.drain();
    const std::vector<int> meters[2] = {{kTimedMeter}, {kTimedMeter}};
    read_back_meters(bench, meters);
  }

  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const uint64_t met = in.post.written_in_flight - in_flight[w];
    const uint64_t close = in.post.near_write_time - near[w];
    std::printf("%s: %llu headers met the meter with its write in flight, %llu were stamped "
                "within %llu ns of the time a write set\n",
                in.name, static_cast<unsigned long long>(met), static_cast<unsigned long long>(close),
                static_cast<unsigned long long>(kNearWrite));
    if (met == 0) bench.error(std::string(in.name) + ": no header met a meter write in flight");
    if (close == 0)
      bench.error(std::string(in.name) + ": no header was stamped close to a write's time");
    if (in.post.colors[DEF_COLOR_GREEN] == 0 || in.post.colors[DEF_COLOR_YELLOW] == 0 ||
        in.post.colors[DEF_COLOR_RED] == 0)
      bench.error(std::string(in.name) + ": the traffic did not reach every color");
    bench.check_stats(w);
  }
  print_post(bench);
}

// RSS

const uint8_t kPublishedKey[kRssKeyBytes] = {
    0x6d, 0x5a, 0x56, 0xda, 0x25, 0x5b, 0x0e, 0xc2, 0x41, 0x67, 0x25, 0x3d, 0x43, 0xa3,
    0x8f, 0xb0, 0xd0, 0xca, 0x2b, 0xcb, 0xae, 0x7b, 0x30, 0xb4, 0x77, 0xcb, 0x2d, 0xa3,
    0x80, 0x30, 0xf2, 0x0c, 0x6a, 0x42, 0xb7, 0x3b, 0xbe, 0xac, 0x01, 0xfa};

// The verification suite's first IPv4 entry: 66.9.149.187:2794 to 161.142.100.80:1766
const uint32_t kVectorSrc = 0x420995BB;
const uint32_t kVectorDst = 0xA18E6450;
const uint16_t kVectorSport = 2794;
const uint16_t kVectorDport = 1766;
const uint32_t kVectorHashL4 = 0x51ccc178;
const uint32_t kVectorHashIp = 0x323e8fc2;

bool toeplitz_self_check(Bench& bench) {
  std::vector<uint8_t> tuple;
  for (int i = 3; i >= 0; --i) tuple.push_back(static_cast<uint8_t>(kVectorSrc >> (8 * i)));
  for (int i = 3; i >= 0; --i) tuple.push_back(static_cast<uint8_t>(kVectorDst >> (8 * i)));
  const uint32_t ip = toeplitz(kPublishedKey, tuple);
  tuple.push_back(kVectorSport >> 8);
  tuple.push_back(kVectorSport & 0xFF);
  tuple.push_back(kVectorDport >> 8);
  tuple.push_back(kVectorDport & 0xFF);
  const uint32_t l4 = toeplitz(kPublishedKey, tuple);
  std::printf("model Toeplitz of the published vector: 0x%08x and 0x%08x\n", ip, l4);
  if (ip != kVectorHashIp || l4 != kVectorHashL4) {
    bench.error("the model's Toeplitz hash does not give the published values");
    return false;
  }
  return true;
}

// Contexts and their hash types; the last one hashes nothing
const int kContexts[6] = {1, 2, 17, 40, 62, 63};
const int kHashTypes[6] = {kHashIpv4 | kHashL4,
                           kHashIpv6 | kHashL4,
                           kHashIpv4 | kHashIpv6,
                           kHashIpv4 | kHashIpv6 | kHashL4 | kHashInner,
                           kHashIpv6 | kHashInner,
                           0};

void write_rss_table(Bench& bench, Instance& in, int context) {
  for (int first = 0; first < kRssEntries; first += 16) {
    int queues[16];
    for (int& q : queues) q = static_cast<int>(bench.rng() % 4096);
    issue(bench, in, rss_table_command(context, first, queues));
  }
}

void load_rss(Bench& bench, Instance& in) {
  Driver& d = *in.driver;
  d.define_group(0, 0, {F_SPORT, F_DPORT}, {}, false);

  // The low bits of the source port pick the context, and the vector's port its own context
  Action vector_action;
  vector_action.fate = DFC_FATE_RSS;
  vector_action.queue = 5;
  d.add_rule(0, 0, 1, {pred_value(F_DPORT, kVectorDport, 0xFFFF)}, vector_action);
  for (int i = 0; i < 6; ++i) {
    Action a;
    a.fate = DFC_FATE_RSS;
    a.queue = kContexts[i];
    a.mark_v = true;
    a.mark = static_cast<uint32_t>(0x100 + i);
    d.add_rule(0, 0, 2 + i, {pred_value(F_SPORT, static_cast<uint64_t>(i), 0x7)}, a);
  }
  Action def;
  def.fate = DFC_FATE_RSS;
  def.queue = kContexts[0];
  d.set_default(0, 0, def);
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();

  for (int i = 0; i < 6; ++i) {
    uint8_t key[kRssKeyBytes];
    for (uint8_t& k : key) k = static_cast<uint8_t>(bench.rng());
    issue(bench, in, rss_key_command(kContexts[i], kHashTypes[i], key));
    write_rss_table(bench, in, kContexts[i]);
  }
  issue(bench, in, rss_key_command(5, kHashIpv4 | kHashL4, kPublishedKey));
  write_rss_table(bench, in, 5);

  // Refused writes change nothing: a reserved hash type bit and a table start off a group
  uint8_t zero_key[kRssKeyBytes] = {};
  int zero_queues[16] = {};
  issue(bench, in, rss_key_command(kContexts[0], 0x10 | kHashIpv4, zero_key));
  issue(bench, in, rss_table_command(kContexts[0], 8, zero_queues));
}

void test_rss(Bench& bench) {
  bench.power_up();
  toeplitz_self_check(bench);
  for (int w = 0; w < 2; ++w) load_rss(bench, *bench.inst[w]);
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  bench.run(200);

  std::printf("the published vector through the block\n");
  std::map<int, uint32_t> vector_hash[2];
  for (int w = 0; w < 2; ++w) {
    std::map<int, uint32_t>* seen = &vector_hash[w];
    bench.inst[w]->on_result = [seen](const Expected& e, const Result& got) {
      if (hv_get(e.hv, DEF_HV_OUTER + DEF_L_DPORT, 2) == kVectorDport) (*seen)[e.frame_id] = got.rss_hash;
    };
    for (int p = 0; p < 2; ++p) {
      PacketSpec s = udp_v4(kVectorSrc, kVectorDst, kVectorSport, kVectorDport, 64);
      s.l4.type = p ? DEF_L4_TCP : DEF_L4_UDP;
      bench.inst[w]->send(bench.make_frame(s), p);
    }
  }
  bench.drain();
  for (int w = 0; w < 2; ++w) {
    if (vector_hash[w].size() != 2) bench.error("the published vector frames gave no results");
    for (const auto& h : vector_hash[w]) {
      std::printf("  %s: hash 0x%08x\n", bench.inst[w]->name, h.second);
      if (h.second != kVectorHashL4) bench.error("the block's hash of the published vector differs");
    }
    bench.inst[w]->on_result = nullptr;
  }

  std::printf("random traffic over six contexts, outer and inner headers\n");
  TrafficMix mix;
  mix.tunnel_percent = 40;
  mix.ipv6_percent = 50;
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p)
      for (int i = 0; i < 1500; ++i)
        bench.inst[w]->send(bench.make_frame(random_packet(bench.rng, mix)), p);
  bench.run(1500);

  std::printf("indirection and keys rewritten under traffic\n");
  for (int w = 0; w < 2; ++w) {
    write_rss_table(bench, *bench.inst[w], kContexts[0]);
    uint8_t key[kRssKeyBytes];
    for (uint8_t& k : key) k = static_cast<uint8_t>(bench.rng());
    issue(bench, *bench.inst[w], rss_key_command(kContexts[3], kHashTypes[3], key));
  }
  bench.drain();
  print_post(bench);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    if (in.post.rss_hashed == 0) bench.error(std::string(in.name) + ": no header was hashed");
    bench.check_stats(w);
  }
}

}  // namespace

bool run_post_test(Bench& bench, const std::string& name) {
  if (name == "counters_meters")
    test_counters_meters(bench);
  else if (name == "meter_config_time")
    test_meter_config_time(bench);
  else if (name == "rss")
    test_rss(bench);
  else
    return run_length_test(bench, name) || run_meter_test(bench, name) ||
           run_meter_edge_test(bench, name);
  return true;
}
