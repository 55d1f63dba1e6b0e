// =============================================================================
// flw_sched.sv : sector sequence, global iterations and delivery order
// =============================================================================

module flw_sched
  import flw_pkg::*;
  import flw_sched_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_announce,
    input  logic           [TAG_W-1:0] i_announce_tag,
    input  logic           [LBA_W-1:0] i_announce_lba,
    input  sync_event_t                i_event,
    input  logic                       i_filling,
    input  logic           [ROW_W-1:0] i_fill_rows,
    output logic                       o_array_free,
    output logic                       o_queue_full,
    input  predictor_set_t             i_pred_snap,
    input  limit_set_t                 i_limit_snap,
    input  logic           [ROW_W-1:0] i_last_pass_row,
    input  logic           [ROW_W-1:0] i_release_row,
    input  logic                       i_train_en,
    input  logic           [ROW_W-1:0] i_train_rows,
    output sample_owner_e  [SLOTS-1:0] o_sample_owner,
    output llr_owner_e     [SLOTS-1:0] o_llr_owner,
    output logic                       o_det_start,
    output det_cmd_t                   o_det_cmd,
    output logic                       o_det_stop,
    input  logic                       i_det_done,
    output logic                       o_ldpc_start,
    output ldpc_cmd_t                  o_ldpc_cmd,
    output logic                       o_ldpc_stop,
    input  logic                       i_ldpc_done,
    input  ldpc_result_t               i_ldpc_result,
    output logic                       o_fmt_start,
    output fmt_cmd_t                   o_fmt_cmd,
    input  logic                       i_fmt_ready,
    input  logic                       i_fmt_done,
    output logic                       o_lost,
    output logic                       o_forced,
    output logic                       o_train_pass,
    output logic                       o_train_skip,
    output logic           [      3:0] o_queue_depth,
    output logic                       o_busy,
    input  avg_cfg_t                   i_avg_cfg,
    output avg_status_t                o_avg_status,
    output logic                       o_avg_post,
    output logic                       o_merge_start,
    output merge_cmd_t                 o_merge_cmd,
    output logic                       o_merge_clear,
    input  logic                       i_merge_done,
    input  merge_result_t              i_merge_result,
    output logic                       o_avg_hold,
    input  logic                       i_eq_changed
);

  // ===========================================================================
  // Queue geometry
  // ===========================================================================

  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [QUEUE_DEPTH-1:0] entry_mask_t;

  // Oldest entry of a mask, counted from the head
  function automatic logic [PTR_W:0] oldest(input entry_mask_t mask, input ptr_t head);
    logic [PTR_W:0] found;
    ptr_t position;
    found = '0;
    for (int age = QUEUE_DEPTH - 1; age >= 0; age--) begin
      position = head + ptr_t'(age);
      if (mask[position]) begin
        found = {1'b1, position};
      end
    end
    return found;
  endfunction

  function automatic logic [SLOT_W:0] first_free_sample(input sample_owner_e [SLOTS-1:0] owner);
    logic [SLOT_W:0] found;
    found = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (owner[s] == SAMPLE_FREE) begin
        found = {1'b1, SLOT_W'(s)};
      end
    end
    return found;
  endfunction

  function automatic logic [SLOT_W:0] first_free_llr(input llr_owner_e [SLOTS-1:0] owner);
    logic [SLOT_W:0] found;
    found = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (owner[s] == LLR_FREE) begin
        found = {1'b1, SLOT_W'(s)};
      end
    end
    return found;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  entry_ctrl_t [QUEUE_DEPTH-1:0] ctrl_r;
  entry_ctrl_t [QUEUE_DEPTH-1:0] ctrl_nxt;
  entry_info_t [QUEUE_DEPTH-1:0] info_r;
  entry_info_t [QUEUE_DEPTH-1:0] info_nxt;
  predictor_set_t pred_r[QUEUE_DEPTH];
  ptr_t head_r;
  ptr_t head_nxt;
  ptr_t tail_r;
  ptr_t tail_nxt;
  ptr_t capture_r;
  ptr_t capture_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] seq_nxt;
  logic lost_pending_r;
  logic lost_pending_nxt;
  sample_owner_e [SLOTS-1:0] sample_owner_r;
  sample_owner_e [SLOTS-1:0] sample_owner_nxt;
  llr_owner_e [SLOTS-1:0] llr_owner_r;
  llr_owner_e [SLOTS-1:0] llr_owner_nxt;
  logic det_busy_r;
  logic det_busy_nxt;
  ptr_t det_entry_r;
  ptr_t det_entry_nxt;
  logic ldpc_busy_r;
  logic ldpc_busy_nxt;
  ptr_t ldpc_entry_r;
  ptr_t ldpc_entry_nxt;
  logic fmt_busy_r;
  logic fmt_busy_nxt;
  logic merge_busy_r;
  logic merge_busy_nxt;
  ptr_t merge_entry_r;
  ptr_t merge_entry_nxt;

  // Release candidate and fill conditions, registered
  logic candidate_valid_r;
  ptr_t candidate_r;
  logic last_pass_hit_r;
  logic release_hit_r;
  logic llr_window_r;
  logic pressure_r;

  logic [ROW_W:0] fill_return_row;
  logic llr_window;
  logic queue_full;
  logic sample_free_any;
  logic llr_free_any;

  assign queue_full = (count_r == COUNT_W'(QUEUE_DEPTH));

  // The return time of a released LLR array fits below both rows
  assign fill_return_row = {1'b0, i_fill_rows} + (ROW_W + 1)'(LLR_RETURN_ROWS);
  assign llr_window = (fill_return_row <= {1'b0, i_last_pass_row})
                    && (fill_return_row <= {1'b0, i_release_row});

  always_comb begin
    sample_free_any = 1'b0;
    llr_free_any    = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      sample_free_any = sample_free_any || (sample_owner_r[s] == SAMPLE_FREE);
      llr_free_any    = llr_free_any || (llr_owner_r[s] == LLR_FREE);
    end
  end

  // ===========================================================================
  // Engine picks
  // ===========================================================================

  entry_mask_t det_ready;
  entry_mask_t ldpc_ready;
  entry_mask_t holds_sample;
  logic [PTR_W:0] det_pick;
  logic [PTR_W:0] ldpc_pick;
  logic [PTR_W:0] candidate_pick;
  logic release_due;
  logic llr_starved;
  logic head_in_last_round;
  logic llr_release_due;

  // A release is due on the registered candidate. It is taken from the flops
  // of the entry, so that it does not wait for the other updates of the cycle,
  // and the candidate is kept out of both picks while it is due.
  assign release_due = release_hit_r && candidate_valid_r && ctrl_r[candidate_r].has_sample
                     && !ctrl_r[candidate_r].forced && (ctrl_r[candidate_r].state != ENTRY_TRAIN)
                     && (ctrl_r[candidate_r].state != ENTRY_MERGE);

  // The candidate waits for its first pass and every LLR array is taken. The
  // oldest sector, still decoding without a sample array, then gives way
  // while the return time of its LLR array fits below both rows. A head that
  // waits for the decoder is taken only while the decoder is idle, because a
  // younger sector's round would hold back its single iteration.
  assign llr_starved = candidate_valid_r && (ctrl_r[candidate_r].state == ENTRY_WAIT_DET)
                     && ctrl_r[candidate_r].has_sample && !ctrl_r[candidate_r].has_llr
                     && !llr_free_any;
  assign head_in_last_round = ((ctrl_r[head_r].state == ENTRY_LDPC)
                               || ((ctrl_r[head_r].state == ENTRY_WAIT_LDPC) && !ldpc_busy_r))
                            && !ctrl_r[head_r].has_sample && !ctrl_r[head_r].forced;
  assign llr_release_due = pressure_r && llr_window_r && llr_starved && head_in_last_round
                         && !release_due;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      det_ready[i] = (ctrl_r[i].state == ENTRY_WAIT_DET) && ctrl_r[i].has_sample
                   && !ctrl_r[i].avg_wait && (ctrl_r[i].has_llr || llr_free_any)
                   && !(candidate_valid_r && (candidate_r == PTR_W'(i))
                        && (last_pass_hit_r || release_hit_r));
      ldpc_ready[i] = (ctrl_r[i].state == ENTRY_WAIT_LDPC) && !llr_release_due
                    && !(release_due && (candidate_r == PTR_W'(i)));
      holds_sample[i] = ctrl_r[i].has_sample && (ctrl_r[i].state != ENTRY_CAPTURE);
    end
    det_pick       = oldest(det_ready, head_r);
    ldpc_pick      = oldest(ldpc_ready, head_r);
    candidate_pick = oldest(holds_sample, head_r);
  end

  // ===========================================================================
  // Averaging session
  // ===========================================================================

  entry_mask_t avg_waiting;
  logic [PTR_W:0] avg_pick;
  ptr_t decide_index;
  logic decide;
  avg_checks_t checks;
  logic acc_free;
  logic avg_in_use;
  logic avg_open;
  logic avg_open_clear;
  logic avg_hold_nxt;
  logic announce_avg;
  logic averaged;
  logic data_start_avg;
  logic acc_held;
  logic acc_take;
  logic acc_free_now;
  logic clear_take;
  logic changed_copy;
  logic merge_go;
  logic merge_done;
  logic avg_post;
  logic merge_clear;
  avg_status_t avg_status;

  assign averaged = i_avg_cfg.en && (i_announce_lba == i_avg_cfg.lba);
  assign announce_avg = i_announce && !queue_full && averaged;
  assign data_start_avg = (i_event.kind == SYNC_EVT_DATA_START) && ctrl_r[capture_r].avg;
  assign acc_free = (sample_owner_r[ACC_SLOT] == SAMPLE_FREE)
                  && (llr_owner_r[ACC_SLOT] == LLR_FREE);
  assign merge_done = merge_busy_r && i_merge_done;

  always_comb begin
    avg_in_use = 1'b0;
    avg_open   = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      avg_waiting[i] = ctrl_r[i].avg_wait;
      avg_open = avg_open || ctrl_r[i].avg_open;
      avg_in_use = avg_in_use || (ctrl_r[i].avg_open && ctrl_r[i].avg_held);
    end
    avg_pick = oldest(avg_waiting, head_r);
  end

  // One decision at a time, in queue order, never during a merge pass
  assign decide_index = avg_pick[PTR_W-1:0];
  assign decide = avg_pick[PTR_W] && !merge_busy_r;

  // Hold and taken clears of the next cycle, from the flops and the events of
  // this one rather than from the next state, which ends late. Only the
  // announcement, the capture end and the decision change them.
  always_comb begin
    logic capture_end;
    capture_end = (i_event.kind == SYNC_EVT_DATA_END) || (i_event.kind == SYNC_EVT_NO_DATA);
    avg_hold_nxt = announce_avg;
    avg_open_clear = announce_avg && clear_take;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      avg_hold_nxt = avg_hold_nxt
                   || (ctrl_r[i].avg && ((ctrl_r[i].state == ENTRY_ANNOUNCED)
                                          || (ctrl_r[i].state == ENTRY_CAPTURE))
                       && !(capture_end && (capture_r == PTR_W'(i))));
      avg_open_clear = avg_open_clear
                     || (ctrl_r[i].avg_clear && !(decide && (decide_index == PTR_W'(i))));
    end
  end

  always_comb begin
    checks = '0;
    checks.held = ctrl_r[decide_index].avg_held;
    checks.clear = ctrl_r[decide_index].avg_clear;
    checks.changed = ctrl_r[decide_index].avg_changed;
    checks.no_sync = info_r[decide_index].no_sync;
    checks.incomplete = info_r[decide_index].truncated || info_r[decide_index].overrun
                      || (!ctrl_r[decide_index].has_data && !ctrl_r[decide_index].forced);
    checks.slip = info_r[decide_index].cycle_slip;
    checks.itr_error = info_r[decide_index].itr_error;
    checks.last_pass  = candidate_valid_r && (candidate_r == decide_index)
                      && (last_pass_hit_r || release_hit_r);
    checks.released = ctrl_r[decide_index].forced;
  end

  flw_sched_avg u_avg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_en            (i_avg_cfg.en),
      .i_clear         (i_avg_cfg.clear),
      .i_eq_changed    (i_eq_changed),
      .i_take_ok       ((count_r == '0) && acc_free),
      .i_in_use        (avg_in_use),
      .i_open          (avg_open),
      .i_open_clear    (avg_open_clear),
      .i_announce_avg  (announce_avg),
      .i_data_start_avg(data_start_avg),
      .i_decide        (decide),
      .i_checks        (checks),
      .i_merge_done    (merge_done),
      .i_merge_rejected(i_merge_result.rejected),
      .i_merge_busy    (merge_busy_r),
      .o_held          (acc_held),
      .o_take          (acc_take),
      .o_free          (acc_free_now),
      .o_clear_take    (clear_take),
      .o_changed       (changed_copy),
      .o_merge         (merge_go),
      .o_status        (avg_status),
      .o_post          (avg_post),
      .o_merge_clear   (merge_clear)
  );

  // ===========================================================================
  // Training pass
  // ===========================================================================

  logic waiting_det;
  logic [ROW_W-1:0] train_rows;

  always_comb begin
    waiting_det = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      waiting_det = waiting_det || (ctrl_r[i].state == ENTRY_WAIT_DET);
    end
  end

  always_comb begin
    train_rows = i_train_rows;
    if (train_rows == '0) begin
      train_rows = ROW_W'(1);
    end else if (train_rows > ROW_W'(COLUMNS)) begin
      train_rows = ROW_W'(COLUMNS);
    end
  end

  // ===========================================================================
  // Round limits
  // ===========================================================================

  function automatic logic [5:0] round_limit(input logic [ITER_W-1:0] used, input logic single,
                                             input logic [5:0] round_iters,
                                             input logic [ITER_W-1:0] total_iters);
    logic [ITER_W-1:0] remaining;
    logic [ITER_W-1:0] limit;
    remaining = (total_iters > used) ? (total_iters - used) : '0;
    limit = (round_iters == '0) ? ITER_W'(1) : ITER_W'(round_iters);
    if (remaining < limit) begin
      limit = remaining;
    end
    if ((limit == '0) || single) begin
      limit = ITER_W'(1);
    end
    return 6'(limit);
  endfunction

  function automatic logic passes_used(input logic [PASS_W-1:0] passes,
                                       input logic [PASS_W-1:0] allowed);
    return passes >= ((allowed == '0) ? PASS_W'(1) : allowed);
  endfunction

  // ===========================================================================
  // Next state
  // ===========================================================================

  logic det_start_nxt;
  det_cmd_t det_cmd_nxt;
  logic det_stop_nxt;
  logic ldpc_start_nxt;
  ldpc_cmd_t ldpc_cmd_nxt;
  logic ldpc_stop_nxt;
  logic fmt_start_nxt;
  fmt_cmd_t fmt_cmd_nxt;
  logic lost_nxt;
  logic forced_nxt;
  logic merge_start_nxt;
  merge_cmd_t merge_cmd_nxt;
  logic train_pass_nxt;
  logic train_skip_nxt;
  logic train_candidate;
  logic train_start;
  ptr_t det_source;
  logic [SLOT_W:0] sample_alloc;
  logic [SLOT_W:0] llr_alloc;
  logic [ITER_W:0] iteration_sum;
  ptr_t index;
  ptr_t release_index;
  logic release_now;

  always_comb begin
    ctrl_nxt         = ctrl_r;
    info_nxt         = info_r;
    head_nxt         = head_r;
    tail_nxt         = tail_r;
    capture_nxt      = capture_r;
    count_nxt        = count_r;
    seq_nxt          = seq_r;
    lost_pending_nxt = lost_pending_r;
    sample_owner_nxt = sample_owner_r;
    llr_owner_nxt    = llr_owner_r;
    det_busy_nxt     = det_busy_r;
    det_entry_nxt    = det_entry_r;
    ldpc_busy_nxt    = ldpc_busy_r;
    ldpc_entry_nxt   = ldpc_entry_r;
    fmt_busy_nxt     = fmt_busy_r;
    merge_busy_nxt   = merge_busy_r;
    merge_entry_nxt  = merge_entry_r;
    merge_start_nxt  = 1'b0;
    merge_cmd_nxt    = '0;
    det_start_nxt    = 1'b0;
    det_cmd_nxt      = '0;
    det_stop_nxt     = 1'b0;
    ldpc_start_nxt   = 1'b0;
    ldpc_cmd_nxt     = '0;
    ldpc_stop_nxt    = 1'b0;
    fmt_start_nxt    = 1'b0;
    fmt_cmd_nxt      = '0;
    lost_nxt         = 1'b0;
    forced_nxt       = 1'b0;
    train_pass_nxt   = 1'b0;
    train_skip_nxt   = 1'b0;
    train_candidate  = 1'b0;
    train_start      = 1'b0;
    det_source       = det_pick[PTR_W-1:0];
    sample_alloc     = first_free_sample(sample_owner_r);
    llr_alloc        = first_free_llr(llr_owner_r);
    iteration_sum    = '0;
    index            = '0;
    release_index    = release_due ? candidate_r : head_r;
    release_now      = 1'b0;

    // Announcement
    if (i_announce) begin
      if (queue_full) begin
        lost_nxt         = 1'b1;
        lost_pending_nxt = 1'b1;
      end else begin
        ctrl_nxt[tail_r]             = '0;
        ctrl_nxt[tail_r].state       = ENTRY_ANNOUNCED;
        ctrl_nxt[tail_r].has_data    = 1'b1;
        info_nxt[tail_r]             = '0;
        info_nxt[tail_r].seq         = seq_r;
        info_nxt[tail_r].tag         = i_announce_tag;
        info_nxt[tail_r].lba         = i_announce_lba;
        info_nxt[tail_r].limits      = i_limit_snap;
        info_nxt[tail_r].lost_before = lost_pending_r;
        info_nxt[tail_r].sign_limit  = i_avg_cfg.sign_limit;
        ctrl_nxt[tail_r].avg         = averaged;
        ctrl_nxt[tail_r].avg_open    = averaged;
        ctrl_nxt[tail_r].avg_held    = averaged && acc_held;
        ctrl_nxt[tail_r].avg_clear   = averaged && clear_take;
        lost_pending_nxt             = 1'b0;
        tail_nxt                     = tail_r + 1'b1;
        seq_nxt                      = seq_r + 1'b1;
      end
    end

    // Capture events of flw_sync
    index = capture_r;
    unique case (i_event.kind)
      SYNC_EVT_DATA_START: begin
        ctrl_nxt[index].state                      = ENTRY_CAPTURE;
        ctrl_nxt[index].has_sample                 = 1'b1;
        ctrl_nxt[index].sample_slot                = sample_alloc[SLOT_W-1:0];
        ctrl_nxt[index].avg_changed                = ctrl_r[index].avg && changed_copy;
        sample_owner_nxt[sample_alloc[SLOT_W-1:0]] = SAMPLE_FE;
      end
      SYNC_EVT_DATA_END, SYNC_EVT_NO_DATA: begin
        info_nxt[index].sm1_missed = i_event.sm1_missed;
        info_nxt[index].no_sync    = i_event.no_sync;
        info_nxt[index].truncated  = i_event.truncated;
        info_nxt[index].overrun    = i_event.overrun;
        info_nxt[index].cycle_slip = i_event.cycle_slip;
        info_nxt[index].itr_error  = i_event.itr_error;
        info_nxt[index].split      = i_event.split;
        info_nxt[index].ta         = i_event.ta;
        info_nxt[index].erasure    = i_event.erasure;
        info_nxt[index].target     = i_event.target;
        ctrl_nxt[index].avg_wait   = ctrl_r[index].avg;
        if (i_event.kind == SYNC_EVT_DATA_END) begin
          ctrl_nxt[index].state = ENTRY_WAIT_DET;
          sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_SCHED;
        end else begin
          ctrl_nxt[index].state    = ENTRY_DONE;
          ctrl_nxt[index].has_data = 1'b0;
          if (ctrl_r[index].has_sample) begin
            ctrl_nxt[index].has_sample = 1'b0;
            sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_FREE;
          end
        end
        capture_nxt = capture_r + 1'b1;
      end
      default: begin
      end
    endcase

    // Detector acknowledgement
    if (det_busy_r && i_det_done) begin
      index        = det_entry_r;
      det_busy_nxt = 1'b0;
      // A stopped pass leaves an array of mixed detector and decoder
      // values, so the sector is finished without its data. A training pass
      // writes nothing, so its sector keeps its data even when stopped.
      if (ctrl_r[index].state == ENTRY_TRAIN) begin
        ctrl_nxt[index].stop_pending                = 1'b0;
        ctrl_nxt[index].has_sample                  = 1'b0;
        ctrl_nxt[index].state                       = ENTRY_DONE;
        sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_FREE;
        llr_owner_nxt[ctrl_r[index].llr_slot]       = LLR_SCHED;
      end else if (ctrl_r[index].stop_pending) begin
        ctrl_nxt[index].stop_pending                = 1'b0;
        ctrl_nxt[index].has_sample                  = 1'b0;
        ctrl_nxt[index].has_data                    = 1'b0;
        ctrl_nxt[index].has_llr                     = 1'b0;
        ctrl_nxt[index].state                       = ENTRY_DONE;
        info_nxt[index].syndrome_zero               = 1'b0;
        sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_FREE;
        llr_owner_nxt[ctrl_r[index].llr_slot]       = LLR_FREE;
      end else begin
        ctrl_nxt[index].state = ENTRY_WAIT_LDPC;
        llr_owner_nxt[ctrl_r[index].llr_slot] = LLR_SCHED;
        if (passes_used(
                ctrl_r[index].passes, info_r[index].limits.passes
            ) || ctrl_r[index].last_round) begin
          ctrl_nxt[index].has_sample = 1'b0;
          sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_FREE;
        end else begin
          sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_SCHED;
        end
      end
    end

    // Decoder acknowledgement
    if (ldpc_busy_r && i_ldpc_done) begin
      index = ldpc_entry_r;
      ldpc_busy_nxt = 1'b0;
      iteration_sum = {1'b0, ctrl_r[index].iterations} + (ITER_W + 1)'(i_ldpc_result.iterations);
      ctrl_nxt[index].iterations = (iteration_sum > (ITER_W + 1)'({ITER_W{1'b1}}))
                                 ? {ITER_W{1'b1}} : iteration_sum[ITER_W-1:0];
      ctrl_nxt[index].had_round = 1'b1;
      info_nxt[index].syndrome_zero = i_ldpc_result.syndrome_zero;
      info_nxt[index].changed = (i_ldpc_result.changed > 16'd255) ? 8'd255
                                                                  : i_ldpc_result.changed[7:0];
      llr_owner_nxt[ctrl_r[index].llr_slot] = LLR_SCHED;
      if (i_ldpc_result.syndrome_zero || ctrl_r[index].last_round || passes_used(
              ctrl_r[index].passes, info_r[index].limits.passes
          ) || (ctrl_nxt[index].iterations >= info_r[index].limits.total_iters)) begin
        ctrl_nxt[index].state = ENTRY_DONE;
        if (ctrl_r[index].has_sample) begin
          ctrl_nxt[index].has_sample = 1'b0;
          sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_FREE;
        end

        // Training pass or skip
        train_candidate = i_train_en && i_ldpc_result.syndrome_zero && !ctrl_r[index].avg;
        train_start = train_candidate && ctrl_r[index].has_sample && !ctrl_r[index].forced
                    && !det_busy_r && !waiting_det && !pressure_r;
        train_skip_nxt = train_candidate && !train_start;
        if (train_start) begin
          ctrl_nxt[index].state                       = ENTRY_TRAIN;
          ctrl_nxt[index].has_sample                  = 1'b1;
          sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_DET;
          llr_owner_nxt[ctrl_r[index].llr_slot]       = LLR_DET;
          det_busy_nxt                                = 1'b1;
          det_entry_nxt                               = index;
          det_start_nxt                               = 1'b1;
          det_source                                  = index;
          train_pass_nxt                              = 1'b1;
        end
      end else begin
        ctrl_nxt[index].state = ENTRY_WAIT_DET;
      end
    end

    // Merge decision, and the merge pass of a read that passed every check
    index = decide_index;
    if (decide) begin
      ctrl_nxt[index].avg_wait  = 1'b0;
      ctrl_nxt[index].avg_clear = 1'b0;
      if (merge_go) begin
        ctrl_nxt[index].state                       = ENTRY_MERGE;
        sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_MERGE;
        sample_owner_nxt[ACC_SLOT]                  = SAMPLE_ACC_MERGE;
        llr_owner_nxt[ACC_SLOT]                     = LLR_ACC_MERGE;
        merge_busy_nxt                              = 1'b1;
        merge_entry_nxt                             = index;
        merge_start_nxt                             = 1'b1;
        merge_cmd_nxt.erasure                       = info_r[index].erasure;
        merge_cmd_nxt.sign_limit                    = info_r[index].sign_limit;
      end else begin
        ctrl_nxt[index].avg_open = 1'b0;
      end
    end

    // Merge acknowledgement
    if (merge_done) begin
      index                                       = merge_entry_r;
      merge_busy_nxt                              = 1'b0;
      ctrl_nxt[index].state                       = ENTRY_WAIT_DET;
      ctrl_nxt[index].avg_open                    = 1'b0;
      info_nxt[index].erasure                     = i_merge_result.erasure;
      sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_SCHED;
      sample_owner_nxt[ACC_SLOT]                  = SAMPLE_ACC;
      llr_owner_nxt[ACC_SLOT]                     = LLR_ACC;
    end

    // Accumulator of the session
    if (acc_take) begin
      sample_owner_nxt[ACC_SLOT] = SAMPLE_ACC;
      llr_owner_nxt[ACC_SLOT]    = LLR_ACC;
    end
    if (acc_free_now) begin
      sample_owner_nxt[ACC_SLOT] = SAMPLE_FREE;
      llr_owner_nxt[ACC_SLOT]    = LLR_FREE;
    end

    // Detector start
    if (!det_busy_r && det_pick[PTR_W]) begin
      index = det_pick[PTR_W-1:0];
      det_busy_nxt = 1'b1;
      det_entry_nxt = index;
      det_start_nxt = 1'b1;
      ctrl_nxt[index].state = ENTRY_DET;
      ctrl_nxt[index].passes = (ctrl_r[index].passes == '1) ? '1 : ctrl_r[index].passes + 1'b1;
      sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_DET;
      if (ctrl_r[index].has_llr) begin
        llr_owner_nxt[ctrl_r[index].llr_slot] = LLR_DET;
      end else begin
        ctrl_nxt[index].has_llr = 1'b1;
        ctrl_nxt[index].llr_slot = llr_alloc[SLOT_W-1:0];
        llr_owner_nxt[llr_alloc[SLOT_W-1:0]] = LLR_DET;
      end
    end

    // Detector command, of a pass or a training pass
    if (det_start_nxt) begin
      det_cmd_nxt.train      = train_start;
      det_cmd_nxt.train_rows = train_start ? train_rows : '0;
      det_cmd_nxt.later      = train_start || ctrl_r[det_source].had_round;
      det_cmd_nxt.erasure    = info_r[det_source].erasure;
      det_cmd_nxt.target     = info_r[det_source].target;
      det_cmd_nxt.predictors = pred_r[det_source];
    end

    // Pressure ends a training pass at its next row, once
    index = det_entry_r;
    if (det_busy_r && !i_det_done && pressure_r && (ctrl_r[index].state == ENTRY_TRAIN)
        && !ctrl_r[index].stop_pending) begin
      ctrl_nxt[index].stop_pending = 1'b1;
      det_stop_nxt                 = 1'b1;
    end

    // Decoder start
    if (!ldpc_busy_r && ldpc_pick[PTR_W]) begin
      index = ldpc_pick[PTR_W-1:0];
      ldpc_busy_nxt = 1'b1;
      ldpc_entry_nxt = index;
      ldpc_start_nxt = 1'b1;
      ctrl_nxt[index].state = ENTRY_LDPC;
      llr_owner_nxt[ctrl_r[index].llr_slot] = LLR_LDPC;
      ldpc_cmd_nxt.iter_limit = round_limit(
        ctrl_r[index].iterations,
        ctrl_r[index].one_iteration,
        info_r[index].limits.round_iters,
        info_r[index].limits.total_iters
      );
      ldpc_cmd_nxt.first_round = !ctrl_r[index].had_round;
    end

    // Delivery in sequence order
    index = head_r;
    if (!fmt_busy_r && i_fmt_ready && (ctrl_r[index].state == ENTRY_DONE)) begin
      fmt_busy_nxt = 1'b1;
      fmt_start_nxt = 1'b1;
      ctrl_nxt[index].state = ENTRY_DELIVER;
      if (ctrl_r[index].has_data) begin
        llr_owner_nxt[ctrl_r[index].llr_slot] = LLR_FMT;
      end
      fmt_cmd_nxt.has_data = ctrl_r[index].has_data;
      fmt_cmd_nxt.tag = info_r[index].tag;
      fmt_cmd_nxt.lba = info_r[index].lba;
      fmt_cmd_nxt.status.changed = info_r[index].changed;
      fmt_cmd_nxt.status.erase_len = info_r[index].erasure.erase_len[15:0];
      fmt_cmd_nxt.status.erase_start = info_r[index].erasure.erase_start[15:0];
      fmt_cmd_nxt.status.lost_before = info_r[index].lost_before;
      fmt_cmd_nxt.status.split = info_r[index].split;
      fmt_cmd_nxt.status.itr_error = info_r[index].itr_error;
      fmt_cmd_nxt.status.ta = info_r[index].ta;
      fmt_cmd_nxt.status.cycle_slip = info_r[index].cycle_slip;
      fmt_cmd_nxt.status.forced = ctrl_r[index].forced;
      fmt_cmd_nxt.status.overrun = info_r[index].overrun;
      fmt_cmd_nxt.status.truncated = info_r[index].truncated;
      fmt_cmd_nxt.status.no_sync = info_r[index].no_sync;
      fmt_cmd_nxt.status.sm1_missed = info_r[index].sm1_missed;
      fmt_cmd_nxt.status.passes             = (ctrl_r[index].passes > PASS_W'(7)) ? 3'd7
                                                                                  : ctrl_r[index].passes[2:0];
      fmt_cmd_nxt.status.iterations = ctrl_r[index].iterations;
      fmt_cmd_nxt.status.syndrome_zero = info_r[index].syndrome_zero && ctrl_r[index].had_round;
      fmt_cmd_nxt.status.crc_ok = 1'b0;
      fmt_cmd_nxt.status.result = ctrl_r[index].has_data ? RESULT_FAILED : RESULT_NO_DATA;
    end

    // Delivery acknowledgement
    if (fmt_busy_r && i_fmt_done) begin
      index        = head_r;
      fmt_busy_nxt = 1'b0;
      if (ctrl_r[index].has_llr) begin
        llr_owner_nxt[ctrl_r[index].llr_slot] = LLR_FREE;
      end
      ctrl_nxt[index] = '0;
      head_nxt        = head_r + 1'b1;
    end

    // Forced release. No other update of this cycle touches the released
    // entry, except an acknowledgement of its own pass or round, after which
    // it is taken in the next cycle, so that a stop never meets its own done.
    index = release_index;
    release_now = (release_due || llr_release_due) && (ctrl_r[index].state != ENTRY_CAPTURE)
                && !(det_busy_r && i_det_done && (det_entry_r == index))
                && !(ldpc_busy_r && i_ldpc_done && (ldpc_entry_r == index));
    if (release_now) begin
      forced_nxt                 = 1'b1;
      ctrl_nxt[index].forced     = 1'b1;
      ctrl_nxt[index].last_round = 1'b1;
      unique case (ctrl_r[index].state)
        ENTRY_WAIT_DET: begin
          ctrl_nxt[index].has_sample                  = 1'b0;
          ctrl_nxt[index].state                       = ENTRY_DONE;
          sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_FREE;
          if (!ctrl_r[index].had_round) begin
            ctrl_nxt[index].has_data = 1'b0;
            if (ctrl_r[index].has_llr) begin
              ctrl_nxt[index].has_llr = 1'b0;
              llr_owner_nxt[ctrl_r[index].llr_slot] = LLR_FREE;
            end
          end
        end
        ENTRY_DET: begin
          ctrl_nxt[index].stop_pending = 1'b1;
          det_stop_nxt                 = 1'b1;
        end
        ENTRY_WAIT_LDPC: begin
          ctrl_nxt[index].has_sample    = 1'b0;
          ctrl_nxt[index].one_iteration = 1'b1;
          if (ctrl_r[index].has_sample) begin
            sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_FREE;
          end
        end
        ENTRY_LDPC: begin
          ctrl_nxt[index].has_sample = 1'b0;
          ldpc_stop_nxt              = 1'b1;
          if (ctrl_r[index].has_sample) begin
            sample_owner_nxt[ctrl_r[index].sample_slot] = SAMPLE_FREE;
          end
        end
        default: begin
        end
      endcase
    end

    count_nxt = count_r + COUNT_W'(i_announce && !queue_full) - COUNT_W'(fmt_busy_r && i_fmt_done);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic det_start_r;
  det_cmd_t det_cmd_r;
  logic det_stop_r;
  logic ldpc_start_r;
  ldpc_cmd_t ldpc_cmd_r;
  logic ldpc_stop_r;
  logic fmt_start_r;
  fmt_cmd_t fmt_cmd_r;
  logic lost_r;
  logic forced_r;
  logic train_pass_r;
  logic train_skip_r;
  logic merge_start_r;
  merge_cmd_t merge_cmd_r;
  logic avg_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        ctrl_r[i] <= '0;
      end
      head_r            <= '0;
      tail_r            <= '0;
      capture_r         <= '0;
      count_r           <= '0;
      seq_r             <= '0;
      lost_pending_r    <= 1'b0;
      det_busy_r        <= 1'b0;
      det_entry_r       <= '0;
      ldpc_busy_r       <= 1'b0;
      ldpc_entry_r      <= '0;
      fmt_busy_r        <= 1'b0;
      merge_busy_r      <= 1'b0;
      merge_entry_r     <= '0;
      merge_start_r     <= 1'b0;
      avg_hold_r        <= 1'b0;
      det_start_r       <= 1'b0;
      det_stop_r        <= 1'b0;
      ldpc_start_r      <= 1'b0;
      ldpc_stop_r       <= 1'b0;
      fmt_start_r       <= 1'b0;
      lost_r            <= 1'b0;
      forced_r          <= 1'b0;
      train_pass_r      <= 1'b0;
      train_skip_r      <= 1'b0;
      candidate_valid_r <= 1'b0;
      candidate_r       <= '0;
      last_pass_hit_r   <= 1'b0;
      release_hit_r     <= 1'b0;
      llr_window_r      <= 1'b0;
      pressure_r        <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        sample_owner_r[s] <= SAMPLE_FREE;
        llr_owner_r[s]    <= LLR_FREE;
      end
    end else begin
      ctrl_r            <= ctrl_nxt;
      head_r            <= head_nxt;
      tail_r            <= tail_nxt;
      capture_r         <= capture_nxt;
      count_r           <= count_nxt;
      seq_r             <= seq_nxt;
      lost_pending_r    <= lost_pending_nxt;
      sample_owner_r    <= sample_owner_nxt;
      llr_owner_r       <= llr_owner_nxt;
      det_busy_r        <= det_busy_nxt;
      det_entry_r       <= det_entry_nxt;
      ldpc_busy_r       <= ldpc_busy_nxt;
      ldpc_entry_r      <= ldpc_entry_nxt;
      fmt_busy_r        <= fmt_busy_nxt;
      merge_busy_r      <= merge_busy_nxt;
      merge_entry_r     <= merge_entry_nxt;
      merge_start_r     <= merge_start_nxt;
      avg_hold_r        <= avg_hold_nxt;
      det_start_r       <= det_start_nxt;
      det_stop_r        <= det_stop_nxt;
      ldpc_start_r      <= ldpc_start_nxt;
      ldpc_stop_r       <= ldpc_stop_nxt;
      fmt_start_r       <= fmt_start_nxt;
      lost_r            <= lost_nxt;
      forced_r          <= forced_nxt;
      train_pass_r      <= train_pass_nxt;
      train_skip_r      <= train_skip_nxt;
      candidate_valid_r <= candidate_pick[PTR_W];
      candidate_r       <= candidate_pick[PTR_W-1:0];
      last_pass_hit_r   <= !sample_free_any && i_filling && (i_fill_rows >= i_last_pass_row);
      release_hit_r     <= !sample_free_any && i_filling && (i_fill_rows >= i_release_row);
      llr_window_r      <= llr_window;
      pressure_r        <= !sample_free_any && i_filling;
    end
  end

  // Descriptors and commands hold data only
  always_ff @(posedge i_clk) begin
    info_r      <= info_nxt;
    det_cmd_r   <= det_cmd_nxt;
    ldpc_cmd_r  <= ldpc_cmd_nxt;
    fmt_cmd_r   <= fmt_cmd_nxt;
    merge_cmd_r <= merge_cmd_nxt;
    if (i_announce && !queue_full) begin
      pred_r[tail_r] <= i_pred_snap;
    end
  end

  assign o_array_free   = sample_free_any;
  assign o_queue_full   = queue_full;
  assign o_sample_owner = sample_owner_r;
  assign o_llr_owner    = llr_owner_r;
  assign o_det_start    = det_start_r;
  assign o_det_cmd      = det_cmd_r;
  assign o_det_stop     = det_stop_r;
  assign o_ldpc_start   = ldpc_start_r;
  assign o_ldpc_cmd     = ldpc_cmd_r;
  assign o_ldpc_stop    = ldpc_stop_r;
  assign o_fmt_start    = fmt_start_r;
  assign o_fmt_cmd      = fmt_cmd_r;
  assign o_lost         = lost_r;
  assign o_forced       = forced_r;
  assign o_train_pass   = train_pass_r;
  assign o_train_skip   = train_skip_r;
  assign o_queue_depth  = 4'(count_r);
  assign o_busy         = (count_r != '0);
  assign o_avg_status   = avg_status;
  assign o_avg_post     = avg_post;
  assign o_merge_start  = merge_start_r;
  assign o_merge_cmd    = merge_cmd_r;
  assign o_merge_clear  = merge_clear;
  assign o_avg_hold     = avg_hold_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Ownership and order rules, one expression each
  logic rule_owner_unique;
  logic rule_owner_claimed;
  logic rule_active_owns;
  logic rule_count;
  logic rule_deliver_head;
  logic rule_starts_idle;
  logic rule_capture_owner;
  logic rule_train_start;
  logic rule_train_decided;
  logic rule_train_stop;
  logic rule_acc_owner;
  logic rule_merge_start;
  logic rule_avg_train;
  logic rule_avg_hold;

  logic [SEQ_W-1:0] delivered_seq_r;

  // Owner of a slot number, free for a number past the last slot
  function automatic sample_owner_e sample_owner_of(input slot_t slot);
    sample_owner_of = SAMPLE_FREE;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot == slot_t'(s)) begin
        sample_owner_of = sample_owner_r[s];
      end
    end
  endfunction

  function automatic llr_owner_e llr_owner_of(input slot_t slot);
    llr_owner_of = LLR_FREE;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot == slot_t'(s)) begin
        llr_owner_of = llr_owner_r[s];
      end
    end
  endfunction

  function automatic logic sector_sample(input sample_owner_e owner);
    return (owner != SAMPLE_FREE) && (owner != SAMPLE_ACC) && (owner != SAMPLE_ACC_MERGE);
  endfunction

  function automatic logic sector_llr(input llr_owner_e owner);
    return (owner != LLR_FREE) && (owner != LLR_ACC) && (owner != LLR_ACC_MERGE);
  endfunction

  always_comb begin
    int fe_samples;
    int det_samples;
    int det_llrs;
    int ldpc_llrs;
    int fmt_llrs;
    int merge_samples;
    merge_samples = 0;
    fe_samples  = 0;
    det_samples = 0;
    det_llrs    = 0;
    ldpc_llrs   = 0;
    fmt_llrs    = 0;
    for (int s = 0; s < SLOTS; s++) begin
      fe_samples += int'(sample_owner_r[s] == SAMPLE_FE);
      det_samples += int'(sample_owner_r[s] == SAMPLE_DET);
      det_llrs += int'(llr_owner_r[s] == LLR_DET);
      ldpc_llrs += int'(llr_owner_r[s] == LLR_LDPC);
      fmt_llrs += int'(llr_owner_r[s] == LLR_FMT);
      merge_samples += int'(sample_owner_r[s] == SAMPLE_MERGE);
    end
    rule_owner_unique = (fe_samples <= 1) && (det_samples <= 1) && (det_llrs <= 1)
                      && (ldpc_llrs <= 1) && (fmt_llrs <= 1) && (merge_samples <= 1);

    // An owned array belongs to exactly one live entry, a free one to none
    rule_owner_claimed = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      int sample_claims;
      int llr_claims;
      sample_claims = 0;
      llr_claims    = 0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        sample_claims += int'((ctrl_r[i].state != ENTRY_EMPTY) && ctrl_r[i].has_sample
                              && (ctrl_r[i].sample_slot == SLOT_W'(s)));
        llr_claims += int'((ctrl_r[i].state != ENTRY_EMPTY) && ctrl_r[i].has_llr
                           && (ctrl_r[i].llr_slot == SLOT_W'(s)));
      end
      rule_owner_claimed = rule_owner_claimed &&
          (sample_claims == int'(sector_sample(sample_owner_r[s]))) &&
          (llr_claims == int'(sector_llr(llr_owner_r[s])));
    end

    rule_active_owns   = 1'b1;
    rule_capture_owner = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (ctrl_r[i].state == ENTRY_CAPTURE) begin
        rule_capture_owner = rule_capture_owner && ctrl_r[i].has_sample &&
            (sample_owner_of(ctrl_r[i].sample_slot) == SAMPLE_FE);
      end
      if (ctrl_r[i].state == ENTRY_DET) begin
        rule_active_owns = rule_active_owns && ctrl_r[i].has_llr &&
            (llr_owner_of(ctrl_r[i].llr_slot) == LLR_DET) &&
            (!ctrl_r[i].has_sample || (sample_owner_of(ctrl_r[i].sample_slot) == SAMPLE_DET));
      end
      if (ctrl_r[i].state == ENTRY_TRAIN) begin
        rule_active_owns = rule_active_owns && ctrl_r[i].has_llr && ctrl_r[i].has_sample &&
            (llr_owner_of(ctrl_r[i].llr_slot) == LLR_DET) &&
            (sample_owner_of(ctrl_r[i].sample_slot) == SAMPLE_DET) && det_busy_r &&
            (det_entry_r == PTR_W'(i)) && !ctrl_r[i].forced;
      end
      if (ctrl_r[i].state == ENTRY_MERGE) begin
        rule_active_owns = rule_active_owns && ctrl_r[i].has_sample && ctrl_r[i].avg &&
            (sample_owner_of(ctrl_r[i].sample_slot) == SAMPLE_MERGE) && merge_busy_r &&
            (merge_entry_r == PTR_W'(i)) && !ctrl_r[i].has_llr;
      end
      if (ctrl_r[i].state == ENTRY_LDPC) begin
        rule_active_owns = rule_active_owns && ctrl_r[i].has_llr &&
            (llr_owner_of(ctrl_r[i].llr_slot) == LLR_LDPC);
      end
      if ((ctrl_r[i].state == ENTRY_DELIVER) && ctrl_r[i].has_data) begin
        rule_active_owns = rule_active_owns && ctrl_r[i].has_llr &&
            (llr_owner_of(ctrl_r[i].llr_slot) == LLR_FMT);
      end
    end

    rule_count = (count_r <= COUNT_W'(QUEUE_DEPTH)) && (PTR_W'(tail_r - head_r) == PTR_W'(count_r));
    rule_deliver_head = !fmt_start_nxt
                      || ((info_r[head_r].seq == delivered_seq_r)
                          && (ctrl_r[head_r].state == ENTRY_DONE));
    rule_starts_idle = (!det_start_nxt || !det_busy_r) && (!ldpc_start_nxt || !ldpc_busy_r)
                     && (!fmt_start_nxt || !fmt_busy_r);

    // Training pass on a converged sector, with the detector idle, no
    // sector waiting for it and no pressure
    rule_train_start = !(det_start_nxt && det_cmd_nxt.train)
                     || (ldpc_busy_r && i_ldpc_done && i_ldpc_result.syndrome_zero && i_train_en
                         && !det_busy_r && !waiting_det && !pressure_r
                         && (det_entry_nxt == ldpc_entry_r) && ctrl_r[ldpc_entry_r].has_sample
                         && !ctrl_r[ldpc_entry_r].avg
                         && !ctrl_r[ldpc_entry_r].forced && (det_cmd_nxt.train_rows != '0)
                         && (det_cmd_nxt.train_rows <= ROW_W'(COLUMNS)));
    rule_train_decided = !(train_pass_nxt && train_skip_nxt)
                       && ((train_pass_nxt || train_skip_nxt)
                           == (ldpc_busy_r && i_ldpc_done && i_ldpc_result.syndrome_zero
                               && i_train_en && !ctrl_r[ldpc_entry_r].avg))
                       && (train_pass_nxt == (det_start_nxt && det_cmd_nxt.train));
    rule_train_stop = !(det_stop_nxt && (ctrl_r[det_entry_r].state == ENTRY_TRAIN))
                    || (pressure_r && !ctrl_r[det_entry_r].stop_pending && !i_det_done);

    // Slot 2 belongs to the session while it is held, and the ACC owners
    // appear nowhere else
    rule_acc_owner = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (s == ACC_SLOT) begin
        rule_acc_owner = rule_acc_owner
                       && (acc_held == ((sample_owner_r[s] == SAMPLE_ACC)
                                        || (sample_owner_r[s] == SAMPLE_ACC_MERGE)))
                       && (acc_held == ((llr_owner_r[s] == LLR_ACC)
                                        || (llr_owner_r[s] == LLR_ACC_MERGE)))
                       && ((sample_owner_r[s] == SAMPLE_ACC_MERGE) == merge_busy_r)
                       && ((llr_owner_r[s] == LLR_ACC_MERGE) == merge_busy_r);
      end else begin
        rule_acc_owner = rule_acc_owner && (sample_owner_r[s] != SAMPLE_ACC)
                       && (sample_owner_r[s] != SAMPLE_ACC_MERGE) && (llr_owner_r[s] != LLR_ACC)
                       && (llr_owner_r[s] != LLR_ACC_MERGE);
      end
    end

    // A merge starts only on an averaged read in WAIT_DET that passed every
    // check, with the accumulator held and no pass running
    rule_merge_start = !merge_start_nxt
                     || (decide && ctrl_r[decide_index].avg && ctrl_r[decide_index].avg_wait
                         && (ctrl_r[decide_index].state == ENTRY_WAIT_DET)
                         && ctrl_r[decide_index].has_sample && ctrl_r[decide_index].avg_held
                         && !ctrl_r[decide_index].forced && !checks.no_sync
                         && !checks.incomplete && !checks.slip && !checks.itr_error
                         && !checks.last_pass && acc_held && !merge_busy_r
                         && (sample_owner_r[ACC_SLOT] == SAMPLE_ACC)
                         && (llr_owner_r[ACC_SLOT] == LLR_ACC));

    // The hold covers exactly the averaged reads before their capture end
    rule_avg_hold = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rule_avg_hold = rule_avg_hold || (ctrl_r[i].avg && ((ctrl_r[i].state == ENTRY_ANNOUNCED)
                                                          || (ctrl_r[i].state == ENTRY_CAPTURE)));
    end
    rule_avg_hold  = (rule_avg_hold == avg_hold_r);

    // No averaged read is given a training pass
    rule_avg_train = !(det_start_nxt && det_cmd_nxt.train) || !ctrl_r[det_entry_nxt].avg;
  end

  // Sequence number of the next sector to deliver
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered_seq_r <= '0;
    end else if (fmt_start_nxt) begin
      delivered_seq_r <= delivered_seq_r + 1'b1;
    end
  end

  a_owner_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_owner_unique);

  a_owner_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_owner_claimed);

  a_active_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_active_owns);

  a_capture_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_capture_owner);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_count);

  a_deliver_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_deliver_head);

  a_starts_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_starts_idle);

  a_train_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_train_start);

  a_train_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_train_decided);

  a_train_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_train_stop);

  a_acc_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_acc_owner);

  a_merge_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_merge_start);

  a_avg_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_avg_train);

  a_avg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_avg_hold);

  a_merge_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_merge_done || merge_busy_r);

  // The rows of a detector pass at the fastest zone rate let a merge that
  // started before the last-pass row end before the release row. This holds
  // only for the real fill rate, so the proofs, whose rows are free, leave it
  // out.
`ifndef FORMAL
  a_merge_release_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(release_hit_r && merge_busy_r)
      || ({1'b0, i_release_row} < {1'b0, i_last_pass_row} + (ROW_W + 1)'(MERGE_ROWS)));
`endif

  // A stop reaches a training pass only after its start
  a_train_stop_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(det_start_r && det_cmd_r.train) || !det_stop_r);

  a_det_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_det_done || det_busy_r);

  a_ldpc_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ldpc_done || ldpc_busy_r);

  a_fmt_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fmt_done || fmt_busy_r);

  a_event_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_event.kind == SYNC_EVT_NONE)
      || (((ctrl_r[capture_r].state == ENTRY_ANNOUNCED)
           || (ctrl_r[capture_r].state == ENTRY_CAPTURE))
          && (info_r[capture_r].tag == i_event.frag.tag)));

  a_start_array_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_event.kind != SYNC_EVT_DATA_START) || sample_alloc[SLOT_W]);

  a_release_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !forced_nxt || (!(det_start_nxt && (det_entry_nxt == candidate_r))
                      && !(ldpc_start_nxt && (ldpc_entry_nxt == candidate_r))));

  // A pass finds an LLR array, and a training pass brings its own
  a_det_llr_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !det_start_nxt || ctrl_r[det_source].has_llr || llr_alloc[SLOT_W]);

  // The LLR rule releases only the oldest sector, in or waiting for its last
  // round, and only while the candidate waits for an LLR array
  a_llr_release_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(release_now && !release_due)
      || ((release_index == head_r) && !ctrl_r[head_r].has_sample && llr_starved
          && !last_pass_hit_r && llr_window_r
          && ((ctrl_r[head_r].state == ENTRY_WAIT_LDPC)
              || (ctrl_r[head_r].state == ENTRY_LDPC))));

  // A head released while it waits for the decoder finds it idle, and no
  // other round starts ahead of its single iteration
  a_llr_release_decoder_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(release_now && !release_due)
      || (((ctrl_r[head_r].state == ENTRY_LDPC) || !ldpc_busy_r) && !ldpc_start_nxt));

  // A due release is taken. The head stays in place, because it is not
  // finished, so the flag is checked on the same entry one cycle later.
  logic llr_release_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_release_owed_r <= 1'b0;
    end else begin
      llr_release_owed_r <= llr_release_due
                          && !(ldpc_busy_r && i_ldpc_done && (ldpc_entry_r == head_r));
    end
  end

  a_llr_release_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !llr_release_owed_r || ctrl_r[head_r].forced);

  a_llr_release_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(release_now && !release_due) || !(ldpc_start_nxt && (ldpc_entry_nxt == head_r)));

`ifdef FORMAL
  // Same rules in the single-expression form of the formal tools
  f_owner_unique :
  assert property (@(posedge i_clk) !i_rst_n || rule_owner_unique);
  f_owner_claimed :
  assert property (@(posedge i_clk) !i_rst_n || rule_owner_claimed);
  f_active_owns :
  assert property (@(posedge i_clk) !i_rst_n || rule_active_owns);
  f_capture_owner :
  assert property (@(posedge i_clk) !i_rst_n || rule_capture_owner);
  f_count :
  assert property (@(posedge i_clk) !i_rst_n || rule_count);
  f_deliver_head :
  assert property (@(posedge i_clk) !i_rst_n || rule_deliver_head);
  f_starts_idle :
  assert property (@(posedge i_clk) !i_rst_n || rule_starts_idle);
  f_train_start :
  assert property (@(posedge i_clk) !i_rst_n || rule_train_start);
  f_train_decided :
  assert property (@(posedge i_clk) !i_rst_n || rule_train_decided);
  f_train_stop :
  assert property (@(posedge i_clk) !i_rst_n || rule_train_stop);
  f_acc_owner :
  assert property (@(posedge i_clk) !i_rst_n || rule_acc_owner);
  f_merge_start :
  assert property (@(posedge i_clk) !i_rst_n || rule_merge_start);
  f_avg_train :
  assert property (@(posedge i_clk) !i_rst_n || rule_avg_train);
  f_avg_hold :
  assert property (@(posedge i_clk) !i_rst_n || rule_avg_hold);
  f_llr_release_target :
  assert property (@(posedge i_clk) !i_rst_n || !(release_now && !release_due)
                   || ((release_index == head_r) && !ctrl_r[head_r].has_sample && llr_starved));
`endif

endmodule
