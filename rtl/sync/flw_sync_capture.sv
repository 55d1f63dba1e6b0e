// =============================================================================
// flw_sync_capture.sv : sync marks, data-field rows and sector events
// =============================================================================

module flw_sync_capture
  import flw_pkg::*;
  import flw_sync_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  eq_word_t                i_word,
    input  logic                    i_live,
    input  logic                    i_armed,
    input  logic                    i_timing,
    input  logic                    i_start,
    input  fragment_t               i_fragment,
    input  sync_cfg_t               i_cfg,
    input  logic                    i_ta,
    input  logic                    i_itr_error,
    input  target_t                 i_target,
    input  logic                    i_array_free,
    output logic                    o_data_start,
    output logic                    o_data_end,
    output logic                    o_search_end,
    output data_mark_t              o_data_mark,
    output sync_event_t             o_event,
    output sample_req_t             o_sample_req,
    output logic                    o_filling,
    output logic        [ROW_W-1:0] o_fill_rows,
    output logic                    o_idle
);

  // ===========================================================================
  // Marks
  // ===========================================================================

  localparam int unsigned STREAM_W = SM_BITS - 1 + LANES;

  // The last data word needs samples ahead of the interpolator and equalizer
  // taps and one more stream word, which arrive after the delayed gate fall
  // at the slower zones. This many words are still taken after a fall inside
  // the data field. The postamble is not drained, so that a delayed fall
  // before the word that completes it is still flagged.
  localparam int unsigned DRAIN_WORDS = 3;

  typedef logic [LANES-1:0][EQ_W-1:0] samples_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;

  // Stream bit 0 is the oldest, so the marks are compared bit-reversed
  function automatic logic [SM_BITS-1:0] reverse(input logic [SM_BITS-1:0] value);
    for (int i = 0; i < SM_BITS; i++) begin
      reverse[i] = value[SM_BITS-1-i];
    end
  endfunction

  function automatic logic [DIST_W-1:0] distance(input logic [SM_BITS-1:0] bits,
                                                 input logic [SM_BITS-1:0] mark);
    distance = '0;
    for (int i = 0; i < SM_BITS; i++) begin
      distance = distance + DIST_W'(bits[i] ^ mark[i]);
    end
  endfunction

  localparam logic [SM_BITS-1:0] SM1_REV = reverse(SM1_PATTERN);
  localparam logic [SM_BITS-1:0] SM2_REV = reverse(SM2_PATTERN);
  localparam logic [SM_BITS-1:0] RESYNC_REV = reverse(RESYNC_PATTERN);
  localparam logic [SM_BITS-1:0] POST_REV = reverse(POSTAMBLE_PATTERN);

  // ===========================================================================
  // Stage A: mark distances
  // ===========================================================================

  logic [SM_BITS-2:0] history_r;
  logic [STREAM_W-1:0] stream;
  lane_mask_t sm1_hit;
  lane_mask_t sm2_hit;
  lane_mask_t resync_hit;
  logic [DIST_W-1:0] sync_limit;

  assign stream = {i_word.decision, history_r};

  // SM1 and SM2 must match exactly while timing is still being acquired. The
  // decisions ahead of the timing load err often enough that the preamble tone
  // comes within SYNC_THR of SM2.
  assign sync_limit = i_timing ? '0 : DIST_W'(i_cfg.sync_thr);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      sm1_hit[k]    = distance(stream[k+:SM_BITS], SM1_REV) <= sync_limit;
      sm2_hit[k]    = distance(stream[k+:SM_BITS], SM2_REV) <= sync_limit;
      resync_hit[k] = distance(stream[k+:SM_BITS], RESYNC_REV) <= DIST_W'(i_cfg.resync_thr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
    end else if (i_word.valid) begin
      history_r <= stream[STREAM_W-1:LANES];
    end
  end

  // ===========================================================================
  // Stage B registers
  // ===========================================================================

  logic word_valid_r;
  logic live_r;
  logic live_prev_r;
  logic armed_r;
  logic start_r;
  logic itr_error_r;
  fragment_t fragment_r;
  samples_t word_samples_r;
  lane_mask_t word_decisions_r;
  lane_mask_t sm1_hit_r;
  lane_mask_t sm2_hit_r;
  lane_mask_t resync_hit_r;
  samples_t prev_samples_r;
  lane_mask_t prev_decisions_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      live_r       <= 1'b0;
      live_prev_r  <= 1'b0;
      armed_r      <= 1'b0;
      start_r      <= 1'b0;
      itr_error_r  <= 1'b0;
    end else begin
      word_valid_r <= i_word.valid;
      live_r       <= i_live;
      live_prev_r  <= live_r;
      armed_r      <= i_armed;
      start_r      <= i_start;
      itr_error_r  <= i_itr_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      fragment_r <= i_fragment;
    end
    if (i_word.valid) begin
      word_samples_r   <= i_word.sample;
      word_decisions_r <= i_word.decision;
      sm1_hit_r        <= sm1_hit;
      sm2_hit_r        <= sm2_hit;
      resync_hit_r     <= resync_hit;
    end
    if (word_valid_r) begin
      prev_samples_r   <= word_samples_r;
      prev_decisions_r <= word_decisions_r;
    end
  end

  // ===========================================================================
  // Alignment
  // ===========================================================================

  // Data word m is complete once the stream word after its first bit arrives,
  // so every data word leaves one stream word late whatever the lane offset.
  logic [2:0] offset_r;
  logic [2*LANES-1:0][EQ_W-1:0] pair_samples;
  logic [2*LANES-1:0] pair_decisions;
  samples_t aligned_samples;
  lane_mask_t aligned_decisions;

  assign pair_samples   = {word_samples_r, prev_samples_r};
  assign pair_decisions = {word_decisions_r, prev_decisions_r};

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      aligned_samples[j]   = pair_samples[{1'b0, offset_r}+4'(j)];
      aligned_decisions[j] = pair_decisions[{1'b0, offset_r}+4'(j)];
    end
  end

  // ===========================================================================
  // First hit of the word
  // ===========================================================================

  logic resync_r;
  logic resync_nxt;
  lane_mask_t mark_hit;
  logic mark_found;
  logic [2:0] mark_lane;
  logic mark_sm1;

  always_comb begin
    mark_hit   = resync_r ? resync_hit_r : (sm1_hit_r | sm2_hit_r);
    mark_found = 1'b0;
    mark_lane  = '0;
    mark_sm1   = 1'b0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (mark_hit[k]) begin
        mark_found = 1'b1;
        mark_lane  = 3'(k);
        mark_sm1   = !resync_r && sm1_hit_r[k];
      end
    end
  end

  // ===========================================================================
  // Sector state
  // ===========================================================================

  capture_state_e state_r;
  capture_state_e state_nxt;
  frag_t sector_r;
  frag_t sector_nxt;
  logic has_array_r;
  logic has_array_nxt;
  logic sm1_missed_r;
  logic sm1_missed_nxt;
  logic split_r;
  logic split_nxt;
  logic sector_itr_error_r;
  logic sector_itr_error_nxt;
  logic ta_seen_r;
  logic ta_seen_nxt;
  word_idx_t ta_start_r;
  word_idx_t ta_start_nxt;
  word_idx_t ta_end_r;
  word_idx_t ta_end_nxt;
  word_idx_t words_r;
  word_idx_t words_nxt;
  word_idx_t frag_left_r;
  word_idx_t frag_left_nxt;
  logic limited_r;
  logic limited_nxt;
  logic [SEARCH_W-1:0] search_r;
  logic [SEARCH_W-1:0] search_nxt;
  logic [2:0] skip_r;
  logic [2:0] skip_nxt;
  logic [2:0] offset_nxt;
  logic [LANES-1:0] post_first_r;
  logic [LANES-1:0] post_first_nxt;
  logic post_half_r;
  logic post_half_nxt;
  target_t target_r;
  target_t target_nxt;
  logic row_write_nxt;
  logic [ROW_W-1:0] row_index_nxt;
  logic data_start_nxt;
  logic data_end_nxt;
  logic search_end_nxt;
  logic emit;
  sync_event_t event_nxt;
  logic fall_pending_r;
  logic fall_pending_nxt;
  logic [1:0] drain_left_r;
  logic [1:0] drain_left_nxt;

  logic live_word;
  logic fall;
  logic active;
  logic in_data;
  logic drain_open;
  logic draining;
  logic fall_now;
  logic itr_error_charge;
  logic [5:0] data_offset;
  logic [SM_BITS-1:0] post_bits;
  logic post_ok;
  word_idx_t ta_lo;
  word_idx_t ta_hi;

  assign fall = live_prev_r && !live_r;
  assign active = (state_r == CAP_SEARCH) || (state_r == CAP_ALIGN) || (state_r == CAP_DATA)
                || (state_r == CAP_POST);
  assign in_data = (state_r == CAP_ALIGN) || (state_r == CAP_DATA);

  // Words after a delayed fall inside the data field. The fall is acted on
  // once they run out or the data field is complete.
  assign drain_open = fall_pending_r && in_data && (drain_left_r != 2'd0);
  assign draining = (fall && in_data) || drain_open;
  assign fall_now = (fall && !in_data) || (fall_pending_r && !drain_open);
  assign live_word = word_valid_r && (live_r || draining);

  // An event in the start cycle belongs to the fragment that starts
  assign itr_error_charge = itr_error_r && !start_r && (active || (state_r == CAP_WAIT));
  assign post_bits = {aligned_decisions, post_first_r};
  assign post_ok = distance(post_bits, POST_REV) <= DIST_W'(i_cfg.sync_thr);

  // Span edges in data words, clamped to the data field
  always_comb begin
    ta_lo = (words_r > WORD_IDX_W'(i_cfg.ta_back)) ? (words_r - WORD_IDX_W'(i_cfg.ta_back)) : '0;
    ta_hi = words_r + WORD_IDX_W'(i_cfg.ta_fwd);
    if (ta_hi > WORD_IDX_W'(DATA_WORDS)) begin
      ta_hi = WORD_IDX_W'(DATA_WORDS);
    end
  end

  // Terminal event built from the sector state
  function automatic sync_event_t sector_event(input sync_event_e kind);
    sync_event_t value;
    value                     = '0;
    value.kind                = kind;
    value.frag                = sector_r;
    value.sm1_missed          = sm1_missed_r;
    value.itr_error           = sector_itr_error_r || itr_error_charge;
    value.split               = split_r;
    value.ta                  = ta_seen_r;
    value.erasure.erase_start = ta_seen_r ? (BIT_IDX_W + 1)'({ta_start_r, 3'b000}) : '0;
    value.erasure.erase_len   = ta_seen_r ? (BIT_IDX_W + 1)'({ta_end_r - ta_start_r, 3'b000}) : '0;
    value.target              = target_r;
    return value;
  endfunction

  // Outcome of a delayed fall, by the state it meets
  function automatic sync_event_t fall_event();
    sync_event_t value;
    value = '0;
    unique case (state_r)
      CAP_SEARCH: begin
        value = sector_event(SYNC_EVT_NO_DATA);
        if (resync_r) begin
          value.truncated = 1'b1;
        end else begin
          value.no_sync = 1'b1;
        end
      end
      CAP_ALIGN, CAP_DATA: begin
        value           = sector_event(SYNC_EVT_NO_DATA);
        value.truncated = 1'b1;
      end
      CAP_POST: begin
        value            = sector_event(SYNC_EVT_DATA_END);
        value.cycle_slip = 1'b1;
      end
      default: begin
      end
    endcase
    return value;
  endfunction

  always_comb begin
    state_nxt      = state_r;
    sector_nxt     = sector_r;
    resync_nxt     = resync_r;
    has_array_nxt  = has_array_r;
    sm1_missed_nxt = sm1_missed_r;
    split_nxt      = split_r;
    sector_itr_error_nxt = sector_itr_error_r || itr_error_charge;
    ta_seen_nxt    = ta_seen_r;
    ta_start_nxt   = ta_start_r;
    ta_end_nxt     = ta_end_r;
    words_nxt      = words_r;
    frag_left_nxt  = frag_left_r;
    limited_nxt    = limited_r;
    skip_nxt       = skip_r;
    search_nxt     = search_r;
    offset_nxt     = offset_r;
    post_first_nxt = post_first_r;
    post_half_nxt  = post_half_r;
    target_nxt     = target_r;
    row_write_nxt  = 1'b0;
    row_index_nxt  = words_r[WORD_IDX_W-1:5];
    data_start_nxt = 1'b0;
    data_end_nxt   = 1'b0;
    search_end_nxt = 1'b0;
    fall_pending_nxt = fall_pending_r || (fall && in_data);
    drain_left_nxt = (fall && in_data) ? 2'(DRAIN_WORDS) : drain_left_r;
    emit           = 1'b0;
    event_nxt      = '0;
    data_offset    = 6'(mark_lane) + 6'd1 + (mark_sm1 ? 6'(SM1_DATA_OFFSET) : 6'd0);

    // Erasure span
    if (active && i_ta) begin
      ta_seen_nxt = 1'b1;
      if (!ta_seen_r) begin
        ta_start_nxt = ta_lo;
        ta_end_nxt   = ta_hi;
      end else if (ta_hi > ta_end_r) begin
        ta_end_nxt = ta_hi;
      end
    end

    if (live_word && !live_r) begin
      drain_left_nxt = drain_left_nxt - 1'b1;
    end

    // Fragment start, after the fall of a fragment still draining
    if (start_r) begin
      if (fall_pending_r) begin
        event_nxt = fall_event();
        state_nxt = CAP_IDLE;
      end
      if (!fragment_r.frag.cont) begin
        if (state_r == CAP_WAIT) begin
          event_nxt           = sector_event(SYNC_EVT_NO_DATA);
          event_nxt.truncated = 1'b1;
        end
        state_nxt      = fragment_r.lost ? CAP_SKIP : CAP_SEARCH;
        search_nxt     = '0;
        sector_nxt     = fragment_r.frag;
        resync_nxt     = 1'b0;
        has_array_nxt  = 1'b0;
        sm1_missed_nxt = 1'b0;
        split_nxt      = 1'b0;
        sector_itr_error_nxt = itr_error_r;
        ta_seen_nxt    = 1'b0;
        ta_start_nxt   = '0;
        ta_end_nxt     = '0;
        words_nxt      = '0;
        frag_left_nxt  = WORD_IDX_W'(fragment_r.frag.len[FRAG_LEN_W-1:3]);
        limited_nxt    = (fragment_r.frag.len != '0);
        post_half_nxt  = 1'b0;
      end else if ((state_r == CAP_WAIT) && (fragment_r.frag.tag == sector_r.tag)) begin
        state_nxt     = CAP_SEARCH;
        search_nxt    = '0;
        resync_nxt    = 1'b1;
        split_nxt     = 1'b1;
        sector_itr_error_nxt = sector_itr_error_r || itr_error_r;
        frag_left_nxt = WORD_IDX_W'(fragment_r.frag.len[FRAG_LEN_W-1:3]);
        limited_nxt   = (fragment_r.frag.len != '0);
      end
    end else if (fall_now) begin

      // Delayed gate fall
      event_nxt = fall_event();
      if (state_r != CAP_WAIT) begin
        state_nxt = CAP_IDLE;
      end
    end else if (live_word) begin

      // Stream word of the live fragment
      unique case (state_r)
        CAP_SEARCH: begin
          if (armed_r && mark_found) begin
            if (!resync_r && !i_array_free) begin
              event_nxt         = sector_event(SYNC_EVT_NO_DATA);
              event_nxt.overrun = 1'b1;
              state_nxt         = CAP_SKIP;
            end else begin
              if (!resync_r) begin
                event_nxt            = sector_event(SYNC_EVT_DATA_START);
                event_nxt.sm1_missed = !mark_sm1;
                has_array_nxt        = 1'b1;
                sm1_missed_nxt       = !mark_sm1;
              end
              skip_nxt       = data_offset[5:3];
              offset_nxt     = data_offset[2:0];
              data_start_nxt = 1'b1;
              state_nxt      = CAP_ALIGN;
            end
          end else if (search_r == SEARCH_W'(SEARCH_WORDS - 1)) begin

            // Window closed with no mark, the rest of the fragment is ignored
            event_nxt = sector_event(SYNC_EVT_NO_DATA);
            if (resync_r) begin
              event_nxt.truncated = 1'b1;
            end else begin
              event_nxt.no_sync = 1'b1;
            end
            search_end_nxt = 1'b1;
            state_nxt      = CAP_SKIP;
          end else begin
            search_nxt = search_r + 1'b1;
          end
        end
        CAP_ALIGN: begin
          if (skip_r == '0) begin
            emit = 1'b1;
          end else begin
            skip_nxt = skip_r - 3'd1;
          end
        end
        CAP_DATA: begin
          emit = 1'b1;
        end
        CAP_POST: begin
          if (!post_half_r) begin
            post_first_nxt = aligned_decisions;
            post_half_nxt  = 1'b1;
          end else begin
            event_nxt            = sector_event(SYNC_EVT_DATA_END);
            event_nxt.cycle_slip = !post_ok;
            data_end_nxt         = 1'b1;
            state_nxt            = CAP_IDLE;
          end
        end
        default: begin
        end
      endcase
    end

    // Data word complete
    if (emit) begin
      words_nxt     = words_r + 1'b1;
      frag_left_nxt = frag_left_r - 1'b1;
      row_write_nxt = (words_r[4:0] == 5'(ROW_WORDS - 1));
      state_nxt     = CAP_DATA;
      if (words_r == word_idx_t'(DATA_WORDS - 1)) begin
        target_nxt = i_target;
        state_nxt  = CAP_POST;
      end else if (limited_r && (frag_left_r == word_idx_t'(1))) begin
        state_nxt    = CAP_WAIT;
        data_end_nxt = 1'b1;
      end
    end

    // The drain ends with the data field, and a postamble reached by it
    // gives the fall's outcome in the next cycle
    if (!((state_nxt == CAP_ALIGN) || (state_nxt == CAP_DATA) || (state_nxt == CAP_POST))) begin
      fall_pending_nxt = 1'b0;
      drain_left_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CAP_IDLE;
      has_array_r <= 1'b0;
      words_r     <= '0;
      skip_r      <= '0;
      search_r    <= '0;
      offset_r    <= '0;
      post_half_r <= 1'b0;
      resync_r    <= 1'b0;
      limited_r   <= 1'b0;
      frag_left_r <= '0;
      fall_pending_r <= 1'b0;
      drain_left_r   <= '0;
    end else begin
      state_r     <= state_nxt;
      has_array_r <= has_array_nxt;
      words_r     <= words_nxt;
      skip_r      <= skip_nxt;
      search_r    <= search_nxt;
      offset_r    <= offset_nxt;
      post_half_r <= post_half_nxt;
      resync_r    <= resync_nxt;
      limited_r   <= limited_nxt;
      frag_left_r <= frag_left_nxt;
      fall_pending_r <= fall_pending_nxt;
      drain_left_r   <= drain_left_nxt;
    end
  end

  // Sector flags are cleared at every start, so they need no reset
  always_ff @(posedge i_clk) begin
    sector_r     <= sector_nxt;
    sm1_missed_r <= sm1_missed_nxt;
    split_r      <= split_nxt;
    sector_itr_error_r <= sector_itr_error_nxt;
    ta_seen_r    <= ta_seen_nxt;
    ta_start_r   <= ta_start_nxt;
    ta_end_r     <= ta_end_nxt;
    post_first_r <= post_first_nxt;
    target_r     <= target_nxt;
  end

  // ===========================================================================
  // Rows and outputs
  // ===========================================================================

  // Data-field mark of the word in this stage, back to the equalizer
  data_mark_t data_mark_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_mark_r <= '0;
    end else begin
      data_mark_r.emit   <= emit;
      data_mark_r.first  <= emit && (words_r == '0);
      data_mark_r.last   <= emit && (words_r == word_idx_t'(DATA_WORDS - 1));
      data_mark_r.erased <= emit && ta_seen_r && (words_r >= ta_start_r) && (words_r < ta_end_r);
      data_mark_r.offset <= offset_r;
    end
  end

  assign o_data_mark = data_mark_r;

  logic [ROW_WORDS-1:0][LANES*EQ_W-1:0] row_r;
  logic row_write_r;
  logic [ROW_W-1:0] row_index_r;
  logic data_start_r;
  logic data_end_r;
  logic search_end_r;
  sync_event_t event_r;

  always_ff @(posedge i_clk) begin
    if (emit) begin
      row_r[words_r[4:0]] <= aligned_samples;
    end
    row_index_r <= row_index_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_write_r  <= 1'b0;
      data_start_r <= 1'b0;
      data_end_r   <= 1'b0;
      search_end_r <= 1'b0;
      event_r      <= '0;
    end else begin
      row_write_r  <= row_write_nxt;
      data_start_r <= data_start_nxt;
      data_end_r   <= data_end_nxt;
      search_end_r <= search_end_nxt;
      event_r      <= event_nxt;
    end
  end

  assign o_sample_req.en    = row_write_r;
  assign o_sample_req.we    = 1'b1;
  assign o_sample_req.row   = row_index_r;
  assign o_sample_req.wdata = row_r;
  assign o_data_start       = data_start_r;
  assign o_data_end         = data_end_r;
  assign o_search_end       = search_end_r;
  assign o_event            = event_r;
  assign o_filling          = has_array_r && (state_r != CAP_IDLE) && (state_r != CAP_SKIP);
  assign o_fill_rows        = words_r[WORD_IDX_W-1:5];
  assign o_idle             = (state_r == CAP_IDLE);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_start_while_capturing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_r |-> (state_r != CAP_SEARCH)
                  && (((state_r != CAP_ALIGN) && (state_r != CAP_DATA) && (state_r != CAP_POST))
                      || fall_pending_r));

  a_words_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) words_r <= word_idx_t'(DATA_WORDS));

  a_row_write_has_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_write_r |-> has_array_r);

  a_event_not_with_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_r.kind == SYNC_EVT_DATA_END || event_r.kind == SYNC_EVT_NO_DATA) |-> !row_write_r);

  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_word.valid));

endmodule
