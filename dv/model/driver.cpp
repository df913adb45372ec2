// Driver model: generic-flow rules to commands

#include "driver.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "dfc_defs.h"
#include "range_cover.h"

namespace {

const int kNoSlot = 1 << 30;

void fail(const char* msg) {
  std::fprintf(stderr, "driver: %s\n", msg);
  std::abort();
}

}  // namespace

Command make_command(int opcode, int stage, int beats, int tag) {
  Command c;
  c.opcode = opcode;
  c.tag = tag & 0xFFFF;
  c.beats.assign(std::max(beats, 1), Bits(256));
  c.beats[0].set(DEF_CMD_OPCODE, 8, opcode);
  c.beats[0].set(DEF_CMD_BEATS, 8, beats & 0xFF);
  c.beats[0].set(DEF_CMD_TAG, 16, c.tag);
  c.beats[0].set(DEF_CMD_STAGE, 2, stage);
  return c;
}

Command mtr_read_command(int meter, bool config) {
  Command c = make_command(DEF_OP_MTR_READ, 0, 1, 0);
  c.what = config ? "meter configuration read" : "meter bucket read";
  c.beats[0].set(DEF_CMD_MTR_METER, 10, meter);
  c.beats[0].set(DEF_CMD_MTR_CONFIG, 1, config);
  return c;
}

Driver::Driver(bool receive, int stages, int wc_rules)
    : receive_(receive), stages_(stages), wc_rules_(wc_rules) {
  shadow.stages.resize(stages);
  next_.assign(stages, Layout{0, 0});
  pending_.resize(stages);
  deleted_.resize(stages);
  reusable_.resize(stages);
}

Command Driver::header(int opcode, int stage, int beats, const std::string& what) {
  Command c = make_command(opcode, stage, beats, next_tag++);
  c.what = what;
  return c;
}

void Driver::declare_prefix(Field table, U128 value, int length) {
  std::vector<Declared>& list = declared_[table];
  const int cw = field_info(table).class_width;
  const int entry = static_cast<int>(list.size());
  const int cls = entry + 1;
  const int entries = model ? model->sizes().lpm_entries : DEF_LPM_ENTRIES;
  if (entry >= entries || cls >= (1 << cw)) fail("class-code table full");
  list.push_back({value, length, cls});

  Command c = header(DEF_OP_LPM_WRITE, 0, 1, "lpm write");
  c.beats[0].set(64, 4, table);
  c.beats[0].set(72, 5, entry);
  c.beats[0].set(80, 8, length);
  c.beats[0].set(88, 8, cls);
  c.beats[0].set(96, 64, value.lo);
  c.beats[0].set(160, 64, value.hi);
  emit(c);
}

void Driver::declare_range(int field, int entry, int cls, uint16_t low, uint16_t high) {
  Command c = header(DEF_OP_RNG_WRITE, 0, 1, "range write");
  c.beats[0].set(64, 1, field);
  c.beats[0].set(72, 4, entry);
  c.beats[0].set(80, 8, cls);
  c.beats[0].set(96, 16, low);
  c.beats[0].set(112, 16, high);
  emit(c);
}

int Driver::field_nibbles(Field f) const {
  const FieldInfo& info = field_info(f);
  if (is_class_field(f)) return (info.class_width + 3) / 4;
  return info.width / 4;
}

// Short field vector nibble that holds nibble k (0 = least significant) of a field
int Driver::sfv_nibble(Field f, int k) const {
  if (is_class_field(f)) return 2 * (DEF_SFV_CLS + f) + k;
  const FieldInfo& info = field_info(f);
  const int bytes = info.width / 8;
  return 2 * (info.sfv_byte + bytes - 1 - k / 2) + (k % 2);
}

void Driver::define_group(int stage, int group, const std::vector<Field>& wc_fields,
                          const std::vector<ExField>& ex_fields, bool exact) {
  Bits prof(768);

  // Exact key selectors and masks
  int j = 0;
  for (const ExField& f : ex_fields)
    for (int i = 0; i < f.bytes; ++i, ++j) {
      if (j >= DEF_EX_SEL_N) fail("exact template too long");
      prof.set(DEF_PROF_BSEL + 8 * j, 8, f.offset + i);
      prof.set(DEF_PROF_MASK + 8 * j, 8, f.mask);
    }

  // Wildcard nibble selectors
  int k = 0;
  for (Field f : wc_fields)
    for (int n = 0; n < field_nibbles(f); ++n, ++k) {
      if (k >= DEF_WC_SEL_N) fail("wildcard template too long");
      prof.set(DEF_PROF_NSEL + DEF_WC_SEL_W * k, DEF_WC_SEL_W, sfv_nibble(f, n));
    }
  prof.set(DEF_PROF_EXEN, 1, exact);

  Command c = header(DEF_OP_PROFILE, stage, 4, "profile");
  c.beats[0].set(64, 4, group);
  for (int b = 0; b < 3; ++b) c.beats[1 + b].set_bits(0, prof, 256 * b, 256);
  emit(c);

  GroupState& g = shadow.stages[stage][group];
  g.exact_enabled = exact;
  g.ex_template = ex_fields;
  g.wc_template = wc_fields;
}

void Driver::set_default(int stage, int group, const Action& action) {
  Command c = header(DEF_OP_DEFAULT, stage, 1, "default");
  c.beats[0].set(64, 4, group);
  c.beats[0].set_bits(96, action.bits(), 0, 96);
  emit(c);
  shadow.stages[stage][group].default_action = action;
}

std::vector<std::pair<uint64_t, uint64_t>> Driver::alternatives(const Pred& p) const {
  std::vector<std::pair<uint64_t, uint64_t>> alts;
  const FieldInfo& info = field_info(p.field);
  if (is_class_field(p.field)) {
    if (p.kind != P_PREFIX) fail("class-code fields take prefixes");
    bool declared = false;
    const uint64_t full = (uint64_t(1) << info.class_width) - 1;
    for (const Declared& d : declared_[p.field]) {
      if (d.length == p.length && prefix_match(d.value, p.value, p.length, info.width))
        declared = true;
      if (d.length >= p.length && prefix_match(d.value, p.value, p.length, info.width))
        alts.push_back({static_cast<uint64_t>(d.cls), full});
    }
    if (!declared) fail("prefix used by a rule was not declared");
    return alts;
  }
  const uint64_t full = (info.width == 64) ? ~uint64_t(0) : (uint64_t(1) << info.width) - 1;
  if (p.kind == P_VALMASK) {
    alts.push_back({p.value.lo & p.mask, p.mask & full});
  } else if (p.kind == P_RANGE) {
    for (const CoverEntry& e : range_cover(p.low, p.high, info.width))
      alts.push_back({e.value, full & ~e.wildcard});
  } else {
    fail("raw fields take values or ranges");
  }
  return alts;
}

std::vector<Driver::Row> Driver::rule_rows(int stage, int group, const std::vector<Pred>& preds,
                                           const Action& action) const {
  const GroupState& g = shadow.stages[stage][group];

  // Expand every predicate into value and mask alternatives, then take the product
  std::vector<std::pair<Bits, Bits>> rows(1, {Bits(96), Bits(96)});
  rows[0].first.set(92, 4, group);
  rows[0].second.set(92, 4, 0xF);
  for (const Pred& p : preds) {
    int base = 0;
    bool found = false;
    for (Field f : g.wc_template) {
      if (f == p.field) {
        found = true;
        break;
      }
      base += field_nibbles(f);
    }
    if (!found) fail("rule names a field outside its group template");
    const int nibbles = field_nibbles(p.field);
    std::vector<std::pair<Bits, Bits>> next;
    for (const auto& alt : alternatives(p))
      for (const auto& row : rows) {
        std::pair<Bits, Bits> r = row;
        for (int n = 0; n < nibbles; ++n) {
          r.first.set(4 * (base + n), 4, alt.first >> (4 * n));
          r.second.set(4 * (base + n), 4, alt.second >> (4 * n));
        }
        next.push_back(r);
      }
    rows.swap(next);
  }

  std::vector<Row> out;
  for (const auto& row : rows) {
    Row r;
    r.value = row.first;
    r.mask = row.second;
    r.action = action;
    out.push_back(r);
  }
  return out;
}

int Driver::add_rule(int stage, int group, int priority, const std::vector<Pred>& preds,
                     const Action& action) {
  GroupState& g = shadow.stages[stage][group];
  const std::vector<Row> rows = rule_rows(stage, group, preds, action);

  // Place the rows between the group's rules that precede and follow the new one, in freed
  // slots first and then, when none follows, in the next free slots in search order
  int low;
  int high;
  bounds(stage, group, priority, &low, &high);
  RuleRecord rec{stage, group, priority, {}, sequence_, true};
  std::set<int>& reusable = reusable_[stage];
  auto reuse = reusable.upper_bound(low);
  for (const Row& row : rows) {
    Slot s;
    s.value = row.value;
    s.mask = row.mask;
    s.action = action;
    if (reuse != reusable.end() && *reuse < high) {
      s.physical = *reuse;
      reuse = reusable.erase(reuse);
      ++rows_reused;
    } else {
      Layout& at = next_[stage];
      if (high != kNoSlot) fail("no freed rows left between the rules of the group");
      if (at.position >= wc_rules_ / 64) fail("wildcard rules full");
      s.physical = at.position * 64 + at.rule;
      if (++at.rule == 64) {
        at.rule = 0;
        ++at.position;
      }
    }
    pending_[stage].push_back(s);
    rec.slots.push_back(s.physical);
  }
  records_.push_back(rec);

  WildcardRule wr{priority, sequence_++, preds, action};
  g.rules.push_back(wr);
  std::stable_sort(g.rules.begin(), g.rules.end(),
                   [](const WildcardRule& a, const WildcardRule& b) {
                     return a.priority != b.priority ? a.priority < b.priority
                                                     : a.sequence < b.sequence;
                   });
  return static_cast<int>(records_.size()) - 1;
}

int Driver::free_rules(int stage) const {
  const Layout& at = next_[stage];
  return wc_rules_ - at.position * 64 - at.rule;
}

// Last slot of the live rules that precede a rule of this priority and first slot of those
// that follow it
void Driver::bounds(int stage, int group, int priority, int* low, int* high) const {
  *low = -1;
  *high = kNoSlot;
  for (const RuleRecord& rec : records_) {
    if (!rec.live || rec.stage != stage || rec.group != group) continue;
    for (int slot : rec.slots) {
      if (rec.priority <= priority)
        *low = std::max(*low, slot);
      else
        *high = std::min(*high, slot);
    }
  }
}

int Driver::free_rules(int stage, int group, int priority) const {
  int low;
  int high;
  bounds(stage, group, priority, &low, &high);
  const std::set<int>& reusable = reusable_[stage];
  const int freed = static_cast<int>(
      std::distance(reusable.upper_bound(low), reusable.lower_bound(high)));
  if (high != kNoSlot) return freed;
  return freed + std::max(0, free_rules(stage) - reserved_rows);
}

void Driver::flush() {
  for (int s = 0; s < stages_; ++s) {
    std::vector<Slot>& list = pending_[s];
    size_t i = 0;
    while (i < list.size()) {
      const int seg = list[i].physical / 64;
      const int first = list[i].physical % 64;
      size_t n = 1;
      while (i + n < list.size() && list[i + n].physical == list[i].physical + static_cast<int>(n) &&
             list[i + n].physical / 64 == seg)
        ++n;
      Command c = header(DEF_OP_WC_BURST, s, static_cast<int>(1 + 2 * n), "burst");
      c.beats[0].set(64, 5, seg);
      c.beats[0].set(72, 6, first);
      c.beats[0].set(80, 7, static_cast<uint64_t>(n));
      for (size_t r = 0; r < n; ++r) {
        c.beats[2 * r + 1].set_bits(0, list[i + r].value, 0, 96);
        c.beats[2 * r + 1].set_bits(96, list[i + r].mask, 0, 96);
        c.beats[2 * r + 2].set_bits(0, list[i + r].action.bits(), 0, 96);
      }
      c.rules = static_cast<int>(n);
      rules_written += n;
      emit(c);
      i += n;
    }
    list.clear();
  }
}

void Driver::delete_rule(int id) {
  // Write the rule's rows first, so the delete finds them
  flush();
  RuleRecord& rec = records_[id];
  if (!rec.live) fail("rule already deleted");
  rec.live = false;
  std::vector<WildcardRule>& rules = shadow.stages[rec.stage][rec.group].rules;
  rules.erase(std::remove_if(rules.begin(), rules.end(),
                             [&](const WildcardRule& r) { return r.sequence == rec.sequence; }),
              rules.end());

  // One delete per physical segment touched
  std::vector<int> slots = rec.slots;
  std::sort(slots.begin(), slots.end());
  deleted_[rec.stage].insert(deleted_[rec.stage].end(), slots.begin(), slots.end());
  size_t i = 0;
  while (i < slots.size()) {
    const int seg = slots[i] / 64;
    uint64_t mask = 0;
    while (i < slots.size() && slots[i] / 64 == seg) mask |= uint64_t(1) << (slots[i++] % 64);
    Command c = header(DEF_OP_WC_DELETE, rec.stage, 1, "rule delete");
    c.beats[0].set(64, 5, seg);
    c.beats[0].set(128, 64, mask);
    emit(c);
  }
}

void Driver::write_rows(int stage, int segment, int first, const std::vector<Row>& rows) {
  const size_t n = rows.size();
  Command c = header(DEF_OP_WC_BURST, stage, static_cast<int>(1 + 2 * n), "segment burst");
  c.beats[0].set(64, 5, segment);
  c.beats[0].set(72, 6, first);
  c.beats[0].set(80, 7, static_cast<uint64_t>(n));
  for (size_t r = 0; r < n; ++r) {
    c.beats[2 * r + 1].set_bits(0, rows[r].value, 0, 96);
    c.beats[2 * r + 1].set_bits(96, rows[r].mask, 0, 96);
    c.beats[2 * r + 2].set_bits(0, rows[r].action.bits(), 0, 96);
  }
  c.rules = static_cast<int>(n);
  rules_written += n;
  emit(c);
}

void Driver::delete_rows(int stage, int segment, uint64_t mask) {
  Command c = header(DEF_OP_WC_DELETE, stage, 1, "segment delete");
  c.beats[0].set(64, 5, segment);
  c.beats[0].set(128, 64, mask);
  emit(c);
}

void Driver::swap_segments(int stage, int position_a, int position_b) {
  Command c = header(DEF_OP_WC_SEGSWAP, stage, 1, "segment swap");
  c.beats[0].set(64, 5, position_a);
  c.beats[0].set(72, 5, position_b);
  emit(c);
}

Bits Driver::flow_key(int stage, int group, const std::vector<uint8_t>& values) const {
  const GroupState& g = shadow.stages[stage][group];
  Bits key(320);
  size_t j = 0;
  for (const ExField& f : g.ex_template)
    for (int i = 0; i < f.bytes; ++i, ++j) key.set_byte(static_cast<int>(j), values.at(j) & f.mask);
  key.set(312, 8, static_cast<uint64_t>(group) << 4);
  return key;
}

void Driver::add_flow(int stage, int group, const std::vector<uint8_t>& values,
                      const Action& action) {
  GroupState& g = shadow.stages[stage][group];
  const Bits key = flow_key(stage, group, values);
  Command c = header(DEF_OP_EX_INSERT, stage, 2, "flow insert");
  c.beats[0].set_bits(64, key, 0, 192);
  c.beats[1].set_bits(0, key, 192, 128);
  c.beats[1].set_bits(128, action.bits(), 0, 96);
  const Command& sent = emit(c);
  if (sent.expected.status != DEF_ST_OK) return;

  std::vector<uint8_t> masked;
  size_t j = 0;
  for (const ExField& f : g.ex_template)
    for (int i = 0; i < f.bytes; ++i, ++j) masked.push_back(values.at(j) & f.mask);
  if (!g.flows.count(masked)) g.flows[masked] = action;
}

void Driver::delete_flow(int stage, int group, const std::vector<uint8_t>& values) {
  GroupState& g = shadow.stages[stage][group];
  const Bits key = flow_key(stage, group, values);
  Command c = header(DEF_OP_EX_DELETE, stage, 2, "flow delete");
  c.beats[0].set_bits(64, key, 0, 192);
  c.beats[1].set_bits(0, key, 192, 128);
  emit(c);

  const Command& sent = out.back();
  if (sent.expected.status != DEF_ST_OK && model) return;
  std::vector<uint8_t> masked;
  size_t j = 0;
  for (const ExField& f : g.ex_template)
    for (int i = 0; i < f.bytes; ++i, ++j) masked.push_back(values.at(j) & f.mask);
  g.flows.erase(masked);
}

void Driver::commit(uint64_t time) {
  // Rows deleted before the commit are free once its copy has run, and a burst behind it waits
  // for the copy
  for (int s = 0; s < stages_; ++s) {
    reusable_[s].insert(deleted_[s].begin(), deleted_[s].end());
    deleted_[s].clear();
  }

  Command c = header(DEF_OP_COMMIT, 0, 1, "commit");
  c.beats[0].set(64, 64, time);
  c.commit = true;
  c.commit_time = time;
  c.snapshot = std::make_shared<const RuleSet>(shadow);
  emit(c);
}

void Driver::nop() { emit(header(DEF_OP_NOP, 0, 1, "nop")); }

const Command& Driver::emit(Command c) {
  if (model) {
    const int actual = c.send_last ? static_cast<int>(c.beats.size()) : -1;
    c.expected = model->execute(c.beats, c.send_last, actual);
    if (c.opcode == DEF_OP_EX_INSERT && c.expected.status == DEF_ST_OK)
      c.moves = static_cast<int>(model->last_insert().moves.size());
  }
  out.push_back(c);
  return out.back();
}

void Driver::raw(Command c) {
  if (c.tag == 0) {
    c.tag = next_tag++ & 0xFFFF;
    c.beats[0].set(DEF_CMD_TAG, 16, c.tag);
  }
  if (c.what.empty()) c.what = "raw";
  emit(c);
}
