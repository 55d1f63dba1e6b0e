/* =============================================================================
 * flw_eq_lms.h : equalizer adaptation model
 * ========================================================================== */

#ifndef FLW_EQ_LMS_H
#define FLW_EQ_LMS_H

#include <stdint.h>

#include "flw_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FLW_LMS_COEFFS 18  /* taps 0 to 15, g1, g2 */
#define FLW_LMS_G1     16
#define FLW_LMS_G2     17
#define FLW_LMS_DELAY  12  /* words from a gradient to its update */
#define FLW_LMS_CURSOR 8   /* tap held at its loaded value */

typedef struct {
  int valid;
  int enabled;
  int index;
  flw_value_t delta;
} flw_eq_lms_update_t;

typedef struct {
  flw_value_t acc[FLW_LMS_COEFFS];  /* H0 to H15 (Q1.14), G1 and G2 (Q2.13) */
  int64_t words;                    /* valid words since reset */
  flw_value_t previous[FLW_LANES];  /* input word w - 1 */
  flw_eq_lms_update_t pending[FLW_LMS_DELAY];
  flw_eq_t eq;
} flw_eq_lms_t;

/* Accumulators at 256 v + 128 of the register values, nothing in flight */
void flw_eq_lms_reset(flw_eq_lms_t *lms, const int taps[FLW_EQ_TAPS], int g1, int g2);

/* Word w: control bit 0 enables the update of word w - 1, bits 1 and 2 load
 * the taps and the target from load[] before the word, 11:8 and 15:12 are
 * TAP_STEP and TARGET_STEP. The accumulators are left in the state that
 * filtered the word. */
void flw_eq_lms_word(flw_eq_lms_t *lms, const flw_value_t x[FLW_LANES], int control,
                     const int load[FLW_LMS_COEFFS], flw_eq_out_t *out);

#ifdef __cplusplus
}
#endif

#endif
