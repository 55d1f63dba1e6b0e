// =============================================================================
// flw_wr_pkg.sv : write path types and constants
// =============================================================================

package flw_wr_pkg;

  import flw_pkg::*;

  // ===========================================================================
  // Sector geometry in words and transfers
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned WB_W             = 8;                           // bits per transfer
  localparam int unsigned WORD_BITS        = AXI_W;
  localparam int unsigned BLOCK_WORDS      = Z / WORD_BITS;               // 8
  localparam int unsigned PAYLOAD_WORDS    = SECTOR_BEATS;                // 1,054
  localparam int unsigned INFO_WORDS       = K_BITS / WORD_BITS;          // 1,056
  localparam int unsigned PARITY_WORDS     = PARITY_COLUMNS * BLOCK_WORDS;  // 96
  localparam int unsigned DATA_TRANSFERS   = N_BITS / WB_W;               // 4,608
  localparam int unsigned INFO_TRANSFERS   = K_BITS / WB_W;               // 4,224
  localparam int unsigned BLOCK_TRANSFERS  = Z / WB_W;                    // 32
  localparam int unsigned WORD_TRANSFERS   = WORD_BITS / WB_W;            // 4

  localparam int unsigned WORD_COUNT_W     = $clog2(INFO_WORDS + 1);      // 11
  localparam int unsigned TRANSFER_W       = $clog2(DATA_TRANSFERS + 1);  // 13
  localparam int unsigned PARITY_INDEX_W   = $clog2(PARITY_WORDS);        // 7
  localparam int unsigned FIELD_COUNT_W    = 4;
  localparam int unsigned PRECOMP_TABLE_W  = 8 * PRECOMP_W;               // 16

  // Beats of the packet that must be in when the first SM1 transfer goes out
  localparam int unsigned FIRST_DEMAND     = BLOCK_WORDS;
  // verilog_format: on

  typedef logic [WORD_COUNT_W-1:0] word_count_t;
  typedef logic [TRANSFER_W-1:0] transfer_count_t;

  // ===========================================================================
  // States
  // ===========================================================================

  typedef enum logic [1:0] {
    PKT_FIRST   = 2'd0,
    PKT_DATA    = 2'd1,
    PKT_DISCARD = 2'd2
  } packet_state_e;

  typedef enum logic [3:0] {
    FIELD_IDLE        = 4'd0,
    FIELD_PREAMBLE    = 4'd1,
    FIELD_SM1         = 4'd2,
    FIELD_GAP         = 4'd3,
    FIELD_SM2         = 4'd4,
    FIELD_RESYNC      = 4'd5,
    FIELD_RESYNC_MARK = 4'd6,
    FIELD_DATA        = 4'd7,
    FIELD_POSTAMBLE   = 4'd8,
    FIELD_DONE        = 4'd9
  } field_e;

  // ===========================================================================
  // Write status event
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    write_status_e    code;
  } wst_event_t;

endpackage
