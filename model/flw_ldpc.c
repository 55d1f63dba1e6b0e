/* =============================================================================
 * flw_ldpc.c : decoder model, layered normalized min-sum
 * ========================================================================== */

#include <float.h>
#include <string.h>

#include "flw_model.h"

#ifdef FLW_FLOAT
typedef float msg_t;
#define MAG_INIT FLT_MAX
#else
typedef int msg_t;
#define MAG_INIT 15
#endif

#define READ_OFFSET     3
#define OUTPUT_OVERHEAD 161

typedef struct {
  msg_t min1[FLW_Z];
  msg_t min2[FLW_Z];
  int index[FLW_Z];
  uint8_t sign[FLW_Z];
} layer_state_t;

static layer_state_t state[FLW_LAYERS];
static int committed[FLW_LAYERS];
static uint8_t edge_sign[FLW_LAYERS][FLW_COLUMNS][FLW_Z];
static int position[FLW_LAYERS][FLW_COLUMNS];
static int factor;

/* ============================================================================
 * Field access
 * ========================================================================== */

static msg_t channel_value(flw_field_t field)
{
#ifdef FLW_FLOAT
  return field.value;
#else
  int magnitude = field & 0xF;
  return (field >> 4) ? -magnitude : magnitude;
#endif
}

static int field_hard(flw_field_t field)
{
#ifdef FLW_FLOAT
  return field.hard;
#else
  return (field >> 4) & 1;
#endif
}

static flw_field_t decoder_field(int hard, msg_t extrinsic)
{
  flw_field_t field;
#ifdef FLW_FLOAT
  field.hard = (uint8_t)hard;
  field.value = extrinsic;
#else
  int clipped = extrinsic > 7 ? 7 : (extrinsic < -7 ? -7 : extrinsic);
  field = (flw_field_t)((hard << 4) | (clipped & 0xF));
#endif
  return field;
}

/* ============================================================================
 * Message rebuild
 * ========================================================================== */

static msg_t scaled(msg_t magnitude)
{
#ifdef FLW_FLOAT
  return magnitude * (float)factor / 8.0f;
#else
  return (magnitude * factor + 4) >> 3;
#endif
}

static msg_t message(int layer, int column, int row)
{
  const layer_state_t *st = &state[layer];
  msg_t magnitude;

  if (!committed[layer]) {
    return 0;
  }
  magnitude = st->index[row] == position[layer][column] ? st->min2[row] : st->min1[row];
  magnitude = scaled(magnitude);
  return (st->sign[row] ^ edge_sign[layer][column][row]) ? -magnitude : magnitude;
}

static int app_hard(msg_t app, flw_field_t field)
{
  return app < 0 || (app == 0 && field_hard(field));
}

/* ============================================================================
 * Layer update
 * ========================================================================== */

/* Returns 1 when every row parity of the layer is even */
static int run_layer(int layer, const flw_field_t llr[FLW_N_BITS])
{
  static layer_state_t acc;
  static uint8_t parity[FLW_Z];
  static uint8_t signs[FLW_Z];
  int start = flw_code_layer_start_of(layer);
  int length = flw_code_layer_length_of(layer);
  int even = 1;

  for (int i = 0; i < FLW_Z; i++) {
    acc.min1[i] = MAG_INIT;
    acc.min2[i] = MAG_INIT;
    acc.index[i] = 0;
    acc.sign[i] = 0;
    parity[i] = 0;
  }

  for (int p = 0; p < length; p++) {
    int edge_layer, column, shift;
    int others[3], shifts[3], weight;

    flw_code_edge(start + p, &edge_layer, &column, &shift);
    weight = flw_code_column(column, others, shifts);

    for (int i = 0; i < FLW_Z; i++) {
      flw_field_t field = llr[FLW_Z * column + (i + shift) % FLW_Z];
      msg_t q = channel_value(field);
      msg_t app;
      msg_t magnitude;
      int hard;

      for (int o = 0; o < weight; o++) {
        if (others[o] != layer) {
          q += message(others[o], column, (i + shift - shifts[o] + 2 * FLW_Z) % FLW_Z);
        }
      }
      app = q + message(layer, column, i);
      hard = app_hard(app, field);

      signs[i] = (uint8_t)(q < 0);
      magnitude = q < 0 ? -q : q;
#ifndef FLW_FLOAT
      magnitude = magnitude > 15 ? 15 : magnitude;
#endif
      if (magnitude < acc.min1[i]) {
        acc.min2[i] = acc.min1[i];
        acc.min1[i] = magnitude;
        acc.index[i] = p;
      } else if (magnitude < acc.min2[i]) {
        acc.min2[i] = magnitude;
      }
      acc.sign[i] ^= signs[i];
      parity[i] ^= (uint8_t)hard;
    }
    memcpy(edge_sign[layer][column], signs, sizeof(signs));
  }

  state[layer] = acc;
  committed[layer] = 1;
  for (int i = 0; i < FLW_Z; i++) {
    even &= !parity[i];
  }
  return even;
}

/* ============================================================================
 * Round
 * ========================================================================== */

static void init_positions(void)
{
  static int ready;

  if (ready) {
    return;
  }
  for (int l = 0; l < FLW_LAYERS; l++) {
    for (int j = 0; j < FLW_COLUMNS; j++) {
      position[l][j] = flw_code_position(l, j);
    }
  }
  ready = 1;
}

static int layer_first_read(int n)
{
  int per_iteration = flw_code_edges();
  return READ_OFFSET + per_iteration * (n / FLW_LAYERS) + flw_code_layer_start_of(n % FLW_LAYERS);
}

static int syndrome_zero(const flw_field_t llr[FLW_N_BITS])
{
  static uint8_t checks[FLW_LAYERS][FLW_Z];

  memset(checks, 0, sizeof(checks));
  for (int e = 0; e < flw_code_edges(); e++) {
    int layer, column, shift;
    flw_code_edge(e, &layer, &column, &shift);
    for (int i = 0; i < FLW_Z; i++) {
      checks[layer][i] ^= (uint8_t)field_hard(llr[FLW_Z * column + (i + shift) % FLW_Z]);
    }
  }
  for (int l = 0; l < FLW_LAYERS; l++) {
    for (int i = 0; i < FLW_Z; i++) {
      if (checks[l][i]) {
        return 0;
      }
    }
  }
  return 1;
}

void flw_ldpc_round(int iter_limit, int alpha, int stop_cycle, flw_field_t llr[FLW_N_BITS],
                    flw_ldpc_result_t *result)
{
  static flw_field_t input[FLW_N_BITS];
  int total = FLW_LAYERS * iter_limit;
  int run = 0;
  int layers = 0;
  int circulants = 0;
  int changed = 0;

  init_positions();
  factor = (alpha & 7) == 0 ? 8 : (alpha & 7);
  memset(committed, 0, sizeof(committed));
  memcpy(input, llr, sizeof(input));

  for (int n = 0; n < total; n++) {
    int layer = n % FLW_LAYERS;
    int run_before = run;

    if (n >= 1 && stop_cycle >= 1 && stop_cycle <= layer_first_read(n) - 3) {
      break;
    }
    run = run_layer(layer, input) ? run + 1 : 0;
    layers++;
    circulants += flw_code_layer_length_of(layer);
    if (run_before >= FLW_LAYERS) {
      break;
    }
  }

  /* Output pass */
  for (int j = 0; j < FLW_COLUMNS; j++) {
    int others[3], shifts[3];
    int weight = flw_code_column(j, others, shifts);
    for (int n = 0; n < FLW_Z; n++) {
      flw_field_t field = input[FLW_Z * j + n];
      msg_t extrinsic = 0;
      int hard;
      for (int o = 0; o < weight; o++) {
        extrinsic += message(others[o], j, (n - shifts[o] + FLW_Z) % FLW_Z);
      }
      hard = app_hard(channel_value(field) + extrinsic, field);
      changed += hard != field_hard(field);
      llr[FLW_Z * j + n] = decoder_field(hard, extrinsic);
    }
  }

  result->syndrome_zero = syndrome_zero(llr);
  result->iterations = (layers + FLW_LAYERS - 1) / FLW_LAYERS;
  result->changed = changed;
  result->layers = layers;
  result->circulants = circulants;
}

int flw_ldpc_done_cycle(int circulants)
{
  return circulants + OUTPUT_OVERHEAD;
}
