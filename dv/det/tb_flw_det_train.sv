// =============================================================================
// tb_flw_det_train.sv : detector training pass testbench
// =============================================================================

module tb_flw_det_train;

  import flw_pkg::*;
  import flw_det_pkg::*;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int ROW_CYCLES = 256;
  localparam int DONE_OFFSET = 8;
  localparam int READ_OFFSET = 1;
  localparam logic [31:0] RESET_PREDICTOR = 32'h0040_0000;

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
  logic busy;
  logic done;
  sample_req_t sample_req;
  logic [SAMPLE_ROW_W-1:0] sample_rdata;
  llr_req_t llr_req;
  logic [LLR_ROW_W-1:0] llr_rdata;
  train_cfg_t train_cfg;
  predictor_set_t pred_active;
  logic load_pulse = 1'b0;
  logic train_load;
  logic train_taken = 1'b0;
  logic train_pending;
  predictor_set_t train_set;

  // The register block holds the load high during reset
  assign train_load = load_pulse || !rst_n;

  flw_det u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_cmd          (cmd),
      .i_ext_scale    (KEXT_W'(16)),
      .i_apriori_scale(KAP_W'(8)),
      .i_dec_scale    (KDEC_W'(1)),
      .i_stop         (stop),
      .o_busy         (busy),
      .o_done         (done),
      .o_sample_req   (sample_req),
      .i_sample_rdata (sample_rdata),
      .o_llr_req      (llr_req),
      .i_llr_rdata    (llr_rdata),
      .i_train_cfg    (train_cfg),
      .i_pred_active  (pred_active),
      .i_train_load   (train_load),
      .i_train_taken  (train_taken),
      .o_train_pending(train_pending),
      .o_train_set    (train_set)
  );

  // ===========================================================================
  // Buffer model
  // ===========================================================================

  // Read data hold until the next read of the port returns
  logic [SAMPLE_ROW_W-1:0] sample_mem[COLUMNS];
  logic [LLR_ROW_W-1:0] llr_mem[COLUMNS];
  logic [SAMPLE_ROW_W-1:0] sample_pipe[BUF_READ_LATENCY-1];
  logic [LLR_ROW_W-1:0] llr_pipe[BUF_READ_LATENCY-1];
  logic [BUF_READ_LATENCY-2:0] sample_valid = '0;
  logic [BUF_READ_LATENCY-2:0] llr_valid = '0;

  always @(posedge clk) begin
    sample_pipe[0] <= sample_mem[sample_req.row];
    llr_pipe[0] <= llr_mem[llr_req.rd_row];
    sample_valid[0] <= sample_req.en;
    llr_valid[0] <= llr_req.rd_en;
    for (int k = 1; k < BUF_READ_LATENCY - 1; k++) begin
      sample_pipe[k] <= sample_pipe[k-1];
      llr_pipe[k] <= llr_pipe[k-1];
      sample_valid[k] <= sample_valid[k-1];
      llr_valid[k] <= llr_valid[k-1];
    end
    if (sample_valid[BUF_READ_LATENCY-2]) sample_rdata <= sample_pipe[BUF_READ_LATENCY-2];
    if (llr_valid[BUF_READ_LATENCY-2]) llr_rdata <= llr_pipe[BUF_READ_LATENCY-2];
  end

  // ===========================================================================
  // Reference models
  // ===========================================================================

  // The trainer of the C model, and a model of the bench below. The design
  // is compared with both.
  import "DPI-C" function void flw_dpi_train_set_active(
    input int pattern,
    input int word
  );
  import "DPI-C" function void flw_dpi_train_load();
  import "DPI-C" function void flw_dpi_train_reset();
  import "DPI-C" function void flw_dpi_train_set_sample(
    input int k,
    input int value
  );
  import "DPI-C" function void flw_dpi_train_set_bit(
    input int k,
    input int value
  );
  import "DPI-C" function int flw_dpi_train_pass(
    input int g1,
    input int g2,
    input int erase_start,
    input int erase_len,
    input int tap_step,
    input int var_step,
    input int rows,
    input int rows_read
  );
  import "DPI-C" function int flw_dpi_train_word(input int pattern);
  import "DPI-C" function int flw_dpi_train_pending();
  import "DPI-C" function void flw_dpi_train_taken();

  // Plain integers in bit order, written from the detector specification.
  // The tables are computed here from their defining formulas.
  class train_model;
    int tap1[PATTERNS];
    int tap2[PATTERNS];
    int variance[PATTERNS];
    int scale[PATTERNS];
    int bias[PATTERNS];
    bit fresh[PATTERNS];

    static function int sat(int x, int lo, int hi);
      return x < lo ? lo : (x > hi ? hi : x);
    endfunction

    // Nearest, ties to even
    static function int rne(int x, int s);
      return s == 0 ? x : (x + (1 <<< (s - 1)) - 1 + ((x >>> s) & 1)) >>> s;
    endfunction

    static function int nrz(int b);
      return 2 * b - 1;
    endfunction

    static function int variance_of(int s);
      if (s == 0) return 129032;
      return sat((2 ** 23 + s * s) / (2 * s * s), 0, 129032);
    endfunction

    static function void tables(int v, output int s, output int w);
      int  x;
      int  m;
      real centre;
      if (v < 64) begin
        s = 255;
        w = 0;
        return;
      end
      x = 16;
      while (((v >> x) & 1) == 0) x--;
      m = (v >> (x - 4)) & 15;
      centre = (2.0 ** x) * (1.0 + (m + 0.5) / 16.0);
      s = sat(int'($floor(2048.0 / $sqrt(centre) + 0.5)), 0, 255);
      w = sat(int'($floor(8.0 * $ln(centre / 64.0) + 0.5)), 0, 255);
    endfunction

    function void load(predictor_set_t set);
      for (int p = 0; p < PATTERNS; p++) begin
        tap1[p]  = 4096 * int'($signed(set.pattern[p].p1)) + 2048;
        tap2[p]  = 4096 * int'($signed(set.pattern[p].p2)) + 2048;
        scale[p] = int'(set.pattern[p].inv_scale);
        bias[p]  = int'(set.pattern[p].bias);
        fresh[p] = 1'b1;
      end
    endfunction

    function predictor_set_t register_set();
      predictor_set_t set;
      for (int p = 0; p < PATTERNS; p++) begin
        set.pattern[p].p1 = PRED_W'(tap1[p] >>> 12);
        set.pattern[p].p2 = PRED_W'(tap2[p] >>> 12);
        set.pattern[p].inv_scale = NOISE_W'(scale[p]);
        set.pattern[p].bias = NOISE_W'(bias[p]);
      end
      return set;
    endfunction

    // Returns the number of updates
    function int run(int y[N_BITS], int b[N_BITS], int bits, int erase_first, int erase_length,
                     int g1, int g2, int tap_step, int var_step);
      int noise[];
      int run_length;
      int updates;
      int last_bit;
      int last_pattern;
      int last_tap1;
      int last_tap2;
      noise = new[bits > 0 ? bits : 1];
      run_length = 0;
      updates = 0;
      last_bit = -10;
      last_pattern = -1;
      last_tap1 = 0;
      last_tap2 = 0;
      for (int k = 0; k < bits; k++) begin
        bit erased;
        int ideal;
        erased = (k >= erase_first) && (k < erase_first + erase_length);
        ideal = 32 * nrz(b[k]) + (k >= 1 ? g1 * nrz(b[k-1]) : 0) + (k >= 2 ? g2 * nrz(b[k-2]) : 0);
        noise[k] = sat(4 * y[k] - ideal, -128, 127);
        if (!erased && run_length >= 4) begin
          int p, q1, q2, f, e, a, v0;
          p = (b[k] << 3) | (b[k-1] << 2) | (b[k-2] << 1) | b[k-3];
          if (last_bit == k - 1 && last_pattern == p) begin
            q1 = last_tap1 >>> 12;
            q2 = last_tap2 >>> 12;
          end else begin
            q1 = tap1[p] >>> 12;
            q2 = tap2[p] >>> 12;
          end
          f = sat((64 * noise[k] + q1 * noise[k-1] + q2 * noise[k-2]) >>> 3, -2048, 2047);
          e = sat((64 * noise[k] + q1 * noise[k-1] + q2 * noise[k-2]) >>> 7, -128, 127);
          last_bit = k;
          last_pattern = p;
          last_tap1 = tap1[p];
          last_tap2 = tap2[p];
          tap1[p] = sat(tap1[p] - rne(f * noise[k-1], tap_step), -524288, 524287);
          tap2[p] = sat(tap2[p] - rne(f * noise[k-2], tap_step), -524288, 524287);
          a = e < -127 ? 127 : (e < 0 ? -e : e);
          v0 = fresh[p] ? 256 * variance_of(scale[p]) : variance[p];
          variance[p] = v0 + rne(2048 * a * a - v0, var_step);
          fresh[p] = 1'b0;
          tables(variance[p] >>> 8, scale[p], bias[p]);
          updates++;
        end
        run_length = erased ? 0 : run_length + 1;
      end
      return updates;
    endfunction
  endclass

  train_model model = new();

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  typedef enum {
    BITS_RANDOM,
    BITS_ONES,
    BITS_ZEROS,
    BITS_PERIOD2,
    BITS_PERIOD3,
    BITS_RUNS
  } bits_e;

  int bits[N_BITS];
  int samples[N_BITS];
  int g1;
  int g2;

  // Samples follow the target with correlated noise, or are uniform
  task automatic new_sector(bits_e kind, bit uniform, int spread);
    int previous;
    g1 = rand_range(-40, 40);
    g2 = rand_range(-32, 32);
    if ($urandom_range(7) == 0) begin
      g1 = rand_range(-128, 127);
      g2 = rand_range(-128, 127);
    end
    for (int k = 0; k < N_BITS; k++) begin
      case (kind)
        BITS_ONES:    bits[k] = 1;
        BITS_ZEROS:   bits[k] = 0;
        BITS_PERIOD2: bits[k] = k % 2;
        BITS_PERIOD3: bits[k] = int'(k % 3 == 0);
        BITS_RUNS:    bits[k] = (k / rand_range(1, 4)) % 2;
        default:      bits[k] = $urandom_range(1);
      endcase
    end
    previous = 0;
    for (int k = 0; k < N_BITS; k++) begin
      int clean, fresh_noise, value;
      clean = 32 * train_model::nrz(bits[k]) + (k >= 1 ? g1 * train_model::nrz(bits[k-1]) : 0) +
          (k >= 2 ? g2 * train_model::nrz(bits[k-2]) : 0);
      fresh_noise = rand_range(-spread, spread) + rand_range(-spread, spread);
      if (uniform) value = rand_range(-128, 127) >>> 2;
      else value = (clean + fresh_noise + (previous * 5) / 8) >>> 2;
      previous   = fresh_noise;
      samples[k] = train_model::sat(value, -32, 31);
    end
    for (int j = 0; j < COLUMNS; j++) begin
      for (int i = 0; i < Z; i++) begin
        logic [LLR_FIELD_W-1:0] field;
        field = LLR_FIELD_W'($urandom);
        field[LLR_MAG_W] = bits[j*Z+i][0];
        sample_mem[j][i*EQ_W+:EQ_W] = EQ_W'(samples[j*Z+i]);
        llr_mem[j][i*LLR_FIELD_W+:LLR_FIELD_W] = field;
      end
    end
    for (int k = 0; k < N_BITS; k++) begin
      flw_dpi_train_set_sample(k, samples[k]);
      flw_dpi_train_set_bit(k, bits[k]);
    end
  endtask

  function automatic predictor_set_t random_set();
    predictor_set_t set;
    for (int p = 0; p < PATTERNS; p++) begin
      set.pattern[p].p1 = PRED_W'(rand_range(-128, 127));
      set.pattern[p].p2 = PRED_W'(rand_range(-128, 127));
      set.pattern[p].inv_scale = NOISE_W'(rand_range(0, 255));
      set.pattern[p].bias = NOISE_W'(rand_range(0, 255));
    end
    return set;
  endfunction

  // Every tap at one rail, the other fields random
  function automatic predictor_set_t rail_set(int tap);
    predictor_set_t set;
    set = random_set();
    for (int p = 0; p < PATTERNS; p++) begin
      set.pattern[p].p1 = PRED_W'(tap);
      set.pattern[p].p2 = PRED_W'(tap);
    end
    return set;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors = 0;
  int max_report = 20;
  int start_cycle = -1;
  int reads = 0;
  bit expect_pending = 1'b0;

  function automatic void fail(string text);
    if (errors < max_report) $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Row j of a training pass is read in cycle 1 + 256 j, on both ports
  always @(posedge clk) begin
    if (rst_n && (sample_req.en || llr_req.rd_en || llr_req.wr_en)) begin
      int expected_cycle;
      expected_cycle = start_cycle + READ_OFFSET + ROW_CYCLES * reads;
      if (llr_req.wr_en) fail("LLR write in a training pass");
      if (!(sample_req.en && llr_req.rd_en)) fail("sample and LLR reads apart");
      if (sample_req.we) fail("sample write in a training pass");
      if (llr_req.rd_quarters != '1) fail("LLR read of part of a row");
      if (int'(sample_req.row) != reads || int'(llr_req.rd_row) != reads) begin
        fail($sformatf("row %0d read, expected %0d", sample_req.row, reads));
      end
      if (int'(cycle) != expected_cycle) begin
        fail($sformatf("row %0d read in cycle %0d, expected %0d", reads, cycle, expected_cycle));
      end
      if (!busy) fail("read while idle");
      reads++;
    end
  end

  function automatic void c_model_load(predictor_set_t set);
    for (int p = 0; p < PATTERNS; p++) flw_dpi_train_set_active(p, int'(set.pattern[p]));
    flw_dpi_train_load();
  endfunction

  function automatic void compare_set(string name);
    predictor_set_t expected;
    expected = model.register_set();
    if (train_pending !== (flw_dpi_train_pending() != 0)) begin
      fail($sformatf("%s: pending %b, C model %0d", name, train_pending, flw_dpi_train_pending()));
    end
    for (int p = 0; p < PATTERNS; p++) begin
      if (train_set.pattern[p] !== flw_dpi_train_word(p)) begin
        fail($sformatf(
             "%s: pattern %0d word %h, C model %h",
             name,
             p,
             train_set.pattern[p],
             flw_dpi_train_word(
                 p
             )
             ));
      end
    end
    for (int p = 0; p < PATTERNS; p++) begin
      if (train_set.pattern[p] !== expected.pattern[p]) begin
        fail($sformatf(
             "%s: pattern %0d p1 %0d p2 %0d scale %0d bias %0d, expected %0d %0d %0d %0d",
             name,
             p,
             $signed(
                 train_set.pattern[p].p1
             ),
             $signed(
                 train_set.pattern[p].p2
             ),
             train_set.pattern[p].inv_scale,
             train_set.pattern[p].bias,
             $signed(
                 expected.pattern[p].p1
             ),
             $signed(
                 expected.pattern[p].p2
             ),
             expected.pattern[p].inv_scale,
             expected.pattern[p].bias
             ));
      end
    end
  endfunction

  // One load at the current falling edge, as the register block gives it
  task automatic load(predictor_set_t set);
    pred_active = set;
    load_pulse  = 1'b1;
    @(negedge clk);
    load_pulse = 1'b0;
    model.load(set);
    c_model_load(set);
    expect_pending = 1'b0;
  endtask

  task automatic take();
    train_taken = 1'b1;
    @(negedge clk);
    train_taken = 1'b0;
    flw_dpi_train_taken();
    expect_pending = 1'b0;
    if (train_pending) fail("pending after taken");
  endtask

  // ===========================================================================
  // Training pass
  // ===========================================================================

  // Runs one training pass from the current falling edge. A stop, a load or
  // a reset is given the set number of cycles after the start.
  task automatic run_train(string name, int rows, int erase_first, int erase_length, int stop_after,
                           int load_after, int reset_after, int tap_step_set = -1);
    int tap_step, var_step, rows_read, done_cycle, updates, busy_cycles;
    bit loaded;
    predictor_set_t load_set;
    tap_step = $urandom_range(3) == 0 ? rand_range(0, 15) : rand_range(0, 5);
    if (tap_step_set >= 0) tap_step = tap_step_set;
    var_step = rand_range(0, 10);
    cmd = '0;
    cmd.train = 1'b1;
    cmd.train_rows = ROW_W'(rows);
    cmd.later = 1'b1;
    cmd.erasure.erase_start = (BIT_IDX_W + 1)'(erase_first);
    cmd.erasure.erase_len = (BIT_IDX_W + 1)'(erase_length);
    cmd.target.g1 = TARGET_W'(g1);
    cmd.target.g2 = TARGET_W'(g2);
    cmd.predictors = random_set();
    train_cfg = '0;
    train_cfg.tap_step = 4'(tap_step);
    train_cfg.var_step = 4'(var_step);
    train_cfg.enable = 1'b1;
    train_cfg.rows = ROW_W'(rand_range(0, 255));
    load_set = random_set();

    reads = 0;
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    train_cfg = '0;

    busy_cycles = 0;
    rows_read = rows;
    loaded = 1'b0;
    forever begin
      int elapsed;
      elapsed = cycle - start_cycle;
      if (busy) busy_cycles++;
      if (train_pending) fail($sformatf("%s: pending shown during the pass", name));
      if (reset_after >= 0 && elapsed == reset_after) begin
        rst_n = 1'b0;
        pred_active = {PATTERNS{RESET_PREDICTOR}};
        @(negedge clk);
        rst_n = 1'b1;
        model.load(pred_active);
        flw_dpi_train_reset();
        expect_pending = 1'b0;
        if (busy || done) fail($sformatf("%s: busy or done after reset", name));
        if (train_pending) fail($sformatf("%s: pending after reset", name));
        compare_set({name, ", after reset"});
        $display("%s: reset %0d cycles after start", name, reset_after);
        return;
      end
      if (stop_after >= 0 && elapsed == stop_after) begin
        stop = 1'b1;
        rows_read = train_model::sat((stop_after - 1) / ROW_CYCLES + 1, 0, rows);
      end
      if (load_after >= 0 && elapsed == load_after) begin
        pred_active = load_set;
        load_pulse  = 1'b1;
        loaded      = 1'b1;
      end
      if (done) break;
      @(negedge clk);
      stop = 1'b0;
      load_pulse = 1'b0;
    end
    done_cycle = cycle - start_cycle;

    if (done_cycle != ROW_CYCLES * rows_read + DONE_OFFSET) begin
      fail($sformatf(
           "%s: done %0d cycles after start, expected %0d",
           name,
           done_cycle,
           ROW_CYCLES * rows_read + DONE_OFFSET
           ));
    end
    if (busy_cycles != done_cycle) begin
      fail($sformatf("%s: busy for %0d cycles, expected %0d", name, busy_cycles, done_cycle));
    end
    if (reads != rows_read)
      fail($sformatf("%s: %0d rows read, expected %0d", name, reads, rows_read));

    if (loaded) begin
      model.load(load_set);
      c_model_load(load_set);
      updates = 0;
      expect_pending = 1'b0;
    end else begin
      int c_updates;
      updates = model.run(samples, bits, Z * rows_read, erase_first, erase_length, g1, g2, tap_step,
                          var_step);
      c_updates = flw_dpi_train_pass(g1, g2, erase_first, erase_length, tap_step, var_step, rows,
                                     rows_read);
      if (c_updates != updates) begin
        fail($sformatf(
             "%s: %0d updates in the bench model, %0d in the C model", name, updates, c_updates));
      end
      if (updates > 0) expect_pending = 1'b1;
    end

    @(negedge clk);
    stop = 1'b0;
    load_pulse = 1'b0;
    if (busy) fail($sformatf("%s: busy after done", name));
    if (train_pending !== expect_pending) begin
      fail($sformatf("%s: pending %b after done, expected %b", name, train_pending, expect_pending
           ));
    end
    compare_set(name);
    $display("%s: %0d rows, steps %0d and %0d, %0d updates, done after %0d cycles, %0d errors",
             name, rows_read, tap_step, var_step, updates, done_cycle, errors);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  string test;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($value$plusargs("report=%d", max_report));
    cmd = '0;
    train_cfg = '0;
    pred_active = {PATTERNS{RESET_PREDICTOR}};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model.load(pred_active);
    flw_dpi_train_reset();
    compare_set("reset");
    if (train_pending) fail("pending after reset");

    if (test == "back_to_back" || test == "all") begin
      // Every update of these passes follows one of the same pattern one or
      // two bits before it
      new_sector(BITS_ONES, 0, 24);
      run_train("back to back, pattern 15", 2, 0, 0, -1, -1, -1);
      new_sector(BITS_ZEROS, 0, 40);
      run_train("back to back, pattern 0", 1, 0, 0, -1, -1, -1);
      new_sector(BITS_PERIOD2, 0, 24);
      run_train("patterns 5 and 10 alternating", 2, 0, 0, -1, -1, -1);
      new_sector(BITS_PERIOD3, 0, 24);
      run_train("period of three bits", 2, 0, 0, -1, -1, -1);
      new_sector(BITS_RUNS, 0, 24);
      run_train("short runs", 3, 0, 0, -1, -1, -1);
      take();
      new_sector(BITS_ONES, 1, 0);
      run_train("back to back, uniform samples", 1, 0, 0, -1, -1, -1);
    end

    if (test == "passes" || test == "all") begin
      new_sector(BITS_RANDOM, 0, 24);
      run_train("random bits, one row", 1, 0, 0, -1, -1, -1);
      run_train("random bits, erasure inside", 4, rand_range(10, 900), rand_range(1, 60), -1, -1,
                -1);
      take();
      load(random_set());
      new_sector(BITS_RANDOM, 1, 0);
      run_train("uniform samples after a load", 3, 0, 0, -1, -1, -1);
      new_sector(BITS_RANDOM, 0, 48);
      run_train("erasure at the start", 2, 0, rand_range(1, 6), -1, -1, -1);
      run_train("erasure over a row boundary", 3, Z - 3, 5, -1, -1, -1);
      run_train("whole pass erased", 1, 0, Z, -1, -1, -1);
      take();
      run_train("no update, nothing pending", 1, 0, Z, -1, -1, -1);
      new_sector(BITS_RANDOM, 0, 24);
      run_train("full sector", COLUMNS, 0, 0, -1, -1, -1);
      take();
      load(rail_set(-128));
      new_sector(BITS_RANDOM, 1, 0);
      run_train("taps from the negative rail", 1, 0, 0, -1, -1, -1, 0);
      take();
      load(rail_set(127));
      run_train("taps from the positive rail", 1, 0, 0, -1, -1, -1, 0);
    end

    if (test == "stop" || test == "all") begin
      new_sector(BITS_RANDOM, 0, 24);
      run_train("stop in a read cycle", 6, 0, 0, 1 + ROW_CYCLES * 2, -1, -1);
      run_train("stop before a read", 6, 0, 0, ROW_CYCLES * 3, -1, -1);
      run_train("stop in the first cycle", 4, 0, 0, 1, -1, -1);
      run_train("stop mid-row", 8, 0, 0, rand_range(2, ROW_CYCLES * 7), -1, -1);
      run_train("stop after the last read", 3, 0, 0, ROW_CYCLES * 2 + 10, -1, -1);
      run_train("stop in the done cycle", 2, 0, 0, ROW_CYCLES * 2 + DONE_OFFSET, -1, -1);
    end

    if (test == "load" || test == "all") begin
      new_sector(BITS_RANDOM, 0, 24);
      run_train("load mid-pass", 3, 0, 0, -1, rand_range(20, 700), -1);
      run_train("load in the second cycle", 2, 0, 0, -1, 1, -1);
      run_train("load in the done cycle", 2, 0, 0, -1, ROW_CYCLES * 2 + DONE_OFFSET, -1);
      run_train("training after loads", 2, 0, 0, -1, -1, -1);
      load(random_set());
      if (train_pending) fail("pending after a load");
      compare_set("after a load");
    end

    if (test == "reset" || test == "all") begin
      new_sector(BITS_RANDOM, 0, 24);
      run_train("pending before reset", 1, 0, 0, -1, -1, -1);
      run_train("reset mid-pass", 4, 0, 0, -1, -1, rand_range(5, 900));
      run_train("start in the first cycle after reset", 2, 0, 0, -1, -1, -1);
    end

    repeat (4) @(negedge clk);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS det_train_%s", test);
    $finish;
  end

endmodule
