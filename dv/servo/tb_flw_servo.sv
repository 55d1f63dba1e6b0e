// =============================================================================
// tb_flw_servo.sv : servo demodulator unit testbench
// =============================================================================

module tb_flw_servo;

  timeunit 1ns; timeprecision 1ps;

  import flw_pkg::*;
  import flw_regs_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned EPISODES_DEFAULT = 260;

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
  localparam real OFFSET_MAX = 0.002;

  // Checks
  localparam real AMPLITUDE_SCALE = 26.348;  // CORDIC gain * 256 / 16
  localparam real BURST_TOL_REL = 0.01;
  localparam real BURST_TOL_ABS = 200.0;
  localparam real PES_TOL = 0.005;
  localparam int unsigned LATENCY_BURST = 20;
  localparam int unsigned LATENCY_MISS = 4;
  localparam int unsigned SEARCH_LAST_WORD = 24;
  localparam real TIE_MARGIN = 0.2;
  localparam int unsigned LATE_PAIRS_MIN = 8;

  typedef enum int {
    EP_NORMAL,
    EP_MARK_TOL,
    EP_MARK_BAD,
    EP_GATE_DROP,
    EP_NO_WEDGE,
    EP_RESET_MID,
    EP_RESET_EDGE,
    EP_RESET_HIGH,
    EP_MUTE,
    EP_DRIFT,
    EP_LATE_18,
    EP_LATE_19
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

  // Sample n is taken at time n (1 + offset), so a positive offset reads fast
  task automatic render(input real origin, input real offset, input real sigma,
                        input int unsigned samples);
    sample_values.delete();
    for (int n = 0; n < samples; n++) begin
      real value;
      real t;
      int first_bit, last_bit;
      value = 0.0;
      t = real'(n) * (1.0 + offset);
      first_bit = int'($floor((t - origin - 12.0) / 2.0));
      last_bit = int'($ceil((t - origin + 12.0) / 2.0));
      for (int k = first_bit; k <= last_bit; k++) begin
        real lvl;
        real t0;
        if (k < 0) lvl = levels[0];
        else if (k >= levels.size()) lvl = levels[levels.size()-1];
        else lvl = levels[k];
        t0 = origin + 2.0 * real'(k);
        value += lvl * (step(t - t0) - step(t - t0 - 2.0));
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

  // The bench's own model of the servo unit section, on the rendered samples
  typedef struct {
    bit          missed;
    int          valid_word;   // o_valid cycle, in words after the rise
    int          parity;
    int          mark_end;     // E, in stream bits
    int          mark_sample;  // m, in samples after the rise
    int unsigned track;
    int unsigned wedge;
    int unsigned burst[4];
    int          pes;
    int          steps;        // pair phase changes
  } model_t;

  typedef struct {
    episode_e    kind;
    string       name;
    bit          expect_result;
    bit          am_missed;
    int unsigned track;
    int unsigned wedge;
    real         x;
    real         offset;
    int unsigned am_tol;
    model_t      model;
  } expect_t;

  int  failures = 0;
  real worst_pes = 0.0;
  real worst_burst = 0.0;
  real sum_sq_pes_true = 0.0;
  int  results_checked = 0;
  int  offset_results = 0;
  int  mute_count = 0;
  int  saturated = 0;
  int  stepped_wedges = 0;
  int  offset_wedges = 0;
  int  late_wedges = 0;
  int  parity_changes = 0;
  int  late_parity_changes = 0;
  int  previous_parity = -1;  // of the last wedge with a mark, -1 after any other
  bit  previous_late = 1'b0;

  function automatic void fail(input string text);
    failures++;
    $error("%s", text);
  endfunction

  function automatic int round_half_up(input real value);
    return int'($floor(value + 0.5));
  endfunction

  // ===========================================================================
  // Model of the specification
  // ===========================================================================

  localparam int DFT_C[8] = '{256, 181, 0, -181, -256, -181, 0, 181};
  localparam int DFT_S[8] = '{0, 181, 256, 181, 0, -181, -256, -181};

  function automatic longint absolute(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Both nonzero and of the same sign
  function automatic bit same_sign(input int value, input int reference);
    return value != 0 && reference != 0 && ((value < 0) == (reference < 0));
  endfunction

  function automatic bit opposite_sign(input int value, input int reference);
    return value != 0 && reference != 0 && ((value < 0) != (reference < 0));
  endfunction

  function automatic int unsigned gray_to_binary(input int unsigned gray, input int width);
    int unsigned value;
    value = 0;
    for (int i = width - 1; i >= 0; i--) begin
      value[i] = ((i == width - 1) ? 1'b0 : value[i+1]) ^ gray[i];
    end
    return value;
  endfunction

  // Samples from the rise sample base; gate_low_word is the first word after
  // the rise that is sampled with the gate low
  function automatic model_t model_wedge(input int base, input int unsigned am_tol,
                                         input int gate_low_word);
    model_t model;
    longint preamble_re, preamble_im, low, high;
    int mark_end, phase, m;
    int unsigned fields;

    model = '{default: 0};
    preamble_re = 0;
    preamble_im = 0;
    for (int n = 40; n < 104; n++) begin
      preamble_re += longint'(sample_values[base+n]) * DFT_C[n%8];
      preamble_im += longint'(sample_values[base+n]) * DFT_S[n%8];
    end
    low = (absolute(preamble_re) < absolute(preamble_im)) ? absolute(preamble_re) :
        absolute(preamble_im);
    high = (absolute(preamble_re) < absolute(preamble_im)) ? absolute(preamble_im) :
        absolute(preamble_re);
    model.parity = (128 * low < 53 * high) ? 1 : 0;

    // Address mark
    mark_end = -1;
    for (int e = 72; e <= 99; e++) begin
      int distance;
      if (e / 4 >= gate_low_word) break;
      distance = 0;
      for (int i = 0; i < 16; i++) begin
        bit decision;
        decision = sample_values[base+2*(e-15+i)+model.parity] >= 0;
        distance += int'(decision != MARK[15-i]);
      end
      if (distance <= int'(am_tol)) begin
        mark_end = e;
        break;
      end
    end
    if (mark_end < 0) begin
      model.missed = 1'b1;
      model.valid_word = ((gate_low_word < SEARCH_LAST_WORD) ? gate_low_word : SEARCH_LAST_WORD)
                       + LATENCY_MISS;
      return model;
    end
    m = 2 * mark_end + model.parity;
    model.mark_end = mark_end;
    model.mark_sample = m;
    model.valid_word = (m + 121 + 240) / 8 + LATENCY_BURST;

    // Manchester pairs, each at the phase it leaves for the next
    phase = 0;
    fields = 0;
    for (int i = 0; i < 24; i++) begin
      int n, a, e, b, difference;
      n = base + m + 2 + 4 * i + phase;
      a = sample_values[n];
      e = sample_values[n+1];
      b = sample_values[n+2];
      difference = a - b;
      if (same_sign(e, difference) && same_sign(e + b, difference) && phase < 1) begin
        phase++;
        model.steps++;
      end else if (opposite_sign(
              e, difference
          ) && opposite_sign(
              a + e, difference
          ) && phase > -1) begin
        phase--;
        model.steps++;
      end
      n = base + m + 2 + 4 * i + phase;
      fields = (fields << 1) | int'(sample_values[n] > sample_values[n+2]);
    end
    model.track = gray_to_binary(fields >> 8, 16);
    model.wedge = gray_to_binary(fields & 32'hff, 8);

    // Bursts: DFT over the window, CORDIC vectoring, quotient
    for (int burst = 0; burst < 4; burst++) begin
      longint re, im, x, y;
      int first;
      first = base + m + 121 + 80 * burst;
      re = 0;
      im = 0;
      for (int n = first; n < first + 48; n++) begin
        re += longint'(sample_values[n]) * DFT_C[(n-base)%8];
        im += longint'(sample_values[n]) * DFT_S[(n-base)%8];
      end
      x = absolute(re);
      y = absolute(im);
      for (int i = 0; i < 8; i++) begin
        longint x_next;
        if (y >= 0) begin
          x_next = x + (y >>> i);
          y = y - (x >>> i);
        end else begin
          x_next = x - (y >>> i);
          y = y + (x >>> i);
        end
        x = x_next;
      end
      model.burst[burst] = 32'(x >>> 4);
    end
    begin
      longint a, b, q;
      a = longint'(model.burst[0]);
      b = longint'(model.burst[1]);
      q = (a + b == 0) ? 0 : (absolute(a - b) * 32768) / (a + b);
      if (q > 32767) q = 32767;
      model.pes = (a >= b) ? int'(q) : -int'(q);
    end
    return model;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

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

  // The model against what was written: the numbers, the mark sample, and the
  // bursts and position error against the bench's floating-point DFT
  function automatic void check_model(input expect_t exp, input real mark_centre,
                                      input int rise_word);
    model_t model;
    string  name;
    model = exp.model;
    name  = $sformatf("%s, model of the specification", exp.name);
    if (model.missed != exp.am_missed) begin
      fail($sformatf("%s: am_missed %0b, expected %0b, AM_TOL %0d, offset %0.5f", name, model.missed,
                     exp.am_missed, exp.am_tol, exp.offset));
      return;
    end
    if (model.missed) return;
    if (model.steps != 0) stepped_wedges++;
    if (exp.offset != 0.0) offset_wedges++;
    if (model.track != exp.track[15:0] || model.wedge != exp.wedge[7:0]) begin
      fail($sformatf(
           "%s: track %0d wedge %0d, written %0d %0d at offset %0.5f",
           name,
           model.track,
           model.wedge,
           exp.track,
           exp.wedge,
           exp.offset
           ));
    end
    if (absolute(longint'(round_half_up(4.0 * (real'(model.mark_sample) - mark_centre)))) > 4) begin
      fail($sformatf(
           "%s: last mark sample %0d, bit centre at %0.2f", name, model.mark_sample, mark_centre));
    end
    begin
      real dft[4];
      real den, bench_pes, pes_err, burst_err;
      bit ok;
      ok = 1'b1;
      burst_err = 0.0;
      for (int b = 0; b < 4; b++) begin
        real want, err;
        dft[b] = bench_dft(8 * rise_word + model.mark_sample + 121 + 80 * b, 8 * rise_word);
        want = AMPLITUDE_SCALE * dft[b];
        err = real'(model.burst[b]) - want;
        if (err < 0.0) err = -err;
        if (err > BURST_TOL_REL * want + BURST_TOL_ABS) ok = 1'b0;
        if (err > burst_err) burst_err = err;
      end
      den = dft[0] + dft[1];
      bench_pes = (den > 0.0) ? (dft[0] - dft[1]) / den : 0.0;
      pes_err = real'(model.pes) / 32768.0 - bench_pes;
      if (pes_err < 0.0) pes_err = -pes_err;
      if (pes_err > PES_TOL) ok = 1'b0;
      if (!ok) begin
        fail($sformatf(
             "%s: pes %0d bursts %0d %0d %0d %0d, bench DFT %0.1f %0.1f %0.1f %0.1f",
             name,
             model.pes,
             model.burst[0],
             model.burst[1],
             model.burst[2],
             model.burst[3],
             AMPLITUDE_SCALE * dft[0],
             AMPLITUDE_SCALE * dft[1],
             AMPLITUDE_SCALE * dft[2],
             AMPLITUDE_SCALE * dft[3]
             ));
      end
      if (pes_err > worst_pes) worst_pes = pes_err;
      if (burst_err > worst_burst) worst_burst = burst_err;
      if (model.pes == 32767 || model.pes == -32767) saturated++;
      if (exp.kind != EP_MUTE) begin
        sum_sq_pes_true += (real'(model.pes) / 32768.0 - 2.0 * exp.x) ** 2;
        offset_results++;
      end
    end
  endfunction

  // The result at the ports against the model, exactly
  function automatic void check_result(input expect_t exp, input int word_seen);
    servo_result_t r;
    model_t model;
    r = result;
    model = exp.model;
    results_checked++;
    if (!exp.expect_result) begin
      fail($sformatf("%s: unexpected o_valid at word %0d", exp.name, word_seen));
      return;
    end
    if (word_seen != model.valid_word) begin
      fail($sformatf(
           "%s: o_valid at word %0d, expected %0d", exp.name, word_seen, model.valid_word));
    end
    if (r.am_missed != model.missed) begin
      fail($sformatf("%s: am_missed %0b, expected %0b", exp.name, r.am_missed, model.missed));
      return;
    end
    if (model.missed) begin
      if (r.track != 0 || r.wedge != 0 || r.burst != '0 || r.pes != 0) begin
        fail($sformatf("%s: missed mark with nonzero fields", exp.name));
      end
      return;
    end
    if (r.track != model.track[15:0] || r.wedge != {8'd0, model.wedge[7:0]}) begin
      fail($sformatf(
           "%s: track %0d wedge %0d, expected %0d %0d",
           exp.name,
           r.track,
           r.wedge,
           model.track,
           model.wedge
           ));
    end
    for (int b = 0; b < 4; b++) begin
      if (r.burst[b] != model.burst[b][15:0]) begin
        fail($sformatf(
             "%s: burst %0d is %0d, expected %0d", exp.name, b, r.burst[b], model.burst[b]));
      end
    end
    if (int'($signed(r.pes)) != model.pes) begin
      fail($sformatf("%s: pes %0d, expected %0d", exp.name, int'($signed(r.pes)), model.pes));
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
    bit no_wedge;

    exp.kind = kind;
    no_wedge = (kind == EP_NO_WEDGE) || (kind == EP_RESET_HIGH);
    exp.am_tol = (kind == EP_MARK_TOL) ? 1 + random_below(3) : random_below(4);
    // The last mark bits are decided up to 0.74 samples off their centres at
    // the largest drift, so these wedges run at the reset threshold
    if (kind == EP_DRIFT) exp.am_tol = 2;
    cfg = {29'd0, exp.am_tol[2:0]};
    exp.track = random_below(65536);
    exp.wedge = random_below(256);
    exp.x = uniform() - 0.5;
    if (random_below(8) == 0) exp.x = (random_below(2) != 0) ? 0.5 : -0.5;
    sigma = (kind == EP_MARK_BAD || kind == EP_NO_WEDGE) ? 0.5 : NOISE_MAX * uniform();
    if (kind == EP_MUTE) sigma = 0.0;
    if (kind == EP_DRIFT) sigma = NOISE_MAX;

    // Frequency offset, half of the time at the full 0.2%. The mark threshold
    // episodes are read without one, because the bench's written-bit search
    // maps stream bits to written bits by the preamble position alone.
    exp.offset = OFFSET_MAX * (2.0 * uniform() - 1.0);
    if (random_below(2) == 0) exp.offset = (random_below(2) != 0) ? OFFSET_MAX : -OFFSET_MAX;
    if (kind == EP_MARK_BAD || kind == EP_MARK_TOL || kind == EP_NO_WEDGE) exp.offset = 0.0;

    // Preamble position, kept off sample ties in the mark threshold episodes,
    // where the written-bit search needs the stream bit of every written bit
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

    // Largest drift: at the middle of the preamble words the bit centres lie
    // just inside the parity boundary, on the side the offset moves them to
    if (kind == EP_DRIFT) begin
      real window_time, first_centre, centre, target;
      int k;
      exp.offset = (random_below(2) != 0) ? OFFSET_MAX : -OFFSET_MAX;
      target = (exp.offset > 0.0) ? 0.52 + 0.06 * uniform() : 0.42 + 0.06 * uniform();
      ts = 1.0 + 30.0 * uniform();
      first_centre = 8.0 * real'(gap_words) + ts - 2.0 * 64.0 + 1.0;
      window_time = (8.0 * real'(gap_words) + 72.0) * (1.0 + exp.offset);
      k = int'($floor((window_time - first_centre) / 2.0));
      centre = (first_centre + 2.0 * real'(k)) / (1.0 + exp.offset);
      ts += (target - (centre - $floor(centre))) * (1.0 + exp.offset);
    end

    // Late gate: the preamble starts before sample 0. For a mark in word 18
    // the last mark bit is centred 0.1 to 0.2 samples from its chosen sample,
    // on the side away from the sample of the other parity, so that a window
    // read at the other parity takes its decisions on the neighbouring bits.
    // Its parity is the other one than that of the wedge before.
    if (kind == EP_LATE_18) begin
      int parity, lead;
      real chosen, rise_time;
      parity = (previous_parity >= 0) ? 1 - previous_parity : int'(random_below(2));
      lead = (parity == 1) ? 8 + 2 * int'(random_below(4)) : 9 + 2 * int'(random_below(3));
      chosen = real'(2 * MARK_END_BIT + 1 - lead);
      chosen += (parity == 1) ? 0.1 + 0.1 * uniform() : -0.1 - 0.1 * uniform();
      rise_time = 8.0 * real'(gap_words);
      ts = (chosen + rise_time) * (1.0 + exp.offset) - rise_time - real'(2 * MARK_END_BIT + 1);
    end
    if (kind == EP_LATE_19) ts = -7.0 * uniform();

    // Written bits: data before the wedge, the wedge, data after it
    gains[0] = 0.5 + exp.x;
    gains[1] = 0.5 - exp.x;
    gains[2] = 0.5 + ((exp.x < 0.0) ? exp.x + 0.5 : exp.x - 0.5);
    gains[3] = 0.5 - ((exp.x < 0.0) ? exp.x + 0.5 : exp.x - 0.5);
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
        push_bit(no_wedge ? 1'b0 : 1'($urandom), 1.0);
      end
      if (no_wedge) begin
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
        push_manchester(exp.wedge ^ (exp.wedge >> 1), 8);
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
      EP_MARK_BAD, EP_NO_WEDGE: exp.am_missed = 1'b1;
      EP_GATE_DROP: begin
        drop_word = 1 + int'(random_below(17));
        gate_words = drop_word;
        exp.am_missed = 1'b1;
      end
      EP_RESET_MID: begin
        exp.expect_result = 1'b0;
        reset_word = 5 + int'(random_below(70));
        reset_len = 1 + int'(random_below(4));
      end
      // Gate low at the last reset edge and high from the first edge after
      // it: ignored until it falls, like the read and write gates
      EP_RESET_HIGH: begin
        exp.expect_result = 1'b0;
        reset_len = 1 + int'(random_below(4));
        gate_words = 150 + random_below(251);
      end
      default: ;
    endcase
    total_words = gap_words + gate_words + tail_words;
    if (drop_word >= 0) total_words = gap_words + 60;

    render(origin, exp.offset, sigma, 8 * total_words);
    exp.model = model_wedge(8 * rise_word, exp.am_tol, int'(gate_words));
    exp.name = kind.name();

    // Parity changes into word 18
    if (exp.expect_result && !exp.model.missed) begin
      exp.name = $sformatf("%s (preamble at %0.2f, p %0d, previous p %s, E %0d)", kind.name(), ts,
                           exp.model.parity,
                           (previous_parity < 0) ? "none" : $sformatf("%0d", previous_parity),
                           exp.model.mark_end);
      if (kind == EP_LATE_18 || kind == EP_LATE_19) late_wedges++;
      if (exp.model.mark_end / 4 == 18 && previous_parity >= 0
          && exp.model.parity != previous_parity) begin
        parity_changes++;
        if (previous_late) late_parity_changes++;
      end
      previous_parity = exp.model.parity;
      previous_late = (kind == EP_LATE_18 || kind == EP_LATE_19);
    end else begin
      previous_parity = -1;
    end

    if (exp.expect_result) begin
      real mark_time;
      mark_time = origin + 2.0 * real'(PREAMBLE_LEN + MARK_END_BIT) + 1.0;
      check_model(exp, mark_time / (1.0 + exp.offset) - real'(8 * rise_word), rise_word);
    end

    // Drive and watch
    valid_count = 0;
    for (int w = 0; w < int'(total_words); w++) begin
      @(negedge clk);
      if (valid) begin
        valid_count++;
        if (valid_count > 1) fail($sformatf("%s: more than one result", exp.name));
        else check_result(exp, w - rise_word);
      end
      // Edge E samples the gate low, so the rise after it starts the wedge
      if (kind == EP_RESET_EDGE) begin
        rst_n = !(w >= rise_word - 4 && w < rise_word - 1);
      end
      if (kind == EP_RESET_HIGH) begin
        rst_n = !(w >= rise_word - reset_len && w < rise_word);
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
      fail($sformatf("%s: no result", exp.name));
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
      EP_DRIFT,
      EP_RESET_EDGE,
      EP_RESET_HIGH,
      EP_MUTE,
      EP_NO_WEDGE,
      EP_MARK_BAD,
      EP_GATE_DROP,
      EP_RESET_MID,
      EP_MARK_TOL,
      EP_MUTE,
      EP_MUTE,
      EP_NORMAL,
      EP_LATE_18,
      EP_LATE_18,
      EP_LATE_19,
      EP_LATE_18,
      EP_DRIFT,
      EP_LATE_18,
      EP_NORMAL,
      EP_LATE_18,
      EP_LATE_18,
      EP_MUTE,
      EP_LATE_18,
      EP_RESET_EDGE,
      EP_LATE_18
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
          7, 8, 9: kind = EP_DRIFT;
          10: kind = EP_RESET_HIGH;
          11: kind = EP_LATE_18;
          12: kind = EP_LATE_19;
          default: kind = EP_NORMAL;
        endcase
      end
      run_episode(kind);
    end

    $display(
        "servo: %0d episodes, %0d results checked, worst |pes error| %0.5f, worst burst error %0.1f LSB, rms(pes - 2x) %0.4f, %0d saturated",
        episodes, results_checked, worst_pes, worst_burst,
        $sqrt(sum_sq_pes_true / ((offset_results > 0) ? real'(offset_results) : 1.0)), saturated);
    $display("servo: %0d wedges read off frequency, %0d with a pair phase step", offset_wedges,
             stepped_wedges);
    $display(
        "servo: %0d late gates, %0d marks in word 18 after a wedge of the other parity, %0d of them after a late gate",
        late_wedges, parity_changes, late_parity_changes);
    if (stepped_wedges == 0) fail("no wedge needed a pair phase step");
    if (parity_changes < LATE_PAIRS_MIN) begin
      fail($sformatf("%0d marks in word 18 after a wedge of the other parity, fewer than %0d",
                     parity_changes, LATE_PAIRS_MIN));
    end
    if (failures != 0) $fatal(1, "servo_unit: %0d failures", failures);
    $display("PASS servo_unit");
    $finish;
  end

endmodule
