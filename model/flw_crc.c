/* =============================================================================
 * flw_crc.c : CRC-64 with LBA seed and sector scrambler
 * ========================================================================== */

#include "flw_wr_model.h"

uint64_t flw_crc64_seed(uint64_t lba)
{
  return 0xFFFF000000000000ULL | (lba & 0x0000FFFFFFFFFFFFULL);
}

uint64_t flw_crc64_update(uint64_t crc, const uint8_t *bytes, size_t count)
{
  for (size_t i = 0; i < count; i++) {
    for (int bit = 7; bit >= 0; bit--) {
      uint64_t feedback = (crc >> 63) ^ ((bytes[i] >> bit) & 1u);
      crc <<= 1;
      if (feedback) {
        crc ^= FLW_CRC_POLY;
      }
    }
  }
  return crc;
}

uint64_t flw_crc64(const uint8_t *bytes, size_t count, uint64_t lba)
{
  return flw_crc64_update(flw_crc64_seed(lba), bytes, count);
}

void flw_scramble_bits(uint8_t *bits, size_t count)
{
  uint16_t r = FLW_SCRAMBLER_SEED;

  for (size_t i = 0; i < count; i++) {
    unsigned key = (r >> 15) & 1u;
    unsigned feedback = ((r >> 15) ^ (r >> 13) ^ (r >> 12) ^ (r >> 10)) & 1u;
    bits[i] ^= (uint8_t)key;
    r = (uint16_t)((r << 1) | feedback);
  }
}
