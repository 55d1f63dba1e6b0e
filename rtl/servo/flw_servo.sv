// =============================================================================
// flw_servo.sv : servo demodulator
// =============================================================================

module flw_servo
  import flw_pkg::*;
  import flw_regs_pkg::*;
  import flw_servo_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_servo_gate,
    input  logic          [LANES-1:0][ADC_W-1:0] i_adc,
    input  logic          [     31:0]            i_cfg,
    output logic                                 o_valid,
    output servo_result_t                        o_result
);

  servo_cfg_t cfg;
  logic [28:0] cfg_reserved_unused;

  assign cfg                 = servo_cfg_t'(i_cfg);
  assign cfg_reserved_unused = cfg.reserved;

  function automatic logic [TRACK_BITS-1:0] gray_to_binary(input logic [TRACK_BITS-1:0] gray);
    gray_to_binary[TRACK_BITS-1] = gray[TRACK_BITS-1];
    for (int i = TRACK_BITS - 2; i >= 0; i--) begin
      gray_to_binary[i] = gray_to_binary[i+1] ^ gray[i];
    end
  endfunction

  // ===========================================================================
  // Gate and input word
  // ===========================================================================

  servo_state_e state_r;
  servo_state_e state_nxt;

  // Set in reset, so that a gate already high at the first edge after reset
  // is ignored until it falls
  logic gate_prev_r;
  logic start;

  always_ff @(posedge i_clk) begin
    gate_prev_r <= !i_rst_n || i_servo_gate;
  end

  assign start = i_servo_gate && !gate_prev_r && (state_r == SERVO_IDLE);

  logic [LANES-1:0][ADC_W-1:0] word_r;
  logic gate_r;
  logic start_r;
  word_idx_t word_idx_r;

  always_ff @(posedge i_clk) begin
    word_r <= i_adc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_r     <= 1'b0;
      start_r    <= 1'b0;
      word_idx_r <= '0;
    end else begin
      gate_r  <= i_servo_gate;
      start_r <= start;
      if (start) begin
        word_idx_r <= '0;
      end else if (word_idx_r != '1) begin
        word_idx_r <= word_idx_r + word_idx_t'(1);
      end
    end
  end

  // ===========================================================================
  // Preamble and burst windows
  // ===========================================================================

  logic found;
  logic missed;
  word_idx_t mark_word;
  logic [MARK_BIT_W-1:0] mark_bit;
  logic parity_r;
  logic parity_valid_r;

  logic [SAMPLE_W-1:0] mark_sample;
  logic [SAMPLE_W-1:0] window_sample;

  assign mark_sample   = {mark_word, mark_bit, parity_r};
  assign window_sample = mark_sample + SAMPLE_W'(BURST_OFFSET);

  word_idx_t window_word_r;
  logic [LANE_W-1:0] window_lane_r;
  logic window_on_r;
  logic [WINDOW_POS_W-1:0] window_pos_r;
  logic [BURST_IDX_W-1:0] window_burst_r;
  logic windows_done_r;

  logic window_start;
  logic window_last;
  logic [LANES-1:0] lanes_from;

  assign window_start = (state_r == SERVO_BURSTS) && !window_on_r && !windows_done_r
                     && (word_idx_r == window_word_r);
  assign window_last = window_on_r && (window_pos_r == WINDOW_POS_W'(WINDOW_WORDS - 1));

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lanes_from[lane] = (LANE_W'(lane) >= window_lane_r);
    end
  end

  acc_ctl_t ctl;
  logic [LANES-1:0] mask;

  always_comb begin
    ctl  = '0;
    mask = '1;
    if ((state_r == SERVO_SEARCH) && (word_idx_r >= word_idx_t'(PHASE_FIRST_WORD))
        && (word_idx_r <= word_idx_t'(PHASE_LAST_WORD))) begin
      ctl.use_word = 1'b1;
      ctl.first    = (word_idx_r == word_idx_t'(PHASE_FIRST_WORD));
      ctl.last     = (word_idx_r == word_idx_t'(PHASE_LAST_WORD));
    end else if (window_start || window_on_r) begin
      ctl.use_word = 1'b1;
      ctl.first    = window_start;
      ctl.last     = window_last;
      ctl.burst    = 1'b1;
      if (window_start) begin
        mask = lanes_from;
      end else if (window_last) begin
        mask = ~lanes_from;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_word_r  <= '0;
      window_lane_r  <= '0;
      window_on_r    <= 1'b0;
      window_pos_r   <= '0;
      window_burst_r <= '0;
      windows_done_r <= 1'b0;
    end else if (found) begin
      window_word_r  <= window_sample[SAMPLE_W-1:LANE_W];
      window_lane_r  <= window_sample[LANE_W-1:0];
      window_on_r    <= 1'b0;
      window_pos_r   <= '0;
      window_burst_r <= '0;
      windows_done_r <= 1'b0;
    end else if (window_start) begin
      window_on_r  <= 1'b1;
      window_pos_r <= WINDOW_POS_W'(1);
    end else if (window_last) begin
      window_on_r    <= 1'b0;
      window_word_r  <= window_word_r + word_idx_t'(BURST_SPACING_WORDS);
      window_burst_r <= window_burst_r + BURST_IDX_W'(1);
      windows_done_r <= (window_burst_r == BURST_IDX_W'(BURSTS - 1));
    end else if (window_on_r) begin
      window_pos_r <= window_pos_r + WINDOW_POS_W'(1);
    end
  end

  // ===========================================================================
  // Tone DFT and accumulation
  // ===========================================================================

  logic signed [TERM_W-1:0] term_re;
  logic signed [TERM_W-1:0] term_im;

  flw_servo_dft u_dft (
      .i_clk (i_clk),
      .i_word(word_r),
      .i_mask(mask),
      .o_re  (term_re),
      .o_im  (term_im)
  );

  acc_ctl_t ctl_d1_r;
  acc_ctl_t ctl_d2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_d1_r <= '0;
      ctl_d2_r <= '0;
    end else begin
      ctl_d1_r <= ctl;
      ctl_d2_r <= ctl_d1_r;
    end
  end

  acc_t acc_re_r;
  acc_t acc_im_r;

  always_ff @(posedge i_clk) begin
    if (ctl_d2_r.use_word) begin
      acc_re_r <= (ctl_d2_r.first ? '0 : acc_re_r) + acc_t'(term_re);
      acc_im_r <= (ctl_d2_r.first ? '0 : acc_im_r) + acc_t'(term_im);
    end
  end

  logic phase_go_r;
  logic cordic_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_go_r     <= 1'b0;
      cordic_start_r <= 1'b0;
    end else begin
      phase_go_r     <= ctl_d2_r.use_word && ctl_d2_r.last && !ctl_d2_r.burst;
      cordic_start_r <= ctl_d2_r.use_word && ctl_d2_r.last && ctl_d2_r.burst;
    end
  end

  // ===========================================================================
  // Sample parity from the preamble phase
  // ===========================================================================

  logic [ACC_W-1:0] abs_re;
  logic [ACC_W-1:0] abs_im;

  assign abs_re = acc_re_r[ACC_W-1] ? ACC_W'(-acc_re_r) : ACC_W'(acc_re_r);
  assign abs_im = acc_im_r[ACC_W-1] ? ACC_W'(-acc_im_r) : ACC_W'(acc_im_r);

  logic phase_lo_hi_r;
  logic phase_scaled_r;
  logic [ACC_W-1:0] phase_lo_r;
  logic [ACC_W-1:0] phase_hi_r;
  logic [PRODUCT_W-1:0] lo_scaled_r;
  logic [PRODUCT_W-1:0] hi_scaled_r;

  always_ff @(posedge i_clk) begin
    if (phase_go_r) begin
      phase_lo_r <= (abs_re < abs_im) ? abs_re : abs_im;
      phase_hi_r <= (abs_re < abs_im) ? abs_im : abs_re;
    end
    if (phase_lo_hi_r) begin
      lo_scaled_r <= PRODUCT_W'(phase_lo_r) * PRODUCT_W'(PHASE_MIN_SCALE);
      hi_scaled_r <= PRODUCT_W'(phase_hi_r) * PRODUCT_W'(PHASE_MAX_SCALE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_lo_hi_r  <= 1'b0;
      phase_scaled_r <= 1'b0;
      parity_r       <= 1'b0;
      parity_valid_r <= 1'b0;
    end else begin
      phase_lo_hi_r  <= phase_go_r;
      phase_scaled_r <= phase_lo_hi_r;
      if (start) begin
        parity_valid_r <= 1'b0;
      end else if (phase_scaled_r) begin
        parity_r       <= (lo_scaled_r < hi_scaled_r);
        parity_valid_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Bit stream, mark and fields
  // ===========================================================================

  logic fields_valid;
  logic [FIELD_BITS-1:0] fields;

  flw_servo_mark u_mark (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (start_r),
      .i_word        (word_r),
      .i_gate        (gate_r),
      .i_word_idx    (word_idx_r),
      .i_parity      (parity_r),
      .i_parity_valid(parity_valid_r),
      .i_am_tol      (cfg.am_tol),
      .o_found       (found),
      .o_missed      (missed),
      .o_mark_word   (mark_word),
      .o_mark_bit    (mark_bit),
      .o_fields_valid(fields_valid),
      .o_fields      (fields)
  );

  logic [TRACK_BITS-1:0] track_r;
  logic [WEDGE_BITS-1:0] wedge_r;
  logic fields_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fields_done_r <= 1'b0;
    end else if (start) begin
      fields_done_r <= 1'b0;
    end else if (fields_valid) begin
      fields_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fields_valid) begin
      track_r <= gray_to_binary(fields[FIELD_BITS-1:WEDGE_BITS]);
      wedge_r <= WEDGE_BITS'(gray_to_binary(TRACK_BITS'(fields[WEDGE_BITS-1:0])));
    end
  end

  // ===========================================================================
  // Burst magnitudes and position error
  // ===========================================================================

  logic cordic_busy;
  logic cordic_done;
  logic [AMPLITUDE_W-1:0] amplitude;

  flw_servo_cordic u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (cordic_start_r),
      .i_re       (acc_re_r),
      .i_im       (acc_im_r),
      .o_busy     (cordic_busy),
      .o_done     (cordic_done),
      .o_amplitude(amplitude)
  );

  // Burst D goes straight to the result
  logic [BURSTS-2:0][AMPLITUDE_W-1:0] burst_r;
  logic [BURST_IDX_W-1:0] magnitude_idx_r;
  logic divider_start_r;

  always_ff @(posedge i_clk) begin
    for (int burst = 0; burst < BURSTS - 1; burst++) begin
      if (cordic_done && (magnitude_idx_r == BURST_IDX_W'(burst))) burst_r[burst] <= amplitude;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      magnitude_idx_r <= '0;
      divider_start_r <= 1'b0;
    end else begin
      divider_start_r <= cordic_done && (magnitude_idx_r == BURST_IDX_W'(1));
      if (found) begin
        magnitude_idx_r <= '0;
      end else if (cordic_done) begin
        magnitude_idx_r <= magnitude_idx_r + BURST_IDX_W'(1);
      end
    end
  end

  logic divider_busy;
  logic divider_done;
  logic signed [PES_W-1:0] pes;

  flw_servo_divider u_divider (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(divider_start_r),
      .i_a    (burst_r[0]),
      .i_b    (burst_r[1]),
      .o_busy (divider_busy),
      .o_done (divider_done),
      .o_pes  (pes)
  );

  logic bursts_done;
  assign bursts_done = cordic_done && (magnitude_idx_r == BURST_IDX_W'(BURSTS - 1));

  // ===========================================================================
  // Sequencer and result
  // ===========================================================================

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SERVO_IDLE: begin
        if (start) state_nxt = SERVO_SEARCH;
      end
      SERVO_SEARCH: begin
        if (found) begin
          state_nxt = SERVO_BURSTS;
        end else if (missed) begin
          state_nxt = SERVO_IDLE;
        end
      end
      SERVO_BURSTS: begin
        if (bursts_done) state_nxt = SERVO_IDLE;
      end
      default: state_nxt = SERVO_IDLE;
    endcase
  end

  logic valid_r;
  servo_result_t result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= SERVO_IDLE;
      valid_r  <= 1'b0;
      result_r <= '0;
    end else begin
      state_r <= state_nxt;
      valid_r <= 1'b0;
      if ((state_r == SERVO_SEARCH) && missed) begin
        valid_r            <= 1'b1;
        result_r           <= '0;
        result_r.am_missed <= 1'b1;
      end else if ((state_r == SERVO_BURSTS) && bursts_done) begin
        valid_r            <= 1'b1;
        result_r.track     <= track_r;
        result_r.wedge     <= 16'(wedge_r);
        result_r.burst     <= {amplitude, burst_r};
        result_r.pes       <= pes;
        result_r.am_missed <= 1'b0;
      end
    end
  end

  assign o_valid  = valid_r;
  assign o_result = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_outcome_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (found || missed) |-> (state_r == SERVO_SEARCH));

  a_cordic_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_start_r |-> !cordic_busy);

  a_fields_before_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bursts_done |-> fields_done_r && !divider_busy && !divider_start_r);

  a_divider_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divider_done |-> (state_r == SERVO_BURSTS));

  a_window_in_future :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) found |=> (window_word_r > word_idx_r));

  a_valid_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |=> !valid_r);

endmodule
