// Transaction-level reference model

#include "ref_model.h"

#include <algorithm>
#include <cstdio>

#include "crc.h"
#include "dfc_defs.h"

namespace {

const FieldInfo kFields[F_COUNT] = {
    {"outer_etype", 16, DEF_CLSW_ETYPE, -1},
    {"outer_proto", 8, DEF_CLSW_PROTO, -1},
    {"outer_dscp", 6, DEF_CLSW_DSCP, -1},
    {"inner_etype", 16, DEF_CLSW_ETYPE, -1},
    {"inner_proto", 8, DEF_CLSW_PROTO, -1},
    {"inner_dscp", 6, DEF_CLSW_DSCP, -1},
    {"ipv4_src", 32, DEF_CLSW_ADDR, -1},
    {"ipv4_dst", 32, DEF_CLSW_ADDR, -1},
    {"ipv6_src", 128, DEF_CLSW_ADDR, -1},
    {"ipv6_dst", 128, DEF_CLSW_ADDR, -1},
    {"tunnel_id", 32, DEF_CLSW_TUN, -1},
    {"tunnel_dst", 128, DEF_CLSW_TUN, -1},
    {"sport", 16, 0, DEF_SFV_SPORT},
    {"dport", 16, 0, DEF_SFV_DPORT},
    {"tcp_flags", 8, 0, DEF_SFV_TCPFLAGS},
    {"icmp_type", 8, 0, DEF_SFV_ICMPTYPE},
    {"icmp_code", 8, 0, DEF_SFV_ICMPCODE},
    {"l4_type", 8, 0, DEF_SFV_L4TYPE},
    {"l3_info", 8, 0, DEF_SFV_L3INFO},
    {"parse_flags", 16, 0, DEF_SFV_PFLAGS},
    {"tunnel_type", 8, 0, DEF_SFV_TUN_TYPE},
    {"outer_dport", 16, 0, DEF_SFV_O_DPORT},
    {"outer_l4_type", 8, 0, DEF_SFV_O_L4TYPE},
    {"outer_l3_info", 8, 0, DEF_SFV_O_L3INFO},
};

U128 shift_right(U128 v, int n) {
  if (n <= 0) return v;
  if (n >= 128) return U128{};
  if (n >= 64) return U128{0, v.hi >> (n - 64)};
  return U128{v.hi >> n, (v.lo >> n) | (v.hi << (64 - n))};
}

int innermost(const Hv& hv) {
  return (hv_pflags(hv) >> DEF_PF_TUNNEL) & 1u ? DEF_HV_INNER : DEF_HV_OUTER;
}

}  // namespace

const FieldInfo& field_info(Field f) { return kFields[f]; }
bool is_class_field(Field f) { return f < kLpmTables; }

U128 u128(uint64_t lo) { return U128{0, lo}; }

U128 u128_bytes(const uint8_t* be, int n) {
  U128 v;
  for (int i = 0; i < n; ++i) {
    v.hi = (v.hi << 8) | (v.lo >> 56);
    v.lo = (v.lo << 8) | be[i];
  }
  return v;
}

bool prefix_match(const U128& value, const U128& prefix, int len, int width) {
  if (len == 0) return true;
  return shift_right(value, width - len) == shift_right(prefix, width - len);
}

bool field_value(const Hv& hv, Field f, U128* out) {
  const int ib = innermost(hv);
  const uint16_t pf = hv_pflags(hv);
  const bool tunnel = (pf >> DEF_PF_TUNNEL) & 1u;
  switch (f) {
    case F_O_ETYPE: *out = u128(hv_get(hv, DEF_HV_OUTER + DEF_L_ETYPE, 2)); return true;
    case F_O_PROTO: *out = u128(hv[DEF_HV_OUTER + DEF_L_PROTO]); return true;
    case F_O_DSCP: *out = u128(hv[DEF_HV_OUTER + DEF_L_TOS] >> 2); return true;
    case F_I_ETYPE: *out = u128(hv_get(hv, DEF_HV_INNER + DEF_L_ETYPE, 2)); return true;
    case F_I_PROTO: *out = u128(hv[DEF_HV_INNER + DEF_L_PROTO]); return true;
    case F_I_DSCP: *out = u128(hv[DEF_HV_INNER + DEF_L_TOS] >> 2); return true;
    case F_V4_SRC:
    case F_V4_DST: {
      if (!((hv[ib + DEF_L_L3INFO] >> DEF_L3I_IPV4) & 1u)) return false;
      const int off = ib + (f == F_V4_SRC ? DEF_L_SRC : DEF_L_DST) + 12;
      *out = u128(hv_get(hv, off, 4));
      return true;
    }
    case F_V6_SRC:
    case F_V6_DST: {
      if (!((hv[ib + DEF_L_L3INFO] >> DEF_L3I_IPV6) & 1u)) return false;
      const int off = ib + (f == F_V6_SRC ? DEF_L_SRC : DEF_L_DST);
      *out = u128_bytes(&hv[off], 16);
      return true;
    }
    case F_TUN_ID:
      if (!tunnel) return false;
      *out = u128(hv_get(hv, DEF_HV_TUN_ID, 4));
      return true;
    case F_TUN_DST:
      if (!tunnel) return false;
      *out = u128_bytes(&hv[DEF_HV_OUTER + DEF_L_DST], 16);
      return true;
    case F_SPORT: *out = u128(hv_get(hv, ib + DEF_L_SPORT, 2)); return true;
    case F_DPORT: *out = u128(hv_get(hv, ib + DEF_L_DPORT, 2)); return true;
    case F_TCPFLAGS: *out = u128(hv[ib + DEF_L_TCPFLAGS]); return true;
    case F_ICMPTYPE: *out = u128(hv[ib + DEF_L_ICMPTYPE]); return true;
    case F_ICMPCODE: *out = u128(hv[ib + DEF_L_ICMPCODE]); return true;
    case F_L4TYPE: *out = u128(hv[ib + DEF_L_L4TYPE]); return true;
    case F_L3INFO: *out = u128(hv[ib + DEF_L_L3INFO]); return true;
    case F_PFLAGS: *out = u128(pf); return true;
    case F_TUN_TYPE: *out = u128(hv[DEF_HV_TUN_TYPE]); return true;
    case F_O_DPORT: *out = u128(hv_get(hv, DEF_HV_OUTER + DEF_L_DPORT, 2)); return true;
    case F_O_L4TYPE: *out = u128(hv[DEF_HV_OUTER + DEF_L_L4TYPE]); return true;
    case F_O_L3INFO: *out = u128(hv[DEF_HV_OUTER + DEF_L_L3INFO]); return true;
    default: return false;
  }
}

Action queue_action(int queue) {
  Action a;
  a.fate = DEF_FATE_QUEUE;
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

Pred pred_prefix(Field f, U128 value, int length) {
  Pred p;
  p.field = f;
  p.kind = P_PREFIX;
  p.value = value;
  p.length = length;
  return p;
}

Pred pred_value(Field f, uint64_t value, uint64_t mask) {
  Pred p;
  p.field = f;
  p.kind = P_VALMASK;
  p.value = u128(value);
  p.mask = mask;
  return p;
}

Pred pred_range(Field f, uint64_t low, uint64_t high) {
  Pred p;
  p.field = f;
  p.kind = P_RANGE;
  p.low = low;
  p.high = high;
  return p;
}

bool pred_holds(const Pred& p, const Hv& hv) {
  U128 v;
  if (!field_value(hv, p.field, &v)) return false;
  switch (p.kind) {
    case P_PREFIX: return prefix_match(v, p.value, p.length, field_info(p.field).width);
    case P_VALMASK: return (v.lo & p.mask) == (p.value.lo & p.mask);
    default: return v.lo >= p.low && v.lo <= p.high;
  }
}

Bits Action::bits() const {
  Bits b(96);
  b.set(DEF_ACT_FATE, 2, fate);
  b.set(DEF_ACT_QUEUE, DEF_ACT_QUEUE_W, queue);
  b.set(DEF_ACT_MARK_V, 1, mark_v);
  b.set(DEF_ACT_MARK, 32, mark);
  b.set(DEF_ACT_JUMP_V, 1, jump_v);
  b.set(DEF_ACT_JUMP_STAGE, 2, jump_stage);
  b.set(DEF_ACT_JUMP_GROUP, 4, jump_group);
  b.set(DEF_ACT_CNT_V, 1, cnt_v);
  b.set(DEF_ACT_CNT, DEF_ACT_CNT_W, cnt);
  b.set(DEF_ACT_MTR_V, 1, mtr_v);
  b.set(DEF_ACT_MTR, DEF_ACT_MTR_W, mtr);
  b.set(DEF_ACT_EDIT_V, 1, edit_v);
  b.set(DEF_ACT_EDIT, DEF_ACT_EDIT_W, edit);
  return b;
}

Action Action::from_bits(const Bits& b, int lo) {
  Action a;
  a.fate = static_cast<int>(b.get(lo + DEF_ACT_FATE, 2));
  a.queue = static_cast<int>(b.get(lo + DEF_ACT_QUEUE, DEF_ACT_QUEUE_W));
  a.mark_v = b.get(lo + DEF_ACT_MARK_V, 1);
  a.mark = static_cast<uint32_t>(b.get(lo + DEF_ACT_MARK, 32));
  a.jump_v = b.get(lo + DEF_ACT_JUMP_V, 1);
  a.jump_stage = static_cast<int>(b.get(lo + DEF_ACT_JUMP_STAGE, 2));
  a.jump_group = static_cast<int>(b.get(lo + DEF_ACT_JUMP_GROUP, 4));
  a.cnt_v = b.get(lo + DEF_ACT_CNT_V, 1);
  a.cnt = static_cast<int>(b.get(lo + DEF_ACT_CNT, DEF_ACT_CNT_W));
  a.mtr_v = b.get(lo + DEF_ACT_MTR_V, 1);
  a.mtr = static_cast<int>(b.get(lo + DEF_ACT_MTR, DEF_ACT_MTR_W));
  a.edit_v = b.get(lo + DEF_ACT_EDIT_V, 1);
  a.edit = static_cast<int>(b.get(lo + DEF_ACT_EDIT, DEF_ACT_EDIT_W));
  return a;
}

std::vector<uint8_t> exact_bytes(const std::vector<ExField>& tmpl, const Hv& hv) {
  std::vector<uint8_t> out;
  for (const ExField& f : tmpl)
    for (int i = 0; i < f.bytes; ++i) out.push_back(hv[f.offset + i] & f.mask);
  return out;
}

Bits Result::bits() const {
  Bits b(128);
  b.set(DEF_RES_RSS_HASH, 32, rss_hash);
  b.set(DEF_RES_MARK, 32, mark);
  b.set(DEF_RES_SEQ, 16, seq);
  b.set(DEF_RES_QUEUE, 12, queue);
  b.set(DEF_RES_FATE, 2, fate);
  b.set(DEF_RES_COLOR, 2, color);
  b.set(DEF_RES_EDIT, 12, edit);
  b.set(DEF_RES_EDIT_V, 1, edit_v);
  b.set(DEF_RES_MARK_V, 1, mark_v);
  b.set(DEF_RES_RSS_V, 1, rss_v);
  b.set(DEF_RES_PORT, 1, port);
  b.set(DEF_RES_FLAGS, 8, flags);
  b.set(DEF_RES_EPOCH, 1, epoch);
  return b;
}

Result Result::from_bits(const Bits& b) {
  Result r;
  r.rss_hash = static_cast<uint32_t>(b.get(DEF_RES_RSS_HASH, 32));
  r.mark = static_cast<uint32_t>(b.get(DEF_RES_MARK, 32));
  r.seq = static_cast<int>(b.get(DEF_RES_SEQ, 16));
  r.queue = static_cast<int>(b.get(DEF_RES_QUEUE, 12));
  r.fate = static_cast<int>(b.get(DEF_RES_FATE, 2));
  r.color = static_cast<int>(b.get(DEF_RES_COLOR, 2));
  r.edit = static_cast<int>(b.get(DEF_RES_EDIT, 12));
  r.edit_v = b.get(DEF_RES_EDIT_V, 1);
  r.mark_v = b.get(DEF_RES_MARK_V, 1);
  r.rss_v = b.get(DEF_RES_RSS_V, 1);
  r.port = static_cast<int>(b.get(DEF_RES_PORT, 1));
  r.flags = static_cast<int>(b.get(DEF_RES_FLAGS, 8));
  r.epoch = static_cast<int>(b.get(DEF_RES_EPOCH, 1));
  return r;
}

std::string Result::str() const {
  char s[200];
  std::snprintf(s, sizeof s,
                "port %d seq %d fate %d queue %d mark %s0x%x edit %s%d flags 0x%02x epoch %d "
                "color %d rss %s0x%x",
                port, seq, fate, queue, mark_v ? "" : "-", mark, edit_v ? "" : "-", edit, flags,
                epoch, color, rss_v ? "" : "-", rss_hash);
  return s;
}

Result classify(const RuleSet& rules, int stages, const Hv& hv, bool frame_error, int port,
                const PortCfg& cfg, int seq, int epoch, bool parse_error, bool len_est,
                PostRequest* post) {
  PostRequest unused;
  if (!post) post = &unused;
  *post = PostRequest();
  Result r;
  r.port = port;
  r.seq = seq & 0xFFFF;
  r.epoch = epoch;
  if (frame_error) r.flags |= 1 << DEF_RF_FRAME_ERR;
  if (parse_error) r.flags |= 1 << DEF_RF_PARSE_ERR;
  if (len_est) r.flags |= 1 << DEF_RF_LEN_EST;
  if ((hv_pflags(hv) >> DEF_PF_TUNNEL) & 1u) r.flags |= 1 << DEF_RF_TUNNEL;
  if (frame_error) {
    r.fate = DEF_RFATE_DROP;
    return r;
  }

  // Walk the stages, merging each stage's action
  bool active = true;
  int stage = 0;
  int group = cfg.start_group;
  int fate = DEF_FATE_NONE;
  int queue = 0;
  for (int s = 0; s < stages; ++s) {
    if (!active || stage != s) continue;
    const GroupState& g = rules.stages[s][group];
    const Action* act = nullptr;
    int hit = kHitExact;
    if (g.exact_enabled) {
      auto it = g.flows.find(exact_bytes(g.ex_template, hv));
      if (it != g.flows.end()) act = &it->second;
    }
    if (!act) {
      hit = kHitWildcard;
      for (const WildcardRule& rule : g.rules) {
        bool all = true;
        for (const Pred& p : rule.preds)
          if (!pred_holds(p, hv)) {
            all = false;
            break;
          }
        if (all) {
          act = &rule.action;
          break;
        }
      }
    }
    if (!act) {
      hit = kHitDefault;
      act = &g.default_action;
    }
    ++post->lookups;
    post->group[s] = group;
    post->hit[s] = hit;

    if (act->fate != DEF_FATE_NONE) {
      fate = act->fate;
      queue = act->queue;
    }
    if (act->mark_v) {
      r.mark_v = true;
      r.mark = act->mark;
    }
    if (act->edit_v) {
      r.edit_v = true;
      r.edit = act->edit;
    }
    if (act->cnt_v) {
      const int bank = (act->cnt >> 12) & 3;
      post->cnt_v[bank] = true;
      post->cnt[bank] = act->cnt & 0xFFF;
    }
    if (act->mtr_v) {
      post->mtr_v = true;
      post->mtr = act->mtr;
    }
    if (act->fate == DEF_FATE_DROP) {
      active = false;
    } else if (act->jump_v) {
      stage = act->jump_stage;
      group = act->jump_group;
    } else {
      active = false;
    }
  }

  // Fate and queue as the result gives them
  switch (fate) {
    case DEF_FATE_NONE:
      r.fate = DEF_RFATE_PASS;
      r.queue = cfg.default_queue;
      break;
    case DEF_FATE_DROP: r.fate = DEF_RFATE_DROP; break;
    case DEF_FATE_QUEUE:
      r.fate = DEF_RFATE_QUEUE;
      r.queue = queue;
      break;
    default:
      r.fate = DEF_RFATE_RSS;
      post->rss_context = queue & 0x3F;
      break;
  }
  return r;
}

Bits Completion::bits() const {
  Bits b(256);
  b.set(DEF_CPL_OPCODE, 8, opcode);
  b.set(DEF_CPL_STATUS, 8, status);
  b.set(DEF_CPL_TAG, 16, tag);
  b.set(DEF_CPL_INFO, 32, info);
  return b;
}

std::string Completion::str() const {
  char s[100];
  std::snprintf(s, sizeof s, "opcode 0x%02x status %d tag %d info 0x%x", opcode, status, tag,
                info);
  return s;
}

Sizes full_sizes(bool receive) {
  Sizes s;
  if (!receive) {
    s.wc_rules = 512;
    s.ex_buckets = 512;
  }
  return s;
}

CoreModel::CoreModel(bool receive, int stages, const Sizes& sizes)
    : receive_(receive),
      stages_(stages),
      wc_rules_(sizes.wc_rules),
      ex_buckets_(sizes.ex_buckets),
      sizes_(sizes) {
  reset();
}

void CoreModel::reset() {
  active_ = 0;
  for (auto& t : lpm_)
    for (Vis& v : t) v = Vis{};
  for (auto& t : rng_)
    for (Vis& v : t) v = Vis{};
  st_.assign(stages_, StageState(ex_buckets_));
  for (StageState& s : st_) {
    s.wc.assign(segments(), std::array<Vis, 64>{});
    for (int e = 0; e < 2; ++e) {
      s.map[e].resize(segments());
      for (int i = 0; i < segments(); ++i) s.map[e][i] = i;
    }
  }
  last_insert_ = MoverOutcome{};
  cmd_done = 0;
  for (uint32_t& c : cmd_err) c = 0;
  commits = 0;
  ex_refused = 0;
  stash_high = 0;
  irq_set = 0;
}

int CoreModel::bucket(int table, const Bits& key) const {
  uint8_t bytes[40];
  for (int j = 0; j < 40; ++j) bytes[j] = key.byte(39 - j);
  const uint32_t crc = table == 0 ? crc32_ieee(bytes, 40) : crc32_castagnoli(bytes, 40);
  return static_cast<int>(crc & static_cast<uint32_t>(ex_buckets_ - 1));
}

int CoreModel::stash_used() const {
  int n = 0;
  for (const StageState& s : st_) n += s.exact.stash_used();
  return n;
}

int CoreModel::stash_used(int stage) const {
  return stage < stages_ ? st_[stage].exact.stash_used() : 0;
}

MoverOutcome CoreModel::probe_insert(int stage, const Bits& key) const {
  MoverTable copy = st_[stage].exact;
  return copy.insert(static_cast<int64_t>(st_[stage].keys.size()), bucket(0, key), bucket(1, key),
                     static_cast<uint8_t>(1u << (1 - active_)));
}

bool CoreModel::action_ok(const Action& a, int stage) const {
  if (a.jump_v && (a.jump_stage <= stage || a.jump_stage >= stages_)) return false;
  if (a.fate == DEF_FATE_RSS && a.queue >= sizes_.rss_contexts) return false;
  if (receive_ && a.cnt_v && (a.cnt >> 12) != stage) return false;
  if (a.cnt_v && (a.cnt & 0xFFF) >= sizes_.counters) return false;
  if (a.mtr_v && a.mtr >= sizes_.meters) return false;
  return true;
}

Completion CoreModel::execute(const std::vector<Bits>& beats, bool last_ok, int actual_beats) {
  if (actual_beats < 0) actual_beats = static_cast<int>(beats.size());
  Completion c = run(beats, actual_beats, last_ok);
  ++cmd_done;
  if (c.status) {
    ++cmd_err[c.status];
    irq_set |= 1u << DEF_IRQ_CMD_ERR;
  }
  if (c.status == DEF_ST_STASH_FULL) {
    ++ex_refused;
    irq_set |= 1u << DEF_IRQ_EX_REFUSED;
  }
  stash_high = std::max(stash_high, stash_used());
  return c;
}

Completion CoreModel::run(const std::vector<Bits>& beats, int actual_beats, bool last_ok) {
  const Bits& h = beats[0];
  Completion c;
  c.opcode = static_cast<int>(h.get(DEF_CMD_OPCODE, 8));
  c.tag = static_cast<int>(h.get(DEF_CMD_TAG, 16));
  const int count = static_cast<int>(h.get(DEF_CMD_BEATS, 8));
  const int stage = static_cast<int>(h.get(DEF_CMD_STAGE, 2));
  const int shadow = 1 - active_;

  // Opcode
  int expected;
  switch (c.opcode) {
    case DEF_OP_NOP:
    case DEF_OP_DEFAULT:
    case DEF_OP_LPM_WRITE:
    case DEF_OP_LPM_DELETE:
    case DEF_OP_RNG_WRITE:
    case DEF_OP_RNG_DELETE:
    case DEF_OP_WC_DELETE:
    case DEF_OP_WC_SEGSWAP:
    case DEF_OP_COMMIT:
    case DEF_OP_CNT_READ:
    case DEF_OP_MTR_READ: expected = 1; break;
    case DEF_OP_PROFILE: expected = 4; break;
    case DEF_OP_EX_INSERT:
    case DEF_OP_EX_DELETE:
    case DEF_OP_MTR_CONFIG:
    case DEF_OP_RSS_TABLE: expected = 2; break;
    case DEF_OP_RSS_KEY: expected = 3; break;
    case DEF_OP_WC_BURST: expected = 1 + 2 * static_cast<int>(h.get(80, 7)); break;
    default: c.status = DEF_ST_BAD_OPCODE; return c;
  }

  // Beats
  if (count != expected || actual_beats != expected || !last_ok) {
    c.status = DEF_ST_BAD_BEATS;
    return c;
  }

  const bool per_stage = c.opcode == DEF_OP_PROFILE || c.opcode == DEF_OP_DEFAULT ||
                         c.opcode == DEF_OP_WC_BURST || c.opcode == DEF_OP_WC_DELETE ||
                         c.opcode == DEF_OP_WC_SEGSWAP || c.opcode == DEF_OP_EX_INSERT ||
                         c.opcode == DEF_OP_EX_DELETE;
  if (per_stage && stage >= stages_) {
    c.status = DEF_ST_BAD_ARG;
    return c;
  }

  switch (c.opcode) {
    case DEF_OP_NOP: return c;

    case DEF_OP_PROFILE: {
      Bits prof(768);
      for (int k = 0; k < 3; ++k) prof.set_bits(256 * k, beats[1 + k], 0, 256);
      for (int j = 0; j < DEF_EX_SEL_N; ++j)
        if (prof.get(DEF_PROF_BSEL + 8 * j, 8) >= DEF_KSP_BYTES) c.status = DEF_ST_BAD_ARG;
      if (prof.get(763, 5)) c.status = DEF_ST_BAD_ARG;
      return c;
    }

    case DEF_OP_DEFAULT:
      if (!action_ok(Action::from_bits(h, 96), stage)) c.status = DEF_ST_BAD_ARG;
      return c;

    case DEF_OP_LPM_WRITE:
    case DEF_OP_LPM_DELETE: {
      static const int widths[12] = {16, 8, 6, 16, 8, 6, 32, 32, 128, 128, 32, 128};
      const int table = static_cast<int>(h.get(64, 4));
      const int entry = static_cast<int>(h.get(72, 5));
      if (table >= kLpmTables || entry >= sizes_.lpm_entries) {
        c.status = DEF_ST_BAD_ARG;
        return c;
      }
      Vis& v = lpm_[table][entry];
      if (c.opcode == DEF_OP_LPM_WRITE) {
        const int len = static_cast<int>(h.get(80, 8));
        const int cls = static_cast<int>(h.get(88, 8));
        const int cw = field_info(static_cast<Field>(table)).class_width;
        if (len > widths[table] || cls == 0 || cls >= (1 << cw)) {
          c.status = DEF_ST_BAD_ARG;
          return c;
        }
        if (v.any()) {
          c.status = DEF_ST_VISIBLE;
          return c;
        }
        v.v[shadow] = true;
      } else {
        if (!v.v[shadow]) {
          c.status = DEF_ST_MISSING;
          return c;
        }
        v.v[shadow] = false;
      }
      return c;
    }

    case DEF_OP_RNG_WRITE:
    case DEF_OP_RNG_DELETE: {
      const int field = static_cast<int>(h.get(64, 1));
      const int entry = static_cast<int>(h.get(72, 4));
      if (entry >= sizes_.rng_entries) {
        c.status = DEF_ST_BAD_ARG;
        return c;
      }
      Vis& v = rng_[field][entry];
      if (c.opcode == DEF_OP_RNG_WRITE) {
        const int cls = static_cast<int>(h.get(80, 8));
        const uint64_t low = h.get(96, 16);
        const uint64_t high = h.get(112, 16);
        if (low > high || cls == 0 || cls >= 32) {
          c.status = DEF_ST_BAD_ARG;
          return c;
        }
        if (v.any()) {
          c.status = DEF_ST_VISIBLE;
          return c;
        }
        v.v[shadow] = true;
      } else {
        if (!v.v[shadow]) {
          c.status = DEF_ST_MISSING;
          return c;
        }
        v.v[shadow] = false;
      }
      return c;
    }

    case DEF_OP_WC_BURST: {
      const int seg = static_cast<int>(h.get(64, 5));
      const int first = static_cast<int>(h.get(72, 6));
      const int n = static_cast<int>(h.get(80, 7));
      if (seg >= segments() || n == 0 || first + n > 64) {
        c.status = DEF_ST_BAD_ARG;
        return c;
      }
      for (int i = 0; i < n; ++i)
        if (!action_ok(Action::from_bits(beats[2 * i + 2], 0), stage)) {
          c.status = DEF_ST_BAD_ARG;
          return c;
        }
      std::array<Vis, 64>& rules = st_[stage].wc[seg];
      for (int i = 0; i < n; ++i)
        if (rules[first + i].any()) {
          c.status = DEF_ST_VISIBLE;
          return c;
        }
      for (int i = 0; i < n; ++i) rules[first + i].v[shadow] = true;
      return c;
    }

    case DEF_OP_WC_DELETE: {
      const int seg = static_cast<int>(h.get(64, 5));
      const uint64_t mask = h.get(128, 64);
      if (seg >= segments() || mask == 0) {
        c.status = DEF_ST_BAD_ARG;
        return c;
      }
      std::array<Vis, 64>& rules = st_[stage].wc[seg];
      for (int r = 0; r < 64; ++r)
        if ((mask >> r & 1u) && !rules[r].v[shadow]) {
          c.status = DEF_ST_MISSING;
          return c;
        }
      for (int r = 0; r < 64; ++r)
        if (mask >> r & 1u) rules[r].v[shadow] = false;
      return c;
    }

    case DEF_OP_WC_SEGSWAP: {
      const int a = static_cast<int>(h.get(64, 5));
      const int b = static_cast<int>(h.get(72, 5));
      if (a >= segments() || b >= segments()) {
        c.status = DEF_ST_BAD_ARG;
        return c;
      }
      std::swap(st_[stage].map[shadow][a], st_[stage].map[shadow][b]);
      return c;
    }

    case DEF_OP_EX_INSERT:
    case DEF_OP_EX_DELETE: {
      Bits key(320);
      key.set_bits(0, h, 64, 192);
      key.set_bits(192, beats[1], 0, 128);
      last_insert_ = MoverOutcome{};
      if (c.opcode == DEF_OP_EX_INSERT && !action_ok(Action::from_bits(beats[1], 128), stage)) {
        c.status = DEF_ST_BAD_ARG;
        return c;
      }
      StageState& s = st_[stage];
      const int b[2] = {bucket(0, key), bucket(1, key)};

      // Find the entry visible in the shadow epoch, wherever the mover has put it
      MoverEntry* hit = nullptr;
      uint32_t hit_info = 0;
      auto matches = [&](const MoverEntry& e) {
        return (e.vis >> shadow & 1u) && s.keys[static_cast<size_t>(e.id)] == key;
      };
      for (int t = 0; t < 2 && !hit; ++t)
        for (int w = 0; w < MoverTable::kWays && !hit; ++w) {
          MoverEntry& e = s.exact.way(t, b[t], w);
          if (matches(e)) {
            hit = &e;
            hit_info = t | w << 2 | b[t] << 4;
          }
        }
      for (int i = 0; i < MoverTable::kStash && !hit; ++i)
        if (matches(s.exact.stash(i))) {
          hit = &s.exact.stash(i);
          hit_info = 2 | i << 4;
        }

      if (c.opcode == DEF_OP_EX_DELETE) {
        if (!hit) {
          c.status = DEF_ST_MISSING;
          return c;
        }
        hit->vis = static_cast<uint8_t>(hit->vis & ~(1u << shadow));
        c.info = hit_info;
        return c;
      }
      if (hit) {
        c.status = DEF_ST_EXISTS;
        return c;
      }

      // Free way of either bucket, a displacement path, then the stash
      last_insert_ = s.exact.insert(static_cast<int64_t>(s.keys.size()), b[0], b[1],
                                    static_cast<uint8_t>(1u << shadow));
      if (last_insert_.refused) {
        c.status = DEF_ST_STASH_FULL;
        return c;
      }
      s.keys.push_back(key);
      c.info = last_insert_.info();
      return c;
    }

    // Counters, meters and RSS are not shadowed, and the post-section model applies them
    case DEF_OP_CNT_READ:
      if (h.get(72, 12) >= static_cast<uint64_t>(sizes_.counters)) c.status = DEF_ST_BAD_ARG;
      return c;

    case DEF_OP_MTR_READ:
      if (h.get(64, 16) >= static_cast<uint64_t>(sizes_.meters)) c.status = DEF_ST_BAD_ARG;
      return c;

    case DEF_OP_MTR_CONFIG:
      if (h.get(64, 16) >= static_cast<uint64_t>(sizes_.meters) ||
          (h.get(82, 1) && (beats[1].get(64, 32) == 0 || beats[1].get(96, 32) == 0)))
        c.status = DEF_ST_BAD_ARG;
      return c;

    case DEF_OP_RSS_KEY:
      if (h.get(76, 4) || h.get(64, 6) >= static_cast<uint64_t>(sizes_.rss_contexts))
        c.status = DEF_ST_BAD_ARG;
      return c;

    case DEF_OP_RSS_TABLE:
      if (h.get(72, 4) || h.get(64, 6) >= static_cast<uint64_t>(sizes_.rss_contexts))
        c.status = DEF_ST_BAD_ARG;
      return c;

    case DEF_OP_COMMIT:
      active_ = shadow;
      view_copy();
      for (StageState& s : st_) s.exact.move_back();
      ++commits;
      return c;
  }
  return c;
}

void CoreModel::view_copy() {
  const int e = active_;
  auto copy = [e](Vis& v) { v.v[1 - e] = v.v[e]; };
  for (auto& t : lpm_)
    for (Vis& v : t) copy(v);
  for (auto& t : rng_)
    for (Vis& v : t) copy(v);
  for (StageState& s : st_) {
    for (auto& seg : s.wc)
      for (Vis& v : seg) copy(v);
    s.map[1 - e] = s.map[e];
    s.exact.view_copy(e);
  }
}

namespace {

// A captured beat other than the last must keep every byte, else the frame is in error
bool partly_kept(const TapBeat& b) { return !b.last && b.partial; }

}  // namespace

void IngressModel::step(uint64_t cycle, bool por, bool rst, const TapBeat beat[2],
                        uint64_t time_reg) {
  accepted.clear();
  refused.clear();

  // Frame trackers follow the taps whatever the reset
  bool start[2];
  for (int p = 0; p < 2; ++p) {
    const TapBeat& b = beat[p];
    start[p] = b.valid && !in_frame_[p] && !por;
    if (por)
      in_frame_[p] = false;
    else if (b.valid)
      in_frame_[p] = start[p] ? !b.last : !b.last && in_frame_[p];
  }

  if (rst) {
    for (int p = 0; p < 2; ++p) {
      cap_[p].active = false;
      queue_[p].clear();
      pending_[p] = false;
      seq_[p] = 0;
      started[p] = accepted_count[p] = overflow[p] = frame_err[p] = 0;
    }
    irq_set = 0;
    pos_ = 0;
    return;
  }

  // Enter headers completed last cycle, refusing when four are waiting
  for (int p = 0; p < 2; ++p) {
    if (!pending_[p]) continue;
    pending_[p] = false;
    if (queue_[p].size() >= DEF_HDR_QDEPTH) {
      refused.push_back(pending_hdr_[p].frame_id);
      ++overflow[p];
      irq_set |= 1u << (p ? DEF_IRQ_P1_OVERFLOW : DEF_IRQ_P0_OVERFLOW);
    } else {
      queue_[p].push_back(pending_hdr_[p]);
    }
  }

  // Issue in the slot's port
  if (pos_ != DEF_SLOT_UPD_A && pos_ != DEF_SLOT_UPD_B) {
    const int owner = pos_ < 15 ? (pos_ & 1) : 1 - (pos_ & 1);
    if (!queue_[owner].empty()) {
      Accepted a = queue_[owner].front();
      queue_[owner].pop_front();
      a.issue_cycle = cycle;
      accepted.push_back(a);
      ++accepted_count[owner];
      if (a.frame_error) {
        ++frame_err[owner];
        irq_set |= 1u << (owner ? DEF_IRQ_P1_FRAME_ERR : DEF_IRQ_P0_FRAME_ERR);
      }
    }
  }

  // Capture the first two beats
  for (int p = 0; p < 2; ++p) {
    const TapBeat& b = beat[p];
    Capture& cap = cap_[p];
    if (start[p]) {
      cap.active = true;
      cap.beats = 1;
      cap.hdr = Accepted{};
      cap.hdr.frame_id = b.frame_id;
      cap.hdr.port = p;
      cap.hdr.seq = seq_[p];
      cap.hdr.ts = time_reg;
      cap.hdr.frame_error = b.user || partly_kept(b);
      cap.hdr.window = b.kept;
      cap.hdr.start_cycle = cycle;
      seq_[p] = (seq_[p] + 1) & 0xFFFF;
      ++started[p];
      if (b.last) {
        cap.hdr.ended = true;
        cap.active = false;
        pending_[p] = true;
        pending_hdr_[p] = cap.hdr;
      }
    } else if (b.valid && cap.active) {
      cap.hdr.frame_error = cap.hdr.frame_error || b.user || partly_kept(b);
      cap.hdr.window += b.kept;
      cap.hdr.ended = b.last;
      cap.active = false;
      pending_[p] = true;
      pending_hdr_[p] = cap.hdr;
    }
  }

  pos_ = (pos_ + 1) % DEF_SLOT_FRAME;
}
