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

  localparam int unsigned SUM_W = 20;
  localparam int unsigned TAPS = FARROW_TAPS;
  localparam int unsigned ORDER = FARROW_ORDER;
  localparam int unsigned WINDOW_OFFSET = LANES + FARROW_FIRST_TAP - 2;
  localparam int unsigned WINDOW_SPAN = 1 << $clog2(WINDOW_N + TAPS);
  localparam int unsigned V_SHIFT = FARROW_COEF_FRAC - 2;
  localparam logic signed [V_W:0] V_MAX = (V_W + 1)'((1 <<< (V_W - 1)) - 1);
  localparam logic signed [V_W:0] V_MIN = -(V_W + 1)'(1 <<< (V_W - 1));

  typedef logic signed [V_W-1:0] value_t;

  // Exact value * mu / 256 with two partial products of at most 8 x 8 bits
  function automatic value_t scale_mu(input value_t value, input logic [MU_W-1:0] mu);
    logic signed [7:0] high;
    logic signed [V_W-8:0] low;
    logic signed [MU_W:0] factor;
    logic signed [V_W+MU_W:0] high_product;
    logic signed [V_W+MU_W:0] low_product;
    high = value[V_W-1-:8];
    low = {1'b0, value[V_W-9:0]};
    factor = {1'b0, mu};
    high_product = high * factor;
    low_product = low * factor;
    return value_t'(((high_product <<< (V_W - 8)) + low_product) >>> MU_W);
  endfunction

  function automatic value_t add_sat(input value_t a, input value_t b);
    logic signed [V_W:0] sum;
    sum = (V_W + 1)'(a) + (V_W + 1)'(b);
    if (sum > V_MAX) begin
      return value_t'(V_MAX);
    end else if (sum < V_MIN) begin
      return value_t'(V_MIN);
    end
    return value_t'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // Input window: previous, current and next cycle
  // ---------------------------------------------------------------------------

  logic [LANES-1:0][FE_W-1:0] word_r[3];
  logic [2:0] word_valid_r;
  logic [FE_W-1:0] window[WINDOW_SPAN];

  always_ff @(posedge i_clk) begin
    word_r[0] <= i_sample;
    word_r[1] <= word_r[0];
    word_r[2] <= word_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= '0;
    end else begin
      word_valid_r <= {word_valid_r[1:0], i_valid};
    end
  end

  // Lanes beyond the count carry selects past the three words, and their
  // outputs are never used. The window is padded with zeros to a power of two
  // so that every tap read is in range.
  always_comb begin
    for (int k = WINDOW_N; k < WINDOW_SPAN; k++) begin
      window[k] = '0;
    end
    for (int k = 0; k < LANES; k++) begin
      window[k]         = word_r[2][k];
      window[LANES+k]   = word_r[1][k];
      window[2*LANES+k] = word_r[0][k];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: tap select
  // ---------------------------------------------------------------------------

  logic [LANES-1:0][TAPS-1:0][FE_W-1:0] tap_a_r;
  logic [LANES-1:0][MU_W-1:0] mu_a_r;
  logic [COUNT_W-1:0] count_a_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      for (int i = 0; i < TAPS; i++) begin
        tap_a_r[k][i] <= window[int'(i_select[k])+WINDOW_OFFSET+i];
      end
    end
    mu_a_r <= i_mu;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_a_r <= '0;
    end else begin
      count_a_r <= (&word_valid_r) ? i_count : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: constant sub-filters
  // ---------------------------------------------------------------------------

  value_t [LANES-1:0][ORDER:0] v_b_r;
  logic [LANES-1:0][MU_W-1:0] mu_b_r;
  logic [COUNT_W-1:0] count_b_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      for (int j = 0; j <= ORDER; j++) begin
        logic signed [SUM_W-1:0] sum;
        sum = SUM_W'(1 << (V_SHIFT - 1));
        for (int i = 0; i < TAPS; i++) begin
          sum = sum + SUM_W'(FARROW_COEF[j][i] * int'($signed(tap_a_r[k][i])));
        end
        v_b_r[k][j] <= value_t'(sum >>> V_SHIFT);
      end
    end
    mu_b_r <= mu_a_r;
  end

  // ---------------------------------------------------------------------------
  // Stages C, D, E: Horner steps
  // ---------------------------------------------------------------------------

  value_t [LANES-1:0] u2_c_r;
  value_t [LANES-1:0] v1_c_r;
  value_t [LANES-1:0] v0_c_r;
  value_t [LANES-1:0] u1_d_r;
  value_t [LANES-1:0] v0_d_r;
  logic [LANES-1:0][MU_W-1:0] mu_c_r;
  logic [LANES-1:0][MU_W-1:0] mu_d_r;
  logic [COUNT_W-1:0] count_c_r;
  logic [COUNT_W-1:0] count_d_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      u2_c_r[k] <= add_sat(v_b_r[k][2], scale_mu(v_b_r[k][3], mu_b_r[k]));
      v1_c_r[k] <= v_b_r[k][1];
      v0_c_r[k] <= v_b_r[k][0];
      u1_d_r[k] <= add_sat(v1_c_r[k], scale_mu(u2_c_r[k], mu_c_r[k]));
      v0_d_r[k] <= v0_c_r[k];
    end
    mu_c_r <= mu_b_r;
    mu_d_r <= mu_c_r;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      value_t y;
      logic signed [V_W-3:0] rounded;
      y = add_sat(v0_d_r[k], scale_mu(u1_d_r[k], mu_d_r[k]));
      rounded = (V_W - 2)'((V_W + 1)'(y) + (V_W + 1)'(2) >>> 2);
      if (rounded > (V_W - 2)'(127)) begin
        o_sample[k] <= ITR_W'(127);
      end else if (rounded < -(V_W - 2)'(128)) begin
        o_sample[k] <= ITR_W'(-128);
      end else begin
        o_sample[k] <= ITR_W'(rounded);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_b_r <= '0;
      count_c_r <= '0;
      count_d_r <= '0;
      o_count   <= '0;
    end else begin
      count_b_r <= count_a_r;
      count_c_r <= count_b_r;
      count_d_r <= count_c_r;
      o_count   <= count_d_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(LANES));

  a_select_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&word_valid_r) |-> (i_count == '0) || (int'(i_select[0]) <= 9));

endmodule
