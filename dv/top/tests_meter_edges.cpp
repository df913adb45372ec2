// Counter and meter edge tests

#include <algorithm>
#include <cstdio>
#include <deque>
#include <iterator>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "dfc_defs.h"
#include "dfc_regs.h"
#include "tests_post.h"

namespace {

const uint32_t kFieldMax = 0xFFFFFFFFu;
const uint16_t kEdgePort = 100;
const int kEdgeCounter = 200;

// PTP time late in 2025, so that the meter times carry 61 bits
const uint64_t kPtpNow = 1766300000000000000ull;

struct EdgeMeter {
  const char* name;
  int meter;
  MeterConfig cfg;
};

MeterConfig raw_meter(bool aware, uint32_t cir, uint32_t pir, uint32_t cbs, uint32_t pbs) {
  MeterConfig m;
  m.enable = true;
  m.aware = aware;
  m.cir = cir;
  m.pir = pir;
  m.cbs = cbs;
  m.pbs = pbs;
  return m;
}

// Load one rule per meter, by destination port
void load_edge_meters(Bench& bench, Instance& in, const std::vector<EdgeMeter>& meters) {
  Driver& d = *in.driver;
  d.define_group(0, 0, {F_DPORT}, {}, false);
  for (size_t i = 0; i < meters.size(); ++i) {
    Action a = counted(0, kEdgeCounter + static_cast<int>(i), meters[i].meter);
    a.fate = DFC_FATE_QUEUE;
    a.queue = 40 + static_cast<int>(i);
    d.add_rule(0, 0, static_cast<int>(i) + 1,
               {pred_value(F_DPORT, kEdgePort + static_cast<uint64_t>(i), 0xFFFF)}, a);
  }
  Action def = counted(0, kEdgeCounter - 1, meters[0].meter);
  def.fate = DFC_FATE_QUEUE;
  def.queue = 39;
  d.set_default(0, 0, def);
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();
  for (const EdgeMeter& m : meters) issue(bench, in, mtr_config_command(m.meter, m.cfg));
}

// DSCP 10 is pre-colored yellow, 20 red, 30 green by code 3, and the rest green
const int kDscpYellow = 10;
const int kDscpRed = 20;
const int kDscpGreen3 = 30;
const int kDscpCycle[4] = {0, kDscpYellow, kDscpRed, kDscpGreen3};

void write_dscp_table(Bench& bench) {
  uint32_t table[4] = {0, 0, 0, 0};
  table[kDscpYellow / 16] |= 1u << (2 * (kDscpYellow % 16));
  table[kDscpRed / 16] |= 2u << (2 * (kDscpRed % 16));
  table[kDscpGreen3 / 16] |= 3u << (2 * (kDscpGreen3 % 16));
  for (int w = 0; w < 2; ++w)
    for (int i = 0; i < 4; ++i) {
      bench.write(w, DFC_REG_DSCP_COLOR(i), table[i]);
      bench.inst[w]->post.dscp_color[i] = table[i];
    }
  bench.run(2 * DEF_SLOT_FRAME);
}

PacketSpec edge_frame(Bench& bench, int which, int length, int dscp) {
  PacketSpec s = udp_v4(0x0A000001 + static_cast<uint32_t>(bench.rng() % 64), 0x0A010001,
                        static_cast<uint16_t>(3000 + bench.rng() % 1000),
                        static_cast<uint16_t>(kEdgePort + which), length);
  s.ip.tos = static_cast<uint8_t>(dscp << 2);
  return s;
}

std::vector<int> meter_indexes(const std::vector<EdgeMeter>& meters) {
  std::vector<int> out;
  for (const EdgeMeter& m : meters) out.push_back(m.meter);
  return out;
}

void require(Bench& bench, const Instance& in, bool reached, const std::string& what) {
  if (!reached) bench.error(std::string(in.name) + ": the test did not reach " + what);
}

// Read the counter of every edge meter's rule and of the default, then check the reads settled
void read_edge_counters(Bench& bench, const std::vector<EdgeMeter>& meters) {
  for (int w = 0; w < 2; ++w) {
    for (size_t i = 0; i < meters.size(); ++i)
      read_counter(bench, *bench.inst[w], {0, kEdgeCounter + static_cast<int>(i)}, false);
    read_counter(bench, *bench.inst[w], {0, kEdgeCounter - 1}, false);
  }
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the counter reads");
  bench.drain();
  check_reads_settled(bench);
}

// Time bus limits

const int kTiny = 2;  // place of the one-step meter in the list
const int kDrainFrames = 33;

std::vector<EdgeMeter> time_meters() {
  return {
      {"zero rates", 1023, raw_meter(false, 0, 0, 256, 256)},
      {"zero committed rate", 0, raw_meter(false, 0, rate(0.5), 128, 192)},
      {"one-step rates", 341, raw_meter(false, 1, 2, 300000, 600000)},
      {"128 bytes/ns, largest bursts", 682, raw_meter(false, 0x80000000u, 0x80000000u, kFieldMax,
                                                      kFieldMax)},
      {"peak only at the largest rate", 513, raw_meter(false, 0, kFieldMax, 64, kFieldMax)},
      {"color-aware, largest fields", 1022, raw_meter(true, 0x7FFFFFFFu, kFieldMax, kFieldMax,
                                                      kFieldMax)},
  };
}

enum StepKind { kAhead, kBehind, kAbsolute };

struct TimeStep {
  const char* name;
  StepKind kind;
  uint64_t value;
};

// Each step places the next batch relative to the stamp of the batch before it. At 128 bytes/ns
// the refill after 2^25 and 2^33 ns is exactly 2^56 and 2^64 token units.
const TimeStep kSteps[] = {
    {"first batch", kAhead, 20000},
    {"2^25 ns later", kAhead, uint64_t(1) << 25},
    {"2^33 ns later", kAhead, uint64_t(1) << 33},
    {"2^40 - 1 ns later", kAhead, (uint64_t(1) << 40) - 1},
    {"2^40 ns later", kAhead, uint64_t(1) << 40},
    {"2^40 + 1 ns later", kAhead, (uint64_t(1) << 40) + 1},
    {"2^41 ns later", kAhead, uint64_t(1) << 41},
    {"2^32 + 7 ns later", kAhead, (uint64_t(1) << 32) + 7},
    {"2^47 ns later", kAhead, uint64_t(1) << 47},
    {"2^56 ns later", kAhead, uint64_t(1) << 56},
    {"2^62 ns later", kAhead, uint64_t(1) << 62},
    {"1,000 ns behind", kBehind, 1000},
    {"1,001 ns behind the meter time", kBehind, 1},
    {"past 2^63 ns", kAbsolute, (uint64_t(1) << 63) + 12345678},
};

// Send one 64-byte frame per meter on every port, three cycles apart, the first stamped `stamp`.
// The batch starts on a multiple of 8 cycles, where the 3.125 ns steps of the time bus repeat,
// so that one meter's stamps in two batches differ by exactly the difference of their stamps.
void timed_batch(Bench& bench, const std::vector<EdgeMeter>& meters, uint64_t stamp, int batch) {
  uint64_t start = bench.cycle + 16;
  start += (8 - start % 8) % 8;
  bench.run(start - 1 - bench.cycle);
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) {
      Instance& in = *bench.inst[w];
      MacModel& mac = in.mac[p];
      mac.paced = false;
      mac.idle_gap = 2;
      mac.start_at = start;
      for (size_t i = 0; i < meters.size(); ++i)
        in.send(bench.make_frame(edge_frame(bench, static_cast<int>(i), 64,
                                            kDscpCycle[(batch + p) % 4])),
                p);
    }
  bench.time_base += stamp - bench.time_ns();
  bench.wait_until([&] { return macs_idle(bench); }, 1000, "the timed batch");
  bench.drain();
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) {
      bench.inst[w]->mac[p].paced = true;
      bench.inst[w]->mac[p].idle_gap = 0;
    }
}

// Read and print every bucket
void print_buckets(Bench& bench, const std::vector<EdgeMeter>& meters, const char* step) {
  size_t first[2];
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    first[w] = in.post.bucket_reads.size();
    for (const EdgeMeter& m : meters) read_meter(bench, in, m.meter, false);
  }
  bench.wait_until([&] { return rings_idle(bench); }, 20000, "the bucket reads");
  bench.drain();
  for (int w = 0; w < 2; ++w) {
    const Instance& in = *bench.inst[w];
    std::string line;
    uint64_t time = 0;
    for (size_t i = first[w]; i < in.post.bucket_reads.size(); ++i) {
      time = in.post.bucket_reads[i].second.time;
      const MeterState& st = in.post.bucket_reads[i].second;
      char text[80];
      std::snprintf(text, sizeof text, " %.9f/%.9f", st.tc / double(1u << kTokenFraction),
                    st.tp / double(1u << kTokenFraction));
      line += text;
    }
    std::printf("  %s after %s, bytes committed/peak:%s, time %llu\n", in.name, step, line.c_str(),
                static_cast<unsigned long long>(time));
    if (in.post.bucket_reads.size() - first[w] != meters.size())
      bench.error(std::string(in.name) + ": " + std::to_string(meters.size()) +
                  " bucket reads sent after " + step + ", " +
                  std::to_string(in.post.bucket_reads.size() - first[w]) + " matched");
  }
}

void test_meter_time_limits(Bench& bench) {
  bench.time_base = kPtpNow;
  bench.power_up();
  const std::vector<EdgeMeter> meters = time_meters();
  // Load the meters
  std::printf("edge meters on both instances:\n");
  for (const EdgeMeter& m : meters)
    std::printf("  %4d %s: CIR 0x%08x PIR 0x%08x CBS %u PBS %u%s\n", m.meter, m.name, m.cfg.cir,
                m.cfg.pir, m.cfg.cbs, m.cfg.pbs, m.cfg.aware ? ", color-aware" : "");
  for (int w = 0; w < 2; ++w) load_edge_meters(bench, *bench.inst[w], meters);
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  write_dscp_table(bench);
  const std::vector<int> indexes[2] = {meter_indexes(meters), meter_indexes(meters)};
  read_back_meters(bench, indexes);

  // Take the one-step meter well below its bursts, so that saturated refills of 2^40 - 1 units
  // stay under the cap for several steps and a unit more or less shows
  std::printf("%d frames of 9,000 bytes on the one-step meter\n", kDrainFrames);
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) bench.inst[w]->mac[p].paced = false;
  for (int w = 0; w < 2; ++w)
    for (int i = 0; i < kDrainFrames; ++i)
      bench.inst[w]->send(bench.make_frame(edge_frame(bench, kTiny, 9000, 0)), i % 2);
  bench.wait_until([&] { return macs_idle(bench); }, 20000, "the long frames");
  bench.drain();

  // Step the time bus between batches
  uint64_t stamp = bench.time_ns();
  int batch = 0;
  for (const TimeStep& step : kSteps) {
    if (step.kind == kAhead)
      stamp += step.value;
    else if (step.kind == kBehind)
      stamp -= step.value;
    else
      stamp = step.value;
    std::printf("batch %d at cycle %llu, %s: stamp %llu\n", batch,
                static_cast<unsigned long long>(bench.cycle), step.name,
                static_cast<unsigned long long>(stamp));
    timed_batch(bench, meters, stamp, batch);
    print_buckets(bench, meters, step.name);
    ++batch;
  }
  read_back_meters(bench, indexes);

  std::printf("edge counters read\n");
  read_edge_counters(bench, meters);

  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    require(bench, in, in.results == kDrainFrames + 2 * meters.size() * std::size(kSteps),
            "a result for every frame");
    require(bench, in, in.post.colors[DEF_COLOR_GREEN] && in.post.colors[DEF_COLOR_YELLOW] &&
                           in.post.colors[DEF_COLOR_RED],
            "every color");
    bench.check_stats(w);
  }
  print_post(bench);
}

// Length charges on full buckets

enum ChargeKind { kOverstated, kSaturated, kUnderstated, kNonIp };

const char* const kChargeNames[] = {"IP length overstated", "IP length 65,535",
                                    "IP length understated", "non-IP"};

std::vector<EdgeMeter> cap_meters() {
  return {
      {"largest rates and bursts", 700,
       raw_meter(false, kFieldMax, kFieldMax, kFieldMax, kFieldMax)},
      {"peak only, largest peak", 701, raw_meter(false, 0, kFieldMax, 64, kFieldMax)},
      {"color-aware, largest rates and bursts", 702,
       raw_meter(true, kFieldMax, kFieldMax, kFieldMax, kFieldMax)},
      {"fast refill, bursts of 20,000 and 30,000", 703,
       meter(200.0, 250.0, 20000, 30000, false, false)},
  };
}

PacketSpec charged_frame(Bench& bench, int which, ChargeKind kind, int dscp, int shortest) {
  const int length = shortest + static_cast<int>(bench.rng() % 3000);
  if (kind == kNonIp) {
    PacketSpec s;
    s.length = length;
    return s;
  }
  PacketSpec s = edge_frame(bench, which, length, dscp);
  const int ip_length = length - 14;
  const int miss = 1 + static_cast<int>(bench.rng() % 2000);
  if (kind == kOverstated) s.ip.length_field = ip_length + miss;
  if (kind == kSaturated) s.ip.length_field = 0xFFFF;
  if (kind == kUnderstated) s.ip.length_field = 46 + static_cast<int>(bench.rng() % 3000);
  return s;
}

// Write one meter on both instances and wait
void settle_meter(Bench& bench, const EdgeMeter& m) {
  for (int w = 0; w < 2; ++w) issue(bench, *bench.inst[w], mtr_config_command(m.meter, m.cfg));
  bench.wait_until([&] { return rings_idle(bench); }, 2000, "the meter write");
  bench.run(2 * DEF_SLOT_FRAME);
}

// A frame longer than L beats on port 0 is colored with its estimate, and the 64-byte frames on
// port 1 behind its header refill the meter to its caps before the charge at tlast. Nothing
// reaches the meter after the charge, so the read shows the buckets as the charge left them. A
// rewrite is sent once the long header has passed the meter, so that it lands before the charge.
void cap_round(Bench& bench, const std::vector<EdgeMeter>& meters, int which, ChargeKind kind,
               int dscp, const MeterConfig* rewrite = nullptr) {
  std::printf("meter %d (%s), %s%s%s at cycle %llu\n", meters[which].meter, meters[which].name,
              kChargeNames[kind], dscp == kDscpYellow ? ", pre-colored yellow"
                                  : dscp == kDscpRed  ? ", pre-colored red"
                                                      : "",
              !rewrite                ? ""
              : rewrite->enable ? ", rewritten before tlast"
                                : ", disabled before tlast",
              static_cast<unsigned long long>(bench.cycle));
  if (rewrite) settle_meter(bench, meters[which]);

  // Send the long frame, then the short ones
  const int shortest = rewrite ? 13000 : 5000;
  for (int w = 0; w < 2; ++w)
    bench.inst[w]->send(bench.make_frame(charged_frame(bench, which, kind, dscp, shortest)), 0);
  bench.run(12);
  for (int w = 0; w < 2; ++w)
    for (int i = 0; i < 3; ++i)
      bench.inst[w]->send(bench.make_frame(edge_frame(bench, which, 64, 0)), 1);
  if (rewrite) {
    bench.run(static_cast<uint64_t>(std::max(bench.rx().latency, bench.tx().latency)) + 16);
    for (int w = 0; w < 2; ++w)
      issue(bench, *bench.inst[w], mtr_config_command(meters[which].meter, *rewrite));
  }

  // Read the buckets after the charge
  bench.wait_until([&] { return macs_idle(bench); }, 2000, "the charged frame");
  bench.drain();
  bench.run(40);
  for (int w = 0; w < 2; ++w) read_meter(bench, *bench.inst[w], meters[which].meter, false);
  bench.wait_until([&] { return rings_idle(bench); }, 2000, "the bucket read");
  bench.drain();
  for (int w = 0; w < 2; ++w) {
    const Instance& in = *bench.inst[w];
    if (in.post.bucket_reads.empty()) continue;
    const MeterState& st = in.post.bucket_reads.back().second;
    std::printf("  %s: bytes committed/peak %.6f/%.6f\n", in.name,
                st.tc / double(1u << kTokenFraction), st.tp / double(1u << kTokenFraction));
  }
}

void test_meter_cap_charges(Bench& bench) {
  bench.power_up();
  const std::vector<EdgeMeter> meters = cap_meters();
  for (int w = 0; w < 2; ++w) bench.inst[w]->mac[0].paced = false;
  for (int w = 0; w < 2; ++w) load_edge_meters(bench, *bench.inst[w], meters);
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  write_dscp_table(bench);

  // Charge each meter with each kind of length
  uint64_t corrections[2];
  uint64_t held[2];
  for (int w = 0; w < 2; ++w) {
    corrections[w] = bench.inst[w]->post.corrections;
    held[w] = bench.inst[w]->post.held_updates;
  }
  for (int which = 0; which < static_cast<int>(meters.size()); ++which) {
    const bool aware = meters[which].cfg.aware;
    cap_round(bench, meters, which, kOverstated, aware ? kDscpYellow : 0);
    cap_round(bench, meters, which, kSaturated, aware ? kDscpYellow : 0);
    cap_round(bench, meters, which, kUnderstated, aware ? kDscpRed : 0);
    if (aware) cap_round(bench, meters, which, kSaturated, kDscpGreen3);
  }
  cap_round(bench, meters, 0, kNonIp, 0);
  cap_round(bench, meters, 0, kNonIp, 0);

  // Meet the charges with rewrites
  const int last = static_cast<int>(meters.size()) - 1;
  const MeterConfig small = meter(0.01, 0.02, 1000, 2000, false, false);
  const MeterConfig off;
  cap_round(bench, meters, last, kOverstated, 0, &small);
  cap_round(bench, meters, last, kUnderstated, 0, &small);
  cap_round(bench, meters, last, kSaturated, 0, &off);
  settle_meter(bench, meters[last]);
  cap_round(bench, meters, last, kUnderstated, 0);

  const std::vector<int> indexes[2] = {meter_indexes(meters), meter_indexes(meters)};
  read_back_meters(bench, indexes);
  read_edge_counters(bench, meters);

  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const uint64_t charged = in.post.corrections - corrections[w];
    const uint64_t waited = in.post.held_updates - held[w];
    std::printf("%s: %llu updates held to tlast, %llu differences charged\n", in.name,
                static_cast<unsigned long long>(waited), static_cast<unsigned long long>(charged));
    require(bench, in, waited == 19, "19 updates held to tlast");
    require(bench, in, charged == 18, "18 differences charged");
    require(bench, in, in.post.clipped_corrections > 0, "a difference larger than the tokens");
    bench.check_stats(w);
  }
  print_post(bench);
}

// Counter reads and clears racing the hits

const int kLastCounter = kCounters - 1;
const uint16_t kChainPort = 90;
const uint16_t kOtherPorts[3] = {91, 92, 93};
const uint16_t kSkipPort = 92;
const uint16_t kDropPort = 93;
const int kChainGroups = 40;
const int kChainShorts = 20;
const int kChainReads = 250;
const int kChainMeter = 900;

// Receive headers count in counter 4,095 of every bank they pass, transmit headers in bank 0 or 3
void load_counter_chain(Bench& bench, Instance& in) {
  Driver& d = *in.driver;
  if (in.which == kReceive) {
    for (int stage = 0; stage < 4; ++stage) {
      d.define_group(stage, 0, {F_DPORT}, {}, false);
      Action a = counted(stage, kLastCounter, stage == 0 ? kChainMeter : -1);
      if (stage < 3) {
        a.jump_v = true;
        a.jump_stage = stage + 1;
        a.jump_group = 0;
      } else {
        a.fate = DFC_FATE_QUEUE;
        a.queue = 70;
      }
      d.set_default(stage, 0, a);
    }
    Action skip = counted(0, kLastCounter, kChainMeter);
    skip.jump_v = true;
    skip.jump_stage = 3;
    skip.jump_group = 0;
    d.add_rule(0, 0, 1, {pred_value(F_DPORT, kSkipPort, 0xFFFF)}, skip);
    Action drop = counted(1, kLastCounter, -1);
    drop.fate = DFC_FATE_DROP;
    d.add_rule(1, 0, 1, {pred_value(F_DPORT, kDropPort, 0xFFFF)}, drop);
  } else {
    d.define_group(0, 0, {F_DPORT}, {}, false);
    Action a = counted(0, kLastCounter, kChainMeter);
    a.fate = DFC_FATE_QUEUE;
    a.queue = 71;
    d.add_rule(0, 0, 1, {pred_value(F_DPORT, kChainPort, 0xFFFF)}, a);
    Action def = counted(3, kLastCounter, kChainMeter);
    def.fate = DFC_FATE_QUEUE;
    def.queue = 72;
    d.set_default(0, 0, def);
  }
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();
  issue(bench, in, mtr_config_command(kChainMeter, meter(6.0, 12.0, 12000, 24000, false, false)));
}

struct CounterTally {
  uint64_t packets = 0;
  uint64_t bytes = 0;
};

struct QueuedRead {
  CounterId id;
  bool clear;
  bool meter;
};

// Banks whose counter 4,095 a header adds to
std::vector<int> chain_banks(const Instance& in, int dport) {
  if (in.which == kTransmit) return {dport == kChainPort ? 0 : 3};
  if (dport == kSkipPort) return {0, 3};
  if (dport == kDropPort) return {0, 1};
  return {0, 1, 2, 3};
}

PacketSpec chain_frame(Bench& bench, uint16_t dport, int length, int kind) {
  PacketSpec s = udp_v4(0x0A000001 + static_cast<uint32_t>(bench.rng() % 64), 0x0A010001,
                        static_cast<uint16_t>(4000 + bench.rng() % 1000), dport, length);
  if (length > DEF_WIN_BYTES && kind == 1) s.ip.length_field = 46;
  if (length > DEF_WIN_BYTES && kind == 2) s.ip.length_field = length - 14 + 500;
  return s;
}

class ReadLog {
 public:
  explicit ReadLog(Bench& bench) : bench_(bench) {
    for (int w = 0; w < 2; ++w) seen_[w] = bench.inst[w]->ring.completions;
  }

  void send(int w, const CounterId& id, bool clear) {
    read_counter(bench_, *bench_.inst[w], id, clear);
    queued_[w].push_back({id, clear, false});
  }

  void send_meter_read(int w, int meter_index) {
    read_meter(bench_, *bench_.inst[w], meter_index, false);
    queued_[w].push_back({{0, 0}, false, true});
  }

  // Step one cycle and add the data of each clearing read that completed to its counter's tally
  void step() {
    bench_.step();
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench_.inst[w];
      while (seen_[w] < in.ring.completions && !queued_[w].empty()) {
        ++seen_[w];
        const QueuedRead r = queued_[w].front();
        queued_[w].pop_front();
        if (!r.clear) continue;
        CounterTally& t = cleared[w][r.id.bank];
        t.packets += in.post.last_read_packets;
        t.bytes += in.post.last_read_bytes;
      }
    }
  }

  bool idle() const { return queued_[0].empty() && queued_[1].empty(); }
  std::map<int, CounterTally> cleared[2];

 private:
  Bench& bench_;
  uint64_t seen_[2];
  std::deque<QueuedRead> queued_[2];
};

void test_counter_clear_races(Bench& bench) {
  bench.power_up();
  std::map<int, CounterTally> sent[2];
  for (int w = 0; w < 2; ++w) {
    std::map<int, CounterTally>* tally = &sent[w];
    Instance* in = bench.inst[w].get();
    in->on_result = [tally, in](const Expected& e, const Result&) {
      const int dport = static_cast<int>(hv_get(e.hv, DEF_HV_OUTER + DEF_L_DPORT, 2));
      for (int bank : chain_banks(*in, dport)) {
        ++(*tally)[bank].packets;
        (*tally)[bank].bytes += static_cast<uint64_t>(std::min(e.frame_length, kLengthLimit));
      }
    };
  }
  std::printf("counter 4,095 of every bank in the receive instance, of banks 0 and 3 in the "
              "transmit instance\n");
  for (int w = 0; w < 2; ++w) load_counter_chain(bench, *bench.inst[w]);
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);

  // Both ports carry frames of the same lengths in step, so two long frames on the same counter
  // and meter end in the same cycle
  std::printf("long and 64-byte frames in step on both ports at line rate, and %d counter reads "
              "queued back to back, three in four with clear\n",
              kChainReads);
  for (int g = 0; g < kChainGroups; ++g) {
    const int length = bench.rng() % 3 == 0 ? 129 + static_cast<int>(bench.rng() % 400)
                                            : 1500 + static_cast<int>(bench.rng() % 4500);
    for (int w = 0; w < 2; ++w)
      for (int p = 0; p < 2; ++p) {
        Instance& in = *bench.inst[w];
        const int kind = static_cast<int>(bench.rng() % 3);
        in.send(bench.make_frame(chain_frame(bench, kChainPort, length, kind)), p);
        for (int i = 0; i < kChainShorts; ++i) {
          const uint16_t dport = p ? kOtherPorts[i % 3] : kChainPort;
          in.send(bench.make_frame(chain_frame(bench, dport, 64, 0)), p);
        }
      }
  }
  // Queue the reads, some of other counters and of the meter
  ReadLog log(bench);
  for (int i = 0; i < kChainReads; ++i)
    for (int w = 0; w < 2; ++w) {
      const std::vector<int> banks = w == kReceive ? std::vector<int>{0, 1, 2, 3}
                                                   : std::vector<int>{0, 3, 3, 0, 1, 2};
      CounterId id = {banks[static_cast<size_t>(i) % banks.size()], kLastCounter};
      if (i % 10 == 9) id.index = kLastCounter - 1;
      if (i % 10 == 4) id.index = 0;
      log.send(w, id, i % 4 != 3);
      if (i % 5 == 0) log.send_meter_read(w, kChainMeter);
    }
  uint64_t last_read = 0;
  while (!log.idle() || !macs_idle(bench)) {
    if (!log.idle()) last_read = bench.cycle;
    log.step();
  }
  std::printf("reads done at cycle %llu, frames at cycle %llu\n",
              static_cast<unsigned long long>(last_read),
              static_cast<unsigned long long>(bench.cycle));
  bench.drain();

  std::printf("final reads with clear, then reads of zero\n");
  for (int w = 0; w < 2; ++w)
    for (int bank = 0; bank < 4; ++bank) log.send(w, {bank, kLastCounter}, true);
  for (int w = 0; w < 2; ++w)
    for (int bank = 0; bank < 4; ++bank) log.send(w, {bank, kLastCounter}, false);
  while (!log.idle()) log.step();
  bench.drain();
  check_reads_settled(bench);

  // Compare the clears with the results
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.on_result = nullptr;
    for (int bank = 0; bank < 4; ++bank) {
      const CounterTally& want = sent[w][bank];
      const CounterTally& got = log.cleared[w][bank];
      std::printf("%s bank %d counter %d: %llu packets %llu bytes sent, %llu packets %llu bytes "
                  "read with clear\n",
                  in.name, bank, kLastCounter, static_cast<unsigned long long>(want.packets),
                  static_cast<unsigned long long>(want.bytes),
                  static_cast<unsigned long long>(got.packets),
                  static_cast<unsigned long long>(got.bytes));
      if (want.packets != got.packets || want.bytes != got.bytes)
        bench.error(std::string(in.name) + ": counter " + std::to_string(bank) + "/" +
                    std::to_string(kLastCounter) + " lost or doubled updates across its clears");
    }
    require(bench, in, in.post.held_updates > 0, "an update held to tlast");
    require(bench, in, in.post.reads_in_doubt > 0, "a counter read with a held update in doubt");
    require(bench, in, in.post.corrections > 0, "a meter difference charged");
    bench.check_stats(w);
  }
  const std::vector<int> meters[2] = {{kChainMeter}, {kChainMeter}};
  read_back_meters(bench, meters);
  print_post(bench);
}

// Pre-color source

const int kPrecolorMeters[2] = {800, 801};  // of ports 0 and 1, the second dropping red

const int kTableRounds = 8;

int dscp_code(const uint32_t* table, int dscp) {
  return static_cast<int>(table[dscp / 16] >> (2 * (dscp % 16))) & 3;
}

// Codes 0 and 3 both give green
int dscp_color(const uint32_t* table, int dscp) {
  const int code = dscp_code(table, dscp);
  return code == 3 ? 0 : code;
}

// Write a new color table to one instance and send a frame on each port whose header is accepted
// exactly 32 cycles after the last B response, with a DSCP whose color the write changed
void table_round(Bench& bench, Instance& in, uint32_t* table) {
  uint32_t next[4];
  for (uint32_t& word : next) word = static_cast<uint32_t>(bench.rng());
  for (int i = 0; i < 4; ++i) {
    bench.write(in.which, DFC_REG_DSCP_COLOR(i), next[i]);
    in.post.dscp_color[i] = next[i];
  }
  const uint64_t start = in.axil.b_cycle + DEF_SLOT_FRAME - 1;
  bench.run(start - 1 - bench.cycle);
  for (int p = 0; p < 2; ++p) {
    int dscp = static_cast<int>(bench.rng() % 64);
    for (int k = 0; k < 64 && dscp_color(table, dscp) == dscp_color(next, dscp); ++k)
      dscp = (dscp + 1) % 64;
    in.mac[p].start_at = start;
    in.send(bench.make_frame(edge_frame(bench, 0, 64, dscp)), p);
  }
  for (int i = 0; i < 4; ++i) table[i] = next[i];
  bench.drain();
}

// Frames of every outer and inner layout on two color-aware meters whose buckets never run
// short, so that each color is the pre-color of the outer DSCP. Inner headers carry another
// DSCP. Non-IP frames and malformed IPv4 headers read DSCP 0, whose entry is red.
void test_meter_precolor_source(Bench& bench) {
  bench.power_up();

  // Load a group per port, each with its own meter
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    for (int group = 0; group < 2; ++group) {
      d.define_group(0, group, {F_DPORT}, {}, false);
      Action a = counted(0, 300 + group, kPrecolorMeters[group]);
      a.fate = DFC_FATE_QUEUE;
      a.queue = 80 + group;
      d.set_default(0, group, a);
    }
    d.flush();
    d.commit(bench.time_ns());
    in.flush_driver();
    MeterConfig wide = raw_meter(true, kFieldMax, kFieldMax, kFieldMax, kFieldMax);
    issue(bench, in, mtr_config_command(kPrecolorMeters[0], wide));
    wide.drop_red = true;
    issue(bench, in, mtr_config_command(kPrecolorMeters[1], wide));
  }
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  for (int w = 0; w < 2; ++w) bench.set_port_config(w, 1, 1, 5);

  // Write a random color table whose entry 0 is red
  uint32_t table[4];
  for (int i = 0; i < 4; ++i) table[i] = static_cast<uint32_t>(bench.rng());
  table[0] = (table[0] & ~3u) | 2u;
  for (int w = 0; w < 2; ++w)
    for (int i = 0; i < 4; ++i) {
      bench.write(w, DFC_REG_DSCP_COLOR(i), table[i]);
      bench.inst[w]->post.dscp_color[i] = table[i];
    }
  bench.run(2 * DEF_SLOT_FRAME);

  // Count the codes of the outer and inner DSCP
  uint64_t inner_differs[2] = {0, 0};
  uint64_t by_code[2][4] = {};
  for (int w = 0; w < 2; ++w) {
    uint64_t* differs = &inner_differs[w];
    uint64_t* codes = by_code[w];
    bench.inst[w]->on_result = [differs, codes, table](const Expected& e, const Result&) {
      const int outer = static_cast<int>(hv_get(e.hv, DEF_HV_OUTER + DEF_L_TOS, 1) >> 2);
      const int inner = static_cast<int>(hv_get(e.hv, DEF_HV_INNER + DEF_L_TOS, 1) >> 2);
      const bool tunnel = (hv_pflags(e.hv) >> DEF_PF_TUNNEL) & 1u;
      ++codes[dscp_code(table, outer)];
      if (tunnel && dscp_code(table, outer) != dscp_code(table, inner)) ++*differs;
    };
  }

  std::printf("random layouts with random outer and inner DSCP on both ports\n");
  TrafficMix mix;
  mix.tunnel_percent = 50;
  mix.vlan_percent = 30;
  mix.options_percent = 20;
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p)
      for (int i = 0; i < 300; ++i) {
        PacketSpec spec;
        const int kind = static_cast<int>(bench.rng() % 20);
        if (kind == 0) {
          spec.length = 64 + static_cast<int>(bench.rng() % 100);
        } else {
          spec = random_packet(bench.rng, mix);
          spec.ip.tos = static_cast<uint8_t>((bench.rng() % 64) << 2 | (bench.rng() % 4));
          spec.inner_ip.tos = static_cast<uint8_t>((bench.rng() % 64) << 2);
          if (kind == 1 && spec.ip.version == 4) spec.ip.ihl_override = 3;
        }
        bench.inst[w]->send(bench.make_frame(spec), p);
      }
  bench.wait_until([&] { return macs_idle(bench); }, 100000, "the frames");
  bench.drain();

  // Rewrite the table right ahead of single frames
  std::printf("color table rewritten %d times, each followed by frames accepted 32 cycles after "
              "its last B response\n",
              kTableRounds);
  for (int w = 0; w < 2; ++w) bench.inst[w]->on_result = nullptr;
  for (int w = 0; w < 2; ++w) {
    uint32_t current[4];
    for (int i = 0; i < 4; ++i) current[i] = table[i];
    for (int round = 0; round < kTableRounds; ++round)
      table_round(bench, *bench.inst[w], current);
  }

  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    std::printf("%s: pre-color codes 0 to 3 from the outer DSCP: %llu %llu %llu %llu, %llu "
                "tunneled frames whose inner DSCP gives another code\n",
                in.name, static_cast<unsigned long long>(by_code[w][0]),
                static_cast<unsigned long long>(by_code[w][1]),
                static_cast<unsigned long long>(by_code[w][2]),
                static_cast<unsigned long long>(by_code[w][3]),
                static_cast<unsigned long long>(inner_differs[w]));
    require(bench, in, by_code[w][0] && by_code[w][1] && by_code[w][2] && by_code[w][3],
            "every code of the DSCP color table");
    require(bench, in, inner_differs[w] >= 50, "50 tunneled frames whose inner DSCP differs");
    require(bench, in, in.post.meter_drops > 0, "a red drop");
  }
  const std::vector<int> used(kPrecolorMeters, kPrecolorMeters + 2);
  const std::vector<int> meters[2] = {used, used};
  read_back_meters(bench, meters);
  for (int w = 0; w < 2; ++w) {
    read_counter(bench, *bench.inst[w], {0, 300}, false);
    read_counter(bench, *bench.inst[w], {0, 301}, false);
  }
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the counter reads");
  bench.drain();
  check_reads_settled(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
  print_post(bench);
}

// Long frames behind a full header queue

const int kQueueRuns = 20;
const int kQueueCounter = 333;
const int kQueueMeter = 333;

// Unpaced runs of one-beat frames fill each header queue, and a long frame right behind a run is
// refused or waits in the queue. A refused long frame must change no counter or meter at its
// tlast, and an accepted one must be counted once whatever its wait.
void test_counter_refused_long(Bench& bench) {
  bench.power_up();

  // Load one counter and meter for every header
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    d.define_group(0, 0, {F_DPORT}, {}, false);
    Action a = counted(0, kQueueCounter, kQueueMeter);
    a.fate = DFC_FATE_QUEUE;
    a.queue = 90;
    d.set_default(0, 0, a);
    d.flush();
    d.commit(bench.time_ns());
    in.flush_driver();
    issue(bench, in, mtr_config_command(kQueueMeter, meter(4.0, 8.0, 9000, 18000, false, false)));
  }
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);

  // Tally the frames that get a result
  std::set<int> long_frames[2];
  std::set<int> answered[2];
  CounterTally sent[2];
  for (int w = 0; w < 2; ++w) {
    std::set<int>* seen = &answered[w];
    CounterTally* tally = &sent[w];
    bench.inst[w]->on_result = [seen, tally](const Expected& e, const Result&) {
      seen->insert(e.frame_id);
      ++tally->packets;
      tally->bytes += static_cast<uint64_t>(std::min(e.frame_length, kLengthLimit));
    };
  }

  // Each run starts in slot position 0, and its length sets the position at which the long
  // frame's header meets the full queue, so the runs sweep that position across the slot frame
  std::printf("runs of one-beat frames, each followed by a long frame, unpaced on every port\n");
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->check_start_latency = false;
    for (int p = 0; p < 2; ++p) bench.inst[w]->mac[p].paced = false;
  }
  for (int run = 0; run < kQueueRuns; ++run) {
    bench.wait_until([&] { return macs_idle(bench); }, 20000, "the previous run");
    uint64_t start[2];
    for (int w = 0; w < 2; ++w) {
      const uint64_t frame = DEF_SLOT_FRAME;
      const uint64_t position = static_cast<uint64_t>(bench.inst[w]->ingress.slot_position());
      start[w] = bench.cycle + 2 + (frame - (position + 2) % frame) % frame;
    }
    const int shorts = 6 + run % 20;
    for (bool pushed[2] = {false, false}; !pushed[0] || !pushed[1]; bench.step())
      for (int w = 0; w < 2; ++w) {
        if (pushed[w] || bench.cycle + 1 != start[w]) continue;
        Instance& in = *bench.inst[w];
        for (int p = 0; p < 2; ++p) {
          in.mac[p].start_at = start[w];
          for (int i = 0; i < shorts; ++i)
            in.send(bench.make_frame(edge_frame(bench, 0, 64, 0)), p);
          const int length = 1500 + static_cast<int>(bench.rng() % 3000);
          PacketSpec spec = edge_frame(bench, 0, length, 0);
          const int kind = static_cast<int>(bench.rng() % 3);
          if (kind == 1) spec.ip.length_field = 46;
          if (kind == 2) spec.ip.length_field = length - 14 + 300;
          const Frame f = bench.make_frame(spec);
          long_frames[w].insert(f.id);
          in.send(f, p);
        }
        pushed[w] = true;
      }
  }
  bench.wait_until([&] { return macs_idle(bench); }, 100000, "the overdriven ports");
  bench.drain();

  std::printf("counter read with clear, then read of zero\n");
  uint64_t cleared[2][2];
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    read_counter(bench, in, {0, kQueueCounter}, true);
    wait_ring(bench, in);
    bench.drain();
    cleared[w][0] = in.post.last_read_packets;
    cleared[w][1] = in.post.last_read_bytes;
    read_counter(bench, in, {0, kQueueCounter}, false);
  }
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the counter reads");
  bench.drain();
  check_reads_settled(bench);
  const std::vector<int> meters[2] = {{kQueueMeter}, {kQueueMeter}};
  read_back_meters(bench, meters);

  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.on_result = nullptr;
    int refused_long = 0;
    for (int id : long_frames[w]) refused_long += answered[w].count(id) == 0;
    std::printf("%s: %u and %u headers refused, %d of them of long frames; %llu packets %llu "
                "bytes answered, %llu packets %llu bytes read with clear\n",
                in.name, in.ingress.overflow[0], in.ingress.overflow[1], refused_long,
                static_cast<unsigned long long>(sent[w].packets),
                static_cast<unsigned long long>(sent[w].bytes),
                static_cast<unsigned long long>(cleared[w][0]),
                static_cast<unsigned long long>(cleared[w][1]));
    if (cleared[w][0] != sent[w].packets || cleared[w][1] != sent[w].bytes)
      bench.error(std::string(in.name) + ": the counter does not hold exactly the answered frames");
    require(bench, in, refused_long >= 2, "2 refused long frames");
    require(bench, in, static_cast<int>(long_frames[w].size()) - refused_long >= 4,
            "4 accepted long frames");
    require(bench, in, in.post.held_updates > 0, "an update held to tlast");
    for (int p = 0; p < 2; ++p) in.mac[p].paced = true;
    in.check_start_latency = true;
    bench.check_stats(w);
  }
  print_post(bench);
}

// Meter commands back to back

const int kChainedMeter = 258;
const int kChainRounds = 10;

// Rates near the offered load of one port keep the colors changing
MeterConfig chained_config(Bench& bench) {
  const double cir = 2.0 + static_cast<double>(bench.rng() % 160) / 10.0;
  const uint32_t cbs = 64 + static_cast<uint32_t>(bench.rng() % 3000);
  return meter(cir, cir * 1.5, cbs, cbs + static_cast<uint32_t>(bench.rng() % 3000),
               bench.rng() % 2 == 0, bench.rng() % 2 == 0);
}

// Configurations and reads of one meter and of the meters that differ from it in one index bit
// go back to back on the ring, while both ports hit the meter and its neighbour at line rate
void test_meter_command_chain(Bench& bench) {
  bench.power_up();
  const int neighbours[3] = {kChainedMeter + 1, kChainedMeter ^ 512, kChainedMeter ^ 2};
  const std::vector<EdgeMeter> meters = {
      {"chained", kChainedMeter, chained_config(bench)},
      {"next index", neighbours[0], chained_config(bench)},
      {"index bit 9 flipped", neighbours[1], chained_config(bench)},
      {"index bit 1 flipped", neighbours[2], chained_config(bench)},
  };
  for (int w = 0; w < 2; ++w) load_edge_meters(bench, *bench.inst[w], meters);
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  write_dscp_table(bench);

  for (int round = 0; round < kChainRounds; ++round) {
    std::printf("round %d at cycle %llu: line-rate frames on the chained meter and its "
                "neighbours, with ten meter commands back to back\n",
                round, static_cast<unsigned long long>(bench.cycle));

    // Send port 0 to the chained meter, port 1 to it and its neighbours
    for (int w = 0; w < 2; ++w)
      for (int p = 0; p < 2; ++p)
        for (int i = 0; i < 120; ++i) {
          const int which = p == 0 || i % 2 == 0 ? 0 : 1 + (i / 2) % 3;
          bench.inst[w]->send(
              bench.make_frame(edge_frame(bench, which, 64, static_cast<int>(bench.rng() % 64))),
              p);
        }
    bench.run(60);

    // Queue the commands. The disabling write carries color bits, rates and a zero burst, all
    // of which a disabled meter ignores.
    MeterConfig off = meter(3.0, 6.0, 0, round % 4 == 1 ? 0 : 5000, true, true);
    off.enable = false;
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      issue(bench, in, mtr_config_command(kChainedMeter, chained_config(bench)));
      read_meter(bench, in, kChainedMeter, false);
      issue(bench, in, mtr_config_command(neighbours[round % 3], chained_config(bench)));
      issue(bench, in, mtr_config_command(kChainedMeter, chained_config(bench)));
      read_meter(bench, in, kChainedMeter, true);
      read_meter(bench, in, neighbours[round % 3], false);
      issue(bench, in, mtr_config_command(kChainedMeter, round % 2 ? off : chained_config(bench)));
      read_meter(bench, in, kChainedMeter, false);
      issue(bench, in, mtr_config_command(kChainedMeter, chained_config(bench)));
      read_meter(bench, in, kChainedMeter, false);
    }
    bench.wait_until([&] { return macs_idle(bench) && rings_idle(bench); }, 20000,
                     "the frames and commands");
    bench.drain();
  }
  const std::vector<int> indexes[2] = {meter_indexes(meters), meter_indexes(meters)};
  read_back_meters(bench, indexes);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    std::printf("%s: %llu headers met a meter write in flight, at most %zu meter states in doubt\n",
                in.name, static_cast<unsigned long long>(in.post.written_in_flight),
                in.post.most_branches);
    require(bench, in, in.post.written_in_flight >= 20, "20 headers meeting a write in flight");
    require(bench, in, in.post.colors[DEF_COLOR_GREEN] && in.post.colors[DEF_COLOR_YELLOW] &&
                           in.post.colors[DEF_COLOR_RED],
            "every color");
    bench.check_stats(w);
  }
  print_post(bench);
}

}  // namespace

bool run_meter_edge_test(Bench& bench, const std::string& name) {
  if (name == "meter_time_limits")
    test_meter_time_limits(bench);
  else if (name == "meter_cap_charges")
    test_meter_cap_charges(bench);
  else if (name == "counter_clear_races")
    test_counter_clear_races(bench);
  else if (name == "meter_precolor_source")
    test_meter_precolor_source(bench);
  else if (name == "counter_refused_long")
    test_counter_refused_long(bench);
  else if (name == "meter_command_chain")
    test_meter_command_chain(bench);
  else
    return false;
  return true;
}
