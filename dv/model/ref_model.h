// Transaction-level reference model

#ifndef DFC_REF_MODEL_H
#define DFC_REF_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "bits.h"
#include "mover.h"
#include "packet.h"

// Match fields. The first twelve are the class-code tables in table order.
enum Field {
  F_O_ETYPE, F_O_PROTO, F_O_DSCP, F_I_ETYPE, F_I_PROTO, F_I_DSCP,
  F_V4_SRC, F_V4_DST, F_V6_SRC, F_V6_DST, F_TUN_ID, F_TUN_DST,
  F_SPORT, F_DPORT, F_TCPFLAGS, F_ICMPTYPE, F_ICMPCODE, F_L4TYPE, F_L3INFO,
  F_PFLAGS, F_TUN_TYPE, F_O_DPORT, F_O_L4TYPE, F_O_L3INFO,
  F_COUNT
};

const int kLpmTables = 12;

struct FieldInfo {
  const char* name;
  int width;       // raw field width in bits
  int class_width; // class code width for table fields, else 0
  int sfv_byte;    // short field vector byte for raw fields, else -1
};
const FieldInfo& field_info(Field f);
bool is_class_field(Field f);

struct U128 {
  uint64_t hi = 0;
  uint64_t lo = 0;
  bool operator==(const U128& o) const { return hi == o.hi && lo == o.lo; }
  bool operator<(const U128& o) const { return hi != o.hi ? hi < o.hi : lo < o.lo; }
};
U128 u128(uint64_t lo);
U128 u128_bytes(const uint8_t* be, int n);
bool prefix_match(const U128& value, const U128& prefix, int len, int width);

// Raw value of a field, or false when its condition does not hold
bool field_value(const Hv& hv, Field f, U128* out);

struct Action {
  int fate = 0;
  int queue = 0;
  bool mark_v = false;
  uint32_t mark = 0;
  bool jump_v = false;
  int jump_stage = 0;
  int jump_group = 0;
  bool cnt_v = false;
  int cnt = 0;
  bool mtr_v = false;
  int mtr = 0;
  bool edit_v = false;
  int edit = 0;
  Bits bits() const;
  static Action from_bits(const Bits& b, int lo);
};

Action queue_action(int queue);
Action mark_action(uint32_t mark);
Action jump_action(int stage, int group);

enum PredKind { P_PREFIX, P_VALMASK, P_RANGE };

struct Pred {
  Field field;
  PredKind kind;
  U128 value;     // prefix value or match value
  int length = 0; // prefix length
  uint64_t mask = 0;
  uint64_t low = 0;
  uint64_t high = 0;
};

Pred pred_prefix(Field f, U128 value, int length);
Pred pred_value(Field f, uint64_t value, uint64_t mask);
Pred pred_range(Field f, uint64_t low, uint64_t high);
bool pred_holds(const Pred& p, const Hv& hv);

// Exact template: header vector bytes compared under a byte mask
struct ExField {
  int offset;
  int bytes;
  uint8_t mask;
};

struct WildcardRule {
  int priority;
  uint64_t sequence;
  std::vector<Pred> preds;
  Action action;
};

struct GroupState {
  bool exact_enabled = false;
  std::vector<ExField> ex_template;
  std::vector<Field> wc_template;
  std::vector<WildcardRule> rules;  // kept in priority order
  std::map<std::vector<uint8_t>, Action> flows;
  Action default_action;
};

struct RuleSet {
  std::vector<std::array<GroupState, 16>> stages;
};

std::vector<uint8_t> exact_bytes(const std::vector<ExField>& tmpl, const Hv& hv);

struct PortCfg {
  int start_group = 0;
  int default_queue = 0;
};

struct Result {
  uint32_t rss_hash = 0;
  uint32_t mark = 0;
  int seq = 0;
  int queue = 0;
  int fate = 0;
  int color = 0;
  int edit = 0;
  bool edit_v = false;
  bool mark_v = false;
  bool rss_v = false;
  int port = 0;
  int flags = 0;
  int epoch = 0;
  Bits bits() const;
  static Result from_bits(const Bits& b);
  std::string str() const;
};

// What the merged action asks of the counters, the meters and RSS
struct PostRequest {
  bool cnt_v[4] = {false, false, false, false};
  int cnt[4] = {0, 0, 0, 0};
  bool mtr_v = false;
  int mtr = 0;
  int rss_context = -1;  // fate RSS only

  // Lookup path: the group and the kind of hit in each stage looked up, -1 elsewhere
  int lookups = 0;
  int group[4] = {-1, -1, -1, -1};
  int hit[4] = {-1, -1, -1, -1};
};

const int kHitDefault = 0;
const int kHitWildcard = 1;
const int kHitExact = 2;

Result classify(const RuleSet& rules, int stages, const Hv& hv, bool frame_error, int port,
                const PortCfg& cfg, int seq, int epoch, bool parse_error, bool len_est,
                PostRequest* post = nullptr);

// Table sizes of one instance. A command or action that names an entry at or above a size is
// refused. Group numbers are never refused, and the model follows 16 groups only.
struct Sizes {
  int wc_rules = 1024;
  int ex_buckets = 1024;
  int groups = 16;
  int lpm_entries = 32;
  int rng_entries = 16;
  int counters = 4096;
  int meters = 1024;
  int rss_contexts = 64;
};

// The full sizes of the receive or the transmit instance
Sizes full_sizes(bool receive);

// Command-level state of one instance: what each place holds and who sees it
struct Completion {
  int opcode = 0;
  int status = 0;
  int tag = 0;
  uint32_t info = 0;
  Bits bits() const;
  std::string str() const;
};

class CoreModel {
 public:
  CoreModel(bool receive, int stages, const Sizes& sizes);
  void reset();
  Completion execute(const std::vector<Bits>& beats, bool last_on_final = true,
                     int actual_beats = -1);
  int active_epoch() const { return active_; }
  int stash_used() const;
  int stash_used(int stage) const;
  int segments() const { return wc_rules_ / 64 + 2; }
  int bucket(int table, const Bits& key) const;
  const Sizes& sizes() const { return sizes_; }

  // Exact placement of one stage, with the key of each mover id
  const MoverTable& exact_table(int stage) const { return st_[stage].exact; }
  const Bits& exact_key(int stage, int64_t id) const { return st_[stage].keys[id]; }
  const MoverOutcome& last_insert() const { return last_insert_; }
  MoverOutcome probe_insert(int stage, const Bits& key) const;

  // Statistics
  uint32_t cmd_done = 0;
  uint32_t cmd_err[8] = {};
  uint32_t commits = 0;
  uint32_t ex_refused = 0;
  int stash_high = 0;
  uint32_t irq_set = 0;  // status bits raised by commands since the last read

  bool receive_;
  int stages_;
  int wc_rules_;
  int ex_buckets_;

 private:
  struct Vis {
    bool v[2] = {false, false};
    bool any() const { return v[0] || v[1]; }
  };
  struct StageState {
    explicit StageState(int buckets)
        : exact(buckets, MoverTable::kBreadth, MoverTable::kSearchReads) {}
    std::vector<std::array<Vis, 64>> wc;
    std::vector<int> map[2];
    MoverTable exact;
    std::vector<Bits> keys;
  };
  Sizes sizes_;
  int active_ = 0;
  MoverOutcome last_insert_;
  Vis lpm_[12][32];
  Vis rng_[2][16];
  std::vector<StageState> st_;

  bool action_ok(const Action& a, int stage) const;
  void view_copy();
  Completion run(const std::vector<Bits>& beats, int actual_beats, bool last_ok);
};

// Cycle-level model of one instance's taps, header queues and slot schedule
struct TapBeat {
  bool valid = false;
  bool last = false;
  bool user = false;
  bool partial = false;  // tkeep not all ones
  int kept = 0;          // tkeep bits set
  int frame_id = -1;
};

struct Accepted {
  int frame_id;
  int port;
  int seq;
  uint64_t ts;
  bool frame_error;
  int window;
  bool ended;
  uint64_t issue_cycle;
  uint64_t start_cycle;
};

class IngressModel {
 public:
  explicit IngressModel(int latency) : latency_(latency) {}
  // Call once per cycle with the inputs of that cycle and the time register, which holds the
  // time bus of the cycle before
  void step(uint64_t cycle, bool por, bool rst, const TapBeat beat[2], uint64_t time_reg);

  std::vector<Accepted> accepted;  // issued this cycle
  std::vector<int> refused;        // frame ids refused this cycle
  int waiting(int port) const { return static_cast<int>(queue_[port].size()); }
  bool capturing(int port) const { return cap_[port].active; }

  uint32_t started[2] = {};
  uint32_t accepted_count[2] = {};
  uint32_t overflow[2] = {};
  uint32_t frame_err[2] = {};
  uint32_t irq_set = 0;
  int slot_position() const { return pos_; }

 private:
  struct Capture {
    bool active = false;
    Accepted hdr{};
    int beats = 0;
  };
  int latency_;
  bool in_frame_[2] = {false, false};
  bool skip_[2] = {false, false};
  Capture cap_[2];
  std::deque<Accepted> queue_[2];
  bool pending_[2] = {false, false};
  Accepted pending_hdr_[2];
  int seq_[2] = {0, 0};
  int pos_ = 0;
  bool was_reset_ = true;
};

#endif
