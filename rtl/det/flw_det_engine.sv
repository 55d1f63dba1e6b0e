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

  localparam bit FIRST = (ENGINE == 0);
  localparam bit LAST = (ENGINE == ENGINES - 1);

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
  metrics_t beta_init_r;
  logic fwd_init;

  assign fwd_init = i_sched.fwd_zero || (FIRST && i_sched.fwd_first);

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

  // The acquisition result of its last step is held here until the backward
  // recursion has finished the window before
  always_ff @(posedge i_clk) begin
    if (i_sched.init_load) begin
      beta_init_r <= (LAST && i_sched.init_last) ? '0 : acq_beta;
    end
  end

  flw_det_acs #(
      .FORWARD(1'b0)
  ) u_acs_bwd (
      .i_clk         (i_clk),
      .i_step        (i_sched.bwd_step),
      .i_init        (i_sched.bwd_init),
      .i_init_metrics(beta_init_r),
      .i_gamma       (bwd_gamma),
      .o_metrics     (beta_current),
      .o_next        (beta_next_unused)
  );

  // ===========================================================================
  // Forward metrics of one window
  // ===========================================================================

  // The address order alternates from window to window, so the backward read
  // of an entry meets the forward write of the same address in one cycle and
  // gets the old word.
  logic [STATES*METRIC_W-1:0] alpha_rdata;
  metrics_t alpha_stored;

  flw_ram_1r1w #(
      .DEPTH(PAIRS),
      .WIDTH(STATES * METRIC_W)
  ) u_alpha_ram (
      .i_clk  (i_clk),
      .i_re   (i_sched.alpha_re),
      .i_raddr(i_sched.alpha_raddr),
      .o_rdata(alpha_rdata),
      .i_we   (i_sched.alpha_we),
      .i_waddr(i_sched.alpha_waddr),
      .i_wdata(alpha)
  );

  assign alpha_stored = alpha_rdata;

  // ===========================================================================
  // Output stage
  // ===========================================================================

  localparam int unsigned AUX_DELAY = BM_LATENCY - 1;

  pair_aux_t aux_delay_r[AUX_DELAY];

  always_ff @(posedge i_clk) begin
    aux_delay_r[0] <= bwd_aux;
    for (int k = 1; k < AUX_DELAY; k++) begin
      aux_delay_r[k] <= aux_delay_r[k-1];
    end
  end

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
      .i_aux  (aux_delay_r[AUX_DELAY-1]),
      .o_valid(llr_valid),
      .o_entry(llr_entry),
      .o_field(llr_field)
  );

  // ===========================================================================
  // Window assembly
  // ===========================================================================

  llr_field_t [WIN_BITS-1:0] window_r;
  logic [LLR_QUARTER_W-1:0] hold_r;

  always_ff @(posedge i_clk) begin
    if (llr_valid) begin
      window_r[2*llr_entry]   <= llr_field[0];
      window_r[2*llr_entry+1] <= llr_field[1];
    end
    if (i_sched.hold_load) begin
      hold_r <= window_r;
    end
  end

  assign o_window = hold_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A window is held in the cycle after its last field, that of pair 0, is
  // written
  a_hold_after_last_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sched.hold_load |-> $past(
      llr_valid && (llr_entry == '0)
  ));

endmodule
