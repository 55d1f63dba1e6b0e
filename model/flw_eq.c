/* =============================================================================
 * flw_eq.c : equalizer model, FIR, quantizer and slicer
 * ========================================================================== */

#include <string.h>

#include "flw_model.h"

/* Rounding and saturation, none in the floating-point build */
#ifdef FLW_RFE_FLOAT
static flw_value_t round_div(flw_value_t value, int divisor)
{
  return value / divisor;
}

static flw_value_t clamp(flw_value_t value, int bits)
{
  (void)bits;
  return value;
}
#else
static int floor_div(int value, int divisor)
{
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

static int round_div(int value, int divisor)
{
  return floor_div(value + divisor / 2, divisor);
}

static int clamp(int value, int bits)
{
  int high = (1 << (bits - 1)) - 1;
  int low = -(1 << (bits - 1));
  return value > high ? high : (value < low ? low : value);
}
#endif

void flw_eq_reset(flw_eq_t *eq)
{
  memset(eq->history, 0, sizeof(eq->history));
  eq->a1 = -1;
  eq->a2 = -1;
  eq->mse = 0;
}

void flw_eq_word(flw_eq_t *eq, const flw_value_t x[FLW_LANES], flw_eq_out_t *out)
{
  flw_value_t base = 0;
  flw_value_t gain = 0;

  out->square = 0;
  for (int lane = 0; lane < FLW_LANES; lane++) {
    flw_value_t sum = 0;
    flw_value_t y, ideal, error;
    int a;

    /* Newest sample first in the history */
    memmove(eq->history + 1, eq->history, (FLW_EQ_TAPS - 1) * sizeof(eq->history[0]));
    eq->history[0] = x[lane];
    for (int i = 0; i < FLW_EQ_TAPS; i++) {
      sum += eq->taps[i] * eq->history[i];
    }
    y = clamp(round_div(sum, 64), 10);
    a = y >= eq->g1 * eq->a1 + eq->g2 * eq->a2 ? 1 : -1;
    ideal = 32 * a + eq->g1 * eq->a1 + eq->g2 * eq->a2;
    error = y - ideal;

    out->y[lane] = y;
    out->q[lane] = clamp(round_div(y, 4), 6);
    out->decision[lane] = a > 0;
    out->ideal[lane] = ideal;
    base += error;
    gain += ideal > 0 ? error : (ideal < 0 ? -error : 0);
    error = clamp(error < 0 ? -error : error, 8);
    out->square += (flw_power_t)(error * error);

    eq->a2 = eq->a1;
    eq->a1 = a;
  }
  out->base = clamp(base, 14);
  out->gain = clamp(gain, 14);
}

void flw_eq_mse_add(flw_eq_t *eq, flw_power_t square)
{
#ifdef FLW_RFE_FLOAT
  eq->mse += square;
#else
  uint64_t sum = (uint64_t)eq->mse + square;
  eq->mse = sum > 0xFFFFFFFFULL ? 0xFFFFFFFFu : (uint32_t)sum;
#endif
}
