// =============================================================================
// flw_itr_interp.sv : eight-lane Farrow interpolator
// =============================================================================

module flw_itr_interp
  import flw_pkg::*;
  import flw_itr_pkg::*;
  import flw_farrow_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [  LANES-1:0][ FE_W-1:0] i_sample,
    input  logic                          i_valid,
    input  logic [COUNT_W-1:0]            i_count,
    input  logic [  LANES-1:0][SEL_W-1:0] i_select,
    input  logic [  LANES-1:0][ MU_W-1:0] i_mu,
    output logic [COUNT_W-1:0]            o_count,
    output logic [  LANES-1:0][ITR_W-1:0] o_sample
);

  localparam int unsigned TAPS = FARROW_TAPS;
  localparam int unsigned HALF = TAPS / 2;
  localparam int unsigned ORDER = FARROW_ORDER;
  localparam int unsigned SUM_W = 20;
  localparam int unsigned PAIR_W = FE_W + 1;
  localparam int unsigned V_SHIFT = FARROW_COEF_FRAC - FARROW_VALUE_FRAC;
  localparam int unsigned WINDOW_START = LANES + FARROW_FIRST_TAP;  // tap 0 of lane 0
  localparam int unsigned KEPT = 2;  // lanes of the older word, base samples -2 and -1
  localparam int unsigned CANDIDATES = 1 << SEL_W;
  localparam int unsigned SPLIT = MU_W - 1;  // low part of a Horner multiplicand
  localparam int unsigned STEP_PRODUCT_W = V_W + MU_W;
  localparam int unsigned WIDE_W = V_W + 1;
  localparam logic signed [V_W-1:0] V_MAX = V_W'((1 << (V_W - 1)) - 1);
  localparam logic signed [V_W-1:0] V_MIN = -V_W'(1 << (V_W - 1));

  typedef logic signed [V_W-1:0] value_t;
  typedef logic signed [MU_W-1:0] fraction_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // Exact floor(value * t / 256) from two products of at most 8 x 8 bits
  function automatic wide_t scale(input value_t value, input fraction_t t);
    logic signed [V_W-SPLIT-1:0] high;
    logic signed [SPLIT:0] low;
    logic signed [STEP_PRODUCT_W-1:0] high_product;
    logic signed [STEP_PRODUCT_W-1:0] low_product;
    high = value[V_W-1:SPLIT];
    low = {1'b0, value[SPLIT-1:0]};
    high_product = high * t;
    low_product = low * t;
    return WIDE_W'(((high_product <<< SPLIT) + low_product) >>> MU_W);
  endfunction

  // Centred fraction mu - 128
  function automatic fraction_t centre(input logic [MU_W-1:0] mu);
    return {~mu[MU_W-1], mu[MU_W-2:0]};
  endfunction

  // Horner sum, one bit wider than its operands
  function automatic wide_t add(input value_t a, input wide_t b);
    return WIDE_W'(a) + b;
  endfunction

  // ---------------------------------------------------------------------------
  // Input words: older, current and next
  // ---------------------------------------------------------------------------

  // Words sampled at the last two edges
  logic [LANES-1:0][FE_W-1:0] word_r[2];
  logic [2:0] word_valid_r;
  logic [FE_W-1:0] window[3*LANES];

  always_ff @(posedge i_clk) begin
    word_r[0] <= i_sample;
    word_r[1] <= word_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= '0;
    end else begin
      word_valid_r <= {word_valid_r[1:0], i_valid};
    end
  end

  // The sub-filters of the current word read the word arriving at this edge
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      window[k]         = word_r[1][k];
      window[LANES+k]   = word_r[0][k];
      window[2*LANES+k] = i_sample[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Sub-filters of every sample position, beside the phase accumulator
  // ---------------------------------------------------------------------------

  // The table is symmetric, so tap pairs are added or subtracted before the
  // constant products
  value_t [LANES-1:0][ORDER:0] value_r;
  value_t [ KEPT-1:0][ORDER:0] kept_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < LANES; s++) begin
      logic signed [PAIR_W-1:0] pair_sum[HALF];
      logic signed [PAIR_W-1:0] pair_difference[HALF];
      for (int i = 0; i < HALF; i++) begin
        logic signed [FE_W-1:0] near;
        logic signed [FE_W-1:0] far;
        near = window[WINDOW_START+s+i];
        far = window[WINDOW_START+s+TAPS-1-i];
        pair_sum[i] = PAIR_W'(near) + PAIR_W'(far);
        pair_difference[i] = PAIR_W'(near) - PAIR_W'(far);
      end
      for (int j = 0; j <= ORDER; j++) begin
        logic signed [SUM_W-1:0] sum;
        sum = SUM_W'(1 << (V_SHIFT - 1));
        for (int i = 0; i < HALF; i++) begin
          if (j % 2 == 0) begin
            sum = sum + SUM_W'(FARROW_COEF[j][i] * int'(pair_sum[i]));
          end else begin
            sum = sum + SUM_W'(FARROW_COEF[j][i] * int'(pair_difference[i]));
          end
        end
        value_r[s][j] <= value_t'(sum >>> V_SHIFT);
      end
    end
    kept_r <= value_r[LANES-1-:KEPT];
  end

  // ---------------------------------------------------------------------------
  // Stage 1: base sample select and first Horner step
  // ---------------------------------------------------------------------------

  // Select m + 2: the kept lanes of the older word, then the current word.
  // Lanes beyond the count carry selects past both and read zeros.
  value_t [CANDIDATES-1:0][ORDER:0] candidate;

  always_comb begin
    candidate = '0;
    candidate[KEPT-1:0] = kept_r;
    candidate[KEPT+LANES-1:KEPT] = value_r;
  end

  value_t [LANES-1:0][ORDER:0] chosen;
  value_t [LANES-1:0] u3_1_r;
  value_t [LANES-1:0][2:0] pending_1_r;
  fraction_t [LANES-1:0] t_1_r;
  wide_t [LANES-1:0] u3_wide;
  logic [COUNT_W-1:0] count_1_r;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      chosen[k]  = candidate[i_select[k]];
      u3_wide[k] = add(chosen[k][3], scale(chosen[k][4], centre(i_mu[k])));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      u3_1_r[k] <= value_t'(u3_wide[k]);
      pending_1_r[k] <= chosen[k][2:0];
      t_1_r[k] <= centre(i_mu[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 4: Horner steps and output rounding
  // ---------------------------------------------------------------------------

  value_t [LANES-1:0] u2_2_r;
  value_t [LANES-1:0][1:0] pending_2_r;
  fraction_t [LANES-1:0] t_2_r;
  value_t [LANES-1:0] u1_3_r;
  value_t [LANES-1:0] v0_3_r;
  fraction_t [LANES-1:0] t_3_r;
  wide_t [LANES-1:0] u2_wide;
  wide_t [LANES-1:0] u1_wide;
  wide_t [LANES-1:0] y_wide;
  logic [COUNT_W-1:0] count_2_r;
  logic [COUNT_W-1:0] count_3_r;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      u2_wide[k] = add(pending_1_r[k][2], scale(u3_1_r[k], t_1_r[k]));
      u1_wide[k] = add(pending_2_r[k][1], scale(u2_2_r[k], t_2_r[k]));
      y_wide[k]  = add(v0_3_r[k], scale(u1_3_r[k], t_3_r[k]));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      u2_2_r[k] <= value_t'(u2_wide[k]);
      pending_2_r[k] <= pending_1_r[k][1:0];
      t_2_r[k] <= t_1_r[k];
      u1_3_r[k] <= value_t'(u1_wide[k]);
      v0_3_r[k] <= pending_2_r[k][0];
      t_3_r[k] <= t_2_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      wide_t rounded;
      rounded = (y_wide[k] + WIDE_W'(1 << (FARROW_VALUE_FRAC - 1))) >>> FARROW_VALUE_FRAC;
      if (rounded > WIDE_W'(127)) begin
        o_sample[k] <= ITR_W'(127);
      end else if (rounded < -WIDE_W'(128)) begin
        o_sample[k] <= ITR_W'(-128);
      end else begin
        o_sample[k] <= ITR_W'(rounded);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_1_r <= '0;
      count_2_r <= '0;
      count_3_r <= '0;
      o_count   <= '0;
    end else begin
      count_1_r <= (&word_valid_r) ? i_count : '0;
      count_2_r <= count_1_r;
      count_3_r <= count_2_r;
      o_count   <= count_3_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  function automatic logic fits(input wide_t value);
    return (value <= WIDE_W'(V_MAX)) && (value >= WIDE_W'(V_MIN));
  endfunction

  function automatic logic lanes_fit(input wide_t [LANES-1:0] values,
                                     input logic [COUNT_W-1:0] count);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      ok = ok && ((COUNT_W'(k) >= count) || fits(values[k]));
    end
    return ok;
  endfunction

  function automatic logic selects_in_range(input logic [LANES-1:0][SEL_W-1:0] select,
                                            input logic [COUNT_W-1:0] count);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      ok = ok && ((COUNT_W'(k) >= count) || (int'(select[k]) < KEPT + LANES));
    end
    return ok;
  endfunction

  logic selects_ok;
  logic u3_ok;
  logic u2_ok;
  logic u1_ok;
  logic y_ok;

  assign selects_ok = !(&word_valid_r) || selects_in_range(i_select, i_count);
  assign u3_ok      = !(&word_valid_r) || lanes_fit(u3_wide, i_count);
  assign u2_ok      = lanes_fit(u2_wide, count_1_r);
  assign u1_ok      = lanes_fit(u1_wide, count_2_r);
  assign y_ok       = lanes_fit(y_wide, count_3_r);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(LANES));

  a_select_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) selects_ok);

  // Horner values stay in V_W bits for every input, so no step saturates
  a_u3_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u3_ok);

  a_u2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u2_ok);

  a_u1_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u1_ok);

  a_y_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) y_ok);

endmodule
