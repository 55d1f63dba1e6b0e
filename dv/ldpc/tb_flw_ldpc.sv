// =============================================================================
// tb_flw_ldpc.sv : decoder unit testbench
// =============================================================================

module tb_flw_ldpc;

  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_ldpc_ref_pkg::*;

  localparam int WATCHDOG_CYCLES = 4_000_000;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic start = 1'b0;
  ldpc_cmd_t cmd = '0;
  logic [2:0] alpha = 3'd6;
  logic stop = 1'b0;
  logic busy;
  logic done;
  ldpc_result_t result;
  llr_req_t llr_req;
  logic [LLR_ROW_W-1:0] llr_rdata;

  flw_ldpc u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_cmd      (cmd),
      .i_alpha    (alpha),
      .i_stop     (stop),
      .o_busy     (busy),
      .o_done     (done),
      .o_result   (result),
      .o_llr_req  (llr_req),
      .i_llr_rdata(llr_rdata)
  );

  // ===========================================================================
  // LLR array model
  // ===========================================================================

  logic [LLR_ROW_W-1:0] llr_mem[COLUMNS];
  logic [LLR_ROW_W-1:0] read_pipe[BUF_READ_LATENCY-1];

  always @(posedge clk) begin
    read_pipe[0] <= llr_req.rd_en ? llr_mem[llr_req.rd_row] : 'x;
    for (int k = 1; k < BUF_READ_LATENCY - 1; k++) read_pipe[k] <= read_pipe[k-1];
    llr_rdata <= read_pipe[BUF_READ_LATENCY-2];
    if (rst_n && llr_req.wr_en) begin
      for (int q = 0; q < QUARTERS; q++) begin
        if (llr_req.wr_quarters[q]) begin
          llr_mem[llr_req.wr_row][q*LLR_QUARTER_W+:LLR_QUARTER_W] <=
              llr_req.wr_data[q*LLR_QUARTER_W+:LLR_QUARTER_W];
        end
      end
    end
  end

  // ===========================================================================
  // Port monitor
  // ===========================================================================

  int start_cycle = 0;
  int done_cycle = -1;
  int reads[$];
  int read_rows[$];
  int writes[$];
  int write_rows[$];
  int busy_errors = 0;
  bit round_open = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (start) begin
        start_cycle = cycle;
        round_open  = 1;
        reads.delete();
        read_rows.delete();
        writes.delete();
        write_rows.delete();
        done_cycle = -1;
      end
      if (round_open) begin
        if (llr_req.rd_en) begin
          reads.push_back(cycle - start_cycle);
          read_rows.push_back(int'(llr_req.rd_row));
        end
        if (llr_req.wr_en) begin
          writes.push_back(cycle - start_cycle);
          write_rows.push_back(int'(llr_req.wr_row));
        end
        if ((cycle > start_cycle) && !busy) busy_errors++;
        if (done) begin
          done_cycle = cycle - start_cycle;
          round_open = 0;
        end
      end else if (busy && !start && cycle > 0) begin
        busy_errors++;
      end
    end
  end

  // ===========================================================================
  // Round driver and checks
  // ===========================================================================

  int errors = 0;
  int rounds = 0;

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("round %0d: %s", rounds, what);
    end
  endtask

  task automatic load_channel();
    for (int j = 0; j < COLUMNS; j++) begin
      for (int i = 0; i < Z; i++) begin
        llr_mem[j][i*LLR_FIELD_W+:LLR_FIELD_W] = {ch_hard[256*j+i], 4'(ch_mag[256*j+i])};
      end
    end
  endtask

  // Runs one round on the device and checks it against the reference.
  // stop_at is the cycle of the stop, 0 for none, and hold keeps it high.
  // at_once raises i_start in the current cycle rather than the next.
  task automatic run_round(int limit, int alpha_code, int stop_at, bit hold, output int cycles,
                           input bit at_once = 0);
    int expected_reads;
    int field_errors;
    load_channel();
    decode(limit, alpha_code, stop_at);
    rounds++;

    if (!at_once) @(posedge clk);
    start <= 1'b1;
    cmd.iter_limit <= 6'(limit);
    cmd.first_round <= 1'($urandom);
    alpha <= 3'(alpha_code);
    @(posedge clk);
    start <= 1'b0;
    alpha <= 3'($urandom);
    cmd   <= '0;
    for (int c = 1; !done; c++) begin
      stop <= (stop_at != 0) && ((c == stop_at) || (hold && c >= stop_at));
      @(posedge clk);
    end
    stop <= 1'b0;
    @(posedge clk);
    cycles = done_cycle;

    // Result and timing
    check(result.syndrome_zero == res_syndrome_zero, $sformatf(
          "syndrome_zero %0d expected %0d", result.syndrome_zero, res_syndrome_zero));
    check(int'(result.iterations) == res_iterations, $sformatf(
          "iterations %0d expected %0d", result.iterations, res_iterations));
    check(int'(result.changed) == res_changed, $sformatf(
          "changed %0d expected %0d", result.changed, res_changed));
    check(done_cycle == res_edges + CYCLES_AFTER_LAYERS, $sformatf(
          "done in cycle %0d expected %0d", done_cycle, res_edges + CYCLES_AFTER_LAYERS));
    check(busy_errors == 0, "busy not high from start to done");

    // Read and write order
    expected_reads = res_edges + COLUMNS;
    check(reads.size() == expected_reads, $sformatf(
          "%0d reads expected %0d", reads.size(), expected_reads));
    check(writes.size() == COLUMNS, $sformatf("%0d writes expected %0d", writes.size(), COLUMNS));
    if (reads.size() == expected_reads && writes.size() == COLUMNS) begin
      for (int k = 0; k < res_edges; k++) begin
        check(
            reads[k] == FIRST_READ + k && read_rows[k] == int'(CODE_SCHEDULE[k%CODE_EDGES].column),
            $sformatf("read %0d in cycle %0d of row %0d", k, reads[k], read_rows[k]));
      end
      for (int j = 0; j < COLUMNS; j++) begin
        check(reads[res_edges+j] == res_edges + OUT_READ + j && read_rows[res_edges+j] == j,
              $sformatf("output read of column %0d in cycle %0d", j, reads[res_edges+j]));
        check(writes[j] == res_edges + OUT_WRITE + j && write_rows[j] == j, $sformatf(
              "output write of column %0d in cycle %0d", j, writes[j]));
      end
    end

    // Written fields
    field_errors = 0;
    for (int j = 0; j < COLUMNS; j++) begin
      for (int i = 0; i < Z; i++) begin
        logic [4:0] field;
        logic [4:0] expected;
        field = llr_mem[j][i*LLR_FIELD_W+:LLR_FIELD_W];
        expected = {out_hard[256*j+i], 4'(out_extr[256*j+i])};
        if (field !== expected) begin
          if (field_errors < 5) begin
            $error("round %0d: bit %0d field %b expected %b", rounds, 256 * j + i, field, expected);
          end
          field_errors++;
        end
      end
    end
    check(field_errors == 0, $sformatf("%0d output fields differ", field_errors));
    busy_errors = 0;
  endtask

  task automatic reset_device(int length);
    rst_n <= 1'b0;
    start <= 1'b0;
    stop  <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    round_open  = 0;
    busy_errors = 0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int converged_rounds = 0;
  int boundary_rounds = 0;

  function automatic void note_round(string label, real ebn0);
    bit correct;
    correct = 1;
    for (int b = 0; b < NB; b++) if (out_hard[b] != codeword[b]) correct = 0;
    if (res_syndrome_zero) converged_rounds++;
    if (res_converged_at >= 0 && (res_converged_at % LAYERS) == LAYERS - 1) boundary_rounds++;
    $display(
        "%s Eb/N0 %0.2f dB: layers %0d iterations %0d converged_at %0d syndrome_zero %0d changed %0d codeword %0d",
        label, ebn0, res_layers, res_iterations, res_converged_at, res_syndrome_zero, res_changed,
        correct);
  endfunction

  task automatic new_frame(real ebn0);
    encode_random();
    check(syndrome_weight(codeword) == 0, "encoded codeword has a nonzero syndrome");
    channel(ebn0, 1.0);
  endtask

  // ===========================================================================
  // Sections
  // ===========================================================================

  task automatic section_noiseless();
    int cycles;
    for (int f = 0; f < 2; f++) begin
      new_frame(20.0);
      run_round(8, 6, 0, 0, cycles);
      note_round("noiseless", 20.0);
      check(res_syndrome_zero && res_converged_at == LAYERS - 1 && res_iterations == 2,
            "clean frame did not converge on layer 11 of the first iteration");
    end
  endtask

  task automatic section_snr();
    real snrs[4] = '{4.0, 4.5, 5.0, 5.5};
    int alphas[5] = '{6, 5, 7, 0, 4};
    int cycles;
    for (int s = 0; s < 4; s++) begin
      for (int f = 0; f < 2; f++) begin
        new_frame(snrs[s]);
        run_round(10, alphas[(2*s+f)%5], 0, 0, cycles);
        note_round("snr", snrs[s]);
      end
    end
    $display("snr: %0d of %0d rounds converged, %0d on layer 11", converged_rounds, rounds,
             boundary_rounds);
  endtask

  // Convergence completed on layer 11 after the first iteration, found by
  // running the reference first
  task automatic section_boundary();
    int found;
    int cycles;
    found = 0;
    for (int attempt = 0; attempt < 80 && found < 2; attempt++) begin
      new_frame(4.75);
      decode(20, 6, 0);
      if (res_converged_at >= LAYERS && (res_converged_at % LAYERS) == LAYERS - 1) begin
        run_round(20, 6, 0, 0, cycles);
        note_round("boundary", 4.75);
        found++;
      end
    end
    check(found > 0, "no frame converged on layer 11 after the first iteration");
  endtask

  task automatic section_limit();
    int cycles;
    int cycles_a;
    int cycles_b;
    new_frame(1.5);
    run_round(3, 6, 0, 0, cycles_a);
    note_round("limit", 1.5);
    check(!res_syndrome_zero && res_iterations == 3, "frame at 1.5 dB did not reach the limit");
    run_round(7, 6, 0, 0, cycles_b);
    note_round("limit", 1.5);
    check(!res_syndrome_zero && res_iterations == 7, "frame at 1.5 dB did not reach the limit");
    $display("limit: %0d cycles for 3 iterations, %0d for 7, %0d cycles per iteration", cycles_a,
             cycles_b, (cycles_b - cycles_a) / 4);
    check(cycles_b - cycles_a == 4 * CODE_EDGES, "iteration is not 421 cycles");
    run_round(63, 6, 0, 0, cycles);
    note_round("limit", 1.5);
  endtask

  task automatic section_stop();
    int stops  [8] = '{1, 2, 35, 36, 37, 600, 1300, 2600};
    int cycles;
    new_frame(2.0);
    for (int k = 0; k < 8; k++) begin
      run_round(8, 6, stops[k], k[0], cycles);
      note_round($sformatf("stop %0d", stops[k]), 2.0);
    end
    for (int k = 0; k < 4; k++) begin
      run_round(8, 6, 1 + int'($urandom_range(3400)), 1'($urandom), cycles);
      note_round("stop random", 2.0);
    end
  endtask

  task automatic section_zero_limit();
    int cycles;
    new_frame(2.5);
    run_round(0, 6, 0, 0, cycles);
    note_round("zero limit", 2.5);
    check(res_iterations == 0 && res_changed == 0, "limit 0 changed a decision");
    run_round(1, 6, 0, 0, cycles);
    note_round("one iteration", 2.5);
  endtask

  // Reset in the middle of a round, then a round started in the first cycle
  // after reset
  task automatic section_reset();
    int cycles;
    new_frame(2.5);
    load_channel();
    @(posedge clk);
    start <= 1'b1;
    cmd.iter_limit <= 6'd8;
    @(posedge clk);
    start <= 1'b0;
    repeat (1000 + int'($urandom_range(200))) @(posedge clk);
    reset_device(3);
    check(!busy, "busy in the first cycle after reset");
    new_frame(3.0);
    run_round(8, 6, 0, 0, cycles);
    note_round("after reset", 3.0);
    reset_device(2);
    run_round(8, 6, 0, 0, cycles, 1);
    note_round("start right after reset", 3.0);
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    string test;

    if (!$value$plusargs("test=%s", test)) test = "ldpc_decode";
    init_tables();
    reset_device(4);
    @(posedge clk);

    case (test)
      "ldpc_decode": begin
        section_noiseless();
        section_snr();
        section_boundary();
      end
      "ldpc_control": begin
        section_limit();
        section_stop();
        section_zero_limit();
        section_reset();
      end
      default: begin
        $fatal(1, "unknown test %s", test);
      end
    endcase

    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS %s", test);
    $finish;
  end

endmodule
