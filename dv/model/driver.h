// Driver model: generic-flow rules to commands

#ifndef DFC_DRIVER_H
#define DFC_DRIVER_H

#include <cstdint>
#include <deque>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "bits.h"
#include "ref_model.h"

struct Command {
  std::vector<Bits> beats;
  int opcode = 0;
  int tag = 0;
  std::string what;
  bool commit = false;
  uint64_t commit_time = 0;
  std::shared_ptr<const RuleSet> snapshot;  // rule set that a commit makes active
  int rules = 0;                            // wildcard rules carried by a burst
  Completion expected;
  bool send_last = true;  // tlast on the final beat
  int moves = -1;         // displacements of an insert that the model accepts
};

// Raw command with its header filled in
Command make_command(int opcode, int stage, int beats, int tag);

// Meter read-back, of the configuration or of the buckets and the meter time
Command mtr_read_command(int meter, bool config);

class Driver {
 public:
  Driver(bool receive, int stages, int wc_rules);

  // Class-code entries that rules may name, written before the rules
  void declare_prefix(Field table, U128 value, int length);
  void declare_range(int field, int entry, int cls, uint16_t low, uint16_t high);

  void define_group(int stage, int group, const std::vector<Field>& wc_fields,
                    const std::vector<ExField>& ex_fields, bool exact);
  void set_default(int stage, int group, const Action& action);

  // Returns the rule id. A rule is searched after the group's rules of the same or a lower
  // priority and ahead of those of a higher one, so a rule of a lower priority than the last
  // needs freed rows between them (free_rules with its priority).
  int add_rule(int stage, int group, int priority, const std::vector<Pred>& preds,
               const Action& action);
  void delete_rule(int id);
  void flush();  // writes the pending rules as bursts

  void add_flow(int stage, int group, const std::vector<uint8_t>& values, const Action& action);
  void delete_flow(int stage, int group, const std::vector<uint8_t>& values);
  Bits flow_key(int stage, int group, const std::vector<uint8_t>& values) const;

  void commit(uint64_t time);
  void nop();

  // Any command, with its completion predicted; a zero tag takes the next one
  void raw(Command c);

  // Free rule slots left in a stage above the rows written so far
  int free_rules(int stage) const;

  // Slots a new rule of the group and priority can take: rows of deleted rules that a later
  // commit freed, between the group's rules that precede it and those that follow it, and the
  // slots above the rows written so far when none follows, less the reserved rows
  int free_rules(int stage, int group, int priority) const;
  int reserved_rows = 0;

  // Rows placed by the caller in a physical segment, outside the driver's own layout. The
  // caller keeps the shadow rule set in step with them.
  struct Row {
    Bits value{96};
    Bits mask{96};
    Action action;
  };
  std::vector<Row> rule_rows(int stage, int group, const std::vector<Pred>& preds,
                             const Action& action) const;
  void write_rows(int stage, int segment, int first, const std::vector<Row>& rows);
  void delete_rows(int stage, int segment, uint64_t mask);
  void swap_segments(int stage, int position_a, int position_b);

  std::deque<Command> out;
  RuleSet shadow;
  CoreModel* model = nullptr;
  int next_tag = 1;
  uint64_t rules_written = 0;
  uint64_t rows_reused = 0;

 private:
  struct Declared {
    U128 value;
    int length;
    int cls;
  };
  struct Slot {
    Bits value{96};
    Bits mask{96};
    Action action;
    int physical;  // physical segment * 64 + rule
  };
  struct RuleRecord {
    int stage;
    int group;
    int priority;
    std::vector<int> slots;
    uint64_t sequence;
    bool live;
  };
  struct Layout {
    int position;
    int rule;
  };

  bool receive_;
  int stages_;
  int wc_rules_;
  std::vector<Declared> declared_[kLpmTables];
  std::vector<Layout> next_;
  std::vector<std::vector<Slot>> pending_;
  std::vector<RuleRecord> records_;
  std::vector<std::vector<int>> deleted_;  // slots deleted since the last commit, by stage
  std::vector<std::set<int>> reusable_;    // slots invisible in both epochs once that commit ran
  uint64_t sequence_ = 0;

  Command header(int opcode, int stage, int beats, const std::string& what);
  const Command& emit(Command c);
  void bounds(int stage, int group, int priority, int* low, int* high) const;
  int sfv_nibble(Field f, int k) const;
  int field_nibbles(Field f) const;
  std::vector<std::pair<uint64_t, uint64_t>> alternatives(const Pred& p) const;
};

#endif
