// Top-level constrained-random policy test

#include "tests_random.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "dfc_defs.h"
#include "dfc_regs.h"

namespace random_test {

std::vector<ExField> exact_template(int kind) {
  const int o = DEF_HV_OUTER;
  const int i = DEF_HV_INNER;
  switch (kind) {
    case 0:
      return {{o + DEF_L_L3INFO, 1, 0x03}, {o + DEF_L_SRC + 12, 4, 0xFF},
              {o + DEF_L_DST + 12, 4, 0xFF}, {o + DEF_L_PROTO, 1, 0xFF},
              {o + DEF_L_SPORT, 2, 0xFF},   {o + DEF_L_DPORT, 2, 0xFF},
              {o + DEF_L_L4TYPE, 1, 0xFF}};
    case 1: return {{o + DEF_L_DST, 16, 0xFF}, {o + DEF_L_DPORT, 2, 0xFF}};
    case 2:
      return {{i + DEF_L_L3INFO, 1, 0x03}, {i + DEF_L_SRC + 12, 4, 0xFF},
              {i + DEF_L_DPORT, 2, 0xFF}, {DEF_HV_TUN_ID, 4, 0xFF}};
    default: return {{o + DEF_L_SRC + 12, 4, 0xF0}, {o + DEF_L_PROTO, 1, 0xFF}, {o + DEF_L_SPORT, 2, 0x0F}};
  }
}

int field_nibbles(Field f) {
  const FieldInfo& info = field_info(f);
  return is_class_field(f) ? (info.class_width + 3) / 4 : info.width / 4;
}

int prefix_limit(Field f) {
  return std::min(DEF_LPM_ENTRIES, (1 << field_info(f).class_width) - 1);
}

U128 keep_top(U128 v, int length, int width) {
  const int drop = width - length;
  if (drop <= 0) return v;
  if (drop >= 64) {
    v.lo = 0;
    const int high = drop - 64;
    if (high >= 64)
      v.hi = 0;
    else if (high > 0)
      v.hi &= ~((uint64_t(1) << high) - 1);
  } else {
    v.lo &= ~((uint64_t(1) << drop) - 1);
  }
  return v;
}

Sample sample_of(const PacketSpec& spec) {
  Sample s;
  s.spec = spec;
  const Packet p = build_packet(spec);
  const int size = static_cast<int>(p.bytes.size());
  s.hv = p.header_vector(std::min(size, DEF_WIN_BYTES), size <= DEF_WIN_BYTES, false,
                         &s.parse_error, &s.len_est);
  return s;
}


void RandomPolicy::post_command(Side& side, const Command& c) {
  side.in->driver->raw(c);
  side.in->post.note_command(side.in->driver->out.back(), bench_.cycle);
  note_rss_write(side, side.in->driver->out.back());
  side.in->flush_driver();
}

void RandomPolicy::write_meter(Side& side, int meter, const MeterConfig& cfg) {
  post_command(side, mtr_config_command(meter, cfg));
  if (std::find(side.meters.begin(), side.meters.end(), meter) != side.meters.end())
    ++side.meter_writes;
}

void RandomPolicy::read_meter(Side& side, int meter, bool config) {
  post_command(side, mtr_read_command(meter, config));
  ++side.meter_reads;
}

// A meter that actions name, mostly, or a spare one
int RandomPolicy::any_meter(Side& side) {
  const std::vector<int>& list = chance(70) ? side.meters : side.spare_meters;
  return list[static_cast<size_t>(pick(static_cast<int>(list.size())))];
}

// Keep the state an RSS write leaves its context in
void RandomPolicy::note_rss_write(Side& side, const Command& c) {
  if ((c.opcode != DEF_OP_RSS_KEY && c.opcode != DEF_OP_RSS_TABLE) || c.expected.status != DEF_ST_OK)
    return;
  const int context = static_cast<int>(c.beats[0].get(64, 6));
  std::vector<RssContext>& versions = side.rss_versions[context];
  if (versions.empty()) versions.push_back(RssContext());
  RssContext next = versions.back();
  if (c.opcode == DEF_OP_RSS_KEY) {
    next.hash_type = static_cast<int>(c.beats[0].get(72, 8));
    for (int i = 0; i < kRssKeyBytes; ++i)
      next.key[i] = static_cast<uint8_t>(c.beats[1 + i / 32].get(8 * (i % 32), 8));
  } else {
    const int first = static_cast<int>(c.beats[0].get(72, 7));
    for (int i = 0; i < 16; ++i) next.queue[first + i] = static_cast<int>(c.beats[1].get(12 * i, 12));
  }
  versions.push_back(next);
}

// A write takes effect in one update slot, so the states that the results of one context show
// never go back in acceptance order
void RandomPolicy::check_rss_order(Side& side, const Expected& e, const Result& got) {
  if (got.fate != DEF_RFATE_RSS) return;
  const uint64_t uncertain = side.in->uncertain_epochs;
  std::vector<PostRequest> requests;
  const std::vector<Result> classified = side.in->options(e, &requests);
  side.in->uncertain_epochs = uncertain;
  int context = -1;
  for (size_t i = 0; i < classified.size(); ++i) {
    if (classified[i].fate != DEF_RFATE_RSS) continue;
    if (context >= 0 && requests[i].rss_context != context) return;
    context = requests[i].rss_context;
  }
  auto found = side.rss_versions.find(context);
  if (context < 0 || found == side.rss_versions.end()) return;
  const std::vector<RssContext>& versions = found->second;
  auto shows = [&](const RssContext& ctx) {
    const std::vector<uint8_t> tuple = rss_tuple(e.hv, ctx.hash_type);
    const uint32_t hash = tuple.empty() ? 0 : toeplitz(ctx.key, tuple);
    return got.rss_v == !tuple.empty() && got.rss_hash == hash &&
           got.queue == ctx.queue[hash % kRssEntries];
  };
  size_t& oldest = side.rss_oldest[context];
  for (size_t k = oldest; k < versions.size(); ++k)
    if (shows(versions[k])) {
      oldest = k;
      ++side.rss_ordered;
      return;
    }
  for (size_t k = 0; k < oldest; ++k)
    if (shows(versions[k])) {
      char msg[200];
      std::snprintf(msg, sizeof msg,
                    "%s: RSS context %d state %zu seen in cycle %llu after a header saw state %zu",
                    side.in->name, context, k, static_cast<unsigned long long>(bench_.cycle), oldest);
      bench_.error(msg);
      return;
    }
}

// Setup

void RandomPolicy::declare_prefixes(Side& side) {
  Driver& d = *side.in->driver;
  for (Field f : kClassFields) {
    const int width = field_info(f).width;
    const int limit = std::min(prefix_limit(f), 4 + pick(prefix_limit(f)));
    for (int tries = 0; tries < 400 && static_cast<int>(side.declared[f].size()) < limit; ++tries) {
      const Sample& s = samples_[pick(static_cast<int>(samples_.size()))];
      U128 v;
      if (!field_value(s.hv, f, &v) || s.parse_error) continue;
      int length = width;
      if (width == 32) length = f == F_TUN_ID ? 30 + pick(3) : 8 * (2 + pick(3)) - pick(2) * 2;
      if (width == 128) length = 16 * (2 + pick(7));
      if (width == 6) length = 3 + pick(4);
      const U128 value = keep_top(v, length, width);
      bool seen = false;
      for (const Prefix& p : side.declared[f]) seen = seen || (p.length == length && p.value == value);
      if (seen) continue;
      d.declare_prefix(f, value, length);
      side.declared[f].push_back({value, length});
    }
  }
}

void RandomPolicy::define_groups(Side& side) {
  Instance& in = *side.in;
  Driver& d = *in.driver;
  side.groups.assign(in.stages, {});

  // Stage 0 holds the start groups and two more for later port settings
  for (int s = 0; s < in.stages; ++s) {
    std::vector<int> all;
    for (int g = 0; g < 15; ++g) all.push_back(g);
    std::shuffle(all.begin(), all.end(), rng_);
    const int count = s == 0 ? 4 : 3 + pick(3);
    side.groups[s].assign(all.begin(), all.begin() + count);
    side.groups[s].push_back(kManagedGroup);
  }
  side.region_groups.clear();
  for (int s = 0; s < in.stages; ++s) side.region_groups.push_back(side.groups[s][0]);

  for (int s = 0; s < in.stages; ++s)
    for (int g : side.groups[s]) {
      GroupInfo& gi = side.group(s, g);
      std::vector<Field> choice(std::begin(kRawFields), std::end(kRawFields));
      choice.insert(choice.end(), std::begin(kClassFields), std::end(kClassFields));
      std::shuffle(choice.begin(), choice.end(), rng_);
      int nibbles = 0;
      const int want = 2 + pick(4);
      for (Field f : choice) {
        if (static_cast<int>(gi.fields.size()) >= want) break;
        if (is_class_field(f) && side.declared[f].empty()) continue;
        if (nibbles + field_nibbles(f) > kTemplateNibbles) continue;
        gi.fields.push_back(f);
        nibbles += field_nibbles(f);
      }
      if (g == side.region_groups[static_cast<size_t>(s)])
        gi.exact_kind = 0;
      else if (g != kManagedGroup && chance(40))
        gi.exact_kind = pick(4);
      d.define_group(s, g, gi.fields,
                     gi.exact_kind >= 0 ? exact_template(gi.exact_kind) : std::vector<ExField>(),
                     gi.exact_kind >= 0);
    }

  // Defaults, with a jump from an earlier group into each later group where one is free
  std::vector<std::pair<int, int>> feeders;
  for (int g : side.groups[0]) feeders.push_back({0, g});
  std::map<int, Action> defaults;
  for (int s = 0; s < in.stages; ++s)
    for (int g : side.groups[s]) defaults[s * 16 + g] = random_action(side, s);
  for (int s = 1; s < in.stages; ++s) {
    std::vector<std::pair<int, int>> next;
    for (int g : side.groups[s]) {
      if (!feeders.empty()) {
        const size_t k = static_cast<size_t>(pick(static_cast<int>(feeders.size())));
        Action& a = defaults[feeders[k].first * 16 + feeders[k].second];
        if (a.fate == DFC_FATE_DROP) a.fate = DFC_FATE_NONE;
        a.jump_v = true;
        a.jump_stage = s;
        a.jump_group = g;
        feeders.erase(feeders.begin() + static_cast<long>(k));
      }
      next.push_back({s, g});
    }
    feeders.insert(feeders.end(), next.begin(), next.end());
  }
  for (const auto& entry : defaults) d.set_default(entry.first / 16, entry.first % 16, entry.second);
}

void RandomPolicy::configure_post(Side& side) {
  Instance& in = *side.in;

  // Counter pools, one per bank, with the first and last index
  for (int b = 0; b < 4; ++b) {
    side.counters[b] = {0, kCounters - 1};
    while (static_cast<int>(side.counters[b].size()) < kCounterPool)
      side.counters[b].push_back(1 + pick(kCounters - 2));
  }

  // Meters: four configured at rates that give every color at line rate, one left unconfigured
  for (int m = 0; m < 5; ++m) side.meters.push_back(pick(kMeters));
  while (side.spare_meters.size() < 4) {
    const int m = pick(kMeters);
    if (std::find(side.meters.begin(), side.meters.end(), m) == side.meters.end() &&
        std::find(side.spare_meters.begin(), side.spare_meters.end(), m) == side.spare_meters.end())
      side.spare_meters.push_back(m);
  }
  for (int m = 0; m < 4; ++m) {
    MeterConfig cfg = line_rate_meter();
    cfg.enable = true;
    cfg.aware = m == 2;
    cfg.drop_red = m == 3 || chance(20);
    post_command(side, mtr_config_command(side.meters[m], cfg));
  }

  // RSS contexts with random keys and tables, and context 5 left unwritten
  side.contexts = {1, 9, 33, 63, 5};
  for (int c = 0; c < 4; ++c) {
    uint8_t key[kRssKeyBytes];
    for (uint8_t& k : key) k = static_cast<uint8_t>(rng_());
    post_command(side, rss_key_command(side.contexts[c], pick(16), key));
    for (int first = 0; first < kRssEntries; first += 16) {
      int queues[16];
      for (int& q : queues) q = pick(4096);
      post_command(side, rss_table_command(side.contexts[c], first, queues));
    }
  }

  // DSCP color table
  for (int i = 0; i < 4; ++i) {
    const uint32_t value = static_cast<uint32_t>(rng_());
    bench_.write(in.which, DFC_REG_DSCP_COLOR(i), value);
    in.post.dscp_color[i] = value;
  }
}

// Rates and bursts that give every color at line rate
MeterConfig RandomPolicy::line_rate_meter() {
  MeterConfig cfg;
  cfg.enable = !chance(10);
  cfg.aware = chance(30);
  cfg.drop_red = chance(30);
  cfg.cir = static_cast<uint32_t>((1 + pick(8)) << kTokenFraction);
  cfg.pir = cfg.cir + static_cast<uint32_t>((1 + pick(8)) << kTokenFraction);
  cfg.cbs = static_cast<uint32_t>(500 + pick(4000));
  cfg.pbs = cfg.cbs + static_cast<uint32_t>(pick(4000));
  return cfg;
}

Action RandomPolicy::random_action(Side& side, int stage) {
  Instance& in = *side.in;
  Action a;
  const int r = pick(100);
  a.fate = r < 35 ? DFC_FATE_NONE : r < 47 ? DFC_FATE_DROP : r < 77 ? DFC_FATE_QUEUE : DFC_FATE_RSS;
  if (a.fate == DFC_FATE_QUEUE) a.queue = pick(4096);
  if (a.fate == DFC_FATE_RSS) a.queue = side.contexts[static_cast<size_t>(pick(5))];
  if (chance(40)) {
    a.mark_v = true;
    a.mark = static_cast<uint32_t>(rng_());
  }
  if (chance(30)) {
    a.edit_v = true;
    a.edit = pick(4096);
  }
  if (stage + 1 < in.stages && chance(55)) {
    a.jump_v = true;
    a.jump_stage = stage + 1 + pick(in.stages - 1 - stage);
    const std::vector<int>& list = side.groups[a.jump_stage];
    a.jump_group = list[static_cast<size_t>(pick(static_cast<int>(list.size())))];
  }
  if (chance(45)) {
    const int bank = in.which == kReceive ? stage : pick(4);
    a.cnt_v = true;
    a.cnt = bank << 12 | side.counters[bank][static_cast<size_t>(pick(kCounterPool))];
  }
  if (chance(30)) {
    a.mtr_v = true;
    a.mtr = side.meters[static_cast<size_t>(pick(static_cast<int>(side.meters.size())))];
  }
  return a;
}

// Rules and flows

bool RandomPolicy::reaches(Side& side, const Sample& s, int stage, int group) {
  Instance& in = *side.in;
  for (int port = 0; port < 2; ++port) {
    PostRequest req;
    classify(in.driver->shadow, in.stages, s.hv, false, port, in.configs.back().cfg[port], 0, 0,
             s.parse_error, s.len_est, &req);
    if (req.group[stage] == group) return true;
  }
  return false;
}

const Sample& RandomPolicy::reaching_sample(Side& side, int stage, int group) {
  for (int tries = 0; tries < 40; ++tries) {
    const Sample& s = samples_[static_cast<size_t>(pick(static_cast<int>(samples_.size())))];
    if (reaches(side, s, stage, group)) return s;
  }
  return samples_[static_cast<size_t>(pick(static_cast<int>(samples_.size())))];
}

// Predicates that the sample meets, over one to three fields of the template
std::vector<Pred> RandomPolicy::derive_preds(Side& side, const Sample& s,
                                             const std::vector<Field>& fields, bool single_row) {
  std::vector<Field> order = fields;
  std::shuffle(order.begin(), order.end(), rng_);
  const int want = chance(3) ? 0 : 1 + pick(std::min<int>(3, static_cast<int>(order.size())));
  std::vector<Pred> preds;
  for (Field f : order) {
    if (static_cast<int>(preds.size()) >= want) break;
    U128 v;
    if (!field_value(s.hv, f, &v)) continue;
    const int width = field_info(f).width;
    if (is_class_field(f)) {
      if (single_row) continue;
      std::vector<const Prefix*> fit;
      for (const Prefix& p : side.declared[f])
        if (prefix_match(v, p.value, p.length, width)) fit.push_back(&p);
      if (fit.empty()) continue;
      const Prefix* p = fit[static_cast<size_t>(pick(static_cast<int>(fit.size())))];
      preds.push_back(pred_prefix(f, p->value, p->length));
      continue;
    }
    const uint64_t full = (uint64_t(1) << width) - 1;
    const bool port = f == F_SPORT || f == F_DPORT || f == F_O_DPORT;
    if (port && !single_row && chance(40)) {
      static const int spans[5] = {0, 3, 50, 1000, 20000};
      const int span = spans[pick(5)];
      const uint64_t low = v.lo > static_cast<uint64_t>(span) ? v.lo - pick(span + 1) : 0;
      const uint64_t high = std::min<uint64_t>(full, v.lo + pick(span + 1));
      preds.push_back(pred_range(f, low, high));
      continue;
    }
    uint64_t mask = full;
    const int kind = pick(3);
    if (kind == 1) mask = rng_() & full;
    if (kind == 2) mask = full & ~((uint64_t(1) << pick(width)) - 1);
    preds.push_back(pred_value(f, v.lo & mask, mask));
  }
  return preds;
}

// Add one rule derived from a sample that reaches the group, after the group's rules or ahead
// of them, and return its rows
int RandomPolicy::add_rule(Side& side, int stage, int group, int capacity, bool single_row,
                           bool front, const int* priority) {
  Driver& d = *side.in->driver;
  GroupInfo& gi = side.group(stage, group);
  const Sample& s = reaching_sample(side, stage, group);
  std::vector<Pred> preds = derive_preds(side, s, gi.fields, single_row);
  const Action action = random_action(side, stage);
  size_t rows = d.rule_rows(stage, group, preds, action).size();
  if (static_cast<int>(rows) > std::min(capacity, kMaxRuleRows)) {
    preds = derive_preds(side, s, gi.fields, true);
    rows = d.rule_rows(stage, group, preds, action).size();
    if (static_cast<int>(rows) > capacity) return 0;
  }
  Target t;
  t.spec = s.spec;
  t.preds = preds;
  t.priority = priority ? *priority : front ? --gi.first_priority : gi.next_priority++;
  t.rule_id = d.add_rule(stage, group, t.priority, preds, action);
  t.stage = stage;
  t.group = group;
  side.targets.push_back(t);
  return static_cast<int>(rows);
}

// Rules into one stage, half of them ahead of their group's rules where deletes freed rows
// there, as one burst or a few
void RandomPolicy::add_rules(Side& side, int stage, int count, int only_group) {
  Driver& d = *side.in->driver;
  std::vector<int> groups;
  for (int g : side.groups[stage])
    if (g != kManagedGroup && (only_group < 0 || g == only_group)) groups.push_back(g);
  for (int i = 0; i < count; ++i) {
    const int group = groups[static_cast<size_t>(pick(static_cast<int>(groups.size())))];
    const GroupInfo& gi = side.group(stage, group);
    const bool front = chance(50) && d.free_rules(stage, group, gi.first_priority - 1) > 0;
    const int capacity =
        d.free_rules(stage, group, front ? gi.first_priority - 1 : gi.next_priority);
    if (capacity <= 0) break;
    add_rule(side, stage, group, capacity, capacity < 4, front);
  }
  d.flush();
}

// Driver rules up to the given share of the searched positions ahead of the managed one
void RandomPolicy::fill_stage(Side& side, int stage, double fraction) {
  Instance& in = *side.in;
  Driver& d = *in.driver;
  const int reserved = kSegmentRules;
  const int usable = in.wc_rules - reserved;
  const int goal = static_cast<int>(usable * fraction);
  std::vector<int> groups;
  for (int g : side.groups[stage])
    if (g != kManagedGroup) groups.push_back(g);
  int since_flush = 0;
  int flush_at = 64;
  for (;;) {
    const int used = in.wc_rules - d.free_rules(stage);
    const int capacity = std::min(goal - used, d.free_rules(stage) - reserved);
    if (capacity <= 0) break;
    const int group = groups[static_cast<size_t>(pick(static_cast<int>(groups.size())))];
    const int rows = add_rule(side, stage, group, capacity, capacity < 4);
    since_flush += rows;
    if (since_flush >= flush_at) {
      d.flush();
      ++side.bursts;
      since_flush = 0;
      flush_at = chance(8) ? 1 : 64;
      if (flush_at == 1) ++side.single_inserts;
    }
  }
  d.flush();
  std::printf("%s: stage %d holds %d of %d rule rows ahead of its managed segment\n", in.name,
              stage, in.wc_rules - d.free_rules(stage), usable);
}

// Write the managed group rules, into the free segment and swapped in for a replacement
void RandomPolicy::write_managed(Side& side, Managed& m, bool replace) {
  Driver& d = *side.in->driver;
  const GroupInfo& gi = side.group(m.stage, kManagedGroup);
  const int goal = full_ ? kSegmentRules : 8 + pick(kSegmentRules - 8);
  std::vector<WildcardRule> rules;
  std::vector<Driver::Row> rows;
  for (int tries = 0; tries < 200 && static_cast<int>(rows.size()) < goal; ++tries) {
    const Sample& s = reaching_sample(side, m.stage, kManagedGroup);
    const bool single = goal - static_cast<int>(rows.size()) < kMaxRuleRows;
    const std::vector<Pred> preds = derive_preds(side, s, gi.fields, single);
    const Action action = random_action(side, m.stage);
    const std::vector<Driver::Row> more = d.rule_rows(m.stage, kManagedGroup, preds, action);
    if (rows.size() + more.size() > static_cast<size_t>(goal)) continue;
    rows.insert(rows.end(), more.begin(), more.end());
    const int n = static_cast<int>(rules.size());
    rules.push_back({n, static_cast<uint64_t>(n), preds, action});
    Target t;
    t.spec = s.spec;
    t.preds = preds;
    side.targets.push_back(t);
  }
  const int segment = replace ? m.free_segment : m.live_segment;
  d.write_rows(m.stage, segment, 0, rows);
  if (d.out.back().expected.status != DEF_ST_OK) {
    std::printf("%s: managed burst into segment %d refused by the model, status %d\n",
                side.in->name, segment, d.out.back().expected.status);
    return;
  }
  if (replace) {
    d.swap_segments(m.stage, m.position, m.spare);
    std::swap(m.live_segment, m.free_segment);
    m.stale_rows = m.live_rows;
    m.stale = true;
  }
  m.live_rows = rows.size();
  d.shadow.stages[m.stage][kManagedGroup].rules = rules;
  ++m.versions;
}

void RandomPolicy::add_flow(Side& side, int stage, int group) {
  const GroupInfo& gi = side.group(stage, group);
  if (gi.exact_kind < 0) return;
  const Sample& s = reaching_sample(side, stage, group);
  Flow f{stage, group, exact_bytes(exact_template(gi.exact_kind), s.hv), s.spec};
  side.in->driver->add_flow(stage, group, f.values, random_action(side, stage));
  if (side.in->driver->out.back().expected.status != DEF_ST_OK) return;
  side.flows.push_back(f);
  Target t;
  t.spec = s.spec;
  side.targets.push_back(t);
}

bool RandomPolicy::retry_refused_flow(Side& side) {
  if (side.refused.empty() || !side.deleted_since_refusal || !chance(50)) return false;
  Driver& d = *side.in->driver;
  Flow f = side.refused.back();
  side.refused.pop_back();
  d.add_flow(f.stage, f.group, f.values, random_action(side, f.stage));
  ++side.retries;
  if (d.out.back().expected.status == DEF_ST_OK)
    side.flows.push_back(f);
  else
    side.refused.push_back(f);
  return true;
}

// A flow whose two buckets both fall in the region of the stage. Its five-tuple is drawn at
// random into a sample frame that reaches the region group, so the flow is hit when it is
// still reached after the draw.
bool RandomPolicy::add_region_flow(Side& side, int stage) {
  Instance& in = *side.in;
  Driver& d = *in.driver;
  const int group = side.region_groups[static_cast<size_t>(stage)];
  const GroupInfo& gi = side.group(stage, group);
  PacketSpec base;
  base.ip.version = 4;
  for (int tries = 0; tries < 40; ++tries) {
    const Sample& s = reaching_sample(side, stage, group);
    if (s.spec.tunnel.type || s.spec.ip.version == 0 || !s.spec.ip.ext.empty() || s.spec.ip.frag ||
        (s.spec.l4.type != DEF_L4_TCP && s.spec.l4.type != DEF_L4_UDP) || s.parse_error)
      continue;
    if (reaches(side, s, stage, group)) {
      base = s.spec;
      break;
    }
  }
  if (base.l4.type != DEF_L4_TCP && base.l4.type != DEF_L4_UDP)
    base.l4.type = chance(50) ? DEF_L4_TCP : DEF_L4_UDP;
  // Draw into the header vector directly, and build the frame only for a key that fits
  const Sample first = sample_of(base);
  Hv hv = first.hv;
  const int o = DEF_HV_OUTER;
  const std::vector<ExField> tmpl = exact_template(gi.exact_kind);
  for (int tries = 0; tries < 1000000; ++tries) {
    PacketSpec spec = base;
    for (int i = 12; i < 16; ++i) {
      spec.ip.src[i] = static_cast<uint8_t>(rng_());
      spec.ip.dst[i] = static_cast<uint8_t>(rng_());
      hv[o + DEF_L_SRC + i] = spec.ip.src[i];
      hv[o + DEF_L_DST + i] = spec.ip.dst[i];
    }
    spec.l4.sport = static_cast<uint16_t>(rng_());
    spec.l4.dport = static_cast<uint16_t>(1024 + pick(60000));
    hv[o + DEF_L_SPORT] = static_cast<uint8_t>(spec.l4.sport >> 8);
    hv[o + DEF_L_SPORT + 1] = static_cast<uint8_t>(spec.l4.sport);
    hv[o + DEF_L_DPORT] = static_cast<uint8_t>(spec.l4.dport >> 8);
    hv[o + DEF_L_DPORT + 1] = static_cast<uint8_t>(spec.l4.dport);
    const std::vector<uint8_t> values = exact_bytes(tmpl, hv);
    const Bits key = d.flow_key(stage, group, values);
    if (in.core.bucket(0, key) >= side.region_buckets || in.core.bucket(1, key) >= side.region_buckets)
      continue;
    const Sample s = sample_of(spec);
    if (exact_bytes(tmpl, s.hv) != values) {
      bench_.error(std::string(in.name) + ": a region flow's frame does not give its key");
      return false;
    }
    d.add_flow(stage, group, values, random_action(side, stage));
    ++side.region_inserts;
    Flow f{stage, group, values, spec};
    if (d.out.back().expected.status == DEF_ST_OK) {
      side.flows.push_back(f);
      if (reaches(side, s, stage, group)) {
        Target t;
        t.spec = spec;
        side.targets.push_back(t);
      }
    } else {
      side.refused.push_back(f);
    }
    return true;
  }
  return false;
}

// Region flows of both instances, with STASH_USED read while they are stored, so every
// occupancy is seen
void RandomPolicy::fill_regions(const int* flows) {
  for (int w = 0; w < 2; ++w) {
    for (int n = 0; n < flows[w]; ++n)
      for (int stage = 0; stage < side_[w].in->stages; ++stage) add_region_flow(side_[w], stage);
    side_[w].in->flush_driver();
  }
  while (!bench_.rx().ring.idle() || !bench_.tx().ring.idle())
    for (int w = 0; w < 2; ++w) read_stash(side_[w]);
  for (int w = 0; w < 2; ++w) read_stash(side_[w]);
  for (int w = 0; w < 2; ++w) {
    const Side& side = side_[w];
    std::printf("%s: %llu region inserts, %zu refused, stash %d, stash high %d\n", side.in->name,
                static_cast<unsigned long long>(side.region_inserts), side.refused.size(),
                side.in->core.stash_used(), side.in->core.stash_high);
  }
}

// Commands and traffic

// Commands behind a commit wait until its time has passed, so a time ahead is kept to a few
// microseconds
void RandomPolicy::commit(Side& side, int kind) {
  Driver& d = *side.in->driver;
  d.flush();
  uint64_t t = bench_.time_ns();
  if (kind == 0)
    t = chance(20) ? 0 : t - std::min<uint64_t>(t, 1 + pick(50000));
  else if (kind == 1)
    t += 1500 + pick(4000);
  else {
    // Start a frame on both ports in the cycle after the one whose time is T, so both are
    // stamped T, or share a start already due
    MacModel* mac = side.in->mac;
    uint64_t at = std::max(mac[0].start_at, mac[1].start_at);
    if (at <= bench_.cycle + 300) at = bench_.cycle + 800 + static_cast<uint64_t>(pick(600));
    mac[0].start_at = mac[1].start_at = at;
    t = static_cast<uint64_t>(static_cast<int64_t>(bench_.time_base + (at - 1) * 3125 / 1000) +
                              bench_.time_adjust);
  }
  d.commit(t);
  side.in->flush_driver();
  ++side.commits[kind];
}

void RandomPolicy::churn_step(Side& side) {
  Instance& in = *side.in;
  Driver& d = *in.driver;
  const int op = pick(100);
  if (op < 12) {
    // A burst or a single rule into the free rows
    const int count = chance(30) ? 1 : 2 + pick(16);
    add_rules(side, pick(in.stages), count);
    ++(count == 1 ? side.single_inserts : side.bursts);
  } else if (op < 24) {
    // Delete a live driver rule
    std::vector<size_t> live;
    for (size_t i = 0; i < side.targets.size(); ++i)
      if (side.targets[i].live && side.targets[i].rule_id >= 0) live.push_back(i);
    if (!live.empty()) {
      Target& t = side.targets[live[static_cast<size_t>(pick(static_cast<int>(live.size())))]];
      d.delete_rule(t.rule_id);
      t.live = false;
      ++side.rule_deletes;

      // Replace it now and then by a rule of its priority, which takes the rows the commit
      // frees
      if (chance(40)) {
        const int stage = t.stage;
        const int group = t.group;
        const int priority = t.priority;
        commit(side, 1);
        const int capacity = d.free_rules(stage, group, priority);
        if (capacity > 0) add_rule(side, stage, group, capacity, capacity < 4, false, &priority);
        d.flush();
        in.flush_driver();
      }
    }
  } else if (op < 38) {
    // Exact inserts: region flows, flows of other groups, or a retry of a refused key
    if (!retry_refused_flow(side)) {
      if (chance(60)) {
        add_region_flow(side, pick(in.stages));
      } else {
        const int stage = pick(in.stages);
        const std::vector<int>& list = side.groups[stage];
        add_flow(side, stage, list[static_cast<size_t>(pick(static_cast<int>(list.size())))]);
      }
    }
    in.flush_driver();
  } else if (op < 46) {
    // Exact delete, mostly of a live flow
    std::vector<size_t> live;
    for (size_t i = 0; i < side.flows.size(); ++i)
      if (side.flows[i].live) live.push_back(i);
    if (!live.empty()) {
      Flow& f = side.flows[live[static_cast<size_t>(pick(static_cast<int>(live.size())))]];
      d.delete_flow(f.stage, f.group, f.values);
      if (d.out.back().expected.status == DEF_ST_OK) {
        f.live = false;
        if (f.group == side.region_groups[static_cast<size_t>(f.stage)])
          side.deleted_since_refusal = true;
      }
      ++side.flow_deletes;
      in.flush_driver();
    }
  } else if (op < 50) {
    const int stage = pick(in.stages);
    const std::vector<int>& list = side.groups[stage];
    d.set_default(stage, list[static_cast<size_t>(pick(static_cast<int>(list.size())))],
                  random_action(side, stage));
    in.flush_driver();
  } else if (op < 56) {
    // Replace a managed segment, then free its old rows with the next commit
    Managed& m = side.managed[static_cast<size_t>(pick(static_cast<int>(side.managed.size())))];
    if (m.stale) {
      d.delete_rows(m.stage, m.free_segment,
                    m.stale_rows >= 64 ? ~uint64_t(0) : (uint64_t(1) << m.stale_rows) - 1);
      m.stale = false;
      commit(side, 1);
    } else {
      write_managed(side, m, true);
      ++side.replacements;
      commit(side, pick(3));
    }
  } else if (op < 70) {
    commit(side, pick(3));
  } else if (op < 86) {
    // Counter read, with or without clear
    const int bank = pick(4);
    post_command(side, cnt_read_command(bank, side.counters[bank][static_cast<size_t>(pick(kCounterPool))],
                                        chance(40)));
    ++side.reads;
  } else if (op < 89) {
    // A header in flight during the write may take either setting. Where both give the same
    // result but name other counters or meters, the bench cannot tell which the block updated,
    // so the taps are drained first.
    const int port = pick(2);
    const std::vector<int>& list = side.groups[0];
    const int group = list[static_cast<size_t>(pick(static_cast<int>(list.size())))];
    const int queue = pick(4096);
    traffic_ = false;
    bench_.drain();
    bench_.set_port_config(in.which, port, group, queue);
    bench_.run(DEF_SLOT_FRAME);
    traffic_ = true;
  } else if (op < 92) {
    int queues[16];
    for (int& q : queues) q = pick(4096);
    post_command(side, rss_table_command(side.contexts[static_cast<size_t>(pick(4))], 16 * pick(8), queues));
  } else if (op < 94) {
    read_stash(side);
  } else if (op < 97) {
    write_meter(side, any_meter(side), line_rate_meter());
  } else if (op < 99) {
    read_meter(side, any_meter(side), chance(50));
  } else {
    in.driver->nop();
    in.flush_driver();
  }
}

PacketSpec RandomPolicy::random_frame() {
  PacketSpec s = random_packet(rng_, mix_);

  // L4 type other, which the mix does not draw
  if (chance(6)) {
    if (s.tunnel.type) {
      s.inner_l4.type = 0;
      s.inner_ip.proto = 99;
    } else {
      s.l4.type = 0;
      s.ip.proto = static_cast<uint8_t>(chance(50) ? 99 : 50);
    }
  }

  // First and later fragments, which the mix does not draw either
  if (chance(4) && !s.tunnel.type) {
    const bool later = chance(50);
    if (s.ip.version == 4) {
      s.ip.frag = static_cast<uint16_t>(later ? 0x0064 : 0x2000);
    } else {
      s.ip.ext = {44};
      s.ip.frag = static_cast<uint16_t>(later ? 100 << 3 : 1);
    }
  }
  return s;
}

// A target's own packet, or one at a range edge or a near miss of one predicate
PacketSpec RandomPolicy::targeted_frame(Side& side) {
  const Target& t = side.targets[static_cast<size_t>(pick(static_cast<int>(side.targets.size())))];
  PacketSpec s = t.spec;
  if (t.preds.empty() || chance(60)) return s;
  const Pred& p = t.preds[static_cast<size_t>(pick(static_cast<int>(t.preds.size())))];
  const bool tunnel = s.tunnel.type != 0;
  L4Spec& l4 = tunnel ? s.inner_l4 : s.l4;
  IpSpec& ip = tunnel ? s.inner_ip : s.ip;
  uint16_t* port = nullptr;
  if (p.field == F_SPORT) port = &l4.sport;
  if (p.field == F_DPORT) port = &l4.dport;
  if (p.field == F_O_DPORT && !tunnel) port = &s.l4.dport;
  if (port && p.kind == P_RANGE) {
    const int edge = pick(4);
    if (edge == 0) *port = static_cast<uint16_t>(p.low);
    if (edge == 1) *port = static_cast<uint16_t>(p.high);
    if (edge == 2 && p.low > 0) *port = static_cast<uint16_t>(p.low - 1);
    if (edge == 3 && p.high < 0xFFFF) *port = static_cast<uint16_t>(p.high + 1);
  } else if (port && p.kind == P_VALMASK && p.mask) {
    int bit;
    do {
      bit = pick(16);
    } while (!(p.mask >> bit & 1u));
    *port = static_cast<uint16_t>(*port ^ (1u << bit));
  } else if (p.kind == P_PREFIX && p.length > 0 &&
             (p.field == F_V4_SRC || p.field == F_V4_DST || p.field == F_V6_SRC ||
              p.field == F_V6_DST)) {
    const bool v4 = p.field == F_V4_SRC || p.field == F_V4_DST;
    uint8_t* address = (p.field == F_V4_SRC || p.field == F_V6_SRC) ? ip.src : ip.dst;
    const int bit = pick(p.length);
    const int byte = (v4 ? 12 : 0) + bit / 8;
    address[byte] = static_cast<uint8_t>(address[byte] ^ (0x80u >> (bit % 8)));
  }
  return s;
}

// Frames past the window now and then, a few past the length limit, some with an IP length
// field that differs from the frame, so the estimate and the true length differ
void RandomPolicy::draw_length(PacketSpec& spec) {
  const int r = pick(1000);
  if (r >= 50) return;
  if (r < 35)
    spec.length = DEF_WIN_BYTES + 1 + pick(1500 - DEF_WIN_BYTES);
  else if (r < 47)
    spec.length = 1500 + pick(9000 - 1500 + 1);
  else
    spec.length = kLengthLimit + 1 + pick(4000);
  if (spec.ip.version && chance(25)) spec.ip.length_field = std::max(64, spec.length - 60 + pick(513) - 256);
}

// Beats after the window with only their low bytes kept, as the taps allow
void RandomPolicy::draw_keep(Frame& f) {
  int left = static_cast<int>(f.packet.bytes.size()) - DEF_WIN_BYTES;
  if (left <= 0 || !chance(30)) return;
  f.beat_bytes.assign(2, 64);
  while (left > 0) {
    const int kept = chance(40) ? 1 + pick(64) : 64;
    f.beat_bytes.push_back(kept);
    left -= kept;
  }
  ++sent_[6];
}

// Top up every tap to line rate
void RandomPolicy::feed() {
  if (bench_.cycle >= next_note_) {
    std::printf("cycle %llu: %llu rx and %llu tx commands completed, %llu and %llu results\n",
                static_cast<unsigned long long>(bench_.cycle),
                static_cast<unsigned long long>(bench_.rx().ring.completions),
                static_cast<unsigned long long>(bench_.tx().ring.completions),
                static_cast<unsigned long long>(bench_.rx().results),
                static_cast<unsigned long long>(bench_.tx().results));
    next_note_ += 10000;
  }
  if (!traffic_) return;
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) {
      Instance& in = *bench_.inst[w];
      if (in.mac[p].backlog() >= 2) continue;
      const int r = pick(100);
      PacketSpec spec;
      if (r < 50 && !side_[w].targets.empty()) {
        spec = targeted_frame(side_[w]);
        draw_length(spec);
        ++sent_[1];
      } else if (r < 96) {
        spec = random_frame();
        draw_length(spec);
        ++sent_[0];
      } else {
        // Two extension headers of 40 bytes push L4 past the window
        spec = random_frame();
        spec.tunnel = TunnelSpec();
        spec.ip = IpSpec();
        spec.ip.version = 6;
        spec.ip.src[0] = 0x20;
        spec.ip.dst[15] = static_cast<uint8_t>(pick(4));
        spec.ip.ext = {0, static_cast<uint8_t>(chance(50) ? 60 : 43)};
        spec.ip.ext_units = 3 + pick(3);
        spec.l4.type = chance(50) ? DEF_L4_TCP : DEF_L4_UDP;
        ++sent_[2];
      }
      Frame f = bench_.make_frame(spec);
      const int beats = static_cast<int>((f.packet.bytes.size() + 63) / 64);
      if (chance(3)) {
        f.error_beat = pick(std::min(beats, 3));
        ++sent_[3];
      }
      if (chance(1)) f.beat_gap = 1 + pick(3);
      draw_keep(f);
      if (f.packet.bytes.size() > static_cast<size_t>(DEF_WIN_BYTES)) ++sent_[4];
      if (f.packet.bytes.size() > static_cast<size_t>(kLengthLimit)) ++sent_[5];
      in.send(f, p);
    }
}

void RandomPolicy::run_for(uint64_t cycles) {
  const uint64_t end = bench_.cycle + cycles;
  while (bench_.cycle < end) {
    feed();
    bench_.step();
  }
}

void RandomPolicy::wait_rings(uint64_t limit) {
  bench_.wait_until(
      [&] {
        feed();
        return bench_.rx().ring.idle() && bench_.tx().ring.idle();
      },
      limit, "commands to complete");
}

// Register reads stall the feed, so each tap gets a longer backlog first. The count is
// compared only when no command is in flight.
void RandomPolicy::read_stash(Side& side) {
  if (traffic_)
    for (int p = 0; p < 2; ++p)
      for (int w = 0; w < 2; ++w)
        while (bench_.inst[w]->mac[p].backlog() < 12)
          bench_.inst[w]->send(bench_.make_frame(random_frame()), p);
  if (!side.in->ring.idle()) {
    bench_.read(side.in->which, DFC_REG_STASH_USED);
    return;
  }
  bench_.check_reg(side.in->which, DFC_REG_STASH_USED,
                   static_cast<uint32_t>(side.in->core.stash_used()), "STASH_USED");
}

void RandomPolicy::report() {
  uint64_t timed = 0;
  for (int w = 0; w < 2; ++w)
    for (int p = 0; p < 2; ++p) timed += bench_.inst[w]->mac[p].timed_starts;
  std::printf("frames: %llu random, %llu drawn from rules and flows, %llu deep IPv6, %llu with an "
              "error, %llu longer than the window, %llu past the length limit, %llu with partly "
              "kept beats, %llu started at a commit time\n",
              static_cast<unsigned long long>(sent_[0]), static_cast<unsigned long long>(sent_[1]),
              static_cast<unsigned long long>(sent_[2]), static_cast<unsigned long long>(sent_[3]),
              static_cast<unsigned long long>(sent_[4]), static_cast<unsigned long long>(sent_[5]),
              static_cast<unsigned long long>(sent_[6]), static_cast<unsigned long long>(timed));
  for (int w = 0; w < 2; ++w) {
    const PostModel& post = side_[w].in->post;
    std::printf("%s: %llu long frames counted at lookup, %llu held to tlast, %llu meter "
                "differences charged, %llu clipped, %llu wildcard rows reused, %llu RSS results "
                "in context order\n",
                side_[w].in->name, static_cast<unsigned long long>(post.known_at_lookup),
                static_cast<unsigned long long>(post.held_updates),
                static_cast<unsigned long long>(post.corrections),
                static_cast<unsigned long long>(post.clipped_corrections),
                static_cast<unsigned long long>(side_[w].in->driver->rows_reused),
                static_cast<unsigned long long>(side_[w].rss_ordered));
  }

  // Every kind of frame that the run claims was drawn
  if (!sent_[4] || !sent_[6]) bench_.error("no frame longer than the window or with partly kept beats");
  uint64_t timed_commits = side_[0].commits[2] + side_[1].commits[2];
  if (timed_commits && !timed) bench_.error("no frame started at a commit time");
  for (int w = 0; w < 2; ++w) {
    const Side& side = side_[w];
    const Instance& in = *side.in;
    std::printf("%s: %llu results, %llu bursts, %llu single inserts, %llu rule deletes, %llu "
                "replacements, %zu flows, %llu flow deletes, %llu region inserts, %zu refused, "
                "%llu retries, commits %llu past %llu ahead %llu at a frame time, %llu counter "
                "reads, %llu counter reads checked, %llu metered, %llu RSS hashes, stash high %d, "
                "%llu headers allowed either epoch, %llu writes of named meters, %llu headers on "
                "a meter with its write in flight, %llu meter reads sent, %llu checked\n",
                in.name, static_cast<unsigned long long>(in.results),
                static_cast<unsigned long long>(side.bursts),
                static_cast<unsigned long long>(side.single_inserts),
                static_cast<unsigned long long>(side.rule_deletes),
                static_cast<unsigned long long>(side.replacements), side.flows.size(),
                static_cast<unsigned long long>(side.flow_deletes),
                static_cast<unsigned long long>(side.region_inserts), side.refused.size(),
                static_cast<unsigned long long>(side.retries),
                static_cast<unsigned long long>(side.commits[0]),
                static_cast<unsigned long long>(side.commits[1]),
                static_cast<unsigned long long>(side.commits[2]),
                static_cast<unsigned long long>(side.reads),
                static_cast<unsigned long long>(in.post.reads_checked),
                static_cast<unsigned long long>(in.post.metered),
                static_cast<unsigned long long>(in.post.rss_hashed), in.core.stash_high,
                static_cast<unsigned long long>(in.uncertain_epochs),
                static_cast<unsigned long long>(side.meter_writes),
                static_cast<unsigned long long>(in.post.written_in_flight),
                static_cast<unsigned long long>(side.meter_reads),
                static_cast<unsigned long long>(in.post.meter_reads_checked));
    if (!side.meter_writes) bench_.error(std::string(in.name) + ": no named meter was written");
  }
}

// Policy, rules and flows of both instances, with traffic from the wildcard fill on
void RandomPolicy::setup(double fill_low, bool whole_stage) {
  bench_.power_up();

  // Sample frames within the capture window. Longer frames are drawn only for the taps.
  mix_.tunnel_percent = 35;
  mix_.ipv6_percent = 40;
  mix_.vlan_percent = 20;
  mix_.ext_percent = 15;
  mix_.options_percent = 10;
  mix_.max_length = DEF_WIN_BYTES;
  for (int i = 0; i < kSamples; ++i) samples_.push_back(sample_of(random_frame()));

  // Groups, profiles, prefixes, defaults, counters, meters and RSS
  for (int w = 0; w < 2; ++w) {
    Side& side = side_[w];
    side.in = bench_.inst[w].get();
    side.in->driver->reserved_rows = kSegmentRules;
    side.in->on_result = [this, w](const Expected& e, const Result& got) {
      check_rss_order(side_[w], e, got);
    };
    configure_post(side);
    declare_prefixes(side);
    define_groups(side);
    for (int p = 0; p < 2; ++p)
      bench_.set_port_config(w, p, side.groups[0][static_cast<size_t>(p)], pick(4096));
    for (int s = 0; s < side.in->stages; ++s) {
      Managed m;
      m.stage = s;
      m.position = side.in->wc_rules / kSegmentRules - 1;
      m.spare = m.position + 1;
      m.live_segment = m.position;
      m.free_segment = m.spare;
      side.managed.push_back(m);
    }
    commit(side, 0);
  }
  wait_rings(200000);
  std::printf("setup done at cycle %llu\n", static_cast<unsigned long long>(bench_.cycle));

  // Wildcard fill of every stage in stage order, so later stages see the jumps of earlier ones.
  // With whole_stage, one receive stage and the transmit stage are filled whole.
  traffic_ = true;
  const int whole = pick(4);
  for (int w = 0; w < 2; ++w) {
    Side& side = side_[w];
    for (int s = 0; s < side.in->stages; ++s) {
      const bool all = full_ || (whole_stage && (w == kTransmit || s == whole));
      fill_stage(side, s, all ? 1.0 : fill_low + 0.05 * pick(5));
      write_managed(side, side.managed[static_cast<size_t>(s)], false);
      for (int g : side.groups[s])
        for (int n = 0; n < 4; ++n) add_flow(side, s, g);
      commit(side, 1);
    }
  }
  wait_rings(400000);
  std::printf("wildcard fill done at cycle %llu\n", static_cast<unsigned long long>(bench_.cycle));

  // Exact flows concentrated on a few buckets of every stage, so the mover and the stash work
  // at high fill
  int flows[2];
  for (int w = 0; w < 2; ++w) {
    Side& side = side_[w];
    side.region_buckets = full_ ? side.in->ex_buckets : kRegionBuckets;
    const int places = 2 * side.region_buckets * DEF_EX_WAYS;
    flows[w] = full_ ? places * 95 / 100 : places + DEF_EX_STASH + 2;
    std::printf("%s: %d exact flows over %d buckets of each table in every stage\n",
                side.in->name, flows[w], side.region_buckets);
  }
  fill_regions(flows);
  for (int w = 0; w < 2; ++w) commit(side_[w], 1);
  wait_rings(400000);
}

// Stop the traffic and check every counter, statistic and the stash
void RandomPolicy::final_checks() {
  for (int w = 0; w < 2; ++w) commit(side_[w], 1);
  wait_rings(400000);
  traffic_ = false;
  bench_.drain();
  bench_.run(DEF_SLOT_FRAME);
  bench_.drain();
  for (int pass = 0; pass < 2; ++pass) {
    for (int w = 0; w < 2; ++w)
      for (int b = 0; b < 4; ++b)
        for (int index : side_[w].counters[b])
          post_command(side_[w], cnt_read_command(b, index, pass == 0 && chance(50)));
    wait_rings(200000);
  }

  // Both halves of every meter, named or spare
  uint64_t checked[2];
  for (int w = 0; w < 2; ++w) {
    Side& side = side_[w];
    checked[w] = side.in->post.meter_reads_checked;
    for (const std::vector<int>* list : {&side.meters, &side.spare_meters})
      for (int m : *list) {
        read_meter(side, m, true);
        read_meter(side, m, false);
      }
  }
  wait_rings(200000);
  bench_.drain();
  for (int w = 0; w < 2; ++w) {
    const Side& side = side_[w];
    const size_t sent = 2 * (side.meters.size() + side.spare_meters.size());
    const uint64_t done = side.in->post.meter_reads_checked - checked[w];
    std::printf("%s: %llu meter reads at the end checked of %zu\n", side.in->name,
                static_cast<unsigned long long>(done), sent);
    if (done != sent) bench_.error(std::string(side.in->name) + ": meter reads at the end unchecked");
    if (side.in->post.pending_reads())
      bench_.error(std::string(side.in->name) + ": counter or meter reads left unchecked");
  }
  report();
  for (int w = 0; w < 2; ++w) bench_.check_stats(w);
}

void RandomPolicy::run() {
  const std::string fill = bench_.context->commandArgsPlusMatch("fill=");
  full_ = fill == "+fill=full";
  bench_.watchdog = full_ ? 4000000 : 400000;
  setup(0.2, true);

  // Commands under traffic
  const uint64_t churn = full_ ? 60000 : 10000;
  std::printf("random commands for %llu cycles from cycle %llu\n",
              static_cast<unsigned long long>(churn), static_cast<unsigned long long>(bench_.cycle));
  // Commits hold the ring for long stretches, so a meter that actions name is also written at
  // fixed intervals, whatever the churn draws
  const uint64_t end = bench_.cycle + churn;
  uint64_t next_meter_write = bench_.cycle;
  while (bench_.cycle < end) {
    if (bench_.cycle >= next_meter_write) {
      for (int w = 0; w < 2; ++w) {
        Side& side = side_[w];
        const int m = side.meters[static_cast<size_t>(pick(static_cast<int>(side.meters.size())))];
        write_meter(side, m, line_rate_meter());
      }
      next_meter_write += kMeterWriteInterval;
    }
    for (int w = 0; w < 2; ++w)
      if (side_[w].in->ring.queue.size() < 3) churn_step(side_[w]);
    run_for(16);
  }
  final_checks();
}

}  // namespace random_test

bool run_random_test(Bench& bench, const std::string& name) {
  if (name == "random_policy")
    random_test::RandomPolicy(bench).run();
  else if (name == "update_stress")
    random_test::RandomPolicy(bench).run_stress();
  else
    return false;
  return true;
}
