// Flow keys of the exact-table tests

#ifndef DFC_FLOWS_H
#define DFC_FLOWS_H

#include <cstdint>
#include <vector>

#include "dfc_defs.h"
#include "packet.h"
#include "ref_model.h"

// A TCP flow over IPv4; tests that need many flows vary the source address
struct FlowKey {
  uint32_t src = 0;
  uint32_t dst = 0x0A010203;
  uint16_t sport = 80;
  uint16_t dport = 8080;
};

// Outer IPv4 five-tuple, as the exact template reads it
inline std::vector<ExField> five_tuple() {
  return {{DEF_HV_OUTER + DEF_L_L3INFO, 1, 0x03},  {DEF_HV_OUTER + DEF_L_SRC + 12, 4, 0xFF},
          {DEF_HV_OUTER + DEF_L_DST + 12, 4, 0xFF}, {DEF_HV_OUTER + DEF_L_PROTO, 1, 0xFF},
          {DEF_HV_OUTER + DEF_L_SPORT, 2, 0xFF},    {DEF_HV_OUTER + DEF_L_DPORT, 2, 0xFF},
          {DEF_HV_OUTER + DEF_L_L4TYPE, 1, 0xFF}};
}

// Template bytes of a flow under five_tuple()
inline std::vector<uint8_t> flow_bytes(const FlowKey& f) {
  return {1u << DEF_L3I_IPV4,
          static_cast<uint8_t>(f.src >> 24),
          static_cast<uint8_t>(f.src >> 16),
          static_cast<uint8_t>(f.src >> 8),
          static_cast<uint8_t>(f.src),
          static_cast<uint8_t>(f.dst >> 24),
          static_cast<uint8_t>(f.dst >> 16),
          static_cast<uint8_t>(f.dst >> 8),
          static_cast<uint8_t>(f.dst),
          6,
          static_cast<uint8_t>(f.sport >> 8),
          static_cast<uint8_t>(f.sport),
          static_cast<uint8_t>(f.dport >> 8),
          static_cast<uint8_t>(f.dport),
          DEF_L4_TCP};
}

// Frame of a flow; the TCP flags are outside the key
inline PacketSpec flow_packet(const FlowKey& f, uint8_t tcp_flags) {
  PacketSpec s;
  s.ip.version = 4;
  for (int i = 0; i < 4; ++i) {
    s.ip.src[12 + i] = static_cast<uint8_t>(f.src >> (24 - 8 * i));
    s.ip.dst[12 + i] = static_cast<uint8_t>(f.dst >> (24 - 8 * i));
  }
  s.l4.type = DEF_L4_TCP;
  s.l4.sport = f.sport;
  s.l4.dport = f.dport;
  s.l4.tcp_flags = tcp_flags;
  return s;
}

// Info field of an exact insert or delete completion
inline uint32_t place_info(int table, int way, int bucket) {
  return static_cast<uint32_t>(table | way << 2 | bucket << 4);
}

#endif
