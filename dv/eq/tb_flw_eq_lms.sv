// =============================================================================
// tb_flw_eq_lms.sv : adaptation trajectories of flw_eq against the C model
// =============================================================================

module tb_flw_eq_lms;

  import flw_pkg::*;
  import flw_eq_pkg::*;
  import flw_regs_pkg::EQ_TAPS_RESET;
  import flw_regs_pkg::TARGET_RESET;

  import "DPI-C" function void flw_dpi_eq_lms_reset(
    input int taps[FIR_TAPS],
    input int g1,
    input int g2
  );
  import "DPI-C" function void flw_dpi_eq_lms_word(
    input int x[LANES],
    input int control,
    input int load[COEFFS],
    output int acc[COEFFS],
    output int y[LANES],
    output int ideal[LANES]
  );

  localparam int DATA_WORDS = N_BITS / LANES;
  localparam int SECTORS = 7;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam real AMPLITUDE = 32.0;  // ITR LSBs per NRZ unit at the design point
  localparam real NOISE = 1.5;
  localparam int PULSE_SPAN = 4;

  logic clk = 1'b0;
  logic rst_n;
  itr_word_t word;
  eq_set_t bank_taps;
  target_t bank_target;
  logic load_taps;
  logic load_target;
  logic lms_en;
  eq_cfg_t cfg;
  logic hold;
  logic avg_hold;
  data_mark_t data_mark;
  eq_word_t out_word;
  timing_feedback_t feedback;
  eq_set_t active_taps;
  target_t active_target;
  logic [MSE_W-1:0] mse;
  logic mse_valid;
  target_t target_snap;
  logic set_changed;

  always #1 clk = !clk;

  flw_eq #(
      .TAPS_RESET  (EQ_TAPS_RESET),
      .TARGET_RESET(TARGET_RESET[2*TARGET_W-1:0])
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_word          (word),
      .i_bank_taps     (bank_taps),
      .i_bank_target   (bank_target),
      .i_load_taps     (load_taps),
      .i_load_target   (load_target),
      .i_lms_en        (lms_en),
      .i_cfg           (cfg),
      .i_hold          (hold),
      .i_avg_hold      (avg_hold),
      .i_data_mark     (data_mark),
      .o_word          (out_word),
      .o_feedback      (feedback),
      .o_err_valid     (),
      .o_base_err      (),
      .o_gain_err      (),
      .o_taps          (active_taps),
      .o_target        (active_target),
      .o_capture_target(),
      .o_mse           (mse),
      .o_mse_valid     (mse_valid),
      .o_target_snap   (target_snap),
      .o_set_changed   (set_changed)
  );

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ===========================================================================
  // Plant: erf transitions sampled at the bit centres, with white noise
  // ===========================================================================

  real pulse[2*PULSE_SPAN+1];
  int nrz[$];
  real pw50 = 1.15;

  // Abramowitz and Stegun 7.1.26
  function automatic real erf(input real x);
    real t;
    real y;
    real sign;
    sign = (x < 0.0) ? -1.0 : 1.0;
    x = (x < 0.0) ? -x : x;
    t = 1.0 / (1.0 + 0.3275911 * x);
    y = 1.0 - (((((1.061405429 * t - 1.453152027) * t) + 1.421413741) * t - 0.284496736) * t
               + 0.254829592) * t * $exp(-x * x);
    return sign * y;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = (real'($urandom()) + 1.0) / 4294967297.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic void set_plant(input real width);
    real c;
    c = 1.6651092223153954 / width;
    for (int k = -PULSE_SPAN; k <= PULSE_SPAN; k++) begin
      pulse[k+PULSE_SPAN] = (erf(c * (k + 0.5)) - erf(c * (k - 0.5))) / 2.0;
    end
  endfunction

  function automatic logic [ITR_W-1:0] next_sample();
    real value;
    int  n;
    nrz.push_back($urandom_range(1, 0) ? 1 : -1);
    if (nrz.size() > 2 * PULSE_SPAN + 1) void'(nrz.pop_front());
    n = nrz.size();
    value = NOISE * gaussian();
    for (int k = 0; k < n; k++) value += AMPLITUDE * pulse[k] * nrz[n-1-k];
    value = $floor(value + 0.5);
    if (value > 127.0) value = 127.0;
    if (value < -128.0) value = -128.0;
    return ITR_W'(int'(value));
  endfunction

  // ===========================================================================
  // Data marks, as the capture side returns them
  // ===========================================================================

  int field_first_sample = -1;
  int field_words = 0;
  int erase_first = -1;  // data words marked erased
  int erase_last = -1;
  int stream_words = 0;
  data_mark_t mark_pipe[2];
  bit mark_valid_pipe[2];
  bit mark_valid;

  function automatic data_mark_t mark_of(input int s);
    data_mark_t mark;
    int m;
    mark = '0;
    if (field_first_sample < 0) return mark;
    mark.offset = 3'(field_first_sample % LANES);
    m = s - 1 - field_first_sample / LANES;
    if (m >= 0 && m < field_words) begin
      mark.emit   = 1'b1;
      mark.first  = (m == 0);
      mark.last   = (m == field_words - 1);
      mark.erased = (m >= erase_first) && (m <= erase_last);
    end
    return mark;
  endfunction

  always @(negedge clk) begin
    data_mark          = mark_pipe[1];
    mark_valid         = mark_valid_pipe[1];
    mark_pipe[1]       = mark_pipe[0];
    mark_valid_pipe[1] = mark_valid_pipe[0];
    mark_pipe[0]       = '0;
    mark_valid_pipe[0] = 1'b0;
    if (rst_n && out_word.valid) begin
      mark_pipe[0]       = mark_of(stream_words);
      mark_valid_pipe[0] = 1'b1;
      stream_words++;
    end
  end

  // ===========================================================================
  // Record: words, loads, enables and the state that filters each word
  // ===========================================================================

  typedef struct {
    int x[LANES];
    int control;
    int load[COEFFS];
    int acc[COEFFS];
    int y[LANES];
    int ideal[LANES];
  } word_rec_t;

  word_rec_t rec[$];
  int sampled = 0;
  int marked = 0;
  int load_pending = 0;
  int load_values[COEFFS];
  int last_hold_edge = -1000;
  int edge_count = 0;
  int outputs = 0;
  longint mse_seen[$];
  int field_starts[$];
  int errors = 0;

  // Loads, words and the decisions of section 6.4, from what the bench drives.
  // The mark of word w, sampled at its edge t + 7, decides the update of w - 1.
  bit sampled_now = 1'b0;

  always @(posedge clk) begin
    sampled_now = 1'b0;
    if (rst_n) begin
      if (hold) last_hold_edge = edge_count;
      if (load_taps || load_target) begin
        load_pending |= (load_taps ? 2 : 0) | (load_target ? 4 : 0);
        for (int i = 0; i < FIR_TAPS; i++) load_values[i] = int'($signed(bank_taps.tap[i]));
        load_values[FIR_TAPS]   = int'($signed(bank_target.g1));
        load_values[FIR_TAPS+1] = int'($signed(bank_target.g2));
      end
      if (word.valid) begin
        word_rec_t r;
        for (int k = 0; k < LANES; k++) r.x[k] = int'($signed(word.sample[k]));
        r.control = load_pending | (int'(cfg.tap_step) << 8) | (int'(cfg.target_step) << 12);
        r.load = load_values;
        load_pending = 0;
        rec.push_back(r);
        sampled++;
        sampled_now = 1'b1;
      end
      if (mark_valid) begin
        if (marked > 0 && data_mark.emit && !data_mark.erased && lms_en && !avg_hold
            && (edge_count - last_hold_edge > HOLD_TAIL)) begin
          rec[marked].control |= 1;
        end
        marked++;
      end
      edge_count++;
    end
  end

  // State that filters each word, and its outputs
  always @(negedge clk) begin
    if (sampled_now) begin
      for (int i = 0; i < COEFFS; i++) rec[sampled-1].acc[i] = int'(dut.u_lms.acc_r[i]);
    end
    if (rst_n && out_word.valid) begin
      for (int k = 0; k < LANES; k++) begin
        rec[outputs].y[k]     = int'($signed(feedback.sample[k]));
        rec[outputs].ideal[k] = int'($signed(feedback.ideal[k]));
      end
      outputs++;
    end
    if (rst_n && mse_valid) mse_seen.push_back(mse);
  end

  // ===========================================================================
  // Change pulse
  // ===========================================================================

  // Every accumulator change comes with the pulse in the cycle that shows
  // it, and no pulse comes while an averaged read holds adaptation
  int acc_prev[COEFFS];
  int acc_now[COEFFS];
  int pulses = 0;
  int held_pulses = 0;
  bit hold_window = 1'b0;
  bit acc_seen = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < COEFFS; i++) acc_now[i] = int'(dut.u_lms.acc_r[i]);
      if (acc_seen && (acc_now != acc_prev) && !set_changed) begin
        errors++;
        $display("cycle %0d: coefficients changed with no pulse", cycle);
      end
      if (set_changed) pulses++;
      if (set_changed && hold_window) held_pulses++;
      acc_prev = acc_now;
      acc_seen = 1'b1;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive(input int cycles, input int valid_percent);
    for (int c = 0; c < cycles; c++) begin
      itr_word_t next;
      next.valid = ($urandom_range(99, 0) < valid_percent);
      for (int k = 0; k < LANES; k++) next.sample[k] = next.valid ? next_sample() : '0;
      @(negedge clk);
      word = next;
    end
    @(negedge clk);
    word = '0;
  endtask

  task automatic drive_words(input int words, input int valid_percent);
    int target_words;
    target_words = sampled + words;
    while (sampled < target_words) drive(1, valid_percent);
  endtask

  task automatic switch_bank(input bit taps_too, input bit target_too);
    for (int i = 0; i < FIR_TAPS; i++) begin
      bank_taps.tap[i] = EQ_TAPS_RESET[i] + TAP_W'($urandom_range(4, 0) - 2);
    end
    bank_target.g1 = TARGET_RESET[7:0] + TARGET_W'($urandom_range(4, 0) - 2);
    bank_target.g2 = TARGET_RESET[15:8];
    @(negedge clk);
    load_taps   = taps_too;
    load_target = target_too;
    @(negedge clk);
    load_taps   = 1'b0;
    load_target = 1'b0;
  endtask

  // One sector: preamble words, then a data field with the given events
  typedef enum {
    PLAIN,
    HOLD_MID,
    ERASED_MID,
    LMS_OFF_HALF,
    SWITCH_MID,
    AVG_HELD
  } scenario_e;

  task automatic sector(input scenario_e scenario, input int valid_percent);
    if (scenario == AVG_HELD) begin
      @(negedge clk);
      avg_hold = 1'b1;
    end
    drive_words(40, valid_percent);
    // Updates of the sector before, decided before the hold, land by now
    hold_window = avg_hold;
    repeat (12) @(negedge clk);
    field_first_sample = LANES * (stream_words + 2) + int'($urandom_range(LANES - 1, 0));
    field_words = DATA_WORDS;
    field_starts.push_back(field_first_sample);
    erase_first = -1;
    erase_last  = -1;
    if (scenario == ERASED_MID) begin
      erase_first = 1000 + int'($urandom_range(200, 0));
      erase_last  = erase_first + 150;
    end
    if (scenario == LMS_OFF_HALF) lms_en = 1'b0;
    drive_words(DATA_WORDS / 2, valid_percent);
    unique case (scenario)
      HOLD_MID: begin
        @(negedge clk);
        hold = 1'b1;
        drive(20, valid_percent);
        hold = 1'b0;
      end
      LMS_OFF_HALF: lms_en = 1'b1;
      SWITCH_MID:   switch_bank(1'b1, 1'b1);
      default: begin
      end
    endcase
    drive_words(DATA_WORDS / 2 + 8, valid_percent);
    repeat (20) @(negedge clk);
    avg_hold    = 1'b0;
    hold_window = 1'b0;
  endtask

  // ===========================================================================
  // Comparison with the model
  // ===========================================================================

  task automatic compare();
    int reset_taps[FIR_TAPS];
    int acc[COEFFS];
    int y[LANES];
    int ideal[LANES];
    int mismatches;
    int square[$];
    mismatches = 0;
    for (int i = 0; i < FIR_TAPS; i++) reset_taps[i] = int'($signed(EQ_TAPS_RESET[i]));
    flw_dpi_eq_lms_reset(reset_taps, int'($signed(TARGET_RESET[7:0])), int'($signed(
                         TARGET_RESET[15:8])));
    for (int w = 0; w < rec.size(); w++) begin
      flw_dpi_eq_lms_word(rec[w].x, rec[w].control, rec[w].load, acc, y, ideal);
      for (int k = 0; k < LANES; k++) begin
        int error;
        error = (y[k] > ideal[k]) ? y[k] - ideal[k] : ideal[k] - y[k];
        square.push_back((error > 127 ? 127 : error) ** 2);
      end
      if ((acc != rec[w].acc) || (y != rec[w].y) || (ideal != rec[w].ideal)) begin
        mismatches++;
        if (mismatches < 8) begin
          $display("word %0d: acc %p / model %p", w, rec[w].acc, acc);
        end
      end
    end
    if (mismatches != 0) begin
      errors++;
      $display("%0d of %0d words differ from the model", mismatches, rec.size());
    end

    // Cursor held, its neighbours moved together, between tap loads
    for (int w = 1; w < rec.size(); w++) begin
      int spread_before;
      int spread_after;
      if (rec[w].control[1]) continue;
      spread_before = rec[w-1].acc[CURSOR+1] - rec[w-1].acc[CURSOR-1];
      spread_after  = rec[w].acc[CURSOR+1] - rec[w].acc[CURSOR-1];
      if ((rec[w].acc[CURSOR] != rec[w-1].acc[CURSOR]) || (spread_after != spread_before)) begin
        errors++;
        $display("word %0d: cursor %0d to %0d, neighbour spread %0d to %0d", w,
                 rec[w-1].acc[CURSOR], rec[w].acc[CURSOR], spread_before, spread_after);
        break;
      end
    end

    // LAST_MSE of each data field from the model's samples
    for (int f = 0; f < field_starts.size(); f++) begin
      longint sum;
      sum = 0;
      for (int n = field_starts[f]; n < field_starts[f] + N_BITS; n++) sum += square[n];
      if (sum != mse_seen[f]) begin
        errors++;
        $display("sector %0d: LAST_MSE %0d, model %0d", f, mse_seen[f], sum);
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n       = 1'b0;
    word        = '0;
    bank_taps   = EQ_TAPS_RESET;
    bank_target = TARGET_RESET[2*TARGET_W-1:0];
    load_taps   = 1'b0;
    load_target = 1'b0;
    lms_en      = 1'b1;
    cfg         = '{tap_step: 4'd2, target_step: 4'd4};
    hold        = 1'b0;
    avg_hold    = 1'b0;
    set_plant(pw50);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    sector(PLAIN, 80);
    sector(HOLD_MID, 100);
    sector(ERASED_MID, 70);
    sector(LMS_OFF_HALF, 90);
    cfg = '{tap_step: 4'd0, target_step: 4'd1};
    sector(SWITCH_MID, 85);
    switch_bank(1'b1, 1'b0);
    sector(PLAIN, 100);
    sector(AVG_HELD, 75);

    if (mse_seen.size() != SECTORS) $fatal(1, "%0d squared-error strobes", mse_seen.size());
    for (int f = 0; f < mse_seen.size(); f++) $display("sector %0d: LAST_MSE %0d", f, mse_seen[f]);
    $display("taps %p target %p", active_taps, active_target);
    if (rec[rec.size()-1].acc == rec[0].acc) $fatal(1, "the coefficients never moved");
    compare();
    $display("change pulses %0d, %0d while an averaged read was held", pulses, held_pulses);
    if (pulses == 0) $fatal(1, "no change pulse");
    if (held_pulses != 0) begin
      errors++;
      $display("adaptation moved while an averaged read was held");
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS eq_lms");
    $finish;
  end

endmodule
