/* =============================================================================
 * flw_errate_lms.h : front-end model with equalizer adaptation
 * ========================================================================== */

#ifndef FLW_ERRATE_LMS_H
#define FLW_ERRATE_LMS_H

#include "flw_eq_lms.h"
#include "flw_rfe.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Loads the accumulators, as a write of the shadow set and a bank switch */
void flw_adapt_load(const int taps[FLW_EQ_TAPS], int g1, int g2);

/* Starts a read. The accumulators carry over from the previous read. */
void flw_adapt_start(int enable, int tap_step, int target_step);

/* One edge of flw_rfe_edge, with the update of every data-field word
 * enabled while adaptation is on */
void flw_adapt_edge(flw_rfe_t *rfe, const int adc[FLW_LANES], int read_gate);

/* Register values of the accumulators */
void flw_adapt_coefficients(int taps[FLW_EQ_TAPS], int *g1, int *g2);

#ifdef __cplusplus
}
#endif

#endif
