// =============================================================================
// tb_model_det.sv : flw_det against the C reference model
// =============================================================================

module tb_model_det;

  timeunit 1ns; timeprecision 1ps;

  import flw_pkg::*;
  import flw_model_dpi_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned PASS_WATCHDOG = 10_000;
  localparam int unsigned DONE_CYCLE = 2420;
  localparam int unsigned LAST_WRITE_CYCLE = 2417;
  localparam int unsigned SEG_BITS = N_BITS / 8;
  localparam int unsigned REPORT_LIMIT = 8;

  // Parameter vector layout of the model
  localparam int unsigned P_G1 = 0;
  localparam int unsigned P_G2 = 1;
  localparam int unsigned P_P1 = 2;
  localparam int unsigned P_P2 = P_P1 + PATTERNS;
  localparam int unsigned P_SCALE = P_P2 + PATTERNS;
  localparam int unsigned P_BIAS = P_SCALE + PATTERNS;
  localparam int unsigned P_K_EXT = P_BIAS + PATTERNS;
  localparam int unsigned P_K_AP = P_K_EXT + 1;
  localparam int unsigned P_K_DEC = P_K_EXT + 2;
  localparam int unsigned P_LATER = P_K_EXT + 3;
  localparam int unsigned P_ERASE_START = P_K_EXT + 4;
  localparam int unsigned P_ERASE_LEN = P_K_EXT + 5;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           start;
  det_cmd_t                       cmd;
  logic        [             7:0] ext_scale;
  logic        [             5:0] apriori_scale;
  logic        [             3:0] dec_scale;
  logic                           stop;
  logic                           busy;
  logic                           done;
  sample_req_t                    sample_req;
  logic        [SAMPLE_ROW_W-1:0] sample_rdata;
  llr_req_t                       llr_req;
  logic        [   LLR_ROW_W-1:0] llr_rdata;

  always #1.25 clk = !clk;

  flw_det u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_cmd          (cmd),
      .i_ext_scale    (ext_scale),
      .i_apriori_scale(apriori_scale),
      .i_dec_scale    (dec_scale),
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
      .o_train_pending(),
      .o_train_set    ()
  );

  // ===========================================================================
  // Buffer port model
  // ===========================================================================

  logic [SAMPLE_ROW_W-1:0] sample_mem[COLUMNS];
  logic [   LLR_ROW_W-1:0] llr_mem   [COLUMNS];

  logic sample_valid_1, sample_valid_2;
  logic [SAMPLE_ROW_W-1:0] sample_data_1, sample_data_2;
  logic [QUARTERS-1:0] llr_quarters_1, llr_quarters_2;
  logic [LLR_ROW_W-1:0] llr_data_1, llr_data_2;

  int unsigned cycle;
  int unsigned last_write;
  int unsigned last_request;
  int unsigned port_errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (sample_req.en || llr_req.rd_en || llr_req.wr_en) last_request <= cycle;

    // Sample reads
    sample_valid_1 <= sample_req.en && !sample_req.we;
    sample_data_1  <= sample_mem[sample_req.row];
    sample_valid_2 <= sample_valid_1;
    sample_data_2  <= sample_data_1;
    if (sample_valid_2) sample_rdata <= sample_data_2;

    // LLR quarter reads, unread quarters hold
    llr_quarters_1 <= llr_req.rd_en ? llr_req.rd_quarters : '0;
    llr_data_1     <= llr_mem[llr_req.rd_row];
    llr_quarters_2 <= llr_quarters_1;
    llr_data_2     <= llr_data_1;
    for (int q = 0; q < QUARTERS; q++) begin
      if (llr_quarters_2[q])
        llr_rdata[q*LLR_QUARTER_W+:LLR_QUARTER_W] <= llr_data_2[q*LLR_QUARTER_W+:LLR_QUARTER_W];
    end

    // LLR quarter writes
    if (llr_req.wr_en) begin
      last_write <= cycle;
      for (int q = 0; q < QUARTERS; q++) begin
        if (llr_req.wr_quarters[q])
          llr_mem[llr_req.wr_row][q*LLR_QUARTER_W+:LLR_QUARTER_W] <= llr_req.wr_data[q*LLR_QUARTER_W+:LLR_QUARTER_W];
      end
    end

    // Port rules of the unit section
    if (rst_n && sample_req.en && (sample_req.we || sample_req.row >= ROW_W'(COLUMNS))) begin
      port_errors <= port_errors + 1;
      $display("ERROR cycle %0d: sample request row %0d we %0b", cycle, sample_req.row,
               sample_req.we);
    end
    if (rst_n && llr_req.rd_en && llr_req.wr_en) begin
      port_errors <= port_errors + 1;
      $display("ERROR cycle %0d: LLR read and write in one cycle", cycle);
    end
    if (rst_n && llr_req.wr_en && ($countones(
            llr_req.wr_quarters
        ) != 1 || llr_req.wr_row >= ROW_W'(COLUMNS))) begin
      port_errors <= port_errors + 1;
      $display("ERROR cycle %0d: LLR write row %0d quarters %b", cycle, llr_req.wr_row,
               llr_req.wr_quarters);
    end
  end

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  int unsigned  errors;
  int unsigned  report_limit;

  task automatic load_arrays();
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) begin
        sample_mem[r][i*EQ_W+:EQ_W] = samples[Z*r+i][EQ_W-1:0];
        llr_mem[r][i*LLR_FIELD_W+:LLR_FIELD_W] = fields[Z*r+i][LLR_FIELD_W-1:0];
      end
    end
  endtask

  function automatic logic signed [7:0] random_signed(int magnitude);
    return 8'($signed($urandom_range(2 * magnitude, 0)) - magnitude);
  endfunction

  task automatic randomize_cfg(bit wild);
    param[P_G1] = wild ? int'(random_signed(127)) : int'(param[P_G1]) + int'(random_signed(4));
    param[P_G2] = wild ? int'(random_signed(127)) : int'(random_signed(6));
    for (int p = 0; p < PATTERNS; p++) begin
      param[P_P1+p] = wild ? int'(random_signed(127)) : int'(random_signed(12));
      param[P_P2+p] = wild ? int'(random_signed(127)) : int'(random_signed(8));
      param[P_SCALE+p] = wild ? int'($urandom_range(255, 0)) :
          param[P_SCALE+p] + int'($urandom_range(16, 0)) - 8;
      param[P_BIAS+p] = wild ? int'($urandom_range(255, 0)) : int'($urandom_range(6, 0));
    end
    param[P_K_EXT] = wild ? int'($urandom_range(255, 0)) : int'($urandom_range(16, 4));
    param[P_K_AP]  = int'($urandom_range(63, 0));
    param[P_K_DEC] = int'($urandom_range(15, 0));
  endtask

  task automatic apply_cmd();
    cmd.later = param[P_LATER] != 0;
    cmd.erasure.erase_start = (BIT_IDX_W + 1)'(param[P_ERASE_START]);
    cmd.erasure.erase_len = (BIT_IDX_W + 1)'(param[P_ERASE_LEN]);
    cmd.target.g1 = TARGET_W'(param[P_G1]);
    cmd.target.g2 = TARGET_W'(param[P_G2]);
    for (int p = 0; p < PATTERNS; p++) begin
      cmd.predictors.pattern[p].p1 = PRED_W'(param[P_P1+p]);
      cmd.predictors.pattern[p].p2 = PRED_W'(param[P_P2+p]);
      cmd.predictors.pattern[p].inv_scale = NOISE_W'(param[P_SCALE+p]);
      cmd.predictors.pattern[p].bias = NOISE_W'(param[P_BIAS+p]);
    end
    ext_scale = 8'(param[P_K_EXT]);
    apriori_scale = 6'(param[P_K_AP]);
    dec_scale = 4'(param[P_K_DEC]);
  endtask

  // Cycle of the write of window w of engine e, as the pass timing gives it
  function automatic int unsigned write_cycle(int unsigned engine, int unsigned window);
    return LAST_WRITE_CYCLE - 32 * (71 - window) - (7 - engine);
  endfunction

  task automatic run_pass(string name, int unsigned stop_cycle = 0);
    int unsigned start_cycle;
    int unsigned mismatches;
    int unsigned window_errors[N_BITS/64];

    model_det_pass();
    load_arrays();
    apply_cmd();

    @(negedge clk);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    while (!done) begin
      stop = stop_cycle != 0 && cycle - start_cycle == stop_cycle;
      @(negedge clk);
      if (cycle - start_cycle > PASS_WATCHDOG)
        $fatal(1, "%s: no o_done after %0d cycles", name, PASS_WATCHDOG);
    end
    stop = 1'b0;
    if (stop_cycle == 0 && (cycle - start_cycle != DONE_CYCLE || last_write - start_cycle != LAST_WRITE_CYCLE)) begin
      errors++;
      $display("ERROR %s: o_done in cycle %0d, last write in cycle %0d, expected %0d and %0d",
               name, cycle - start_cycle, last_write - start_cycle, DONE_CYCLE, LAST_WRITE_CYCLE);
    end
    // o_done follows the stop by the read latency, and no request follows the stop
    if (stop_cycle != 0 && (last_request - start_cycle > stop_cycle
                            || cycle - start_cycle != stop_cycle + BUF_READ_LATENCY)) begin
      errors++;
      $display("ERROR %s: stop in cycle %0d, last request in cycle %0d, o_done in cycle %0d", name,
               stop_cycle, last_request - start_cycle, cycle - start_cycle);
    end
    @(negedge clk);

    // Windows not written before a stop keep their old fields
    if (stop_cycle != 0) begin
      for (int k = 0; k < N_BITS; k++) begin
        if (write_cycle(k / SEG_BITS, (k % SEG_BITS) / 64) > stop_cycle) expected[k] = fields[k];
      end
    end

    mismatches = 0;
    window_errors = '{default: 0};
    for (int k = 0; k < N_BITS; k++) begin
      logic [LLR_FIELD_W-1:0] seen;
      seen = llr_mem[k/Z][(k%Z)*LLR_FIELD_W+:LLR_FIELD_W];
      if (seen != expected[k][LLR_FIELD_W-1:0]) begin
        window_errors[k/64]++;
        if (mismatches < report_limit) begin
          $display("ERROR %s: bit %0d sample %0d old field %02h expected %02h seen %02h", name, k,
                   samples[k], fields[k], expected[k], seen);
        end
        mismatches++;
      end
    end
    $display("%s: %0d of %0d fields differ (later %0d, erasure %0d+%0d, stop %0d)", name,
             mismatches, N_BITS, param[P_LATER], param[P_ERASE_START], param[P_ERASE_LEN],
             stop_cycle);
    for (int w = 0; w < N_BITS / 64; w++) begin
      if (window_errors[w] != 0) begin
        $display("%s: engine %0d window %0d, %0d fields differ", name, w / 72, w % 72,
                 window_errors[w]);
      end
    end
    errors += mismatches;
    for (int k = 0; k < N_BITS; k++) fields[k] = 8'(llr_mem[k/Z][(k%Z)*LLR_FIELD_W+:LLR_FIELD_W]);
  endtask

  initial begin
    int seed;
    int snr;
    int offset;

    errors = 0;
    port_errors = 0;
    if (!$value$plusargs("report_limit=%d", report_limit)) report_limit = REPORT_LIMIT;
    cycle = 0;
    last_write = 0;
    last_request = 0;
    rst_n = 1'b0;
    start = 1'b0;
    stop = 1'b0;
    cmd = '0;
    ext_scale = '0;
    apriori_scale = '0;
    dec_scale = '0;
    sample_rdata = '0;
    llr_rdata = '0;

    if (flw_dpi_rd_init() != 0) $fatal(1, "model self test failed");
    seed = int'($urandom);
    snr  = int'($urandom_range(900, 450));
    model_plant(seed, snr);
    foreach (fields[k]) fields[k] = 8'($urandom_range(31, 0));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if ($test$plusargs("stop")) begin
      // First and later passes stopped in mid-pass
      model_plant_cfg(snr);
      run_pass("first_stop", $urandom_range(2400, 40));
      foreach (fields[k]) fields[k] = 8'($urandom_range(31, 0));
      model_plant_cfg(snr);
      param[P_LATER] = 1;
      run_pass("later_stop", $urandom_range(2400, 40));
    end else begin
      // First pass on the plant's own settings
      model_plant_cfg(snr);
      run_pass("first_plant");

      // First pass with perturbed taps and an erasure across a segment boundary
      randomize_cfg(1'b0);
      offset = int'($urandom_range(70, 1));
      param[P_ERASE_START] = int'(SEG_BITS * $urandom_range(7, 1)) - offset;
      param[P_ERASE_LEN] = offset + int'($urandom_range(130, 1));
      run_pass("first_erasure");

      // Later pass on random decoder-form fields, span on a window boundary
      foreach (fields[k]) fields[k] = 8'($urandom_range(31, 0));
      randomize_cfg(1'b0);
      param[P_LATER] = 1;
      param[P_ERASE_START] = 64 * int'($urandom_range(575, 0));
      param[P_ERASE_LEN] = 64 * int'($urandom_range(3, 1));
      run_pass("later_random");

      // Later pass with every field at its extremes, span from bit 0
      foreach (fields[k])
      fields[k] = 8'(($urandom_range(1, 0) != 0) ? 8 : 7) | 8'($urandom_range(1, 0) << 4);
      randomize_cfg(1'b1);
      param[P_LATER] = 1;
      param[P_ERASE_START] = 0;
      param[P_ERASE_LEN] = int'($urandom_range(130, 1));
      run_pass("later_wild");

      // First pass with random taps, saturating costs
      randomize_cfg(1'b1);
      param[P_LATER] = 0;
      param[P_ERASE_START] = N_BITS - int'($urandom_range(100, 1));
      param[P_ERASE_LEN] = N_BITS - param[P_ERASE_START];
      run_pass("first_wild");
    end

    if (errors != 0 || port_errors != 0) begin
      $error("model_det: %0d field or timing errors, %0d port errors", errors, port_errors);
    end else begin
      $display("PASS %s", $test$plusargs("stop") ? "model_det_stop" : "model_det");
    end
    $finish;
  end

endmodule
