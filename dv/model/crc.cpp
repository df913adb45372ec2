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

}  // namespace

uint32_t crc32_ieee(const uint8_t* data, size_t n) { return crc_reflected(data, n, 0xEDB88320u); }

uint32_t crc32_castagnoli(const uint8_t* data, size_t n) {
  return crc_reflected(data, n, 0x82F63B78u);
}
