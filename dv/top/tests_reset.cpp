// Instance reset in mid-traffic

#include <algorithm>
#include <cstdio>
#include <set>

#include "bench.h"
#include "dfc_defs.h"
#include "dfc_regs.h"
#include "tests_post.h"

namespace {

const int kCountedGroup = 5;
const CounterId kCounter = {0, 77};
const int kMeter = 12;
const int kRssContext = 3;
const int kStashedFlows = 5;
// Tags after the reset start far from those before it, so a stale completion cannot match
const int kFirstTagAfterReset = 0x4000;
const int kSpanLead = 8;       // cycles before the reset in which a frame is started across it
const int kWindowLead = 80;    // cycles of back-to-back frames before the reset
const int kCutLead = 30;       // cycles before the reset in which the ring stops inside a command
const int kAxilLead = 12;      // cycles before the reset at which the register requests start
const uint32_t kDscpBefore = 0x5A5A5A5A;
const uint32_t kIrqEnableAfter = 0xA5;

int beats_of(const Frame& f) { return (static_cast<int>(f.packet.bytes.size()) + 63) / 64; }

// A random frame of exactly the given number of beats
Frame sized_frame(Bench& bench, int beats) {
  TrafficMix mix;
  mix.max_length = 64 * beats;
  for (int attempt = 0;; ++attempt) {
    mix.sixty_four_only = beats <= 2 || attempt >= 20;
    PacketSpec spec = random_packet(bench.rng, mix);
    spec.length = beats == 1 ? 60 + static_cast<int>(bench.rng() % 5)
                             : 64 * (beats - 1) + 1 + static_cast<int>(bench.rng() % 64);
    const Frame f = bench.make_frame(spec);
    if (beats_of(f) == beats) return f;
  }
}

// Port 1 frames that miss the group's rules are counted, metered and spread by RSS. The meter
// is far faster than the line, so every frame is green while it is configured.
void load_port1_default(Bench& bench, Instance& in, bool configure) {
  Action a;
  a.fate = DFC_FATE_RSS;
  a.queue = kRssContext;
  a.cnt_v = true;
  a.cnt = kCounter.bank << 12 | kCounter.index;
  a.mtr_v = true;
  a.mtr = kMeter;
  Driver& d = *in.driver;
  d.set_default(0, kCountedGroup, a);
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();
  if (!configure) return;

  // Configure the meter and the RSS context
  issue(bench, in, mtr_config_command(kMeter, meter(100.0, 200.0, 100000, 200000, false, false)));
  uint8_t key[kRssKeyBytes];
  for (uint8_t& b : key) b = static_cast<uint8_t>(bench.rng());
  issue(bench, in, rss_key_command(kRssContext, 0x7, key));
  for (int first = 0; first < kRssEntries; first += 16) {
    int queues[16];
    for (int i = 0; i < 16; ++i) queues[i] = 100 + first + i;
    issue(bench, in, rss_table_command(kRssContext, first, queues));
  }
}

uint32_t port_cfg(int group, int queue) {
  return static_cast<uint32_t>(group) << DFC_PORT_CFG_GROUP_SHIFT |
         static_cast<uint32_t>(queue) << DFC_PORT_CFG_QUEUE_SHIFT;
}

void start_write(AxilMaster& m, uint16_t addr, uint32_t data, int aw_delay, int w_delay) {
  m.busy_write = true;
  m.write_done = false;
  m.aw_done = m.w_done = false;
  m.waddr = addr;
  m.wdata = data;
  m.wstrb = 0xF;
  m.aw_delay = aw_delay;
  m.w_delay = w_delay;
}

void start_read(AxilMaster& m, uint16_t addr) {
  m.busy_read = true;
  m.read_done = false;
  m.ar_done = false;
  m.raddr = addr;
}

// Frames on one tap that keep it busy up to the reset, cross its first cycle and end exactly in
// its last one
void feed_across(Bench& bench, MacModel& mac, Instance& in, int port, uint64_t first,
                 uint64_t last) {
  const uint64_t c = bench.cycle;
  if (!mac.idle() || c > last) return;
  int beats;
  if (c < first && first - c <= static_cast<uint64_t>(kSpanLead))
    beats = static_cast<int>(first - c) + 1 + static_cast<int>(bench.rng() % (last - first + 1));
  else if (c < first)
    beats = 1 + static_cast<int>(bench.rng() % std::min<uint64_t>(first - c - kSpanLead, 20));
  else
    beats = 1 + static_cast<int>(bench.rng() % std::min<uint64_t>(last - c + 1, 20));
  in.send(sized_frame(bench, beats), port);
}

struct Register {
  uint16_t addr;
  const char* name;
};

const Register kReadAfter[] = {{DFC_REG_PORT1_CFG, "PORT1_CFG"},
                               {DFC_REG_COMMITS, "COMMITS"},
                               {static_cast<uint16_t>(DFC_REG_DSCP_COLOR(1)), "DSCP_COLOR1"},
                               {DFC_REG_STASH_USED, "STASH_USED"},
                               {DFC_REG_STASH_STAGE, "STASH_STAGE"},
                               {DFC_REG_STASH_HIGH, "STASH_HIGH"}};

void test_reset_in_traffic(Bench& bench, int victim, bool long_reset) {
  setup(bench);
  bench.watchdog = bench.cycle + 400000;
  Instance& in = *bench.inst[victim];
  Instance& other = *bench.inst[1 - victim];
  const int reset_cycles = long_reset ? 70 + static_cast<int>(bench.rng() % 60) : 1;
  const int write_phase = static_cast<int>(bench.rng() % 3);
  const Register after_read = kReadAfter[bench.rng() % (sizeof kReadAfter / sizeof kReadAfter[0])];

  // Track the frames started after the reset
  std::set<int> after_ids;
  std::map<int, int> results_of;
  in.on_result = [&](const Expected& e, const Result&) { ++results_of[e.frame_id]; };

  // Count, meter and spread port 1, and set registers
  std::printf("counter %d/%d, meter %d and RSS context %d on the port 1 default of both instances\n",
              kCounter.bank, kCounter.index, kMeter, kRssContext);
  for (int w = 0; w < 2; ++w) load_port1_default(bench, *bench.inst[w], true);
  for (int w = 0; w < 2; ++w) wait_commands(bench, *bench.inst[w]);

  // Fill part of a stash
  const std::vector<std::vector<uint8_t>> tuples = colliding_tuples(in, 0, kStashedFlows + 8);
  for (size_t i = 0; i < tuples.size(); ++i)
    in.driver->add_flow(0, 0, tuples[i], queue_action(60 + static_cast<int>(i)));
  in.driver->commit(bench.time_ns());
  in.flush_driver();
  wait_commands(bench, in);
  if (in.core.stash_used() != kStashedFlows)
    bench.error(std::string(in.name) + ": the stash did not take the flows meant for it");
  bench.check_reg(victim, DFC_REG_STASH_USED, kStashedFlows, "STASH_USED");
  bench.check_reg(victim, DFC_REG_STASH_STAGE, kStashedFlows, "STASH_STAGE");
  bench.write(victim, DFC_REG_DSCP_COLOR(1), kDscpBefore);
  bench.write(victim, DFC_REG_IRQ_ENABLE, 0x0F);
  const uint32_t read_before = bench.read(victim, after_read.addr);
  std::printf("%s %s reads 0x%08x before the reset\n", in.name, after_read.name, read_before);
  if (read_before == 0) bench.error(std::string(in.name) + ": the register read after the reset is 0 before it");

  // Start traffic and bursts
  throttle_ring(bench);
  TrafficMix mix;
  mix.max_length = 400;
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) offer(bench, *bench.inst[w], p, 500, mix);
  saturate_updates(bench, in, 9, 4);
  saturate_updates(bench, other, 9, 4);

  // Hold the completions up to the reset
  in.ring.ready_percent = 0;
  bench.run(200 + bench.rng() % 200);

  // Plan the reset and pack the taps
  const uint64_t first = bench.cycle + kWindowLead + bench.rng() % 16;
  const uint64_t last = first + static_cast<uint64_t>(reset_cycles) - 1;
  std::printf("%s reset from cycle %llu to %llu (%d cycles), write phase %d\n", in.name,
              static_cast<unsigned long long>(first), static_cast<unsigned long long>(last),
              reset_cycles, write_phase);
  in.check_start_latency = false;
  for (int p = 0; p < 2; ++p) {
    in.mac[p].clear();
    in.mac[p].paced = false;
  }

  // Queue short commands to cut
  for (int m = 0; m < 4; ++m)
    issue(bench, in, mtr_config_command(20 + m, meter(1.0, 2.0, 2000, 4000, false, false)));

  bool completion_held = false;
  const uint64_t other_results = other.results;
  const uint64_t other_completions = other.ring.completions;
  while (bench.cycle < first) {
    const uint64_t c = bench.cycle;
    for (int p = 0; p < 2; ++p) feed_across(bench, in.mac[p], in, p, first, last);

    // Stop the ring inside a command
    if (c + kCutLead >= first && in.ring.beats_taken() > 0 && !in.ring.presenting())
      in.ring.valid_percent = 0;

    // Leave register requests unanswered
    if (c + kAxilLead == first) {
      start_write(in.axil, DFC_REG_DSCP_COLOR(2), kDscpBefore, write_phase == 2 ? 1000000 : 0,
                  write_phase == 0 ? 1000000 : 0);
      start_read(in.axil, DFC_REG_PORT_STATS(0) + DFC_STAT_STARTED);
      in.axil.ready_percent = 0;
    }
    bench.step();
    if (*in.pins.cpl_tvalid) completion_held = true;
  }

  // Check what is in flight
  if (in.ring.beats_taken() == 0)
    bench.error(std::string(in.name) + ": the reset cut no command in the middle of its beats");
  if (in.ring.waiting.empty())
    bench.error(std::string(in.name) + ": no command was waiting for its completion at the reset");
  if (!completion_held)
    bench.error(std::string(in.name) + ": no completion was held at the reset");
  if (!in.axil.busy_read || !in.axil.ar_done)
    bench.error(std::string(in.name) + ": no read was in flight at the reset");
  if (!in.axil.busy_write || (write_phase == 1 && !(in.axil.aw_done && in.axil.w_done)))
    bench.error(std::string(in.name) + ": the write was not in flight as planned at the reset");
  for (int p = 0; p < 2; ++p)
    if (!in.mac[p].active())
      bench.error(std::string(in.name) + ": no frame on port " + std::to_string(p) +
                  " spans the reset");
  std::printf("at the reset: command cut after %d beats, %zu commands waiting, write AW %d W %d, "
              "read AR %d\n",
              in.ring.beats_taken(), in.ring.waiting.size(), in.axil.aw_done, in.axil.w_done,
              in.axil.ar_done);

  // Reset with the taps running
  in.in_reset = true;
  in.ring.reset();
  in.ring.queue.clear();
  in.axil.reset();
  in.reset_models();
  in.driver->next_tag = kFirstTagAfterReset;
  start_write(other.axil, DFC_REG_DSCP_COLOR(3), kDscpBefore, 0, 1);
  start_read(other.axil, DFC_REG_PORT1_CFG);
  other.axil.ready_percent = 50;
  while (bench.cycle <= last) {
    for (int p = 0; p < 2; ++p) feed_across(bench, in.mac[p], in, p, first, last);
    bench.step();
  }

  // Start transfers right after the reset
  in.in_reset = false;
  const uint64_t after = bench.cycle;
  for (int p = 0; p < 2; ++p) {
    if (!in.mac[p].idle())
      bench.error(std::string(in.name) + ": port " + std::to_string(p) + " still busy after the reset");
    const Frame f = sized_frame(bench, 1 + static_cast<int>(bench.rng() % 4));
    after_ids.insert(f.id);
    in.send(f, p);
  }
  in.driver->nop();
  in.flush_driver();
  in.ring.valid_percent = 100;
  in.ring.ready_percent = 100;
  in.axil.ready_percent = 100;
  start_write(in.axil, DFC_REG_IRQ_ENABLE, kIrqEnableAfter, 0, 0);
  start_read(in.axil, after_read.addr);
  bench.step();
  if (in.ring.waiting.size() != 1)
    bench.error(std::string(in.name) + ": the command beat was not taken in the first cycle after the reset");
  if (!in.axil.aw_done || !in.axil.w_done || !in.axil.ar_done)
    bench.error(std::string(in.name) + ": a register request was not taken in the first cycle after the reset");
  for (int p = 0; p < 2; ++p)
    if (in.ingress.started[p] != 1)
      bench.error(std::string(in.name) + ": port " + std::to_string(p) +
                  " started no frame in the first cycle after the reset");
  std::printf("first cycle after the reset %llu: command taken %d, AW %d W %d AR %d\n",
              static_cast<unsigned long long>(after), static_cast<int>(in.ring.waiting.size()),
              in.axil.aw_done, in.axil.w_done, in.axil.ar_done);

  // Check the register responses
  bench.wait_until([&] { return in.axil.read_done && in.axil.write_done; }, 2000,
                   "the register requests after the reset");
  std::printf("  %s %-12s 0x%08x after the reset\n", in.name, after_read.name, in.axil.rdata);
  if (in.axil.rdata != 0)
    bench.error(std::string(in.name) + ": " + after_read.name + " not 0 in the first cycle after the reset");
  bench.check_reg(victim, DFC_REG_STASH_USED, 0, "STASH_USED");
  bench.check_reg(victim, DFC_REG_STASH_STAGE, 0, "STASH_STAGE");
  bench.check_reg(victim, DFC_REG_STASH_HIGH, 0, "STASH_HIGH");
  bench.wait_until([&] { return other.axil.read_done && other.axil.write_done; }, 2000,
                   "the other instance's register requests");
  if (other.axil.rdata != port_cfg(5, 21))
    bench.error(std::string(other.name) + ": PORT1_CFG read across the other reset mismatch");
  in.ring.valid_percent = 75;
  in.ring.ready_percent = 60;
  in.axil.ready_percent = 70;
  other.axil.ready_percent = 70;

  // Check the other instance ran on
  bench.run(static_cast<uint64_t>(in.latency) + 200);
  std::printf("%s during the reset: %llu results, %llu completions\n", other.name,
              static_cast<unsigned long long>(other.results - other_results),
              static_cast<unsigned long long>(other.ring.completions - other_completions));
  if (other.results == other_results)
    bench.error(std::string(other.name) + ": no result while the other instance was reset");
  if (other.ring.completions == other_completions)
    bench.error(std::string(other.name) + ": no completion while the other instance was reset");

  // Check registers and statistics
  in.check_start_latency = true;
  for (int p = 0; p < 2; ++p) in.mac[p].paced = true;
  for (int p = 0; p < 2; ++p) offer(bench, in, p, 60, mix);
  bench.drain();
  std::printf("registers after the reset\n");
  bench.check_reg(victim, DFC_REG_PORT0_CFG, 0, "PORT0_CFG");
  bench.check_reg(victim, DFC_REG_PORT1_CFG, 0, "PORT1_CFG");
  bench.check_reg(victim, DFC_REG_IRQ_ENABLE, kIrqEnableAfter, "IRQ_ENABLE");
  for (int i = 0; i < 4; ++i) bench.check_reg(victim, DFC_REG_DSCP_COLOR(i), 0, "DSCP_COLOR");
  bench.check_reg(victim, DFC_REG_VXLAN_PORT, DFC_VXLAN_PORT_RESET, "VXLAN_PORT");
  bench.check_reg(1 - victim, DFC_REG_DSCP_COLOR(3), kDscpBefore, "DSCP_COLOR3");
  bench.check_stats(victim);
  for (int id : after_ids)
    if (results_of[id] != 1)
      bench.error(std::string(in.name) + ": a frame started in the first cycle after the reset has " +
                  std::to_string(results_of[id]) + " results");

  // Reload the policy, leaving the meter and RSS unconfigured
  std::printf("%s policy loaded again, with the meter and the RSS context left unconfigured\n",
              in.name);
  configure_ports(bench, victim);
  load_policy(bench, in);
  load_port1_default(bench, in, false);
  wait_commands(bench, in);
  bench.run(100);
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) offer(bench, *bench.inst[w], p, 150, mix);
  bench.wait_until([&] { return macs_idle(bench); }, 200000, "the traffic after the reset");
  bench.drain(300000);
  for (int w = 0; w < 2; ++w) read_counter(bench, *bench.inst[w], kCounter, false);
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the counter reads");
  bench.drain();

  // Read back the meters
  std::vector<int> meters[2];
  meters[victim] = {kMeter, 20, 21, 22, 23};
  meters[1 - victim] = {kMeter};
  read_back_meters(bench, meters);
  check_reads_settled(bench);
  in.on_result = nullptr;
  print_traffic(bench);
  print_post(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
}

}  // namespace

bool run_reset_test(Bench& bench, const std::string& name) {
  if (name == "reset_pulse_rx") test_reset_in_traffic(bench, kReceive, false);
  else if (name == "reset_pulse_tx") test_reset_in_traffic(bench, kTransmit, false);
  else if (name == "reset_long_rx") test_reset_in_traffic(bench, kReceive, true);
  else if (name == "reset_long_tx") test_reset_in_traffic(bench, kTransmit, true);
  else return false;
  return true;
}
