// =============================================================================
// flw_eq.sv : FIR equalizer, slicer, error sums and statistics
// =============================================================================

module flw_eq
  import flw_pkg::*;
  import flw_eq_pkg::*;
#(
    parameter eq_set_t TAPS_RESET   = '0,
    parameter target_t TARGET_RESET = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Words and control
    input itr_word_t  i_word,
    input eq_set_t    i_bank_taps,
    input target_t    i_bank_target,
    input logic       i_load_taps,
    input logic       i_load_target,
    input logic       i_lms_en,
    input eq_cfg_t    i_cfg,
    input logic       i_hold,
    input logic       i_avg_hold,
    input data_mark_t i_data_mark,

    // Equalized words and loop errors
    output eq_word_t                         o_word,
    output timing_feedback_t                 o_feedback,
    output logic                             o_err_valid,
    output logic signed      [ERR_SUM_W-1:0] o_base_err,
    output logic signed      [ERR_SUM_W-1:0] o_gain_err,

    // Coefficients and statistics
    output eq_set_t             o_taps,
    output target_t             o_target,
    output target_t             o_capture_target,
    output logic    [MSE_W-1:0] o_mse,
    output logic                o_mse_valid,
    output target_t             o_target_snap,
    output logic                o_set_changed
);

  localparam int unsigned GROUPS = FIR_TAPS / GROUP;
  localparam int unsigned HISTORY = 3 * LANES;
  localparam int unsigned PATTERNS_DFE = 4;
  localparam int signed FULL_MAX = (1 <<< (EQ_FULL_W - 1)) - 1;
  localparam int signed FULL_MIN = -(1 <<< (EQ_FULL_W - 1));
  localparam int signed OUT_MAX = (1 <<< (EQ_W - 1)) - 1;
  localparam int signed OUT_MIN = -(1 <<< (EQ_W - 1));
  localparam int signed ERR_MAX = (1 <<< (ERR_SUM_W - 1)) - 1;
  localparam int signed ERR_MIN = -(1 <<< (ERR_SUM_W - 1));
  localparam int signed UNIT_FULL = 4 * EQ_UNIT;

  typedef logic signed [EQ_FULL_W-1:0] full_t;

  function automatic logic signed [ERR_SUM_W-1:0] clamp_err(input int value);
    if (value > ERR_MAX) begin
      return ERR_SUM_W'(ERR_MAX);
    end else if (value < ERR_MIN) begin
      return ERR_SUM_W'(ERR_MIN);
    end
    return ERR_SUM_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Input words, current and two before
  // ---------------------------------------------------------------------------

  logic [LANES-1:0][ITR_W-1:0] word_r[3];
  logic input_valid_r;
  logic signed [ITR_W-1:0] history[HISTORY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r <= 1'b0;
      for (int w = 0; w < 3; w++) begin
        word_r[w] <= '0;
      end
    end else begin
      input_valid_r <= i_word.valid;
      if (i_word.valid) begin
        word_r[0] <= i_word.sample;
        word_r[1] <= word_r[0];
        word_r[2] <= word_r[1];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      history[k]         = $signed(word_r[2][k]);
      history[LANES+k]   = $signed(word_r[1][k]);
      history[2*LANES+k] = $signed(word_r[0][k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Target of each word along the pipeline
  // ---------------------------------------------------------------------------

  // Stage k holds the target of the word sampled k edges earlier, so the
  // slicer and the capture side see that word's target
  localparam int unsigned SLICE_STAGE = 2;
  localparam int unsigned CAPTURE_STAGE = 5;
  localparam int unsigned MARK_STAGE = 6;

  target_t target_r[1:MARK_STAGE];

  always_ff @(posedge i_clk) begin
    target_r[1] <= o_target;
    for (int s = 2; s <= MARK_STAGE; s++) begin
      target_r[s] <= target_r[s-1];
    end
  end

  assign o_capture_target = target_r[CAPTURE_STAGE];

  // ---------------------------------------------------------------------------
  // FIR: groups of four products, then the sum
  // ---------------------------------------------------------------------------

  logic signed [PARTIAL_W-1:0] partial_r[LANES][GROUPS];
  logic partial_valid_r;
  full_t full_r[LANES];
  logic full_valid_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      for (int g = 0; g < GROUPS; g++) begin
        logic signed [PARTIAL_W-1:0] sum;
        sum = '0;
        for (int i = g * GROUP; i < (g + 1) * GROUP; i++) begin
          logic signed [2*TAP_W-1:0] product;
          product = $signed(o_taps.tap[i]) * history[2*LANES+k-i];
          sum = sum + PARTIAL_W'(product);
        end
        partial_r[k][g] <= sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [FIR_SUM_W-1:0] sum;
      logic signed [FIR_SUM_W-7:0] scaled;
      sum = FIR_SUM_W'(32);
      for (int g = 0; g < GROUPS; g++) begin
        sum = sum + FIR_SUM_W'(partial_r[k][g]);
      end
      scaled = (FIR_SUM_W - 6)'(sum >>> 6);
      if (scaled > (FIR_SUM_W - 6)'(FULL_MAX)) begin
        full_r[k] <= full_t'(FULL_MAX);
      end else if (scaled < (FIR_SUM_W - 6)'(FULL_MIN)) begin
        full_r[k] <= full_t'(FULL_MIN);
      end else begin
        full_r[k] <= full_t'(scaled);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partial_valid_r <= 1'b0;
      full_valid_r    <= 1'b0;
    end else begin
      partial_valid_r <= input_valid_r;
      full_valid_r    <= partial_valid_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Quantization and slicer thresholds
  // ---------------------------------------------------------------------------

  full_t g1;
  full_t g2;
  full_t threshold[PATTERNS_DFE];
  full_t level_r[2*PATTERNS_DFE];
  full_t sample_r[LANES];
  logic [EQ_W-1:0] quantized_r[LANES];
  logic [PATTERNS_DFE-1:0] above_r[LANES];
  logic slice_valid_r;

  assign g1 = full_t'($signed(target_r[SLICE_STAGE].g1));
  assign g2 = full_t'($signed(target_r[SLICE_STAGE].g2));

  // Pattern index is {b[n-1], b[n-2]}
  always_comb begin
    for (int p = 0; p < PATTERNS_DFE; p++) begin
      threshold[p] = (p[1] ? g1 : -g1) + (p[0] ? g2 : -g2);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [EQ_FULL_W-2:0] quarter;
      quarter = (EQ_FULL_W - 1)'((EQ_FULL_W + 1)'(full_r[k]) + (EQ_FULL_W + 1)'(2) >>> 2);
      sample_r[k] <= full_r[k];
      if (quarter > (EQ_FULL_W - 1)'(OUT_MAX)) begin
        quantized_r[k] <= EQ_W'(OUT_MAX);
      end else if (quarter < (EQ_FULL_W - 1)'(OUT_MIN)) begin
        quantized_r[k] <= EQ_W'(OUT_MIN);
      end else begin
        quantized_r[k] <= EQ_W'(quarter);
      end
      for (int p = 0; p < PATTERNS_DFE; p++) begin
        above_r[k][p] <= full_r[k] >= threshold[p];
      end
    end
  end

  // Ideal value of each pattern {b[n], b[n-1], b[n-2]}, so that the decision
  // chain ends in a select rather than an adder
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PATTERNS_DFE; p++) begin
      level_r[p]              <= threshold[p] - full_t'(UNIT_FULL);
      level_r[PATTERNS_DFE+p] <= threshold[p] + full_t'(UNIT_FULL);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_valid_r <= 1'b0;
    end else begin
      slice_valid_r <= full_valid_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision chain and ideal values
  // ---------------------------------------------------------------------------

  logic [1:0] past_r;
  logic [LANES-1:0] decided;
  logic [LANES+1:0] decision;
  full_t ideal[LANES];

  // Pattern index of each lane is the two decisions before it
  always_comb begin
    logic [1:0] state;
    state = past_r;
    for (int k = 0; k < LANES; k++) begin
      decided[k] = above_r[k][state];
      state = {decided[k], state[1]};
    end
  end

  assign decision = {decided, past_r};

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      ideal[k] = level_r[decision[k+:3]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_r           <= '0;
      o_word.valid     <= 1'b0;
      o_feedback.valid <= 1'b0;
    end else begin
      o_word.valid     <= slice_valid_r;
      o_feedback.valid <= slice_valid_r;
      if (slice_valid_r) begin
        past_r <= decision[LANES+1:LANES];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      o_word.sample[k]     <= quantized_r[k];
      o_word.decision[k]   <= decision[k+2];
      o_feedback.sample[k] <= sample_r[k];
      o_feedback.ideal[k]  <= ideal[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Error sums toward the front end
  // ---------------------------------------------------------------------------

  logic signed [ERROR_W-1:0] error_r[LANES];
  logic signed [1:0] polarity_r[LANES];
  logic error_valid_r;
  logic [2*SQUARE_MAG_W-1:0] lane_square_r[LANES];
  logic lane_square_valid_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      error_r[k] <= ERROR_W'($signed(
          o_feedback.sample[k]
      )) - ERROR_W'($signed(
          o_feedback.ideal[k]
      ));
      if ($signed(o_feedback.ideal[k]) > 0) begin
        polarity_r[k] <= 2'sd1;
      end else if ($signed(o_feedback.ideal[k]) < 0) begin
        polarity_r[k] <= -2'sd1;
      end else begin
        polarity_r[k] <= 2'sd0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    int base;
    int gain;
    base = 0;
    gain = 0;
    for (int k = 0; k < LANES; k++) begin
      logic [ERROR_W-2:0] magnitude;
      logic [SQUARE_MAG_W-1:0] clipped;
      magnitude = (ERROR_W - 1)'(error_r[k] < 0 ? -error_r[k] : error_r[k]);
      clipped = (magnitude > (ERROR_W - 1)'(SQUARE_CLIP)) ? SQUARE_MAG_W'(SQUARE_CLIP)
              : SQUARE_MAG_W'(magnitude);
      base = base + int'(error_r[k]);
      gain = gain + int'(polarity_r[k]) * int'(error_r[k]);
      lane_square_r[k] <= clipped * clipped;
    end
    o_base_err <= clamp_err(base);
    o_gain_err <= clamp_err(gain);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r       <= 1'b0;
      o_err_valid         <= 1'b0;
      lane_square_valid_r <= 1'b0;
    end else begin
      error_valid_r       <= o_feedback.valid;
      o_err_valid         <= error_valid_r;
      lane_square_valid_r <= error_valid_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Squared-error sum of the data field and target snapshot
  // ---------------------------------------------------------------------------

  logic [2*SQUARE_MAG_W-1:0] prev_square_r[LANES];
  logic [SQUARE_W-1:0] data_square_r;
  logic mark_emit_r;
  logic mark_first_r;
  logic mark_last_r;
  target_t snap_r;
  logic [MSE_W-1:0] mse_r;
  logic [MSE_W-1:0] mse_sum;

  // Data word: lanes from the offset up of the word before, lanes below it of this one
  always_ff @(posedge i_clk) begin
    logic [SQUARE_W-1:0] square;
    square = '0;
    for (int k = 0; k < LANES; k++) begin
      if (k >= int'(i_data_mark.offset)) begin
        square = square + SQUARE_W'(prev_square_r[k]);
      end else begin
        square = square + SQUARE_W'(lane_square_r[k]);
      end
    end
    data_square_r <= square;
    if (lane_square_valid_r) begin
      prev_square_r <= lane_square_r;
    end
    if (i_data_mark.last) begin
      snap_r <= target_r[MARK_STAGE];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_emit_r  <= 1'b0;
      mark_first_r <= 1'b0;
      mark_last_r  <= 1'b0;
    end else begin
      mark_emit_r  <= lane_square_valid_r && i_data_mark.emit;
      mark_first_r <= i_data_mark.first;
      mark_last_r  <= i_data_mark.last;
    end
  end

  // A full data field stays below 2^30, so the sum needs no saturation
  assign mse_sum = (mark_first_r ? '0 : mse_r) + MSE_W'(data_square_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mse_r         <= '0;
      o_mse         <= '0;
      o_mse_valid   <= 1'b0;
      o_target_snap <= '0;
    end else begin
      o_mse_valid <= 1'b0;
      if (mark_emit_r) begin
        mse_r <= mse_sum;
        if (mark_last_r) begin
          o_mse         <= mse_sum;
          o_mse_valid   <= 1'b1;
          o_target_snap <= snap_r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adaptation
  // ---------------------------------------------------------------------------

  logic [2*LANES-1:0][ITR_W-1:0] window;

  assign window = {word_r[0], word_r[1]};

  flw_eq_lms #(
      .TAPS_RESET  (TAPS_RESET),
      .TARGET_RESET(TARGET_RESET)
  ) u_lms (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sample     (i_word.valid),
      .i_window     (window),
      .i_decision   (o_word.decision),
      .i_error      (error_r[GRAD_LANE]),
      .i_mark_valid (lane_square_valid_r),
      .i_mark_emit  (i_data_mark.emit),
      .i_mark_erased(i_data_mark.erased),
      .i_lms_en     (i_lms_en),
      .i_cfg        (i_cfg),
      .i_hold       (i_hold),
      .i_avg_hold   (i_avg_hold),
      .i_bank_taps  (i_bank_taps),
      .i_bank_target(i_bank_target),
      .i_load_taps  (i_load_taps),
      .i_load_target(i_load_target),
      .o_taps       (o_taps),
      .o_target     (o_target),
      .o_changed    (o_set_changed)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_feedback_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_feedback.valid == o_word.valid);

  a_mark_with_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_mark.emit |-> lane_square_valid_r);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_word.valid));

  a_ideal_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_feedback.valid |-> ($signed(
      o_feedback.ideal[0]
  ) <= 288) && ($signed(
      o_feedback.ideal[0]
  ) >= -288));

endmodule
