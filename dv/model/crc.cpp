// Bitwise CRC-32 and CRC-32C

#include "crc.h"

namespace {

uint32_t crc_reflected(const uint8_t* data, size_t n, uint32_t poly) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < n; ++i) {
    crc ^= data[i];
    for (int b = 0; b < 8; ++b) crc = (crc & 1u) ? (crc >> 1) ^ poly : crc >> 1;
  }
  return crc ^ 0xFFFFFFFFu;
}

struct Table {
  uint32_t entry[256];
  explicit Table(uint32_t poly) {
    for (uint32_t i = 0; i < 256; ++i) {
      uint32_t c = i;
      for (int b = 0; b < 8; ++b) c = (c & 1u) ? (c >> 1) ^ poly : c >> 1;
      entry[i] = c;
    }
  }
  uint32_t update(uint32_t crc, const uint8_t* data, size_t n) const {
    for (size_t i = 0; i < n; ++i) crc = entry[(crc ^ data[i]) & 0xFFu] ^ (crc >> 8);
    return crc;
  }
  uint32_t run(const uint8_t* data, size_t n) const {
    return update(0xFFFFFFFFu, data, n) ^ 0xFFFFFFFFu;
  }
};

const Table ieee_table(0xEDB88320u);
const Table castagnoli_table(0x82F63B78u);

}  // namespace

uint32_t crc32_ieee_fast(const uint8_t* data, size_t n) { return ieee_table.run(data, n); }

uint32_t crc32_castagnoli_fast(const uint8_t* data, size_t n) {
  return castagnoli_table.run(data, n);
}

uint32_t crc32_ieee(const uint8_t* data, size_t n) { return crc_reflected(data, n, 0xEDB88320u); }

uint32_t crc32_castagnoli(const uint8_t* data, size_t n) {
  return crc_reflected(data, n, 0x82F63B78u);
}

uint32_t crc32_ieee_update(uint32_t state, const uint8_t* data, size_t n) {
  return ieee_table.update(state, data, n);
}

uint32_t crc32_castagnoli_update(uint32_t state, const uint8_t* data, size_t n) {
  return castagnoli_table.update(state, data, n);
}
