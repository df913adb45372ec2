// Counter, meter and RSS model

#ifndef DFC_POST_MODEL_H
#define DFC_POST_MODEL_H

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bits.h"
#include "driver.h"
#include "ref_model.h"

const int kCounters = 4096;
const int kMeters = 1024;
const int kRssContexts = 64;
const int kRssEntries = 128;
const int kRssKeyBytes = 40;
const int kTokenFraction = 24;
const uint64_t kElapsedLimit = (uint64_t(1) << 40) - 1;
const uint64_t kSkewLimit = 1000;
const int kLengthLimit = 16383;
const uint64_t kNearWrite = 10;  // ns

// Cycles by which a frame's tlast must precede its header's result for the header to be counted
// and colored with the true length
const int kTrueLengthLead = 12;

// A held update is placed as if accepted from A to A + 5, A = max(tlast + 4, result) + 8 - L
const int kHeldDelay = 4;
const int kHeldOffset = 8;
const int kHeldSpread = 5;

// Hash type bits of an RSS context
const int kHashIpv4 = 1;
const int kHashIpv6 = 2;
const int kHashL4 = 4;
const int kHashInner = 8;

struct MeterConfig {
  bool enable = false;
  bool aware = false;
  bool drop_red = false;
  uint32_t cir = 0;  // bytes per ns, 24 fraction bits
  uint32_t pir = 0;
  uint32_t cbs = 0;  // bytes
  uint32_t pbs = 0;
};

// Bucket contents in bytes with 24 fraction bits, and the meter's time
struct MeterState {
  uint64_t tc = 0;
  uint64_t tp = 0;
  uint64_t time = 0;
};

// Color a packet of the given length; the pre-color is a DEF_COLOR_* code
int meter_packet(const MeterConfig& cfg, MeterState& st, uint64_t ts, int length, int pre_color);

uint32_t toeplitz(const uint8_t* key, const std::vector<uint8_t>& input);

// The tuple an RSS context hashes, empty when no field is selected
std::vector<uint8_t> rss_tuple(const Hv& hv, int hash_type);

struct RssContext {
  uint8_t key[kRssKeyBytes] = {};
  int hash_type = 0;
  int queue[kRssEntries] = {};
};

// Commands of the four post-section opcodes
Command cnt_read_command(int bank, int index, bool clear);
Command mtr_config_command(int meter, const MeterConfig& cfg);
Command rss_key_command(int context, int hash_type, const uint8_t* key);
Command rss_table_command(int context, int first, const int* queues);

// True length of a header's frame, and whether the frame ended in the window
struct FrameLength {
  int frame_id = -1;
  int bytes = 0;
  bool ended = true;
};

// A length difference charged to a meter after its frame's tlast, placed among the headers
// accepted from first to first + kHeldSpread
struct MeterCharge {
  int frame_id;
  int color;
  int difference;
  uint64_t first;
};

// One state a meter may be in, with the charges it has not taken yet and the first
// configuration write whose slot has not come yet
struct MeterBranch {
  MeterConfig cfg;
  MeterState state;
  std::vector<MeterCharge> waiting;
  size_t next_write = 0;
  uint64_t after = 0;  // that write's slot comes after this cycle
  bool fresh = false;  // the meter time is still the one a write set
};

// Configuration write of one meter, kept in command order
struct MeterWrite {
  int tag;
  MeterConfig cfg;
  uint64_t taken;      // its slot reaches the meter after this cycle, open until then
  uint64_t completed;  // and before this one
  bool failed;
};

// A header's result after the post section, with the meter states that give it
struct PostOutcome {
  Result result;
  int meter = -1;
  bool meter_drop = false;
  bool near_write = false;  // stamped within kNearWrite of the time a write set
  std::vector<MeterBranch> branches;
};

class PostModel {
 public:
  // The update slot of a command may have been accepted up to L cycles before it was sent
  void reset(uint64_t cycle, int latency);

  // A test notes each command it sends, so that headers behind it may see its write
  void note_command(const Command& c, uint64_t cycle);

  // The cycle in which the command's last beat was taken
  void note_taken(const Command& c, uint64_t cycle);

  // The time driven in a cycle, and the slot position of the next cycle
  void note_cycle(uint64_t cycle, uint64_t time_ns, int next_position);

  // Copies into want the fields of a counter or meter read that are checked once the
  // headers before its slot are known
  void on_completion(const Command& c, const Bits& got, uint64_t cycle, int next_position,
                     Bits* want);

  std::vector<PostOutcome> outcomes(const Result& base, const PostRequest& req, const Hv& hv,
                                    uint64_t issue, uint64_t ts, const FrameLength& frame,
                                    std::string* error);
  void apply(const PostOutcome& o, const PostRequest& req, const Hv& hv, uint64_t issue,
             const FrameLength& frame);

  // A frame's tlast on a tap, which releases its held counter update and meter difference
  void frame_ended(int frame_id, uint64_t cycle);

  // Check the counter and meter reads whose headers, all accepted before first_unchecked, are
  // applied
  void settle(uint64_t first_unchecked, std::vector<std::string>* errors);
  size_t pending_reads() const { return reads_.size() + meter_reads_.size(); }

  // Packets and bytes of one counter that every read in the given slot must include
  void counter_value(int bank, int index, uint64_t before, uint64_t* packets,
                     uint64_t* bytes) const;

  // Data of the last counter read completed
  uint64_t last_read_packets = 0;
  uint64_t last_read_bytes = 0;

  uint32_t dscp_color[4] = {0, 0, 0, 0};
  // Data of the last meter read checked
  bool last_meter_config = false;
  MeterConfig last_meter_cfg;
  MeterState last_meter_state;
  // Meter and state of every bucket read that matched, in check order
  std::vector<std::pair<int, MeterState>> bucket_reads;

  uint64_t reads_checked = 0;
  uint64_t meter_reads_checked = 0;
  uint64_t meter_reads_in_doubt = 0;  // reads that more than one meter state could answer
  uint64_t written_in_flight = 0;     // headers on a meter whose write was in flight
  uint64_t near_write_time = 0;       // headers stamped within kNearWrite of a fresh write
  uint64_t metered = 0;
  uint64_t colors[4] = {0, 0, 0, 0};
  uint64_t meter_drops = 0;
  uint64_t rss_hashed = 0;
  uint64_t corrections = 0;          // nonzero meter differences charged at tlast
  uint64_t clipped_corrections = 0;  // differences larger than the tokens left
  uint64_t known_at_lookup = 0;      // long frames counted and colored with their true length
  uint64_t held_updates = 0;         // long frames whose update waited for tlast
  size_t most_branches = 0;          // meter states in doubt at once
  uint64_t reads_in_doubt = 0;       // counter reads with a held update in doubt
  uint64_t colored_in_doubt = 0;     // headers colored with a meter charge in doubt

 private:
  struct Write {
    int tag;
    int opcode;
    std::vector<Bits> beats;
    uint64_t low;
    uint64_t high;
    bool done;
  };
  // A read in slot s sees a hit when s > settled, and may see it when earliest < s <= settled
  struct Hit {
    uint64_t earliest;
    uint64_t settled;
    int length;
    bool cleared;
  };
  struct CounterLog {
    std::vector<Hit> hits;
  };
  struct Held {
    PostRequest req;
    uint64_t result;
    int bytes;
    int meter;
    int color;
    int difference;
  };
  struct Read {
    int tag;
    int bank;
    int index;
    bool clear;
    uint64_t high;
    std::vector<uint64_t> slots;
    uint64_t packets;
    uint64_t bytes;
  };

  struct MeterRead {
    int tag;
    int meter;
    bool config;
    size_t writes_before;  // the meter's writes sent ahead of it
    uint64_t taken;
    uint64_t completed;
    Bits got;
  };
  struct Snapshot {
    uint64_t issue;  // of the last header applied
    std::vector<MeterBranch> branches;
  };

  void fold(uint64_t issue);
  void apply_write(const Write& w, std::vector<RssContext>* rss) const;
  int pre_color(const Hv& hv) const;
  bool known_length(const FrameLength& frame, uint64_t issue) const;
  void count(const PostRequest& req, int bytes, uint64_t earliest, uint64_t settled);
  void release(int frame_id, const Held& h, uint64_t end_cycle);
  bool update_slot(uint64_t cycle);
  bool time_of(uint64_t cycle, uint64_t* time_ns);
  void take_writes(int meter, const MeterBranch& b, uint64_t x, size_t forced, size_t allowed,
                   std::vector<MeterBranch>* out);
  void configure(const MeterBranch& b, const MeterWrite& w, uint64_t slot, uint64_t time_ns,
                 std::vector<MeterBranch>* out) const;
  void take_charges(const MeterBranch& b, uint64_t x, std::vector<MeterBranch>* out,
                    bool* in_doubt, std::string* error);
  bool take_charge(const MeterConfig& cfg, MeterState& st, const MeterCharge& c);
  void meter_colors(int meter, uint64_t issue, uint64_t ts, int length, int pre,
                    std::map<int, std::vector<MeterBranch>>* by_outcome,
                    std::set<int>* near_write, std::string* error);
  void keep_snapshot(int meter, uint64_t issue);
  void check_meter_read(const MeterRead& r, std::vector<std::string>* errors);

  uint64_t reset_cycle_ = 0;
  uint64_t latency_ = 0;
  std::vector<Write> writes_;
  size_t folded_ = 0;
  std::map<int, uint64_t> read_low_;
  std::vector<Read> reads_;
  std::map<int, CounterLog> counters_;
  std::vector<RssContext> rss_;
  std::vector<std::vector<MeterBranch>> meters_;
  std::vector<std::vector<MeterWrite>> meter_writes_;
  std::vector<std::deque<Snapshot>> history_;
  std::vector<MeterRead> meter_reads_;
  std::string problem_;  // a check that could not run
  uint64_t reach_ = 0;   // cycles from a slot to the meter unit
  std::vector<uint64_t> times_;
  std::vector<uint8_t> positions_;
  uint64_t noted_ = 0;  // cycles noted so far
  std::set<int> clipped_;          // frame ids whose difference was clipped in some branch
  std::map<int, uint64_t> ended_;  // tlast cycle by frame id
  std::map<int, Held> held_;       // by frame id, until its tlast
};

#endif
