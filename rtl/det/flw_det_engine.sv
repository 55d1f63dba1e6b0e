// =============================================================================
// flw_det_engine.sv : one detector engine over a 4,608-bit segment
// =============================================================================

module flw_det_engine
  import flw_pkg::*;
  import flw_det_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  bm_param_t                        i_param,
    input  logic         [       KEXT_W-1:0] i_k_ext,
    input  logic         [       KDEC_W-1:0] i_k_dec,
    input  logic         [       SPAN_W-1:0] i_erase_start,
    input  logic         [       SPAN_W-1:0] i_erase_end,
    input  det_sched_t                       i_sched,
    input  det_capture_t                     i_capture,
    output logic         [LLR_QUARTER_W-1:0] o_window
);

  // ===========================================================================
  // Window store
  // ===========================================================================

  bm_in_t fwd_in;
  bm_in_t acq_in;
  bm_in_t bwd_in;

  flw_det_store #(
      .ENGINE(ENGINE)
  ) u_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_later      (i_param.later),
      .i_erase_start(i_erase_start),
      .i_erase_end  (i_erase_end),
      .i_sched      (i_sched),
      .i_capture    (i_capture),
      .o_fwd_in     (fwd_in),
      .o_acq_in     (acq_in),
      .o_bwd_in     (bwd_in)
  );

  // ===========================================================================
  // Branch metrics
  // ===========================================================================

  gammas_t   fwd_gamma;
  gammas_t   acq_gamma;
  gammas_t   bwd_gamma;
  pair_aux_t fwd_aux_unused;
  pair_aux_t acq_aux_unused;
  pair_aux_t bwd_aux;

  flw_det_bm u_bm_fwd (
      .i_clk  (i_clk),
      .i_param(i_param),
      .i_in   (fwd_in),
      .o_aux  (fwd_aux_unused),
      .o_gamma(fwd_gamma)
  );

  flw_det_bm #(
      .PREDICT(1'b0)
  ) u_bm_acq (
      .i_clk  (i_clk),
      .i_param(i_param),
      .i_in   (acq_in),
      .o_aux  (acq_aux_unused),
      .o_gamma(acq_gamma)
  );

  flw_det_bm u_bm_bwd (
      .i_clk  (i_clk),
      .i_param(i_param),
      .i_in   (bwd_in),
      .o_aux  (bwd_aux),
      .o_gamma(bwd_gamma)
  );

  // ===========================================================================
  // Recursions
  // ===========================================================================

  metrics_t alpha;
  metrics_t alpha_next_unused;
  metrics_t acq_current_unused;
  metrics_t acq_beta;
  metrics_t beta_current;
  metrics_t beta_next_unused;
  metrics_t beta_init;
  logic fwd_init;

  flw_det_acs #(
      .FORWARD(1'b1)
  ) u_acs_fwd (
      .i_clk         (i_clk),
      .i_step        (i_sched.fwd_step),
      .i_init        (fwd_init),
      .i_init_metrics('0),
      .i_gamma       (fwd_gamma),
      .o_metrics     (alpha),
      .o_next        (alpha_next_unused)
  );

  flw_det_acs #(
      .FORWARD(1'b0)
  ) u_acs_acq (
      .i_clk         (i_clk),
      .i_step        (i_sched.acq_step),
      .i_init        (i_sched.acq_zero),
      .i_init_metrics('0),
      .i_gamma       (acq_gamma),
      .o_metrics     (acq_current_unused),
      .o_next        (acq_beta)
  );

  flw_det_acs #(
      .FORWARD(1'b0)
  ) u_acs_bwd (
      .i_clk         (i_clk),
      .i_step        (i_sched.bwd_step),
      .i_init        (i_sched.bwd_init),
      .i_init_metrics(beta_init),
      .i_gamma       (bwd_gamma),
      .o_metrics     (beta_current),
      .o_next        (beta_next_unused)
  );

  // ===========================================================================
  // Output stage
  // ===========================================================================

  metrics_t alpha_stored;
  pair_aux_t aux;
  logic llr_valid;
  logic [PAIR_W-1:0] llr_entry;
  llr_field_t [1:0] llr_field;

  flw_det_llr u_llr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_later(i_param.later),
      .i_k_ap (i_param.k_ap),
      .i_k_ext(i_k_ext),
      .i_k_dec(i_k_dec),
      .i_valid(i_sched.bwd_step),
      .i_entry(i_sched.bwd_entry),
      .i_alpha(alpha_stored),
      .i_beta (beta_current),
      .i_aux  (aux),
      .o_valid(llr_valid),
      .o_entry(llr_entry),
      .o_field(llr_field)
  );

  // ===========================================================================
  // Recursion starts, forward metrics and window assembly
  // ===========================================================================

  flw_det_window #(
      .ENGINE(ENGINE)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sched       (i_sched),
      .o_fwd_init    (fwd_init),
      .i_alpha       (alpha),
      .i_acq_beta    (acq_beta),
      .o_beta_init   (beta_init),
      .i_bwd_aux     (bwd_aux),
      .o_alpha_stored(alpha_stored),
      .o_aux         (aux),
      .i_llr_valid   (llr_valid),
      .i_llr_entry   (llr_entry),
      .i_llr_field   (llr_field),
      .o_window      (o_window)
  );

endmodule
