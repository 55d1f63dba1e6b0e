// =============================================================================
// tb_flw_eq.sv : random-word bench for flw_eq with fixed taps
// =============================================================================

module tb_flw_eq;

  import flw_pkg::*;
  import flw_eq_pkg::*;

  localparam int WORDS = 4000;
  localparam int LATENCY = 6;
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n;
  itr_word_t word;
  eq_set_t taps;
  target_t target;
  logic load_taps;
  logic load_target;
  data_mark_t data_mark;
  eq_word_t out_word;
  timing_feedback_t feedback;
  logic err_valid;
  logic signed [ERR_SUM_W-1:0] base_err;
  logic signed [ERR_SUM_W-1:0] gain_err;
  eq_set_t active_taps;
  target_t active_target;
  target_t capture_target;
  logic [MSE_W-1:0] mse;
  logic mse_valid;
  target_t target_snap;

  always #1 clk = !clk;

  flw_eq dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_word          (word),
      .i_bank_taps     (taps),
      .i_bank_target   (target),
      .i_load_taps     (load_taps),
      .i_load_target   (load_target),
      .i_lms_en        (1'b0),
      .i_cfg           ('0),
      .i_hold          (1'b0),
      .i_avg_hold      (1'b0),
      .i_data_mark     (data_mark),
      .o_word          (out_word),
      .o_feedback      (feedback),
      .o_err_valid     (err_valid),
      .o_base_err      (base_err),
      .o_gain_err      (gain_err),
      .o_taps          (active_taps),
      .o_target        (active_target),
      .o_capture_target(capture_target),
      .o_mse           (mse),
      .o_mse_valid     (mse_valid),
      .o_target_snap   (target_snap),
      .o_set_changed   ()
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  int samples[$];
  int levels [$];

  typedef struct {
    int q[LANES];
    int y[LANES];
    int ideal[LANES];
    bit b[LANES];
    target_t target;
  } expect_t;

  expect_t expected[$];
  int mse_seen = 0;
  int errors = 0;

  function automatic int clamp(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int floor_div(input int value, input int divisor);
    return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  function automatic void model_word(input itr_word_t in);
    expect_t e;
    int g1;
    int g2;
    g1 = int'($signed(target.g1));
    g2 = int'($signed(target.g2));
    for (int k = 0; k < LANES; k++) begin
      int acc;
      int n;
      samples.push_back(int'($signed(in.sample[k])));
      n   = samples.size() - 1;
      acc = 0;
      for (int i = 0; i < FIR_TAPS; i++) begin
        if (n - i >= 0) acc += int'($signed(taps.tap[i])) * samples[n-i];
      end
      e.y[k] = clamp(floor_div(acc + 32, 64), -512, 511);
      e.q[k] = clamp(floor_div(e.y[k] + 2, 4), -32, 31);
      begin
        int a1;
        int a2;
        a1 = levels[levels.size()-1];
        a2 = levels[levels.size()-2];
        e.b[k] = e.y[k] >= g1 * a1 + g2 * a2;
        levels.push_back(e.b[k] ? 1 : -1);
        e.ideal[k] = 32 * levels[levels.size()-1] + g1 * a1 + g2 * a2;
      end
    end
    e.target = target;
    expected.push_back(e);
  endfunction

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // Data-field marks, as the capture side returns them
  // ===========================================================================

  // Data word m of a field starting at stream sample first_sample completes
  // with the stream word after the one holding its first bit
  int stream_words = 0;
  int field_first_sample = -1;
  int field_words = 0;
  data_mark_t mark_pipe[2];
  int field_squares[$];

  function automatic data_mark_t mark_of(input int s);
    data_mark_t mark;
    int m;
    mark = '0;
    mark.offset = 3'(field_first_sample % LANES);
    if (field_first_sample < 0) return mark;
    m = s - 1 - field_first_sample / LANES;
    if (m >= 0 && m < field_words) begin
      mark.emit  = 1'b1;
      mark.first = (m == 0);
      mark.last  = (m == field_words - 1);
    end
    return mark;
  endfunction

  always @(negedge clk) begin
    data_mark = mark_pipe[1];
    mark_pipe[1] = mark_pipe[0];
    mark_pipe[0] = '0;
    if (rst_n && out_word.valid) begin
      mark_pipe[0] = mark_of(stream_words);
      stream_words++;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  expect_t checked[$];
  int square_of[$];
  target_t capture_expect[$];

  always @(negedge clk) begin
    if (rst_n && err_valid) begin
      expect_t last;
      int base;
      int gain;
      if (checked.size() == 0) $fatal(1, "error sums with no word before them");
      last = checked.pop_front();
      base = 0;
      gain = 0;
      for (int k = 0; k < LANES; k++) begin
        int error;
        error = last.y[k] - last.ideal[k];
        base += error;
        gain += (last.ideal[k] > 0) ? error : (last.ideal[k] < 0) ? -error : 0;
      end
      if ((int'(base_err) != clamp(
              base, -8192, 8191
          )) || (int'(gain_err) != clamp(
              gain, -8192, 8191
          ))) begin
        errors++;
        $display("error sums %0d/%0d %0d/%0d", base_err, base, gain_err, gain);
      end
    end

    if (rst_n && capture_expect.size() != 0) begin
      if (capture_target != capture_expect.pop_front()) begin
        errors++;
        $display("capture target %h", capture_target);
      end
    end

    if (rst_n && out_word.valid) begin
      expect_t e;
      if (expected.size() == 0) $fatal(1, "output word with none expected");
      e = expected.pop_front();
      for (int k = 0; k < LANES; k++) begin
        int error;
        if ((int'($signed(
                out_word.sample[k]
            )) != e.q[k]) || (out_word.decision[k] != e.b[k]) || (int'($signed(
                feedback.sample[k]
            )) != e.y[k]) || (int'($signed(
                feedback.ideal[k]
            )) != e.ideal[k])) begin
          errors++;
          if (errors < 10) begin
            $display("lane %0d: q %0d/%0d b %0d/%0d y %0d/%0d ideal %0d/%0d", k,
                     $signed(out_word.sample[k]), e.q[k], out_word.decision[k], e.b[k],
                     $signed(feedback.sample[k]), e.y[k], $signed(feedback.ideal[k]), e.ideal[k]);
          end
        end
        error = e.y[k] - e.ideal[k];
        square_of.push_back(clamp((error < 0) ? -error : error, 0, 127) ** 2);
      end
      capture_expect.push_back(e.target);
      checked.push_back(e);
    end

    if (rst_n && mse_valid) begin
      longint sum;
      int first;
      sum   = 0;
      first = field_first_sample;
      for (int n = first; n < first + LANES * field_words; n++) sum += square_of[n];
      mse_seen++;
      if ((longint'(mse) != sum) || (target_snap != target)) begin
        errors++;
        $display("mse %0d/%0d snapshot %h/%h", mse, sum, target_snap, target);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive(input int count, input int valid_percent);
    for (int w = 0; w < count; w++) begin
      itr_word_t next;
      next.valid = ($urandom_range(99, 0) < valid_percent);
      for (int k = 0; k < LANES; k++) next.sample[k] = ITR_W'($urandom_range(255, 0));
      @(negedge clk);
      word = next;
      if (next.valid) model_word(next);
    end
    @(negedge clk);
    word = '0;
  endtask

  task automatic load();
    @(negedge clk);
    load_taps   = 1'b1;
    load_target = 1'b1;
    @(negedge clk);
    load_taps   = 1'b0;
    load_target = 1'b0;
  endtask

  // Data field of the given length from a random lane of the next stream words
  task automatic data_field(input int words, input int valid_percent);
    repeat (LATENCY + 6) @(negedge clk);
    field_first_sample = LANES * (stream_words + 2) + int'($urandom_range(LANES - 1, 0));
    field_words = words;
    drive((words + 4) * 100 / valid_percent + 40, valid_percent);
    repeat (LATENCY + 6) @(negedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    word = '0;
    load_taps = 1'b0;
    load_target = 1'b0;
    for (int i = 0; i < FIR_TAPS; i++) taps.tap[i] = TAP_W'($urandom_range(255, 0) >> 2);
    taps.tap[6] = TAP_W'(64);
    target.g1   = TARGET_W'($urandom_range(80, 0) - 40);
    target.g2   = TARGET_W'($urandom_range(40, 0) - 20);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    load();
    if ((active_taps != taps) || (active_target != target)) $fatal(1, "loaded set not active");
    levels.push_back(-1);
    levels.push_back(-1);

    drive(20, 90);
    data_field(WORDS / 2, 88);
    if (mse_seen != 1) $fatal(1, "no squared-error strobe at the end of the data field");

    // Extreme taps and back-to-back words
    for (int i = 0; i < FIR_TAPS; i++) taps.tap[i] = TAP_W'($urandom_range(1, 0) ? 127 : 128);
    target.g1 = TARGET_W'($urandom_range(255, 0));
    load();
    data_field(WORDS / 2, 100);
    if (mse_seen != 2) $fatal(1, "no squared-error strobe at the end of the second field");
    repeat (LATENCY + 4) @(negedge clk);

    if (expected.size() != 0) $fatal(1, "%0d words never left the equalizer", expected.size());
    if (checked.size() != 0) $fatal(1, "%0d words without error sums", checked.size());
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS eq_directed");
    $finish;
  end

endmodule
