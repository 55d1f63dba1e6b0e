// =============================================================================
// flw_det.sv : noise-predictive max-log-MAP detector
// =============================================================================

module flw_det
  import flw_pkg::*;
  import flw_det_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  det_cmd_t                       i_cmd,
    input  logic        [      KEXT_W-1:0] i_ext_scale,
    input  logic        [       KAP_W-1:0] i_apriori_scale,
    input  logic        [      KDEC_W-1:0] i_dec_scale,
    input  logic                           i_stop,
    output logic                           o_busy,
    output logic                           o_done,
    output sample_req_t                    o_sample_req,
    input  logic        [SAMPLE_ROW_W-1:0] i_sample_rdata,
    output llr_req_t                       o_llr_req,
    input  logic        [   LLR_ROW_W-1:0] i_llr_rdata,

    // Predictor training
    input  train_cfg_t     i_train_cfg,
    input  predictor_set_t i_pred_active,
    input  logic           i_train_load,
    input  logic           i_train_taken,
    output logic           o_train_pending,
    output predictor_set_t o_train_set
);

  // ===========================================================================
  // Pass control
  // ===========================================================================

  logic start;
  logic later;
  logic [KAP_W-1:0] k_ap;
  logic [KEXT_W-1:0] k_ext;
  logic [KDEC_W-1:0] k_dec;
  target_t target;
  logic [PATTERNS-1:0][PRED_W-1:0] p1;
  logic [PATTERNS-1:0][PRED_W-1:0] p2;
  logic [PATTERNS-1:0][NOISE_W-1:0] scale;
  logic [PATTERNS-1:0][NOISE_W-1:0] bias;
  logic [SPAN_W-1:0] erase_start;
  logic [SPAN_W-1:0] erase_end;
  det_sched_t sched;
  det_capture_t capture;
  logic [ENGINES-1:0][LLR_QUARTER_W-1:0] engine_window;
  logic train_start;
  logic train_active;
  logic train_done;
  train_field_t train_field;

  flw_det_pass u_pass (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_cmd          (i_cmd),
      .i_ext_scale    (i_ext_scale),
      .i_apriori_scale(i_apriori_scale),
      .i_dec_scale    (i_dec_scale),
      .i_stop         (i_stop),
      .o_busy         (o_busy),
      .o_done         (o_done),
      .o_sample_req   (o_sample_req),
      .i_sample_rdata (i_sample_rdata),
      .o_llr_req      (o_llr_req),
      .i_llr_rdata    (i_llr_rdata),
      .o_start        (start),
      .o_later        (later),
      .o_k_ap         (k_ap),
      .o_k_ext        (k_ext),
      .o_k_dec        (k_dec),
      .o_target       (target),
      .o_p1           (p1),
      .o_p2           (p2),
      .o_scale        (scale),
      .o_bias         (bias),
      .o_erase_start  (erase_start),
      .o_erase_end    (erase_end),
      .o_sched        (sched),
      .o_capture      (capture),
      .i_engine_window(engine_window),
      .o_train_start  (train_start),
      .o_train_active (train_active),
      .o_train_done   (train_done),
      .o_train_field  (train_field)
  );

  // ===========================================================================
  // Branch constants
  // ===========================================================================

  bm_param_t param;
  bconst_t [BRANCHES-1:0] bconst;
  ideal_t [TRIPLES-1:0] ideal;
  logic [NOISE_W-1:0] acq_scale;
  logic const_busy;

  flw_det_const u_const (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (start),
      .i_target   (target),
      .i_p1       (p1),
      .i_p2       (p2),
      .i_scale    (scale),
      .o_bconst   (bconst),
      .o_ideal    (ideal),
      .o_acq_scale(acq_scale),
      .o_busy     (const_busy)
  );

  always_comb begin
    param.later     = later;
    param.k_ap      = k_ap;
    param.bconst    = bconst;
    param.ideal     = ideal;
    param.acq_scale = acq_scale;
    param.p1        = p1;
    param.p2        = p2;
    param.scale     = scale;
    param.bias      = bias;
  end

  // ===========================================================================
  // Engines
  // ===========================================================================

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    flw_det_engine #(
        .ENGINE(e)
    ) u_engine (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_param      (param),
        .i_k_ext      (k_ext),
        .i_k_dec      (k_dec),
        .i_erase_start(erase_start),
        .i_erase_end  (erase_end),
        .i_sched      (sched),
        .i_capture    (capture),
        .o_window     (engine_window[e])
    );
  end

  // ===========================================================================
  // Predictor trainer
  // ===========================================================================

  flw_det_train u_train (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (train_start),
      .i_active     (train_active),
      .i_done       (train_done),
      .i_cfg        (i_train_cfg),
      .i_target     (target),
      .i_field      (train_field),
      .i_pred_active(i_pred_active),
      .i_load       (i_train_load),
      .i_taken      (i_train_taken),
      .o_pending    (o_train_pending),
      .o_set        (o_train_set)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_constants_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sched.fwd_rd |-> !const_busy);

endmodule
