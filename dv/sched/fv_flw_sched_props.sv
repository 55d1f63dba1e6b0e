// =============================================================================
// fv_flw_sched_props.sv : delivery, handover and release properties
// =============================================================================

module fv_flw_sched_props
  import flw_pkg::*;
#(
    parameter int unsigned RELEASE_BOUND = 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_announce,
    input logic          [TAG_W-1:0] i_announce_tag,
    input sync_event_t               i_event,
    input logic                      i_filling,
    input logic          [ROW_W-1:0] i_fill_rows,
    input logic          [ROW_W-1:0] i_release_row,
    input logic                      o_array_free,
    input logic                      o_queue_full,
    input sample_owner_e [SLOTS-1:0] o_sample_owner,
    input llr_owner_e    [SLOTS-1:0] o_llr_owner,
    input logic                      o_det_start,
    input det_cmd_t                  o_det_cmd,
    input logic                      o_det_stop,
    input logic                      i_det_done,
    input logic                      o_ldpc_start,
    input logic                      i_ldpc_done,
    input ldpc_result_t              i_ldpc_result,
    input logic                      i_train_en,
    input logic                      o_train_pass,
    input logic                      o_train_skip,
    input logic                      o_fmt_start,
    input fmt_cmd_t                  o_fmt_cmd,
    input logic                      i_fmt_done,
    input logic                      o_lost,
    input logic                      o_merge_start,
    input logic                      i_merge_done,
    input logic                      i_ldpc_avg
);

  localparam int unsigned COUNT_W = 5;
  localparam int unsigned WAIT_W = $clog2(RELEASE_BOUND + 2);

  typedef logic [COUNT_W-1:0] count_t;

  // Flags of a sector end event that travel into its status
  typedef struct packed {
    logic no_data;
    logic sm1_missed;
    logic no_sync;
    logic truncated;
    logic overrun;
    logic cycle_slip;
    logic itr_error;
    logic split;
    logic ta;
  } end_flags_t;

  logic accept;
  logic refuse;
  logic end_event;
  end_flags_t event_flags;
  end_flags_t delivered_flags;

  assign accept = i_announce && !o_queue_full;
  assign refuse = i_announce && o_queue_full;
  assign end_event = (i_event.kind == SYNC_EVT_DATA_END) || (i_event.kind == SYNC_EVT_NO_DATA);

  always_comb begin
    event_flags.no_data        = (i_event.kind == SYNC_EVT_NO_DATA);
    event_flags.sm1_missed     = i_event.sm1_missed;
    event_flags.no_sync        = i_event.no_sync;
    event_flags.truncated      = i_event.truncated;
    event_flags.overrun        = i_event.overrun;
    event_flags.cycle_slip     = i_event.cycle_slip;
    event_flags.itr_error      = i_event.itr_error;
    event_flags.split          = i_event.split;
    event_flags.ta             = i_event.ta;
    delivered_flags.no_data    = !o_fmt_cmd.has_data;
    delivered_flags.sm1_missed = o_fmt_cmd.status.sm1_missed;
    delivered_flags.no_sync    = o_fmt_cmd.status.no_sync;
    delivered_flags.truncated  = o_fmt_cmd.status.truncated;
    delivered_flags.overrun    = o_fmt_cmd.status.overrun;
    delivered_flags.cycle_slip = o_fmt_cmd.status.cycle_slip;
    delivered_flags.itr_error  = o_fmt_cmd.status.itr_error;
    delivered_flags.split      = o_fmt_cmd.status.split;
    delivered_flags.ta         = o_fmt_cmd.status.ta;
  end

  // ===========================================================================
  // Sectors in flight
  // ===========================================================================

  count_t undelivered_r;
  count_t uncaptured_r;
  logic   lost_pending_r;
  logic   refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      undelivered_r  <= '0;
      uncaptured_r   <= '0;
      lost_pending_r <= 1'b0;
      refused_r      <= 1'b0;
    end else begin
      undelivered_r <= undelivered_r + count_t'(accept) - count_t'(o_fmt_start);
      uncaptured_r  <= uncaptured_r + count_t'(accept) - count_t'(end_event);
      refused_r     <= refuse;
      if (refuse) begin
        lost_pending_r <= 1'b1;
      end else if (accept) begin
        lost_pending_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Tracked sector
  // ===========================================================================

  // One accepted sector is followed to its delivery, counting the sectors
  // ahead of it at the capture and at the delivery. The proof chooses the
  // sector freely; simulation follows the next one accepted after each
  // delivery. Without data the end event must read as no data, and a
  // forced sector may lose its data.
  logic arm;
  logic tracking_r;
  logic captured_r;
  count_t deliver_ahead_r;
  count_t capture_ahead_r;
  logic [TAG_W-1:0] tag_r;
  logic lost_before_r;
  end_flags_t flags_r;
  logic tracked_capture;
  logic tracked_delivery;

`ifdef FORMAL
  (* anyseq *) logic arm_choice;
  assign arm = arm_choice;
`else
  assign arm = 1'b1;
`endif

  assign tracked_capture  = tracking_r && !captured_r && end_event && (capture_ahead_r == '0);
  assign tracked_delivery = tracking_r && o_fmt_start && (deliver_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r      <= 1'b0;
      captured_r      <= 1'b0;
      deliver_ahead_r <= '0;
      capture_ahead_r <= '0;
    end else if (!tracking_r) begin
      if (accept && arm) begin
        tracking_r      <= 1'b1;
        captured_r      <= 1'b0;
        deliver_ahead_r <= undelivered_r - count_t'(o_fmt_start);
        capture_ahead_r <= uncaptured_r - count_t'(end_event);
      end
    end else begin
      if (tracked_capture) begin
        captured_r <= 1'b1;
      end else if (end_event && !captured_r) begin
        capture_ahead_r <= capture_ahead_r - 1'b1;
      end
      if (tracked_delivery) begin
        tracking_r <= 1'b0;
      end else if (o_fmt_start) begin
        deliver_ahead_r <= deliver_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!tracking_r && accept) begin
      tag_r         <= i_announce_tag;
      lost_before_r <= lost_pending_r;
    end
    if (tracked_capture) begin
      flags_r <= event_flags;
    end
  end

  // ===========================================================================
  // Handover
  // ===========================================================================

  sample_owner_e [SLOTS-1:0] sample_owner_r;
  llr_owner_e [SLOTS-1:0] llr_owner_r;
  logic end_event_r;
  logic det_done_r;
  logic ldpc_done_r;
  logic fmt_done_r;
  logic merge_done_r;
  logic owners_valid_r;

  always_ff @(posedge i_clk) begin
    sample_owner_r <= o_sample_owner;
    llr_owner_r    <= o_llr_owner;
    end_event_r    <= end_event;
    det_done_r     <= i_det_done;
    ldpc_done_r    <= i_ldpc_done;
    fmt_done_r     <= i_fmt_done;
    merge_done_r   <= i_merge_done;
    owners_valid_r <= i_rst_n;
  end

  // ===========================================================================
  // Release progress
  // ===========================================================================

  logic release_hit;
  logic [WAIT_W-1:0] release_wait_r;

  assign release_hit = !o_array_free && i_filling && (i_fill_rows >= i_release_row);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !release_hit) begin
      release_wait_r <= '0;
    end else if (release_wait_r <= WAIT_W'(RELEASE_BOUND)) begin
      release_wait_r <= release_wait_r + 1'b1;
    end
  end

  // ===========================================================================
  // Training passes
  // ===========================================================================

  // A candidate is a round that ends with zero syndrome while training is
  // enabled. The scheduler answers it in the next cycle with a training pass
  // or a skip, and stops a training pass only under the pressure seen two
  // cycles before the stop.
  logic train_candidate_r;
  logic training_r;
  logic pressure;
  logic pressure_r;
  logic pressure_r2;
  logic train_seen_r;

  assign pressure = !o_array_free && i_filling;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_candidate_r <= 1'b0;
      training_r        <= 1'b0;
      pressure_r        <= 1'b0;
      pressure_r2       <= 1'b0;
    end else begin
      train_candidate_r <= i_ldpc_done && i_ldpc_result.syndrome_zero && i_train_en && !i_ldpc_avg;
      pressure_r        <= pressure;
      pressure_r2       <= pressure_r;
      if (o_det_start) begin
        training_r <= o_det_cmd.train;
      end else if (i_det_done) begin
        training_r <= 1'b0;
      end
    end
  end

  // A training pass of any sector started while one was tracked
  always_ff @(posedge i_clk) begin
    if (!tracking_r) begin
      train_seen_r <= 1'b0;
    end else if (o_det_start && o_det_cmd.train) begin
      train_seen_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic rule_train_order;
  logic rule_train_answer;
  logic rule_train_stop;
  logic rule_order;
  logic rule_lost;
  logic rule_status;
  logic rule_captured_first;
  logic rule_handover;
  logic rule_release;

  always_comb begin
    rule_order = !tracked_delivery || (o_fmt_cmd.tag == tag_r);
    rule_lost = (o_lost == refused_r)
              && (!tracked_delivery || (o_fmt_cmd.status.lost_before == lost_before_r));
    rule_captured_first = !tracked_delivery || captured_r;
    rule_status = !tracked_delivery || !captured_r
                || ((delivered_flags[7:0] == flags_r[7:0])
                    && (!flags_r.no_data || !o_fmt_cmd.has_data)
                    && (o_fmt_cmd.has_data || flags_r.no_data || o_fmt_cmd.status.forced));

    // An array leaves a unit only after its acknowledgement, and reaches an
    // engine only with its start
    rule_handover = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      logic left_fe;
      logic left_det;
      logic left_ldpc;
      logic left_fmt;
      logic reached_det;
      logic reached_ldpc;
      logic reached_fmt;
      logic left_merge;
      logic reached_merge;
      left_merge = (((sample_owner_r[s] == SAMPLE_MERGE) || (sample_owner_r[s] == SAMPLE_ACC_MERGE))
                    && (o_sample_owner[s] != sample_owner_r[s]))
                 || ((llr_owner_r[s] == LLR_ACC_MERGE) && (o_llr_owner[s] != LLR_ACC_MERGE));
      reached_merge = (((o_sample_owner[s] == SAMPLE_MERGE)
                        || (o_sample_owner[s] == SAMPLE_ACC_MERGE))
                       && (o_sample_owner[s] != sample_owner_r[s]))
                    || ((o_llr_owner[s] == LLR_ACC_MERGE) && (llr_owner_r[s] != LLR_ACC_MERGE));
      left_fe = (sample_owner_r[s] == SAMPLE_FE) && (o_sample_owner[s] != SAMPLE_FE);
      left_det = ((sample_owner_r[s] == SAMPLE_DET) && (o_sample_owner[s] != SAMPLE_DET))
               || ((llr_owner_r[s] == LLR_DET) && (o_llr_owner[s] != LLR_DET));
      left_ldpc = (llr_owner_r[s] == LLR_LDPC) && (o_llr_owner[s] != LLR_LDPC);
      left_fmt = (llr_owner_r[s] == LLR_FMT) && (o_llr_owner[s] != LLR_FMT);
      reached_det = ((sample_owner_r[s] != SAMPLE_DET) && (o_sample_owner[s] == SAMPLE_DET))
                  || ((llr_owner_r[s] != LLR_DET) && (o_llr_owner[s] == LLR_DET));
      reached_ldpc = (llr_owner_r[s] != LLR_LDPC) && (o_llr_owner[s] == LLR_LDPC);
      reached_fmt = (llr_owner_r[s] != LLR_FMT) && (o_llr_owner[s] == LLR_FMT);
      rule_handover = rule_handover
                    && (!owners_valid_r
                        || ((!left_fe || end_event_r) && (!left_det || det_done_r)
                            && (!left_ldpc || ldpc_done_r) && (!left_fmt || fmt_done_r)
                            && (!reached_det || o_det_start) && (!reached_ldpc || o_ldpc_start)
                            && (!reached_fmt || o_fmt_start) && (!left_merge || merge_done_r)
                            && (!reached_merge || o_merge_start)));
    end

    rule_release = release_wait_r <= WAIT_W'(RELEASE_BOUND);

    rule_train_order = !(o_det_start && o_det_cmd.train)
                     || (train_candidate_r && !pressure_r2 && (o_det_cmd.train_rows != '0)
                         && (o_det_cmd.train_rows <= ROW_W'(COLUMNS)) && o_det_cmd.later);
    rule_train_answer = !(o_train_pass && o_train_skip)
                      && ((o_train_pass || o_train_skip) == train_candidate_r)
                      && (o_train_pass == (o_det_start && o_det_cmd.train));
    rule_train_stop = !(o_det_stop && training_r) || pressure_r2;
  end

  // Reached in the cover task of the proof
  c_delivered_data :
  cover property (@(posedge i_clk) i_rst_n && tracked_delivery && o_fmt_cmd.has_data);
  c_delivered_lost :
  cover property (@(posedge i_clk) i_rst_n && tracked_delivery && lost_before_r);
  c_release_wait :
  cover property (@(posedge i_clk) i_rst_n && (release_wait_r == WAIT_W'(2)) && !release_hit);
  c_delivery_after_training :
  cover property (@(posedge i_clk) i_rst_n && tracked_delivery && train_seen_r);
  c_train_stopped :
  cover property (@(posedge i_clk) i_rst_n && o_det_stop && training_r);

`ifndef FORMAL
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_delivery |-> o_fmt_cmd.tag == tag_r);

  a_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_lost);

  a_captured_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_delivery |-> captured_r);

  a_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_status);

  a_handover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_handover);

  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_hit [* RELEASE_BOUND] |=> !release_hit);

  a_train_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_train_order);

  a_train_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_train_answer);

  a_train_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_train_stop);
`else
  f_order :
  assert property (@(posedge i_clk) !i_rst_n || rule_order);
  f_lost :
  assert property (@(posedge i_clk) !i_rst_n || rule_lost);
  f_captured_first :
  assert property (@(posedge i_clk) !i_rst_n || rule_captured_first);
  f_status :
  assert property (@(posedge i_clk) !i_rst_n || rule_status);
  f_handover :
  assert property (@(posedge i_clk) !i_rst_n || rule_handover);
  f_release :
  assert property (@(posedge i_clk) !i_rst_n || rule_release);
  f_train_order :
  assert property (@(posedge i_clk) !i_rst_n || rule_train_order);
  f_train_answer :
  assert property (@(posedge i_clk) !i_rst_n || rule_train_answer);
  f_train_stop :
  assert property (@(posedge i_clk) !i_rst_n || rule_train_stop);
`endif

endmodule
