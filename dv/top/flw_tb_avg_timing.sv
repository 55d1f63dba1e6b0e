// =============================================================================
// flw_tb_avg_timing.sv : edges of captures and merges at the buffer
// =============================================================================

package flw_tb_avg_timing_pkg;

  import flw_pkg::*;

  // Edge count, read at a falling edge as the number of the last rising edge
  longint edges;

  // Rows written by the front end into the newest capture
  int     captures;
  int     fill_slot;
  int     fill_rows;
  longint fill_edge        [COLUMNS];

  // Merge passes
  int     merge_starts;
  int     merge_dones;
  longint merge_start_edge;
  longint merge_done_edge;

  // Detector row reads
  longint det_reads;
  longint det_read_edge;

endpackage

// =============================================================================
// Probe
// =============================================================================

module flw_tb_avg_timing
  import flw_pkg::*;
(
    input logic                      i_clk,
    input sample_owner_e [SLOTS-1:0] i_sample_owner,
    input sample_req_t               i_fe_sample_req,
    input sample_req_t               i_det_sample_req,
    input logic                      i_merge_start,
    input logic                      o_merge_done
);

  function automatic int owner_slot(sample_owner_e owner);
    for (int s = 0; s < SLOTS; s++) if (i_sample_owner[s] == owner) return s;
    return -1;
  endfunction

  always @(posedge i_clk) begin
    flw_tb_avg_timing_pkg::edges++;

    // Front-end row writes
    if (i_fe_sample_req.en && i_fe_sample_req.we && int'(i_fe_sample_req.row) < COLUMNS) begin
      int slot;
      int row;
      slot = owner_slot(SAMPLE_FE);
      row  = int'(i_fe_sample_req.row);
      if (slot != flw_tb_avg_timing_pkg::fill_slot || row < flw_tb_avg_timing_pkg::fill_rows - 1
          || flw_tb_avg_timing_pkg::captures == 0) begin
        flw_tb_avg_timing_pkg::captures++;
        flw_tb_avg_timing_pkg::fill_slot = slot;
        flw_tb_avg_timing_pkg::fill_rows = 0;
        foreach (flw_tb_avg_timing_pkg::fill_edge[r]) flw_tb_avg_timing_pkg::fill_edge[r] = -1;
      end
      if (flw_tb_avg_timing_pkg::fill_edge[row] < 0) begin
        flw_tb_avg_timing_pkg::fill_edge[row] = flw_tb_avg_timing_pkg::edges;
      end
      if (row + 1 > flw_tb_avg_timing_pkg::fill_rows) flw_tb_avg_timing_pkg::fill_rows = row + 1;
    end

    // Merge start and done
    if (i_merge_start) begin
      flw_tb_avg_timing_pkg::merge_starts++;
      flw_tb_avg_timing_pkg::merge_start_edge = flw_tb_avg_timing_pkg::edges;
    end
    if (o_merge_done) begin
      flw_tb_avg_timing_pkg::merge_dones++;
      flw_tb_avg_timing_pkg::merge_done_edge = flw_tb_avg_timing_pkg::edges;
    end

    // Detector reads
    if (i_det_sample_req.en && !i_det_sample_req.we) begin
      flw_tb_avg_timing_pkg::det_reads++;
      flw_tb_avg_timing_pkg::det_read_edge = flw_tb_avg_timing_pkg::edges;
    end
  end

endmodule

bind flw_buf flw_tb_avg_timing avg_timing (
    .i_clk           (i_clk),
    .i_sample_owner  (i_sample_owner),
    .i_fe_sample_req (i_fe_sample_req),
    .i_det_sample_req(i_det_sample_req),
    .i_merge_start   (i_merge_start),
    .o_merge_done    (o_merge_done)
);
