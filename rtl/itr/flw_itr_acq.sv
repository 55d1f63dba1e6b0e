// =============================================================================
// flw_itr_acq.sv : preamble tone DFT on the front-end samples
// =============================================================================

module flw_itr_acq
  import flw_pkg::*;
  import flw_itr_pkg::*;
  import flw_farrow_pkg::*;
#(
    parameter logic [FREQ_W-1:0] FREQ_RESET = FREQ_W'(1) << (FREQ_W - 1)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_start,
    input  logic                               i_stop,
    input  logic        [FREQ_W-1:0]           i_freq,
    input  logic        [       7:0]           i_skip,
    input  logic                               i_short,
    input  logic        [ LANES-1:0][FE_W-1:0] i_sample,
    input  logic                               i_valid,
    output logic                               o_done,
    output logic                               o_early,
    output logic                               o_refine,
    output logic signed [TERR_W-1:0]           o_error_1,
    output logic signed [TERR_W-1:0]           o_error_2,
    output logic signed [TERR_W-1:0]           o_error_4,
    output logic signed [TERR_W-1:0]           o_error_5
);

  localparam int unsigned WINDOWS = 5;
  localparam int unsigned STEP_COUNT_W = 5;
  localparam int unsigned REMAINDER_W = FREQ_W + 1;
  localparam int unsigned INDEX_IN_W = TONE_INDEX_W + 1;
  localparam int unsigned PART_W = PRODUCT_W + 3;
  localparam int unsigned KAPPA_HOLD = 1 << (KAPPA_INT_W - 1);

  typedef logic [KAPPA_W-1:0] kappa_t;
  typedef logic [KAPPA_INT_W-1:0] bits_t;
  typedef logic signed [KERNEL_W-1:0] kernel_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [DFT_SUM_W-1:0] sum_t;

  // ===========================================================================
  // Reciprocal of the zone frequency
  // ===========================================================================

  // Restoring division of 2^42 by ZONE_FREQ, one quotient bit per cycle. It
  // restarts whenever i_freq changes and keeps the last result until the new
  // one is complete. Reset loads the reciprocal of the reset zone's frequency,
  // so that an acquisition can start right after reset.
  localparam int unsigned RECIP_SHIFT = RECIP_FRAC + PH_FRAC;
  localparam logic [RECIP_W-1:0] RECIP_RESET = RECIP_W'((64'd1 << RECIP_SHIFT) / 64'(FREQ_RESET));

  logic [FREQ_W-1:0] divisor_r;
  logic [REMAINDER_W-1:0] remainder_r;
  logic [RECIP_W-2:0] quotient_r;
  logic [STEP_COUNT_W-1:0] steps_left_r;
  logic [RECIP_W-1:0] recip_r;
  logic recip_ready_r;
  logic [REMAINDER_W-1:0] remainder_shifted;
  logic quotient_bit;

  assign remainder_shifted = remainder_r << 1;
  assign quotient_bit = (remainder_shifted >= REMAINDER_W'(divisor_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      divisor_r     <= FREQ_RESET;
      remainder_r   <= '0;
      quotient_r    <= '0;
      steps_left_r  <= '0;
      recip_r       <= RECIP_RESET;
      recip_ready_r <= 1'b1;
    end else if (i_freq != divisor_r) begin
      divisor_r     <= i_freq;
      remainder_r   <= REMAINDER_W'(1) << RECIP_W;
      quotient_r    <= '0;
      steps_left_r  <= STEP_COUNT_W'(RECIP_W);
      recip_ready_r <= 1'b0;
    end else if (steps_left_r != '0) begin
      remainder_r <= quotient_bit ? remainder_shifted - REMAINDER_W'(divisor_r) : remainder_shifted;
      quotient_r <= {quotient_r[RECIP_W-3:0], quotient_bit};
      steps_left_r <= steps_left_r - 1'b1;
      if (steps_left_r == STEP_COUNT_W'(1)) begin
        recip_r       <= {quotient_r, quotient_bit};
        recip_ready_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Tone kernel phase
  // ===========================================================================

  // Phase of every sample in bits since the first sample of the entry word
  kappa_t offset_r[TABLE_N];
  kappa_t kappa_r;
  kappa_t kappa_base;
  kappa_t kappa_lane[TABLE_N];
  logic armed_r;
  logic armed;

  logic offset_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TABLE_N; k++) begin
        offset_r[k] <= KAPPA_W'(k) * KAPPA_W'(RECIP_RESET);
      end
      offset_ready_r <= 1'b1;
    end else begin
      for (int k = 0; k < TABLE_N; k++) begin
        offset_r[k] <= KAPPA_W'(k) * KAPPA_W'(recip_r);
      end
      offset_ready_r <= recip_ready_r && (i_freq == divisor_r);
    end
  end

  // An acquisition that starts before the new reciprocal has reached the
  // lane offsets runs with the old one and is reported
  assign o_early = i_start && !offset_ready_r;

  assign kappa_base = i_start ? '0 : kappa_r;
  assign armed = i_start || (armed_r && !i_stop);

  always_comb begin
    for (int k = 0; k < TABLE_N; k++) begin
      kappa_lane[k] = kappa_base + offset_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kappa_r <= '0;
      armed_r <= 1'b0;
    end else begin
      armed_r <= armed;
      if (kappa_base[KAPPA_W-1-:KAPPA_INT_W] < bits_t'(KAPPA_HOLD)) begin
        kappa_r <= kappa_lane[LANES];
      end
    end
  end

  // ===========================================================================
  // Stage 1: window and table index of each lane
  // ===========================================================================

  bits_t window_1_start;
  bits_t window_1_end;
  bits_t window_2_start;
  bits_t window_2_end;
  bits_t window_3_start;
  bits_t window_3_end;
  bits_t window_4_start;
  bits_t window_4_end;
  bits_t window_5_start;
  bits_t window_5_end;

  // A resync field of 64 bits, placed within a few bits of the entry, has
  // room only for short windows that end well before the resync mark
  logic  short_r;
  logic  short_span;
  bits_t span;
  bits_t length;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_r <= 1'b0;
    end else if (i_start) begin
      short_r <= i_short;
    end
  end

  assign short_span     = i_start ? i_short : short_r;
  assign span           = short_span ? bits_t'(RESYNC_SPAN) : bits_t'(ACQ_SPAN);
  assign length         = short_span ? bits_t'(RESYNC_LEN) : bits_t'(ACQ_LEN);
  assign window_1_start = bits_t'(i_skip);
  assign window_1_end   = bits_t'(i_skip) + length;
  assign window_2_start = bits_t'(i_skip) + span;
  assign window_2_end   = bits_t'(i_skip) + span + length;
  assign window_3_start = bits_t'(i_skip) + bits_t'(ACQ_GAP);
  assign window_3_end   = bits_t'(i_skip) + bits_t'(ACQ_GAP + ACQ_GAP_LEN);
  assign window_4_start = bits_t'(i_skip) + bits_t'(ACQ_FILL);
  assign window_4_end   = bits_t'(i_skip) + bits_t'(ACQ_FILL + ACQ_FILL_LEN);
  assign window_5_start = bits_t'(i_skip) + bits_t'(ACQ_TAIL);
  assign window_5_end   = bits_t'(i_skip) + bits_t'(ACQ_TAIL + ACQ_TAIL_LEN);

  bits_t first_whole;
  bits_t next_whole;

  assign first_whole = kappa_lane[0][KAPPA_W-1-:KAPPA_INT_W];
  assign next_whole  = kappa_lane[LANES][KAPPA_W-1-:KAPPA_INT_W];

  acq_window_e [LANES-1:0] window_1_r;
  logic [LANES-1:0][INDEX_IN_W-1:0] index_1_r;
  logic [LANES-1:0][FE_W-1:0] sample_1_r;
  logic [WINDOWS-1:0] last_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_1_r <= '{default: WIN_NONE};
      last_1_r   <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        bits_t whole;
        whole = kappa_lane[k][KAPPA_W-1-:KAPPA_INT_W];
        if (!armed) begin
          window_1_r[k] <= WIN_NONE;
        end else if ((whole >= window_1_start) && (whole < window_1_end)) begin
          window_1_r[k] <= WIN_1;
        end else if ((whole >= window_2_start) && (whole < window_2_end)) begin
          window_1_r[k] <= WIN_2;
        end else if (!short_span && (whole >= window_3_start) && (whole < window_3_end)) begin
          window_1_r[k] <= WIN_3;
        end else if (!short_span && (whole >= window_4_start) && (whole < window_4_end)) begin
          window_1_r[k] <= WIN_4;
        end else if (!short_span && (whole >= window_5_start) && (whole < window_5_end)) begin
          window_1_r[k] <= WIN_5;
        end else begin
          window_1_r[k] <= WIN_NONE;
        end
      end
      last_1_r[0] <= armed && (first_whole < window_1_end) && (next_whole >= window_1_end);
      last_1_r[1] <= armed && (first_whole < window_2_end) && (next_whole >= window_2_end);
      last_1_r[2] <= armed && !short_span && (first_whole < window_3_end)
                   && (next_whole >= window_3_end);
      last_1_r[3] <= armed && !short_span && (first_whole < window_4_end)
                   && (next_whole >= window_4_end);
      last_1_r[4] <= armed && !short_span && (first_whole < window_5_end)
                   && (next_whole >= window_5_end);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      index_1_r[k]  <= kappa_lane[k][RECIP_FRAC+1-:INDEX_IN_W];
      sample_1_r[k] <= i_valid ? i_sample[k] : '0;
    end
  end

  // ===========================================================================
  // Stage 2: kernel weights cos and -sin from the quarter-wave table
  // ===========================================================================

  function automatic kernel_t sine_entry(input logic [TONE_INDEX_W-3:0] step, input logic mirror);
    return mirror ? kernel_t'(TONE_SINE[TONE_QUARTER-int'(step)]) : kernel_t'(TONE_SINE[int'(step)]);
  endfunction

  acq_window_e [LANES-1:0] window_2_r;
  kernel_t [LANES-1:0] real_weight_2_r;
  kernel_t [LANES-1:0] imag_weight_2_r;
  logic [LANES-1:0][FE_W-1:0] sample_2_r;
  logic [WINDOWS-1:0] last_2_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic [TONE_INDEX_W-1:0] index;
      logic [TONE_INDEX_W-3:0] step;
      index = index_1_r[k][INDEX_IN_W-1:1] + TONE_INDEX_W'(index_1_r[k][0]);
      step  = index[TONE_INDEX_W-3:0];
      case (index[TONE_INDEX_W-1-:2])
        2'd0: begin
          real_weight_2_r[k] <= sine_entry(step, 1'b1);
          imag_weight_2_r[k] <= -sine_entry(step, 1'b0);
        end
        2'd1: begin
          real_weight_2_r[k] <= -sine_entry(step, 1'b0);
          imag_weight_2_r[k] <= -sine_entry(step, 1'b1);
        end
        2'd2: begin
          real_weight_2_r[k] <= -sine_entry(step, 1'b1);
          imag_weight_2_r[k] <= sine_entry(step, 1'b0);
        end
        default: begin
          real_weight_2_r[k] <= sine_entry(step, 1'b0);
          imag_weight_2_r[k] <= sine_entry(step, 1'b1);
        end
      endcase
    end
    sample_2_r <= sample_1_r;
  end

  // ===========================================================================
  // Stage 3: products
  // ===========================================================================

  acq_window_e [LANES-1:0] window_3_r;
  product_t [LANES-1:0] real_product_3_r;
  product_t [LANES-1:0] imag_product_3_r;
  logic [WINDOWS-1:0] last_3_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      real_product_3_r[k] <= $signed(sample_2_r[k]) * real_weight_2_r[k];
      imag_product_3_r[k] <= $signed(sample_2_r[k]) * imag_weight_2_r[k];
    end
  end

  // ===========================================================================
  // Stage 4: lane sums per window, in two halves of four lanes
  // ===========================================================================

  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_LANES = LANES / HALVES;

  part_t real_half_4_r[WINDOWS][HALVES];
  part_t imag_half_4_r[WINDOWS][HALVES];
  logic [WINDOWS-1:0] last_4_r;

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      for (int h = 0; h < HALVES; h++) begin
        part_t real_half;
        part_t imag_half;
        real_half = '0;
        imag_half = '0;
        for (int k = h * HALF_LANES; k < (h + 1) * HALF_LANES; k++) begin
          if (int'(window_3_r[k]) == w + 1) begin
            real_half = real_half + PART_W'(real_product_3_r[k]);
            imag_half = imag_half + PART_W'(imag_product_3_r[k]);
          end
        end
        real_half_4_r[w][h] <= real_half;
        imag_half_4_r[w][h] <= imag_half;
      end
    end
  end

  // ===========================================================================
  // Stage 5: lane sums per window
  // ===========================================================================

  part_t real_part_5_r[WINDOWS];
  part_t imag_part_5_r[WINDOWS];
  logic [WINDOWS-1:0] last_5_r;

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      real_part_5_r[w] <= real_half_4_r[w][0] + real_half_4_r[w][1];
      imag_part_5_r[w] <= imag_half_4_r[w][0] + imag_half_4_r[w][1];
    end
  end

  // Window tags are cleared at an entry, so no sample of an earlier
  // acquisition still in the pipeline reaches the new sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      window_2_r <= '{default: WIN_NONE};
      window_3_r <= '{default: WIN_NONE};
      last_2_r   <= '0;
      last_3_r   <= '0;
      last_4_r   <= '0;
      last_5_r   <= '0;
    end else begin
      window_2_r <= window_1_r;
      window_3_r <= window_2_r;
      last_2_r   <= last_1_r;
      last_3_r   <= last_2_r;
      last_4_r   <= last_3_r;
      last_5_r   <= last_4_r;
    end
  end

  // ===========================================================================
  // Stage 6: window sums
  // ===========================================================================

  sum_t real_sum_r[WINDOWS];
  sum_t imag_sum_r[WINDOWS];
  logic [WINDOWS-1:0] start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int w = 0; w < WINDOWS; w++) begin
        real_sum_r[w] <= '0;
        imag_sum_r[w] <= '0;
      end
      start_r <= '0;
    end else begin
      for (int w = 0; w < WINDOWS; w++) begin
        real_sum_r[w] <= real_sum_r[w] + DFT_SUM_W'(real_part_5_r[w]);
        imag_sum_r[w] <= imag_sum_r[w] + DFT_SUM_W'(imag_part_5_r[w]);
      end
      start_r <= last_5_r;
    end
  end

  // ===========================================================================
  // Phase of each window
  // ===========================================================================

  logic [2:0] done;
  logic signed [DFT_W-1:0] real_scaled[WINDOWS];
  logic signed [DFT_W-1:0] imag_scaled[WINDOWS];

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      real_scaled[w] = DFT_W'(real_sum_r[w] >>> DFT_SHIFT);
      imag_scaled[w] = DFT_W'(imag_sum_r[w] >>> DFT_SHIFT);
    end
  end

  // Window 3 ends long after window 1, so the first CORDIC serves both
  logic gap_start;
  logic signed [DFT_W-1:0] first_real;
  logic signed [DFT_W-1:0] first_imag;

  assign gap_start  = start_r[2];
  assign first_real = gap_start ? real_scaled[2] : real_scaled[0];
  assign first_imag = gap_start ? imag_scaled[2] : imag_scaled[0];

  flw_itr_cordic u_cordic_1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start_r[0] || gap_start),
      .i_real (first_real),
      .i_imag (first_imag),
      .o_done (done[0]),
      .o_error(o_error_1)
  );

  flw_itr_cordic u_cordic_2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start_r[1]),
      .i_real (real_scaled[1]),
      .i_imag (imag_scaled[1]),
      .o_done (done[1]),
      .o_error(o_error_2)
  );

  logic first_ready_r;
  logic gap_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      first_ready_r <= 1'b0;
      gap_pending_r <= 1'b0;
    end else begin
      if (done[0]) begin
        first_ready_r <= 1'b1;
      end
      if (gap_start) begin
        gap_pending_r <= 1'b1;
      end else if (done[0]) begin
        gap_pending_r <= 1'b0;
      end
    end
  end

  assign o_done   = done[1] && first_ready_r;
  assign o_refine = done[0] && gap_pending_r;

  // Windows 4 and 5 end at least 52 bits apart, so one CORDIC serves both,
  // and its results are held for the refinement
  logic tail_start;
  logic tail_pending_r;
  logic signed [DFT_W-1:0] fill_real;
  logic signed [DFT_W-1:0] fill_imag;
  logic signed [TERR_W-1:0] fill_error;

  assign tail_start = start_r[4];
  assign fill_real  = tail_start ? real_scaled[4] : real_scaled[3];
  assign fill_imag  = tail_start ? imag_scaled[4] : imag_scaled[3];

  flw_itr_cordic u_cordic_3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start_r[3] || tail_start),
      .i_real (fill_real),
      .i_imag (fill_imag),
      .o_done (done[2]),
      .o_error(fill_error)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      tail_pending_r <= 1'b0;
      o_error_4      <= '0;
      o_error_5      <= '0;
    end else begin
      if (tail_start) begin
        tail_pending_r <= 1'b1;
      end else if (done[2]) begin
        tail_pending_r <= 1'b0;
      end
      if (done[2] && tail_pending_r) begin
        o_error_5 <= fill_error;
      end else if (done[2]) begin
        o_error_4 <= fill_error;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_first_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done[1] |-> first_ready_r);

  a_window_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_1_r[1] |-> !last_1_r[0]);

  a_gap_after_window_2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_1_r[2] |-> !last_1_r[1]);

  a_cordic_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_start |-> first_ready_r && !start_r[0]);

  a_tail_cordic_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_start |-> !start_r[3]);

  a_tail_before_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_start |-> !tail_pending_r);

  a_offsets_follow_reciprocal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offset_ready_r |-> offset_r[1] == KAPPA_W'(recip_r));

  a_kernel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kappa_r[KAPPA_W-1-:KAPPA_INT_W] < bits_t'(KAPPA_HOLD + LANES));

endmodule
