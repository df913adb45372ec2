// Bitwise CRC-32 and CRC-32C

#ifndef DFC_CRC_H
#define DFC_CRC_H

#include <cstddef>
#include <cstdint>

uint32_t crc32_ieee(const uint8_t* data, size_t n);
uint32_t crc32_castagnoli(const uint8_t* data, size_t n);

// Table-driven versions for key searches
uint32_t crc32_ieee_fast(const uint8_t* data, size_t n);
uint32_t crc32_castagnoli_fast(const uint8_t* data, size_t n);

// Raw register update, without the initial and final inversion
uint32_t crc32_ieee_update(uint32_t state, const uint8_t* data, size_t n);
uint32_t crc32_castagnoli_update(uint32_t state, const uint8_t* data, size_t n);

#endif
