/* =============================================================================
 * flw_rfe_track.h : sector fields and output positions on a model track
 * ========================================================================== */

#ifndef FLW_RFE_TRACK_H
#define FLW_RFE_TRACK_H

/* Included after flw_rfe.c, whose state it reads */

#define EQ_LAG      8   /* stream index of an output minus its placement index */
#define FE_LAG      20  /* edges from the ADC word to the interpolator's base word */
#define OUTPUT_RING (1 << 20)
#define EDGE_RING   (1 << 16)

static double output_at[OUTPUT_RING];
static double word_at[EDGE_RING];

static void push_tone(uint8_t *bits, int *count, int length)
{
  for (int i = 0; i < length; i++) bits[(*count)++] = (uint8_t)(i % 4 >= 2);
}

static void push_mark(uint8_t *bits, int *count, unsigned mark)
{
  for (int i = 15; i >= 0; i--) bits[(*count)++] = (uint8_t)((mark >> i) & 1);
}

/* Preamble, SM1, gap tone, SM2, random data and postamble */
static int push_sector(flw_media_t *media, uint8_t *bits)
{
  int count = 0;
  push_tone(bits, &count, 128);
  push_mark(bits, &count, MARK_SM1);
  push_tone(bits, &count, 32);
  push_mark(bits, &count, MARK_SM2);
  for (int i = 0; i < FLW_N_BITS; i++) bits[count++] = (uint8_t)(flw_media_uniform(media) < 0.5);
  push_mark(bits, &count, MARK_POST);
  return count;
}

/* The interface asks that the field reach the ADC port within 4 bits of the
 * word of the cycle after the gate is first seen high, so the gate is raised
 * one cycle ahead of the word whose first sample passes the drawn point, as
 * the testbench does */
static inline double gate_point(const flw_media_t *media, long first, double draw)
{
  return (double)first - 4.0 + draw * (8.0 - FLW_LANES * flw_media_step(media));
}

static inline int gate_due(const flw_media_t *media, double point)
{
  return flw_media_position(media) + FLW_LANES * flw_media_step(media) >= point;
}

/* Track position of every output the accumulator places at the coming edge,
 * called before the edge with the read position of the ADC word */
static void place_outputs(const flw_rfe_t *rfe, const flw_media_t *media, long *placed)
{
  const itr_t *itr = &rfe->itr;
  int64_t t = rfe->edge;
  const itr_in_t *now, *before, *older;

  word_at[t & (EDGE_RING - 1)] = flw_media_position(media);
  if (t < SAMPLE_DELAY + 2) return;
  now = &itr->hist[(t - SAMPLE_DELAY) & (HIST - 1)];
  before = &itr->hist[(t - SAMPLE_DELAY - 1) & (HIST - 1)];
  older = &itr->hist[(t - SAMPLE_DELAY - 2) & (HIST - 1)];
  if (!(now->valid && before->valid && older->valid)) return;
  for (int k = 0; k < FLW_LANES; k++) {
    int64_t q = itr->p + itr->table[k];
    if (q >= (8LL << 22)) break;
    output_at[(*placed + EQ_LAG) & (OUTPUT_RING - 1)] =
        word_at[(t - FE_LAG) & (EDGE_RING - 1)] + q / 4194304.0 * flw_media_step(media);
    (*placed)++;
  }
}

#endif
