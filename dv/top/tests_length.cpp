// Top-level tests of true frame length

#include <algorithm>
#include <cstdio>
#include <map>

#include "dfc_defs.h"
#include "dfc_regs.h"
#include "tests_post.h"

namespace {

// Frames longer than the window

const int kLongFrame = 1514;
const int kShortIpLength = 46;
const int kL2Header = 14;
const int kLongFrames = 12;
const int kLongSpacing = 300;

struct LengthStream {
  const char* name;
  uint16_t dport;  // 0 for the non-IP frames, which take the group default
  int counter;
  int meter;
  int estimate;    // length the block can know in the window
};

const LengthStream kLengthStreams[3] = {
    {"IPv4 total length 46", 11, 20, 40, kShortIpLength + kL2Header},
    {"IPv4 total length 1500", 12, 21, 41, kLongFrame},
    {"non-IP", 0, 22, 42, DEF_WIN_BYTES},
};

// Rates this low refill under 10 bytes in the whole run. The colors then come from the bursts.
MeterConfig length_meter() { return meter(0.0005, 0.001, 3050, 6100, false, false); }

PacketSpec long_frame(const LengthStream& stream) {
  if (stream.dport == 0) {
    PacketSpec s;
    s.length = kLongFrame;
    return s;
  }
  PacketSpec s = udp_v4(0x0A000001, 0x0A010001, 7000, stream.dport, kLongFrame);
  if (stream.estimate != kLongFrame) s.ip.length_field = kShortIpLength;
  return s;
}

void load_length_rules(Bench& bench, Instance& in) {
  Driver& d = *in.driver;
  d.define_group(0, 0, {F_DPORT}, {}, false);
  for (int i = 0; i < 3; ++i) {
    const LengthStream& stream = kLengthStreams[i];
    Action a = counted(0, stream.counter, stream.meter);
    a.fate = DFC_FATE_QUEUE;
    a.queue = 30 + i;
    if (stream.dport)
      d.add_rule(0, 0, i + 1, {pred_value(F_DPORT, stream.dport, 0xFFFF)}, a);
    else
      d.set_default(0, 0, a);
  }
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();
  for (const LengthStream& stream : kLengthStreams)
    issue(bench, in, mtr_config_command(stream.meter, length_meter()));
}

struct MeterSample {
  uint64_t ts;
  int color;
};

std::string color_letters(const std::vector<int>& colors) {
  std::string out;
  for (int c : colors) out += "-GYR"[c & 3];
  return out;
}

// Colors of a meter started full and charged the given length for every sample
std::vector<int> reference_colors(const std::vector<MeterSample>& samples, int length) {
  const MeterConfig cfg = length_meter();
  MeterState st;
  st.tc = static_cast<uint64_t>(cfg.cbs) << kTokenFraction;
  st.tp = static_cast<uint64_t>(cfg.pbs) << kTokenFraction;
  st.time = samples.empty() ? 0 : samples.front().ts;
  std::vector<int> colors;
  for (const MeterSample& m : samples)
    colors.push_back(meter_packet(cfg, st, m.ts, length, DEF_COLOR_GREEN));
  return colors;
}

void check_length_stream(Bench& bench, Instance& in, const LengthStream& stream,
                         const std::vector<MeterSample>& samples, uint64_t sent_bytes) {
  // Check the byte count
  read_counter(bench, in, {0, stream.counter}, false);
  wait_ring(bench, in);
  const uint64_t packets = in.post.last_read_packets;
  const uint64_t bytes = in.post.last_read_bytes;
  std::printf("  %s %s: counter 0/%d counted %llu packets %llu bytes, expected %d packets %llu "
              "bytes\n",
              in.name, stream.name, stream.counter, static_cast<unsigned long long>(packets),
              static_cast<unsigned long long>(bytes), kLongFrames,
              static_cast<unsigned long long>(sent_bytes));
  if (packets != static_cast<uint64_t>(kLongFrames) || bytes != sent_bytes)
    bench.error(std::string(in.name) + ": " + stream.name + " frames counted " +
                std::to_string(bytes) + " bytes, expected " + std::to_string(sent_bytes));

  // Compare colors with true-length and estimate charging
  std::vector<int> got;
  for (const MeterSample& m : samples) got.push_back(m.color);
  const std::vector<int> expected = reference_colors(samples, kLongFrame);
  const std::vector<int> estimated = reference_colors(samples, stream.estimate);
  std::printf("  %s %s: meter %d colors %s, expected %s, charged %d bytes would give %s\n",
              in.name, stream.name, stream.meter, color_letters(got).c_str(),
              color_letters(expected).c_str(), stream.estimate,
              color_letters(estimated).c_str());
  if (samples.size() != static_cast<size_t>(kLongFrames))
    bench.error(std::string(in.name) + ": " + stream.name + " gave " +
                std::to_string(samples.size()) + " results");
  if (got != expected)
    bench.error(std::string(in.name) + ": " + stream.name +
                " colors differ from true-length charging");

  // The meter must tell the two lengths apart, or the color check proves nothing
  const std::string letters = color_letters(expected);
  if (letters.find('Y') == std::string::npos || letters.find('R') == std::string::npos)
    bench.error(std::string("true-length charging of ") + stream.name +
                " does not reach yellow and red");
  if (stream.estimate != kLongFrame &&
      color_letters(estimated) != std::string(static_cast<size_t>(kLongFrames), 'G'))
    bench.error(std::string("estimate charging of ") + stream.name + " does not stay green");
}

void test_length_true(Bench& bench) {
  bench.power_up();
  std::map<int, std::vector<MeterSample>> samples[2];
  for (int w = 0; w < 2; ++w) {
    std::map<int, std::vector<MeterSample>>* log = &samples[w];
    bench.inst[w]->on_result = [log](const Expected& e, const Result& got) {
      const int dport = static_cast<int>(hv_get(e.hv, DEF_HV_OUTER + DEF_L_DPORT, 2));
      (*log)[dport].push_back({e.header.ts, got.color});
    };
  }

  // Load rules and meters
  std::printf("rules, counters and meters for three streams of long frames\n");
  for (int w = 0; w < 2; ++w) load_length_rules(bench, *bench.inst[w]);
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  bench.run(200);

  // Give each meter a frame every 300 cycles. The difference of one frame is then charged
  // before the next one is colored.
  std::printf("%d frames of %d bytes per stream and instance, %d cycles apart\n", kLongFrames,
              kLongFrame, kLongSpacing);
  uint64_t sent_bytes[2][3] = {};
  for (int i = 0; i < kLongFrames; ++i)
    for (int s = 0; s < 3; ++s) {
      for (int w = 0; w < 2; ++w) {
        const Frame f = bench.make_frame(long_frame(kLengthStreams[s]));
        sent_bytes[w][s] += f.packet.bytes.size();
        bench.inst[w]->send(f, s == 1 ? 1 : 0);
      }
      bench.run(kLongSpacing / 3);

      // Read the buckets once the frame is charged, before the stream's next frame
      for (int w = 0; w < 2; ++w) read_meter(bench, *bench.inst[w], kLengthStreams[s].meter, false);
    }
  bench.drain();

  // Read counters and compare colors
  std::printf("counter reads and colors\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    for (int s = 0; s < 3; ++s)
      check_length_stream(bench, in, kLengthStreams[s], samples[w][kLengthStreams[s].dport],
                          sent_bytes[w][s]);
  }
  bench.drain();
  check_reads_settled(bench);
  std::vector<int> meters[2];
  for (int w = 0; w < 2; ++w)
    for (const LengthStream& stream : kLengthStreams) meters[w].push_back(stream.meter);
  read_back_meters(bench, meters);

  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.on_result = nullptr;
    std::printf("%s: %llu long frames known at lookup, %llu held to tlast, %llu meter differences "
                "charged at tlast, %llu larger than the tokens left\n",
                in.name, static_cast<unsigned long long>(in.post.known_at_lookup),
                static_cast<unsigned long long>(in.post.held_updates),
                static_cast<unsigned long long>(in.post.corrections),
                static_cast<unsigned long long>(in.post.clipped_corrections));
    if (in.post.known_at_lookup + in.post.held_updates != 3 * kLongFrames)
      bench.error(std::string(in.name) +
                  ": the model did not follow every long frame to its tlast");
    if (in.post.clipped_corrections)
      bench.error(std::string(in.name) +
                  ": a difference exceeded the tokens left, which the colors must not depend on");
    bench.check_stats(w);
  }
  print_post(bench);
}

// Streams of long frames, each on its own counter and meter

const int kStreamBase = 200;
const int kSharedCounter = 700;
const uint16_t kStreamPort = 100;
const uint16_t kUnmatchedPort = 9;
const int kShortV6Payload = 20;
const int kOverstate = 500;
const int kProbeLength = 128;

enum LengthKind { kTrueIp, kShortIp, kLongIp, kNonIp, kShortIpv6, kKinds };

const char* const kKindNames[kKinds] = {"IPv4 true length", "IPv4 understated",
                                         "IPv4 overstated", "non-IP", "IPv6 understated"};

uint16_t stream_port(int stream) {
  return stream ? static_cast<uint16_t>(kStreamPort + stream) : kUnmatchedPort;
}

// Stream 0 takes the group default. The receive instance also counts every header in bank 1.
std::vector<CounterId> load_streams(Bench& bench, Instance& in, int streams,
                                    const MeterConfig& cfg) {
  Driver& d = *in.driver;
  const int bank = in.which == kReceive ? 0 : 3;
  std::vector<CounterId> used;
  d.define_group(0, 0, {F_DPORT}, {}, false);
  if (in.which == kReceive) d.define_group(1, 0, {F_DPORT}, {}, false);
  for (int i = 0; i < streams; ++i) {
    Action a = counted(bank, kStreamBase + i, kStreamBase + i);
    a.fate = DFC_FATE_QUEUE;
    a.queue = 40 + i;
    if (in.which == kReceive) {
      a.jump_v = true;
      a.jump_stage = 1;
      a.jump_group = 0;
    }
    if (i == 0)
      d.set_default(0, 0, a);
    else
      d.add_rule(0, 0, i, {pred_value(F_DPORT, stream_port(i), 0xFFFF)}, a);
    used.push_back({bank, kStreamBase + i});
  }
  if (in.which == kReceive) {
    d.set_default(1, 0, counted(1, kSharedCounter, -1));
    used.push_back({1, kSharedCounter});
  }
  d.flush();
  d.commit(bench.time_ns());
  in.flush_driver();
  for (int i = 0; i < streams; ++i) issue(bench, in, mtr_config_command(kStreamBase + i, cfg));
  return used;
}

PacketSpec length_frame(int stream, int length, LengthKind kind) {
  PacketSpec s;
  if (kind != kNonIp)
    s = udp_v4(0x0A000001, 0x0A010001, static_cast<uint16_t>(7000 + length % 1000),
               stream_port(stream), length);
  s.length = length;
  if (kind == kShortIp) s.ip.length_field = kShortIpLength;
  if (kind == kLongIp) s.ip.length_field = std::min(length - kL2Header + kOverstate, 65535);
  if (kind == kShortIpv6) {
    s.ip.version = 6;
    s.ip.src[0] = 0x20;
    s.ip.dst[0] = 0x20;
    s.ip.length_field = kShortV6Payload;
  }
  return s;
}

// Bytes and packets each stream counter must hold, summed here from the frames sent
struct StreamTally {
  uint64_t packets = 0;
  uint64_t bytes = 0;
};

void tally(std::map<int, StreamTally>* tallies, int stream, const Frame& f) {
  StreamTally& t = (*tallies)[stream];
  ++t.packets;
  t.bytes += static_cast<uint64_t>(std::min<size_t>(f.packet.bytes.size(), kLengthLimit));
}

int counter_key(const CounterId& c) { return c.bank * kCounters + c.index; }

// Read every counter without clear, compare the stream counters with the tallies less what
// earlier reads cleared, then clear and read zero
void read_back_counters(Bench& bench, const std::vector<CounterId>* used,
                        const std::map<int, StreamTally>* tallies,
                        const std::map<int, StreamTally>* cleared = nullptr) {
  std::printf("counters read back\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    StreamTally shared;
    for (const auto& t : tallies[w]) {
      shared.packets += t.second.packets;
      shared.bytes += t.second.bytes;
    }
    for (const CounterId& c : used[w]) {
      read_counter(bench, in, c, false);
      wait_ring(bench, in);
      const bool is_shared = c.index == kSharedCounter;
      auto it = tallies[w].find(c.index - kStreamBase);
      StreamTally want = is_shared ? shared : it == tallies[w].end() ? StreamTally() : it->second;
      if (cleared && cleared[w].count(counter_key(c))) {
        want.packets -= cleared[w].at(counter_key(c)).packets;
        want.bytes -= cleared[w].at(counter_key(c)).bytes;
      }
      std::printf("  %s counter %d/%d: %llu packets %llu bytes, sent %llu packets %llu bytes\n",
                  in.name, c.bank, c.index,
                  static_cast<unsigned long long>(in.post.last_read_packets),
                  static_cast<unsigned long long>(in.post.last_read_bytes),
                  static_cast<unsigned long long>(want.packets),
                  static_cast<unsigned long long>(want.bytes));
      if (in.post.last_read_packets != want.packets || in.post.last_read_bytes != want.bytes)
        bench.error(std::string(in.name) + ": counter " + std::to_string(c.bank) + "/" +
                    std::to_string(c.index) + " differs from the frames sent");
    }
    for (const CounterId& c : used[w]) read_counter(bench, in, c, true);
    for (const CounterId& c : used[w]) read_counter(bench, in, c, false);
  }
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the counter reads");
  bench.drain();
  check_reads_settled(bench);
}

// Read the meters back through the colors of frames that end in the window, which the bench
// checks against the model
void probe_meters(Bench& bench, const std::vector<int>& streams, int per_port,
                  std::map<int, StreamTally>* tallies) {
  std::printf("meters read back by %d frames of %d bytes per port and stream\n", per_port,
              kProbeLength);
  for (int i = 0; i < per_port; ++i)
    for (int stream : streams)
      for (int w = 0; w < 2; ++w)
        for (int p = 0; p < 2; ++p) {
          const Frame f = bench.make_frame(length_frame(stream, kProbeLength, kTrueIp));
          tally(&tallies[w], stream, f);
          bench.inst[w]->send(f, p);
        }
  bench.wait_until([&] { return macs_idle(bench); }, 200000, "the probe frames");
  bench.drain();
}

void print_length_figures(Bench& bench) {
  for (int w = 0; w < 2; ++w) {
    const PostModel& post = bench.inst[w]->post;
    std::printf("%s: %llu long frames known at lookup, %llu held to tlast, %llu meter differences "
                "(%llu clipped), at most %zu meter states in doubt, %llu headers colored and %llu "
                "counter reads with a held update in doubt\n",
                bench.inst[w]->name, static_cast<unsigned long long>(post.known_at_lookup),
                static_cast<unsigned long long>(post.held_updates),
                static_cast<unsigned long long>(post.corrections),
                static_cast<unsigned long long>(post.clipped_corrections), post.most_branches,
                static_cast<unsigned long long>(post.colored_in_doubt),
                static_cast<unsigned long long>(post.reads_in_doubt));
  }
  print_post(bench);
}

// Fail when the traffic missed a case the test is there to reach
void require(Bench& bench, const Instance& in, bool reached, const char* what) {
  if (!reached) bench.error(std::string(in.name) + ": the test did not reach " + what);
}

void send_tallied(Bench& bench, Instance& in, int port, int stream, const Frame& f,
                  std::map<int, StreamTally>* tallies) {
  tally(&tallies[in.which], stream, f);
  in.send(f, port);
}

// Meters of the first streams, which load_streams configures
std::vector<int> stream_meters(int streams) {
  std::vector<int> meters;
  for (int i = 0; i < streams; ++i) meters.push_back(kStreamBase + i);
  return meters;
}

// Read the buckets of a stream's meter on both instances once its charges are made
void read_charged_meter(Bench& bench, int stream) {
  for (int w = 0; w < 2; ++w) read_meter(bench, *bench.inst[w], kStreamBase + stream, false);
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the meter reads");
}

// Frames at the window's edge, long and saturated frames, and errors after the window

const int kEdgeStream = 1;
const int kLongStream = 2;
const int kSaturatedStream = 3;
const int kErrorStream = 4;
const int kBothPortsStream = 5;
const int kLeadStream = 6;
const int kLimitStreams = 7;
const int kSaturating = 16500;
const int kJumbo = 9000;

// Low rates, so the colors come from the bursts, and bursts a few long frames deep
MeterConfig limits_meter() { return meter(0.001, 0.002, 15000, 30000, false, false); }

// The lead sweep gives each frame a fresh meter whose committed burst lies between the
// estimate and the true length, so its color tells which length the meter used
MeterConfig lead_meter() { return meter(0.001, 0.002, 1000, 30000, false, false); }

// Send one frame to each instance and let it finish alone, on the ports in turn
void alone(Bench& bench, int stream, int length, int kind, std::map<int, StreamTally>* tallies,
           bool error_on_last = false) {
  static int turn = 0;
  const int port = turn++ % 2;
  for (int w = 0; w < 2; ++w) {
    Frame f = bench.make_frame(length_frame(stream, length, static_cast<LengthKind>(kind)));
    const int beats = (length + 63) / 64;
    if (error_on_last) f.error_beat = beats - 1;
    send_tallied(bench, *bench.inst[w], port, stream, f, tallies);
  }
  bench.drain();
  read_charged_meter(bench, stream);
}

void test_length_limits(Bench& bench) {
  bench.power_up();
  std::vector<CounterId> used[2];
  std::map<int, StreamTally> tallies[2];
  for (int w = 0; w < 2; ++w)
    used[w] = load_streams(bench, *bench.inst[w], kLimitStreams, limits_meter());
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  bench.run(200);

  std::printf("frames of 128 and 129 bytes, true, understated, overstated and non-IP\n");
  for (int length : {128, 129})
    for (int kind = 0; kind < kKinds; ++kind)
      alone(bench, kind == kNonIp ? 0 : kEdgeStream, length, kind, tallies);

  std::printf("non-IP frames of 200, 1,514 and 9,000 bytes\n");
  for (int length : {200, 1514, kJumbo}) alone(bench, 0, length, kNonIp, tallies);

  std::printf("9,000-byte frames of every kind\n");
  for (int kind = 0; kind < kKinds; ++kind) {
    std::printf("  %s\n", kKindNames[kind]);
    alone(bench, kind == kNonIp ? 0 : kLongStream, kJumbo, kind, tallies);
  }

  std::printf("frames of %d bytes, saturated at %d\n", kSaturating, kLengthLimit);
  for (int kind : {kTrueIp, kShortIp, kNonIp})
    alone(bench, kind == kNonIp ? 0 : kSaturatedStream, kSaturating, kind, tallies);

  // Configure the meter between a held packet's color and its charge, which the new buckets take
  std::printf("a meter configured while its charge is held\n");
  uint64_t results[2];
  for (int w = 0; w < 2; ++w) {
    results[w] = bench.inst[w]->results;
    send_tallied(bench, *bench.inst[w], 0, kSaturatedStream,
                 bench.make_frame(length_frame(kSaturatedStream, kJumbo, kShortIp)), tallies);
  }
  bench.wait_until(
      [&] { return bench.rx().results > results[0] && bench.tx().results > results[1]; }, 1000,
      "the held headers' results");
  for (int w = 0; w < 2; ++w)
    issue(bench, *bench.inst[w],
          mtr_config_command(kStreamBase + kSaturatedStream, limits_meter()));
  bench.drain();
  read_charged_meter(bench, kSaturatedStream);

  // The error flag on the tlast beat, and on a beat after the window
  std::printf("frames with the error flag after the window\n");
  alone(bench, kErrorStream, 1514, kShortIp, tallies, true);
  alone(bench, kErrorStream, kJumbo, kShortIp, tallies, true);
  for (int w = 0; w < 2; ++w) {
    Frame f = bench.make_frame(length_frame(kErrorStream, kJumbo, kShortIp));
    f.error_beat = 2 + static_cast<int>(bench.rng() % 130);
    send_tallied(bench, *bench.inst[w], 1, kErrorStream, f, tallies);
  }
  bench.drain();
  read_charged_meter(bench, kErrorStream);

  // Both ports start a long frame in the same cycle, on one counter and one meter
  std::printf("long frames on both ports at once\n");
  for (int length : {kJumbo, 2000, kJumbo}) {
    for (int w = 0; w < 2; ++w)
      for (int p = 0; p < 2; ++p)
        send_tallied(
            bench, *bench.inst[w], p, kBothPortsStream,
            bench.make_frame(length_frame(kBothPortsStream, length, p ? kShortIpv6 : kShortIp)),
            tallies);
    bench.drain();
    read_charged_meter(bench, kBothPortsStream);
  }

  // Sweep the tlast across the lead D before the result
  std::printf("tlast swept across %d cycles before the result\n", kTrueLengthLead);
  std::map<int, int> lead_colors[2];
  for (int w = 0; w < 2; ++w) {
    std::map<int, int>* log = &lead_colors[w];
    bench.inst[w]->on_result = [log](const Expected& e, const Result& got) {
      if (hv_get(e.hv, DEF_HV_OUTER + DEF_L_DPORT, 2) == stream_port(kLeadStream))
        ++(*log)[got.color];
    };
  }
  for (int k = 0; k < 24; ++k) {
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      issue(bench, in, mtr_config_command(kStreamBase + kLeadStream, lead_meter()));
    }
    for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
    bench.run(DEF_SLOT_FRAME);
    for (int w = 0; w < 2; ++w) {
      Instance& in = *bench.inst[w];
      const int beats = in.latency - 12 + k / 2;
      send_tallied(bench, in, k % 2, kLeadStream,
                   bench.make_frame(length_frame(kLeadStream, 64 * beats - 10, kShortIp)), tallies);
    }
    bench.drain();
    read_charged_meter(bench, kLeadStream);
  }
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.on_result = nullptr;
    std::printf("  %s: %d green with the estimate, %d yellow with the true length\n", in.name,
                lead_colors[w][DEF_COLOR_GREEN], lead_colors[w][DEF_COLOR_YELLOW]);
    require(bench, in, lead_colors[w][DEF_COLOR_GREEN] > 0 && lead_colors[w][DEF_COLOR_YELLOW] > 0,
            "both sides of the lead");
  }

  std::vector<int> streams;
  for (int i = 0; i < kLimitStreams; ++i) streams.push_back(i);
  probe_meters(bench, streams, 130, tallies);
  read_back_counters(bench, used, tallies);
  const std::vector<int> meters[2] = {stream_meters(kLimitStreams), stream_meters(kLimitStreams)};
  read_back_meters(bench, meters);

  for (int w = 0; w < 2; ++w) {
    const Instance& in = *bench.inst[w];
    require(bench, in, in.post.known_at_lookup > 0, "a long frame known at lookup");
    require(bench, in, in.post.held_updates > 0, "an update held to tlast");
    require(bench, in, in.post.clipped_corrections > 0, "a difference larger than the tokens");
    require(bench, in, in.post.colors[DEF_COLOR_GREEN] && in.post.colors[DEF_COLOR_YELLOW] &&
                           in.post.colors[DEF_COLOR_RED], "every color");
    bench.check_stats(w);
  }
  print_length_figures(bench);
}

// Long frames back to back at line rate

// Traffic of both ports at line rate is about 25 bytes per ns, so both buckets drain in a
// round and refill in the pause after it
MeterConfig line_rate_meter() { return meter(6.0, 12.0, 30000, 60000, false, true); }

Frame random_long_frame(Bench& bench) {
  const int pick = static_cast<int>(bench.rng() % 10);
  int length;
  if (pick < 5)
    length = 129 + static_cast<int>(bench.rng() % 1900);
  else if (pick < 8)
    length = 2000 + static_cast<int>(bench.rng() % 3000);
  else
    length = 5000 + static_cast<int>(bench.rng() % 4001);
  const LengthKind kind = static_cast<LengthKind>(bench.rng() % kKinds);
  return bench.make_frame(length_frame(0, length, kind));
}

void test_length_line_rate(Bench& bench) {
  bench.power_up();
  std::vector<CounterId> used[2];
  std::map<int, StreamTally> tallies[2];
  for (int w = 0; w < 2; ++w) used[w] = load_streams(bench, *bench.inst[w], 1, line_rate_meter());
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  bench.run(200);

  const int rounds = 3;
  const int frames = 30;
  std::map<int, StreamTally> cleared[2];
  for (int round = 0; round < rounds; ++round) {
    std::printf("round %d: %d long frames per port at line rate, with counter reads and clears\n",
                round, frames);
    for (int w = 0; w < 2; ++w)
      for (int p = 0; p < 2; ++p)
        for (int i = 0; i < frames; ++i)
          send_tallied(bench, *bench.inst[w], p, 0, random_long_frame(bench), tallies);
    for (int read = 0; !macs_idle(bench); ++read) {
      const bool clear = read % 3 == 2;
      for (int w = 0; w < 2; ++w) {
        Instance& in = *bench.inst[w];
        const CounterId c = used[w][read % used[w].size()];
        read_counter(bench, in, c, clear);
        read_meter(bench, in, kStreamBase, read % 2);
        wait_ring(bench, in);
        if (clear) {
          cleared[w][counter_key(c)].packets += in.post.last_read_packets;
          cleared[w][counter_key(c)].bytes += in.post.last_read_bytes;
        }
      }
      bench.run(300 + bench.rng() % 200);
    }
    bench.drain();
    bench.run(1200);
  }

  // Meet the held updates with a counter read in every update slot, and the held charges with
  // the 64-byte frames of the other port on the same meter
  std::printf("long frames on port 0 and 64-byte frames on port 1, with a read in every update "
              "slot\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    for (int i = 0; i < frames; ++i)
      send_tallied(bench, in, 0, 0, random_long_frame(bench), tallies);
    for (int i = 0; i < 40 * frames; ++i)
      send_tallied(bench, in, 1, 0, bench.make_frame(length_frame(0, 64, kTrueIp)), tallies);
    for (int i = 0; i < 6 * frames; ++i) {
      read_counter(bench, in, used[w][i % used[w].size()], false);
      if (i % 3 == 0) read_meter(bench, in, kStreamBase, false);
    }
  }
  bench.wait_until([&] { return macs_idle(bench) && rings_idle(bench); }, 100000,
                   "the mixed frames and reads");
  bench.drain();

  probe_meters(bench, {0}, 250, tallies);
  read_back_counters(bench, used, tallies, cleared);
  const std::vector<int> meters[2] = {stream_meters(1), stream_meters(1)};
  read_back_meters(bench, meters);
  for (int w = 0; w < 2; ++w) {
    const Instance& in = *bench.inst[w];
    require(bench, in, in.post.known_at_lookup > 0, "a long frame known at lookup");
    require(bench, in, in.post.held_updates > 0, "an update held to tlast");
    require(bench, in, in.post.corrections > 0, "a meter difference");
    require(bench, in, in.post.colors[DEF_COLOR_GREEN] && in.post.colors[DEF_COLOR_YELLOW] &&
                           in.post.colors[DEF_COLOR_RED], "every color");
    require(bench, in, in.post.meter_drops > 0, "a red drop");
    require(bench, in, in.post.colored_in_doubt > 0, "a header colored with a charge in doubt");
    require(bench, in, in.post.reads_in_doubt > 0, "a counter read with a held update in doubt");
    bench.check_stats(w);
  }
  print_length_figures(bench);
}

// Reset while updates are held

void test_length_reset(Bench& bench) {
  bench.power_up();
  std::vector<CounterId> used[2];
  std::map<int, StreamTally> tallies[2];
  for (int w = 0; w < 2; ++w) used[w] = load_streams(bench, *bench.inst[w], 2, limits_meter());
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  bench.run(200);

  for (int victim = 0; victim < 2; ++victim) {
    Instance& in = *bench.inst[victim];
    Instance& other = *bench.inst[1 - victim];

    // Port 1's tlast falls in the reset and port 0's after it, both with their updates held
    std::printf("%s reset while two updates are held\n", in.name);
    const uint64_t start = bench.cycle;
    const uint64_t held_before = in.post.held_updates;
    for (int w = 0; w < 2; ++w)
      send_tallied(bench, *bench.inst[w], 1, 1, bench.make_frame(length_frame(1, kJumbo, kShortIp)),
                   tallies);
    bench.run(60);
    for (int w = 0; w < 2; ++w)
      send_tallied(bench, *bench.inst[w], 0, 1, bench.make_frame(length_frame(1, kJumbo, kShortIp)),
                   tallies);
    bench.run(start + 130 - bench.cycle);
    const uint64_t held = in.post.held_updates - held_before;
    bench.reset_instance(victim, 20);
    tallies[victim].clear();

    // A long frame in the first cycle after reset on the idle port
    in.mac[1].paced = false;
    in.send(bench.make_frame(length_frame(1, 1514, kShortIp)), 1);
    in.send(bench.make_frame(length_frame(1, kJumbo, kShortIp)), 1);
    bench.step();
    if (in.ingress.started[1] != 1)
      bench.error(std::string(in.name) + ": the frame after reset did not start at once");
    in.mac[1].paced = true;
    bench.drain();
    std::printf("  %s held %llu updates before the reset\n", in.name,
                static_cast<unsigned long long>(held));
    if (held < 2)
      bench.error(std::string(in.name) + ": two updates were not held when the reset came");

    // Counters read 0, and the other instance kept its own held updates
    for (const CounterId& c : used[victim]) {
      read_counter(bench, in, c, false);
      wait_ring(bench, in);
      if (in.post.last_read_packets || in.post.last_read_bytes)
        bench.error(std::string(in.name) + ": counter " + std::to_string(c.bank) + "/" +
                    std::to_string(c.index) + " not 0 after reset");
    }
    for (const CounterId& c : used[1 - victim]) read_counter(bench, other, c, false);
    wait_ring(bench, other);
    bench.drain();
    std::vector<int> meters[2];
    meters[victim] = stream_meters(2);
    read_back_meters(bench, meters);

    // Reload and run long frames again
    used[victim] = load_streams(bench, in, 2, limits_meter());
    wait_ring(bench, in);
    bench.run(200);
    for (int w = 0; w < 2; ++w)
      for (int p = 0; p < 2; ++p)
        for (int length : {kJumbo, 1514, 3000})
          send_tallied(bench, *bench.inst[w], p, p,
                       bench.make_frame(length_frame(p, length, p ? kShortIpv6 : kShortIp)),
                       tallies);
    bench.wait_until([&] { return macs_idle(bench); }, 100000, "the frames after reset");
    bench.drain();
  }

  probe_meters(bench, {0, 1}, 130, tallies);
  read_back_counters(bench, used, tallies);
  const std::vector<int> meters[2] = {stream_meters(2), stream_meters(2)};
  read_back_meters(bench, meters);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
  print_length_figures(bench);
}

// Three-beat frames back to back behind a full header queue

void test_length_overdrive(Bench& bench) {
  bench.power_up();
  std::vector<CounterId> used[2];
  for (int w = 0; w < 2; ++w) used[w] = load_streams(bench, *bench.inst[w], 1, line_rate_meter());
  for (int w = 0; w < 2; ++w) wait_ring(bench, *bench.inst[w]);
  bench.run(200);

  // Runs of one-beat frames fill the queue, and the three-beat frames behind them each owe an
  // end report
  std::printf("one-beat runs, then three-beat frames back to back, unpaced on every port\n");
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    in.check_start_latency = false;
    for (int p = 0; p < 2; ++p) {
      in.mac[p].paced = false;
      for (int run = 0; run < 12; ++run) {
        for (int i = 0; i < 12; ++i)
          in.send(bench.make_frame(length_frame(0, 64, kTrueIp)), p);
        for (int i = 0; i < 30; ++i) {
          const LengthKind kind = static_cast<LengthKind>(bench.rng() % kKinds);
          in.send(bench.make_frame(length_frame(0, 129 + static_cast<int>(bench.rng() % 64), kind)),
                  p);
        }
      }
    }
  }
  bench.wait_until([&] { return macs_idle(bench); }, 100000, "the overdriven ports");
  bench.drain();

  // Read the counters, which the model checks against the headers it saw accepted
  for (int w = 0; w < 2; ++w) {
    Instance& in = *bench.inst[w];
    std::printf("  %s: %u and %u headers refused\n", in.name, in.ingress.overflow[0],
                in.ingress.overflow[1]);
    require(bench, in, in.ingress.overflow[0] > 0 && in.ingress.overflow[1] > 0,
            "a full header queue on both ports");
    for (int p = 0; p < 2; ++p) in.mac[p].paced = true;
    in.check_start_latency = true;
  }
  for (int w = 0; w < 2; ++w)
    for (const CounterId& c : used[w]) read_counter(bench, *bench.inst[w], c, false);
  bench.wait_until([&] { return rings_idle(bench); }, 100000, "the counter reads");
  bench.drain();
  check_reads_settled(bench);
  const std::vector<int> meters[2] = {stream_meters(1), stream_meters(1)};
  read_back_meters(bench, meters);
  for (int w = 0; w < 2; ++w) bench.check_stats(w);
  print_length_figures(bench);
}

}  // namespace

bool run_length_test(Bench& bench, const std::string& name) {
  if (name == "length_true")
    test_length_true(bench);
  else if (name == "length_limits")
    test_length_limits(bench);
  else if (name == "length_line_rate")
    test_length_line_rate(bench);
  else if (name == "length_reset")
    test_length_reset(bench);
  else if (name == "length_overdrive")
    test_length_overdrive(bench);
  else
    return false;
  return true;
}
