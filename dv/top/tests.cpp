// Top-level tests

#include <cstdio>
#include <cstring>

#include "bench.h"
#include "crc.h"
#include "dfc_defs.h"
#include "dfc_regs.h"

namespace {

const double kClockMhz = 320.0;

Action queue_action(int queue) {
  Action a;
  a.fate = DFC_FATE_QUEUE;
  a.queue = queue;
  return a;
}

Action mark_action(uint32_t mark) {
  Action a;
  a.mark_v = true;
  a.mark = mark;
  return a;
}

Action jump_action(int stage, int group) {
  Action a;
  a.jump_v = true;
  a.jump_stage = stage;
  a.jump_group = group;
  return a;
}

U128 v4(int a, int b, int c, int d) {
  return u128(static_cast<uint64_t>(a) << 24 | b << 16 | c << 8 | d);
}

U128 v6_prefix(uint32_t top32) {
  U128 v;
  v.hi = static_cast<uint64_t>(top32) << 32;
  return v;
}

// Exact template over the outer IPv4 five-tuple
std::vector<ExField> five_tuple() {
  return {{DEF_HV_OUTER + DEF_L_L3INFO, 1, 0x03},  {DEF_HV_OUTER + DEF_L_SRC + 12, 4, 0xFF},
          {DEF_HV_OUTER + DEF_L_DST + 12, 4, 0xFF}, {DEF_HV_OUTER + DEF_L_PROTO, 1, 0xFF},
          {DEF_HV_OUTER + DEF_L_SPORT, 2, 0xFF},    {DEF_HV_OUTER + DEF_L_DPORT, 2, 0xFF},
          {DEF_HV_OUTER + DEF_L_L4TYPE, 1, 0xFF}};
}

std::vector<uint8_t> tuple_bytes(uint32_t src, uint32_t dst, uint8_t proto, uint16_t sport,
                                 uint16_t dport, uint8_t l4type) {
  return {1u << DEF_L3I_IPV4, static_cast<uint8_t>(src >> 24), static_cast<uint8_t>(src >> 16),
          static_cast<uint8_t>(src >> 8), static_cast<uint8_t>(src), static_cast<uint8_t>(dst >> 24),
          static_cast<uint8_t>(dst >> 16), static_cast<uint8_t>(dst >> 8), static_cast<uint8_t>(dst),
          proto, static_cast<uint8_t>(sport >> 8), static_cast<uint8_t>(sport),
          static_cast<uint8_t>(dport >> 8), static_cast<uint8_t>(dport), l4type};
}

PacketSpec tcp_v4(uint32_t src, uint32_t dst, uint16_t sport, uint16_t dport) {
  PacketSpec s;
  s.ip.version = 4;
  for (int i = 0; i < 4; ++i) {
    s.ip.src[12 + i] = static_cast<uint8_t>(src >> (24 - 8 * i));
    s.ip.dst[12 + i] = static_cast<uint8_t>(dst >> (24 - 8 * i));
  }
  s.l4.type = DEF_L4_TCP;
  s.l4.sport = sport;
  s.l4.dport = dport;
  s.l4.tcp_flags = 0x10;
  return s;
}

// A rule set that reaches every stage through jumps
void load_policy(Bench& bench, Instance& in) {
  Driver& d = *in.driver;
  if (in.which == kReceive) {
    d.define_group(0, 0, {F_V4_SRC, F_V6_SRC, F_TUN_ID, F_L4TYPE, F_DPORT, F_TUN_TYPE},
                   five_tuple(), true);
    d.define_group(0, 5, {F_L4TYPE, F_O_DPORT}, {}, false);
    d.define_group(1, 1, {F_SPORT, F_TCPFLAGS, F_PFLAGS}, {}, false);
    d.define_group(2, 3, {F_I_ETYPE, F_L3INFO}, {}, false);
    d.define_group(3, 2, {F_O_L4TYPE, F_DPORT}, {}, false);
    d.declare_prefix(F_V4_SRC, v4(10, 0, 0, 0), 8);
    d.declare_prefix(F_V4_SRC, v4(10, 0, 1, 0), 24);
    d.declare_prefix(F_V4_SRC, v4(10, 0, 2, 0), 24);
    d.declare_prefix(F_V6_SRC, v6_prefix(0x20010db8), 32);
    d.declare_prefix(F_TUN_ID, u128(100), 32);
    d.declare_prefix(F_TUN_ID, u128(101), 32);
    d.declare_prefix(F_I_ETYPE, u128(0x0800), 16);
    d.declare_prefix(F_I_ETYPE, u128(0x86DD), 16);

    Action a = queue_action(7);
    a.mark_v = true;
    a.mark = 0x11;
    a.cnt_v = true;
    a.cnt = 5;
    d.add_rule(0, 0, 1, {pred_prefix(F_V4_SRC, v4(10, 0, 1, 0), 24), pred_range(F_DPORT, 80, 443)},
               a);
    a = jump_action(2, 3);
    a.mark_v = true;
    a.mark = 0x22;
    d.add_rule(0, 0, 2, {pred_value(F_TUN_TYPE, DEF_TUN_VXLAN, 0xFF), pred_prefix(F_TUN_ID, u128(100), 32)}, a);
    a = jump_action(1, 1);
    a.edit_v = true;
    a.edit = 5;
    d.add_rule(0, 0, 3, {pred_prefix(F_V6_SRC, v6_prefix(0x20010db8), 32), pred_value(F_L4TYPE, DEF_L4_UDP, 0xFF)}, a);
    a = Action();
    a.fate = DFC_FATE_DROP;
    a.jump_v = true;
    a.jump_stage = 3;
    a.jump_group = 2;
    d.add_rule(0, 0, 4, {pred_prefix(F_V4_SRC, v4(10, 0, 0, 0), 8), pred_value(F_DPORT, 53, 0xFFFF)}, a);
    d.add_rule(0, 0, 5, {pred_value(F_L4TYPE, DEF_L4_ICMP, 0xFF)}, queue_action(9));
    d.add_rule(0, 0, 6, {pred_prefix(F_TUN_ID, u128(101), 32)}, jump_action(3, 2));
    d.set_default(0, 0, jump_action(3, 2));
    d.add_rule(0, 5, 1, {pred_value(F_L4TYPE, DEF_L4_UDP, 0xFF)}, queue_action(6));
    d.add_rule(0, 5, 2, {pred_range(F_O_DPORT, 1000, 1001)}, jump_action(1, 1));

    d.add_rule(1, 1, 1, {pred_range(F_SPORT, 1000, 1001)}, queue_action(11));
    a = mark_action(0x55);
    a.cnt_v = true;
    a.cnt = (1 << 12) | 3;
    d.add_rule(1, 1, 2, {pred_value(F_TCPFLAGS, 0x02, 0x02)}, a);
    d.set_default(1, 1, mark_action(0x33));

    Action rss;
    rss.fate = DFC_FATE_RSS;
    rss.queue = 3;
    d.add_rule(2, 3, 1, {pred_prefix(F_I_ETYPE, u128(0x86DD), 16)}, rss);
    a = queue_action(12);
    a.jump_v = true;
    a.jump_stage = 3;
    a.jump_group = 2;
    d.set_default(2, 3, a);

    a = mark_action(0x44);
    a.edit_v = true;
    a.edit = 9;
    d.add_rule(3, 2, 1, {pred_value(F_O_L4TYPE, DEF_L4_TCP, 0xFF)}, a);
    d.add_rule(3, 2, 2, {pred_range(F_DPORT, 1000, 1001)}, queue_action(13));

    // Exact flows for traffic that would otherwise hit rules
    d.add_flow(0, 0, tuple_bytes(0x0A000101, 0x0A010000, 6, 80, 443, DEF_L4_TCP), queue_action(20));
    d.add_flow(0, 0, tuple_bytes(0x0A000203, 0x0A010101, 17, 1000, 53, DEF_L4_UDP), mark_action(0x77));
  } else {
    d.define_group(0, 0, {F_V4_DST, F_DPORT, F_L4TYPE}, five_tuple(), true);
    d.define_group(0, 5, {F_L4TYPE}, {}, false);
    d.declare_prefix(F_V4_DST, v4(10, 1, 0, 0), 16);
    d.declare_prefix(F_V4_DST, v4(10, 1, 2, 0), 24);
    d.add_rule(0, 0, 1, {pred_prefix(F_V4_DST, v4(10, 1, 2, 0), 24)}, queue_action(3));
    Action drop;
    drop.fate = DFC_FATE_DROP;
    d.add_rule(0, 0, 2, {pred_value(F_DPORT, 443, 0xFFFF)}, drop);
    d.add_rule(0, 0, 3, {pred_prefix(F_V4_DST, v4(10, 1, 0, 0), 16), pred_range(F_DPORT, 1, 1023)}, mark_action(0x99));
    d.set_default(0, 0, mark_action(0x1234));
    d.add_rule(0, 5, 1, {pred_value(F_L4TYPE, DEF_L4_TCP, 0xFF)}, queue_action(8));
    d.add_flow(0, 0, tuple_bytes(0x0A000101, 0x0A010203, 6, 80, 443, DEF_L4_TCP), queue_action(30));
  }
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();
}

void wait_commands(Bench& bench, Instance& in, uint64_t limit = 200000) {
  bench.wait_until([&] { return in.ring.idle(); }, limit, "commands to complete");
}

void offer(Bench& bench, Instance& in, int port, int count, const TrafficMix& mix) {
  for (int i = 0; i < count; ++i) in.send(bench.make_frame(random_packet(bench.rng, mix)), port);
}

void configure_ports(Bench& bench, int which) {
  bench.set_port_config(which, 0, 0, 17);
  bench.set_port_config(which, 1, 5, 21);
}

void setup(Bench& bench) {
  bench.power_up();
  for (int w = 0; w < 2; ++w) configure_ports(bench, w);
  for (int w = 0; w < 2; ++w) load_policy(bench, *bench.inst[w]);
  for (int w = 0; w < 2; ++w) wait_commands(bench, *bench.inst[w]);
  bench.run(100);
  std::printf("policy loaded and committed at cycle %llu\n",
              static_cast<unsigned long long>(bench.cycle));
}

// Gaps on the command ring and back-pressure on completions
void throttle_ring(Bench& bench) {
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->ring.valid_percent = 75;
    bench.inst[w]->ring.ready_percent = 60;
    bench.inst[w]->axil.ready_percent = 70;
  }
}

void print_traffic(Bench& bench) {
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    std::printf("%s: %llu results, %llu refused, max frame start to result %llu cycles\n", in.name,
                static_cast<unsigned long long>(in.results),
                static_cast<unsigned long long>(in.refused),
                static_cast<unsigned long long>(in.max_start_to_result));
  }
}

// Tests

void test_smoke(Bench& bench) {
  bench.power_up();
  throttle_ring(bench);
  std::printf("identification registers\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    bench.check_reg(w, DFC_REG_ID, DFC_ID_VALUE, "ID");
    bench.check_reg(w, DFC_REG_BUILD,
                    static_cast<uint32_t>(in.stages | w << 4 | in.latency << 8), "BUILD");
    bench.check_reg(w, DFC_REG_SIZES, static_cast<uint32_t>(in.wc_rules | in.ex_buckets << 16),
                    "SIZES");
    bench.check_reg(w, DFC_REG_VXLAN_PORT, DFC_VXLAN_PORT_RESET, "VXLAN_PORT");
    bench.check_reg(w, DFC_REG_GENEVE_PORT, DFC_GENEVE_PORT_RESET, "GENEVE_PORT");
    bench.check_reg(w, DFC_REG_GTPU_PORT, DFC_GTPU_PORT_RESET, "GTPU_PORT");
    bench.check_reg(w, 0x0FC, 0, "unlisted");
  }

  std::printf("register writes with strobes\n");
  bench.write(kReceive, DFC_REG_PORT0_CFG, 0x0ABC0007);
  bench.check_reg(kReceive, DFC_REG_PORT0_CFG, 0x0ABC0007, "PORT0_CFG");
  bench.write(kReceive, DFC_REG_PORT0_CFG, 0x0FFF000F, 0x4);
  bench.check_reg(kReceive, DFC_REG_PORT0_CFG, 0x0AFF0007, "PORT0_CFG");
  bench.write(kReceive, DFC_REG_PORT0_CFG, 0);
  bench.write(kReceive, 0x0FC, 0xFFFFFFFF);
  bench.check_reg(kReceive, 0x0FC, 0, "unlisted");
  bench.write(kTransmit, DFC_REG_IRQ_ENABLE, 0xFF);
  bench.check_reg(kTransmit, DFC_REG_IRQ_ENABLE, 0xFF, "IRQ_ENABLE");
  bench.write(kTransmit, DFC_REG_IRQ_ENABLE, 0);

  std::printf("a NOP on each ring\n");
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->driver->nop();
    bench.inst[w]->flush_driver();
    wait_commands(bench, *bench.inst[w]);
  }

  std::printf("frames with no rules loaded\n");
  bench.run(64);
  TrafficMix mix;
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) offer(bench, *bench.inst[w], p, 20, mix);
  bench.drain();

  std::printf("frames against a loaded policy\n");
  for (int w = 0; w < 2; ++w) configure_ports(bench, w);
  for (int w = 0; w < 2; ++w) load_policy(bench, *bench.inst[w]);
  for (int w = 0; w < 2; ++w) wait_commands(bench, *bench.inst[w]);
  bench.run(100);
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) offer(bench, *bench.inst[w], p, 150, mix);
  bench.drain();
  print_traffic(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);

  std::printf("DSCP color table with strobes\n");
  for (int i = 0; i < 4; ++i) {
    bench.write(kReceive, DFC_REG_DSCP_COLOR(i), 0x89ABCDEFu + i);
    bench.write(kReceive, DFC_REG_DSCP_COLOR(i), 0, 0x5);
    bench.check_reg(kReceive, DFC_REG_DSCP_COLOR(i), (0x89ABCDEFu + i) & 0xFF00FF00u, "DSCP_COLOR");
  }

  std::printf("VXLAN on a moved UDP port\n");
  for (int w = 0; w < 2; ++w) {
    bench.write(w, DFC_REG_VXLAN_PORT, 4790);
    bench.check_reg(w, DFC_REG_VXLAN_PORT, 4790, "VXLAN_PORT");
  }
  bench.run(40);
  PacketSpec vx = tcp_v4(0x0A000001, 0x0A010001, 5, 6);
  vx.l4.type = DEF_L4_UDP;
  vx.tunnel.type = DEF_TUN_VXLAN;
  vx.tunnel.id = 100;
  vx.tunnel.udp_port = 4790;
  vx.inner_ip.version = 4;
  vx.inner_l4.type = DEF_L4_TCP;
  PacketSpec old_port = tcp_v4(0x0A000001, 0x0A010001, 5, DFC_VXLAN_PORT_RESET);
  old_port.l4.type = DEF_L4_UDP;
  old_port.length = 120;
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) {
      bench.inst[w]->send(bench.make_frame(vx), p);
      bench.inst[w]->send(bench.make_frame(old_port), p);
    }
  bench.drain();
}

// Keep the update slots busy with bursts that no traffic group uses
void saturate_updates(Bench& bench, Instance& in, int group, int bursts, int flows = 0) {
  Driver& d = *in.driver;
  for (int s = 0; s < in.stages; ++s) d.define_group(s, group, {F_SPORT, F_DPORT}, five_tuple(), true);
  int made = 0;
  for (int s = in.stages - 1; s >= 0 && made < bursts; --s) {
    while (d.free_rules(s) >= 64 && made < bursts) {
      for (int r = 0; r < 64; ++r)
        d.add_rule(s, group, made * 64 + r,
                   {pred_value(F_SPORT, static_cast<uint64_t>(bench.rng() & 0xFFFF), 0xFFFF)},
                   queue_action(r));
      d.flush();
      ++made;
    }
  }

  // Exact inserts then keep the update slots busy
  for (int f = 0; f < flows; ++f)
    d.add_flow(0, group, tuple_bytes(static_cast<uint32_t>(bench.rng()), 0x0C000000u + f, 17,
                                     static_cast<uint16_t>(f), 9, DEF_L4_UDP),
               queue_action(f & 0xFF));
  in.flush_driver();
}

void test_line_rate(Bench& bench) {
  setup(bench);
  bench.watchdog = bench.cycle + 400000;

  // 64-byte frames with GRE tunnels and IPv6 at line rate on every port
  TrafficMix mix;
  mix.sixty_four_only = true;
  mix.tunnel_percent = 30;
  mix.ipv6_percent = 40;
  mix.ext_percent = 0;
  mix.options_percent = 0;
  const int frames = 4000;
  for (int w = 0; w < 2; ++w)
    saturate_updates(bench, *bench.inst[w], 9, w == kReceive ? 56 : 7, w == kReceive ? 0 : 400);
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->results = 0;
    for (int p = 0; p < 2; ++p) offer(bench, *bench.inst[w], p, frames, mix);
  }
  std::printf("offering %d 64-byte frames per port on both instances\n", frames);
  bench.wait_until(
      [&] {
        for (int w = 0; w < 2; ++w)
          for (int p = 0; p < 2; ++p)
            if (!bench.inst[w]->mac[p].idle()) return false;
        return true;
      },
      200000, "the 64-byte traffic");
  bench.run(100);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    const double cycles = static_cast<double>(in.last_result_cycle - in.first_result_cycle);
    const double mpps = (in.results - 1) * kClockMhz / cycles;
    char name[80];
    std::snprintf(name, sizeof name, "line_rate %s Mpps (64-byte)", in.name);
    bench.report(name, mpps, "Mpps");
    std::snprintf(name, sizeof name, "line_rate %s overflows", in.name);
    bench.report(name, static_cast<double>(in.refused), "headers");
    std::snprintf(name, sizeof name, "line_rate %s max start to result", in.name);
    bench.report(name, static_cast<double>(in.max_start_to_result), "cycles");
    std::snprintf(name, sizeof name, "line_rate %s commands left at the end", in.name);
    bench.report(name, static_cast<double>(in.ring.queue.size() + in.ring.waiting.size()),
                 "commands");
    if (in.ring.idle()) bench.error(std::string(in.name) + ": update slots went idle during the run");
    if (in.refused) bench.error(std::string(in.name) + ": header queue overflow at line rate");
    if (mpps < 297.6) bench.error(std::string(in.name) + ": below 297.6 Mpps");
  }

  // Mixed sizes with every tunnel kind and IPv6 extension headers
  TrafficMix mixed;
  mixed.tunnel_percent = 50;
  mixed.ipv6_percent = 50;
  mixed.max_length = 300;
  std::printf("offering mixed tunnel and IPv6 traffic\n");
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) offer(bench, *bench.inst[w], p, 1500, mixed);
  bench.drain(400000);
  print_traffic(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
}

void test_burst_rate(Bench& bench) {
  setup(bench);
  bench.watchdog = bench.cycle + 600000;
  Instance& rx = bench.rx();
  TrafficMix mix;
  mix.sixty_four_only = true;
  const int bursts = 14;

  for (int phase = 0; phase < 2; ++phase) {
    const int stage = phase == 0 ? 1 : 3;
    Driver& d = *rx.driver;
    d.define_group(stage, 7, {F_SPORT, F_DPORT}, {}, false);
    d.commit(0);
    rx.flush_driver();
    wait_commands(bench, rx);
    for (int p = 0; p < 2; ++p) offer(bench, rx, p, 6000, mix);
    bench.run(200);

    rx.ring.first_beat_cycle = 0;
    rx.ring.burst_rules_done = 0;
    for (int b = 0; b < bursts; ++b) {
      for (int r = 0; r < 64; ++r)
        d.add_rule(stage, 7, b * 64 + r,
                   {pred_value(F_SPORT, 2000 + b * 64 + r, 0xFFFF), pred_value(F_DPORT, 7, 0xFFFF)},
                   queue_action(r + 1));
      d.flush();
      if (phase == 1) d.commit(0);
    }
    rx.flush_driver();
    wait_commands(bench, rx);
    const double cycles = static_cast<double>(rx.ring.last_completion_cycle - rx.ring.first_beat_cycle);
    const double rate = rx.ring.burst_rules_done * kClockMhz / cycles;
    bench.report(phase == 0 ? "burst_rate rx M rules/s (back to back)"
                            : "burst_rate rx M rules/s (commit after each)",
                 rate, "M rules/s");
    if (rate < 60.0) bench.error("wildcard insert rate below 60 M rules/s");
    bench.drain(200000);
  }
  std::printf("headers with either epoch allowed: %llu\n",
              static_cast<unsigned long long>(rx.uncertain_epochs));
  print_traffic(bench);
  bench.check_stats(kReceive);
}

void test_commit_edge(Bench& bench) {
  setup(bench);
  throttle_ring(bench);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;
    Action a = queue_action(40 + w);
    a.mark_v = true;
    a.mark = 0xE0E0;
    d.set_default(0, 0, a);
    d.set_default(0, 5, queue_action(50 + w));
    in.flush_driver();
  }
  for (int w = 0; w < 2; ++w) wait_commands(bench, *bench.inst[w]);

  // Frames on both ports in the same cycles overdrive the slots, so only latency L is checked
  for (int w = 0; w < 2; ++w) bench.inst[w]->check_start_latency = false;

  // Choose the cycle whose time is T, well after the commit arms
  const uint64_t edge = bench.cycle + 1200;
  const uint64_t t = bench.time_base + edge * 3125 / 1000;
  for (int w = 0; w < 2; ++w) {
    bench.inst[w]->driver->commit(t);
    bench.inst[w]->flush_driver();
    for (int p = 0; p < 2; ++p) bench.inst[w]->mac[p].paced = false;
  }
  std::printf("commit time %llu ns, in cycle %llu\n", static_cast<unsigned long long>(t),
              static_cast<unsigned long long>(edge));

  // Frames whose first beat is in the cycles around the edge on both ports
  PacketSpec miss = tcp_v4(0x0B000001, 0x0B000002, 5000, 5001);
  PacketSpec udp = tcp_v4(0x0B000001, 0x0B000002, 5000, 5001);
  udp.l4.type = DEF_L4_ICMP;
  const int offsets[] = {-9, -4, -3, -2, -1, 0, 1, 2, 5};
  for (int off : offsets) {
    const uint64_t at = edge + off;
    while (bench.cycle < at) bench.step();
    for (int w = 0; w < 2; ++w)
      for (int p = 0; p < 2; ++p) {
        Instance& in = *bench.inst[w];
        const uint64_t ts = bench.time_ns();
        in.send(bench.make_frame((off + p) % 2 ? miss : udp), p);
        if (w == 0)
          std::printf("  port %d frame at %llu ns (%s T)\n", p, static_cast<unsigned long long>(ts),
                      ts >= t ? "at or after" : "before");
      }
  }
  bench.drain();
  for (int w = 0; w < 2; ++w) {
    if (bench.inst[w]->uncertain_epochs)
      bench.error("a header near the commit edge had no single expected epoch");
    bench.check_stats(w);
  }
  print_traffic(bench);
}

void raw(Instance& in, int opcode, int stage, int beats, int sent,
         const std::function<void(Command&)>& fill = nullptr) {
  Command c = make_command(opcode, stage, beats, 0);
  c.beats.resize(std::max(sent, 1), Bits(256));
  if (fill) fill(c);
  in.driver->raw(c);
}

void test_cmd_errors(Bench& bench) {
  bench.power_up();
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.ring.ready_percent = 30;
    in.ring.valid_percent = 60;
    const int bad_stage = in.stages;
    const int nseg = in.wc_rules / 64 + 2;
    bench.write(w, DFC_REG_IRQ_ENABLE, 1u << DFC_IRQ_CMD_ERR);

    // Opcodes
    for (int op : {0x00, 0x02, 0x12, 0x7F, 0xFF}) raw(in, op, 0, 1, 1);
    raw(in, DFC_OP_CNT_READ, 0, 1, 1);
    raw(in, DFC_OP_MTR_CONFIG, 0, 2, 2);
    raw(in, DFC_OP_RSS_KEY, 0, 3, 3);
    raw(in, DFC_OP_RSS_TABLE, 0, 2, 2);

    // Beat counts
    raw(in, DFC_OP_NOP, 0, 2, 1);
    raw(in, DFC_OP_NOP, 0, 1, 2);
    raw(in, DFC_OP_PROFILE, 0, 4, 3);
    raw(in, DFC_OP_EX_INSERT, 0, 2, 3);
    raw(in, DFC_OP_WC_BURST, 0, 5, 3, [](Command& c) { c.beats[0].set(80, 7, 2); });
    raw(in, DFC_OP_COMMIT, 0, 3, 3);

    // Arguments
    raw(in, DFC_OP_PROFILE, 0, 4, 4, [](Command& c) { c.beats[1].set(8 * 3, 8, 176); });
    raw(in, DFC_OP_PROFILE, 0, 4, 4, [](Command& c) { c.beats[3].set(763 - 512, 1, 1); });
    raw(in, DFC_OP_PROFILE, bad_stage, 4, 4);
    raw(in, DFC_OP_DEFAULT, 0, 1, 1, [](Command& c) {
      c.beats[0].set_bits(96, jump_action(0, 1).bits(), 0, 96);
    });
    raw(in, DFC_OP_DEFAULT, 0, 1, 1, [&](Command& c) {
      c.beats[0].set_bits(96, jump_action(in.stages, 1).bits(), 0, 96);
    });
    raw(in, DFC_OP_DEFAULT, 0, 1, 1, [](Command& c) {
      Action a;
      a.fate = DFC_FATE_RSS;
      a.queue = 64;
      c.beats[0].set_bits(96, a.bits(), 0, 96);
    });
    raw(in, DFC_OP_DEFAULT, 0, 1, 1, [](Command& c) {
      Action a;
      a.cnt_v = true;
      a.cnt = 2 << 12;
      c.beats[0].set_bits(96, a.bits(), 0, 96);
    });
    raw(in, DFC_OP_LPM_WRITE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(64, 4, 12);
      c.beats[0].set(88, 8, 1);
    });
    raw(in, DFC_OP_LPM_WRITE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(80, 8, 17);
      c.beats[0].set(88, 8, 1);
    });
    raw(in, DFC_OP_LPM_WRITE, 0, 1, 1, [](Command& c) { c.beats[0].set(64, 4, 6); });
    raw(in, DFC_OP_LPM_WRITE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(64, 4, 2);
      c.beats[0].set(88, 8, 8);
    });
    raw(in, DFC_OP_LPM_DELETE, 0, 1, 1, [](Command& c) { c.beats[0].set(64, 4, 13); });
    raw(in, DFC_OP_RNG_WRITE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(80, 8, 1);
      c.beats[0].set(96, 16, 10);
      c.beats[0].set(112, 16, 9);
    });
    raw(in, DFC_OP_RNG_WRITE, 0, 1, 1, [](Command& c) { c.beats[0].set(80, 8, 32); });
    raw(in, DFC_OP_WC_BURST, 0, 3, 3, [&](Command& c) {
      c.beats[0].set(64, 5, nseg);
      c.beats[0].set(80, 7, 1);
    });
    raw(in, DFC_OP_WC_BURST, 0, 1, 1);
    raw(in, DFC_OP_WC_BURST, 0, 5, 5, [](Command& c) {
      c.beats[0].set(72, 6, 63);
      c.beats[0].set(80, 7, 2);
    });
    raw(in, DFC_OP_WC_BURST, 0, 3, 3, [](Command& c) {
      c.beats[0].set(80, 7, 1);
      c.beats[2].set_bits(0, jump_action(0, 3).bits(), 0, 96);
    });
    raw(in, DFC_OP_WC_DELETE, 0, 1, 1);
    raw(in, DFC_OP_WC_DELETE, 0, 1, 1, [&](Command& c) {
      c.beats[0].set(64, 5, nseg);
      c.beats[0].set(128, 64, 1);
    });
    raw(in, DFC_OP_WC_SEGSWAP, 0, 1, 1, [&](Command& c) { c.beats[0].set(72, 5, nseg); });
    raw(in, DFC_OP_EX_INSERT, bad_stage, 2, 2);
    raw(in, DFC_OP_EX_INSERT, 0, 2, 2, [](Command& c) {
      c.beats[1].set_bits(128, jump_action(0, 0).bits(), 0, 96);
    });

    // Table state
    auto lpm = [](Command& c) {
      c.beats[0].set(64, 4, 1);
      c.beats[0].set(72, 5, 3);
      c.beats[0].set(80, 8, 8);
      c.beats[0].set(88, 8, 2);
      c.beats[0].set(96, 8, 17);
    };
    raw(in, DFC_OP_LPM_WRITE, 0, 1, 1, lpm);
    raw(in, DFC_OP_LPM_WRITE, 0, 1, 1, lpm);
    raw(in, DFC_OP_LPM_DELETE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(64, 4, 1);
      c.beats[0].set(72, 5, 4);
    });
    auto rng_entry = [](Command& c) {
      c.beats[0].set(64, 1, 1);
      c.beats[0].set(72, 4, 15);
      c.beats[0].set(80, 8, 9);
      c.beats[0].set(96, 16, 100);
      c.beats[0].set(112, 16, 200);
    };
    raw(in, DFC_OP_RNG_WRITE, 0, 1, 1, rng_entry);
    raw(in, DFC_OP_RNG_WRITE, 0, 1, 1, rng_entry);
    raw(in, DFC_OP_RNG_DELETE, 0, 1, 1, [](Command& c) { c.beats[0].set(72, 4, 2); });
    raw(in, DFC_OP_RNG_DELETE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(64, 1, 1);
      c.beats[0].set(72, 4, 15);
    });
    auto burst = [](Command& c) {
      c.beats[0].set(64, 5, 2);
      c.beats[0].set(72, 6, 10);
      c.beats[0].set(80, 7, 2);
      c.beats[1].set(92, 4, 15);
      c.beats[1].set(96 + 92, 4, 15);
      c.beats[3].set(92, 4, 15);
      c.beats[3].set(96 + 92, 4, 15);
    };
    raw(in, DFC_OP_WC_BURST, 0, 5, 5, burst);
    raw(in, DFC_OP_WC_BURST, 0, 5, 5, burst);
    raw(in, DFC_OP_WC_DELETE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(64, 5, 2);
      c.beats[0].set(128, 64, uint64_t(7) << 10);
    });
    raw(in, DFC_OP_WC_DELETE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(64, 5, 2);
      c.beats[0].set(128, 64, uint64_t(3) << 10);
    });
    raw(in, DFC_OP_WC_SEGSWAP, 0, 1, 1, [&](Command& c) {
      c.beats[0].set(64, 5, nseg - 1);
      c.beats[0].set(72, 5, 0);
    });
    auto key = [](Command& c) {
      c.beats[0].set(64, 64, 0x1122334455667788ull);
      c.beats[1].set(120, 8, 0xF0);
    };
    raw(in, DFC_OP_EX_INSERT, 0, 2, 2, key);
    raw(in, DFC_OP_EX_INSERT, 0, 2, 2, key);
    raw(in, DFC_OP_EX_DELETE, 0, 2, 2, key);
    raw(in, DFC_OP_EX_DELETE, 0, 2, 2, key);
    raw(in, DFC_OP_COMMIT, 0, 1, 1);
    raw(in, DFC_OP_LPM_DELETE, 0, 1, 1, [](Command& c) {
      c.beats[0].set(64, 4, 1);
      c.beats[0].set(72, 5, 3);
    });
    raw(in, DFC_OP_LPM_WRITE, 0, 1, 1, lpm);
    raw(in, DFC_OP_COMMIT, 0, 1, 1);
    raw(in, DFC_OP_LPM_WRITE, 0, 1, 1, lpm);
    raw(in, DFC_OP_NOP, 0, 1, 1);
    in.flush_driver();
    std::printf("%s: %zu commands queued\n", in.name, in.ring.queue.size());
  }
  for (int w = 0; w < 2; ++w) wait_commands(bench, *bench.inst[w]);
  bench.run(50);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    std::printf("%s: %llu completions, %llu errors\n", in.name,
                static_cast<unsigned long long>(in.ring.completions),
                static_cast<unsigned long long>(in.ring.errors));
    if (!*in.pins.irq) bench.error(std::string(in.name) + ": irq low with a command error enabled");
    bench.check_stats(w);

    // Clear the status and see the interrupt fall
    bench.write(w, DFC_REG_IRQ_STATUS, 0xFF);
    in.irq_model = 0;
    bench.run(4);
    bench.check_reg(w, DFC_REG_IRQ_STATUS, 0, "IRQ_STATUS");
    if (*in.pins.irq) bench.error(std::string(in.name) + ": irq high after the status was cleared");
  }
}

void test_frame_errors(Bench& bench) {
  setup(bench);
  throttle_ring(bench);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    TrafficMix mix;
    for (int p = 0; p < 2; ++p) {
      for (int i = 0; i < 40; ++i) {
        PacketSpec s = random_packet(bench.rng, mix);
        s.length = 64 + static_cast<int>(bench.rng() % 300);
        Frame f = bench.make_frame(s);
        const int kind = i % 8;
        if (kind == 0) f.error_beat = 0;
        if (kind == 1) f.error_beat = 1;
        if (kind == 2) f.error_beat = 2;
        if (kind == 3) f.packet.bytes.resize(1 + bench.rng() % 63);
        if (kind == 4) f.packet.bytes.resize(1500, 0x5A);
        if (kind == 5) f.beat_gap = 1 + static_cast<int>(bench.rng() % 3);
        in.send(f, p);
      }

      // IPv6 extension headers that push L4 past the window
      PacketSpec v6 = tcp_v4(0, 0, 1234, 80);
      v6.ip = IpSpec();
      v6.ip.version = 6;
      v6.ip.src[0] = 0x20;
      v6.ip.ext = {0, 60};
      v6.ip.ext_units = 4;
      v6.length = 200;
      in.send(bench.make_frame(v6), p);
      v6.ip.ext_units = 2;
      in.send(bench.make_frame(v6), p);

      // Tunnelled IPv6 whose inner L4 is past the window
      PacketSpec tun = random_packet(bench.rng, mix);
      tun.ip.version = 6;
      tun.ip.ext.clear();
      tun.tunnel.type = DEF_TUN_VXLAN;
      tun.tunnel.inner = INNER_ETH;
      tun.tunnel.udp_port = 0;
      tun.inner_ip.version = 6;
      tun.inner_l4.type = DEF_L4_TCP;
      tun.length = 180;
      in.send(bench.make_frame(tun), p);

      // Malformed IPv4
      PacketSpec bad = tcp_v4(0x0A000001, 0x0A010001, 1, 2);
      bad.ip.ihl_override = 4;
      in.send(bench.make_frame(bad), p);
      bad = tcp_v4(0x0A000001, 0x0A010001, 1, 2);
      bad.ip.wrong_version = true;
      in.send(bench.make_frame(bad), p);
    }
  }
  bench.drain();
  print_traffic(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
}

void test_overflow(Bench& bench) {
  setup(bench);
  Instance& rx = bench.rx();
  rx.check_start_latency = false;
  rx.mac[0].paced = false;
  TrafficMix mix;
  mix.sixty_four_only = true;
  offer(bench, rx, 0, 300, mix);
  offer(bench, rx, 1, 300, mix);
  for (int p = 0; p < 2; ++p) offer(bench, bench.tx(), p, 300, mix);
  bench.drain();
  print_traffic(bench);
  bench.report("overflow rx port 0 headers refused", static_cast<double>(rx.ingress.overflow[0]), "headers");
  if (rx.ingress.overflow[0] == 0) bench.error("overdriving port 0 refused no header");
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
}

void test_reset(Bench& bench, int victim) {
  setup(bench);
  throttle_ring(bench);
  bench.watchdog = bench.cycle + 400000;
  Instance& in = *bench.inst[victim];
  Instance& other = *bench.inst[1 - victim];
  TrafficMix mix;
  mix.max_length = 400;
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) offer(bench, *bench.inst[w], p, 600, mix);
  saturate_updates(bench, in, 9, 4);
  saturate_updates(bench, other, 9, 4);

  // Reset in the middle of a multi-beat frame and of a burst
  bench.wait_until([&] { return in.ring.first_beat_cycle != 0 && in.ring.completions > 0; }, 20000,
                   "a command in progress");
  bench.run(300);
  std::printf("%s reset at cycle %llu with %zu commands queued\n", in.name,
              static_cast<unsigned long long>(bench.cycle), in.ring.queue.size());
  in.ring.queue.clear();
  bench.reset_instance(victim, 12);

  // A tap frame and a command in the first cycle after reset
  for (int p = 0; p < 2; ++p) in.mac[p].clear();
  bench.run(1);
  in.in_reset = true;
  bench.run(4);
  in.in_reset = false;
  in.reset_models();
  in.mac[0].paced = false;
  in.ring.valid_percent = 100;
  in.send(bench.make_frame(random_packet(bench.rng, mix)), 0);
  in.driver->nop();
  in.flush_driver();
  const uint64_t first = bench.cycle;
  bench.step();
  std::printf("%s: first cycle after reset %llu, command beat accepted %s\n", in.name,
              static_cast<unsigned long long>(first), in.ring.waiting.empty() ? "later" : "at once");
  if (in.ring.waiting.empty()) bench.error(std::string(in.name) + ": command not taken in the first cycle after reset");
  in.ring.valid_percent = 75;
  wait_commands(bench, in);
  bench.check_reg(victim, DFC_REG_PORT0_CFG, 0, "PORT0_CFG");
  bench.check_reg(victim, DFC_REG_PORT1_CFG, 0, "PORT1_CFG");
  bench.check_reg(victim, DFC_REG_COMMITS, 0, "COMMITS");

  // The instance comes back with its policy while the other kept running
  configure_ports(bench, victim);
  load_policy(bench, in);
  wait_commands(bench, in);
  bench.run(100);
  in.mac[0].paced = true;
  for (int p = 0; p < 2; ++p) offer(bench, in, p, 200, mix);
  bench.drain(300000);
  print_traffic(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
}

// Keys of one group that share both buckets. Only the source address changes, and it sits in
// key bytes 1 to 4, so the hash of bytes 39 down to 5 is computed once.
std::vector<std::vector<uint8_t>> colliding_tuples(Instance& in, int group, int count) {
  std::vector<std::vector<uint8_t>> found;
  const uint32_t mask = static_cast<uint32_t>(in.ex_buckets - 1);
  const Bits first = in.driver->flow_key(0, group, tuple_bytes(0x0A000000, 0x0A010203, 6, 80, 8080, DEF_L4_TCP));
  uint8_t head[35];
  for (int j = 0; j < 35; ++j) head[j] = first.byte(39 - j);
  const uint32_t state0 = crc32_ieee_update(0xFFFFFFFFu, head, 35);
  const uint32_t state1 = crc32_castagnoli_update(0xFFFFFFFFu, head, 35);
  int want0 = -1;
  int want1 = -1;
  for (uint32_t src = 0x0A000000; found.size() < static_cast<size_t>(count); ++src) {
    const std::vector<uint8_t> t = tuple_bytes(src, 0x0A010203, 6, 80, 8080, DEF_L4_TCP);
    const uint8_t tail[5] = {t[4], t[3], t[2], t[1], first.byte(0)};
    const int b0 = static_cast<int>((crc32_ieee_update(state0, tail, 5) ^ 0xFFFFFFFFu) & mask);
    const int b1 = static_cast<int>((crc32_castagnoli_update(state1, tail, 5) ^ 0xFFFFFFFFu) & mask);
    if (want0 < 0) {
      want0 = b0;
      want1 = b1;
    }
    if (b0 == want0 && b1 == want1) {
      // Confirm with the model's own hash
      const Bits key = in.driver->flow_key(0, group, t);
      if (in.core.bucket(0, key) != b0 || in.core.bucket(1, key) != b1) {
        in.bench.error("fast key search disagrees with the model hash");
        break;
      }
      found.push_back(t);
    }
  }
  return found;
}

void test_exact_stash(Bench& bench) {
  setup(bench);
  throttle_ring(bench);
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    Driver& d = *in.driver;

    // Two ways sets and the stash filled, then one refusal
    const int stored = w == kTransmit ? 24 : 20;
    const std::vector<std::vector<uint8_t>> tuples = colliding_tuples(in, 0, stored + 2);
    std::printf("%s: %zu keys share both buckets\n", in.name, tuples.size());
    for (int i = 0; i <= stored; ++i) d.add_flow(0, 0, tuples[i], queue_action(100 + i));
    d.commit(0);
    in.flush_driver();
    wait_commands(bench, in);
    bench.check_reg(w, DFC_REG_STASH_USED, static_cast<uint32_t>(in.core.stash_used()),
                    "STASH_USED");

    // Traffic on every stored flow, the stash ones included
    auto send_flows = [&]() {
      for (size_t i = 0; i < tuples.size(); ++i) {
        const std::vector<uint8_t>& t = tuples[i];
        const uint32_t src = static_cast<uint32_t>(t[1]) << 24 | t[2] << 16 | t[3] << 8 | t[4];
        in.send(bench.make_frame(tcp_v4(src, 0x0A010203, 80, 8080)), static_cast<int>(i % 2));
      }
    };
    send_flows();
    bench.drain();

    // Delete one, retry the refused one before and after a commit
    d.delete_flow(0, 0, tuples[0]);
    d.add_flow(0, 0, tuples[stored], queue_action(200));
    d.commit(0);
    d.add_flow(0, 0, tuples[stored], queue_action(200));
    d.add_flow(0, 0, tuples[1], queue_action(1));
    d.commit(0);
    in.flush_driver();
    wait_commands(bench, in);
    send_flows();
    bench.drain();
  }
  print_traffic(bench);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
}

void test_jumps(Bench& bench) {
  setup(bench);
  throttle_ring(bench);
  Instance& rx = bench.rx();
  std::printf("directed frames through each jump path\n");
  std::vector<PacketSpec> specs;
  specs.push_back(tcp_v4(0x0A000105, 0x0A010000, 1000, 80));   // queue 7 in stage 0
  specs.push_back(tcp_v4(0x0A000305, 0x0A010000, 1000, 53));   // drop with a jump
  PacketSpec v6 = tcp_v4(0, 0, 1000, 9999);
  v6.ip = IpSpec();
  v6.ip.version = 6;
  v6.ip.src[0] = 0x20;
  v6.ip.src[1] = 0x01;
  v6.ip.src[2] = 0x0d;
  v6.ip.src[3] = 0xb8;
  v6.l4.type = DEF_L4_UDP;
  specs.push_back(v6);                                          // stage 0 to stage 1
  v6.l4.sport = 7;
  specs.push_back(v6);                                          // stage 1 default mark
  PacketSpec vx = tcp_v4(0x0A000001, 0x0A010001, 5, 6);
  vx.l4.type = DEF_L4_UDP;
  vx.tunnel.type = DEF_TUN_VXLAN;
  vx.tunnel.id = 100;
  vx.inner_ip.version = 6;
  vx.inner_l4.type = DEF_L4_UDP;
  vx.inner_l4.dport = 1000;
  specs.push_back(vx);                                          // stage 0 to 2, RSS
  vx.inner_ip.version = 4;
  specs.push_back(vx);                                          // stage 2 default to stage 3
  vx.tunnel.id = 101;
  specs.push_back(vx);                                          // skip to stage 3
  specs.push_back(tcp_v4(0x0B000001, 0x0A010000, 3, 4));       // default to stage 3
  for (int round = 0; round < 4; ++round)
    for (const PacketSpec& s : specs)
      for (int p = 0; p < 2; ++p) rx.send(bench.make_frame(s), p);
  TrafficMix mix;
  mix.tunnel_percent = 50;
  for (int p = 0; p < 2; ++p) offer(bench, rx, p, 400, mix);
  bench.drain();
  print_traffic(bench);
  bench.check_stats(kReceive);
}

}  // namespace

bool run_test(Bench& bench, const std::string& name) {
  if (name == "smoke") test_smoke(bench);
  else if (name == "line_rate") test_line_rate(bench);
  else if (name == "burst_rate") test_burst_rate(bench);
  else if (name == "commit_edge") test_commit_edge(bench);
  else if (name == "cmd_errors") test_cmd_errors(bench);
  else if (name == "frame_errors") test_frame_errors(bench);
  else if (name == "overflow") test_overflow(bench);
  else if (name == "reset_rx") test_reset(bench, kReceive);
  else if (name == "reset_tx") test_reset(bench, kTransmit);
  else if (name == "exact_stash") test_exact_stash(bench);
  else if (name == "jumps") test_jumps(bench);
  else return false;
  return true;
}
