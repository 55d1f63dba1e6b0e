/* =============================================================================
 * flw_fmt.c : read formatter model, descrambler and CRC check
 * ========================================================================== */

#include <string.h>

#include "flw_model.h"

#define PAYLOAD_BITS (8 * FLW_PAYLOAD_BYTES)

static int field_bit(flw_field_t field)
{
#ifdef FLW_FLOAT
  return field.hard & 1;
#else
  return (field >> 4) & 1;
#endif
}

int flw_fmt_sector(const flw_field_t llr[FLW_N_BITS], uint64_t lba, int has_data,
                   uint64_t status_in, uint32_t beats[FLW_SECTOR_BEATS], uint64_t *status_out)
{
  static uint8_t bits[FLW_K_BITS];
  static uint8_t bytes[FLW_PAYLOAD_BYTES];
  uint64_t stored = 0;
  int crc_ok;
  int result;
  int passes = (int)((status_in >> FLW_STATUS_PASSES_SHIFT) & 7);
  int changed = (int)((status_in >> FLW_STATUS_CHANGED_SHIFT) & 0xFF);
  int syndrome_zero = (status_in & FLW_STATUS_SYNDROME_ZERO) != 0;

  /* Status-only packet */
  if (!has_data) {
    beats[0] = 0;
    result = (status_in & FLW_STATUS_FORCED) ? FLW_RESULT_FAILED : FLW_RESULT_NO_DATA;
    *status_out = (status_in & ~(FLW_STATUS_RESULT_MASK | FLW_STATUS_CRC_OK)) | (uint64_t)result;
    return 1;
  }

  /* Descramble */
  for (int m = 0; m < FLW_K_BITS; m++) {
    bits[m] = (uint8_t)field_bit(llr[m]);
  }
  flw_scramble_bits(bits, FLW_K_BITS);

  /* Beats, stream bit 8j + t on TDATA[8j + 7 - t] */
  memset(bytes, 0, sizeof(bytes));
  for (int w = 0; w < FLW_SECTOR_BEATS; w++) {
    uint32_t beat = 0;
    for (int k = 0; k < 32; k++) {
      int bit = bits[32 * w + k];
      beat |= (uint32_t)bit << (8 * (k / 8) + 7 - k % 8);
      bytes[4 * w + k / 8] |= (uint8_t)(bit << (7 - k % 8));
    }
    beats[w] = beat;
  }

  /* CRC check */
  for (int t = 0; t < 64; t++) {
    stored |= (uint64_t)bits[PAYLOAD_BITS + t] << (63 - t);
  }
  crc_ok = flw_crc64(bytes, FLW_PAYLOAD_BYTES, lba) == stored;

  if (crc_ok && syndrome_zero) {
    result = (passes == 1 && changed == 0) ? FLW_RESULT_CLEAN : FLW_RESULT_CORRECTED;
  } else {
    result = FLW_RESULT_FAILED;
  }
  *status_out = (status_in & ~(FLW_STATUS_RESULT_MASK | FLW_STATUS_CRC_OK)) |
                (crc_ok ? FLW_STATUS_CRC_OK : 0) | (uint64_t)result;
  return FLW_SECTOR_BEATS;
}
