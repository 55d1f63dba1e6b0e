// =============================================================================
// flw_det_train.sv : LMS trainer of the noise predictors
// =============================================================================

module flw_det_train
  import flw_pkg::*;
  import flw_det_pkg::*;
  import flw_det_train_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_start,
    input  logic           i_active,
    input  logic           i_done,
    input  train_cfg_t     i_cfg,
    input  target_t        i_target,
    input  train_field_t   i_field,
    input  predictor_set_t i_pred_active,
    input  logic           i_load,
    input  logic           i_taken,
    output logic           o_pending,
    output predictor_set_t o_set
);

  localparam int unsigned PATTERN_W = $clog2(PATTERNS);
  localparam int unsigned RUN_W = $clog2(TRAIN_RUN + 1);
  localparam int unsigned FINE_W = 12;  // fine error, 1/256 units
  localparam int unsigned FINE_SHIFT = 3;
  localparam int unsigned VAR_FRAC = 8;  // variance bits below the table unit
  localparam int unsigned VAR_W = TRAIN_VAR_W + VAR_FRAC;
  localparam int unsigned DIFF_W = IDEAL_W + 1;
  localparam int unsigned PROD_W = 2 * NOISE_SAMPLE_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned GRAD_W = FINE_W + NOISE_SAMPLE_W;
  localparam int unsigned SQUARE_W = 2 * WHITE_W;
  localparam int unsigned SQUARE_SHIFT = 11;
  localparam int unsigned TAP_ROUND_W = WTAP_W + 2;
  localparam int unsigned VAR_ROUND_W = VAR_W + 2;
  localparam int unsigned WHITE_MAX = 2 ** WHITE_W - 1;
  localparam int unsigned FLOOR_VAR = 2 ** TRAIN_EXP_FIRST;
  localparam int unsigned EXP_W = $clog2(TRAIN_EXPS);
  localparam int WTAP_MAX = 2 ** (WTAP_W - 1) - 1;
  localparam int WTAP_MIN = -WTAP_MAX - 1;
  localparam int FINE_MAX = 2 ** (FINE_W - 1) - 1;
  localparam int FINE_MIN = -FINE_MAX - 1;
  localparam longint VAR_MAX = longint'(TRAIN_VAR_MAX) <<< VAR_FRAC;

  typedef logic signed [NOISE_SAMPLE_W-1:0] noise_t;
  typedef logic signed [WTAP_W-1:0] wtap_t;
  typedef logic signed [FINE_W-1:0] fine_t;
  typedef logic signed [ERR_W-1:0] error_t;
  typedef logic [PATTERN_W-1:0] pattern_t;

  // ===========================================================================
  // Working set
  // ===========================================================================

  wtap_t tap1_r[PATTERNS];
  wtap_t tap2_r[PATTERNS];
  logic [VAR_W-1:0] var_r[PATTERNS];
  logic [NOISE_W-1:0] scale_r[PATTERNS];
  logic [NOISE_W-1:0] bias_r[PATTERNS];
  logic [PATTERNS-1:0] fresh_r;

  // ===========================================================================
  // Pass state
  // ===========================================================================

  logic [STEP_W-1:0] tap_step_r;
  logic [STEP_W-1:0] var_step_r;
  logic void_r;
  logic made_r;
  logic pending_r;
  logic write3;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      tap_step_r <= i_cfg.tap_step;
      var_step_r <= i_cfg.var_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      void_r    <= 1'b0;
      made_r    <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      if (i_start) begin
        void_r <= 1'b0;
        made_r <= 1'b0;
      end else begin
        if (i_load && i_active) begin
          void_r <= 1'b1;
        end
        if (write3) begin
          made_r <= 1'b1;
        end
      end
      if (i_load) begin
        pending_r <= 1'b0;
      end else if (i_done && made_r && !void_r) begin
        pending_r <= 1'b1;
      end else if (i_taken) begin
        pending_r <= 1'b0;
      end
    end
  end

  assign o_pending = pending_r && !i_active;

  // ===========================================================================
  // T1: noise sample, pattern and tap read
  // ===========================================================================

  logic [RUN_W-1:0] run_r;
  logic [2:0] history_r;  // b(k-1), b(k-2), b(k-3) in bits 0 to 2
  noise_t noise1_r;
  noise_t noise2_r;

  logic [RUN_W-1:0] run_before;
  logic trained;
  pattern_t pattern;
  noise_t noise;
  logic pattern_forward;
  logic [PRED_W-1:0] forward_tap1;
  logic [PRED_W-1:0] forward_tap2;
  logic [PRED_W-1:0] read_tap1;
  logic [PRED_W-1:0] read_tap2;

  function automatic logic signed [IDEAL_W-1:0] signed_term(logic bit_value,
                                                            logic signed [IDEAL_W-1:0] term);
    return bit_value ? term : -term;
  endfunction

  always_comb begin
    logic signed [IDEAL_W-1:0] ideal;
    logic signed [ DIFF_W-1:0] diff;
    run_before = i_field.first ? '0 : run_r;
    trained = i_field.valid && !i_field.erased && (run_before == RUN_W'(TRAIN_RUN));
    pattern = {i_field.value, history_r[0], history_r[1], history_r[2]};
    ideal = signed_term(i_field.value, IDEAL_W'(32)) +
        signed_term(history_r[0], IDEAL_W'($signed(i_target.g1))) +
        signed_term(history_r[1], IDEAL_W'($signed(i_target.g2)));
    diff = (DIFF_W'(i_field.sample) <<< 2) - DIFF_W'(ideal);
    if (int'(diff) > 127) begin
      noise = 8'sd127;
    end else if (int'(diff) < -128) begin
      noise = -8'sd128;
    end else begin
      noise = NOISE_SAMPLE_W'(diff);
    end
  end

  // The update written in this cycle is two bits older than the one whose
  // taps are read, so it is forwarded here
  always_comb begin
    read_tap1 = tap1_r[pattern][WTAP_W-1-:PRED_W];
    read_tap2 = tap2_r[pattern][WTAP_W-1-:PRED_W];
    if (pattern_forward) begin
      read_tap1 = forward_tap1;
      read_tap2 = forward_tap2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else if (i_field.valid) begin
      if (i_field.erased) begin
        run_r <= '0;
      end else if (run_before != RUN_W'(TRAIN_RUN)) begin
        run_r <= run_before + 1'b1;
      end else begin
        run_r <= run_before;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_field.valid) begin
      history_r <= {history_r[1:0], i_field.value};
      noise1_r  <= noise;
      noise2_r  <= noise1_r;
    end
  end

  logic s2_valid_r;
  pattern_t s2_pattern_r;
  noise_t s2_noise0_r;
  noise_t s2_noise1_r;
  noise_t s2_noise2_r;
  logic signed [PRED_W-1:0] s2_tap1_r;
  logic signed [PRED_W-1:0] s2_tap2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= trained;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_pattern_r <= pattern;
    s2_noise0_r  <= noise;
    s2_noise1_r  <= noise1_r;
    s2_noise2_r  <= noise2_r;
    s2_tap1_r    <= read_tap1;
    s2_tap2_r    <= read_tap2;
  end

  // ===========================================================================
  // T2: prediction error
  // ===========================================================================

  logic s3_valid_r;
  pattern_t s3_pattern_r;
  fine_t s3_fine_r;
  noise_t s3_noise1_r;
  noise_t s3_noise2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [PROD_W-1:0] product1;
    logic signed [PROD_W-1:0] product2;
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-FINE_SHIFT-1:0] shifted;
    product1 = s2_tap1_r * s2_noise1_r;
    product2 = s2_tap2_r * s2_noise2_r;
    sum = (SUM_W'(s2_noise0_r) <<< 6) + SUM_W'(product1) + SUM_W'(product2);
    shifted = (SUM_W - FINE_SHIFT)'(sum >>> FINE_SHIFT);
    if (int'(shifted) > FINE_MAX) begin
      s3_fine_r <= fine_t'(FINE_MAX);
    end else if (int'(shifted) < FINE_MIN) begin
      s3_fine_r <= fine_t'(FINE_MIN);
    end else begin
      s3_fine_r <= fine_t'(shifted);
    end
    s3_pattern_r <= s2_pattern_r;
    s3_noise1_r  <= s2_noise1_r;
    s3_noise2_r  <= s2_noise2_r;
  end

  // ===========================================================================
  // T3: tap update and squared error
  // ===========================================================================

  // Round to nearest even after an arithmetic shift right
  function automatic logic signed [TAP_ROUND_W-1:0] tap_round(logic signed [TAP_ROUND_W-1:0] value,
                                                              logic [STEP_W-1:0] shift);
    logic signed [TAP_ROUND_W-1:0] half;
    logic signed [TAP_ROUND_W-1:0] odd;
    half = (shift == '0) ? '0 : (TAP_ROUND_W'(1) <<< (shift - 1'b1)) - 1'b1;
    odd  = (shift == '0) ? '0 : TAP_ROUND_W'((value >>> shift) & TAP_ROUND_W'(1));
    return (value + half + odd) >>> shift;
  endfunction

  function automatic logic signed [VAR_ROUND_W-1:0] var_round(logic signed [VAR_ROUND_W-1:0] value,
                                                              logic [STEP_W-1:0] shift);
    logic signed [VAR_ROUND_W-1:0] half;
    logic signed [VAR_ROUND_W-1:0] odd;
    half = (shift == '0) ? '0 : (VAR_ROUND_W'(1) <<< (shift - 1'b1)) - 1'b1;
    odd  = (shift == '0) ? '0 : VAR_ROUND_W'((value >>> shift) & VAR_ROUND_W'(1));
    return (value + half + odd) >>> shift;
  endfunction

  function automatic wtap_t tap_update(wtap_t tap, logic signed [GRAD_W-1:0] gradient,
                                       logic [STEP_W-1:0] shift);
    logic signed [TAP_ROUND_W-1:0] moved;
    wtap_t result;
    moved = TAP_ROUND_W'(tap) - tap_round(TAP_ROUND_W'(gradient), shift);
    if (int'(moved) > WTAP_MAX) begin
      result = wtap_t'(WTAP_MAX);
    end else if (int'(moved) < WTAP_MIN) begin
      result = wtap_t'(WTAP_MIN);
    end else begin
      result = wtap_t'(moved);
    end
    return result;
  endfunction

  wtap_t tap1_new;
  wtap_t tap2_new;
  error_t error;
  logic [SQUARE_W-1:0] square;

  // The whitened error is the fine error without its four lowest bits
  assign error = s3_fine_r[FINE_W-1-:ERR_W];

  always_comb begin
    logic signed [GRAD_W-1:0] gradient1;
    logic signed [GRAD_W-1:0] gradient2;
    logic [WHITE_W-1:0] magnitude;
    gradient1 = s3_fine_r * s3_noise1_r;
    gradient2 = s3_fine_r * s3_noise2_r;
    tap1_new  = tap_update(tap1_r[s3_pattern_r], gradient1, tap_step_r);
    tap2_new  = tap_update(tap2_r[s3_pattern_r], gradient2, tap_step_r);
    if (error == -8'sd128) begin
      magnitude = WHITE_W'(WHITE_MAX);
    end else if (error[ERR_W-1]) begin
      magnitude = WHITE_W'(-error);
    end else begin
      magnitude = WHITE_W'(error);
    end
    square = magnitude * magnitude;
  end

  assign write3 = s3_valid_r && !void_r && !i_load;
  assign pattern_forward = write3 && (s3_pattern_r == pattern);
  assign forward_tap1 = tap1_new[WTAP_W-1-:PRED_W];
  assign forward_tap2 = tap2_new[WTAP_W-1-:PRED_W];

  logic s4_valid_r;
  pattern_t s4_pattern_r;
  logic [SQUARE_W-1:0] s4_square_r;
  logic [VAR_W-1:0] s4_var_old_r;
  logic write4;
  logic [VAR_W-1:0] var_new;
  logic [VAR_W-1:0] var_old;

  // The average of the update one bit ahead is written at the end of this
  // cycle, so it is forwarded here
  always_comb begin
    if (write4 && (s4_pattern_r == s3_pattern_r)) begin
      var_old = var_new;
    end else if (fresh_r[s3_pattern_r]) begin
      var_old = VAR_W'(TRAIN_VARIANCE[scale_r[s3_pattern_r]]) <<< VAR_FRAC;
    end else begin
      var_old = var_r[s3_pattern_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= write3;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_pattern_r <= s3_pattern_r;
    s4_square_r  <= square;
    s4_var_old_r <= var_old;
  end

  // ===========================================================================
  // T4: variance average
  // ===========================================================================

  logic signed [VAR_ROUND_W-1:0] var_sum;

  always_comb begin
    logic signed [VAR_ROUND_W-1:0] var_diff;
    var_diff = (VAR_ROUND_W'(s4_square_r) <<< SQUARE_SHIFT) - VAR_ROUND_W'(s4_var_old_r);
    var_sum  = VAR_ROUND_W'(s4_var_old_r) + var_round(var_diff, var_step_r);
    var_new  = VAR_W'(var_sum);
  end

  assign write4 = s4_valid_r && !void_r && !i_load;

  logic s5_valid_r;
  pattern_t s5_pattern_r;
  logic [TRAIN_VAR_W-1:0] s5_var_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= write4;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_pattern_r <= s4_pattern_r;
    s5_var_r     <= var_new[VAR_W-1:VAR_FRAC];
  end

  // ===========================================================================
  // T5: scale and bias of the new variance
  // ===========================================================================

  // The last pattern of a pass takes its scale and bias at the end of the
  // done cycle, before the pending flag can rise

  logic [NOISE_W-1:0] scale_new;
  logic [NOISE_W-1:0] bias_new;

  always_comb begin
    logic found;
    logic [EXP_W-1:0] exponent;
    logic [TRAIN_MANT_W-1:0] mantissa;
    found = 1'b0;
    exponent = 0;
    mantissa = '0;
    for (int b = TRAIN_VAR_W - 1; b >= int'(TRAIN_EXP_FIRST); b--) begin
      if (!found && s5_var_r[b]) begin
        found = 1'b1;
        exponent = EXP_W'(b - int'(TRAIN_EXP_FIRST));
        mantissa = s5_var_r[b-1-:TRAIN_MANT_W];
      end
    end
    if (found) begin
      scale_new = NOISE_W'(TRAIN_SCALE[exponent][mantissa]);
      bias_new  = NOISE_W'(TRAIN_BIAS[exponent][mantissa]);
    end else begin
      scale_new = '1;
      bias_new  = '0;
    end
  end

  // ===========================================================================
  // Working set writes and load
  // ===========================================================================

  // A load takes every pattern and wins over the writes of its cycle
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int p = 0; p < PATTERNS; p++) begin
        tap1_r[p]  <= {i_pred_active.pattern[p].p1, 1'b1, (WTAP_FRAC - 1)'(0)};
        tap2_r[p]  <= {i_pred_active.pattern[p].p2, 1'b1, (WTAP_FRAC - 1)'(0)};
        scale_r[p] <= i_pred_active.pattern[p].inv_scale;
        bias_r[p]  <= i_pred_active.pattern[p].bias;
      end
      fresh_r <= '1;
    end else begin
      if (write3) begin
        tap1_r[s3_pattern_r] <= tap1_new;
        tap2_r[s3_pattern_r] <= tap2_new;
      end
      if (write4) begin
        var_r[s4_pattern_r]   <= var_new;
        fresh_r[s4_pattern_r] <= 1'b0;
      end
      if (s5_valid_r) begin
        scale_r[s5_pattern_r] <= scale_new;
        bias_r[s5_pattern_r]  <= bias_new;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PATTERNS; p++) begin
      o_set.pattern[p].p1        = tap1_r[p][WTAP_W-1-:PRED_W];
      o_set.pattern[p].p2        = tap2_r[p][WTAP_W-1-:PRED_W];
      o_set.pattern[p].inv_scale = scale_r[p];
      o_set.pattern[p].bias      = bias_r[p];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_fields_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_field.valid |-> i_active);

  a_writes_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write3 || write4 || s5_valid_r) |-> i_active);

  a_variance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write4 |-> (var_sum >= 0) && (longint'(var_sum) <= VAR_MAX));

  a_table_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_valid_r && (int'(s5_var_r) >= int'(FLOOR_VAR)) |-> (scale_new != '0));

  a_taken_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken |-> o_pending);

  a_done_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> !(i_field.valid || s2_valid_r || s3_valid_r || s4_valid_r));

  a_set_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_active && !i_load |=> $stable(o_set));

  c_tap_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pattern_forward && trained);

  c_variance_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && write4 && (s4_pattern_r == s3_pattern_r));

  c_fresh_variance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write3 && fresh_r[s3_pattern_r]);

  c_tap_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      write3 && ((int'(tap1_new) == WTAP_MAX) || (int'(tap1_new) == WTAP_MIN)));

  c_load_in_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_load && i_active && made_r);

  c_pending_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && i_active);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_start, i_active, i_done, i_load, i_taken, i_field.valid}
  ));

endmodule
