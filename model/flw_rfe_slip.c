/* =============================================================================
 * flw_rfe_slip.c : acquisition errors and cycle slips of the front-end model
 * ========================================================================== */

#include <math.h>
#include <stddef.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* The model source is included to read the accumulator and capture state */
#include "flw_rfe.c"
#include "flw_rfe_track.h"
#include "flw_rfe_draw.h"

#define SECTOR_BITS   37072
#define HEADER_BITS   192
#define GAP_BITS      928      /* unwritten bits between sectors, by default */
#define SECTORS       5
#define LOCK_POINT    0.375    /* tracking lock point after the cell start, in bits */
#define EARLY_BITS    2000
#define ACQ_LAG       3        /* edges from an ADC word to the acquisition's DFT */

typedef struct {
  long sectors;
  long no_data;
  long slipped;
  long flagged;
  long flag_only;
  long slip_only;
  long slip_before_data;
  long slip_early;
  long slip_late;
  double load_square;
  double refine_square;
  double phase_sum;
  double phase_square;
  double jitter_square;
  long jitter_count;
  long timing_error;
  long timing_error_step1;
  long timing_error_late;
  long misplaced;
  long first_sectors;
  long first_slipped;
  long reference_slipped;
  long only_moved;
  long only_reference;
} tally_t;

static long bit_of(long index)
{
  return lround(output_at[index & (OUTPUT_RING - 1)] - LOCK_POINT);
}

static double error_of(long index)
{
  double x = output_at[index & (OUTPUT_RING - 1)] - LOCK_POINT;
  return x - (double)lround(x);
}

/* Loop state that a sector finds at its entry edge, before the write of that edge */
typedef struct {
  long idle_edges;
  int64_t w;
  int64_t p;
  int64_t step_sum;
  int64_t steps_abs;
  int gear_fill;
  int tracked;
  int acq_done;
  int vga;
  long offset;
} entry_t;

static void take_entry(const flw_rfe_t *rfe, entry_t *entry, long idle_edges)
{
  const itr_t *itr = &rfe->itr;
  entry->idle_edges = idle_edges;
  entry->w = itr->w - (int64_t)rfe->cfg.zone_freq;
  entry->p = itr->p;
  entry->step_sum = itr->step_sum;
  entry->steps_abs = 0;
  for (int k = 0; k < PREDICT_LAG; k++) entry->steps_abs += llabs(itr->steps[k]);
  entry->gear_fill = itr->gear_fill;
  entry->tracked = itr->tracked;
  entry->acq_done = itr->acq_done;
  entry->vga = rfe->fe.vga;
  entry->offset = (long)rfe->fe.off;
}

static void print_entry(const entry_t *entry)
{
  printf("entry after %ld idle edges: w %+lld, p %lld, step sum %lld, steps |%lld|, gear fill %d,"
         " tracked %d, acq_done %d, VGA %d, offset %ld",
         entry->idle_edges, (long long)entry->w, (long long)entry->p, (long long)entry->step_sum,
         (long long)entry->steps_abs, entry->gear_fill, entry->tracked, entry->acq_done,
         entry->vga, entry->offset);
}

/* Probes can clear the loop history that the previous sector left, or return
 * the VGA or the offset loop to reset when the gate rises for a later sector */
static int clear_history;
static int reset_vga;
static int reset_offset;

/* Probes can also drop the transition jitter and NLTS, place every gate a
 * fixed number of bits after its preamble start (negative before it), return
 * to the late gate of the earlier runs, and print the window phases of every
 * acquisition with the preamble start and the gate in bits from its first
 * word */
static double media_jitter = 0.02;
static double media_nlts = 0.05;
static int gate_fixed;
static int gate_late;
static int show_windows;
static double gate_lag;

/* Gate placement with the probes: a fixed place against the preamble start,
 * or the late gate of the earlier runs, raised with the word that follows a
 * point up to 4 bits before the preamble, one word later than the interface
 * allows, which at 1.143 samples per bit let the preamble start up to 14 bits
 * before the acquisition's first word */
static double probe_gate_point(flw_media_t *media, long preamble)
{
  double draw = flw_media_uniform(media);
  if (gate_fixed) return preamble + gate_lag;
  if (gate_late) return preamble - (int)(draw * 5);
  return gate_point(media, preamble, draw);
}

static int probe_gate_due(const flw_media_t *media, double point)
{
  if (gate_fixed || gate_late) return flw_media_position(media) >= point;
  return gate_due(media, point);
}

static void clear_loop_history(flw_rfe_t *rfe)
{
  itr_t *itr = &rfe->itr;
  memset(itr->steps, 0, sizeof(itr->steps));
  itr->step_sum = 0;
  itr->x1 = 0;
  itr->x2 = 0;
  itr->f_last = 0;
  itr->a_last = 0;
}

/* ============================================================================
 * State reset before a later sector
 * ========================================================================== */

/* A replay can return chosen fields of the model, and the plant's analog
 * gain, to their reset values a set number of bits ahead of a later sector's
 * start, where the first sector's read begins. The edge count and the
 * stream's bit count are only indices and are always kept. */
typedef struct {
  const char *name;
  size_t offset;
  size_t size;
} state_field_t;

#define STATE_FIELD(member) {#member, offsetof(flw_rfe_t, member), sizeof(((flw_rfe_t *)0)->member)}

static const state_field_t STATE_FIELDS[] = {
    STATE_FIELD(fe.a), STATE_FIELD(fe.c), STATE_FIELD(fe.s), STATE_FIELD(fe.valid_pipe),
    STATE_FIELD(fe.corr), STATE_FIELD(fe.loop_corr), STATE_FIELD(fe.deviation), STATE_FIELD(fe.g),
    STATE_FIELD(fe.lane_sum), STATE_FIELD(fe.mag_sum), STATE_FIELD(fe.off), STATE_FIELD(fe.carried),
    STATE_FIELD(fe.base), STATE_FIELD(fe.expo), STATE_FIELD(fe.pending), STATE_FIELD(fe.vga),
    STATE_FIELD(fe.ctle), STATE_FIELD(fe.prev_mode), STATE_FIELD(fe.mode_pipe),
    STATE_FIELD(fe.hold_pipe), STATE_FIELD(fe.cont_pipe), STATE_FIELD(fe.phase),
    STATE_FIELD(fe.phase_ta), STATE_FIELD(fe.amp), STATE_FIELD(fe.log_amp),
    STATE_FIELD(fe.log_target), STATE_FIELD(fe.ring), STATE_FIELD(fe.track), STATE_FIELD(fe.lp),
    STATE_FIELD(fe.bk), STATE_FIELD(fe.flag), STATE_FIELD(fe.guard),

    STATE_FIELD(itr.hist), STATE_FIELD(itr.cum), STATE_FIELD(itr.p), STATE_FIELD(itr.w),
    STATE_FIELD(itr.w_held), STATE_FIELD(itr.track_freq), STATE_FIELD(itr.delta),
    STATE_FIELD(itr.table), STATE_FIELD(itr.pipe), STATE_FIELD(itr.gear),
    STATE_FIELD(itr.gear_fill), STATE_FIELD(itr.word_valid), STATE_FIELD(itr.word),
    STATE_FIELD(itr.acq_done), STATE_FIELD(itr.error), STATE_FIELD(itr.settle),
    STATE_FIELD(itr.placed), STATE_FIELD(itr.divisor), STATE_FIELD(itr.recip_steps),
    STATE_FIELD(itr.recip), STATE_FIELD(itr.recip_ready), STATE_FIELD(itr.offset_recip),
    STATE_FIELD(itr.offset_ready), STATE_FIELD(itr.acq_prev_mode), STATE_FIELD(itr.acq_active),
    STATE_FIELD(itr.acq_entry), STATE_FIELD(itr.acq_span), STATE_FIELD(itr.kappa),
    STATE_FIELD(itr.sum_i), STATE_FIELD(itr.sum_q), STATE_FIELD(itr.step1_edge),
    STATE_FIELD(itr.refine_edge), STATE_FIELD(itr.e1), STATE_FIELD(itr.e2), STATE_FIELD(itr.e3),
    STATE_FIELD(itr.e4), STATE_FIELD(itr.e5), STATE_FIELD(itr.residual), STATE_FIELD(itr.phase_r),
    STATE_FIELD(itr.refine_freq), STATE_FIELD(itr.drift), STATE_FIELD(itr.index_m),
    STATE_FIELD(itr.phase_f), STATE_FIELD(itr.x1), STATE_FIELD(itr.x2), STATE_FIELD(itr.f_count),
    STATE_FIELD(itr.f), STATE_FIELD(itr.f_last), STATE_FIELD(itr.a_last),
    STATE_FIELD(itr.term_count), STATE_FIELD(itr.term), STATE_FIELD(itr.z_count),
    STATE_FIELD(itr.z), STATE_FIELD(itr.zb_count), STATE_FIELD(itr.zb), STATE_FIELD(itr.r_count),
    STATE_FIELD(itr.r), STATE_FIELD(itr.steps), STATE_FIELD(itr.step_sum), STATE_FIELD(itr.tracked),

    STATE_FIELD(eq.eq.history), STATE_FIELD(eq.eq.a1), STATE_FIELD(eq.eq.a2),
    STATE_FIELD(eq.eq.mse), STATE_FIELD(eq.word_pipe), STATE_FIELD(eq.err_pipe),
    STATE_FIELD(eq.word_valid), STATE_FIELD(eq.word), STATE_FIELD(eq.err_valid),
    STATE_FIELD(eq.base), STATE_FIELD(eq.gain),

    STATE_FIELD(sync.gate_prev), STATE_FIELD(sync.ignore), STATE_FIELD(sync.mode),
    STATE_FIELD(sync.hold), STATE_FIELD(sync.cont), STATE_FIELD(sync.count),
    STATE_FIELD(sync.length), STATE_FIELD(sync.frag), STATE_FIELD(sync.data_mode_edge),
    STATE_FIELD(sync.end_mode_edge), STATE_FIELD(sync.hold_mode_edge), STATE_FIELD(sync.rise_edge),
    STATE_FIELD(sync.taken_valid), STATE_FIELD(sync.taken_tag), STATE_FIELD(sync.taken_len),
    STATE_FIELD(sync.mode_hist), STATE_FIELD(sync.hold_hist), STATE_FIELD(sync.queue),
    STATE_FIELD(sync.queue_head), STATE_FIELD(sync.queue_count), STATE_FIELD(sync.state),
    STATE_FIELD(sync.sector), STATE_FIELD(sync.words), STATE_FIELD(sync.first_bit),
    STATE_FIELD(sync.drain), STATE_FIELD(sync.drain_mode), STATE_FIELD(sync.drain_due),
    STATE_FIELD(sync.data_words), STATE_FIELD(sync.frag_base), STATE_FIELD(sync.frag_words),
    STATE_FIELD(sync.post_bit), STATE_FIELD(sync.next_row), STATE_FIELD(sync.flags),
    STATE_FIELD(sync.ta_seen), STATE_FIELD(sync.erase_start), STATE_FIELD(sync.erase_end)};

#define STATE_COUNT ((int)(sizeof(STATE_FIELDS) / sizeof(STATE_FIELDS[0])))
#define PLANT_FIELD "plant.analog"

static char *reset_list;    /* names or groups, a leading - takes one out */
static char *reset_sectors; /* sector numbers, all later sectors without */
static long reset_lead = 500;
static int reset_chosen[STATE_COUNT + 1];
static int reset_listed;

/* Sectors read of the SECTORS written, from the first, and the bits read
 * ahead of the first, which set where its preamble falls on the word grid */
static int read_count = SECTORS;
static double lead_in = 500.0;

/* A name matches a token that is the name itself or a group above it */
static int name_matches(const char *name, const char *token)
{
  size_t length = strlen(token);
  if (strcmp(token, "all") == 0) return 1;
  return strncmp(name, token, length) == 0 && (name[length] == 0 || name[length] == '.');
}

static void choose_fields(void)
{
  char *list = strdup(reset_list);
  int matched = 0;
  for (char *token = strtok(list, " ,"); token != NULL; token = strtok(NULL, " ,")) {
    int keep = token[0] == '-';
    const char *name = keep ? token + 1 : token;
    int hits = 0;
    for (int i = 0; i <= STATE_COUNT; i++) {
      const char *field_name = i < STATE_COUNT ? STATE_FIELDS[i].name : PLANT_FIELD;
      if (name_matches(field_name, name)) {
        reset_chosen[i] = !keep;
        hits++;
      }
    }
    if (hits == 0) {
      fprintf(stderr, "no state field matches %s\n", name);
      exit(2);
    }
    matched += hits;
  }
  free(list);
  reset_listed = matched > 0;
}

static int sector_chosen(int sector)
{
  char *list;
  int chosen = 0;
  if (sector == 0) return 0;
  if (reset_sectors == NULL) return 1;
  list = strdup(reset_sectors);
  for (char *token = strtok(list, " ,"); token != NULL; token = strtok(NULL, " ,"))
    chosen |= atoi(token) == sector;
  free(list);
  return chosen;
}

/* Outputs placed but not yet in the decision stream: the interpolator's
 * pipeline, the gearbox, the word to the equalizer and the equalizer's words */
static long outputs_in_flight(const flw_rfe_t *rfe)
{
  int64_t t = rfe->edge;
  long count = rfe->itr.gear_fill;
  for (int d = 0; d < 5; d++) count += rfe->itr.pipe[(t + d) & (PIPE - 1)].count;
  count += rfe->itr.word_valid ? FLW_LANES : 0;
  for (int d = 0; d < 4; d++) count += rfe->eq.word_pipe[(t + d) & (PIPE - 1)].valid ? FLW_LANES : 0;
  count += rfe->eq.word_valid ? FLW_LANES : 0;
  return count;
}

/* Chosen fields back to reset; returns the outputs that this drops */
static long reset_fields(flw_rfe_t *rfe, flw_media_t *media, const flw_rfe_cfg_t *cfg, int verbose)
{
  flw_rfe_t *fresh = flw_rfe_new();
  long before = outputs_in_flight(rfe);
  if (fresh == NULL) {
    fprintf(stderr, "out of memory\n");
    exit(2);
  }
  flw_rfe_reset(fresh, cfg);
  fresh->edge = rfe->edge;
  if (verbose) printf("  reset at edge %lld:", (long long)rfe->edge);
  for (int i = 0; i < STATE_COUNT; i++) {
    unsigned char *to = (unsigned char *)rfe + STATE_FIELDS[i].offset;
    const unsigned char *from = (const unsigned char *)fresh + STATE_FIELDS[i].offset;
    if (!reset_chosen[i]) continue;
    if (verbose && memcmp(to, from, STATE_FIELDS[i].size) != 0) printf(" %s", STATE_FIELDS[i].name);
    memcpy(to, from, STATE_FIELDS[i].size);
  }
  if (reset_chosen[STATE_COUNT]) {
    flw_media_restart_analog(media);
    if (verbose) printf(" " PLANT_FIELD);
  }
  if (verbose) printf("\n");
  flw_rfe_free(fresh);
  return before - outputs_in_flight(rfe);
}

/* One media of SECTORS sectors read back to back */
static long pitch = SECTOR_BITS + GAP_BITS;
static long track_length;
static uint8_t *track_bits;
static draw_stream_t stream;

/* Search window probe: false-mark distances and decision errors by preamble bit */
#define MARK_BINS 40
static int show_marks;
static long first_armed = -1;   /* stream bit of the first armed word, -1 before it */
static long first_search = -1;  /* the same from delayed MODE_SYNC_SEARCH on */
static long load_at = -1;
static long nearest_count[2][17];
static long error_count[MARK_BINS];
static long bit_count[MARK_BINS];
static long close_count[MARK_BINS];
static long place_range[3][2] = {{9999, -9999}, {9999, -9999}, {9999, -9999}};

/* Range of the first armed bit, the first searched bit and the load */
static void widen(int which, long at)
{
  if (at < place_range[which][0]) place_range[which][0] = at;
  if (at > place_range[which][1]) place_range[which][1] = at;
}

static int bin_of(long at)
{
  return at < -64 || at >= 8 * MARK_BINS - 64 ? -1 : (int)((at + 64) / 8);
}

/* Windows searched before the mark that started the data, against the marks,
 * and the decisions of the sector so far against the written bits */
static void probe_marks(const flw_rfe_t *rfe, int sector, long sector_start)
{
  const sync_t *sync = &rfe->sync;
  long mark_end = (long)sync->first_bit - ((sync->flags & FLW_EVF_SM1_MISSED) ? 1 : 49);
  long search_from = first_search >= 0 ? first_search : mark_end + 1;
  int nearest[2] = {16, 16};

  if (first_armed < 0) return;

  /* Window ends other than those of SM1 and SM2 */
  for (long e = first_armed; e <= mark_end; e++) {
    long at = bit_of(e) - sector_start;
    int one = mark_distance(rfe, e, MARK_SM1);
    int two = mark_distance(rfe, e, MARK_SM2);
    int distance = one < two ? one : two;
    int searching = e >= search_from;
    if (at == 143 || at == 191) continue;
    if (distance <= 3 && bin_of(at) >= 0) close_count[bin_of(at)]++;
    if (distance < nearest[searching]) nearest[searching] = distance;
  }
  nearest_count[0][nearest[0]]++;
  nearest_count[1][nearest[1]]++;
  widen(0, bit_of(first_armed) - sector_start);
  if (first_search >= 0) widen(1, bit_of(first_search) - sector_start);
  widen(2, bit_of(load_at) - sector_start);

  /* Decision errors */
  for (long i = first_armed - 128; i < mark_end; i++) {
    long at = bit_of(i);
    if (bin_of(at - sector_start) < 0) continue;
    bit_count[bin_of(at - sector_start)]++;
    error_count[bin_of(at - sector_start)] += rfe->bits[i & (STREAM - 1)] != track_bits[at];
  }

  if (show_marks < 2 && nearest[0] > 3 && nearest[1] > 3
      && (bit_of(mark_end) - sector_start == 143 || bit_of(mark_end) - sector_start == 191))
    return;
  printf("  sector %d: mark ending at track bit %+ld of the sector, SM1 %d, SM2 %d, flags %02x;"
         " armed from bit %+ld, searched from bit %+ld, load at bit %+ld; nearest other window"
         " %d in timing acquisition, %d in the search\n",
         sector, bit_of(mark_end) - sector_start, mark_distance(rfe, mark_end, MARK_SM1),
         mark_distance(rfe, mark_end, MARK_SM2), sync->flags, bit_of(first_armed) - sector_start,
         first_search >= 0 ? bit_of(first_search) - sector_start : 0, bit_of(load_at) - sector_start,
         nearest[0], nearest[1]);
  printf("    decisions in error at track bits:");
  for (long i = first_armed - 128; i <= mark_end; i++) {
    long at = bit_of(i);
    if (at - sector_start >= -8 && rfe->bits[i & (STREAM - 1)] != track_bits[at])
      printf(" %ld", at - sector_start);
  }
  printf("\n");
}

static void print_mark_tally(void)
{
  for (int searching = 0; searching < 2; searching++) {
    printf("nearest other window to SM1 or SM2 %s, sectors by distance:",
           searching ? "in the search" : "in timing acquisition");
    for (int d = 0; d <= 16; d++)
      if (nearest_count[searching][d] != 0) printf(" %d: %ld", d, nearest_count[searching][d]);
    printf("\n");
  }
  printf("first armed bit %+ld to %+ld, first searched bit %+ld to %+ld, load at bit %+ld to %+ld\n",
         place_range[0][0], place_range[0][1], place_range[1][0], place_range[1][1], place_range[2][0],
         place_range[2][1]);
  printf("decision error rate by 8 track bits from bit -64:");
  for (int b = 0; b < MARK_BINS; b++)
    if (bit_count[b] != 0) printf(" %+d: %.4f", b * 8 - 64, (double)error_count[b] / bit_count[b]);
  printf("\nwindows within 3 of SM1 or SM2 by 8 track bits of their end:");
  for (int b = 0; b < MARK_BINS; b++)
    if (close_count[b] != 0) printf(" %+d: %ld", b * 8 - 64, close_count[b]);
  printf("\n");
}

/* Slicer decisions and positions of the outputs around a data field */
static void copy_stream(const flw_rfe_t *rfe, long from, long to)
{
  for (long i = from; i < to; i++) {
    stream.position[i & (DRAW_RING - 1)] = output_at[i & (OUTPUT_RING - 1)];
    stream.decision[i & (DRAW_RING - 1)] = i >= 0 ? (signed char)rfe->bits[i & (STREAM - 1)] : -1;
  }
}

/* A replay can force the refined frequency error of one sector or of every
 * sector, in percent */
static int force_sector = -1;
static int force_all;
static double force_error;

/* ============================================================================
 * Stage results held from a reference placement
 * ========================================================================== */

/* A replay can read each track first with the first sector's read started at
 * a reference lead-in, keep the results of chosen acquisition stages, and
 * write them over the same stages when the track is read again at the lead-in
 * under test. The noise is tied to the track for both reads, so that only the
 * placement on the word grid moves. Phases are held as the distance of the
 * next output from the lock point on the track. */
enum { HOLD_GAIN = 1, HOLD_OFFSET = 2, HOLD_LOAD_FREQ = 4, HOLD_LOAD_PHASE = 8,
       HOLD_REFINE_FREQ = 16, HOLD_REFINE_PHASE = 32 };

typedef struct {
  flw_wide_t off;
  flw_value_t expo;
  int pending;
  int64_t load_w;
  double load_phase;
  int64_t refine_w;
  double refine_phase;
  int slipped;
} stage_t;

static int hold_stages;
static int hold_requested;
static double hold_lead = 500.0;
static int tied_noise;
static int capturing;
static stage_t stage_ref[SECTORS];
static stage_t stage_now[SECTORS];

static const struct {
  const char *name;
  int bits;
} HOLD_NAMES[] = {{"gain", HOLD_GAIN},
                  {"offset", HOLD_OFFSET},
                  {"load.freq", HOLD_LOAD_FREQ},
                  {"load.phase", HOLD_LOAD_PHASE},
                  {"load", HOLD_LOAD_FREQ | HOLD_LOAD_PHASE},
                  {"refine.freq", HOLD_REFINE_FREQ},
                  {"refine.phase", HOLD_REFINE_PHASE},
                  {"refine", HOLD_REFINE_FREQ | HOLD_REFINE_PHASE},
                  {"timing", HOLD_LOAD_FREQ | HOLD_LOAD_PHASE | HOLD_REFINE_FREQ | HOLD_REFINE_PHASE},
                  {"none", 0}};

static void choose_stages(const char *text)
{
  char *list = strdup(text);
  for (char *token = strtok(list, " ,"); token != NULL; token = strtok(NULL, " ,")) {
    int found = 0;
    for (size_t i = 0; i < sizeof(HOLD_NAMES) / sizeof(HOLD_NAMES[0]); i++) {
      if (strcmp(token, HOLD_NAMES[i].name) == 0) {
        hold_stages |= HOLD_NAMES[i].bits;
        found = 1;
      }
    }
    if (!found) {
      fprintf(stderr, "no stage is named %s\n", token);
      exit(2);
    }
  }
  free(list);
}

/* Distance of the next output from the lock point, in bits */
static double next_output_phase(const flw_rfe_t *rfe, const flw_media_t *media)
{
  double position = word_at[(rfe->edge - FE_LAG) & (EDGE_RING - 1)]
                    + (double)(rfe->itr.p + rfe->itr.table[0]) / 4194304.0 * flw_media_step(media)
                    - LOCK_POINT;
  return position - floor(position + 0.5);
}

/* Moves the accumulator so that the next output lies at the held phase */
static void hold_phase(flw_rfe_t *rfe, const flw_media_t *media, double held)
{
  double shift = held - next_output_phase(rfe, media);
  shift -= floor(shift + 0.5);
  rfe->itr.p += llround(shift / flw_media_step(media) * 4194304.0);
}

static void run_track(int zone, double offset, double snr_db, int track, uint64_t seed,
                      int verbose, FILE *draws, tally_t *tally)
{
  static uint8_t bits[SECTOR_BITS];
  double samples_per_bit = 8.0 / (4.0 + 3.0 * zone / 7.0);
  flw_media_t *media = flw_media_new(track_length, 1.0, snr_db, media_jitter, media_nlts, seed);
  flw_rfe_t *rfe = flw_rfe_new();
  flw_rfe_cfg_t cfg;
  long start[SECTORS];
  long placed = 0;
  long load_index = 0;
  double phase_start;
  double load_w = 0.0;
  double refine_w = 0.0;
  double gate_on;
  double gate_off = 0.0;
  double true_w;
  int sector = 0;
  int gate = 0;
  int64_t gate_edge = 0;
  int acq_before = 0;
  int64_t refine_before = -1;
  int drain = 0;
  int raised[SECTORS] = {0};
  int raised_step1[SECTORS] = {0};
  entry_t entry[SECTORS];
  int64_t entry_edge = -1;
  int entered = 0;
  long idle_edges = 0;
  int reset_next = 1;
  double lead[SECTORS] = {0};
  double read_lead = capturing ? hold_lead : lead_in;
  int gain_window = 0;
  int load_wait = -1;
  int refine_wait = -1;

  if (media == NULL || rfe == NULL) {
    fprintf(stderr, "out of memory\n");
    exit(2);
  }
  for (int s = 0; s < SECTORS; s++) {
    int count;
    start[s] = 2000 + (long)s * pitch;
    count = push_sector(media, bits);
    flw_media_write(media, start[s], bits, count, 0x0220);
    memcpy(track_bits + start[s], bits, (size_t)count);
  }

  flw_rfe_default_cfg(&cfg);
  cfg.zone_freq = (uint32_t)floor(samples_per_bit * 4194304.0 + 0.5);
  if (getenv("FLW_ITR_CFG") != NULL) cfg.itr_cfg = (uint32_t)strtoul(getenv("FLW_ITR_CFG"), NULL, 0);
  if (getenv("FLW_ITR_TAPS") != NULL) cfg.itr_taps = (uint32_t)strtoul(getenv("FLW_ITR_TAPS"), NULL, 0);
  flw_rfe_reset(rfe, &cfg);
  gain_window = 4 << field(cfg.fe_cfg, 16, 2);
  true_w = cfg.zone_freq / (1.0 + offset);
  if (tied_noise) flw_media_tie_noise(media, seed * 0x9E3779B97F4A7C15ULL);
  flw_media_start_read(media, start[0] - read_lead, samples_per_bit, offset);
  phase_start = (flw_media_position(media) - (start[0] - read_lead)) / flw_media_step(media);
  gate_on = probe_gate_point(media, start[0]);

  while (drain < 4000) {
    int adc[FLW_LANES];
    flw_rfe_event_t event;

    /* Gate up for each preamble, down 24 bits after the sector */
    if (!gate && sector < read_count && probe_gate_due(media, gate_on)) {
      gate = 1;
      gate_edge = flw_rfe_edges(rfe);
      gate_off = start[sector] + SECTOR_BITS + 24.0;
      if (reset_vga && sector > 0) {
        rfe->fe.vga = VGA_RESET;
        rfe->fe.pending = 0;
      }
      if (reset_offset && sector > 0) rfe->fe.off = 0;
    } else if (gate && flw_media_position(media) >= gate_off) {
      gate = 0;
      sector++;
      if (sector < read_count) gate_on = probe_gate_point(media, start[sector]);
    }
    if (sector >= read_count && !gate) drain++;

    /* State reset ahead of a chosen later sector */
    if (reset_listed && reset_next < SECTORS
        && flw_media_position(media) >= start[reset_next] - reset_lead) {
      if (sector_chosen(reset_next)) {
        if (gate || rfe->sync.state != CAP_IDLE) {
          fprintf(stderr, "seed %llu sector %d: the reset point is inside the previous sector's read\n",
                  (unsigned long long)seed, reset_next);
          exit(2);
        }
        placed -= reset_fields(rfe, media, &cfg, verbose > 1);
      }
      reset_next++;
    }

    place_outputs(rfe, media, &placed);
    flw_media_adc(media, flw_rfe_vga(rfe), flw_rfe_ctle(rfe), adc);

    /* Entry state, taken where the delayed mode reaches gain acquisition */
    if (rfe->fe.mode_pipe[2] == FLW_MODE_IDLE) idle_edges++;
    if (entry_edge >= 0 && flw_rfe_edges(rfe) == entry_edge + SAMPLE_DELAY && entered < SECTORS) {
      take_entry(rfe, &entry[entered++], idle_edges);
      if (clear_history) clear_loop_history(rfe);
      idle_edges = 0;
      entry_edge = -1;
    }

    /* The sticky error is cleared once counted, so that every sector can raise it */
    {
      int step1 = rfe->itr.step1_edge == flw_rfe_edges(rfe);
      int error_before = rfe->itr.error;
      int gain_load = rfe->fe.phase == gain_window + 2;
      int gain_entry = rfe->fe.phase == 0;
      long bits_before = (long)rfe->sync.stream_bits;
      int state_before = rfe->sync.state;
      flw_rfe_edge(rfe, adc, gate, 1 + sector, 0, 0, 0);
      if (state_before != CAP_SEARCH) {
        first_armed = -1;
        first_search = -1;
      } else if ((long)rfe->sync.stream_bits != bits_before) {
        int dmode = rfe->sync.mode_hist[(rfe->edge - 1 - cfg.track_delay) & (HIST - 1)];
        if (first_armed < 0 && (dmode == FLW_MODE_TIMING_ACQ || dmode == FLW_MODE_SYNC_SEARCH))
          first_armed = bits_before;
        if (first_search < 0 && dmode == FLW_MODE_SYNC_SEARCH) first_search = bits_before;
      }

      /* Held stage results, or those of the reference read */
      if (sector < SECTORS && gain_entry && rfe->fe.phase == 1) {
        if (!capturing && (hold_stages & HOLD_OFFSET)) rfe->fe.off = stage_ref[sector].off;
        stage_now[sector].off = rfe->fe.off;
      }
      if (sector < SECTORS && gain_load && rfe->fe.phase == 0) {
        if (!capturing && (hold_stages & HOLD_GAIN)) {
          rfe->fe.expo = stage_ref[sector].expo;
          rfe->fe.pending = stage_ref[sector].pending;
        }
        stage_now[sector].expo = rfe->fe.expo;
        stage_now[sector].pending = rfe->fe.pending;
      }
      if (rfe->itr.error && !error_before) {
        if (sector < SECTORS) {
          raised[sector] = 1;
          raised_step1[sector] |= step1;
        } else {
          tally->timing_error_late++;
        }
        flw_rfe_clear_error(rfe);
      }
    }

    if (rfe->itr.acq_active && rfe->itr.acq_entry == flw_rfe_edges(rfe) - 1) {
      entry_edge = rfe->itr.acq_entry;
      if (sector < SECTORS) {
        lead[sector] = start[sector] - word_at[(entry_edge - 3) & (EDGE_RING - 1)];
        if (fabs(lead[sector]) > 4.0) tally->misplaced++;
      }
    }

    /* A write reaches the accumulator's table one edge after the loop's */
    if (load_wait == 0 && sector < SECTORS) {
      if (!capturing && (hold_stages & HOLD_LOAD_PHASE)) hold_phase(rfe, media, stage_ref[sector].load_phase);
      stage_now[sector].load_phase = next_output_phase(rfe, media);
    }
    if (refine_wait == 0 && sector < SECTORS) {
      if (!capturing && (hold_stages & HOLD_REFINE_PHASE))
        hold_phase(rfe, media, stage_ref[sector].refine_phase);
      stage_now[sector].refine_phase = next_output_phase(rfe, media);
    }
    load_wait--;
    refine_wait--;

    if (flw_rfe_acq_done(rfe) && !acq_before) {
      if (sector < SECTORS) {
        if (!capturing && (hold_stages & HOLD_LOAD_FREQ)) rfe->itr.w = stage_ref[sector].load_w;
        stage_now[sector].load_w = rfe->itr.w;
      }
      load_w = rfe->itr.w;
      load_index = placed + EQ_LAG;
      load_at = load_index;
      load_wait = 1;
    }
    acq_before = flw_rfe_acq_done(rfe);
    if (refine_before >= 0 && rfe->itr.refine_edge < 0) {
      if (show_windows) {
        double first = word_at[(rfe->itr.acq_entry - ACQ_LAG) & (EDGE_RING - 1)];
        printf("  seed %llu sector %d: window phases %d %d %d %d %d, drift %d, residuals %d %d %d,"
               " frequency error %+.4f%% at load, %+.4f%% refined, preamble at %+.2f bit,"
               " gate at %+.2f, entry %lld edges after the gate\n",
               (unsigned long long)seed, sector, rfe->itr.e1, rfe->itr.e2, rfe->itr.e3,
               rfe->itr.e4, rfe->itr.e5, rfe->itr.drift, rfe->itr.residual[0],
               rfe->itr.residual[1], rfe->itr.residual[2], 100.0 * (load_w / true_w - 1.0),
               100.0 * (rfe->itr.w / true_w - 1.0), start[sector] - first, gate_on - first,
               (long long)(rfe->itr.acq_entry - gate_edge));
      }
      if (force_sector == sector || force_all) rfe->itr.w = llround(true_w * (1.0 + force_error / 100.0));
      if (sector < SECTORS) {
        if (!capturing && (hold_stages & HOLD_REFINE_FREQ)) rfe->itr.w = stage_ref[sector].refine_w;
        stage_now[sector].refine_w = rfe->itr.w;
      }
      refine_w = rfe->itr.w;
      refine_wait = 1;
    }
    refine_before = rfe->itr.refine_edge;

    while (flw_rfe_pop_event(rfe, &event)) {
      const sync_t *sync = &rfe->sync;
      long first = (long)sync->first_bit;
      long post = (long)sync->post_bit;
      long data_bit;
      long offset_first;
      long offset_post;
      long offset_now;
      long slip_at = -1;
      double phase = 0.0;
      double sum = 0.0;
      double square = 0.0;
      int flag;
      int slipped;

      if (event.kind == FLW_EVT_DATA_START && show_marks) probe_marks(rfe, event.tag - 1, start[event.tag - 1]);
      if (event.kind == FLW_EVT_NO_DATA) {
        tally->sectors++;
        tally->no_data++;
        if (verbose) printf("  seed %llu sector %d: no data, flags %02x\n", (unsigned long long)seed,
                            event.tag - 1, event.flags);
        continue;
      }
      if (event.kind != FLW_EVT_DATA_END) continue;
      tally->sectors++;
      data_bit = start[event.tag - 1] + HEADER_BITS;

      /* Bit under each stream index against the written one */
      offset_first = bit_of(first) - data_bit;
      offset_post = bit_of(post) - (data_bit + FLW_N_BITS);
      offset_now = offset_first;
      for (long i = first; i < post; i++) {
        long offset_i = bit_of(i) - data_bit - (i - first);
        double error = error_of(i);
        sum += error;
        square += error * error;
        if (offset_i != offset_now && slip_at < 0) slip_at = i - first;
        offset_now = offset_i;
      }
      flag = (event.flags & FLW_EVF_CYCLE_SLIP) != 0;
      slipped = offset_first != 0 || offset_post != 0 || slip_at >= 0;
      stage_now[event.tag - 1].slipped = slipped;
      for (long i = load_index + 8; i < load_index + 24; i++) phase += error_of(i) / 16.0;

      tally->flagged += flag;
      tally->slipped += slipped;
      if (event.tag == 1) {
        tally->first_sectors++;
        tally->first_slipped += slipped;
      }
      tally->flag_only += flag && !slipped;
      tally->slip_only += slipped && !flag;
      if (offset_first != 0) {
        tally->slip_before_data++;
      } else if (slip_at >= 0 && slip_at < EARLY_BITS) {
        tally->slip_early++;
      } else if (slipped) {
        tally->slip_late++;
      }
      tally->load_square += (load_w / true_w - 1.0) * (load_w / true_w - 1.0);
      tally->refine_square += (refine_w / true_w - 1.0) * (refine_w / true_w - 1.0);
      tally->phase_sum += phase;
      tally->phase_square += phase * phase;
      if (!slipped) {
        double mean = sum / (double)(post - first);
        tally->jitter_square += square / (double)(post - first) - mean * mean;
        tally->jitter_count++;
      }
      if (draws != NULL && (slipped || flag)) {
        draw_slip_t slip;
        char line[400];
        copy_stream(rfe, first - 512, post);
        draw_find(&stream, first, FLW_N_BITS, data_bit, LOCK_POINT, track_bits, track_length, &slip);
        draw_format(line, sizeof(line), "slip", (unsigned long long)track, event.tag - 1, zone,
                    snr_db, offset, phase_start, load_w / true_w - 1.0, refine_w / true_w - 1.0,
                    flag, &slip);
        fprintf(draws, "%s failed %d\n", line, slipped);
        fflush(draws);
      }
      if (verbose > 1 || (verbose && (slipped || flag))) {
        printf("  seed %llu sector %d: flags %02x, bit offset %ld at data start, %ld at postamble,"
               " first change at data bit %ld, %d decisions off the postamble at its expected bit,"
               " frequency error %+.4f%% at load, %+.4f%% refined, phase after load %+.3f bit,"
               " residual timing error %.4f bit RMS",
               (unsigned long long)seed, event.tag - 1, event.flags, offset_first, offset_post, slip_at,
               mark_distance(rfe, post + 15, MARK_POST),
               100.0 * (load_w / true_w - 1.0), 100.0 * (refine_w / true_w - 1.0), phase,
               sqrt(fmax(square / (double)(post - first)
                         - (sum / (double)(post - first)) * (sum / (double)(post - first)), 0.0)));
        printf("; preamble %+.2f bits after the entry", lead[event.tag - 1]);
        if (hold_requested) {
          const stage_t *now = &stage_now[event.tag - 1];
          printf("; offset %ld, gain exponent %ld, VGA steps %d, load phase %+.4f bit,"
                 " refined phase %+.4f bit", (long)now->off, (long)now->expo, now->pending,
                 now->load_phase, now->refine_phase);
        }
        if (event.tag - 1 < entered) {
          printf("; ");
          print_entry(&entry[event.tag - 1]);
        }
        printf("\n");
      }
    }
  }
  for (int s = 0; s < read_count; s++) {
    tally->timing_error += raised[s];
    tally->timing_error_step1 += raised_step1[s];
  }
  flw_rfe_free(rfe);
  flw_media_free(media);
}

int main(int argc, char **argv)
{
  int zone = argc > 1 ? atoi(argv[1]) : 7;
  double offset = argc > 2 ? atof(argv[2]) : 0.002;
  double snr_db = argc > 3 ? atof(argv[3]) : 5.9;
  int tracks = argc > 4 ? atoi(argv[4]) : 20;
  int first_seed = argc > 5 ? atoi(argv[5]) : 1;
  long gap = argc > 6 ? atol(argv[6]) : GAP_BITS;
  int verbose = getenv("FLW_SLIP_VERBOSE") == NULL ? 0 : (atoi(getenv("FLW_SLIP_VERBOSE")) > 1 ? 2 : 1);
  const char *draw_path = getenv("FLW_SLIP_DRAWS");
  FILE *draws = NULL;
  const char *force = getenv("FLW_SLIP_REFINED");
  tally_t tally = {0};
  long measured;

  if (argc > 7 || tracks < 1) {
    fprintf(stderr, "usage: %s [zone offset snr_db tracks first_seed gap_bits]\n", argv[0]);
    return 2;
  }

  /* The gap must hold the gate's 24-bit tail and its lead of up to 4 bits, so
   * that the gate falls between every two sectors */
  if (gap < 32) {
    fprintf(stderr, "the gap between sectors takes at least 32 bits\n");
    return 2;
  }
  clear_history = getenv("FLW_SLIP_CLEAR") != NULL;
  reset_vga = getenv("FLW_SLIP_VGA") != NULL;
  reset_offset = getenv("FLW_SLIP_OFFSET") != NULL;
  if (getenv("FLW_SLIP_JITTER") != NULL) media_jitter = atof(getenv("FLW_SLIP_JITTER"));
  if (getenv("FLW_SLIP_NLTS") != NULL) media_nlts = atof(getenv("FLW_SLIP_NLTS"));
  gate_fixed = getenv("FLW_SLIP_GATE") != NULL;
  gate_late = getenv("FLW_SLIP_GATE_LATE") != NULL;
  show_windows = getenv("FLW_SLIP_WINDOWS") != NULL;
  if (getenv("FLW_SLIP_MARKS") != NULL) show_marks = atoi(getenv("FLW_SLIP_MARKS")) > 1 ? 2 : 1;
  if (gate_fixed) gate_lag = atof(getenv("FLW_SLIP_GATE"));
  if (getenv("FLW_SLIP_READ") != NULL) read_count = atoi(getenv("FLW_SLIP_READ"));
  if (getenv("FLW_SLIP_LEAD_IN") != NULL) lead_in = atof(getenv("FLW_SLIP_LEAD_IN"));
  tied_noise = getenv("FLW_SLIP_TIED") != NULL;
  acq_edge_probe = getenv("FLW_SLIP_EDGE_SHARE") != NULL;
  if (getenv("FLW_SLIP_HOLD") != NULL) {
    hold_requested = 1;
    tied_noise = 1;
    choose_stages(getenv("FLW_SLIP_HOLD"));
    if (getenv("FLW_SLIP_HOLD_LEAD") != NULL) hold_lead = atof(getenv("FLW_SLIP_HOLD_LEAD"));
  }
  if (read_count < 1 || read_count > SECTORS) {
    fprintf(stderr, "FLW_SLIP_READ takes 1 to %d sectors\n", SECTORS);
    return 2;
  }
  if (getenv("FLW_SLIP_RESET") != NULL) {
    reset_list = getenv("FLW_SLIP_RESET");
    reset_sectors = getenv("FLW_SLIP_RESET_SECTORS");
    if (getenv("FLW_SLIP_RESET_LEAD") != NULL) reset_lead = atol(getenv("FLW_SLIP_RESET_LEAD"));
    choose_fields();
  }
  pitch = SECTOR_BITS + gap;
  track_length = 2000 + SECTORS * pitch + 2000;
  track_bits = calloc((size_t)track_length, 1);
  if (track_bits == NULL) {
    fprintf(stderr, "out of memory\n");
    return 2;
  }

  if (force != NULL) {
    force_all = sscanf(force, "all %lf", &force_error) == 1;
    if (!force_all && sscanf(force, "%d %lf", &force_sector, &force_error) != 2) {
      fprintf(stderr, "FLW_SLIP_REFINED takes a sector or all, and a frequency error in percent\n");
      return 2;
    }
  }
  if (draw_path != NULL && (draws = fopen(draw_path, "a")) == NULL) {
    fprintf(stderr, "cannot open %s\n", draw_path);
    return 2;
  }
  for (int i = 0; i < tracks; i++) {
    uint64_t seed = (uint64_t)(first_seed + i) * 7919u + (uint64_t)zone;
    if (hold_requested) {
      tally_t scratch = {0};
      memset(stage_now, 0, sizeof(stage_now));
      capturing = 1;
      if (verbose > 1) printf("  reference read, %.3f bits ahead\n", hold_lead);
      run_track(zone, offset, snr_db, first_seed + i, seed, verbose > 1 ? verbose : 0, NULL, &scratch);
      memcpy(stage_ref, stage_now, sizeof(stage_ref));
      capturing = 0;
      if (verbose > 1) printf("  read, %.3f bits ahead\n", lead_in);
    }
    memset(stage_now, 0, sizeof(stage_now));
    run_track(zone, offset, snr_db, first_seed + i, seed, verbose, draws, &tally);
    if (hold_requested) {
      for (int s = 0; s < read_count; s++) {
        tally.reference_slipped += stage_ref[s].slipped;
        tally.only_moved += stage_now[s].slipped && !stage_ref[s].slipped;
        tally.only_reference += stage_ref[s].slipped && !stage_now[s].slipped;
        if (verbose && stage_ref[s].slipped != stage_now[s].slipped)
          printf("  track %d sector %d slipped only %.3f bits ahead\n", first_seed + i, s,
                 stage_now[s].slipped ? lead_in : hold_lead);
      }
    }
  }
  if (draws != NULL) fclose(draws);
  measured = tally.sectors - tally.no_data;
  if (measured == 0) {
    printf("zone %d, offset %+.2f%%, %.2f dB: no sector reached its data field; %ld of %d sectors"
           " read raised the sticky timing error, %ld at step 1, and it rose %ld times after the"
           " last gate\n",
           zone, 100.0 * offset, snr_db, tally.timing_error, tracks * read_count, tally.timing_error_step1,
           tally.timing_error_late);
    return 1;
  }
  printf("zone %d, offset %+.2f%%, %.2f dB: %ld sectors, %ld without data, %ld slipped"
         " (%ld before the data, %ld in its first %d bits, %ld later; %ld of %ld first sectors"
         " of a track), %ld flagged cycle_slip,"
         " %ld flagged without a slip, %ld slipped without the flag; frequency error at load"
         " %.4f%% RMS, refined %.4f%% RMS; phase after load %+.3f mean, %.3f SD bit;"
         " timing error of unslipped sectors %.4f bit RMS; %ld of %d sectors read raised the"
         " sticky timing error, %ld at step 1, and it rose %ld times after the last gate\n",
         zone, 100.0 * offset, snr_db, tally.sectors, tally.no_data, tally.slipped,
         tally.slip_before_data, tally.slip_early, EARLY_BITS, tally.slip_late, tally.first_slipped,
         tally.first_sectors, tally.flagged,
         tally.flag_only, tally.slip_only, 100.0 * sqrt(tally.load_square / measured),
         100.0 * sqrt(tally.refine_square / measured), tally.phase_sum / measured,
         sqrt(tally.phase_square / measured
              - (tally.phase_sum / measured) * (tally.phase_sum / measured)),
         tally.jitter_count ? sqrt(tally.jitter_square / tally.jitter_count) : 0.0,
         tally.timing_error, tracks * read_count, tally.timing_error_step1, tally.timing_error_late);

  if (show_marks) print_mark_tally();
  if (hold_requested)
    printf("reference read %.3f bits ahead: %ld slipped; %ld slipped only in the read under test,"
           " %ld only in the reference read\n",
           hold_lead, tally.reference_slipped, tally.only_moved, tally.only_reference);

  if (getenv("FLW_SLIP_NONE") != NULL && (tally.slipped != 0 || tally.no_data != 0)) {
    printf("%ld sectors slipped and %ld gave no data, where none may\n", tally.slipped, tally.no_data);
    return 1;
  }

  /* A gate that misses the interface's placement fails the run */
  if (tally.misplaced != 0) {
    printf("%ld sectors started more than 4 bits from the word of the cycle after the gate rose\n",
           tally.misplaced);
    return 1;
  }
  return 0;
}
