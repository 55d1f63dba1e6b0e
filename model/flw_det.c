/* =============================================================================
 * flw_det.c : detector model, 16-state NP max-log-MAP
 * ========================================================================== */

#include <stdlib.h>
#include <string.h>

#include "flw_model.h"

#define STATES   16
#define BRANCHES 32
#define SEG_BITS FLW_SEG_BITS
#define WIN_BITS FLW_WIN_BITS
#define WINDOWS  (SEG_BITS / WIN_BITS)

#ifdef FLW_FLOAT
typedef float metric_t;
#else
typedef int32_t metric_t;
#endif

/* ============================================================================
 * Arithmetic helpers
 * ========================================================================== */

#ifndef FLW_FLOAT
static int asr(int value, int shift)
{
  return value >= 0 ? value >> shift : -((-value + (1 << shift) - 1) >> shift);
}

static int sat(int value, int low, int high)
{
  return value < low ? low : (value > high ? high : value);
}
#endif

static int nrz(int bit)
{
  return bit ? 1 : -1;
}

static metric_t metric_min(metric_t a, metric_t b)
{
  return b < a ? b : a;
}

static metric_t positive(metric_t value)
{
  return value > 0 ? value : 0;
}

/* ============================================================================
 * Pass state
 * ========================================================================== */

static metric_t channel_cost[FLW_N_BITS][BRANCHES];
static metric_t acquisition_cost[FLW_N_BITS][BRANCHES];
static metric_t apriori[FLW_N_BITS];
static metric_t alpha[SEG_BITS + 1][STATES];
static int branch_const[BRANCHES];
static int plain_const[BRANCHES];
static int acquisition_scale;

static int erased(const flw_det_cfg_t *cfg, int bit)
{
  return cfg->erase_len > 0 && bit >= cfg->erase_start && bit < cfg->erase_start + cfg->erase_len;
}

static int ideal(const flw_det_cfg_t *cfg, int x2, int x1, int x0)
{
  return 32 * nrz(x2) + cfg->g1 * nrz(x1) + cfg->g2 * nrz(x0);
}

static void make_constants(const flw_det_cfg_t *cfg)
{
  acquisition_scale = 0;
  for (int p = 0; p < FLW_PATTERNS; p++) {
    acquisition_scale += cfg->scale[p];
  }
  acquisition_scale >>= 4;
  for (int b = 0; b < BRANCHES; b++) {
    int p = b >> 1;
    int i2 = ideal(cfg, (b >> 4) & 1, (b >> 3) & 1, (b >> 2) & 1);
    int i1 = ideal(cfg, (b >> 3) & 1, (b >> 2) & 1, (b >> 1) & 1);
    int i0 = ideal(cfg, (b >> 2) & 1, (b >> 1) & 1, b & 1);
    branch_const[b] = 64 * i2 + cfg->p1[p] * i1 + cfg->p2[p] * i0;
    plain_const[b] = 64 * i2;
  }
}

/* Channel cost of branch b from the sample of the bit and the two before.
 * Without prediction the predictor taps and the bias are taken as zero and
 * the scale is the mean over the patterns. */
static metric_t branch_cost(const flw_det_cfg_t *cfg, int predict, int b, flw_sample_t y0,
                            flw_sample_t y1, flw_sample_t y2)
{
  int p = b >> 1;
  int p1 = predict ? cfg->p1[p] : 0;
  int p2 = predict ? cfg->p2[p] : 0;
  int constant = predict ? branch_const[b] : plain_const[b];
  int scale = predict ? cfg->scale[p] : acquisition_scale;
  int bias = predict ? cfg->bias[p] : 0;
#ifdef FLW_FLOAT
  float whitened = 64.0f * y0 + (float)p1 * y1 + (float)p2 * y2;
  float error = (4.0f * whitened - (float)constant) / 128.0f;
  float weighted = (error < 0 ? -error : error) * (float)scale / 64.0f;
  return weighted * weighted / 16.0f + (float)bias;
#else
  int whitened = 64 * y0 + p1 * y1 + p2 * y2;
  int error = sat(asr(4 * whitened - constant, 7), -128, 127);
  int weighted = abs(error) * scale >> 6;
  int cost;
  weighted = weighted > 127 ? 127 : weighted;
  cost = (weighted * weighted >> 4) + bias;
  return cost > 511 ? 511 : cost;
#endif
}

static void fill_costs(const flw_det_cfg_t *cfg, const flw_sample_t samples[FLW_N_BITS])
{
  for (int t = 0; t < FLW_N_BITS; t++) {
    flw_sample_t y1 = t >= 1 ? samples[t - 1] : 0;
    flw_sample_t y2 = t >= 2 ? samples[t - 2] : 0;
    for (int b = 0; b < BRANCHES; b++) {
      channel_cost[t][b] = erased(cfg, t) ? 0 : branch_cost(cfg, 1, b, samples[t], y1, y2);
      acquisition_cost[t][b] = erased(cfg, t) ? 0 : branch_cost(cfg, 0, b, samples[t], y1, y2);
    }
  }
}

static metric_t total_cost(int t, int b, const metric_t channel[BRANCHES])
{
  return channel[b] + ((b >> 4) ? positive(apriori[t]) : positive(-apriori[t]));
}

/* ============================================================================
 * Recursions
 * ========================================================================== */

static void forward_step(int t, const metric_t channel[BRANCHES], const metric_t in[STATES],
                         metric_t out[STATES])
{
  for (int next = 0; next < STATES; next++) {
    int bit = next >> 3;
    int s0 = ((next << 1) & 0xF);
    int s1 = s0 | 1;
    out[next] = metric_min(in[s0] + total_cost(t, (bit << 4) | s0, channel),
                           in[s1] + total_cost(t, (bit << 4) | s1, channel));
  }
}

static void backward_step(int t, const metric_t channel[BRANCHES], const metric_t in[STATES],
                          metric_t out[STATES])
{
  for (int s = 0; s < STATES; s++) {
    metric_t zero = total_cost(t, s, channel) + in[s >> 1];
    metric_t one = total_cost(t, 16 | s, channel) + in[8 | (s >> 1)];
    out[s] = metric_min(zero, one);
  }
}

/* ============================================================================
 * Output field
 * ========================================================================== */

static metric_t state_llr(const metric_t alpha_t[STATES], const metric_t beta_t[STATES], int bit)
{
  metric_t best[2];
  int seen[2] = {0, 0};

  for (int s = 0; s < STATES; s++) {
    int value = (s >> bit) & 1;
    metric_t m = alpha_t[s] + beta_t[s];
    if (!seen[value] || m < best[value]) {
      best[value] = m;
      seen[value] = 1;
    }
  }
  return best[1] - best[0];
}

static metric_t decoder_extrinsic(const flw_field_t field)
{
#ifdef FLW_FLOAT
  return field.value;
#else
  int e = field & 0xF;
  return e >= 8 ? e - 16 : e;
#endif
}

static flw_field_t output_field(const flw_det_cfg_t *cfg, int k, metric_t llr, metric_t extrinsic)
{
  metric_t x = llr - apriori[k];
  flw_field_t field;
#ifdef FLW_FLOAT
  float detector = erased(cfg, k) ? 0.0f : x * (float)cfg->k_ext / 64.0f;
  float decoder = cfg->later ? extrinsic * (float)cfg->k_dec / 8.0f : 0.0f;
  float z = detector + decoder;
  field.hard = (uint8_t)(z < 0 || (z == 0 && llr < 0));
  field.value = z;
#else
  int detector = 0;
  int decoder = 0;
  int z;
  int hard;
  if (!erased(cfg, k) && x != 0) {
    int magnitude = abs(x) > 255 ? 255 : abs(x);
    magnitude = (magnitude * cfg->k_ext + 32) >> 6;
    magnitude = magnitude > 15 ? 15 : magnitude;
    detector = x < 0 ? -magnitude : magnitude;
  }
  if (cfg->later && extrinsic != 0) {
    int magnitude = (abs(extrinsic) * cfg->k_dec + 4) >> 3;
    decoder = extrinsic < 0 ? -magnitude : magnitude;
  }
  z = sat(detector + decoder, -15, 15);
  hard = z < 0 || (z == 0 && llr < 0);
  field = (flw_field_t)((hard << 4) | abs(z));
#endif
  return field;
}

/* ============================================================================
 * Pass
 * ========================================================================== */

void flw_det_pass(const flw_det_cfg_t *cfg, const flw_sample_t samples[FLW_N_BITS],
                  flw_field_t llr[FLW_N_BITS])
{
  static flw_field_t old[FLW_N_BITS];
  static metric_t extrinsic[FLW_N_BITS];

  memcpy(old, llr, sizeof(old));
  make_constants(cfg);
  fill_costs(cfg, samples);
  for (int t = 0; t < FLW_N_BITS; t++) {
    extrinsic[t] = cfg->later ? decoder_extrinsic(old[t]) : 0;
    apriori[t] = extrinsic[t] * cfg->k_ap;
  }

  for (int e = 0; e < FLW_ENGINES; e++) {
    int segment = SEG_BITS * e;
    metric_t chain[STATES];
    metric_t beta[STATES];

    /* Forward with warm-up over the previous segment's last window */
    memset(chain, 0, sizeof(chain));
    if (e > 0) {
      int first = segment - WIN_BITS;
      for (int t = first; t < segment; t++) {
        metric_t channel[BRANCHES];
        metric_t next[STATES];
        for (int b = 0; b < BRANCHES; b++) {
          flw_sample_t y1 = t - 1 >= first ? samples[t - 1] : 0;
          flw_sample_t y2 = t - 2 >= first ? samples[t - 2] : 0;
          channel[b] = erased(cfg, t) ? 0 : branch_cost(cfg, 1, b, samples[t], y1, y2);
        }
        forward_step(t, channel, chain, next);
        memcpy(chain, next, sizeof(chain));
      }
    }
    memcpy(alpha[0], chain, sizeof(chain));
    for (int t = 0; t < SEG_BITS; t++) {
      forward_step(segment + t, channel_cost[segment + t], alpha[t], alpha[t + 1]);
    }

    /* Backward per window, started by an acquisition over the next window
     * on branch costs without prediction */
    for (int w = 0; w < WINDOWS; w++) {
      int start = segment + WIN_BITS * w;
      int end = start + WIN_BITS;

      memset(beta, 0, sizeof(beta));
      if (end < FLW_N_BITS) {
        for (int t = end + WIN_BITS - 1; t >= end; t--) {
          metric_t next[STATES];
          backward_step(t, acquisition_cost[t], beta, next);
          memcpy(beta, next, sizeof(beta));
        }
      }

      for (int t = end; t > start; t--) {
        metric_t next[STATES];
        if ((t - start) % 2 == 0) {
          const metric_t *alpha_t = alpha[t - segment];
          metric_t odd = state_llr(alpha_t, beta, 3);
          metric_t even = state_llr(alpha_t, beta, 2);
          llr[t - 1] = output_field(cfg, t - 1, odd, extrinsic[t - 1]);
          llr[t - 2] = output_field(cfg, t - 2, even, extrinsic[t - 2]);
        }
        backward_step(t - 1, channel_cost[t - 1], beta, next);
        memcpy(beta, next, sizeof(beta));
      }
    }
  }
}
