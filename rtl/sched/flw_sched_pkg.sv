// =============================================================================
// flw_sched_pkg.sv : sector sequence entry types
// =============================================================================

package flw_sched_pkg;

  import flw_pkg::*;

  localparam int unsigned PASS_W = 4;
  localparam int unsigned ITER_W = 7;
  localparam int unsigned SEQ_W = 4;

  // Rows filled at 2.8 Gb/s while a released LLR array comes back (45.1),
  // with one more for a release taken late in its row
  localparam int unsigned LLR_RETURN_ROWS = 47;

  // Rows of a detector pass at 2.8 Gb/s, the least distance between the
  // last-pass and release rows during a session
  localparam int unsigned MERGE_ROWS = 67;

  typedef enum logic [3:0] {
    ENTRY_EMPTY     = 4'd0,
    ENTRY_ANNOUNCED = 4'd1,
    ENTRY_CAPTURE   = 4'd2,
    ENTRY_WAIT_DET  = 4'd3,
    ENTRY_DET       = 4'd4,
    ENTRY_WAIT_LDPC = 4'd5,
    ENTRY_LDPC      = 4'd6,
    ENTRY_DONE      = 4'd7,
    ENTRY_DELIVER   = 4'd8,
    ENTRY_TRAIN     = 4'd9,
    ENTRY_MERGE     = 4'd10
  } entry_state_e;

  // Control part of a sequence entry, reset with the queue
  typedef struct packed {
    entry_state_e      state;
    logic              has_data;
    logic              has_sample;
    slot_t             sample_slot;
    logic              has_llr;
    slot_t             llr_slot;
    logic              had_round;
    logic              last_round;
    logic              one_iteration;
    logic              stop_pending;
    logic              forced;
    logic [PASS_W-1:0] passes;
    logic [ITER_W-1:0] iterations;
    logic              avg;
    logic              avg_open;
    logic              avg_wait;
    logic              avg_held;
    logic              avg_clear;
    logic              avg_changed;
  } entry_ctrl_t;

  // Descriptor part, written at announcement and by the capture events. The
  // end event's flags are copied one by one, because a whole sync_event_t
  // would keep its kind and fragment in every entry.
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [TAG_W-1:0]       tag;
    logic [LBA_W-1:0]       lba;
    limit_set_t             limits;
    logic                   lost_before;
    logic                   sm1_missed;
    logic                   no_sync;
    logic                   truncated;
    logic                   overrun;
    logic                   cycle_slip;
    logic                   itr_error;
    logic                   split;
    logic                   ta;
    erasure_t               erasure;
    target_t                target;
    logic                   syndrome_zero;
    logic [7:0]             changed;
    logic [AVG_LIMIT_W-1:0] sign_limit;
  } entry_info_t;

  // Checks of one merge decision, from the entry that is decided
  typedef struct packed {
    logic held;
    logic clear;
    logic changed;
    logic no_sync;
    logic incomplete;
    logic slip;
    logic itr_error;
    logic last_pass;
    logic released;
  } avg_checks_t;

endpackage
