// =============================================================================
// flw_itr.sv : interpolated timing recovery
// =============================================================================

module flw_itr
  import flw_pkg::*;
  import flw_itr_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic             [ LANES-1:0][FE_W-1:0] i_sample,
    input  logic                                    i_valid,
    input  logic             [FREQ_W-1:0]           i_freq,
    input  read_mode_e                              i_mode,
    input  logic                                    i_hold,
    input  itr_cfg_t                                i_cfg,
    input  timing_feedback_t                        i_feedback,
    input  logic                                    i_error_clear,
    output itr_word_t                               o_word,
    output logic                                    o_acq_done,
    output logic                                    o_error
);

  typedef enum logic [1:0] {
    ACQ_IDLE    = 2'd0,
    ACQ_MEASURE = 2'd1,
    ACQ_PHASE   = 2'd2,
    ACQ_LOAD    = 2'd3
  } acq_state_e;

  localparam int unsigned WIDE_W = 40;
  localparam int unsigned PIPE_DELAY = 5;

  // ---------------------------------------------------------------------------
  // Mode decode
  // ---------------------------------------------------------------------------

  read_mode_e mode_r;
  logic acq_entry;
  logic holding;
  logic tracking;
  acq_state_e acq_state_r;
  logic acq_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_IDLE;
    end else begin
      mode_r <= i_mode;
    end
  end

  assign acq_entry = (i_mode == MODE_GAIN_ACQ) && (mode_r != MODE_GAIN_ACQ);
  assign holding = i_hold || (i_mode == MODE_HOLD);
  assign tracking  = acq_done_r && !holding
                  && ((i_mode == MODE_SYNC_SEARCH) || (i_mode == MODE_DATA));

  // ---------------------------------------------------------------------------
  // Phase accumulator and interpolator
  // ---------------------------------------------------------------------------

  logic [STEP_W-1:0] step_r;
  logic signed [PH_W-1:0] delta_r;
  logic [COUNT_W-1:0] phase_count;
  logic [LANES-1:0][SEL_W-1:0] phase_select;
  logic [LANES-1:0][MU_W-1:0] phase_mu;
  logic phase_range_error;
  lane_tag_t [LANES-1:0] phase_tag;
  logic [COUNT_W-1:0] lane_count;
  logic [LANES-1:0][ITR_W-1:0] lane_sample;
  lane_tag_t [LANES-1:0] lane_tag;
  logic [COUNT_W-1:0] gear_fill;

  flw_itr_phase u_phase (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step       (step_r),
      .i_delta      (delta_r),
      .o_count      (phase_count),
      .o_select     (phase_select),
      .o_mu         (phase_mu),
      .o_range_error(phase_range_error)
  );

  flw_itr_interp u_interp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sample(i_sample),
      .i_valid (i_valid),
      .i_count (phase_count),
      .i_select(phase_select),
      .i_mu    (phase_mu),
      .i_tag   (phase_tag),
      .o_count (lane_count),
      .o_sample(lane_sample),
      .o_tag   (lane_tag)
  );

  flw_itr_gearbox u_gearbox (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_count (lane_count),
      .i_sample(lane_sample),
      .o_word  (o_word),
      .o_fill  (gear_fill)
  );

  // ---------------------------------------------------------------------------
  // Acquisition windows
  // ---------------------------------------------------------------------------

  logic [ACQ_CNT_W-1:0] output_index_r;
  logic [ACQ_CNT_W:0] window_start;
  logic armed_r;

  assign window_start = (ACQ_CNT_W + 1)'(i_cfg.acq_skip);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [ACQ_CNT_W:0] index;
      index = (ACQ_CNT_W + 1)'(output_index_r) + (ACQ_CNT_W + 1)'(k);
      phase_tag[k].kernel = index[1:0];
      if (!armed_r) begin
        phase_tag[k].window = WIN_NONE;
      end else if ((index >= window_start)
                && (index < window_start + (ACQ_CNT_W + 1)'(ACQ_LEN))) begin
        phase_tag[k].window = WIN_1;
      end else if ((index >= window_start + (ACQ_CNT_W + 1)'(ACQ_LEN))
                && (index < window_start + (ACQ_CNT_W + 1)'(2 * ACQ_LEN))) begin
        phase_tag[k].window = WIN_2;
      end else begin
        phase_tag[k].window = WIN_NONE;
      end
    end
  end

  // Windows open only between an acquisition entry and the next idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_mode == MODE_IDLE)) begin
      armed_r <= 1'b0;
    end else if (acq_entry) begin
      armed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || acq_entry) begin
      output_index_r <= '0;
    end else if (output_index_r <= ACQ_CNT_W'((1 << ACQ_CNT_W) - 1 - LANES)) begin
      output_index_r <= output_index_r + ACQ_CNT_W'(phase_count);
    end
  end

  logic acq_done;
  logic signed [TERR_W-1:0] error_1;
  logic signed [TERR_W-1:0] error_2;

  flw_itr_acq u_acq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (acq_entry),
      .i_count  (lane_count),
      .i_sample (lane_sample),
      .i_tag    (lane_tag),
      .o_done   (acq_done),
      .o_error_1(error_1),
      .o_error_2(error_2)
  );

  // ---------------------------------------------------------------------------
  // Acquisition corrections
  // ---------------------------------------------------------------------------

  logic signed [TERR_W-1:0] drift_r;
  logic signed [TERR_W-1:0] phase_error_r;
  logic [TERR_W-1:0] since_middle_r;
  logic signed [MU_W:0] step_msb;
  logic signed [ACQ_CNT_W+2:0] since_middle;
  logic signed [2*TERR_W:0] drift_phase;

  // Outputs still placed at the old frequency are predicted from the last count
  assign step_msb = {1'b0, step_r[FREQ_W-1-:MU_W]};
  assign since_middle = (ACQ_CNT_W + 3)'(output_index_r) + (ACQ_CNT_W + 3)'(5 * phase_count)
                      - (ACQ_CNT_W + 3)'(window_start) - (ACQ_CNT_W + 3)'(ACQ_LEN + ACQ_LEN / 2);
  assign drift_phase = (2 * TERR_W + 1)'(drift_r) * $signed({1'b0, since_middle_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_state_r    <= ACQ_IDLE;
      acq_done_r     <= 1'b0;
      drift_r        <= '0;
      phase_error_r  <= '0;
      since_middle_r <= '0;
    end else if (acq_entry) begin
      acq_state_r <= ACQ_MEASURE;
      acq_done_r  <= 1'b0;
    end else if (i_mode == MODE_IDLE) begin
      acq_state_r <= ACQ_IDLE;
      acq_done_r  <= 1'b0;
    end else begin
      case (acq_state_r)
        ACQ_MEASURE: begin
          if (acq_done) begin
            acq_state_r   <= ACQ_PHASE;
            phase_error_r <= error_2;
            drift_r       <= error_2 - error_1;
            if (since_middle < 0) begin
              since_middle_r <= '0;
            end else if (since_middle > (ACQ_CNT_W + 3)'(255)) begin
              since_middle_r <= TERR_W'(255);
            end else begin
              since_middle_r <= TERR_W'(since_middle);
            end
          end
        end
        ACQ_PHASE: begin
          acq_state_r   <= ACQ_LOAD;
          phase_error_r <= phase_error_r + TERR_W'(drift_phase >>> 5);
        end
        ACQ_LOAD: begin
          acq_state_r <= ACQ_IDLE;
          acq_done_r  <= 1'b1;
        end
        default: begin
          acq_state_r <= ACQ_IDLE;
        end
      endcase
    end
  end

  assign o_acq_done = acq_done_r;

  // ---------------------------------------------------------------------------
  // Mueller-Muller detector
  // ---------------------------------------------------------------------------

  typedef logic signed [MM_W-1:0] mm_t;

  function automatic mm_t reduce(input logic [EQ_FULL_W-1:0] value);
    return mm_t'($signed(value) >>> (EQ_FULL_W - MM_W));
  endfunction

  mm_t last_sample_r;
  mm_t last_ideal_r;
  logic signed [2*MM_W+1:0] term_r[LANES];
  logic term_valid_r;
  logic z_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_sample_r <= '0;
      last_ideal_r  <= '0;
      term_valid_r  <= 1'b0;
      z_valid_r     <= 1'b0;
    end else begin
      term_valid_r <= i_feedback.valid;
      z_valid_r    <= term_valid_r;
      if (i_feedback.valid) begin
        last_sample_r <= reduce(i_feedback.sample[LANES-1]);
        last_ideal_r  <= reduce(i_feedback.ideal[LANES-1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      mm_t y_now;
      mm_t a_now;
      mm_t y_before;
      mm_t a_before;
      logic signed [2*MM_W-1:0] cross_1;
      logic signed [2*MM_W-1:0] cross_2;
      y_now = reduce(i_feedback.sample[k]);
      a_now = reduce(i_feedback.ideal[k]);
      y_before = (k == 0) ? last_sample_r : reduce(i_feedback.sample[(k+LANES-1)%LANES]);
      a_before = (k == 0) ? last_ideal_r : reduce(i_feedback.ideal[(k+LANES-1)%LANES]);
      cross_1 = y_now * a_before;
      cross_2 = y_before * a_now;
      term_r[k] <= (2 * MM_W + 2)'(cross_1) - (2 * MM_W + 2)'(cross_2);
    end
  end

  logic signed [Z_W-1:0] z_sum;
  logic signed [WIDE_W-1:0] z_wide;
  logic signed [WIDE_W-1:0] proportional_r;
  logic signed [WIDE_W-1:0] integral_r;

  always_comb begin
    z_sum = '0;
    for (int k = 0; k < LANES; k++) begin
      z_sum = z_sum + Z_W'(term_r[k]);
    end
  end

  assign z_wide = WIDE_W'(z_sum) <<< 16;

  always_ff @(posedge i_clk) begin
    proportional_r <= z_wide >>> i_cfg.kp_shift;
    integral_r     <= z_wide >>> i_cfg.ki_shift;
  end

  // ---------------------------------------------------------------------------
  // Loop filter
  // ---------------------------------------------------------------------------

  logic signed [WIDE_W-1:0] delta_limit;
  logic signed [WIDE_W-1:0] freq_low;
  logic signed [WIDE_W-1:0] freq_high;
  logic signed [WIDE_W-1:0] step_wide;
  logic signed [WIDE_W-1:0] step_target;
  logic signed [  PH_W-1:0] load_phase;
  logic signed [2*TERR_W:0] phase_product;
  logic signed [2*TERR_W:0] drift_product;
  logic signed [WIDE_W-1:0] freq_step_r;

  assign phase_product = phase_error_r * step_msb;
  assign drift_product = drift_r * step_msb;

  always_ff @(posedge i_clk) begin
    freq_step_r <= WIDE_W'(drift_product) <<< 3;
  end

  assign delta_limit = $signed(WIDE_W'(DELTA_MAX));
  assign freq_low    = WIDE_W'(i_freq) - WIDE_W'(FREQ_RANGE);
  assign freq_high   = WIDE_W'(i_freq) + WIDE_W'(FREQ_RANGE);
  assign step_wide   = WIDE_W'(step_r);
  assign load_phase  = PH_W'(phase_product) <<< 8;

  always_comb begin
    step_target = step_wide;
    if (acq_state_r == ACQ_LOAD) begin
      step_target = step_wide - freq_step_r;
    end else if (tracking && z_valid_r) begin
      step_target = step_wide + integral_r;
    end
    if (step_target < freq_low) begin
      step_target = freq_low;
    end else if (step_target > freq_high) begin
      step_target = freq_high;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= STEP_W'(i_freq);
      delta_r <= '0;
    end else begin
      delta_r <= '0;
      if ((i_mode == MODE_IDLE) || acq_entry) begin
        step_r <= STEP_W'(i_freq);
      end else if (!holding) begin
        step_r <= STEP_W'(step_target);
        if (acq_state_r == ACQ_LOAD) begin
          delta_r <= -load_phase;
        end else if (tracking && z_valid_r) begin
          if (proportional_r > delta_limit) begin
            delta_r <= PH_W'(delta_limit);
          end else if (proportional_r < -delta_limit) begin
            delta_r <= -PH_W'(delta_limit);
          end else begin
            delta_r <= PH_W'(proportional_r);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count invariant
  // ---------------------------------------------------------------------------

  logic [2:0] valid_history_r;
  logic [TOTAL_W-1:0] phase_total_r;
  logic [TOTAL_W-1:0] phase_delay_r[PIPE_DELAY];
  logic [TOTAL_W-1:0] word_count_r;
  logic [TOTAL_W-1:0] gear_total;
  logic count_mismatch;
  logic range_fault;
  logic checking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
      phase_total_r   <= '0;
      word_count_r    <= '0;
      checking_r      <= 1'b0;
      for (int i = 0; i < PIPE_DELAY; i++) begin
        phase_delay_r[i] <= '0;
      end
    end else begin
      valid_history_r  <= {valid_history_r[1:0], i_valid};
      phase_total_r    <= phase_total_r + ((&valid_history_r) ? TOTAL_W'(phase_count) : '0);
      word_count_r     <= word_count_r + (o_word.valid ? TOTAL_W'(LANES) : '0);
      phase_delay_r[0] <= phase_total_r;
      for (int i = 1; i < PIPE_DELAY; i++) begin
        phase_delay_r[i] <= phase_delay_r[i-1];
      end
      checking_r <= 1'b1;
    end
  end

  assign gear_total = word_count_r + (o_word.valid ? TOTAL_W'(LANES) : '0) + TOTAL_W'(gear_fill);
  assign count_mismatch = checking_r && (gear_total != phase_delay_r[PIPE_DELAY-1]);
  assign range_fault = phase_range_error && (&valid_history_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error <= 1'b0;
    end else if (count_mismatch || range_fault) begin
      o_error <= 1'b1;
    end else if (i_error_clear) begin
      o_error <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_count_invariant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_mismatch);

  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !range_fault);

  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_word.valid));

endmodule
