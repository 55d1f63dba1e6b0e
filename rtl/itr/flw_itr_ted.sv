// =============================================================================
// flw_itr_ted.sv : timing error detector on the interpolator outputs
// =============================================================================

module flw_itr_ted
  import flw_pkg::*;
  import flw_itr_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic        [COUNT_W-1:0]            i_count,
    input  logic        [  LANES-1:0][ITR_W-1:0] i_sample,
    input  logic signed [        2:0][TAP_W-1:0] i_taps,
    input  logic signed [        7:0]            i_offset,
    output logic signed [    Z_W-1:0]            o_z,
    output logic        [COUNT_W-1:0]            o_count
);

  localparam int unsigned RAW_W = ITR_W + TAP_W + 2;

  typedef logic signed [ITR_W-1:0] sample_t;
  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // ---------------------------------------------------------------------------
  // Pre-filter
  // ---------------------------------------------------------------------------

  // Outputs of earlier cycles, newest first
  sample_t [1:0] history_r;
  pre_t [LANES-1:0] pre_r;
  logic [COUNT_W-1:0] pre_count_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      sample_t newest;
      sample_t middle;
      sample_t oldest;
      logic signed [ITR_W+TAP_W-1:0] product[3];
      logic signed [RAW_W-1:0] raw;
      newest = i_sample[k];
      middle = (k >= 1) ? i_sample[(k+LANES-1)%LANES] : history_r[0];
      if (k >= 2) begin
        oldest = i_sample[(k+LANES-2)%LANES];
      end else begin
        oldest = (k == 1) ? history_r[0] : history_r[1];
      end
      product[0] = $signed(i_taps[0]) * newest;
      product[1] = $signed(i_taps[1]) * middle;
      product[2] = $signed(i_taps[2]) * oldest;
      raw = RAW_W'(product[0]) + RAW_W'(product[1]) + RAW_W'(product[2]);
      pre_r[k] <= pre_t'(raw >>> PRE_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r   <= '0;
      pre_count_r <= '0;
    end else begin
      pre_count_r <= i_count;
      if (i_count == COUNT_W'(1)) begin
        history_r <= {history_r[0], sample_t'(i_sample[0])};
      end else if (i_count != '0) begin
        history_r <= {sample_t'(i_sample[i_count-2]), sample_t'(i_sample[i_count-1])};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slicer and lane terms
  // ---------------------------------------------------------------------------

  // The slicer is the sign of each pre-filtered output, so each product of a
  // term is the other output, negated or not
  pre_t last_pre_r;
  term_t [LANES-1:0] term_r;
  logic [COUNT_W-1:0] term_count_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      pre_t now;
      pre_t prior;
      logic signed [TERM_W:0] early;
      logic signed [TERM_W:0] late;
      now   = pre_r[k];
      prior = (k == 0) ? last_pre_r : pre_r[(k+LANES-1)%LANES];
      early = prior[PRE_W-1] ? -(TERM_W + 1)'(now) : (TERM_W + 1)'(now);
      late  = now[PRE_W-1] ? -(TERM_W + 1)'(prior) : (TERM_W + 1)'(prior);
      if (COUNT_W'(k) < pre_count_r) begin
        term_r[k] <= term_t'(early - late + (TERM_W + 1)'(i_offset));
      end else begin
        term_r[k] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pre_r   <= '0;
      term_count_r <= '0;
    end else begin
      term_count_r <= pre_count_r;
      if (pre_count_r != '0) begin
        last_pre_r <= pre_r[pre_count_r-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Detector sum
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    logic signed [Z_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < LANES; k++) begin
      sum = sum + Z_W'(term_r[k]);
    end
    o_z <= sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_count <= '0;
    end else begin
      o_count <= term_count_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  function automatic logic terms_fit(input pre_t [LANES-1:0] pre, input pre_t last);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < LANES; k++) begin
      pre_t prior;
      int   raw_term;
      prior = (k == 0) ? last : pre[k-1];
      raw_term = (prior < 0 ? -int'(pre[k]) : int'(pre[k])) - (pre[k] < 0 ? -int'(prior) : int'(prior));
      ok = ok && (raw_term <= 1536) && (raw_term >= -1536);
    end
    return ok;
  endfunction

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count <= COUNT_W'(LANES));

  // Two products of a term never add with the same sign
  a_term_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pre_count_r == '0) || terms_fit(
      pre_r, last_pre_r
  ));

endmodule
