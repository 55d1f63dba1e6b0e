/* =============================================================================
 * flw_model_test.c : known-answer and round-trip checks of the model
 * ========================================================================== */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "flw_model.h"
#include "flw_train.h"

static int failures;

static void check(const char *name, int ok)
{
  printf("%-52s %s\n", name, ok ? "ok" : "FAIL");
  failures += !ok;
}

static int field_hard(flw_field_t field)
{
#ifdef FLW_FLOAT
  return field.hard;
#else
  return (field >> 4) & 1;
#endif
}

/* Written bits and samples of first-order autoregressive noise,
 * n(k) = a n(k-1) + w(k), on the target 1 + g1 D + g2 D^2 */
static void ar_sector(flw_rng_t *rng, double a, double sigma, int g1, int g2, uint8_t bits[],
                      int8_t samples[])
{
  double previous = 0.0;

  for (int k = 0; k < FLW_N_BITS; k++) {
    bits[k] = (uint8_t)(flw_rng_next(rng) & 1);
  }
  for (int k = 0; k < FLW_N_BITS; k++) {
    double ideal = (2.0 * bits[k] - 1.0) + g1 / 32.0 * (k >= 1 ? 2.0 * bits[k - 1] - 1.0 : -1.0)
                   + g2 / 32.0 * (k >= 2 ? 2.0 * bits[k - 2] - 1.0 : -1.0);
    double noise = a * previous + sigma * flw_rng_gauss(rng);
    double y = floor(8.0 * (ideal + noise) + 0.5);
    previous = noise;
    samples[k] = (int8_t)(y > 31 ? 31 : (y < -32 ? -32 : y));
  }
}

/* Zero taps and bias, reset scale, empty snapshot */
static void clear_trainer_sets(flw_det_cfg_t *active, flw_det_cfg_t *snapshot)
{
  memset(active, 0, sizeof(*active));
  memset(snapshot, 0, sizeof(*snapshot));
  for (int p = 0; p < FLW_PATTERNS; p++) active->scale[p] = 64;
}

/* One trained bit of pattern 0, all bits zero and all samples -12 but y(4) = -10,
 * so n(4) = 3 and n(3) = n(2) = -5. With the reset taps f = 24 and e = 1. Both
 * roundings meet a tie: f n = -120 over 2^4 is -7.5 and the variance step
 * 2,048 - 262,144 over 2^12 is -63.5, which go to -8 and -64. */
static void check_trainer_rounding(void)
{
  static uint8_t bits[FLW_N_BITS];
  static int8_t samples[FLW_N_BITS];
  flw_det_cfg_t active;
  flw_det_cfg_t snapshot;
  flw_train_cfg_t cfg;
  flw_train_t train;
  long updates;

  clear_trainer_sets(&active, &snapshot);
  for (int k = 0; k < FLW_N_BITS; k++) samples[k] = -12;
  samples[4] = -10;
  snapshot.g1 = 10;
  snapshot.g2 = 1;
  snapshot.erase_start = 5;
  snapshot.erase_len = FLW_TRAIN_ROW_BITS - 5;
  cfg.tap_step = 4;
  cfg.var_step = 12;
  cfg.rows = 1;

  flw_train_load(&train, &active);
  check("trainer: a load sets T = 4,096 P + 2,048", train.t1[0] == 2048 && train.t2[9] == 2048);
  updates = flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1);
  check("trainer: one trained bit before the erasure", updates == 1);
  check("trainer: tap tie -7.5 goes to -8 (T 2,056)", train.t1[0] == 2056 && train.t2[0] == 2056);
  check("trainer: variance tie -63.5 goes to -64 (V 262,080)",
        train.variance[0] == 262080 && !train.fresh[0] && train.fresh[1]);
  check("trainer: U 1,023 gives scale 65, bias 22", train.scale[0] == 65 && train.bias[0] == 22);
}

/* White noise of 0.15 NRZ, where the old arithmetic held every variance at
 * 128 or more and pulled the taps down by about 3 register steps. The mean
 * over the patterns is checked, which the LMS spread moves by about 0.2 steps
 * and 1 table unit. */
static void check_trainer_bias(void)
{
  static uint8_t bits[FLW_N_BITS];
  static int8_t samples[FLW_N_BITS];
  flw_det_cfg_t active;
  flw_det_cfg_t snapshot;
  flw_train_cfg_t cfg;
  flw_train_t train;
  flw_rng_t rng;
  double sigma = 0.15;
  double expected = 2048.0 * (sigma * sigma + 1.0 / (12.0 * 64.0)) + 8.0 / 3.0;
  double tap1 = 0.0, tap2 = 0.0, variance = 0.0;

  clear_trainer_sets(&active, &snapshot);
  snapshot.g1 = 10;
  snapshot.g2 = 1;
  flw_train_default_cfg(&cfg);
  cfg.rows = 144;
  cfg.tap_step = 2;
  cfg.var_step = 8;
  flw_rng_seed(&rng, 11);
  flw_train_load(&train, &active);

  for (int pass = 0; pass < 4; pass++) {
    ar_sector(&rng, 0.0, sigma, snapshot.g1, snapshot.g2, bits, samples);
    flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1);
  }
  flw_train_result(&train, &active);
  for (int p = 0; p < FLW_PATTERNS; p++) {
    tap1 += active.p1[p] / (double)FLW_PATTERNS;
    tap2 += active.p2[p] / (double)FLW_PATTERNS;
    variance += train.variance[p] / 256.0 / FLW_PATTERNS;
  }
  printf("trainer: white noise, mean P1 %.2f P2 %.2f, mean U %.1f against %.1f\n", tap1, tap2,
         variance, expected);
  check("trainer: white noise leaves the mean taps within 1 of 0",
        fabs(tap1) <= 1.0 && fabs(tap2) <= 1.0);
  check("trainer: white noise trains U within 3 of 2,048 sigma^2 + 8/3",
        fabs(variance - expected) <= 3.0);
}

/* Ties of both signs, odd and even, and the shift of zero */
static void check_trainer_round(void)
{
  static const int cases[][3] = {
    {24, 4, 2},   {40, 4, 2},   {-24, 4, -2}, {-40, 4, -2}, {8, 4, 0},     {-8, 4, 0},
    {120, 4, 8},  {-104, 4, -6}, {7, 4, 0},   {9, 4, 1},    {-9, 4, -1},   {-7, 0, -7},
    {6144, 12, 2}, {-6144, 12, -2}, {10240, 12, 2}, {3, 1, 2},  {-3, 1, -2}, {1, 1, 0}
  };
  int ok = 1;

  for (size_t i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    int seen = flw_train_round(cases[i][0], cases[i][1]);
    if (seen != cases[i][2]) {
      printf("trainer: rne(%d, %d) = %d, expected %d\n", cases[i][0], cases[i][1], seen,
             cases[i][2]);
      ok = 0;
    }
  }
  check("trainer: rne ties to even on both signs, rne(x, 0) = x", ok);
}

/* Three trained bits 4 to 6 of pattern 0 on a zero target, every noise
 * sample 20 (y = -3), TAP_STEP 0 and VAR_STEP 1. Bit 4 moves the taps by
 * -3,200 to -1,152, a register tap of -1, which bit 5 must not see and bit 6
 * must. Bit 5 thus predicts with 0 (f 160) and bit 6 with -1 (f 155). Seeing
 * the update one bit early would leave T1 at -7,252. The variance runs
 * 262,144, 233,472, 219,136, 192,512 from F set, so U ends at 752, entry
 * (9, 7) with scale 75 and bias 20. */
static void check_trainer_lag(void)
{
  static uint8_t bits[FLW_N_BITS];
  static int8_t samples[FLW_N_BITS];
  flw_det_cfg_t active;
  flw_det_cfg_t snapshot;
  flw_train_cfg_t cfg;
  flw_train_t train;
  long updates;

  clear_trainer_sets(&active, &snapshot);
  memset(bits, 0, sizeof(bits));
  for (int k = 0; k < FLW_N_BITS; k++) samples[k] = -3;
  snapshot.erase_start = 7;
  snapshot.erase_len = FLW_TRAIN_ROW_BITS - 7;
  cfg.tap_step = 0;
  cfg.var_step = 1;
  cfg.rows = 1;

  flw_train_load(&train, &active);
  updates = flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1);
  check("trainer: lag case trains bits 4 to 6", updates == 3);
  check("trainer: bit 6 sees the update of bit 4, not of bit 5 (T -7,452)",
        train.t1[0] == -7452 && train.t2[0] == -7452);
  check("trainer: variance from V after the first update (V 192,512)",
        train.variance[0] == 192512 && !train.fresh[0]);
  check("trainer: U 752 gives entry (9, 7), word 144BFEFE",
        flw_train_word(&train, 0) == 0x144BFEFEu && flw_train_word(&train, 1) == 0x00400000u);
}

/* One trained bit at each rail, both steps 0 and g1 = 2, so that n = 4y + 34
 * on zero bits and 4y - 34 on one bits. Pattern 0 is loaded with taps -128
 * and 127 and sees n(2..4) = 127 (y 24, saturated from 130), 2, 127, so
 * E = 24,001, f saturates at 2,047 and T1 at -524,288 from -526,334. Pattern
 * 15 is loaded with taps 127 and 0 and sees n(2..4) = -66, -128 (saturated
 * from -162), -128, so E = -24,448, f = -2,048 and e = -128, whose
 * magnitude is taken as 127. Both variances reach 33,032,192, U 129,032 in
 * entry (16, 15). */
static void check_trainer_rails(void)
{
  static uint8_t bits[FLW_N_BITS];
  static int8_t samples[FLW_N_BITS];
  flw_det_cfg_t active;
  flw_det_cfg_t snapshot;
  flw_train_cfg_t cfg;
  flw_train_t train;
  long updates;

  clear_trainer_sets(&active, &snapshot);
  active.p1[0] = -128;
  active.p2[0] = 127;
  active.p1[15] = 127;
  snapshot.g1 = 2;
  snapshot.erase_start = 5;
  snapshot.erase_len = FLW_TRAIN_ROW_BITS - 5;
  cfg.tap_step = 0;
  cfg.var_step = 0;
  cfg.rows = 1;

  /* Positive rail, pattern 0 */
  memset(bits, 0, sizeof(bits));
  memset(samples, 0, sizeof(samples));
  samples[2] = 24;
  samples[3] = -8;
  samples[4] = 24;
  flw_train_load(&train, &active);
  flw_train_result(&train, &active);
  check("trainer: taps loaded at the rails read back", active.p1[0] == -128 && active.p2[0] == 127);
  updates = flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1);
  check("trainer: T1 saturates at -524,288, T2 262,271",
        updates == 1 && train.t1[0] == -524288 && train.t2[0] == 262271);
  check("trainer: V 33,032,192 gives word 3D064080",
        train.variance[0] == 33032192 && flw_train_word(&train, 0) == 0x3D064080u);

  /* Negative rail, pattern 15 */
  memset(bits, 1, sizeof(bits));
  memset(samples, 0, sizeof(samples));
  samples[2] = -8;
  samples[3] = -32;
  samples[4] = -32;
  flw_train_load(&train, &active);
  updates = flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1);
  check("trainer: f -2,048 moves T1 to 260,096 and T2 to -133,120",
        updates == 1 && train.t1[15] == 260096 && train.t2[15] == -133120);
  check("trainer: e -128 counts as 127, word 3D06DF3F",
        train.variance[15] == 33032192 && flw_train_word(&train, 15) == 0x3D06DF3Fu);
}

/* Bits trained on: the rows of the register and of a stop, spans at the
 * start, at the end and past the rows read, and the pending flag */
static void check_trainer_bits(void)
{
  static uint8_t bits[FLW_N_BITS];
  static int8_t samples[FLW_N_BITS];
  flw_det_cfg_t active;
  flw_det_cfg_t snapshot;
  flw_train_cfg_t cfg;
  flw_train_t train;
  int scale, bias, tables_ok = 1;
  static const int entries[][3] = {
    {64, 252, 0}, {127, 182, 5}, {128, 178, 6}, {1535, 53, 25}, {129032, 6, 61}
  };

  for (size_t i = 0; i < sizeof(entries) / sizeof(entries[0]); i++) {
    flw_train_scale_bias(entries[i][0], &scale, &bias);
    tables_ok &= scale == entries[i][1] && bias == entries[i][2];
  }
  check("trainer: table entries at U 64, 127, 128, 1,535, 129,032", tables_ok);
  check("trainer: R(90) = 518 rounds up, R(181) = 128",
        flw_train_variance_of(90) == 518 && flw_train_variance_of(181) == 128);

  clear_trainer_sets(&active, &snapshot);
  for (int k = 0; k < FLW_N_BITS; k++) {
    bits[k] = (uint8_t)((k * 7 + k / 3) & 1);
    samples[k] = (int8_t)(bits[k] ? 4 : -4);
  }
  flw_train_default_cfg(&cfg);
  flw_train_load(&train, &active);

  cfg.rows = 0;
  check("trainer: 0 rows act as 1 (252 updates)",
        flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1) == 252);
  cfg.rows = 200;
  check("trainer: 200 rows act as 144 (36,860 updates)",
        flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1) == 36860);
  cfg.rows = 2;
  check("trainer: a stop after the last row has no effect (508 updates)",
        flw_train_pass(&train, &cfg, &snapshot, samples, bits, 5) == 508);

  cfg.rows = 1;
  snapshot.erase_start = 2;
  snapshot.erase_len = 1;
  check("trainer: a span at bit 2 skips bits up to 6 (249 updates)",
        flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1) == 249);
  snapshot.erase_start = 250;
  snapshot.erase_len = 1000;
  check("trainer: a span past the rows read leaves bits 4 to 249 (246 updates)",
        flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1) == 246);
  snapshot.erase_start = 10;
  snapshot.erase_len = 0;
  check("trainer: a span of length 0 is none (252 updates)",
        flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1) == 252);

  /* Pending after passes with and without updates */
  snapshot.erase_start = 0;
  snapshot.erase_len = FLW_TRAIN_ROW_BITS;
  flw_train_load(&train, &active);
  check("trainer: a pass without updates leaves pending clear",
        flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1) == 0 && !train.pending);
  snapshot.erase_len = 0;
  flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1);
  snapshot.erase_len = FLW_TRAIN_ROW_BITS;
  flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1);
  check("trainer: a pass without updates keeps earlier updates pending", train.pending == 1);
}

/* LMS from the reset predictors on AR noise of a = 0.5. The best predictor
 * would be P1 = -0.5 (-32) and P2 = 0, but the rounding of the samples moves
 * the least-squares fit of these samples to P1 = -31.3 and P2 = -0.6. At a
 * step of 2^-7 the taps then wander by about 1.2 register steps. */
static void check_trainer(void)
{
  static uint8_t bits[FLW_N_BITS];
  static int8_t samples[FLW_N_BITS];
  flw_det_cfg_t active;
  flw_det_cfg_t snapshot;
  flw_train_cfg_t cfg;
  flw_train_t train;
  flw_rng_t rng;
  double sigma = 0.3;
  double variance = sigma * sigma + 1.0 / (12.0 * 64.0) * (1.0 + 0.25);
  int expected_scale = (int)floor(2048.0 / sqrt(2048.0 * variance) + 0.5);
  int scale, bias, taps_ok = 1, scale_ok = 1;
  long updates;

  check("trainer: R(64) = 1,024, R(0) = R(1) = 129,032, R(255) = 65",
        flw_train_variance_of(64) == 1024 && flw_train_variance_of(0) == 129032
            && flw_train_variance_of(1) == 129032 && flw_train_variance_of(255) == 65);
  flw_train_scale_bias(1024, &scale, &bias);
  check("trainer: variance 1,024 gives scale 63, bias 22", scale == 63 && bias == 22);
  flw_train_scale_bias(63, &scale, &bias);
  check("trainer: variance below 64 gives scale 255, bias 0", scale == 255 && bias == 0);

  clear_trainer_sets(&active, &snapshot);
  snapshot.g1 = 10;
  snapshot.g2 = 1;
  flw_train_default_cfg(&cfg);
  cfg.rows = 144;
  cfg.tap_step = 2;
  cfg.var_step = 8;
  flw_rng_seed(&rng, 5);
  flw_train_load(&train, &active);
  flw_train_result(&train, &active);
  check("trainer: a load reads back the loaded set",
        active.p1[3] == 0 && active.p2[3] == 0 && active.scale[3] == 64 && active.bias[3] == 0);

  for (int pass = 0; pass < 6; pass++) {
    ar_sector(&rng, 0.5, sigma, snapshot.g1, snapshot.g2, bits, samples);
    flw_train_pass(&train, &cfg, &snapshot, samples, bits, -1);
  }
  flw_train_result(&train, &active);
  for (int p = 0; p < FLW_PATTERNS; p++) {
    taps_ok &= abs(active.p1[p] + 31) <= 4 && abs(active.p2[p] + 1) <= 4;
    scale_ok &= abs(active.scale[p] - expected_scale) <= expected_scale / 10;
  }
  check("trainer: six passes reach P1 = -31 and P2 = -1 within 4", taps_ok);
  check("trainer: scale within 10% of the noise's", scale_ok && train.pending);

  updates = flw_train_pass(&train, &cfg, &snapshot, samples, bits, 3);
  check("trainer: a pass stopped after 3 rows makes 764 updates", updates == 3 * 256 - 4);
  snapshot.erase_start = 300;
  snapshot.erase_len = 100;
  updates = flw_train_pass(&train, &cfg, &snapshot, samples, bits, 3);
  check("trainer: an erasure of 100 bits skips 104 more", updates == 3 * 256 - 4 - 104);
  flw_train_load(&train, &active);
  check("trainer: a load drops the pending updates", !train.pending && train.fresh[0]);

  check_trainer_rounding();
  check_trainer_round();
  check_trainer_lag();
  check_trainer_rails();
  check_trainer_bits();
  check_trainer_bias();
}

/* ============================================================================
 * Multi-read averaging
 * ========================================================================== */

static flw_avg_t average;
static int8_t first_read[FLW_AVG_ROWS][FLW_AVG_ROW_BITS];
static int8_t next_read[FLW_AVG_ROWS][FLW_AVG_ROW_BITS];

static void random_rows(flw_rng_t *rng, int8_t rows[FLW_AVG_ROWS][FLW_AVG_ROW_BITS])
{
  for (int r = 0; r < FLW_AVG_ROWS; r++) {
    for (int j = 0; j < FLW_AVG_ROW_BITS; j++) rows[r][j] = (int8_t)((int)(flw_rng_next(rng) & 63) - 32);
  }
}

static int rows_equal(int8_t a[FLW_AVG_ROW_BITS], int8_t b[FLW_AVG_ROW_BITS])
{
  return memcmp(a, b, FLW_AVG_ROW_BITS) == 0;
}

static void check_avg_table(void)
{
  int ok = 1;
  int exact = 1;

  for (int c = 1; c <= FLW_AVG_MAX_READS; c++) {
    double ideal = ldexp(1.0, flw_avg_shift[c]) / c;
    ok &= flw_avg_mantissa[c] >= 128 && flw_avg_mantissa[c] == (int)floor(ideal + 0.5);
    for (int v = -32; v <= 31; v++) exact &= flw_avg_value(c * v, c) == v;
  }
  check("averaging: M[c] = round(2^S[c] / c) within 128..255", ok);
  check("averaging: c = 1 gives M 128, S 7", flw_avg_mantissa[1] == 128 && flw_avg_shift[1] == 7);
  check("averaging: c equal samples average to the sample", exact);
}

static void check_avg_first_reads(void)
{
  static int8_t expect[FLW_AVG_ROWS][FLW_AVG_ROW_BITS];
  flw_rng_t rng;
  int lo;
  int hi;
  int rejected;
  int ok = 1;

  /* First read copied exactly */
  flw_rng_seed(&rng, 11);
  random_rows(&rng, first_read);
  memcpy(expect, first_read, sizeof(expect));
  flw_avg_reset(&average);
  rejected = flw_avg_merge(&average, first_read, 1, 0, 64, &lo, &hi);
  for (int r = 0; r < FLW_AVG_ROWS; r++) {
    ok &= rows_equal(first_read[r], expect[r]) && average.count[r] == 1;
    for (int j = 0; j < FLW_AVG_ROW_BITS; j++) ok &= average.sum[r][j] == expect[r][j];
  }
  check("averaging: first read copied, counts 1, sum the samples", ok && rejected == 0);
  check("averaging: no span in, none out", lo > hi && average.reads == 1);

  /* Second read with the rounding: (sum 128 + 128) >> 8 */
  memset(next_read, 0, sizeof(next_read));
  memset(first_read, 0, sizeof(first_read));
  flw_avg_reset(&average);
  first_read[0][0] = 3;
  first_read[0][1] = -3;
  first_read[0][2] = 31;
  first_read[0][3] = -32;
  first_read[0][4] = 1;
  next_read[0][0] = 4;
  next_read[0][1] = -4;
  next_read[0][2] = 31;
  next_read[0][3] = -32;
  next_read[0][4] = -2;
  flw_avg_merge(&average, first_read, 1, 0, 64, &lo, &hi);
  flw_avg_merge(&average, next_read, 1, 0, 64, &lo, &hi);
  check("averaging: 3 + 4 gives 4, -3 - 4 gives -3",
        next_read[0][0] == 4 && next_read[0][1] == -3 && average.count[0] == 2);
  check("averaging: 31 + 31 gives 31, -32 - 32 gives -32, 1 - 2 gives 0",
        next_read[0][2] == 31 && next_read[0][3] == -32 && next_read[0][4] == 0
            && average.sum[0][3] == -64);

  /* Third read: 4 over 3 is (4 171 + 256) >> 9 = 1, -9 over 3 is -3 */
  memset(first_read, 0, sizeof(first_read));
  first_read[0][0] = -3;
  first_read[0][1] = -2;
  flw_avg_merge(&average, first_read, 1, 0, 64, &lo, &hi);
  check("averaging: sums 4 and -9 over 3 reads give 1 and -3",
        first_read[0][0] == 1 && first_read[0][1] == -3 && average.count[0] == 3);
}

static void check_avg_span(void)
{
  static int8_t expect[FLW_AVG_ROWS][FLW_AVG_ROW_BITS];
  flw_rng_t rng;
  int lo;
  int hi;
  int ok;

  /* Read 1 erased over bits 300 to 700, rows 1 and 2 */
  flw_rng_seed(&rng, 12);
  random_rows(&rng, first_read);
  memcpy(expect, first_read, sizeof(expect));
  flw_avg_reset(&average);
  flw_avg_merge(&average, first_read, 300, 700, 64, &lo, &hi);
  check("averaging: erased rows keep their samples and count 0",
        average.count[0] == 1 && average.count[1] == 0 && average.count[2] == 0
            && average.count[3] == 1 && rows_equal(first_read[1], expect[1])
            && rows_equal(first_read[2], expect[2]));
  check("averaging: span 300..700 on an empty sum stays 300..700", lo == 300 && hi == 700);

  /* Read 2 erased over bits 600 to 1,000, rows 2 and 3 */
  memcpy(next_read, expect, sizeof(next_read));
  for (int j = 0; j < FLW_AVG_ROW_BITS; j++) next_read[3][j] = (int8_t)(expect[3][j] >= 0 ? 20 : -20);
  flw_avg_merge(&average, next_read, 600, 1000, 64, &lo, &hi);
  ok = average.count[1] == 1 && average.count[2] == 0 && average.count[3] == 1
       && average.count[4] == 2 && rows_equal(next_read[3], expect[3]);
  check("averaging: rows touched by the span are kept out", ok);
  check("averaging: span 600..1,000 shrinks to 600..767", lo == 600 && hi == 767);

  /* Read 3 erased over bits 1,024 to 1,100, row 4, where counts are 2 */
  memcpy(next_read, expect, sizeof(next_read));
  flw_avg_merge(&average, next_read, 1024, 1100, 64, &lo, &hi);
  check("averaging: a span over counted rows goes empty", lo > hi && average.count[4] == 2);
}

static void check_avg_sign(void)
{
  static int8_t expect[FLW_AVG_ROWS][FLW_AVG_ROW_BITS];
  flw_rng_t rng;
  int lo;
  int hi;
  int rejected;

  /* Samples of random bits, the second read with row 5 one bit late */
  flw_rng_seed(&rng, 13);
  for (int r = 0; r < FLW_AVG_ROWS; r++) {
    for (int j = 0; j < FLW_AVG_ROW_BITS; j++) first_read[r][j] = (int8_t)(flw_rng_next(&rng) & 1 ? 10 : -10);
  }
  memcpy(expect, first_read, sizeof(expect));
  memcpy(next_read, first_read, sizeof(next_read));
  for (int j = 1; j < FLW_AVG_ROW_BITS; j++) next_read[5][j] = expect[5][j - 1];
  flw_avg_reset(&average);
  flw_avg_merge(&average, first_read, 1, 0, 64, &lo, &hi);
  rejected = flw_avg_merge(&average, next_read, 1, 0, 64, &lo, &hi);
  check("averaging: a row shifted by one bit is rejected",
        rejected == 1 && average.count[5] == 1 && average.count[4] == 2
            && rows_equal(next_read[5], expect[5]));

  /* 64 signs disagreeing at SIGN_LIMIT 64 pass, 65 do not; 0 counts as positive */
  memset(first_read, 0, sizeof(first_read));
  memset(next_read, 0, sizeof(next_read));
  for (int j = 0; j < FLW_AVG_ROW_BITS; j++) first_read[0][j] = first_read[1][j] = 5;
  for (int j = 0; j < 64; j++) next_read[0][j] = next_read[1][j] = -1;
  next_read[1][64] = -1;
  flw_avg_reset(&average);
  flw_avg_merge(&average, first_read, 1, 0, 64, &lo, &hi);
  rejected = flw_avg_merge(&average, next_read, 1, 0, 64, &lo, &hi);
  check("averaging: 64 disagreements pass SIGN_LIMIT 64, 65 are rejected",
        rejected == 1 && average.count[0] == 2 && average.count[1] == 1 && average.count[2] == 2);
}

static void check_avg_limit(void)
{
  flw_rng_t rng;
  int lo;
  int hi;
  int ok = 1;

  flw_rng_seed(&rng, 14);
  random_rows(&rng, first_read);
  for (int j = 0; j < FLW_AVG_ROW_BITS; j++) first_read[0][j] = -32;
  flw_avg_reset(&average);
  for (int n = 0; n < FLW_AVG_MAX_READS; n++) {
    memcpy(next_read, first_read, sizeof(next_read));
    ok &= flw_avg_merge(&average, next_read, 1, 0, 64, &lo, &hi) == 0;
  }
  for (int r = 0; r < FLW_AVG_ROWS; r++) ok &= average.count[r] == 31 && rows_equal(next_read[r], first_read[r]);
  check("averaging: 31 equal reads count 31 and average exactly",
        ok && average.reads == 31 && average.sum[0][0] == -992);
  memset(next_read, 0, sizeof(next_read));
  check("averaging: a 32nd read is not merged",
        flw_avg_merge(&average, next_read, 1, 0, 64, &lo, &hi) == -1 && average.count[0] == 31
            && average.sum[0][0] == -992 && next_read[0][0] == 0);
}

static void check_avg_dpi(void)
{
  static int8_t expect[FLW_AVG_ROWS][FLW_AVG_ROW_BITS];
  flw_rng_t rng;
  int lo;
  int hi;
  int ok = 1;
  int rejected = 0;

  /* The DPI calls row by row against the whole-read merge, two reads */
  flw_rng_seed(&rng, 15);
  flw_avg_reset(&average);
  flw_dpi_avg_reset();
  for (int n = 0; n < 2; n++) {
    random_rows(&rng, first_read);
    memcpy(expect, first_read, sizeof(expect));
    rejected = flw_avg_merge(&average, expect, 1000, 1500, 128, &lo, &hi);
    for (int r = 0; r < FLW_AVG_ROWS; r++) {
      int row[FLW_AVG_ROW_BITS];
      int avg[FLW_AVG_ROW_BITS];
      int sum[FLW_AVG_ROW_BITS];
      int count;
      int so_far;
      for (int j = 0; j < FLW_AVG_ROW_BITS; j++) row[j] = first_read[r][j];
      flw_dpi_avg_merge_row(r, row, 1000, 1500, 128, avg, sum, &count, &so_far);
      ok &= count == average.count[r];
      /* The sum of a row whose count is 0 is not defined */
      for (int j = 0; j < FLW_AVG_ROW_BITS; j++) {
        ok &= avg[j] == expect[r][j] && (count == 0 || sum[j] == average.sum[r][j]);
      }
      if (r == FLW_AVG_ROWS - 1) ok &= so_far == rejected;
    }
    {
      int dpi_lo;
      int dpi_hi;
      flw_dpi_avg_new_span(1000, 1500, &dpi_lo, &dpi_hi);
      ok &= dpi_lo == lo && dpi_hi == hi;
    }
  }
  check("averaging: DPI rows match the merge of whole reads", ok && rejected > 0);
}

static void check_averaging(void)
{
  check_avg_table();
  check_avg_first_reads();
  check_avg_span();
  check_avg_sign();
  check_avg_limit();
  check_avg_dpi();
}

int main(void)
{
  static uint8_t payload[FLW_PAYLOAD_BYTES];
  static uint8_t codeword[FLW_N_BITS];
  static flw_sample_t samples[FLW_N_BITS];
  static flw_field_t llr[FLW_N_BITS];
  static uint32_t beats[FLW_SECTOR_BEATS];
  flw_det_cfg_t cfg;
  flw_ldpc_result_t result;
  flw_rng_t rng;
  uint64_t status;
  int errors;
  int beats_ok = 1;

  check("code tables load into the encoder", flw_code_load() == 0);
  check("write-path known answers", flw_model_self_test() == 0);

  /* Clean channel: detector, one decoder iteration, formatter */
  flw_rng_seed(&rng, 11);
  check("encoded sector has zero syndrome",
        flw_plant_sector(&rng, 0x123456789ULL, 1.0, 0.05, payload, codeword, samples) == 0);
  flw_plant_det_cfg(1.0, 0.05, &cfg);
  memset(llr, 0, sizeof(llr));
  flw_det_pass(&cfg, samples, llr);
  errors = 0;
  for (int m = 0; m < FLW_N_BITS; m++) {
    errors += field_hard(llr[m]) != codeword[m];
  }
  check("detector decisions at 26 dB are error free", errors == 0);

  {
    static flw_field_t channel[FLW_N_BITS];
    memcpy(channel, llr, sizeof(channel));
    flw_ldpc_round(5, 6, 0, llr, &result);
    check("clean channel stops after 13 layers, 2 iterations",
          result.syndrome_zero && result.layers == 13 && result.iterations == 2 &&
              result.changed == 0);
    memcpy(llr, channel, sizeof(channel));
    flw_ldpc_round(1, 6, 0, llr, &result);
    check("limit 1 ends on layer 11, 1 iteration",
          result.syndrome_zero && result.layers == 12 && result.iterations == 1 &&
              result.changed == 0 && flw_ldpc_done_cycle(result.circulants) == 421 + 161);
  }

  check("formatter gives 1,054 beats",
        flw_fmt_sector(llr, 0x123456789ULL, 1, (1ULL << FLW_STATUS_PASSES_SHIFT) |
                       FLW_STATUS_SYNDROME_ZERO, beats, &status) == FLW_SECTOR_BEATS);
  for (int w = 0; w < FLW_SECTOR_BEATS; w++) {
    uint32_t word = (uint32_t)payload[4 * w] | (uint32_t)payload[4 * w + 1] << 8 |
                    (uint32_t)payload[4 * w + 2] << 16 | (uint32_t)payload[4 * w + 3] << 24;
    beats_ok &= beats[w] == word;
  }
  check("beats carry the payload, first byte in TDATA[7:0]", beats_ok);
  check("clean sector: crc_ok, result clean",
        (status & FLW_STATUS_CRC_OK) && (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_CLEAN);

  flw_fmt_sector(llr, 0x123456788ULL, 1, (1ULL << FLW_STATUS_PASSES_SHIFT) |
                 FLW_STATUS_SYNDROME_ZERO, beats, &status);
  check("wrong LBA: CRC mismatch, result failed",
        !(status & FLW_STATUS_CRC_OK) && (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_FAILED);

  flw_fmt_sector(llr, 0x123456789ULL, 1, (2ULL << FLW_STATUS_PASSES_SHIFT) |
                 FLW_STATUS_SYNDROME_ZERO, beats, &status);
  check("second pass: result corrected",
        (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_CORRECTED);

  check("no data, forced: one beat, failed",
        flw_fmt_sector(llr, 0, 0, FLW_STATUS_FORCED, beats, &status) == 1 && beats[0] == 0 &&
            (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_FAILED);
  flw_fmt_sector(llr, 0, 0, 0, beats, &status);
  check("no data: result no data", (status & FLW_STATUS_RESULT_MASK) == FLW_RESULT_NO_DATA);

  /* Round control */
  memset(llr, 0, sizeof(llr));
  flw_det_pass(&cfg, samples, llr);
  flw_ldpc_round(0, 6, 0, llr, &result);
  check("limit 0: no layer, 0 iterations, o_done in cycle 161",
        result.layers == 0 && result.iterations == 0 && flw_ldpc_done_cycle(0) == 161);

  /* Equalizer with a unit main tap on the 1 + D target */
  {
    flw_eq_t eq;
    flw_eq_out_t out;
    flw_value_t x[FLW_LANES] = {64, 0, -64, -64, 10, 200, -200, 1};
    int ok;
    memset(&eq, 0, sizeof(eq));
    eq.taps[0] = 64;
    eq.g1 = 32;
    flw_eq_reset(&eq);
    flw_eq_word(&eq, x, &out);
    ok = out.y[0] == 64 && out.q[0] == 16 && out.decision[0] == 1 && out.ideal[0] == 0;
#ifdef FLW_RFE_FLOAT
    ok &= out.y[5] == 200 && out.q[5] == 50 && out.y[6] == -200 && out.q[6] == -50;
    ok &= out.q[7] == 0.25 && out.y[7] == 1;
    check("equalizer pass-through without rounding or saturation", ok);
#else
    ok &= out.y[5] == 200 && out.q[5] == 31 && out.y[6] == -200 && out.q[6] == -32;
    ok &= out.q[7] == 0 && out.y[7] == 1;
    check("equalizer pass-through, rounding and saturation", ok);
#endif
  }

  check_trainer();
  check_averaging();

  printf("%d failed\n", failures);
  return failures != 0;
}
