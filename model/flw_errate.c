/* =============================================================================
 * flw_errate.c : sector failure rate of the read-path model
 * ========================================================================== */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "flw_model.h"

#define PW50_DEFAULT 1.0

typedef struct {
  double pw50;
  double snr_db;
  int sectors;
  int passes;
  int round_iters;
  int total_iters;
  int alpha;
  uint64_t seed;
} options_t;

static void usage(const char *name)
{
  fprintf(stderr,
          "usage: %s --snr DB [--sectors N] [--seed S] [--passes P] [--round-iters I]\n"
          "          [--total-iters T] [--alpha A] [--pw50 X]\n",
          name);
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt)
{
  opt->pw50 = PW50_DEFAULT;
  opt->snr_db = NAN;
  opt->sectors = 100;
  opt->passes = 1;
#ifdef FLW_FLOAT
  opt->round_iters = FLW_FLOAT_ITERATIONS;
  opt->total_iters = FLW_FLOAT_ITERATIONS;
#else
  opt->round_iters = 10;
  opt->total_iters = 30;
#endif
  opt->alpha = 6;
  opt->seed = 1;

  for (int i = 1; i < argc; i++) {
    if (i + 1 >= argc) {
      usage(argv[0]);
    }
    if (!strcmp(argv[i], "--snr")) {
      opt->snr_db = atof(argv[++i]);
    } else if (!strcmp(argv[i], "--sectors")) {
      opt->sectors = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--seed")) {
      opt->seed = strtoull(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--passes")) {
      opt->passes = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--round-iters")) {
      opt->round_iters = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--total-iters")) {
      opt->total_iters = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--alpha")) {
      opt->alpha = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--pw50")) {
      opt->pw50 = atof(argv[++i]);
    } else {
      usage(argv[0]);
    }
  }
  if (isnan(opt->snr_db) || opt->sectors <= 0 || opt->passes <= 0) {
    usage(argv[0]);
  }
}

/* ============================================================================
 * One sector
 * ========================================================================== */

/* Returns the number of information bits in error */
static int run_sector(const options_t *opt, int index, int *iterations)
{
  static uint8_t payload[FLW_PAYLOAD_BYTES];
  static uint8_t codeword[FLW_N_BITS];
  static flw_sample_t samples[FLW_N_BITS];
  static flw_field_t llr[FLW_N_BITS];
  double sigma = flw_plant_sigma(opt->snr_db);
  flw_det_cfg_t cfg;
  flw_rng_t rng;
  int used = 0;
  int errors = 0;

  flw_rng_seed(&rng, opt->seed * 1000003ULL + (uint64_t)index);
  if (flw_plant_sector(&rng, (uint64_t)index, opt->pw50, sigma, payload, codeword, samples) != 0) {
    fprintf(stderr, "encoder gave a nonzero syndrome\n");
    exit(1);
  }
  flw_plant_det_cfg(opt->pw50, sigma, &cfg);
  memset(llr, 0, sizeof(llr));

  for (int pass = 0; pass < opt->passes; pass++) {
    flw_ldpc_result_t result;
    int limit = opt->round_iters;

    if (limit > opt->total_iters - used) {
      limit = opt->total_iters - used;
    }
    cfg.later = pass > 0;
    flw_det_pass(&cfg, samples, llr);
    flw_ldpc_round(limit, opt->alpha, 0, llr, &result);
    used += result.iterations;
    if (result.syndrome_zero || used >= opt->total_iters) {
      break;
    }
  }

  for (int m = 0; m < FLW_K_BITS; m++) {
#ifdef FLW_FLOAT
    int hard = llr[m].hard;
#else
    int hard = (llr[m] >> 4) & 1;
#endif
    errors += hard != codeword[m];
  }
  *iterations = used;
  return errors;
}

int main(int argc, char **argv)
{
  options_t opt;
  int failures = 0;
  long bit_errors = 0;
  long iterations = 0;

  parse(argc, argv, &opt);
  if (flw_code_load() != 0) {
    fprintf(stderr, "code tables do not load\n");
    return 1;
  }
  for (int s = 0; s < opt.sectors; s++) {
    int used;
    int errors = run_sector(&opt, s, &used);
    failures += errors > 0;
    bit_errors += errors;
    iterations += used;
  }
#ifdef FLW_FLOAT
  printf("model float");
#else
  printf("model fixed");
#endif
  printf(" snr_db %.3f sectors %d failures %d bit_errors %ld mean_iterations %.2f\n", opt.snr_db,
         opt.sectors, failures, bit_errors, (double)iterations / opt.sectors);
  return 0;
}
