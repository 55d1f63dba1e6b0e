/* =============================================================================
 * flw_eq_loops.c : equalizer adaptation against the front-end loops
 * ========================================================================== */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* The front-end model filters through the adaptation model instead of its
 * fixed equalizer, and its source is included to read the capture state */
#define flw_eq_word loops_eq_word
#include "flw_rfe.c"
#include "flw_rfe_track.h"
#undef flw_eq_word

#include "flw_eq_lms.h"

#define SECTOR_BITS  37072
#define HEADER_BITS  192
#define PITCH        38000
#define MAX_SECTORS  40
#define TRACK_BITS   (2000 + MAX_SECTORS * PITCH + 2000)
#define LOCK_POINT   0.39  /* lock point after the cell start with the reset offset, in bits */
#define CTRL_LMS_EN  (1u << 8)
#define EQ_CFG_RESET 0x42
#define SETTLED      3     /* sectors before the check, as top_case_lms */

typedef struct {
  flw_eq_lms_t lms;
  int adapt;
  int eq_cfg;
  int64_t marked;  /* output words seen by the capture side */
  double square;
  double phase;
  long samples;
} loops_t;

static loops_t loops;

static int coefficient(int index)
{
  int value = loops.lms.acc[index];
  return value >= 0 ? value / 256 : -((-value + 255) / 256);
}

/* Called by the front-end model for every valid word; the update enables are
 * given later by the capture side, before the update falls due */
void loops_eq_word(flw_eq_t *eq, const int x[FLW_LANES], flw_eq_out_t *out)
{
  static const int none[FLW_LMS_COEFFS];
  (void)eq;
  flw_eq_lms_word(&loops.lms, x, loops.eq_cfg << 8, none, out);
}

/* The word that entered the decision stream at the last edge: lane 7 of a
 * data-field word enables its update, as the mark of the next word does */
static void capture_word(const flw_rfe_t *rfe, const flw_eq_out_t *word)
{
  const sync_t *sync = &rfe->sync;
  int64_t base = sync->stream_bits - FLW_LANES;
  int64_t first = sync->first_bit;
  int64_t end = first + 8LL * DATA_WORDS;
  int capturing = sync->state == CAP_DATA || sync->state == CAP_POST;
  int64_t word_index = loops.marked++;

  if (!capturing) return;
  if (loops.adapt && base + 7 >= first && base + 7 < end)
    loops.lms.pending[word_index % FLW_LMS_DELAY].enabled = 1;
  for (int i = 0; i < FLW_LANES; i++) {
    int64_t s = base + i;
    int error = abs(word->y[i] - word->ideal[i]);
    double position;
    if (s < first || s >= end) continue;
    error = error > 127 ? 127 : error;
    loops.square += error * error;
    position = output_at[s & (OUTPUT_RING - 1)] - LOCK_POINT;
    loops.phase += position - (double)lround(position);
    loops.samples++;
  }
}

/* ============================================================================
 * One pass over the track
 * ========================================================================== */

typedef struct {
  double mse[MAX_SECTORS];
  double phase[MAX_SECTORS];
  int main_tap[MAX_SECTORS];
  int vga[MAX_SECTORS];
  int lost[MAX_SECTORS];
  int flags[MAX_SECTORS];
} pass_t;

static void read_pass(flw_media_t *media, const flw_rfe_cfg_t *cfg, const long *start, int sectors,
                      double samples_per_bit, double offset, pass_t *pass)
{
  flw_rfe_t *rfe = flw_rfe_new();
  long placed = 0;
  int sector = 0;
  int gate = 0;
  int drain = 0;
  double gate_on;
  double gate_off = 0.0;

  if (rfe == NULL) {
    fprintf(stderr, "out of memory\n");
    exit(2);
  }
  flw_rfe_reset(rfe, cfg);
  flw_eq_lms_reset(&loops.lms, cfg->taps, cfg->g1, cfg->g2);
  loops.marked = 0;
  loops.square = 0.0;
  loops.phase = 0.0;
  loops.samples = 0;
  for (int s = 0; s < sectors; s++) pass->lost[s] = 1;

  flw_media_start_read(media, start[0] - 500.0, samples_per_bit, offset);
  gate_on = gate_point(media, start[0], flw_media_uniform(media));

  while (drain < 3000) {
    int adc[FLW_LANES];
    flw_rfe_event_t event;
    flw_eq_out_t word = rfe->eq.word;
    int word_in = rfe->eq.word_valid;

    /* Gate ahead of each preamble, down 24 bits after the sector */
    if (!gate && sector < sectors && gate_due(media, gate_on)) {
      gate = 1;
      gate_off = start[sector] + SECTOR_BITS + 24.0;
    } else if (gate && flw_media_position(media) >= gate_off) {
      gate = 0;
      sector++;
      if (sector < sectors) gate_on = gate_point(media, start[sector], flw_media_uniform(media));
    }
    if (sector >= sectors && !gate) drain++;

    place_outputs(rfe, media, &placed);
    flw_media_adc(media, flw_rfe_vga(rfe), flw_rfe_ctle(rfe), adc);
    flw_rfe_edge(rfe, adc, gate, 1 + sector, 0, 0, 0);
    if (word_in) capture_word(rfe, &word);

    while (flw_rfe_pop_event(rfe, &event)) {
      int s = event.tag - 1;
      if (event.kind == FLW_EVT_DATA_END && loops.samples == 8L * DATA_WORDS) {
        pass->lost[s] = 0;
        pass->flags[s] = event.flags;
        pass->mse[s] = loops.square;
        pass->phase[s] = loops.phase / (double)loops.samples;
        pass->main_tap[s] = coefficient(8);
        pass->vga[s] = flw_rfe_vga(rfe);
      }
      if (event.kind == FLW_EVT_DATA_END || event.kind == FLW_EVT_NO_DATA) {
        loops.square = 0.0;
        loops.phase = 0.0;
        loops.samples = 0;
      }
    }
  }
  flw_rfe_free(rfe);
}

/* ============================================================================
 * Fixed taps, then adaptation from the same taps
 * ========================================================================== */

int main(int argc, char **argv)
{
  int zone = argc > 1 ? atoi(argv[1]) : 7;
  double offset = argc > 2 ? atof(argv[2]) : 0.001;
  double pw50 = argc > 3 ? atof(argv[3]) : 1.15;
  int sectors = argc > 4 ? atoi(argv[4]) : 6;
  uint64_t seed = argc > 5 ? (uint64_t)atoll(argv[5]) : 1;
  int keep_offset = argc > 6 ? atoi(argv[6]) : 0;
  double snr_db = 24.0;
  double samples_per_bit = 8.0 / (4.0 + 3.0 * zone / 7.0);
  static uint8_t bits[SECTOR_BITS];
  static pass_t fixed;
  static pass_t adapted;
  long start[MAX_SECTORS];
  flw_media_t *media;
  flw_rfe_cfg_t cfg;
  double fixed_mean = 0.0;
  double late_sum = 0.0;
  double late_worst = 0.0;
  int late_count = 0;
  int lost = 0;
  int slipped = 0;
  int last = -1;

  if (argc > 7 || sectors < SETTLED + 1 || sectors > MAX_SECTORS) {
    fprintf(stderr, "usage: %s [zone offset pw50 sectors(4..%d) seed keep_offset]\n", argv[0],
            MAX_SECTORS);
    return 2;
  }
  media = flw_media_new(TRACK_BITS, pw50, snr_db, 0.02, 0.05, seed * 7919u + (uint64_t)zone);
  if (media == NULL) {
    fprintf(stderr, "out of memory\n");
    return 2;
  }
  for (int s = 0; s < sectors; s++) {
    int count;
    start[s] = 2000 + (long)s * PITCH;
    count = push_sector(media, bits);
    flw_media_write(media, start[s], bits, count, 0x0220);
  }
  flw_rfe_default_cfg(&cfg);
  cfg.zone_freq = (uint32_t)floor(samples_per_bit * 4194304.0 + 0.5);
  loops.eq_cfg = EQ_CFG_RESET;

  /* Fixed taps */
  loops.adapt = 0;
  read_pass(media, &cfg, start, sectors, samples_per_bit, offset, &fixed);
  for (int s = 0; s < sectors; s++) {
    if (fixed.lost[s]) {
      printf("zone %d, PW50/T %.2f: fixed-tap sector %d lost\n", zone, pw50, s);
      return 1;
    }
    fixed_mean += fixed.mse[s] / sectors;
  }

  /* Adaptation; the block drops the detector offset while LMS_EN is set */
  loops.adapt = 1;
  if (!keep_offset) cfg.ctrl |= CTRL_LMS_EN;
  read_pass(media, &cfg, start, sectors, samples_per_bit, offset, &adapted);
  for (int s = 0; s < sectors; s++) {
    if (adapted.lost[s]) {
      lost++;
      continue;
    }
    slipped += (adapted.flags[s] & FLW_EVF_CYCLE_SLIP) != 0;
    last = s;
    if (s >= SETTLED) {
      late_sum += adapted.mse[s];
      late_count++;
      if (adapted.mse[s] > late_worst) late_worst = adapted.mse[s];
    }
  }

  if (getenv("EQ_LOOPS_VERBOSE") != NULL) {
    for (int s = 0; s < sectors; s++) {
      if (adapted.lost[s]) {
        printf("  sector %d: fixed %.0f, adapted lost\n", s, fixed.mse[s]);
        continue;
      }
      printf("  sector %d: fixed %.0f, adapted %.0f, flags %02x, phase %+.3f bit, VGA %d\n", s,
             fixed.mse[s], adapted.mse[s], adapted.flags[s], adapted.phase[s], adapted.vga[s]);
    }
  }
  printf("zone %d, PW50/T %.2f, offset %+.2f%%, %d sectors, detector offset %s under LMS_EN:"
         " LAST_MSE fixed mean %.0f, adapted from sector %d mean %.0f worst %.0f;"
         " %d lost, %d slipped; phase %+.3f to %+.3f bit, main tap %d to %d, VGA %d to %d\n",
         zone, pw50, 100.0 * offset, sectors, keep_offset ? "kept" : "dropped", fixed_mean,
         SETTLED, late_count ? late_sum / late_count : 0.0, late_worst, lost, slipped,
         fixed.phase[0], last >= 0 ? adapted.phase[last] : 0.0, fixed.main_tap[0],
         last >= 0 ? adapted.main_tap[last] : 0, fixed.vga[0], last >= 0 ? adapted.vga[last] : 0);
  flw_media_free(media);
  return (lost == 0 && slipped == 0 && late_count > 0 && late_worst < fixed_mean) ? 0 : 1;
}
