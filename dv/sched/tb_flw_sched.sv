// =============================================================================
// tb_flw_sched.sv : scheduler and buffer bench with engine stand-ins
// =============================================================================

module tb_flw_sched;

  import flw_pkg::*;
  import flw_sched_pkg::LLR_RETURN_ROWS;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned LLR_ROWS_USED = 4;

  int sectors = 100;
  int row_gap = 2;
  int det_min = 60;
  int det_max = 250;
  int iter_cycles = 12;
  int fmt_min = 40;
  int fmt_max = 160;
  int converge_pct = 50;
  int stall_at = -1;
  int stall_len = 0;
  int reset_at = -1;
  int passes_limit = 3;
  int round_limit = 10;
  int total_limit = 30;
  int last_pass_row = 90;
  int release_row = 120;
  int min_wait_releases = 0;
  int hard_every = 0;
  int hard_phase = 0;
  int bank_every = 0;
  int bank_passes = 2;
  int bank_round = 10;
  int bank_total = 20;
  int min_llr_releases = 0;
  int max_easy_starved = -1;
  int max_llr_releases = -1;
  int min_saturated = 0;
  int llr_stall = 0;
  int stop_cycles = -1;
  int output_cycles = 0;
  int min_candidate_releases = 0;
  int train_rows = 8;
  int sector_gap = 0;
  int train_on = 0;
  int train_toggle = 0;
  int train_row_cycles = 20;
  int min_trained = 0;
  int min_skipped = 0;
  int min_train_stops = 0;
  int avg_on = 0;
  int avg_match = 60;
  int avg_toggle = 0;
  int avg_clear_every = 0;
  int eq_change_every = 0;
  int slip_pct = 50;
  int itr_pct = 0;
  int merge_min = 2304;
  int merge_max = MERGE_MAX_CYCLES;
  int min_merged = 0;
  int min_unmerged = 0;
  int want_outcomes = 0;
  int min_phase_events = 0;
  int avg_pause = 0;
  bit avg_pausing = 1'b0;
  string test_name = "sched";

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  logic announce;
  logic [TAG_W-1:0] announce_tag;
  logic [LBA_W-1:0] announce_lba;
  sync_event_t sync_event;
  logic filling;
  logic [ROW_W-1:0] fill_rows;
  logic array_free;
  logic queue_full;
  predictor_set_t pred_snap;
  limit_set_t limit_snap;
  sample_owner_e [SLOTS-1:0] sample_owner;
  llr_owner_e [SLOTS-1:0] llr_owner;
  logic det_start;
  det_cmd_t det_cmd;
  logic det_stop;
  logic det_done;
  logic ldpc_start;
  ldpc_cmd_t ldpc_cmd;
  logic ldpc_stop;
  logic ldpc_done;
  ldpc_result_t ldpc_result;
  logic fmt_start;
  fmt_cmd_t fmt_cmd;
  logic fmt_ready;
  logic fmt_done;
  logic lost;
  logic forced;
  logic train_en = 1'b0;
  logic train_pass;
  logic train_skip;
  logic [3:0] queue_depth;
  logic busy;
  avg_cfg_t avg_cfg = '0;
  avg_status_t avg_status;
  logic avg_post;
  logic merge_start;
  merge_cmd_t merge_cmd;
  logic merge_clear;
  logic merge_done = 1'b0;
  merge_result_t merge_result = '0;
  logic avg_hold;
  logic eq_changed = 1'b0;

  sample_req_t fe_req;
  sample_req_t det_sample_req;
  logic [SAMPLE_ROW_W-1:0] det_sample_rdata;
  llr_req_t det_llr_req;
  logic [LLR_ROW_W-1:0] det_llr_rdata;
  llr_req_t ldpc_llr_req;
  logic [LLR_ROW_W-1:0] ldpc_llr_rdata;
  llr_req_t fmt_llr_req;
  logic [LLR_ROW_W-1:0] fmt_llr_rdata;

  flw_sched u_sched (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_announce     (announce),
      .i_announce_tag (announce_tag),
      .i_announce_lba (announce_lba),
      .i_event        (sync_event),
      .i_filling      (filling),
      .i_fill_rows    (fill_rows),
      .o_array_free   (array_free),
      .o_queue_full   (queue_full),
      .i_pred_snap    (pred_snap),
      .i_limit_snap   (limit_snap),
      .i_last_pass_row(ROW_W'(last_pass_row)),
      .i_release_row  (ROW_W'(release_row)),
      .i_train_en     (train_en),
      .i_train_rows   (ROW_W'(train_rows)),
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
      .i_ldpc_result  (ldpc_result),
      .o_fmt_start    (fmt_start),
      .o_fmt_cmd      (fmt_cmd),
      .i_fmt_ready    (fmt_ready),
      .i_fmt_done     (fmt_done),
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
      .i_merge_result (merge_result),
      .o_avg_hold     (avg_hold),
      .i_eq_changed   (eq_changed)
  );

  flw_buf u_buf (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_sample_owner    (sample_owner),
      .i_llr_owner       (llr_owner),
      .i_fe_sample_req   (fe_req),
      .i_det_sample_req  (det_sample_req),
      .o_det_sample_rdata(det_sample_rdata),
      .i_det_llr_req     (det_llr_req),
      .o_det_llr_rdata   (det_llr_rdata),
      .i_ldpc_llr_req    (ldpc_llr_req),
      .o_ldpc_llr_rdata  (ldpc_llr_rdata),
      .i_fmt_llr_req     (fmt_llr_req),
      .o_fmt_llr_rdata   (fmt_llr_rdata),
      .i_merge_start     (1'b0),
      .i_merge_cmd       ('0),
      .i_merge_clear     (1'b0),
      .o_merge_done      (),
      .o_merge_result    ()
  );

  // ===========================================================================
  // Patterns
  // ===========================================================================

  function automatic logic [SAMPLE_ROW_W-1:0] sample_pattern(int tag, int row);
    logic [SAMPLE_ROW_W-1:0] value;
    for (int i = 0; i < SAMPLE_ROW_W / 16; i++) begin
      value[16*i+:16] = {8'(tag), 8'(row)};
    end
    return value;
  endfunction

  localparam logic [7:0] CHANNEL_MARK = 8'hC1;
  localparam logic [7:0] DECODER_MARK = 8'hD2;

  function automatic logic [LLR_ROW_W-1:0] llr_pattern(int tag, logic [7:0] mark);
    logic [LLR_ROW_W-1:0] value;
    for (int i = 0; i < LLR_ROW_W / 16; i++) begin
      value[16*i+:16] = {8'(tag), mark};
    end
    return value;
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef enum int {
    OUT_NORMAL,
    OUT_NO_SYNC,
    OUT_TRUNCATED,
    OUT_OVERRUN
  } outcome_e;

  typedef struct {
    int tag;
    outcome_e outcome;
    bit lost_before;
    sync_event_t last_event;
    bit captured;
    bit released;
  } expected_t;

  expected_t expected[$];
  longint captured_at[int];
  longint ldpc_done_at[int];
  int det_starts[int];
  int det_dones[int];
  int rounds[int];
  int iter_sum[int];
  bit last_sz[int];
  int last_changed[int];
  int errors = 0;
  int delivered = 0;
  int lost_count = 0;
  int forced_count = 0;
  int status_only_forced = 0;
  int one_iteration_releases = 0;
  int stopped_pass_releases = 0;
  int llr_releases = 0;
  int saturated_passes = 0;
  int easy_starved = 0;
  int generated = 0;
  int det_stops = 0;
  int ldpc_stops = 0;
  bit lost_pending = 1'b0;
  int bench_count = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ===========================================================================
  // Engine history
  // ===========================================================================

  // Starts and acknowledgements of each tag, in cycles, from which the state
  // of a forced sector at its release is found
  typedef enum int {
    EV_DET_START,
    EV_DET_DONE,
    EV_LDPC_START,
    EV_LDPC_DONE
  } engine_event_e;

  typedef struct {
    int            tag;
    longint        cycle;
    engine_event_e kind;
    int            value;
  } engine_record_t;

  typedef enum int {
    PHASE_WAIT_DET,
    PHASE_DET,
    PHASE_WAIT_LDPC,
    PHASE_LDPC
  } phase_e;

  engine_record_t history[$];
  longint forced_cycles[$];
  longint llr_release_cycle[int];

  function automatic void record(int tag, engine_event_e kind, int value, longint at = cycle);
    engine_record_t entry;
    entry.tag   = tag;
    entry.cycle = at;
    entry.kind  = kind;
    entry.value = value;
    history.push_back(entry);
  endfunction

  function automatic void purge_history(int tag);
    engine_record_t kept[$];
    foreach (history[i]) begin
      if (history[i].tag != tag) kept.push_back(history[i]);
    end
    history = kept;
  endfunction

  // ===========================================================================
  // Return of the LLR array
  // ===========================================================================

  // Every release for an LLR array, with the capture under pressure, the
  // delivery that frees the oldest sector's array and the candidate's fate
  typedef struct {
    int     oldest;
    int     candidate;
    int     capture;
    longint release_cycle;
    int     release_row;
    int     max_row;
    bit     stalled;
    bit     freed;
    longint free_cycle;
    int     free_row;
    bit     started;
    longint start_cycle;
    int     start_row;
    bit     candidate_released;
    int     candidate_release_row;
    bit     capture_over;
  } llr_return_t;

  llr_return_t llr_returns[$];
  int capture_id = 0;
  longint llr_stall_until = 0;

  // A release at the release row takes the oldest sector that still holds its
  // sample array after its capture
  function automatic bit holds_sample(expected_t entry);
    int tag = entry.tag;
    int dones = det_dones.exists(tag) ? det_dones[tag] : 0;
    int used = iter_sum.exists(tag) ? iter_sum[tag] : 0;
    if (!entry.captured || entry.released || (entry.outcome != OUT_NORMAL)) return 1'b0;
    if (dones >= pass_limit_of(tag)) return 1'b0;
    if (last_sz.exists(tag) && last_sz[tag]) return 1'b0;
    return !rounds.exists(tag) || (used < total_of(tag));
  endfunction

  function automatic int find_candidate();
    foreach (expected[i]) begin
      if (holds_sample(expected[i])) return i;
    end
    return -1;
  endfunction

  function automatic void open_llr_return(int oldest);
    llr_return_t entry;
    int index = find_candidate();
    entry               = '{default: 0};
    entry.oldest        = oldest;
    entry.candidate     = -1;
    entry.capture       = capture_id;
    entry.release_cycle = cycle;
    entry.release_row   = int'(fill_rows);
    entry.max_row       = int'(fill_rows);
    entry.stalled       = llr_stall > 0;
    entry.free_row      = -1;
    entry.start_row     = -1;
    if (index < 1) begin
      fail($sformatf("tag %0d released for an LLR array with no candidate behind it", oldest));
    end else begin
      entry.candidate = expected[index].tag;
      if (det_starts.exists(entry.candidate)) begin
        fail($sformatf(
             "tag %0d released for an LLR array while candidate %0d had a pass",
             oldest,
             entry.candidate
             ));
      end
    end
    expected[0].released = 1'b1;
    if (llr_stall > 0) llr_stall_until = cycle + longint'(llr_stall);
    llr_returns.push_back(entry);
  endfunction

  function automatic void mark_release_row_release();
    int index = find_candidate();
    if (index < 0) return;
    expected[index].released = 1'b1;
    foreach (llr_returns[i]) begin
      if ((llr_returns[i].candidate == expected[index].tag) && !llr_returns[i].started
          && !llr_returns[i].candidate_released) begin
        llr_returns[i].candidate_released    = 1'b1;
        llr_returns[i].candidate_release_row = int'(fill_rows);
      end
    end
  endfunction

  function automatic void note_first_pass(int tag, longint at, int rows, int capture);
    foreach (llr_returns[i]) begin
      if ((llr_returns[i].candidate != tag) || llr_returns[i].started) continue;
      llr_returns[i].started     = 1'b1;
      llr_returns[i].start_cycle = at;
      llr_returns[i].start_row   = (capture == llr_returns[i].capture) ? rows : -1;
    end
  endfunction

  function automatic void note_delivery_done(int tag);
    foreach (llr_returns[i]) begin
      if ((llr_returns[i].oldest != tag) || llr_returns[i].freed) continue;
      llr_returns[i].freed      = 1'b1;
      llr_returns[i].free_cycle = cycle;
      if (filling && (capture_id == llr_returns[i].capture))
        llr_returns[i].free_row = int'(fill_rows);
    end
  endfunction

  // A candidate that reaches the release row is released there even after a
  // release for an LLR array
  function automatic void track_llr_returns();
    foreach (llr_returns[i]) begin
      if (llr_returns[i].capture_over) continue;
      if (filling && (capture_id == llr_returns[i].capture)) begin
        llr_returns[i].max_row = int'(fill_rows);
      end else begin
        llr_returns[i].capture_over = 1'b1;
        if (!llr_returns[i].started && !llr_returns[i].candidate_released
            && (llr_returns[i].max_row >= release_row)) begin
          fail($sformatf(
               "candidate %0d reached release row %0d with no release",
               llr_returns[i].candidate,
               release_row
               ));
        end
      end
    end
  endfunction

  function automatic void check_candidate_delivery(fmt_cmd_t cmd);
    foreach (llr_returns[i]) begin
      if ((llr_returns[i].candidate != int'(cmd.tag)) || !llr_returns[i].candidate_released)
        continue;
      if (!cmd.status.forced || cmd.has_data) begin
        fail($sformatf(
             "candidate %0d released at the release row delivered forced %0b, data %0b",
             cmd.tag,
             cmd.status.forced,
             cmd.has_data
             ));
      end
    end
  endfunction

  // Smallest and largest of a set of figures
  typedef struct {
    int     count;
    longint low;
    longint high;
  } spread_t;

  function automatic spread_t widen(spread_t spread, longint value);
    if ((spread.count == 0) || (value < spread.low)) spread.low = value;
    if ((spread.count == 0) || (value > spread.high)) spread.high = value;
    spread.count++;
    return spread;
  endfunction

  // The candidate's pass must start before the last-pass row of the capture
  // that the release served, unless the output stream was held after it
  function automatic void report_llr_returns();
    spread_t cycles = '{default: 0};
    spread_t rows = '{default: 0};
    spread_t waits = '{default: 0};
    spread_t starts = '{default: 0};
    spread_t releases = '{default: 0};
    spread_t candidates = '{default: 0};
    int started = 0;
    int short_captures = 0;
    foreach (llr_returns[i]) begin
      llr_return_t entry = llr_returns[i];
      if (!entry.freed) fail($sformatf("LLR array of tag %0d never returned", entry.oldest));
      if (!entry.started && !entry.candidate_released)
        fail($sformatf("candidate %0d neither started nor released", entry.candidate));
      if (!entry.stalled && !((entry.start_row >= 0) ? (entry.start_row < last_pass_row) :
          (entry.started && (entry.max_row < last_pass_row)))) begin
        fail($sformatf(
             "candidate %0d of the release of tag %0d did not start before last-pass row %0d",
             entry.candidate,
             entry.oldest,
             last_pass_row
             ));
      end
      releases = widen(releases, entry.release_row);
      if (entry.freed) cycles = widen(cycles, entry.free_cycle - entry.release_cycle);
      if (entry.free_row >= 0) rows = widen(rows, entry.free_row - entry.release_row);
      if (entry.started) started++;
      if (entry.started && entry.freed) waits = widen(waits, entry.start_cycle - entry.free_cycle);
      if (entry.start_row >= 0) starts = widen(starts, entry.start_row);
      if (entry.candidate_released) candidates = widen(candidates, entry.candidate_release_row);
      if (!entry.candidate_released && (entry.start_row < 0) && (entry.max_row < release_row))
        short_captures++;
    end
    if (llr_returns.size() == 0) begin
      $display("%s: no release for an LLR array", test_name);
    end else begin
      $display(
          "%s: %0d releases for an LLR array at rows %0d to %0d, array back after %0d to %0d cycles",
          test_name, llr_returns.size(), releases.low, releases.high, cycles.low, cycles.high);
      if (rows.count != 0)
        $display(
            "%s: array back after %0d to %0d rows in %0d of the captures, return rows %0d",
            test_name,
            rows.low,
            rows.high,
            rows.count,
            LLR_RETURN_ROWS
        );
      $display("%s: %0d candidates started, %0d to %0d cycles after the return", test_name,
               started, waits.low, waits.high);
      if (starts.count != 0)
        $display(
            "%s: candidate's pass at rows %0d to %0d in %0d of the captures, last-pass row %0d",
            test_name,
            starts.low,
            starts.high,
            starts.count,
            last_pass_row
        );
      if (candidates.count != 0)
        $display(
            "%s: %0d candidates released at rows %0d to %0d, release row %0d",
            test_name,
            candidates.count,
            candidates.low,
            candidates.high,
            release_row
        );
      else $display("%s: no candidate released at release row %0d", test_name, release_row);
      $display("%s: %0d captures ended before the release row with the candidate waiting",
               test_name, short_captures);
    end
    if (candidates.count < min_candidate_releases) begin
      fail($sformatf(
           "%0d candidates released at the release row after a release for an LLR array, at least %0d wanted",
           candidates.count,
           min_candidate_releases
           ));
    end
  endfunction

  // Release rules of the scheduler section, checked on a forced delivery. An
  // event of the release cycle itself came too late to change the state.
  function automatic void check_release(fmt_cmd_t cmd, longint released, bit llr_rule);
    int     tag = int'(cmd.tag);
    phase_e phase = PHASE_WAIT_DET;
    bit     had_round = 1'b0;
    int     det_after = 0;
    int     ldpc_after = 0;
    int     limit_after = 0;
    int     iterations_after = 0;
    longint ldpc_after_cycle = 0;
    foreach (history[i]) begin
      if (history[i].tag != tag) continue;
      if (history[i].cycle < released) begin
        unique case (history[i].kind)
          EV_DET_START:  phase = PHASE_DET;
          EV_DET_DONE:   phase = PHASE_WAIT_LDPC;
          EV_LDPC_START: phase = PHASE_LDPC;
          default: begin
            phase     = PHASE_WAIT_DET;
            had_round = 1'b1;
          end
        endcase
      end else begin
        unique case (history[i].kind)
          EV_DET_START: det_after++;
          EV_LDPC_START: begin
            ldpc_after++;
            limit_after = history[i].value;
            ldpc_after_cycle = history[i].cycle;
          end
          EV_LDPC_DONE: iterations_after = history[i].value;
          default: begin
          end
        endcase
      end
    end
    if (det_after != 0) fail($sformatf("tag %0d started a pass after its release", tag));
    if (llr_rule) begin
      int passes = det_starts.exists(tag) ? det_starts[tag] : 0;
      if (!(phase inside {PHASE_WAIT_LDPC, PHASE_LDPC}) || (passes < pass_limit_of(tag))) begin
        fail($sformatf(
             "tag %0d released for an LLR array in phase %0d after %0d passes", tag, phase, passes
             ));
      end
      // Its single iteration starts at once, not behind a younger round
      if ((phase == PHASE_WAIT_LDPC) && (ldpc_after_cycle > released + 4)) begin
        fail($sformatf(
             "tag %0d released for an LLR array waited %0d cycles for the decoder",
             tag,
             ldpc_after_cycle - released
             ));
      end
      llr_releases++;
    end
    unique case (phase)
      PHASE_WAIT_LDPC: begin
        if ((ldpc_after != 1) || (limit_after != 1) || (iterations_after != 1)) begin
          fail($sformatf(
               "tag %0d released waiting for the decoder got %0d rounds, limit %0d, %0d iterations",
               tag,
               ldpc_after,
               limit_after,
               iterations_after
               ));
        end
        if (!cmd.has_data)
          fail($sformatf("tag %0d released waiting for the decoder lost its data", tag));
      end
      PHASE_LDPC: begin
        if (ldpc_after != 0) fail($sformatf("tag %0d got a round after a stopped round", tag));
        if (!cmd.has_data) fail($sformatf("tag %0d released in a round lost its data", tag));
      end
      PHASE_DET: begin
        if (ldpc_after != 0) fail($sformatf("tag %0d got a round after a stopped pass", tag));
        if (cmd.has_data) fail($sformatf("tag %0d delivered the data of a stopped pass", tag));
      end
      default: begin
        if (ldpc_after != 0) fail($sformatf("tag %0d got a round after its release", tag));
        if (cmd.has_data != had_round) begin
          fail($sformatf(
               "tag %0d released with %0d rounds delivered with data %0b",
               tag,
               had_round,
               cmd.has_data
               ));
        end
      end
    endcase
    if (phase == PHASE_WAIT_LDPC) one_iteration_releases++;
    if (phase == PHASE_DET) stopped_pass_releases++;
  endfunction

  // Queue occupancy seen by the bench, to predict lost sectors
  always @(posedge clk) begin
    if (!rst_n) begin
      bench_count <= 0;
    end else begin
      bench_count <= bench_count + ((announce && (bench_count < 8)) ? 1 : 0) - (fmt_done ? 1 : 0);
      if (announce && (queue_full != (bench_count == 8))) begin
        fail($sformatf("queue full %0b, bench count %0d", queue_full, bench_count));
      end
      if (lost) lost_count <= lost_count + 1;
      // A release before the release row is one for an LLR array, and it
      // takes the oldest sector, which has not been delivered yet. It comes
      // one or two rows after its registered window, which ends the return
      // time below both rows.
      if (forced) begin
        forced_count <= forced_count + 1;
        if ((int'(fill_rows) < release_row) && (expected.size() != 0)) begin
          if (llr_release_cycle.exists(expected[0].tag)) begin
            fail($sformatf("tag %0d released twice", expected[0].tag));
          end
          if (int'(fill_rows) > llr_row_bound() + 2) begin
            fail($sformatf(
                 "tag %0d released for an LLR array at row %0d", expected[0].tag, fill_rows));
          end
          llr_release_cycle[expected[0].tag] = cycle;
          open_llr_return(expected[0].tag);
        end else begin
          forced_cycles.push_back(cycle);
          mark_release_row_release();
        end
      end
      track_llr_returns();
    end
  end

  // ===========================================================================
  // Capture stand-in
  // ===========================================================================

  typedef enum int {
    SY_GAP,
    SY_ANNOUNCE,
    SY_PRE,
    SY_START,
    SY_ROWS,
    SY_END
  } sync_state_e;

  sync_state_e sy_state;
  int sy_count;
  int sy_row;
  int sy_tag;
  int sy_rows_target;
  outcome_e sy_outcome;
  bit sy_lost;
  int next_tag = 0;
  bit sy_first_after_reset;

  always @(negedge clk) begin
    announce   <= 1'b0;
    sync_event <= '0;
    fe_req.en  <= 1'b0;
    fe_req.we  <= 1'b1;
    if (!rst_n) begin
      sy_state  <= SY_ANNOUNCE;
      filling   <= 1'b0;
      fill_rows <= '0;
      lost_pending = 1'b0;
      expected.delete();
    end else begin
      unique case (sy_state)
        SY_GAP: begin
          if (generated >= sectors) begin
            sy_state <= SY_GAP;
          end else if (avg_pausing) begin
            sy_state <= SY_GAP;
          end else if (sy_count == 0) begin
            sy_state <= SY_ANNOUNCE;
          end else begin
            sy_count <= sy_count - 1;
          end
        end
        SY_ANNOUNCE: begin
          announce               <= 1'b1;
          announce_tag           <= TAG_W'(next_tag);
          announce_lba           <= avg_lba_of(next_tag);
          limit_snap.passes      <= 4'(passes_of(next_tag));
          limit_snap.round_iters <= 6'(round_of(next_tag));
          limit_snap.total_iters <= 7'(total_of(next_tag));
          sy_tag                 <= next_tag;
          sy_lost                <= queue_full;
          if (queue_full) begin
            lost_pending = 1'b1;
          end else begin
            int roll;
            expected_t entry;
            roll = $urandom_range(99);
            entry.tag = next_tag;
            entry.outcome = (roll < 8) ? OUT_NO_SYNC : ((roll < 16) ? OUT_TRUNCATED : OUT_NORMAL);
            entry.lost_before = lost_pending;
            entry.last_event = '0;
            entry.captured = 1'b0;
            entry.released = 1'b0;
            lost_pending = 1'b0;
            det_starts.delete(next_tag);
            det_dones.delete(next_tag);
            rounds.delete(next_tag);
            iter_sum.delete(next_tag);
            last_sz.delete(next_tag);
            last_changed.delete(next_tag);
            purge_history(next_tag);
            llr_release_cycle.delete(next_tag);
            train_start_at.delete(next_tag);
            train_done_at.delete(next_tag);
            captured_at.delete(next_tag);
            ldpc_done_at.delete(next_tag);
            expected.push_back(entry);
            sy_outcome <= entry.outcome;
          end
          next_tag  <= (next_tag + 1) % 256;
          generated <= generated + 1;
          sy_count  <= $urandom_range(2, 12);
          sy_state  <= SY_PRE;
        end
        SY_PRE: begin
          if (sy_count > 0) begin
            sy_count <= sy_count - 1;
          end else if (sy_lost) begin
            sy_count <= 144 * row_gap;
            sy_state <= SY_GAP;
          end else if (sy_outcome == OUT_NO_SYNC) begin
            sync_event.kind       <= SYNC_EVT_NO_DATA;
            sync_event.frag.tag   <= TAG_W'(sy_tag);
            sync_event.no_sync    <= 1'b1;
            // Flags of later checks on a read with no data field, so that
            // the order of the merge checks is seen
            sync_event.cycle_slip <= (avg_on != 0) && 1'($urandom_range(1));
            sync_event.itr_error  <= (avg_on != 0) && 1'($urandom_range(1));
            sy_count              <= 100;
            sy_state              <= SY_GAP;
          end else if (!array_free) begin
            sync_event.kind     <= SYNC_EVT_NO_DATA;
            sync_event.frag.tag <= TAG_W'(sy_tag);
            sync_event.overrun  <= 1'b1;
            set_outcome(sy_tag, OUT_OVERRUN);
            sy_count <= 144 * row_gap;
            sy_state <= SY_GAP;
          end else begin
            sync_event.kind     <= SYNC_EVT_DATA_START;
            sync_event.frag.tag <= TAG_W'(sy_tag);
            filling             <= 1'b1;
            capture_id          <= capture_id + 1;
            fill_rows           <= '0;
            sy_row              <= 0;
            sy_rows_target      <= (sy_outcome == OUT_TRUNCATED) ? $urandom_range(0, 143) : 144;
            sy_count            <= 2;
            sy_state            <= SY_ROWS;
          end
        end
        SY_ROWS: begin
          if (sy_count > 0) begin
            sy_count <= sy_count - 1;
          end else if (sy_row < sy_rows_target) begin
            fe_req.en    <= 1'b1;
            fe_req.row   <= ROW_W'(sy_row);
            fe_req.wdata <= sample_pattern(sy_tag, sy_row);
            sy_row       <= sy_row + 1;
            fill_rows    <= ROW_W'(sy_row + 1);
            sy_count     <= row_gap - 1;
          end else begin
            sy_state <= SY_END;
          end
        end
        SY_END: begin
          sync_event.frag.tag <= TAG_W'(sy_tag);
          if (sy_outcome == OUT_TRUNCATED) begin
            sync_event.kind       <= SYNC_EVT_NO_DATA;
            sync_event.truncated  <= 1'b1;
            // Flags of later checks on a read with no data field, so that
            // the order of the merge checks is seen
            sync_event.cycle_slip <= (avg_on != 0) && 1'($urandom_range(1));
            sync_event.itr_error  <= (avg_on != 0) && 1'($urandom_range(1));
          end else begin
            sync_event_t value;
            value = '0;
            value.kind = SYNC_EVT_DATA_END;
            value.frag.tag = TAG_W'(sy_tag);
            // Without averaging the draws are those of the bench before it,
            // so that the other tests keep their traffic
            if (avg_on != 0) begin
              value.cycle_slip = 1'($urandom_range(99) < slip_pct);
              value.itr_error  = 1'($urandom_range(99) < itr_pct);
            end else begin
              value.cycle_slip = 1'($urandom_range(1));
            end
            value.ta = 1'($urandom_range(1));
            value.sm1_missed = 1'($urandom_range(1));
            value.split = 1'($urandom_range(1));
            value.erasure.erase_start = 17'($urandom_range(36000));
            value.erasure.erase_len = 17'($urandom_range(800));
            value.target = 16'($urandom);
            sync_event <= value;
            set_event(sy_tag, value);
          end
          filling  <= 1'b0;
          sy_count <= $urandom_range(5, 40) + sector_gap;
          sy_state <= SY_GAP;
        end
        default: begin
        end
      endcase
    end
  end

  function automatic void set_outcome(int tag, outcome_e outcome);
    foreach (expected[i]) begin
      if (expected[i].tag == tag) expected[i].outcome = outcome;
    end
  endfunction

  function automatic void set_event(int tag, sync_event_t value);
    foreach (expected[i]) begin
      if (expected[i].tag == tag) begin
        expected[i].last_event = value;
        expected[i].captured   = 1'b1;
      end
    end
    captured_at[tag] = cycle;
  endfunction

  // ===========================================================================
  // Detector stand-in
  // ===========================================================================

  typedef enum int {
    DT_IDLE,
    DT_READ,
    DT_WAIT_READ,
    DT_RUN,
    DT_WRITE,
    DT_DRAIN,
    DT_DONE
  } det_state_e;

  det_state_e dt_state;
  bit dt_training;
  int dt_train_rows;
  longint dt_last_done;
  int dt_count;
  int dt_tag;
  int dt_row;
  bit dt_later;
  bit dt_stop_seen;
  longint dt_start_cycle;
  int dt_start_rows;
  int dt_start_capture;

  always @(negedge clk) begin
    det_done <= 1'b0;
    det_sample_req.en <= 1'b0;
    det_sample_req.we <= 1'b0;
    det_llr_req.rd_en <= 1'b0;
    det_llr_req.wr_en <= 1'b0;
    if (!rst_n) begin
      dt_state <= DT_IDLE;
      dt_stop_seen <= 1'b0;
      dt_training <= 1'b0;
      dt_last_done <= -10;
    end else begin
      if (det_stop) begin
        if (dt_state == DT_IDLE) fail("det stop while idle");
        det_stops++;
        dt_stop_seen <= 1'b1;
      end
      unique case (dt_state)
        DT_IDLE: begin
          dt_stop_seen <= 1'b0;
          if (det_start && det_cmd.train) begin
            check_train_start(cycle - dt_last_done);
            dt_training   <= 1'b1;
            dt_tag        <= ldpc_done_tag;
            dt_read_rows  <= 0;
            dt_train_rows <= int'(det_cmd.train_rows);
            dt_row        <= 0;
            dt_count      <= 0;
            dt_state      <= DT_READ;
          end else if (det_start) begin
            dt_training      <= 1'b0;
            dt_later         <= det_cmd.later;
            dt_start_cycle   <= cycle;
            dt_start_rows    <= filling ? int'(fill_rows) : -1;
            dt_start_capture <= capture_id;
            dt_state         <= DT_READ;
          end
        end
        DT_READ: begin
          if (dt_training) begin
            train_row();
          end else begin
            det_sample_req.en       <= 1'b1;
            det_sample_req.row      <= '0;
            det_llr_req.rd_en       <= 1'b1;
            det_llr_req.rd_row      <= '0;
            det_llr_req.rd_quarters <= '1;
            dt_count                <= BUF_READ_LATENCY - 1;
            dt_state                <= DT_WAIT_READ;
          end
        end
        DT_WAIT_READ: begin
          if (dt_count > 0) begin
            dt_count <= dt_count - 1;
          end else begin
            int tag;
            tag = int'(det_sample_rdata[15:8]);
            dt_tag <= tag;
            if (avg_undecided(tag))
              fail($sformatf("pass of tag %0d before its merge decision", tag));
            if (merging_tag == tag) fail($sformatf("pass of tag %0d during its merge", tag));
            if (det_sample_rdata != sample_pattern(tag, 0)) begin
              fail($sformatf("det read a foreign sample row (tag %0d)", tag));
            end
            if (dt_later && (det_llr_rdata != llr_pattern(tag, DECODER_MARK))) begin
              fail($sformatf("det later pass of tag %0d without decoder LLRs", tag));
            end
            det_starts[tag] = det_starts.exists(tag) ? det_starts[tag] + 1 : 1;
            record(tag, EV_DET_START, 0, dt_start_cycle);
            if (det_starts[tag] == 1)
              note_first_pass(tag, dt_start_cycle, dt_start_rows, dt_start_capture);
            dt_count <= $urandom_range(det_min, det_max);
            dt_state <= DT_RUN;
          end
        end
        DT_RUN: begin
          if ((dt_count == 0) || dt_stop_seen || det_stop) begin
            dt_row   <= 0;
            dt_state <= DT_WRITE;
          end else begin
            dt_count <= dt_count - 1;
          end
        end
        DT_WRITE: begin
          det_llr_req.wr_en       <= 1'b1;
          det_llr_req.wr_row      <= ROW_W'(dt_row);
          det_llr_req.wr_quarters <= '1;
          det_llr_req.wr_data     <= llr_pattern(dt_tag, CHANNEL_MARK);
          dt_row                  <= dt_row + 1;
          if (dt_row == LLR_ROWS_USED - 1) begin
            dt_count <= BUF_READ_LATENCY;
            dt_state <= DT_DRAIN;
          end
        end
        DT_DRAIN: begin
          if (dt_count > 0) begin
            dt_count <= dt_count - 1;
          end else begin
            det_done <= 1'b1;
            dt_last_done <= cycle;
            if (dt_training) begin
              train_done_at[dt_tag] = cycle;
              train_delays = widen(train_delays, cycle - train_start_at[dt_tag]);
            end else begin
              record(dt_tag, EV_DET_DONE, 0);
              det_dones[dt_tag] = det_dones.exists(dt_tag) ? det_dones[dt_tag] + 1 : 1;
            end
            dt_state <= DT_IDLE;
          end
        end
        default: begin
        end
      endcase
      if (det_start && (dt_state != DT_IDLE)) fail("det start while busy");
    end
  end

  // ===========================================================================
  // Training passes
  // ===========================================================================

  // A training pass reads rows 0 to R - 1 of both arrays, one row every
  // train_row_cycles cycles, and writes nothing. A stop ends it after the
  // row in progress.
  longint train_start_at[int];
  longint train_done_at[int];
  int trained_count = 0;
  int skipped_count = 0;
  int train_stops = 0;
  int candidates = 0;
  int ldpc_done_tag = -1;
  spread_t train_delays = '{default: 0};
  int dt_read_rows;

  function automatic int clamp_rows(int rows);
    return (rows == 0) ? 1 : ((rows > 144) ? 144 : rows);
  endfunction

  // A waiting sector holds its samples after its capture and waits for a
  // pass: its first one, or a later one after a round that did not finish it
  function automatic bit waits_for_det(expected_t entry, longint cutoff);
    int tag = entry.tag;
    int passes = det_starts.exists(tag) ? det_starts[tag] : 0;
    int done_rounds = rounds.exists(tag) ? rounds[tag] : 0;
    if (!entry.captured || entry.released || (entry.outcome != OUT_NORMAL)) return 1'b0;
    if (!captured_at.exists(tag) || (captured_at[tag] > cutoff)) return 1'b0;
    if (passes == 0) return 1'b1;
    if ((done_rounds != passes) || (ldpc_done_at[tag] > cutoff)) return 1'b0;
    return !last_sz[tag] && (passes < pass_limit_of(
        tag
    )) && ((iter_sum.exists(
        tag
    ) ? iter_sum[tag] : 0) < total_of(
        tag
    ));
  endfunction

  // At the start seen by the detector, the decision was taken three cycles
  // before: the detector was idle then and no other sector waited for it
  function automatic void check_train_start(longint since_done);
    int tag = ldpc_done_tag;
    if (since_done < 3) fail($sformatf("training pass %0d cycles after a pass ended", since_done));
    if (!last_sz.exists(tag) || !last_sz[tag])
      fail($sformatf("training pass of tag %0d whose round did not converge", tag));
    if (int'(det_cmd.train_rows) != clamp_rows(train_rows))
      fail($sformatf("training pass of %0d rows for TRAIN_ROWS %0d", det_cmd.train_rows, train_rows
           ));
    if (!det_cmd.later) fail("training pass without the decoder form");
    foreach (expected[i]) begin
      if ((expected[i].tag != tag) && waits_for_det(expected[i], cycle - 4)) begin
        fail($sformatf(
             "training pass of tag %0d while tag %0d waits for a pass", tag, expected[i].tag));
      end
    end
    if (det_starts.exists(tag) && (det_starts[tag] >= pass_limit_of(tag)))
      fail($sformatf("training pass of tag %0d, which gave up its samples", tag));
    if (train_start_at.exists(tag)) fail($sformatf("second training pass of tag %0d", tag));
    if (avg_tag.exists(tag)) fail($sformatf("training pass of averaged tag %0d", tag));
    train_start_at[tag] = cycle;
    trained_count++;
  endfunction

  task automatic train_row();
    if (dt_read_rows < dt_train_rows) begin
      det_sample_req.en       <= 1'b1;
      det_sample_req.row      <= ROW_W'(dt_read_rows);
      det_llr_req.rd_en       <= 1'b1;
      det_llr_req.rd_row      <= ROW_W'(dt_read_rows);
      det_llr_req.rd_quarters <= '1;
    end
    if ((dt_count == BUF_READ_LATENCY) && (dt_read_rows < dt_train_rows)) begin
      if (det_sample_rdata != sample_pattern(dt_tag, dt_read_rows))
        fail($sformatf(
             "training pass of tag %0d read a foreign sample row %0d", dt_tag, dt_read_rows));
      if ((dt_read_rows < LLR_ROWS_USED) && (det_llr_rdata != llr_pattern(dt_tag, DECODER_MARK)))
        fail($sformatf(
             "training pass of tag %0d read row %0d without decoded bits", dt_tag, dt_read_rows));
    end
    if (dt_count + 1 >= train_row_cycles) begin
      dt_count <= 0;
      if ((dt_read_rows + 1 >= dt_train_rows) || dt_stop_seen || det_stop) begin
        dt_count <= BUF_READ_LATENCY;
        dt_state <= DT_DRAIN;
      end else begin
        dt_read_rows <= dt_read_rows + 1;
      end
    end else begin
      dt_count <= dt_count + 1;
    end
  endtask

  // Decisions and stops, seen at the edges the scheduler samples
  logic   candidate_p;
  logic   pressure_p;
  logic   pressure_p2;
  logic   training_p;
  logic   train_stop_sent;
  longint train_seen_p;
  longint edges = 0;

  always @(posedge clk) begin
    edges <= edges + 1;
    if (!rst_n) begin
      candidate_p     <= 1'b0;
      pressure_p      <= 1'b0;
      pressure_p2     <= 1'b0;
      training_p      <= 1'b0;
      train_stop_sent <= 1'b0;
    end else begin
      candidate_p <= ldpc_done && ldpc_result.syndrome_zero && train_en && !avg_tag.exists(
          ldpc_done_tag
      );
      pressure_p <= !array_free && filling;
      pressure_p2 <= pressure_p;
      if (ldpc_done && ldpc_result.syndrome_zero && train_en && !avg_tag.exists(ldpc_done_tag))
        candidates++;
      if (train_pass && train_skip) fail("training pass and skip for one candidate");
      if ((train_pass || train_skip) != candidate_p)
        fail("candidate not answered in the next cycle");
      if (train_pass != (det_start && det_cmd.train)) fail("training pass without its start");
      if (train_pass && pressure_p2) fail("training pass started under pressure");
      if (train_skip) check_skip();
      if (det_stop && training_p) begin
        if (!pressure_p2) fail("training pass stopped without pressure");
        if (train_stop_sent) fail("training pass stopped twice");
        train_stop_sent <= 1'b1;
        train_stops++;
      end else if (training_p && (train_seen_p < edges) && pressure_p2 && !train_stop_sent) begin
        fail("training pass not stopped by pressure");
      end
      if (det_start && det_cmd.train) begin
        training_p      <= 1'b1;
        train_stop_sent <= 1'b0;
        train_seen_p    <= edges;
      end else if (det_done) begin
        training_p <= 1'b0;
      end
    end
  end

  // A skip needs one of the reasons of the scheduler section
  function automatic void check_skip();
    int tag = ldpc_done_tag;
    bit reason = 1'b0;
    skipped_count++;
    reason = (dt_state != DT_IDLE) || det_start || pressure_p2 || (cycle - dt_last_done < 3);
    if (det_starts.exists(tag) && (det_starts[tag] >= pass_limit_of(tag))) reason = 1'b1;
    foreach (expected[i]) begin
      if (expected[i].tag == tag) reason = reason || expected[i].released;
      else reason = reason || waits_for_det(expected[i], cycle);
    end
    if (!reason) fail($sformatf("tag %0d skipped with no reason", tag));
  endfunction

  // Enable written at random times, as software may do in mid-sector
  initial begin
    void'($value$plusargs("TRAIN=%d", train_on));
    void'($value$plusargs("TRAIN_TOGGLE=%d", train_toggle));
    train_en = train_on != 0;
    if (train_toggle > 0) begin
      forever begin
        repeat ($urandom_range(1, train_toggle)) @(negedge clk);
        train_en = !train_en;
      end
    end
  end

  // ===========================================================================
  // Decoder stand-in
  // ===========================================================================

  typedef enum int {
    LD_IDLE,
    LD_READ,
    LD_RUN,
    LD_WRITE,
    LD_DRAIN
  } ldpc_state_e;

  ldpc_state_e ld_state;
  int ld_count;
  int ld_tag;
  int ld_row;
  int ld_limit;
  int ld_iters;
  bit ld_converge;
  bit ld_stop_seen;
  bit ld_first;
  longint ld_start_cycle;

  always @(negedge clk) begin
    ldpc_done <= 1'b0;
    ldpc_llr_req.rd_en <= 1'b0;
    ldpc_llr_req.wr_en <= 1'b0;
    if (!rst_n) begin
      ld_state <= LD_IDLE;
      ld_stop_seen <= 1'b0;
    end else begin
      if (ldpc_stop) begin
        if (ld_state == LD_IDLE) fail("ldpc stop while idle");
        ldpc_stops++;
        ld_stop_seen <= 1'b1;
      end
      unique case (ld_state)
        LD_IDLE: begin
          ld_stop_seen <= 1'b0;
          if (ldpc_start) begin
            ld_limit       <= int'(ldpc_cmd.iter_limit);
            ld_first       <= ldpc_cmd.first_round;
            ld_start_cycle <= cycle;
            if (ldpc_cmd.iter_limit == '0) fail("ldpc round with no iteration");
            ldpc_llr_req.rd_en       <= 1'b1;
            ldpc_llr_req.rd_row      <= '0;
            ldpc_llr_req.rd_quarters <= '1;
            ld_count                 <= BUF_READ_LATENCY;
            ld_state                 <= LD_READ;
          end
        end
        LD_READ: begin
          if (ld_count > 1) begin
            ld_count <= ld_count - 1;
          end else begin
            int tag;
            int used;
            int expect_limit;
            tag = int'(ldpc_llr_rdata[15:8]);
            ld_tag <= tag;
            if (ldpc_llr_rdata != llr_pattern(tag, CHANNEL_MARK)) begin
              fail($sformatf("ldpc read no channel LLRs (tag %0d)", tag));
            end
            used = iter_sum.exists(tag) ? iter_sum[tag] : 0;
            expect_limit = (total_of(tag) - used < round_of(tag)) ? total_of(tag) - used :
                round_of(tag);
            if (expect_limit < 1) expect_limit = 1;
            if ((ld_limit != expect_limit) && (ld_limit != 1)) begin
              fail($sformatf("tag %0d round limit %0d, expected %0d", tag, ld_limit, expect_limit));
            end
            if (ld_first == rounds.exists(tag)) fail("first_round flag wrong");
            record(tag, EV_LDPC_START, ld_limit, ld_start_cycle);
            // A sector of the second bank converges in its second round at the earliest
            ld_converge <= !is_hard(
                tag
            ) && !(in_bank(
                tag
            ) && !rounds.exists(
                tag
            )) && ($urandom_range(
                99
            ) < converge_pct);
            ld_iters <= 1;
            ld_count <= iter_cycles;
            ld_state <= LD_RUN;
          end
        end
        LD_RUN: begin
          if (ld_count > 0) begin
            // A stopped round ends at its next layer boundary
            if (ldpc_stop && (stop_cycles >= 0) && (ld_count > stop_cycles))
              ld_count <= stop_cycles;
            else ld_count <= ld_count - 1;
          end else if ((ld_converge && ($urandom_range(
                  3
              ) == 0)) || (ld_iters == ld_limit) || ld_stop_seen) begin
            ld_row   <= 0;
            ld_state <= LD_WRITE;
          end else begin
            ld_iters <= ld_iters + 1;
            ld_count <= iter_cycles;
          end
        end
        LD_WRITE: begin
          ldpc_llr_req.wr_en       <= 1'b1;
          ldpc_llr_req.wr_row      <= ROW_W'(ld_row);
          ldpc_llr_req.wr_quarters <= '1;
          ldpc_llr_req.wr_data     <= llr_pattern(ld_tag, DECODER_MARK);
          ld_row                   <= ld_row + 1;
          if (ld_row == LLR_ROWS_USED - 1) begin
            ld_count <= BUF_READ_LATENCY + output_cycles;
            ld_state <= LD_DRAIN;
          end
        end
        LD_DRAIN: begin
          if (ld_count > 0) begin
            ld_count <= ld_count - 1;
          end else begin
            bit sz;
            int changed;
            sz = ld_converge && !ld_stop_seen;
            changed = $urandom_range(400);
            ldpc_result.syndrome_zero <= sz;
            ldpc_result.iterations <= 6'(ld_iters);
            ldpc_result.changed <= 16'(changed);
            ldpc_done <= 1'b1;
            rounds[ld_tag] = rounds.exists(ld_tag) ? rounds[ld_tag] + 1 : 1;
            record(ld_tag, EV_LDPC_DONE, ld_iters);
            iter_sum[ld_tag] = (iter_sum.exists(ld_tag) ? iter_sum[ld_tag] : 0) + ld_iters;
            last_sz[ld_tag] = sz;
            last_changed[ld_tag] = changed;
            ldpc_done_at[ld_tag] = cycle;
            ldpc_done_tag = ld_tag;
            ld_state <= LD_IDLE;
          end
        end
        default: begin
        end
      endcase
      if (ldpc_start && (ld_state != LD_IDLE)) fail("ldpc start while busy");
    end
  end

  // ===========================================================================
  // Formatter stand-in and delivery checks
  // ===========================================================================

  typedef enum int {
    FM_IDLE,
    FM_READ,
    FM_RUN,
    FM_DONE
  } fmt_state_e;

  fmt_state_e fm_state;
  int fm_count;
  int fm_row;
  int fm_reads_left;
  fmt_cmd_t fm_cmd;
  bit stalled;

  always @(negedge clk) begin
    fmt_done <= 1'b0;
    fmt_llr_req.rd_en <= 1'b0;
    fmt_llr_req.wr_en <= 1'b0;
    stalled = ((stall_at >= 0) && (cycle >= longint'(stall_at))
               && (cycle < longint'(stall_at) + longint'(stall_len))) || (cycle < llr_stall_until);
    if (!rst_n) begin
      fm_state  <= FM_IDLE;
      fmt_ready <= 1'b0;
    end else begin
      unique case (fm_state)
        FM_IDLE: begin
          fmt_ready <= !stalled;
          if (fmt_start) begin
            if (!fmt_ready) fail("fmt start while not ready");
            fmt_ready <= 1'b0;
            fm_cmd <= fmt_cmd;
            check_delivery(fmt_cmd);
            fm_row <= 0;
            fm_reads_left <= 0;
            fm_state <= fmt_cmd.has_data ? FM_READ : FM_RUN;
            fm_count <= fmt_cmd.has_data ? 0 : 2;
          end
        end
        FM_READ: begin
          if (fm_row < LLR_ROWS_USED) begin
            fmt_llr_req.rd_en       <= 1'b1;
            fmt_llr_req.rd_row      <= ROW_W'(fm_row);
            fmt_llr_req.rd_quarters <= '1;
            fm_row                  <= fm_row + 1;
          end
          if (fm_row >= BUF_READ_LATENCY) begin
            logic [7:0] mark;
            mark = fmt_llr_rdata[7:0];
            if ((int'(fmt_llr_rdata[15:8]) != int'(fm_cmd.tag))
                || ((mark != DECODER_MARK) && (mark != CHANNEL_MARK))
                || (fmt_llr_rdata != llr_pattern(
                    int'(fm_cmd.tag), mark
                ))) begin
              fail($sformatf("fmt read a foreign LLR row for tag %0d", fm_cmd.tag));
            end
          end
          if (fm_row == LLR_ROWS_USED + BUF_READ_LATENCY - 1) begin
            fm_count <= $urandom_range(fmt_min, fmt_max);
            fm_state <= FM_RUN;
          end else if (fm_row >= LLR_ROWS_USED) begin
            fm_row <= fm_row + 1;
          end
        end
        FM_RUN: begin
          if (fm_count > 0) begin
            fm_count <= fm_count - 1;
          end else begin
            fmt_done <= 1'b1;
            fm_state <= FM_IDLE;
            note_delivery_done(int'(fm_cmd.tag));
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Tags that never converge, so that their rounds run to the limits
  function automatic bit is_hard(int tag);
    return (hard_every > 0) && ((tag % hard_every) == hard_phase);
  endfunction

  // Limits of each tag, from the second bank on every bank_every-th tag
  function automatic bit in_bank(int tag);
    return (bank_every > 0) && ((tag % bank_every) == 0);
  endfunction

  function automatic int passes_of(int tag);
    return in_bank(tag) ? bank_passes : passes_limit;
  endfunction

  function automatic int round_of(int tag);
    return in_bank(tag) ? bank_round : round_limit;
  endfunction

  function automatic int total_of(int tag);
    return in_bank(tag) ? bank_total : total_limit;
  endfunction

  function automatic int pass_limit_of(int tag);
    return (passes_of(tag) == 0) ? 1 : passes_of(tag);
  endfunction

  // Last row at which the release for an LLR array can be due
  function automatic int llr_row_bound();
    return ((last_pass_row < release_row) ? last_pass_row : release_row) - LLR_RETURN_ROWS;
  endfunction

  function automatic int saturate(int value, int limit);
    return (value > limit) ? limit : value;
  endfunction

  function automatic void check_delivery(fmt_cmd_t cmd);
    expected_t entry;
    int tag;
    status_t status;
    erasure_t span;
    if (expected.size() == 0) begin
      fail($sformatf("delivery of tag %0d with nothing expected", cmd.tag));
      return;
    end
    entry = expected.pop_front();
    tag = entry.tag;
    status = cmd.status;
    delivered++;
    if (int'(cmd.tag) != tag) begin
      fail($sformatf("delivered tag %0d, expected %0d", cmd.tag, tag));
      return;
    end
    if (cmd.lba != lba_of[tag]) fail($sformatf("tag %0d LBA wrong", tag));
    if (status.lost_before != entry.lost_before) fail($sformatf("tag %0d lost_before", tag));
    if (status.crc_ok) fail("crc_ok set by the scheduler");
    unique case (entry.outcome)
      OUT_NO_SYNC: begin
        if (cmd.has_data || !status.no_sync || (status.result != RESULT_NO_DATA))
          fail($sformatf("tag %0d no-sync status wrong", tag));
      end
      OUT_TRUNCATED: begin
        if (cmd.has_data || !status.truncated || (status.result != RESULT_NO_DATA))
          fail($sformatf("tag %0d truncated status wrong", tag));
      end
      OUT_OVERRUN: begin
        if (cmd.has_data || !status.overrun || (status.result != RESULT_NO_DATA))
          fail($sformatf("tag %0d overrun status wrong", tag));
      end
      default: begin
        int passes;
        int iters;
        passes = det_starts.exists(tag) ? det_starts[tag] : 0;
        iters  = iter_sum.exists(tag) ? iter_sum[tag] : 0;
        check_candidate_delivery(cmd);
        if (train_start_at.exists(tag) && !train_done_at.exists(tag))
          fail($sformatf("tag %0d delivered during its training pass", tag));
        if (train_start_at.exists(tag) && (!cmd.has_data || status.forced))
          fail($sformatf("trained tag %0d delivered without data or forced", tag));
        if (status.forced) begin
          if (llr_release_cycle.exists(tag)) begin
            check_release(cmd, llr_release_cycle[tag], 1'b1);
            llr_release_cycle.delete(tag);
          end else if (forced_cycles.size() == 0) begin
            fail($sformatf("tag %0d delivered forced with no release", tag));
          end else begin
            check_release(cmd, forced_cycles.pop_front(), 1'b0);
          end
          if ((passes == 0) && !is_hard(tag)) easy_starved++;
        end
        if (!cmd.has_data) begin
          if (!status.forced || (status.result != RESULT_NO_DATA) || status.syndrome_zero
              || (int'(status.iterations) != saturate(
                  iters, 127
              )))
            fail($sformatf("tag %0d status-only without a forced release", tag));
          status_only_forced++;
        end else begin
          if (!rounds.exists(tag)) fail($sformatf("tag %0d delivered without a round", tag));
          if (int'(status.passes) != saturate(passes, 7))
            fail($sformatf("tag %0d passes %0d, expected %0d", tag, status.passes, passes));
          if (int'(status.iterations) != saturate(iters, 127))
            fail($sformatf("tag %0d iterations %0d, expected %0d", tag, status.iterations, iters));
          if (status.syndrome_zero != last_sz[tag])
            fail($sformatf("tag %0d syndrome_zero wrong", tag));
          if (int'(status.changed) != saturate(last_changed[tag], 255))
            fail($sformatf("tag %0d changed wrong", tag));
          if (!status.forced && !last_sz[tag] && (passes < passes_of(
                  tag
              )) && (iters < total_of(
                  tag
              )))
            fail($sformatf("tag %0d finished early", tag));
          span = span_of(tag, entry);
          if ((status.cycle_slip != entry.last_event.cycle_slip)
              || (status.ta != entry.last_event.ta)
              || (status.sm1_missed != entry.last_event.sm1_missed)
              || (status.split != entry.last_event.split)
              || (status.erase_start != span.erase_start[15:0])
              || (status.erase_len != span.erase_len[15:0]))
            fail($sformatf("tag %0d capture flags not carried", tag));
          if (status.result != RESULT_FAILED) fail("result of a data sector not left failed");
        end
        if (passes > pass_limit_of(tag)) fail($sformatf("tag %0d got %0d passes", tag, passes));
        if (passes > 7) saturated_passes++;
      end
    endcase
  endfunction

  // ===========================================================================
  // Multi-read averaging
  // ===========================================================================

  localparam logic [LBA_W-1:0] AVG_LBA = 48'h5A5A_0000_0001;

  // An averaged read from its announcement to the posting of its outcome
  typedef struct {
    int tag;
    bit held;
    bit took_clear;
    bit changed;
    bit ended;
    bit no_data;
    bit no_sync;
    bit slip;
    bit itr_error;
    bit started;
    bit last_pass_seen;
    logic [AVG_LIMIT_W-1:0] sign_limit;
    erasure_t erasure;
  } avg_read_t;

  avg_read_t avg_reads[$];
  logic [LBA_W-1:0] lba_of[int];
  bit avg_tag[int];
  erasure_t merged_span[int];
  int merging_tag = -1;
  int counts[144];
  bit model_held = 1'b0;
  bit model_pending = 1'b0;
  bit model_sticky = 1'b0;
  bit model_chain = 1'b0;
  int model_reads = 0;
  int model_rejected = 0;
  int model_outcome = 0;
  bit clear_due = 1'b0;
  bit post_due = 1'b0;
  bit merge_post_due = 1'b0;
  int merge_countdown = -1;
  int stand_in_rejected = 0;
  int merged_count = 0;
  int unmerged_count = 0;
  int outcome_counts[16];
  int takes = 0;
  int frees = 0;
  // EN falls and clears written while an averaged read is announced, captured
  // or merging
  int en_phase[3];
  int clear_phase[3];

  function automatic logic [LBA_W-1:0] avg_lba_of(int tag);
    logic [LBA_W-1:0] lba;
    lba = LBA_W'(tag * 8);
    if ((avg_on != 0) && ($urandom_range(99) < avg_match)) lba = AVG_LBA;
    lba_of[tag] = lba;
    avg_tag.delete(tag);
    merged_span.delete(tag);
    return lba;
  endfunction

  function automatic erasure_t span_of(int tag, expected_t entry);
    return merged_span.exists(tag) ? merged_span[tag] : entry.last_event.erasure;
  endfunction

  // Read waiting for its decision: captured or not, but not decided
  function automatic bit avg_undecided(int tag);
    foreach (avg_reads[i]) begin
      if ((avg_reads[i].tag == tag) && (merging_tag != tag)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int find_read(int tag);
    foreach (avg_reads[i]) begin
      if (avg_reads[i].tag == tag) return i;
    end
    return -1;
  endfunction

  // Outcome of the checks of the decision table, before the last-pass row
  function automatic int first_failing(avg_read_t read, int reads_seen, bit chain_seen);
    if (!read.held) return int'(AVG_NO_ACC);
    if (read.no_sync) return int'(AVG_NO_SYNC);
    if (read.no_data) return int'(AVG_TRUNCATED);
    if (read.slip) return int'(AVG_SLIP);
    if (read.itr_error) return int'(AVG_ITR_ERROR);
    if (chain_seen) return int'(AVG_EQ_SET);
    if (reads_seen == AVG_MAX_READS) return int'(AVG_READS_FULL);
    return int'(AVG_MERGED);
  endfunction

  // The decision of the oldest open read, seen one cycle later at its post or
  // merge start
  function automatic void take_decision(bit merged);
    avg_read_t read;
    int reads_seen;
    bit chain_seen;
    int expected_outcome;
    int index;
    index = -1;
    foreach (avg_reads[i]) begin
      if ((index < 0) && (avg_reads[i].tag != merging_tag)) index = i;
    end
    if ((index < 0) || !avg_reads[index].ended) begin
      fail("merge decision with no averaged read at the end of its capture");
      return;
    end
    read = avg_reads[index];
    if (read.took_clear) begin
      model_reads = 0;
      model_chain = 1'b0;
      clear_due   = 1'b1;
    end
    reads_seen = model_reads;
    chain_seen = (reads_seen != 0) && (model_chain || read.changed);
    model_chain = chain_seen;
    expected_outcome = first_failing(read, reads_seen, chain_seen);
    if (merged) begin
      if (expected_outcome != int'(AVG_MERGED))
        fail($sformatf("tag %0d merged, outcome %0d expected", read.tag, expected_outcome));
      if (det_starts.exists(read.tag)) fail($sformatf("tag %0d merged after a pass", read.tag));
      if ((merge_cmd.erasure != read.erasure) || (merge_cmd.sign_limit != read.sign_limit))
        fail($sformatf("merge command of tag %0d", read.tag));
      merging_tag = read.tag;
    end else begin
      int outcome;
      outcome = int'(avg_status.outcome);
      if ((outcome == int'(AVG_LAST_PASS)) ? !read.last_pass_seen : (outcome != expected_outcome))
        fail($sformatf("tag %0d outcome %0d, expected %0d", read.tag, outcome, expected_outcome));
      if (outcome == int'(AVG_MERGED))
        fail($sformatf("tag %0d posted merged with no merge", read.tag));
      model_outcome = outcome;
      outcome_counts[outcome]++;
      unmerged_count++;
      avg_reads.delete(index);
    end
  endfunction

  // Merge stand-in: per-row counts, rows of the span left out, the first
  // rejected rows among those with a count
  function automatic erasure_t stand_in_merge(erasure_t span);
    int lo;
    int hi;
    int first_row;
    int last_row;
    int za;
    int zb;
    int reject;
    erasure_t result;
    lo = int'(span.erase_start);
    hi = lo + int'(span.erase_len) - 1;
    first_row = (span.erase_len == 0) ? 144 : lo / 256;
    last_row = (span.erase_len == 0) ? -1 : hi / 256;
    reject = $urandom_range(2);
    stand_in_rejected = 0;
    for (int r = 0; r < 144; r++) begin
      if ((r >= first_row) && (r <= last_row)) continue;
      if (counts[r] == 0) begin
        counts[r] = 1;
      end else if (stand_in_rejected < reject) begin
        stand_in_rejected++;
      end else begin
        counts[r]++;
      end
    end
    za = -1;
    zb = -1;
    for (int r = first_row; (r <= last_row) && (r < 144); r++) begin
      if (counts[r] == 0) begin
        if (za < 0) za = r;
        zb = r;
      end
    end
    result = '0;
    if (za >= 0) begin
      int new_lo;
      int new_hi;
      new_lo = (lo > 256 * za) ? lo : 256 * za;
      new_hi = (hi < 256 * zb + 255) ? hi : 256 * zb + 255;
      result.erase_start = (BIT_IDX_W + 1)'(new_lo);
      result.erase_len = (BIT_IDX_W + 1)'(new_hi - new_lo + 1);
    end
    return result;
  endfunction

  always @(negedge clk) begin
    merge_done <= 1'b0;
    if (!rst_n) begin
      merge_countdown <= -1;
    end else if (merge_countdown == 0) begin
      merge_done <= 1'b1;
      merge_result.erasure <= stand_in_merge(merge_cmd.erasure);
      merge_result.rejected <= AVG_LIMIT_W'(stand_in_rejected);
      merge_countdown <= -1;
    end else if (merge_countdown > 0) begin
      merge_countdown <= merge_countdown - 1;
    end else if (merge_start) begin
      // Counted from the cycle of the start to the cycle of the done
      merge_countdown <= $urandom_range(merge_min, merge_max) - 2;
    end
  end

  // Session model, at the edges the scheduler samples
  always @(posedge clk) begin
    if (!rst_n) begin
      model_held     = 1'b0;
      model_pending  = 1'b0;
      model_sticky   = 1'b0;
      model_chain    = 1'b0;
      model_reads    = 0;
      model_rejected = 0;
      model_outcome  = 0;
      clear_due      = 1'b0;
      merging_tag    = -1;
      avg_reads.delete();
      for (int r = 0; r < 144; r++) counts[r] = 0;
    end else begin
      bit held_seen;
      bit open_held;
      bit take;
      bit clear_now;
      bit expect_clear;
      expect_clear = clear_due;
      clear_due = 1'b0;
      held_seen = ((sample_owner[ACC_SLOT] == SAMPLE_ACC)
                   || (sample_owner[ACC_SLOT] == SAMPLE_ACC_MERGE))
                && ((llr_owner[ACC_SLOT] == LLR_ACC) || (llr_owner[ACC_SLOT] == LLR_ACC_MERGE));
      if (held_seen != model_held)
        fail($sformatf("accumulator held %0b, expected %0b", held_seen, model_held));
      if (avg_status.held != model_held) fail("AVG_STATUS.HELD differs from the owners");
      if ((sample_owner[0] inside {SAMPLE_ACC, SAMPLE_ACC_MERGE})
          || (sample_owner[1] inside {SAMPLE_ACC, SAMPLE_ACC_MERGE}))
        fail("accumulator owner outside slot 2");

      // Decisions made in the cycle before, and merged outcomes
      if (merge_start) take_decision(1'b1);
      if (avg_post) begin
        int index;
        index = (merging_tag >= 0) ? find_read(merging_tag) : -1;
        if (post_due_merge()) begin
          if (avg_status.outcome != AVG_MERGED) fail("merge done without a merged outcome");
          model_reads++;
          model_rejected = stand_in_rejected;
          model_outcome  = int'(AVG_MERGED);
          outcome_counts[int'(AVG_MERGED)]++;
          merged_count++;
          merged_span[merging_tag] = merge_result_seen;
          if (index >= 0) avg_reads.delete(index);
          merging_tag = -1;
        end else begin
          take_decision(1'b0);
        end
        if (int'(avg_status.reads) != model_reads)
          fail($sformatf("READS %0d, expected %0d", avg_status.reads, model_reads));
        if (int'(avg_status.rejected) != model_rejected)
          fail($sformatf("REJECTED %0d, expected %0d", avg_status.rejected, model_rejected));
      end
      if (avg_status.outcome != avg_outcome_e'(model_outcome)) fail("OUTCOME changed with no post");
      begin
        bit pending;
        pending = clear_pending_seen;
        foreach (avg_reads[i])
        pending |= avg_reads[i].took_clear && (avg_reads[i].tag != merging_tag);
        if (avg_status.clear_pending != pending) fail("AVG_CTRL.CLEAR pending flag wrong");
      end
      if (merge_clear != (expect_clear || clear_due))
        fail($sformatf("merge clear %0b, expected %0b", merge_clear, expect_clear || clear_due));
      clear_due = 1'b0;
      if (merge_clear) begin
        if (merging_tag >= 0 && !merge_start) fail("counts cleared during a merge pass");
        for (int r = 0; r < 144; r++) counts[r] = 0;
      end
      if (avg_status.busy != ((merging_tag >= 0) && !merge_start))
        fail("AVG_STATUS.BUSY differs from the merge pass");
      if ((merging_tag >= 0) && !array_free && filling && (int'(fill_rows) >= release_row)
          && (release_row >= last_pass_row + 67))
        fail("merge pass running at the release row");

      // Rows past the last-pass row under pressure, which may keep a read
      // from its merge
      foreach (avg_reads[i]) begin
        if (avg_reads[i].ended && !array_free && filling
            && ((int'(fill_rows) >= last_pass_row) || (int'(fill_rows) >= release_row)))
          avg_reads[i].last_pass_seen = 1'b1;
      end

      // Accumulator taken with the queue empty, freed with no read that needs it
      open_held = 1'b0;
      foreach (avg_reads[i]) open_held |= avg_reads[i].held;
      take = !model_held && avg_cfg.en && (bench_count == 0)
           && (sample_owner[ACC_SLOT] == SAMPLE_FREE) && (llr_owner[ACC_SLOT] == LLR_FREE);
      clear_now = model_pending && (avg_reads.size() == 0);
      if (clear_now) begin
        model_reads   = 0;
        model_chain   = 1'b0;
        model_pending = 1'b0;
        clear_due     = 1'b1;
      end

      // Phases of the reads at EN falls and clears
      if (avg_cfg.clear || (avg_cfg_en_r && !avg_cfg.en)) begin
        foreach (avg_reads[i]) begin
          int phase;
          phase = (avg_reads[i].tag == merging_tag) ? 2 : (avg_reads[i].started ? 1 : 0);
          if (avg_cfg.clear) clear_phase[phase]++;
          else en_phase[phase]++;
        end
      end

      // Announcement, capture and set changes
      if (announce && !queue_full && avg_cfg.en && (announce_lba == avg_cfg.lba)) begin
        avg_read_t read;
        read = '{default: 0};
        read.tag = int'(announce_tag);
        read.held = model_held;
        read.took_clear = model_pending && !take;
        read.sign_limit = avg_cfg.sign_limit;
        if (read.took_clear) model_pending = 1'b0;
        avg_reads.push_back(read);
        avg_tag[int'(announce_tag)] = 1'b1;
      end
      if (sync_event.kind == SYNC_EVT_DATA_START) begin
        int index;
        index = find_read(int'(sync_event.frag.tag));
        if (index >= 0) begin
          avg_reads[index].started = 1'b1;
          avg_reads[index].changed = model_sticky;
          model_sticky = eq_changed;
        end else begin
          model_sticky |= eq_changed;
        end
      end else begin
        model_sticky |= eq_changed;
      end
      if ((sync_event.kind == SYNC_EVT_DATA_END) || (sync_event.kind == SYNC_EVT_NO_DATA)) begin
        int index;
        index = find_read(int'(sync_event.frag.tag));
        if (index >= 0) begin
          avg_reads[index].ended = 1'b1;
          avg_reads[index].no_data = (sync_event.kind == SYNC_EVT_NO_DATA);
          avg_reads[index].no_sync = sync_event.no_sync;
          avg_reads[index].slip = sync_event.cycle_slip;
          avg_reads[index].itr_error = sync_event.itr_error;
          avg_reads[index].erasure = sync_event.erasure;
        end
      end
      if (avg_cfg.clear) model_pending = 1'b1;
      if (take) begin
        model_held     = 1'b1;
        model_reads    = 0;
        model_rejected = 0;
        model_chain    = 1'b0;
        model_pending  = avg_cfg.clear;
        clear_due      = 1'b1;
        takes++;
      end else if (model_held && !avg_cfg.en && !open_held) begin
        model_held    = 1'b0;
        model_chain   = 1'b0;
        model_pending = 1'b0;
        frees++;
      end
      clear_pending_seen = model_pending;
      avg_cfg_en_r = avg_cfg.en;
      if (merge_done) merge_result_seen = merge_result.erasure;
      merge_post_seen = merge_done;
    end
  end

  bit avg_cfg_en_r = 1'b0;
  bit clear_pending_seen = 1'b0;
  bit merge_post_seen = 1'b0;
  erasure_t merge_result_seen;

  function automatic bit post_due_merge();
    return merge_post_seen;
  endfunction

  // Session registers written at random times
  initial begin
    void'($value$plusargs("AVG=%d", avg_on));
    void'($value$plusargs("AVG_MATCH=%d", avg_match));
    void'($value$plusargs("AVG_TOGGLE=%d", avg_toggle));
    void'($value$plusargs("AVG_CLEAR=%d", avg_clear_every));
    void'($value$plusargs("EQ_CHANGE=%d", eq_change_every));
    void'($value$plusargs("SLIP=%d", slip_pct));
    void'($value$plusargs("ITR_ERROR=%d", itr_pct));
    void'($value$plusargs("MERGE_MIN=%d", merge_min));
    void'($value$plusargs("MERGE_MAX=%d", merge_max));
    void'($value$plusargs("MIN_MERGED=%d", min_merged));
    void'($value$plusargs("MIN_UNMERGED=%d", min_unmerged));
    void'($value$plusargs("WANT_OUTCOMES=%h", want_outcomes));
    void'($value$plusargs("MIN_PHASE_EVENTS=%d", min_phase_events));
    void'($value$plusargs("AVG_PAUSE=%d", avg_pause));
    avg_cfg = '0;
    avg_cfg.lba = AVG_LBA;
    avg_cfg.sign_limit = 8'd64;
    if (avg_on != 0) begin
      @(posedge rst_n);
      @(negedge clk);
      avg_cfg.en = 1'b1;
      pause_for_take();
      fork
        if (avg_toggle > 0) begin
          forever begin
            repeat ($urandom_range(1, 2 * avg_toggle)) @(negedge clk);
            if (avg_cfg.en) wait_phase();
            if (!avg_end) avg_cfg.en = !avg_cfg.en;
            if (avg_cfg.en) pause_for_take();
            avg_cfg.sign_limit = 8'($urandom);
          end
        end
        if (avg_clear_every > 0) begin
          forever begin
            repeat ($urandom_range(1, 2 * avg_clear_every)) @(negedge clk);
            wait_phase();
            avg_cfg.clear = 1'b1;
            @(negedge clk);
            avg_cfg.clear = 1'b0;
          end
        end
        if (eq_change_every > 0) begin
          forever begin
            repeat ($urandom_range(1, 2 * eq_change_every)) @(negedge clk);
            eq_changed = 1'b1;
            @(negedge clk);
            eq_changed = 1'b0;
          end
        end
      join_none
    end
  end

  bit avg_end = 1'b0;

  // Software that stops streaming to open a session, in a share of the
  // openings, until the accumulator is taken
  task automatic pause_for_take();
    if ($urandom_range(99) >= avg_pause) return;
    avg_pausing = 1'b1;
    fork
      begin
        repeat (40000) begin
          @(negedge clk);
          if (model_held || !avg_cfg.en) break;
        end
        avg_pausing = 1'b0;
      end
    join_none
  endtask

  // Wait, in most cases, for the next averaged read to be announced, to
  // start its data field or to start its merge, so that EN and CLEAR fall in
  // every phase of a read
  task automatic wait_phase();
    int phase;
    phase = $urandom_range(3);
    for (int wait_cycles = 0; wait_cycles < 40000; wait_cycles++) begin
      @(posedge clk);
      if (phase == 3) break;
      if ((phase == 0) && announce && avg_cfg.en && (announce_lba == avg_cfg.lba)) break;
      if ((phase == 1) && (sync_event.kind == SYNC_EVT_DATA_START) && (find_read(
              int'(sync_event.frag.tag)
          ) >= 0))
        break;
      if ((phase == 2) && merge_start) break;
    end
    @(negedge clk);
  endtask

  // Close the session at the end of the run, so that the accumulator is freed
  task automatic end_session();
    if (avg_on == 0) return;
    @(negedge clk);
    avg_end = 1'b1;
    avg_cfg.en = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  function automatic void report_avg();
    if (avg_on == 0) return;
    $display("%s: %0d averaged reads merged, %0d not merged, %0d takes, %0d frees", test_name,
             merged_count, unmerged_count, takes, frees);
    $display("%s: outcomes %p", test_name, outcome_counts);
    $display("%s: EN falls in phases %p, clears in phases %p", test_name, en_phase, clear_phase);
    if (avg_reads.size() != 0) fail($sformatf("%0d averaged reads never posted", avg_reads.size()));
    if (merged_count < min_merged)
      fail($sformatf("%0d reads merged, at least %0d wanted", merged_count, min_merged));
    if (unmerged_count < min_unmerged)
      fail($sformatf("%0d reads not merged, at least %0d wanted", unmerged_count, min_unmerged));
    for (int o = 0; o < 16; o++) begin
      if (want_outcomes[o] && (outcome_counts[o] == 0)) fail($sformatf("no outcome %0d seen", o));
    end
    for (int phase = 0; phase < 3; phase++) begin
      if ((en_phase[phase] < min_phase_events) || (clear_phase[phase] < min_phase_events))
        fail($sformatf(
             "phase %0d: %0d EN falls and %0d clears, at least %0d wanted",
             phase,
             en_phase[phase],
             clear_phase[phase],
             min_phase_events
             ));
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($value$plusargs("SECTORS=%d", sectors));
    void'($value$plusargs("ROW_GAP=%d", row_gap));
    void'($value$plusargs("DET_MIN=%d", det_min));
    void'($value$plusargs("DET_MAX=%d", det_max));
    void'($value$plusargs("ITER_CYCLES=%d", iter_cycles));
    void'($value$plusargs("FMT_MIN=%d", fmt_min));
    void'($value$plusargs("FMT_MAX=%d", fmt_max));
    void'($value$plusargs("CONVERGE=%d", converge_pct));
    void'($value$plusargs("STALL_AT=%d", stall_at));
    void'($value$plusargs("STALL_LEN=%d", stall_len));
    void'($value$plusargs("RESET_AT=%d", reset_at));
    void'($value$plusargs("PASSES=%d", passes_limit));
    void'($value$plusargs("ROUND=%d", round_limit));
    void'($value$plusargs("TOTAL=%d", total_limit));
    void'($value$plusargs("LAST_PASS_ROW=%d", last_pass_row));
    void'($value$plusargs("RELEASE_ROW=%d", release_row));
    void'($value$plusargs("MIN_WAIT_RELEASES=%d", min_wait_releases));
    void'($value$plusargs("HARD_EVERY=%d", hard_every));
    void'($value$plusargs("MIN_LLR_RELEASES=%d", min_llr_releases));
    void'($value$plusargs("MAX_EASY_STARVED=%d", max_easy_starved));
    void'($value$plusargs("MAX_LLR_RELEASES=%d", max_llr_releases));
    void'($value$plusargs("HARD_PHASE=%d", hard_phase));
    void'($value$plusargs("BANK_EVERY=%d", bank_every));
    void'($value$plusargs("BANK_PASSES=%d", bank_passes));
    void'($value$plusargs("BANK_ROUND=%d", bank_round));
    void'($value$plusargs("BANK_TOTAL=%d", bank_total));
    void'($value$plusargs("MIN_SATURATED=%d", min_saturated));
    void'($value$plusargs("LLR_STALL=%d", llr_stall));
    void'($value$plusargs("STOP_CYCLES=%d", stop_cycles));
    void'($value$plusargs("OUTPUT_CYCLES=%d", output_cycles));
    void'($value$plusargs("MIN_CANDIDATE_RELEASES=%d", min_candidate_releases));
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("TRAIN_ROWS=%d", train_rows));
    void'($value$plusargs("SECTOR_GAP=%d", sector_gap));
    void'($value$plusargs("TRAIN_ROW_CYCLES=%d", train_row_cycles));
    void'($value$plusargs("MIN_TRAINED=%d", min_trained));
    void'($value$plusargs("MIN_SKIPPED=%d", min_skipped));
    void'($value$plusargs("MIN_TRAIN_STOPS=%d", min_train_stops));
    pred_snap = '0;
    for (int p = 0; p < PATTERNS; p++) begin
      pred_snap.pattern[p] = 32'($urandom);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (reset_at >= 0) begin
      wait (cycle >= longint'(reset_at));
      @(negedge clk);
      if (avg_on != 0)
        $display(
            "%s: reset with the accumulator held %0b and a merge running %0b",
            test_name,
            model_held,
            merging_tag >= 0
        );
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      det_starts.delete();
      det_dones.delete();
      llr_returns.delete();
      rounds.delete();
      iter_sum.delete();
      last_sz.delete();
      last_changed.delete();
      history.delete();
      forced_cycles.delete();
      llr_release_cycle.delete();
      train_start_at.delete();
      train_done_at.delete();
      generated = 0;
      rst_n = 1'b1;
    end

    // Run until every generated sector has left the queue
    wait (generated >= sectors);
    wait ((expected.size() == 0) && (bench_count == 0));
    end_session();
    repeat (20) @(negedge clk);
    if (busy || (queue_depth != 0)) fail("queue not empty at the end");
    for (int s = 0; s < SLOTS; s++) begin
      if ((sample_owner[s] != SAMPLE_FREE) || (llr_owner[s] != LLR_FREE))
        fail($sformatf("slot %0d not free at the end", s));
    end
    $display("%s: %0d generated, %0d delivered, %0d lost, %0d forced (%0d status-only)", test_name,
             sectors, delivered, lost_count, forced_count, status_only_forced);
    $display("%s: %0d detector stops, %0d decoder stops", test_name, det_stops, ldpc_stops);
    $display("%s: %0d released waiting for the decoder, %0d released in a pass", test_name,
             one_iteration_releases, stopped_pass_releases);
    $display("%s: %0d released for an LLR array, %0d easy sectors forced before a pass", test_name,
             llr_releases, easy_starved);
    $display("%s: %0d sectors with more than 7 passes", test_name, saturated_passes);
    if (saturated_passes < min_saturated) begin
      fail($sformatf(
           "%0d sectors with more than 7 passes, at least %0d wanted",
           saturated_passes,
           min_saturated
           ));
    end
    if ((forced_cycles.size() != 0) || (llr_release_cycle.size() != 0))
      fail("release with no forced delivery");
    report_llr_returns();
    $display("%s: %0d candidates, %0d trained, %0d skipped, %0d training passes stopped",
             test_name, candidates, trained_count, skipped_count, train_stops);
    if (train_delays.count != 0)
      $display(
          "%s: training passes of %0d to %0d cycles", test_name, train_delays.low, train_delays.high
      );
    if (trained_count < min_trained)
      fail($sformatf("%0d training passes, at least %0d wanted", trained_count, min_trained));
    if (skipped_count < min_skipped)
      fail($sformatf("%0d skipped candidates, at least %0d wanted", skipped_count, min_skipped));
    if (train_stops < min_train_stops)
      fail($sformatf(
           "%0d training passes stopped, at least %0d wanted", train_stops, min_train_stops));
    if (candidates != trained_count + skipped_count)
      fail($sformatf("%0d candidates, %0d answered", candidates, trained_count + skipped_count));
    if (llr_releases < min_llr_releases) begin
      fail($sformatf(
           "%0d sectors released for an LLR array, at least %0d wanted",
           llr_releases,
           min_llr_releases
           ));
    end
    if ((max_llr_releases >= 0) && (llr_releases > max_llr_releases)) begin
      fail($sformatf(
           "%0d sectors released for an LLR array, at most %0d allowed",
           llr_releases,
           max_llr_releases
           ));
    end
    if ((max_easy_starved >= 0) && (easy_starved > max_easy_starved)) begin
      fail($sformatf(
           "%0d easy sectors forced before their first pass, at most %0d allowed",
           easy_starved,
           max_easy_starved
           ));
    end
    if (one_iteration_releases < min_wait_releases) begin
      fail($sformatf(
           "%0d sectors released waiting for the decoder, at least %0d wanted",
           one_iteration_releases,
           min_wait_releases
           ));
    end
    report_avg();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
