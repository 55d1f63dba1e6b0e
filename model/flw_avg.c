/* =============================================================================
 * flw_avg.c : multi-read averaging merge
 * ========================================================================== */

#include <string.h>

#include "flw_model.h"

#define SAMPLE_MIN (-32)
#define SAMPLE_MAX 31

/* Reciprocal of each count, M[c] = round(2^S[c] / c) with M in 128..255 */
const uint8_t flw_avg_mantissa[FLW_AVG_MAX_READS + 1] = {
    0,   128, 128, 171, 128, 205, 171, 146, 128, 228, 205, 186, 171, 158, 146, 137,
    128, 241, 228, 216, 205, 195, 186, 178, 171, 164, 158, 152, 146, 141, 137, 132};

const uint8_t flw_avg_shift[FLW_AVG_MAX_READS + 1] = {
    0,  7,  8,  9,  9,  10, 10, 10, 10, 11, 11, 11, 11, 11, 11, 11,
    11, 12, 12, 12, 12, 12, 12, 12, 12, 12, 12, 12, 12, 12, 12, 12};

void flw_avg_reset(flw_avg_t *a)
{
  memset(a->count, 0, sizeof(a->count));
  a->reads = 0;
}

int flw_avg_value(int sum, int count)
{
  int shift = flw_avg_shift[count];
  int value = (sum * flw_avg_mantissa[count] + (1 << (shift - 1))) >> shift;
  return value < SAMPLE_MIN ? SAMPLE_MIN : (value > SAMPLE_MAX ? SAMPLE_MAX : value);
}

static int span_touches(int row, int span_lo, int span_hi)
{
  return span_lo <= span_hi && span_lo <= FLW_AVG_ROW_BITS * row + FLW_AVG_ROW_BITS - 1
         && span_hi >= FLW_AVG_ROW_BITS * row;
}

int flw_avg_merge_row(flw_avg_t *a, int row, int8_t samples[FLW_AVG_ROW_BITS], int span_lo,
                      int span_hi, int sign_limit)
{
  int16_t *sum = a->sum[row];
  int rejected = 0;

  /* Add the row, unless erased or rejected */
  if (!span_touches(row, span_lo, span_hi) && a->count[row] == 0) {
    for (int j = 0; j < FLW_AVG_ROW_BITS; j++) sum[j] = samples[j];
    a->count[row] = 1;
  } else if (!span_touches(row, span_lo, span_hi)) {
    int disagreements = 0;
    for (int j = 0; j < FLW_AVG_ROW_BITS; j++) disagreements += (samples[j] < 0) != (sum[j] < 0);
    if (disagreements > sign_limit) {
      rejected = 1;
    } else {
      for (int j = 0; j < FLW_AVG_ROW_BITS; j++) sum[j] = (int16_t)(sum[j] + samples[j]);
      a->count[row]++;
    }
  }

  /* Average back into the read */
  if (a->count[row] > 0) {
    for (int j = 0; j < FLW_AVG_ROW_BITS; j++) {
      samples[j] = (int8_t)flw_avg_value(sum[j], a->count[row]);
    }
  }
  return rejected;
}

void flw_avg_new_span(const flw_avg_t *a, int span_lo, int span_hi, int *new_span_lo,
                      int *new_span_hi)
{
  int first = -1;
  int last = -1;

  for (int row = 0; row < FLW_AVG_ROWS; row++) {
    if (a->count[row] == 0) {
      if (first < 0) first = row;
      last = row;
    }
  }
  *new_span_lo = 1;
  *new_span_hi = 0;
  if (first >= 0 && span_lo <= span_hi) {
    int lo = FLW_AVG_ROW_BITS * first;
    int hi = FLW_AVG_ROW_BITS * last + FLW_AVG_ROW_BITS - 1;
    lo = span_lo > lo ? span_lo : lo;
    hi = span_hi < hi ? span_hi : hi;
    if (lo <= hi) {
      *new_span_lo = lo;
      *new_span_hi = hi;
    }
  }
}

int flw_avg_merge(flw_avg_t *a, int8_t samples[FLW_AVG_ROWS][FLW_AVG_ROW_BITS], int span_lo,
                  int span_hi, int sign_limit, int *new_span_lo, int *new_span_hi)
{
  int rejected = 0;

  if (a->reads >= FLW_AVG_MAX_READS) return -1;
  for (int row = 0; row < FLW_AVG_ROWS; row++) {
    rejected += flw_avg_merge_row(a, row, samples[row], span_lo, span_hi, sign_limit);
  }
  a->reads++;
  flw_avg_new_span(a, span_lo, span_hi, new_span_lo, new_span_hi);
  return rejected;
}
