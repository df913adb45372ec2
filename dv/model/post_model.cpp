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

uint64_t add_capped(uint64_t tokens, uint32_t rate, uint64_t elapsed, uint32_t burst) {
  const unsigned __int128 sum =
      static_cast<unsigned __int128>(tokens) + static_cast<unsigned __int128>(rate) * elapsed;
  const unsigned __int128 cap = static_cast<unsigned __int128>(burst) << kTokenFraction;
  return static_cast<uint64_t>(std::min(sum, cap));
}

bool is_post_write(int opcode) {
  return opcode == DEF_OP_MTR_CONFIG || opcode == DEF_OP_RSS_KEY || opcode == DEF_OP_RSS_TABLE;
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
  writes_.clear();
  folded_ = 0;
  read_low_.clear();
  reads_.clear();
  counters_.clear();
  rss_.assign(kRssContexts, RssContext());
  meter_cfg_.assign(kMeters, MeterConfig());
  meters_.assign(kMeters, std::vector<MeterBranch>(1));
  clipped_.clear();
  ended_.clear();
  held_.clear();
  for (uint32_t& d : dscp_color) d = 0;
}

void PostModel::note_command(const Command& c, uint64_t cycle) {
  if (c.expected.status != DEF_ST_OK) return;
  if (c.opcode == DEF_OP_CNT_READ) read_low_[c.tag] = cycle;
  if (is_post_write(c.opcode)) writes_.push_back({c.tag, c.opcode, c.beats, cycle, kOpen, false, 0});
}

bool PostModel::on_completion(const Command& c, const Bits& got, uint64_t cycle,
                              int next_position, uint64_t time_ns) {
  const bool ok = got.get(DEF_CPL_STATUS, 8) == DEF_ST_OK;
  if (is_post_write(c.opcode)) {
    for (size_t i = folded_; i < writes_.size(); ++i) {
      Write& w = writes_[i];
      if (w.done || w.tag != c.tag) continue;
      w.done = true;
      w.high = cycle;
      w.time_ns = time_ns;
      if (!ok) w.opcode = 0;
      return false;
    }
    if (ok) writes_.push_back({c.tag, c.opcode, c.beats, cycle, cycle, true, time_ns});
    return false;
  }
  if (c.opcode != DEF_OP_CNT_READ) return false;
  uint64_t low = reset_cycle_;
  auto it = read_low_.find(c.tag);
  if (it != read_low_.end()) {
    low = std::max(low, it->second > latency_ ? it->second - latency_ : 0);
    read_low_.erase(it);
  }
  if (!ok) return false;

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
  return true;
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

// Take in every write that landed before the header's update slot for certain
void PostModel::fold(uint64_t issue) {
  while (folded_ < writes_.size() && writes_[folded_].done && writes_[folded_].high < issue) {
    const Write& w = writes_[folded_++];
    if (w.opcode != DEF_OP_MTR_CONFIG) {
      apply_write(w, &rss_);
      continue;
    }
    const Bits& h = w.beats[0];
    const int m = static_cast<int>(h.get(64, 10));
    MeterConfig& cfg = meter_cfg_[m];
    cfg.aware = h.get(80, 1);
    cfg.drop_red = h.get(81, 1);
    cfg.enable = h.get(82, 1);
    cfg.cir = static_cast<uint32_t>(w.beats[1].get(0, 32));
    cfg.pir = static_cast<uint32_t>(w.beats[1].get(32, 32));
    cfg.cbs = static_cast<uint32_t>(w.beats[1].get(64, 32));
    cfg.pbs = static_cast<uint32_t>(w.beats[1].get(96, 32));
    MeterBranch fresh;
    fresh.state.tc = static_cast<uint64_t>(cfg.cbs) << kTokenFraction;
    fresh.state.tp = static_cast<uint64_t>(cfg.pbs) << kTokenFraction;
    fresh.state.time = w.time_ns;
    configure_branches(m, fresh, w.low, w.high);
  }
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
    if (w.opcode == DEF_OP_MTR_CONFIG && req.mtr_v &&
        static_cast<int>(w.beats[0].get(64, 10)) == req.mtr) {
      char msg[120];
      std::snprintf(msg, sizeof msg, "meter %d is used while its configuration is in flight",
                    req.mtr);
      *error = msg;
    }
    if (rss && (w.opcode == DEF_OP_RSS_KEY || w.opcode == DEF_OP_RSS_TABLE) &&
        static_cast<int>(w.beats[0].get(64, 6)) == req.rss_context) {
      std::vector<RssContext> all(kRssContexts);
      all[req.rss_context] = seen.back();
      apply_write(w, &all);
      seen.push_back(all[req.rss_context]);
    }
  }

  // Meter colors, each with the meter states that give it
  std::map<int, std::vector<MeterBranch>> by_color;
  const bool metered = req.mtr_v && meter_cfg_[req.mtr].enable;
  if (metered) {
    int length = static_cast<int>(hv_get(hv, DEF_HV_FRAME_LEN, 2));
    if (known_length(frame, issue)) length = std::min(frame.bytes, kLengthLimit);
    meter_colors(req.mtr, issue, ts, length, pre_color(hv), &by_color, error);
  } else {
    by_color[DEF_COLOR_NONE];
  }

  std::vector<PostOutcome> out;
  for (auto& entry : by_color) {
    const int color = entry.first;
    const bool drop = metered && color == DEF_COLOR_RED && meter_cfg_[req.mtr].drop_red;
    const size_t options = rss ? seen.size() : 1;
    for (size_t k = 0; k < options; ++k) {
      PostOutcome o;
      o.meter = metered ? req.mtr : -1;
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
      out.push_back(o);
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

// A charge placed after the configuration's update slot is taken by the new buckets, and one
// placed before it is lost with the old ones
void PostModel::configure_branches(int meter, const MeterBranch& fresh, uint64_t low,
                                   uint64_t high) {
  std::vector<MeterBranch> out;
  for (const MeterBranch& branch : meters_[meter]) {
    std::vector<MeterCharge> kept;
    std::vector<MeterCharge> doubtful;
    for (const MeterCharge& c : branch.waiting) {
      if (c.first > high)
        kept.push_back(c);
      else if (c.first + kHeldSpread >= low)
        doubtful.push_back(c);
    }
    doubtful.resize(std::min(doubtful.size(), kChargesInDoubt));
    for (uint64_t subset = 0; subset < (uint64_t(1) << doubtful.size()); ++subset) {
      MeterBranch next = fresh;
      next.waiting = kept;
      for (size_t k = 0; k < doubtful.size(); ++k)
        if ((subset >> k) & 1) next.waiting.push_back(doubtful[k]);
      std::sort(next.waiting.begin(), next.waiting.end(),
                [](const MeterCharge& x, const MeterCharge& y) { return x.first < y.first; });
      bool known = false;
      for (const MeterBranch& b : out) {
        bool same = b.waiting.size() == next.waiting.size();
        for (size_t k = 0; same && k < b.waiting.size(); ++k)
          same = b.waiting[k].frame_id == next.waiting[k].frame_id;
        known = known || same;
      }
      if (!known) out.push_back(next);
    }
  }
  meters_[meter] = out;
}

// Color one header in every meter state in doubt. A charge placed wholly before the header's
// acceptance has been taken, one placed wholly after it has not, and any set of the others may
// have been taken.
void PostModel::meter_colors(int meter, uint64_t issue, uint64_t ts, int length, int pre,
                             std::map<int, std::vector<MeterBranch>>* by_color,
                             std::string* error) {
  const MeterConfig& cfg = meter_cfg_[meter];
  size_t branches = 0;
  bool in_doubt = false;
  for (const MeterBranch& branch : meters_[meter]) {
    std::vector<MeterCharge> forced;
    std::vector<MeterCharge> doubtful;
    std::vector<MeterCharge> later;
    for (const MeterCharge& c : branch.waiting) {
      if (c.first + kHeldSpread < issue)
        forced.push_back(c);
      else if (c.first <= issue)
        doubtful.push_back(c);
      else
        later.push_back(c);
    }
    in_doubt = in_doubt || !doubtful.empty();
    if (doubtful.size() > kChargesInDoubt) {
      char msg[120];
      std::snprintf(msg, sizeof msg, "meter %d has %zu length charges in doubt, too many to check",
                    meter, doubtful.size());
      *error = msg;
      doubtful.resize(kChargesInDoubt);
    }

    // Take the forced charges and each set of the doubtful ones, in every order their
    // placements allow, because a clipped bucket makes the order matter
    for (uint64_t subset = 0; subset < (uint64_t(1) << doubtful.size()); ++subset) {
      std::vector<MeterCharge> taken = forced;
      std::vector<MeterCharge> left = later;
      for (size_t k = 0; k < doubtful.size(); ++k)
        ((subset >> k) & 1 ? taken : left).push_back(doubtful[k]);
      std::sort(left.begin(), left.end(),
                [](const MeterCharge& x, const MeterCharge& y) { return x.first < y.first; });
      std::vector<size_t> order(taken.size());
      for (size_t k = 0; k < order.size(); ++k) order[k] = k;
      do {
        bool allowed = true;
        for (size_t i = 0; i < order.size() && allowed; ++i)
          for (size_t j = i + 1; j < order.size() && allowed; ++j)
            allowed = taken[order[j]].first + kHeldSpread >= taken[order[i]].first;
        if (!allowed) continue;
        MeterBranch next;
        next.state = branch.state;
        next.waiting = left;
        for (size_t k : order) take_charge(meter, next.state, taken[k]);
        const int color = meter_packet(cfg, next.state, ts, length, pre);
        std::vector<MeterBranch>& list = (*by_color)[color];
        bool known = false;
        for (const MeterBranch& b : list) {
          bool same = b.state.tc == next.state.tc && b.state.tp == next.state.tp &&
                      b.state.time == next.state.time && b.waiting.size() == next.waiting.size();
          for (size_t k = 0; same && k < b.waiting.size(); ++k)
            same = b.waiting[k].frame_id == next.waiting[k].frame_id;
          if (same) {
            known = true;
            break;
          }
        }
        if (!known) {
          list.push_back(next);
          ++branches;
        }
      } while (taken.size() <= kOrderedLimit && std::next_permutation(order.begin(), order.end()));
    }
  }
  most_branches = std::max(most_branches, branches);
  if (in_doubt) ++colored_in_doubt;
  if (branches > kBranchLimit) {
    char msg[120];
    std::snprintf(msg, sizeof msg, "meter %d has %zu states in doubt, too many to follow", meter,
                  branches);
    *error = msg;
  }
}

void PostModel::apply(const PostOutcome& o, const PostRequest& req, const Hv& hv,
                      uint64_t issue, const FrameLength& frame) {
  if (o.meter >= 0) {
    meters_[o.meter] = o.branches;
    ++metered;
    ++colors[o.result.color];
    if (o.result.color == DEF_COLOR_RED && meter_cfg_[o.meter].drop_red) ++meter_drops;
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
  for (MeterBranch& b : meters_[h.meter]) {
    b.waiting.push_back({frame_id, h.color, h.difference, first});
    std::sort(b.waiting.begin(), b.waiting.end(),
              [](const MeterCharge& x, const MeterCharge& y) { return x.first < y.first; });
  }
}

// Charge the buckets the packet took from, with tokens held between 0 and the burst size
bool PostModel::take_charge(int meter, MeterState& st, const MeterCharge& c) {
  const MeterConfig& cfg = meter_cfg_[meter];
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

void PostModel::settle(uint64_t first_unchecked, std::vector<std::string>* errors) {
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
