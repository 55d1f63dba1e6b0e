// =============================================================================
// flw_servo_pkg.sv : servo demodulator private types
// =============================================================================

package flw_servo_pkg;

  import flw_pkg::*;

  // ===========================================================================
  // Wedge geometry, in ADC words and servo bits
  // ===========================================================================

  localparam int unsigned WORD_W = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BITS_PER_WORD = LANES / 2;
  localparam int unsigned MARK_BIT_W = $clog2(BITS_PER_WORD);
  localparam int unsigned SAMPLE_W = WORD_W + LANE_W;

  localparam int unsigned PHASE_FIRST_WORD = 5;
  localparam int unsigned PHASE_LAST_WORD = 12;
  localparam int unsigned SEARCH_FIRST_WORD = 18;
  localparam int unsigned SEARCH_LAST_WORD = 24;

  localparam int unsigned AM_BITS = 16;
  localparam logic [AM_BITS-1:0] AM_PATTERN = 16'hE2B4;
  localparam int unsigned DIST_W = $clog2(AM_BITS + 1);
  localparam int unsigned NIBBLE_W = 3;
  localparam int unsigned HISTORY_WORDS = 4;

  localparam int unsigned TRACK_BITS = 16;
  localparam int unsigned WEDGE_BITS = 8;
  localparam int unsigned FIELD_BITS = TRACK_BITS + WEDGE_BITS;
  localparam int unsigned FIELD_COUNT_W = $clog2(FIELD_BITS + 1);

  localparam int unsigned BURSTS = 4;
  localparam int unsigned BURST_IDX_W = $clog2(BURSTS);
  localparam int unsigned BURST_OFFSET = 121;  // mark end to window A, samples
  localparam int unsigned BURST_SPACING_WORDS = 10;  // 40 servo bits
  localparam int unsigned WINDOW_WORDS = 7;
  localparam int unsigned WINDOW_POS_W = $clog2(WINDOW_WORDS);

  // ===========================================================================
  // Arithmetic widths
  // ===========================================================================

  localparam int unsigned TERM_W = 17;  // one word's DFT term
  localparam int unsigned ACC_W = 20;
  localparam int unsigned PRODUCT_W = ACC_W + 7;
  localparam int unsigned CORDIC_W = 22;
  localparam int unsigned CORDIC_STEPS = 8;
  localparam int unsigned CORDIC_STEP_W = $clog2(CORDIC_STEPS);
  localparam int unsigned AMPLITUDE_SHIFT = 4;
  localparam int unsigned AMPLITUDE_W = 16;
  localparam int unsigned PES_W = 16;
  localparam int unsigned PES_FRAC = 15;
  localparam int unsigned QUOTIENT_W = PES_FRAC + 1;
  localparam int unsigned DIVIDER_STEP_W = $clog2(QUOTIENT_W);

  // Odd samples when 128 * min < 53 * max, with 53 / 128 close to tan(22.5)
  localparam int unsigned PHASE_MIN_SCALE = 128;
  localparam int unsigned PHASE_MAX_SCALE = 53;

  typedef logic [WORD_W-1:0] word_idx_t;
  typedef logic signed [ADC_W-1:0] sample_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic [28:0] reserved;
    logic [2:0]  am_tol;
  } servo_cfg_t;

  typedef enum logic [1:0] {
    SERVO_IDLE   = 2'd0,
    SERVO_SEARCH = 2'd1,
    SERVO_BURSTS = 2'd2,
    SERVO_FINISH = 2'd3
  } servo_state_e;

  // Sample phase of a Manchester pair, one sample either side of the parity
  localparam int unsigned PAIR_PHASES = 3;

  typedef enum logic [1:0] {
    PAIR_EARLY        = 2'd0,
    PAIR_NOMINAL      = 2'd1,
    PAIR_LATE         = 2'd2,
    PAIR_PHASE_UNUSED = 2'd3
  } pair_phase_e;

  // Accumulator control, carried alongside the DFT pipeline
  typedef struct packed {
    logic use_word;
    logic first;
    logic last;
    logic burst;
  } acc_ctl_t;

endpackage
