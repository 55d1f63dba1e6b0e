// =============================================================================
// flw_fe.sv : offset, baseline and gain correction of the ADC samples
// =============================================================================

module flw_fe
  import flw_pkg::*;
  import flw_fe_pkg::*;
  import flw_regs_pkg::FE_CFG_RESET;
  import flw_regs_pkg::ZONE_CTRL_RESET;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic        [   LANES-1:0][ADC_W-1:0] i_adc,
    input  read_mode_e                            i_mode,
    input  logic                                  i_hold,
    input  logic                                  i_cont,
    input  logic        [  CTLE_W-1:0]            i_ctle,
    input  fe_cfg_t                               i_cfg,
    input  logic                                  i_vga_load,
    input  logic                                  i_ta_en,
    input  ta_cfg_t                               i_ta_cfg,
    input  logic                                  i_err_valid,
    input  logic signed [ERR_IN_W-1:0]            i_base_err,
    input  logic signed [ERR_IN_W-1:0]            i_gain_err,
    output logic        [   VGA_W-1:0]            o_vga_code,
    output logic        [  CTLE_W-1:0]            o_ctle_code,
    output logic        [   LANES-1:0][ FE_W-1:0] o_sample,
    output logic                                  o_valid,
    output read_mode_e                            o_mode,
    output logic                                  o_hold,
    output logic                                  o_cont,
    output logic                                  o_ta
);

  localparam logic signed [LOOP_W-1:0] LOOP_MAX = {1'b0, {(LOOP_W - 1) {1'b1}}};
  localparam logic signed [LOOP_W-1:0] LOOP_MIN = {1'b1, {(LOOP_W - 1) {1'b0}}};
  localparam logic signed [LP_W-1:0] LP_MAX = {1'b0, {(LP_W - 1) {1'b1}}};
  localparam logic signed [LP_W-1:0] LP_MIN = {1'b1, {(LP_W - 1) {1'b0}}};
  localparam logic signed [BACKGROUND_W-1:0] BACKGROUND_MAX = {1'b0, {(BACKGROUND_W - 1) {1'b1}}};
  localparam logic signed [BACKGROUND_W-1:0] BACKGROUND_MIN = {1'b1, {(BACKGROUND_W - 1) {1'b0}}};
  localparam int unsigned LP_SUM_W = ((DEV_W > LP_W + 1) ? DEV_W : LP_W + 1) + 1;

  // The register bank takes its reset values at the same edge, so its outputs
  // cannot be copied in the first reset cycle.
  localparam fe_cfg_t FE_CFG_DEFAULT = fe_cfg_t'(FE_CFG_RESET);
  localparam logic [VGA_W-1:0] VGA_RESET = VGA_W'(FE_CFG_DEFAULT.vga_init);
  localparam logic [CTLE_W-1:0] CTLE_RESET = ZONE_CTRL_RESET[CTLE_W-1:0];

  typedef logic signed [CORR_W-1:0] corr_t;

  function automatic corr_t sat_corr(input int value);
    if (value > 127) begin
      return corr_t'(127);
    end else if (value < -128) begin
      return corr_t'(-128);
    end
    return corr_t'(value);
  endfunction

  function automatic logic signed [LOOP_W-1:0] loop_add(input logic signed [LOOP_W-1:0] acc,
                                                        input logic signed [LOOP_W+8:0] step);
    logic signed [LOOP_W+9:0] sum;
    sum = (LOOP_W + 10)'(acc) + (LOOP_W + 10)'(step);
    if (sum > (LOOP_W + 10)'(LOOP_MAX)) begin
      return LOOP_MAX;
    end else if (sum < (LOOP_W + 10)'(LOOP_MIN)) begin
      return LOOP_MIN;
    end
    return LOOP_W'(sum);
  endfunction

  // Logarithm in 1/32 octave: 32 * msb position + table of the next five bits
  function automatic logic [LOG_W-1:0] log2_code(input logic [AMP_W-1:0] value);
    logic [3:0] msb;
    logic [4:0] mantissa;
    msb = '0;
    for (int b = 0; b < AMP_W; b++) begin
      if (value[b]) begin
        msb = 4'(b);
      end
    end
    mantissa = 5'({value, 5'b0} >> msb);
    return (value == '0) ? '0 : {1'b0, msb, LOG_TABLE[mantissa]};
  endfunction

  // ---------------------------------------------------------------------------
  // Mode decode
  // ---------------------------------------------------------------------------

  read_mode_e mode_r;
  logic entry;
  logic ta_active;
  logic freeze;
  logic tracking_mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_IDLE;
    end else begin
      mode_r <= i_mode;
    end
  end

  assign entry         = (i_mode == MODE_GAIN_ACQ) && (mode_r != MODE_GAIN_ACQ);
  assign freeze        = (i_mode == MODE_HOLD) || i_hold || ta_active;
  assign tracking_mode = (i_mode == MODE_SYNC_SEARCH) || (i_mode == MODE_DATA);

  // ---------------------------------------------------------------------------
  // Sample path
  // ---------------------------------------------------------------------------

  logic [LANES-1:0][ADC_W-1:0] adc_r;
  corr_t corrected_r[LANES];
  corr_t correction_r;
  corr_t loop_correction_r;
  logic signed [DEV_W-1:0] deviation_r;
  logic signed [DEV_W-2:0] background_level;
  logic [GAIN_W-1:0] gain_r;
  logic [1:0] valid_r;

  always_ff @(posedge i_clk) begin
    adc_r <= i_adc;
    for (int k = 0; k < LANES; k++) begin
      logic signed [GAIN_W+CORR_W:0] product;
      corrected_r[k] <= sat_corr(2 * int'($signed(adc_r[k])) - int'(correction_r));
      product = corrected_r[k] * $signed({1'b0, gain_r});
      o_sample[k] <= FE_W'(sat_corr((int'(product) + 32) >>> 6));
    end
  end

  // Lane sum against the loop correction alone, so the TA estimate does not
  // hide the pop it is correcting
  always_ff @(posedge i_clk) begin
    logic signed [DEV_W-1:0] sum;
    sum = -(DEV_W'(loop_correction_r) <<< 3) - DEV_W'(background_level);
    for (int k = 0; k < LANES; k++) begin
      sum = sum + (DEV_W'($signed(adc_r[k])) <<< 1);
    end
    deviation_r <= sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= {valid_r[0], 1'b1};
      o_valid <= valid_r[1];
    end
  end

  // Mode, hold and continuation flag travel with the samples they belong to
  read_mode_e [FE_LATENCY-1:0] mode_pipe_r;
  logic [FE_LATENCY-1:0] hold_pipe_r;
  logic [FE_LATENCY-1:0] cont_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_pipe_r <= {FE_LATENCY{MODE_IDLE}};
      hold_pipe_r <= '0;
      cont_pipe_r <= '0;
      o_mode      <= MODE_IDLE;
      o_hold      <= 1'b0;
      o_cont      <= 1'b0;
    end else begin
      mode_pipe_r <= {mode_pipe_r[FE_LATENCY-2:0], i_mode};
      hold_pipe_r <= {hold_pipe_r[FE_LATENCY-2:0], i_hold};
      cont_pipe_r <= {cont_pipe_r[FE_LATENCY-2:0], i_cont};
      o_mode      <= mode_pipe_r[FE_LATENCY-1];
      o_hold      <= hold_pipe_r[FE_LATENCY-1];
      o_cont      <= cont_pipe_r[FE_LATENCY-1];
    end
  end

  // Lane sums are registered, so the loops see the samples of the edge before
  logic signed [LANE_SUM_W-1:0] lane_sum;
  logic [AMP_W-1:0] lane_magnitude;

  always_ff @(posedge i_clk) begin
    logic signed [LANE_SUM_W-1:0] sum;
    logic [AMP_W-1:0] magnitude;
    sum = '0;
    magnitude = '0;
    for (int k = 0; k < LANES; k++) begin
      sum = sum + LANE_SUM_W'(corrected_r[k]);
      magnitude = magnitude
                + AMP_W'(corrected_r[k] < 0 ? -int'(corrected_r[k]) : int'(corrected_r[k]));
    end
    lane_sum       <= sum;
    lane_magnitude <= magnitude;
  end

  // ---------------------------------------------------------------------------
  // Offset and baseline loops
  // ---------------------------------------------------------------------------

  logic signed [LOOP_W-1:0] offset_r;
  logic signed [LOOP_W-1:0] offset_carry_r;
  logic signed [LOOP_W-1:0] baseline_r;
  logic offset_learn;
  logic signed [LP_W-1:0] lowpass_level;
  logic signed [LOOP_SUM_W-1:0] loop_sum;
  logic signed [LP_W-1:0] ta_term;

  // The lane sums belong to the samples on o_sample, so o_mode is their mode
  assign offset_learn = !freeze && ((o_mode == MODE_GAIN_ACQ) || (o_mode == MODE_TIMING_ACQ));

  assign loop_sum = LOOP_SUM_W'(offset_r >>> LOOP_FRAC) + LOOP_SUM_W'(baseline_r >>> LOOP_FRAC);

  // Low-passed deviation per lane, subtracted while the TA lasts
  always_comb begin
    ta_term = '0;
    if (ta_active) begin
      ta_term = lowpass_level >>> 3;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r          <= '0;
      offset_carry_r    <= '0;
      baseline_r        <= '0;
      correction_r      <= '0;
      loop_correction_r <= '0;
    end else begin
      loop_correction_r <= sat_corr(int'(loop_sum));
      correction_r      <= sat_corr(int'(loop_sum) + int'(ta_term));
      // Offset learns on the preamble tone only, where the baseline loop does
      // not run, and only a fragment whose mark was found commits it
      if (entry || (i_mode == MODE_IDLE)) begin
        offset_r <= offset_carry_r;
      end else if (offset_learn) begin
        offset_r <= loop_add(offset_r, ((LOOP_W + 9)'(lane_sum) <<< LOOP_FRAC) >>> i_cfg.off_shift);
      end
      if (o_mode == MODE_DATA) begin
        offset_carry_r <= offset_r;
      end

      if (!freeze && i_err_valid && tracking_mode) begin
        baseline_r <=
            loop_add(baseline_r, ((LOOP_W + 9)'(i_base_err) <<< LOOP_FRAC) >>> i_cfg.base_shift);
      end
      // The baseline loop is decision directed and does not run during
      // acquisition, so a failed sector's baseline is not carried into the next
      if (entry) begin
        baseline_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gain acquisition
  // ---------------------------------------------------------------------------

  logic [1:0] entry_pipe_r;
  logic measuring_r;
  logic calculate_r;
  logic load_r;
  logic window_ta_r;
  logic skip_load;
  logic [LOG_W-1:0] log_target_r;
  logic [LOG_W-1:0] log_amplitude_r;
  logic [5:0] window_count_r;
  logic [5:0] window_last;
  logic [AMP_W-1:0] amplitude_r;
  logic signed [EXPO_W-1:0] exponent_r;
  logic signed [EXPO_W:0] pending_r;
  logic signed [1:0] delay_r[DELAY_N];
  logic signed [LOG_W+2:0] exponent_raw;
  logic signed [EXPO_W-1:0] exponent_new;

  assign window_last = 6'((4 << i_cfg.gain_win) - 1);

  // An amplitude measured under a TA is not loaded
  assign skip_load = window_ta_r || ta_active;
  assign exponent_raw = (LOG_W + 3)'(log_target_r) - (LOG_W + 3)'(log_amplitude_r)
                      + (LOG_W + 3)'(32 * (3 + WIN_BASE + int'(i_cfg.gain_win)));

  always_ff @(posedge i_clk) begin
    log_target_r    <= log2_code(AMP_W'(i_cfg.amp_target));
    log_amplitude_r <= log2_code(amplitude_r);
  end

  always_comb begin
    if (exponent_raw > (LOG_W + 3)'(EXPO_MAX)) begin
      exponent_new = EXPO_W'(EXPO_MAX);
    end else if (exponent_raw < (LOG_W + 3)'(EXPO_MIN)) begin
      exponent_new = EXPO_W'(EXPO_MIN);
    end else begin
      exponent_new = EXPO_W'(exponent_raw);
    end
  end

  logic [VGA_W-1:0] vga_r;
  logic signed [1:0] handback;
  logic vga_at_limit;

  always_comb begin
    handback = '0;
    vga_at_limit = 1'b0;
    if (!freeze && !measuring_r && !calculate_r && !load_r && (pending_r != '0)) begin
      if (pending_r > 0) begin
        vga_at_limit = (vga_r == '1);
        handback = vga_at_limit ? 2'sd0 : 2'sd1;
      end else begin
        vga_at_limit = (vga_r == '0);
        handback = vga_at_limit ? 2'sd0 : -2'sd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_pipe_r   <= '0;
      measuring_r    <= 1'b0;
      calculate_r    <= 1'b0;
      load_r         <= 1'b0;
      window_ta_r    <= 1'b0;
      window_count_r <= '0;
      amplitude_r    <= '0;
      exponent_r     <= '0;
      pending_r      <= '0;
      for (int i = 0; i < DELAY_N; i++) begin
        delay_r[i] <= '0;
      end
    end else if (entry) begin
      entry_pipe_r   <= 2'b01;
      measuring_r    <= 1'b0;
      calculate_r    <= 1'b0;
      load_r         <= 1'b0;
      window_ta_r    <= ta_active;
      window_count_r <= '0;
      amplitude_r    <= '0;
      exponent_r     <= '0;
      pending_r      <= '0;
      for (int i = 0; i < DELAY_N; i++) begin
        delay_r[i] <= '0;
      end
    end else begin
      // The magnitude register lags the ADC port by three edges, so the
      // window opens two edges after the entry edge
      entry_pipe_r <= {entry_pipe_r[0], 1'b0};
      if (entry_pipe_r[1]) begin
        measuring_r <= 1'b1;
      end

      calculate_r <= 1'b0;
      load_r      <= calculate_r;
      if ((entry_pipe_r != '0) || measuring_r || calculate_r) begin
        window_ta_r <= window_ta_r || ta_active;
      end
      if (measuring_r) begin
        amplitude_r    <= amplitude_r + (o_valid ? lane_magnitude : '0);
        window_count_r <= window_count_r + 1'b1;
        if (window_count_r == window_last) begin
          measuring_r <= 1'b0;
          calculate_r <= 1'b1;
        end
      end

      delay_r[0] <= handback;
      for (int i = 1; i < DELAY_N; i++) begin
        delay_r[i] <= delay_r[i-1];
      end

      if (load_r && !skip_load) begin
        exponent_r <= exponent_new;
        pending_r  <= (EXPO_W + 1)'(exponent_new);
      end else begin
        exponent_r <= exponent_r - EXPO_W'(delay_r[i_cfg.vga_delay]);
        if (vga_at_limit) begin
          pending_r <= '0;
        end else begin
          pending_r <= pending_r - (EXPO_W + 1)'(handback);
        end
      end
    end
  end

  // Linear gain from the exponent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_r <= 8'd64;
    end else begin
      gain_r <= EXP_TABLE[exponent_r[4:0]] >> (1 - (int'(exponent_r) >>> 5));
    end
  end

  // ---------------------------------------------------------------------------
  // VGA code and tracking
  // ---------------------------------------------------------------------------

  logic signed [TRACK_W-1:0] track_r;
  logic signed [TRACK_W-1:0] track_sum;
  logic signed [TRACK_W-1:0] track_limit;
  logic track_enable;

  assign track_limit = TRACK_W'(1) <<< (TRACK_BASE + 2 * int'(i_cfg.trk_sel));
  assign track_sum = track_r + TRACK_W'(i_gain_err);
  assign track_enable = (i_mode == MODE_DATA) && !freeze && (pending_r == '0)
                     && !measuring_r && !calculate_r && !load_r && !ta_active && i_err_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vga_r   <= VGA_RESET;
      track_r <= '0;
    end else begin
      if (entry) begin
        track_r <= '0;
      end else if (handback != '0) begin
        vga_r <= vga_r + VGA_W'(handback);
      end else if (track_enable) begin
        if (track_sum >= track_limit) begin
          track_r <= '0;
          if (vga_r != '0) begin
            vga_r <= vga_r - 1'b1;
          end
        end else if (track_sum <= -track_limit) begin
          track_r <= '0;
          if (vga_r != '1) begin
            vga_r <= vga_r + 1'b1;
          end
        end else begin
          track_r <= track_sum;
        end
      end

      // A write of VGA_INIT wins over the loop's own step
      if (i_vga_load) begin
        vga_r <= i_cfg.vga_init;
      end
    end
  end

  assign o_vga_code = vga_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctle_code <= CTLE_RESET;
    end else begin
      o_ctle_code <= i_ctle;
    end
  end

  // ---------------------------------------------------------------------------
  // Thermal asperity
  // ---------------------------------------------------------------------------

  logic signed [LP_W-1:0] lowpass_r;
  logic signed [BACKGROUND_W-1:0] background_r;
  logic background_mode;
  logic [LP_W-1:0] level_magnitude;
  logic [LP_W-1:0] set_level;
  logic [LP_W-1:0] release_level;
  logic flag_r;
  logic flag_nxt;
  logic [GUARD_W-1:0] guard_r;

  // The flag rises at the threshold and falls only well below it
  assign lowpass_level   = lowpass_r >>> i_ta_cfg.lp_shift;
  assign level_magnitude = LP_W'(lowpass_level < 0 ? -lowpass_level : lowpass_level);
  assign set_level       = LP_W'({i_ta_cfg.threshold, 3'b000});
  assign release_level   = set_level >> i_ta_cfg.release_shift;
  assign flag_nxt        = level_magnitude >= (flag_r ? release_level : set_level);

  // Level of erased track, a servo wedge or a splice, followed with the gate
  // low and dropped for every word of a sector
  assign background_mode  = (i_mode == MODE_IDLE) || (i_mode == MODE_HOLD);
  assign background_level = (DEV_W - 1)'((background_r >>> BACKGROUND_SHIFT) >>> i_ta_cfg.lp_shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_ta_en) begin
      lowpass_r    <= '0;
      background_r <= '0;
      flag_r       <= 1'b0;
      guard_r      <= '0;
    end else begin
      logic signed [LP_SUM_W-1:0] next;
      logic signed [BACKGROUND_W:0] background_next;
      logic signed [DEV_W-1:0] deviation;
      deviation = valid_r[1] ? deviation_r : '0;

      next = LP_SUM_W'(lowpass_r) - LP_SUM_W'(lowpass_level) + LP_SUM_W'(deviation);
      if (next > LP_SUM_W'(LP_MAX)) begin
        lowpass_r <= LP_MAX;
      end else if (next < LP_SUM_W'(LP_MIN)) begin
        lowpass_r <= LP_MIN;
      end else begin
        lowpass_r <= LP_W'(next);
      end

      background_next = (BACKGROUND_W + 1)'(background_r) + (BACKGROUND_W + 1)'(deviation);
      if (!background_mode) begin
        background_r <= '0;
      end else if (background_next > (BACKGROUND_W + 1)'(BACKGROUND_MAX)) begin
        background_r <= BACKGROUND_MAX;
      end else if (background_next < (BACKGROUND_W + 1)'(BACKGROUND_MIN)) begin
        background_r <= BACKGROUND_MIN;
      end else begin
        background_r <= BACKGROUND_W'(background_next);
      end

      flag_r <= flag_nxt;
      if (flag_r && !flag_nxt) begin
        guard_r <= GUARD_W'({i_ta_cfg.guard, 3'b000});
      end else if (guard_r != '0) begin
        guard_r <= guard_r - 1'b1;
      end
    end
  end

  assign ta_active = flag_r || (guard_r != '0);
  assign o_ta = ta_active;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_exponent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (exponent_r <= EXPO_W'(EXPO_MAX)) && (exponent_r >= EXPO_W'(EXPO_MIN)));

  a_handback_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      calculate_r |-> ##[1:600] (pending_r == '0) || entry || freeze);

  // The sample path has three registers (adc_r, corrected_r, o_sample), so the
  // mode must leave three edges after it came, whatever FE_LATENCY says
  a_mode_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_mode == $past(i_mode, 3));

  a_hold_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_hold == $past(i_hold, 3));

  a_cont_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_cont == $past(i_cont, 3));

  a_valid_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> o_valid);

  a_offset_carried_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_mode == MODE_IDLE) |=>
      offset_r == $past(offset_carry_r));

  a_offset_only_on_preamble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !offset_learn && !entry && (i_mode != MODE_IDLE) |=> $stable(offset_r));

  a_carry_only_in_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mode != MODE_DATA) |=> $stable(
      offset_carry_r
  ));

  a_baseline_holds_under_ta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ta_active && !entry |=> $stable(
      baseline_r
  ));

  a_baseline_cleared_at_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry |=> baseline_r == '0);

  a_ta_term_only_under_ta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ta_active |=> correction_r == loop_correction_r);

  // Steps issued before a TA still arrive, so only a skipped load keeps G
  logic load_skipped;
  assign load_skipped = load_r && skip_load;

  a_no_load_under_ta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_skipped |=> $stable(exponent_r));

  a_vga_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vga_load |=> vga_r == $past(
      i_cfg.vga_init
  ));

  a_no_handback_in_measure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (handback != '0) |-> !measuring_r);

  a_background_cleared_in_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !background_mode |=> background_r == '0);

  a_background_cleared_without_ta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ta_en |=> background_r == '0);

  // The word in adc_r came with mode_pipe_r[0]
  a_no_background_on_sector_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mode_pipe_r[0] != MODE_IDLE) && (mode_pipe_r[0] != MODE_HOLD) |-> background_level == '0);

endmodule
