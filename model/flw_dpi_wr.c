/* =============================================================================
 * flw_dpi_wr.c : DPI-C entry points of the write-path model
 * ========================================================================== */

#include <stdint.h>

#include "flw_wr_model.h"
#include "svdpi.h"

/* The simulator builds these files as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int flw_dpi_self_test(void)
{
  return flw_model_self_test();
}

void flw_dpi_h_clear(void)
{
  flw_h_clear();
}

int flw_dpi_h_add(int layer, int column, int shift)
{
  return flw_h_add(layer, column, shift);
}

long long flw_dpi_crc64(const unsigned char *payload, long long lba)
{
  return (long long)flw_crc64(payload, FLW_PAYLOAD_BYTES, (uint64_t)lba);
}

/* The codeword stays here and is read bit by bit, because the simulator
 * copies a large output array element by element in generated code. */
static uint8_t last_codeword[FLW_N_BITS];

int flw_dpi_encode(const unsigned char *payload, long long lba)
{
  return flw_encode_sector(payload, (uint64_t)lba, last_codeword);
}

unsigned char flw_dpi_codeword_bit(int index)
{
  return (index >= 0 && index < FLW_N_BITS) ? last_codeword[index] : 0xFF;
}

int flw_dpi_syndrome_weight(const unsigned char *codeword)
{
  return flw_syndrome_weight(codeword);
}

#ifdef __cplusplus
}
#endif
