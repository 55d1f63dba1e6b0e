// =============================================================================
// tb_flw_fe.sv : directed bench for the front-end loops
// =============================================================================

module tb_flw_fe;

  import flw_pkg::*;
  import flw_fe_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DELAY = 4;

  logic clk = 1'b0;
  logic rst_n;
  logic [LANES-1:0][ADC_W-1:0] adc;
  read_mode_e mode;
  logic hold;
  logic cont;
  fe_cfg_t cfg;
  logic vga_load;
  ta_cfg_t ta_cfg;
  logic ta_en;
  logic err_valid;
  logic signed [ERR_IN_W-1:0] base_err;
  logic signed [ERR_IN_W-1:0] gain_err;
  logic [VGA_W-1:0] vga;
  logic [CTLE_W-1:0] ctle;
  logic [LANES-1:0][FE_W-1:0] sample;
  logic valid;
  logic ta;
  read_mode_e out_mode;
  logic out_hold;
  logic out_cont;

  always #1 clk = !clk;

  flw_fe dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_adc      (adc),
      .i_mode     (mode),
      .i_hold     (hold),
      .i_cont     (cont),
      .i_ctle     (4'd6),
      .i_cfg      (cfg),
      .i_vga_load (vga_load),
      .i_ta_en    (ta_en),
      .i_ta_cfg   (ta_cfg),
      .i_err_valid(err_valid),
      .i_base_err (base_err),
      .i_gain_err (gain_err),
      .o_vga_code (vga),
      .o_ctle_code(ctle),
      .o_sample   (sample),
      .o_valid    (valid),
      .o_mode     (out_mode),
      .o_hold     (out_hold),
      .o_cont     (out_cont),
      .o_ta       (ta)
  );

  int cycle = 0;
  int failures = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      failures++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference of the TA detector
  // ---------------------------------------------------------------------------

  // Deviation, low-pass, background, flag and guard as the specification
  // defines them, with the loop correction read from the unit, compared with
  // the unit at every edge from the first reset on
  localparam int REF_REPORTS = 20;
  localparam int LOWPASS_BITS = 18;
  localparam int BACKGROUND_BITS = 22;

  int ref_adc[LANES];
  longint ref_deviation = 0;
  longint ref_lowpass = 0;
  longint ref_background = 0;
  bit ref_flag = 1'b0;
  int ref_guard = 0;
  int ref_age = 0;
  bit ref_started = 1'b0;
  int ref_mismatches = 0;

  function automatic longint clamp(input longint value, input int width);
    longint high = (longint'(1) <<< (width - 1)) - 1;
    longint low = -(longint'(1) <<< (width - 1));
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  task automatic ref_check(input bit condition, input string what);
    if (!condition) begin
      failures++;
      ref_mismatches++;
      if (ref_mismatches <= REF_REPORTS) begin
        $display("FAIL at cycle %0d: TA reference: %s", cycle, what);
      end
    end
  endtask

  always @(posedge clk) begin
    longint level;
    longint deviation;
    longint counted;
    longint set_level;
    longint release_level;
    bit flag_next;

    if (ref_started) begin
      ref_check(ta == (ref_flag || ref_guard != 0), $sformatf(
                "o_ta %0d, flag %0d and guard %0d expected", ta, ref_flag, ref_guard));
      ref_check(longint'(dut.lowpass_r) == ref_lowpass, $sformatf(
                "lp %0d, expected %0d", dut.lowpass_r, ref_lowpass));
      ref_check(longint'(dut.background_r) == ref_background, $sformatf(
                "bk %0d, expected %0d", dut.background_r, ref_background));
      if (ref_age >= 2) begin
        ref_check(longint'(dut.deviation_r) == ref_deviation, $sformatf(
                  "D %0d, expected %0d", dut.deviation_r, ref_deviation));
      end
    end

    level = ref_lowpass >>> ta_cfg.lp_shift;
    deviation = -8 * longint'(dut.loop_correction_r) - (ref_background >>> (ta_cfg.lp_shift + 3));
    for (int k = 0; k < LANES; k++) begin
      deviation += 2 * ref_adc[k];
      ref_adc[k] <= int'($signed(adc[k]));
    end
    ref_deviation <= deviation;

    if (!rst_n || !ta_en) begin
      ref_lowpass    <= 0;
      ref_background <= 0;
      ref_flag       <= 1'b0;
      ref_guard      <= 0;
    end else begin
      counted = (ref_age >= 2) ? ref_deviation : 0;
      ref_lowpass <= clamp(ref_lowpass + counted - level, LOWPASS_BITS);
      if (mode == MODE_IDLE || mode == MODE_HOLD) begin
        ref_background <= clamp(ref_background + counted, BACKGROUND_BITS);
      end else begin
        ref_background <= 0;
      end
      set_level = 8 * longint'(ta_cfg.threshold);
      release_level = set_level >>> ta_cfg.release_shift;
      flag_next = ((level < 0) ? -level : level) >= (ref_flag ? release_level : set_level);
      ref_flag <= flag_next;
      if (ref_flag && !flag_next) begin
        ref_guard <= 8 * int'(ta_cfg.guard);
      end else if (ref_guard != 0) begin
        ref_guard <= ref_guard - 1;
      end
    end

    if (!rst_n) begin
      ref_age <= 0;
      ref_started <= 1'b1;
    end else if (ref_age < 2) begin
      ref_age <= ref_age + 1;
    end
  end

  // The mode, hold and continuation flag leave with the samples of the cycle
  // they came with, and the flag leaves reset low
  read_mode_e mode_history[3];
  logic hold_history[3];
  logic cont_history[3];
  int reset_age = 0;
  int cont_changes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_age <= 0;
    end else begin
      if (reset_age < 4) reset_age <= reset_age + 1;
      if (reset_age >= 3) begin
        check(out_mode == mode_history[2] && out_hold == hold_history[2], $sformatf(
              "mode %s hold %0d leave out of step with the samples", out_mode.name(), out_hold));
        check(out_cont == cont_history[2], $sformatf(
              "continuation flag %0d leaves out of step with the samples", out_cont));
      end else begin
        check(!out_cont, $sformatf("continuation flag high at edge %0d after reset", reset_age));
      end
      if (cont_history[0] != cont_history[1]) cont_changes++;
    end
    mode_history <= '{mode, mode_history[0], mode_history[1]};
    hold_history <= '{hold, hold_history[0], hold_history[1]};
    cont_history <= '{cont, cont_history[0], cont_history[1]};
  end

  // The flag changes with the mode at each sector entry in use, and the unit
  // only carries it, so it is toggled at random edges here
  always @(negedge clk) begin
    if ($urandom_range(15, 0) == 0) cont <= !cont;
  end

  // Preamble targets and levels whose exponents cover fractions 0 to 31 in the
  // top octave, where a one-step error in the exponent table moves the sample
  localparam int SWEEP_TARGET[32] = '{
      127,
      123,
      127,
      123,
      127,
      127,
      123,
      127,
      121,
      127,
      127,
      119,
      117,
      123,
      121,
      119,
      127,
      123,
      127,
      95,
      119,
      121,
      123,
      127,
      121,
      111,
      107,
      123,
      117,
      121,
      121,
      123
  };
  localparam int SWEEP_LEVEL[32] = '{
      31,
      30,
      30,
      29,
      29,
      28,
      27,
      27,
      25,
      26,
      25,
      23,
      22,
      23,
      22,
      21,
      22,
      21,
      21,
      31,
      19,
      19,
      19,
      19,
      18,
      16,
      30,
      17,
      31,
      16,
      31,
      31
  };

  function automatic int lane(input int k);
    return int'($signed(sample[k]));
  endfunction

  // Logarithm and exponent as the specification defines them
  function automatic int log_code(input int value);
    int msb;
    int mantissa;
    if (value == 0) return 0;
    msb = 0;
    while ((value >> (msb + 1)) != 0) msb++;
    mantissa = ((value << 5) >> msb) & 31;
    return 32 * msb + int'($floor(32.0 * $ln(1.0 + real'(mantissa) / 32.0) / $ln(2.0) + 0.5));
  endfunction

  function automatic int linear_gain(input int exponent);
    int table_value;
    int octave;
    table_value = int'($floor(128.0 * $pow(2.0, real'(exponent & 31) / 32.0) + 0.5));
    octave = (exponent >= 0) ? exponent / 32 : -((-exponent + 31) / 32);
    return table_value >> (1 - octave);
  endfunction

  task automatic set_all(input int value);
    for (int k = 0; k < LANES; k++) adc[k] = ADC_W'(value);
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A pop of amplitude ADC LSBs decaying over decay cycles, on all lanes over
  // a +-6 pattern. The flag must rise once, the lane mean must stay near zero
  // under it, the loops and the VGA code must hold, and the flag must stay up
  // until the pop is below the release level.
  localparam int POP_THRESHOLD = 24;
  localparam int POP_GUARD = 4;
  localparam int POP_PATTERN = 6;

  function automatic int magnitude_of(input int value);
    return (value < 0) ? -value : value;
  endfunction

  task automatic ta_pop(input real amplitude, input real decay);
    int rise = -1;
    int fall = -1;
    int rises = 0;
    int release_at;
    int worst_mean = 0;
    int settled;
    logic ta_before;
    logic signed [LOOP_W-1:0] offset_before;
    logic signed [LOOP_W-1:0] baseline_before;
    logic [VGA_W-1:0] vga_before;

    cfg.off_shift = 4'd14;
    ta_cfg = '{
        lp_shift: 3'd3,
        release_shift: 4'd2,
        guard: 8'(POP_GUARD),
        threshold: 8'(POP_THRESHOLD)
    };
    reset_block();
    mode = MODE_DATA;
    ta_en = 1'b1;
    hold = 1'b0;
    err_valid = 1'b1;
    base_err = '0;
    gain_err = '0;
    for (int k = 0; k < LANES; k++) adc[k] = ADC_W'((k % 2 == 0) ? POP_PATTERN : -POP_PATTERN);
    repeat (200) @(negedge clk);
    check(!ta, "TA flag on the pattern before the pop");

    // The lane sum of 2a falls below the release level 8 * threshold / 4,
    // within one step of the loop correction, which may round the other way
    release_at = int'($floor(
        decay * $ln(
            16.0 * ((amplitude < 0.0) ? -amplitude : amplitude) / (2.0 * POP_THRESHOLD + 8.0)
        )
    ));
    settled = 4 * (1 << 3);
    ta_before = ta;
    for (int n = 0; n < 1000; n++) begin
      int pop = int'($floor(amplitude * $exp(-real'(n) / decay) + 0.5));
      int mean = 0;
      for (int k = 0; k < LANES; k++) begin
        adc[k] = ADC_W'((k % 2 == 0) ? POP_PATTERN + pop : -POP_PATTERN + pop);
      end
      // Large loop errors while the flag is up, none once it is down
      base_err = ta ? 14'sd2000 : '0;
      gain_err = ta ? 14'sd2000 : '0;
      offset_before = dut.offset_r;
      baseline_before = dut.baseline_r;
      vga_before = vga;
      @(negedge clk);
      if (ta_before) begin
        check(dut.offset_r == offset_before && dut.baseline_r == baseline_before,
              "offset or baseline loop moved under the TA flag");
        check(vga == vga_before, "VGA code moved under the TA flag");
      end
      if (ta && !ta_before) begin
        rises++;
        rise = n;
      end
      if (!ta && ta_before) fall = n;
      ta_before = ta;
      for (int k = 0; k < LANES; k++) mean += lane(k);
      mean = mean / int'(LANES);
      if (ta && rise >= 0 && n >= rise + settled) begin
        if (magnitude_of(mean) > magnitude_of(worst_mean)) worst_mean = mean;
      end
    end
    $display("pop %0.0f over %0.0f cycles: flag %0d to %0d, release level at %0d, worst mean %0d",
             amplitude, decay, rise, fall, release_at, worst_mean);
    check(rises == 1, $sformatf("TA flag rose %0d times for one pop", rises));
    check(rise >= 0 && rise <= 16, $sformatf("TA flag rose %0d cycles into the pop", rise));
    check(fall >= release_at + 8 * POP_GUARD, $sformatf(
          "TA ended at %0d, before the pop fell below the release level at %0d and the guard",
          fall,
          release_at
          ));
    check(
        fall >= 0 && fall <= release_at + 8 * POP_GUARD + 6 * (1 << 3), $sformatf(
        "TA ended at %0d, long after the pop fell below the release level at %0d", fall, release_at
        ));
    check(magnitude_of(worst_mean) <= 8, $sformatf(
          "lane mean %0d left under the TA flag", worst_mean));

    // The correction returns to the loops' own once the flag has ended
    repeat (4) @(negedge clk);
    for (int k = 0; k < LANES; k++) begin
      int expected;
      expected = 2 * ((k % 2 == 0) ? POP_PATTERN : -POP_PATTERN);
      check(magnitude_of(lane(k) - expected) <= 2, $sformatf(
            "lane %0d is %0d after the TA, expected %0d", k, lane(k), expected));
    end
    err_valid = 1'b0;
    ta_en = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sector plant with a decision-directed baseline error
  // ---------------------------------------------------------------------------

  // The equalizer's baseline error is the lane sum of the corrected samples
  // less their decided levels, returned about 31 cycles after the correction
  localparam int ERR_DELAY = 28;
  localparam int ERASED_LEVEL = -16;
  localparam int PREAMBLE_CYCLES = 8;
  localparam int SEARCH_CYCLES = 4;
  localparam int DATA_CYCLES = 4216;

  bit emulate_eq = 1'b0;
  int ideal_now[LANES];
  int ideal_first[LANES];
  int ideal_second[LANES];
  int decision_bias = 0;
  int err_line[ERR_DELAY];
  int plant_dc = 0;
  int plant_noise = 0;

  function automatic int noise();
    return (plant_noise == 0) ? 0 : $urandom_range(2 * plant_noise, 0) - plant_noise;
  endfunction

  always @(posedge clk) begin
    int error;
    error = 8 * decision_bias;
    for (int k = 0; k < LANES; k++) begin
      error += int'(dut.corrected_r[k]) - 2 * ideal_second[k];
    end
    ideal_second <= ideal_first;
    ideal_first  <= ideal_now;
    if (emulate_eq) begin
      base_err  <= ERR_IN_W'(err_line[ERR_DELAY-1]);
      err_valid <= 1'b1;
    end
    err_line[0] <= error;
    for (int i = 1; i < ERR_DELAY; i++) err_line[i] <= err_line[i-1];
  end

  // One cycle of each kind of track, with the level the detector decides
  task automatic drive_tone(input int amplitude);
    for (int k = 0; k < LANES; k++) begin
      ideal_now[k] = ((k % 4) < 2) ? amplitude : -amplitude;
      adc[k] = ADC_W'(ideal_now[k] + plant_dc + noise());
    end
    @(negedge clk);
  endtask

  task automatic drive_erased();
    for (int k = 0; k < LANES; k++) begin
      ideal_now[k] = ERASED_LEVEL;
      adc[k] = ADC_W'(ERASED_LEVEL + plant_dc + noise());
    end
    @(negedge clk);
  endtask

  // Data whose ones outnumber its zeros by about one in ten
  task automatic drive_data(input int amplitude);
    for (int k = 0; k < LANES; k++) begin
      ideal_now[k] = ($urandom_range(99, 0) < 55) ? amplitude : -amplitude;
      adc[k] = ADC_W'(ideal_now[k] + plant_dc + noise());
    end
    @(negedge clk);
  endtask

  // Offset and baseline in half LSBs, as the entry edge leaves them
  real entry_offset;
  real entry_baseline;
  real sector_offset;

  task automatic sector_entry(input int amplitude);
    mode = MODE_GAIN_ACQ;
    drive_tone(amplitude);
    entry_offset   = real'(dut.offset_r) / 4096.0;
    entry_baseline = real'(dut.baseline_r) / 4096.0;
  endtask

  task automatic read_sector(input int amplitude, input int gap_cycles);
    sector_entry(amplitude);
    for (int n = 1; n < PREAMBLE_CYCLES; n++) drive_tone(amplitude);
    mode = MODE_TIMING_ACQ;
    for (int n = 0; n < PREAMBLE_CYCLES; n++) drive_tone(amplitude);
    mode = MODE_SYNC_SEARCH;
    for (int n = 0; n < SEARCH_CYCLES; n++) drive_tone(amplitude);
    mode = MODE_DATA;
    for (int n = 0; n < DATA_CYCLES; n++) drive_data(amplitude);
    sector_offset = real'(dut.offset_r) / 4096.0;
    mode = MODE_IDLE;
    for (int n = 0; n < gap_cycles; n++) drive_erased();
  endtask

  // A gate over erased track whose mark search runs until the gate falls
  task automatic read_erased(input int cycles, input int gap_cycles);
    mode = MODE_GAIN_ACQ;
    drive_erased();
    for (int n = 1; n < PREAMBLE_CYCLES; n++) drive_erased();
    mode = MODE_TIMING_ACQ;
    for (int n = 0; n < PREAMBLE_CYCLES; n++) drive_erased();
    mode = MODE_SYNC_SEARCH;
    for (int n = 2 * PREAMBLE_CYCLES; n < cycles; n++) drive_erased();
    mode = MODE_IDLE;
    for (int n = 0; n < gap_cycles; n++) drive_erased();
  endtask

  task automatic plant_start();
    cfg = '{
        trk_sel: 2'd0,
        vga_delay: 4'(DELAY),
        base_shift: 4'd9,
        off_shift: 4'd14,
        gain_win: 2'd1,
        amp_target: 8'd32,
        vga_init: 8'h80
    };
    ta_en = 1'b0;
    hold = 1'b0;
    plant_dc = 0;
    plant_noise = 2;
    decision_bias = 0;
    mode = MODE_IDLE;
    reset_block();
    emulate_eq = 1'b1;
    for (int n = 0; n < 100; n++) drive_erased();
  endtask

  // The next preamble must start from the offset the front end has, which is
  // zero in this plant, whatever the sector before it left
  task automatic check_entry(input string what);
    real residual;
    residual = entry_offset + entry_baseline - 2.0 * real'(plant_dc);
    $display("%s: offset %0.2f, baseline %0.2f, residual %0.2f half LSBs at the entry edge", what,
             entry_offset, entry_baseline, residual);
    check(residual <= 1.0 && residual >= -1.0, $sformatf(
          "%s: residual offset %0.2f half LSBs at the entry edge", what, residual));
  endtask

  // ---------------------------------------------------------------------------
  // TA background with the gate low
  // ---------------------------------------------------------------------------

  // Front-end settings of the directed checks
  localparam fe_cfg_t DIRECTED_CFG = '{
      trk_sel: 2'd0,
      vga_delay: 4'(DELAY),
      base_shift: 4'd6,
      off_shift: 4'd10,
      gain_win: 2'd1,
      amp_target: 8'd30,
      vga_init: 8'h80
  };

  localparam ta_cfg_t TA_CFG_DEFAULT = ta_cfg_t'(23'h321030);
  localparam int ERASED_SUM = 16 * ERASED_LEVEL;
  localparam int GATE_LOW_SETTLE = 1000;
  localparam int GATE_RISE_AFTER = 500;

  task automatic ta_start(input read_mode_e low_mode, input ta_cfg_t setting);
    cfg = DIRECTED_CFG;
    ta_cfg = setting;
    emulate_eq = 1'b0;
    err_valid = 1'b0;
    base_err = '0;
    gain_err = '0;
    hold = 1'b0;
    ta_en = 1'b1;
    mode = low_mode;
    set_all(ERASED_LEVEL);
    reset_block();
  endtask

  // A preamble tone at the gate rise must be measured without the TA flag or
  // guard, and its gain handed to the VGA
  task automatic ta_gate_rise(input string what);
    int expected;
    int vga_start;
    int ta_cycles = 0;
    for (int k = 0; k < LANES; k++) adc[k] = ADC_W'((k % 2 == 0) ? 8 : -8);
    mode = MODE_GAIN_ACQ;
    vga_start = int'(vga);
    expected = log_code(30) - log_code(16 * 8 * 8) + 32 * 6;
    for (int n = 0; n < 8 + 7; n++) begin
      @(negedge clk);
      if (ta) ta_cycles++;
    end
    check(ta_cycles == 0, $sformatf("%s: TA over %0d cycles of the gain window", what, ta_cycles));
    repeat (expected + DELAY + 8) @(negedge clk);
    check(int'(vga) == vga_start + expected, $sformatf(
          "%s: VGA took %0d codes, expected %0d", what, int'(vga) - vga_start, expected));
    mode = MODE_IDLE;
  endtask

  // Erased track with the gate low, then a pop of the erased level's sign
  // decaying over decay cycles. With expect_flag the pop alone crosses the
  // threshold, and o_ta must last until the pop has halved and end within the
  // guard after it is below 1 LSB. Otherwise the flag must not rise. The next
  // gate rise comes GATE_RISE_AFTER cycles after the pop.
  task automatic erased_pop(input read_mode_e low_mode, input ta_cfg_t setting, input real decay,
                            input bit expect_flag);
    string what;
    int rises = 0;
    int rise = -1;
    int fall = -1;
    int below_half;
    int below_one;
    logic ta_before;

    what = $sformatf("pop over erased track in %s, threshold %0d", low_mode.name(),
                     setting.threshold);
    ta_start(low_mode, setting);
    repeat (GATE_LOW_SETTLE) @(negedge clk);
    check(!ta, $sformatf("%s: TA on the erased level before the pop", what));
    check(dut.deviation_r == '0, $sformatf(
          "%s: deviation %0d on the erased level", what, int'(dut.deviation_r)));

    below_half = int'($ceil(decay * $ln(16.0 / 7.5)));
    below_one = int'($ceil(decay * $ln(16.0 / 0.5)));
    ta_before = ta;
    for (int n = 0; n < GATE_RISE_AFTER; n++) begin
      int pop = int'($floor(-16.0 * $exp(-real'(n) / decay) + 0.5));
      set_all(ERASED_LEVEL + pop);
      @(negedge clk);
      if (ta && !ta_before) begin
        rises++;
        rise = n;
      end
      if (!ta && ta_before) fall = n;
      ta_before = ta;
    end
    $display("%s over %0.0f cycles: o_ta %0d to %0d, pop halved at %0d and below 1 LSB at %0d",
             what, decay, rise, fall, below_half, below_one);
    if (expect_flag) begin
      check(rises == 1, $sformatf("%s: TA flag rose %0d times", what, rises));
      check(rise >= 0 && rise <= 16, $sformatf(
            "%s: TA flag rose %0d cycles into the pop", what, rise));
      check(fall >= below_half, $sformatf(
            "%s: o_ta ended at %0d, before the pop had halved at %0d", what, fall, below_half));
      check(fall >= 0 && fall <= below_one + 8 * int'(setting.guard), $sformatf(
            "%s: o_ta ended at %0d, after the pop and the guard", what, fall));
    end else begin
      check(rises == 0, $sformatf("%s: TA flag rose %0d times", what, rises));
    end
    check(!ta, $sformatf("%s: TA at the gate rise", what));
    ta_gate_rise(what);
    ta_en = 1'b0;
  endtask

  // The background is cleared at the entry edge, and the tone that follows
  // the erased level leaves no step in D
  task automatic background_at_entry(input read_mode_e low_mode);
    ta_start(low_mode, TA_CFG_DEFAULT);
    repeat (GATE_LOW_SETTLE) @(negedge clk);
    for (int k = 0; k < LANES; k++) adc[k] = ADC_W'((k % 2 == 0) ? 8 : -8);
    mode = MODE_GAIN_ACQ;
    for (int n = 0; n < 8; n++) begin
      check(dut.deviation_r == '0, $sformatf(
            "deviation %0d at edge %0d of the gate rise from %s", int'(dut.deviation_r), n,
            low_mode.name()));
      @(negedge clk);
      check(dut.background_r == '0, $sformatf(
            "background %0d after the entry edge", dut.background_r));
    end
    mode = MODE_IDLE;
    ta_en = 1'b0;
  endtask

  // Clearing TA_EN clears the background, so the erased level is back in D
  task automatic background_without_ta();
    ta_start(MODE_IDLE, TA_CFG_DEFAULT);
    repeat (GATE_LOW_SETTLE) @(negedge clk);
    check(dut.deviation_r == '0, $sformatf(
          "deviation %0d on the erased level with TA_EN set", int'(dut.deviation_r)));
    ta_en = 1'b0;
    @(negedge clk);
    check(dut.background_r == '0, $sformatf("background %0d with TA_EN low", dut.background_r));
    repeat (100) begin
      @(negedge clk);
      check(dut.deviation_r == DEV_W'(ERASED_SUM), $sformatf(
            "deviation %0d with TA_EN low, erased level %0d", int'(dut.deviation_r), ERASED_SUM));
      check(dut.background_r == '0, $sformatf("background %0d with TA_EN low", dut.background_r));
    end
    ta_en = 1'b1;
    repeat (300) @(negedge clk);
    check(!ta, "TA after TA_EN was set again on the erased level");
    ta_en = 1'b0;
  endtask

  // A write of TA_LP_SHIFT rescales the background at once. D takes the new
  // level in full, which far exceeds its settled range.
  task automatic background_shift_write();
    int background;
    ta_start(MODE_IDLE, '{lp_shift: 3'd7, release_shift: 4'd2, guard: 8'd16, threshold: 8'd48});
    repeat (8000) @(negedge clk);
    ta_cfg.lp_shift = 3'd0;
    background = int'(dut.background_r);
    @(negedge clk);
    check(int'(dut.deviation_r) == ERASED_SUM - (background >>> 3), $sformatf(
          "deviation %0d after a shift write, expected %0d from a background of %0d",
          int'(dut.deviation_r), ERASED_SUM - (background >>> 3), background));
    repeat (400) @(negedge clk);
    ta_en = 1'b0;
  endtask

  // The background cannot reach its limits from the ports, because its level
  // settles at the lane sum and the largest lane sum is below the limit at the
  // largest shift. The unit's and the reference's registers are loaded with
  // a background and a deviation whose sum passes each limit.
  task automatic background_clamp();
    ta_start(MODE_IDLE, '{lp_shift: 3'd0, release_shift: 4'd2, guard: 8'd16, threshold: 8'd48});
    repeat (10) @(negedge clk);
    for (int sign = 1; sign >= -1; sign -= 2) begin
      longint limit;
      limit = (sign > 0) ? (longint'(1) <<< (BACKGROUND_BITS - 1)) - 1
                         : -(longint'(1) <<< (BACKGROUND_BITS - 1));
      dut.background_r = BACKGROUND_BITS'(limit - sign * 100);
      ref_background = limit - sign * 100;
      dut.deviation_r = DEV_W'(sign * 1000);
      ref_deviation = sign * 1000;
      @(negedge clk);
      check(longint'(dut.background_r) == limit, $sformatf(
            "background %0d at a limit of %0d", dut.background_r, limit));
      @(negedge clk);
      check(longint'(dut.deviation_r) == longint'(ERASED_SUM) - (limit >>> 3), $sformatf(
            "deviation %0d with the background at its limit", int'(dut.deviation_r)));
      repeat (20) @(negedge clk);
    end
    ta_en = 1'b0;
  endtask

  initial begin
    int held[$];
    int expected_exponent;
    int gain;
    int vga_before;
    int magnitude;
    int baseline_before;

    cfg = DIRECTED_CFG;
    ta_cfg = '{lp_shift: 3'd3, release_shift: 4'd2, guard: 8'd2, threshold: 8'd32};
    ta_en = 1'b0;
    vga_load = 1'b0;
    hold = 1'b0;
    cont = 1'b1;
    err_valid = 1'b0;
    base_err = '0;
    gain_err = '0;
    mode = MODE_HOLD;
    set_all(0);
    reset_block();

    // Pass-through with the loops frozen: unity gain, three register stages
    check(!valid, "valid right after reset");
    for (int n = 0; n < 200; n++) begin
      int value;
      value = $urandom_range(63, 0) - 32;
      set_all(0);
      adc[n%LANES] = ADC_W'(value);
      held.push_back(value);
      @(negedge clk);
      if (n >= 2) begin
        int old;
        old = held.pop_front();
        check(valid, "valid after fill");
        check(lane((n - 2) % LANES) == 2 * old, $sformatf(
              "pass-through %0d for %0d", lane((n - 2) % LANES), old));
      end
    end
    check(ctle == 4'd6, "CTLE code follows the zone");
    check(vga == 8'h80, "VGA code at its initial value");

    // Gain acquisition on a DC-free pattern of +-8 ADC LSBs
    for (int k = 0; k < LANES; k++) adc[k] = ADC_W'((k % 2 == 0) ? 8 : -8);
    mode = MODE_IDLE;
    repeat (4) @(negedge clk);
    mode = MODE_GAIN_ACQ;
    expected_exponent = log_code(30) - log_code(16 * 8 * 8) + 32 * 6;
    gain = linear_gain(expected_exponent);
    vga_before = int'(vga);
    repeat (8 + 7) @(negedge clk);
    magnitude = (16 * gain + 32) >>> 6;
    check(lane(0) == magnitude, $sformatf(
          "acquired sample %0d, expected %0d (exponent %0d)", lane(0), magnitude, expected_exponent
          ));
    check(lane(1) == -((16 * gain - 32 + 63) >>> 6), $sformatf("negative lane %0d", lane(1)));
    repeat (expected_exponent + DELAY + 8) @(negedge clk);
    check(int'(vga) == vga_before + expected_exponent, $sformatf(
          "VGA took %0d codes, expected %0d", int'(vga) - vga_before, expected_exponent));
    check(lane(0) == 16, $sformatf("digital gain handed back, sample %0d", lane(0)));

    // Slow VGA tracking in the data field
    mode = MODE_DATA;
    vga_before = int'(vga);
    err_valid = 1'b1;
    gain_err = 14'sd1024;
    repeat (40) @(negedge clk);
    check(int'(vga) == vga_before - 10, $sformatf(
          "tracking moved VGA by %0d, expected -10", int'(vga) - vga_before));
    gain_err = '0;

    // A VGA_INIT load wins over a tracking step in the same cycle
    gain_err = 14'sd8191;
    cfg.vga_init = 8'h5A;
    vga_load = 1'b1;
    @(negedge clk);
    vga_load = 1'b0;
    check(vga == 8'h5A, $sformatf("VGA code %02h after a load of 5A", vga));
    gain_err = '0;
    repeat (2) @(negedge clk);
    check(vga == 8'h5A, $sformatf("VGA code %02h moved after the load", vga));
    cfg.vga_init = 8'h80;

    // Baseline loop raises the correction on a positive error, hold freezes it
    set_all(0);
    base_err = 14'sd256;
    repeat (20) @(negedge clk);
    check(lane(0) < 0, $sformatf("baseline correction direction, sample %0d", lane(0)));
    hold = 1'b1;
    repeat (4) @(negedge clk);
    magnitude = lane(0);
    repeat (20) @(negedge clk);
    check(lane(0) == magnitude, "hold froze the baseline loop");
    hold = 1'b0;
    base_err = '0;
    err_valid = 1'b0;

    // Baseline loop takes only valid error words, and only in the data modes.
    // The offset loop keeps moving the samples, so the accumulator is read.
    repeat (4) @(negedge clk);
    baseline_before = int'(dut.baseline_r);
    base_err = 14'sd256;
    repeat (20) @(negedge clk);
    check(int'(dut.baseline_r) == baseline_before, "baseline moved on an error word without valid");
    mode = MODE_TIMING_ACQ;
    err_valid = 1'b1;
    repeat (20) @(negedge clk);
    check(int'(dut.baseline_r) == baseline_before, "baseline moved outside the data modes");
    mode = MODE_DATA;
    base_err = '0;
    err_valid = 1'b0;

    // Offset loop holds with the gate low and removes a DC input after it
    reset_block();
    mode = MODE_IDLE;
    set_all(5);
    repeat (3000) @(negedge clk);
    check(dut.offset_r == '0, $sformatf("offset %0d learned with the gate low", int'(dut.offset_r)
          ));
    check(lane(0) == 10, $sformatf("DC of 5 corrected to %0d with the gate low", lane(0)));
    mode = MODE_TIMING_ACQ;
    repeat (3000) @(negedge clk);
    for (int k = 0; k < LANES; k++) begin
      check((lane(k) >= -1) && (lane(k) <= 1), $sformatf("offset left %0d in lane %0d", lane(k), k
            ));
    end

    // Thermal asperity flag and guard, in a sector mode, where no background
    // takes up the shift
    reset_block();
    mode  = MODE_DATA;
    ta_en = 1'b1;
    set_all(0);
    repeat (10) @(negedge clk);
    check(!ta, "no TA on a quiet input");
    set_all(20);
    repeat (20) @(negedge clk);
    check(ta, "TA flag on a large shift");
    set_all(0);
    repeat (40) @(negedge clk);
    check(!ta, "TA flag and guard ended");

    // Thermal-asperity pops of either sign on a DC-free pattern
    for (int sign = 1; sign >= -1; sign -= 2) begin
      ta_pop(sign * 24.0, 80.0);
    end

    // No gain is loaded from a preamble measured under the TA flag
    reset_block();
    ta_en = 1'b1;
    mode  = MODE_IDLE;
    set_all(20);
    repeat (30) @(negedge clk);
    check(ta, "TA flag before the preamble");
    for (int k = 0; k < LANES; k++) adc[k] = ADC_W'((k % 2 == 0) ? 8 : -8);
    vga_before = int'(vga);
    mode = MODE_GAIN_ACQ;
    repeat (8 + 7) @(negedge clk);
    check(ta, "TA guard over the preamble");
    check(dut.exponent_r == '0, $sformatf(
          "gain exponent %0d loaded under the TA flag", int'(dut.exponent_r)));
    repeat (8 * POP_GUARD + 40) @(negedge clk);
    check(!ta, "TA guard ended");
    check(int'(vga) == vga_before, $sformatf(
          "VGA code moved by %0d after a preamble under the TA", int'(vga) - vga_before));
    mode = MODE_IDLE;
    ta_en = 1'b0;

    // TA background with the gate low
    erased_pop(MODE_IDLE, TA_CFG_DEFAULT, 80.0, 1'b0);
    erased_pop(MODE_HOLD, TA_CFG_DEFAULT, 80.0, 1'b0);
    for (int decay = 40; decay <= 160; decay *= 2) begin
      erased_pop(MODE_IDLE, '{lp_shift: 3'd3, release_shift: 4'd2, guard: 8'd16, threshold: 8'd16},
                 real'(decay), 1'b1);
      erased_pop(MODE_HOLD, '{lp_shift: 3'd3, release_shift: 4'd2, guard: 8'd16, threshold: 8'd16},
                 real'(decay), 1'b1);
    end
    background_at_entry(MODE_IDLE);
    background_at_entry(MODE_HOLD);
    background_without_ta();
    background_shift_write();
    background_clamp();

    cfg.off_shift = 4'd10;
    ta_cfg = '{lp_shift: 3'd3, release_shift: 4'd2, guard: 8'd2, threshold: 8'd32};

    // Reset in mid-traffic and a check in the first cycle after it
    mode = MODE_DATA;
    set_all(3);
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    check(!valid && (vga == 8'h80) && !ta, "outputs at reset values after reset");

    // Acquired gain over every fraction of the exponent table
    ta_en = 1'b0;
    for (int f = 0; f < 32; f++) begin
      int target;
      int level;
      target = SWEEP_TARGET[f];
      level = SWEEP_LEVEL[f];
      cfg.amp_target = 8'(target);
      reset_block();
      for (int k = 0; k < LANES; k++) adc[k] = ADC_W'((k % 2 == 0) ? level : -level);
      mode = MODE_IDLE;
      repeat (4) @(negedge clk);
      mode = MODE_GAIN_ACQ;
      expected_exponent = log_code(target) - log_code(16 * level * 8) + 32 * 6;
      check((expected_exponent & 31) == f, $sformatf(
            "sweep case %0d has fraction %0d", f, expected_exponent & 31));
      gain = linear_gain(expected_exponent);
      repeat (8 + 7) @(negedge clk);
      magnitude = (2 * level * gain + 32) >>> 6;
      check(lane(0) == magnitude, $sformatf(
            "sweep %0d: acquired sample %0d, expected %0d (exponent %0d)",
            f,
            lane(
                0
            ),
            magnitude,
            expected_exponent
            ));
    end

    // Loops driven into their limits. The offset loop learns in timing
    // acquisition, the baseline loop in the data field.
    reset_block();
    ta_en = 1'b0;
    err_valid = 1'b0;
    cfg.off_shift = 4'd8;
    cfg.base_shift = 4'd0;
    mode = MODE_TIMING_ACQ;
    set_all(31);
    repeat (400) @(negedge clk);
    check(int'(dut.offset_r >>> LOOP_FRAC) >= 60, $sformatf(
          "offset %0d on a DC of 31", int'(dut.offset_r >>> LOOP_FRAC)));
    mode = MODE_DATA;
    err_valid = 1'b1;
    base_err = 14'sd8191;
    repeat (3) @(negedge clk);
    check(dut.baseline_r == dut.LOOP_MAX, "baseline held at its upper limit");
    check(dut.correction_r == 8'sd127, "correction held at its upper limit");
    mode = MODE_TIMING_ACQ;
    set_all(-32);
    repeat (400) @(negedge clk);
    check(dut.offset_r == dut.LOOP_MIN, "offset held at its lower limit");
    mode = MODE_DATA;
    base_err = -14'sd8192;
    repeat (3) @(negedge clk);
    check(dut.baseline_r == dut.LOOP_MIN, "baseline held at its lower limit");
    check(dut.correction_r == -8'sd128, "correction held at its lower limit");
    mode = MODE_TIMING_ACQ;
    set_all(31);
    repeat (400) @(negedge clk);
    check(dut.offset_r == dut.LOOP_MAX, "offset held at its upper limit");
    err_valid = 1'b0;
    base_err  = '0;

    // TA low-pass at both limits. The baseline jumps to the far end of its
    // range before the offset can follow, and the hold keeps the loop
    // correction there.
    for (int sign = 1; sign >= -1; sign -= 2) begin
      reset_block();
      mode = MODE_DATA;
      set_all((sign > 0) ? -32 : 31);
      repeat (400) @(negedge clk);
      err_valid = 1'b1;
      base_err  = (sign > 0) ? -14'sd8192 : 14'sd8191;
      repeat (2) @(negedge clk);
      hold      = 1'b1;
      err_valid = 1'b0;
      base_err  = '0;
      @(negedge clk);
      check(dut.loop_correction_r == ((sign > 0) ? -8'sd128 : 8'sd127), $sformatf(
            "loop correction %0d short of its limit", int'(dut.loop_correction_r)));
      ta_cfg = '{lp_shift: 3'd7, release_shift: 4'd2, guard: 8'd2, threshold: 8'd32};
      ta_en  = 1'b1;
      set_all((sign > 0) ? 31 : -32);
      repeat (1200) @(negedge clk);
      check(dut.lowpass_r == ((sign > 0) ? dut.LP_MAX : dut.LP_MIN), $sformatf(
            "TA low-pass %0d short of its limit", int'(dut.lowpass_r)));
      ta_en = 1'b0;
      hold  = 1'b0;
    end
    ta_cfg = '{lp_shift: 3'd3, release_shift: 4'd2, guard: 8'd2, threshold: 8'd32};

    // VGA tracking stops at both ends of the code
    reset_block();
    cfg.off_shift  = 4'd10;
    cfg.base_shift = 4'd6;
    set_all(0);
    mode = MODE_DATA;
    err_valid = 1'b1;
    gain_err = -14'sd8192;
    repeat (300) @(negedge clk);
    check(vga == 8'hff, $sformatf("VGA code %0h held at its top", vga));
    gain_err = 14'sd8191;
    repeat (300) @(negedge clk);
    check(vga == 8'h00, $sformatf("VGA code %0h held at its bottom", vga));
    gain_err  = '0;
    err_valid = 1'b0;

    // A gain loss handed back with the VGA code already at zero
    for (int k = 0; k < LANES; k++) adc[k] = ADC_W'((k % 2 == 0) ? 31 : -31);
    cfg.amp_target = 8'd8;
    mode = MODE_IDLE;
    repeat (4) @(negedge clk);
    mode = MODE_GAIN_ACQ;
    repeat (8 + 7 + 128 + DELAY) @(negedge clk);
    check(vga == 8'h00, $sformatf("VGA code %0h left zero on a handback", vga));
    mode = MODE_IDLE;

    // Offset after an unwritten sector read over erased track
    plant_start();
    read_sector(16, 30);
    read_erased(37072 / 8, 50);
    read_sector(16, 30);
    check_entry("after an erased read");
    sector_entry(16);
    mode = MODE_IDLE;
    for (int n = 0; n < 30; n++) drive_erased();
    check_entry("second sector after an erased read");

    // Offset over forty reads of one sector
    plant_start();
    for (int r = 0; r < 40; r++) begin
      read_sector(16, 1514);
      if (r % 8 == 7) check_entry($sformatf("read %0d of one sector", r + 2));
    end

    // Offset after a failed read on a weak head whose decisions are wrong
    plant_start();
    decision_bias = 8;
    read_sector(5, 60);
    decision_bias = 0;
    read_sector(16, 60);
    check_entry("after a failed read on a weak head");
    read_sector(16, 60);
    check_entry("second sector after a failed read on a weak head");

    // The carried offset follows a front-end offset over the preambles of
    // found sectors, and an erased read and a failed read leave it as it was
    plant_start();
    cfg.off_shift = 4'd8;
    plant_dc = 2;
    for (int r = 0; r < 12; r++) read_sector(14, 30);
    begin
      real carried;
      read_sector(14, 30);
      check_entry("offset learned over twelve found sectors");
      carried = sector_offset;
      read_erased(37072 / 8, 50);
      sector_entry(16);
      check(entry_offset == carried, $sformatf(
            "entry offset %0.4f after an erased read, carried %0.4f", entry_offset, carried));
      mode = MODE_IDLE;
      for (int n = 0; n < 30; n++) drive_erased();

      // A failed read whose mark was found commits its own preamble only
      decision_bias = 8;
      read_sector(5, 60);
      decision_bias = 0;
      sector_entry(16);
      check(entry_offset - carried <= 0.5 && carried - entry_offset <= 0.5, $sformatf(
            "entry offset %0.4f after a failed read, carried %0.4f", entry_offset, carried));
      mode = MODE_IDLE;
      for (int n = 0; n < 30; n++) drive_erased();
    end

    // Only the preamble's words enter the offset loop. A DC-free tone behind
    // erased track leaves the offset where it was at the entry edge.
    plant_start();
    plant_noise = 0;
    sector_entry(16);
    for (int n = 1; n < PREAMBLE_CYCLES; n++) drive_tone(16);
    mode = MODE_TIMING_ACQ;
    for (int n = 0; n < PREAMBLE_CYCLES; n++) drive_tone(16);
    mode = MODE_HOLD;
    for (int n = 0; n < 4; n++) drive_tone(16);
    check(real'(dut.offset_r) / 4096.0 == entry_offset, $sformatf(
          "offset moved from %0.4f to %0.4f over a DC-free preamble behind erased track",
          entry_offset, real'(dut.offset_r) / 4096.0));
    emulate_eq = 1'b0;
    err_valid  = 1'b0;
    base_err   = '0;

    // Gain window over erased track before the preamble
    for (int win = 0; win < 4; win++) begin
      int level;
      int window;
      real error_db;
      level = 10;
      window = 4 << win;
      plant_start();
      plant_noise = 0;
      emulate_eq = 1'b0;
      err_valid = 1'b0;
      base_err = '0;
      cfg.gain_win = 2'(win);
      cfg.amp_target = 8'd21;
      for (int n = 0; n < 8; n++) drive_erased();
      mode = MODE_GAIN_ACQ;
      for (int n = 0; n < window + 6; n++) drive_tone(level);
      expected_exponent = log_code(21) - log_code(window * LANES * 2 * level) + 32 * (5 + win);
      error_db = real'(int'(dut.exponent_r) - expected_exponent) / 32.0 * 6.0206;
      $display("window %0d after erased track: sum %0d, exponent %0d, expected %0d, %0.2f dB",
               window, int'(dut.amplitude_r), int'(dut.exponent_r), expected_exponent, error_db);
      check(int'(dut.exponent_r) == expected_exponent, $sformatf(
            "gain window of %0d: exponent %0d, expected %0d from the preamble alone",
            window, int'(dut.exponent_r), expected_exponent));
      mode = MODE_IDLE;
    end

    check(cont_changes > 100, $sformatf("continuation flag changed only %0d times", cont_changes));
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("PASS fe_directed");
    $finish;
  end

endmodule
