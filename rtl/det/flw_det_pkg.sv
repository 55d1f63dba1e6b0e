// =============================================================================
// flw_det_pkg.sv : detector constants and types
// =============================================================================

package flw_det_pkg;

  import flw_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int ENGINES = 8;
  localparam int ENGINE_W = $clog2(ENGINES);
  localparam int SEG_BITS = int'(N_BITS) / ENGINES;  // 4,608
  localparam int SEG_ROWS = SEG_BITS / int'(Z);  // 18
  localparam int WIN_BITS = int'(QUARTER_FIELDS);  // 64
  localparam int WINDOWS = SEG_BITS / WIN_BITS;  // 72
  localparam int PAIRS = WIN_BITS / 2;  // 32
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int WIN_SAMPLES = WIN_BITS + 2;  // two earlier samples
  localparam int STATES = 16;
  localparam int BRANCHES = 32;

  // Pass schedule: periods of PAIRS cycles, numbered from -2
  localparam int PERIOD_FIRST = -2;
  localparam int PERIOD_LAST = WINDOWS + 1;  // 73
  localparam int TICK_W = 16;  // also counts a training pass of 144 rows
  localparam int WIN_W = 8;  // signed window number
  localparam int BM_LATENCY = 4;  // store read to ACS
  localparam int BWD_DELAY = 2;  // backward after forward
  localparam int WR_CYCLE = 9;  // first write slot
  localparam int HOLD_CYCLE = 7;  // window output complete
  localparam int LLR_LATENCY = 6;  // output stages

  // ===========================================================================
  // Arithmetic widths
  // ===========================================================================

  localparam int unsigned METRIC_W = 14;  // modulo state metric
  localparam int unsigned COST_W = 9;  // saturated channel cost
  localparam int unsigned COST_MAX = 511;
  localparam int unsigned GAMMA_W = 11;  // radix-4 branch metric
  localparam int unsigned CONST_W = 18;  // branch constant, 1/2048 units
  localparam int unsigned IDEAL_W = 10;  // ideal sample, 1/32 units
  localparam int unsigned TRIPLES = 8;  // three-bit target inputs
  localparam int unsigned ERR_W = 8;  // whitened error, 1/16 units
  localparam int unsigned WHITE_W = 7;  // weighted error magnitude
  localparam int unsigned APRIORI_W = 4;  // decoder extrinsic
  localparam int unsigned LA_W = 10;  // a-priori value in metric units
  localparam int unsigned KEXT_W = 8;
  localparam int unsigned KAP_W = 6;
  localparam int unsigned KDEC_W = 4;
  localparam int unsigned LLR_MAX = 15;
  localparam int unsigned SPAN_W = BIT_IDX_W + 2;  // span end and bit index

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [METRIC_W-1:0] metric_t;
  typedef metric_t [STATES-1:0] metrics_t;
  typedef logic [GAMMA_W-1:0] gamma_t;
  typedef gamma_t [STATES-1:0][3:0] gammas_t;  // [state][two new bits]
  typedef logic signed [CONST_W-1:0] bconst_t;
  typedef logic signed [IDEAL_W-1:0] ideal_t;
  typedef logic signed [EQ_W-1:0] sample_t;
  typedef logic signed [APRIORI_W-1:0] apriori_t;

  // Per-pass constants shared by every branch-metric unit
  typedef struct packed {
    logic                             later;
    logic [KAP_W-1:0]                 k_ap;
    bconst_t [BRANCHES-1:0]           bconst;
    ideal_t [TRIPLES-1:0]             ideal;
    logic [PATTERNS-1:0][PRED_W-1:0]  p1;
    logic [PATTERNS-1:0][PRED_W-1:0]  p2;
    logic [PATTERNS-1:0][NOISE_W-1:0] scale;
    logic [PATTERNS-1:0][NOISE_W-1:0] bias;
    logic [NOISE_W-1:0]               acq_scale;
  } bm_param_t;

  // Branch-metric input of one bit pair
  typedef struct packed {
    sample_t [3:0]  y;       // y(t-2), y(t-1), y(t), y(t+1) in 0..3
    apriori_t [1:0] e;       // e(t), e(t+1)
    logic [1:0]     erased;
  } bm_in_t;

  // Stack entry of one bit pair: two samples and the pair's a-priori values
  typedef struct packed {
    sample_t [1:0]  y;
    apriori_t [1:0] e;
  } store_pair_t;

  // Output-stage companions of one bit pair
  typedef struct packed {
    apriori_t [1:0] e;
    logic [1:0]     erased;
  } pair_aux_t;

  typedef enum logic [1:0] {
    DET_IDLE  = 2'd0,
    DET_RUN   = 2'd1,
    DET_DRAIN = 2'd2,
    DET_TRAIN = 2'd3
  } det_state_e;

  // Pass schedule of one cycle, the same for every engine
  typedef struct packed {
    logic                    fwd_rd;
    logic signed [WIN_W-1:0] fwd_rd_win;
    logic [PAIR_W-1:0]       fwd_rd_pair;
    logic                    acq_load;     // acquisition stack takes a window
    logic                    acq_rd;
    logic signed [WIN_W-1:0] acq_rd_win;
    logic [PAIR_W-1:0]       acq_rd_pair;
    logic                    bwd_rd;
    logic signed [WIN_W-1:0] bwd_rd_win;
    logic [PAIR_W-1:0]       bwd_rd_pair;
    logic                    fwd_step;
    logic                    fwd_zero;     // next step starts the forward warm-up
    logic                    fwd_first;    // next step starts window 0
    logic                    alpha_we;
    logic [PAIR_W-1:0]       alpha_waddr;
    logic                    acq_step;
    logic                    acq_zero;     // next step starts a window
    logic                    init_load;    // last acquisition step of a window
    logic                    init_last;    // last window of the segment
    logic                    bwd_step;
    logic                    bwd_init;     // next step starts a window
    logic [PAIR_W-1:0]       bwd_entry;
    logic                    alpha_re;
    logic [PAIR_W-1:0]       alpha_raddr;
    logic                    hold_load;
  } det_sched_t;

  // Window capture, BUF_READ_LATENCY after the reads
  typedef struct packed {
    logic                                     valid;
    logic [ENGINE_W-1:0]                      engine;
    logic signed [WIN_W-1:0]                  window;
    logic                                     row_ok;   // a row was read
    logic                                     llr;      // a-priori quarter was read
    logic                                     copy;     // next-segment copy only
    logic [QUARTER_FIELDS-1:0][EQ_W-1:0]      samples;
    logic [QUARTER_FIELDS-1:0][APRIORI_W-1:0] apriori;
  } det_capture_t;

  // ===========================================================================
  // Predictor training
  // ===========================================================================

  localparam int unsigned TRAIN_ROW_CYCLES = Z;  // one bit per cycle
  localparam int unsigned TRAIN_FIELD_CYCLE = BUF_READ_LATENCY + 1;  // first field taken
  localparam int unsigned TRAIN_LATENCY = 4;  // field register to the done
  localparam int unsigned NOISE_SAMPLE_W = 8;  // noise sample, 1/32 units
  localparam int unsigned WTAP_W = 20;  // working tap, 2^-18 units
  localparam int unsigned WTAP_FRAC = WTAP_W - PRED_W;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned TRAIN_RUN = 4;  // predecessors of a trained bit

  // One bit of a training pass, from the pass control to the trainer
  typedef struct packed {
    logic    valid;
    logic    first;   // bit 0 of the pass
    logic    erased;
    logic    value;   // decoded bit
    sample_t sample;
  } train_field_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Modulo compare: a is larger than b
  function automatic logic metric_gt(metric_t a, metric_t b);
    metric_t diff;
    diff = b - a;
    return diff[METRIC_W-1];
  endfunction

  // Smallest of four by six comparisons and a one-hot select, ties to the
  // lower index
  function automatic metric_t metric_min4(metric_t c0, metric_t c1, metric_t c2, metric_t c3);
    logic gt01, gt02, gt03, gt12, gt13, gt23;
    logic [3:0] pick;
    gt01 = metric_gt(c0, c1);
    gt02 = metric_gt(c0, c2);
    gt03 = metric_gt(c0, c3);
    gt12 = metric_gt(c1, c2);
    gt13 = metric_gt(c1, c3);
    gt23 = metric_gt(c2, c3);
    pick[0] = !gt01 && !gt02 && !gt03;
    pick[1] = gt01 && !gt12 && !gt13;
    pick[2] = gt02 && gt12 && !gt23;
    pick[3] = gt03 && gt13 && gt23;
    return ({METRIC_W{pick[0]}} & c0) | ({METRIC_W{pick[1]}} & c1)
         | ({METRIC_W{pick[2]}} & c2) | ({METRIC_W{pick[3]}} & c3);
  endfunction

  function automatic metric_t metric_min2(metric_t a, metric_t b);
    return metric_gt(a, b) ? b : a;
  endfunction

endpackage
