/* =============================================================================
 * flw_rfe_draw.h : onset and surroundings of a cycle slip
 * ========================================================================== */

#ifndef FLW_RFE_DRAW_H
#define FLW_RFE_DRAW_H

#include <math.h>
#include <stdint.h>
#include <stdio.h>

#define DRAW_RING (1 << 20)

/* Track position and slicer decision of every output, by stream index */
typedef struct {
  double position[DRAW_RING];
  signed char decision[DRAW_RING];
} draw_stream_t;

typedef struct {
  long slip_at;          /* data bit of the first output whose bit moves, -1 without */
  int moved;             /* bits the outputs moved there, positive when they fall late */
  double error[4];       /* mean timing error over outputs -512, -256, -128, -32 to the next */
  int slicer_near;       /* slicer errors over the 64 outputs before the slip */
  int slicer_far;        /* over the 448 outputs before those */
  long slicer_errors;    /* over the data field before the slip */
  long slicer_outputs;
} draw_slip_t;

static const int DRAW_EDGES[5] = {-512, -256, -128, -32, 0};

static long draw_bit(const draw_stream_t *stream, long index, double lock)
{
  return lround(stream->position[index & (DRAW_RING - 1)] - lock);
}

static double draw_error(const draw_stream_t *stream, long index, double lock)
{
  double x = stream->position[index & (DRAW_RING - 1)] - lock;
  return x - (double)lround(x);
}

/* Written bit under output index, against the track's bits from track bit 0 */
static int draw_wrong(const draw_stream_t *stream, long index, double lock, const uint8_t *bits,
                      long bit_count)
{
  long bit = draw_bit(stream, index, lock);
  int written = bit >= 0 && bit < bit_count ? bits[bit] : 0;
  int decision = stream->decision[index & (DRAW_RING - 1)];
  return decision >= 0 && decision != written;
}

/* First output of the data field whose bit differs from the written one it
 * should carry, and the timing error and slicer errors ahead of it */
static void draw_find(const draw_stream_t *stream, long first, long count, long data_bit,
                      double lock, const uint8_t *bits, long bit_count, draw_slip_t *slip)
{
  long at = -1;

  slip->slip_at = -1;
  slip->moved = 0;
  slip->slicer_errors = 0;
  slip->slicer_outputs = 0;
  for (long i = first; i < first + count; i++) {
    long moved = draw_bit(stream, i, lock) - (data_bit + (i - first));
    if (moved != 0) {
      at = i;
      slip->slip_at = i - first;
      slip->moved = (int)moved;
      break;
    }
    slip->slicer_errors += draw_wrong(stream, i, lock, bits, bit_count);
    slip->slicer_outputs++;
  }
  if (at < 0) at = first + count;

  for (int w = 0; w < 4; w++) {
    double sum = 0.0;
    for (long i = at + DRAW_EDGES[w]; i < at + DRAW_EDGES[w + 1]; i++) sum += draw_error(stream, i, lock);
    slip->error[w] = sum / (double)(DRAW_EDGES[w + 1] - DRAW_EDGES[w]);
  }
  slip->slicer_near = 0;
  slip->slicer_far = 0;
  for (long i = at - 512; i < at; i++) {
    int wrong = draw_wrong(stream, i, lock, bits, bit_count);
    if (i >= at - 64) {
      slip->slicer_near += wrong;
    } else {
      slip->slicer_far += wrong;
    }
  }
}

/* One line a sector, the same for both harnesses, without its end */
static void draw_format(char *line, size_t size, const char *source, unsigned long long seed,
                        long sector, int zone, double snr_db, double offset, double phase,
                        double load_error, double refined_error, int flagged,
                        const draw_slip_t *slip)
{
  snprintf(line, size,
           "draw %s seed %llu sector %ld zone %d snr %.2f offset %+.5f phase %.4f load %+.4f"
           " refined %+.4f flag %d slip_at %ld moved %+d error %+.3f %+.3f %+.3f %+.3f"
           " slicer_near %d slicer_far %d slicer_rate %.4f",
           source, seed, sector, zone, snr_db, 100.0 * offset, phase, 100.0 * load_error,
           100.0 * refined_error, flagged, slip->slip_at, slip->moved, slip->error[0],
           slip->error[1], slip->error[2], slip->error[3], slip->slicer_near, slip->slicer_far,
           slip->slicer_outputs ? (double)slip->slicer_errors / (double)slip->slicer_outputs : 0.0);
}

#endif
