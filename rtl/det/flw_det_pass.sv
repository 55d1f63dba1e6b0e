// =============================================================================
// flw_det_pass.sv : detector pass control, schedule and array requests
// =============================================================================

module flw_det_pass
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

    // Pass snapshot
    output logic                                o_start,
    output logic                                o_later,
    output logic    [   KAP_W-1:0]              o_k_ap,
    output logic    [  KEXT_W-1:0]              o_k_ext,
    output logic    [  KDEC_W-1:0]              o_k_dec,
    output target_t                             o_target,
    output logic    [PATTERNS-1:0][ PRED_W-1:0] o_p1,
    output logic    [PATTERNS-1:0][ PRED_W-1:0] o_p2,
    output logic    [PATTERNS-1:0][NOISE_W-1:0] o_scale,
    output logic    [PATTERNS-1:0][NOISE_W-1:0] o_bias,
    output logic    [  SPAN_W-1:0]              o_erase_start,
    output logic    [  SPAN_W-1:0]              o_erase_end,

    // Engines
    output det_sched_t                                    o_sched,
    output det_capture_t                                  o_capture,
    input  logic         [ENGINES-1:0][LLR_QUARTER_W-1:0] i_engine_window,

    // Trainer
    output logic         o_train_start,
    output logic         o_train_active,
    output logic         o_train_done,
    output train_field_t o_train_field
);

  localparam int unsigned LAST_WRITE_TICK = (PERIOD_LAST - PERIOD_FIRST) * PAIRS
                                          + WR_CYCLE + ENGINES - 1;
  localparam int unsigned DONE_TICK = LAST_WRITE_TICK + BUF_READ_LATENCY;
  localparam int unsigned FIELD_W = $clog2(TRAIN_ROW_CYCLES);
  localparam int unsigned TRAIN_DONE_TICK = TRAIN_FIELD_CYCLE + TRAIN_LATENCY - 2;

  // ===========================================================================
  // Control
  // ===========================================================================

  det_state_e state_r;
  det_state_e state_nxt;
  logic [TICK_W-1:0] tick_r;
  logic [TICK_W-1:0] tick_nxt;
  logic [1:0] drain_r;
  logic [1:0] drain_nxt;
  logic done_nxt;
  logic stop;
  logic [ROW_W-1:0] limit_r;
  logic [ROW_W-1:0] limit_nxt;
  logic [ROW_W-1:0] row_next_r;
  logic [ROW_W-1:0] row_next_nxt;
  logic train_read;

  assign stop = i_stop && (state_r == DET_RUN) && (tick_r < TICK_W'(LAST_WRITE_TICK));

  // A training pass reads row j in cycle 1 + 256 j after its start, and a
  // stop keeps the rows already on the port
  always_comb begin
    state_nxt    = state_r;
    tick_nxt     = tick_r;
    drain_nxt    = drain_r;
    done_nxt     = 1'b0;
    limit_nxt    = limit_r;
    row_next_nxt = row_next_r;
    train_read   = 1'b0;
    case (state_r)
      DET_IDLE: begin
        if (i_start) begin
          state_nxt = i_cmd.train ? DET_TRAIN : DET_RUN;
          tick_nxt  = '0;
          if (i_cmd.train) begin
            train_read   = 1'b1;
            limit_nxt    = i_cmd.train_rows;
            row_next_nxt = ROW_W'(1);
          end
        end
      end
      DET_TRAIN: begin
        tick_nxt = tick_r + 1'b1;
        if (i_stop) begin
          limit_nxt = row_next_r;
        end else if ((tick_r[FIELD_W-1:0] == '1) && (row_next_r < limit_r)) begin
          train_read   = 1'b1;
          row_next_nxt = row_next_r + 1'b1;
        end
        if (tick_r == {limit_r, FIELD_W'(TRAIN_DONE_TICK)}) begin
          done_nxt = 1'b1;
        end
      end
      DET_RUN: begin
        tick_nxt = tick_r + 1'b1;
        if (tick_r == TICK_W'(DONE_TICK - 1)) begin
          done_nxt = 1'b1;
        end else if (stop) begin
          state_nxt = DET_DRAIN;
          drain_nxt = 2'(BUF_READ_LATENCY - 1);
        end
      end
      DET_DRAIN: begin
        drain_nxt = drain_r - 1'b1;
        if (drain_r == 2'd1) begin
          done_nxt = 1'b1;
        end
      end
      default: begin
        state_nxt = DET_IDLE;
      end
    endcase
    if (o_done) begin
      state_nxt = DET_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= DET_IDLE;
      tick_r     <= '0;
      drain_r    <= '0;
      o_done     <= 1'b0;
      limit_r    <= '0;
      row_next_r <= '0;
    end else begin
      state_r    <= state_nxt;
      tick_r     <= tick_nxt;
      drain_r    <= drain_nxt;
      o_done     <= done_nxt;
      limit_r    <= limit_nxt;
      row_next_r <= row_next_nxt;
    end
  end

  assign o_busy = (state_r != DET_IDLE);

  // ===========================================================================
  // Pass snapshot
  // ===========================================================================

  logic later_r;
  logic [KAP_W-1:0] k_ap_r;
  logic [KEXT_W-1:0] k_ext_r;
  logic [KDEC_W-1:0] k_dec_r;
  target_t target_r;
  logic [PATTERNS-1:0][PRED_W-1:0] p1_r;
  logic [PATTERNS-1:0][PRED_W-1:0] p2_r;
  logic [PATTERNS-1:0][NOISE_W-1:0] scale_r;
  logic [PATTERNS-1:0][NOISE_W-1:0] bias_r;
  logic [SPAN_W-1:0] erase_start_r;
  logic [SPAN_W-1:0] erase_end_r;
  logic start;

  logic pass_start;

  assign start = i_start && (state_r == DET_IDLE);
  assign pass_start = start && !i_cmd.train;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      later_r <= 1'b0;
    end else if (start) begin
      later_r <= i_cmd.later;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      k_ap_r        <= i_apriori_scale;
      k_ext_r       <= i_ext_scale;
      k_dec_r       <= i_dec_scale;
      target_r      <= i_cmd.target;
      erase_start_r <= SPAN_W'(i_cmd.erasure.erase_start);
      erase_end_r   <= SPAN_W'(i_cmd.erasure.erase_start) + SPAN_W'(i_cmd.erasure.erase_len);
      for (int p = 0; p < PATTERNS; p++) begin
        p1_r[p]    <= i_cmd.predictors.pattern[p].p1;
        p2_r[p]    <= i_cmd.predictors.pattern[p].p2;
        scale_r[p] <= i_cmd.predictors.pattern[p].inv_scale;
        bias_r[p]  <= i_cmd.predictors.pattern[p].bias;
      end
    end
  end

  // ===========================================================================
  // Schedule
  // ===========================================================================

  function automatic int period_of(int tick);
    return (tick >>> 5) + PERIOD_FIRST;
  endfunction

  function automatic int cycle_of(int tick);
    return tick & (PAIRS - 1);
  endfunction

  function automatic det_sched_t schedule(int tick);
    det_sched_t s;
    int ahead;
    int period;
    int cycle;
    s = '0;

    // Store reads, BM_LATENCY ahead of the steps
    ahead = tick + BM_LATENCY;
    period = period_of(ahead);
    cycle = cycle_of(ahead);
    s.fwd_rd = (period >= -1) && (period <= WINDOWS - 1);
    s.fwd_rd_win = WIN_W'(period);
    s.fwd_rd_pair = PAIR_W'(cycle);
    s.acq_load = (cycle == PAIRS - 1) && (period >= PERIOD_FIRST) && (period <= WINDOWS - 2);
    s.acq_rd = (period >= 0) && (period <= WINDOWS - 1);
    s.acq_rd_win = WIN_W'(period + 1);
    s.acq_rd_pair = PAIR_W'(PAIRS - 1 - cycle);
    ahead = tick + BM_LATENCY - BWD_DELAY;
    period = period_of(ahead);
    cycle = cycle_of(ahead);
    s.bwd_rd = (period >= 1) && (period <= WINDOWS);
    s.bwd_rd_win = WIN_W'(period - 1);
    s.bwd_rd_pair = PAIR_W'(PAIRS - 1 - cycle);

    // Forward and acquisition steps; the start flags come a cycle ahead
    period = period_of(tick + 1);
    cycle = cycle_of(tick + 1);
    s.fwd_zero = (period == -1) && (cycle == 0);
    s.fwd_first = (period == 0) && (cycle == 0);
    s.acq_zero = (cycle == 0);
    period = period_of(tick);
    cycle = cycle_of(tick);
    s.fwd_step = (period >= -1) && (period <= WINDOWS - 1);
    s.acq_step = (period >= 0) && (period <= WINDOWS - 1);
    s.init_load = (cycle == PAIRS - 1) && (period >= 0) && (period <= WINDOWS - 1);
    s.init_last = (period == WINDOWS - 1);
    s.hold_load = (cycle == HOLD_CYCLE) && (period >= 2) && (period <= WINDOWS + 1);

    // Forward metric writes, one cycle after the step
    period = period_of(tick - 1);
    cycle = cycle_of(tick - 1);
    s.alpha_we = (tick >= 1) && (period >= 0) && (period <= WINDOWS - 1);
    s.alpha_waddr = PAIR_W'(period[0] ? PAIRS - 1 - cycle : cycle);

    // Forward metric reads, one cycle before the backward step
    s.alpha_re = (tick >= 1) && (period >= 1) && (period <= WINDOWS);
    s.alpha_raddr = PAIR_W'(period[0] ? PAIRS - 1 - cycle : cycle);

    // Backward steps
    period = period_of(tick - BWD_DELAY);
    cycle = cycle_of(tick - BWD_DELAY);
    s.bwd_step = (tick >= BWD_DELAY) && (period >= 1) && (period <= WINDOWS);
    s.bwd_init = (cycle_of(tick + 1 - BWD_DELAY) == 0);
    s.bwd_entry = PAIR_W'(PAIRS - 1 - cycle);
    return s;
  endfunction

  det_sched_t sched_r;
  det_sched_t sched_nxt;

  always_comb begin
    sched_nxt = '0;
    if (pass_start) begin
      sched_nxt = schedule(0);
    end else if ((state_r == DET_RUN) && !stop) begin
      sched_nxt = schedule(int'(tick_r) + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_r <= '0;
    end else begin
      sched_r <= sched_nxt;
    end
  end

  // ===========================================================================
  // Array requests
  // ===========================================================================

  typedef struct packed {
    logic sample_rd;
    logic llr_rd;
    logic llr_wr;
    logic capture;
    logic copy;
    logic row_ok;
    logic [ENGINE_W-1:0] engine;
    logic signed [WIN_W-1:0] window;
  } request_t;

  function automatic request_t request(int tick, logic later);
    request_t r;
    int period;
    int cycle;
    int engine;
    int window;
    r = '0;
    period = period_of(tick);
    cycle = cycle_of(tick);
    engine = 0;
    window = 0;
    if (cycle < ENGINES) begin
      engine = cycle;
      window = (period == PERIOD_FIRST) ? -1 : period + 2;
      r.capture = (period >= PERIOD_FIRST) && (period <= WINDOWS - 2);
    end else if ((cycle >= ENGINES) && (cycle < 2 * ENGINES) && (period == PERIOD_FIRST)) begin
      engine = cycle - ENGINES;
      window = 0;
      r.capture = 1'b1;
    end else if ((cycle >= 2 * ENGINES) && (cycle < 3 * ENGINES) && (period == PERIOD_FIRST)) begin
      engine   = cycle - 2 * ENGINES;
      window   = WINDOWS;
      r.copy   = later && (engine != ENGINES - 1);
      r.llr_rd = r.copy;
    end
    if ((cycle >= WR_CYCLE) && (cycle < WR_CYCLE + ENGINES) && (period >= 2)
        && (period <= WINDOWS + 1)) begin
      engine   = cycle - WR_CYCLE;
      window   = period - 2;
      r.llr_wr = 1'b1;
    end
    r.row_ok = !((engine == 0) && (window == -1)) && !((engine == ENGINES - 1) && (window == WINDOWS));
    if (r.capture) begin
      r.sample_rd = r.row_ok;
      r.llr_rd = r.row_ok && later && (window != WINDOWS);
    end
    r.engine = ENGINE_W'(engine);
    r.window = WIN_W'(window);
    return r;
  endfunction

  request_t request_nxt;
  logic [ROW_W-1:0] row_nxt;
  logic [QUARTERS-1:0] quarter_nxt;

  always_comb begin
    request_nxt = '0;
    if (pass_start) begin
      request_nxt = request(0, i_cmd.later);
    end else if ((state_r == DET_RUN) && !stop && (tick_r < TICK_W'(LAST_WRITE_TICK))) begin
      request_nxt = request(int'(tick_r) + 1, later_r);
    end
    row_nxt = ROW_W'(int'(request_nxt.engine) * SEG_ROWS + (int'(request_nxt.window) >>> 2));
    quarter_nxt = QUARTERS'(1) << request_nxt.window[1:0];
    if (train_read) begin
      row_nxt     = (state_r == DET_IDLE) ? '0 : row_next_r;
      quarter_nxt = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sample_req.en <= 1'b0;
      o_llr_req.rd_en <= 1'b0;
      o_llr_req.wr_en <= 1'b0;
    end else begin
      o_sample_req.en <= request_nxt.sample_rd || train_read;
      o_llr_req.rd_en <= request_nxt.llr_rd || train_read;
      o_llr_req.wr_en <= request_nxt.llr_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    o_sample_req.row      <= row_nxt;
    o_llr_req.rd_row      <= row_nxt;
    o_llr_req.rd_quarters <= quarter_nxt;
    o_llr_req.wr_row      <= row_nxt;
    o_llr_req.wr_quarters <= quarter_nxt;
    o_llr_req.wr_data     <= {QUARTERS{i_engine_window[request_nxt.engine]}};
  end

  assign o_sample_req.we    = 1'b0;
  assign o_sample_req.wdata = '0;

  // ===========================================================================
  // Window capture
  // ===========================================================================

  typedef struct packed {
    logic capture;
    logic copy;
    logic row_ok;
    logic llr;
    logic [ENGINE_W-1:0] engine;
    logic signed [WIN_W-1:0] window;
  } arrival_t;

  // One stage for the request register, then the buffer latency
  arrival_t capture_pipe_r[BUF_READ_LATENCY+1];
  det_capture_t capture;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= BUF_READ_LATENCY; k++) begin
        capture_pipe_r[k] <= '0;
      end
    end else begin
      capture_pipe_r[0] <= '{
          capture: request_nxt.capture,
          copy: request_nxt.copy,
          row_ok: request_nxt.row_ok,
          llr: request_nxt.llr_rd,
          engine: request_nxt.engine,
          window: request_nxt.window
      };
      for (int k = 1; k <= BUF_READ_LATENCY; k++) begin
        capture_pipe_r[k] <= capture_pipe_r[k-1];
      end
    end
  end

  always_comb begin
    arrival_t arriving;
    logic [1:0] quarter;
    arriving = capture_pipe_r[BUF_READ_LATENCY];
    quarter = arriving.window[1:0];
    capture.valid  = arriving.capture || arriving.copy;
    capture.engine = arriving.engine;
    capture.window = arriving.window;
    capture.row_ok = arriving.row_ok;
    capture.llr    = arriving.llr;
    capture.copy   = arriving.copy;
    for (int i = 0; i < QUARTER_FIELDS; i++) begin
      capture.samples[i] = i_sample_rdata[(int'(quarter)*QUARTER_FIELDS+i)*EQ_W+:EQ_W];
      capture.apriori[i] = i_llr_rdata[(int'(quarter)*QUARTER_FIELDS+i)*LLR_FIELD_W+:APRIORI_W];
    end
  end

  // ===========================================================================
  // Training fields
  // ===========================================================================

  // The read data hold until the next read returns, so field i of a row is
  // taken straight from the port in the i-th cycle after the row arrives
  logic [TICK_W-1:0] field_index;
  logic field_valid;
  train_field_t train_field_r;

  assign field_index = tick_r + 1'b1 - TICK_W'(TRAIN_FIELD_CYCLE);
  assign field_valid = (state_r == DET_TRAIN) && (tick_r >= TICK_W'(TRAIN_FIELD_CYCLE - 1))
                     && (field_index < {limit_r, FIELD_W'(0)});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_field_r.valid <= 1'b0;
    end else begin
      train_field_r.valid <= field_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [FIELD_W-1:0] field;
    field = field_index[FIELD_W-1:0];
    train_field_r.first <= (field_index == '0);
    train_field_r.erased <= (SPAN_W'(field_index) >= erase_start_r)
                          && (SPAN_W'(field_index) < erase_end_r);
    train_field_r.value <= i_llr_rdata[int'(field)*LLR_FIELD_W+LLR_MAG_W];
    train_field_r.sample <= i_sample_rdata[int'(field)*EQ_W+:EQ_W];
  end

  assign o_train_start  = start && i_cmd.train;
  assign o_train_active = (state_r == DET_TRAIN);
  assign o_train_done   = o_done && (state_r == DET_TRAIN);
  assign o_train_field  = train_field_r;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_start        = start;
  assign o_later        = later_r;
  assign o_k_ap         = k_ap_r;
  assign o_k_ext        = k_ext_r;
  assign o_k_dec        = k_dec_r;
  assign o_target       = target_r;
  assign o_p1           = p1_r;
  assign o_p2           = p2_r;
  assign o_scale        = scale_r;
  assign o_bias         = bias_r;
  assign o_erase_start  = erase_start_r;
  assign o_erase_end    = erase_end_r;
  assign o_sched        = sched_r;
  assign o_capture      = capture;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == DET_IDLE));

  a_no_shared_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_req.rd_en && o_llr_req.wr_en |->
      (o_llr_req.rd_row[0] != o_llr_req.wr_row[0])
      || ((o_llr_req.rd_quarters & o_llr_req.wr_quarters) == '0));

  a_requests_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sample_req.en || o_llr_req.rd_en || o_llr_req.wr_en) |-> o_busy);

  a_no_request_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |=> !(o_sample_req.en || o_llr_req.rd_en || o_llr_req.wr_en));

  a_read_only_samples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sample_req.en |-> !o_sample_req.we);

  a_quarter_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_llr_req.rd_en |-> $onehot(
      o_llr_req.rd_quarters
  ) || ((state_r == DET_TRAIN) && (o_llr_req.rd_quarters == '1))) and(o_llr_req.wr_en |-> $onehot(
      o_llr_req.wr_quarters
  )));

  a_rows_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sample_req.en |-> (int'(o_sample_req.row) < COLUMNS))
      and (o_llr_req.rd_en |-> (int'(o_llr_req.rd_row) < COLUMNS))
      and (o_llr_req.wr_en |-> (int'(o_llr_req.wr_row) < COLUMNS)));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_later_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_req.rd_en |-> later_r || (state_r == DET_TRAIN));

  a_train_reads_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DET_TRAIN) |-> !o_llr_req.wr_en && (o_sample_req.en == o_llr_req.rd_en));

  a_train_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_train_start |-> (int'(i_cmd.train_rows) >= 1) && (int'(i_cmd.train_rows) <= COLUMNS));

  c_train_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DET_TRAIN) && i_stop && (row_next_r < limit_r));

  a_train_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DET_TRAIN) |-> (sched_r == '0) && !capture.valid);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_start, i_stop}));

endmodule
