// =============================================================================
// flw_itr.sv : interpolated timing recovery
// =============================================================================

module flw_itr
  import flw_pkg::*;
  import flw_itr_pkg::*;
#(
    parameter logic [FREQ_W-1:0] FREQ_RESET = FREQ_W'(1) << (FREQ_W - 1)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic       [ LANES-1:0][FE_W-1:0] i_sample,
    input  logic                              i_valid,
    input  logic       [FREQ_W-1:0]           i_freq,
    input  read_mode_e                        i_mode,
    input  logic                              i_hold,
    input  logic                              i_cont,
    input  itr_cfg_t                          i_cfg,
    input  itr_taps_t                         i_taps,
    input  logic                              i_error_clear,
    output itr_word_t                         o_word,
    output logic                              o_acq_done,
    output logic                              o_error,
    output logic                              o_error_event
);

  typedef enum logic [2:0] {
    ACQ_IDLE     = 3'd0,
    ACQ_MEASURE  = 3'd1,
    ACQ_PHASE    = 3'd2,
    ACQ_LOAD     = 3'd3,
    ACQ_GAP_WAIT = 3'd4,
    ACQ_RESIDUAL = 3'd5,
    ACQ_LINE     = 3'd6,
    ACQ_REFINE   = 3'd7
  } acq_state_e;

  localparam int unsigned WIDE_W = 40;
  localparam int unsigned PIPE_DELAY = 4;
  localparam int unsigned MIDDLE_W = 10;
  localparam int unsigned LOOKAHEAD = 5;  // counts placed up to the first shifted output
  localparam int unsigned REFINE_LOOKAHEAD = 6;  // the same for the refinement, one step longer
  localparam int unsigned FREQ_SHIFT = 3;  // w_8 d over 32 bits, in Q2.22

  // ---------------------------------------------------------------------------
  // Mode decode at the front-end port
  // ---------------------------------------------------------------------------

  read_mode_e mode_r;
  logic acq_entry;
  logic acq_stop;
  logic resync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= MODE_IDLE;
      resync_r <= 1'b0;
    end else begin
      mode_r <= i_mode;
      if (acq_entry) begin
        resync_r <= i_cont;
      end
    end
  end

  assign acq_entry = (i_mode == MODE_GAIN_ACQ) && (mode_r != MODE_GAIN_ACQ);
  assign acq_stop  = (i_mode == MODE_IDLE);

  // ---------------------------------------------------------------------------
  // Sample delay line
  // ---------------------------------------------------------------------------

  // The interpolator sees the samples and their mode SAMPLE_DELAY cycles late,
  // so the acquisition result is loaded before the preamble's second half
  // reaches it
  typedef struct packed {
    logic       valid;
    logic       hold;
    read_mode_e mode;
  } delayed_control_t;

  logic [LANES-1:0][FE_W-1:0] sample_delay_r[SAMPLE_DELAY];
  delayed_control_t control_delay_r[SAMPLE_DELAY];
  logic [LANES-1:0][FE_W-1:0] late_sample;
  delayed_control_t late;

  always_ff @(posedge i_clk) begin
    sample_delay_r[0] <= i_sample;
    for (int i = 1; i < SAMPLE_DELAY; i++) begin
      sample_delay_r[i] <= sample_delay_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SAMPLE_DELAY; i++) begin
        control_delay_r[i] <= '{valid: 1'b0, hold: 1'b0, mode: MODE_IDLE};
      end
    end else begin
      control_delay_r[0] <= '{valid: i_valid, hold: i_hold, mode: i_mode};
      for (int i = 1; i < SAMPLE_DELAY; i++) begin
        control_delay_r[i] <= control_delay_r[i-1];
      end
    end
  end

  assign late_sample = sample_delay_r[SAMPLE_DELAY-1];
  assign late        = control_delay_r[SAMPLE_DELAY-1];

  // ---------------------------------------------------------------------------
  // Mode decode at the interpolator
  // ---------------------------------------------------------------------------

  logic late_entry_r;
  logic late_entry;
  logic late_idle;
  logic holding;
  logic tracking;
  logic settled;
  acq_state_e acq_state_r;
  logic acq_done_r;
  logic grid_clear_r;
  logic grid_armed_r;

  // The entry is decoded one stage early, so that the restart selects the
  // phase table's step from a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_entry_r <= 1'b0;
      grid_clear_r <= 1'b0;
      grid_armed_r <= 1'b0;
    end else begin
      late_entry_r <= (control_delay_r[SAMPLE_DELAY-2].mode == MODE_GAIN_ACQ)
                   && (late.mode != MODE_GAIN_ACQ);
      grid_clear_r <= late_entry;
      if (late_idle) begin
        grid_armed_r <= 1'b0;
      end else if (late_entry) begin
        grid_armed_r <= 1'b1;
      end
    end
  end

  // The zone frequency is taken at the restart and kept for the fragment,
  // because a zone write after the gate fall reaches i_freq while the last
  // data words are still in the sample delay line
  logic [FREQ_W-1:0] track_freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || late_entry) begin
      track_freq_r <= i_freq;
    end
  end

  assign late_entry = late_entry_r;
  assign late_idle = (late.mode == MODE_IDLE);
  assign holding = late.hold || (late.mode == MODE_HOLD);
  assign tracking = acq_done_r && settled && !holding
                  && ((late.mode == MODE_TIMING_ACQ) || (late.mode == MODE_SYNC_SEARCH)
                   || (late.mode == MODE_DATA));

  // ---------------------------------------------------------------------------
  // Phase accumulator and interpolator
  // ---------------------------------------------------------------------------

  logic [STEP_W-1:0] step_r;
  logic signed [PH_W-1:0] delta_r;
  logic [COUNT_W-1:0] phase_count;
  logic [LANES-1:0][SEL_W-1:0] phase_select;
  logic [LANES-1:0][MU_W-1:0] phase_mu;
  logic phase_range_error;
  logic [COUNT_W-1:0] lane_count;
  logic [LANES-1:0][ITR_W-1:0] lane_sample;
  logic [COUNT_W-1:0] gear_fill;

  flw_itr_phase u_phase (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (late_entry),
      .i_restart_step(STEP_W'(i_freq)),
      .i_step        (step_r),
      .i_delta       (delta_r),
      .o_count       (phase_count),
      .o_select      (phase_select),
      .o_mu          (phase_mu),
      .o_range_error (phase_range_error)
  );

  flw_itr_interp u_interp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sample(late_sample),
      .i_valid (late.valid),
      .i_count (phase_count),
      .i_select(phase_select),
      .i_mu    (phase_mu),
      .o_count (lane_count),
      .o_sample(lane_sample)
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
  // Outputs placed since the restart
  // ---------------------------------------------------------------------------

  logic [ACQ_CNT_W-1:0] grid_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || grid_clear_r) begin
      grid_count_r <= '0;
    end else if (grid_count_r <= ACQ_CNT_W'((1 << ACQ_CNT_W) - 1 - LANES)) begin
      grid_count_r <= grid_count_r + ACQ_CNT_W'(phase_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Acquisition DFT on the undelayed samples
  // ---------------------------------------------------------------------------

  logic acq_done;
  logic acq_early;
  logic acq_gap_done;
  logic signed [TERR_W-1:0] error_1;
  logic signed [TERR_W-1:0] error_2;
  logic signed [TERR_W-1:0] error_4;
  logic signed [TERR_W-1:0] error_5;

  flw_itr_acq #(
      .FREQ_RESET(FREQ_RESET)
  ) u_acq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (acq_entry),
      .i_stop   (acq_stop),
      .i_freq   (i_freq),
      .i_skip   (i_cfg.acq_skip),
      .i_short  (i_cont),
      .i_sample (i_sample),
      .i_valid  (i_valid),
      .o_done   (acq_done),
      .o_early  (acq_early),
      .o_refine (acq_gap_done),
      .o_error_1(error_1),
      .o_error_2(error_2),
      .o_error_4(error_4),
      .o_error_5(error_5)
  );

  // ---------------------------------------------------------------------------
  // Acquisition corrections
  // ---------------------------------------------------------------------------

  logic signed [TERR_W-1:0] drift_r;
  logic signed [TERR_W-1:0] window_2_error_r;
  logic signed [TERR_W-1:0] phase_error_r;
  logic signed [TERR_W-1:0] since_middle_r;
  logic signed [MU_W:0] step_msb;
  logic signed [MIDDLE_W+2:0] since_start;
  logic signed [MIDDLE_W+2:0] since_middle;
  logic signed [MIDDLE_W+2:0] since_middle_refine;
  logic signed [2*TERR_W-1:0] drift_phase;
  logic [MIDDLE_W-1:0] span_middle;
  logic acq_load;
  logic acq_refine;

  function automatic logic signed [TERR_W-1:0] clamp_index(input logic signed [MIDDLE_W+2:0] index);
    if (index < -(MIDDLE_W + 3)'(128)) begin
      return TERR_W'(-128);
    end else if (index > (MIDDLE_W + 3)'(127)) begin
      return TERR_W'(127);
    end
    return TERR_W'(index);
  endfunction

  // Outputs still placed at the old frequency are predicted from the last count
  assign step_msb = {1'b0, step_r[FREQ_W-1-:MU_W]};
  assign since_start = (MIDDLE_W + 3)'(grid_count_r)
                     - (MIDDLE_W + 3)'(i_cfg.acq_skip)
                     - (MIDDLE_W + 3)'(span_middle);
  assign since_middle = since_start + (MIDDLE_W + 3)'(LOOKAHEAD * phase_count);
  assign since_middle_refine = since_start + (MIDDLE_W + 3)'(REFINE_LOOKAHEAD * phase_count);
  assign drift_phase = drift_r * since_middle_r;
  assign span_middle = resync_r ? MIDDLE_W'(RESYNC_SPAN + RESYNC_LEN / 2) : MIDDLE_W'(ACQ_MIDDLE);
  assign acq_load = (acq_state_r == ACQ_LOAD) && grid_armed_r;
  assign acq_refine = (acq_state_r == ACQ_REFINE) && grid_armed_r;

  // ---------------------------------------------------------------------------
  // Least-squares line through the five windows
  // ---------------------------------------------------------------------------

  // Windows 3, 4 and 5 are taken against the line of windows 1 and 2, whose
  // own residuals are zero, so three weights give the slope and the offset
  localparam int unsigned LINE_W = 2 * TERR_W + 1;
  localparam int unsigned LINE_SUM_W = LINE_W + 8;
  localparam int unsigned SLOPE_SHIFT = 13;  // slope weights in 1/8192 per bit
  localparam int unsigned OFFSET_SHIFT = 6;  // offset weights in 1/64
  localparam int unsigned FREQ_LINE_SHIFT = 5;  // slope times w_8 to Q2.22
  localparam int SLOPE_3 = 48;
  localparam int SLOPE_4 = -23;
  localparam int SLOPE_5 = 20;
  localparam int OFFSET_3 = 12;
  localparam int OFFSET_4 = 14;
  localparam int OFFSET_5 = 11;

  typedef logic signed [LINE_W-1:0] line_t;
  typedef logic signed [LINE_SUM_W-1:0] line_sum_t;

  logic signed [TERR_W-1:0] gap_prediction;
  logic signed [TERR_W-1:0] fill_prediction;
  logic signed [TERR_W-1:0] tail_prediction;
  logic signed [TERR_W-1:0] residual_3_r;
  logic signed [TERR_W-1:0] residual_4_r;
  logic signed [TERR_W-1:0] residual_5_r;
  line_t phase_3_r;
  line_t phase_4_r;
  line_t phase_5_r;
  line_t freq_3_r;
  line_t freq_4_r;
  line_t freq_5_r;
  logic signed [TERR_W-1:0] line_offset_r;
  line_sum_t offset_sum;
  line_sum_t slope_phase;
  line_sum_t slope_freq;

  typedef logic signed [TERR_W+7:0] lag_t;

  function automatic logic signed [TERR_W-1:0] predict(input logic signed [TERR_W-1:0] drift,
                                                       input lag_t lag);
    return TERR_W'((drift * lag) >>> ACQ_SPAN_SHIFT);
  endfunction

  assign gap_prediction = predict(drift_r, lag_t'(ACQ_GAP_LAG));
  assign fill_prediction = predict(drift_r, lag_t'(ACQ_FILL_LAG));
  assign tail_prediction = predict(drift_r, lag_t'(ACQ_TAIL_LAG));

  assign offset_sum = LINE_SUM_W'(OFFSET_3) * LINE_SUM_W'(residual_3_r)
                    + LINE_SUM_W'(OFFSET_4) * LINE_SUM_W'(residual_4_r)
                    + LINE_SUM_W'(OFFSET_5) * LINE_SUM_W'(residual_5_r);
  assign slope_phase = LINE_SUM_W'(SLOPE_3) * LINE_SUM_W'(phase_3_r)
                     + LINE_SUM_W'(SLOPE_4) * LINE_SUM_W'(phase_4_r)
                     + LINE_SUM_W'(SLOPE_5) * LINE_SUM_W'(phase_5_r);
  assign slope_freq = LINE_SUM_W'(SLOPE_3) * LINE_SUM_W'(freq_3_r)
                    + LINE_SUM_W'(SLOPE_4) * LINE_SUM_W'(freq_4_r)
                    + LINE_SUM_W'(SLOPE_5) * LINE_SUM_W'(freq_5_r);

  always_ff @(posedge i_clk) begin
    phase_3_r     <= residual_3_r * since_middle_r;
    phase_4_r     <= residual_4_r * since_middle_r;
    phase_5_r     <= residual_5_r * since_middle_r;
    freq_3_r      <= residual_3_r * step_msb;
    freq_4_r      <= residual_4_r * step_msb;
    freq_5_r      <= residual_5_r * step_msb;
    line_offset_r <= TERR_W'(offset_sum >>> OFFSET_SHIFT);
  end

  // ---------------------------------------------------------------------------
  // Acquisition steps
  // ---------------------------------------------------------------------------

  // A resync field's windows can end before the grid restart at the fastest
  // zones, so step 1 waits until the restarted grid has counted its first edge
  logic measured_r;
  logic grid_fresh_r;
  logic measure_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || acq_entry) begin
      measured_r   <= 1'b0;
      grid_fresh_r <= 1'b0;
    end else begin
      if (acq_done) begin
        measured_r <= 1'b1;
      end
      if (grid_clear_r) begin
        grid_fresh_r <= 1'b1;
      end
    end
  end

  assign measure_ready = (acq_done || measured_r) && grid_fresh_r;

  // Each half of the span is unambiguous to twice the offset of the whole,
  // so the sum of their drifts is the span's drift before it wraps. Outside
  // eight bits it has aliased, and the offset is beyond the loop's range.
  logic signed [TERR_W-1:0] first_half;
  logic signed [TERR_W-1:0] second_half;
  logic signed [TERR_W:0] span_drift;
  logic alias_fault;

  assign first_half = error_4 - error_1;
  assign second_half = error_2 - error_4;
  assign span_drift = (TERR_W + 1)'(first_half) + (TERR_W + 1)'(second_half);
  assign alias_fault = (acq_state_r == ACQ_MEASURE) && measure_ready && !resync_r && !acq_entry
                     && !acq_stop && (span_drift[TERR_W] != span_drift[TERR_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_state_r      <= ACQ_IDLE;
      drift_r          <= '0;
      window_2_error_r <= '0;
      phase_error_r    <= '0;
      since_middle_r   <= '0;
      residual_3_r     <= '0;
      residual_4_r     <= '0;
      residual_5_r     <= '0;
    end else if (acq_entry) begin
      acq_state_r <= ACQ_MEASURE;
    end else if (acq_stop) begin
      acq_state_r <= ACQ_IDLE;
    end else begin
      case (acq_state_r)
        ACQ_MEASURE: begin
          if (measure_ready) begin
            acq_state_r      <= ACQ_PHASE;
            phase_error_r    <= error_2;
            window_2_error_r <= error_2;
            drift_r          <= error_2 - error_1;
            since_middle_r   <= clamp_index(since_middle);
          end
        end
        ACQ_PHASE: begin
          acq_state_r <= ACQ_LOAD;
          if (resync_r) begin
            phase_error_r <= phase_error_r + TERR_W'(drift_phase >>> RESYNC_SPAN_SHIFT)
                - i_taps.load_offset;
          end else begin
            phase_error_r <= phase_error_r + TERR_W'(drift_phase >>> ACQ_SPAN_SHIFT)
                - i_taps.load_offset;
          end
        end
        ACQ_LOAD: begin
          acq_state_r <= resync_r ? ACQ_IDLE : ACQ_GAP_WAIT;
        end
        // Refinement: residuals, then their products, then the line's phase
        // and frequency steps, which are written in the fourth step
        ACQ_GAP_WAIT: begin
          if (acq_gap_done) begin
            acq_state_r    <= ACQ_RESIDUAL;
            residual_3_r   <= error_1 - window_2_error_r - gap_prediction;
            residual_4_r   <= error_4 - window_2_error_r - fill_prediction;
            residual_5_r   <= error_5 - window_2_error_r - tail_prediction;
            since_middle_r <= clamp_index(since_middle_refine);
          end
        end
        ACQ_RESIDUAL: begin
          acq_state_r <= ACQ_LINE;
        end
        ACQ_LINE: begin
          acq_state_r   <= ACQ_REFINE;
          phase_error_r <= line_offset_r + TERR_W'(slope_phase >>> SLOPE_SHIFT);
        end
        ACQ_REFINE: begin
          acq_state_r <= ACQ_IDLE;
        end
        default: begin
          acq_state_r <= ACQ_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || late_entry || late_idle) begin
      acq_done_r <= 1'b0;
    end else if (acq_load) begin
      acq_done_r <= 1'b1;
    end
  end

  assign o_acq_done = acq_done_r;

  // Feedback words still in flight at the load were placed with the old
  // values, so tracking waits for them to pass
  logic [SETTLE_W-1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || late_entry || late_idle) begin
      settle_r <= SETTLE_W'(TRACK_SETTLE);
    end else if (acq_load) begin
      settle_r <= SETTLE_W'(TRACK_SETTLE);
    end else if (acq_done_r && (settle_r != '0)) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  assign settled = (settle_r == '0);

  // ---------------------------------------------------------------------------
  // Mueller-Muller detector on the outputs before the gearbox
  // ---------------------------------------------------------------------------

  logic signed [Z_W-1:0] z;
  logic [COUNT_W-1:0] z_count;

  flw_itr_ted u_ted (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_count (lane_count),
      .i_sample(lane_sample),
      .i_taps  ({i_taps.tap_2, i_taps.tap_1, i_taps.tap_0}),
      .i_offset(i_cfg.detector_offset),
      .o_z     (z),
      .o_count (z_count)
  );

  // ---------------------------------------------------------------------------
  // Gains in bits
  // ---------------------------------------------------------------------------

  // The detector output is in bits and the accumulator in samples, so Z is
  // scaled by the zone's samples per bit, as two byte products. The tracking
  // steps written since the outputs of Z were placed have not reached it
  // yet, so all but the last are taken off here and the last at the write.
  localparam int unsigned PART_W = BIT_GAIN_W + BIT_GAIN_W;

  logic [BIT_GAIN_W-1:0] bit_gain;
  logic [PART_W-1:0] low_part_r;
  logic signed [PART_W:0] high_part_r;
  logic [COUNT_W-1:0] part_count_r;
  logic signed [ERROR_W-1:0] scaled;
  logic signed [ERROR_W-1:0] remaining_r;
  logic [COUNT_W-1:0] remaining_count_r;
  logic signed [STEP_SUM_W-1:0] step_sum_r;
  logic [GEAR_W-1:0] gear_count_r;
  logic [GEAR_W-1:0] gear_limit;
  logic geared;
  logic [SHIFT_W-1:0] kp_total;
  logic [SHIFT_W-1:0] ki_total;
  logic z_valid;

  assign bit_gain = track_freq_r[FREQ_W-1-:BIT_GAIN_W];

  always_ff @(posedge i_clk) begin
    low_part_r  <= z[BIT_GAIN_W-1:0] * bit_gain;
    high_part_r <= $signed(z[Z_W-1:BIT_GAIN_W]) * $signed({1'b0, bit_gain});
  end

  assign scaled = ((ERROR_W'(high_part_r) <<< BIT_GAIN_W) + ERROR_W'(low_part_r)) <<< GAIN_SHIFT;

  always_ff @(posedge i_clk) begin
    remaining_r <= scaled - ERROR_W'(step_sum_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_count_r      <= '0;
      remaining_count_r <= '0;
    end else begin
      part_count_r      <= z_count;
      remaining_count_r <= part_count_r;
    end
  end

  assign z_valid = (remaining_count_r != '0);

  // Second gear after 512 << GEAR_LEN tracked outputs
  assign gear_limit = GEAR_W'(GEAR_UNIT) << i_cfg.gear_len;
  assign geared = (gear_count_r >= gear_limit);
  assign kp_total = SHIFT_W'(i_cfg.kp_shift) + (geared ? SHIFT_W'(i_cfg.gear_kp) : '0);
  assign ki_total = SHIFT_W'(i_cfg.ki_shift) + (geared ? SHIFT_W'(i_cfg.gear_ki) : '0);

  // ---------------------------------------------------------------------------
  // Loop filter
  // ---------------------------------------------------------------------------

  logic signed [WIDE_W-1:0] delta_limit;
  logic signed [WIDE_W-1:0] freq_low;
  logic signed [WIDE_W-1:0] freq_high;
  logic signed [WIDE_W-1:0] step_wide;
  logic signed [WIDE_W-1:0] step_target;
  logic signed [PH_W-1:0] load_phase;
  logic signed [2*TERR_W:0] phase_product;
  logic signed [2*TERR_W:0] drift_product;
  logic signed [WIDE_W-1:0] freq_step_r;
  logic freq_clamped;
  logic freq_fault;
  logic tracking_write;
  logic signed [DELTA_W-1:0] tracking_step;
  logic signed [DELTA_W-1:0] step_in;
  logic signed [DELTA_W-1:0] step_line_r[PREDICT_LAG];
  logic signed [ERROR_W:0] proportional_error;
  logic signed [ERROR_W:0] proportional;
  logic signed [ERROR_W-1:0] integral;

  assign phase_product = phase_error_r * step_msb;
  assign drift_product = drift_r * step_msb;

  always_ff @(posedge i_clk) begin
    if (acq_state_r == ACQ_LINE) begin
      freq_step_r <= WIDE_W'(slope_freq >>> FREQ_LINE_SHIFT);
    end else begin
      freq_step_r <= WIDE_W'(drift_product) <<< (FREQ_SHIFT + ACQ_LEN_SHIFT - ACQ_SPAN_SHIFT);
    end
  end

  // The frequency held across a wedge is kept for the continuation, because
  // the short resync field gives too coarse an estimate of it
  logic [STEP_W-1:0] held_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_step_r <= STEP_W'(FREQ_RESET);
    end else if (late_entry && resync_r) begin
      held_step_r <= step_r;
    end
  end

  assign delta_limit = $signed(WIDE_W'(DELTA_MAX));
  assign freq_low    = WIDE_W'(track_freq_r) - WIDE_W'(FREQ_RANGE);
  assign freq_high   = WIDE_W'(track_freq_r) + WIDE_W'(FREQ_RANGE);
  assign step_wide   = WIDE_W'(step_r);
  assign load_phase  = PH_W'(phase_product) <<< 8;

  // The step written at the last edge is the one still in flight outside S
  assign proportional_error = (ERROR_W + 1)'(remaining_r) - (ERROR_W + 1)'(step_line_r[0]);
  assign proportional = proportional_error >>> kp_total;
  assign integral = remaining_r >>> ki_total;

  always_comb begin
    step_target = step_wide;
    if (acq_load && resync_r) begin
      step_target = WIDE_W'(held_step_r);
    end else if (acq_load || acq_refine) begin
      step_target = step_wide - freq_step_r;
    end else if (tracking && z_valid) begin
      step_target = step_wide + WIDE_W'(integral);
    end
    freq_clamped = 1'b1;
    if (step_target < freq_low) begin
      step_target = freq_low;
    end else if (step_target > freq_high) begin
      step_target = freq_high;
    end else begin
      freq_clamped = 1'b0;
    end
  end

  assign tracking_write = tracking && z_valid && !acq_load && !acq_refine;

  always_comb begin
    if (WIDE_W'(proportional) > delta_limit) begin
      tracking_step = DELTA_W'(delta_limit);
    end else if (WIDE_W'(proportional) < -delta_limit) begin
      tracking_step = -DELTA_W'(delta_limit);
    end else begin
      tracking_step = DELTA_W'(proportional);
    end
  end

  // An offset beyond the loop's range is reported with the count errors
  assign freq_fault = freq_clamped && tracking && z_valid && !acq_refine;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= STEP_W'(i_freq);
      delta_r <= '0;
    end else begin
      delta_r <= '0;
      if (late_idle || late_entry) begin
        step_r <= STEP_W'(i_freq);
      end else if (!holding) begin
        step_r <= STEP_W'(step_target);
        if (acq_load || acq_refine) begin
          delta_r <= -load_phase;
        end else if (tracking && z_valid) begin
          delta_r <= PH_W'(tracking_step);
        end
      end
    end
  end

  // Steps on their way to the detector
  assign step_in = tracking_write ? tracking_step : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_sum_r <= '0;
      for (int i = 0; i < PREDICT_LAG; i++) begin
        step_line_r[i] <= '0;
      end
    end else begin
      step_sum_r     <= step_sum_r + STEP_SUM_W'(step_in) - STEP_SUM_W'(step_line_r[PREDICT_LAG-1]);
      step_line_r[0] <= step_in;
      for (int i = 1; i < PREDICT_LAG; i++) begin
        step_line_r[i] <= step_line_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || acq_load) begin
      gear_count_r <= '0;
    end else if (tracking_write && !geared) begin
      gear_count_r <= gear_count_r + GEAR_W'(remaining_count_r);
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
  logic error_found;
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
      valid_history_r  <= {valid_history_r[1:0], late.valid};
      phase_total_r    <= phase_total_r + ((&valid_history_r) ? TOTAL_W'(phase_count) : '0);
      word_count_r     <= word_count_r + (o_word.valid ? TOTAL_W'(LANES) : '0);
      phase_delay_r[0] <= phase_total_r;
      for (int i = 1; i < PIPE_DELAY; i++) begin
        phase_delay_r[i] <= phase_delay_r[i-1];
      end
      checking_r <= 1'b1;
    end
  end

  localparam int unsigned DELAY_COUNT_W = $clog2(PATH_DELAY + 1);

  logic [COUNT_W-1:0] placed_count;
  logic [DELAY_COUNT_W-1:0] since_reset_r;

  // Edges since reset, up to the path delay, so that the delay check looks
  // back only over cycles out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != DELAY_COUNT_W'(PATH_DELAY)) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  assign placed_count = (&valid_history_r) ? phase_count : '0;
  assign gear_total = word_count_r + (o_word.valid ? TOTAL_W'(LANES) : '0) + TOTAL_W'(gear_fill);
  assign count_mismatch = checking_r && (gear_total != phase_delay_r[PIPE_DELAY-1]);
  assign range_fault = phase_range_error && (&valid_history_r);
  assign error_found = count_mismatch || range_fault || freq_fault || alias_fault || acq_early;

  // The sticky flag rises once, so each error also gives its own event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_error       <= 1'b0;
      o_error_event <= 1'b0;
    end else begin
      o_error_event <= error_found;
      if (error_found) begin
        o_error <= 1'b1;
      end else if (i_error_clear) begin
        o_error <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_count_invariant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_mismatch);

  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !range_fault);

  a_load_after_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acq_state_r == ACQ_LOAD) && !acq_stop && !acq_entry |-> grid_armed_r);

  a_refine_preamble_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acq_state_r == ACQ_GAP_WAIT) |-> !resync_r);

  a_step_sum_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !tracking_write [* PREDICT_LAG] |=> (step_sum_r == '0));

  // The outputs of the positions at t set the step written at t + PATH_DELAY
  a_loop_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (since_reset_r == DELAY_COUNT_W'(PATH_DELAY))
      |-> (remaining_count_r == $past(
      placed_count, PATH_DELAY - 1
  )));

  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_word.valid));

  a_entry_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_entry == ((late.mode == MODE_GAIN_ACQ) && ($past(late.mode) != MODE_GAIN_ACQ)));

endmodule
