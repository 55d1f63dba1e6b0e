/* =============================================================================
 * flw_dpi_rd.c : DPI-C entry points of the read-path model
 * ========================================================================== */

#include <math.h>
#include <string.h>

#include "flw_model.h"
#include "svdpi.h"

#define PLANT_PW50 1.0

/* Sector image shared with the testbench one element per call, because
 * sized array arguments make the simulator copy 36,864 elements inline */
static uint8_t codeword[FLW_N_BITS];
static flw_sample_t samples[FLW_N_BITS];
static flw_field_t fields[FLW_N_BITS];
static flw_det_cfg_t det_cfg;
static flw_ldpc_result_t ldpc_result;
static uint32_t fmt_beats[FLW_SECTOR_BEATS];
static uint64_t fmt_status;

static double sigma_of(int snr_centi_db)
{
  return flw_plant_sigma(snr_centi_db / 100.0);
}

static int *param_slot(int index)
{
  static int spare;

  if (index >= FLW_DPI_P1 && index < FLW_DPI_P1 + FLW_PATTERNS) {
    return &det_cfg.p1[index - FLW_DPI_P1];
  }
  if (index >= FLW_DPI_P2 && index < FLW_DPI_P2 + FLW_PATTERNS) {
    return &det_cfg.p2[index - FLW_DPI_P2];
  }
  if (index >= FLW_DPI_SCALE && index < FLW_DPI_SCALE + FLW_PATTERNS) {
    return &det_cfg.scale[index - FLW_DPI_SCALE];
  }
  if (index >= FLW_DPI_BIAS && index < FLW_DPI_BIAS + FLW_PATTERNS) {
    return &det_cfg.bias[index - FLW_DPI_BIAS];
  }
  switch (index) {
    case FLW_DPI_G1: return &det_cfg.g1;
    case FLW_DPI_G2: return &det_cfg.g2;
    case FLW_DPI_K_EXT: return &det_cfg.k_ext;
    case FLW_DPI_K_AP: return &det_cfg.k_ap;
    case FLW_DPI_K_DEC: return &det_cfg.k_dec;
    case FLW_DPI_LATER: return &det_cfg.later;
    case FLW_DPI_ERASE_START: return &det_cfg.erase_start;
    case FLW_DPI_ERASE_LEN: return &det_cfg.erase_len;
    default: spare = 0; return &spare;
  }
}

static int in_range(int k)
{
  return k >= 0 && k < FLW_N_BITS;
}

/* ============================================================================
 * Set-up and sector image
 * ========================================================================== */

int flw_dpi_rd_init(void)
{
  if (flw_code_load() != 0) {
    return -1;
  }
  memset(fields, 0, sizeof(fields));
  flw_plant_det_cfg(PLANT_PW50, 1.0, &det_cfg);
  return flw_model_self_test();
}

int flw_dpi_plant_sector(int seed, int snr_centi_db)
{
  static uint8_t payload[FLW_PAYLOAD_BYTES];
  flw_rng_t rng;

  flw_rng_seed(&rng, (uint64_t)(unsigned)seed);
  return flw_plant_sector(&rng, (uint64_t)(unsigned)seed, PLANT_PW50, sigma_of(snr_centi_db),
                          payload, codeword, samples);
}

void flw_dpi_plant_cfg(int snr_centi_db)
{
  flw_plant_det_cfg(PLANT_PW50, sigma_of(snr_centi_db), &det_cfg);
}

int flw_dpi_codeword_bit(int k)
{
  return in_range(k) ? codeword[k] : 0;
}

int flw_dpi_sample(int k)
{
  return in_range(k) ? samples[k] : 0;
}

void flw_dpi_set_sample(int k, int value)
{
  if (in_range(k)) {
    samples[k] = (flw_sample_t)value;
  }
}

int flw_dpi_field(int k)
{
  return in_range(k) ? fields[k] : 0;
}

void flw_dpi_set_field(int k, int value)
{
  if (in_range(k)) {
    fields[k] = (flw_field_t)(value & 0x1F);
  }
}

int flw_dpi_param(int index)
{
  return *param_slot(index);
}

void flw_dpi_set_param(int index, int value)
{
  *param_slot(index) = value;
}

/* ============================================================================
 * Units
 * ========================================================================== */

void flw_dpi_det_pass(void)
{
  flw_det_pass(&det_cfg, samples, fields);
}

void flw_dpi_ldpc_round(int iter_limit, int alpha, int stop_cycle)
{
  flw_ldpc_round(iter_limit, alpha, stop_cycle, fields, &ldpc_result);
}

int flw_dpi_ldpc_result(int index)
{
  switch (index) {
    case FLW_DPI_SYNDROME_ZERO: return ldpc_result.syndrome_zero;
    case FLW_DPI_ITERATIONS: return ldpc_result.iterations;
    case FLW_DPI_CHANGED: return ldpc_result.changed;
    case FLW_DPI_LAYERS: return ldpc_result.layers;
    case FLW_DPI_CIRCULANTS: return ldpc_result.circulants;
    default: return -1;
  }
}

int flw_dpi_fmt_sector(long long lba, int has_data, long long status_in)
{
  return flw_fmt_sector(fields, (uint64_t)lba, has_data, (uint64_t)status_in, fmt_beats,
                        &fmt_status);
}

int flw_dpi_fmt_beat(int index)
{
  return index >= 0 && index < FLW_SECTOR_BEATS ? (int)fmt_beats[index] : 0;
}

long long flw_dpi_fmt_status(void)
{
  return (long long)fmt_status;
}
