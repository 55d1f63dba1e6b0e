// =============================================================================
// flw_tb_avg_probe.sv : merge passes at the buffer ports against the model
// =============================================================================

package flw_tb_avg_pkg;

  import flw_pkg::*;
  import flw_avg_dpi_pkg::*;

  // Checks on, and one entry per merge the test expects: whether a clear of
  // the counts must come between the merge before and this one
  bit     active;
  bit     clear_plan      [$];
  bit     merge_optional;  // one merge may come with no planned entry, without a clear

  // Model state after the last merge
  int     model_reads;
  int     model_count     [COLUMNS];
  int     model_rejected;
  int     model_span_lo;
  int     model_span_hi;
  int     cmd_span_lo;
  int     cmd_span_hi;

  // Tallies
  int     merges_started;
  int     merges_done;
  int     merge_cycles_max;
  int     spans_shrunk;  // a read's span cut by rows that have a sum
  int     spans_emptied;
  longint rows_checked;
  longint rows_averaged_checked;
  int     row_mismatches;
  bit     merge_running;

  function automatic void start(bit on);
    active = on;
    clear_plan.delete();
    merge_optional = 1'b0;
    model_reads = 0;
    foreach (model_count[r]) model_count[r] = 0;
    model_rejected = 0;
    merges_started = 0;
    merges_done = 0;
    merge_cycles_max = 0;
    spans_shrunk = 0;
    spans_emptied = 0;
    rows_checked = 0;
    rows_averaged_checked = 0;
    row_mismatches = 0;
    merge_running = 1'b0;
    flw_dpi_avg_reset();
  endfunction

  function automatic void expect_merge(bit clear_before);
    clear_plan.push_back(clear_before);
  endfunction

  // Every expected merge has started
  function automatic void check_plan_done(string name);
    if (clear_plan.size() != 0) begin
      flw_tb_pkg::report_error($sformatf(
                               "%s: %0d expected merges never started", name, clear_plan.size()));
      clear_plan.delete();
    end
  endfunction

endpackage

// =============================================================================
// Probe
// =============================================================================

module flw_tb_avg_probe
  import flw_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input sample_owner_e [SLOTS-1:0]           i_sample_owner,
    input sample_req_t                         i_fe_sample_req,
    input sample_req_t                         i_det_sample_req,
    input logic          [SAMPLE_ROW_W-1:0] o_det_sample_rdata,
    input logic                                i_merge_start,
    input merge_cmd_t                          i_merge_cmd,
    input logic                                i_merge_clear,
    input logic                                o_merge_done,
    input merge_result_t                       o_merge_result
);

  localparam int LATENCY = BUF_READ_LATENCY;

  logic   [SAMPLE_ROW_W-1:0] row_data    [SLOTS][COLUMNS];
  bit                        row_valid   [SLOTS][COLUMNS];
  bit                        row_averaged[SLOTS][COLUMNS];
  logic   [SAMPLE_ROW_W-1:0] merged_rows [COLUMNS];

  // Detector reads in flight
  bit                        read_valid  [LATENCY];
  int                        read_slot   [LATENCY];
  int                        read_row    [LATENCY];
  logic   [SAMPLE_ROW_W-1:0] read_expect [LATENCY];
  bit                        read_known  [LATENCY];

  int                        merge_slot;
  longint                    merge_start_cycle;
  longint                    edges;
  bit                        clear_seen;

  function automatic int owner_slot(sample_owner_e owner);
    for (int s = 0; s < SLOTS; s++) if (i_sample_owner[s] == owner) return s;
    return -1;
  endfunction

  function automatic void report(string message);
    flw_tb_pkg::report_error($sformatf("avg probe, edge %0d: %s", edges, message));
  endfunction

  // Model merge of the captured rows of a slot
  function automatic void model_merge(int slot);
    int lo = int'(i_merge_cmd.erasure.erase_start);
    int hi = lo + int'(i_merge_cmd.erasure.erase_len) - 1;
    int limit = int'(i_merge_cmd.sign_limit);
    int new_row[Z];
    int avg[Z];
    int sum[Z];
    int count;
    int rejected;

    if (i_merge_cmd.erasure.erase_len == 0) begin
      lo = 1;
      hi = 0;
    end
    flw_tb_avg_pkg::cmd_span_lo = lo;
    flw_tb_avg_pkg::cmd_span_hi = hi;
    for (int r = 0; r < COLUMNS; r++) begin
      if (!row_valid[slot][r]) begin
        report($sformatf("merge of slot %0d reads row %0d never written", slot, r));
      end
      for (int i = 0; i < Z; i++) begin
        logic signed [EQ_W-1:0] sample = row_data[slot][r][EQ_W*i+:EQ_W];
        new_row[i] = int'(sample);
      end
      flw_avg_dpi_pkg::flw_dpi_avg_merge_row(r, new_row, lo, hi, limit, avg, sum, count, rejected);
      for (int i = 0; i < Z; i++) merged_rows[r][EQ_W*i+:EQ_W] = EQ_W'(avg[i]);
      flw_tb_avg_pkg::model_count[r] = count;
    end
    flw_tb_avg_pkg::model_rejected = rejected;
    flw_avg_dpi_pkg::flw_dpi_avg_new_span(lo, hi, flw_tb_avg_pkg::model_span_lo,
                                         flw_tb_avg_pkg::model_span_hi);
    flw_tb_avg_pkg::model_reads++;
  endfunction

  always @(posedge i_clk) begin
    edges++;
    if (!i_rst_n) begin
      foreach (read_valid[k]) read_valid[k] = 1'b0;
      foreach (row_valid[s, r]) row_valid[s][r] = 1'b0;
      flw_tb_avg_pkg::merge_running = 1'b0;
      clear_seen = 1'b0;
    end else if (flw_tb_avg_pkg::active) begin
      int slot;

      // Detector read data, LATENCY edges after the request
      if (read_valid[LATENCY-1] && read_known[LATENCY-1]) begin
        flw_tb_avg_pkg::rows_checked++;
        if (row_averaged[read_slot[LATENCY-1]][read_row[LATENCY-1]])
          flw_tb_avg_pkg::rows_averaged_checked++;
        if (o_det_sample_rdata !== read_expect[LATENCY-1]) begin
          flw_tb_avg_pkg::row_mismatches++;
          if (flw_tb_avg_pkg::row_mismatches <= 4) begin
            report($sformatf(
                   "detector read row %0d of slot %0d differs from the %s",
                   read_row[LATENCY-1],
                   read_slot[LATENCY-1],
                   row_averaged[read_slot[LATENCY-1]][read_row[LATENCY-1]] ?
                       "model's average" : "captured row"
                   ));
          end
        end
      end
      for (int k = LATENCY - 1; k > 0; k--) begin
        read_valid[k]  = read_valid[k-1];
        read_slot[k]   = read_slot[k-1];
        read_row[k]    = read_row[k-1];
        read_expect[k] = read_expect[k-1];
        read_known[k]  = read_known[k-1];
      end
      read_valid[0] = 1'b0;
      if (i_det_sample_req.en && !i_det_sample_req.we) begin
        slot = owner_slot(SAMPLE_DET);
        if (slot >= 0 && int'(i_det_sample_req.row) < COLUMNS) begin
          read_valid[0]  = 1'b1;
          read_slot[0]   = slot;
          read_row[0]    = int'(i_det_sample_req.row);
          read_known[0]  = row_valid[slot][read_row[0]];
          read_expect[0] = row_data[slot][read_row[0]];
        end
      end

      // Captured rows
      if (i_fe_sample_req.en && i_fe_sample_req.we) begin
        slot = owner_slot(SAMPLE_FE);
        if (slot >= 0 && int'(i_fe_sample_req.row) < COLUMNS) begin
          row_data[slot][i_fe_sample_req.row] = i_fe_sample_req.wdata;
          row_valid[slot][i_fe_sample_req.row] = 1'b1;
          row_averaged[slot][i_fe_sample_req.row] = 1'b0;
        end
      end

      if (i_merge_clear) begin
        clear_seen = 1'b1;
        if (flw_tb_avg_pkg::merge_running) report("count clear inside a merge pass");
      end

      // Merge start: the model merges the captured rows at once
      if (i_merge_start) begin
        bit clear_before;
        flw_tb_avg_pkg::merges_started++;
        merge_slot = owner_slot(SAMPLE_MERGE);
        if (flw_tb_avg_pkg::merge_running) report("merge started inside a merge pass");
        if (merge_slot < 0 || merge_slot == ACC_SLOT) begin
          report($sformatf("merge start with new samples in slot %0d", merge_slot));
        end else if (i_sample_owner[ACC_SLOT] != SAMPLE_ACC_MERGE) begin
          report($sformatf("merge start with slot %0d owned by %0d", ACC_SLOT,
                           i_sample_owner[ACC_SLOT]));
        end else if (flw_tb_avg_pkg::clear_plan.size() == 0
                     && !flw_tb_avg_pkg::merge_optional) begin
          report("merge started that the test does not expect");
        end else begin
          if (flw_tb_avg_pkg::clear_plan.size() != 0) begin
            clear_before = flw_tb_avg_pkg::clear_plan.pop_front();
          end else begin
            clear_before = 1'b0;
            flw_tb_avg_pkg::merge_optional = 1'b0;
          end
          if (clear_before != clear_seen) begin
            report($sformatf("merge %0d: count clear %s, expected %s",
                             flw_tb_avg_pkg::merges_started, clear_seen ? "seen" : "not seen",
                             clear_before ? "one" : "none"));
          end
          if (clear_before) begin
            flw_avg_dpi_pkg::flw_dpi_avg_reset();
            flw_tb_avg_pkg::model_reads = 0;
          end
          model_merge(merge_slot);
          flw_tb_avg_pkg::merge_running = 1'b1;
          merge_start_cycle = edges;
        end
        clear_seen = 1'b0;
      end

      // Merge done: result against the model, and the detector sees averages
      if (o_merge_done && flw_tb_avg_pkg::merge_running) begin
        int cycles;
        int start_expected;
        int len_expected;

        // Static block: every local is assigned here, never by an initializer
        cycles = int'(edges - merge_start_cycle);
        start_expected = 0;
        len_expected = 0;
        flw_tb_avg_pkg::merges_done++;
        flw_tb_avg_pkg::merge_running = 1'b0;
        if (cycles > flw_tb_avg_pkg::merge_cycles_max) flw_tb_avg_pkg::merge_cycles_max = cycles;
        if (cycles > MERGE_MAX_CYCLES) report($sformatf("merge pass of %0d cycles", cycles));
        if (flw_tb_avg_pkg::model_span_lo <= flw_tb_avg_pkg::model_span_hi) begin
          start_expected = flw_tb_avg_pkg::model_span_lo;
          len_expected = flw_tb_avg_pkg::model_span_hi - flw_tb_avg_pkg::model_span_lo + 1;
        end
        if (int'(o_merge_result.erasure.erase_start) != start_expected
            || int'(o_merge_result.erasure.erase_len) != len_expected
            || int'(o_merge_result.rejected) != flw_tb_avg_pkg::model_rejected) begin
          report($sformatf(
                 "merge %0d: span %0d+%0d rejected %0d, model %0d+%0d rejected %0d",
                 flw_tb_avg_pkg::merges_done,
                 o_merge_result.erasure.erase_start,
                 o_merge_result.erasure.erase_len,
                 o_merge_result.rejected,
                 start_expected,
                 len_expected,
                 flw_tb_avg_pkg::model_rejected
                 ));
        end
        if (flw_tb_avg_pkg::cmd_span_lo <= flw_tb_avg_pkg::cmd_span_hi) begin
          if (len_expected == 0) flw_tb_avg_pkg::spans_emptied++;
          else if (len_expected <= flw_tb_avg_pkg::cmd_span_hi - flw_tb_avg_pkg::cmd_span_lo)
            flw_tb_avg_pkg::spans_shrunk++;
        end
        for (int r = 0; r < COLUMNS; r++) begin
          row_data[merge_slot][r] = merged_rows[r];
          row_averaged[merge_slot][r] = 1'b1;
        end
      end else if (o_merge_done) begin
        report("merge done without a start");
      end
    end
  end

endmodule

bind flw_buf flw_tb_avg_probe avg_probe (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_sample_owner    (i_sample_owner),
    .i_fe_sample_req   (i_fe_sample_req),
    .i_det_sample_req  (i_det_sample_req),
    .o_det_sample_rdata(o_det_sample_rdata),
    .i_merge_start     (i_merge_start),
    .i_merge_cmd       (i_merge_cmd),
    .i_merge_clear     (i_merge_clear),
    .o_merge_done      (o_merge_done),
    .o_merge_result    (o_merge_result)
);
