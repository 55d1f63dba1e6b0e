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
  localparam int signed SEG_START = int'(ENGINE * SEG_BITS);
  localparam int unsigned INDEX_W = SPAN_W + 1;

  // ===========================================================================
  // Window capture
  // ===========================================================================

  // The last window to arrive, led by the two samples before it
  sample_t  capture_sample [WIN_SAMPLES];
  apriori_t capture_apriori[   WIN_BITS];
  apriori_t next_apriori   [   WIN_BITS];

  logic capture_mine;
  logic capture_window;
  logic fwd_load;

  assign capture_mine   = i_capture.valid && (i_capture.engine == ENGINE_W'(ENGINE));
  assign capture_window = capture_mine && !i_capture.copy;

  // Window 0 arrives while window -1 is still held here, and window -1 goes
  // straight to the forward stack because it never passes the acquisition.
  assign fwd_load       = capture_window && (i_capture.window == '0);

  always_ff @(posedge i_clk) begin
    if (capture_mine && i_capture.copy) begin
      for (int i = 0; i < WIN_BITS; i++) begin
        next_apriori[i] <= i_capture.apriori[i];
      end
    end

    if (capture_window) begin
      // Earlier samples
      if (i_capture.window == -WIN_W'(1)) begin
        capture_sample[0] <= '0;
        capture_sample[1] <= '0;
      end else begin
        capture_sample[0] <= capture_sample[WIN_SAMPLES-2];
        capture_sample[1] <= capture_sample[WIN_SAMPLES-1];
      end

      // Samples and a-priori values
      for (int i = 0; i < WIN_BITS; i++) begin
        capture_sample[i+2] <= i_capture.row_ok ? i_capture.samples[i] : '0;
        if (i_capture.llr) begin
          capture_apriori[i] <= i_capture.apriori[i];
        end else if (i_param.later && i_capture.row_ok && (i_capture.window == WIN_W'(WINDOWS))) begin
          capture_apriori[i] <= next_apriori[i];
        end else begin
          capture_apriori[i] <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Acquisition stack
  // ===========================================================================

  // Loaded whole in the cycle before the acquisition starts on the window,
  // then shifted up by one pair a cycle, so the pair being read is always on top
  sample_t  acq_sample [WIN_SAMPLES];
  apriori_t acq_apriori[   WIN_BITS];

  always_ff @(posedge i_clk) begin
    if (i_sched.acq_load) begin
      acq_sample  <= capture_sample;
      acq_apriori <= capture_apriori;
    end else begin
      for (int i = 2; i < WIN_SAMPLES; i++) begin
        acq_sample[i] <= acq_sample[i-2];
      end
      for (int i = 2; i < WIN_BITS; i++) begin
        acq_apriori[i] <= acq_apriori[i-2];
      end
    end
  end

  // ===========================================================================
  // Forward stack
  // ===========================================================================

  // The acquisition's pairs are pushed as it reads them, last pair first, and
  // the forward recursion pops them a period later in bit order. The stack
  // turns round every period, so one window of entries serves both.
  store_pair_t fwd_stack[PAIRS];
  store_pair_t fwd_push;
  store_pair_t fwd_top;
  sample_t [1:0] fwd_early_r;
  logic fwd_up;

  assign fwd_up = !i_sched.fwd_rd_win[0];
  assign fwd_push = '{
          y: {acq_sample[WIN_SAMPLES-1], acq_sample[WIN_SAMPLES-2]},
          e: {acq_apriori[WIN_BITS-1], acq_apriori[WIN_BITS-2]}
      };
  assign fwd_top = fwd_up ? fwd_stack[PAIRS-1] : fwd_stack[0];

  always_ff @(posedge i_clk) begin
    if (fwd_load) begin
      for (int p = 0; p < PAIRS; p++) begin
        fwd_stack[p] <= '{
            y: {capture_sample[2*p+3], capture_sample[2*p+2]},
            e: {capture_apriori[2*p+1], capture_apriori[2*p]}
        };
      end
    end else if (i_sched.fwd_rd) begin
      if (fwd_up) begin
        fwd_stack[0] <= fwd_push;
        for (int p = 1; p < PAIRS; p++) begin
          fwd_stack[p] <= fwd_stack[p-1];
        end
      end else begin
        fwd_stack[PAIRS-1] <= fwd_push;
        for (int p = 0; p < PAIRS - 1; p++) begin
          fwd_stack[p] <= fwd_stack[p+1];
        end
      end
    end
  end

  // Samples of the pair read before
  always_ff @(posedge i_clk) begin
    if (fwd_load) begin
      fwd_early_r <= '0;
    end else if (i_sched.fwd_rd) begin
      fwd_early_r <= fwd_top.y;
    end
  end

  // ===========================================================================
  // Backward stack
  // ===========================================================================

  // The forward pairs follow BWD_DELAY cycles later and are popped a period
  // after that, last pair first. An entry holds the two samples before its
  // pair. The two after it come from the entry popped the cycle before, or for
  // the last pair of a window from the first entry of the next, which is being
  // pushed in that cycle.
  store_pair_t bwd_stack[PAIRS];
  store_pair_t bwd_push_r[BWD_DELAY];
  store_pair_t bwd_top;
  sample_t [1:0] bwd_late_r;
  sample_t [1:0] bwd_late;
  logic bwd_up;

  assign bwd_up = !i_sched.bwd_rd_win[0];
  assign bwd_top = bwd_up ? bwd_stack[PAIRS-1] : bwd_stack[0];
  assign bwd_late = (i_sched.bwd_rd_pair == PAIR_W'(PAIRS - 1)) ? bwd_push_r[BWD_DELAY-1].y
                                                                  : bwd_late_r;

  always_ff @(posedge i_clk) begin
    bwd_push_r[0] <= '{y: fwd_early_r, e: fwd_top.e};
    for (int k = 1; k < BWD_DELAY; k++) begin
      bwd_push_r[k] <= bwd_push_r[k-1];
    end

    if (bwd_up) begin
      bwd_stack[0] <= bwd_push_r[BWD_DELAY-1];
      for (int p = 1; p < PAIRS; p++) begin
        bwd_stack[p] <= bwd_stack[p-1];
      end
    end else begin
      bwd_stack[PAIRS-1] <= bwd_push_r[BWD_DELAY-1];
      for (int p = 0; p < PAIRS - 1; p++) begin
        bwd_stack[p] <= bwd_stack[p+1];
      end
    end

    bwd_late_r <= bwd_top.y;
  end

  // ===========================================================================
  // Recursion inputs
  // ===========================================================================

  function automatic logic in_span(logic signed [WIN_W-1:0] window, logic [PAIR_W-1:0] pair,
                                   logic k, logic [SPAN_W-1:0] span_start,
                                   logic [SPAN_W-1:0] span_end);
    logic signed [INDEX_W-1:0] index;
    index = INDEX_W'(SEG_START) + (INDEX_W'(window) <<< 6) + INDEX_W'({pair, k});
    return (index >= $signed({1'b0, span_start})) && (index < $signed({1'b0, span_end}));
  endfunction

  function automatic logic [1:0] pair_erased(logic signed [WIN_W-1:0] window,
                                             logic [PAIR_W-1:0] pair);
    logic [1:0] erased;
    for (int k = 0; k < 2; k++) begin
      erased[k] = in_span(window, pair, k[0], i_erase_start, i_erase_end);
    end
    return erased;
  endfunction

  bm_in_t fwd_in;
  bm_in_t acq_in;
  bm_in_t bwd_in;

  always_comb begin
    fwd_in = '0;
    if (i_sched.fwd_rd) begin
      fwd_in.y      = {fwd_top.y, fwd_early_r};
      fwd_in.e      = fwd_top.e;
      fwd_in.erased = pair_erased(i_sched.fwd_rd_win, i_sched.fwd_rd_pair);
    end

    acq_in = '0;
    if (i_sched.acq_rd) begin
      acq_in.y = {
        acq_sample[WIN_SAMPLES-1],
        acq_sample[WIN_SAMPLES-2],
        acq_sample[WIN_SAMPLES-3],
        acq_sample[WIN_SAMPLES-4]
      };
      acq_in.e = {acq_apriori[WIN_BITS-1], acq_apriori[WIN_BITS-2]};
      acq_in.erased = pair_erased(i_sched.acq_rd_win, i_sched.acq_rd_pair);
    end

    bwd_in = '0;
    if (i_sched.bwd_rd) begin
      bwd_in.y      = {bwd_late, bwd_top.y};
      bwd_in.e      = bwd_top.e;
      bwd_in.erased = pair_erased(i_sched.bwd_rd_win, i_sched.bwd_rd_pair);
    end
  end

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

  flw_det_bm u_bm_acq (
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

  a_forward_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_load |-> !i_sched.fwd_rd);

  a_acquisition_load_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sched.acq_load && i_sched.acq_rd |-> (i_sched.acq_rd_pair == '0));

  // The stacks turn round only between windows
  a_forward_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sched.fwd_rd && $past(
      i_sched.fwd_rd
  ) && $changed(
      fwd_up
  ) |-> (i_sched.fwd_rd_pair == '0));

  a_backward_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sched.bwd_rd && $past(
      i_sched.bwd_rd
  ) && $changed(
      bwd_up
  ) |-> (i_sched.bwd_rd_pair == PAIR_W'(PAIRS - 1)));

endmodule
