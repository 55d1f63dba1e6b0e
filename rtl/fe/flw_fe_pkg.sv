// =============================================================================
// flw_fe_pkg.sv : front-end register fields and tables
// =============================================================================

package flw_fe_pkg;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned FE_LATENCY = 2;  // i_adc to o_sample, edges after the sampling one
  localparam int unsigned CORR_W = 8;  // corrected samples, half ADC LSBs
  localparam int unsigned GAIN_W = 8;  // linear gain, unsigned Q2.6
  localparam int unsigned LOOP_W = 20;  // offset and baseline, Q8.12
  localparam int unsigned LOOP_FRAC = 12;
  localparam int unsigned LOOP_SUM_W = LOOP_W - LOOP_FRAC + 1;  // offset and baseline corrections
  localparam int unsigned ERR_IN_W = 14;  // error sums from the equalizer
  localparam int unsigned LANE_SUM_W = 11;
  localparam int unsigned BACKGROUND_W = 22;  // TA background, clamped
  localparam int unsigned BACKGROUND_SHIFT = 3;  // over the low-pass shift
  // Lane sum of 2a less eight loop corrections and the background. A write of
  // TA_LP_SHIFT with the gate low rescales the background at once, so the sum
  // spans the background at the smallest shift, far beyond its settled range.
  localparam int unsigned DEV_W = BACKGROUND_W - BACKGROUND_SHIFT + 1;
  localparam int unsigned AMP_W = 16;
  localparam int unsigned LOG_W = 10;  // logarithms, 1/32 octave
  localparam int unsigned EXPO_W = 8;  // gain exponent, 1/32 octave
  localparam int EXPO_MIN = -128;
  localparam int EXPO_MAX = 63;
  localparam int unsigned DELAY_N = 16;
  localparam int unsigned TRACK_W = 24;
  localparam int unsigned TRACK_BASE = 12;
  localparam int unsigned LP_W = 18;
  localparam int unsigned GUARD_W = 11;
  localparam int unsigned WIN_BASE = 2;  // window of 4 << GAIN_WIN cycles

  // ===========================================================================
  // Register layouts
  // ===========================================================================

  // FE_CFG
  typedef struct packed {
    logic [1:0] trk_sel;
    logic [3:0] vga_delay;
    logic [3:0] base_shift;
    logic [3:0] off_shift;
    logic [1:0] gain_win;
    logic [7:0] amp_target;
    logic [7:0] vga_init;
  } fe_cfg_t;

  // TA_CFG bits 22:0
  typedef struct packed {
    logic [2:0] lp_shift;
    logic [3:0] release_shift;
    logic [7:0] guard;
    logic [7:0] threshold;
  } ta_cfg_t;

  // ===========================================================================
  // Logarithm and exponent tables
  // ===========================================================================

  // round(32 * log2(1 + f / 32))
  localparam logic [4:0] LOG_TABLE[32] = '{
      5'd0,
      5'd1,
      5'd3,
      5'd4,
      5'd5,
      5'd7,
      5'd8,
      5'd9,
      5'd10,
      5'd11,
      5'd13,
      5'd14,
      5'd15,
      5'd16,
      5'd17,
      5'd18,
      5'd19,
      5'd20,
      5'd21,
      5'd22,
      5'd22,
      5'd23,
      5'd24,
      5'd25,
      5'd26,
      5'd27,
      5'd27,
      5'd28,
      5'd29,
      5'd30,
      5'd31,
      5'd31
  };

  // round(128 * 2^(f / 32))
  localparam logic [7:0] EXP_TABLE[32] = '{
      8'd128,
      8'd131,
      8'd134,
      8'd137,
      8'd140,
      8'd143,
      8'd146,
      8'd149,
      8'd152,
      8'd156,
      8'd159,
      8'd162,
      8'd166,
      8'd170,
      8'd173,
      8'd177,
      8'd181,
      8'd185,
      8'd189,
      8'd193,
      8'd197,
      8'd202,
      8'd206,
      8'd211,
      8'd215,
      8'd220,
      8'd225,
      8'd230,
      8'd235,
      8'd240,
      8'd245,
      8'd251
  };

endpackage
