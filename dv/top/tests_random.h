// Random policy and update stress tests

#ifndef DFC_TESTS_RANDOM_H
#define DFC_TESTS_RANDOM_H

#include <map>
#include <random>
#include <vector>

#include "bench.h"
#include "post_model.h"

namespace random_test {

const int kManagedGroup = 15;
const int kTemplateNibbles = 23;
const int kMaxRuleRows = 24;
const int kSamples = 600;
const int kCounterPool = 6;
const int kSegmentRules = 64;
const uint64_t kMeterWriteInterval = 2000;

// A failed mover search reads every bucket of a closed region, so the region is kept small
const int kRegionBuckets = 4;

// Operations of the update stress test. Each shuffled deck holds every operation once, but the
// commit goes into one deck in three only. The ordered pairs that occur are counted, not forced.
enum StressOp {
  OP_BURST, OP_RULE_DELETE, OP_BURST_VISIBLE, OP_DELETE_MISSING, OP_SEGMENT_REPLACE,
  OP_SPARE_SWAP, OP_PROFILE, OP_DEFAULT, OP_FLOW_INSERT, OP_REGION_INSERT, OP_FLOW_DELETE,
  OP_LPM_WRITE, OP_LPM_DELETE, OP_RANGE_WRITE, OP_RANGE_DELETE, OP_COUNTER_READ,
  OP_COUNTER_CLEAR, OP_METER_CONFIG, OP_METER_READ, OP_RSS_KEY, OP_RSS_TABLE, OP_COMMIT,
  OP_BAD_OPCODE, OP_COUNT
};

// Fields a wildcard template may hold. Class fields have their prefixes declared up front.
const Field kRawFields[] = {F_SPORT, F_DPORT, F_TCPFLAGS, F_ICMPTYPE, F_ICMPCODE, F_L4TYPE,
                            F_L3INFO, F_TUN_TYPE, F_O_DPORT, F_O_L4TYPE, F_O_L3INFO};
const Field kClassFields[] = {F_O_PROTO, F_O_DSCP, F_V4_SRC, F_V4_DST, F_V6_SRC, F_V6_DST,
                              F_TUN_ID};

// Exact templates over the header vector
std::vector<ExField> exact_template(int kind);

int field_nibbles(Field f);

int prefix_limit(Field f);

// Value with its bits below the top length bits of a width-bit field cleared
U128 keep_top(U128 v, int length, int width);

struct Sample {
  PacketSpec spec;
  Hv hv;
  bool parse_error;
  bool len_est;
};

Sample sample_of(const PacketSpec& spec);

struct Prefix {
  U128 value;
  int length;
};

struct GroupInfo {
  std::vector<Field> fields;
  int exact_kind = -1;
  int next_priority = 0;
  int first_priority = 0;
};

// A rule, flow or managed rule that traffic is drawn from
struct Target {
  PacketSpec spec;
  std::vector<Pred> preds;
  int rule_id = -1;
  int stage = -1;
  int group = -1;
  int priority = 0;
  bool live = true;
};

struct Flow {
  int stage;
  int group;
  std::vector<uint8_t> values;
  PacketSpec spec;
  bool live = true;
};

// Replacement segment of one stage, written outside the driver's layout
struct Managed {
  int stage;
  int position;
  int spare;
  int live_segment;
  int free_segment;
  size_t live_rows = 0;
  size_t stale_rows = 0;
  bool stale = false;
  int versions = 0;
};

class RandomPolicy;

// Policy, flows and bookkeeping of one instance
struct Side {
  Instance* in = nullptr;
  std::vector<std::vector<int>> groups;
  std::map<int, GroupInfo> info;  // by stage * 16 + group
  std::vector<Prefix> declared[kLpmTables];
  std::vector<Target> targets;
  std::vector<Flow> flows;
  std::vector<Flow> refused;
  bool deleted_since_refusal = false;
  std::vector<Managed> managed;
  std::vector<int> counters[4];
  std::vector<int> meters;
  std::vector<int> spare_meters;  // named by no action
  uint64_t meter_writes = 0;      // of meters that actions name, under traffic
  uint64_t meter_reads = 0;
  std::vector<int> contexts;
  std::vector<int> region_groups;  // by stage
  int region_buckets = 0;
  uint64_t region_inserts = 0;
  uint64_t single_inserts = 0;
  uint64_t bursts = 0;
  uint64_t replacements = 0;
  uint64_t commits[3] = {0, 0, 0};  // in the past, ahead, at a frame's time
  uint64_t reads = 0;
  uint64_t rule_deletes = 0;
  uint64_t flow_deletes = 0;
  uint64_t retries = 0;
  uint64_t ops[OP_COUNT] = {};
  uint64_t op_errors[OP_COUNT] = {};
  bool pair_seen[OP_COUNT][OP_COUNT] = {};
  int last_op = -1;
  std::vector<int> deck;
  int decks = 0;
  std::map<int, int> op_of_tag;

  // Every state each RSS context has been written to, in command order, and the oldest state
  // that the next result may show
  std::map<int, std::vector<RssContext>> rss_versions;
  std::map<int, size_t> rss_oldest;
  uint64_t rss_ordered = 0;

  GroupInfo& group(int stage, int g) { return info[stage * 16 + g]; }
};

class RandomPolicy {
 public:
  explicit RandomPolicy(Bench& bench) : bench_(bench), rng_(bench.rng) {}
  void run();
  void run_stress();

 private:
  Bench& bench_;
  std::mt19937_64& rng_;
  Side side_[2];
  std::vector<Sample> samples_;
  bool full_ = false;
  bool traffic_ = false;
  uint64_t next_note_ = 10000;
  TrafficMix mix_;

  // Frames sent: random, targeted, deep IPv6, with an error, longer than the window, longer than
  // the length limit, with partly kept beats, started at a commit time
  uint64_t sent_[8] = {0, 0, 0, 0, 0, 0, 0, 0};

  int pick(int n) { return static_cast<int>(rng_() % static_cast<uint64_t>(n)); }
  bool chance(int percent) { return pick(100) < percent; }

  // Setup
  void setup(double fill_low, bool whole_stage);
  void declare_prefixes(Side& side);
  void define_groups(Side& side);
  void configure_post(Side& side);
  MeterConfig line_rate_meter();
  Action random_action(Side& side, int stage);

  // Rules and flows
  bool reaches(Side& side, const Sample& s, int stage, int group);
  const Sample& reaching_sample(Side& side, int stage, int group);
  std::vector<Pred> derive_preds(Side& side, const Sample& s, const std::vector<Field>& fields,
                                 bool single_row);
  int add_rule(Side& side, int stage, int group, int capacity, bool single_row, bool front = false,
               const int* priority = nullptr);
  void add_rules(Side& side, int stage, int count, int only_group = -1);
  void fill_stage(Side& side, int stage, double fraction);
  void write_managed(Side& side, Managed& m, bool replace);
  void add_flow(Side& side, int stage, int group);
  bool add_region_flow(Side& side, int stage);

  // Insert the last refused flow again, at times once a region flow has been deleted. True when
  // it was tried.
  bool retry_refused_flow(Side& side);
  void fill_regions(const int* flows);

  // Commands and traffic
  void post_command(Side& side, const Command& c);
  void note_rss_write(Side& side, const Command& c);
  void write_meter(Side& side, int meter, const MeterConfig& cfg);
  void read_meter(Side& side, int meter, bool config);
  int any_meter(Side& side);
  void check_rss_order(Side& side, const Expected& e, const Result& got);
  void commit(Side& side, int kind);
  void churn_step(Side& side);
  void stress_step(Side& side);
  void stress_report();
  PacketSpec random_frame();
  PacketSpec targeted_frame(Side& side);
  void draw_length(PacketSpec& spec);
  void draw_keep(Frame& f);
  void feed();
  void run_for(uint64_t cycles);
  void wait_rings(uint64_t limit);
  void read_stash(Side& side);
  void final_checks();
  void report();
};

}  // namespace random_test

#endif
