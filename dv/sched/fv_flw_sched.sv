// =============================================================================
// fv_flw_sched.sv : formal environment of the scheduler
// =============================================================================

module fv_flw_sched
  import flw_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_announce,
    input sync_event_e               i_event_kind,
    input sync_event_t               i_event_flags,
    input logic                      i_det_answer,
    input logic                      i_ldpc_answer,
    input ldpc_result_t              i_ldpc_result,
    input logic                      i_fmt_ready,
    input logic                      i_fmt_done,
    input logic          [ROW_W-1:0] i_fill_rows,
    input logic          [ROW_W-1:0] i_last_pass_row,
    input logic          [ROW_W-1:0] i_release_row,
    input limit_set_t                i_limit_snap,
    input logic                      i_train_en,
    input logic          [ROW_W-1:0] i_train_rows,
    input logic                      i_avg_en,
    input logic                      i_avg_clear,
    input logic                      i_avg_lba,
    input logic          [      7:0] i_sign_limit,
    input logic                      i_merge_answer,
    input merge_result_t             i_merge_result,
    input logic                      i_eq_changed
);

  localparam int unsigned STOP_BOUND = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  // ===========================================================================
  // Design
  // ===========================================================================

  sync_event_t sync_event;
  logic array_free;
  logic queue_full;
  sample_owner_e [SLOTS-1:0] sample_owner;
  llr_owner_e [SLOTS-1:0] llr_owner;
  logic det_start;
  det_cmd_t det_cmd;
  logic det_stop;
  logic ldpc_start;
  ldpc_cmd_t ldpc_cmd;
  logic ldpc_stop;
  logic fmt_start;
  fmt_cmd_t fmt_cmd;
  logic lost;
  logic forced;
  logic train_pass;
  logic train_skip;
  logic [3:0] queue_depth;
  logic busy;
  logic capturing_r;
  logic det_done;
  logic ldpc_done;
  avg_cfg_t avg_cfg;
  avg_status_t avg_status;
  logic avg_post;
  logic merge_start;
  merge_cmd_t merge_cmd;
  logic merge_clear;
  logic merge_done;
  logic avg_hold;

  // One LBA bit chooses between the session's LBA and another
  always_comb begin
    avg_cfg            = '0;
    avg_cfg.en         = i_avg_en;
    avg_cfg.clear      = i_avg_clear;
    avg_cfg.sign_limit = i_sign_limit;
  end

  // Tags number the sectors in announcement order, so that an event names
  // the sector that the capture pointer reaches
  logic [TAG_W-1:0] announce_tag_r;
  logic [TAG_W-1:0] capture_tag_r;

  always_comb begin
    sync_event          = i_event_flags;
    sync_event.kind     = i_event_kind;
    sync_event.frag     = '0;
    sync_event.frag.tag = capture_tag_r;
  end

  flw_sched #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_announce     (i_announce),
      .i_announce_tag (announce_tag_r),
      .i_announce_lba (LBA_W'(i_avg_lba)),
      .i_event        (sync_event),
      .i_filling      (capturing_r),
      .i_fill_rows    (i_fill_rows),
      .o_array_free   (array_free),
      .o_queue_full   (queue_full),
      .i_pred_snap    ('0),
      .i_limit_snap   (i_limit_snap),
      .i_last_pass_row(i_last_pass_row),
      .i_release_row  (i_release_row),
      .i_train_en     (i_train_en),
      .i_train_rows   (i_train_rows),
      .o_sample_owner (sample_owner),
      .o_llr_owner    (llr_owner),
      .o_det_start    (det_start),
      .o_det_cmd      (det_cmd),
      .o_det_stop     (det_stop),
      .i_det_done     (det_done),
      .o_ldpc_start   (ldpc_start),
      .o_ldpc_cmd     (ldpc_cmd),
      .o_ldpc_stop    (ldpc_stop),
      .i_ldpc_done    (ldpc_done),
      .i_ldpc_result  (i_ldpc_result),
      .o_fmt_start    (fmt_start),
      .o_fmt_cmd      (fmt_cmd),
      .i_fmt_ready    (i_fmt_ready),
      .i_fmt_done     (i_fmt_done),
      .o_lost         (lost),
      .o_forced       (forced),
      .o_train_pass   (train_pass),
      .o_train_skip   (train_skip),
      .o_queue_depth  (queue_depth),
      .o_busy         (busy),
      .i_avg_cfg      (avg_cfg),
      .o_avg_status   (avg_status),
      .o_avg_post     (avg_post),
      .o_merge_start  (merge_start),
      .o_merge_cmd    (merge_cmd),
      .o_merge_clear  (merge_clear),
      .i_merge_done   (merge_done),
      .i_merge_result (i_merge_result),
      .o_avg_hold     (avg_hold),
      .i_eq_changed   (i_eq_changed)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Engines answer once per start, never in the start cycle
  logic det_busy_r;
  logic ldpc_busy_r;
  logic fmt_busy_r;
  logic [COUNT_W-1:0] pending_r;
  logic det_stopped_r;
  logic ldpc_stopped_r;
  logic [2:0] det_stop_wait_r;
  logic [2:0] ldpc_stop_wait_r;
  logic merge_busy_r;
  logic [2:0] merge_wait_r;
  logic initial_r = 1'b1;

  // A stopped engine answers within STOP_BOUND cycles
  assign det_done   = i_det_answer || (det_stopped_r && (det_stop_wait_r == 3'(STOP_BOUND - 1)));
  assign ldpc_done  = i_ldpc_answer || (ldpc_stopped_r && (ldpc_stop_wait_r == 3'(STOP_BOUND - 1)));

  // A merge pass cannot be stopped. It is no longer than a pass and ends
  // before the release row, which the free rows here cannot show, so the
  // merge engine answers within STOP_BOUND cycles of its start.
  assign merge_done = i_merge_answer || (merge_busy_r && (merge_wait_r == 3'(STOP_BOUND - 1)));

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
    if (!i_rst_n) begin
      det_busy_r       <= 1'b0;
      ldpc_busy_r      <= 1'b0;
      fmt_busy_r       <= 1'b0;
      capturing_r      <= 1'b0;
      pending_r        <= '0;
      announce_tag_r   <= '0;
      capture_tag_r    <= '0;
      det_stopped_r    <= 1'b0;
      ldpc_stopped_r   <= 1'b0;
      det_stop_wait_r  <= '0;
      ldpc_stop_wait_r <= '0;
      merge_busy_r     <= 1'b0;
      merge_wait_r     <= '0;
    end else begin
      merge_busy_r <= (merge_busy_r && !merge_done) || merge_start;
      merge_wait_r <= (merge_busy_r && !merge_done) ? merge_wait_r + 1'b1 : '0;
      det_busy_r   <= (det_busy_r && !det_done) || det_start;
      ldpc_busy_r  <= (ldpc_busy_r && !ldpc_done) || ldpc_start;
      fmt_busy_r   <= (fmt_busy_r && !i_fmt_done) || fmt_start;
      if (i_event_kind == SYNC_EVT_DATA_START) begin
        capturing_r <= 1'b1;
      end else if ((i_event_kind == SYNC_EVT_DATA_END) || (i_event_kind == SYNC_EVT_NO_DATA)) begin
        capturing_r <= 1'b0;
      end
      pending_r <= pending_r + COUNT_W'(i_announce && !queue_full)
                 - COUNT_W'((i_event_kind == SYNC_EVT_DATA_END) || (i_event_kind == SYNC_EVT_NO_DATA));
      announce_tag_r <= announce_tag_r + TAG_W'(i_announce && !queue_full);
      capture_tag_r <= capture_tag_r
                     + TAG_W'((i_event_kind == SYNC_EVT_DATA_END) || (i_event_kind == SYNC_EVT_NO_DATA));
      det_stopped_r <= (det_stopped_r || det_stop) && !det_done;
      ldpc_stopped_r <= (ldpc_stopped_r || ldpc_stop) && !ldpc_done;
      det_stop_wait_r <= det_stopped_r && !det_done ? det_stop_wait_r + 1'b1 : '0;
      ldpc_stop_wait_r <= ldpc_stopped_r && !ldpc_done ? ldpc_stop_wait_r + 1'b1 : '0;
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !initial_r || !i_rst_n);
  m_det_done :
  assume property (@(posedge i_clk) !det_done || det_busy_r);
  m_ldpc_done :
  assume property (@(posedge i_clk) !ldpc_done || ldpc_busy_r);
  m_fmt_done :
  assume property (@(posedge i_clk) !i_fmt_done || fmt_busy_r);
  m_merge_done :
  assume property (@(posedge i_clk) !merge_done || merge_busy_r);
  m_fmt_ready :
  assume property (@(posedge i_clk) !i_fmt_ready || !fmt_busy_r);
  m_event_kind :
  assume property (@(posedge i_clk) i_event_kind <= SYNC_EVT_NO_DATA
                   && i_event_kind != SYNC_EVT_ANNOUNCE);
  m_data_start :
  assume property (@(posedge i_clk) (i_event_kind != SYNC_EVT_DATA_START)
                   || ((pending_r != '0) && !capturing_r && array_free));
  m_data_end :
  assume property (@(posedge i_clk) (i_event_kind != SYNC_EVT_DATA_END) || capturing_r);
  m_no_data :
  assume property (@(posedge i_clk) (i_event_kind != SYNC_EVT_NO_DATA) || (pending_r != '0));

  // ===========================================================================
  // Properties of the environment itself
  // ===========================================================================

  f_progress_cover :
  cover property (@(posedge i_clk) i_rst_n && fmt_start && fmt_cmd.status.forced);
  f_merged_cover :
  cover property (@(posedge i_clk) i_rst_n && avg_post && (avg_status.outcome == AVG_MERGED));
  f_itr_error_cover :
  cover property (@(posedge i_clk) i_rst_n && avg_post && (avg_status.outcome == AVG_ITR_ERROR));

  // Three averaged reads without a data field wait behind a merge, so that
  // the read after them is decided once the merged read has been released
  // and a younger capture has filled its array. This needs six entries.
  if (QUEUE_DEPTH >= 6) begin : g_last_pass
    f_last_pass_held_cover :
    cover property (@(posedge i_clk) i_rst_n && avg_post && (avg_status.outcome == AVG_LAST_PASS)
                    && avg_status.held);
  end

`ifdef FV_INVARIANTS
  // ===========================================================================
  // Strengthening invariants for the induction proof
  // ===========================================================================

  import flw_sched_pkg::*;

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);

  logic inv_live;
  logic inv_capture;
  logic inv_entries;
  logic inv_engines;
  logic inv_env;
  logic inv_info;
  logic inv_tracker;
  logic inv_train;

  always_comb begin
    int det_entries;
    int ldpc_entries;
    int merge_entries;
    logic [PTR_W-1:0] index;
    logic [PTR_W-1:0] offset;
    logic [COUNT_W-1:0] captured;
    inv_live = 1'b1;
    inv_capture = 1'b1;
    inv_entries = 1'b1;
    det_entries = 0;
    ldpc_entries = 0;
    merge_entries = 0;
    captured = u_sched.count_r - pending_r;
    inv_capture  = (pending_r <= u_sched.count_r)
                 && (PTR_W'(u_sched.capture_r - u_sched.head_r) == PTR_W'(captured))
                 && (capturing_r == ((pending_r != '0)
                                     && (u_sched.ctrl_r[u_sched.capture_r].state == ENTRY_CAPTURE)));

    // Entries are read at fixed positions and their offset from the head is
    // computed, rather than read at head plus offset. The rotated form puts a
    // multiplexer over the whole queue in front of every entry, and its
    // induction at eight entries did not finish within the CPU limit.
    for (int position = 0; position < QUEUE_DEPTH; position++) begin
      entry_ctrl_t entry;
      logic live;
      logic uncaptured;
      index = PTR_W'(position);
      offset = index - u_sched.head_r;
      entry = u_sched.ctrl_r[position];
      live = COUNT_W'(offset) < u_sched.count_r;
      uncaptured = live && (COUNT_W'(offset) >= captured);
      inv_live = inv_live && (live == (entry.state != ENTRY_EMPTY))
               && (!live || (entry.state <= ENTRY_MERGE));
      inv_capture = inv_capture
                  && (uncaptured == ((entry.state == ENTRY_ANNOUNCED)
                                     || (entry.state == ENTRY_CAPTURE)))
                  && ((entry.state != ENTRY_CAPTURE) || (index == u_sched.capture_r));
      inv_entries = inv_entries && (!entry.has_sample || (entry.sample_slot < SLOT_W'(SLOTS)))
                  && (!entry.has_llr || (entry.llr_slot < SLOT_W'(SLOTS)))
                  && (!entry.had_round || ((entry.has_llr || !entry.has_data) && (entry.passes != '0)))
                  && (entry.forced == entry.last_round) && (!entry.one_iteration || entry.forced)
                  && (!entry.stop_pending || (entry.state == ENTRY_DET)
                      || (entry.state == ENTRY_TRAIN));
      // A sample array is given up early only when no further pass may start
      if (((entry.state == ENTRY_WAIT_LDPC) || (entry.state == ENTRY_LDPC)) && !entry.has_sample) begin
        inv_entries = inv_entries && (entry.last_round || (entry.passes >= ((
            u_sched.info_r[position].limits.passes == '0) ? 4'd1 : u_sched.info_r[position].limits.passes)));
      end
      // Averaged reads: open until posted, waiting from the end of capture
      // until the decision, and holding the accumulator's session open
      inv_entries = inv_entries
                  && (entry.avg || (!entry.avg_open && !entry.avg_wait && !entry.avg_held
                                    && !entry.avg_clear && !entry.avg_changed))
                  && (!entry.avg_wait || (entry.avg_open
                                          && ((entry.state == ENTRY_WAIT_DET)
                                              || (entry.state == ENTRY_DONE))
                                          && !entry.has_llr && !entry.had_round
                                          && (entry.passes == '0)
                                          && !(u_sched.merge_busy_r
                                               && (COUNT_W'(PTR_W'(u_sched.merge_entry_r
                                                                   - u_sched.head_r))
                                                   > COUNT_W'(offset)))))
                  && (!entry.avg_open || entry.avg_wait || (entry.state == ENTRY_ANNOUNCED)
                      || (entry.state == ENTRY_CAPTURE) || (entry.state == ENTRY_MERGE))
                  && (!(entry.avg && ((entry.state == ENTRY_ANNOUNCED)
                                      || (entry.state == ENTRY_CAPTURE)))
                      || (entry.avg_open && !entry.avg_wait))
                  && (!(entry.avg_open && entry.avg_held) || u_sched.acc_held)
                  && ((entry.state != ENTRY_TRAIN) || !entry.avg);
      det_entries += int'((entry.state == ENTRY_DET) || (entry.state == ENTRY_TRAIN));
      merge_entries += int'(entry.state == ENTRY_MERGE);
      ldpc_entries += int'(entry.state == ENTRY_LDPC);
      unique case (entry.state)
        ENTRY_EMPTY: inv_entries = inv_entries && (entry == '0);
        ENTRY_ANNOUNCED:
        inv_entries = inv_entries && !entry.has_sample && !entry.has_llr && entry.has_data
                    && !entry.had_round && !entry.forced && !entry.stop_pending
                    && !entry.last_round && !entry.one_iteration && (entry.passes == '0)
                    && (entry.iterations == '0);
        ENTRY_CAPTURE:
        inv_entries = inv_entries && entry.has_sample && !entry.has_llr && entry.has_data
                    && !entry.had_round && !entry.forced && !entry.stop_pending
                    && !entry.last_round && !entry.one_iteration && (entry.passes == '0)
                    && (entry.iterations == '0)
                    && (u_sched.sample_owner_r[entry.sample_slot] == SAMPLE_FE);
        ENTRY_WAIT_DET:
        inv_entries = inv_entries && entry.has_sample && entry.has_data && !entry.forced
                    && !entry.stop_pending && (entry.had_round == entry.has_llr)
                    && (entry.had_round || ((entry.passes == '0) && (entry.iterations == '0)))
                    && (entry.sample_slot < SLOT_W'(SLOTS))
                    && (u_sched.sample_owner_r[entry.sample_slot] == SAMPLE_SCHED)
                    && (!entry.has_llr || (u_sched.llr_owner_r[entry.llr_slot] == LLR_SCHED));
        ENTRY_DET:
        inv_entries = inv_entries && entry.has_sample && entry.has_llr && entry.has_data
                    && (entry.stop_pending == entry.forced) && (entry.passes != '0)
                    && u_sched.det_busy_r && (u_sched.det_entry_r == index)
                    && (u_sched.sample_owner_r[entry.sample_slot] == SAMPLE_DET)
                    && (u_sched.llr_owner_r[entry.llr_slot] == LLR_DET);
        ENTRY_TRAIN:
        inv_entries = inv_entries && entry.has_sample && entry.has_llr && entry.has_data
                    && entry.had_round && !entry.forced && (entry.passes != '0)
                    && u_sched.det_busy_r && (u_sched.det_entry_r == index)
                    && (u_sched.sample_owner_r[entry.sample_slot] == SAMPLE_DET)
                    && (u_sched.llr_owner_r[entry.llr_slot] == LLR_DET);
        ENTRY_MERGE:
        inv_entries = inv_entries && entry.has_sample && !entry.has_llr && entry.has_data
                    && entry.avg && entry.avg_open && !entry.avg_wait && entry.avg_held
                    && !entry.had_round && !entry.forced && !entry.stop_pending
                    && !entry.last_round && !entry.one_iteration && (entry.passes == '0)
                    && (entry.iterations == '0)
                    && u_sched.merge_busy_r && (u_sched.merge_entry_r == index)
                    && (u_sched.sample_owner_r[entry.sample_slot] == SAMPLE_MERGE);
        ENTRY_WAIT_LDPC:
        inv_entries = inv_entries && entry.has_llr && entry.has_data && !entry.stop_pending
                    && (entry.passes != '0)
                    && (!entry.forced || !entry.has_sample)
                    && (u_sched.llr_owner_r[entry.llr_slot] == LLR_SCHED)
                    && (!entry.has_sample
                        || (u_sched.sample_owner_r[entry.sample_slot] == SAMPLE_SCHED));
        ENTRY_LDPC:
        inv_entries = inv_entries && entry.has_llr && entry.has_data && !entry.stop_pending
                    && (entry.passes != '0)
                    && (!entry.forced || !entry.has_sample)
                    && u_sched.ldpc_busy_r && (u_sched.ldpc_entry_r == index)
                    && (u_sched.llr_owner_r[entry.llr_slot] == LLR_LDPC)
                    && (!entry.has_sample
                        || (u_sched.sample_owner_r[entry.sample_slot] == SAMPLE_SCHED));
        ENTRY_DONE:
        inv_entries = inv_entries && !entry.has_sample && !entry.stop_pending
                    && (entry.has_data == entry.has_llr) && (!entry.has_data || entry.had_round)
                    && (!entry.has_llr || (u_sched.llr_owner_r[entry.llr_slot] == LLR_SCHED));
        ENTRY_DELIVER:
        inv_entries = inv_entries && !entry.has_sample && !entry.stop_pending && (offset == '0)
                    && u_sched.fmt_busy_r && (entry.has_data == entry.has_llr)
                    && (!entry.has_data || entry.had_round)
                    && (!entry.has_llr || (u_sched.llr_owner_r[entry.llr_slot] == LLR_FMT));
        default: inv_entries = 1'b0;
      endcase
    end
    inv_info = (u_sched.delivered_seq_r
                == u_sched.seq_r - SEQ_W'(u_sched.count_r) + SEQ_W'(u_sched.fmt_busy_r))
             && (u_sched.u_props.uncaptured_r == 5'(pending_r))
             && (u_sched.u_props.undelivered_r
                 == 5'(u_sched.count_r) - 5'(u_sched.fmt_busy_r && !u_sched.fmt_start_r))
             && (u_sched.u_props.lost_pending_r == u_sched.lost_pending_r)
             && (u_sched.u_props.refused_r == u_sched.lost_r);
    for (int position = 0; position < QUEUE_DEPTH; position++) begin
      offset = PTR_W'(position) - u_sched.head_r;
      if (COUNT_W'(offset) < u_sched.count_r) begin
        inv_info = inv_info
                 && (u_sched.info_r[position].tag
                     == announce_tag_r - TAG_W'(u_sched.count_r) + TAG_W'(offset))
                 && (u_sched.info_r[position].seq
                     == u_sched.seq_r - SEQ_W'(u_sched.count_r) + SEQ_W'(offset));
      end
    end

    // The tracked sector sits at the offset of the sectors ahead of it
    inv_tracker = 1'b1;
    if (u_sched.u_props.tracking_r) begin
      int tracked;
      entry_ctrl_t entry;
      entry_info_t info;
      tracked = int'(u_sched.u_props.deliver_ahead_r)
              + int'(u_sched.fmt_busy_r && !u_sched.fmt_start_r);
      index = u_sched.head_r + PTR_W'(tracked);
      entry = u_sched.ctrl_r[index];
      info = u_sched.info_r[index];
      inv_tracker = (tracked < int'(u_sched.count_r))
                  && (info.tag == u_sched.u_props.tag_r)
                  && (info.lost_before == u_sched.u_props.lost_before_r)
                  && (u_sched.u_props.captured_r == (tracked < int'(captured)))
                  && (u_sched.u_props.captured_r
                      || (int'(u_sched.u_props.capture_ahead_r) == tracked - int'(captured)))
                  && (!u_sched.u_props.captured_r
                      || ((u_sched.u_props.flags_r[7:0]
                           == {info.sm1_missed, info.no_sync, info.truncated, info.overrun,
                               info.cycle_slip, info.itr_error, info.split, info.ta})
                          && (!u_sched.u_props.flags_r.no_data || !entry.has_data)
                          && (entry.has_data || u_sched.u_props.flags_r.no_data
                              || entry.forced)));
    end

    inv_engines = (u_sched.merge_busy_r == (merge_entries == 1)) && (merge_entries <= 1)
                && (u_sched.det_busy_r == (det_entries == 1)) && (det_entries <= 1)
                && (u_sched.ldpc_busy_r == (ldpc_entries == 1)) && (ldpc_entries <= 1)
                && (u_sched.fmt_busy_r == ((u_sched.count_r != '0)
                                           && (u_sched.ctrl_r[u_sched.head_r].state
                                               == ENTRY_DELIVER)));
    inv_env = (det_busy_r == (u_sched.det_busy_r && !u_sched.det_start_r))
            && (ldpc_busy_r == (u_sched.ldpc_busy_r && !u_sched.ldpc_start_r))
            && (fmt_busy_r == (u_sched.fmt_busy_r && !u_sched.fmt_start_r))
            && (!det_stopped_r || (det_busy_r && u_sched.ctrl_r[u_sched.det_entry_r].stop_pending))
            && (!u_sched.det_busy_r || !u_sched.ctrl_r[u_sched.det_entry_r].stop_pending
                || det_stopped_r || u_sched.det_stop_r)
            && (!ldpc_stopped_r || (ldpc_busy_r && u_sched.ctrl_r[u_sched.ldpc_entry_r].forced))
            && ((det_stop_wait_r == '0) || det_stopped_r) && (det_stop_wait_r < 3'(STOP_BOUND))
            && ((ldpc_stop_wait_r == '0) || ldpc_stopped_r) && (ldpc_stop_wait_r < 3'(STOP_BOUND))
            && (!u_sched.det_stop_r || u_sched.det_busy_r)
            && (!u_sched.ldpc_stop_r || u_sched.ldpc_busy_r)
            && (capture_tag_r == announce_tag_r - TAG_W'(pending_r))
            && (merge_busy_r == (u_sched.merge_busy_r && !u_sched.merge_start_r))
            && ((merge_wait_r == '0) || merge_busy_r) && (merge_wait_r < 3'(STOP_BOUND));
  end

  // The training pass as the bound properties see it at the ports
  always_comb begin
    logic train_entry;
    logic train_start;
    train_entry = u_sched.ctrl_r[u_sched.det_entry_r].state == ENTRY_TRAIN;
    train_start = u_sched.det_start_r && u_sched.det_cmd_r.train;
    inv_train = (u_sched.u_props.pressure_r == u_sched.pressure_r)
              && (u_sched.u_props.training_r
                  == (u_sched.det_busy_r && !u_sched.det_start_r && train_entry))
              && (!(u_sched.det_stop_r && train_entry) || u_sched.u_props.pressure_r2)
              && (!train_start
                  || (u_sched.u_props.train_candidate_r && !u_sched.u_props.pressure_r2
                      && u_sched.det_cmd_r.later && (u_sched.det_cmd_r.train_rows != '0)
                      && (u_sched.det_cmd_r.train_rows <= ROW_W'(COLUMNS))))
              && ((u_sched.train_pass_r || u_sched.train_skip_r)
                  == u_sched.u_props.train_candidate_r)
              && !(u_sched.train_pass_r && u_sched.train_skip_r)
              && (u_sched.train_pass_r == train_start)
              && (!u_sched.det_start_r || (u_sched.det_cmd_r.train == train_entry));
  end

  f_inv_live :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_live);
  f_inv_capture :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_capture);
  f_inv_entries :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_entries);
  f_inv_engines :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_engines);
  f_inv_info :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_info);
  f_inv_tracker :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_tracker);
  f_inv_train :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_train);
  f_inv_env :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_env);
`endif

endmodule
