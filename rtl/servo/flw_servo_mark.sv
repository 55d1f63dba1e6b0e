// =============================================================================
// flw_servo_mark.sv : servo bit stream, address mark and Manchester fields
// =============================================================================

module flw_servo_mark
  import flw_pkg::*;
  import flw_servo_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_start,
    input  logic      [     LANES-1:0][ADC_W-1:0] i_word,
    input  logic                                  i_gate,
    input  word_idx_t                             i_word_idx,
    input  logic                                  i_parity,
    input  logic                                  i_parity_valid,
    input  logic      [           2:0]            i_am_tol,
    output logic                                  o_found,
    output logic                                  o_missed,
    output word_idx_t                             o_mark_word,
    output logic      [MARK_BIT_W-1:0]            o_mark_bit,
    output logic                                  o_fields_valid,
    output logic      [FIELD_BITS-1:0]            o_fields
);

  localparam int unsigned STREAM_BITS = (HISTORY_WORDS + 1) * BITS_PER_WORD;
  localparam int unsigned NIBBLES = AM_BITS / 4;
  localparam int unsigned PAIR_SAMPLES = 5;
  localparam int unsigned PAIR_SPAN = PAIR_SAMPLES + BITS_PER_WORD;
  localparam int unsigned PAIR_LANE_W = $clog2(BITS_PER_WORD);
  localparam int unsigned DIFF_W = ADC_W + 1;

  typedef logic [NIBBLE_W-1:0] nibble_count_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef sample_t [LANES-1:0] word_t;

  typedef sample_t [PAIR_SAMPLES-1:0] pair_window_t;
  typedef sample_t [PAIR_SPAN-1:0] pair_span_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  // The maps cover every code of the phase, the unused one included, so that
  // no read of them depends on the invariant that keeps that code out of
  // phase_r. The unused code steps to the nominal phase and reads a zero.
  localparam int unsigned PAIR_CODES = 2 ** $bits(pair_phase_e);

  typedef pair_phase_e [PAIR_CODES-1:0] phase_map_t;
  typedef logic [PAIR_CODES-1:0] phase_bits_t;

  function automatic logic agrees(input diff_t value, input diff_t reference);
    agrees = (value != '0) && (value[DIFF_W-1] == reference[DIFF_W-1]);
  endfunction

  function automatic logic opposes(input diff_t value, input diff_t reference);
    opposes = (value != '0) && (value[DIFF_W-1] != reference[DIFF_W-1]);
  endfunction

  // Next phase of a pair for each phase it can be entered with. At phase h the
  // pair is read as a = x[n - 1 + h], c = x[n + h] and b = x[n + 1 + h], where
  // c sits on the mid-pair transition. The zero crossing lies more than half a
  // sample after c when c and c + b have the sign of a - b, and more than half
  // a sample before it when c and a + c have the opposite sign.
  function automatic phase_map_t pair_step(input pair_window_t window);
    pair_step = {PAIR_CODES{PAIR_NOMINAL}};
    for (int h = 0; h < PAIR_PHASES; h++) begin
      diff_t difference;
      diff_t lag_sum;
      diff_t lead_sum;
      logic  late;
      logic  early;
      difference = diff_t'(window[h]) - diff_t'(window[h+2]);
      lag_sum = diff_t'(window[h+1]) + diff_t'(window[h+2]);
      lead_sum = diff_t'(window[h]) + diff_t'(window[h+1]);
      late = (difference != '0) && agrees(diff_t'(window[h+1]), difference) &&
          agrees(lag_sum, difference);
      early = (difference != '0) && opposes(diff_t'(window[h+1]), difference) &&
          opposes(lead_sum, difference);
      pair_step[h] = pair_phase_e'(h);
      if (late && (h < PAIR_PHASES - 1)) pair_step[h] = pair_phase_e'(h + 1);
      else if (early && (h > 0)) pair_step[h] = pair_phase_e'(h - 1);
    end
  endfunction

  // Manchester decision at each phase: x[n - 1 + h] > x[n + 1 + h]
  function automatic phase_bits_t pair_bits(input pair_window_t window);
    pair_bits = '0;
    for (int h = 0; h < PAIR_PHASES; h++) begin
      pair_bits[h] = $signed(window[h]) > $signed(window[h+2]);
    end
  endfunction

  function automatic nibble_count_t popcount4(input logic [3:0] bits);
    popcount4 = nibble_count_t'(bits[0]) + nibble_count_t'(bits[1]) + nibble_count_t'(bits[2])
              + nibble_count_t'(bits[3]);
  endfunction

  // ===========================================================================
  // Stage 0: sample choice and window distances by nibble
  // ===========================================================================

  logic [LANES-1:0] signs;
  logic [HISTORY_WORDS-1:0][LANES-1:0] sign_history_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      signs[lane] = !i_word[lane][ADC_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    sign_history_r <= {sign_history_r[HISTORY_WORDS-2:0], signs};
  end

  // Stream bit 0 is the oldest, from word u-4
  logic [STREAM_BITS-1:0] stream;

  always_comb begin
    for (int bit_idx = 0; bit_idx < BITS_PER_WORD; bit_idx++) begin
      for (int age = 0; age < HISTORY_WORDS; age++) begin
        stream[(HISTORY_WORDS-1-age)*BITS_PER_WORD+bit_idx] =
            sign_history_r[age][2*bit_idx+int'(i_parity)];
      end
      stream[HISTORY_WORDS*BITS_PER_WORD+bit_idx] = signs[2*bit_idx+int'(i_parity)];
    end
  end

  nibble_count_t [BITS_PER_WORD-1:0][NIBBLES-1:0] nibble_counts;

  always_comb begin
    for (int window = 0; window < BITS_PER_WORD; window++) begin
      for (int nibble = 0; nibble < NIBBLES; nibble++) begin
        logic [3:0] diff;
        for (int i = 0; i < 4; i++) begin
          diff[i] = stream[1+window+4*nibble+i] ^ AM_PATTERN[AM_BITS-1-(4*nibble+i)];
        end
        nibble_counts[window][nibble] = popcount4(diff);
      end
    end
  end

  // ===========================================================================
  // Stage 1: mark decision
  // ===========================================================================

  nibble_count_t [BITS_PER_WORD-1:0][NIBBLES-1:0] nibble_counts_r;
  word_t samples_s1_r;
  logic search_s1_r;
  logic last_s1_r;
  logic gate_s1_r;
  word_idx_t word_s1_r;
  logic live_r;

  always_ff @(posedge i_clk) begin
    nibble_counts_r <= nibble_counts;
    samples_s1_r    <= word_t'(i_word);
    word_s1_r       <= i_word_idx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_s1_r <= 1'b0;
      last_s1_r   <= 1'b0;
      gate_s1_r   <= 1'b0;
    end else begin
      search_s1_r <= (i_word_idx >= word_idx_t'(SEARCH_FIRST_WORD))
                  && (i_word_idx <= word_idx_t'(SEARCH_LAST_WORD));
      last_s1_r <= (i_word_idx == word_idx_t'(SEARCH_LAST_WORD));
      gate_s1_r <= i_gate;
    end
  end

  logic [BITS_PER_WORD-1:0] match;

  always_comb begin
    for (int window = 0; window < BITS_PER_WORD; window++) begin
      dist_t distance;
      distance = '0;
      for (int nibble = 0; nibble < NIBBLES; nibble++) begin
        distance = distance + dist_t'(nibble_counts_r[window][nibble]);
      end
      match[window] = (distance <= dist_t'(i_am_tol));
    end
  end

  // The earliest matching window wins
  logic found_nxt;
  logic missed_nxt;
  logic [MARK_BIT_W-1:0] earliest_window;

  always_comb begin
    earliest_window = '0;
    for (int window = BITS_PER_WORD - 1; window >= 0; window--) begin
      if (match[window]) earliest_window = MARK_BIT_W'(window);
    end
  end

  always_comb begin
    found_nxt  = 1'b0;
    missed_nxt = 1'b0;
    if (live_r) begin
      if (!gate_s1_r) begin
        missed_nxt = 1'b1;
      end else if (search_s1_r && (match != '0)) begin
        found_nxt = 1'b1;
      end else if (last_s1_r) begin
        missed_nxt = 1'b1;
      end
    end
  end

  logic found_r;
  logic missed_r;
  word_idx_t mark_word_r;
  logic [MARK_BIT_W-1:0] mark_bit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= 1'b0;
      found_r     <= 1'b0;
      missed_r    <= 1'b0;
      mark_word_r <= '0;
      mark_bit_r  <= '0;
    end else begin
      found_r  <= found_nxt;
      missed_r <= missed_nxt;
      if (i_start) begin
        live_r <= 1'b1;
      end else if (found_nxt || missed_nxt) begin
        live_r <= 1'b0;
      end
      if (found_nxt) begin
        mark_word_r <= word_s1_r;
        mark_bit_r  <= earliest_window;
      end
    end
  end

  // ===========================================================================
  // Stage 2: Manchester pair windows
  // ===========================================================================

  // Pair i is decided on the five samples from m + 1 + 4i, two pairs a word.
  // In the cycle of found_r the older word of the span is the mark word.
  word_t samples_s2_r;

  always_ff @(posedge i_clk) begin
    samples_s2_r <= samples_s1_r;
  end

  sample_t [2*LANES-1:0] span;
  assign span = {samples_s1_r, samples_s2_r};

  logic [LANE_W:0] first_lane;
  logic [PAIR_LANE_W-1:0] pair_lane;
  logic [PAIR_LANE_W-1:0] pair_lane_r;
  logic collecting_r;
  logic [FIELD_COUNT_W-1:0] count_r;

  assign first_lane = (LANE_W + 1)'({mark_bit_r, i_parity}) + (LANE_W + 1)'(1);
  assign pair_lane  = found_r ? first_lane[PAIR_LANE_W-1:0] : pair_lane_r;

  // The mark word holds both pairs of its span only when the first one starts
  // in its lanes 0 to 3, and neither when it starts in the next word
  logic take_first;
  logic take_second;

  always_comb begin
    take_first  = 1'b0;
    take_second = 1'b0;
    if (found_r) begin
      take_first  = (first_lane < (LANE_W + 1)'(BITS_PER_WORD));
      take_second = (first_lane < (LANE_W + 1)'(LANES));
    end else if (collecting_r) begin
      take_first  = (count_r < FIELD_COUNT_W'(FIELD_BITS));
      take_second = (count_r < FIELD_COUNT_W'(FIELD_BITS - 1));
    end
  end

  logic [FIELD_COUNT_W-1:0] count_nxt;

  always_comb begin
    count_nxt = found_r ? '0 : count_r;
    if (take_first) count_nxt = count_nxt + FIELD_COUNT_W'(1);
    if (take_second) count_nxt = count_nxt + FIELD_COUNT_W'(1);
  end

  pair_span_t pair_span;

  always_comb begin
    for (int i = 0; i < PAIR_SPAN; i++) begin
      pair_span[i] = span[int'(pair_lane)+i];
    end
  end

  pair_span_t pair_span_r;
  logic first_pair_r;
  logic take_first_r;
  logic take_second_r;
  logic fields_last_r;

  always_ff @(posedge i_clk) begin
    pair_span_r <= pair_span;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      collecting_r  <= 1'b0;
      first_pair_r  <= 1'b0;
      pair_lane_r   <= '0;
      count_r       <= '0;
      take_first_r  <= 1'b0;
      take_second_r <= 1'b0;
      fields_last_r <= 1'b0;
    end else begin
      first_pair_r  <= found_r;
      pair_lane_r   <= pair_lane;
      count_r       <= count_nxt;
      take_first_r  <= take_first;
      take_second_r <= take_second;
      fields_last_r <= collecting_r && (count_nxt == FIELD_COUNT_W'(FIELD_BITS));
      if (found_r) begin
        collecting_r <= 1'b1;
      end else if (count_nxt == FIELD_COUNT_W'(FIELD_BITS)) begin
        collecting_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stage 3: pair phase and Manchester decisions
  // ===========================================================================

  pair_window_t first_window;
  pair_window_t second_window;

  assign first_window  = pair_span_r[PAIR_SAMPLES-1:0];
  assign second_window = pair_span_r[PAIR_SPAN-1:BITS_PER_WORD];

  phase_map_t  first_step;
  phase_map_t  second_step;
  phase_bits_t first_bits;
  phase_bits_t second_bits;

  assign first_step  = pair_step(first_window);
  assign second_step = pair_step(second_window);
  assign first_bits  = pair_bits(first_window);
  assign second_bits = pair_bits(second_window);

  pair_phase_e phase_r;
  pair_phase_e phase_in;
  pair_phase_e phase_mid;
  pair_phase_e phase_out;

  // Every wedge starts its pairs at the phase of the preamble parity
  assign phase_in  = first_pair_r ? PAIR_NOMINAL : phase_r;
  assign phase_mid = take_first_r ? first_step[phase_in] : phase_in;
  assign phase_out = take_second_r ? second_step[phase_mid] : phase_mid;

  logic first_bit;
  logic second_bit;

  assign first_bit  = first_bits[phase_mid];
  assign second_bit = second_bits[phase_out];

  logic [FIELD_BITS-1:0] fields_nxt;
  logic [FIELD_BITS-1:0] fields_r;
  logic fields_valid_r;

  always_comb begin
    fields_nxt = fields_r;
    if (take_first_r) fields_nxt = {fields_nxt[FIELD_BITS-2:0], first_bit};
    if (take_second_r) fields_nxt = {fields_nxt[FIELD_BITS-2:0], second_bit};
  end

  always_ff @(posedge i_clk) begin
    fields_r <= fields_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= PAIR_NOMINAL;
      fields_valid_r <= 1'b0;
    end else begin
      phase_r        <= phase_out;
      fields_valid_r <= fields_last_r;
    end
  end

  assign o_found        = found_r;
  assign o_missed       = missed_r;
  assign o_mark_word    = mark_word_r;
  assign o_mark_bit     = mark_bit_r;
  assign o_fields_valid = fields_valid_r;
  assign o_fields       = fields_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_parity_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r && (i_word_idx >= word_idx_t'(SEARCH_FIRST_WORD)) |-> i_parity_valid);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(found_r && missed_r));

  a_pairs_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      collecting_r && take_second |-> take_first);

  a_no_start_while_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !live_r && !collecting_r);

  a_phase_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r != PAIR_PHASE_UNUSED);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FIELD_COUNT_W'(FIELD_BITS));

  a_fields_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fields_valid_r |=> !fields_valid_r);

endmodule
