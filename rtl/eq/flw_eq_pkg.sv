// =============================================================================
// flw_eq_pkg.sv : equalizer widths
// =============================================================================

package flw_eq_pkg;

  localparam int unsigned ERR_SUM_W = 14;  // baseline and gain error sums
  localparam int unsigned MSE_W = 32;
  localparam int unsigned PARTIAL_W = 18;  // four products of the FIR
  localparam int unsigned FIR_SUM_W = 20;
  localparam int unsigned GROUP = 4;  // products per partial sum
  localparam int unsigned ERROR_W = 11;
  localparam int unsigned SQUARE_CLIP = 127;
  localparam int unsigned SQUARE_MAG_W = 7;
  localparam int unsigned SQUARE_W = 17;  // eight clipped squares

endpackage
