// =============================================================================
// flw_det_store.sv : window store and recursion inputs of one engine
// =============================================================================

module flw_det_store
  import flw_pkg::*;
  import flw_det_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_later,
    input  logic         [SPAN_W-1:0] i_erase_start,
    input  logic         [SPAN_W-1:0] i_erase_end,
    input  det_sched_t                i_sched,
    input  det_capture_t              i_capture,
    output bm_in_t                    o_fwd_in,
    output bm_in_t                    o_acq_in,
    output bm_in_t                    o_bwd_in
);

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
        end else if (i_later && i_capture.row_ok && (i_capture.window == WIN_W'(WINDOWS))) begin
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

  always_comb begin
    o_fwd_in = '0;
    if (i_sched.fwd_rd) begin
      o_fwd_in.y      = {fwd_top.y, fwd_early_r};
      o_fwd_in.e      = fwd_top.e;
      o_fwd_in.erased = pair_erased(i_sched.fwd_rd_win, i_sched.fwd_rd_pair);
    end

    o_acq_in = '0;
    if (i_sched.acq_rd) begin
      o_acq_in.y = {
        acq_sample[WIN_SAMPLES-1],
        acq_sample[WIN_SAMPLES-2],
        acq_sample[WIN_SAMPLES-3],
        acq_sample[WIN_SAMPLES-4]
      };
      o_acq_in.e = {acq_apriori[WIN_BITS-1], acq_apriori[WIN_BITS-2]};
      o_acq_in.erased = pair_erased(i_sched.acq_rd_win, i_sched.acq_rd_pair);
    end

    o_bwd_in = '0;
    if (i_sched.bwd_rd) begin
      o_bwd_in.y      = {bwd_late, bwd_top.y};
      o_bwd_in.e      = bwd_top.e;
      o_bwd_in.erased = pair_erased(i_sched.bwd_rd_win, i_sched.bwd_rd_pair);
    end
  end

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
