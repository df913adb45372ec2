// Helpers shared by the post-section tests

#ifndef DFC_TESTS_POST_H
#define DFC_TESTS_POST_H

#include <cstdint>
#include <string>
#include <vector>

#include "bench.h"

struct CounterId {
  int bank;
  int index;
};

// Rates are bytes per ns with 24 fraction bits
uint32_t rate(double bytes_per_ns);
MeterConfig meter(double cir, double pir, uint32_t cbs, uint32_t pbs, bool aware, bool drop_red);
PacketSpec udp_v4(uint32_t src, uint32_t dst, uint16_t sport, uint16_t dport, int length);
Action counted(int bank, int index, int meter_index);

// Send a command whose writes the post-section model follows
void issue(Bench& bench, Instance& in, Command c);
void read_counter(Bench& bench, Instance& in, const CounterId& c, bool clear);
void read_meter(Bench& bench, Instance& in, int meter, bool config);

// Read both halves of every meter of each instance once the traffic has drained, which the
// model checks exactly
void read_back_meters(Bench& bench, const std::vector<int>* meters);
void wait_ring(Bench& bench, Instance& in);
bool rings_idle(Bench& bench);
bool macs_idle(Bench& bench);

void check_reads_settled(Bench& bench);
void print_post(Bench& bench);

bool run_length_test(Bench& bench, const std::string& name);
bool run_meter_test(Bench& bench, const std::string& name);
bool run_meter_edge_test(Bench& bench, const std::string& name);

#endif
