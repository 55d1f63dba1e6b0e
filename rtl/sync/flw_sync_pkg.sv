// =============================================================================
// flw_sync_pkg.sv : sync unit private types
// =============================================================================

package flw_sync_pkg;

  import flw_pkg::*;

  localparam int unsigned DATA_WORDS = N_BITS / LANES;  // 4,608
  localparam int unsigned WORD_IDX_W = $clog2(DATA_WORDS + 1);
  localparam int unsigned ROW_WORDS = Z / LANES;  // 32
  localparam int unsigned ACQ_W = 5;
  localparam int unsigned DIST_W = $clog2(SM_BITS + 1);
  localparam int unsigned SM1_DATA_OFFSET = GAP_BITS + SM_BITS;  // 48
  localparam int unsigned SEARCH_WORDS = 40;
  localparam int unsigned SEARCH_W = $clog2(SEARCH_WORDS);

  typedef enum logic [2:0] {
    CAP_IDLE   = 3'd0,
    CAP_SEARCH = 3'd1,
    CAP_ALIGN  = 3'd2,
    CAP_DATA   = 3'd3,
    CAP_POST   = 3'd4,
    CAP_WAIT   = 3'd5,
    CAP_SKIP   = 3'd6
  } capture_state_e;

  // Fragment taken from the gate rise to the capture side
  typedef struct packed {
    logic  lost;
    frag_t frag;
  } fragment_t;

  typedef struct packed {
    logic [7:0] ta_fwd;
    logic [7:0] ta_back;
    logic [3:0] reserved_15_12;
    logic [3:0] resync_thr;
    logic [3:0] reserved_7_4;
    logic [3:0] sync_thr;
  } sync_cfg_t;

endpackage
