// =============================================================================
// flw_sched_avg.sv : averaging session, merge decision and status
// =============================================================================

module flw_sched_avg
  import flw_pkg::*;
  import flw_sched_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_en,
    input  logic                          i_clear,
    input  logic                          i_eq_changed,
    input  logic                          i_take_ok,
    input  logic                          i_in_use,
    input  logic                          i_open,
    input  logic                          i_open_clear,
    input  logic                          i_announce_avg,
    input  logic                          i_data_start_avg,
    input  logic                          i_decide,
    input  avg_checks_t                   i_checks,
    input  logic                          i_merge_done,
    input  logic        [AVG_LIMIT_W-1:0] i_merge_rejected,
    input  logic                          i_merge_busy,
    output logic                          o_held,
    output logic                          o_take,
    output logic                          o_free,
    output logic                          o_clear_take,
    output logic                          o_changed,
    output logic                          o_merge,
    output avg_status_t                   o_status,
    output logic                          o_post,
    output logic                          o_merge_clear
);

  // ===========================================================================
  // Session
  // ===========================================================================

  logic held_r;
  logic held_nxt;
  logic clear_pending_r;
  logic clear_pending_nxt;
  logic sticky_r;
  logic sticky_nxt;
  logic chain_r;
  logic chain_nxt;
  logic [AVG_COUNT_W-1:0] reads_r;
  logic [AVG_COUNT_W-1:0] reads_nxt;
  logic [AVG_LIMIT_W-1:0] rejected_r;
  logic [AVG_LIMIT_W-1:0] rejected_nxt;
  avg_outcome_e outcome_r;
  avg_outcome_e outcome_nxt;
  logic post_nxt;
  logic merge_clear_nxt;
  logic busy_nxt;

  logic take;
  logic free;
  logic clear_now;
  logic [AVG_COUNT_W-1:0] reads_seen;
  logic chain_seen;
  avg_outcome_e reason;

  assign take = !held_r && i_en && i_take_ok;
  assign free = held_r && !i_en && !i_in_use;

  // ===========================================================================
  // Decision
  // ===========================================================================

  // A clear taken by the decided read is applied ahead of its checks. A clear
  // that no open read took is applied as soon as no averaged read is open.
  assign clear_now = i_decide ? i_checks.clear : (clear_pending_r && !i_open);
  assign reads_seen = (i_decide && i_checks.clear) ? '0 : reads_r;
  assign chain_seen = (reads_seen != '0) && (chain_r || i_checks.changed);

  always_comb begin
    reason = AVG_MERGED;
    if (i_checks.released) begin
      reason = AVG_LAST_PASS;
    end else if (!i_checks.held) begin
      reason = AVG_NO_ACC;
    end else if (i_checks.no_sync) begin
      reason = AVG_NO_SYNC;
    end else if (i_checks.incomplete) begin
      reason = AVG_TRUNCATED;
    end else if (i_checks.slip) begin
      reason = AVG_SLIP;
    end else if (i_checks.itr_error) begin
      reason = AVG_ITR_ERROR;
    end else if (chain_seen) begin
      reason = AVG_EQ_SET;
    end else if (reads_seen == AVG_COUNT_W'(AVG_MAX_READS)) begin
      reason = AVG_READS_FULL;
    end else if (i_checks.last_pass) begin
      reason = AVG_LAST_PASS;
    end
  end

  assign o_merge = i_decide && (reason == AVG_MERGED);

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    held_nxt          = held_r;
    clear_pending_nxt = clear_pending_r;
    sticky_nxt        = sticky_r || i_eq_changed;
    chain_nxt         = chain_r;
    reads_nxt         = reads_r;
    rejected_nxt      = rejected_r;
    outcome_nxt       = outcome_r;
    post_nxt          = 1'b0;
    merge_clear_nxt   = 1'b0;

    // Set change, copied at the data start of an averaged read
    if (i_data_start_avg) begin
      sticky_nxt = i_eq_changed;
    end

    // Clear, taken by the next averaged read or applied when none is open
    if (i_announce_avg && o_clear_take) begin
      clear_pending_nxt = 1'b0;
    end
    if (clear_now) begin
      merge_clear_nxt = 1'b1;
      reads_nxt       = '0;
      chain_nxt       = 1'b0;
      if (!i_decide) begin
        clear_pending_nxt = 1'b0;
      end
    end
    if (i_clear) begin
      clear_pending_nxt = 1'b1;
    end

    // Decision
    if (i_decide) begin
      chain_nxt = chain_seen;
      if (reason != AVG_MERGED) begin
        outcome_nxt = reason;
        post_nxt    = 1'b1;
      end
    end

    // Merged outcome, after the pass
    if (i_merge_done) begin
      outcome_nxt  = AVG_MERGED;
      post_nxt     = 1'b1;
      reads_nxt    = reads_r + 1'b1;
      rejected_nxt = i_merge_rejected;
    end

    // Accumulator taken with a clear, or freed with the record
    if (take) begin
      held_nxt          = 1'b1;
      merge_clear_nxt   = 1'b1;
      reads_nxt         = '0;
      rejected_nxt      = '0;
      chain_nxt         = 1'b0;
      clear_pending_nxt = i_clear;
    end
    if (free) begin
      held_nxt          = 1'b0;
      chain_nxt         = 1'b0;
      clear_pending_nxt = 1'b0;
    end
  end

  assign busy_nxt = i_merge_busy && !i_merge_done;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r          <= 1'b0;
      clear_pending_r <= 1'b0;
      sticky_r        <= 1'b0;
      chain_r         <= 1'b0;
      reads_r         <= '0;
      rejected_r      <= '0;
      outcome_r       <= AVG_NONE;
      o_post          <= 1'b0;
      o_merge_clear   <= 1'b0;
      o_status        <= '0;
    end else begin
      held_r                 <= held_nxt;
      clear_pending_r        <= clear_pending_nxt;
      sticky_r               <= sticky_nxt;
      chain_r                <= chain_nxt;
      reads_r                <= reads_nxt;
      rejected_r             <= rejected_nxt;
      outcome_r              <= outcome_nxt;
      o_post                 <= post_nxt;
      o_merge_clear          <= merge_clear_nxt;
      o_status.held          <= held_nxt;
      o_status.busy          <= busy_nxt;
      o_status.reads         <= reads_nxt;
      o_status.rejected      <= rejected_nxt;
      o_status.outcome       <= outcome_nxt;
      o_status.clear_pending <= clear_pending_nxt || i_open_clear;
    end
  end

  assign o_held       = held_r;
  assign o_take       = take;
  assign o_free       = free;
  assign o_clear_take = clear_pending_r && !take;
  assign o_changed    = sticky_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_reads_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reads_nxt <= reads_r) || (i_merge_done && (reads_nxt == reads_r + 1'b1)));

  a_merge_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_merge || (held_r && !i_merge_busy));

  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take && free));

`ifdef FORMAL
  f_reads_rise :
  assert property (@(posedge i_clk) !i_rst_n || (reads_nxt <= reads_r)
                   || (i_merge_done && (reads_nxt == reads_r + 1'b1)));
  f_merge_held :
  assert property (@(posedge i_clk) !i_rst_n || !o_merge || (held_r && !i_merge_busy));
`endif

endmodule
