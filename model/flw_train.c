/* =============================================================================
 * flw_train.c : LMS trainer of the noise predictors
 * ========================================================================== */

#include <math.h>
#include <stdlib.h>

#include "flw_train.h"

#define TAP_MIN      (-524288)
#define TAP_MAX      524287
#define TAP_SHIFT    12
#define FINE_MIN     (-2048)
#define FINE_MAX     2047
#define VAR_SHIFT    8
#define NOISE_MIN    (-128)
#define NOISE_MAX    127
#define SCALE_MAX    255
#define EXP_FIRST    6
#define EXP_LAST     16
#define MANT_BITS    4

/* ============================================================================
 * Arithmetic helpers
 * ========================================================================== */

static int sat(int value, int low, int high)
{
  return value < low ? low : (value > high ? high : value);
}

/* Floor shift of a signed value */
static int asr(int value, int shift)
{
  return value >= 0 ? value >> shift : -((-value + (1 << shift) - 1) >> shift);
}

int flw_train_round(int value, int shift)
{
  int odd;

  if (shift <= 0) return value;
  odd = (int)(((unsigned)value >> shift) & 1u);
  return asr(value + (1 << (shift - 1)) - 1 + odd, shift);
}

static int nrz(int bit)
{
  return bit ? 1 : -1;
}

/* ============================================================================
 * Tables
 * ========================================================================== */

static int tables_ready;
static int scale_table[EXP_LAST - EXP_FIRST + 1][1 << MANT_BITS];
static int bias_table[EXP_LAST - EXP_FIRST + 1][1 << MANT_BITS];

/* Entries at the centre of their variance interval */
static void make_tables(void)
{
  for (int x = EXP_FIRST; x <= EXP_LAST; x++) {
    for (int m = 0; m < 1 << MANT_BITS; m++) {
      double centre = ldexp(1.0 + (m + 0.5) / (1 << MANT_BITS), x);
      int scale = (int)floor(2048.0 / sqrt(centre) + 0.5);
      int bias = (int)floor(8.0 * log(centre / 64.0) + 0.5);
      scale_table[x - EXP_FIRST][m] = scale > SCALE_MAX ? SCALE_MAX : scale;
      bias_table[x - EXP_FIRST][m] = bias < 0 ? 0 : bias;
    }
  }
  tables_ready = 1;
}

int flw_train_variance_of(int scale)
{
  long square = (long)scale * scale;
  long variance;

  if (scale == 0) return FLW_TRAIN_VAR_MAX;
  variance = ((1L << 23) + square) / (2 * square);
  return variance > FLW_TRAIN_VAR_MAX ? FLW_TRAIN_VAR_MAX : (int)variance;
}

void flw_train_scale_bias(int variance, int *scale, int *bias)
{
  int x = EXP_LAST;

  if (!tables_ready) make_tables();
  if (variance < 64) {
    *scale = SCALE_MAX;
    *bias = 0;
    return;
  }
  while (!((variance >> x) & 1)) x--;
  *scale = scale_table[x - EXP_FIRST][(variance >> (x - MANT_BITS)) & 15];
  *bias = bias_table[x - EXP_FIRST][(variance >> (x - MANT_BITS)) & 15];
}

/* ============================================================================
 * Working set
 * ========================================================================== */

void flw_train_default_cfg(flw_train_cfg_t *cfg)
{
  cfg->tap_step = 4;
  cfg->var_step = 10;
  cfg->rows = 8;
}

int flw_train_rows(int rows)
{
  return rows < 1 ? 1 : (rows > FLW_TRAIN_ROWS ? FLW_TRAIN_ROWS : rows);
}

void flw_train_load(flw_train_t *train, const flw_det_cfg_t *active)
{
  for (int p = 0; p < FLW_PATTERNS; p++) {
    train->t1[p] = active->p1[p] * (1 << TAP_SHIFT) + (1 << (TAP_SHIFT - 1));
    train->t2[p] = active->p2[p] * (1 << TAP_SHIFT) + (1 << (TAP_SHIFT - 1));
    train->scale[p] = active->scale[p];
    train->bias[p] = active->bias[p];
    train->variance[p] = 0;
    train->fresh[p] = 1;
  }
  train->pending = 0;
  train->updates = 0;
}

void flw_train_result(const flw_train_t *train, flw_det_cfg_t *active)
{
  for (int p = 0; p < FLW_PATTERNS; p++) {
    active->p1[p] = asr(train->t1[p], TAP_SHIFT);
    active->p2[p] = asr(train->t2[p], TAP_SHIFT);
    active->scale[p] = train->scale[p];
    active->bias[p] = train->bias[p];
  }
}

uint32_t flw_train_word(const flw_train_t *train, int pattern)
{
  return (uint32_t)(asr(train->t1[pattern], TAP_SHIFT) & 0xFF)
         | (uint32_t)(asr(train->t2[pattern], TAP_SHIFT) & 0xFF) << 8
         | (uint32_t)(train->scale[pattern] & 0xFF) << 16
         | (uint32_t)(train->bias[pattern] & 0xFF) << 24;
}

/* ============================================================================
 * Training pass
 * ========================================================================== */

static int erased(const flw_det_cfg_t *snapshot, int bit)
{
  return snapshot->erase_len > 0 && bit >= snapshot->erase_start
         && bit < snapshot->erase_start + snapshot->erase_len;
}

static int noise(const flw_det_cfg_t *snapshot, const int8_t samples[], const uint8_t bits[],
                 int k)
{
  int ideal = 32 * nrz(bits[k]) + snapshot->g1 * nrz(bits[k - 1]) + snapshot->g2 * nrz(bits[k - 2]);
  return sat(4 * samples[k] - ideal, NOISE_MIN, NOISE_MAX);
}

long flw_train_pass(flw_train_t *train, const flw_train_cfg_t *cfg, const flw_det_cfg_t *snapshot,
                    const int8_t samples[FLW_N_BITS], const uint8_t bits[FLW_N_BITS],
                    int rows_read)
{
  int rows = flw_train_rows(cfg->rows);
  int last = -1;    /* pattern of the update of bit k - 1, -1 without one */
  int last_t1 = 0;  /* its taps before that update */
  int last_t2 = 0;
  long updates = 0;

  if (rows_read >= 0 && rows_read < rows) rows = rows_read;

  for (int k = 4; k < FLW_TRAIN_ROW_BITS * rows; k++) {
    int trained = 1;
    int p, n0, n1, n2, q1, q2, fine, error, magnitude, v0;

    for (int j = k - 4; j <= k && trained; j++) {
      trained = !erased(snapshot, j);
    }
    if (!trained) {
      last = -1;
      continue;
    }

    /* Prediction on the taps without the update of bit k - 1 */
    p = bits[k] << 3 | bits[k - 1] << 2 | bits[k - 2] << 1 | bits[k - 3];
    n0 = noise(snapshot, samples, bits, k);
    n1 = noise(snapshot, samples, bits, k - 1);
    n2 = noise(snapshot, samples, bits, k - 2);
    q1 = asr(p == last ? last_t1 : train->t1[p], TAP_SHIFT);
    q2 = asr(p == last ? last_t2 : train->t2[p], TAP_SHIFT);
    fine = sat(asr(64 * n0 + q1 * n1 + q2 * n2, 3), FINE_MIN, FINE_MAX);
    error = asr(fine, 4);

    /* Tap update from the forwarded taps */
    last = p;
    last_t1 = train->t1[p];
    last_t2 = train->t2[p];
    train->t1[p] = sat(train->t1[p] - flw_train_round(fine * n1, cfg->tap_step), TAP_MIN,
                       TAP_MAX);
    train->t2[p] = sat(train->t2[p] - flw_train_round(fine * n2, cfg->tap_step), TAP_MIN,
                       TAP_MAX);

    /* Variance average, scale and bias */
    magnitude = abs(error) > 127 ? 127 : abs(error);
    v0 = train->fresh[p] ? flw_train_variance_of(train->scale[p]) << VAR_SHIFT
                         : train->variance[p];
    train->variance[p] = v0 + flw_train_round((magnitude * magnitude << 11) - v0, cfg->var_step);
    train->fresh[p] = 0;
    flw_train_scale_bias(train->variance[p] >> VAR_SHIFT, &train->scale[p], &train->bias[p]);
    updates++;
  }

  train->updates = updates;
  train->pending |= updates > 0;
  return updates;
}
