/* =============================================================================
 * flw_dpi_train.c : DPI-C entry points of the predictor trainer
 * ========================================================================== */

#include <string.h>

#include "flw_train.h"

/* The simulator builds these files as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Sector image of one training pass, one element per call */
static int8_t samples[FLW_N_BITS];
static uint8_t bits[FLW_N_BITS];
static flw_det_cfg_t active;
static flw_train_t train;
static int loaded;

static int in_range(int k)
{
  return k >= 0 && k < FLW_N_BITS;
}

static int signed_byte(int value)
{
  value &= 0xFF;
  return value >= 128 ? value - 256 : value;
}

/* ============================================================================
 * Active set and working set
 * ========================================================================== */

/* PRED_ACTIVE word of one pattern: p1, p2, scale and bias from bit 0 up */
void flw_dpi_train_set_active(int pattern, int word)
{
  if (pattern < 0 || pattern >= FLW_PATTERNS) return;
  active.p1[pattern] = signed_byte(word);
  active.p2[pattern] = signed_byte(word >> 8);
  active.scale[pattern] = (word >> 16) & 0xFF;
  active.bias[pattern] = (word >> 24) & 0xFF;
}

void flw_dpi_train_load(void)
{
  flw_train_load(&train, &active);
  loaded = 1;
}

/* Reset predictors: zero taps and bias, scale 1.0 */
void flw_dpi_train_reset(void)
{
  for (int p = 0; p < FLW_PATTERNS; p++) flw_dpi_train_set_active(p, 0x00400000);
  flw_dpi_train_load();
}

/* ============================================================================
 * Pass
 * ========================================================================== */

void flw_dpi_train_set_sample(int k, int value)
{
  if (in_range(k)) samples[k] = (int8_t)signed_byte(value);
}

void flw_dpi_train_set_bit(int k, int value)
{
  if (in_range(k)) bits[k] = (uint8_t)(value & 1);
}

/* Returns the updates made, -1 before any load */
int flw_dpi_train_pass(int g1, int g2, int erase_start, int erase_len, int tap_step, int var_step,
                       int rows, int rows_read)
{
  flw_train_cfg_t cfg;
  flw_det_cfg_t snapshot;

  if (!loaded) return -1;
  memset(&snapshot, 0, sizeof(snapshot));
  snapshot.g1 = signed_byte(g1);
  snapshot.g2 = signed_byte(g2);
  snapshot.erase_start = erase_start;
  snapshot.erase_len = erase_len;
  cfg.tap_step = tap_step & 15;
  cfg.var_step = var_step & 15;
  cfg.rows = rows;
  return (int)flw_train_pass(&train, &cfg, &snapshot, samples, bits, rows_read);
}

/* ============================================================================
 * Results
 * ========================================================================== */

/* o_train_set word of one pattern in the PRED_ACTIVE layout */
int flw_dpi_train_word(int pattern)
{
  if (pattern < 0 || pattern >= FLW_PATTERNS) return 0;
  return (int)flw_train_word(&train, pattern);
}

int flw_dpi_train_pending(void)
{
  return train.pending;
}

/* Write-back at a boundary, the pending updates are taken */
void flw_dpi_train_taken(void)
{
  train.pending = 0;
}

/* Copy of the working set, for a side pass that must not disturb it */
static flw_train_t saved;

void flw_dpi_train_save(void)
{
  saved = train;
}

void flw_dpi_train_restore(void)
{
  train = saved;
}

/* Working set of one pattern: 0 T1, 1 T2, 2 V, 3 F */
int flw_dpi_train_state(int which, int pattern)
{
  if (pattern < 0 || pattern >= FLW_PATTERNS) return 0;
  switch (which) {
    case 0: return train.t1[pattern];
    case 1: return train.t2[pattern];
    case 2: return train.variance[pattern];
    case 3: return train.fresh[pattern];
    default: return 0;
  }
}

#ifdef __cplusplus
}
#endif
