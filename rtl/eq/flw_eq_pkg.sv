// =============================================================================
// flw_eq_pkg.sv : equalizer widths and adaptation fields
// =============================================================================

package flw_eq_pkg;

  import flw_pkg::*;

  // ===========================================================================
  // Filter and error sums
  // ===========================================================================

  localparam int unsigned EQ_LATENCY = 4;  // i_word to o_word, edges after the sampling one
  localparam int unsigned ERR_SUM_W = 14;  // baseline and gain error sums
  localparam int unsigned MSE_W = 32;
  localparam int unsigned PARTIAL_W = 18;  // four products of the FIR
  localparam int unsigned FIR_SUM_W = 20;
  localparam int unsigned GROUP = 4;  // products per partial sum
  localparam int unsigned ERROR_W = 11;
  localparam int unsigned SQUARE_CLIP = 127;
  localparam int unsigned SQUARE_MAG_W = 7;
  localparam int unsigned SQUARE_W = 17;  // eight clipped squares

  // ===========================================================================
  // Adaptation
  // ===========================================================================

  localparam int unsigned COEFFS = FIR_TAPS + 2;  // taps, then g1 and g2
  localparam int unsigned COEFF_IDX_W = $clog2(COEFFS);
  localparam int unsigned TAP_IDX_W = $clog2(FIR_TAPS);
  localparam int unsigned CURSOR = 8;  // tap held at its loaded value
  localparam int unsigned ACC_FRAC_W = 8;
  localparam int unsigned ACC_W = TAP_W + ACC_FRAC_W;  // Q1.14 taps, Q2.13 target
  localparam int unsigned GRAD_W = 8;  // clamped error and operand
  localparam int unsigned PRODUCT_W = 2 * GRAD_W;
  localparam int unsigned GRAD_LANE = LANES - 1;
  localparam int signed GRAD_CLIP = 127;
  localparam int signed TARGET_OPERAND = 64;
  localparam int unsigned LMS_DELAY = 12;  // words from gradient to update
  localparam int unsigned PENDING = 16;  // in-flight updates, a power of two
  localparam int unsigned PENDING_W = $clog2(PENDING);
  localparam int unsigned HOLD_TAIL = 64;  // edges of hold before an update
  localparam int unsigned HOLD_TAIL_W = $clog2(HOLD_TAIL + 1);
  localparam int unsigned STEP_W = 4;

  typedef struct packed {
    logic [STEP_W-1:0] target_step;
    logic [STEP_W-1:0] tap_step;
  } eq_cfg_t;

endpackage
