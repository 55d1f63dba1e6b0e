/* =============================================================================
 * flw_encoder.c : QC-LDPC parity-check matrix and staircase encoder
 * ========================================================================== */

#include <string.h>

#include "flw_wr_model.h"

typedef struct {
  int layer;
  int column;
  int shift;
} flw_circulant_t;

static flw_circulant_t circulants[FLW_MAX_CIRCULANTS];
static int circulant_count;

void flw_h_clear(void)
{
  circulant_count = 0;
}

int flw_h_add(int layer, int column, int shift)
{
  if (layer < 0 || layer >= FLW_LAYERS || column < 0 || column >= FLW_COLUMNS ||
      shift < 0 || shift >= FLW_Z || circulant_count >= FLW_MAX_CIRCULANTS) {
    return -1;
  }
  circulants[circulant_count].layer = layer;
  circulants[circulant_count].column = column;
  circulants[circulant_count].shift = shift;
  circulant_count++;
  return 0;
}

int flw_h_circulants(void)
{
  return circulant_count;
}

/* ============================================================================
 * Information bits
 * ========================================================================== */

void flw_info_bits(const uint8_t payload[FLW_PAYLOAD_BYTES], uint64_t lba,
                   uint8_t info[FLW_K_BITS])
{
  uint8_t coded[FLW_CODED_BYTES];
  uint64_t crc = flw_crc64(payload, FLW_PAYLOAD_BYTES, lba);

  memcpy(coded, payload, FLW_PAYLOAD_BYTES);
  for (int i = 0; i < 8; i++) {
    coded[FLW_PAYLOAD_BYTES + i] = (uint8_t)(crc >> (56 - 8 * i));
  }

  for (int i = 0; i < FLW_K_BITS; i++) {
    info[i] = (coded[i / 8] >> (7 - i % 8)) & 1u;
  }
  flw_scramble_bits(info, FLW_K_BITS);
}

/* ============================================================================
 * Encoder
 * ========================================================================== */

/* rot(x, s)[i] = x[(i + s) mod Z] */
static void xor_rotated(uint8_t *dest, const uint8_t *src, int shift)
{
  for (int i = 0; i < FLW_Z; i++) {
    dest[i] ^= src[(i + shift) % FLW_Z];
  }
}

int flw_encode_info(const uint8_t info[FLW_K_BITS], uint8_t codeword[FLW_N_BITS])
{
  static uint8_t acc[FLW_LAYERS][FLW_Z];
  uint8_t *parity = codeword + FLW_K_BITS;

  memset(acc, 0, sizeof(acc));
  memcpy(codeword, info, FLW_K_BITS);

  for (int c = 0; c < circulant_count; c++) {
    if (circulants[c].column < FLW_INFO_COLUMNS) {
      xor_rotated(acc[circulants[c].layer], info + FLW_Z * circulants[c].column,
                  circulants[c].shift);
    }
  }

  /* Staircase parity */
  memset(parity, 0, FLW_PARITY_COLUMNS * FLW_Z);
  for (int r = 0; r < FLW_LAYERS; r++) {
    for (int i = 0; i < FLW_Z; i++) {
      parity[i] ^= acc[r][i];
    }
  }

  for (int i = 0; i < FLW_Z; i++) {
    parity[FLW_Z + i] = acc[0][i] ^ parity[(i + 1) % FLW_Z];
  }

  for (int t = 1; t <= 10; t++) {
    uint8_t *next = parity + FLW_Z * (t + 1);
    const uint8_t *current = parity + FLW_Z * t;
    for (int i = 0; i < FLW_Z; i++) {
      next[i] = acc[t][i] ^ current[i] ^ (t == 6 ? parity[i] : 0u);
    }
  }

  return flw_syndrome_weight(codeword);
}

int flw_encode_sector(const uint8_t payload[FLW_PAYLOAD_BYTES], uint64_t lba,
                      uint8_t codeword[FLW_N_BITS])
{
  static uint8_t info[FLW_K_BITS];

  flw_info_bits(payload, lba, info);
  return flw_encode_info(info, codeword);
}

/* ============================================================================
 * Syndrome
 * ========================================================================== */

int flw_syndrome_weight(const uint8_t codeword[FLW_N_BITS])
{
  static uint8_t syndrome[FLW_CHECKS];
  int weight = 0;

  if (circulant_count == 0) {
    return -1;
  }

  memset(syndrome, 0, sizeof(syndrome));
  for (int c = 0; c < circulant_count; c++) {
    xor_rotated(syndrome + FLW_Z * circulants[c].layer,
                codeword + FLW_Z * circulants[c].column, circulants[c].shift);
  }
  for (int i = 0; i < FLW_CHECKS; i++) {
    weight += syndrome[i] & 1u;
  }
  return weight;
}

/* ============================================================================
 * Self test
 * ========================================================================== */

int flw_model_self_test(void)
{
  static const uint8_t check_string[] = "123456789";
  uint8_t bits[32];
  int failures = 0;

  /* CRC-64/ECMA-182 check value with a zero register */
  if (flw_crc64_update(0, check_string, 9) != 0x6C40DF5F0B497347ULL) {
    failures++;
  }

  /* Scrambler key from the seed ACE1, one period of 16 bits first */
  memset(bits, 0, sizeof(bits));
  flw_scramble_bits(bits, 16);
  for (int i = 0; i < 16; i++) {
    if (bits[i] != ((FLW_SCRAMBLER_SEED >> (15 - i)) & 1u)) {
      failures++;
    }
  }
  return failures;
}
