/* =============================================================================
 * flw_dpi_rfe.c : DPI-C calls of the read front end model
 * ========================================================================== */

#include <stdint.h>
#include <string.h>

#include "flw_rfe.h"

/* The simulator builds these files as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Setting numbers of flw_dpi_rfe_set */
enum {
  RFE_FE_CFG,
  RFE_TA_CFG,
  RFE_ITR_CFG,
  RFE_SYNC_CFG,
  RFE_CTRL,
  RFE_ZONE_FREQ,
  RFE_CTLE,
  RFE_G1,
  RFE_G2,
  RFE_TRACK_DELAY,
  RFE_DATA_LAG,
  RFE_ITR_TAPS,
  RFE_TAP0 = 16
};

static flw_rfe_t *model;
static flw_rfe_cfg_t settings;
static int settings_loaded;
static flw_rfe_row_t row_taken;

static void load_defaults(void)
{
  if (!settings_loaded) {
    flw_rfe_default_cfg(&settings);
    settings_loaded = 1;
  }
}

static void apply(flw_rfe_cfg_t *cfg, int which, int value)
{
  switch (which) {
    case RFE_FE_CFG: cfg->fe_cfg = (uint32_t)value; break;
    case RFE_TA_CFG: cfg->ta_cfg = (uint32_t)value; break;
    case RFE_ITR_CFG: cfg->itr_cfg = (uint32_t)value; break;
    case RFE_SYNC_CFG: cfg->sync_cfg = (uint32_t)value; break;
    case RFE_CTRL: cfg->ctrl = (uint32_t)value; break;
    case RFE_ZONE_FREQ: cfg->zone_freq = (uint32_t)value & 0xFFFFFFu; break;
    case RFE_CTLE: cfg->ctle = value & 15; break;
    case RFE_G1: cfg->g1 = (int8_t)value; break;
    case RFE_G2: cfg->g2 = (int8_t)value; break;
    case RFE_TRACK_DELAY: cfg->track_delay = value; break;
    case RFE_DATA_LAG: cfg->data_lag = value; break;
    case RFE_ITR_TAPS: cfg->itr_taps = (uint32_t)value; break;
    default:
      if (which >= RFE_TAP0 && which < RFE_TAP0 + FLW_EQ_TAPS) cfg->taps[which - RFE_TAP0] = (int8_t)value;
      break;
  }
}

/* Setting used by the next reset, and from the next edge on */
void flw_dpi_rfe_set(int which, int value)
{
  load_defaults();
  apply(&settings, which, value);
  if (model != NULL) apply(flw_rfe_cfg(model), which, value);
}

/* State of an edge that samples the reset */
void flw_dpi_rfe_reset(void)
{
  load_defaults();
  if (model == NULL) model = flw_rfe_new();
  if (model != NULL) flw_rfe_reset(model, &settings);
}

/* One edge: ADC lane i in bits 6i + 5 to 6i. Returns the VGA code in bits
 * 7:0, the CTLE code in 11:8 and the mode in 14:12 after the edge. */
int flw_dpi_rfe_edge(long long adc, int read_gate, int tag, long long lba, int cont, int len)
{
  int lanes[FLW_LANES];
  if (model == NULL) flw_dpi_rfe_reset();
  if (model == NULL) return -1;
  for (int i = 0; i < FLW_LANES; i++) {
    int code = (int)((adc >> (6 * i)) & 63);
    lanes[i] = code >= 32 ? code - 64 : code;
  }
  flw_rfe_edge(model, lanes, read_gate, tag, (uint64_t)lba, cont, len);
  return flw_rfe_vga(model) | (flw_rfe_ctle(model) << 8) | (flw_rfe_mode(model) << 12);
}

/* The next edge clears the sticky timing error */
void flw_dpi_rfe_clear_error(void)
{
  if (model != NULL) flw_rfe_clear_error(model);
}

/* The next edge loads VGA_INIT into the VGA code */
void flw_dpi_rfe_load_vga(void)
{
  if (model != NULL) flw_rfe_load_vga(model);
}

/* Unit output after the last edge, numbered as flw_rfe_probe */
int flw_dpi_rfe_probe(int which, int lane)
{
  return model == NULL ? 0 : flw_rfe_probe(model, which, lane);
}

/* Takes the oldest row write, returns 0 when there is none */
int flw_dpi_rfe_row(int *row, long long *edge)
{
  if (model == NULL || !flw_rfe_pop_row(model, &row_taken)) return 0;
  *row = row_taken.row;
  *edge = row_taken.edge;
  return 1;
}

int flw_dpi_rfe_row_sample(int index)
{
  return (index >= 0 && index < FLW_ROW_SAMPLES) ? row_taken.sample[index] : 0;
}

/* Takes the oldest sector event, returns 0 when there is none */
int flw_dpi_rfe_event(int *kind, int *tag, int *flags, int *erase_start, int *erase_len,
                      long long *edge)
{
  flw_rfe_event_t event;
  if (model == NULL || !flw_rfe_pop_event(model, &event)) return 0;
  *kind = event.kind;
  *tag = event.tag;
  *flags = event.flags;
  *erase_start = event.erase_start;
  *erase_len = event.erase_len;
  *edge = event.edge;
  return 1;
}

#ifdef __cplusplus
}
#endif
