/* =============================================================================
 * flw_eq_lms.c : equalizer adaptation model, word by word
 * ========================================================================== */

#include <string.h>

#include "flw_eq_lms.h"

/* Rounding and saturation, none in the floating-point build */
#ifdef FLW_RFE_FLOAT
static flw_value_t floor_shift(flw_value_t value, int shift)
{
  return value / (1 << shift);
}

static flw_value_t round_shift(flw_value_t value, int shift)
{
  return value / (1 << shift);
}

static flw_value_t clamp(flw_value_t value, int low, int high)
{
  (void)low;
  (void)high;
  return value;
}

static flw_value_t accumulator(int value)
{
  return 256.0 * value;
}
#else
static int floor_shift(int value, int shift)
{
  int divisor = 1 << shift;
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

static int round_shift(int value, int shift)
{
  return shift == 0 ? value : floor_shift(value + (1 << (shift - 1)), shift);
}

static int clamp(int value, int low, int high)
{
  return value < low ? low : (value > high ? high : value);
}

/* Half an LSB of the register value, so that the shift by 8 rounds */
static int accumulator(int value)
{
  return 256 * value + 128;
}
#endif

void flw_eq_lms_reset(flw_eq_lms_t *lms, const int taps[FLW_EQ_TAPS], int g1, int g2)
{
  memset(lms, 0, sizeof(*lms));
  for (int i = 0; i < FLW_EQ_TAPS; i++) lms->acc[i] = accumulator(taps[i]);
  lms->acc[FLW_LMS_G1] = accumulator(g1);
  lms->acc[FLW_LMS_G2] = accumulator(g2);
  flw_eq_reset(&lms->eq);
}

void flw_eq_lms_word(flw_eq_lms_t *lms, const flw_value_t x[FLW_LANES], int control,
                     const int load[FLW_LMS_COEFFS], flw_eq_out_t *out)
{
  int64_t w = lms->words;
  int slot = (int)(w % FLW_LMS_DELAY);
  flw_eq_lms_update_t *oldest = &lms->pending[slot];
  int r = (int)(w % FLW_LMS_COEFFS);
  int step;
  flw_value_t error, operand, product, delta;

  /* Enable of the previous word's update */
  if (w > 0) lms->pending[(w - 1) % FLW_LMS_DELAY].enabled = control & 1;

  /* Update of word w - 12, unless a load before this word discards it */
  if (control & 6) {
    memset(lms->pending, 0, sizeof(lms->pending));
    if (control & 2)
      for (int i = 0; i < FLW_EQ_TAPS; i++) lms->acc[i] = accumulator(load[i]);
    if (control & 4) {
      lms->acc[FLW_LMS_G1] = accumulator(load[FLW_LMS_G1]);
      lms->acc[FLW_LMS_G2] = accumulator(load[FLW_LMS_G2]);
    }
  } else if (oldest->valid && oldest->enabled) {
    int index = oldest->index;
    int mirror = 2 * FLW_LMS_CURSOR - index;

    /* The cursor holds, and its neighbours move together */
    if (index != FLW_LMS_CURSOR)
      lms->acc[index] = clamp(lms->acc[index] - oldest->delta, -32768, 32767);
    if (index == FLW_LMS_CURSOR - 1 || index == FLW_LMS_CURSOR + 1)
      lms->acc[mirror] = clamp(lms->acc[mirror] - oldest->delta, -32768, 32767);
  }

  /* Filter and slicer with the coefficients of this state */
  for (int i = 0; i < FLW_EQ_TAPS; i++) lms->eq.taps[i] = floor_shift(lms->acc[i], 8);
  lms->eq.g1 = floor_shift(lms->acc[FLW_LMS_G1], 8);
  lms->eq.g2 = floor_shift(lms->acc[FLW_LMS_G2], 8);
  flw_eq_word(&lms->eq, x, out);

  /* Gradient at lane 7 */
  error = clamp(out->y[7] - out->ideal[7], -127, 127);
  if (r < 8) {
    operand = x[7 - r];
  } else if (r < FLW_EQ_TAPS) {
    operand = lms->previous[15 - r];
  } else if (r == FLW_LMS_G1) {
    operand = out->decision[6] ? -64 : 64;
  } else {
    operand = out->decision[5] ? -64 : 64;
  }
  product = error * operand;
  step = r < FLW_EQ_TAPS ? (control >> 8) & 15 : (control >> 12) & 15;
  delta = round_shift(product, step);

  oldest->valid = 1;
  oldest->enabled = 0;
  oldest->index = r;
  oldest->delta = delta;

  memcpy(lms->previous, x, sizeof(lms->previous));
  lms->words = w + 1;
}
