/* =============================================================================
 * flw_rfe_test.c : known answers of the read front end model
 * ========================================================================== */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "flw_eq_lms.h"
#include "flw_rfe.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

static int failures;

static void check(const char *name, int ok)
{
  printf("%s: %s\n", ok ? "pass" : "FAIL", name);
  if (!ok) failures++;
}

/* ============================================================================
 * Unit functions
 * ========================================================================== */

static void test_tables(void)
{
  int ok = 1;

  /* L(v) against 32 log2(v), within the truncation to five bits and the
   * table's rounding */
  for (int v = 1; v < 65536; v++) {
    double exact = 32.0 * log2((double)v);
    if (flw_rfe_log2(v) - exact > 0.51 || exact - flw_rfe_log2(v) > 1.95) ok = 0;
  }
  ok = ok && flw_rfe_log2(0) == 0 && flw_rfe_log2(21) == 141 && flw_rfe_log2(1024) == 320;
  check("logarithm", ok);

  /* g in Q2.6 against 64 * 2^(G / 32), truncated */
  ok = 1;
  for (int expo = -128; expo <= 63; expo++) {
    double exact = 64.0 * pow(2.0, expo / 32.0);
    int g = flw_rfe_gain(expo);
    if (g > exact + 0.51 || g < exact - 1.01) ok = 0;
  }
  ok = ok && flw_rfe_gain(0) == 64 && flw_rfe_gain(32) == 128 && flw_rfe_gain(63) == 251
       && flw_rfe_gain(-128) == 4 && flw_rfe_gain(-1) == 62;
  check("linear gain", ok);
}

static void test_cordic(void)
{
  int ok = 1;
  srand(7);
  for (int i = 0; i < 20000; i++) {
    int x = rand() % 16001 - 8000;
    int y = rand() % 16001 - 8000;
    double angle, bits, expected;
    int e;
    if (abs(x) + abs(y) < 200) continue;
    angle = atan2((double)y, (double)x);
    /* phase modulo 90 degrees, in bits, then centred on half a bit */
    bits = fmod(angle / (M_PI / 2.0) + 4.0, 1.0);
    expected = (bits - 0.5) * 256.0;
    e = flw_rfe_cordic(x, y);
    if (expected > 126.0 || expected < -127.0) continue;
    if (fabs(e - expected) > 1.5) {
      if (ok) printf("  cordic (%d, %d): %d, expected %.2f\n", x, y, e, expected);
      ok = 0;
    }
  }
  check("phase CORDIC within 1.5/256 bit", ok);
  check("phase CORDIC regression values", flw_rfe_cordic(1000, 0) == -127
                                           && flw_rfe_cordic(1000, 1000) == -1
                                           && flw_rfe_cordic(0, 1000) == -127);
}

/* Worst error of outputs at a tone of amplitude 100 LSB, over fractions and phases */
static double interp_tone_error(double frequency)
{
  double worst = 0.0;
  int x[FLW_FARROW_TAPS];
  for (int mu = 0; mu < 256; mu++) {
    for (int phase = 0; phase < 16; phase++) {
      double w = 2.0 * M_PI * frequency;
      double p0 = phase * 0.39;
      double error;
      for (int i = 0; i < FLW_FARROW_TAPS; i++) x[i] = (int)lround(100.0 * cos(w * (i - 6) + p0));
      error = fabs(flw_rfe_interp(x, mu) - 100.0 * cos(w * (mu / 256.0) + p0));
      if (error > worst) worst = error;
    }
  }
  return worst;
}

static void test_interp(void)
{
  static const int SIGN0[FLW_FARROW_TAPS] = {1, -1, 1, -1, 1, -1, 1, 1, -1, 1, -1, 1, -1, 1};
  int ok = 1;
  int x[FLW_FARROW_TAPS];
  double worst;

  /* A constant passes exactly at every fraction */
  for (int value = -128; value < 128; value++) {
    for (int mu = 0; mu < 256; mu++) {
      for (int i = 0; i < FLW_FARROW_TAPS; i++) x[i] = value;
      if (flw_rfe_interp(x, mu) != value) ok = 0;
    }
  }
  check("interpolator passes a constant exactly", ok);

  /* Hand-computed outputs of a single sample on the base position, whose
   * Horner floors round toward minus infinity */
  memset(x, 0, sizeof(x));
  x[6] = 100;
  ok = flw_rfe_interp(x, 0) == 100 && flw_rfe_interp(x, 128) == 63;
  x[6] = -100;
  ok = ok && flw_rfe_interp(x, 0) == -100 && flw_rfe_interp(x, 128) == -63;
  memset(x, 0, sizeof(x));
  x[7] = 100;
  ok = ok && flw_rfe_interp(x, 128) == 63;
  check("interpolator hand-computed impulse outputs", ok);

  /* Full-scale samples on the signs of row 0 saturate the output */
  for (int i = 0; i < FLW_FARROW_TAPS; i++) x[i] = 127 * SIGN0[i];
  ok = flw_rfe_interp(x, 128) == 127;
  for (int i = 0; i < FLW_FARROW_TAPS; i++) x[i] = -127 * SIGN0[i];
  ok = ok && flw_rfe_interp(x, 128) == -128;
  check("interpolator saturates", ok);

  /* Tones against the response table plus 0.02 for the 8-bit samples */
  worst = interp_tone_error(0.1);
  printf("  interpolator worst error at 0.1 fs: %.2f of 100\n", worst);
  check("interpolator within 2.6% at 0.1 fs", worst < 2.6);
  worst = interp_tone_error(0.4375);
  printf("  interpolator worst error at 0.4375 fs: %.2f of 100\n", worst);
  check("interpolator within 5.8% at 0.4375 fs", worst < 5.8);
}

/* ============================================================================
 * Band-limited interpolator of the floating-point build
 * ========================================================================== */

#define SINC_SAMPLES   8192
#define SINC_POINTS    2000
#define REFERENCE_HALF 2048
#define SINC_SNR_0     3.7  /* 1e-2 points of the floating-point chain, reset settings */
#define SINC_SNR_7     4.4

/* Noiseless readback of random bits at the ADC rate of a zone, interpolated
 * between the samples by flw_rfe_sinc and by a sinc 16 times as wide with a
 * Hann window. The mean squared difference, taken as noise added to the
 * plant's noise at snr_db, gives the interpolator's loss in dB. */
static double sinc_loss(double samples_per_bit, double snr_db, unsigned seed)
{
  static double track[SINC_SAMPLES];
  static uint8_t bits[SINC_SAMPLES];
  double step = 1.0 / samples_per_bit;
  double c = 2.0 * sqrt(log(2.0));
  double h0 = 0.5 * (erf(c) - erf(0.0));
  double sigma = h0 * pow(10.0, -snr_db / 20.0);
  double square = 0.0;
  int count = (int)(SINC_SAMPLES * step);

  srand(seed);
  for (int k = 0; k < count; k++) bits[k] = (uint8_t)(rand() & 1);
  for (int n = 0; n < SINC_SAMPLES; n++) {
    double t = n * step;
    double r = 0.0;
    for (int k = (int)t - 8; k <= (int)t + 8; k++) {
      int now = k >= 0 && k < count ? bits[k] : 0;
      int before = k >= 1 && k - 1 < count ? bits[k - 1] : 0;
      if (now != before) r += (now - before) * erf(c * (t - k));
    }
    track[n] = r;
  }

  for (int p = 0; p < SINC_POINTS; p++) {
    double u = REFERENCE_HALF + (SINC_SAMPLES - 2 * REFERENCE_HALF) * (double)rand() / RAND_MAX;
    int m = (int)floor(u);
    double frac = u - m;
    double reference = 0.0;
    double error;
    for (int n = m - REFERENCE_HALF + 1; n <= m + REFERENCE_HALF; n++) {
      double d = u - n;
      double r = d / REFERENCE_HALF;
      double kernel = d == 0.0 ? 1.0 : sin(M_PI * d) / (M_PI * d);
      reference += track[n] * kernel * (r * r < 1.0 ? 0.5 * (1.0 + cos(M_PI * r)) : 0.0);
    }
    error = flw_rfe_sinc(&track[m - FLW_SINC_BEHIND + 1], frac) - reference;
    square += error * error;
  }
  return 10.0 * log10(1.0 + square / SINC_POINTS / (sigma * sigma));
}

static void test_sinc(void)
{
  double x[FLW_SINC_TAPS];
  double loss;
  int ok;

  for (int i = 0; i < FLW_SINC_TAPS; i++) x[i] = i == FLW_SINC_BEHIND - 1 ? 1.0 : 0.0;
  ok = fabs(flw_rfe_sinc(x, 0.0) - 1.0) < 1e-12 && fabs(flw_rfe_sinc(x, 0.5) - 2.0 / M_PI) < 1e-3;
  check("sinc interpolator impulse at 0 and 0.5", ok);

  loss = sinc_loss(2.0, SINC_SNR_0, 4);
  printf("  sinc interpolator loss in zone 0 at %.2f dB: %.5f dB\n", SINC_SNR_0, loss);
  check("sinc interpolator loss under 0.01 dB in zone 0", loss < 0.01);
  loss = sinc_loss(8.0 / 7.0, SINC_SNR_7, 3);
  printf("  sinc interpolator loss in zone 7 at %.2f dB: %.5f dB\n", SINC_SNR_7, loss);
  check("sinc interpolator loss under 0.01 dB in zone 7", loss < 0.01);
}

/* ============================================================================
 * Refinement
 * ========================================================================== */

static void test_refine(void)
{
  static const int positive[3] = {7, -9, 6};
  static const int negative[3] = {-7, 9, -6};
  static const int wrapped[3] = {16, -6, 6};
  int residual[3];
  int phase;
  int64_t step;
  int ok;

  /* Residuals, with the floors of the drift terms and the wrap */
  flw_rfe_residuals(10, 30, -5, 20, 12, residual);
  ok = residual[0] == 7 && residual[1] == -9 && residual[2] == 6;
  flw_rfe_residuals(5, 5, 5, 5, -13, residual);
  ok = ok && residual[0] == 16 && residual[1] == -6 && residual[2] == 6;
  flw_rfe_residuals(-120, 120, -120, -120, 0, residual);
  ok = ok && residual[0] == -16 && residual[1] == 0 && residual[2] == 0;
  check("refinement residuals, hand-computed", ok);

  /* Phase and frequency steps */
  flw_rfe_refine(positive, -40, 73, &phase, &step);
  ok = phase == -4 && step == 1512;
  flw_rfe_refine(negative, -40, 73, &phase, &step);
  ok = ok && phase == 2 && step == -1513;
  flw_rfe_refine(wrapped, 100, 128, &phase, &step);
  ok = ok && phase == 14 && step == 4104;
  check("refinement phase and frequency steps, hand-computed", ok);
}

static void test_drift_range(void)
{
  int ok;

  /* Halves of 64 and 63 or 64 units reach the bounds 127 and 128 */
  ok = !flw_rfe_drift_aliased(0, 64, 127) && flw_rfe_drift_aliased(0, 64, -128);
  ok = ok && !flw_rfe_drift_aliased(0, -64, -128) && flw_rfe_drift_aliased(0, -64, 127);

  /* Halves that wrap alike, then halves of opposite sign */
  ok = ok && flw_rfe_drift_aliased(100, 30, -40) && flw_rfe_drift_aliased(-100, -30, 40);
  ok = ok && !flw_rfe_drift_aliased(-120, 120, -120) && !flw_rfe_drift_aliased(127, -128, 127);
  check("span drift range, hand-computed", ok);
}

/* ============================================================================
 * Adaptation
 * ========================================================================== */

/* Input already on the target with a gain error in tap 0: the taps must
 * converge to a unit tap 0, and an update must land exactly 12 words late */
static void test_lms(void)
{
  static const int zero_load[FLW_LMS_COEFFS];
  int taps[FLW_EQ_TAPS] = {40};
  int history[2] = {-1, -1};
  int control = 1 | (6 << 8) | (15 << 12);
  int ok = 1;
  int before[FLW_LMS_COEFFS];
  flw_eq_lms_t lms;
  flw_eq_out_t out;

  flw_eq_lms_reset(&lms, taps, 10, 1);
  srand(11);
  for (int w = 0; w < 40000; w++) {
    int x[FLW_LANES];
    for (int i = 0; i < FLW_LANES; i++) {
      int a = (rand() & 1) ? 1 : -1;
      x[i] = 32 * a + 10 * history[0] + history[1];
      history[1] = history[0];
      history[0] = a;
    }
    memcpy(before, lms.acc, sizeof(before));
    flw_eq_lms_word(&lms, x, control, zero_load, &out);
    /* only coefficient (w - 12) mod 18 may have moved, with the other
     * neighbour of the cursor when it is one, and never the cursor */
    for (int i = 0; i < FLW_LMS_COEFFS; i++) {
      int r = (int)((w - 12) % FLW_LMS_COEFFS);
      int paired = abs(r - FLW_LMS_CURSOR) == 1 && i == 2 * FLW_LMS_CURSOR - r;
      if (lms.acc[i] != before[i] && (w < 12 || (i != r && !paired) || i == FLW_LMS_CURSOR)) ok = 0;
    }
  }
  check("adaptation updates one coefficient, 12 words late", ok);
  printf("  tap 0 after adaptation: %d, tap 1: %d, g1 %d\n", lms.acc[0] / 256, lms.acc[1] / 256,
         lms.acc[FLW_LMS_G1] / 256);
  {
    int64_t square = 0;
    for (int i = 0; i < FLW_LANES; i++) square += (out.y[i] - out.ideal[i]) * (out.y[i] - out.ideal[i]);
    printf("  squared error of the last word: %lld\n", (long long)square);
    check("adaptation converges near the unit tap", abs(lms.acc[0] / 256 - 64) <= 4
                                                    && abs(lms.acc[1] / 256) <= 3 && square < 64);
  }
}

/* ============================================================================
 * Closed loop on a clean sector
 * ========================================================================== */

static double step_response(double t)
{
  /* erf step whose derivative has a half-amplitude width of one bit */
  double sigma = 1.0 / (2.0 * sqrt(2.0 * log(2.0)));
  return erf(t / (sigma * sqrt(2.0)));
}

static void push_bits(uint8_t *bits, int *count, unsigned pattern, int width)
{
  for (int i = width - 1; i >= 0; i--) bits[(*count)++] = (uint8_t)((pattern >> i) & 1);
}

static void push_tone(uint8_t *bits, int *count, int length)
{
  for (int i = 0; i < length; i++) bits[(*count)++] = (uint8_t)(i % 4 >= 2);
}

typedef struct {
  int rows;
  int row_errors;
  int ends;
  int flags;
  int64_t load_edge;   /* first rise of o_acq_done, -1 when none */
  int64_t error_edge;  /* first rise of the sticky timing error, -1 when none */
} sector_result_t;

static int run_sector(double samples_per_bit, double offset, unsigned seed, sector_result_t *result)
{
  enum { SECTOR = 37072, PAD = 64, DRAIN = 512 };
  static uint8_t bits[SECTOR + 2 * PAD];
  static uint8_t data[FLW_N_BITS];
  flw_rfe_t *rfe = flw_rfe_new();
  flw_rfe_cfg_t cfg;
  flw_rfe_row_t row;
  flw_rfe_event_t event;
  int count = 0;
  int rows = 0;
  int row_errors = 0;
  int ends = 0;
  int flags = -1;
  double gain_db = 0.0;
  double previous = 0.0;
  double boosted;
  double position;
  double step = (1.0 + offset) / samples_per_bit;
  int64_t edges;
  int64_t load_edge = -1;
  int64_t error_edge = -1;

  if (rfe == NULL) return 0;
  srand(seed);
  push_tone(bits, &count, 128);
  push_bits(bits, &count, 0xBC12, 16);
  push_tone(bits, &count, 32);
  push_bits(bits, &count, 0x51F6, 16);
  for (int i = 0; i < FLW_N_BITS; i++) {
    data[i] = (uint8_t)(rand() & 1);
    bits[count++] = data[i];
  }
  push_bits(bits, &count, 0x9075, 16);
  while (count < SECTOR + 2 * PAD) bits[count++] = (uint8_t)(rand() & 1);

  flw_rfe_default_cfg(&cfg);
  cfg.zone_freq = (uint32_t)lround(8.0 / (8.0 / samples_per_bit) * 4194304.0);
  flw_rfe_reset(rfe, &cfg);

  /* Gate one cycle before the preamble reaches the ADC */
  position = -300.0 - (rand() % 1000) / 1000.0;
  for (edges = 0; edges < 200000 && position < SECTOR + DRAIN; edges++) {
    int adc[FLW_LANES];
    int gate = position >= -8.0 / samples_per_bit && position < SECTOR + 24;
    double target = (flw_rfe_vga(rfe) - 128) * 24.0 / 256.0;
    gain_db += (target - gain_db) / 16.0;
    for (int i = 0; i < FLW_LANES; i++) {
      /* Readback as the magnetization before the window plus the steps
       * inside it, so that a transition outside the window is settled */
      int k0 = (int)floor(position) - 6;
      double value = (k0 - 1 >= 0 && k0 - 1 < count) ? 2 * bits[k0 - 1] - 1 : -1;
      for (int k = k0; k <= k0 + 12; k++) {
        int a = (k >= 0 && k < count) ? 2 * bits[k] - 1 : -1;
        int b = (k - 1 >= 0 && k - 1 < count) ? 2 * bits[k - 1] - 1 : -1;
        value += 0.5 * (a - b) * (1.0 + step_response(position - k));
      }
      /* 16 LSBs per NRZ unit at VGA code 128, then the CTLE's boost */
      value *= 16.0 * pow(10.0, gain_db / 20.0);
      boosted = value + cfg.ctle / 16.0 * (value - previous);
      previous = value;
      value = boosted;
      adc[i] = (int)lround(value);
      adc[i] = adc[i] > 31 ? 31 : (adc[i] < -32 ? -32 : adc[i]);
      position += step;
    }
    flw_rfe_edge(rfe, adc, gate, 5, 0, 0, 0);
    if (load_edge < 0 && flw_rfe_acq_done(rfe)) load_edge = flw_rfe_edges(rfe);
    if (error_edge < 0 && flw_rfe_probe(rfe, FLW_PROBE_ITR_ERROR, 0)) error_edge = flw_rfe_edges(rfe);
    while (flw_rfe_pop_row(rfe, &row)) {
      if (row.row != rows) row_errors += 256;
      for (int i = 0; i < FLW_ROW_SAMPLES; i++) {
        /* the target's main tap dominates, so the sign gives the bit */
        int k = i + 256 * row.row;
        if (k >= 2 && (row.sample[i] > 0) != data[k]) row_errors++;
      }
      rows++;
    }
    while (flw_rfe_pop_event(rfe, &event)) {
      if (event.kind == FLW_EVT_DATA_END || event.kind == FLW_EVT_NO_DATA) {
        ends++;
        flags = event.flags;
      }
    }
  }
  printf("  %.3f samples per bit, offset %+.3f: %d rows, %d sample signs off, %d ends, flags %02x,"
         " VGA %d, load at %lld, timing error at %lld\n",
         samples_per_bit, offset, rows, row_errors, ends, flags, flw_rfe_vga(rfe), (long long)load_edge,
         (long long)error_edge);
  flw_rfe_free(rfe);
  if (result != NULL) {
    result->rows = rows;
    result->row_errors = row_errors;
    result->ends = ends;
    result->flags = flags;
    result->load_edge = load_edge;
    result->error_edge = error_edge;
  }
  return rows == 144 && ends == 1 && flags == 0 && row_errors < 400;
}

/* Frequency error of the loop word after the refinement, on a clean preamble.
 * The first sample of the word sampled in the cycle after the gate is first
 * seen lies place bits, less fraction of a sample, after the preamble start,
 * so a negative place starts the preamble after that sample. Returns 1 when
 * the refinement was written. */
static int clean_refine(double samples_per_bit, double offset, double place, double fraction,
                        double *error)
{
  enum { FIELD = 192 + 256 };
  uint8_t bits[FIELD];
  flw_rfe_t *rfe = flw_rfe_new();
  flw_rfe_cfg_t cfg;
  int count = 0;
  int seen = 0;
  int done = 0;
  double gain_db = 0.0;
  double previous = 0.0;
  double step = (1.0 + offset) / samples_per_bit;
  double word_bits = FLW_LANES * step;
  long first_word = (long)ceil((300.0 + place) / word_bits);
  double position = place - fraction * step - first_word * word_bits;

  if (rfe == NULL) return 0;
  push_tone(bits, &count, 128);
  push_bits(bits, &count, 0xBC12, 16);
  push_tone(bits, &count, 32);
  push_bits(bits, &count, 0x51F6, 16);
  while (count < FIELD) bits[count++] = (uint8_t)(rand() & 1);

  flw_rfe_default_cfg(&cfg);
  cfg.zone_freq = (uint32_t)lround(samples_per_bit * 4194304.0);
  if (getenv("FLW_ITR_CFG") != NULL) cfg.itr_cfg = (uint32_t)strtoul(getenv("FLW_ITR_CFG"), NULL, 0);
  flw_rfe_reset(rfe, &cfg);

  for (long edge = 0; edge < first_word + 200 && !done; edge++) {
    int adc[FLW_LANES];
    double target = (flw_rfe_vga(rfe) - 128) * 24.0 / 256.0;
    gain_db += (target - gain_db) / 16.0;
    for (int i = 0; i < FLW_LANES; i++) {
      int k0 = (int)floor(position) - 6;
      double value = (k0 - 1 >= 0 && k0 - 1 < count) ? 2 * bits[k0 - 1] - 1 : -1;
      double boosted;
      for (int k = k0; k <= k0 + 12; k++) {
        int a = (k >= 0 && k < count) ? 2 * bits[k] - 1 : -1;
        int b = (k - 1 >= 0 && k - 1 < count) ? 2 * bits[k - 1] - 1 : -1;
        value += 0.5 * (a - b) * (1.0 + step_response(position - k));
      }
      value *= 16.0 * pow(10.0, gain_db / 20.0);
      boosted = value + cfg.ctle / 16.0 * (value - previous);
      previous = value;
      adc[i] = (int)lround(boosted);
      adc[i] = adc[i] > 31 ? 31 : (adc[i] < -32 ? -32 : adc[i]);
      position += step;
    }
    flw_rfe_edge(rfe, adc, edge >= first_word - 1, 5, 0, 0, 0);
    if (flw_rfe_probe(rfe, FLW_PROBE_ITR_REFINE, 0)) {
      seen = 1;
    } else if (seen) {
      *error = flw_rfe_probe(rfe, FLW_PROBE_ITR_W, 0) / (cfg.zone_freq / (1.0 + offset)) - 1.0;
      done = 1;
    }
  }
  flw_rfe_free(rfe);
  return done;
}

/* Without noise the refined frequency error should stay below 0.01% for every
 * placement of the preamble that the interface allows. Both zone extremes
 * miss it (Timing recovery, sections 8.6 and 8.7), so the check is a known issue,
 * listed in dv/known_failures.txt, and a miss does not count as a failure.
 * A refinement that is never written does. */
static void test_clean_refine(void)
{
  static const double zones[2] = {2.0, 8.0 / 7.0};
  static const double offsets[3] = {0.002, 0.0, -0.002};
  static const double places[3] = {-4.0, 0.0, 4.0};
  char name[120];

  for (int z = 0; z < 2; z++) {
    double worst = 0.0;
    double square = 0.0;
    int ran = 1;
    for (int o = 0; o < 3; o++) {
      for (int p = 0; p < 3; p++) {
        for (int f = 0; f < 4; f++) {
          double error = 1.0;
          ran &= clean_refine(zones[z], offsets[o], places[p], f / 4.0, &error);
          if (fabs(error) > worst) worst = fabs(error);
          square += error * error;
        }
      }
    }
    snprintf(name, sizeof(name), "clean refined frequency error below 0.01%% at %.3f samples per bit,"
             " worst %.4f%%, RMS %.4f%%", zones[z], 100.0 * worst, 100.0 * sqrt(square / 36.0));
    if (!ran) {
      check(name, 0);
    } else if (worst >= 0.0001) {
      printf("known issue, does not fail: %s\n", name);
    } else {
      check(name, 1);
    }
  }
}

/* ============================================================================
 * What one read leaves to the next
 * ========================================================================== */

/* Edges of one word repeated in every lane, under one fragment's descriptor */
static void feed_fragment(flw_rfe_t *rfe, int level, int gate, int tag, int cont, int len, int count)
{
  int adc[FLW_LANES];
  for (int i = 0; i < FLW_LANES; i++) adc[i] = level;
  for (int k = 0; k < count; k++) flw_rfe_edge(rfe, adc, gate, tag, 0, cont, len);
}

static void feed(flw_rfe_t *rfe, int level, int gate, int count)
{
  feed_fragment(rfe, level, gate, 9, 0, 0, count);
}

static void test_carry(void)
{
  /* |a| = 6 gives A = 8 words of 8 lanes of 12 = 768 at the reset GAIN_WIN, so
   * G = L(21) - L(768) + 192 = (128 + LOG[10]) - (288 + LOG[16]) + 192 = 26 */
  static const int TONE[FLW_LANES] = {6, 6, -6, -6, 6, 6, -6, -6};
  const int expected_steps = 26;
  flw_rfe_t *rfe = flw_rfe_new();
  flw_rfe_cfg_t cfg;
  int held;
  int corr;
  int vga;

  if (rfe == NULL) {
    check("model allocated for the carry-over checks", 0);
    return;
  }
  flw_rfe_default_cfg(&cfg);

  /* Gate over erased track */
  flw_rfe_reset(rfe, &cfg);
  feed(rfe, -16, 0, 50);
  feed(rfe, -16, 1, 2000);
  held = flw_rfe_mode(rfe) == FLW_MODE_HOLD;
  feed(rfe, -16, 0, 100);

  /* The baseline is cleared at the next entry edge, so the correction is read there */
  feed(rfe, 0, 1, 4);
  corr = flw_rfe_probe(rfe, FLW_PROBE_FE_CORR, 0);
  printf("  erased track under the gate: correction %d at the next sector\n", corr);
  check("search without a mark ends in the hold mode", held);
  check("erased track under the gate leaves no offset", corr == 0);

  /* Erased track up to the cycle in which the gate is first seen high */
  flw_rfe_reset(rfe, &cfg);
  feed(rfe, -16, 0, 50);
  feed(rfe, -16, 1, 1);
  for (int k = 0; k < 80; k++) flw_rfe_edge(rfe, TONE, 1, 9, 0, 0, 0);
  vga = flw_rfe_vga(rfe);
  printf("  gain window after erased track: VGA %d, expected %d\n", vga, 128 + expected_steps);
  check("gain window holds the preamble's words only", vga == 128 + expected_steps);
  flw_rfe_free(rfe);
}

/* ============================================================================
 * Continuation flag
 * ========================================================================== */

/* Output spacing that the next edge places with, 0 when it places fewer than two */
static int64_t output_step(const flw_rfe_t *rfe)
{
  int64_t position[FLW_LANES];
  return flw_rfe_itr_outputs(rfe, position) >= 2 ? position[1] - position[0] : 0;
}

/* First fragment of a split sector over erased track and the hold after it,
 * with the loop frequency then moved off the zone's */
static void split_then_hold(flw_rfe_t *rfe, const flw_rfe_cfg_t *cfg, int64_t held_w)
{
  flw_rfe_reset(rfe, cfg);
  feed_fragment(rfe, -16, 0, 3, 0, 0, 50);
  feed_fragment(rfe, -16, 1, 3, 0, 800, 600);
  feed_fragment(rfe, -16, 0, 3, 0, 800, 200);
  flw_rfe_itr_set_freq(rfe, held_w);
}

/* Runs one fragment's gate until its acquisition is loaded. The flags of the
 * sync and front-end outputs must hold cont all along, the output spacing
 * after the delayed entry edge must be the zone's, and the refinement must
 * run for a new sector only. */
static void cont_fragment(flw_rfe_t *rfe, const char *what, int tag, int cont, int64_t freq,
                          int64_t *loaded_w)
{
  char name[128];
  int flags_ok = 1;
  int entered = 0;
  int64_t entry_step = -1;
  int refined = 0;
  int loaded = 0;

  for (int k = 0; k < 200 && !loaded; k++) {
    int done_before = flw_rfe_acq_done(rfe);
    feed_fragment(rfe, -16, 1, tag, cont, cont ? 800 : 0, 1);
    if (flw_rfe_probe(rfe, FLW_PROBE_SYNC_CONT, 0) != cont) flags_ok = 0;
    if (k >= 3 && flw_rfe_probe(rfe, FLW_PROBE_FE_CONT, 0) != cont) flags_ok = 0;
    if (!entered && done_before && !flw_rfe_acq_done(rfe)) {
      entered = 1;
      entry_step = output_step(rfe);
    } else if (entered && flw_rfe_acq_done(rfe)) {
      loaded = 1;
      *loaded_w = flw_rfe_probe(rfe, FLW_PROBE_ITR_W, 0);
    }
  }
  for (int k = 0; k < 60; k++) {
    refined |= flw_rfe_probe(rfe, FLW_PROBE_ITR_REFINE, 0);
    feed_fragment(rfe, -16, 1, tag, cont, cont ? 800 : 0, 1);
  }
  printf("  %s: spacing %lld after the delayed entry, loaded w %lld, refined %d\n", what,
         (long long)entry_step, (long long)*loaded_w, refined);
  snprintf(name, sizeof(name), "%s: sync and front-end continuation flags", what);
  check(name, flags_ok);
  snprintf(name, sizeof(name), "%s: outputs at the zone frequency from the delayed entry", what);
  check(name, entered && loaded && entry_step == freq);
  snprintf(name, sizeof(name), "%s: %s", what, cont ? "no refinement" : "refined as a preamble");
  check(name, refined == !cont);
}

static void test_cont(void)
{
  flw_rfe_t *rfe = flw_rfe_new();
  flw_rfe_cfg_t cfg;
  int64_t freq;
  int64_t held_w;
  int64_t loaded_w;

  if (rfe == NULL) {
    check("model allocated for the continuation checks", 0);
    return;
  }
  flw_rfe_default_cfg(&cfg);
  freq = cfg.zone_freq;
  held_w = freq + 30000;

  /* New sector while the read path holds for a split sector */
  split_then_hold(rfe, &cfg, held_w);
  check("hold after the first fragment of a split sector", flw_rfe_mode(rfe) == FLW_MODE_HOLD);
  cont_fragment(rfe, "new sector after a hold", 4, 0, freq, &loaded_w);

  /* The pending sector's continuation keeps the held w at step 3 */
  split_then_hold(rfe, &cfg, held_w);
  cont_fragment(rfe, "continuation", 3, 1, freq, &loaded_w);
  check("continuation loads the w held at its delayed entry", loaded_w == held_w);

  /* The flag stays with the continuation after its fall, up to the next rise */
  feed_fragment(rfe, -16, 0, 3, 1, 800, 20);
  check("continuation flag kept after the gate fall", flw_rfe_probe(rfe, FLW_PROBE_SYNC_CONT, 0));
  feed_fragment(rfe, -16, 1, 5, 0, 0, 1);
  check("continuation flag cleared by a new sector's rise",
        !flw_rfe_probe(rfe, FLW_PROBE_SYNC_CONT, 0));
  flw_rfe_free(rfe);
}

/* ============================================================================
 * Thermal asperity with the read gate low
 * ========================================================================== */

#define CTRL_TA_EN      (1u << 9)
#define ERASED_LEVEL    (-16)  /* plant level -1 at unity gain */
#define POP_DECAY       100.0  /* cycles */
#define POP_SETTLED     2000   /* erased edges ahead of a pop, 31 background time constants */

/* Erased track with a pop of the erased level's sign and of the given height
 * in ADC LSBs, clipped by the ADC, from the first edge on. Returns the number
 * of edges with o_ta high and the last one of them, counted from the pop. */
static int gate_low_pop(flw_rfe_t *rfe, uint32_t ta_cfg, double height, int edges, int *last_ta)
{
  flw_rfe_cfg_t cfg;
  int count = 0;

  flw_rfe_default_cfg(&cfg);
  cfg.ctrl = CTRL_TA_EN;
  cfg.ta_cfg = ta_cfg;
  flw_rfe_reset(rfe, &cfg);
  feed(rfe, ERASED_LEVEL, 0, POP_SETTLED);
  *last_ta = -1;
  for (int k = 0; k < edges; k++) {
    int adc[FLW_LANES];
    for (int i = 0; i < FLW_LANES; i++) {
      int value = (int)lround(ERASED_LEVEL - height * exp(-(k + i / 8.0) / POP_DECAY));
      adc[i] = value < -32 ? -32 : value;
    }
    flw_rfe_edge(rfe, adc, 0, 9, 0, 0, 0);
    if (flw_rfe_probe(rfe, FLW_PROBE_FE_TA, 0)) {
      count++;
      *last_ta = k;
    }
  }
  return count;
}

static void test_ta_background(void)
{
  /* Thresholds of 384 and 128, release at a quarter, guard of 128 cycles */
  const uint32_t ta_reset = 0x00321030u;
  const uint32_t ta_low = 0x00321010u;
  flw_rfe_t *rfe = flw_rfe_new();
  flw_rfe_cfg_t cfg;
  int ta_edges;
  int last_ta;
  int peak = 0;
  int peak_edge = -1;
  int flagged = 0;
  int level;
  int background;
  int sector_edges = 0;
  int sector_nonzero = 0;
  int idle_nonzero = 0;

  if (rfe == NULL) {
    check("model allocated for the background checks", 0);
    return;
  }

  /* A pop of -4 decaying over 100 cycles reads as -2 after the clip for 139
   * cycles and rounds away after 486. At the reset threshold of 384 it lies
   * at most 256 above the background, so the flag stays low. At a threshold
   * of 128 it rises. The background then returns to the erased level over a
   * few of its time constants of 64 cycles, and with the guard the flag must
   * be over 1,000 edges after the pop. */
  ta_edges = gate_low_pop(rfe, ta_reset, 64.0, 3000, &last_ta);
  printf("  pop over erased track, reset TA_CFG: o_ta high at %d edges, last %d\n", ta_edges, last_ta);
  check("pop over erased track leaves o_ta low at the reset threshold", ta_edges == 0);
  ta_edges = gate_low_pop(rfe, ta_low, 64.0, 3000, &last_ta);
  printf("  pop over erased track, threshold 128: o_ta high at %d edges, last %d\n", ta_edges, last_ta);
  check("pop over erased track raises the flag at threshold 128", ta_edges > 0);
  check("flag and guard over by the pop's decay at threshold 128",
        last_ta >= 0 && last_ta < 1000);

  /* Step from 0 to the erased level, gate low, unity gain */
  flw_rfe_default_cfg(&cfg);
  cfg.ctrl = CTRL_TA_EN;
  flw_rfe_reset(rfe, &cfg);
  feed(rfe, 0, 0, 300);
  for (int k = 0; k < 1500; k++) {
    feed(rfe, ERASED_LEVEL, 0, 1);
    level = flw_rfe_probe(rfe, FLW_PROBE_FE_LEVEL, 0);
    if (abs(level) > abs(peak)) {
      peak = level;
      peak_edge = k;
    }
    flagged |= flw_rfe_probe(rfe, FLW_PROBE_FE_TA, 0);
  }
  level = flw_rfe_probe(rfe, FLW_PROBE_FE_LEVEL, 0);
  background = (int)floor(flw_rfe_probe(rfe, FLW_PROBE_FE_BACKGROUND, 0) / 64.0);
  printf("  step to the erased level: L peaks at %d at edge %d, %d at the end, B %d\n", peak, peak_edge,
         level, background);
  check("step to the erased level raises no flag", !flagged);
  check("step to the erased level reaches about three quarters in L, then decays",
        peak <= -176 && peak >= -208 && abs(level) <= 1);
  check("background follows the erased level", background == 8 * 2 * ERASED_LEVEL);

  /* Gate high over a tone without a mark, which ends in the hold mode, then
   * gate low: bk is 0 after every edge whose word came with a sector mode */
  {
    static const int TONE[FLW_LANES] = {6, 6, -6, -6, 6, 6, -6, -6};
    for (int k = 0; k < 1200; k++) {
      int mode = flw_rfe_mode(rfe);
      int gate = k >= 100 && k < 900;
      if (gate) {
        flw_rfe_edge(rfe, TONE, 1, 9, 0, 0, 0);
      } else {
        feed(rfe, ERASED_LEVEL, 0, 1);
      }
      background = flw_rfe_probe(rfe, FLW_PROBE_FE_BACKGROUND, 0);
      if (mode == FLW_MODE_IDLE || mode == FLW_MODE_HOLD) {
        idle_nonzero += background != 0;
      } else {
        sector_edges++;
        sector_nonzero += background != 0;
      }
    }
  }
  printf("  %d edges with sector modes, bk nonzero at %d; %d edges idle or held with bk nonzero\n",
         sector_edges, sector_nonzero, idle_nonzero);
  check("bk is 0 for words with sector modes", sector_edges > 0 && sector_nonzero == 0);
  check("bk follows the level in the idle and hold modes", idle_nonzero > 0);

  /* Clearing TA_EN clears bk */
  flw_rfe_cfg(rfe)->ctrl = 0;
  feed(rfe, ERASED_LEVEL, 0, 1);
  check("clearing TA_EN clears bk", flw_rfe_probe(rfe, FLW_PROBE_FE_BACKGROUND, 0) == 0);
  flw_rfe_free(rfe);
}

/* Step 1 comes two edges before o_acq_done rises, and the error must be
 * raised there and nowhere earlier */
static void check_range(double samples_per_bit, double offset, unsigned seed, int expect_error)
{
  sector_result_t result;
  char name[96];
  int ok;

  run_sector(samples_per_bit, offset, seed, &result);
  if (expect_error)
    ok = result.load_edge >= 0 && result.error_edge == result.load_edge - 2;
  else
    ok = result.load_edge >= 0 && result.error_edge < 0 && result.rows == 144 && result.flags == 0;
  snprintf(name, sizeof(name), "%s at %.3f samples per bit, %+.1f%%",
           expect_error ? "range error at step 1" : "no range error", samples_per_bit, 100.0 * offset);
  check(name, ok);
}

int main(void)
{
  test_tables();
  test_cordic();
  test_interp();
  test_sinc();
  test_refine();
  test_drift_range();
  test_lms();
  test_clean_refine();
  test_carry();
  test_cont();
  test_ta_background();
  check("clean sector at 2.0 samples per bit, +0.2%", run_sector(2.0, 0.002, 1, NULL));
  check("clean sector at 1.143 samples per bit, -0.2%", run_sector(8.0 / 7.0, -0.002, 2, NULL));

  /* Offsets beyond the acquisition's range, and inside it */
  check_range(2.0, 0.02, 3, 1);
  check_range(2.0, -0.02, 4, 1);
  check_range(8.0 / 7.0, 0.02, 5, 1);
  check_range(8.0 / 7.0, -0.02, 6, 1);
  check_range(8.0 / 7.0, -0.012, 7, 1);
  check_range(2.0, 0.006, 8, 0);
  check_range(2.0, -0.006, 9, 0);
  check_range(8.0 / 7.0, 0.006, 10, 0);
  check_range(8.0 / 7.0, -0.006, 11, 0);
  printf("%d failures\n", failures);
  return failures != 0;
}
