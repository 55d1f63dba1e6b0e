// =============================================================================
// tb_flw_det.sv : detector unit testbench
// =============================================================================

module tb_flw_det;

  import flw_pkg::*;
  import flw_det_pkg::*;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned PASS_CYCLES = 2420;
  localparam int unsigned LAST_WRITE_CYCLE = 2417;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic start = 1'b0;
  logic stop = 1'b0;
  det_cmd_t cmd;
  logic [KEXT_W-1:0] k_ext;
  logic [KAP_W-1:0] k_ap;
  logic [KDEC_W-1:0] k_dec;
  logic busy;
  logic done;
  sample_req_t sample_req;
  logic [SAMPLE_ROW_W-1:0] sample_rdata;
  llr_req_t llr_req;
  logic [LLR_ROW_W-1:0] llr_rdata;
  logic train_pending;
  predictor_set_t train_set;

  flw_det u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_cmd          (cmd),
      .i_ext_scale    (k_ext),
      .i_apriori_scale(k_ap),
      .i_dec_scale    (k_dec),
      .i_stop         (stop),
      .o_busy         (busy),
      .o_done         (done),
      .o_sample_req   (sample_req),
      .i_sample_rdata (sample_rdata),
      .o_llr_req      (llr_req),
      .i_llr_rdata    (llr_rdata),
      .i_train_cfg    ('0),
      .i_pred_active  ('0),
      .i_train_load   (!rst_n),
      .i_train_taken  (1'b0),
      .o_train_pending(train_pending),
      .o_train_set    (train_set)
  );

  // ===========================================================================
  // Buffer model
  // ===========================================================================

  logic [SAMPLE_ROW_W-1:0] sample_mem[COLUMNS];
  logic [LLR_ROW_W-1:0] llr_mem[COLUMNS];
  logic [SAMPLE_ROW_W-1:0] sample_pipe[BUF_READ_LATENCY];
  logic [LLR_ROW_W-1:0] llr_pipe[BUF_READ_LATENCY];

  always @(posedge clk) begin
    sample_pipe[0] <= sample_req.en ? sample_mem[sample_req.row] : 'x;
    llr_pipe[0] <= llr_req.rd_en ? llr_mem[llr_req.rd_row] : 'x;
    for (int k = 1; k < BUF_READ_LATENCY; k++) begin
      sample_pipe[k] <= sample_pipe[k-1];
      llr_pipe[k] <= llr_pipe[k-1];
    end
  end

  assign sample_rdata = sample_pipe[BUF_READ_LATENCY-1];
  assign llr_rdata = llr_pipe[BUF_READ_LATENCY-1];

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Plain integers, radix 2 and no modulo. A class keeps the simulator from
  // inlining the model at every call.
  typedef int metric_arr_t[STATES];

  class det_model;
    int y[N_BITS];
    int ap[N_BITS];
    bit erased[N_BITS];
    int g1, g2;
    int p1[PATTERNS], p2[PATTERNS], scale[PATTERNS], bias[PATTERNS];
    int kext, kap, kdec;
    bit later;
    int bconst[BRANCHES];
    int cost_tab[N_BITS][BRANCHES];
    int acq_tab[N_BITS][BRANCHES];
    int alpha[N_BITS/2+1][STATES];
    logic [LLR_FIELD_W-1:0] expected[N_BITS];

    static function int nrz(int b);
      return b ? 1 : -1;
    endfunction

    static function int iabs(int x);
      return x < 0 ? -x : x;
    endfunction

    static function int imin(int a, int b);
      return a < b ? a : b;
    endfunction

    static function int imax(int a, int b);
      return a > b ? a : b;
    endfunction

    function int ideal(int x2, int x1, int x0);
      return 32 * nrz(x2) + g1 * nrz(x1) + g2 * nrz(x0);
    endfunction

    // Cost of bit t on branch b = {b(t), s}; samples below lo read as zero.
    // The acquisition takes the predictor taps and the bias as zero and the
    // mean scale.
    function int cost(int t, int b, int lo, bit acq = 0);
      int pat, f, w, v, c, la, s, bs;
      int y0, y1, y2;
      pat = b >> 1;
      s   = scale[pat];
      bs  = bias[pat];
      y0  = (t < lo) ? 0 : y[t];
      y1  = (t - 1 < lo) ? 0 : y[t-1];
      y2  = (t - 2 < lo) ? 0 : y[t-2];
      if (acq) begin
        f  = 64 * y0;
        w  = (4 * f - 64 * ideal((b >> 4) & 1, (b >> 3) & 1, (b >> 2) & 1)) >>> 7;
        s  = 0;
        bs = 0;
        for (int p = 0; p < PATTERNS; p++) s += scale[p];
        s = s >> 4;
      end else begin
        f = 64 * y0 + p1[pat] * y1 + p2[pat] * y2;
        w = (4 * f - bconst[b]) >>> 7;
      end
      w   = imax(-128, imin(127, w));
      v   = imin((iabs(w) * s) >> 6, 127);
      c   = imin(((v * v) >> 4) + bs, 511);
      if (erased[t]) c = 0;
      la = later ? ap[t] * kap : 0;
      c += ((b >> 4) & 1) ? imax(la, 0) : imax(-la, 0);
      return c;
    endfunction

    function metric_arr_t backward_step(int t, metric_arr_t beta, bit acq = 0);
      metric_arr_t result;
      for (int s = 0; s < STATES; s++) begin
        result[s] = 1 << 30;
        for (int b = 0; b < 2; b++) begin
          int c;
          c = acq ? acq_tab[t][(b<<4)|s] : cost_tab[t][(b<<4)|s];
          result[s] = imin(result[s], c + beta[(b<<3)|(s>>1)]);
        end
      end
      return result;
    endfunction

    function logic [LLR_FIELD_W-1:0] field(int k, int app);
      int la, x, d, dec, z, h;
      la = later ? ap[k] * kap : 0;
      x  = app - la;
      d  = imin((imin(iabs(x), 255) * kext + 32) >> 6, 15);
      if (erased[k]) d = 0;
      if (x < 0) d = -d;
      dec = later ? (iabs(ap[k]) * kdec + 4) >> 3 : 0;
      if (ap[k] < 0) dec = -dec;
      z = imax(-15, imin(15, d + dec));
      h = ((z < 0) || (z == 0 && app < 0)) ? 1 : 0;
      return {h[0], 4'(iabs(z))};
    endfunction

    // Fields of bits t-1 and t-2 at even boundary t
    function void output_pair(int t, metric_arr_t beta);
      int best[4];
      for (int g = 0; g < 4; g++) best[g] = 1 << 30;
      for (int s = 0; s < STATES; s++) begin
        int m;
        m = alpha[t/2][s] + beta[s];
        best[(s>>3)&1] = imin(best[(s>>3)&1], m);
        best[2+((s>>2)&1)] = imin(best[2+((s>>2)&1)], m);
      end
      expected[t-1] = field(t - 1, best[1] - best[0]);
      expected[t-2] = field(t - 2, best[3] - best[2]);
    endfunction

    function void run();
      metric_arr_t metric, next, beta;
      for (int b = 0; b < BRANCHES; b++) begin
        int pat;
        pat = b >> 1;
        bconst[b] = 64 * ideal((b >> 4) & 1, (b >> 3) & 1, (b >> 2) & 1) +
            p1[pat] * ideal((b >> 3) & 1, (b >> 2) & 1, (b >> 1) & 1) +
            p2[pat] * ideal((b >> 2) & 1, (b >> 1) & 1, b & 1);
      end
      for (int t = 0; t < N_BITS; t++) begin
        for (int b = 0; b < BRANCHES; b++) begin
          cost_tab[t][b] = cost(t, b, 0);
          acq_tab[t][b]  = cost(t, b, 0, 1);
        end
      end

      // Forward chains, each from zero at its warm-up start
      for (int e = 0; e < ENGINES; e++) begin
        int lo;
        lo = (e == 0) ? 0 : e * SEG_BITS - WIN_BITS;
        for (int s = 0; s < STATES; s++) metric[s] = 0;
        for (int t = lo; t < (e + 1) * SEG_BITS; t++) begin
          for (int s2 = 0; s2 < STATES; s2++) begin
            next[s2] = 1 << 30;
            for (int old = 0; old < 2; old++) begin
              int s, b, c;
              s = ((s2 << 1) & 14) | old;
              b = ((s2 >> 3) << 4) | s;
              c = (t - lo < 2) ? cost(t, b, lo) : cost_tab[t][b];
              next[s2] = imin(next[s2], metric[s] + c);
            end
          end
          metric = next;
          if (((t + 1) % 2 == 0) && (t + 1 > e * SEG_BITS)) begin
            for (int s = 0; s < STATES; s++) alpha[(t+1)/2][s] = metric[s];
          end
        end
      end

      // Backward windows, each after an acquisition from zero
      for (int e = 0; e < ENGINES; e++) begin
        for (int w = 0; w < WINDOWS; w++) begin
          int top;
          top = e * SEG_BITS + (w + 1) * WIN_BITS;
          for (int s = 0; s < STATES; s++) beta[s] = 0;
          if (!(e == ENGINES - 1 && w == WINDOWS - 1)) begin
            for (int t = top + WIN_BITS - 1; t >= top; t--) beta = backward_step(t, beta, 1);
          end
          for (int t = top; t > top - WIN_BITS; t -= 2) begin
            output_pair(t, beta);
            beta = backward_step(t - 1, beta);
            beta = backward_step(t - 2, beta);
          end
        end
      end
    endfunction
  endclass

  det_model ref_model = new;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // New sector: target, bits, samples and predictors. Noisy samples follow
  // the target, the others are uniform over the sample range.
  int bits[N_BITS];

  task automatic new_sector(bit noisy, bit matched);
    ref_model.g1 = rand_range(-40, 40);
    ref_model.g2 = rand_range(-32, 32);
    for (int k = 0; k < N_BITS; k++) bits[k] = $urandom_range(1);
    for (int k = 0; k < N_BITS; k++) begin
      int clean, value;
      clean = 32 * det_model::nrz(bits[k]) + (k >= 1 ? ref_model.g1 * det_model::nrz(bits[k-1]) : 0)
          + (k >= 2 ? ref_model.g2 * det_model::nrz(bits[k-2]) : 0);
      if (matched) value = (clean + rand_range(-8, 8) + rand_range(-8, 8)) >>> 2;
      else if (noisy) value = (clean + rand_range(-24, 24) + rand_range(-24, 24)) >>> 2;
      else value = rand_range(-128, 127) >>> 2;
      ref_model.y[k] = det_model::imax(-32, det_model::imin(31, value));
    end
    for (int j = 0; j < COLUMNS; j++) begin
      for (int i = 0; i < Z; i++) sample_mem[j][i*EQ_W+:EQ_W] = EQ_W'(ref_model.y[j*Z+i]);
    end
    for (int p = 0; p < PATTERNS; p++) begin
      ref_model.p1[p] = rand_range(-80, 80);
      ref_model.p2[p] = rand_range(-64, 64);
      ref_model.scale[p] = rand_range(8, 255);
      ref_model.bias[p] = rand_range(0, 255);
      if (matched) begin
        ref_model.p1[p] = 0;
        ref_model.p2[p] = 0;
        ref_model.scale[p] = 64;
        ref_model.bias[p] = 0;
      end
    end
    if (matched) ref_model.kext = 16;
    ref_model.kext = rand_range(1, 255);
    ref_model.kap  = rand_range(0, 63);
    ref_model.kdec = rand_range(0, 15);
  endtask

  task automatic new_llr();
    for (int j = 0; j < COLUMNS; j++) begin
      for (int i = 0; i < Z; i++) llr_mem[j][i*LLR_FIELD_W+:LLR_FIELD_W] = LLR_FIELD_W'($urandom);
    end
  endtask

  // Command from the model's settings, then the expected fields
  task automatic prepare(bit later, int erase_first, int erase_length);
    ref_model.later = later;
    for (int k = 0; k < N_BITS; k++) begin
      logic [LLR_FIELD_W-1:0] f;
      f = llr_mem[k/Z][(k%Z)*LLR_FIELD_W+:LLR_FIELD_W];
      ref_model.ap[k] = later ? int'($signed(f[APRIORI_W-1:0])) : 0;
      ref_model.erased[k] = (k >= erase_first) && (k < erase_first + erase_length);
    end
    cmd.later = later;
    cmd.erasure.erase_start = (BIT_IDX_W + 1)'(erase_first);
    cmd.erasure.erase_len = (BIT_IDX_W + 1)'(erase_length);
    cmd.target.g1 = TARGET_W'(ref_model.g1);
    cmd.target.g2 = TARGET_W'(ref_model.g2);
    for (int p = 0; p < PATTERNS; p++) begin
      cmd.predictors.pattern[p].p1 = PRED_W'(ref_model.p1[p]);
      cmd.predictors.pattern[p].p2 = PRED_W'(ref_model.p2[p]);
      cmd.predictors.pattern[p].inv_scale = NOISE_W'(ref_model.scale[p]);
      cmd.predictors.pattern[p].bias = NOISE_W'(ref_model.bias[p]);
    end
    k_ext = KEXT_W'(ref_model.kext);
    k_ap  = KAP_W'(ref_model.kap);
    k_dec = KDEC_W'(ref_model.kdec);
    ref_model.run();
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors = 0;
  int max_report = 20;
  int writes = 0;
  int written[COLUMNS][QUARTERS];

  always @(posedge clk) begin
    if (rst_n && llr_req.wr_en) begin
      int q;
      q = 0;
      for (int k = 0; k < QUARTERS; k++) if (llr_req.wr_quarters[k]) q = k;
      written[llr_req.wr_row][q]++;
      writes++;
      for (int i = 0; i < QUARTER_FIELDS; i++) begin
        int bit_index;
        logic [LLR_FIELD_W-1:0] got;
        bit_index = llr_req.wr_row * Z + q * QUARTER_FIELDS + i;
        got = llr_req.wr_data[(q*QUARTER_FIELDS+i)*LLR_FIELD_W+:LLR_FIELD_W];
        if (got !== ref_model.expected[bit_index]) begin
          if (errors < max_report) begin
            $display("MISMATCH bit %0d (row %0d quarter %0d field %0d): got %h expected %h",
                     bit_index, llr_req.wr_row, q, i, got, ref_model.expected[bit_index]);
          end
          errors++;
        end
      end
      for (int k = 0; k < QUARTERS; k++) begin
        if (llr_req.wr_quarters[k]) begin
          llr_mem[llr_req.wr_row][k*LLR_QUARTER_W+:LLR_QUARTER_W] <=
              llr_req.wr_data[k*LLR_QUARTER_W+:LLR_QUARTER_W];
        end
      end
    end
  end

  task automatic clear_counts();
    writes = 0;
    for (int j = 0; j < COLUMNS; j++) for (int q = 0; q < QUARTERS; q++) written[j][q] = 0;
  endtask

  // Runs one pass from the current falling edge. A stop or a reset is given
  // the set number of cycles after the start.
  task automatic run_pass(string name, int stop_after, int reset_after, bit matched);
    int start_cycle, stop_cycle, done_cycle, busy_cycles;
    clear_counts();
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;

    if (reset_after >= 0) begin
      repeat (reset_after) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      if (busy || done) $error("%s: busy or done after reset", name);
      $display("%s: reset %0d cycles after start, %0d window writes", name, reset_after, writes);
      // Nothing in flight may reach the ports once reset has ended
      repeat (2 * LLR_LATENCY + BUF_READ_LATENCY) begin
        if (llr_req.wr_en || llr_req.rd_en || sample_req.en) begin
          $error("%s: port request after reset", name);
        end
        @(negedge clk);
      end
      return;
    end

    busy_cycles = 1;
    stop_cycle  = -1;
    while (!done) begin
      if (busy) busy_cycles++;
      if (stop_after >= 0 && cycle - start_cycle == stop_after) begin
        stop = 1'b1;
        stop_cycle = cycle;
      end
      @(negedge clk);
      stop = 1'b0;
    end
    done_cycle = cycle;

    if (stop_after < 0) begin
      if (done_cycle - start_cycle != PASS_CYCLES) begin
        $error("%s: done %0d cycles after start, expected %0d", name, done_cycle - start_cycle,
               PASS_CYCLES);
      end
      if (writes != COLUMNS * QUARTERS) begin
        $error("%s: %0d window writes, expected %0d", name, writes, COLUMNS * QUARTERS);
      end
      for (int j = 0; j < COLUMNS; j++) begin
        for (int q = 0; q < QUARTERS; q++) begin
          if (written[j][q] != 1) begin
            $error("%s: row %0d quarter %0d written %0d times", name, j, q, written[j][q]);
          end
        end
      end
    end else if (done_cycle - stop_cycle != BUF_READ_LATENCY && stop_after < LAST_WRITE_CYCLE) begin
      $error("%s: done %0d cycles after stop, expected %0d", name, done_cycle - stop_cycle,
             BUF_READ_LATENCY);
    end
    if (busy_cycles != done_cycle - start_cycle) begin
      $error("%s: busy for %0d cycles, expected %0d", name, busy_cycles, done_cycle - start_cycle);
    end
    begin
      int model_errors, dut_errors;
      model_errors = 0;
      dut_errors   = 0;
      for (int k = 0; k < N_BITS; k++) begin
        model_errors += int'(ref_model.expected[k][LLR_MAG_W] != bits[k][0]);
        dut_errors += int'(llr_mem[k/Z][(k%Z)*LLR_FIELD_W+LLR_MAG_W] != bits[k][0]);
      end
      $display("%s: hard-decision errors against the written bits: model %0d, design %0d", name,
               model_errors, dut_errors);
      if (matched && dut_errors > N_BITS / 1000) begin
        $error("%s: %0d hard-decision errors with matched settings", name, dut_errors);
      end
    end
    $display("%s: done after %0d cycles, %0d window writes, %0d mismatches so far", name,
             done_cycle - start_cycle, writes, errors);
    @(negedge clk);
    if (busy) $error("%s: busy after done", name);
  endtask

  // No request after done until the next start, and no trained set from
  // detector passes
  always @(posedge clk) begin
    if (rst_n && !busy && (sample_req.en || llr_req.rd_en || llr_req.wr_en)) begin
      $error("request while idle");
    end
    if (rst_n && (train_pending || (train_set !== {PATTERNS{32'h0}}))) begin
      $error("working predictor set changed by a detector pass");
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  // One pass of a test: what changes before it and how it ends
  typedef struct {
    string name;
    bit    sector;        // new sector
    bit    noisy;
    bit    matched;       // predictors off, low noise: the decisions must be right
    bit    llr;           // new LLR array contents
    bit    later;
    int    erase_first;
    int    erase_length;
    int    stop_after;    // cycles after start, or -1
    int    reset_after;   // reset this many cycles after start, or -1
  } pass_t;

  pass_t passes[$];
  string test;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "first";
    void'($value$plusargs("report=%d", max_report));
    if (test == "first" || test == "all") begin
      passes.push_back('{"first, matched settings", 1, 1, 1, 1, 0, 0, 0, -1, -1});
      passes.push_back('{"first, noisy", 1, 1, 0, 1, 0, 0, 0, -1, -1});
      passes.push_back('{"first, uniform samples", 1, 0, 0, 0, 0, 0, 0, -1, -1});
    end
    if (test == "later" || test == "all") begin
      passes.push_back('{"first", 1, 1, 0, 1, 0, 0, 0, -1, -1});
      passes.push_back('{"later on own output", 0, 1, 0, 0, 1, 0, 0, -1, -1});
      passes.push_back('{"later on random extrinsic", 1, 1, 0, 1, 1, 0, 0, -1, -1});
    end
    if (test == "erasure" || test == "all") begin
      passes.push_back('{"erasure across segment 2/3", 1, 1, 0, 1, 0, SEG_BITS * 3 - 10, 84, -1, -1
                       });
      passes.push_back('{"erasure of window 0 of segment 5", 1, 1, 0, 1, 1, SEG_BITS * 5, WIN_BITS,
                       -1, -1});
      passes.push_back('{"erasure at sector start", 1, 1, 0, 1, 0, 0, 100, -1, -1});
      passes.push_back('{"erasure at sector end", 1, 1, 0, 1, 1, N_BITS - 70, 70, -1, -1});
      passes.push_back('{"erasure inside windows", 1, 1, 0, 1, 0, WIN_BITS * 7 + 1, 63, -1, -1});
      passes.push_back('{"erasure over last windows of segment 1", 1, 1, 0, 1, 1,
                       SEG_BITS * 2 - WIN_BITS, 129, -1, -1});
    end
    if (test == "stop" || test == "all") begin
      passes.push_back('{"stop mid-pass", 1, 1, 0, 1, 1, 0, 0, rand_range(100, 2300), -1});
      passes.push_back('{"stop near the end", 0, 1, 0, 1, 1, 0, 0, rand_range(2380, 2416), -1});
      passes.push_back('{"full pass after stops", 0, 1, 0, 1, 0, 0, 0, -1, -1});
      passes.push_back('{"reset mid-pass", 0, 1, 0, 1, 0, 0, 0, -1, rand_range(50, 2000)});
      passes.push_back('{"start in first cycle after reset", 0, 1, 0, 1, 1, 0, 0, -1, -1});
    end
    if (passes.size() == 0) $fatal(1, "unknown test %s", test);


    cmd = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (passes[n]) begin
      if (passes[n].sector) new_sector(passes[n].noisy, passes[n].matched);
      if (passes[n].llr) new_llr();
      prepare(passes[n].later, passes[n].erase_first, passes[n].erase_length);
      run_pass(passes[n].name, passes[n].stop_after, passes[n].reset_after, passes[n].matched);
    end

    if (errors != 0) $fatal(1, "%0d field mismatches", errors);
    $display("PASS det_%s", test);
    $finish;
  end

endmodule
