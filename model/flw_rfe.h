/* =============================================================================
 * flw_rfe.h : read front end model, fe, itr, eq and sync
 * ========================================================================== */

#ifndef FLW_RFE_H
#define FLW_RFE_H

#include <stdint.h>

#include "flw_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Settings
 * ========================================================================== */

enum {
  FLW_MODE_IDLE,
  FLW_MODE_GAIN_ACQ,
  FLW_MODE_TIMING_ACQ,
  FLW_MODE_SYNC_SEARCH,
  FLW_MODE_DATA,
  FLW_MODE_HOLD
};

enum { FLW_EVT_NONE, FLW_EVT_ANNOUNCE, FLW_EVT_DATA_START, FLW_EVT_DATA_END, FLW_EVT_NO_DATA };

/* Event flag bits, in the order of sync_event_t */
#define FLW_EVF_SM1_MISSED (1 << 7)
#define FLW_EVF_NO_SYNC    (1 << 6)
#define FLW_EVF_TRUNCATED  (1 << 5)
#define FLW_EVF_OVERRUN    (1 << 4)
#define FLW_EVF_CYCLE_SLIP (1 << 3)
#define FLW_EVF_ITR_ERROR  (1 << 2)
#define FLW_EVF_SPLIT      (1 << 1)
#define FLW_EVF_TA         (1 << 0)

typedef struct {
  uint32_t fe_cfg;        /* FE_CFG */
  uint32_t ta_cfg;        /* TA_CFG */
  uint32_t itr_cfg;       /* ITR_CFG */
  uint32_t itr_taps;      /* ITR_TAPS of the active zone */
  uint32_t sync_cfg;      /* SYNC_CFG */
  uint32_t ctrl;          /* CTRL, TA_EN in bit 9 */
  uint32_t zone_freq;     /* ZONE_FREQ of the active zone, Q2.22 */
  int ctle;               /* CTLE code of the active zone */
  int taps[FLW_EQ_TAPS];  /* active equalizer, signed Q1.6 */
  int g1;                 /* active target, signed Q2.5 */
  int g2;
  int track_delay;        /* TRACK_DELAY of flw_sync in flw_top */
  int data_lag;           /* edges from the mark word to MODE_DATA in fe */
} flw_rfe_cfg_t;

/* ============================================================================
 * Observations
 * ========================================================================== */

#define FLW_ROW_SAMPLES 256
#define FLW_FARROW_TAPS 14
#define FLW_SINC_AHEAD  128
#define FLW_SINC_BEHIND 320
#define FLW_SINC_TAPS   (FLW_SINC_AHEAD + FLW_SINC_BEHIND)

typedef struct {
  int64_t edge;  /* edge at which flw_buf samples the request */
  int row;
  flw_sample_t sample[FLW_ROW_SAMPLES];
} flw_rfe_row_t;

typedef struct {
  int64_t edge;
  int kind;
  int tag;
  int flags;
  int erase_start;
  int erase_len;
} flw_rfe_event_t;

typedef struct flw_rfe flw_rfe_t;

/* Model state after a reset, with the register reset values in cfg */
flw_rfe_t *flw_rfe_new(void);
void flw_rfe_free(flw_rfe_t *rfe);
void flw_rfe_reset(flw_rfe_t *rfe, const flw_rfe_cfg_t *cfg);
void flw_rfe_default_cfg(flw_rfe_cfg_t *cfg);

/* Settings that change outside reset take effect at the next edge */
flw_rfe_cfg_t *flw_rfe_cfg(flw_rfe_t *rfe);

/* The next edge clears the sticky timing error, as i_error_clear of flw_itr */
void flw_rfe_clear_error(flw_rfe_t *rfe);

/* The next edge loads VGA_INIT into the VGA code, as i_vga_load of flw_fe */
void flw_rfe_load_vga(flw_rfe_t *rfe);

/* One clock edge with the ADC word and gate inputs sampled at it */
void flw_rfe_edge(flw_rfe_t *rfe, const int adc[FLW_LANES], int read_gate, int tag,
                  uint64_t lba, int cont, int len);

/* Registered outputs after the last edge */
int flw_rfe_vga(const flw_rfe_t *rfe);
int flw_rfe_ctle(const flw_rfe_t *rfe);
int flw_rfe_mode(const flw_rfe_t *rfe);
int flw_rfe_acq_done(const flw_rfe_t *rfe);
int64_t flw_rfe_edges(const flw_rfe_t *rfe);

/* Registered unit outputs after the last edge, for cycle-by-cycle checks */
enum {
  FLW_PROBE_FE_SAMPLE,
  FLW_PROBE_FE_VALID,
  FLW_PROBE_FE_TA,
  FLW_PROBE_ITR_VALID,
  FLW_PROBE_ITR_SAMPLE,
  FLW_PROBE_ITR_ACQ_DONE,
  FLW_PROBE_EQ_VALID,
  FLW_PROBE_EQ_SAMPLE,
  FLW_PROBE_EQ_DECISION,
  FLW_PROBE_EQ_FULL,
  FLW_PROBE_SYNC_MODE,
  FLW_PROBE_SYNC_HOLD,
  FLW_PROBE_ITR_W,
  FLW_PROBE_ITR_P,
  FLW_PROBE_ITR_DELTA,
  FLW_PROBE_ITR_E1,
  FLW_PROBE_ITR_E2,
  FLW_PROBE_ITR_DRIFT,
  FLW_PROBE_ITR_M,
  FLW_PROBE_ITR_F,
  FLW_PROBE_ITR_GEAR_FILL,
  FLW_PROBE_FE_GAIN,
  FLW_PROBE_FE_CORR,
  FLW_PROBE_FE_MODE,
  FLW_PROBE_FE_HOLD,
  FLW_PROBE_ITR_ERROR,
  FLW_PROBE_ITR_REFINE,
  FLW_PROBE_FE_CONT,
  FLW_PROBE_SYNC_CONT,
  FLW_PROBE_FE_LEVEL,
  FLW_PROBE_FE_BACKGROUND
};

int flw_rfe_probe(const flw_rfe_t *rfe, int which, int lane);

/* Position of the next output in samples of the word that the next edge
 * places on (Q22), and an override of it and of the frequency that clears the
 * phase step, for error-rate runs with known timing */
int64_t flw_rfe_itr_position(const flw_rfe_t *rfe);
void flw_rfe_itr_force(flw_rfe_t *rfe, int64_t position, int64_t freq);

/* Loop frequency override that keeps the phase, for replays with a given
 * frequency error */
void flw_rfe_itr_set_freq(flw_rfe_t *rfe, int64_t freq);

/* Positions of the outputs that the next edge places and that count, in the
 * same units; returns their number */
int flw_rfe_itr_outputs(const flw_rfe_t *rfe, int64_t position[FLW_LANES]);

/* Oldest row or event not yet taken, 0 when there is none */
int flw_rfe_pop_row(flw_rfe_t *rfe, flw_rfe_row_t *row);
int flw_rfe_pop_event(flw_rfe_t *rfe, flw_rfe_event_t *event);

/* Unit functions with known answers */
int flw_rfe_log2(int value);
int flw_rfe_gain(int exponent);
int flw_rfe_cordic(int i_sum, int q_sum);
int flw_rfe_interp(const int x[FLW_FARROW_TAPS], int mu);

/* Band-limited interpolation of the floating-point build, a sinc with a
 * Kaiser window over x[0] to x[447], at frac (0 to 1) after x[319]. The delay
 * line holds only 128 samples ahead, so the window is longer behind. */
double flw_rfe_sinc(const double x[FLW_SINC_TAPS], double frac);

/* 1 when the drifts of the span's halves, windows 1 to 4 and 4 to 2, add
 * without wrap to a value outside -128 to 127 */
int flw_rfe_drift_aliased(int e1, int e4, int e2);

/* Refinement: residuals of windows 3, 4 and 5 against the line of windows 1
 * and 2, then the phase step g and the frequency step F */
void flw_rfe_residuals(int e2, int e3, int e4, int e5, int drift, int residual[3]);
void flw_rfe_refine(const int residual[3], int index_m, int w8, int *phase, int64_t *freq_step);

#ifdef __cplusplus
}
#endif

#endif
