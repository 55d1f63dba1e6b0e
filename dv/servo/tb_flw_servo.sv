// =============================================================================
// tb_flw_servo.sv : servo demodulator unit testbench
// =============================================================================

module tb_flw_servo;

  timeunit 1ns; timeprecision 1ps;

  import flw_pkg::*;
  import flw_regs_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned EPISODES_DEFAULT = 60;

  // Servo format, in servo bits from the first preamble bit
  localparam int unsigned PREAMBLE_LEN = 64;
  localparam int unsigned MARK_END_BIT = 79;
  localparam int unsigned BURST_A_BIT = 136;
  localparam int unsigned BURST_STRIDE = 40;
  localparam int unsigned BURST_TONE = 32;
  localparam int unsigned WEDGE_BITS_TOTAL = BURST_A_BIT + 4 * BURST_STRIDE;
  localparam logic [15:0] MARK = 16'hE2B4;

  // Channel
  localparam real PW50_SAMPLES = 2.0;  // PW50/T = 1.0 at two samples per bit
  localparam real LEVEL = 18.0;  // ADC LSBs of the data-field amplitude
  localparam real NOISE_MAX = 1.5;

  // Checks
  localparam real AMPLITUDE_SCALE = 26.348;  // CORDIC gain * 256 / 16
  localparam real BURST_TOL_REL = 0.01;
  localparam real BURST_TOL_ABS = 200.0;
  localparam real PES_TOL = 0.005;
  localparam int unsigned LATENCY_BURST = 20;
  localparam int unsigned LATENCY_MISS = 4;
  localparam int unsigned SEARCH_LAST_WORD = 24;
  localparam real TIE_MARGIN = 0.2;

  typedef enum int {
    EP_NORMAL,
    EP_MARK_TOL,
    EP_MARK_BAD,
    EP_GATE_DROP,
    EP_NO_WEDGE,
    EP_RESET_MID,
    EP_RESET_EDGE,
    EP_MUTE
  } episode_e;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 servo_gate;
  logic          [LANES-1:0][ADC_W-1:0] adc;
  logic          [     31:0]            cfg;
  logic                                 valid;
  servo_result_t                        result;

  always #1.25 clk = !clk;

  flw_servo u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_servo_gate(servo_gate),
      .i_adc       (adc),
      .i_cfg       (cfg),
      .o_valid     (valid),
      .o_result    (result)
  );

  int unsigned cycle = 0;
  logic in_reset = 1'b1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset <= !rst_n;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // Outputs are cleared in the cycle after a reset edge
  always @(negedge clk) begin
    if (in_reset && (valid || result != '0)) begin
      failures++;
      $error("outputs not cleared by reset");
    end
  end

  // ===========================================================================
  // Channel model
  // ===========================================================================

  // Abramowitz and Stegun 7.1.26, error below 1.5e-7
  function automatic real erf(input real x);
    real t, y, ax;
    ax = (x < 0.0) ? -x : x;
    t = 1.0 / (1.0 + 0.3275911 * ax);
    y = 1.0 - (((((1.061405429 * t - 1.453152027) * t) + 1.421413741) * t - 0.284496736) * t
               + 0.254829592) * t * $exp(-ax * ax);
    return (x < 0.0) ? -y : y;
  endfunction

  // Response to a magnetization step from 0 to 1 at time 0
  function automatic real step(input real t);
    return 0.5 * (1.0 + erf(2.0 * $sqrt($ln(2.0)) * t / PW50_SAMPLES));
  endfunction

  function automatic real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return $urandom % limit;
  endfunction

  // Bits of one episode: level[k] is the read-back level of bit k, which
  // occupies samples [origin + 2k, origin + 2k + 2)
  real levels[$];
  int sample_values[$];

  task automatic render(input real origin, input real sigma, input int unsigned samples);
    sample_values.delete();
    for (int n = 0; n < samples; n++) begin
      real value;
      int first_bit, last_bit;
      value = 0.0;
      first_bit = int'($floor((real'(n) - origin - 12.0) / 2.0));
      last_bit = int'($ceil((real'(n) - origin + 12.0) / 2.0));
      for (int k = first_bit; k <= last_bit; k++) begin
        real lvl;
        real t0;
        if (k < 0) lvl = levels[0];
        else if (k >= levels.size()) lvl = levels[levels.size()-1];
        else lvl = levels[k];
        t0 = origin + 2.0 * real'(k);
        value += lvl * (step(real'(n) - t0) - step(real'(n) - t0 - 2.0));
      end
      value = LEVEL * value + sigma * gaussian();
      value = $floor(value + 0.5);
      if (value > 31.0) value = 31.0;
      if (value < -32.0) value = -32.0;
      sample_values.push_back(int'(value));
    end
  endtask

  // ===========================================================================
  // Wedge contents
  // ===========================================================================

  function automatic void push_bit(input bit value, input real gain);
    levels.push_back(gain * (value ? 1.0 : -1.0));
  endfunction

  function automatic void push_manchester(input int unsigned value, input int unsigned width);
    for (int i = int'(width) - 1; i >= 0; i--) begin
      push_bit(value[i], 1.0);
      push_bit(!value[i], 1.0);
    end
  endfunction

  // Written servo bits of the wedge, for the bench's own mark search
  bit wedge_bits[$];

  // ===========================================================================
  // Expected results
  // ===========================================================================

  typedef struct {
    episode_e    kind;
    bit          expect_result;
    bit          am_missed;
    int unsigned track;
    int unsigned wedge;
    real         x;
    real         dft[2][4];      // two candidate windows near a sample tie
    int          valid_word[2];  // accepted o_valid cycles, in words after the rise
    int unsigned am_tol;
  } expect_t;

  int  failures = 0;
  real worst_pes = 0.0;
  real worst_burst = 0.0;
  real sum_sq_pes_true = 0.0;
  int  results_checked = 0;
  int  offset_results = 0;
  int  mute_count = 0;
  int  saturated = 0;

  function automatic void fail(input string text);
    failures++;
    $error("%s", text);
  endfunction

  // Tone-bin magnitude over 48 samples from first_sample, in unit weights
  function automatic real bench_dft(input int first_sample, input int rise_sample);
    real re, im;
    re = 0.0;
    im = 0.0;
    for (int n = first_sample; n < first_sample + 48; n++) begin
      real angle;
      angle = 6.283185307179586 * real'(n - rise_sample) / 8.0;
      re += real'(sample_values[n]) * $cos(angle);
      im += real'(sample_values[n]) * $sin(angle);
    end
    return $sqrt(re * re + im * im);
  endfunction

  function automatic int round_half_up(input real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic void check_result(input expect_t exp, input int word_seen);
    servo_result_t r;
    r = result;
    results_checked++;
    if (!exp.expect_result) begin
      fail($sformatf("%s: unexpected o_valid at word %0d", exp.kind.name(), word_seen));
      return;
    end
    if (word_seen != exp.valid_word[0] && word_seen != exp.valid_word[1]) begin
      fail($sformatf(
           "%s: o_valid at word %0d, expected %0d or %0d",
           exp.kind.name(),
           word_seen,
           exp.valid_word[0],
           exp.valid_word[1]
           ));
    end
    if (r.am_missed != exp.am_missed) begin
      fail($sformatf("%s: am_missed %0b, expected %0b", exp.kind.name(), r.am_missed, exp.am_missed
           ));
      return;
    end
    if (exp.am_missed) begin
      if (r.track != 0 || r.wedge != 0 || r.burst != '0 || r.pes != 0) begin
        fail($sformatf("%s: missed mark with nonzero fields", exp.kind.name()));
      end
      return;
    end
    if (r.track != exp.track[15:0] || r.wedge != {8'd0, exp.wedge[7:0]}) begin
      fail($sformatf(
           "%s: track %0d wedge %0d, expected %0d %0d",
           exp.kind.name(),
           r.track,
           r.wedge,
           exp.track,
           exp.wedge
           ));
    end

    // Bursts and position error against the bench's DFT. Near a sample tie
    // the chosen sample may fall on either side, so either window is accepted.
    begin
      real pes, best_pes_err, best_burst_err;
      bit window_ok;
      int best;
      pes = real'($signed(r.pes)) / 32768.0;
      window_ok = 1'b0;
      best = 0;
      best_pes_err = 2.0;
      best_burst_err = 0.0;
      for (int c = 0; c < 2; c++) begin
        real den, bench_pes, pes_err, burst_err;
        bit ok;
        ok = 1'b1;
        burst_err = 0.0;
        for (int b = 0; b < 4; b++) begin
          real want, err;
          want = AMPLITUDE_SCALE * exp.dft[c][b];
          err  = real'(r.burst[b]) - want;
          if (err < 0.0) err = -err;
          if (err > BURST_TOL_REL * want + BURST_TOL_ABS) ok = 1'b0;
          if (err > burst_err) burst_err = err;
        end
        den = exp.dft[c][0] + exp.dft[c][1];
        bench_pes = (den > 0.0) ? (exp.dft[c][0] - exp.dft[c][1]) / den : 0.0;
        pes_err = pes - bench_pes;
        if (pes_err < 0.0) pes_err = -pes_err;
        if (pes_err > PES_TOL) ok = 1'b0;
        if ((ok && !window_ok) || (ok == window_ok && pes_err < best_pes_err)) begin
          best = c;
          best_pes_err = pes_err;
          best_burst_err = burst_err;
        end
        if (ok) window_ok = 1'b1;
      end
      if (!window_ok) begin
        fail($sformatf(
             "%s: pes %0.5f bursts %0d %0d %0d %0d, bench %0.1f %0.1f %0.1f %0.1f",
             exp.kind.name(),
             pes,
             r.burst[0],
             r.burst[1],
             r.burst[2],
             r.burst[3],
             AMPLITUDE_SCALE * exp.dft[best][0],
             AMPLITUDE_SCALE * exp.dft[best][1],
             AMPLITUDE_SCALE * exp.dft[best][2],
             AMPLITUDE_SCALE * exp.dft[best][3]
             ));
      end
      if (best_pes_err > worst_pes) worst_pes = best_pes_err;
      if (best_burst_err > worst_burst) worst_burst = best_burst_err;
      if (exp.kind != EP_MUTE) begin
        sum_sq_pes_true += (pes - 2.0 * exp.x) ** 2;
        offset_results++;
      end
    end

    // Position error: the exact quotient of the reported bursts
    begin
      longint a, b, num, den, q;
      int want_pes;
      a   = longint'(r.burst[0]);
      b   = longint'(r.burst[1]);
      num = (a >= b) ? a - b : b - a;
      den = a + b;
      q   = (den == 0) ? 0 : (num * 32768) / den;
      if (q > 32767) q = 32767;
      want_pes = (a >= b) ? int'(q) : -int'(q);
      if (q == 32767) saturated++;
      if (int'($signed(r.pes)) != want_pes) begin
        fail($sformatf(
             "%s: pes %0d, quotient of the bursts %0d",
             exp.kind.name(),
             int'($signed(
                 r.pes
             )),
             want_pes
             ));
      end
    end

  endfunction

  // ===========================================================================
  // Bench mark search on the written bits
  // ===========================================================================

  // Stream bit of preamble bit 0: the nearest sample to its centre, halved
  function automatic int j0(input real ts);
    return int'($floor((ts + 1.5) / 2.0));
  endfunction

  // Stream bit j is the written bit j - j0; returns the first matching window
  // end in stream bits 72 to 99, or -1
  function automatic int bench_search(input int offset, input int unsigned tol, input int words);
    int last;
    last = 4 * words - 1;
    if (last > 99) last = 99;
    for (int e = 72; e <= last; e++) begin
      int distance;
      distance = 0;
      for (int i = 0; i < 16; i++) begin
        int w;
        bit value;
        w = e - 15 + i - offset;
        value = (w >= 0 && w < wedge_bits.size()) ? wedge_bits[w] : 1'b0;
        distance += int'(value != MARK[15-i]);
      end
      if (distance <= int'(tol)) return e;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Episodes
  // ===========================================================================

  // Drive one episode: gap words with the gate low, then the wedge words
  task automatic run_episode(input episode_e kind);
    expect_t exp;
    int unsigned gap_words, tail_words, total_words, gate_words;
    real origin, sigma, ts;
    real gains[4];
    int unsigned flips;
    int rise_word, drop_word, reset_word, reset_len;
    int valid_count;

    exp.kind = kind;
    exp.am_tol = (kind == EP_MARK_TOL) ? 1 + random_below(3) : random_below(4);
    cfg = {29'd0, exp.am_tol[2:0]};
    exp.track = random_below(65536);
    exp.wedge = random_below(256);
    exp.x = uniform() - 0.5;
    if (random_below(8) == 0) exp.x = (random_below(2) != 0) ? 0.5 : -0.5;
    sigma = (kind == EP_MARK_BAD || kind == EP_NO_WEDGE) ? 0.5 : NOISE_MAX * uniform();
    if (kind == EP_MUTE) sigma = 0.0;

    // Preamble position, kept off ties where the bench predicts the timing
    forever begin
      real frac;
      ts   = 32.0 * uniform();
      frac = ts - $floor(ts);
      if ((kind != EP_MARK_BAD && kind != EP_MARK_TOL)
          || (frac < 0.5 - TIE_MARGIN || frac > 0.5 + TIE_MARGIN))
        break;
    end

    gap_words = 6 + random_below(10);
    rise_word = int'(gap_words);
    if (kind == EP_RESET_EDGE && gap_words < 8) gap_words = 8;
    rise_word = int'(gap_words);

    // Written bits: data before the wedge, the wedge, data after it
    gains[0]  = 0.5 + exp.x;
    gains[1]  = 0.5 - exp.x;
    gains[2]  = 0.5 + ((exp.x < 0.0) ? exp.x + 0.5 : exp.x - 0.5);
    gains[3]  = 0.5 - ((exp.x < 0.0) ? exp.x + 0.5 : exp.x - 0.5);
    // Silent bursts give exact zeros: both (0 / 0), or one (saturated quotient)
    if (kind == EP_MUTE) begin
      if (mute_count % 3 != 2) gains[0] = 0.0;
      if (mute_count % 3 != 1) gains[1] = 0.0;
      mute_count++;
    end

    forever begin
      levels.delete();
      wedge_bits.delete();
      origin = 8.0 * real'(gap_words) + ts - 2.0 * 64.0;
      for (int k = 0; k < 64; k++) begin
        push_bit((kind == EP_NO_WEDGE) ? 1'b0 : 1'($urandom), 1.0);
      end
      if (kind == EP_NO_WEDGE) begin
        for (int k = 0; k < WEDGE_BITS_TOTAL; k++) push_bit(1'b0, 1.0);
      end else begin
        logic [15:0] mark;
        logic [15:0] gray;
        mark  = MARK;
        flips = 0;
        if (kind == EP_MARK_TOL) flips = exp.am_tol;
        if (kind == EP_MARK_BAD) flips = exp.am_tol + 3 + random_below(4);
        for (int f = 0; f < int'(flips); f++) begin
          int position;
          do position = random_below(16); while (mark[position] != MARK[position]);
          mark[position] = !mark[position];
        end
        for (int k = 0; k < PREAMBLE_LEN; k++) push_bit(k % 4 >= 2, 1.0);
        for (int i = 15; i >= 0; i--) push_bit(mark[i], 1.0);
        gray = exp.track[15:0] ^ (exp.track[15:0] >> 1);
        push_manchester(32'(gray), 16);
        push_manchester(exp.wedge, 8);
        for (int k = 0; k < 8; k++) push_bit(1'b0, 1.0);
        for (int b = 0; b < 4; b++) begin
          for (int k = 0; k < BURST_TONE; k++) push_bit(k % 4 >= 2, gains[b]);
          for (int k = 0; k < 8; k++) push_bit(1'b0, gains[b]);
        end
      end
      for (int k = 64; k < levels.size(); k++) wedge_bits.push_back(levels[k] > 0.0);
      for (int k = 0; k < 160; k++) push_bit(1'($urandom), 1.0);

      // A corrupted mark must match nowhere in the search range, and a mark
      // with tolerated errors must match only at its own position
      if (kind == EP_MARK_BAD) begin
        if (bench_search(j0(ts), exp.am_tol, SEARCH_LAST_WORD + 1) < 0) break;
      end else if (kind == EP_MARK_TOL) begin
        if (bench_search(j0(ts), exp.am_tol, SEARCH_LAST_WORD + 1) == j0(ts) + MARK_END_BIT) break;
      end else begin
        break;
      end
      exp.track = random_below(65536);
    end

    // Gate length and expected outcome
    gate_words = (int'(ts) + 2 * (BURST_A_BIT + 3 * BURST_STRIDE + BURST_TONE)) / 8 + 1;
    tail_words = 40;
    drop_word = -1;
    reset_word = -1;
    reset_len = 0;
    exp.expect_result = 1'b1;
    exp.am_missed = 1'b0;
    case (kind)
      EP_MARK_BAD, EP_NO_WEDGE: begin
        exp.am_missed = 1'b1;
        exp.valid_word[0] = SEARCH_LAST_WORD + LATENCY_MISS;
        exp.valid_word[1] = exp.valid_word[0];
      end
      EP_GATE_DROP: begin
        drop_word = 1 + int'(random_below(17));
        gate_words = drop_word;
        exp.am_missed = 1'b1;
        exp.valid_word[0] = drop_word + LATENCY_MISS;
        exp.valid_word[1] = exp.valid_word[0];
      end
      EP_RESET_MID: begin
        exp.expect_result = 1'b0;
        reset_word = 5 + int'(random_below(70));
        reset_len = 1 + int'(random_below(4));
      end
      default: begin
        // Last mark sample is the nearest sample to the centre of mark bit 79
        int m_low, m_high;
        m_low = int'($floor(ts + 1.0 + 2.0 * MARK_END_BIT - TIE_MARGIN + 0.5));
        m_high = int'($floor(ts + 1.0 + 2.0 * MARK_END_BIT + TIE_MARGIN + 0.5));
        exp.valid_word[0] = (m_low + 121 + 240) / 8 + LATENCY_BURST;
        exp.valid_word[1] = (m_high + 121 + 240) / 8 + LATENCY_BURST;
      end
    endcase
    total_words = gap_words + gate_words + tail_words;
    if (drop_word >= 0) total_words = gap_words + 60;

    render(origin, sigma, 8 * total_words);

    // Bench DFT over the middle 24 bits of each burst
    for (int b = 0; b < 4; b++) begin
      real start_time;
      start_time = origin + 2.0 * real'(64 + BURST_A_BIT + BURST_STRIDE * b + 4);
      for (int c = 0; c < 2; c++) begin
        real shift;
        shift = (c == 0) ? -TIE_MARGIN : TIE_MARGIN;
        exp.dft[c][b] = bench_dft(round_half_up(start_time + shift), 8 * rise_word);
      end
    end

    // Drive and watch
    valid_count = 0;
    for (int w = 0; w < int'(total_words); w++) begin
      @(negedge clk);
      if (valid) begin
        valid_count++;
        if (valid_count > 1) fail($sformatf("%s: more than one result", kind.name()));
        else check_result(exp, w - rise_word);
      end
      if (kind == EP_RESET_EDGE) begin
        rst_n = !(w >= rise_word - 3 && w < rise_word);
      end
      if (reset_word >= 0) begin
        rst_n = !(w >= rise_word + reset_word && w < rise_word + reset_word + reset_len);
      end
      servo_gate = (w >= rise_word) && (w < rise_word + int'(gate_words));
      for (int lane = 0; lane < LANES; lane++) begin
        adc[lane] = ADC_W'(sample_values[8*w+lane]);
      end
    end
    rst_n = 1'b1;

    if (exp.expect_result && valid_count == 0) begin
      fail($sformatf("%s: no result", kind.name()));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned episodes;
    episode_e kinds[$];
    if (!$value$plusargs("episodes=%d", episodes)) episodes = EPISODES_DEFAULT;

    rst_n = 1'b0;
    servo_gate = 1'b0;
    cfg = 32'h0000_0002;
    adc = '0;
    repeat (4) @(negedge clk);

    // Gate high at reset release: ignored until it falls
    servo_gate = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (200) begin
      @(negedge clk);
      if (valid) fail("result from a gate that was high at reset release");
    end
    servo_gate = 1'b0;

    kinds = {
      EP_RESET_EDGE,
      EP_MUTE,
      EP_NO_WEDGE,
      EP_MARK_BAD,
      EP_GATE_DROP,
      EP_RESET_MID,
      EP_MARK_TOL,
      EP_MUTE,
      EP_MUTE
    };
    for (int i = 0; i < int'(episodes); i++) begin
      episode_e kind;
      if (i < kinds.size()) kind = kinds[i];
      else begin
        int unsigned pick;
        pick = random_below(16);
        case (pick)
          0: kind = EP_MARK_TOL;
          1: kind = EP_MARK_BAD;
          2: kind = EP_GATE_DROP;
          3: kind = EP_NO_WEDGE;
          4: kind = EP_RESET_MID;
          5: kind = EP_RESET_EDGE;
          6: kind = EP_MUTE;
          default: kind = EP_NORMAL;
        endcase
      end
      run_episode(kind);
    end

    $display(
        "servo: %0d episodes, %0d results checked, worst |pes error| %0.5f, worst burst error %0.1f LSB, rms(pes - 2x) %0.4f, %0d saturated",
        episodes, results_checked, worst_pes, worst_burst,
        $sqrt(sum_sq_pes_true / ((offset_results > 0) ? real'(offset_results) : 1.0)), saturated);
    if (failures != 0) $fatal(1, "servo_unit: %0d failures", failures);
    $display("PASS servo_unit");
    $finish;
  end

endmodule
