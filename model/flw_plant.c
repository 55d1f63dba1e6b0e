/* =============================================================================
 * flw_plant.c : erf transition plant with AWGN for the read-path model
 * ========================================================================== */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "flw_model.h"

#define PULSE_SPAN  4
#define SAMPLE_MAX  31
#define NOISE_LOBES 8
#define PI          3.141592653589793

/* ============================================================================
 * Random numbers
 * ========================================================================== */

void flw_rng_seed(flw_rng_t *rng, uint64_t seed)
{
  rng->state = seed ^ 0x9E3779B97F4A7C15ULL;
}

/* splitmix64 */
uint64_t flw_rng_next(flw_rng_t *rng)
{
  uint64_t z = (rng->state += 0x9E3779B97F4A7C15ULL);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static double uniform(flw_rng_t *rng)
{
  return ((double)(flw_rng_next(rng) >> 11) + 0.5) / 9007199254740992.0;
}

double flw_rng_gauss(flw_rng_t *rng)
{
  double u1 = uniform(rng);
  double u2 = uniform(rng);
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* ============================================================================
 * Channel
 * ========================================================================== */

/* Pulse of one bit cell, (s(t) - s(t - 1)) / 2 with s an erf transition */
static double pulse(double t, double pw50)
{
  double c = 2.0 * sqrt(log(2.0)) / pw50;
  return (erf(c * t) - erf(c * (t - 1.0))) / 2.0;
}

/* Noise per bit-rate sample relative to the main tap h(0), from the SNR of the
 * plant description */
double flw_plant_sigma(double snr_db)
{
  return pow(10.0, -snr_db / 20.0);
}

void flw_plant_samples(const uint8_t bits[FLW_N_BITS], double pw50, double sigma,
                       flw_rng_t *rng, flw_sample_t samples[FLW_N_BITS])
{
  double taps[2 * PULSE_SPAN + 1];
  double main_tap = pulse(0.0, pw50);

  for (int k = -PULSE_SPAN; k <= PULSE_SPAN; k++) {
    taps[k + PULSE_SPAN] = pulse((double)k, pw50) / main_tap;
  }

  for (int n = 0; n < FLW_N_BITS; n++) {
    double y = sigma * flw_rng_gauss(rng);
    for (int k = -PULSE_SPAN; k <= PULSE_SPAN; k++) {
      int bit = n - k;
      if (bit >= 0 && bit < FLW_N_BITS) {
        y += taps[k + PULSE_SPAN] * (bits[bit] ? 1.0 : -1.0);
      }
    }
    y *= 8.0;
#ifdef FLW_FLOAT
    samples[n] = (float)y;
#else
    y = floor(y + 0.5);
    y = y > SAMPLE_MAX ? SAMPLE_MAX : (y < -SAMPLE_MAX - 1 ? -SAMPLE_MAX - 1 : y);
    samples[n] = (flw_sample_t)y;
#endif
  }
}

void flw_plant_det_cfg(double pw50, double sigma, flw_det_cfg_t *cfg)
{
  double main_tap = pulse(0.0, pw50);
  int scale = (int)floor(64.0 / (sigma * sqrt(2.0)) + 0.5);

  cfg->g1 = (int)floor(32.0 * pulse(1.0, pw50) / main_tap + 0.5);
  cfg->g2 = (int)floor(32.0 * pulse(2.0, pw50) / main_tap + 0.5);
  for (int p = 0; p < FLW_PATTERNS; p++) {
    cfg->p1[p] = 0;
    cfg->p2[p] = 0;
    cfg->scale[p] = scale > 255 ? 255 : scale;
    cfg->bias[p] = 0;
  }
  cfg->k_ext = 8;
  cfg->k_ap = 8;
  cfg->k_dec = 4;
  cfg->later = 0;
  cfg->erase_start = 0;
  cfg->erase_len = 0;
}

int flw_plant_sector(flw_rng_t *rng, uint64_t lba, double pw50, double sigma,
                     uint8_t payload[FLW_PAYLOAD_BYTES], uint8_t codeword[FLW_N_BITS],
                     flw_sample_t samples[FLW_N_BITS])
{
  int weight;

  if (flw_h_circulants() == 0 && flw_code_load() != 0) {
    return -1;
  }
  for (int i = 0; i < FLW_PAYLOAD_BYTES; i++) {
    payload[i] = (uint8_t)flw_rng_next(rng);
  }
  weight = flw_encode_sector(payload, lba, codeword);
  flw_plant_samples(codeword, pw50, sigma, rng, samples);
  return weight;
}

/* ============================================================================
 * Track read at any instant
 * ========================================================================== */

static void track_noise(flw_track_t *track, double sigma, flw_rng_t *rng)
{
  for (int j = 0; j < track->count + 2 * FLW_TRACK_LEAD; j++) {
    track->noise[j] = sigma * flw_rng_gauss(rng);
  }
}

int flw_track_init(flw_track_t *track, const uint8_t *bits, int count, double pw50, double sigma,
                   flw_rng_t *rng)
{
  track->bits = bits;
  track->count = count;
  track->pw50 = pw50;
  track->shift = NULL;
  track->asperity_start = 0.0;
  track->asperity_amplitude = 0.0;
  track->asperity_decay = 1.0;
  track->noise = (double *)malloc((size_t)(count + 2 * FLW_TRACK_LEAD) * sizeof(double));
  if (track->noise == NULL) {
    return -1;
  }
  track_noise(track, sigma, rng);
  return 0;
}

/* The bits and transition shifts stay as written */
void flw_track_reread(flw_track_t *track, double sigma, flw_rng_t *rng)
{
  track->asperity_amplitude = 0.0;
  track_noise(track, sigma, rng);
}

void flw_track_asperity(flw_track_t *track, double start, double amplitude, double decay)
{
  track->asperity_start = start;
  track->asperity_amplitude = amplitude;
  track->asperity_decay = decay;
}

int flw_track_jitter(flw_track_t *track, double jitter, flw_rng_t *rng)
{
  track->shift = (double *)calloc((size_t)track->count + 1, sizeof(double));
  if (track->shift == NULL) {
    return -1;
  }
  for (int k = 0; k <= track->count; k++) {
    int now = k < track->count ? track->bits[k] : 0;
    int before = k > 0 ? track->bits[k - 1] : 0;
    if (now != before) {
      track->shift[k] = jitter * flw_rng_gauss(rng);
    }
  }
  return 0;
}

void flw_track_free(flw_track_t *track)
{
  free(track->noise);
  free(track->shift);
  track->noise = NULL;
  track->shift = NULL;
}

static double magnetization(const flw_track_t *track, long k)
{
  return k >= 0 && k < track->count ? 2.0 * track->bits[k] - 1.0 : -1.0;
}

double flw_track_read(const flw_track_t *track, double t)
{
  long window = (long)ceil(3.0 * track->pw50) + 3;
  long center = (long)floor(t);
  double scale = 2.0 * sqrt(log(2.0)) / track->pw50;
  double value = magnetization(track, center - window - 1);

  /* Readback from the magnetization before the window and the steps in it */
  for (long k = center - window; k <= center + window; k++) {
    double step = (magnetization(track, k) - magnetization(track, k - 1)) / 2.0;
    if (step != 0.0) {
      double shift = track->shift != NULL && k >= 0 && k <= track->count ? track->shift[k] : 0.0;
      value += step * (1.0 + erf(scale * (t - (double)k - shift)));
    }
  }

  /* Noise of one value per bit period, Lanczos-interpolated */
  for (long j = center - NOISE_LOBES + 1; j <= center + NOISE_LOBES; j++) {
    long cell = j + FLW_TRACK_LEAD;
    double x = t - (double)j;
    double kernel = 1.0;
    if (cell < 0 || cell >= track->count + 2 * FLW_TRACK_LEAD) {
      continue;
    }
    if (x != 0.0) {
      kernel = sin(PI * x) * sin(PI * x / NOISE_LOBES) / (PI * x * PI * x / NOISE_LOBES);
    }
    value += track->noise[cell] * kernel;
  }

  if (track->asperity_amplitude != 0.0 && t >= track->asperity_start) {
    value += track->asperity_amplitude * exp(-(t - track->asperity_start) / track->asperity_decay);
  }
  return value;
}

double flw_plant_main_tap(double pw50)
{
  return pulse(0.0, pw50);
}

/* Each transition moves the two bit-centre samples beside it and the two
 * beyond, by the erf slope at their distance, and random data has a
 * transition at a boundary half of the time */
double flw_plant_jitter_gain(double pw50)
{
  double c = 2.0 * sqrt(log(2.0)) / pw50;
  double sum = 0.0;

  for (int m = 0; m < PULSE_SPAN; m++) {
    double d = m + 0.5;
    double slope = 2.0 * c / sqrt(PI) * exp(-c * c * d * d);
    sum += 2.0 * slope * slope;
  }
  return 0.5 * sum;
}

/* ============================================================================
 * Media read back through the analog front end
 * ========================================================================== */

#define NOISE_RING  1024
#define ERF_SCALE   1.6651092223153954  /* 2 sqrt(ln 2) */

struct flw_media {
  long bits;
  signed char *mag;
  double *shift;
  double pw50;
  double jitter;
  double nlts;
  double sigma;
  flw_rng_t rng;
  /* read head */
  double position;
  double step;
  long noise_next;  /* first bit period without a drawn noise value */
  double noise[NOISE_RING];
  int noise_tied;
  uint64_t noise_key;
  /* analog front end */
  double gain_db;
  double previous;
};

flw_media_t *flw_media_new(long bits, double pw50, double snr_db, double jitter, double nlts,
                           uint64_t seed)
{
  flw_media_t *media = (flw_media_t *)calloc(1, sizeof(*media));
  if (media == NULL) return NULL;
  media->mag = (signed char *)malloc((size_t)bits);
  media->shift = (double *)calloc((size_t)bits, sizeof(double));
  if (media->mag == NULL || media->shift == NULL) {
    flw_media_free(media);
    return NULL;
  }
  memset(media->mag, -1, (size_t)bits);
  media->bits = bits;
  media->pw50 = pw50;
  media->jitter = jitter;
  media->nlts = nlts;
  media->sigma = erf(ERF_SCALE / pw50) / 2.0 * pow(10.0, -snr_db / 20.0);
  flw_rng_seed(&media->rng, seed);
  return media;
}

void flw_media_free(flw_media_t *media)
{
  if (media == NULL) return;
  free(media->mag);
  free(media->shift);
  free(media);
}

double flw_media_uniform(flw_media_t *media)
{
  return uniform(&media->rng);
}

void flw_media_write(flw_media_t *media, long start, const uint8_t *bits, long count,
                     unsigned precomp)
{
  for (long i = 0; i < count; i++) {
    long k = start + i;
    int index = ((i >= 2 ? bits[i - 2] : 0) << 2) | ((i >= 1 ? bits[i - 1] : 0) << 1) | bits[i];
    int code = (int)(precomp >> (2 * index)) & 3;
    signed char a = bits[i] ? 1 : -1;
    if (k < 2 || k >= media->bits) continue;
    media->mag[k] = a;
    media->shift[k] = 0.0;
    if (a != media->mag[k - 1]) {
      media->shift[k] = media->jitter * flw_rng_gauss(&media->rng) - code / 32.0;
      if (media->mag[k - 1] != media->mag[k - 2]) media->shift[k] += media->nlts;
    }
  }
}

void flw_media_start_read(flw_media_t *media, double position, double samples_per_bit,
                          double offset)
{
  media->step = (1.0 + offset) / samples_per_bit;
  media->position = position + media->step * uniform(&media->rng);
  media->noise_next = (long)floor(media->position) - NOISE_LOBES;
  media->gain_db = -12.0;
  media->previous = 0.0;
}

void flw_media_tie_noise(flw_media_t *media, uint64_t key)
{
  media->noise_tied = 1;
  media->noise_key = key;
}

void flw_media_restart_analog(flw_media_t *media)
{
  media->gain_db = -12.0;
  media->previous = 0.0;
}

double flw_media_position(const flw_media_t *media)
{
  return media->position;
}

double flw_media_step(const flw_media_t *media)
{
  return media->step;
}

static double media_signal(const flw_media_t *media, double t)
{
  long window = (long)ceil(3.0 * media->pw50) + 3;
  long low = (long)floor(t) - window;
  long high = (long)floor(t) + window;
  double scale = ERF_SCALE / media->pw50;
  double value;

  if (low < 1) low = 1;
  if (high >= media->bits) high = media->bits - 1;
  value = media->mag[low - 1];
  for (long k = low; k <= high; k++) {
    if (media->mag[k] != media->mag[k - 1]) {
      value += (media->mag[k] - media->mag[k - 1]) / 2.0
               * (1.0 + erf(scale * (t - (double)k - media->shift[k])));
    }
  }
  return value;
}

/* One Gaussian value per bit period, interpolated with an eight-lobe Lanczos
 * kernel, so the noise is band-limited to half the bit rate */
static double media_noise(flw_media_t *media, double t)
{
  long center = (long)floor(t);
  double sum = 0.0;

  while (media->noise_next <= center + NOISE_LOBES) {
    double value;
    if (media->noise_tied) {
      flw_rng_t cell;
      flw_rng_seed(&cell, media->noise_key + 0xD1B54A32D192ED03ULL * (uint64_t)media->noise_next);
      value = flw_rng_gauss(&cell);
    } else {
      value = flw_rng_gauss(&media->rng);
    }
    media->noise[media->noise_next & (NOISE_RING - 1)] = media->sigma * value;
    media->noise_next++;
  }
  for (long j = center - NOISE_LOBES + 1; j <= center + NOISE_LOBES; j++) {
    double x = t - (double)j;
    double kernel = 1.0;
    if (x != 0.0) {
      kernel = sin(PI * x) * sin(PI * x / NOISE_LOBES) / (PI * x * PI * x / NOISE_LOBES);
    }
    sum += media->noise[j & (NOISE_RING - 1)] * kernel;
  }
  return sum;
}

void flw_media_adc(flw_media_t *media, int vga, int ctle, int adc[FLW_LANES])
{
  double target = -12.0 + vga * 24.0 / 256.0;
  media->gain_db += (target - media->gain_db) / 16.0;
  for (int i = 0; i < FLW_LANES; i++) {
    double t = media->position;
    double amplified = pow(10.0, media->gain_db / 20.0) * (media_signal(media, t) + media_noise(media, t));
    double boosted = amplified + ctle / 16.0 * (amplified - media->previous);
    long code = (long)floor(16.0 * boosted + 0.5);
    media->previous = amplified;
    adc[i] = code > 31 ? 31 : (code < -32 ? -32 : (int)code);
    media->position += media->step;
  }
}
