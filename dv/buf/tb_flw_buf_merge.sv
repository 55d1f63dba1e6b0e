// =============================================================================
// tb_flw_buf_merge.sv : merge engine testbench against the C model
// =============================================================================

module tb_flw_buf_merge;

  import flw_pkg::*;
  import flw_avg_dpi_pkg::*;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int ROW_CYCLES = 16;
  localparam int SAMPLE_MIN = -32;
  localparam int SAMPLE_MAX = 31;
  localparam int SIGN_LIMIT_RESET = 64;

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
  logic clear = 1'b0;
  merge_cmd_t cmd;
  logic busy;
  logic done;
  merge_result_t result;
  sample_req_t read_req;
  logic [SAMPLE_ROW_W-1:0] read_rdata;
  sample_req_t acc_sample_req;
  logic [SAMPLE_ROW_W-1:0] acc_sample_rdata;
  llr_req_t acc_llr_req;
  logic [LLR_ROW_W-1:0] acc_llr_rdata;

  flw_buf_merge u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_start           (start),
      .i_cmd             (cmd),
      .i_clear           (clear),
      .o_busy            (busy),
      .o_done            (done),
      .o_result          (result),
      .o_read_req        (read_req),
      .i_read_rdata      (read_rdata),
      .o_acc_sample_req  (acc_sample_req),
      .i_acc_sample_rdata(acc_sample_rdata),
      .o_acc_llr_req     (acc_llr_req),
      .i_acc_llr_rdata   (acc_llr_rdata)
  );

  // ===========================================================================
  // Array model
  // ===========================================================================

  // The timing of flw_buf: request registered, RAM, read data registered and
  // held until the next read returns. Reset drops a request in flight.
  logic [SAMPLE_ROW_W-1:0] read_mem[COLUMNS];
  logic [SAMPLE_ROW_W-1:0] acc_sample_mem[COLUMNS];
  logic [LLR_ROW_W-1:0] acc_llr_mem[COLUMNS];

  sample_req_t read_req_r;
  sample_req_t acc_sample_req_r;
  llr_req_t acc_llr_req_r;
  logic [SAMPLE_ROW_W-1:0] read_ram;
  logic [SAMPLE_ROW_W-1:0] acc_sample_ram;
  logic [LLR_ROW_W-1:0] acc_llr_ram;
  logic read_rd_r = 1'b0;
  logic acc_sample_rd_r = 1'b0;
  logic acc_llr_rd_r = 1'b0;

  always @(posedge clk) begin
    read_req_r <= read_req;
    acc_sample_req_r <= acc_sample_req;
    acc_llr_req_r <= acc_llr_req;
    if (!rst_n) begin
      read_req_r.en <= 1'b0;
      acc_sample_req_r.en <= 1'b0;
      acc_llr_req_r.rd_en <= 1'b0;
      acc_llr_req_r.wr_en <= 1'b0;
    end

    read_rd_r <= read_req_r.en && !read_req_r.we;
    if (read_req_r.en) begin
      if (read_req_r.we) read_mem[read_req_r.row] <= read_req_r.wdata;
      else read_ram <= read_mem[read_req_r.row];
    end
    acc_sample_rd_r <= acc_sample_req_r.en && !acc_sample_req_r.we;
    if (acc_sample_req_r.en) begin
      if (acc_sample_req_r.we) acc_sample_mem[acc_sample_req_r.row] <= acc_sample_req_r.wdata;
      else acc_sample_ram <= acc_sample_mem[acc_sample_req_r.row];
    end
    acc_llr_rd_r <= acc_llr_req_r.rd_en;
    if (acc_llr_req_r.wr_en) begin
      for (int q = 0; q < QUARTERS; q++) begin
        if (acc_llr_req_r.wr_quarters[q]) begin
          acc_llr_mem[acc_llr_req_r.wr_row][q*LLR_QUARTER_W+:LLR_QUARTER_W]
              <= acc_llr_req_r.wr_data[q*LLR_QUARTER_W+:LLR_QUARTER_W];
        end
      end
    end
    if (acc_llr_req_r.rd_en) acc_llr_ram <= acc_llr_mem[acc_llr_req_r.rd_row];

    if (read_rd_r) read_rdata <= read_ram;
    if (acc_sample_rd_r) acc_sample_rdata <= acc_sample_ram;
    if (acc_llr_rd_r) acc_llr_rdata <= acc_llr_ram;
  end

  // Port rules of flw_buf
  always @(posedge clk) begin
    if (rst_n) begin
      if (read_req.en && read_req.row >= ROW_W'(COLUMNS))
        $error("read row %0d out of range", read_req.row);
      if (acc_sample_req.en && acc_sample_req.row >= ROW_W'(COLUMNS)) begin
        $error("accumulator row %0d out of range", acc_sample_req.row);
      end
      if (acc_llr_req.rd_en && acc_llr_req.wr_en && (acc_llr_req.rd_row[0] == acc_llr_req.wr_row[0])
          && ((acc_llr_req.rd_quarters & acc_llr_req.wr_quarters) != '0)) begin
        $error("LLR read and write meet in one RAM");
      end
      if ((read_req.en || acc_sample_req.en || acc_llr_req.rd_en || acc_llr_req.wr_en) && !busy) begin
        $error("request outside a pass");
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int passes = 0;
  int base[COLUMNS][Z];
  int read_rows[COLUMNS][Z];
  int expected_avg[COLUMNS][Z];
  int expected_sum[COLUMNS][Z];
  int expected_count[COLUMNS];
  int expected_rejected;
  int pass_cycles_max = 0;
  int row_cycles_min = 1 << 30;
  int row_cycles_max = 0;

  function automatic int clamp(int value);
    return value < SAMPLE_MIN ? SAMPLE_MIN : (value > SAMPLE_MAX ? SAMPLE_MAX : value);
  endfunction

  function automatic int random_in(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // A new written sector: the sample each position tends to
  task automatic new_sector();
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) base[r][i] = random_in(-24, 24);
    end
  endtask

  // One read: the sector's samples with noise
  task automatic new_read(int noise);
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) read_rows[r][i] = clamp(base[r][i] + random_in(-noise, noise));
    end
  endtask

  task automatic new_random_read();
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) read_rows[r][i] = random_in(SAMPLE_MIN, SAMPLE_MAX);
    end
  endtask

  // A slip: the row's samples one position late
  task automatic shift_row(int row);
    for (int i = Z - 1; i > 0; i--) read_rows[row][i] = read_rows[row][i-1];
  endtask

  // The arrays are never cleared, so the accumulator starts from noise
  task automatic scramble_accumulator();
    for (int r = 0; r < COLUMNS; r++) begin
      for (int w = 0; w < SAMPLE_ROW_W / 32; w++) acc_sample_mem[r][w*32+:32] = $urandom;
      for (int w = 0; w < LLR_ROW_W / 32; w++) acc_llr_mem[r][w*32+:32] = $urandom;
    end
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    start <= 1'b0;
    clear <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    flw_dpi_avg_reset();
  endtask

  // Empty the counts, in a cycle of its own
  task automatic clear_counts();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    flw_dpi_avg_reset();
  endtask

  // ===========================================================================
  // One pass
  // ===========================================================================

  int row_writes;
  int last_row_write;

  always @(posedge clk) begin
    if (rst_n && read_req.en && read_req.we) begin
      if (row_writes > 0) begin
        int gap;
        gap = int'(cycle) - last_row_write;
        if (gap < row_cycles_min) row_cycles_min = gap;
        if (gap > row_cycles_max) row_cycles_max = gap;
      end
      row_writes++;
      last_row_write = int'(cycle);
    end
  end

  // Span in data bits, lo > hi for none
  task automatic merge_pass(int span_lo, int span_hi, int sign_limit, bit clear_at_start);
    int start_cycle;
    int new_lo;
    int new_hi;
    int row_new[Z];
    int row_avg[Z];
    int row_sum[Z];
    int cycles;

    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) read_mem[r][i*EQ_W+:EQ_W] = EQ_W'(read_rows[r][i]);
    end
    if (clear_at_start) flw_dpi_avg_reset();

    // Model
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) row_new[i] = read_rows[r][i];
      flw_dpi_avg_merge_row(r, row_new, span_lo, span_hi, sign_limit, row_avg, row_sum,
                            expected_count[r], expected_rejected);
      for (int i = 0; i < Z; i++) begin
        expected_avg[r][i] = row_avg[i];
        expected_sum[r][i] = row_sum[i];
      end
    end
    flw_dpi_avg_new_span(span_lo, span_hi, new_lo, new_hi);

    // Design
    cmd.sign_limit <= AVG_LIMIT_W'(sign_limit);
    if (span_lo > span_hi) begin
      cmd.erasure.erase_start <= (BIT_IDX_W + 1)'($urandom_range(N_BITS - 1));
      cmd.erasure.erase_len   <= '0;
    end else begin
      cmd.erasure.erase_start <= (BIT_IDX_W + 1)'(span_lo);
      cmd.erasure.erase_len   <= (BIT_IDX_W + 1)'(span_hi - span_lo + 1);
    end
    start <= 1'b1;
    clear <= clear_at_start;
    row_writes = 0;
    row_cycles_min = 1 << 30;
    row_cycles_max = 0;
    @(posedge clk);
    start_cycle = int'(cycle);
    start <= 1'b0;
    clear <= 1'b0;
    cmd   <= 'x;
    while (!done) @(posedge clk);
    cycles = int'(cycle) - start_cycle;
    if (cycles > pass_cycles_max) pass_cycles_max = cycles;
    passes++;
    if (cycles > MERGE_MAX_CYCLES) begin
      $error("pass %0d took %0d cycles, over %0d", passes, cycles, MERGE_MAX_CYCLES);
    end
    if (row_writes != COLUMNS) $error("pass %0d wrote %0d rows", passes, row_writes);
    @(posedge clk);

    // Rows, sums and counts
    for (int r = 0; r < COLUMNS; r++) begin
      int count;
      count = int'(u_dut.count_r[r]);
      if (count != expected_count[r]) begin
        $error("pass %0d row %0d: count %0d, model %0d", passes, r, count, expected_count[r]);
      end
      for (int i = 0; i < Z; i++) begin
        int average;
        int sum;
        average = int'($signed(read_mem[r][i*EQ_W+:EQ_W]));
        sum = int'(
            $signed({acc_llr_mem[r][i*LLR_FIELD_W+:LLR_FIELD_W], acc_sample_mem[r][i*EQ_W+:EQ_W]}));
        if (average != expected_avg[r][i]) begin
          $error("pass %0d row %0d position %0d: average %0d, model %0d", passes, r, i, average,
                 expected_avg[r][i]);
        end
        if ((expected_count[r] != 0) && (sum != expected_sum[r][i])) begin
          $error("pass %0d row %0d position %0d: sum %0d, model %0d", passes, r, i, sum,
                 expected_sum[r][i]);
        end
      end
    end

    // Result
    if (int'(result.rejected) != expected_rejected) begin
      $error("pass %0d: %0d rows rejected, model %0d", passes, result.rejected, expected_rejected);
    end
    if (new_lo > new_hi) begin
      if (result.erasure.erase_start != '0 || result.erasure.erase_len != '0) begin
        $error("pass %0d: span %0d+%0d, model none", passes, result.erasure.erase_start,
               result.erasure.erase_len);
      end
    end else if ((int'(result.erasure.erase_start) != new_lo)
                 || (int'(result.erasure.erase_len) != new_hi - new_lo + 1)) begin
      $error("pass %0d: span %0d+%0d, model %0d..%0d", passes, result.erasure.erase_start,
             result.erasure.erase_len, new_lo, new_hi);
    end
    $display(
        "pass %0d: %0d cycles, rows written every %0d to %0d cycles, %0d rejected, span %0d+%0d",
        passes, cycles, row_cycles_min, row_cycles_max, result.rejected,
        result.erasure.erase_start, result.erasure.erase_len);
    if (row_cycles_max != ROW_CYCLES || row_cycles_min != ROW_CYCLES) begin
      $error("pass %0d: rows written every %0d to %0d cycles, not %0d", passes, row_cycles_min,
             row_cycles_max, ROW_CYCLES);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  localparam int NONE_LO = 1;
  localparam int NONE_HI = 0;

  // Rows shifted by one position after three reads are rejected, and a
  // span keeps its rows out
  task automatic test_session();
    int shifted[3] = '{5, 77, 143};
    $display("test session");
    clear_counts();
    new_sector();
    for (int k = 0; k < 3; k++) begin
      new_read(6);
      merge_pass(NONE_LO, NONE_HI, SIGN_LIMIT_RESET, 1'b0);
    end
    new_read(6);
    foreach (shifted[k]) shift_row(shifted[k]);
    merge_pass(NONE_LO, NONE_HI, SIGN_LIMIT_RESET, 1'b0);
    if (expected_rejected != 3)
      $error("the model rejected %0d shifted rows of 3", expected_rejected);
    new_read(6);
    merge_pass(10 * Z + 100, 12 * Z + 7, SIGN_LIMIT_RESET, 1'b0);
    new_read(6);
    merge_pass(12 * Z, 14 * Z + 255, SIGN_LIMIT_RESET, 1'b0);
  endtask

  // Rows that no read has added: the span shrinks to them, then empties
  task automatic test_erase();
    $display("test erase");
    clear_counts();
    new_sector();
    new_read(6);
    merge_pass(20 * Z + 30, 22 * Z + 200, SIGN_LIMIT_RESET, 1'b0);
    if (expected_count[20] != 0 || expected_count[23] != 1) $error("erased rows not kept out");
    new_read(6);
    merge_pass(21 * Z + 3, 25 * Z + 9, SIGN_LIMIT_RESET, 1'b0);
    new_read(6);
    merge_pass(0, 0, SIGN_LIMIT_RESET, 1'b0);
    new_read(6);
    merge_pass(NONE_LO, NONE_HI, SIGN_LIMIT_RESET, 1'b0);
    new_read(6);
    merge_pass(0, N_BITS - 1, 0, 1'b0);
  endtask

  // Thirty-one reads take every count to its limit
  task automatic test_limit();
    $display("test limit");
    clear_counts();
    new_sector();
    for (int k = 0; k < AVG_MAX_READS; k++) begin
      if (k % 4 == 3) new_random_read();
      else new_read(12);
      merge_pass(NONE_LO, NONE_HI, 255, 1'b0);
    end
    for (int r = 0; r < COLUMNS; r++) begin
      if (expected_count[r] != AVG_MAX_READS)
        $error("row %0d count %0d after 31 reads", r, expected_count[r]);
    end
  endtask

  // The sign check at its limit: a row with exactly SIGN_LIMIT disagreements
  // is added, and one with one more is rejected
  task automatic flip_signs(int row, int flips);
    for (int i = 0; i < flips; i++) read_rows[row][i] = -read_rows[row][i];
  endtask

  task automatic test_edge();
    $display("test edge");
    clear_counts();
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) base[r][i] = random_in(1, 24) * ($urandom_range(1) ? 1 : -1);
    end
    new_read(0);
    merge_pass(NONE_LO, NONE_HI, SIGN_LIMIT_RESET, 1'b0);
    new_read(0);
    flip_signs(7, SIGN_LIMIT_RESET);
    flip_signs(8, SIGN_LIMIT_RESET + 1);
    merge_pass(NONE_LO, NONE_HI, SIGN_LIMIT_RESET, 1'b0);
    if (expected_rejected != 1 || expected_count[7] != 2 || expected_count[8] != 1) begin
      $error("the model did not take row 7 and reject row 8 at the limit");
    end
    new_read(0);
    flip_signs(10, Z);
    flip_signs(11, Z - 1);
    merge_pass(NONE_LO, NONE_HI, 255, 1'b0);
    if (expected_rejected != 1 || expected_count[10] != 2 || expected_count[11] != 3) begin
      $error("the model did not reject row 10 alone at a limit of 255");
    end
  endtask

  // Random spans, limits and rows, with a clear in the cycle of the start
  task automatic test_random(int reads);
    $display("test random");
    new_sector();
    for (int k = 0; k < reads; k++) begin
      int lo;
      int hi;
      int limit;
      lo = NONE_LO;
      hi = NONE_HI;
      if ($urandom_range(1) == 1) begin
        lo = random_in(0, N_BITS - 1);
        hi = random_in(lo, lo + int'($urandom_range(4 * Z)));
        if (hi > N_BITS - 1) hi = N_BITS - 1;
      end
      limit = ($urandom_range(2) == 0) ? random_in(0, 255) : random_in(40, 140);
      case ($urandom_range(
          2
      ))
        0: new_random_read();
        default: new_read(random_in(0, 20));
      endcase
      merge_pass(lo, hi, limit, k == 0);
    end
  endtask

  // Reset in mid-pass ends the pass and empties the counts
  task automatic test_reset();
    $display("test reset");
    new_sector();
    new_read(6);
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) read_mem[r][i*EQ_W+:EQ_W] = EQ_W'(read_rows[r][i]);
    end
    cmd.sign_limit <= AVG_LIMIT_W'(SIGN_LIMIT_RESET);
    cmd.erasure <= '0;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (random_in(20, 2000)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (busy || done) $error("pass still running after reset");
    for (int r = 0; r < COLUMNS; r++) begin
      if (u_dut.count_r[r] != '0) $error("row %0d count %0d after reset", r, u_dut.count_r[r]);
    end
    flw_dpi_avg_reset();
    new_read(6);
    merge_pass(NONE_LO, NONE_HI, SIGN_LIMIT_RESET, 1'b0);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    cmd = '0;
    scramble_accumulator();
    reset_dut();
    if (test == "all" || test == "session") test_session();
    if (test == "all" || test == "erase") test_erase();
    if (test == "all" || test == "edge") test_edge();
    if (test == "all" || test == "limit") test_limit();
    if (test == "all" || test == "random") test_random(12);
    if (test == "all" || test == "reset") test_reset();
    repeat (4) @(posedge clk);
    $display("%0d passes, longest %0d cycles (limit %0d), %0d cycles a row", passes,
             pass_cycles_max, MERGE_MAX_CYCLES, ROW_CYCLES);
    if (passes == 0) $error("no pass ran");
    $display("PASS");
    $finish;
  end

endmodule
