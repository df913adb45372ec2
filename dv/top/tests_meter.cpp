// Top-level test of a meter charged in back-to-back cycles

#include <algorithm>
#include <cstdio>
#include <map>

#include "dfc_defs.h"
#include "dfc_regs.h"
#include "tests_post.h"

namespace {

const int kMeterA = 515;
const int kMeterB = 516;
const uint16_t kPortA = 61;
const uint16_t kPortB = 62;
const int kCounterBase = 900;
const int kRounds = 4;
const int kShortFrames = 300;  // per port and round
const int kBesideFrames = 380;  // on the short port beside the long frames
const int kLongPortFrames = 60;
const int kLongPercent = 20;
const int kL2Header = 14;
const int kMisstate = 400;  // bytes by which an IP length field may miss

// Both ports at line rate in 64-byte frames bring about 19 bytes per ns
const double kOffered = 19.0;

enum Pattern { kOneMeter, kAlternate, kRuns, kPatterns };

const char* const kPatternNames[kPatterns] = {
    "every header on meter A", "port 0 on A and port 1 on B, so A, B, A",
    "A or B at random for every frame"};

// Part of the offered load that reaches meters A and B
const double kShare[kPatterns][2] = {{1.0, 0.0}, {0.5, 0.5}, {0.6, 0.4}};

enum Regime { kNearEmpty, kNearFull, kAtLength, kRegimes };

const char* const kRegimeNames[kRegimes] = {"near empty", "near full", "full at a frame length"};

enum LengthKind { kTrueIp, kShortIp, kLongIp, kShortIpv6, kNonIp, kKinds };

const uint32_t kBursts[] = {64, 100, 128, 192, 256};

// Results of one instance in acceptance order
struct HammerLog {
  int pattern = 0;
  int meter[2] = {-1, -1};  // of the last two headers
  uint64_t issue[2] = {0, 0};
  std::map<int, int> last_color;
  uint64_t back_to_back = 0;  // same meter in consecutive cycles
  uint64_t sandwiched = 0;    // same meter two cycles apart, the other one between
  uint64_t turns[4][4] = {};  // color after color on one meter
  uint64_t colors[kPatterns][4] = {};
};

double uniform(Bench& bench, double low, double high) {
  return low + (high - low) * static_cast<double>(bench.rng() % 100000) / 100000.0;
}

uint32_t pick_burst(Bench& bench) { return kBursts[bench.rng() % 5]; }

// Rates around the meter's part of the offered load keep a bucket near empty, or near its
// burst size so that the refill is capped on some headers and not on others. Beside long
// frames the bursts hold a few of them, so that they are colored green or yellow and their
// differences are charged.
MeterConfig hammer_meter(Bench& bench, Regime regime, double share, bool large, bool aware,
                         bool drop_red) {
  const double load = std::max(share, 0.3) * kOffered;
  const uint32_t large_burst = 1500 + static_cast<uint32_t>(bench.rng() % 6500);
  const uint32_t large_excess = static_cast<uint32_t>(bench.rng() % 4000);
  if (regime == kNearEmpty) {
    const uint32_t cbs = large ? large_burst
                               : bench.rng() % 2 ? pick_burst(bench) : 64 + bench.rng() % 400;
    const uint32_t excess = large ? large_excess : static_cast<uint32_t>(bench.rng() % 400);
    return meter(load * uniform(bench, 0.3, 0.8), load * uniform(bench, 0.8, 1.05), cbs,
                 cbs + excess, aware, drop_red);
  }
  if (regime == kNearFull) {
    const uint32_t cbs = large ? large_burst : pick_burst(bench);
    const uint32_t excess = large ? large_excess : pick_burst(bench) - 64;
    const double cir = load * uniform(bench, 0.95, 1.4);
    return meter(cir, cir * uniform(bench, 1.0, 1.4), cbs, cbs + excess, aware, drop_red);
  }

  // Refill enough between headers to reach the cap, which equals a common frame length
  const uint32_t cbs = kBursts[bench.rng() % 3];
  const double cir = load * uniform(bench, 2.0, 4.0);
  return meter(cir, cir * uniform(bench, 1.0, 1.5), cbs, std::max(cbs, kBursts[bench.rng() % 4]),
               aware, drop_red);
}

// Lengths that equal the burst sizes of the full regime turn up often
int short_length(Bench& bench) {
  static const int kLengths[6] = {64, 64, 64, 64, 100, 128};
  const int pick = static_cast<int>(bench.rng() % 8);
  return pick < 6 ? kLengths[pick] : 65 + static_cast<int>(bench.rng() % 63);
}

PacketSpec hammer_frame(Bench& bench, uint16_t dport, int length, LengthKind kind) {
  PacketSpec s;
  if (kind != kNonIp)
    s = udp_v4(0x0A000001 + static_cast<uint32_t>(bench.rng() % 64), 0x0A010001,
               static_cast<uint16_t>(2000 + bench.rng() % 1000), dport, length);
  s.length = length;
  s.ip.tos = static_cast<uint8_t>((bench.rng() % 64) << 2);
  const int miss = 1 + static_cast<int>(bench.rng() % kMisstate);
  if (kind == kShortIp) s.ip.length_field = std::max(length - kL2Header - miss, 20);
  if (kind == kLongIp) s.ip.length_field = length - kL2Header + miss;
  if (kind == kShortIpv6) {
    s.ip.version = 6;
    s.ip.src[0] = 0x20;
    s.ip.dst[0] = 0x20;
    s.ip.length_field = 20;
  }
  return s;
}

// Meter A or B for a frame of the given pattern on the given port
bool to_meter_a(Bench& bench, int pattern, int port) {
  if (pattern == kAlternate) return port == 0;
  if (pattern == kRuns) return bench.rng() % 5 < 3;
  return true;
}

Frame short_frame(Bench& bench, int pattern, int port) {
  const uint16_t dport = to_meter_a(bench, pattern, port) ? kPortA : kPortB;
  return bench.make_frame(hammer_frame(bench, dport, short_length(bench), kTrueIp));
}

// A long frame goes to the meter that the other port charges, so its difference lands among
// that port's headers. Non-IP frames take the group default, which names meter A.
Frame long_frame(Bench& bench, int pattern, int port) {
  const bool to_a = to_meter_a(bench, pattern, 1 - port);
  static const LengthKind kWeighted[10] = {kTrueIp, kShortIp, kShortIp, kShortIp, kLongIp,
                                           kLongIp, kLongIp, kShortIpv6, kNonIp, kNonIp};
  LengthKind kind = kWeighted[bench.rng() % 10];
  if (kind == kNonIp && !to_a) kind = kShortIp;
  const int length = bench.rng() % 4 == 0 ? 129 + static_cast<int>(bench.rng() % 1500)
                                          : 1629 + static_cast<int>(bench.rng() % 4400);
  return bench.make_frame(hammer_frame(bench, to_a ? kPortA : kPortB, length, kind));
}

void load_hammer_rules(Bench& bench, Instance& in) {
  Driver& d = *in.driver;
  const int bank = in.which == kReceive ? 0 : 2;
  d.define_group(0, 0, {F_DPORT}, {}, false);
  const uint16_t ports[2] = {kPortA, kPortB};
  const int meters[2] = {kMeterA, kMeterB};
  for (int i = 0; i < 2; ++i) {
    Action a = counted(bank, kCounterBase + i, meters[i]);
    a.fate = DFC_FATE_QUEUE;
    a.queue = 60 + i;
    d.add_rule(0, 0, i + 1, {pred_value(F_DPORT, ports[i], 0xFFFF)}, a);
  }
  Action def = counted(bank, kCounterBase + 2, kMeterA);
  def.fate = DFC_FATE_QUEUE;
  def.queue = 62;
  d.set_default(0, 0, def);
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();
}

void log_results(Bench& bench, HammerLog* logs) {
  for (int w = 0; w < 2; ++w) {
    HammerLog* log = &logs[w];
    bench.inst[w]->on_result = [log](const Expected& e, const Result& got) {
      const uint16_t dport = static_cast<uint16_t>(hv_get(e.hv, DEF_HV_OUTER + DEF_L_DPORT, 2));
      const int m = dport == kPortB ? kMeterB : kMeterA;
      const uint64_t issue = e.header.issue_cycle;
      if (log->meter[0] == m && issue == log->issue[0] + 1) ++log->back_to_back;
      if (log->meter[1] == m && log->meter[0] != m && issue == log->issue[1] + 2)
        ++log->sandwiched;
      auto last = log->last_color.find(m);
      if (last != log->last_color.end()) ++log->turns[last->second & 3][got.color & 3];
      log->last_color[m] = got.color;
      ++log->colors[log->pattern][got.color & 3];
      log->meter[1] = log->meter[0];
      log->issue[1] = log->issue[0];
      log->meter[0] = m;
      log->issue[0] = issue;
    };
  }
}

void set_dscp_table(Bench& bench) {
  for (int w = 0; w < 2; ++w)
    for (int i = 0; i < 4; ++i) {
      const uint32_t value = static_cast<uint32_t>(bench.rng());
      bench.write(w, DFC_REG_DSCP_COLOR(i), value);
      bench.inst[w]->post.dscp_color[i] = value;
    }
  bench.run(2 * DEF_SLOT_FRAME);
}

// Write a meter and read both halves right behind the write, on both instances
void rewrite_meter(Bench& bench, int meter_index, const MeterConfig& cfg) {
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    issue(bench, in, mtr_config_command(meter_index, cfg));
    read_meter(bench, in, meter_index, true);
    read_meter(bench, in, meter_index, false);
  }
}

MeterConfig round_meter(Bench& bench, int pattern, int which, bool large, bool aware) {
  Regime regime = static_cast<Regime>(bench.rng() % kRegimes);
  if (large && regime == kAtLength) regime = kNearFull;
  const bool drop_red = bench.rng() % 2;
  const MeterConfig cfg =
      hammer_meter(bench, regime, kShare[pattern][which], large, aware, drop_red);
  std::printf("  meter %c %s, %s, drop red %s: CIR %.2f PIR %.2f bytes/ns, CBS %u PBS %u\n",
              which ? 'B' : 'A', kRegimeNames[regime], aware ? "color-aware" : "color-blind",
              drop_red ? "on" : "off", cfg.cir / double(1u << kTokenFraction),
              cfg.pir / double(1u << kTokenFraction), cfg.cbs, cfg.pbs);
  return cfg;
}

void run_round(Bench& bench, int pattern, int round) {
  const bool long_frames = round % 2 == 1;
  const int long_port = round / 2 % 2;
  std::printf("%s, round %d at cycle %llu: %s\n", kPatternNames[pattern], round,
              static_cast<unsigned long long>(bench.cycle),
              long_frames ? (long_port ? "long frames on port 1" : "long frames on port 0")
                          : "short frames");
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) {
      Instance& in = *bench.inst[w];
      if (!long_frames) {
        for (int i = 0; i < kShortFrames; ++i) in.send(short_frame(bench, pattern, p), p);
      } else if (p != long_port) {
        for (int i = 0; i < kBesideFrames; ++i) in.send(short_frame(bench, pattern, p), p);
      } else {
        for (int i = 0; i < kLongPortFrames; ++i)
          in.send(static_cast<int>(bench.rng() % 100) < kLongPercent
                      ? long_frame(bench, pattern, p)
                      : short_frame(bench, pattern, p),
                  p);
      }
    }

  // Write both meters twice in the round, the second time with the other color mode
  const bool aware = bench.rng() % 2;
  bench.run(100 + bench.rng() % 200);
  for (int which = 0; which < 2; ++which)
    if (which == 0 || kShare[pattern][1] > 0)
      rewrite_meter(bench, which ? kMeterB : kMeterA,
                    round_meter(bench, pattern, which, long_frames, aware));
  bench.run(200 + bench.rng() % 200);
  for (int which = 0; which < 2; ++which) {
    if (which == 1 && kShare[pattern][1] == 0) continue;
    MeterConfig cfg = round_meter(bench, pattern, which, long_frames, !aware);
    if (which == 1 && pattern == kRuns && round == 2) {
      std::printf("  meter B disabled\n");
      cfg = MeterConfig();
    }
    rewrite_meter(bench, which ? kMeterB : kMeterA, cfg);
  }

  // Read the meters at random points until the ports fall idle
  while (!macs_idle(bench)) {
    bench.run(60 + bench.rng() % 200);
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      read_meter(bench, in, kMeterA, bench.rng() % 4 == 0);
      if (kShare[pattern][1] > 0 && bench.rng() % 2) read_meter(bench, in, kMeterB, false);
    }
  }
}

void require(Bench& bench, const Instance& in, bool reached, const std::string& what) {
  if (!reached) bench.error(std::string(in.name) + ": the test did not reach " + what);
}

void test_meter_hammer(Bench& bench) {
  bench.power_up();
  HammerLog logs[2];
  log_results(bench, logs);

  std::printf("rules to meters A (%d) and B (%d), meters and the DSCP color table\n", kMeterA,
              kMeterB);
  for (int w = 0; w < 2; ++w) load_hammer_rules(bench, *bench.inst[w]);
  rewrite_meter(bench, kMeterA, meter(10.0, 20.0, 256, 512, false, false));
  rewrite_meter(bench, kMeterB, meter(10.0, 20.0, 256, 512, false, false));
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  set_dscp_table(bench);

  for (int pattern = 0; pattern < kPatterns; ++pattern) {
    for (int w = 0; w < 2; ++w) logs[w].pattern = pattern;
    for (int round = 0; round < kRounds; ++round) run_round(bench, pattern, round);
  }
  bench.wait_until([&] { return macs_idle(bench) && rings_idle(bench); }, 100000,
                   "the frames and reads");
  bench.drain();
  check_reads_settled(bench);
  const std::vector<int> meters[2] = {{kMeterA, kMeterB}, {kMeterA, kMeterB}};
  read_back_meters(bench, meters);

  // Report what the traffic reached, and fail on a case it missed
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.on_result = nullptr;
    const HammerLog& log = logs[w];
    for (int pattern = 0; pattern < kPatterns; ++pattern) {
      const uint64_t* c = log.colors[pattern];
      std::printf("%s, %s: %llu none, %llu green, %llu yellow, %llu red\n", in.name,
                  kPatternNames[pattern], static_cast<unsigned long long>(c[0]),
                  static_cast<unsigned long long>(c[1]), static_cast<unsigned long long>(c[2]),
                  static_cast<unsigned long long>(c[3]));
      require(bench, in, c[DEF_COLOR_GREEN] && c[DEF_COLOR_YELLOW] && c[DEF_COLOR_RED],
              std::string("every color with ") + kPatternNames[pattern]);
    }
    const uint64_t(*t)[4] = log.turns;
    std::printf("%s: %llu headers on the meter of the header a cycle before, %llu on the meter "
                "of the header two cycles before with the other between\n",
                in.name, static_cast<unsigned long long>(log.back_to_back),
                static_cast<unsigned long long>(log.sandwiched));
    const int green = DEF_COLOR_GREEN;
    const int yellow = DEF_COLOR_YELLOW;
    const int red = DEF_COLOR_RED;
    std::printf("%s: color turns on one meter: green to yellow %llu, yellow to green %llu, "
                "yellow to red %llu, red to yellow %llu, green to red %llu, red to green %llu\n",
                in.name, static_cast<unsigned long long>(t[green][yellow]),
                static_cast<unsigned long long>(t[yellow][green]),
                static_cast<unsigned long long>(t[yellow][red]),
                static_cast<unsigned long long>(t[red][yellow]),
                static_cast<unsigned long long>(t[green][red]),
                static_cast<unsigned long long>(t[red][green]));
    std::printf("%s: %llu headers met a meter write in flight, %llu long frames held to tlast, "
                "%llu differences charged (%llu clipped), %llu headers colored with a charge in "
                "doubt\n",
                in.name, static_cast<unsigned long long>(in.post.written_in_flight),
                static_cast<unsigned long long>(in.post.held_updates),
                static_cast<unsigned long long>(in.post.corrections),
                static_cast<unsigned long long>(in.post.clipped_corrections),
                static_cast<unsigned long long>(in.post.colored_in_doubt));
    require(bench, in, log.back_to_back >= 1000,
            "1,000 headers on one meter in back-to-back cycles");
    require(bench, in, log.sandwiched >= 500, "500 headers in an A, B, A pattern");
    require(bench, in, t[green][yellow] >= 20 && t[yellow][green] >= 20,
            "20 turns each way between green and yellow");
    require(bench, in, t[yellow][red] >= 20 && t[red][yellow] >= 20,
            "20 turns each way between yellow and red");
    require(bench, in, in.post.meter_drops > 0, "a red drop");
    require(bench, in, in.post.written_in_flight > 0, "a header meeting a meter write in flight");
    require(bench, in, in.post.held_updates > 0, "a long frame held to its tlast");
    require(bench, in, in.post.corrections > in.post.clipped_corrections,
            "a difference charged at tlast within the tokens");
    require(bench, in, in.post.colored_in_doubt > 0, "a header colored with a charge in doubt");
    bench.check_stats(w);
  }
  print_post(bench);
}

}  // namespace

bool run_meter_test(Bench& bench, const std::string& name) {
  if (name != "meter_hammer") return false;
  test_meter_hammer(bench);
  return true;
}
