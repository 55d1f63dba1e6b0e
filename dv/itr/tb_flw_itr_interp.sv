// =============================================================================
// tb_flw_itr_interp.sv : interpolator arithmetic and passband error
// =============================================================================

module tb_flw_itr_interp;

  import flw_pkg::*;
  import flw_itr_pkg::*;
  import flw_farrow_pkg::*;

  localparam real AMPLITUDE = 100.0;
  localparam real TWO_PI = 6.283185307179586;
  localparam int WORDS = 3000;
  localparam int NOISE_WORDS = 4000;
  localparam int LATENCY = 3;  // input cycles from the select to the output
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int FIRST_BASE = -2;
  localparam int BASES = 10;

  // Worst error of the rounded table at each tone, plus 0.02 for the 8-bit
  // input and output and the floors of the datapath
  localparam int TONES = 6;
  localparam real FREQUENCY[TONES] = '{0.10, 0.20, 0.30, 0.35, 0.40, 0.4375};
  localparam real TABLE_ERROR[TONES] = '{0.006, 0.019, 0.020, 0.032, 0.028, 0.038};
  localparam real DATAPATH_ERROR = 0.02;

  logic clk = 1'b0;
  logic rst_n;
  logic [LANES-1:0][FE_W-1:0] sample;
  logic valid;
  logic [COUNT_W-1:0] count;
  logic [LANES-1:0][SEL_W-1:0] select;
  logic [LANES-1:0][MU_W-1:0] mu;
  logic [COUNT_W-1:0] out_count;
  logic [LANES-1:0][ITR_W-1:0] out_sample;

  always #1 clk = !clk;

  flw_itr_interp dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sample(sample),
      .i_valid (valid),
      .i_count (count),
      .i_select(select),
      .i_mu    (mu),
      .o_count (out_count),
      .o_sample(out_sample)
  );

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Reference: the arithmetic of the Farrow section, tap by tap
  // ---------------------------------------------------------------------------

  function automatic int floor_div(input longint value, input longint divisor);
    longint quotient;
    quotient = value / divisor;
    if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) quotient--;
    return int'(quotient);
  endfunction

  function automatic int reference(input int taps[FARROW_TAPS], input int fraction);
    int v[FARROW_ORDER+1];
    int t;
    int u;
    int rounded;
    for (int j = 0; j <= FARROW_ORDER; j++) begin
      longint sum;
      sum = 0;
      for (int i = 0; i < FARROW_TAPS; i++) sum += longint'(FARROW_COEF[j][i]) * taps[i];
      v[j] = floor_div(sum + 16, 32);
    end
    t = fraction - 128;
    u = v[FARROW_ORDER];
    for (int j = FARROW_ORDER - 1; j >= 0; j--) u = v[j] + floor_div(longint'(u) * t, 256);
    rounded = floor_div(u + 4, 8);
    if (rounded > 127) return 127;
    if (rounded < -128) return -128;
    return rounded;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  typedef struct {
    int  count;
    int  value[LANES];
    real ideal[LANES];
  } expected_t;

  int words[$][LANES];
  expected_t expected[$];
  bit word_valid_history[$];
  int mismatches = 0;
  int outputs_checked = 0;
  bit base_seen[BASES];

  // Drives word n with the positions of word n - 2 and returns what the
  // interpolator must give for them
  task automatic drive(input int n, input real frequency, input real phase, input bit noise,
                       output expected_t want);
    int lanes;
    bit word_valid;
    word_valid = ($urandom_range(15, 0) != 0);
    lanes = $urandom_range(LANES, 0);
    for (int k = 0; k < LANES; k++) begin
      if (noise) begin
        words[n][k] = $urandom_range(255, 0) - 128;
      end else begin
        words[n][k] =
            int'($floor(AMPLITUDE * $cos(TWO_PI * (frequency * real'(8 * n + k) + phase)) + 0.5));
      end
      sample[k] = FE_W'(words[n][k]);
    end
    valid = word_valid;
    count = COUNT_W'(lanes);
    want.count = 0;
    for (int k = 0; k < LANES; k++) begin
      want.value[k] = 0;
      want.ideal[k] = 0.0;
      mu[k] = MU_W'($urandom_range(255, 0));
      if (k < lanes) begin
        int base;
        int taps [FARROW_TAPS];
        base = $urandom_range(BASES - 1, 0) + FIRST_BASE;
        base_seen[base-FIRST_BASE] = 1'b1;
        select[k] = SEL_W'(base - FIRST_BASE);
        for (int i = 0; i < FARROW_TAPS; i++) begin
          int index;
          index   = 8 * (n - 2) + base + FARROW_FIRST_TAP + i;
          taps[i] = (n >= 3) ? words[index/8][index%8] : 0;
        end
        want.value[k] = reference(taps, int'(mu[k]));
        want.ideal[k] = AMPLITUDE *
            $cos(TWO_PI * (frequency * (real'(8 * (n - 2) + base) + real'(mu[k]) / 256.0) + phase));
      end else begin
        select[k] = SEL_W'($urandom_range(15, BASES));
      end
    end
    want.count = lanes;
  endtask

  // Compares the outputs of the positions driven LATENCY cycles ago
  task automatic check(input int n, input bit measure, inout real worst, inout real square,
                       inout int measured);
    expected_t want;
    bit words_valid;
    if (n < LATENCY + 3) return;
    want = expected[n-LATENCY];
    words_valid = word_valid_history[n-LATENCY-3] && word_valid_history[n-LATENCY-2]
        && word_valid_history[n-LATENCY-1];
    if (!words_valid) want.count = 0;
    if (int'(out_count) != want.count) begin
      mismatches++;
      if (mismatches <= 10) $error("word %0d: count %0d, expected %0d", n, out_count, want.count);
    end
    for (int k = 0; k < want.count; k++) begin
      outputs_checked++;
      if (int'($signed(out_sample[k])) != want.value[k]) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("word %0d lane %0d: %0d, expected %0d", n, k, $signed(out_sample[k]),
                 want.value[k]);
        end
      end
      if (measure) begin
        real error;
        error = (real'($signed(out_sample[k])) - want.ideal[k]) / AMPLITUDE;
        if (error < 0.0) error = -error;
        if (error > worst) worst = error;
        square += error * error;
        measured++;
      end
    end
  endtask

  task automatic run(input int length, input real frequency, input bit noise, output real worst,
                     output real rms);
    real phase;
    real square;
    int  measured;
    phase = real'($urandom_range(999, 0)) / 1000.0;
    worst = 0.0;
    square = 0.0;
    measured = 0;
    words.delete();
    expected.delete();
    word_valid_history.delete();
    for (int n = 0; n < length + LATENCY + 1; n++) begin
      expected_t want;
      words.push_back('{default: 0});
      drive(n, frequency, phase, noise, want);
      expected.push_back(want);
      word_valid_history.push_back(valid);
      @(negedge clk);
      check(n, !noise, worst, square, measured);
    end
    rms = (measured > 0) ? $sqrt(square / real'(measured)) : 0.0;
  endtask

  initial begin
    bit passed;
    passed = 1'b1;
    rst_n = 1'b0;
    sample = '0;
    valid = 1'b0;
    count = '0;
    select = '0;
    mu = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int tone = 0; tone < TONES; tone++) begin
      real worst;
      real rms;
      real limit;
      limit = TABLE_ERROR[tone] + DATAPATH_ERROR;
      run(WORDS, FREQUENCY[tone], 1'b0, worst, rms);
      $display("tone %.4f fs: worst error %.4f, rms %.4f of the amplitude (limit %.3f)",
               FREQUENCY[tone], worst, rms, limit);
      if (worst > limit) passed = 1'b0;
    end

    // Full-range noise reaches the saturation of the output
    begin
      real worst;
      real rms;
      run(NOISE_WORDS, 0.0, 1'b1, worst, rms);
    end

    for (int b = 0; b < BASES; b++) begin
      if (!base_seen[b]) $fatal(1, "base sample %0d never selected", b + FIRST_BASE);
    end
    $display("%0d outputs compared with the reference, %0d mismatches", outputs_checked,
             mismatches);
    if (outputs_checked == 0) $fatal(1, "no output compared");
    if (mismatches != 0) $fatal(1, "interpolator differs from the reference");
    if (!passed) $fatal(1, "interpolator error above its limit");
    $display("PASS itr_interp_band");
    $finish;
  end

endmodule
