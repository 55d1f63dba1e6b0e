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

  typedef logic [NIBBLE_W-1:0] nibble_count_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef sample_t [BITS_PER_WORD-1:0] chosen_word_t;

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
  chosen_word_t chosen;

  always_comb begin
    for (int bit_idx = 0; bit_idx < BITS_PER_WORD; bit_idx++) begin
      for (int age = 0; age < HISTORY_WORDS; age++) begin
        stream[(HISTORY_WORDS-1-age)*BITS_PER_WORD+bit_idx] =
            sign_history_r[age][2*bit_idx+int'(i_parity)];
      end
      stream[HISTORY_WORDS*BITS_PER_WORD+bit_idx] = signs[2*bit_idx+int'(i_parity)];
      chosen[bit_idx] = sample_t'(i_word[2*bit_idx+int'(i_parity)]);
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
  chosen_word_t chosen_s1_r;
  logic search_s1_r;
  logic last_s1_r;
  logic gate_s1_r;
  word_idx_t word_s1_r;
  logic live_r;

  always_ff @(posedge i_clk) begin
    nibble_counts_r <= nibble_counts;
    chosen_s1_r     <= chosen;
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
  // Stage 2: Manchester pairs
  // ===========================================================================

  chosen_word_t chosen_s2_r;
  sample_t previous_last_r;

  always_ff @(posedge i_clk) begin
    chosen_s2_r     <= chosen_s1_r;
    previous_last_r <= chosen_s2_r[BITS_PER_WORD-1];
  end

  // Pairs start on odd stream bits when the mark ends on an even one
  logic collecting_r;
  logic odd_start_r;
  logic [FIELD_COUNT_W-1:0] count_r;
  logic [FIELD_BITS-1:0] fields_r;
  logic fields_valid_r;

  logic odd_start;
  logic take_first;
  logic take_second;
  logic first_bit;
  logic second_bit;

  assign odd_start = found_r ? !mark_bit_r[0] : odd_start_r;

  always_comb begin
    if (odd_start) begin
      first_bit  = $signed(previous_last_r) > $signed(chosen_s2_r[0]);
      second_bit = $signed(chosen_s2_r[1]) > $signed(chosen_s2_r[2]);
    end else begin
      first_bit  = $signed(chosen_s2_r[0]) > $signed(chosen_s2_r[1]);
      second_bit = $signed(chosen_s2_r[2]) > $signed(chosen_s2_r[3]);
    end
  end

  // The mark word itself holds a pair only when the mark ends on bit 0 or 1
  always_comb begin
    take_first  = 1'b0;
    take_second = 1'b0;
    if (found_r) begin
      take_second = (mark_bit_r < MARK_BIT_W'(2));
    end else if (collecting_r) begin
      take_first  = (count_r < FIELD_COUNT_W'(FIELD_BITS));
      take_second = (count_r < FIELD_COUNT_W'(FIELD_BITS - 1));
    end
  end

  logic [FIELD_COUNT_W-1:0] count_nxt;
  logic [FIELD_BITS-1:0] fields_nxt;

  always_comb begin
    fields_nxt = fields_r;
    count_nxt  = count_r;
    if (found_r) begin
      count_nxt = '0;
    end
    if (take_first) begin
      fields_nxt = {fields_nxt[FIELD_BITS-2:0], first_bit};
      count_nxt  = count_nxt + FIELD_COUNT_W'(1);
    end
    if (take_second) begin
      fields_nxt = {fields_nxt[FIELD_BITS-2:0], second_bit};
      count_nxt  = count_nxt + FIELD_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      collecting_r   <= 1'b0;
      odd_start_r    <= 1'b0;
      count_r        <= '0;
      fields_valid_r <= 1'b0;
    end else begin
      odd_start_r    <= odd_start;
      count_r        <= count_nxt;
      fields_valid_r <= collecting_r && (count_nxt == FIELD_COUNT_W'(FIELD_BITS));
      if (found_r) begin
        collecting_r <= 1'b1;
      end else if (count_nxt == FIELD_COUNT_W'(FIELD_BITS)) begin
        collecting_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fields_r <= fields_nxt;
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

  a_no_start_while_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !live_r && !collecting_r);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FIELD_COUNT_W'(FIELD_BITS));

  a_fields_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fields_valid_r |=> !fields_valid_r);

endmodule
