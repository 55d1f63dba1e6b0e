/* =============================================================================
 * flw_eq.c : equalizer model, FIR, quantizer and slicer
 * ========================================================================== */

#include <string.h>

#include "flw_model.h"

static int floor_div(int value, int divisor)
{
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

static int clamp(int value, int bits)
{
  int high = (1 << (bits - 1)) - 1;
  int low = -(1 << (bits - 1));
  return value > high ? high : (value < low ? low : value);
}

void flw_eq_reset(flw_eq_t *eq)
{
  memset(eq->history, 0, sizeof(eq->history));
  eq->a1 = -1;
  eq->a2 = -1;
  eq->mse = 0;
}

void flw_eq_word(flw_eq_t *eq, const int x[FLW_LANES], flw_eq_out_t *out)
{
  int base = 0;
  int gain = 0;

  out->square = 0;
  for (int lane = 0; lane < FLW_LANES; lane++) {
    int sum = 32;
    int y, a, ideal, error;

    /* Newest sample first in the history */
    memmove(eq->history + 1, eq->history, (FLW_EQ_TAPS - 1) * sizeof(eq->history[0]));
    eq->history[0] = x[lane];
    for (int i = 0; i < FLW_EQ_TAPS; i++) {
      sum += eq->taps[i] * eq->history[i];
    }
    y = clamp(floor_div(sum, 64), 10);
    a = y >= eq->g1 * eq->a1 + eq->g2 * eq->a2 ? 1 : -1;
    ideal = 32 * a + eq->g1 * eq->a1 + eq->g2 * eq->a2;
    error = y - ideal;

    out->y[lane] = y;
    out->q[lane] = clamp(floor_div(y + 2, 4), 6);
    out->decision[lane] = a > 0;
    out->ideal[lane] = ideal;
    base += error;
    gain += ideal > 0 ? error : (ideal < 0 ? -error : 0);
    error = error < 0 ? -error : error;
    error = error > 127 ? 127 : error;
    out->square += (uint32_t)(error * error);

    eq->a2 = eq->a1;
    eq->a1 = a;
  }
  out->base = clamp(base, 14);
  out->gain = clamp(gain, 14);
}

void flw_eq_mse_add(flw_eq_t *eq, uint32_t square)
{
  uint64_t sum = (uint64_t)eq->mse + square;
  eq->mse = sum > 0xFFFFFFFFULL ? 0xFFFFFFFFu : (uint32_t)sum;
}
