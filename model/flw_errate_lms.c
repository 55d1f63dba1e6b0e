/* =============================================================================
 * flw_errate_lms.c : front-end model with equalizer adaptation
 * ========================================================================== */

/* The front-end model filters through the adaptation model while a read
 * adapts, and its source is included to read the capture state */
#define flw_eq_word adapt_eq_word
#include "flw_rfe.c"
#undef flw_eq_word

/* The header's declaration was renamed with the calls */
void flw_eq_word(flw_eq_t *eq, const int x[FLW_LANES], flw_eq_out_t *out);

#include "flw_errate_lms.h"

typedef struct {
  flw_eq_lms_t lms;
  int enable;
  int control;
  int64_t marked;  /* words seen by the capture side in this read */
} adapt_t;

static adapt_t adapt;

static int register_value(int accumulator)
{
  return accumulator >= 0 ? accumulator / 256 : -((-accumulator + 255) / 256);
}

void adapt_eq_word(flw_eq_t *eq, const int x[FLW_LANES], flw_eq_out_t *out)
{
  static const int none[FLW_LMS_COEFFS];
  if (!adapt.enable) {
    flw_eq_word(eq, x, out);
    return;
  }
  flw_eq_lms_word(&adapt.lms, x, adapt.control, none, out);
}

void flw_adapt_load(const int taps[FLW_EQ_TAPS], int g1, int g2)
{
  flw_eq_lms_reset(&adapt.lms, taps, g1, g2);
}

/* The accumulators stay, the pipeline and the slicer start afresh */
void flw_adapt_start(int enable, int tap_step, int target_step)
{
  adapt.enable = enable;
  adapt.control = (tap_step << 8) | (target_step << 12);
  adapt.marked = 0;
  adapt.lms.words = 0;
  memset(adapt.lms.pending, 0, sizeof(adapt.lms.pending));
  memset(adapt.lms.previous, 0, sizeof(adapt.lms.previous));
  flw_eq_reset(&adapt.lms.eq);
}

/* The word that entered the capture side at this edge enables its update
 * when its lane 7 lies in the data field */
void flw_adapt_edge(flw_rfe_t *rfe, const int adc[FLW_LANES], int read_gate)
{
  int word_in = rfe->eq.word_valid;
  const sync_t *sync = &rfe->sync;
  int64_t base, word_index;

  flw_rfe_edge(rfe, adc, read_gate, 0, 0, 0, 0);
  if (!adapt.enable || !word_in) return;
  word_index = adapt.marked++;
  base = sync->stream_bits - FLW_LANES;
  if ((sync->state == CAP_DATA || sync->state == CAP_POST) && base + 7 >= sync->first_bit
      && base + 7 < sync->first_bit + 8LL * DATA_WORDS) {
    adapt.lms.pending[word_index % FLW_LMS_DELAY].enabled = 1;
  }
}

void flw_adapt_coefficients(int taps[FLW_EQ_TAPS], int *g1, int *g2)
{
  for (int i = 0; i < FLW_EQ_TAPS; i++) taps[i] = register_value(adapt.lms.acc[i]);
  *g1 = register_value(adapt.lms.acc[FLW_LMS_G1]);
  *g2 = register_value(adapt.lms.acc[FLW_LMS_G2]);
}
