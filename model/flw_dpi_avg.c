/* =============================================================================
 * flw_dpi_avg.c : DPI-C calls of the averaging merge model
 * ========================================================================== */

#include "flw_model.h"

/* The simulator builds these files as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static flw_avg_t session;
static int pass_rejected;

void flw_dpi_avg_reset(void)
{
  flw_avg_reset(&session);
  pass_rejected = 0;
}

void flw_dpi_avg_merge_row(int row, const int *new_row, int span_lo, int span_hi, int sign_limit,
                           int *out_avg, int *out_sum, int *out_count, int *out_rejected)
{
  int8_t samples[FLW_AVG_ROW_BITS];

  if (row == 0) pass_rejected = 0;
  for (int j = 0; j < FLW_AVG_ROW_BITS; j++) samples[j] = (int8_t)new_row[j];
  pass_rejected += flw_avg_merge_row(&session, row, samples, span_lo, span_hi, sign_limit);
  for (int j = 0; j < FLW_AVG_ROW_BITS; j++) {
    out_avg[j] = samples[j];
    out_sum[j] = session.sum[row][j];
  }
  *out_count = session.count[row];
  *out_rejected = pass_rejected;
  if (row == FLW_AVG_ROWS - 1) session.reads++;
}

void flw_dpi_avg_new_span(int span_lo, int span_hi, int *out_lo, int *out_hi)
{
  flw_avg_new_span(&session, span_lo, span_hi, out_lo, out_hi);
}

#ifdef __cplusplus
}
#endif
