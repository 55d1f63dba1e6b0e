/* =============================================================================
 * flw_rfe_scurve.c : timing detector S-curve of the front-end model
 * ========================================================================== */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

/* The model source is included to hold the loop open and read its state */
#include "flw_rfe.c"
#include "flw_rfe_track.h"

#define SECTOR_BITS 37072
#define START       2000
#define TRACK_BITS  (START + SECTOR_BITS + 2000)
#define BINS        32

typedef struct {
  double z_sum[BINS];  /* detector output per output */
  double z_square[BINS];
  long cycles[BINS];
  long wrong[BINS];
  long decisions[BINS];
} curve_t;

static long first_at[EDGE_RING];  /* placement index of the first output of each edge */

static int bin_of(double position)
{
  int bin = (int)floor((position - floor(position)) * BINS);
  return bin < 0 ? 0 : (bin >= BINS ? BINS - 1 : bin);
}

/* One sector read with the loop opened after acquisition. The frequency is
 * held off the true one by drift, so the phase sweeps through the bit cell. */
static void run_sector(int zone, double snr_db, double drift, const flw_rfe_cfg_t *base,
                       uint64_t seed, curve_t *curve)
{
  static uint8_t bits[SECTOR_BITS];
  double samples_per_bit = 8.0 / (4.0 + 3.0 * zone / 7.0);
  flw_media_t *media = flw_media_new(TRACK_BITS, 1.0, snr_db, 0.02, 0.05, seed);
  flw_rfe_t *rfe = flw_rfe_new();
  flw_rfe_cfg_t cfg = *base;
  int64_t open_w;
  long placed = 0;
  int count;
  int gate = 0;

  if (media == NULL || rfe == NULL) {
    fprintf(stderr, "out of memory\n");
    exit(2);
  }
  count = push_sector(media, bits);
  flw_media_write(media, START, bits, count, 0x0220);

  cfg.zone_freq = (uint32_t)floor(samples_per_bit * 4194304.0 + 0.5);
  flw_rfe_reset(rfe, &cfg);
  open_w = llround(cfg.zone_freq * (1.0 + drift));
  flw_media_start_read(media, START - 500.0, samples_per_bit, 0.0);

  while (flw_media_position(media) < START + SECTOR_BITS) {
    int adc[FLW_LANES];
    int64_t t = rfe->edge;
    int data = rfe->sync.mode == FLW_MODE_DATA;

    if (!gate && flw_media_position(media) >= START - 2) gate = 1;
    first_at[t & (EDGE_RING - 1)] = placed;
    place_outputs(rfe, media, &placed);
    flw_media_adc(media, flw_rfe_vga(rfe), flw_rfe_ctle(rfe), adc);

    flw_rfe_edge(rfe, adc, gate, 1, 0, 0, 0);

    /* Open loop: the tracking writes are undone */
    if (rfe->itr.acq_done && rfe->itr.settle >= TRACK_SETTLE) {
      rfe->itr.w = open_w;
      rfe->itr.delta = 0;
      for (int k = 0; k <= FLW_LANES; k++) rfe->itr.table[k] = (int64_t)k * open_w;
    }
    if (!data || t < 8) continue;

    /* Slicer decisions of the positions at t - 5, lane k centred on output k - 1 */
    for (int k = 0; k < rfe->itr.f_count; k++) {
      long index = first_at[(t - 5) & (EDGE_RING - 1)] + k - 1;
      double x = output_at[(index + EQ_LAG) & (OUTPUT_RING - 1)];
      long bit = (long)floor(x) - START;
      int bin = bin_of(x);
      if (bit < 0 || bit >= count) continue;
      curve->wrong[bin] += (rfe->itr.f[k] >= 0) != bits[bit];
      curve->decisions[bin]++;
    }

    /* Detector output of the positions at t - 7, by the phase of their first output */
    if (rfe->itr.z_count > 0) {
      long index = first_at[(t - 7) & (EDGE_RING - 1)];
      double x = output_at[(index + EQ_LAG) & (OUTPUT_RING - 1)];
      double z = (double)rfe->itr.z / rfe->itr.z_count;
      int bin = bin_of(x);
      curve->z_sum[bin] += z;
      curve->z_square[bin] += z * z;
      curve->cycles[bin]++;
    }
  }
  flw_rfe_free(rfe);
  flw_media_free(media);
}

static double mean_of(const curve_t *curve, int bin)
{
  bin = ((bin % BINS) + BINS) % BINS;
  return curve->cycles[bin] ? curve->z_sum[bin] / curve->cycles[bin] : 0.0;
}

int main(int argc, char **argv)
{
  int zone = argc > 1 ? atoi(argv[1]) : 7;
  double snr_db = argc > 2 ? atof(argv[2]) : 5.9;
  int sectors = argc > 3 ? atoi(argv[3]) : 8;
  double drift = 2e-4;
  flw_rfe_cfg_t cfg;
  static curve_t curve;
  int kp_shift;
  int lock_bin = -1;
  double lock = 0.0;
  double early_peak = 0.0;
  double late_peak = 0.0;
  double early_at = 0.0;
  double late_at = 0.0;

  flw_rfe_default_cfg(&cfg);
  if (argc > 4) cfg.itr_cfg = (uint32_t)strtoul(argv[4], NULL, 0);
  if (argc > 5) cfg.itr_taps = (uint32_t)strtoul(argv[5], NULL, 0);
  if (argc > 6 || sectors < 1) {
    fprintf(stderr, "usage: %s [zone snr_db sectors itr_cfg itr_taps]\n", argv[0]);
    return 2;
  }
  kp_shift = field(cfg.itr_cfg, 0, 5);
  for (int i = 0; i < sectors; i++) {
    /* Both signs of drift, so that slow bins are not all from one sector */
    run_sector(zone, snr_db, i % 2 ? -drift : drift, &cfg, 1000u + (uint64_t)i, &curve);
  }

  printf("zone %d, %.2f dB, ITR_CFG 0x%08X, ITR_TAPS 0x%08X, %d sectors: phase in the bit cell,"
         " mean and SD of the detector output per output, slicer error rate, cycles\n",
         zone, snr_db, cfg.itr_cfg, cfg.itr_taps, sectors);
  for (int b = 0; b < BINS; b++) {
    long n = curve.cycles[b];
    double mean = mean_of(&curve, b);
    double sd = n ? sqrt(curve.z_square[b] / n - mean * mean) : 0.0;
    if (n == 0) {
      printf("%.3f no output\n", (b + 0.5) / BINS);
      continue;
    }
    printf("%.3f %8.2f %7.2f %7.4f %6ld\n", (b + 0.5) / BINS, mean, sd,
           curve.decisions[b] ? (double)curve.wrong[b] / curve.decisions[b] : 0.0, n);
  }

  /* Lock point: the crossing from early (positive) to late with the largest
   * peaks within half a bit either side */
  for (int b = 0; b < BINS; b++) {
    double here = mean_of(&curve, b);
    double after = mean_of(&curve, b + 1);
    if (curve.cycles[b] == 0 || curve.cycles[(b + 1) % BINS] == 0) continue;
    if (here > 0.0 && after <= 0.0) {
      double top = 0.0;
      double bottom = 0.0;
      for (int d = 0; d < BINS / 2; d++) {
        top = fmax(top, mean_of(&curve, b - d));
        bottom = fmin(bottom, mean_of(&curve, b + 1 + d));
      }
      if (lock_bin < 0 || top - bottom > early_peak - late_peak) {
        lock_bin = b;
        lock = (b + 0.5 + here / (here - after)) / BINS;
        early_peak = top;
        late_peak = bottom;
      }
    }
  }
  if (lock_bin < 0) {
    printf("no lock point\n");
    return 1;
  }
  for (int d = 0; d < BINS / 2; d++) {
    if (mean_of(&curve, lock_bin - d) == early_peak) early_at = lock - (lock_bin - d + 0.5) / BINS;
    if (mean_of(&curve, lock_bin + 1 + d) == late_peak) late_at = (lock_bin + 1 + d + 0.5) / BINS - lock;
  }
  lock -= floor(lock);

  /* The proportional path holds a frequency error e while the detector gives
   * 2^9 (2^KP_SHIFT + 11) e per output, whatever the zone. The 11 is the steps
   * in flight, which a standing frequency error keeps at the same value. */
  printf("zone %d, %.2f dB: lock point %.3f bit after the cell start, early peak %+.2f at %.3f bit"
         " before it, late peak %+.2f at %.3f bit after it, proportional hold range of the"
         " first gear %.3f%% early and %.3f%% late\n",
         zone, snr_db, lock, early_peak, early_at, late_peak, late_at,
         100.0 * early_peak / (512.0 * ((1 << kp_shift) + PREDICT_LAG + 1)),
         -100.0 * late_peak / (512.0 * ((1 << kp_shift) + PREDICT_LAG + 1)));
  return 0;
}
