// Functional coverage of the top-level bench

#ifndef DFC_FCOV_H
#define DFC_FCOV_H

#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bits.h"
#include "packet.h"

class Instance;
struct Expected;
struct Result;
struct PostRequest;
struct Command;
struct Accepted;
class Packet;

// Bins are declared up front, so a bin that nothing reaches still prints with a count of 0
class Fcov {
 public:
  Fcov();

  // Count a bin; an undeclared name is a bench error
  void hit(const std::string& bin, uint64_t count = 1);

  // Observers called by the bench
  void header(const Instance& in, const Packet& packet, const Accepted& a, const Hv& hv,
              bool parse_error);
  void result(const Instance& in, const Expected& e, const Result& got, const PostRequest& req);
  void completion(const Instance& in, const Command& cmd, const Bits& got);
  void cycle(const Instance& in, int refused);
  void register_read(uint16_t addr, uint32_t value);

  // One FCOV line per bin
  void print() const;
  std::vector<std::string> undeclared;

 private:
  std::map<std::string, uint64_t> bins_;

  // Per instance: the run of results on one counter set and meter
  struct Run {
    std::string key;
    int length = 0;
  };
  Run run_[2];

  // Per instance and stage: keys refused with STASH_FULL, and those with a delete since
  std::set<std::string> refused_[2][4];
  std::set<std::string> deleted_since_[2][4];

  bool full_[2][2] = {{false, false}, {false, false}};

  void declare(const std::string& bin) { bins_[bin]; }
};

#endif
