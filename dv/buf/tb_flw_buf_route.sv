// =============================================================================
// tb_flw_buf_route.sv : merge passes through the buffer's own arrays
// =============================================================================

module tb_flw_buf_route;

  import flw_pkg::*;
  import flw_avg_dpi_pkg::*;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int SAMPLE_MIN = -32;
  localparam int SAMPLE_MAX = 31;
  localparam int READS = 6;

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

  sample_owner_e [SLOTS-1:0] sample_owner;
  llr_owner_e [SLOTS-1:0] llr_owner;
  sample_req_t fe_req;
  sample_req_t det_req;
  logic [SAMPLE_ROW_W-1:0] det_rdata;
  llr_req_t idle_llr_req;
  logic [LLR_ROW_W-1:0] det_llr_rdata;
  logic [LLR_ROW_W-1:0] ldpc_llr_rdata;
  logic [LLR_ROW_W-1:0] fmt_llr_rdata;
  logic merge_start;
  merge_cmd_t merge_cmd;
  logic merge_clear;
  logic merge_done;
  merge_result_t merge_result;

  assign idle_llr_req = '0;

  flw_buf u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_sample_owner    (sample_owner),
      .i_llr_owner       (llr_owner),
      .i_fe_sample_req   (fe_req),
      .i_det_sample_req  (det_req),
      .o_det_sample_rdata(det_rdata),
      .i_det_llr_req     (idle_llr_req),
      .o_det_llr_rdata   (det_llr_rdata),
      .i_ldpc_llr_req    (idle_llr_req),
      .o_ldpc_llr_rdata  (ldpc_llr_rdata),
      .i_fmt_llr_req     (idle_llr_req),
      .o_fmt_llr_rdata   (fmt_llr_rdata),
      .i_merge_start     (merge_start),
      .i_merge_cmd       (merge_cmd),
      .i_merge_clear     (merge_clear),
      .o_merge_done      (merge_done),
      .o_merge_result    (merge_result)
  );

  // ===========================================================================
  // Rows
  // ===========================================================================

  int base[COLUMNS][Z];
  logic [SAMPLE_ROW_W-1:0] read_rows[COLUMNS];
  logic [SAMPLE_ROW_W-1:0] other_rows[COLUMNS];
  logic [SAMPLE_ROW_W-1:0] expected_rows[COLUMNS];
  int expected_count[COLUMNS];
  int expected_rejected;

  function automatic int clamp(int value);
    return value < SAMPLE_MIN ? SAMPLE_MIN : (value > SAMPLE_MAX ? SAMPLE_MAX : value);
  endfunction

  function automatic int random_in(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  task automatic new_read();
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) begin
        read_rows[r][i*EQ_W+:EQ_W] = EQ_W'(clamp(base[r][i] + random_in(-6, 6)));
      end
      for (int w = 0; w < SAMPLE_ROW_W / 32; w++) other_rows[r][w*32+:32] = $urandom;
    end
  endtask

  // Front-end writes of every row into the slot it owns
  task automatic write_rows(ref logic [SAMPLE_ROW_W-1:0] rows[COLUMNS]);
    for (int r = 0; r < COLUMNS; r++) begin
      fe_req.en    <= 1'b1;
      fe_req.we    <= 1'b1;
      fe_req.row   <= ROW_W'(r);
      fe_req.wdata <= rows[r];
      @(posedge clk);
    end
    fe_req.en <= 1'b0;
  endtask

  // Detector reads of every row of the slot it owns, against the rows given
  task automatic check_rows(ref logic [SAMPLE_ROW_W-1:0] rows[COLUMNS], input string what);
    for (int r = 0; r < COLUMNS + BUF_READ_LATENCY; r++) begin
      det_req.en  <= (r < COLUMNS);
      det_req.we  <= 1'b0;
      det_req.row <= ROW_W'(r % COLUMNS);
      @(posedge clk);
      if (r >= BUF_READ_LATENCY) begin
        if (det_rdata !== rows[r-BUF_READ_LATENCY]) begin
          $error("%s row %0d differs", what, r - BUF_READ_LATENCY);
        end
      end
    end
    det_req.en <= 1'b0;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  // Each read is captured into slot 0 or 1 and merged, while the front end
  // writes another sector into the other slot. The averaged rows and the
  // other sector are then read back through the detector's port.
  initial begin
    int read_slot;
    int other_slot;
    int lo;
    int hi;
    int new_lo;
    int new_hi;
    int limit;
    int row_new[Z];
    int row_avg[Z];
    int row_sum[Z];

    sample_owner = {SLOTS{SAMPLE_FREE}};
    llr_owner    = {SLOTS{LLR_FREE}};
    fe_req       = '0;
    det_req      = '0;
    merge_start  = 1'b0;
    merge_cmd    = '0;
    merge_clear  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    flw_dpi_avg_reset();

    // The session takes the accumulator
    sample_owner[ACC_SLOT] <= SAMPLE_ACC;
    llr_owner[ACC_SLOT]    <= LLR_ACC;
    merge_clear            <= 1'b1;
    @(posedge clk);
    merge_clear <= 1'b0;

    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++) base[r][i] = random_in(-24, 24);
    end

    for (int k = 0; k < READS; k++) begin
      read_slot  = int'($urandom_range(1));
      other_slot = 1 - read_slot;
      new_read();

      // Capture
      sample_owner[read_slot] <= SAMPLE_FE;
      @(posedge clk);
      write_rows(read_rows);
      sample_owner[read_slot] <= SAMPLE_SCHED;

      // Model
      lo = 1;
      hi = 0;
      if (k % 2 == 0) begin
        lo = random_in(0, N_BITS - 1);
        hi = lo + random_in(0, 3 * Z);
        if (hi > N_BITS - 1) hi = N_BITS - 1;
      end
      limit = random_in(40, 120);
      for (int r = 0; r < COLUMNS; r++) begin
        for (int i = 0; i < Z; i++) row_new[i] = int'($signed(read_rows[r][i*EQ_W+:EQ_W]));
        flw_dpi_avg_merge_row(r, row_new, lo, hi, limit, row_avg, row_sum, expected_count[r],
                              expected_rejected);
        for (int i = 0; i < Z; i++) expected_rows[r][i*EQ_W+:EQ_W] = EQ_W'(row_avg[i]);
      end
      flw_dpi_avg_new_span(lo, hi, new_lo, new_hi);

      // Merge, with the front end writing the other slot meanwhile
      sample_owner[read_slot]       <= SAMPLE_MERGE;
      sample_owner[ACC_SLOT]        <= SAMPLE_ACC_MERGE;
      llr_owner[ACC_SLOT]           <= LLR_ACC_MERGE;
      sample_owner[other_slot]      <= SAMPLE_FE;
      merge_cmd.sign_limit          <= AVG_LIMIT_W'(limit);
      merge_cmd.erasure.erase_start <= (lo > hi) ? '0 : (BIT_IDX_W + 1)'(lo);
      merge_cmd.erasure.erase_len   <= (lo > hi) ? '0 : (BIT_IDX_W + 1)'(hi - lo + 1);
      merge_start                   <= 1'b1;
      @(posedge clk);
      merge_start <= 1'b0;
      write_rows(other_rows);
      sample_owner[other_slot] <= SAMPLE_SCHED;
      while (!merge_done) @(posedge clk);
      @(posedge clk);
      sample_owner[read_slot] <= SAMPLE_DET;
      sample_owner[ACC_SLOT]  <= SAMPLE_ACC;
      llr_owner[ACC_SLOT]     <= LLR_ACC;
      @(posedge clk);

      // Results
      check_rows(expected_rows, "averaged");
      sample_owner[read_slot]  <= SAMPLE_FREE;
      sample_owner[other_slot] <= SAMPLE_DET;
      @(posedge clk);
      check_rows(other_rows, "other slot");
      sample_owner[other_slot] <= SAMPLE_FREE;
      @(posedge clk);
      for (int r = 0; r < COLUMNS; r++) begin
        if (int'(u_dut.u_merge.count_r[r]) != expected_count[r]) begin
          $error("read %0d row %0d: count %0d, model %0d", k, r, u_dut.u_merge.count_r[r],
                 expected_count[r]);
        end
      end
      if (int'(merge_result.rejected) != expected_rejected) begin
        $error("read %0d: %0d rejected, model %0d", k, merge_result.rejected, expected_rejected);
      end
      if ((new_lo > new_hi) ? (merge_result.erasure != '0)
          : ((int'(merge_result.erasure.erase_start) != new_lo)
             || (int'(merge_result.erasure.erase_len) != new_hi - new_lo + 1))) begin
        $error("read %0d: span %0d+%0d, model %0d..%0d", k, merge_result.erasure.erase_start,
               merge_result.erasure.erase_len, new_lo, new_hi);
      end
      $display("read %0d in slot %0d: %0d rejected, span %0d+%0d", k, read_slot,
               merge_result.rejected, merge_result.erasure.erase_start,
               merge_result.erasure.erase_len);
    end

    repeat (4) @(posedge clk);
    $display("PASS");
    $finish;
  end

endmodule
