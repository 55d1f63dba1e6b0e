// =============================================================================
// flw_pkg.sv : shared types, widths and formats of the channel
// =============================================================================

package flw_pkg;

  // Constants and fields are kept in aligned columns
  // verilog_format: off

  // ===========================================================================
  // Ports and sample widths
  // ===========================================================================

  localparam int unsigned LANES          = 8;   // ADC samples per cycle
  localparam int unsigned ADC_W          = 6;
  localparam int unsigned FE_W           = 8;   // corrected samples, fe to itr
  localparam int unsigned ITR_W          = 8;   // baud-rate samples, itr to eq
  localparam int unsigned EQ_W           = 6;   // equalized samples in a slot
  localparam int unsigned EQ_FULL_W      = 10;  // equalized samples before quantization
  localparam int unsigned EQ_UNIT        = 8;   // LSBs of EQ_W per NRZ unit
  localparam int unsigned VGA_W          = 8;
  localparam int unsigned CTLE_W         = 4;
  localparam int unsigned PRECOMP_W      = 2;

  localparam int unsigned AXI_W          = 32;
  localparam int unsigned TAG_W          = 8;
  localparam int unsigned LBA_W          = 48;
  localparam int unsigned FRAG_LEN_W     = 16;
  localparam int unsigned STATUS_W       = 64;
  localparam int unsigned RD_TUSER_W     = TAG_W + STATUS_W;

  localparam int unsigned APB_ADDR_W     = 12;
  localparam int unsigned APB_DATA_W     = 32;

  localparam int unsigned ZONES          = 8;
  localparam int unsigned ZONE_W         = $clog2(ZONES);

  // ===========================================================================
  // Code and sector geometry
  // ===========================================================================

  localparam int unsigned Z              = 256;            // circulant size
  localparam int unsigned COLUMNS        = 144;            // block columns
  localparam int unsigned INFO_COLUMNS   = 132;
  localparam int unsigned PARITY_COLUMNS = COLUMNS - INFO_COLUMNS;
  localparam int unsigned LAYERS         = 12;
  localparam int unsigned N_BITS         = Z * COLUMNS;    // 36,864
  localparam int unsigned K_BITS         = Z * INFO_COLUMNS;  // 33,792
  localparam int unsigned ROW_W          = $clog2(COLUMNS);
  localparam int unsigned BIT_IDX_W      = $clog2(N_BITS);

  localparam int unsigned USER_BYTES     = 4096;
  localparam int unsigned META_BYTES     = 120;
  localparam int unsigned PAYLOAD_BYTES  = USER_BYTES + META_BYTES;  // 4,216
  localparam int unsigned CRC_W          = 64;
  localparam int unsigned CODED_BYTES    = PAYLOAD_BYTES + CRC_W / 8;  // 4,224
  localparam int unsigned SECTOR_BEATS   = PAYLOAD_BYTES / 4;  // 1,054

  // Media fields, in channel bits
  localparam int unsigned PREAMBLE_BITS  = 128;
  localparam int unsigned SM_BITS        = 16;
  localparam int unsigned GAP_BITS       = 32;
  localparam int unsigned POSTAMBLE_BITS = 16;
  localparam int unsigned RESYNC_BITS    = 64;
  localparam int unsigned SECTOR_BITS    = PREAMBLE_BITS + SM_BITS + GAP_BITS + SM_BITS
                                         + N_BITS + POSTAMBLE_BITS;  // 37,072

  localparam logic [3:0]         PREAMBLE_PATTERN  = 4'b0011;  // first bit on the left
  localparam logic [SM_BITS-1:0] SM1_PATTERN       = 16'hBC12;
  localparam logic [SM_BITS-1:0] SM2_PATTERN       = 16'h51F6;
  localparam logic [SM_BITS-1:0] RESYNC_PATTERN    = 16'h7E51;
  localparam logic [SM_BITS-1:0] POSTAMBLE_PATTERN = 16'h9075;

  // Scrambler and CRC
  localparam logic [CRC_W-1:0]   CRC_POLY          = 64'h42F0_E1EB_A9EA_3693;  // ECMA-182
  localparam int unsigned        SCRAMBLER_W       = 16;
  localparam logic [SCRAMBLER_W-1:0] SCRAMBLER_TAPS = 16'hB400;  // x^16+x^14+x^13+x^11+1
  localparam logic [SCRAMBLER_W-1:0] SCRAMBLER_SEED = 16'hACE1;

  // ===========================================================================
  // Sector buffer
  // ===========================================================================

  localparam int unsigned SLOTS          = 3;
  localparam int unsigned SLOT_W         = 2;
  localparam int unsigned LLR_FIELD_W    = 5;
  localparam int unsigned LLR_MAG_W      = 4;
  localparam int unsigned QUARTERS       = 4;
  localparam int unsigned QUARTER_FIELDS = Z / QUARTERS;                // 64
  localparam int unsigned SAMPLE_ROW_W   = Z * EQ_W;                    // 1,536
  localparam int unsigned LLR_ROW_W      = Z * LLR_FIELD_W;             // 1,280
  localparam int unsigned LLR_QUARTER_W  = QUARTER_FIELDS * LLR_FIELD_W;  // 320
  localparam int unsigned BUF_READ_LATENCY = 3;  // request to read data, cycles

  typedef logic [SLOT_W-1:0] slot_t;

  // One LLR field: bit 4 is the hard decision (1 = bit one) in both forms.
  // Channel form: bits 3:0 are the LLR magnitude (sign-magnitude).
  // Decoder form: bits 3:0 are a two's complement extrinsic in -7..7,
  // positive toward a zero bit.
  typedef struct packed {
    logic                 hard;
    logic [LLR_MAG_W-1:0] value;
  } llr_field_t;

  // The ACC owners are taken only by the accumulator slot (ACC_SLOT)
  typedef enum logic [2:0] {
    SAMPLE_FREE      = 3'd0,
    SAMPLE_FE        = 3'd1,
    SAMPLE_DET       = 3'd2,
    SAMPLE_SCHED     = 3'd3,
    SAMPLE_MERGE     = 3'd4,  // new samples in, averages out
    SAMPLE_ACC       = 3'd5,  // held by the session, no port
    SAMPLE_ACC_MERGE = 3'd6   // low sum bits, merge engine
  } sample_owner_e;

  typedef enum logic [2:0] {
    LLR_FREE      = 3'd0,
    LLR_DET       = 3'd1,
    LLR_LDPC      = 3'd2,
    LLR_FMT       = 3'd3,
    LLR_SCHED     = 3'd4,
    LLR_ACC       = 3'd5,     // held by the session, no port
    LLR_ACC_MERGE = 3'd6      // high sum bits, merge engine
  } llr_owner_e;

  // Sample array port: one row read or written per request
  typedef struct packed {
    logic                    en;
    logic                    we;
    logic [ROW_W-1:0]        row;
    logic [SAMPLE_ROW_W-1:0] wdata;
  } sample_req_t;

  // LLR array port: a read and a write may share a cycle when they touch
  // different banks (row parity) or disjoint quarters of the same bank.
  typedef struct packed {
    logic                    rd_en;
    logic [ROW_W-1:0]        rd_row;
    logic [QUARTERS-1:0]     rd_quarters;
    logic                    wr_en;
    logic [ROW_W-1:0]        wr_row;
    logic [QUARTERS-1:0]     wr_quarters;
    logic [LLR_ROW_W-1:0]    wr_data;
  } llr_req_t;

  // ===========================================================================
  // Read-path modes and front-end words
  // ===========================================================================

  typedef enum logic [2:0] {
    MODE_IDLE        = 3'd0,
    MODE_GAIN_ACQ    = 3'd1,
    MODE_TIMING_ACQ  = 3'd2,
    MODE_SYNC_SEARCH = 3'd3,
    MODE_DATA        = 3'd4,
    MODE_HOLD        = 3'd5
  } read_mode_e;

  // Baud-rate word: up to eight samples, valid when count reaches eight
  typedef struct packed {
    logic                            valid;
    logic [LANES-1:0][ITR_W-1:0]     sample;
  } itr_word_t;

  // Equalized word toward sync, with tentative decisions
  typedef struct packed {
    logic                            valid;
    logic [LANES-1:0][EQ_W-1:0]      sample;
    logic [LANES-1:0]                decision;
  } eq_word_t;

  // Timing error inputs from eq to itr, one word behind the FIR output
  typedef struct packed {
    logic                            valid;
    logic [LANES-1:0][EQ_FULL_W-1:0] sample;
    logic [LANES-1:0][EQ_FULL_W-1:0] ideal;
  } timing_feedback_t;

  // ===========================================================================
  // Parameter sets
  // ===========================================================================

  localparam int unsigned FIR_TAPS       = 16;
  localparam int unsigned TAP_W          = 8;   // Q1.6
  localparam int unsigned TARGET_W       = 8;   // Q2.5, monic target 1, g1, g2
  localparam int unsigned PATTERNS       = 16;
  localparam int unsigned PRED_W         = 8;   // Q1.6
  localparam int unsigned NOISE_W        = 8;

  typedef struct packed {
    logic [FIR_TAPS-1:0][TAP_W-1:0] tap;
  } eq_set_t;

  typedef struct packed {
    logic [TARGET_W-1:0] g2;
    logic [TARGET_W-1:0] g1;
  } target_t;

  // Noise predictor of one bit pattern
  typedef struct packed {
    logic [NOISE_W-1:0] bias;       // log-variance term, unsigned
    logic [NOISE_W-1:0] inv_scale;  // inverse-variance scale, unsigned Q2.6
    logic [PRED_W-1:0]  p2;
    logic [PRED_W-1:0]  p1;
  } predictor_t;

  typedef struct packed {
    predictor_t [PATTERNS-1:0] pattern;
  } predictor_set_t;

  // Predictor training, TRAIN_CTRL
  typedef struct packed {
    logic [ROW_W-1:0] rows;      // rows per training pass as written
    logic [3:0]       var_step;
    logic [3:0]       tap_step;
    logic             enable;
  } train_cfg_t;

  typedef struct packed {
    logic [3:0] passes;          // detector passes per sector
    logic [5:0] round_iters;     // decoder iterations per round
    logic [6:0] total_iters;     // decoder iterations per sector
  } limit_set_t;

  // ===========================================================================
  // Sector status
  // ===========================================================================

  typedef enum logic [1:0] {
    RESULT_CLEAN     = 2'd0,
    RESULT_CORRECTED = 2'd1,
    RESULT_FAILED    = 2'd2,
    RESULT_NO_DATA   = 2'd3
  } result_e;

  typedef struct packed {
    logic [7:0]            changed;      // changed hard decisions, saturated
    logic [15:0]           erase_len;    // data bits, 0 when no span
    logic [15:0]           erase_start;  // first erased data bit
    logic                  lost_before;  // a lost sector precedes this one
    logic                  split;
    logic                  itr_error;
    logic                  ta;
    logic                  cycle_slip;
    logic                  forced;
    logic                  overrun;
    logic                  truncated;
    logic                  no_sync;
    logic                  sm1_missed;
    logic [2:0]            passes;
    logic [6:0]            iterations;
    logic                  syndrome_zero;
    logic                  crc_ok;
    result_e               result;
  } status_t;

  typedef enum logic [2:0] {
    WST_OK         = 3'd0,
    WST_UNDERRUN   = 3'd1,
    WST_SHORT      = 3'd2,
    WST_LONG       = 3'd3,
    WST_DISCARDED  = 3'd4,
    WST_GATE_DROP  = 3'd5
  } write_status_e;

  // ===========================================================================
  // Fragment descriptor on the gates
  // ===========================================================================

  typedef struct packed {
    logic [LBA_W-1:0]      lba;
    logic [TAG_W-1:0]      tag;
    logic                  cont;
    logic [FRAG_LEN_W-1:0] len;  // data bits of this fragment, 0 for the rest
  } frag_t;

  // ===========================================================================
  // Unit commands and results, flw_sched to the engines
  // ===========================================================================

  typedef struct packed {
    logic [BIT_IDX_W:0]   erase_start;
    logic [BIT_IDX_W:0]   erase_len;
  } erasure_t;

  typedef struct packed {
    logic                 train;      // training pass, reads only
    logic [ROW_W-1:0]     train_rows; // rows 0 to train_rows - 1, 1 to 144
    logic                 later;      // a-priori from the decoder form
    erasure_t             erasure;
    target_t              target;
    predictor_set_t       predictors;
  } det_cmd_t;

  typedef struct packed {
    logic [5:0]           iter_limit;
    logic                 first_round;
  } ldpc_cmd_t;

  typedef struct packed {
    logic                 syndrome_zero;
    logic [5:0]           iterations;
    logic [15:0]          changed;
  } ldpc_result_t;

  typedef struct packed {
    logic                 has_data;   // 0 for a status-only packet
    logic [TAG_W-1:0]     tag;
    logic [LBA_W-1:0]     lba;
    status_t              status;     // crc_ok and result are set by fmt
  } fmt_cmd_t;

  // Sector events from flw_sync to flw_sched
  typedef enum logic [2:0] {
    SYNC_EVT_NONE       = 3'd0,
    SYNC_EVT_ANNOUNCE   = 3'd1,  // read gate rose on a new sector
    SYNC_EVT_DATA_START = 3'd2,  // data field begins, takes the offered array
    SYNC_EVT_DATA_END   = 3'd3,  // last row written, sample array handed back
    SYNC_EVT_NO_DATA    = 3'd4   // no sync mark, truncated or overrun
  } sync_event_e;

  // Data-field mark of one stream word, flw_sync to flw_eq
  typedef struct packed {
    logic                 emit;       // the word completes a data word
    logic                 first;      // data word 0
    logic                 last;       // data word 4,607
    logic                 erased;     // the data word lies in the erasure span
    logic [2:0]           offset;     // first lane of the data word in the word before
  } data_mark_t;

  typedef struct packed {
    sync_event_e          kind;
    frag_t                frag;
    logic                 sm1_missed;
    logic                 no_sync;
    logic                 truncated;
    logic                 overrun;
    logic                 cycle_slip;
    logic                 itr_error;
    logic                 split;
    logic                 ta;
    erasure_t             erasure;
    target_t              target;     // snapshot at the end of the data field
  } sync_event_t;

  // ===========================================================================
  // Multi-read averaging
  // ===========================================================================

  localparam int unsigned ACC_SLOT         = SLOTS - 1;
  localparam int unsigned AVG_SUM_W        = 11;    // exact sum of 31 samples
  localparam int unsigned AVG_SUM_HI_W     = AVG_SUM_W - EQ_W;  // 5, in the LLR field
  localparam int unsigned AVG_COUNT_W      = 5;
  localparam int unsigned AVG_MAX_READS    = 31;
  localparam int unsigned AVG_LIMIT_W      = 8;     // SIGN_LIMIT and REJECTED
  localparam int unsigned AVG_MANTISSA_W   = 8;
  localparam int unsigned AVG_SHIFT_W      = 4;
  localparam int unsigned MERGE_MAX_CYCLES = 2400;  // start to done, one pass

  typedef enum logic [3:0] {
    AVG_NONE       = 4'd0,
    AVG_MERGED     = 4'd1,
    AVG_NO_SYNC    = 4'd2,
    AVG_SLIP       = 4'd3,
    AVG_ITR_ERROR  = 4'd4,
    AVG_TRUNCATED  = 4'd5,   // truncated or overrun
    AVG_EQ_SET     = 4'd6,
    AVG_LAST_PASS  = 4'd7,
    AVG_NO_ACC     = 4'd8,
    AVG_READS_FULL = 4'd9
  } avg_outcome_e;

  // AVG_CTRL and AVG_LBA, flw_regs to flw_sched
  typedef struct packed {
    logic                   en;
    logic                   clear;       // one cycle, a one written to CLEAR
    logic [AVG_LIMIT_W-1:0] sign_limit;
    logic [LBA_W-1:0]       lba;
  } avg_cfg_t;

  // AVG_STATUS, flw_sched to flw_regs
  typedef struct packed {
    logic                   clear_pending;
    avg_outcome_e           outcome;
    logic [AVG_LIMIT_W-1:0] rejected;
    logic [AVG_COUNT_W-1:0] reads;
    logic                   busy;
    logic                   held;
  } avg_status_t;

  // Merge pass, flw_sched to flw_buf
  typedef struct packed {
    erasure_t               erasure;     // span of this read
    logic [AVG_LIMIT_W-1:0] sign_limit;
  } merge_cmd_t;

  // Merge pass result, flw_buf to flw_sched, valid with the done pulse
  typedef struct packed {
    erasure_t               erasure;     // span toward the detector
    logic [AVG_LIMIT_W-1:0] rejected;    // rows kept out by the sign check
  } merge_result_t;

  // verilog_format: on
endpackage
