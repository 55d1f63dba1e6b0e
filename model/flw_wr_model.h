/* =============================================================================
 * flw_wr_model.h : bit-exact write-path reference model
 * ========================================================================== */

#ifndef FLW_WR_MODEL_H
#define FLW_WR_MODEL_H

#include <stddef.h>
#include <stdint.h>

/* The simulator builds the model as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Code and sector geometry
 * ========================================================================== */

#define FLW_Z              256
#define FLW_COLUMNS        144
#define FLW_INFO_COLUMNS   132
#define FLW_PARITY_COLUMNS (FLW_COLUMNS - FLW_INFO_COLUMNS)
#define FLW_LAYERS         12
#define FLW_N_BITS         (FLW_Z * FLW_COLUMNS)
#define FLW_K_BITS         (FLW_Z * FLW_INFO_COLUMNS)
#define FLW_CHECKS         (FLW_Z * FLW_LAYERS)
#define FLW_MAX_CIRCULANTS (3 * FLW_COLUMNS)

#define FLW_PAYLOAD_BYTES  4216
#define FLW_CODED_BYTES    4224

#define FLW_CRC_POLY       0x42F0E1EBA9EA3693ULL
#define FLW_SCRAMBLER_SEED 0xACE1u

/* ============================================================================
 * CRC and scrambler
 * ========================================================================== */

uint64_t flw_crc64_seed(uint64_t lba);
uint64_t flw_crc64_update(uint64_t crc, const uint8_t *bytes, size_t count);
uint64_t flw_crc64(const uint8_t *bytes, size_t count, uint64_t lba);

/* Scrambles one bit per byte in place, starting from the seed */
void flw_scramble_bits(uint8_t *bits, size_t count);

/* ============================================================================
 * Parity-check matrix and encoder
 * ========================================================================== */

void flw_h_clear(void);
int flw_h_add(int layer, int column, int shift);
int flw_h_circulants(void);

/* Information bits of a sector (one bit per byte) from its payload */
void flw_info_bits(const uint8_t payload[FLW_PAYLOAD_BYTES], uint64_t lba,
                   uint8_t info[FLW_K_BITS]);

/* Returns the syndrome weight of the result, so zero on success */
int flw_encode_info(const uint8_t info[FLW_K_BITS], uint8_t codeword[FLW_N_BITS]);
int flw_encode_sector(const uint8_t payload[FLW_PAYLOAD_BYTES], uint64_t lba,
                      uint8_t codeword[FLW_N_BITS]);

int flw_syndrome_weight(const uint8_t codeword[FLW_N_BITS]);

/* Known-answer checks of the model, returns the number of failures */
int flw_model_self_test(void);

#ifdef __cplusplus
}
#endif

#endif
