/* =============================================================================
 * flw_rfe.c : read front end model, cycle by cycle
 * ========================================================================== */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "flw_rfe.h"

/* ============================================================================
 * Arithmetic
 * ========================================================================== */

static int64_t floor_div(int64_t value, int64_t divisor)
{
  int64_t q = value / divisor;
  return (value % divisor != 0 && (value < 0) != (divisor < 0)) ? q - 1 : q;
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high)
{
  return value < low ? low : (value > high ? high : value);
}

static int sat(int64_t value, int bits)
{
  return (int)clamp64(value, -(1LL << (bits - 1)), (1LL << (bits - 1)) - 1);
}

static int wrap8(int value)
{
  return ((value + 128) & 255) - 128;
}

static int field(uint32_t word, int low, int width)
{
  return (int)((word >> low) & ((1u << width) - 1u));
}

static int popcount16(unsigned value)
{
  int count = 0;
  for (value &= 0xFFFFu; value; value &= value - 1) count++;
  return count;
}

/* ============================================================================
 * Sample arithmetic, without rounding or saturation in the float build
 * ========================================================================== */

#ifdef FLW_RFE_FLOAT
static flw_wide_t scale_down(flw_wide_t value, int64_t divisor) { return value / (double)divisor; }
static flw_wide_t scale_round(flw_wide_t value, int64_t divisor) { return value / (double)divisor; }
static flw_wide_t saturate(flw_wide_t value, int bits) { (void)bits; return value; }
static flw_wide_t bound(flw_wide_t value, int64_t low, int64_t high) { (void)low; (void)high; return value; }
static flw_wide_t wrap16(flw_wide_t value) { return value; }
static flw_wide_t magnitude(flw_wide_t value) { return fabs(value); }
static flw_value_t log_of(flw_value_t value) { return value > 0.0 ? 32.0 * log2(value) : 0.0; }
static flw_value_t gain_of(flw_value_t exponent) { return 64.0 * exp2(exponent / 32.0); }
static int vga_steps(flw_value_t exponent) { return (int)lround(exponent); }
static int64_t whole(flw_wide_t value) { return llround(value); }
#else
static int64_t scale_down(int64_t value, int64_t divisor) { return floor_div(value, divisor); }
static int64_t scale_round(int64_t value, int64_t divisor) { return floor_div(value + divisor / 2, divisor); }
static int saturate(int64_t value, int bits) { return sat(value, bits); }
static int64_t bound(int64_t value, int64_t low, int64_t high) { return clamp64(value, low, high); }
static int wrap16(int64_t value) { return (int)(value & 0xFFFF); }
static int64_t magnitude(int64_t value) { return llabs(value); }
static int log_of(int value) { return flw_rfe_log2(value); }
static int gain_of(int exponent) { return flw_rfe_gain(exponent); }
static int vga_steps(int exponent) { return exponent; }
static int64_t whole(int64_t value) { return value; }
#endif

/* ============================================================================
 * Tables
 * ========================================================================== */

static const int LOG_TABLE[32] = {0,  1,  3,  4,  5,  7,  8,  9,  10, 11, 13, 14, 15, 16, 17, 18,
                                  19, 20, 21, 22, 22, 23, 24, 25, 26, 27, 27, 28, 29, 30, 31, 31};
static const int EXP_TABLE[32] = {128, 131, 134, 137, 140, 143, 146, 149, 152, 156, 159,
                                  162, 166, 170, 173, 177, 181, 185, 189, 193, 197, 202,
                                  206, 211, 215, 220, 225, 230, 235, 240, 245, 251};

#define FARROW_ORDER 4

/* Farrow coefficients, row j multiplies (mu - 128)^j, column i sample x[m - 6 + i] */
static const int FARROW[FARROW_ORDER + 1][FLW_FARROW_TAPS] = {
    {6, -8, 11, -19, 28, -52, 162, 162, -52, 28, -19, 11, -8, 6},
    {-1, 1, -2, 5, -11, 34, -323, 323, -34, 11, -5, 2, -1, 1},
    {-30, 41, -55, 90, -134, 234, -146, -146, 234, -134, 90, -55, 41, -30},
    {3, -5, 10, -20, 46, -140, 277, -277, 140, -46, 20, -10, 5, -3},
    {22, -30, 39, -62, 86, -101, 46, 46, -101, 86, -62, 39, -30, 22}};

static const int TONE_SINE[17] = {0,  12, 25,  37,  49,  60,  71,  81, 90,
                                  98, 106, 112, 117, 122, 125, 126, 127};

static const int CORDIC_ANGLE[9] = {2048, 1209, 639, 324, 163, 81, 41, 20, 10};

static const uint16_t MARK_SM1 = 0xBC12;
static const uint16_t MARK_SM2 = 0x51F6;
static const uint16_t MARK_RESYNC = 0x7E51;
static const uint16_t MARK_POST = 0x9075;

/* ============================================================================
 * State
 * ========================================================================== */

#define HIST      64   /* edges of input history, power of two */
#define PIPE      16   /* edges of output pipelines, power of two */
#define STREAM    (1 << 17)
#define QUEUE_MAX 4096
#define DATA_WORDS 4608
#define ROWS       144
#define SEARCH_WORDS 40
#define SAMPLE_DELAY 16
#define FRAG_QUEUE 16
#define TRACK_SETTLE 12
#define ACQ_SPAN 64
#define ACQ_LEN 32
#define RESYNC_SPAN 32
#define RESYNC_LEN 16
#define FREQ_RESET 8388608  /* ZONE_FREQ of zone 0 after reset */
#define VGA_RESET 0x80  /* VGA_INIT after reset, whatever was written */
#define RECIP_STEPS 21
#define ACQ_GAP 144  /* bits from window 1 to window 3 on the gap tone */
#define ACQ_GAP_LEN 20
#define ACQ_GAP_LAG 74  /* bits from the middle of window 2 to that of window 3 */
#define ACQ_MID 32  /* bits from window 1 to window 4 */
#define ACQ_MID_LAG (-32)  /* bits from the middle of window 2 to that of window 4 */
#define ACQ_END 96  /* bits from window 1 to window 5 */
#define ACQ_END_LEN 20
#define ACQ_END_LAG 26  /* bits from the middle of window 2 to that of window 5 */
#define ACQ_WINDOWS 5
#define GAIN_SHIFT 7
#define PREDICT_LAG 10  /* steps in the sum S, written at W - 11 to W - 2 */
#define GEAR_BASE 512  /* outputs of the first gear at GEAR_LEN 0 */

typedef struct {
  int a[FLW_LANES];
  flw_value_t c[FLW_LANES];
  flw_value_t s[FLW_LANES];
  int valid_pipe;  /* valid stages, bit 2 is o_valid */
  flw_value_t corr;
  flw_value_t loop_corr;  /* offset and baseline only */
  flw_value_t deviation;  /* lane sum of 2a less eight loop_corr, less B */
  flw_value_t g;
  flw_value_t lane_sum;
  flw_value_t mag_sum;
  flw_wide_t off;
  flw_wide_t carried;  /* offset learned over the last preamble with a mark */
  flw_wide_t base;
  flw_value_t expo;  /* G */
  int pending;
  int vga;
  int ctle;
  int prev_mode;
  int mode_pipe[3];  /* i_mode, i_hold and i_cont with the samples, index 2 is o_mode */
  int hold_pipe[3];
  int cont_pipe[3];
  int phase;  /* 0 idle, 1..2 wait, 3..W + 2 measurement, W + 3 logs, W + 4 load */
  int phase_ta;  /* o_ta seen since the entry */
  flw_value_t amp;
  flw_value_t log_amp;
  flw_value_t log_target;
  int ring[32];
  flw_wide_t track;
  flw_wide_t lp;
  flw_wide_t bk;  /* background with the read gate low */
  int flag;
  int guard;
} fe_t;

typedef struct {
  flw_value_t sample[FLW_LANES];
  int valid;
  int mode;
  int hold;
  int cont;
} itr_in_t;

typedef struct {
  int count;
  flw_value_t value[FLW_LANES];
} itr_out_t;

typedef struct {
  itr_in_t hist[HIST];
  int64_t cum[HIST];  /* outputs placed up to and including each edge */
  int64_t p;
  int64_t w;
  int64_t w_held;  /* w at the delayed entry of a continuation */
  int64_t track_freq;  /* zone frequency taken at the delayed entry */
  int64_t delta;
  int64_t table[FLW_LANES + 1];
  itr_out_t pipe[PIPE];
  flw_value_t gear[2 * FLW_LANES];
  int gear_fill;
  int word_valid;
  flw_value_t word[FLW_LANES];
  int acq_done;
  int error;
  int settle;  /* edges since o_acq_done rose, up to TRACK_SETTLE */
  int64_t placed;
  /* reciprocal of the zone frequency and the lane offsets built from it */
  int64_t divisor;
  int recip_steps;
  int64_t recip;
  int recip_ready;
  int64_t offset_recip;
  int offset_ready;
  /* acquisition */
  int acq_prev_mode;
  int acq_active;
  int64_t acq_entry;
  int acq_span;  /* P */
  int64_t kappa;
  flw_wide_t sum_i[ACQ_WINDOWS];
  flw_wide_t sum_q[ACQ_WINDOWS];
#ifdef FLW_RFE_IMAGE
  int image_i[ACQ_WINDOWS];  /* image kernel weights summed over the window */
  int image_q[ACQ_WINDOWS];
  int samples[ACQ_WINDOWS];
#endif
  int64_t step1_edge;  /* -1 when no load is pending */
  int64_t refine_edge;  /* -1 when no refinement is pending */
  int e1;
  int e2;
  int e3;
  int e4;
  int e5;
  int residual[3];  /* windows 3, 4 and 5 */
  int phase_r;
  int64_t refine_freq;
  int drift;
  int index_m;
  int phase_f;
  /* tracking */
  /* short path, each stage with the output count n of its cycle */
  flw_value_t x1;  /* last two outputs of the latest cycle with n > 0 */
  flw_value_t x2;
  int f_count;
  flw_value_t f[FLW_LANES];
  flw_value_t f_last;  /* f and a of the last output of that cycle */
  int a_last;
  int term_count;
  flw_value_t term[FLW_LANES];
  int z_count;
  flw_wide_t z;
  int zb_count;
  flw_wide_t zb;  /* Z b */
  int r_count;
  flw_wide_t r;
  int64_t steps[PREDICT_LAG];  /* tracking steps of the last PREDICT_LAG edges, newest first */
  int64_t step_sum;
  int tracked;  /* outputs tracked since the load, up to the gear length */
} itr_t;

typedef struct {
  int valid;
  flw_eq_out_t out;
} eq_stage_t;

typedef struct {
  flw_eq_t eq;
  eq_stage_t word_pipe[PIPE];
  eq_stage_t err_pipe[PIPE];
  int word_valid;
  flw_eq_out_t word;
  int err_valid;
  flw_value_t base;
  flw_value_t gain;
} eq_t;

typedef struct {
  int tag;
  uint64_t lba;
  int cont;
  int len;
} frag_in_t;

enum { CAP_IDLE, CAP_SEARCH, CAP_DATA, CAP_POST, CAP_WAIT, CAP_SKIP };

typedef struct {
  /* sequencer */
  int gate_prev;
  int ignore;
  int mode;
  int hold;
  int cont;  /* i_frag.cont of the last rise taken */
  int count;
  int length;
  frag_in_t frag;
  int64_t data_mode_edge;  /* -1 when not armed */
  int64_t end_mode_edge;   /* end of a fragment's data under a held gate */
  int64_t hold_mode_edge;  /* end of a search without a mark under the gate */
  int64_t rise_edge;       /* last rise taken, -1 for none */
  int taken_valid;         /* tag and len of the last rise taken */
  int taken_tag;
  int taken_len;
  int mode_hist[HIST];  /* o_mode and o_hold as sampled at each edge */
  int hold_hist[HIST];
  frag_in_t queue[FRAG_QUEUE];
  int queue_head;
  int queue_count;
  /* capture */
  int state;
  frag_in_t sector;
  int words;
  int64_t first_bit;
  int drain;         /* words still taken after a delayed fall, 0 for none */
  int drain_mode;    /* delayed mode of that fall */
  int drain_due;     /* act on the fall at the next edge */
  int data_words;    /* data words of the sector captured so far */
  int frag_base;     /* data words of the sector before this fragment */
  int frag_words;    /* data words of this fragment, 0 for the rest */
  int64_t post_bit;
  int next_row;
  int flags;
  int ta_seen;
  int erase_start;
  int erase_end;
  int64_t stream_bits;
} sync_t;

struct flw_rfe {
  flw_rfe_cfg_t cfg;
  int64_t edge;
  int error_clear;
  int vga_load;
  fe_t fe;
  itr_t itr;
  eq_t eq;
  sync_t sync;
  uint8_t bits[STREAM];          /* decision stream, written in place */
  flw_sample_t samples[STREAM];
  flw_sample_t data[FLW_N_BITS];  /* data field of the sector in capture */
  flw_rfe_row_t *rows;
  int row_head;
  int row_count;
  flw_rfe_event_t events[QUEUE_MAX];
  int event_head;
  int event_count;
};

/* ============================================================================
 * Unit functions
 * ========================================================================== */

int flw_rfe_log2(int value)
{
  int k = 0;
  int f;
  if (value <= 0) return 0;
  while ((value >> (k + 1)) != 0) k++;
  f = k >= 5 ? (value >> (k - 5)) & 31 : (value << (5 - k)) & 31;
  return 32 * k + LOG_TABLE[f];
}

int flw_rfe_gain(int exponent)
{
  int octave = (int)floor_div(exponent, 32);
  int shift = 1 - octave;
  int mantissa = EXP_TABLE[exponent - 32 * octave];
  return shift >= 0 ? mantissa >> shift : mantissa << -shift;
}

int flw_rfe_cordic(int i_sum, int q_sum)
{
  int64_t x, y, z = 0;
  if (i_sum > 0 && q_sum >= 0) {
    x = i_sum;
    y = q_sum;
  } else if (i_sum <= 0 && q_sum > 0) {
    x = q_sum;
    y = -i_sum;
  } else if (i_sum < 0 && q_sum <= 0) {
    x = -i_sum;
    y = -q_sum;
  } else {
    x = -q_sum;
    y = i_sum;
  }
  x *= 4;
  y *= 4;
  for (int i = 0; i < 9; i++) {
    int64_t xs = x >> i;
    int64_t ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += CORDIC_ANGLE[i];
    } else {
      x -= ys;
      y += xs;
      z -= CORDIC_ANGLE[i];
    }
  }
  return (int)clamp64(floor_div(z - 2048 + 8, 16), -128, 127);
}

int flw_rfe_interp(const int x[FLW_FARROW_TAPS], int mu)
{
  int64_t v[FARROW_ORDER + 1];
  int64_t t = mu - 128;
  int64_t y;

  /* Sub-filters in 1/8 LSB */
  for (int j = 0; j <= FARROW_ORDER; j++) {
    int64_t sum = 0;
    for (int i = 0; i < FLW_FARROW_TAPS; i++) sum += (int64_t)FARROW[j][i] * x[i];
    v[j] = floor_div(sum + 16, 32);
  }

  /* Horner steps in the centred fraction */
  y = v[FARROW_ORDER];
  for (int j = FARROW_ORDER - 1; j >= 0; j--) y = v[j] + floor_div(y * t, 256);
  return sat(floor_div(y + 4, 8), 8);
}

#define SINC_BETA  0.5
#define SINC_PI    3.14159265358979323846
#define SINC_STEPS 65536  /* window table points over a half-window */

static double bessel_i0(double x)
{
  double term = 1.0;
  double sum = 1.0;
  for (int k = 1; k < 64 && term > 1e-17 * sum; k++) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
  }
  return sum;
}

/* The Kaiser window is tabulated over the ratio r of distance to half-window
 * and read with linear interpolation, which is within 1e-7 of it, because
 * evaluating the Bessel function at every tap took most of a floating-point
 * run. */
static double kaiser(double r)
{
  static double table[SINC_STEPS + 2];
  static int ready;
  double u = r * SINC_STEPS;
  int index = (int)u;

  if (!ready) {
    for (int i = 0; i <= SINC_STEPS; i++) {
      double v = (double)i / SINC_STEPS;
      table[i] = bessel_i0(SINC_BETA * sqrt(1.0 - v * v)) / bessel_i0(SINC_BETA);
    }
    table[SINC_STEPS + 1] = 0.0;
    ready = 1;
  }
  if (index >= SINC_STEPS) return 0.0;
  return table[index] + (u - index) * (table[index + 1] - table[index]);
}

double flw_rfe_sinc(const double x[FLW_SINC_TAPS], double frac)
{
  double sine = sin(SINC_PI * frac);
  double sum = 0.0;

  /* Distance d = frac + n from sample x[319 - n], where sin(pi d) = (-1)^n sin(pi frac) */
  for (int i = 0; i < FLW_SINC_TAPS; i++) {
    int n = FLW_SINC_BEHIND - 1 - i;
    double d = frac + n;
    double kernel = d == 0.0 ? 1.0 : ((n & 1) ? -sine : sine) / (SINC_PI * d);
    double half = n >= 0 ? FLW_SINC_BEHIND : FLW_SINC_AHEAD;
    sum += kernel * kaiser(fabs(d) / half) * x[i];
  }
  return sum;
}

void flw_rfe_residuals(int e2, int e3, int e4, int e5, int drift, int residual[3])
{
  residual[0] = wrap8(e3 - e2 - (int)floor_div((int64_t)drift * ACQ_GAP_LAG, ACQ_SPAN));
  residual[1] = wrap8(e4 - e2 - (int)floor_div((int64_t)drift * ACQ_MID_LAG, ACQ_SPAN));
  residual[2] = wrap8(e5 - e2 - (int)floor_div((int64_t)drift * ACQ_END_LAG, ACQ_SPAN));
}

int flw_rfe_drift_aliased(int e1, int e4, int e2)
{
  int sum = wrap8(e4 - e1) + wrap8(e2 - e4);
  return sum < -128 || sum > 127;
}

void flw_rfe_refine(const int residual[3], int index_m, int w8, int *phase, int64_t *freq_step)
{
  int64_t p[3];
  int64_t u[3];
  int64_t slope;
  int64_t intercept;

  for (int i = 0; i < 3; i++) {
    p[i] = (int64_t)residual[i] * index_m;
    u[i] = (int64_t)residual[i] * w8;
  }
  intercept = floor_div(12 * residual[0] + 14 * residual[1] + 11 * residual[2], 64);
  slope = floor_div(48 * p[0] - 23 * p[1] + 20 * p[2], 8192);
  *phase = wrap8((int)(intercept + slope));
  *freq_step = floor_div(48 * u[0] - 23 * u[1] + 20 * u[2], 32);
}

/* ============================================================================
 * Reset and queues
 * ========================================================================== */

void flw_rfe_default_cfg(flw_rfe_cfg_t *cfg)
{
  static const int taps[FLW_EQ_TAPS] = {0, 0, 0, 0, 0, 0, 2, -13, 82, 14, 0, 0, 0, 0, 0, 0};
  memset(cfg, 0, sizeof(*cfg));
  cfg->fe_cfg = 0x12791580u;
  cfg->ta_cfg = 0x00321030u;
  cfg->itr_cfg = 0xB8001163u;
  cfg->itr_taps = 0x06084004u;
  cfg->sync_cfg = 0x00000302u;
  cfg->ctrl = 0;
  cfg->zone_freq = 8388608u;
  cfg->ctle = 6;
  memcpy(cfg->taps, taps, sizeof(taps));
  cfg->g1 = 10;
  cfg->g2 = 1;
  cfg->track_delay = 32;
  cfg->data_lag = 3;
}

flw_rfe_t *flw_rfe_new(void)
{
  flw_rfe_t *rfe = (flw_rfe_t *)calloc(1, sizeof(*rfe));
  flw_rfe_cfg_t cfg;
  if (rfe == NULL) return NULL;
  rfe->rows = (flw_rfe_row_t *)calloc(QUEUE_MAX, sizeof(*rfe->rows));
  if (rfe->rows == NULL) {
    free(rfe);
    return NULL;
  }
  flw_rfe_default_cfg(&cfg);
  flw_rfe_reset(rfe, &cfg);
  return rfe;
}

void flw_rfe_free(flw_rfe_t *rfe)
{
  if (rfe != NULL) free(rfe->rows);
  free(rfe);
}

void flw_rfe_reset(flw_rfe_t *rfe, const flw_rfe_cfg_t *cfg)
{
  flw_rfe_row_t *rows = rfe->rows;
  memset(rfe, 0, sizeof(*rfe));
  rfe->rows = rows;
  rfe->cfg = *cfg;

  rfe->fe.vga = VGA_RESET;
  rfe->fe.g = gain_of(0);

  rfe->sync.rise_edge = -1;
  rfe->sync.data_mode_edge = -1;

  rfe->itr.w = cfg->zone_freq;
  rfe->itr.w_held = FREQ_RESET;
  rfe->itr.track_freq = FREQ_RESET;
  for (int k = 0; k <= FLW_LANES; k++) rfe->itr.table[k] = (int64_t)k * cfg->zone_freq;
  rfe->itr.step1_edge = -1;
  rfe->itr.refine_edge = -1;
  rfe->itr.a_last = 1;
  rfe->itr.acq_prev_mode = FLW_MODE_IDLE;
  rfe->itr.acq_span = ACQ_SPAN;
  rfe->itr.divisor = FREQ_RESET;
  rfe->itr.recip = (1LL << 42) / FREQ_RESET;
  rfe->itr.recip_ready = 1;
  rfe->itr.offset_recip = rfe->itr.recip;
  rfe->itr.offset_ready = 1;

  for (int i = 0; i < FLW_EQ_TAPS; i++) rfe->eq.eq.taps[i] = cfg->taps[i];
  rfe->eq.eq.g1 = cfg->g1;
  rfe->eq.eq.g2 = cfg->g2;
  flw_eq_reset(&rfe->eq.eq);

  rfe->sync.data_mode_edge = -1;
  rfe->sync.end_mode_edge = -1;
}

flw_rfe_cfg_t *flw_rfe_cfg(flw_rfe_t *rfe)
{
  return &rfe->cfg;
}

void flw_rfe_clear_error(flw_rfe_t *rfe)
{
  rfe->error_clear = 1;
}

void flw_rfe_load_vga(flw_rfe_t *rfe)
{
  rfe->vga_load = 1;
}

static void push_row(flw_rfe_t *rfe, int64_t edge, int row, const flw_sample_t *samples)
{
  flw_rfe_row_t *slot;
  if (rfe->row_count == QUEUE_MAX) return;
  slot = &rfe->rows[(rfe->row_head + rfe->row_count) % QUEUE_MAX];
  slot->edge = edge;
  slot->row = row;
  memcpy(slot->sample, samples, sizeof(slot->sample));
  rfe->row_count++;
}

static void push_event(flw_rfe_t *rfe, int64_t edge, int kind, int tag, int flags, int start,
                       int len)
{
  flw_rfe_event_t *slot;
  if (rfe->event_count == QUEUE_MAX) return;
  slot = &rfe->events[(rfe->event_head + rfe->event_count) % QUEUE_MAX];
  slot->edge = edge;
  slot->kind = kind;
  slot->tag = tag;
  slot->flags = flags;
  slot->erase_start = start;
  slot->erase_len = len;
  rfe->event_count++;
}

int flw_rfe_pop_row(flw_rfe_t *rfe, flw_rfe_row_t *row)
{
  if (rfe->row_count == 0) return 0;
  *row = rfe->rows[rfe->row_head];
  rfe->row_head = (rfe->row_head + 1) % QUEUE_MAX;
  rfe->row_count--;
  return 1;
}

int flw_rfe_pop_event(flw_rfe_t *rfe, flw_rfe_event_t *event)
{
  if (rfe->event_count == 0) return 0;
  *event = rfe->events[rfe->event_head];
  rfe->event_head = (rfe->event_head + 1) % QUEUE_MAX;
  rfe->event_count--;
  return 1;
}

int flw_rfe_vga(const flw_rfe_t *rfe) { return rfe->fe.vga; }
int flw_rfe_ctle(const flw_rfe_t *rfe) { return rfe->fe.ctle; }
int flw_rfe_mode(const flw_rfe_t *rfe) { return rfe->sync.mode; }
int flw_rfe_acq_done(const flw_rfe_t *rfe) { return rfe->itr.acq_done; }
int64_t flw_rfe_edges(const flw_rfe_t *rfe) { return rfe->edge; }

int64_t flw_rfe_itr_position(const flw_rfe_t *rfe) { return rfe->itr.p + rfe->itr.table[0]; }

void flw_rfe_itr_force(flw_rfe_t *rfe, int64_t position, int64_t freq)
{
  rfe->itr.p = position;
  rfe->itr.w = freq;
  rfe->itr.delta = 0;
  for (int k = 0; k <= FLW_LANES; k++) rfe->itr.table[k] = (int64_t)k * freq;
}

void flw_rfe_itr_set_freq(flw_rfe_t *rfe, int64_t freq) { rfe->itr.w = freq; }

int flw_rfe_itr_outputs(const flw_rfe_t *rfe, int64_t position[FLW_LANES])
{
  const itr_t *itr = &rfe->itr;
  int64_t t = rfe->edge;
  int n = 0;

  if (t < SAMPLE_DELAY + 2) return 0;
  for (int d = 0; d < 3; d++) {
    if (!itr->hist[(t - SAMPLE_DELAY - d) & (HIST - 1)].valid) return 0;
  }
  while (n < FLW_LANES && itr->p + itr->table[n] < (8LL << 22)) {
    position[n] = itr->p + itr->table[n];
    n++;
  }
  return n;
}

static int fe_ta(const fe_t *fe) { return fe->flag || fe->guard != 0; }

int flw_rfe_probe(const flw_rfe_t *rfe, int which, int lane)
{
  lane &= FLW_LANES - 1;
  switch (which) {
    case FLW_PROBE_FE_SAMPLE: return rfe->fe.s[lane];
    case FLW_PROBE_FE_VALID: return (rfe->fe.valid_pipe >> 2) & 1;
    case FLW_PROBE_FE_TA: return fe_ta(&rfe->fe);
    case FLW_PROBE_ITR_VALID: return rfe->itr.word_valid;
    case FLW_PROBE_ITR_SAMPLE: return rfe->itr.word[lane];
    case FLW_PROBE_ITR_ACQ_DONE: return rfe->itr.acq_done;
    case FLW_PROBE_EQ_VALID: return rfe->eq.word_valid;
    case FLW_PROBE_EQ_SAMPLE: return rfe->eq.word.q[lane];
    case FLW_PROBE_EQ_DECISION: return rfe->eq.word.decision[lane];
    case FLW_PROBE_EQ_FULL: return rfe->eq.word.y[lane];
    case FLW_PROBE_SYNC_MODE: return rfe->sync.mode;
    case FLW_PROBE_SYNC_HOLD: return rfe->sync.hold;
    case FLW_PROBE_ITR_W: return (int)rfe->itr.w;
    case FLW_PROBE_ITR_P: return (int)rfe->itr.p;
    case FLW_PROBE_ITR_DELTA: return (int)rfe->itr.delta;
    case FLW_PROBE_ITR_E1: return rfe->itr.e1;
    case FLW_PROBE_ITR_E2: return rfe->itr.e2;
    case FLW_PROBE_ITR_DRIFT: return rfe->itr.drift;
    case FLW_PROBE_ITR_M: return rfe->itr.index_m;
    case FLW_PROBE_ITR_F: return rfe->itr.phase_f;
    case FLW_PROBE_ITR_GEAR_FILL: return rfe->itr.gear_fill;
    case FLW_PROBE_FE_GAIN: return rfe->fe.expo;
    case FLW_PROBE_FE_CORR: return rfe->fe.corr;
    case FLW_PROBE_FE_MODE: return rfe->fe.mode_pipe[2];
    case FLW_PROBE_FE_HOLD: return rfe->fe.hold_pipe[2];
    case FLW_PROBE_ITR_ERROR: return rfe->itr.error;
    case FLW_PROBE_ITR_REFINE: return rfe->itr.refine_edge >= 0;
    case FLW_PROBE_FE_CONT: return rfe->fe.cont_pipe[2];
    case FLW_PROBE_SYNC_CONT: return rfe->sync.cont;
    case FLW_PROBE_FE_LEVEL: return (int)scale_down(rfe->fe.lp, 1LL << field(rfe->cfg.ta_cfg, 20, 3));
    case FLW_PROBE_FE_BACKGROUND: return (int)rfe->fe.bk;
    default: return 0;
  }
}

/* ============================================================================
 * Front end
 * ========================================================================== */

static void fe_edge(const flw_rfe_t *rfe, fe_t *next, const int adc[FLW_LANES])
{
  const fe_t *fe = &rfe->fe;
  const flw_rfe_cfg_t *cfg = &rfe->cfg;
  const eq_t *eq = &rfe->eq;
  int64_t t = rfe->edge;
  int mode = rfe->sync.mode;
  int hold = rfe->sync.hold;
  int ta = fe_ta(fe);
  int frozen = mode == FLW_MODE_HOLD || hold || ta;
  int entry = mode == FLW_MODE_GAIN_ACQ && fe->prev_mode != FLW_MODE_GAIN_ACQ;
  int amp_target = field(cfg->fe_cfg, 8, 8);
  int gain_win = field(cfg->fe_cfg, 16, 2);
  int off_shift = field(cfg->fe_cfg, 18, 4);
  int base_shift = field(cfg->fe_cfg, 22, 4);
  int lp_shift = field(cfg->ta_cfg, 20, 3);
  flw_wide_t level = scale_down(fe->lp, 1LL << lp_shift);
  flw_wide_t background = scale_down(fe->bk, 1LL << (lp_shift + 3));
  flw_wide_t loop_sum = scale_down(fe->off, 4096) + scale_down(fe->base, 4096);
  flw_value_t deviation = -8 * fe->loop_corr - background;
  int vga_delay = field(cfg->fe_cfg, 26, 4);
  int trk_sel = field(cfg->fe_cfg, 30, 2);
  int window = 4 << gain_win;
  int inside = entry || fe->phase != 0;
  int sample_mode = fe->mode_pipe[2];
  flw_value_t lane_sum = 0;
  flw_value_t mag_sum = 0;

  next->prev_mode = mode;
  next->ctle = cfg->ctle;
  next->valid_pipe = ((fe->valid_pipe << 1) | 1) & 7;
  next->mode_pipe[0] = mode;
  next->hold_pipe[0] = hold;
  next->cont_pipe[0] = rfe->sync.cont;
  for (int k = 1; k < 3; k++) {
    next->mode_pipe[k] = fe->mode_pipe[k - 1];
    next->hold_pipe[k] = fe->hold_pipe[k - 1];
    next->cont_pipe[k] = fe->cont_pipe[k - 1];
  }

  /* Sample path */
  for (int i = 0; i < FLW_LANES; i++) {
    next->a[i] = adc[i];
    next->c[i] = saturate(2 * fe->a[i] - fe->corr, 8);
    deviation += 2 * fe->a[i];
    next->s[i] = saturate(scale_round((flw_wide_t)fe->c[i] * fe->g, 64), 8);
    lane_sum += fe->c[i];
    mag_sum += magnitude(fe->c[i]);
  }
  next->deviation = deviation;
  next->loop_corr = saturate(loop_sum, 8);
  next->corr = saturate(loop_sum + (ta ? scale_down(level, 8) : 0), 8);
  next->g = gain_of(fe->expo);
  next->lane_sum = lane_sum;
  next->mag_sum = mag_sum;

  /* Offset, learned on the preamble only and carried from a found mark */
  if (entry || mode == FLW_MODE_IDLE) {
    next->off = fe->carried;
  } else if (!frozen && (sample_mode == FLW_MODE_GAIN_ACQ || sample_mode == FLW_MODE_TIMING_ACQ)) {
    next->off = bound(fe->off + scale_down((flw_wide_t)fe->lane_sum * 4096, 1LL << off_shift),
                      -(1 << 19), (1 << 19) - 1);
  }
  if (sample_mode == FLW_MODE_DATA) next->carried = fe->off;

  /* Baseline */
  if (!frozen && eq->err_valid && (mode == FLW_MODE_SYNC_SEARCH || mode == FLW_MODE_DATA)) {
    next->base = bound(fe->base + scale_down((flw_wide_t)eq->base * 4096, 1LL << base_shift),
                       -(1 << 19), (1 << 19) - 1);
  }

  /* Gain acquisition */
  if (entry) {
    next->base = 0;
    next->expo = 0;
    next->amp = 0;
    next->pending = 0;
    next->track = 0;
    memset(next->ring, 0, sizeof(next->ring));
    next->phase = 1;
    next->phase_ta = ta;
  } else if (fe->phase >= 1 && fe->phase <= 2) {
    /* The magnitude register reaches the entry's samples three edges on */
    next->phase = fe->phase + 1;
    next->phase_ta = fe->phase_ta || ta;
  } else if (fe->phase >= 3 && fe->phase <= window + 2) {
    next->amp = wrap16(fe->amp + ((fe->valid_pipe & 4) ? fe->mag_sum : 0));
    next->phase = fe->phase + 1;
    next->phase_ta = fe->phase_ta || ta;
  } else if (fe->phase == window + 3) {
    next->log_amp = log_of(fe->amp);
    next->log_target = log_of(amp_target);
    next->phase = fe->phase + 1;
    next->phase_ta = fe->phase_ta || ta;
  } else if (fe->phase == window + 4) {
    flw_value_t expo = bound(fe->log_target - fe->log_amp + 32 * (5 + gain_win), -128, 63);
    if (!fe->phase_ta && !ta) {
      next->expo = expo;
      next->pending = vga_steps(expo);
    }
    next->phase = 0;
  }

  /* Hand-back steps arrive at the digital gain after the analog delay */
  if (!entry) {
    int due = fe->ring[(t - vga_delay - 1) & 31];
    if (fe->phase != window + 4) next->expo = bound(fe->expo - due, -128, 63);
    next->ring[t & 31] = 0;
  }

  if (!frozen && !inside && fe->pending != 0) {
    int step = fe->pending > 0 ? 1 : -1;
    if ((step > 0 && fe->vga == 255) || (step < 0 && fe->vga == 0)) {
      next->pending = 0;
    } else {
      next->vga = fe->vga + step;
      next->pending = fe->pending - step;
      next->ring[t & 31] = step;
    }
  } else if (mode == FLW_MODE_DATA && !frozen && fe->pending == 0 && !inside && !ta
             && eq->err_valid) {
    int32_t limit = 1 << (12 + 2 * trk_sel);
    flw_wide_t track = fe->track + eq->gain;
    if (track >= limit) {
      if (fe->vga > 0) next->vga = fe->vga - 1;
      track = 0;
    } else if (track <= -limit) {
      if (fe->vga < 255) next->vga = fe->vga + 1;
      track = 0;
    }
    next->track = track;
  }
  if (rfe->vga_load) next->vga = field(cfg->fe_cfg, 0, 8);

  /* Thermal asperity */
  if (!(cfg->ctrl & (1u << 9))) {
    next->lp = 0;
    next->bk = 0;
    next->flag = 0;
    next->guard = 0;
  } else {
    int64_t set_level = 8LL * field(cfg->ta_cfg, 0, 8);
    int64_t release_level = set_level >> field(cfg->ta_cfg, 16, 4);
    flw_wide_t deviation = (fe->valid_pipe & 2) ? fe->deviation : 0;
    next->lp = bound(fe->lp + deviation - level, -(1 << 17), (1 << 17) - 1);
    if (mode == FLW_MODE_IDLE || mode == FLW_MODE_HOLD) {
      next->bk = bound(fe->bk + deviation, -(1 << 21), (1 << 21) - 1);
    } else {
      next->bk = 0;
    }
    next->flag = magnitude(level) >= (fe->flag ? release_level : set_level);
    if (fe->flag && !next->flag) {
      next->guard = 8 * field(cfg->ta_cfg, 8, 8);
    } else if (fe->guard > 0) {
      next->guard = fe->guard - 1;
    }
  }
}

/* ============================================================================
 * Timing recovery
 * ========================================================================== */

static void kernel_weights(int64_t kappa, int *re, int *im)
{
  int k = ((int)((kappa >> 15) & 127) + 1) >> 1;
  int q = (k >> 4) & 3;
  int m = k & 15;
  switch (q) {
    case 0: *re = TONE_SINE[16 - m]; *im = -TONE_SINE[m]; break;
    case 1: *re = -TONE_SINE[m]; *im = -TONE_SINE[16 - m]; break;
    case 2: *re = -TONE_SINE[16 - m]; *im = TONE_SINE[m]; break;
    default: *re = TONE_SINE[m]; *im = TONE_SINE[16 - m]; break;
  }
}

#ifdef FLW_RFE_IMAGE
/* Kernel at twice the tone frequency, which a window's image term follows */
static void image_weights(int64_t kappa, int *re, int *im)
{
  int k = ((int)((kappa >> 15) & 127) + 1) >> 1;
  kernel_weights((int64_t)((2 * k) & 63) << 16, re, im);
}
#endif

/* Phase of one window for the CORDIC
 *
 * Measurement option, not in the RTL: with FLW_RFE_IMAGE the image of the
 * real tone is taken off each window first. A tone a cos(theta + p) gives
 * X = A + K conj(A), where K = G / (127 L) holds the window's own sum G of
 * image weights over its L samples. X - K conj(X) is A (1 - |K|^2), so its
 * phase is that of A. K is formed in floating point. */
static int window_phase(const itr_t *itr, int win)
{
  flw_wide_t x_i = itr->sum_i[win];
  flw_wide_t x_q = itr->sum_q[win];
#ifdef FLW_RFE_IMAGE
  if (itr->samples[win] > 0) {
    double scale = 127.0 * itr->samples[win];
    double k_i = itr->image_i[win] / scale;
    double k_q = itr->image_q[win] / scale;
    double y_i = (double)x_i - (k_i * (double)x_i + k_q * (double)x_q);
    double y_q = (double)x_q - (k_q * (double)x_i - k_i * (double)x_q);
    x_i = (flw_wide_t)floor(y_i);
    x_q = (flw_wide_t)floor(y_q);
  }
#endif
  return flw_rfe_cordic((int)scale_down(x_i, 256), (int)scale_down(x_q, 256));
}

#ifdef FLW_RFE_FLOAT
/* The sinc reaches past the three words of the Farrow filter into the
 * history, up to the newest word of the delay line and back to the word of
 * 58 edges before, which the 64 edges of history still hold */
static flw_value_t itr_interp(const itr_t *itr, int64_t t, const flw_value_t *x, int base, int64_t q)
{
  double window[FLW_SINC_TAPS];
  int64_t first = base - FLW_SINC_BEHIND + 1;
  (void)x;
  for (int i = 0; i < FLW_SINC_TAPS; i++) {
    int64_t j = first + i;
    const itr_in_t *word = &itr->hist[(t - SAMPLE_DELAY - 1 + floor_div(j, FLW_LANES)) & (HIST - 1)];
    window[i] = word->sample[j & (FLW_LANES - 1)];
  }
  return flw_rfe_sinc(window, (double)(q & ((1 << 22) - 1)) / 4194304.0);
}
#else
static flw_value_t itr_interp(const itr_t *itr, int64_t t, const flw_value_t *x, int base, int64_t q)
{
  (void)itr;
  (void)t;
  (void)base;
  return flw_rfe_interp(x, (int)((q >> 14) & 255));
}
#endif

/* Slip-runner probe, never set by the block's users: each sample counts in a
 * window by the share of its sample period [kappa, kappa + r) that lies in it,
 * so that a window's weight does not depend on where its edges fall between
 * samples */
static int acq_edge_probe;

static void acq_weigh_sample(itr_t *next, int64_t kappa, int64_t recip, int skip, int span, int len,
                             flw_value_t x)
{
  int64_t low[ACQ_WINDOWS] = {skip, skip + span, skip + ACQ_GAP, skip + ACQ_MID, skip + ACQ_END};
  int64_t high[ACQ_WINDOWS] = {skip + len, skip + span + len, skip + ACQ_GAP + ACQ_GAP_LEN,
                               skip + ACQ_MID + ACQ_LEN, skip + ACQ_END + ACQ_END_LEN};
  int windows = span == ACQ_SPAN ? ACQ_WINDOWS : 2;
  int re, im;
  kernel_weights(kappa, &re, &im);
  for (int w = 0; w < windows; w++) {
    int64_t from = kappa > (low[w] << 20) ? kappa : low[w] << 20;
    int64_t to = kappa + recip < (high[w] << 20) ? kappa + recip : high[w] << 20;
    int64_t share;
    if (to <= from) continue;
    share = floor_div((to - from) * 256, recip);
    next->sum_i[w] += scale_round((flw_wide_t)x * re * share, 256);
    next->sum_q[w] += scale_round((flw_wide_t)x * im * share, 256);
  }
}

static void itr_edge(const flw_rfe_t *rfe, itr_t *next)
{
  const itr_t *itr = &rfe->itr;
  const flw_rfe_cfg_t *cfg = &rfe->cfg;
  const fe_t *fe = &rfe->fe;
  int64_t t = rfe->edge;
  int64_t freq = cfg->zone_freq;
  int gear_length = GEAR_BASE << field(cfg->itr_cfg, 30, 2);
  int geared = itr->tracked >= gear_length;
  int kp_shift = field(cfg->itr_cfg, 0, 5) + (geared ? field(cfg->itr_cfg, 26, 2) : 0);
  int ki_shift = field(cfg->itr_cfg, 5, 5) + (geared ? field(cfg->itr_cfg, 28, 2) : 0);
  int skip = field(cfg->itr_cfg, 10, 8);
  int detector_offset = (int8_t)field(cfg->itr_cfg, 18, 8);
  int tap[3] = {(int8_t)field(cfg->itr_taps, 0, 8), (int8_t)field(cfg->itr_taps, 8, 8),
                (int8_t)field(cfg->itr_taps, 16, 8)};
  const itr_in_t *now, *before, *older;
  itr_in_t *in = &next->hist[t & (HIST - 1)];
  int64_t q[FLW_LANES + 1];
  int n = 0;
  int dentry, dmode, dhold;
  int mode = fe->mode_pipe[2];
  int64_t track = itr->track_freq;
  int64_t bit_gain = (track >> 16) & 255;
  int64_t w_next;
  int64_t step_in = 0;
  int tracking_write = 0;

  /* Undelayed input history */
  memcpy(in->sample, fe->s, sizeof(in->sample));
  in->valid = (fe->valid_pipe >> 2) & 1;
  in->mode = mode;
  in->hold = fe->hold_pipe[2];
  in->cont = fe->cont_pipe[2];

  /* Words sampled at t, t-1 and t-2 after the delay line */
  {
    static const itr_in_t zero = {{0}, 0, 0, 0, 0};
    now = t >= SAMPLE_DELAY ? &next->hist[(t - SAMPLE_DELAY) & (HIST - 1)] : &zero;
    before = t >= SAMPLE_DELAY + 1 ? &next->hist[(t - SAMPLE_DELAY - 1) & (HIST - 1)] : &zero;
    older = t >= SAMPLE_DELAY + 2 ? &next->hist[(t - SAMPLE_DELAY - 2) & (HIST - 1)] : &zero;
  }
  dmode = now->mode;
  dhold = now->hold;
  dentry = dmode == FLW_MODE_GAIN_ACQ && before->mode != FLW_MODE_GAIN_ACQ;

  /* A clear gives way to an error raised at the same edge */
  if (rfe->error_clear) next->error = 0;

  /* Phase accumulator */
  for (int k = 0; k <= FLW_LANES; k++) q[k] = itr->p + itr->table[k];
  while (n < FLW_LANES && q[n] < (8LL << 22)) n++;
  if (q[FLW_LANES] < (8LL << 22) || q[0] < -(2LL << 22)) next->error = 1;
  next->p = dentry ? 0 : q[n] - (8LL << 22);
  next->placed = itr->placed + n;
  next->cum[t & (HIST - 1)] = next->placed;

  /* Interpolator, outputs enter the gearbox five edges later */
  {
    itr_out_t *out = &next->pipe[(t + 5) & (PIPE - 1)];
    out->count = 0;
    if (older->valid && before->valid && now->valid) {
      flw_value_t window[3 * FLW_LANES];
      for (int i = 0; i < FLW_LANES; i++) {
        window[i] = older->sample[i];
        window[FLW_LANES + i] = before->sample[i];
        window[2 * FLW_LANES + i] = now->sample[i];
      }
      for (int k = 0; k < n; k++) {
        int m = (int)(q[k] >> 22);
        /* A base outside -2 to 7, left by the range error, selects by its low four bits */
        int base = ((m + 2) & 15) - 2;
        out->value[k] = base <= 7 ? itr_interp(next, t, &window[base - 6 + FLW_LANES], base, q[k]) : 0;
      }
      out->count = n;
    }
  }

  /* Gearbox */
  {
    const itr_out_t *arrive = &itr->pipe[t & (PIPE - 1)];
    int fill = itr->gear_fill;
    memcpy(next->gear, itr->gear, sizeof(next->gear));
    for (int k = 0; k < arrive->count; k++) next->gear[fill++] = arrive->value[k];
    next->word_valid = fill >= FLW_LANES;
    if (next->word_valid) {
      memcpy(next->word, next->gear, sizeof(next->word));
      memmove(next->gear, next->gear + FLW_LANES, (size_t)(fill - FLW_LANES) * sizeof(next->gear[0]));
      fill -= FLW_LANES;
    }
    next->gear_fill = fill;
  }

  /* A fragment's outputs are placed at the zone frequency from its delayed
   * entry on, whatever w was held before it */
  for (int k = 0; k <= FLW_LANES; k++)
    next->table[k] = dentry ? (int64_t)k * freq : (int64_t)k * itr->w + itr->delta;

  /* Reciprocal, a new one reaches the lane offsets 22 edges after a change */
  next->offset_recip = itr->recip;
  next->offset_ready = itr->recip_ready && freq == itr->divisor;
  if (freq != itr->divisor) {
    next->divisor = freq;
    next->recip_steps = RECIP_STEPS;
    next->recip_ready = 0;
  } else if (itr->recip_steps != 0) {
    next->recip_steps = itr->recip_steps - 1;
    if (itr->recip_steps == 1) {
      next->recip = (1LL << 42) / itr->divisor;
      next->recip_ready = 1;
    }
  }

  /* Acquisition DFT on the undelayed samples */
  next->acq_prev_mode = mode;
  if (mode == FLW_MODE_IDLE) {
    next->acq_active = 0;
    next->step1_edge = -1;
    next->refine_edge = -1;
  }
  if (mode == FLW_MODE_GAIN_ACQ && itr->acq_prev_mode != FLW_MODE_GAIN_ACQ) {
    next->acq_active = 1;
    next->acq_entry = t;
    next->acq_span = fe->cont_pipe[2] ? RESYNC_SPAN : ACQ_SPAN;
    next->kappa = 0;
    memset(next->sum_i, 0, sizeof(next->sum_i));
    memset(next->sum_q, 0, sizeof(next->sum_q));
#ifdef FLW_RFE_IMAGE
    memset(next->image_i, 0, sizeof(next->image_i));
    memset(next->image_q, 0, sizeof(next->image_q));
    memset(next->samples, 0, sizeof(next->samples));
#endif
    next->step1_edge = -1;
    if (!itr->offset_ready) next->error = 1;
    next->refine_edge = -1;
  }
  if (next->acq_active) {
    int64_t recip = itr->offset_recip;
    int valid = (fe->valid_pipe >> 2) & 1;
    int span = next->acq_span;
    int len = span == RESYNC_SPAN ? RESYNC_LEN : ACQ_LEN;
    for (int i = 0; i < FLW_LANES; i++) {
      int64_t kappa = next->kappa + i * recip;
      int64_t bit = kappa >> 20;
      int win = (bit >= skip && bit < skip + len) ? 0
                : ((bit >= skip + span && bit < skip + span + len) ? 1 : -1);
      if (span == ACQ_SPAN) {
        if (bit >= skip + ACQ_GAP && bit < skip + ACQ_GAP + ACQ_GAP_LEN) win = 2;
        if (bit >= skip + ACQ_MID && bit < skip + ACQ_MID + ACQ_LEN) win = 3;
        if (bit >= skip + ACQ_END && bit < skip + ACQ_END + ACQ_END_LEN) win = 4;
      }
      if (acq_edge_probe) {
        acq_weigh_sample(next, kappa, recip, skip, span, len, valid ? fe->s[i] : 0);
      } else if (win >= 0) {
        int re, im;
        flw_value_t x = valid ? fe->s[i] : 0;
        kernel_weights(kappa, &re, &im);
        next->sum_i[win] += x * re;
        next->sum_q[win] += x * im;
#ifdef FLW_RFE_IMAGE
        image_weights(kappa, &re, &im);
        next->image_i[win] += re;
        next->image_q[win] += im;
        next->samples[win]++;
#endif
      }
    }
    {
      int64_t before_bits = next->kappa >> 20;
      next->kappa += 8 * recip;
      if (span == ACQ_SPAN && before_bits < skip + ACQ_MID + ACQ_LEN
          && (next->kappa >> 20) >= skip + ACQ_MID + ACQ_LEN)
        next->e4 = window_phase(next, 3);
      if (before_bits < skip + span + len && (next->kappa >> 20) >= skip + span + len) {
        next->e1 = window_phase(next, 0);
        next->e2 = window_phase(next, 1);
        /* step 1 waits for the grid restart to count its first edge */
        next->step1_edge = t + 10 > next->acq_entry + 18 ? t + 10 : next->acq_entry + 18;
        if (span != ACQ_SPAN) next->acq_active = 0;
      } else if ((next->kappa >> 20) >= skip + ACQ_GAP + ACQ_GAP_LEN) {
        /* window 5 ended earlier, so its phase is ready by now */
        next->acq_active = 0;
        next->e3 = window_phase(next, 2);
        next->e5 = window_phase(next, 4);
        next->refine_edge = t + 10;
      }
    }
  }

  /* Acquisition load, steps 1 to 3 */
  if (itr->step1_edge >= 0 && t == itr->step1_edge) {
    int64_t j_count = itr->cum[(t - 2) & (HIST - 1)] - itr->cum[(itr->acq_entry + 16) & (HIST - 1)];
    int64_t n_last = itr->cum[(t - 1) & (HIST - 1)] - itr->cum[(t - 2) & (HIST - 1)];
    next->drift = wrap8(itr->e2 - itr->e1);
    if (itr->acq_span == ACQ_SPAN && flw_rfe_drift_aliased(itr->e1, itr->e4, itr->e2)) next->error = 1;
    int len = itr->acq_span == RESYNC_SPAN ? RESYNC_LEN : ACQ_LEN;
    next->index_m = (int)clamp64(j_count + 5 * n_last - skip - itr->acq_span - len / 2, -128, 127);
  }
  if (itr->step1_edge >= 0 && t == itr->step1_edge + 1) {
    int load_offset = (int8_t)field(cfg->itr_taps, 24, 8);
    next->phase_f = wrap8(itr->e2 + (int)floor_div((int64_t)itr->drift * itr->index_m, itr->acq_span)
                          - load_offset);
  }

  /* Refinement, steps R1 to R3; R3 only holds what R2 formed */
  if (itr->refine_edge >= 0 && t == itr->refine_edge) {
    int64_t j_count = itr->cum[(t - 2) & (HIST - 1)] - itr->cum[(itr->acq_entry + 16) & (HIST - 1)];
    int64_t n_last = itr->cum[(t - 1) & (HIST - 1)] - itr->cum[(t - 2) & (HIST - 1)];
    flw_rfe_residuals(itr->e2, itr->e3, itr->e4, itr->e5, itr->drift, next->residual);
    next->index_m = (int)clamp64(j_count + 6 * n_last - skip - ACQ_SPAN - ACQ_LEN / 2, -128, 127);
  }
  if (itr->refine_edge >= 0 && t == itr->refine_edge + 1) {
    flw_rfe_refine(itr->residual, itr->index_m, (int)((itr->w >> 16) & 255), &next->phase_r,
                   &next->refine_freq);
  }

  /* Pre-filter and slicer on the outputs registered at the edge before */
  {
    const itr_out_t *arrive = &itr->pipe[t & (PIPE - 1)];
    flw_value_t x1 = itr->x1;
    flw_value_t x2 = itr->x2;
    next->f_count = arrive->count;
    for (int k = 0; k < FLW_LANES; k++) next->f[k] = 0;
    for (int k = 0; k < arrive->count; k++) {
      flw_value_t x = arrive->value[k];
      next->f[k] = (flw_value_t)scale_down(
          (flw_wide_t)tap[0] * x + (flw_wide_t)tap[1] * x1 + (flw_wide_t)tap[2] * x2, 32);
      x2 = x1;
      x1 = x;
    }
    next->x1 = x1;
    next->x2 = x2;
  }

  /* Mueller-Muller lane terms */
  {
    flw_value_t f_last = itr->f_last;
    int a_last = itr->a_last;
    next->term_count = itr->f_count;
    for (int k = 0; k < FLW_LANES; k++) next->term[k] = 0;
    for (int k = 0; k < itr->f_count; k++) {
      flw_value_t f = itr->f[k];
      int a = f >= 0 ? 1 : -1;
      next->term[k] = a_last * f - a * f_last + detector_offset;
      f_last = f;
      a_last = a;
    }
    next->f_last = f_last;
    next->a_last = a_last;
  }

  /* Z, Z b and R */
  next->z_count = itr->term_count;
  next->z = 0;
  for (int k = 0; k < FLW_LANES; k++) next->z += itr->term[k];
  next->zb_count = itr->z_count;
  next->zb = itr->z * bit_gain;
  next->r_count = itr->zb_count;
  next->r = itr->zb * (1LL << GAIN_SHIFT) - itr->step_sum;

  tracking_write = itr->r_count > 0 && itr->acq_done && itr->settle >= TRACK_SETTLE && !dhold
                   && (dmode == FLW_MODE_TIMING_ACQ || dmode == FLW_MODE_SYNC_SEARCH
                       || dmode == FLW_MODE_DATA);

  /* Loop writes */
  next->delta = 0;
  if (dentry && now->cont) next->w_held = itr->w;
  if (dentry) next->track_freq = freq;
  if (dmode == FLW_MODE_IDLE || dentry) {
    next->w = freq;
  } else if (itr->step1_edge >= 0 && t == itr->step1_edge + 2) {
    int64_t w8 = (itr->w >> 16) & 255;
    if (itr->acq_span == RESYNC_SPAN)
      next->w = clamp64(itr->w_held, track - 65536, track + 65536);
    else
      next->w = clamp64(itr->w - (256 / itr->acq_span) * itr->drift * w8, track - 65536, track + 65536);
    next->delta = -256 * itr->phase_f * w8;
    next->step1_edge = -1;
  } else if (itr->refine_edge >= 0 && t == itr->refine_edge + 3) {
    int64_t w8 = (itr->w >> 16) & 255;
    next->w = clamp64(itr->w - itr->refine_freq, track - 65536, track + 65536);
    next->delta = -256 * itr->phase_r * w8;
    next->refine_edge = -1;
  } else if (tracking_write) {
    int64_t step = whole(bound(scale_down(itr->r - itr->steps[0], 1LL << kp_shift), -(1LL << 21),
                               1LL << 21));
    next->delta = step;
    step_in = step;
    if (itr->tracked < gear_length) next->tracked = itr->tracked + itr->r_count;
    w_next = itr->w + whole(scale_down(itr->r, 1LL << ki_shift));
    if (w_next < track - 65536 || w_next > track + 65536) next->error = 1;
    next->w = clamp64(w_next, track - 65536, track + 65536);
  }

  /* Steps still on their way to the detector output */
  next->step_sum = itr->step_sum + step_in - itr->steps[PREDICT_LAG - 1];
  memmove(&next->steps[1], &itr->steps[0], (PREDICT_LAG - 1) * sizeof(next->steps[0]));
  next->steps[0] = step_in;

  if (itr->step1_edge >= 0 && t == itr->step1_edge + 2) {
    next->acq_done = 1;
    next->settle = 0;
    next->tracked = 0;
  } else if (dentry || dmode == FLW_MODE_IDLE) {
    next->acq_done = 0;
  } else if (itr->acq_done && itr->settle < TRACK_SETTLE) {
    next->settle = itr->settle + 1;
  }
}

/* ============================================================================
 * Equalizer
 * ========================================================================== */

static void eq_edge(const flw_rfe_t *rfe, eq_t *next)
{
  const eq_t *eq = &rfe->eq;
  const itr_t *itr = &rfe->itr;
  int64_t t = rfe->edge;
  const eq_stage_t *word = &eq->word_pipe[t & (PIPE - 1)];
  const eq_stage_t *err = &eq->err_pipe[t & (PIPE - 1)];

  next->word_valid = word->valid;
  if (word->valid) next->word = word->out;
  next->err_valid = err->valid;
  if (err->valid) {
    next->base = err->out.base;
    next->gain = err->out.gain;
  }
  next->word_pipe[t & (PIPE - 1)].valid = 0;
  next->err_pipe[t & (PIPE - 1)].valid = 0;

  if (itr->word_valid) {
    flw_eq_out_t out;
    flw_eq_word(&next->eq, itr->word, &out);
    next->word_pipe[(t + 4) & (PIPE - 1)].valid = 1;
    next->word_pipe[(t + 4) & (PIPE - 1)].out = out;
    next->err_pipe[(t + 6) & (PIPE - 1)].valid = 1;
    next->err_pipe[(t + 6) & (PIPE - 1)].out = out;
  }
}

/* ============================================================================
 * Sync: mode sequencer and capture
 * ========================================================================== */

static int mark_distance(const flw_rfe_t *rfe, int64_t end, uint16_t mark)
{
  unsigned window = 0;
  for (int i = 15; i >= 0; i--) {
    int64_t k = end - i;
    int bit = k >= 0 ? rfe->bits[k & (STREAM - 1)] : 0;
    window = (window << 1) | (unsigned)bit;
  }
  return popcount16(window ^ mark);
}

static void sector_end(flw_rfe_t *rfe, sync_t *next, int64_t t, int kind, int flags)
{
  int start = 0;
  int len = 0;
  if (next->ta_seen) {
    start = next->erase_start;
    len = next->erase_end - next->erase_start;
    flags |= FLW_EVF_TA;
  }
  push_event(rfe, t + 2, kind, next->sector.tag, next->flags | flags, start, len);
  next->state = CAP_IDLE;
}

static void sync_capture_data(flw_rfe_t *rfe, sync_t *next, int64_t t);

/* Outcome of a delayed gate fall in a data field, once its words are taken */
static void capture_fall(flw_rfe_t *rfe, sync_t *next, int64_t t, int mode)
{
  next->drain = 0;
  next->drain_due = 0;
  if (next->state == CAP_DATA) {
    if (next->frag_words != 0 && mode == FLW_MODE_HOLD) {
      next->state = CAP_WAIT;
    } else {
      sector_end(rfe, next, t, FLW_EVT_NO_DATA, FLW_EVF_TRUNCATED);
    }
  } else if (next->state == CAP_POST) {
    sector_end(rfe, next, t, FLW_EVT_DATA_END, FLW_EVF_CYCLE_SLIP);
  }
}

static void sync_edge(flw_rfe_t *rfe, sync_t *next, int gate, const frag_in_t *frag)
{
  const sync_t *sync = &rfe->sync;
  const flw_rfe_cfg_t *cfg = &rfe->cfg;
  const eq_t *eq = &rfe->eq;
  int64_t t = rfe->edge;
  int sync_thr = field(cfg->sync_cfg, 0, 4);
  int resync_thr = field(cfg->sync_cfg, 8, 4);
  int ta_back = field(cfg->sync_cfg, 16, 8);
  int ta_fwd = field(cfg->sync_cfg, 24, 8);
  int edge_of_gate = gate && !sync->gate_prev && !sync->ignore;
  int pending = sync->taken_valid && sync->taken_len != 0 && sync->taken_tag == frag->tag;
  int rise = edge_of_gate && (!frag->cont || pending);
  int fall = !gate && sync->gate_prev && !sync->ignore;
  int64_t since = sync->rise_edge >= 0 ? t + 1 - sync->rise_edge : 0;
  int dmode, dprev;
  int64_t delay = cfg->track_delay;

  /* The capture side still works on the earlier fragment for a while after
   * a rise, and its results must not change the new fragment's mode */
  int quiet = sync->rise_edge >= 0 && since >= 2 && since <= delay + 1;

  /* Mode sequencer; a continuation of no pending sector is ignored with its gate */
  next->gate_prev = gate;
  if (t == 0) next->ignore = gate;
  if (!gate) next->ignore = 0;
  if (edge_of_gate && !rise) next->ignore = 1;
  next->mode_hist[t & (HIST - 1)] = sync->mode;
  next->hold_hist[t & (HIST - 1)] = sync->hold;
  if (rise) {
    next->mode = FLW_MODE_GAIN_ACQ;
    next->cont = frag->cont;
    next->count = 1;
    next->frag = *frag;
    next->length = (int)(cfg->zone_freq >> (frag->cont ? 20 : 19));
    next->data_mode_edge = -1;
    next->rise_edge = t;
    next->taken_valid = 1;
    next->taken_tag = frag->tag;
    next->taken_len = frag->len;
    if (sync->queue_count < FRAG_QUEUE) {
      next->queue[(sync->queue_head + sync->queue_count) % FRAG_QUEUE] = *frag;
      next->queue_count = sync->queue_count + 1;
    }
    if (!frag->cont) push_event(rfe, t + 1, FLW_EVT_ANNOUNCE, frag->tag, 0, 0, 0);
  } else if (fall) {
    next->mode = sync->frag.len != 0 ? FLW_MODE_HOLD : FLW_MODE_IDLE;
    next->data_mode_edge = -1;
  } else if (sync->mode == FLW_MODE_GAIN_ACQ || sync->mode == FLW_MODE_TIMING_ACQ
             || sync->mode == FLW_MODE_SYNC_SEARCH) {
    int count = sync->count + 1;
    next->count = count;
    next->mode = count <= sync->length ? FLW_MODE_GAIN_ACQ
                 : (count <= 2 * sync->length ? FLW_MODE_TIMING_ACQ : FLW_MODE_SYNC_SEARCH);
    if (next->mode == FLW_MODE_SYNC_SEARCH && sync->data_mode_edge >= 0
        && t + 1 >= sync->data_mode_edge) {
      if (!quiet) next->mode = FLW_MODE_DATA;
      next->data_mode_edge = -1;
    } else if (sync->mode == FLW_MODE_SYNC_SEARCH && t + 1 == sync->hold_mode_edge && !quiet) {
      /* Search ended without a mark under the gate */
      next->mode = FLW_MODE_HOLD;
    }
  } else if (sync->mode == FLW_MODE_DATA && t + 1 == sync->end_mode_edge && !quiet) {
    /* Gate held past the fragment's data */
    next->mode = sync->frag.len != 0 ? FLW_MODE_HOLD : FLW_MODE_IDLE;
  }
  next->hold = next->mode == FLW_MODE_HOLD || fe_ta(&rfe->fe);

  /* Capture side, in the time of the equalized words */
  dmode = t >= delay ? sync->mode_hist[(t - delay) & (HIST - 1)] : FLW_MODE_IDLE;
  dprev = t >= delay + 1 ? sync->mode_hist[(t - delay - 1) & (HIST - 1)] : FLW_MODE_IDLE;
  if (next->drain_due
      || (next->drain != 0 && dmode == FLW_MODE_GAIN_ACQ && dprev != FLW_MODE_GAIN_ACQ)) {
    capture_fall(rfe, next, t, next->drain_mode);
  }
  if (dmode == FLW_MODE_GAIN_ACQ && dprev != FLW_MODE_GAIN_ACQ && sync->queue_count > 0) {
    frag_in_t taken = sync->queue[sync->queue_head];
    next->queue_head = (sync->queue_head + 1) % FRAG_QUEUE;
    next->queue_count = next->queue_count - 1;
    if (!taken.cont) {
      if (next->state == CAP_WAIT) sector_end(rfe, next, t, FLW_EVT_NO_DATA, FLW_EVF_TRUNCATED);
      next->state = CAP_SEARCH;
      next->sector = taken;
      next->flags = 0;
      next->data_words = 0;
      next->ta_seen = 0;
      next->frag_words = taken.len / 8;
      next->next_row = 0;
    } else if (next->state == CAP_WAIT && taken.tag == next->sector.tag) {
      next->state = CAP_SEARCH;
      next->flags |= FLW_EVF_SPLIT;
      next->frag_words = taken.len / 8;
    }
    /* The search window counts the words after the delayed rise */
    next->words = eq->word_valid ? -1 : 0;
  } else if ((dmode == FLW_MODE_IDLE || dmode == FLW_MODE_HOLD)
             && !(dprev == FLW_MODE_IDLE || dprev == FLW_MODE_HOLD)) {
    if (next->state == CAP_SEARCH) {
      if (next->flags & FLW_EVF_SPLIT)
        sector_end(rfe, next, t, FLW_EVT_NO_DATA, FLW_EVF_TRUNCATED);
      else
        sector_end(rfe, next, t, FLW_EVT_NO_DATA, FLW_EVF_NO_SYNC);
    } else if (next->state == CAP_DATA) {
      /* The last data word needs samples from after its last bit */
      next->drain = 3;
      next->drain_mode = dmode;
    } else if (next->state == CAP_POST) {
      sector_end(rfe, next, t, FLW_EVT_DATA_END, FLW_EVF_CYCLE_SLIP);
    }
  }

  /* Erasure span in ADC time */
  if (rfe->fe.flag || rfe->fe.guard != 0) {
    if (next->state == CAP_SEARCH || next->state == CAP_DATA || next->state == CAP_POST) {
      int p = 8 * next->data_words;
      int lo = p - 8 * ta_back;
      int hi = p + 8 * ta_fwd;
      lo = lo < 0 ? 0 : lo;
      hi = hi > FLW_N_BITS ? FLW_N_BITS : hi;
      if (!next->ta_seen) {
        next->erase_start = lo;
        next->erase_end = hi;
        next->ta_seen = 1;
      } else if (hi > next->erase_end) {
        next->erase_end = hi;
      }
    }
  }
  if (!eq->word_valid) return;

  /* Stream of decisions and samples */
  {
    int64_t base = next->stream_bits;
    int armed = dmode == FLW_MODE_TIMING_ACQ || dmode == FLW_MODE_SYNC_SEARCH
                || dmode == FLW_MODE_DATA;
    int sync_limit = dmode == FLW_MODE_TIMING_ACQ ? 0 : sync_thr;
    for (int i = 0; i < FLW_LANES; i++) {
      rfe->bits[(base + i) & (STREAM - 1)] = (uint8_t)eq->word.decision[i];
      rfe->samples[(base + i) & (STREAM - 1)] = (flw_sample_t)eq->word.q[i];
    }
    next->stream_bits = base + FLW_LANES;

    if (next->state == CAP_SEARCH) {
      int found = 0;
      next->words++;
      if (armed) {
        for (int i = 0; i < FLW_LANES && !found; i++) {
          int64_t end = base + i;
          if (next->flags & FLW_EVF_SPLIT) {
            if (mark_distance(rfe, end, MARK_RESYNC) <= resync_thr) {
              next->first_bit = end + 1;
              found = 1;
            }
          } else if (mark_distance(rfe, end, MARK_SM1) <= sync_limit) {
            next->first_bit = end + 49;
            found = 1;
          } else if (mark_distance(rfe, end, MARK_SM2) <= sync_limit) {
            next->first_bit = end + 1;
            next->flags |= FLW_EVF_SM1_MISSED;
            found = 1;
          }
        }
      }
      if (found) {
        next->state = CAP_DATA;
        next->frag_base = next->data_words;
        if (!(next->flags & FLW_EVF_SPLIT))
          push_event(rfe, t + 2, FLW_EVT_DATA_START, next->sector.tag, next->flags, 0, 0);
        next->data_mode_edge = t + cfg->data_lag;
      } else if (next->words >= SEARCH_WORDS) {
        if (next->flags & FLW_EVF_SPLIT)
          sector_end(rfe, next, t, FLW_EVT_NO_DATA, FLW_EVF_TRUNCATED);
        else
          sector_end(rfe, next, t, FLW_EVT_NO_DATA, FLW_EVF_NO_SYNC);
        next->hold_mode_edge = t + cfg->data_lag;
      }
    }
  }
  sync_capture_data(rfe, next, t);

  /* Words taken after a delayed fall; the postamble is not among them */
  if (next->drain != 0) {
    if (next->state == CAP_POST) {
      next->drain_due = 1;
    } else if (next->state != CAP_DATA) {
      next->drain = 0;
    } else if (--next->drain == 0) {
      next->drain_due = 1;
    }
  }
}

/* Data words of the current fragment that are complete with the stream so far */
static void sync_capture_data(flw_rfe_t *rfe, sync_t *next, int64_t t)
{
  int64_t arrived = next->stream_bits / FLW_LANES;  /* stream words so far */
  int sync_thr = field(rfe->cfg.sync_cfg, 0, 4);

  if (next->state == CAP_DATA) {
    while (next->data_words < DATA_WORDS) {
      int64_t local = next->data_words - next->frag_base;
      int64_t first = next->first_bit + 8 * local;
      if (arrived < first / FLW_LANES + 2) break;
      for (int i = 0; i < FLW_LANES; i++)
        rfe->data[8 * next->data_words + i] = rfe->samples[(first + i) & (STREAM - 1)];
      next->data_words++;
      if (next->data_words % 32 == 0) {
        int row = next->data_words / 32 - 1;
        push_row(rfe, t + 2, row, &rfe->data[FLW_ROW_SAMPLES * row]);
      }
      if (next->frag_words != 0 && next->data_words - next->frag_base == next->frag_words) {
        next->state = CAP_WAIT;
        next->end_mode_edge = t + rfe->cfg.data_lag;
        break;
      }
    }
    if (next->data_words == DATA_WORDS) {
      next->post_bit = next->first_bit + 8 * (DATA_WORDS - next->frag_base);
      next->state = CAP_POST;
    }
  }
  /* The postamble is taken as two more data words, each complete with the
   * stream word after the one holding its first bit */
  if (next->state == CAP_POST
      && next->stream_bits >= (next->post_bit / FLW_LANES + 3) * FLW_LANES) {
    int flags = mark_distance(rfe, next->post_bit + 15, MARK_POST) > sync_thr ? FLW_EVF_CYCLE_SLIP : 0;
    sector_end(rfe, next, t, FLW_EVT_DATA_END, flags);
    next->end_mode_edge = t + rfe->cfg.data_lag;
  }
}

/* ============================================================================
 * Clock edge
 * ========================================================================== */

void flw_rfe_edge(flw_rfe_t *rfe, const int adc[FLW_LANES], int read_gate, int tag,
                  uint64_t lba, int cont, int len)
{
  fe_t fe;
  itr_t itr;
  eq_t eq;
  sync_t sync;
  frag_in_t frag;

  frag.tag = tag;
  frag.lba = lba;
  frag.cont = cont;
  frag.len = len;

  fe = rfe->fe;
  itr = rfe->itr;
  eq = rfe->eq;
  sync = rfe->sync;

  fe_edge(rfe, &fe, adc);
  itr_edge(rfe, &itr);
  eq_edge(rfe, &eq);
  sync_edge(rfe, &sync, read_gate, &frag);

  rfe->fe = fe;
  rfe->itr = itr;
  rfe->eq = eq;
  rfe->sync = sync;
  rfe->error_clear = 0;
  rfe->vga_load = 0;
  rfe->edge++;
}
