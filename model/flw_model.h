/* =============================================================================
 * flw_model.h : bit-exact reference model
 * ========================================================================== */

#ifndef FLW_MODEL_H
#define FLW_MODEL_H

#include <stddef.h>
#include <stdint.h>

#include "flw_wr_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Read path: LLR fields and samples
 * ========================================================================== */

/* FLW_FLOAT builds the floating-point reference. Its samples, metrics and
 * LLRs are real-valued, with every rounding and saturation removed. */
#ifdef FLW_FLOAT
typedef float flw_sample_t;
typedef struct {
  uint8_t hard;
  float value;
} flw_field_t;
#define FLW_FLOAT_ITERATIONS 50
#else
typedef int8_t flw_sample_t;  /* equalized sample, signed 6 bits */
typedef uint8_t flw_field_t;  /* LLR field, bit 4 hard decision */
#endif

/* FLW_RFE_FLOAT, only together with FLW_FLOAT, builds the front end and the
 * equalizer in floating point too. Their values keep the units of the
 * fixed-point words. */
#ifdef FLW_RFE_FLOAT
#ifndef FLW_FLOAT
#error "FLW_RFE_FLOAT needs FLW_FLOAT"
#endif
typedef double flw_value_t;
typedef double flw_wide_t;
typedef double flw_power_t;
#else
typedef int flw_value_t;
typedef int64_t flw_wide_t;
typedef uint32_t flw_power_t;
#endif

#define FLW_SEG_BITS     4608
#define FLW_ENGINES      8
#define FLW_WIN_BITS     64
#define FLW_PATTERNS     16
#define FLW_SECTOR_BEATS 1054

/* ============================================================================
 * Code tables
 * ========================================================================== */

/* Loads H of the code tables into the encoder, returns 0 on success */
int flw_code_load(void);

/* Position of a column in the schedule part of a layer, -1 without one */
int flw_code_position(int layer, int column);

int flw_code_edges(void);
int flw_code_layer_start_of(int layer);
int flw_code_layer_length_of(int layer);
void flw_code_edge(int index, int *layer, int *column, int *shift);

/* Layers and shifts of a column in group order, returns the weight */
int flw_code_column(int column, int layers[3], int shifts[3]);

/* ============================================================================
 * Detector
 * ========================================================================== */

typedef struct {
  int g1;                    /* target taps, signed Q2.5 */
  int g2;
  int p1[FLW_PATTERNS];      /* predictor taps, signed Q1.6 */
  int p2[FLW_PATTERNS];
  int scale[FLW_PATTERNS];   /* inverse-variance scale, unsigned Q2.6 */
  int bias[FLW_PATTERNS];
  int k_ext;                 /* DET_CFG fields */
  int k_ap;
  int k_dec;
  int later;                 /* a-priori from the decoder form */
  int erase_start;           /* span of data bits, empty when erase_len is 0 */
  int erase_len;
} flw_det_cfg_t;

/* One pass over a sector, rewrites every field in channel form */
void flw_det_pass(const flw_det_cfg_t *cfg, const flw_sample_t samples[FLW_N_BITS],
                  flw_field_t llr[FLW_N_BITS]);

/* ============================================================================
 * Decoder
 * ========================================================================== */

typedef struct {
  int syndrome_zero;
  int iterations;   /* iterations begun */
  int changed;      /* hard decisions that differ from the fields read */
  int layers;       /* layers processed */
  int circulants;   /* N_e, circulants processed */
} flw_ldpc_result_t;

/* One round on channel-form fields, rewrites every field in decoder form.
 * alpha is the 3-bit normalization input (0 for no scaling), stop_cycle the
 * first cycle after i_start with i_stop high, 0 for none. */
void flw_ldpc_round(int iter_limit, int alpha, int stop_cycle, flw_field_t llr[FLW_N_BITS],
                    flw_ldpc_result_t *result);

/* Cycle of o_done after i_start for a round of the given circulants */
int flw_ldpc_done_cycle(int circulants);

/* ============================================================================
 * Read formatter
 * ========================================================================== */

/* Status word fields, bit positions of status_t */
#define FLW_STATUS_RESULT_MASK   0x3ULL
#define FLW_STATUS_CRC_OK        (1ULL << 2)
#define FLW_STATUS_SYNDROME_ZERO (1ULL << 3)
#define FLW_STATUS_PASSES_SHIFT  11
#define FLW_STATUS_FORCED        (1ULL << 18)
#define FLW_STATUS_CHANGED_SHIFT 56

enum { FLW_RESULT_CLEAN, FLW_RESULT_CORRECTED, FLW_RESULT_FAILED, FLW_RESULT_NO_DATA };

/* Payload beats (TDATA) and the final status of one sector. The command's
 * status supplies every field except crc_ok and result. Returns the number
 * of beats, 1 for a status-only packet with a zero beat. */
int flw_fmt_sector(const flw_field_t llr[FLW_N_BITS], uint64_t lba, int has_data,
                   uint64_t status_in, uint32_t beats[FLW_SECTOR_BEATS], uint64_t *status_out);

/* ============================================================================
 * Equalizer
 * ========================================================================== */

#define FLW_LANES   8
#define FLW_EQ_TAPS 16

typedef struct {
  flw_value_t taps[FLW_EQ_TAPS];  /* signed Q1.6 */
  flw_value_t g1;                 /* target, signed Q2.5 */
  flw_value_t g2;
  flw_value_t history[FLW_EQ_TAPS];
  int a1;                         /* last two decisions as NRZ */
  int a2;
  flw_power_t mse;                /* saturating squared-error sum */
} flw_eq_t;

typedef struct {
  flw_value_t y[FLW_LANES];       /* full precision, 32 per NRZ unit */
  flw_value_t q[FLW_LANES];       /* slot sample, 8 per NRZ unit */
  int decision[FLW_LANES];
  flw_value_t ideal[FLW_LANES];
  flw_value_t base;               /* error sums of the word */
  flw_value_t gain;
  flw_power_t square;             /* squared error of the word */
} flw_eq_out_t;

/* State after reset; taps and target are set by the caller */
void flw_eq_reset(flw_eq_t *eq);

/* One valid baud-rate word, lane 0 first */
void flw_eq_word(flw_eq_t *eq, const flw_value_t x[FLW_LANES], flw_eq_out_t *out);

/* Adds a word's squared error in MODE_DATA */
void flw_eq_mse_add(flw_eq_t *eq, flw_power_t square);

/* ============================================================================
 * Plant
 * ========================================================================== */

typedef struct {
  uint64_t state;
} flw_rng_t;

void flw_rng_seed(flw_rng_t *rng, uint64_t seed);
uint64_t flw_rng_next(flw_rng_t *rng);
double flw_rng_gauss(flw_rng_t *rng);

/* Equalized samples of an NRZ sequence: erf transitions at pw50 (in bit
 * periods), sampled on the bit boundaries, scaled to the monic target, with
 * AWGN of sigma in NRZ units. The fixed build rounds to 6 bits. */
void flw_plant_samples(const uint8_t bits[FLW_N_BITS], double pw50, double sigma,
                       flw_rng_t *rng, flw_sample_t samples[FLW_N_BITS]);

/* Sigma of the plant above at an SNR of 20 log10(h(0) / sigma) */
double flw_plant_sigma(double snr_db);

/* Target and predictor set for white noise of sigma on the plant above */
void flw_plant_det_cfg(double pw50, double sigma, flw_det_cfg_t *cfg);

/* Random payload, its codeword and its samples */
int flw_plant_sector(flw_rng_t *rng, uint64_t lba, double pw50, double sigma,
                     uint8_t payload[FLW_PAYLOAD_BYTES], uint8_t codeword[FLW_N_BITS],
                     flw_sample_t samples[FLW_N_BITS]);

/* Track of NRZ bits read by a head at any instant: erf transitions at the
 * cell boundaries, erased outside the bits, and Gaussian noise of sigma (in
 * NRZ units) band-limited to half the bit rate, drawn for FLW_TRACK_LEAD
 * bit periods on either side */
#define FLW_TRACK_LEAD 1024

typedef struct {
  const uint8_t *bits;
  int count;
  double pw50;
  double *noise;
  double *shift;  /* transition shift of each cell, NULL without jitter */
  double asperity_start;
  double asperity_amplitude;  /* 0 without a thermal asperity */
  double asperity_decay;
} flw_track_t;

int flw_track_init(flw_track_t *track, const uint8_t *bits, int count, double pw50, double sigma,
                   flw_rng_t *rng);
/* Gaussian shift of rms jitter (bit periods) for every transition */
int flw_track_jitter(flw_track_t *track, double jitter, flw_rng_t *rng);
void flw_track_free(flw_track_t *track);
double flw_track_read(const flw_track_t *track, double t);

/* Another read of a written track: new noise values, the same bits and
 * transition shifts, and no thermal asperity until one is set */
void flw_track_reread(flw_track_t *track, double sigma, flw_rng_t *rng);

/* Thermal-asperity pop of the read, amplitude A e^(-(t - start) / decay)
 * from start on, in NRZ units and bit periods */
void flw_track_asperity(flw_track_t *track, double start, double amplitude, double decay);

/* Main tap h(0) of the bit response, the signal of the SNR */
double flw_plant_main_tap(double pw50);

/* Noise power at the bit centres per unit of jitter variance, random data */
double flw_plant_jitter_gain(double pw50);

/* Track of the testbench's media read through its analog front end: erf
 * transitions with precompensation, jitter and NLTS, noise band-limited to
 * half the bit rate at an SNR on h(0), VGA, CTLE and a 6-bit ADC */
typedef struct flw_media flw_media_t;

flw_media_t *flw_media_new(long bits, double pw50, double snr_db, double jitter, double nlts,
                           uint64_t seed);
void flw_media_free(flw_media_t *media);
double flw_media_uniform(flw_media_t *media);
void flw_media_write(flw_media_t *media, long start, const uint8_t *bits, long count,
                     unsigned precomp);
/* Head at a random phase within one sample after position, in write bit periods */
void flw_media_start_read(flw_media_t *media, double position, double samples_per_bit,
                          double offset);
double flw_media_position(const flw_media_t *media);
double flw_media_step(const flw_media_t *media);
/* Eight ADC samples at the VGA and CTLE codes of the cycle */
void flw_media_adc(flw_media_t *media, int vga, int ctle, int adc[FLW_LANES]);
/* Noise of each bit period drawn from the key and its track position, so that
 * a read started elsewhere meets the same noise, and not from the media's draws */
void flw_media_tie_noise(flw_media_t *media, uint64_t key);
/* Analog gain and CTLE memory as at the start of a read, the head left in place */
void flw_media_restart_analog(flw_media_t *media);

/* ============================================================================
 * Multi-read averaging
 * ========================================================================== */

#define FLW_AVG_ROWS      144
#define FLW_AVG_ROW_BITS  256
#define FLW_AVG_MAX_READS 31

/* Sum of every position and count of every row; the sum is never cleared,
 * because a row whose count is 0 takes the new samples as its sum */
typedef struct {
  int16_t sum[FLW_AVG_ROWS][FLW_AVG_ROW_BITS];
  uint8_t count[FLW_AVG_ROWS];
  int reads;
} flw_avg_t;

/* Reciprocal table indexed by the count, entry 0 unused */
extern const uint8_t flw_avg_mantissa[FLW_AVG_MAX_READS + 1];
extern const uint8_t flw_avg_shift[FLW_AVG_MAX_READS + 1];

/* Counts and reads to 0, the sum untouched */
void flw_avg_reset(flw_avg_t *a);

/* Rounded average of a sum over count reads, clamped to a 6-bit sample */
int flw_avg_value(int sum, int count);

/* Merges one read in place: samples in are the read's rows, out the
 * averages. The span is in data bits, [span_lo, span_hi], with span_lo >
 * span_hi for none. Returns the rows rejected by the sign check, or -1
 * without a merge when 31 reads are merged already. The span handed to the
 * detector comes back through the pointers. */
int flw_avg_merge(flw_avg_t *a, int8_t samples[FLW_AVG_ROWS][FLW_AVG_ROW_BITS], int span_lo,
                  int span_hi, int sign_limit, int *new_span_lo, int *new_span_hi);

/* One row of a merge, rows taken in order. Returns 1 when the row was
 * rejected. Leaves the read count alone. */
int flw_avg_merge_row(flw_avg_t *a, int row, int8_t samples[FLW_AVG_ROW_BITS], int span_lo,
                      int span_hi, int sign_limit);

/* Span of the read within the rows whose count is 0 */
void flw_avg_new_span(const flw_avg_t *a, int span_lo, int span_hi, int *new_span_lo,
                      int *new_span_hi);

/* DPI-C calls of the merge engine's bench, on one instance of the model.
 * merge_row gives the averaged row, the sum and count after the row, and the
 * rows rejected so far in the pass; the read count steps after row 143. */
void flw_dpi_avg_reset(void);
void flw_dpi_avg_merge_row(int row, const int *new_row, int span_lo, int span_hi, int sign_limit,
                           int *out_avg, int *out_sum, int *out_count, int *out_rejected);
void flw_dpi_avg_new_span(int span_lo, int span_hi, int *out_lo, int *out_hi);

/* ============================================================================
 * DPI-C entry points of the read path (fixed-point build)
 * ========================================================================== */

/* Detector parameter vector, int param[FLW_DPI_PARAMS] */
#define FLW_DPI_G1          0
#define FLW_DPI_G2          1
#define FLW_DPI_P1          2
#define FLW_DPI_P2          (FLW_DPI_P1 + FLW_PATTERNS)
#define FLW_DPI_SCALE       (FLW_DPI_P2 + FLW_PATTERNS)
#define FLW_DPI_BIAS        (FLW_DPI_SCALE + FLW_PATTERNS)
#define FLW_DPI_K_EXT       (FLW_DPI_BIAS + FLW_PATTERNS)
#define FLW_DPI_K_AP        (FLW_DPI_K_EXT + 1)
#define FLW_DPI_K_DEC       (FLW_DPI_K_EXT + 2)
#define FLW_DPI_LATER       (FLW_DPI_K_EXT + 3)
#define FLW_DPI_ERASE_START (FLW_DPI_K_EXT + 4)
#define FLW_DPI_ERASE_LEN   (FLW_DPI_K_EXT + 5)
#define FLW_DPI_PARAMS      (FLW_DPI_K_EXT + 6)

/* Decoder result vector, int result[FLW_DPI_RESULTS] */
#define FLW_DPI_SYNDROME_ZERO 0
#define FLW_DPI_ITERATIONS    1
#define FLW_DPI_CHANGED       2
#define FLW_DPI_LAYERS        3
#define FLW_DPI_CIRCULANTS    4
#define FLW_DPI_RESULTS       5

/* The testbench moves the sector image one element per call: the codeword
 * and samples of the plant, the LLR fields and the detector parameters. */

/* Loads H and runs the known-answer checks, returns the failures */
int flw_dpi_rd_init(void);

/* Random sector through the plant at PW50/T = 1.0, SNR in 1/100 dB.
 * Returns the syndrome weight of the codeword. */
int flw_dpi_plant_sector(int seed, int snr_centi_db);

/* Target and predictor set that fits the plant, first-pass settings */
void flw_dpi_plant_cfg(int snr_centi_db);

int flw_dpi_codeword_bit(int k);
int flw_dpi_sample(int k);
void flw_dpi_set_sample(int k, int value);
int flw_dpi_field(int k);
void flw_dpi_set_field(int k, int value);
int flw_dpi_param(int index);
void flw_dpi_set_param(int index, int value);

/* Units on the sector image, fields rewritten in place */
void flw_dpi_det_pass(void);
void flw_dpi_ldpc_round(int iter_limit, int alpha, int stop_cycle);
int flw_dpi_ldpc_result(int index);

/* Returns the beats of the packet, then read one by one */
int flw_dpi_fmt_sector(long long lba, int has_data, long long status_in);
int flw_dpi_fmt_beat(int index);
long long flw_dpi_fmt_status(void);

#ifdef __cplusplus
}
#endif

#endif
