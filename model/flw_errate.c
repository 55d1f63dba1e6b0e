/* =============================================================================
 * flw_errate.c : sector failure rate of the read-path model
 * ========================================================================== */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "flw_model.h"
#include "flw_rfe.h"
#include "flw_rfe_draw.h"
#include "flw_train.h"
#ifdef FLW_ADAPT
#include "flw_errate_lms.h"
#endif

#define PW50_DEFAULT 1.0
#define PI           3.141592653589793

/* Track around one sector, in bits */
#define LEAD_BITS     400
#define DRAIN_BITS    1024
#define GAP_BITS      64
#define PREAMBLE_BITS 128
#define TONE_BITS     32
#define MARK_BITS     16
#define HEADER_BITS   (PREAMBLE_BITS + MARK_BITS + TONE_BITS + MARK_BITS)
#define DATA_OFFSET   (LEAD_BITS + GAP_BITS + HEADER_BITS)
#define TRACK_BITS    (DATA_OFFSET + FLW_N_BITS + MARK_BITS + GAP_BITS + LEAD_BITS)

/* Register reset values the read path runs with */
#define RESET_TARGET_G1 10
#define RESET_TARGET_G2 1
#define RESET_SCALE     64
#define RESET_K_EXT     8
#define RESET_K_AP      8
#define RESET_K_DEC     1
#define RESET_ALPHA     6
#define RESET_PASSES    3
#define RESET_ROUND     10
#define RESET_TOTAL     30
#define LAST_PASS_ROW   58
#define RELEASE_ROW     140
#define CTRL_LMS_EN     (1u << 8)
#define CTRL_TA_EN      (1u << 9)
#define RESET_TAP_STEP  2
#define RESET_TGT_STEP  4

/* Training sectors take indices above the measured ones */
#define TRAIN_INDEX     900000

/* Training sectors are drawn apart from the counted ones, so that runs with
 * and without training count the same sectors */
#define TRAIN_INDEX_BASE (1 << 24)

/* Unit timing in cycles */
#define DET_PASS_CYCLES 2420
#define DELIVERY_CYCLES (FLW_SECTOR_BEATS + 8)
#define QUEUE_DEPTH     8
#define SLOTS           3
#define ROWS            144

enum { PATH_BITRATE, PATH_IDEAL, PATH_FRONTEND };

/* Point of the front-end chain whose samples the detector gets */
enum { TAP_HEAD, TAP_ADC, TAP_FE, TAP_ITR, TAP_EQ, TAP_COUNT };

static const char *const TAP_NAMES[TAP_COUNT] = {"head", "adc", "fe", "itr", "eq"};

typedef struct {
  double pw50;
  double snr_db;
  int sectors;
  int passes;
  int round_iters;
  int total_iters;
  int alpha;
  int k_dec;
  int k_ext;
  int k_ap;
  int path;
  int zone;
  double offset;
  int load;
  int trace;
  int max_failures;
  int known_timing;
  double phase;
  int tap;
  double jitter;
  int train_sectors;
  flw_train_cfg_t predictor;
  const char *predictors_in;
  const char *predictors_out;
  uint64_t seed;
  int first_sector;
  const char *draws;
  double refined_error;
  int ctle;
  const char *taps_in;
  const char *taps_out;
  int train;
  int train_fine;
  int fine_step;
  double train_snr_db;
  int adapt;
  int reads;
  int sign_limit;
  double asperity;
  double asperity_amplitude;
  double asperity_decay;
  const char *rows_in;
} options_t;

/* Drive settings of the read, CTLE code and equalizer */
typedef struct {
  int ctle;
  int taps[FLW_EQ_TAPS];
  int g1;
  int g2;
  int lms_en;
  int tap_step;
  int target_step;
} settings_t;

static settings_t settings;

/* ============================================================================
 * Options
 * ========================================================================== */

static void usage(const char *name)
{
  fprintf(stderr,
          "usage: %s --snr DB [--path bitrate|ideal|frontend] [--sectors N] [--seed S]\n"
          "          [--passes P] [--round-iters I] [--total-iters T] [--alpha A] [--k-dec K]\n"
          "          [--k-ext K] [--k-ap K]\n"
          "          [--zone Z] [--offset F] [--load 0|1] [--pw50 X] [--trace 0|1]\n"
          "          [--max-failures N] [--timing loop|known] [--phase BITS]\n"
          "          [--tap head|adc|fe|itr|eq] [--jitter-share S]\n"
          "          [--train-sectors N] [--train-rows R] [--tap-step M] [--var-step M]\n"
          "          [--predictors FILE] [--predictors-out FILE]\n"
          "          [--first-sector N] [--draws FILE] [--refined-error PERCENT]\n"
          "          [--ctle C] [--taps FILE] [--taps-out FILE]\n"
          "          [--train N] [--train-fine M] [--fine-step S] [--train-snr DB] [--adapt 0|1]\n"
          "          [--reads N] [--sign-limit L] [--asperity P] [--asperity-amplitude A]\n"
          "          [--asperity-decay BITS] [--rows FILE]\n",
          name);
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt)
{
  opt->pw50 = PW50_DEFAULT;
  opt->snr_db = NAN;
  opt->sectors = 100;
  opt->passes = RESET_PASSES;
  opt->round_iters = RESET_ROUND;
  opt->total_iters = RESET_TOTAL;
  opt->alpha = RESET_ALPHA;
  opt->k_dec = RESET_K_DEC;
  opt->k_ext = RESET_K_EXT;
  opt->k_ap = RESET_K_AP;
  opt->path = PATH_BITRATE;
  opt->zone = 7;
  opt->offset = 0.002;
  opt->load = 0;
  opt->trace = 0;
  opt->max_failures = -1;
  opt->known_timing = 0;
  opt->phase = 0.5;
  opt->tap = TAP_EQ;
  opt->jitter = 0.0;
  opt->train_sectors = 0;
  flw_train_default_cfg(&opt->predictor);
  opt->predictors_in = NULL;
  opt->predictors_out = NULL;
  opt->seed = 1;
  opt->first_sector = 0;
  opt->draws = NULL;
  opt->refined_error = NAN;
  opt->ctle = -1;
  opt->taps_in = NULL;
  opt->taps_out = NULL;
  opt->train = 0;
  opt->train_fine = 0;
  opt->fine_step = 4;
  opt->train_snr_db = NAN;
  opt->adapt = 0;
  opt->reads = 1;
  opt->sign_limit = 64;
  opt->asperity = 0.0;
  opt->asperity_amplitude = 1.5;
  opt->asperity_decay = 400.0;
  opt->rows_in = NULL;

  for (int i = 1; i < argc; i++) {
    const char *value;
    if (i + 1 >= argc) {
      usage(argv[0]);
    }
    value = argv[++i];
    if (!strcmp(argv[i - 1], "--snr")) {
      opt->snr_db = atof(value);
    } else if (!strcmp(argv[i - 1], "--sectors")) {
      opt->sectors = atoi(value);
    } else if (!strcmp(argv[i - 1], "--seed")) {
      opt->seed = strtoull(value, NULL, 0);
    } else if (!strcmp(argv[i - 1], "--passes")) {
      opt->passes = atoi(value);
    } else if (!strcmp(argv[i - 1], "--round-iters")) {
      opt->round_iters = atoi(value);
    } else if (!strcmp(argv[i - 1], "--total-iters")) {
      opt->total_iters = atoi(value);
    } else if (!strcmp(argv[i - 1], "--alpha")) {
      opt->alpha = atoi(value);
    } else if (!strcmp(argv[i - 1], "--k-ext")) {
      opt->k_ext = atoi(value);
    } else if (!strcmp(argv[i - 1], "--k-ap")) {
      opt->k_ap = atoi(value);
    } else if (!strcmp(argv[i - 1], "--k-dec")) {
      opt->k_dec = atoi(value);
    } else if (!strcmp(argv[i - 1], "--zone")) {
      opt->zone = atoi(value);
    } else if (!strcmp(argv[i - 1], "--offset")) {
      opt->offset = atof(value);
    } else if (!strcmp(argv[i - 1], "--load")) {
      opt->load = atoi(value);
    } else if (!strcmp(argv[i - 1], "--trace")) {
      opt->trace = atoi(value);
    } else if (!strcmp(argv[i - 1], "--max-failures")) {
      opt->max_failures = atoi(value);
    } else if (!strcmp(argv[i - 1], "--timing")) {
      if (strcmp(value, "loop") && strcmp(value, "known")) usage(argv[0]);
      opt->known_timing = !strcmp(value, "known");
    } else if (!strcmp(argv[i - 1], "--jitter-share")) {
      opt->jitter = atof(value);
    } else if (!strcmp(argv[i - 1], "--train-sectors")) {
      opt->train_sectors = atoi(value);
    } else if (!strcmp(argv[i - 1], "--train-rows")) {
      opt->predictor.rows = atoi(value);
    } else if (!strcmp(argv[i - 1], "--tap-step")) {
      opt->predictor.tap_step = atoi(value);
    } else if (!strcmp(argv[i - 1], "--var-step")) {
      opt->predictor.var_step = atoi(value);
    } else if (!strcmp(argv[i - 1], "--predictors")) {
      opt->predictors_in = value;
    } else if (!strcmp(argv[i - 1], "--predictors-out")) {
      opt->predictors_out = value;
    } else if (!strcmp(argv[i - 1], "--phase")) {
      opt->phase = atof(value);
    } else if (!strcmp(argv[i - 1], "--tap")) {
      opt->tap = TAP_COUNT;
      for (int t = 0; t < TAP_COUNT; t++) {
        if (!strcmp(value, TAP_NAMES[t])) opt->tap = t;
      }
      if (opt->tap == TAP_COUNT) usage(argv[0]);
    } else if (!strcmp(argv[i - 1], "--first-sector")) {
      opt->first_sector = atoi(value);
    } else if (!strcmp(argv[i - 1], "--draws")) {
      opt->draws = value;
    } else if (!strcmp(argv[i - 1], "--refined-error")) {
      opt->refined_error = atof(value);
    } else if (!strcmp(argv[i - 1], "--ctle")) {
      opt->ctle = atoi(value);
    } else if (!strcmp(argv[i - 1], "--taps")) {
      opt->taps_in = value;
    } else if (!strcmp(argv[i - 1], "--taps-out")) {
      opt->taps_out = value;
    } else if (!strcmp(argv[i - 1], "--train")) {
      opt->train = atoi(value);
    } else if (!strcmp(argv[i - 1], "--train-fine")) {
      opt->train_fine = atoi(value);
    } else if (!strcmp(argv[i - 1], "--fine-step")) {
      opt->fine_step = atoi(value);
    } else if (!strcmp(argv[i - 1], "--train-snr")) {
      opt->train_snr_db = atof(value);
    } else if (!strcmp(argv[i - 1], "--adapt")) {
      opt->adapt = atoi(value);
    } else if (!strcmp(argv[i - 1], "--reads")) {
      opt->reads = atoi(value);
    } else if (!strcmp(argv[i - 1], "--sign-limit")) {
      opt->sign_limit = atoi(value);
    } else if (!strcmp(argv[i - 1], "--asperity")) {
      opt->asperity = atof(value);
    } else if (!strcmp(argv[i - 1], "--asperity-amplitude")) {
      opt->asperity_amplitude = atof(value);
    } else if (!strcmp(argv[i - 1], "--asperity-decay")) {
      opt->asperity_decay = atof(value);
    } else if (!strcmp(argv[i - 1], "--rows")) {
      opt->rows_in = value;
    } else if (!strcmp(argv[i - 1], "--pw50")) {
      opt->pw50 = atof(value);
    } else if (!strcmp(argv[i - 1], "--path")) {
      if (!strcmp(value, "bitrate")) {
        opt->path = PATH_BITRATE;
      } else if (!strcmp(value, "ideal")) {
        opt->path = PATH_IDEAL;
      } else if (!strcmp(value, "frontend")) {
        opt->path = PATH_FRONTEND;
      } else {
        usage(argv[0]);
      }
    } else {
      usage(argv[0]);
    }
  }
  if (isnan(opt->train_snr_db)) opt->train_snr_db = opt->snr_db;
  if (isnan(opt->snr_db) || opt->sectors < 0 || (opt->sectors == 0 && opt->train == 0)
      || opt->passes <= 0 || opt->zone < 0 || opt->zone > 7 || opt->k_dec < 0 || opt->k_dec > 15
      || opt->k_ext < 0 || opt->k_ext > 255 || opt->k_ap < 0 || opt->k_ap > 63
      || (opt->tap != TAP_EQ && opt->path != PATH_FRONTEND) || opt->jitter < 0.0
      || opt->jitter >= 1.0 || (opt->jitter > 0.0 && opt->path == PATH_BITRATE)
      || opt->train_sectors < 0 || opt->first_sector < 0
      || (opt->predictors_in != NULL && opt->train_sectors > 0)
      || (opt->predictors_out != NULL && opt->train_sectors == 0)
      || ((opt->draws != NULL || !isnan(opt->refined_error)) && opt->path != PATH_FRONTEND)
      || opt->ctle < -1 || opt->ctle > 15
      || opt->train < 0 || opt->train_fine < 0 || opt->fine_step < 0 || opt->fine_step > 11
      || (opt->adapt != 0 && opt->adapt != 1)
      || opt->reads < 1 || opt->reads > FLW_AVG_MAX_READS || opt->sign_limit < 0
      || opt->sign_limit > 255 || opt->asperity < 0.0 || opt->asperity > 1.0
      || opt->asperity_decay <= 0.0
      || ((opt->reads > 1 || opt->asperity > 0.0) && (opt->path != PATH_FRONTEND || opt->load))
      || (opt->reads > 1 && opt->adapt)
      || ((opt->ctle >= 0 || opt->taps_in || opt->train || opt->adapt)
          && opt->path != PATH_FRONTEND)
      || (opt->rows_in != NULL
          && (opt->path != PATH_FRONTEND || opt->reads > 1 || opt->train || opt->adapt
              || opt->train_sectors > 0 || opt->first_sector > 0))) {
    usage(argv[0]);
  }
#ifdef FLW_FLOAT
  if (opt->reads > 1) {
    fprintf(stderr, "%s: averaging runs in the fixed-point build only\n", argv[0]);
    exit(2);
  }
#endif
#ifndef FLW_ADAPT
  if (opt->train || opt->adapt) {
    fprintf(stderr, "%s: this build does not adapt the equalizer\n", argv[0]);
    exit(2);
  }
#endif
}

/* Eighteen integers, the taps in Q1.6 and the target's g1 and g2 in Q2.5 */
static void read_taps(const char *path)
{
  FILE *file = fopen(path, "r");
  int count = 0;

  if (file == NULL) {
    fprintf(stderr, "cannot open %s\n", path);
    exit(2);
  }
  for (int i = 0; i < FLW_EQ_TAPS; i++) count += fscanf(file, "%d", &settings.taps[i]) == 1;
  count += fscanf(file, "%d %d", &settings.g1, &settings.g2);
  fclose(file);
  if (count != FLW_EQ_TAPS + 2) {
    fprintf(stderr, "%s does not hold 18 coefficients\n", path);
    exit(2);
  }
}

static void write_taps(const char *path)
{
  FILE *file = fopen(path, "w");

  if (file == NULL) {
    fprintf(stderr, "cannot write %s\n", path);
    exit(2);
  }
  for (int i = 0; i < FLW_EQ_TAPS; i++) fprintf(file, "%d ", settings.taps[i]);
  fprintf(file, "%d %d\n", settings.g1, settings.g2);
  if (fclose(file) != 0) {
    fprintf(stderr, "cannot write %s\n", path);
    exit(2);
  }
}

/* ============================================================================
 * Sectors
 * ========================================================================== */

typedef struct {
  uint8_t codeword[FLW_N_BITS];
  flw_sample_t samples[FLW_N_BITS];
  flw_field_t llr[FLW_N_BITS];
  flw_det_cfg_t cfg;
  int has_data;
  int slip;
  int flags;  /* of the data field's end event */
  int ends;
  int rows;
  int wrong_window;
  char draw[400];  /* timing of a slipped sector, empty otherwise */
} sector_t;

static double pulse(double t, double pw50)
{
  double c = 2.0 * sqrt(log(2.0)) / pw50;
  return (erf(c * t) - erf(c * (t - 1.0))) / 2.0;
}

/* The SNR counts the noise power at the bit centres, and the jitter share of
 * it moves from the AWGN to the transitions */
static double track_sigma(const options_t *opt)
{
  return flw_plant_main_tap(opt->pw50) * flw_plant_sigma(opt->snr_db) * sqrt(1.0 - opt->jitter);
}

static double jitter_rms(const options_t *opt)
{
  double sigma = flw_plant_main_tap(opt->pw50) * flw_plant_sigma(opt->snr_db);
  return sigma * sqrt(opt->jitter / flw_plant_jitter_gain(opt->pw50));
}

static void push_pattern(uint8_t *bits, int *count, unsigned pattern, int width)
{
  for (int i = width - 1; i >= 0; i--) {
    bits[(*count)++] = (uint8_t)((pattern >> i) & 1);
  }
}

static void push_tone(uint8_t *bits, int *count, int length)
{
  for (int i = 0; i < length; i++) {
    bits[(*count)++] = (uint8_t)(i % 4 >= 2);
  }
}

/* Random bits of an earlier sector, the erased gap, the header, the data
 * field and postamble, and the gap and bits of a later sector */
static void build_track(flw_rng_t *rng, const uint8_t codeword[FLW_N_BITS], uint8_t *bits)
{
  int count = 0;

  for (int i = 0; i < LEAD_BITS; i++) {
    bits[count++] = (uint8_t)(flw_rng_next(rng) & 1);
  }
  for (int i = 0; i < GAP_BITS; i++) {
    bits[count++] = 0;
  }
  push_tone(bits, &count, PREAMBLE_BITS);
  push_pattern(bits, &count, 0xBC12, MARK_BITS);
  push_tone(bits, &count, TONE_BITS);
  push_pattern(bits, &count, 0x51F6, MARK_BITS);
  memcpy(bits + count, codeword, FLW_N_BITS);
  count += FLW_N_BITS;
  push_pattern(bits, &count, 0x9075, MARK_BITS);
  for (int i = 0; i < GAP_BITS; i++) {
    bits[count++] = 0;
  }
  while (count < TRACK_BITS) {
    bits[count++] = (uint8_t)(flw_rng_next(rng) & 1);
  }
}

static int reset_taps(int taps[FLW_EQ_TAPS])
{
  static const int reset[FLW_EQ_TAPS] = {0, 0, 0, 0, 0, 0, 2, -13, 82, 14, 0, 0, 0, 0, 0, 0};
  int main_index = 0;
  memcpy(taps, reset, sizeof(reset));
  for (int i = 0; i < FLW_EQ_TAPS; i++) {
    if (abs(taps[i]) > abs(taps[main_index])) {
      main_index = i;
    }
  }
  return main_index;
}

/* Detector sample of a value at eight per NRZ unit */
static flw_sample_t to_sample(double y)
{
#ifdef FLW_FLOAT
  return (flw_sample_t)y;
#else
  y = floor(y + 0.5);
  return (flw_sample_t)(y > 31 ? 31 : (y < -32 ? -32 : y));
#endif
}

static void det_cfg_reset(const options_t *opt, flw_det_cfg_t *cfg)
{
  memset(cfg, 0, sizeof(*cfg));
  cfg->g1 = RESET_TARGET_G1;
  cfg->g2 = RESET_TARGET_G2;
  for (int p = 0; p < FLW_PATTERNS; p++) {
    cfg->scale[p] = RESET_SCALE;
  }
  cfg->k_ext = opt->train_sectors > 0 ? RESET_K_EXT : opt->k_ext;
  cfg->k_ap = opt->train_sectors > 0 ? RESET_K_AP : opt->k_ap;
  cfg->k_dec = opt->k_dec;
}

/* Samples at the bit centres, where the reset equalizer was designed, through
 * that equalizer in floating point. The input is scaled so that the main
 * cursor of the equalized bit response is exactly the target's. */
static void ideal_sector(const options_t *opt, flw_rng_t *rng, const uint8_t *bits, sector_t *sector)
{
  static double centre[FLW_N_BITS + 2 * FLW_EQ_TAPS];
  flw_track_t track;
  int taps[FLW_EQ_TAPS];
  int delay = reset_taps(taps);
  double cursor = 0.0;
  double power = 0.0;
  double gain, sigma, sigma_out;
  int scale;

  for (int i = 0; i < FLW_EQ_TAPS; i++) {
    cursor += taps[i] / 64.0 * pulse((double)(delay - i) + 0.5, opt->pw50);
    power += (taps[i] / 64.0) * (taps[i] / 64.0);
  }
  gain = 1.0 / cursor;
  sigma = track_sigma(opt);
  if (flw_track_init(&track, bits, TRACK_BITS, opt->pw50, sigma, rng) != 0
      || (opt->jitter > 0.0 && flw_track_jitter(&track, jitter_rms(opt), rng) != 0)) {
    fprintf(stderr, "out of memory\n");
    exit(1);
  }
  for (int m = 0; m < FLW_N_BITS + 2 * FLW_EQ_TAPS; m++) {
    centre[m] = flw_track_read(&track, DATA_OFFSET + m - FLW_EQ_TAPS + 0.5);
  }
  for (int k = 0; k < FLW_N_BITS; k++) {
    double y = 0.0;
    for (int i = 0; i < FLW_EQ_TAPS; i++) {
      y += taps[i] / 64.0 * centre[k + delay - i + FLW_EQ_TAPS];
    }
    sector->samples[k] = to_sample(y * (8.0 * gain));
  }
  flw_track_free(&track);

  /* Whitening gain matched to the equalized noise */
  det_cfg_reset(opt, &sector->cfg);
  sigma_out = sigma / sqrt(1.0 - opt->jitter) * gain * sqrt(power);
  scale = (int)floor(64.0 / (sigma_out * sqrt(2.0)) + 0.5);
  for (int p = 0; p < FLW_PATTERNS; p++) {
    sector->cfg.scale[p] = scale > 255 ? 255 : scale;
  }
  sector->has_data = 1;
}

/* Edges from an ADC word to the interpolator's word of the same samples, and
 * to the front end's output of them */
#define FE_LAG      20
#define FE_LAG_RING 32
#define FE_LATENCY  2
#define EQ_LAG      8     /* stream index of an output minus its placement index */
#define DRAW_LOCK   0.375 /* lock point after the cell start with the reset taps */

/* Samples of one read at the taps of the chain, sample n of the ADC at track
 * position first + n step */
#define TAP_SAMPLES   (1 << 17)
#define INTERP_LOBES  32
#define ALIGN_SAMPLES 512

typedef struct {
  double first;
  double step;
  int count;
  double head[TAP_SAMPLES];  /* read head, NRZ units */
  double adc[TAP_SAMPLES];   /* ADC code over the VGA gain, NRZ units */
  double fe[TAP_SAMPLES];    /* front-end output */
  int outputs;
  double itr[TAP_SAMPLES];   /* interpolator outputs in stream order */
} taps_t;

static taps_t tap;

static void record_taps(const flw_rfe_t *rfe)
{
  int64_t word = flw_rfe_edges(rfe) - 1 - FE_LATENCY;

  if (word >= 0 && flw_rfe_probe(rfe, FLW_PROBE_FE_VALID, 0)
      && FLW_LANES * (word + 1) <= TAP_SAMPLES) {
    for (int i = 0; i < FLW_LANES; i++) {
      tap.fe[FLW_LANES * word + i] = flw_rfe_probe(rfe, FLW_PROBE_FE_SAMPLE, i);
    }
  }
  if (flw_rfe_probe(rfe, FLW_PROBE_ITR_VALID, 0) && tap.outputs + FLW_LANES <= TAP_SAMPLES) {
    for (int i = 0; i < FLW_LANES; i++) {
      tap.itr[tap.outputs++] = flw_rfe_probe(rfe, FLW_PROBE_ITR_SAMPLE, i);
    }
  }
}

/* Band-limited interpolation at track position t: a sinc over INTERP_LOBES
 * samples either side, Lanczos-windowed */
static double interpolate(const double *x, double t)
{
  double u = (t - tap.first) / tap.step;
  long centre = (long)floor(u);
  double sum = 0.0;

  for (long n = centre - INTERP_LOBES + 1; n <= centre + INTERP_LOBES; n++) {
    double d = (u - (double)n) * PI;
    if (n < 0 || n >= tap.count) continue;
    sum += x[n] * (d == 0.0 ? 1.0 : sin(d) * sin(d / INTERP_LOBES) / (d * d / INTERP_LOBES));
  }
  return sum;
}

/* Stream index of the interpolator output at the first data bit: the offset
 * at which the outputs best match the band-limited interpolation of the same
 * front-end samples */
static int itr_alignment(const options_t *opt)
{
  static double reference[ALIGN_SAMPLES];
  double best = -1.0;
  int offset = -1;

  for (int k = 0; k < ALIGN_SAMPLES; k++) {
    reference[k] = interpolate(tap.fe, DATA_OFFSET + k + opt->phase);
  }
  for (int o = 0; o + ALIGN_SAMPLES <= tap.outputs; o++) {
    double product = 0.0;
    double power = 0.0;
    for (int k = 0; k < ALIGN_SAMPLES; k++) {
      product += tap.itr[o + k] * reference[k];
      power += tap.itr[o + k] * tap.itr[o + k];
    }
    if (power > 0.0 && product / sqrt(power) > best) {
      best = product / sqrt(power);
      offset = o;
    }
  }
  return offset;
}

/* Data field of a tap before the equalizer, through the reset taps in
 * floating point. The head and ADC taps are scaled by the least-squares fit
 * of the equalized samples to the target's values of the written bits, as a
 * converged gain loop would; the front-end and interpolator taps keep the
 * gain that the front-end loops set. */
static void tap_sector(const options_t *opt, sector_t *sector)
{
  static double input[FLW_N_BITS + 2 * FLW_EQ_TAPS];
  static double output[FLW_N_BITS];
  const double *source = opt->tap == TAP_HEAD ? tap.head : (opt->tap == TAP_ADC ? tap.adc : tap.fe);
  int taps[FLW_EQ_TAPS];
  int delay = reset_taps(taps);
  int first = opt->tap == TAP_ITR ? itr_alignment(opt) : 0;
  double scale = 0.25;

  for (int m = 0; m < FLW_N_BITS + 2 * FLW_EQ_TAPS; m++) {
    int index = first + m - FLW_EQ_TAPS;
    if (opt->tap != TAP_ITR) {
      input[m] = interpolate(source, DATA_OFFSET + m - FLW_EQ_TAPS + opt->phase);
    } else {
      input[m] = first >= 0 && index >= 0 && index < tap.outputs ? tap.itr[index] : 0.0;
    }
  }
  for (int k = 0; k < FLW_N_BITS; k++) {
    output[k] = 0.0;
    for (int i = 0; i < FLW_EQ_TAPS; i++) {
      output[k] += taps[i] / 64.0 * input[k + delay - i + FLW_EQ_TAPS];
    }
  }

  if (opt->tap == TAP_HEAD || opt->tap == TAP_ADC) {
    double product = 0.0;
    double power = 0.0;
    for (int k = 2; k < FLW_N_BITS; k++) {
      double target = 8.0
                      * ((2.0 * sector->codeword[k] - 1.0)
                         + sector->cfg.g1 / 32.0 * (2.0 * sector->codeword[k - 1] - 1.0)
                         + sector->cfg.g2 / 32.0 * (2.0 * sector->codeword[k - 2] - 1.0));
      product += output[k] * target;
      power += target * target;
    }
    scale = power / product;
  }
  for (int k = 0; k < FLW_N_BITS; k++) {
    sector->samples[k] = to_sample(output[k] * scale);
  }
  sector->has_data = first >= 0;
  sector->cfg.erase_len = 0;
}

/* First data bit of a 256-bit window in which more than a quarter of the
 * sample signs disagree with the bits, as a slip gives, or -1 */
static int first_wrong_window(const sector_t *sector)
{
  int wrong = 0;
  for (int k = 0; k < FLW_N_BITS; k++) {
    wrong += (sector->samples[k] > 0) != sector->codeword[k];
    if (k >= 256) {
      wrong -= (sector->samples[k - 256] > 0) != sector->codeword[k - 256];
    }
    if (wrong > 64) {
      return k < 256 ? 0 : k - 255;
    }
  }
  return -1;
}

/* The track written last, kept for its re-reads */
static uint8_t written_bits[TRACK_BITS];
static flw_track_t written;

/* Asynchronous samples of the track through the analog front end of the
 * plant description into the front-end model, gated as the interface
 * section asks, with the register reset values. With known timing every
 * output after the acquisition load is placed at the given phase of its bit
 * cell at the true frequency, and the loop's own updates are overwritten. */
static void frontend_sector(const options_t *opt, flw_rng_t *rng, const uint8_t *bits, int index,
                            int reread, sector_t *sector)
{
  static draw_stream_t stream;
  static flw_rfe_t *rfe;
  flw_rfe_cfg_t cfg;
  flw_rfe_row_t row;
  flw_rfe_event_t event;
  double bits_per_cycle = 4.0 + 3.0 * opt->zone / 7.0;
  double samples_per_bit = 8.0 / bits_per_cycle;
  double offset = opt->offset * (2.0 * ((flw_rng_next(rng) >> 11) / 9007199254740992.0) - 1.0);
  double step = (1.0 + offset) / samples_per_bit;
  double preamble = LEAD_BITS + GAP_BITS;
  double gate_rise;
  double gate_fall = DATA_OFFSET + FLW_N_BITS + MARK_BITS + 24.0;
  double position;
  double gain_db = 0.0;
  double previous = 0.0;
  double word_position[FE_LAG_RING];
  int64_t true_freq = llround(4194304.0 / step);
  int rows = 0;
  int ends = 0;
  double phase_start;
  double load_error = 0.0;
  double refined_error = 0.0;
  long placed = 0;
  long streamed = 0;
  long first_data = -1;
  int refining = 0;

  if (rfe == NULL) {
    rfe = flw_rfe_new();
  }
  if (rfe == NULL) {
    fprintf(stderr, "out of memory\n");
    exit(1);
  }
  if (reread) {
    flw_track_reread(&written, track_sigma(opt), rng);
  } else {
    flw_track_free(&written);
    if (flw_track_init(&written, bits, TRACK_BITS, opt->pw50, track_sigma(opt), rng) != 0
        || (opt->jitter > 0.0 && flw_track_jitter(&written, jitter_rms(opt), rng) != 0)) {
      fprintf(stderr, "out of memory\n");
      exit(1);
    }
  }

  /* An asperity pop within the data field, drawn per read */
  if (opt->asperity > 0.0 && (flw_rng_next(rng) >> 11) / 9007199254740992.0 < opt->asperity) {
    double start = DATA_OFFSET + (flw_rng_next(rng) >> 11) / 9007199254740992.0 * FLW_N_BITS;
    flw_track_asperity(&written, start, opt->asperity_amplitude, opt->asperity_decay);
  }
  flw_rfe_default_cfg(&cfg);
  cfg.zone_freq = (uint32_t)lround(samples_per_bit * 4194304.0);
  if (getenv("FLW_ITR_CFG") != NULL) cfg.itr_cfg = (uint32_t)strtoul(getenv("FLW_ITR_CFG"), NULL, 0);
  if (getenv("FLW_ITR_TAPS") != NULL) cfg.itr_taps = (uint32_t)strtoul(getenv("FLW_ITR_TAPS"), NULL, 0);
  cfg.ctle = settings.ctle;
  memcpy(cfg.taps, settings.taps, sizeof(cfg.taps));
  cfg.g1 = settings.g1;
  cfg.g2 = settings.g2;
  if (settings.lms_en) cfg.ctrl |= CTRL_LMS_EN;
  if (opt->asperity > 0.0) cfg.ctrl |= CTRL_TA_EN;
  flw_rfe_reset(rfe, &cfg);
#ifdef FLW_ADAPT
  flw_adapt_start(settings.lms_en, settings.tap_step, settings.target_step);
#endif
  det_cfg_reset(opt, &sector->cfg);
  sector->cfg.g1 = cfg.g1;
  sector->cfg.g2 = cfg.g2;
  sector->has_data = 0;
  sector->slip = 0;
  sector->flags = 0;

  /* The preamble reaches the ADC port in the cycle after the gate is first
   * seen high, within 4 bits, so the gate rises with the word ahead of the
   * one whose first sample lies within 4 bits of the preamble start */
  position = preamble - 300.0 - (flw_rng_next(rng) >> 11) / 9007199254740992.0;
  phase_start = (preamble - 300.0 - position) / step;
  tap.first = position;
  tap.step = step;
  tap.count = 0;
  tap.outputs = 0;
  gate_rise = preamble - 4.0 - 8.0 * step
              + (flw_rng_next(rng) >> 11) / 9007199254740992.0 * (8.0 - 8.0 * step);
  while (position < gate_fall + DRAIN_BITS) {
    int adc[FLW_LANES];
    int gate = position >= gate_rise && position < gate_fall;
    double target = (flw_rfe_vga(rfe) - 128) * 24.0 / 256.0;
    double gain = pow(10.0, (gain_db += (target - gain_db) / 16.0) / 20.0);
    double boost = flw_rfe_ctle(rfe) / 16.0;

    word_position[flw_rfe_edges(rfe) & (FE_LAG_RING - 1)] = position;
    if (opt->known_timing && flw_rfe_acq_done(rfe)) {
      double base = word_position[(flw_rfe_edges(rfe) - FE_LAG) & (FE_LAG_RING - 1)];
      double next = base + flw_rfe_itr_position(rfe) / 4194304.0 * step;
      double wanted = floor(next - opt->phase + 0.5) + opt->phase;
      flw_rfe_itr_force(rfe, llround((wanted - base) / step * 4194304.0), true_freq);
    }
    for (int i = 0; i < FLW_LANES; i++) {
      double head = flw_track_read(&written, position);
      double amplified = gain * head;
      double value = amplified + boost * (amplified - previous);
      previous = amplified;
      value = floor(16.0 * value + 0.5);
      adc[i] = value > 31 ? 31 : (value < -32 ? -32 : (int)value);
      if (tap.count < TAP_SAMPLES) {
        tap.head[tap.count] = head;
        tap.adc[tap.count] = adc[i] / (16.0 * gain);
        tap.count++;
      }
      position += step;
    }
    if (opt->draws != NULL) {
      int64_t place[FLW_LANES];
      int n = flw_rfe_itr_outputs(rfe, place);
      double base = word_position[(flw_rfe_edges(rfe) - FE_LAG) & (FE_LAG_RING - 1)];
      for (int k = 0; k < n; k++, placed++) {
        stream.position[(placed + EQ_LAG) & (DRAW_RING - 1)] = base + place[k] / 4194304.0 * step;
      }
    }
#ifdef FLW_ADAPT
    flw_adapt_edge(rfe, adc, gate);
#else
    flw_rfe_edge(rfe, adc, gate, 0, 0, 0, 0);
#endif
    record_taps(rfe);

    /* Positions of the outputs and the slicer's decisions, by stream index */
    if (opt->draws != NULL) {
      int acq = flw_rfe_probe(rfe, FLW_PROBE_ITR_ACQ_DONE, 0);
      if (acq && load_error == 0.0) load_error = flw_rfe_probe(rfe, FLW_PROBE_ITR_W, 0) / (double)true_freq - 1.0;
      if (refining && !flw_rfe_probe(rfe, FLW_PROBE_ITR_REFINE, 0)) {
        if (!isnan(opt->refined_error)) {
          flw_rfe_itr_set_freq(rfe, llround(true_freq * (1.0 + opt->refined_error / 100.0)));
        }
        refined_error = flw_rfe_probe(rfe, FLW_PROBE_ITR_W, 0) / (double)true_freq - 1.0;
      }
      refining = flw_rfe_probe(rfe, FLW_PROBE_ITR_REFINE, 0);
      if (flw_rfe_probe(rfe, FLW_PROBE_EQ_VALID, 0)) {
        for (int i = 0; i < FLW_LANES; i++, streamed++) {
          stream.decision[streamed & (DRAW_RING - 1)] = (signed char)flw_rfe_probe(rfe, FLW_PROBE_EQ_DECISION, i);
          if (acq && first_data < 0 && streamed < placed + EQ_LAG
              && draw_bit(&stream, streamed, DRAW_LOCK) == DATA_OFFSET) {
            first_data = streamed;
          }
        }
      }
    }
    while (flw_rfe_pop_row(rfe, &row)) {
      if (row.row == rows && rows < ROWS) {
        for (int j = 0; j < FLW_ROW_SAMPLES; j++) {
          sector->samples[FLW_ROW_SAMPLES * rows + j] = row.sample[j];
        }
        rows++;
      }
    }
    while (flw_rfe_pop_event(rfe, &event)) {
      if (event.kind == FLW_EVT_DATA_END || event.kind == FLW_EVT_NO_DATA) {
        ends++;
        sector->has_data = event.kind == FLW_EVT_DATA_END;
        sector->slip = (event.flags & FLW_EVF_CYCLE_SLIP) != 0;
        sector->flags = event.flags;
        sector->cfg.erase_start = event.erase_start;
        sector->cfg.erase_len = event.erase_len;
      }
    }
  }
  sector->rows = rows;
  sector->ends = ends;

  /* The detector takes the target that the data field ended with */
#ifdef FLW_ADAPT
  if (settings.lms_en) {
    int taps[FLW_EQ_TAPS];
    flw_adapt_coefficients(taps, &sector->cfg.g1, &sector->cfg.g2);
  }
#endif
  if (opt->tap != TAP_EQ) {
    tap_sector(opt, sector);
  }
  sector->wrong_window = first_wrong_window(sector);
  sector->draw[0] = '\0';
  if (opt->draws != NULL && sector->has_data && (sector->slip || sector->wrong_window >= 0)) {
    draw_slip_t slip;
    if (first_data < 0) first_data = streamed;
    draw_find(&stream, first_data, FLW_N_BITS, DATA_OFFSET, DRAW_LOCK, bits, TRACK_BITS, &slip);
    draw_format(sector->draw, sizeof(sector->draw), "errate", (unsigned long long)opt->seed, index,
                opt->zone, opt->snr_db, offset, phase_start, load_error, refined_error, sector->slip,
                &slip);
  }
  if (opt->trace) {
    fprintf(stderr, "offset %+.5f rows %d ends %d slip %d vga %d first wrong window %d\n", offset,
            rows, ends, sector->slip, flw_rfe_vga(rfe), first_wrong_window(sector));
  }
  if (opt->tap == TAP_EQ && (rows != ROWS || ends != 1)) {
    sector->has_data = 0;
  }
}

static int hex_digit(int c)
{
  return c >= '0' && c <= '9' ? c - '0' : (c >= 'a' && c <= 'f' ? c - 'a' + 10 : -1);
}

/* Sectors of a file in the order asked for, one line each as the top-level
 * testbench writes them: the sector number, whether it has a data field, the
 * codeword as hex digits of four bits and the samples as hex bytes. The
 * detector takes the reset settings. */
static void rows_sector(const options_t *opt, int index, sector_t *sector)
{
  static FILE *file;
  static char line[FLW_N_BITS / 4 + 2 * FLW_N_BITS + 64];
  int number;
  int data;
  int used;
  const char *text;

  if (file == NULL && (file = fopen(opt->rows_in, "r")) == NULL) {
    fprintf(stderr, "cannot open %s\n", opt->rows_in);
    exit(2);
  }
  if (fgets(line, sizeof(line), file) == NULL
      || sscanf(line, "sector %d data %d code %n", &number, &data, &used) != 2 || number != index) {
    fprintf(stderr, "%s: no line for sector %d\n", opt->rows_in, index);
    exit(2);
  }
  text = line + used;
  for (int k = 0; k < FLW_N_BITS; k += 4) {
    int nibble = hex_digit(text[k / 4]);
    if (nibble < 0) {
      fprintf(stderr, "%s: sector %d: bad codeword\n", opt->rows_in, index);
      exit(2);
    }
    for (int b = 0; b < 4; b++) sector->codeword[k + b] = (nibble >> (3 - b)) & 1;
  }
  text += FLW_N_BITS / 4;
  if (strncmp(text, " samples ", 9) != 0) {
    fprintf(stderr, "%s: sector %d: no samples\n", opt->rows_in, index);
    exit(2);
  }
  text += 9;
  for (int k = 0; k < FLW_N_BITS; k++) {
    int high = hex_digit(text[2 * k]);
    int low = hex_digit(text[2 * k + 1]);
    if (high < 0 || low < 0) {
      fprintf(stderr, "%s: sector %d: bad sample %d\n", opt->rows_in, index, k);
      exit(2);
    }
    sector->samples[k] = (flw_sample_t)(int8_t)(high << 4 | low);
  }
  det_cfg_reset(opt, &sector->cfg);
  sector->has_data = data;
  sector->slip = 0;
  sector->flags = 0;
  sector->wrong_window = -1;
  sector->draw[0] = '\0';
}

/* Codeword and samples of sector index, with the detector settings. Read 0
 * writes the track and later reads read it again with draws of their own. */
static void draw_sector(const options_t *opt, int index, int read, sector_t *sector)
{
  static uint8_t payload[FLW_PAYLOAD_BYTES];
  uint8_t *bits = written_bits;
  double sigma = flw_plant_sigma(opt->snr_db);
  flw_rng_t rng;

  if (opt->rows_in != NULL) {
    rows_sector(opt, index, sector);
    return;
  }
  index += opt->first_sector;
  sector->draw[0] = '\0';
  if (read > 0) {
    flw_rng_seed(&rng, (opt->seed * 1000003ULL + (uint64_t)index) ^ ((uint64_t)read << 48));
    frontend_sector(opt, &rng, bits, index, 1, sector);
    return;
  }
  flw_rng_seed(&rng, opt->seed * 1000003ULL + (uint64_t)index);
  if (opt->path == PATH_BITRATE) {
    if (flw_plant_sector(&rng, (uint64_t)index, opt->pw50, sigma, payload, sector->codeword,
                         sector->samples)
        != 0) {
      fprintf(stderr, "encoder gave a nonzero syndrome\n");
      exit(1);
    }
    flw_plant_det_cfg(opt->pw50, sigma, &sector->cfg);
    sector->cfg.k_dec = opt->k_dec;
    sector->has_data = 1;
    sector->slip = 0;
    sector->wrong_window = -1;
    return;
  }

  for (int i = 0; i < FLW_PAYLOAD_BYTES; i++) {
    payload[i] = (uint8_t)flw_rng_next(&rng);
  }
  if (flw_encode_sector(payload, (uint64_t)index, sector->codeword) != 0) {
    fprintf(stderr, "encoder gave a nonzero syndrome\n");
    exit(1);
  }
  build_track(&rng, sector->codeword, bits);
  if (opt->path == PATH_FRONTEND) {
    frontend_sector(opt, &rng, bits, index, 0, sector);
    return;
  }
  ideal_sector(opt, &rng, bits, sector);
  sector->slip = 0;
  sector->wrong_window = -1;
}

/* Predictor set written back by training, taken by every later sector
 * together with the K_EXT and K_AP of the options */
static int trained;
static flw_det_cfg_t trained_set;

static void make_read(const options_t *opt, int index, int read, sector_t *sector)
{
  draw_sector(opt, index, read, sector);
  if (trained) {
    memcpy(sector->cfg.p1, trained_set.p1, sizeof(trained_set.p1));
    memcpy(sector->cfg.p2, trained_set.p2, sizeof(trained_set.p2));
    memcpy(sector->cfg.scale, trained_set.scale, sizeof(trained_set.scale));
    memcpy(sector->cfg.bias, trained_set.bias, sizeof(trained_set.bias));
    sector->cfg.k_ext = opt->k_ext;
    sector->cfg.k_ap = opt->k_ap;
  }
}

static void make_sector(const options_t *opt, int index, sector_t *sector)
{
  make_read(opt, index, 0, sector);
}

static int hard_bit(flw_field_t field)
{
#ifdef FLW_FLOAT
  return field.hard;
#else
  return (field >> 4) & 1;
#endif
}

/* Information bits in error */
static int info_errors(const sector_t *sector)
{
  int errors = 0;
  for (int m = 0; m < FLW_K_BITS; m++) {
    errors += hard_bit(sector->llr[m]) != sector->codeword[m];
  }
  return errors;
}

/* ============================================================================
 * Tally
 * ========================================================================== */

typedef struct {
  int trace;
  FILE *draws;
  int sectors;
  int failures;
  long bit_errors;
  long iterations;
  long passes;
  int forced;
  int slips;
  int no_data;
  int slip_failures;
} tally_t;

/* A sector is good only with zero syndrome and every information bit right */
static void count_sector(tally_t *tally, const sector_t *sector, int syndrome_zero, int passes,
                         int iterations, int forced)
{
  int errors = sector->has_data ? info_errors(sector) : FLW_K_BITS;
  int failed = !sector->has_data || !syndrome_zero || errors != 0;
  if (tally->trace) {
    fprintf(stderr, "sector %d: data %d slip %d wrong window %d forced %d passes %d iterations %d"
            " syndrome %d errors %d\n",
            tally->sectors, sector->has_data, sector->slip, sector->wrong_window, forced, passes,
            iterations, syndrome_zero, errors);
  }
  if (tally->draws != NULL && sector->draw[0] != '\0') {
    fprintf(tally->draws, "%s failed %d\n", sector->draw, failed);
    fflush(tally->draws);
  }
  tally->sectors++;
  tally->failures += failed;
  tally->slip_failures += failed && sector->has_data && (sector->slip || sector->wrong_window >= 0);
  tally->bit_errors += errors;
  tally->iterations += iterations;
  tally->passes += passes;
  tally->forced += forced;
  tally->slips += sector->slip;
  tally->no_data += !sector->has_data;
}

/* Passes and rounds within the limits, one sector alone. Returns whether
 * the syndrome ended at zero. */
static int decode_alone(const options_t *opt, sector_t *sector, int *passes, int *used)
{
  int syndrome_zero = 0;

  *passes = 0;
  *used = 0;
  memset(sector->llr, 0, sizeof(sector->llr));
  for (int pass = 0; sector->has_data && pass < opt->passes; pass++) {
    flw_ldpc_result_t result;
    int limit = opt->round_iters;

    if (limit > opt->total_iters - *used) {
      limit = opt->total_iters - *used;
    }
    limit = limit < 1 ? 1 : limit;
    sector->cfg.later = pass > 0;
    flw_det_pass(&sector->cfg, sector->samples, sector->llr);
    flw_ldpc_round(limit, opt->alpha, 0, sector->llr, &result);
    (*passes)++;
    *used += result.iterations;
    syndrome_zero = result.syndrome_zero;
    if (syndrome_zero || *used >= opt->total_iters) {
      break;
    }
  }
  return syndrome_zero;
}

static void run_alone(const options_t *opt, tally_t *tally)
{
  static sector_t sector;

  for (int s = 0; s < opt->sectors; s++) {
    int used;
    int passes;
    int syndrome_zero;

    make_sector(opt, s, &sector);
    syndrome_zero = decode_alone(opt, &sector, &passes, &used);
    count_sector(tally, &sector, syndrome_zero, passes, used, 0);
  }
}

/* ============================================================================
 * Multi-read averaging
 * ========================================================================== */

/* Outcome codes of an averaged read that the runner can give */
enum { AVG_MERGED = 1, AVG_NO_SYNC = 2, AVG_SLIP = 3, AVG_ITR_ERROR = 4, AVG_TRUNCATED = 5,
       AVG_OUTCOMES = 6 };

static const char *const AVG_NAMES[AVG_OUTCOMES] = {
    "none", "merged", "no_sync", "slip", "itr_error", "truncated"};

typedef struct {
  long outcome[AVG_OUTCOMES];
  long rejected_rows;
  long erased_rows;  /* rows whose count is 0 after a merge */
  long unflagged;    /* merged reads whose signs show a slip without its flag */
  long unflagged_first;
} merges_t;

#ifndef FLW_FLOAT
/* Merge checks of the scheduler that a read of the runner can fail, in
 * their order. The accumulator is always held, the equalizer and target
 * never change during a run, and reads are decoded alone. */
static int merge_outcome(const sector_t *sector)
{
  if (!sector->has_data) {
    return sector->ends == 0 || (sector->flags & FLW_EVF_NO_SYNC) ? AVG_NO_SYNC : AVG_TRUNCATED;
  }
  if (sector->flags & FLW_EVF_CYCLE_SLIP) return AVG_SLIP;
  if (sector->flags & FLW_EVF_ITR_ERROR) return AVG_ITR_ERROR;
  return AVG_MERGED;
}
#endif

/* Every sector is read opt->reads times from its written track. A read that
 * passes the checks is merged and its average decoded, and any other read is
 * decoded alone, as the scheduler does. tally[n] counts the decode after
 * read n + 1. latest[n] counts the decode of the last merged average up to
 * read n + 1, which fails while no read is merged, and retry[n] fails a
 * sector only when no decode up to read n + 1 succeeded. */
static void run_average(const options_t *opt, tally_t tally[], tally_t latest[], tally_t retry[],
                        merges_t merges[])
{
#ifdef FLW_FLOAT
  (void)opt;
  (void)tally;
  (void)latest;
  (void)retry;
  (void)merges;
#else
  static sector_t sector;
  static flw_avg_t average;

  for (int s = 0; s < opt->sectors; s++) {
    int recovered = 0;
    int average_good = 0;
    int spent = 0;
    int spent_passes = 0;

    flw_avg_reset(&average);
    for (int read = 0; read < opt->reads; read++) {
      int outcome;
      int used;
      int passes;
      int syndrome_zero;

      make_read(opt, s, read, &sector);
      outcome = merge_outcome(&sector);
      merges[read].outcome[outcome]++;
      if (outcome == AVG_MERGED) {
        int span_lo = sector.cfg.erase_start;
        int span_hi = sector.cfg.erase_start + sector.cfg.erase_len - 1;
        int rejected = flw_avg_merge(&average, (int8_t (*)[FLW_AVG_ROW_BITS])sector.samples, span_lo,
                                     span_hi, opt->sign_limit, &span_lo, &span_hi);
        merges[read].rejected_rows += rejected;
        merges[read].unflagged += sector.wrong_window >= 0;
        merges[read].unflagged_first += sector.wrong_window >= 0 && average.reads == 1;
        sector.cfg.erase_start = span_lo <= span_hi ? span_lo : 0;
        sector.cfg.erase_len = span_lo <= span_hi ? span_hi - span_lo + 1 : 0;
        for (int row = 0; row < FLW_AVG_ROWS; row++) {
          merges[read].erased_rows += average.count[row] == 0;
        }
      }
      syndrome_zero = decode_alone(opt, &sector, &passes, &used);
      count_sector(&tally[read], &sector, syndrome_zero, passes, used, 0);
      if (!recovered) {
        spent += used;
        spent_passes += passes;
      }
      if (outcome == AVG_MERGED) {
        average_good = syndrome_zero && info_errors(&sector) == 0;
      }
      latest[read].sectors++;
      latest[read].failures += !average_good;
      recovered |= sector.has_data && syndrome_zero && info_errors(&sector) == 0;
      retry[read].sectors++;
      retry[read].failures += !recovered;
      retry[read].iterations += spent;
      retry[read].passes += spent_passes;
    }
  }
#endif
}

/* ============================================================================
 * Training
 * ========================================================================== */

/* Training sectors are read alone, and every one that ends with zero
 * syndrome trains the working set, which is written back before the next.
 * The set is then frozen for the counted sectors. Returns the sectors
 * trained on. */
static int run_training(const options_t *opt)
{
#ifdef FLW_FLOAT
  (void)opt;
  fprintf(stderr, "training runs in the fixed-point build only\n");
  exit(2);
#else
  static sector_t sector;
  static uint8_t decided[FLW_N_BITS];
  flw_train_t train;
  int passes_trained = 0;

  make_sector(opt, TRAIN_INDEX_BASE, &sector);
  flw_train_load(&train, &sector.cfg);
  for (int s = 0; s < opt->train_sectors; s++) {
    int used = 0;
    int syndrome_zero = 0;
    int last_pass = 0;

    make_sector(opt, TRAIN_INDEX_BASE + s, &sector);
    memset(sector.llr, 0, sizeof(sector.llr));
    for (int pass = 0; sector.has_data && pass < opt->passes && !syndrome_zero; pass++) {
      flw_ldpc_result_t result;
      int limit = opt->round_iters < opt->total_iters - used ? opt->round_iters
                                                               : opt->total_iters - used;
      sector.cfg.later = pass > 0;
      flw_det_pass(&sector.cfg, sector.samples, sector.llr);
      flw_ldpc_round(limit < 1 ? 1 : limit, opt->alpha, 0, sector.llr, &result);
      used += result.iterations;
      syndrome_zero = result.syndrome_zero;
      last_pass = pass + 1 == opt->passes;
      if (used >= opt->total_iters) break;
    }

    /* As in the block, a sector that used its last pass has given up its
     * sample array and is not trained on */
    if (!syndrome_zero || last_pass) continue;

    for (int k = 0; k < FLW_N_BITS; k++) decided[k] = (uint8_t)hard_bit(sector.llr[k]);
    flw_train_pass(&train, &opt->predictor, &sector.cfg, sector.samples, decided, -1);
    flw_train_result(&train, &trained_set);
    trained = 1;
    passes_trained++;
  }
  if (opt->trace) {
    fprintf(stderr, "trained on %d of %d sectors\n", passes_trained, opt->train_sectors);
    for (int p = 0; p < FLW_PATTERNS; p++) {
      fprintf(stderr, "pattern %2d: p1 %4d p2 %4d scale %3d bias %3d\n", p, trained_set.p1[p],
              trained_set.p2[p], trained_set.scale[p], trained_set.bias[p]);
    }
  }
  return passes_trained;
#endif
}

/* Trained set as one line a pattern: p1, p2, scale and bias in register units.
 * The floating-point build cannot train, so it reads the fixed point's set. */
static void read_predictors(const char *path)
{
  FILE *file = fopen(path, "r");
  int count = 0;

  if (file == NULL) {
    fprintf(stderr, "cannot open %s\n", path);
    exit(2);
  }
  for (int p = 0; p < FLW_PATTERNS; p++) {
    count += fscanf(file, "%d %d %d %d", &trained_set.p1[p], &trained_set.p2[p],
                    &trained_set.scale[p], &trained_set.bias[p]) == 4;
  }
  fclose(file);
  if (count != FLW_PATTERNS) {
    fprintf(stderr, "%s does not hold %d patterns\n", path, FLW_PATTERNS);
    exit(2);
  }
  trained = 1;
}

static void write_predictors(const char *path)
{
  FILE *file = fopen(path, "w");

  if (file == NULL || !trained) {
    fprintf(stderr, "cannot write %s%s\n", path, trained ? "" : ", no sector trained");
    exit(2);
  }
  for (int p = 0; p < FLW_PATTERNS; p++) {
    fprintf(file, "%d %d %d %d\n", trained_set.p1[p], trained_set.p2[p], trained_set.scale[p],
            trained_set.bias[p]);
  }
  if (fclose(file) != 0) {
    fprintf(stderr, "cannot write %s\n", path);
    exit(2);
  }
}

/* ============================================================================
 * Back-to-back sectors under the scheduler's rules
 * ========================================================================== */

enum { ST_FREE, ST_CAPTURE, ST_WAIT_DET, ST_DET, ST_WAIT_LDPC, ST_LDPC, ST_DONE, ST_DELIVER };

typedef struct {
  int state;
  int sample_slot;  /* -1 without a sample array */
  int llr_slot;
  int64_t fill_start;
  int64_t fill_end;
  int passes;
  int used;
  int rounds;
  int syndrome_zero;
  int released;
  int one_iteration;
  int stop_failed;
  int64_t round_start;
  sector_t data;
} entry_t;

static entry_t queue[QUEUE_DEPTH];
static flw_field_t round_input[FLW_N_BITS];

/* A sector of the stream arrives every period, its data field filling the
 * sample array over the capture time. The detector, decoder and formatter
 * each serve the oldest ready sector, and a sector that holds a sample array
 * is cut short when a newer one needs it. */
static void run_load(const options_t *opt, tally_t *tally)
{
  double bits_per_cycle = 4.0 + 3.0 * opt->zone / 7.0;
  double capture = FLW_N_BITS / bits_per_cycle;
  double period = (HEADER_BITS + FLW_N_BITS + MARK_BITS + GAP_BITS) / bits_per_cycle;
  int sample_owner[SLOTS];
  int llr_owner[SLOTS];
  int head = 0;
  int count = 0;
  int announced = 0;
  int64_t det_done = -1;
  int64_t ldpc_done = -1;
  int64_t fmt_done = -1;
  int det_entry = -1;
  int ldpc_entry = -1;
  int fmt_entry = -1;
  int limit_of_round = 0;
  flw_ldpc_result_t result = {0};

  for (int i = 0; i < SLOTS; i++) {
    sample_owner[i] = -1;
    llr_owner[i] = -1;
  }

  for (int64_t t = 0; announced < opt->sectors || count > 0; t++) {
    int filling = -1;
    int candidate = -1;
    int pressure;
    int free_samples = 0;
    int free_llr = 0;

    /* Data field start of the next sector */
    if (announced < opt->sectors
        && t >= (int64_t)(announced * period + HEADER_BITS / bits_per_cycle)) {
      int slot = -1;
      for (int i = SLOTS - 1; i >= 0; i--) {
        if (sample_owner[i] < 0) slot = i;
      }
      if (count == QUEUE_DEPTH || slot < 0) {
        static sector_t lost;
        make_sector(opt, announced, &lost);
        lost.has_data = 0;
        count_sector(tally, &lost, 0, 0, 0, 0);
      } else {
        int index = (head + count) % QUEUE_DEPTH;
        entry_t *e = &queue[index];
        memset(e, 0, offsetof(entry_t, data));
        make_sector(opt, announced, &e->data);
        e->sample_slot = slot;
        e->llr_slot = -1;
        sample_owner[slot] = index;
        e->fill_start = t;
        e->fill_end = t + (int64_t)capture;
        e->state = e->data.has_data ? ST_CAPTURE : ST_DONE;
        if (!e->data.has_data) {
          sample_owner[slot] = -1;
          e->sample_slot = -1;
        }
        count++;
      }
      announced++;
    }

    for (int n = 0; n < count; n++) {
      entry_t *e = &queue[(head + n) % QUEUE_DEPTH];
      if (e->state == ST_CAPTURE && t >= e->fill_end) e->state = ST_WAIT_DET;
    }

    /* Acknowledgements */
    if (det_entry >= 0 && t == det_done) {
      entry_t *e = &queue[det_entry];
      if (e->released) {
        e->stop_failed = 1;
        e->state = ST_DONE;
      } else {
        e->state = ST_WAIT_LDPC;
      }
      if (e->released || e->passes >= opt->passes) {
        sample_owner[e->sample_slot] = -1;
        e->sample_slot = -1;
      }
      det_entry = -1;
    }
    if (ldpc_entry >= 0 && t == ldpc_done) {
      entry_t *e = &queue[ldpc_entry];
      e->used += result.iterations;
      e->used = e->used > 127 ? 127 : e->used;
      e->rounds++;
      e->syndrome_zero = result.syndrome_zero;
      if (e->syndrome_zero || e->passes >= opt->passes || e->used >= opt->total_iters
          || e->released) {
        e->state = ST_DONE;
        if (e->sample_slot >= 0) {
          sample_owner[e->sample_slot] = -1;
          e->sample_slot = -1;
        }
      } else {
        e->state = ST_WAIT_DET;
      }
      ldpc_entry = -1;
    }
    if (fmt_entry >= 0 && t == fmt_done) {
      entry_t *e = &queue[fmt_entry];
      count_sector(tally, &e->data, e->syndrome_zero && !e->stop_failed, e->passes, e->used,
                   e->released);
      if (e->llr_slot >= 0) llr_owner[e->llr_slot] = -1;
      e->state = ST_FREE;
      head = (head + 1) % QUEUE_DEPTH;
      count--;
      fmt_entry = -1;
    }

    /* Pressure on the oldest sector that holds a sample array */
    for (int i = 0; i < SLOTS; i++) {
      free_samples += sample_owner[i] < 0;
      free_llr += llr_owner[i] < 0;
    }
    for (int n = 0; n < count; n++) {
      int index = (head + n) % QUEUE_DEPTH;
      entry_t *e = &queue[index];
      if (e->state == ST_CAPTURE) filling = index;
      if (candidate < 0 && e->sample_slot >= 0 && e->state != ST_CAPTURE) candidate = index;
    }
    pressure = free_samples == 0 && filling >= 0;
    if (pressure && candidate >= 0) {
      entry_t *e = &queue[candidate];
      entry_t *oldest = &queue[head];
      int row = (int)((t - queue[filling].fill_start) * ROWS / capture);
      /* A candidate that waits for an LLR array for its first pass makes the
       * oldest sector, in its last round, give way before the last-pass row */
      int llr_release = row < LAST_PASS_ROW && e->state == ST_WAIT_DET && e->llr_slot < 0
                        && free_llr == 0 && !oldest->released && oldest->sample_slot < 0
                        && (oldest->state == ST_WAIT_LDPC || oldest->state == ST_LDPC);
      if (llr_release) e = oldest;
      if ((row >= RELEASE_ROW || llr_release) && !e->released) {
        e->released = 1;
        if (e->state == ST_WAIT_DET) {
          sample_owner[e->sample_slot] = -1;
          e->sample_slot = -1;
          e->state = ST_DONE;
          if (e->rounds == 0) {
            e->stop_failed = 1;
          }
        } else if (e->state == ST_DET) {
          det_done = t + 1;
        } else if (e->state == ST_WAIT_LDPC) {
          if (e->sample_slot >= 0) sample_owner[e->sample_slot] = -1;
          e->sample_slot = -1;
          e->one_iteration = 1;
        } else if (e->state == ST_LDPC) {
          /* Rerun the round with the stop at this cycle */
          if (e->sample_slot >= 0) sample_owner[e->sample_slot] = -1;
          e->sample_slot = -1;
          memcpy(e->data.llr, round_input, sizeof(round_input));
          flw_ldpc_round(limit_of_round, opt->alpha, (int)(t - e->round_start), e->data.llr, &result);
          ldpc_done = e->round_start + flw_ldpc_done_cycle(result.circulants);
          ldpc_done = ldpc_done <= t ? t + 1 : ldpc_done;
        }
      }
    }

    /* Detector start */
    if (det_entry < 0) {
      for (int n = 0; n < count; n++) {
        int index = (head + n) % QUEUE_DEPTH;
        entry_t *e = &queue[index];
        int held = pressure && index == candidate
                   && (int)((t - queue[filling].fill_start) * ROWS / capture) >= LAST_PASS_ROW;
        if (e->state != ST_WAIT_DET || held || e->released) continue;
        if (e->llr_slot < 0) {
          if (free_llr == 0) continue;
          for (int i = SLOTS - 1; i >= 0; i--) {
            if (llr_owner[i] < 0) e->llr_slot = i;
          }
          llr_owner[e->llr_slot] = index;
          memset(e->data.llr, 0, sizeof(e->data.llr));
        }
        e->data.cfg.later = e->rounds > 0;
        flw_det_pass(&e->data.cfg, e->data.samples, e->data.llr);
        e->passes++;
        e->state = ST_DET;
        det_entry = index;
        det_done = t + DET_PASS_CYCLES;
        break;
      }
    }

    /* Decoder start */
    if (ldpc_entry < 0) {
      for (int n = 0; n < count; n++) {
        int index = (head + n) % QUEUE_DEPTH;
        entry_t *e = &queue[index];
        int limit = opt->round_iters < opt->total_iters - e->used ? opt->round_iters
                                                                    : opt->total_iters - e->used;
        if (e->state != ST_WAIT_LDPC) continue;
        limit = e->one_iteration ? 1 : (limit < 1 ? 1 : limit);
        memcpy(round_input, e->data.llr, sizeof(round_input));
        flw_ldpc_round(limit, opt->alpha, 0, e->data.llr, &result);
        limit_of_round = limit;
        e->round_start = t;
        e->state = ST_LDPC;
        ldpc_entry = index;
        ldpc_done = t + flw_ldpc_done_cycle(result.circulants);
        break;
      }
    }

    /* Delivery in order */
    if (fmt_entry < 0 && count > 0 && queue[head].state == ST_DONE) {
      fmt_entry = head;
      queue[head].state = ST_DELIVER;
      fmt_done = t + DELIVERY_CYCLES;
    }
  }
}

/* Sectors read with the equalizer and target adapting, none of them counted,
 * first at the reset steps and then at steps smaller by a shift of
 * fine_step, at the end of which the coefficients are frozen. The smaller
 * steps settle the outer taps, which the reset steps leave noisy at an SNR
 * near the operating point. */
#ifdef FLW_ADAPT
static int train(const options_t *opt)
{
  static sector_t sector;
  options_t training = *opt;
  int lost = 0;

  training.snr_db = opt->train_snr_db;
  training.tap = TAP_EQ;
  training.known_timing = 0;
  training.trace = 0;
  flw_adapt_load(settings.taps, settings.g1, settings.g2);
  settings.lms_en = 1;
  for (int t = 0; t < opt->train + opt->train_fine; t++) {
    if (t == opt->train) {
      settings.tap_step += opt->fine_step;
      settings.target_step += opt->fine_step;
    }
    make_sector(&training, TRAIN_INDEX + t, &sector);
    lost += !sector.has_data;
  }
  flw_adapt_coefficients(settings.taps, &settings.g1, &settings.g2);
  settings.lms_en = opt->adapt;
  settings.tap_step = RESET_TAP_STEP;
  settings.target_step = RESET_TGT_STEP;
  return lost;
}
#endif

static void print_line(const options_t *opt, const tally_t *tally, const char *suffix, int reads);

/* Share of the noise power at the bit centres that a re-read draws anew: the
 * track's noise, not the transition shifts written with it */
static double read_share(const options_t *opt)
{
  double noise = track_sigma(opt) * track_sigma(opt);
  double jitter = opt->jitter > 0.0
                      ? flw_plant_jitter_gain(opt->pw50) * jitter_rms(opt) * jitter_rms(opt)
                      : 0.0;
  return noise / (noise + jitter);
}

int main(int argc, char **argv)
{
  options_t opt;
  tally_t tally = {0};
  flw_rfe_cfg_t reset;
  int train_lost = 0;
  int trained_on = 0;

  parse(argc, argv, &opt);
  tally.trace = opt.trace;
  if (opt.draws != NULL && (tally.draws = fopen(opt.draws, "a")) == NULL) {
    fprintf(stderr, "cannot open %s\n", opt.draws);
    return 2;
  }
  if (flw_code_load() != 0) {
    fprintf(stderr, "code tables do not load\n");
    return 1;
  }

  /* Settings from the register reset values, the options and the training */
  flw_rfe_default_cfg(&reset);
  settings.ctle = opt.ctle >= 0 ? opt.ctle : reset.ctle;
  memcpy(settings.taps, reset.taps, sizeof(settings.taps));
  settings.g1 = reset.g1;
  settings.g2 = reset.g2;
  settings.tap_step = RESET_TAP_STEP;
  settings.target_step = RESET_TGT_STEP;
  if (opt.taps_in != NULL) read_taps(opt.taps_in);
#ifdef FLW_ADAPT
  if (opt.train > 0) {
    train_lost = train(&opt);
  } else if (opt.adapt) {
    flw_adapt_load(settings.taps, settings.g1, settings.g2);
    settings.lms_en = 1;
  }
#endif
  if (opt.taps_out != NULL) write_taps(opt.taps_out);
  if (opt.sectors == 0) return 0;
  if (opt.train_sectors > 0) {
    trained_on = run_training(&opt);
    if (opt.predictors_out != NULL) write_predictors(opt.predictors_out);
  } else if (opt.predictors_in != NULL) {
    read_predictors(opt.predictors_in);
  }

  if (opt.reads > 1) {
    static tally_t tallies[FLW_AVG_MAX_READS];
    static tally_t retries[FLW_AVG_MAX_READS];
    static tally_t latest[FLW_AVG_MAX_READS];
    static merges_t merges[FLW_AVG_MAX_READS];
    int failed = 0;

    for (int n = 0; n < opt.reads; n++) tallies[n].trace = opt.trace;
    run_average(&opt, tallies, latest, retries, merges);
    for (int n = 0; n < opt.reads; n++) {
      print_line(&opt, &tallies[n], "avg", n + 1);
      printf(" read_share %.4f reads %d", read_share(&opt), n + 1);
      for (int k = AVG_MERGED; k <= AVG_TRUNCATED; k++) {
        printf(" %s %ld", AVG_NAMES[k], merges[n].outcome[k]);
      }
      printf(" rejected_rows %ld zero_count_rows %ld unflagged_slips %ld of_them_first %ld\n",
             merges[n].rejected_rows, merges[n].erased_rows, merges[n].unflagged,
             merges[n].unflagged_first);
      print_line(&opt, &latest[n], "sum", n + 1);
      printf(" reads %d\n", n + 1);
      print_line(&opt, &retries[n], "any", n + 1);
      printf(" reads %d\n", n + 1);
      failed |= opt.max_failures >= 0 && tallies[n].failures > opt.max_failures;
    }
    return failed;
  }

  if (opt.load) {
    run_load(&opt, &tally);
  } else {
    run_alone(&opt, &tally);
  }
  print_line(&opt, &tally, NULL, 0);
  if (opt.path == PATH_FRONTEND) printf(" ctle %d", settings.ctle);
  if (opt.train > 0) {
    printf(" train_lost %d of %d", train_lost, opt.train + opt.train_fine);
  }
  if (opt.train_sectors > 0) printf(" trained_on %d of %d", trained_on, opt.train_sectors);
  printf("\n");
  if (tally.draws != NULL) fclose(tally.draws);
  return opt.max_failures >= 0 && tally.failures > opt.max_failures;
}

/* Runner line up to the counts, with an averaging suffix and read count */
static void print_line(const options_t *opt, const tally_t *tally, const char *suffix, int reads)
{
  static const char *const path_names[] = {"bitrate", "ideal", "frontend"};

#ifdef FLW_FLOAT
  printf("model float");
#else
  printf("model fixed");
#endif
#ifdef FLW_RFE_FLOAT
  printf("-%s", opt->path == PATH_FRONTEND ? "chain" : path_names[opt->path]);
#else
  printf("-%s", path_names[opt->path]);
#endif
  if (opt->path == PATH_FRONTEND) {
    printf("-zone%d", opt->zone);
    if (opt->tap != TAP_EQ) printf("-%s", TAP_NAMES[opt->tap]);
    if (opt->known_timing) printf("-known");
    if (opt->ctle >= 0) printf("-ctle");
    if (opt->taps_in != NULL || opt->train > 0) printf("-trained");
    if (opt->adapt) printf("-live");
  }
  if (opt->jitter > 0.0) printf("-jitter");
  if (opt->asperity > 0.0) printf("-asperity");
  if (opt->train_sectors > 0 || opt->predictors_in != NULL) printf("-predictors");
  if (opt->k_ext != RESET_K_EXT) printf("-kext%d", opt->k_ext);
  if (opt->k_ap != RESET_K_AP) printf("-kap%d", opt->k_ap);
  if (suffix != NULL) printf("-%s%d", suffix, reads);
  printf(" snr_db %.3f sectors %d failures %d bit_errors %ld mean_iterations %.2f mean_passes %.2f"
         " forced %d slips %d no_data %d k_dec %d slip_failures %d",
         opt->snr_db, opt->sectors, tally->failures, tally->bit_errors,
         (double)tally->iterations / opt->sectors, (double)tally->passes / opt->sectors,
         tally->forced, tally->slips, tally->no_data, opt->k_dec, tally->slip_failures);
}
