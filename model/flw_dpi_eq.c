/* =============================================================================
 * flw_dpi_eq.c : DPI-C calls of the equalizer adaptation model
 * ========================================================================== */

#include "flw_eq_lms.h"

/* The simulator builds these files as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static flw_eq_lms_t lms_state;

void flw_dpi_eq_lms_reset(const int *taps, int g1, int g2)
{
  flw_eq_lms_reset(&lms_state, taps, g1, g2);
}

void flw_dpi_eq_lms_word(const int *x, int control, const int *load, int *acc, int *y, int *ideal)
{
  flw_eq_out_t out;
  flw_eq_lms_word(&lms_state, x, control, load, &out);
  for (int i = 0; i < FLW_LMS_COEFFS; i++) acc[i] = lms_state.acc[i];
  for (int i = 0; i < FLW_LANES; i++) {
    y[i] = out.y[i];
    ideal[i] = out.ideal[i];
  }
}

#ifdef __cplusplus
}
#endif
