// =============================================================================
// tb_flw_itr.sv : timing acquisition and tracking bench for flw_itr
// =============================================================================

module tb_flw_itr #(
    parameter bit LOOP_DELAY_TEST = 1'b0,
    parameter bit RANGE_TEST = 1'b0,
    parameter bit RESET_EDGE_TEST = 1'b0,
    parameter bit ZONE_WRITE_TEST = 1'b0,
    parameter bit NEW_AFTER_HOLD_TEST = 1'b0
);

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
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int CASES = 7;
  localparam int LOCK_BIT = PREAMBLE_BITS - SM_BITS;  // load must land before SM1 is read
  localparam int RESYNC_LOCK_BIT = 80;  // end of a continuation's resync field and mark

  localparam int STEP_BIT = 200;  // data bit of the phase step of the delay test
  localparam real STEP_BITS = 0.4;
  localparam int STEP_REACTION = 40;  // words from the step's first word to the skipped write
  localparam int MIN_SKIPPED = 1 << 16;  // smallest skipped step that moves every fraction

  // Preamble placements at the ends of the acquisition's range, in bits after
  // the first sample of the entry word, and the refined error they may leave
  localparam real PLACE_EARLY = -7.0;
  localparam real PLACE_LATE = 4.0;
  localparam real PLACE_LIMIT = 0.0003;

  // Words from the hold to the zone write of a new sector after a hold, and
  // the fewest from the write to the entry that the divider needs
  localparam int ZONE_HOLD_WORDS = 16;
  localparam int ZONE_ENTRY_WORDS = 23;

  // Range of a position of the phase accumulator
  localparam logic signed [PH_W-1:0] POSITION_LOWEST = -(PH_W'(2) <<< PH_FRAC);
  localparam logic signed [PH_W-1:0] POSITION_CYCLE = PH_W'(LANES) <<< PH_FRAC;
  localparam int RESET_CHECK_EDGES = 64;

  // The bench's channel is symmetric, so symmetric taps lock at the bit centre
  localparam itr_cfg_t CFG = '{
      gear_len: 2'd2,
      gear_ki: 2'd3,
      gear_kp: 2'd2,
      detector_offset: 8'sd0,
      acq_skip: 8'd4,
      ki_shift: 5'd11,
      kp_shift: 5'd3
  };

  localparam itr_taps_t TAPS = '{
      load_offset: 8'sd0,
      tap_2: -8'sd8,
      tap_1: 8'sd64,
      tap_0: -8'sd8
  };

  logic clk = 1'b0;
  logic rst_n;
  logic [LANES-1:0][FE_W-1:0] sample;
  logic [FREQ_W-1:0] freq;
  read_mode_e mode;
  logic hold;
  logic cont;
  logic twin_hold;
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
      .i_cont       (cont),
      .i_cfg        (CFG),
      .i_taps       (TAPS),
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
  bit placed;  // entry word placed at place_bits before the preamble, run through SM2 only
  real place_bits;
  real place_found;
  int jump_start;  // first bit written after the wedge
  real jump_bits;  // where those bits lie late by

  // A new sector after a hold lies in the zone written during the hold and
  // passes at that zone's rate from the sample of the write on
  bit zone_change;
  real zone_spb;
  real zone_offset;
  real zone_samples_per_bit;
  real zone_sample;
  real zone_bits;

  function automatic real bit_time(input real index);
    if (index < zone_sample) return phase_bits + index / samples_per_bit;
    return zone_bits + (index - zone_sample) / zone_samples_per_bit;
  endfunction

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
    value = AMPLITUDE * readback(bit_time(real'(index))) + NOISE_RMS * gaussian();
    value = $floor(value + 0.5);
    if (value > 127.0) value = 127.0;
    if (value < -128.0) value = -128.0;
    return FE_W'(int'(value));
  endfunction

  // ===========================================================================
  // Loop delay: a twin that skips one tracking step
  // ===========================================================================

  // The twin sees the same inputs but holds for one cycle, so that it skips
  // the step that the bench's unit writes at edge d. Its positions must move
  // at d + 2, its outputs at d + 6 and its Z at d + 9, and up to the write at
  // d + 11 the two errors must differ by exactly the steps written since d.
  localparam int ZONE_FALL_WORDS = 600;

  longint edge_count = 0;
  longint hold_edge = -100;
  bit delay_passed;

  function automatic longint d_of(input longint hold_at);
    return hold_at + longint'(SAMPLE_DELAY);
  endfunction

  always @(posedge clk) edge_count <= edge_count + 1;

  // ===========================================================================
  // Zone write after the gate fall
  // ===========================================================================

  // From the port's idle mode until the interpolator sees it, the step must
  // stay in the loop range of the fragment's own zone
  logic [FREQ_W-1:0] fragment_freq;
  bit zone_watch = 1'b0;
  int zone_bad_edges = 0;

  always @(posedge clk) begin
    if (zone_watch && !dut.late_idle) begin
      if ((longint'(dut.step_r) < longint'(fragment_freq) - longint'(FREQ_RANGE))
          || (longint'(dut.step_r) > longint'(fragment_freq) + longint'(FREQ_RANGE))) begin
        if (zone_bad_edges < 4) begin
          $display("ERROR: step %0d outside the range of frequency %0d before the delayed idle",
                   dut.step_r, fragment_freq);
        end
        zone_bad_edges++;
      end
    end
    if (dut.late_idle) zone_watch <= 1'b0;
  end

  if (LOOP_DELAY_TEST) begin : g_twin
    itr_word_t twin_word;
    logic twin_acq_done;
    logic twin_error;

    flw_itr twin (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_sample     (sample),
        .i_valid      (rst_n),
        .i_freq       (freq),
        .i_mode       (mode),
        .i_hold       (hold || twin_hold),
        .i_cont       (cont),
        .i_cfg        (CFG),
        .i_taps       (TAPS),
        .i_error_clear(1'b0),
        .o_word       (twin_word),
        .o_acq_done   (twin_acq_done),
        .o_error      (twin_error)
    );

    longint first_position = -1;
    longint first_output = -1;
    longint first_z = -1;
    longint first_scaled = -1;
    longint skipped = 0;
    longint flight = 0;
    longint scaled_difference = 0;
    int errors_checked = 0;
    bit failed = 1'b0;

    // Registers after edge k, and the error of the write at edge k + 1
    always @(negedge clk) begin
      longint k;
      longint d;
      longint error_difference;
      bit outputs_differ;
      k = edge_count;
      outputs_differ = (dut.lane_count != twin.lane_count);
      for (int lane = 0; lane < LANES; lane++) begin
        if ((COUNT_W'(lane) < dut.lane_count) && (dut.lane_sample[lane] != twin.lane_sample[lane])) begin
          outputs_differ = 1'b1;
        end
      end
      d = hold_edge + longint'(SAMPLE_DELAY);
      if (rst_n && (hold_edge > 0)) begin
        if ((first_position < 0) && (dut.u_phase.position_r != twin.u_phase.position_r)) begin
          first_position = k;
        end
        if ((first_output < 0) && outputs_differ) first_output = k;
        if ((first_z < 0) && ((dut.z != twin.z) || (dut.z_count != twin.z_count))) first_z = k;
        if ((first_scaled < 0) && (dut.scaled != twin.scaled)) begin
          first_scaled = k;
          scaled_difference = longint'(twin.scaled) - longint'(dut.scaled);
        end
        if (k == d) begin
          skipped = longint'(dut.delta_r);
          if ((twin.delta_r != '0) || (dut.step_line_r[0] == '0)) begin
            $display("ERROR: the twin wrote a step at edge %0d, or the unit none", d);
            failed = 1'b1;
          end
          if ((skipped < MIN_SKIPPED) && (skipped > -MIN_SKIPPED)) begin
            $display("ERROR: skipped step %0d is too small to move every fraction", skipped);
            failed = 1'b1;
          end
        end
        if ((k >= d) && (k <= d + LOOP_DELAY - 1)) begin
          flight += longint'(dut.step_line_r[0]) - longint'(twin.step_line_r[0]);
          error_difference = longint'(twin.proportional_error) - longint'(dut.proportional_error);
          if ((k <= d + LOOP_DELAY - 2) && (error_difference != flight)) begin
            $display("ERROR: write at edge %0d: errors differ by %0d, steps since %0d by %0d",
                     k + 1, error_difference, d, flight);
            failed = 1'b1;
          end
          if ((k == d + LOOP_DELAY - 1) && (error_difference != flight - skipped + scaled_difference)) begin
            $display("ERROR: write at edge %0d: errors differ by %0d, expected %0d", k + 1,
                     error_difference, flight - skipped + scaled_difference);
            failed = 1'b1;
          end
          errors_checked++;
        end
      end
    end

    final begin
      longint d;
      d = hold_edge + longint'(SAMPLE_DELAY);
      $display(
          "loop delay: step skipped at edge %0d (%0d), positions differ from %0d, outputs from %0d, Z from %0d, Z b from %0d, %0d writes checked",
          d, skipped, first_position, first_output, first_z, first_scaled, errors_checked);
    end

    assign delay_passed = !failed && (errors_checked == LOOP_DELAY) && (first_position == d_of(
        hold_edge
    ) + 2) && (first_output == d_of(
        hold_edge
    ) + 6) && (first_z == d_of(
        hold_edge
    ) + 9) && (first_scaled == d_of(
        hold_edge
    ) + 10) && (scaled_difference != 0);
  end else begin : g_single
    assign delay_passed = 1'b0;
  end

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

  // The sticky error at the load comes from the acquisition alone, because
  // tracking starts after it
  bit error_at_load_flag;

  real measured_spb;
  int refines;

  always @(negedge clk) begin
    real error;
    error = real'(dut.step_r) / (measured_spb * real'(1 << PH_FRAC)) - 1.0;
    if (measuring && load_r) load_freq_error = error;
    if (measuring && refine_r) refined_freq_error = error;
    if (measuring && refine_r) refines++;
    if (measuring && load_r) error_at_load_flag = itr_error;
  end

  // The step held before each delayed entry edge, and the step written by
  // the load that follows it
  logic [STEP_W-1:0] held_before;
  logic [STEP_W-1:0] load_step;

  always @(negedge clk) begin
    if (measuring && dut.late_entry) held_before = dut.step_r;
    if (measuring && load_r) load_step = dut.step_r;
  end

  always @(posedge clk) begin
    if (!acq_done) done_cycle <= cycle + 1;
  end

  function automatic real wrap_bits(input real t);
    return t - $floor(t) - 0.5;
  endfunction

  // From each restart of the grid to the load, the outputs follow one
  // another at the zone frequency, whatever step was held before
  bit restart_watch;
  int restart_outputs;
  int restart_bad;
  real restart_first;
  real restart_last;
  longint entry_sample;  // sample 0 of the last entry word

  always @(negedge clk) begin
    if (rst_n && measuring) begin
      int count;
      count = int'(dut.u_phase.count);
      if (dut.grid_clear_r) begin
        restart_watch   = 1'b1;
        restart_outputs = 0;
      end
      for (int k = 0; k < count; k++) begin
        real position;
        real t;
        real error;
        position = real'(8 * (word_index - longint'(SAMPLE_DELAY)))
            + real'(dut.u_phase.place[k]) / real'(1 << PH_FRAC);
        if (restart_watch) begin
          real spacing;
          real step;
          spacing = position - restart_last;
          step = real'(freq) / real'(1 << PH_FRAC);
          if (restart_outputs == 0) begin
            restart_first = position;
          end else if ((spacing > step + 1.0e-9) || (spacing < step - 1.0e-9)) begin
            if (restart_bad < 4) begin
              $display("ERROR: output %0d after the restart %.6f samples after the one before, step %.6f",
                       restart_outputs, spacing, step);
            end
            restart_bad++;
          end
          restart_last = position;
          restart_outputs++;
        end
        t = bit_time(position);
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
      if (load_r) restart_watch = 1'b0;
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A continuation enters from a hold after a fragment that was acquired and
  // tracked, and acquires on its 64-bit resync field. The fragment after the
  // wedge was written with its own phase. With zone_change set, a new sector
  // in the zone written during the hold follows instead.
  function automatic longint word_of(input real bit_index);
    if (bit_index < zone_bits) return longint'((bit_index - phase_bits) * samples_per_bit / 8.0);
    return longint'((zone_sample + (bit_index - zone_bits) * zone_samples_per_bit) / 8.0);
  endfunction

  // Preamble, SM1, gap tone and SM2 of a sector
  function automatic int field_level(input int field_bit);
    logic level;
    if (field_bit < PREAMBLE_BITS) begin
      level = PREAMBLE_PATTERN[3-(field_bit%4)];
    end else if (field_bit < PREAMBLE_BITS + SM_BITS) begin
      level = SM1_PATTERN[PREAMBLE_BITS+SM_BITS-1-field_bit];
    end else if (field_bit < PREAMBLE_BITS + SM_BITS + GAP_BITS) begin
      level = PREAMBLE_PATTERN[3-(field_bit%4)];
    end else begin
      level = SM2_PATTERN[FIELD_BITS-1-field_bit];
    end
    return level ? 1 : -1;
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
    longint zone_word;
    int tone_bits;
    real rms;
    real mark_rms;
    bit early;
    bit after_hold;

    after_hold = resync || zone_change;
    samples_per_bit = spb * (1.0 + offset);
    zone_samples_per_bit = zone_spb * (1.0 + zone_offset);
    measured_spb = zone_change ? zone_samples_per_bit : samples_per_bit;
    zone_sample = 1.0e30;
    zone_bits = 1.0e30;
    phase_bits = real'($urandom_range(999, 0)) / 1000.0;
    if (placed) begin
      real word_bits;
      real start_bits;
      word_bits = 8.0 / samples_per_bit;
      start_bits = real'(LEAD_BITS) - place_bits;
      phase_bits = start_bits - word_bits * $floor(start_bits / word_bits) +
          phase_bits / samples_per_bit;
    end
    preamble_start_bit = after_hold ? FIRST_BITS : LEAD_BITS;
    tone_bits = resync ? RESYNC_BITS : PREAMBLE_BITS;
    data_start_bit = preamble_start_bit + (resync ? RESYNC_FIELD_BITS : FIELD_BITS);
    jump_start = after_hold ? FIRST_BITS : TOTAL_BITS;
    jump_bits = after_hold ? real'($urandom_range(999, 0)) / 1000.0 : 0.0;
    if (LOOP_DELAY_TEST) begin
      jump_start = data_start_bit + STEP_BIT;
      jump_bits  = STEP_BITS;
    end
    // Preamble, SM1, gap tone, SM2 and random data, as in the sector format,
    // then for a continuation the resync field and mark after the wedge, or
    // the field of the new sector
    for (int k = 0; k < TOTAL_BITS; k++) begin
      int field_bit;
      int resync_bit;
      field_bit = k - LEAD_BITS;
      resync_bit = k - FIRST_BITS;
      nrz[k] = $urandom_range(1, 0) ? 1 : -1;
      if ((field_bit >= 0) && (field_bit < FIELD_BITS)) begin
        nrz[k] = field_level(field_bit);
      end else if (zone_change && !resync && (resync_bit >= 0) && (resync_bit < FIELD_BITS)) begin
        nrz[k] = field_level(resync_bit);
      end else if (resync && (resync_bit >= 0) && (resync_bit < RESYNC_BITS)) begin
        nrz[k] = PREAMBLE_PATTERN[3-(resync_bit%4)] ? 1 : -1;
      end else if (resync && (resync_bit >= RESYNC_BITS) && (resync_bit < RESYNC_FIELD_BITS)) begin
        nrz[k] = RESYNC_PATTERN[RESYNC_FIELD_BITS-1-resync_bit] ? 1 : -1;
      end
    end

    freq = FREQ_W'(longint'(spb * real'(1 << PH_FRAC) + 0.5));
    first_word = word_of(LEAD_BITS + ENTRY_BITS) + 1;
    hold_word = word_of(LEAD_BITS + FIELD_BITS + FIRST_DATA_BITS);
    zone_word = hold_word + ZONE_HOLD_WORDS;
    if (zone_change) begin
      zone_sample = real'(8 * zone_word);
      zone_bits   = phase_bits + zone_sample / samples_per_bit;
    end
    entry_word = word_of(real'(preamble_start_bit + ENTRY_BITS) - jump_bits) + 1;
    entry_sample = 8 * entry_word;
    if (zone_change && (entry_word < zone_word + ZONE_ENTRY_WORDS)) begin
      $fatal(1, "zone write %0d words before the entry", entry_word - zone_word);
    end
    if (placed) begin
      real words;
      words = $floor((real'(LEAD_BITS) - place_bits - phase_bits) * samples_per_bit / 8.0 + 0.5);
      entry_word = longint'(words);
      place_found = real'(LEAD_BITS) - phase_bits - real'(entry_word) * 8.0 / samples_per_bit;
    end
    timing_word = entry_word + (resync ? 4 : 9);
    search_word = word_of(preamble_start_bit + tone_bits);
    data_word = word_of(data_start_bit);
    last_word = word_of(data_start_bit + (placed ? 64 : DATA_BITS)) + 8 + SAMPLE_DELAY;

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
    refines = 0;
    error_at_load_flag = 1'b0;
    restart_watch = 1'b0;
    restart_outputs = 0;
    restart_bad = 0;
    restart_first = 0.0;
    restart_last = 0.0;

    rst_n = 1'b0;
    mode = MODE_IDLE;
    hold = 1'b0;
    cont = 1'b0;
    word_index = 0;
    measuring = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (word_index = 0; word_index < last_word; word_index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sample[lane] = adc(8 * word_index + lane);
      end
      if (after_hold) begin
        if (word_index == first_word) mode = MODE_GAIN_ACQ;
        if (word_index == first_word + 9) mode = MODE_TIMING_ACQ;
        if (word_index == word_of(LEAD_BITS + PREAMBLE_BITS)) mode = MODE_SYNC_SEARCH;
        if (word_index == word_of(LEAD_BITS + FIELD_BITS)) mode = MODE_DATA;
        if (word_index == hold_word) mode = MODE_HOLD;
      end
      if (zone_change && (word_index == zone_word)) begin
        freq = FREQ_W'(longint'(zone_spb * real'(1 << PH_FRAC) + 0.5));
      end

      // The first load's flag has fallen once the entry has passed the delay
      if (word_index == entry_word + SAMPLE_DELAY + 2) begin
        load_seen = 1'b0;
        refines = 0;
        load_freq_error = 1.0;
        refined_freq_error = 1.0;
      end
      if (word_index == entry_word) begin
        mode = MODE_GAIN_ACQ;
        cont = resync;
      end
      if (word_index == timing_word) mode = MODE_TIMING_ACQ;
      if (word_index == search_word) mode = MODE_SYNC_SEARCH;
      if (word_index == data_word) mode = MODE_DATA;
      if (ZONE_WRITE_TEST && (word_index == data_word + ZONE_FALL_WORDS)) begin
        mode = MODE_IDLE;
        fragment_freq = freq;
        zone_watch = 1'b1;
      end
      if (ZONE_WRITE_TEST && (word_index == data_word + ZONE_FALL_WORDS + 5)) begin
        freq = FREQ_W'(longint'(8.0 / 7.0 * real'(1 << PH_FRAC) + 0.5));
      end
      twin_hold = 1'b0;
      if (LOOP_DELAY_TEST && (word_index == word_of(
              jump_start
          ) + STEP_REACTION - SAMPLE_DELAY)) begin
        twin_hold = 1'b1;
        hold_edge = edge_count + 1;
      end
      measuring = 1'b1;
      @(negedge clk);
    end
    measuring = 1'b0;

    rms = $sqrt(sum_square / real'(measured));
    mark_rms = (mark_measured > 0) ? $sqrt(mark_square / real'(mark_measured)) : 1.0;
    early = load_seen && (load_bit < real'(resync ? RESYNC_LOCK_BIT : LOCK_BIT));
    passed = (rms < TARGET_RMS) && !itr_error && early && (measured > DATA_BITS - 16)
           && (restart_bad == 0);
    if (restart_bad != 0) begin
      $display("case %0d: %0d outputs after a restart off the zone frequency", number, restart_bad);
    end
    if (zone_change) begin
      $display("case %0d: zone written during the hold, %.3f samples/bit, offset %.2f%%", number,
               zone_spb, zone_offset * 100.0);
    end
    $display(
        "case %0d: %.3f samples/bit, offset %.2f%%, phase %.3f bit: load effective at preamble bit %.0f (%s), error after load %.3f, at preamble end %.3f, rms over bits %0d to %0d %.4f, data field rms %.4f max %.3f bit over %0d outputs, frequency error %.4f%% after the load, %.4f%% refined, itr_error %0d: %s",
        number, spb, offset * 100.0, phase_bits, load_bit, early ? "before SM1" : "LATE",
        error_at_load, error_at_preamble_end, LOCK_BIT, PREAMBLE_BITS + SM_BITS - 1, mark_rms, rms,
        worst, measured, 100.0 * load_freq_error, resync ? 0.0 : 100.0 * refined_freq_error,
        itr_error, passed ? "meets 0.05" : "MISSES 0.05");
  endtask

  // The refinement must hold at both ends of the placements of the preamble
  // that the acquisition's windows allow
  task automatic run_placements(output bit all_held);
    real spb[4] = '{8.0 / 7.0, 8.0 / 7.0, 2.0, 2.0};
    real offset[4] = '{+0.002, -0.002, +0.002, -0.002};
    bit passed;
    all_held = 1'b1;
    placed   = 1'b1;
    for (int k = 0; k < 8; k++) begin
      bit held;
      place_bits = (k % 2 == 0) ? PLACE_EARLY : PLACE_LATE;
      run_case(k, spb[k/2], offset[k/2], 1'b0, passed);
      held = !itr_error && (refined_freq_error < PLACE_LIMIT)
               && (refined_freq_error > -PLACE_LIMIT);
      $display(
          "placement %0d: preamble %.2f bit after the entry word, refined frequency error %.4f%%: %s",
          k, place_found, 100.0 * refined_freq_error,
          held ? "within the limit" : "BEYOND THE LIMIT");
      all_held &= held;
    end
    placed = 1'b0;
  endtask

  initial begin
    bit passed;
    bit all_passed;
    all_passed = 1'b1;
    sample = '0;
    freq = '0;
    rst_n = 1'b0;
    mode = MODE_IDLE;
    hold = 1'b0;
    cont = 1'b0;
    twin_hold = 1'b0;
    zone_change = 1'b0;

    // One reset edge from power-up, with the frequency input at an arbitrary
    // value at that edge and the reset zone's from the next one, as the
    // register file gives it. The phase state must be in range from edge E.
    if (RESET_EDGE_TEST) begin
      int bad_edges;
      bad_edges = 0;
      freq = FREQ_W'($urandom);
      @(negedge clk);
      rst_n = 1'b1;
      freq  = FREQ_W'(1) << (FREQ_W - 1);
      for (int k = 0; k < RESET_CHECK_EDGES; k++) begin
        @(negedge clk);
        if (dut.u_phase.o_range_error || itr_error
            || (dut.u_phase.position_r < POSITION_LOWEST)
            || (dut.u_phase.position_r >= POSITION_CYCLE)) begin
          if (bad_edges < 4) begin
            $display("ERROR: edge E + %0d after a one-edge reset: position %0d, range error %0d",
                     k, dut.u_phase.position_r, dut.u_phase.o_range_error);
          end
          bad_edges++;
        end
      end
      if (bad_edges != 0) $fatal(1, "%0d edges with the phase state out of range", bad_edges);
      $display("PASS itr_reset_edge");
      $finish;
    end

    // Offsets beyond the 0.78% of the span must set the error at the load,
    // and those inside it must not, and the placements' ends must refine
    if (RANGE_TEST) begin
      real spb[6] = '{2.0, 2.0, 8.0 / 7.0, 8.0 / 7.0, 2.0, 8.0 / 7.0};
      real offset[6] = '{+0.02, -0.02, +0.02, -0.012, +0.006, -0.006};
      for (int k = 0; k < 6; k++) begin
        bit beyond;
        beyond = (offset[k] > 0.0078) || (offset[k] < -0.0078);
        run_case(k, spb[k], offset[k], 1'b0, passed);
        $display("case %0d: itr_error at the load %0d, expected %0d", k, error_at_load_flag,
                 beyond);
        if (error_at_load_flag != beyond) all_passed = 1'b0;
      end
      run_placements(passed);
      if (!all_passed) $fatal(1, "range error at the load differs from the offset");
      if (!passed)
        $fatal(1, "refined frequency error beyond the limit at an end of the placements");
      $display("PASS itr_range");
      $finish;
    end

    // Gate falls in the data field of a zone-0 fragment, and the next zone
    // is written five cycles later
    if (ZONE_WRITE_TEST) begin
      run_case(0, 2.0, +0.002, 1'b0, passed);
      if (zone_bad_edges != 0) begin
        $fatal(1, "%0d edges with the step moved by a zone write after the gate fall",
               zone_bad_edges);
      end
      $display("PASS itr_zone_write");
      $finish;
    end

    // A new sector whose gate rises while the read path holds for a split
    // sector that was left, in a zone written during the hold, must be
    // acquired in full at that zone's frequency. A continuation after the
    // same hold keeps the short acquisition and the held frequency.
    if (NEW_AFTER_HOLD_TEST) begin
      real spb[4] = '{2.0, 8.0 / 7.0, 8.0 / 7.0, 2.0};
      real offset[4] = '{+0.002, -0.002, +0.002, -0.002};
      real next_spb[2] = '{8.0 / 7.0, 2.0};
      real next_offset[2] = '{-0.002, +0.002};
      for (int k = 0; k < 4; k++) begin
        bit resync;
        bit acquired;
        logic [STEP_W-1:0] held_clamped;
        resync = (k >= 2);
        zone_change = !resync;
        if (!resync) begin
          zone_spb = next_spb[k];
          zone_offset = next_offset[k];
        end
        run_case(k, spb[k], offset[k], resync, passed);
        if (resync) begin
          held_clamped = held_before;
          if (longint'(held_clamped) > longint'(freq) + longint'(FREQ_RANGE)) begin
            held_clamped = STEP_W'(freq) + STEP_W'(FREQ_RANGE);
          end else if (longint'(held_clamped) < longint'(freq) - longint'(FREQ_RANGE)) begin
            held_clamped = STEP_W'(freq) - STEP_W'(FREQ_RANGE);
          end
          acquired = (load_step == held_clamped) && (refines == 0) && dut.resync_r;
          $display("case %0d: continuation loaded step %0d, held %0d, %0d refinements: %s", k,
                   load_step, held_before, refines,
                   acquired ? "short acquisition at the held step"
                            : "NOT A CONTINUATION'S ACQUISITION");
        end else begin
          acquired = (refines == 1) && !dut.resync_r && (refined_freq_error < PLACE_LIMIT)
                   && (refined_freq_error > -PLACE_LIMIT) && (restart_first == real'(entry_sample));
          $display(
              "case %0d: new sector loaded step %0d after the step %0d held, first output at sample %.3f (entry word at %0d), %0d refinements, refined frequency error %.4f%%: %s",
              k, load_step, held_before, restart_first, entry_sample, refines,
              100.0 * refined_freq_error, acquired ? "acquired in full" : "NOT ACQUIRED IN FULL");
        end
        all_passed &= passed && acquired;
      end
      zone_change = 1'b0;
      if (!all_passed) $fatal(1, "a sector after a hold was not acquired as its fragment asks");
      $display("PASS itr_new_after_hold");
      $finish;
    end

    if (LOOP_DELAY_TEST) begin
      run_case(0, 8.0 / 7.0, +0.002, 1'b0, passed);
      if (!delay_passed) begin
        $fatal(1, "loop delay or step correction differs from the specification");
      end
      $display("PASS itr_loop_delay");
      $finish;
    end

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
