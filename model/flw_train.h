/* =============================================================================
 * flw_train.h : predictor trainer of the detector model
 * ========================================================================== */

#ifndef FLW_TRAIN_H
#define FLW_TRAIN_H

#include <stdint.h>

#include "flw_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FLW_TRAIN_ROWS      144
#define FLW_TRAIN_ROW_BITS  256
#define FLW_TRAIN_VAR_MAX   129032

/* TRAIN_CTRL fields as written */
typedef struct {
  int tap_step;
  int var_step;
  int rows;       /* 0 acts as 1, above 144 as 144 */
} flw_train_cfg_t;

/* Working set of the 16 patterns */
typedef struct {
  int t1[FLW_PATTERNS];     /* taps, 2^-18 units */
  int t2[FLW_PATTERNS];
  int variance[FLW_PATTERNS];  /* 2^-19 NRZ^2 units */
  int scale[FLW_PATTERNS];
  int bias[FLW_PATTERNS];
  int fresh[FLW_PATTERNS];  /* variance not formed since the load */
  int pending;              /* updates that wait for a write-back */
  long updates;             /* updates of the last pass */
} flw_train_t;

/* Register reset values of TRAIN_CTRL's step sizes and rows */
void flw_train_default_cfg(flw_train_cfg_t *cfg);

/* Rows a pass reads, from the register value */
int flw_train_rows(int rows);

/* value / 2^shift to nearest, ties to even */
int flw_train_round(int value, int shift);

/* Variance of a scale after a load, R(S), 2^-11 NRZ^2 units */
int flw_train_variance_of(int scale);

/* Scale and bias of a table variance U, 2^-11 NRZ^2 units */
void flw_train_scale_bias(int variance, int *scale, int *bias);

/* Loads the working set from the predictors of an active set */
void flw_train_load(flw_train_t *train, const flw_det_cfg_t *active);

/* One training pass over the rows read. The snapshot gives the target and
 * the erasure span, and bits[] the decoded bits. rows_read below the
 * register's rows gives a pass stopped by pressure, -1 reads them all.
 * Returns the updates made. */
long flw_train_pass(flw_train_t *train, const flw_train_cfg_t *cfg, const flw_det_cfg_t *snapshot,
                    const int8_t samples[FLW_N_BITS], const uint8_t bits[FLW_N_BITS],
                    int rows_read);

/* Rounded taps, scale and bias into the predictor fields of a set */
void flw_train_result(const flw_train_t *train, flw_det_cfg_t *active);

/* PRED_ACTIVE word of one pattern: p1, p2, scale and bias from bit 0 up */
uint32_t flw_train_word(const flw_train_t *train, int pattern);

#ifdef __cplusplus
}
#endif

#endif
