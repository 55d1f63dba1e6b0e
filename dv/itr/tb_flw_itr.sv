// =============================================================================
// tb_flw_itr.sv : timing acquisition and tracking bench for flw_itr
// =============================================================================

module tb_flw_itr;

  import flw_pkg::*;
  import flw_itr_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real PW50 = 1.0;  // bits
  localparam real AMPLITUDE = 40.0;  // isolated transition peak, FE LSBs
  localparam real NOISE_RMS = 1.5;  // FE LSBs
  localparam real TARGET_RMS = 0.05;  // bits
  localparam int LEAD_BITS = 240;
  localparam int DATA_BITS = 36864;
  localparam int FIELD_BITS = PREAMBLE_BITS + SM_BITS + GAP_BITS + SM_BITS;
  localparam int FIRST_DATA_BITS = 2400;  // data of the fragment before a wedge
  localparam int WEDGE_BITS = 600;
  localparam int FIRST_BITS = LEAD_BITS + FIELD_BITS + FIRST_DATA_BITS + WEDGE_BITS;
  localparam int RESYNC_FIELD_BITS = RESYNC_BITS + SM_BITS;
  localparam int TOTAL_BITS = FIRST_BITS + FIELD_BITS + DATA_BITS + 64;
  localparam int ENTRY_BITS = 0;  // preamble bits before the mode change
  localparam int FEEDBACK_DELAY = 6;  // cycles, as through the equalizer
  localparam real EQ_UNIT = 32.0;  // equalizer output per NRZ unit, sets the detector gain
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int CASES = 7;
  localparam int LOCK_BIT = PREAMBLE_BITS - SM_BITS;  // load must land before SM1 is read
  localparam int RESYNC_LOCK_BIT = 80;  // end of a continuation's resync field and mark

  // The bench's channel is symmetric, so its detector locks at the bit centre
  // without the offset that the reset value sets for the equalized target
  localparam itr_cfg_t CFG = '{
      gear_ki: 2'd2,
      gear_kp: 2'd1,
      detector_offset: 8'sd0,
      acq_skip: 8'd4,
      ki_shift: 5'd13,
      kp_shift: 5'd4
  };

  logic clk = 1'b0;
  logic rst_n;
  logic [LANES-1:0][FE_W-1:0] sample;
  logic [FREQ_W-1:0] freq;
  read_mode_e mode;
  logic hold;
  timing_feedback_t feedback;
  itr_word_t word;
  logic acq_done;
  logic itr_error;

  always #1 clk = !clk;

  flw_itr dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_sample     (sample),
      .i_valid      (rst_n),
      .i_freq       (freq),
      .i_mode       (mode),
      .i_hold       (hold),
      .i_cfg        (CFG),
      .i_feedback   (feedback),
      .i_error_clear(1'b0),
      .o_word       (word),
      .o_acq_done   (acq_done),
      .o_error      (itr_error)
  );

  // ===========================================================================
  // Media and read-back
  // ===========================================================================

  int nrz[TOTAL_BITS];
  real samples_per_bit;
  real phase_bits;
  int jump_start;  // first bit written after the wedge
  real jump_bits;  // where those bits lie late by
  real pulse_c0;
  real pulse_c1;

  function automatic real erf(input real x);
    real t;
    real y;
    real ax;
    ax = (x < 0.0) ? -x : x;
    t = 1.0 / (1.0 + 0.3275911 * ax);
    y = 1.0 - (((((1.061405429 * t - 1.453152027) * t) + 1.421413741) * t - 0.284496736) * t
               + 0.254829592) * t * $exp(-ax * ax);
    return (x < 0.0) ? -y : y;
  endfunction

  function automatic real pulse(input real t);
    real c;
    c = 2.0 * $sqrt($ln(2.0)) / PW50;
    return 0.5 * (erf(c * (t + 0.5)) - erf(c * (t - 0.5)));
  endfunction

  function automatic real readback(input real t);
    int  center;
    real sum;
    center = int'($floor(t));
    sum = 0.0;
    for (int k = center - 5; k <= center + 5; k++) begin
      int level;
      level = ((k >= 0) && (k < TOTAL_BITS)) ? nrz[k] : -1;
      sum += real'(level) * pulse(t - real'(k) - 0.5 - ((k >= jump_start) ? jump_bits : 0.0));
    end
    return sum;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1_000_000, 1)) + 0.5) / 1_000_001.0;
    u2 = real'($urandom_range(1_000_000, 0)) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic logic [FE_W-1:0] adc(input longint index);
    real value;
    value = AMPLITUDE * readback(phase_bits + real'(index) / samples_per_bit) +
        NOISE_RMS * gaussian();
    value = $floor(value + 0.5);
    if (value > 127.0) value = 127.0;
    if (value < -128.0) value = -128.0;
    return FE_W'(int'(value));
  endfunction

  // ===========================================================================
  // Behavioral equalizer and slicer for the timing feedback
  // ===========================================================================

  // The read-back sampled at bit centers is c1, c0, c1. The bench slices on
  // sign and rebuilds the ideal value one sample late, so the target is the
  // channel itself and the Mueller-Muller detector is unbiased.
  timing_feedback_t feedback_pipe[FEEDBACK_DELAY];
  int history_sample[3];
  int history_level[3];

  function automatic logic [EQ_FULL_W-1:0] full(input int value);
    int clamped;
    clamped = (value > 511) ? 511 : (value < -512) ? -512 : value;
    return EQ_FULL_W'(clamped);
  endfunction

  always @(posedge clk) begin
    timing_feedback_t next;
    next = '0;
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) begin
        history_sample[i] = 0;
        history_level[i]  = -1;
      end
    end else if (word.valid) begin
      next.valid = 1'b1;
      for (int k = 0; k < LANES; k++) begin
        int  value;
        real ideal;
        value = int'($signed(word.sample[k]));
        history_sample[0] = history_sample[1];
        history_sample[1] = history_sample[2];
        history_sample[2] = value;
        history_level[0] = history_level[1];
        history_level[1] = history_level[2];
        history_level[2] = (value >= 0) ? 1 : -1;
        ideal = EQ_UNIT * (pulse_c1 * real'(history_level[0] + history_level[2])
                           + pulse_c0 * real'(history_level[1]));
        next.sample[k] = full(int'($floor(EQ_UNIT / AMPLITUDE * real'(history_sample[1]) + 0.5)));
        next.ideal[k] = full(int'($floor(ideal + 0.5)));
      end
    end
    feedback_pipe[0] <= next;
    for (int i = 1; i < FEEDBACK_DELAY; i++) begin
      feedback_pipe[i] <= feedback_pipe[i-1];
    end
  end

  assign feedback = rst_n ? feedback_pipe[FEEDBACK_DELAY-1] : '0;

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES * CASES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Timing error of every output, from the accumulator positions
  // ===========================================================================

  // At a falling edge the phase stage holds the positions for the word driven
  // one cycle earlier plus the sample delay, kept less eight samples
  longint word_index;
  bit measuring;
  int data_start_bit;
  int preamble_start_bit;
  real sum_square;
  real mark_square;
  longint mark_measured;
  real worst;
  longint measured;
  real error_at_preamble_end;
  real error_at_load;
  real load_bit;
  bit load_seen;

  longint done_cycle;
  real load_freq_error;
  real refined_freq_error;
  logic load_r;
  logic refine_r;

  // Frequency error of the loop after the load and after the refinement
  always @(posedge clk) begin
    load_r   <= dut.acq_load;
    refine_r <= dut.acq_refine;
  end

  always @(negedge clk) begin
    real error;
    error = real'(dut.step_r) / (samples_per_bit * real'(1 << PH_FRAC)) - 1.0;
    if (measuring && load_r) load_freq_error = error;
    if (measuring && refine_r) refined_freq_error = error;
  end

  always @(posedge clk) begin
    if (!acq_done) done_cycle <= cycle + 1;
  end

  function automatic real wrap_bits(input real t);
    return t - $floor(t) - 0.5;
  endfunction

  always @(negedge clk) begin
    if (rst_n && measuring) begin
      int count;
      count = int'(dut.u_phase.count);
      for (int k = 0; k < count; k++) begin
        real position;
        real t;
        real error;
        position = real'(8 * (word_index - longint'(SAMPLE_DELAY)))
            + real'(dut.u_phase.place[k]) / real'(1 << PH_FRAC);
        t = phase_bits + position / samples_per_bit;
        if (t >= real'(jump_start)) t -= jump_bits;
        error = wrap_bits(t);
        if ((t >= real'(preamble_start_bit + PREAMBLE_BITS)) && (error_at_preamble_end > 1.0)) begin
          error_at_preamble_end = error;
        end
        if (acq_done && !load_seen && (cycle >= done_cycle + 4)) begin
          load_seen = 1'b1;
          error_at_load = error;
          load_bit = t - real'(preamble_start_bit);
        end
        if (load_seen && (t >= real'(preamble_start_bit + LOCK_BIT))
            && (t < real'(preamble_start_bit + PREAMBLE_BITS + SM_BITS))) begin
          mark_square += error * error;
          mark_measured++;
        end
        if ((t >= real'(data_start_bit)) && (t < real'(data_start_bit + DATA_BITS))) begin
          sum_square += error * error;
          if (error > worst) worst = error;
          if (-error > worst) worst = -error;
          measured++;
        end
      end
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A continuation enters from a hold after a fragment that was acquired and
  // tracked, and acquires on its 64-bit resync field. The fragment after the
  // wedge was written with its own phase.
  function automatic longint word_of(input int bit_index);
    return longint'((real'(bit_index) - phase_bits) * samples_per_bit / 8.0);
  endfunction

  task automatic run_case(input int number, input real spb, input real offset, input bit resync,
                          output bit passed);
    longint samples_total;
    longint first_word;
    longint hold_word;
    longint entry_word;
    longint timing_word;
    longint search_word;
    longint data_word;
    longint last_word;
    int tone_bits;
    real rms;
    real mark_rms;
    bit early;

    samples_per_bit = spb * (1.0 + offset);
    phase_bits = real'($urandom_range(999, 0)) / 1000.0;
    preamble_start_bit = resync ? FIRST_BITS : LEAD_BITS;
    tone_bits = resync ? RESYNC_BITS : PREAMBLE_BITS;
    data_start_bit = preamble_start_bit + (resync ? RESYNC_FIELD_BITS : FIELD_BITS);
    jump_start = resync ? FIRST_BITS : TOTAL_BITS;
    jump_bits = resync ? real'($urandom_range(999, 0)) / 1000.0 : 0.0;
    // Preamble, SM1, gap tone, SM2 and random data, as in the sector format,
    // then for a continuation the resync field and mark after the wedge
    for (int k = 0; k < TOTAL_BITS; k++) begin
      int field_bit;
      int resync_bit;
      field_bit = k - LEAD_BITS;
      resync_bit = k - FIRST_BITS;
      nrz[k] = $urandom_range(1, 0) ? 1 : -1;
      if ((field_bit >= 0) && (field_bit < PREAMBLE_BITS)) begin
        nrz[k] = PREAMBLE_PATTERN[3-(field_bit%4)] ? 1 : -1;
      end else if ((field_bit >= PREAMBLE_BITS) && (field_bit < PREAMBLE_BITS + SM_BITS)) begin
        nrz[k] = SM1_PATTERN[PREAMBLE_BITS+SM_BITS-1-field_bit] ? 1 : -1;
      end else if ((field_bit >= PREAMBLE_BITS + SM_BITS)
                   && (field_bit < PREAMBLE_BITS + SM_BITS + GAP_BITS)) begin
        nrz[k] = PREAMBLE_PATTERN[3-(field_bit%4)] ? 1 : -1;
      end else if ((field_bit >= PREAMBLE_BITS + SM_BITS + GAP_BITS) && (field_bit < FIELD_BITS)) begin
        nrz[k] = SM2_PATTERN[FIELD_BITS-1-field_bit] ? 1 : -1;
      end else if (resync && (resync_bit >= 0) && (resync_bit < RESYNC_BITS)) begin
        nrz[k] = PREAMBLE_PATTERN[3-(resync_bit%4)] ? 1 : -1;
      end else if (resync && (resync_bit >= RESYNC_BITS) && (resync_bit < RESYNC_FIELD_BITS)) begin
        nrz[k] = RESYNC_PATTERN[RESYNC_FIELD_BITS-1-resync_bit] ? 1 : -1;
      end
    end

    freq = FREQ_W'(longint'(spb * real'(1 << PH_FRAC) + 0.5));
    first_word = word_of(LEAD_BITS + ENTRY_BITS) + 1;
    hold_word = word_of(LEAD_BITS + FIELD_BITS + FIRST_DATA_BITS);
    entry_word = longint'((real'(preamble_start_bit + ENTRY_BITS) - phase_bits - jump_bits)
                          * samples_per_bit / 8.0) + 1;
    timing_word = entry_word + (resync ? 4 : 9);
    search_word = word_of(preamble_start_bit + tone_bits);
    data_word = word_of(data_start_bit);
    last_word = word_of(data_start_bit + DATA_BITS) + 8 + SAMPLE_DELAY;

    sum_square = 0.0;
    mark_square = 0.0;
    mark_measured = 0;
    worst = 0.0;
    measured = 0;
    error_at_preamble_end = 2.0;
    error_at_load = 2.0;
    load_seen = 1'b0;
    load_freq_error = 1.0;
    refined_freq_error = 1.0;

    rst_n = 1'b0;
    mode = MODE_IDLE;
    hold = 1'b0;
    word_index = 0;
    measuring = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (word_index = 0; word_index < last_word; word_index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sample[lane] = adc(8 * word_index + lane);
      end
      if (resync) begin
        if (word_index == first_word) mode = MODE_GAIN_ACQ;
        if (word_index == first_word + 9) mode = MODE_TIMING_ACQ;
        if (word_index == word_of(LEAD_BITS + PREAMBLE_BITS)) mode = MODE_SYNC_SEARCH;
        if (word_index == word_of(LEAD_BITS + FIELD_BITS)) mode = MODE_DATA;
        if (word_index == hold_word) mode = MODE_HOLD;
      end

      // The first load's flag has fallen once the entry has passed the delay
      if (word_index == entry_word + SAMPLE_DELAY + 2) load_seen = 1'b0;
      if (word_index == entry_word) mode = MODE_GAIN_ACQ;
      if (word_index == timing_word) mode = MODE_TIMING_ACQ;
      if (word_index == search_word) mode = MODE_SYNC_SEARCH;
      if (word_index == data_word) mode = MODE_DATA;
      measuring = 1'b1;
      @(negedge clk);
    end
    measuring = 1'b0;

    rms = $sqrt(sum_square / real'(measured));
    mark_rms = (mark_measured > 0) ? $sqrt(mark_square / real'(mark_measured)) : 1.0;
    early = load_seen && (load_bit < real'(resync ? RESYNC_LOCK_BIT : LOCK_BIT));
    passed = (rms < TARGET_RMS) && !itr_error && early && (measured > DATA_BITS - 16);
    $display(
        "case %0d: %.3f samples/bit, offset %.2f%%, phase %.3f bit: load effective at preamble bit %.0f (%s), error after load %.3f, at preamble end %.3f, rms over bits %0d to %0d %.4f, data field rms %.4f max %.3f bit over %0d outputs, frequency error %.4f%% after the load, %.4f%% refined, itr_error %0d: %s",
        number, spb, offset * 100.0, phase_bits, load_bit, early ? "before SM1" : "LATE",
        error_at_load, error_at_preamble_end, LOCK_BIT, PREAMBLE_BITS + SM_BITS - 1, mark_rms, rms,
        worst, measured, 100.0 * load_freq_error, resync ? 0.0 : 100.0 * refined_freq_error,
        itr_error, passed ? "meets 0.05" : "MISSES 0.05");
  endtask

  initial begin
    bit  passed;
    bit  all_passed;
    real lead_c;
    lead_c = pulse(0.0);
    pulse_c0 = lead_c;
    pulse_c1 = pulse(1.0);
    all_passed = 1'b1;
    sample = '0;
    freq = '0;
    rst_n = 1'b0;
    mode = MODE_IDLE;
    hold = 1'b0;

    run_case(0, 2.0, +0.002, 1'b0, passed);
    all_passed &= passed;
    run_case(1, 2.0, -0.002, 1'b0, passed);
    all_passed &= passed;
    run_case(2, 8.0 / 7.0, +0.002, 1'b0, passed);
    all_passed &= passed;
    run_case(3, 8.0 / 7.0, -0.002, 1'b0, passed);
    all_passed &= passed;
    run_case(4, 1.5, +0.001, 1'b0, passed);
    all_passed &= passed;
    run_case(5, 8.0 / 7.0, -0.002, 1'b1, passed);
    all_passed &= passed;
    run_case(6, 2.0, +0.002, 1'b1, passed);
    all_passed &= passed;

    if (!all_passed) begin
      $fatal(1, "late load, residual timing error or count invariant failed");
    end
    $display("PASS itr_acquisition");
    $finish;
  end

endmodule
