// Counter, meter and RSS model

#include "post_model.h"

#include <algorithm>
#include <cstdio>

#include "dfc_defs.h"

namespace {

const uint64_t kOpen = ~uint64_t(0);
const size_t kDoubtfulLimit = 12;
const size_t kChargesInDoubt = 8;
const size_t kBranchLimit = 256;
const size_t kOrderedLimit = 5;
const int kTokenBits = kTokenFraction + 32;
const size_t kCycleHistory = size_t(1) << 16;
const uint64_t kConfigTimeLead = 9;

uint64_t add_capped(uint64_t tokens, uint32_t rate, uint64_t elapsed, uint32_t burst) {
  const unsigned __int128 sum =
      static_cast<unsigned __int128>(tokens) + static_cast<unsigned __int128>(rate) * elapsed;
  const unsigned __int128 cap = static_cast<unsigned __int128>(burst) << kTokenFraction;
  return static_cast<uint64_t>(std::min(sum, cap));
}

bool is_rss_write(int opcode) { return opcode == DEF_OP_RSS_KEY || opcode == DEF_OP_RSS_TABLE; }

bool same_config(const MeterConfig& a, const MeterConfig& b) {
  return a.enable == b.enable && a.aware == b.aware && a.drop_red == b.drop_red &&
         a.cir == b.cir && a.pir == b.pir && a.cbs == b.cbs && a.pbs == b.pbs;
}

bool same_waiting(const MeterBranch& a, const MeterBranch& b) {
  if (a.waiting.size() != b.waiting.size()) return false;
  for (size_t k = 0; k < a.waiting.size(); ++k)
    if (a.waiting[k].frame_id != b.waiting[k].frame_id) return false;
  return true;
}

bool same_branch(const MeterBranch& a, const MeterBranch& b) {
  return same_config(a.cfg, b.cfg) && a.state.tc == b.state.tc && a.state.tp == b.state.tp &&
         a.state.time == b.state.time && a.next_write == b.next_write && a.after == b.after &&
         same_waiting(a, b);
}

bool add_branch(std::vector<MeterBranch>* list, const MeterBranch& b) {
  for (const MeterBranch& known : *list)
    if (same_branch(known, b)) return false;
  list->push_back(b);
  return true;
}

void sort_charges(std::vector<MeterCharge>* charges) {
  std::sort(charges->begin(), charges->end(),
            [](const MeterCharge& x, const MeterCharge& y) { return x.first < y.first; });
}

// Info and data of a meter read, all 0 for a meter not enabled
Bits meter_read_bits(const MeterConfig& cfg, const MeterState& st, bool config) {
  Bits b(256);
  if (!cfg.enable) return b;
  b.set(DEF_CPL_MTR_ENABLE, 1, 1);
  b.set(DEF_CPL_MTR_AWARE, 1, cfg.aware);
  b.set(DEF_CPL_MTR_DROP, 1, cfg.drop_red);
  if (config) {
    b.set(DEF_CPL_MTR_CIR, 32, cfg.cir);
    b.set(DEF_CPL_MTR_PIR, 32, cfg.pir);
    b.set(DEF_CPL_MTR_CBS, 32, cfg.cbs);
    b.set(DEF_CPL_MTR_PBS, 32, cfg.pbs);
  } else {
    b.set(DEF_CPL_MTR_TC, kTokenBits, st.tc);
    b.set(DEF_CPL_MTR_TP, kTokenBits, st.tp);
    b.set(DEF_CPL_MTR_TIME, 64, st.time);
  }
  return b;
}

std::string meter_text(const MeterConfig& cfg, const MeterState& st, bool config) {
  char s[200];
  if (!cfg.enable)
    std::snprintf(s, sizeof s, "unconfigured");
  else if (config)
    std::snprintf(s, sizeof s, "aware %d drop %d CIR 0x%08x PIR 0x%08x CBS %u PBS %u", cfg.aware,
                  cfg.drop_red, cfg.cir, cfg.pir, cfg.cbs, cfg.pbs);
  else
    std::snprintf(s, sizeof s, "aware %d drop %d Tc 0x%014llx Tp 0x%014llx time %llu", cfg.aware,
                  cfg.drop_red, static_cast<unsigned long long>(st.tc),
                  static_cast<unsigned long long>(st.tp), static_cast<unsigned long long>(st.time));
  return s;
}

}  // namespace

int meter_packet(const MeterConfig& cfg, MeterState& st, uint64_t ts, int length, int pre_color) {
  // Refill, or follow a clock that stepped back by more than the skew limit
  if (ts >= st.time) {
    const uint64_t elapsed = std::min(ts - st.time, kElapsedLimit);
    st.tc = add_capped(st.tc, cfg.cir, elapsed, cfg.cbs);
    st.tp = add_capped(st.tp, cfg.pir, elapsed, cfg.pbs);
    st.time = ts;
  } else if (st.time - ts > kSkewLimit) {
    st.time = ts;
  }

  // Charge the packet as RFC 2698 does
  const uint64_t charge = static_cast<uint64_t>(length) << kTokenFraction;
  const int pre = cfg.aware ? pre_color : DEF_COLOR_GREEN;
  if (pre == DEF_COLOR_RED || st.tp < charge) return DEF_COLOR_RED;
  if (pre == DEF_COLOR_YELLOW || st.tc < charge) {
    st.tp -= charge;
    return DEF_COLOR_YELLOW;
  }
  st.tp -= charge;
  st.tc -= charge;
  return DEF_COLOR_GREEN;
}

uint32_t toeplitz(const uint8_t* key, const std::vector<uint8_t>& input) {
  uint32_t hash = 0;
  uint32_t window = static_cast<uint32_t>(key[0]) << 24 | static_cast<uint32_t>(key[1]) << 16 |
                    static_cast<uint32_t>(key[2]) << 8 | key[3];
  for (size_t i = 0; i < input.size(); ++i)
    for (int b = 7; b >= 0; --b) {
      if ((input[i] >> b) & 1) hash ^= window;
      window <<= 1;
      if (i + 4 < static_cast<size_t>(kRssKeyBytes) && ((key[i + 4] >> b) & 1)) window |= 1;
    }
  return hash;
}

std::vector<uint8_t> rss_tuple(const Hv& hv, int hash_type) {
  const bool tunnel = (hv_pflags(hv) >> DEF_PF_TUNNEL) & 1u;
  const int base = (hash_type & kHashInner) && tunnel ? DEF_HV_INNER : DEF_HV_OUTER;
  const uint8_t l3 = hv[base + DEF_L_L3INFO];
  const uint8_t l4 = hv[base + DEF_L_L4TYPE];
  std::vector<uint8_t> tuple;
  int first = 0;
  int bytes = 0;
  if ((hash_type & kHashIpv4) && ((l3 >> DEF_L3I_IPV4) & 1)) {
    first = 12;
    bytes = 4;
  } else if ((hash_type & kHashIpv6) && ((l3 >> DEF_L3I_IPV6) & 1)) {
    bytes = 16;
  } else {
    return tuple;
  }

  // Source and destination address, then the ports, in network order
  for (int i = 0; i < bytes; ++i) tuple.push_back(hv[base + DEF_L_SRC + first + i]);
  for (int i = 0; i < bytes; ++i) tuple.push_back(hv[base + DEF_L_DST + first + i]);
  if ((hash_type & kHashL4) && (l4 == DEF_L4_TCP || l4 == DEF_L4_UDP || l4 == DEF_L4_SCTP)) {
    for (int i = 0; i < 2; ++i) tuple.push_back(hv[base + DEF_L_SPORT + i]);
    for (int i = 0; i < 2; ++i) tuple.push_back(hv[base + DEF_L_DPORT + i]);
  }
  return tuple;
}

Command cnt_read_command(int bank, int index, bool clear) {
  Command c = make_command(DEF_OP_CNT_READ, 0, 1, 0);
  c.what = clear ? "counter read and clear" : "counter read";
  c.beats[0].set(64, 2, bank);
  c.beats[0].set(72, 12, index);
  c.beats[0].set(88, 1, clear);
  return c;
}

Command mtr_config_command(int meter, const MeterConfig& cfg) {
  Command c = make_command(DEF_OP_MTR_CONFIG, 0, 2, 0);
  c.what = "meter configuration";
  c.beats[0].set(64, 10, meter);
  c.beats[0].set(80, 1, cfg.aware);
  c.beats[0].set(81, 1, cfg.drop_red);
  c.beats[0].set(82, 1, cfg.enable);
  c.beats[1].set(0, 32, cfg.cir);
  c.beats[1].set(32, 32, cfg.pir);
  c.beats[1].set(64, 32, cfg.cbs);
  c.beats[1].set(96, 32, cfg.pbs);
  return c;
}

Command rss_key_command(int context, int hash_type, const uint8_t* key) {
  Command c = make_command(DEF_OP_RSS_KEY, 0, 3, 0);
  c.what = "RSS key";
  c.beats[0].set(64, 6, context);
  c.beats[0].set(72, 8, hash_type);
  for (int i = 0; i < kRssKeyBytes; ++i) c.beats[1 + i / 32].set(8 * (i % 32), 8, key[i]);
  return c;
}

Command rss_table_command(int context, int first, const int* queues) {
  Command c = make_command(DEF_OP_RSS_TABLE, 0, 2, 0);
  c.what = "RSS indirection";
  c.beats[0].set(64, 6, context);
  c.beats[0].set(72, 7, first);
  for (int i = 0; i < 16; ++i) c.beats[1].set(12 * i, 12, queues[i]);
  return c;
}

void PostModel::reset(uint64_t cycle, int latency) {
  reset_cycle_ = cycle;
  latency_ = static_cast<uint64_t>(latency);

  // A write in slot s takes the time driven in cycle s + L - 9, the cycle before it reaches
  // the meter
  reach_ = latency_ - kConfigTimeLead + 1;
  writes_.clear();
  folded_ = 0;
  read_low_.clear();
  reads_.clear();
  counters_.clear();
  rss_.assign(kRssContexts, RssContext());
  meters_.assign(kMeters, std::vector<MeterBranch>(1));
  meter_writes_.assign(kMeters, std::vector<MeterWrite>());
  history_.assign(kMeters, std::deque<Snapshot>(1, Snapshot{cycle, std::vector<MeterBranch>(1)}));
  meter_reads_.clear();
  clipped_.clear();
  ended_.clear();
  held_.clear();
  for (uint32_t& d : dscp_color) d = 0;
}

void PostModel::note_command(const Command& c, uint64_t cycle) {
  if (c.expected.status != DEF_ST_OK) return;
  const Bits& h = c.beats[0];
  if (c.opcode == DEF_OP_CNT_READ) read_low_[c.tag] = cycle;
  if (is_rss_write(c.opcode)) writes_.push_back({c.tag, c.opcode, c.beats, cycle, kOpen, false});
  if (c.opcode == DEF_OP_MTR_CONFIG) {
    MeterWrite w;
    w.tag = c.tag;
    w.cfg.enable = h.get(82, 1);
    if (w.cfg.enable) {
      w.cfg.aware = h.get(80, 1);
      w.cfg.drop_red = h.get(81, 1);
      w.cfg.cir = static_cast<uint32_t>(c.beats[1].get(0, 32));
      w.cfg.pir = static_cast<uint32_t>(c.beats[1].get(32, 32));
      w.cfg.cbs = static_cast<uint32_t>(c.beats[1].get(64, 32));
      w.cfg.pbs = static_cast<uint32_t>(c.beats[1].get(96, 32));
    }
    w.taken = kOpen;
    w.completed = kOpen;
    w.failed = false;
    meter_writes_[h.get(64, 10)].push_back(w);
  }
  if (c.opcode == DEF_OP_MTR_READ) {
    MeterRead r;
    r.tag = c.tag;
    r.meter = static_cast<int>(h.get(DEF_CMD_MTR_METER, 10));
    r.config = h.get(DEF_CMD_MTR_CONFIG, 1);
    r.writes_before = meter_writes_[r.meter].size();
    r.taken = kOpen;
    r.completed = kOpen;
    r.got = Bits(256);
    meter_reads_.push_back(r);
  }
}

void PostModel::note_taken(const Command& c, uint64_t cycle) {
  if (c.opcode == DEF_OP_CNT_READ && read_low_.count(c.tag)) read_low_[c.tag] = cycle;
  if (c.opcode == DEF_OP_MTR_CONFIG)
    for (MeterWrite& w : meter_writes_[c.beats[0].get(64, 10)])
      if (w.tag == c.tag && w.completed == kOpen) w.taken = cycle;
  if (c.opcode == DEF_OP_MTR_READ)
    for (MeterRead& r : meter_reads_)
      if (r.tag == c.tag && r.completed == kOpen) r.taken = cycle;
}

void PostModel::note_cycle(uint64_t cycle, uint64_t time_ns, int next_position) {
  if (times_.empty()) {
    times_.assign(kCycleHistory, 0);
    positions_.assign(kCycleHistory, 0);
  }
  times_[cycle % kCycleHistory] = time_ns;
  positions_[(cycle + 1) % kCycleHistory] = static_cast<uint8_t>(next_position);
  noted_ = cycle + 1;
}

bool PostModel::time_of(uint64_t cycle, uint64_t* time_ns) {
  if (cycle >= noted_ || cycle + kCycleHistory <= noted_) {
    char msg[120];
    std::snprintf(msg, sizeof msg, "the time of cycle %llu is not known to the meter model",
                  static_cast<unsigned long long>(cycle));
    problem_ = msg;
    return false;
  }
  *time_ns = times_[cycle % kCycleHistory];
  return true;
}

bool PostModel::update_slot(uint64_t cycle) {
  if (cycle > noted_ || cycle + kCycleHistory <= noted_ + 1) {
    char msg[120];
    std::snprintf(msg, sizeof msg, "the slot position of cycle %llu is not known to the meter model",
                  static_cast<unsigned long long>(cycle));
    problem_ = msg;
    return false;
  }
  const int position = positions_[cycle % kCycleHistory];
  return position == DEF_SLOT_UPD_A || position == DEF_SLOT_UPD_B;
}

void PostModel::on_completion(const Command& c, const Bits& got, uint64_t cycle,
                              int next_position, Bits* want) {
  const bool ok = got.get(DEF_CPL_STATUS, 8) == DEF_ST_OK;
  if (is_rss_write(c.opcode)) {
    for (size_t i = folded_; i < writes_.size(); ++i) {
      Write& w = writes_[i];
      if (w.done || w.tag != c.tag) continue;
      w.done = true;
      w.high = cycle;
      if (!ok) w.opcode = 0;
      return;
    }
    if (ok) writes_.push_back({c.tag, c.opcode, c.beats, cycle, cycle, true});
    return;
  }
  if (c.opcode == DEF_OP_MTR_CONFIG) {
    for (MeterWrite& w : meter_writes_[c.beats[0].get(64, 10)])
      if (w.tag == c.tag && w.completed == kOpen) {
        w.completed = cycle;
        w.failed = !ok;
      }
    return;
  }
  if (c.opcode == DEF_OP_MTR_READ) {
    for (size_t i = 0; i < meter_reads_.size(); ++i) {
      MeterRead& r = meter_reads_[i];
      if (r.tag != c.tag || r.completed != kOpen) continue;
      if (!ok) {
        meter_reads_.erase(meter_reads_.begin() + static_cast<long>(i));
        return;
      }
      r.completed = cycle;
      r.got = got;
      want->set_bits(DEF_CPL_INFO, got, DEF_CPL_INFO, 256 - DEF_CPL_INFO);
      return;
    }
    return;
  }
  if (c.opcode != DEF_OP_CNT_READ) return;
  uint64_t low = reset_cycle_;
  auto it = read_low_.find(c.tag);
  if (it != read_low_.end()) {
    low = std::max(low, it->second > latency_ ? it->second - latency_ : 0);
    read_low_.erase(it);
  }
  if (!ok) return;

  // The read ran in one of the update slots between its sending and its completion
  Read r;
  r.tag = c.tag;
  r.bank = static_cast<int>(c.beats[0].get(64, 2));
  r.index = static_cast<int>(c.beats[0].get(72, 12));
  r.clear = c.beats[0].get(88, 1);
  r.high = cycle;
  r.packets = got.get(DEF_CPL_DATA, 64);
  r.bytes = got.get(DEF_CPL_DATA + 64, 64);
  last_read_packets = r.packets;
  last_read_bytes = r.bytes;
  for (uint64_t x = low + 1; x < cycle; ++x) {
    const int64_t back = static_cast<int64_t>(cycle + 1 - x);
    const int position = static_cast<int>(((next_position - back) % DEF_SLOT_FRAME + DEF_SLOT_FRAME) %
                                          DEF_SLOT_FRAME);
    if (position == DEF_SLOT_UPD_A || position == DEF_SLOT_UPD_B) r.slots.push_back(x);
  }
  reads_.push_back(r);
  want->set_bits(DEF_CPL_DATA, got, DEF_CPL_DATA, 128);
}

void PostModel::apply_write(const Write& w, std::vector<RssContext>* rss) const {
  const Bits& h = w.beats[0];
  if (w.opcode == DEF_OP_RSS_KEY) {
    RssContext& ctx = (*rss)[h.get(64, 6)];
    for (int i = 0; i < kRssKeyBytes; ++i)
      ctx.key[i] = static_cast<uint8_t>(w.beats[1 + i / 32].get(8 * (i % 32), 8));
    ctx.hash_type = static_cast<int>(h.get(72, 8));
  } else if (w.opcode == DEF_OP_RSS_TABLE) {
    RssContext& ctx = (*rss)[h.get(64, 6)];
    const int first = static_cast<int>(h.get(72, 7));
    for (int i = 0; i < 16; ++i) ctx.queue[first + i] = static_cast<int>(w.beats[1].get(12 * i, 12));
  }
}

// Take in every RSS write that landed before the header's update slot for certain
void PostModel::fold(uint64_t issue) {
  while (folded_ < writes_.size() && writes_[folded_].done && writes_[folded_].high < issue)
    apply_write(writes_[folded_++], &rss_);
}

int PostModel::pre_color(const Hv& hv) const {
  const int dscp = hv[DEF_HV_OUTER + DEF_L_TOS] >> 2;
  const int code = (dscp_color[dscp / 16] >> (2 * (dscp % 16))) & 3;
  if (code == 1) return DEF_COLOR_YELLOW;
  if (code == 2) return DEF_COLOR_RED;
  return DEF_COLOR_GREEN;
}

std::vector<PostOutcome> PostModel::outcomes(const Result& base, const PostRequest& req,
                                             const Hv& hv, uint64_t issue, uint64_t ts,
                                             const FrameLength& frame, std::string* error) {
  fold(issue);

  // RSS contexts the header may see: the settled one, then each write still in doubt
  std::vector<RssContext> seen;
  const bool rss = base.fate == DEF_RFATE_RSS && req.rss_context >= 0;
  if (rss) seen.push_back(rss_[req.rss_context]);
  for (size_t i = folded_; i < writes_.size(); ++i) {
    const Write& w = writes_[i];
    if (w.low >= issue + latency_) break;
    if (rss && (w.opcode == DEF_OP_RSS_KEY || w.opcode == DEF_OP_RSS_TABLE) &&
        static_cast<int>(w.beats[0].get(64, 6)) == req.rss_context) {
      std::vector<RssContext> all(kRssContexts);
      all[req.rss_context] = seen.back();
      apply_write(w, &all);
      seen.push_back(all[req.rss_context]);
    }
  }

  // Meter colors and red drops, each with the meter states that give it
  std::map<int, std::vector<MeterBranch>> by_outcome;
  std::set<int> near_write;
  if (req.mtr_v) {
    int length = static_cast<int>(hv_get(hv, DEF_HV_FRAME_LEN, 2));
    if (known_length(frame, issue)) length = std::min(frame.bytes, kLengthLimit);
    meter_colors(req.mtr, issue, ts, length, pre_color(hv), &by_outcome, &near_write, error);
  } else {
    by_outcome[2 * DEF_COLOR_NONE];
  }
  if (!problem_.empty()) {
    *error = problem_;
    problem_.clear();
  }

  std::vector<PostOutcome> out;
  for (auto& entry : by_outcome) {
    const int color = entry.first / 2;
    const bool drop = entry.first % 2;
    const size_t options = rss ? seen.size() : 1;
    for (size_t k = 0; k < options; ++k) {
      PostOutcome o;
      o.meter = req.mtr_v ? req.mtr : -1;
      o.meter_drop = drop;
      o.near_write = near_write.count(entry.first) > 0;
      o.branches = entry.second;
      o.result = base;
      o.result.color = color;
      if (rss) {
        const RssContext& ctx = seen[k];
        const std::vector<uint8_t> tuple = rss_tuple(hv, ctx.hash_type);
        const uint32_t hash = toeplitz(ctx.key, tuple);
        o.result.rss_v = !tuple.empty();
        o.result.rss_hash = tuple.empty() ? 0 : hash;
        o.result.queue = ctx.queue[hash % kRssEntries];
      }
      if (drop) {
        o.result.fate = DEF_RFATE_DROP;
        o.result.queue = 0;
        o.result.rss_v = false;
        o.result.rss_hash = 0;
      }

      // A red drop of a dropping action looks like a red pass, so such outcomes share their
      // meter states
      bool merged = false;
      for (PostOutcome& known : out)
        if (!merged && known.result.bits() == o.result.bits()) {
          for (const MeterBranch& b : o.branches) add_branch(&known.branches, b);
          known.near_write = known.near_write || o.near_write;
          merged = true;
        }
      if (!merged) out.push_back(o);
    }
  }
  return out;
}

// A frame longer than the window is known at lookup when its tlast came D cycles before the result
bool PostModel::known_length(const FrameLength& frame, uint64_t issue) const {
  if (frame.ended) return true;
  auto it = ended_.find(frame.frame_id);
  return it != ended_.end() && it->second + kTrueLengthLead <= issue + latency_;
}

// Every branch that an op accepted in cycle x may see, with the meter's writes taken in command
// order. The first `forced` writes must come before x, and none from `allowed` on may.
void PostModel::take_writes(int meter, const MeterBranch& b, uint64_t x, size_t forced,
                            size_t allowed, std::vector<MeterBranch>* out) {
  const std::vector<MeterWrite>& writes = meter_writes_[meter];
  size_t j = b.next_write;
  while (j < writes.size() && j < allowed && writes[j].failed) ++j;
  if (j >= writes.size() || j >= allowed) {
    MeterBranch n = b;
    n.next_write = j;
    out->push_back(n);
    return;
  }
  const MeterWrite& w = writes[j];

  // The write may reach the meter after x
  if (j >= forced && (w.completed == kOpen || w.completed > x + reach_ + 1)) {
    MeterBranch n = b;
    n.next_write = j;
    n.after = std::max(b.after, x);
    out->push_back(n);
  }

  // Or in any update slot before x that reaches the meter between its take and its completion.
  // The meter takes the time of the cycle before that. A write not taken yet comes after every
  // header whose result is due.
  if (w.taken == kOpen) return;
  const uint64_t earliest = w.taken + 1 > reach_ ? w.taken + 1 - reach_ : 0;
  for (uint64_t slot = std::max(b.after + 1, earliest); slot < x; ++slot) {
    if (w.completed != kOpen && slot + reach_ >= w.completed) break;
    uint64_t time_ns;
    if (!update_slot(slot) || !time_of(slot + reach_ - 1, &time_ns)) continue;
    std::vector<MeterBranch> configured;
    configure(b, w, slot, time_ns, &configured);
    for (MeterBranch& n : configured) {
      n.next_write = j + 1;
      n.after = slot;
      take_writes(meter, n, x, forced, allowed, out);
    }
  }
}

// Both buckets start full at the write's time. A charge placed after the slot is taken by the new
// buckets, one placed before it is lost with the old ones, and a disabled meter takes none.
void PostModel::configure(const MeterBranch& b, const MeterWrite& w, uint64_t slot,
                          uint64_t time_ns, std::vector<MeterBranch>* out) const {
  MeterBranch start;
  start.cfg = w.cfg;
  if (!w.cfg.enable) {
    out->push_back(start);
    return;
  }
  start.state.tc = static_cast<uint64_t>(w.cfg.cbs) << kTokenFraction;
  start.state.tp = static_cast<uint64_t>(w.cfg.pbs) << kTokenFraction;
  start.state.time = time_ns;
  start.fresh = true;
  std::vector<MeterCharge> doubtful;
  for (const MeterCharge& c : b.waiting) {
    if (c.first > slot)
      start.waiting.push_back(c);
    else if (c.first + kHeldSpread >= slot)
      doubtful.push_back(c);
  }
  doubtful.resize(std::min(doubtful.size(), kChargesInDoubt));
  for (uint64_t subset = 0; subset < (uint64_t(1) << doubtful.size()); ++subset) {
    MeterBranch next = start;
    for (size_t k = 0; k < doubtful.size(); ++k)
      if ((subset >> k) & 1) next.waiting.push_back(doubtful[k]);
    sort_charges(&next.waiting);
    add_branch(out, next);
  }
}

// A charge placed wholly before x has been taken, one placed wholly after it has not, and any
// set of the others may have been taken, in every order their placements allow, because a
// clipped bucket makes the order matter
void PostModel::take_charges(const MeterBranch& b, uint64_t x, std::vector<MeterBranch>* out,
                             bool* in_doubt, std::string* error) {
  std::vector<MeterCharge> forced;
  std::vector<MeterCharge> doubtful;
  std::vector<MeterCharge> later;
  for (const MeterCharge& c : b.waiting) {
    if (c.first + kHeldSpread < x)
      forced.push_back(c);
    else if (c.first <= x)
      doubtful.push_back(c);
    else
      later.push_back(c);
  }
  *in_doubt = *in_doubt || !doubtful.empty();
  if (doubtful.size() > kChargesInDoubt) {
    char msg[120];
    std::snprintf(msg, sizeof msg, "%zu length charges in doubt, too many to check",
                  doubtful.size());
    *error = msg;
    doubtful.resize(kChargesInDoubt);
  }
  for (uint64_t subset = 0; subset < (uint64_t(1) << doubtful.size()); ++subset) {
    std::vector<MeterCharge> taken = forced;
    std::vector<MeterCharge> left = later;
    for (size_t k = 0; k < doubtful.size(); ++k)
      ((subset >> k) & 1 ? taken : left).push_back(doubtful[k]);
    sort_charges(&left);
    std::vector<size_t> order(taken.size());
    for (size_t k = 0; k < order.size(); ++k) order[k] = k;
    do {
      bool allowed = true;
      for (size_t i = 0; i < order.size() && allowed; ++i)
        for (size_t j = i + 1; j < order.size() && allowed; ++j)
          allowed = taken[order[j]].first + kHeldSpread >= taken[order[i]].first;
      if (!allowed) continue;
      MeterBranch next = b;
      next.waiting = left;
      for (size_t k : order) take_charge(next.cfg, next.state, taken[k]);
      add_branch(out, next);
    } while (taken.size() <= kOrderedLimit && std::next_permutation(order.begin(), order.end()));
  }
}

// Color one header in every meter state in doubt, keyed by twice the color plus the red drop
void PostModel::meter_colors(int meter, uint64_t issue, uint64_t ts, int length, int pre,
                             std::map<int, std::vector<MeterBranch>>* by_outcome,
                             std::set<int>* near_write, std::string* error) {
  size_t branches = 0;
  bool in_doubt = false;
  bool written = false;
  const size_t writes = meter_writes_[meter].size();
  for (const MeterBranch& branch : meters_[meter]) {
    std::vector<MeterBranch> seen;
    take_writes(meter, branch, issue, 0, writes, &seen);
    for (const MeterBranch& w : seen) {
      written = written || w.next_write != seen.front().next_write;
      std::vector<MeterBranch> charged;
      std::string charge_error;
      take_charges(w, issue, &charged, &in_doubt, &charge_error);
      if (!charge_error.empty()) *error = "meter " + std::to_string(meter) + " has " + charge_error;
      for (MeterBranch& next : charged) {
        const uint64_t time = next.state.time;
        const bool near = next.fresh && ts + kNearWrite >= time && ts <= time + kNearWrite;
        int color = DEF_COLOR_NONE;
        if (next.cfg.enable) color = meter_packet(next.cfg, next.state, ts, length, pre);
        const bool drop = color == DEF_COLOR_RED && next.cfg.drop_red;
        if (next.next_write >= writes) next.after = 0;
        if (next.state.time != time) next.fresh = false;
        if (near && next.cfg.enable) near_write->insert(2 * color + drop);
        if (add_branch(&(*by_outcome)[2 * color + drop], next)) ++branches;
      }
    }
  }
  most_branches = std::max(most_branches, branches);
  if (in_doubt) ++colored_in_doubt;
  if (written) ++written_in_flight;
  if (branches > kBranchLimit) {
    char msg[120];
    std::snprintf(msg, sizeof msg, "meter %d has %zu states in doubt, too many to follow", meter,
                  branches);
    *error = msg;
  }
}

// Keep the states after each header for the reads whose slots may come after it
void PostModel::keep_snapshot(int meter, uint64_t issue) {
  std::deque<Snapshot>& list = history_[meter];
  list.push_back({issue, meters_[meter]});
  uint64_t horizon = issue;
  for (const MeterRead& r : meter_reads_) {
    const uint64_t taken = r.taken == kOpen ? noted_ : r.taken;
    horizon = std::min(horizon, taken > reach_ ? taken - reach_ : 0);
  }
  while (list.size() >= 2 && list[1].issue <= horizon) list.pop_front();
}

void PostModel::apply(const PostOutcome& o, const PostRequest& req, const Hv& hv,
                      uint64_t issue, const FrameLength& frame) {
  if (o.meter >= 0) {
    meters_[o.meter] = o.branches;
    keep_snapshot(o.meter, issue);
    if (o.result.color != DEF_COLOR_NONE) {
      ++metered;
      ++colors[o.result.color];
    }
    if (o.meter_drop) ++meter_drops;
    if (o.near_write) ++near_write_time;
  }
  if (o.result.rss_v) ++rss_hashed;

  // Count a frame known at lookup now, and hold a longer one to its tlast
  const int bytes = std::min(frame.bytes, kLengthLimit);
  auto ended = ended_.find(frame.frame_id);
  if (known_length(frame, issue)) {
    if (!frame.ended) ++known_at_lookup;
    count(req, bytes, issue, issue);
  } else {
    Held h;
    h.req = req;
    h.result = issue + latency_;
    h.bytes = bytes;
    h.meter = o.meter;
    h.color = o.result.color;
    h.difference = bytes - static_cast<int>(hv_get(hv, DEF_HV_FRAME_LEN, 2));
    if (o.meter >= 0 || req.cnt_v[0] || req.cnt_v[1] || req.cnt_v[2] || req.cnt_v[3])
      ++held_updates;
    if (ended != ended_.end())
      release(frame.frame_id, h, ended->second);
    else
      held_[frame.frame_id] = h;
  }
  if (ended != ended_.end()) ended_.erase(ended);
}

void PostModel::frame_ended(int frame_id, uint64_t cycle) {
  auto it = held_.find(frame_id);
  if (it == held_.end()) {
    ended_[frame_id] = cycle;
    return;
  }
  const Held h = it->second;
  held_.erase(it);
  release(frame_id, h, cycle);
}

void PostModel::count(const PostRequest& req, int bytes, uint64_t earliest, uint64_t settled) {
  for (int b = 0; b < 4; ++b)
    if (req.cnt_v[b])
      counters_[b * kCounters + req.cnt[b]].hits.push_back({earliest, settled, bytes, false});
}

// A read or header accepted from A to A + 5 may or may not see a held update
void PostModel::release(int frame_id, const Held& h, uint64_t end_cycle) {
  const uint64_t first = std::max(end_cycle + kHeldDelay, h.result) + kHeldOffset - latency_;
  count(h.req, h.bytes, first - 1, first + kHeldSpread);
  if (h.meter < 0 || h.difference == 0) return;
  if (h.color != DEF_COLOR_GREEN && h.color != DEF_COLOR_YELLOW) return;
  ++corrections;

  // The charge comes after every header applied so far, so the kept states wait for it too
  const MeterCharge charge = {frame_id, h.color, h.difference, first};
  for (MeterBranch& b : meters_[h.meter]) {
    b.waiting.push_back(charge);
    sort_charges(&b.waiting);
  }
  for (Snapshot& snapshot : history_[h.meter])
    for (MeterBranch& b : snapshot.branches) {
      b.waiting.push_back(charge);
      sort_charges(&b.waiting);
    }
}

// Charge the buckets the packet took from, with tokens held between 0 and the burst size
bool PostModel::take_charge(const MeterConfig& cfg, MeterState& st, const MeterCharge& c) {
  if (!cfg.enable) return false;
  const int64_t charge = static_cast<int64_t>(c.difference) * (int64_t(1) << kTokenFraction);
  bool clipped = false;
  auto take = [&](uint64_t& tokens, uint32_t burst) {
    if (charge > 0 && tokens < static_cast<uint64_t>(charge)) {
      clipped = true;
      tokens = 0;
      return;
    }
    const int64_t cap = static_cast<int64_t>(burst) << kTokenFraction;
    tokens = static_cast<uint64_t>(std::min(static_cast<int64_t>(tokens) - charge, cap));
  };
  if (c.color == DEF_COLOR_GREEN) take(st.tc, cfg.cbs);
  take(st.tp, cfg.pbs);
  if (clipped && clipped_.insert(c.frame_id).second) ++clipped_corrections;
  return clipped;
}

void PostModel::counter_value(int bank, int index, uint64_t before, uint64_t* packets,
                              uint64_t* bytes) const {
  *packets = 0;
  *bytes = 0;
  auto it = counters_.find(bank * kCounters + index);
  if (it == counters_.end()) return;
  for (const Hit& h : it->second.hits)
    if (!h.cleared && h.settled < before) {
      ++*packets;
      *bytes += static_cast<uint64_t>(h.length);
    }
}

// A meter read in slot s shows the states after the last header accepted before s, with the
// meter's writes sent ahead of it taken and those behind it not
void PostModel::check_meter_read(const MeterRead& r, std::vector<std::string>* errors) {
  if (r.taken == kOpen) {
    errors->push_back("meter " + std::to_string(r.meter) +
                      " read completed without being taken from the ring");
    return;
  }
  ++meter_reads_checked;
  Bits got(256);
  got.set_bits(DEF_CPL_INFO, r.got, DEF_CPL_INFO, 256 - DEF_CPL_INFO);
  const std::deque<Snapshot>& list = history_[r.meter];
  std::vector<Bits> candidates;
  std::vector<std::string> texts;
  bool matched = false;
  const uint64_t earliest = r.taken + 1 > reach_ ? r.taken + 1 - reach_ : 0;
  for (uint64_t slot = earliest; slot + reach_ < r.completed; ++slot) {
    if (!update_slot(slot)) continue;
    const Snapshot* snapshot = nullptr;
    for (auto it = list.rbegin(); it != list.rend() && !snapshot; ++it)
      if (it->issue < slot) snapshot = &*it;
    if (!snapshot) {
      errors->push_back("meter " + std::to_string(r.meter) +
                        " read: the states before its slot are no longer kept");
      return;
    }
    for (const MeterBranch& b : snapshot->branches) {
      if (b.next_write > r.writes_before) continue;
      std::vector<MeterBranch> seen;
      take_writes(r.meter, b, slot, r.writes_before, r.writes_before, &seen);
      for (const MeterBranch& w : seen) {
        std::vector<MeterBranch> charged;
        bool in_doubt = false;
        std::string charge_error;
        take_charges(w, slot, &charged, &in_doubt, &charge_error);
        if (!charge_error.empty()) errors->push_back("meter read has " + charge_error);
        for (const MeterBranch& c : charged) {
          const Bits want = meter_read_bits(c.cfg, c.state, r.config);
          if (std::find(candidates.begin(), candidates.end(), want) != candidates.end()) continue;
          candidates.push_back(want);
          texts.push_back(meter_text(c.cfg, c.state, r.config));
          if (want == got && !matched) {
            matched = true;
            last_meter_config = r.config;
            last_meter_cfg = c.cfg;
            last_meter_state = c.state;
            if (!r.config) bucket_reads.push_back({r.meter, c.state});
          }
        }
      }
    }
  }
  if (candidates.size() > 1) ++meter_reads_in_doubt;
  if (matched) return;

  // Report the read as the block gave it
  MeterConfig cfg;
  MeterState st;
  cfg.enable = got.get(DEF_CPL_MTR_ENABLE, 1);
  cfg.aware = got.get(DEF_CPL_MTR_AWARE, 1);
  cfg.drop_red = got.get(DEF_CPL_MTR_DROP, 1);
  if (r.config) {
    cfg.cir = static_cast<uint32_t>(got.get(DEF_CPL_MTR_CIR, 32));
    cfg.pir = static_cast<uint32_t>(got.get(DEF_CPL_MTR_PIR, 32));
    cfg.cbs = static_cast<uint32_t>(got.get(DEF_CPL_MTR_CBS, 32));
    cfg.pbs = static_cast<uint32_t>(got.get(DEF_CPL_MTR_PBS, 32));
  } else {
    st.tc = got.get(DEF_CPL_MTR_TC, kTokenBits);
    st.tp = got.get(DEF_CPL_MTR_TP, kTokenBits);
    st.time = got.get(DEF_CPL_MTR_TIME, 64);
  }
  std::string text = meter_text(cfg, st, r.config);
  if (!cfg.enable) text = got.any() ? "enable 0 with fields set: " + got.hex() : "unconfigured";
  else if (got != meter_read_bits(cfg, st, r.config)) text += ", other bits set: " + got.hex();
  std::string want;
  for (size_t i = 0; i < texts.size() && i < 4; ++i) want += (i ? "\n    or    " : "") + texts[i];
  if (texts.size() > 4) want += "\n    or " + std::to_string(texts.size() - 4) + " more";
  if (texts.empty()) want = "no state (no update slot between its take and its completion)";
  char head[160];
  std::snprintf(head, sizeof head, "meter %d %s read (tag %d, completed in cycle %llu) mismatch",
                r.meter, r.config ? "configuration" : "bucket", r.tag,
                static_cast<unsigned long long>(r.completed));
  errors->push_back(std::string(head) + "\n    expected " + want + "\n    got      " + text);
}

void PostModel::settle(uint64_t first_unchecked, std::vector<std::string>* errors) {
  if (!problem_.empty()) {
    errors->push_back(problem_);
    problem_.clear();
  }
  while (!meter_reads_.empty() && meter_reads_.front().completed <= first_unchecked) {
    const MeterRead r = meter_reads_.front();
    meter_reads_.erase(meter_reads_.begin());
    check_meter_read(r, errors);
  }

  while (!reads_.empty() && reads_.front().high <= first_unchecked) {
    const Read r = reads_.front();
    reads_.erase(reads_.begin());
    ++reads_checked;
    std::vector<Hit>& hits = counters_[r.bank * kCounters + r.index].hits;
    uint64_t matched = kOpen;
    uint64_t chosen = 0;
    bool too_many = false;
    std::vector<size_t> doubtful;
    uint64_t low_packets = 0;
    uint64_t high_packets = 0;
    uint64_t low_bytes = 0;
    uint64_t high_bytes = 0;
    for (size_t i = 0; i < r.slots.size() && matched == kOpen && !too_many; ++i) {
      const uint64_t slot = r.slots[i];
      uint64_t packets;
      uint64_t bytes;
      counter_value(r.bank, r.index, slot, &packets, &bytes);
      doubtful.clear();
      for (size_t k = 0; k < hits.size(); ++k)
        if (!hits[k].cleared && hits[k].earliest < slot && slot <= hits[k].settled)
          doubtful.push_back(k);
      if (i == 0) {
        low_packets = packets;
        low_bytes = bytes;
      }
      high_packets = packets + doubtful.size();
      high_bytes = bytes;
      for (size_t k : doubtful) high_bytes += static_cast<uint64_t>(hits[k].length);
      too_many = doubtful.size() > kDoubtfulLimit;

      // Try every set of the held updates that the read may include
      for (uint64_t subset = 0; !too_many && subset < (uint64_t(1) << doubtful.size()); ++subset) {
        uint64_t p = packets;
        uint64_t b = bytes;
        for (size_t k = 0; k < doubtful.size(); ++k)
          if ((subset >> k) & 1) {
            ++p;
            b += static_cast<uint64_t>(hits[doubtful[k]].length);
          }
        if (p == r.packets && b == r.bytes) {
          matched = slot;
          chosen = subset;
          break;
        }
      }
    }
    if (matched == kOpen) {
      char msg[300];
      std::snprintf(msg, sizeof msg,
                    "counter %d/%d read (tag %d) gave %llu packets %llu bytes, expected %llu to "
                    "%llu packets and %llu to %llu bytes over %zu update slots%s",
                    r.bank, r.index, r.tag, static_cast<unsigned long long>(r.packets),
                    static_cast<unsigned long long>(r.bytes),
                    static_cast<unsigned long long>(low_packets),
                    static_cast<unsigned long long>(high_packets),
                    static_cast<unsigned long long>(low_bytes),
                    static_cast<unsigned long long>(high_bytes), r.slots.size(),
                    too_many ? ", with too many held updates in doubt to check" : "");
      errors->push_back(msg);
      continue;
    }
    if (!doubtful.empty()) ++reads_in_doubt;
    if (r.clear) {
      for (Hit& h : hits)
        if (h.settled < matched) h.cleared = true;
      for (size_t k = 0; k < doubtful.size(); ++k)
        if ((chosen >> k) & 1) hits[doubtful[k]].cleared = true;
    }
  }
}
