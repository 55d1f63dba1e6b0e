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
  double z_sum[BINS];
  double z_square[BINS];
  long words[BINS];
  long wrong[BINS];
} curve_t;

/* One sector read with the loop opened after acquisition. The frequency is
 * held off the true one by drift, so the phase sweeps through the bit cell. */
static void run_sector(int zone, double snr_db, double drift, uint32_t itr_cfg, uint64_t seed,
                       curve_t *curve)
{
  static uint8_t bits[SECTOR_BITS];
  double samples_per_bit = 8.0 / (4.0 + 3.0 * zone / 7.0);
  flw_media_t *media = flw_media_new(TRACK_BITS, 1.0, snr_db, 0.02, 0.05, seed);
  flw_rfe_t *rfe = flw_rfe_new();
  flw_rfe_cfg_t cfg;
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

  flw_rfe_default_cfg(&cfg);
  cfg.zone_freq = (uint32_t)floor(samples_per_bit * 4194304.0 + 0.5);
  cfg.itr_cfg = itr_cfg;
  flw_rfe_reset(rfe, &cfg);
  open_w = llround(cfg.zone_freq * (1.0 + drift));
  flw_media_start_read(media, START - 500.0, samples_per_bit, 0.0);

  while (flw_media_position(media) < START + SECTOR_BITS) {
    int adc[FLW_LANES];
    int64_t base = rfe->sync.stream_bits;
    int word_in = rfe->eq.word_valid;

    if (!gate && flw_media_position(media) >= START - 2) gate = 1;
    place_outputs(rfe, media, &placed);
    flw_media_adc(media, flw_rfe_vga(rfe), flw_rfe_ctle(rfe), adc);

    flw_rfe_edge(rfe, adc, gate, 1, 0, 0, 0);

    /* Open loop: the tracking writes are undone */
    if (rfe->itr.acq_done && rfe->itr.settle >= TRACK_SETTLE) {
      rfe->itr.w = open_w;
      rfe->itr.delta = 0;
      for (int k = 0; k <= FLW_LANES; k++) rfe->itr.table[k] = (int64_t)k * open_w;
    }

    /* Detector output of the data word taken at this edge, by the word's phase */
    if (word_in && rfe->itr.acq_done && rfe->sync.mode == FLW_MODE_DATA) {
      double first = output_at[base & (OUTPUT_RING - 1)];
      double phase = first - floor(first);
      long wrong = 0;
      int bin;
      for (int i = 0; i < FLW_LANES; i++) {
        double x = output_at[(base + i) & (OUTPUT_RING - 1)];
        long bit = (long)floor(x) - START;
        if (bit >= 0 && bit < count) wrong += rfe->bits[(base + i) & (STREAM - 1)] != bits[bit];
      }
      bin = (int)floor(phase * BINS);
      bin = bin < 0 ? 0 : (bin >= BINS ? BINS - 1 : bin);
      curve->z_sum[bin] += (double)rfe->itr.prod_sum;
      curve->z_square[bin] += (double)rfe->itr.prod_sum * (double)rfe->itr.prod_sum;
      curve->words[bin]++;
      curve->wrong[bin] += wrong;
    }
  }
  flw_rfe_free(rfe);
  flw_media_free(media);
}

int main(int argc, char **argv)
{
  int zone = argc > 1 ? atoi(argv[1]) : 7;
  double snr_db = argc > 2 ? atof(argv[2]) : 5.9;
  int offset = argc > 3 ? atoi(argv[3]) : 48;
  int sectors = argc > 4 ? atoi(argv[4]) : 8;
  double drift = 2e-4;
  flw_rfe_cfg_t cfg;
  static curve_t curve;

  if (argc > 5 || sectors < 1 || offset < -128 || offset > 127) {
    fprintf(stderr, "usage: %s [zone snr_db detector_offset sectors]\n", argv[0]);
    return 2;
  }
  flw_rfe_default_cfg(&cfg);
  cfg.itr_cfg = (cfg.itr_cfg & ~(0xFFu << 18)) | ((uint32_t)(offset & 0xFF) << 18);
  for (int i = 0; i < sectors; i++) {
    /* Both signs of drift, so that slow bins are not all from one sector */
    run_sector(zone, snr_db, i % 2 ? -drift : drift, cfg.itr_cfg, 1000u + (uint64_t)i, &curve);
  }
  printf("zone %d, %.2f dB, detector offset %d, %d sectors: phase in the bit cell, mean and SD of"
         " the detector output, slicer error rate, words\n", zone, snr_db, offset, sectors);
  for (int b = 0; b < BINS; b++) {
    long n = curve.words[b];
    double mean = n ? curve.z_sum[b] / n : 0.0;
    double sd = n ? sqrt(curve.z_square[b] / n - mean * mean) : 0.0;
    if (n == 0) {
      printf("%.3f no word\n", (b + 0.5) / BINS);
      continue;
    }
    printf("%.3f %8.1f %7.1f %7.4f %6ld\n", (b + 0.5) / BINS, mean, sd,
           (double)curve.wrong[b] / (FLW_LANES * (double)n), n);
  }
  return 0;
}
