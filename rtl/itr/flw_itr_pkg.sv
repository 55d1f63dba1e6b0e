// =============================================================================
// flw_itr_pkg.sv : timing recovery widths and register fields
// =============================================================================

package flw_itr_pkg;

  import flw_pkg::*;

  // ===========================================================================
  // Phase and interpolator widths
  // ===========================================================================

  localparam int unsigned FREQ_W = 24;  // ZONE_FREQ, Q2.22 samples per bit
  localparam int unsigned STEP_W = 25;  // loop frequency, room for the loop range
  localparam int unsigned PH_FRAC = 22;
  localparam int unsigned PH_W = 30;  // signed Q7.22 sample positions
  localparam int unsigned MU_W = 8;
  localparam int unsigned SEL_W = 4;  // window select, base sample + 2
  localparam int unsigned COUNT_W = 4;  // outputs per cycle, 0 to 8
  localparam int unsigned TABLE_N = LANES + 1;
  localparam int unsigned V_W = 14;  // Farrow values, eighth LSBs
  localparam int unsigned TOTAL_W = 8;  // running output counts, modulo 256

  // ===========================================================================
  // Acquisition and tracking
  // ===========================================================================

  localparam int unsigned SAMPLE_DELAY = 16;  // cycles from i_sample to the interpolator
  localparam int unsigned ITR_LATENCY = SAMPLE_DELAY + 6;  // i_sample to o_word, cycles
  localparam int unsigned ACQ_LEN = 32;  // bits per DFT window
  localparam int unsigned ACQ_LEN_SHIFT = $clog2(ACQ_LEN);
  localparam int unsigned ACQ_SPAN = 64;  // bits from window 1 to window 2
  localparam int unsigned ACQ_SPAN_SHIFT = $clog2(ACQ_SPAN);
  localparam int unsigned ACQ_MIDDLE = ACQ_SPAN + ACQ_LEN / 2;  // bits from window 1 to the middle of window 2
  localparam int unsigned RESYNC_LEN = 16;  // bits per DFT window on a resync field
  localparam int unsigned RESYNC_SPAN = 32;  // bits from window 1 to window 2 there
  localparam int unsigned RESYNC_SPAN_SHIFT = $clog2(RESYNC_SPAN);
  localparam int unsigned ACQ_GAP = 144;  // bits from window 1 to window 3 on the gap tone
  localparam int unsigned ACQ_GAP_LEN = 20;  // bits of window 3
  localparam int unsigned ACQ_FILL = 32;  // bits from window 1 to window 4
  localparam int unsigned ACQ_FILL_LEN = 32;  // bits of window 4
  localparam int unsigned ACQ_TAIL = 96;  // bits from window 1 to window 5
  localparam int unsigned ACQ_TAIL_LEN = 20;  // bits of window 5

  // Bits from the middle of window 2 to the middles of windows 3, 4 and 5
  localparam int ACQ_GAP_LAG = int'(ACQ_GAP + ACQ_GAP_LEN / 2) - int'(ACQ_MIDDLE);
  localparam int ACQ_FILL_LAG = int'(ACQ_FILL + ACQ_FILL_LEN / 2) - int'(ACQ_MIDDLE);
  localparam int ACQ_TAIL_LAG = int'(ACQ_TAIL + ACQ_TAIL_LEN / 2) - int'(ACQ_MIDDLE);

  localparam int unsigned ACQ_CNT_W = 10;
  localparam int unsigned RECIP_FRAC = 20;
  localparam int unsigned RECIP_W = RECIP_FRAC + 1;  // bits per sample, Q1.20
  localparam int unsigned KAPPA_INT_W = 10;
  localparam int unsigned KAPPA_W = KAPPA_INT_W + RECIP_FRAC;  // tone kernel phase, bits
  localparam int unsigned TONE_INDEX_W = 6;  // 64 kernel steps per tone period
  localparam int unsigned KERNEL_W = 8;
  localparam int unsigned PRODUCT_W = FE_W + KERNEL_W;
  localparam int unsigned DFT_SHIFT = 8;
  localparam int unsigned DFT_W = 14;
  localparam int unsigned DFT_SUM_W = DFT_W + DFT_SHIFT;
  localparam int unsigned CORDIC_W = 18;
  localparam int unsigned ANGLE_W = 14;  // CORDIC angle, 1/4096 bit
  localparam int unsigned TERR_W = 8;  // timing error, 1/256 bit
  localparam int unsigned PRE_SHIFT = 5;  // pre-filter sum to half LSBs
  localparam int unsigned PRE_W = 12;  // pre-filtered outputs, half LSBs
  localparam int unsigned TERM_W = 12;  // detector term of one output
  localparam int unsigned Z_W = 16;
  localparam int unsigned BIT_GAIN_W = 8;  // samples per bit, Q2.6, scales the loop gains
  localparam int unsigned GAIN_SHIFT = 7;  // Z b to the phase error, Q22 samples
  localparam int unsigned ERROR_W = 32;  // phase error less the steps in flight
  localparam int unsigned SHIFT_W = 6;  // gain shift with the second gear
  localparam int unsigned TRACK_SETTLE = 12;  // cycles from the load to the first tracked cycle
  localparam int unsigned SETTLE_W = $clog2(TRACK_SETTLE + 1);
  localparam int unsigned FREQ_RANGE = 1 << 16;
  localparam int unsigned DELTA_MAX = 1 << 21;
  localparam int unsigned DELTA_W = 23;  // tracking phase step, within DELTA_MAX
  localparam int unsigned LOOP_DELAY = 12;  // cycles from a step to the first step that sees it
  localparam int unsigned PATH_DELAY = LOOP_DELAY - 2;  // positions to the step they cause
  localparam int unsigned PREDICT_LAG = LOOP_DELAY - 2;  // steps in S, the last one apart
  localparam int unsigned STEP_SUM_W = DELTA_W + $clog2(PREDICT_LAG);
  localparam int unsigned GEAR_UNIT = 512;  // outputs of the first gear for GEAR_LEN 0
  localparam int unsigned GEAR_LEN_W = 2;
  localparam int unsigned GEAR_W = $clog2(GEAR_UNIT << ((1 << GEAR_LEN_W) - 1)) + 1;

  typedef enum logic [2:0] {
    WIN_NONE = 3'd0,
    WIN_1    = 3'd1,
    WIN_2    = 3'd2,
    WIN_3    = 3'd3,
    WIN_4    = 3'd4,
    WIN_5    = 3'd5
  } acq_window_e;

  // ITR_CFG
  typedef struct packed {
    logic [GEAR_LEN_W-1:0] gear_len;
    logic [1:0] gear_ki;
    logic [1:0] gear_kp;
    logic signed [7:0] detector_offset;
    logic [7:0] acq_skip;
    logic [4:0] ki_shift;
    logic [4:0] kp_shift;
  } itr_cfg_t;

  // ITR_TAPS of the active zone
  typedef struct packed {
    logic signed [TERR_W-1:0] load_offset;
    logic signed [TAP_W-1:0] tap_2;
    logic signed [TAP_W-1:0] tap_1;
    logic signed [TAP_W-1:0] tap_0;
  } itr_taps_t;

endpackage
