// =============================================================================
// flw_det_const.sv : per-pass branch constants from the snapshot
// =============================================================================

module flw_det_const
  import flw_pkg::*;
  import flw_det_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  target_t                             i_target,
    input  logic    [PATTERNS-1:0][ PRED_W-1:0] i_p1,
    input  logic    [PATTERNS-1:0][ PRED_W-1:0] i_p2,
    input  logic    [PATTERNS-1:0][NOISE_W-1:0] i_scale,
    output bconst_t [BRANCHES-1:0]              o_bconst,
    output ideal_t  [ TRIPLES-1:0]              o_ideal,
    output logic    [ NOISE_W-1:0]              o_acq_scale,
    output logic                                o_busy
);

  localparam int unsigned PATTERN_W = $clog2(PATTERNS);
  localparam int unsigned PRODUCT_W = PRED_W + TARGET_W;

  // ===========================================================================
  // Pattern sequence
  // ===========================================================================

  logic                 run_r;
  logic                 run_nxt;
  logic [PATTERN_W-1:0] pattern_r;
  logic [PATTERN_W-1:0] pattern_nxt;

  always_comb begin
    run_nxt     = run_r;
    pattern_nxt = pattern_r;
    if (i_start) begin
      run_nxt     = 1'b1;
      pattern_nxt = '0;
    end else if (run_r) begin
      pattern_nxt = pattern_r + 1'b1;
      if (pattern_r == PATTERN_W'(PATTERNS - 1)) begin
        run_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      pattern_r <= '0;
    end else begin
      run_r     <= run_nxt;
      pattern_r <= pattern_nxt;
    end
  end

  // ===========================================================================
  // Stage 1: predictor-target products
  // ===========================================================================

  logic                        valid_r;
  logic        [PATTERN_W-1:0] pattern_s1_r;
  logic signed [PRODUCT_W-1:0] p1g1_r;
  logic signed [PRODUCT_W-1:0] p1g2_r;
  logic signed [PRODUCT_W-1:0] p2g1_r;
  logic signed [PRODUCT_W-1:0] p2g2_r;
  logic signed [   PRED_W-1:0] p1_r;
  logic signed [   PRED_W-1:0] p2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pattern_s1_r <= pattern_r;
    p1_r         <= $signed(i_p1[pattern_r]);
    p2_r         <= $signed(i_p2[pattern_r]);
    p1g1_r       <= $signed(i_p1[pattern_r]) * $signed(i_target.g1);
    p1g2_r       <= $signed(i_p1[pattern_r]) * $signed(i_target.g2);
    p2g1_r       <= $signed(i_p2[pattern_r]) * $signed(i_target.g1);
    p2g2_r       <= $signed(i_p2[pattern_r]) * $signed(i_target.g2);
  end

  // ===========================================================================
  // Stage 2: both branches of the pattern
  // ===========================================================================

  function automatic bconst_t signed_term(logic bit_value, bconst_t term);
    return bit_value ? term : -term;
  endfunction

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      bconst_t target_part;
      target_part = signed_term(pattern_s1_r[3], bconst_t'(2048)) +
          signed_term(pattern_s1_r[2], bconst_t'($signed(i_target.g1)) <<< 6) +
          signed_term(pattern_s1_r[1], bconst_t'($signed(i_target.g2)) <<< 6);
      for (int b0 = 0; b0 < 2; b0++) begin
        bconst_t p1_part;
        bconst_t p2_part;
        p1_part = signed_term(pattern_s1_r[2], bconst_t'(p1_r) <<< 5) + signed_term(
            pattern_s1_r[1], bconst_t'(p1g1_r)) + signed_term(pattern_s1_r[0], bconst_t'(p1g2_r));
        p2_part = signed_term(pattern_s1_r[1], bconst_t'(p2_r) <<< 5) + signed_term(
            pattern_s1_r[0], bconst_t'(p2g1_r)) + signed_term(b0 != 0, bconst_t'(p2g2_r));
        o_bconst[2*pattern_s1_r+b0] <= target_part + p1_part + p2_part;
      end
      o_ideal[pattern_s1_r>>1] <= ideal_t'(target_part >>> 6);
    end
  end

  // ===========================================================================
  // Mean scale of the acquisition
  // ===========================================================================

  logic [NOISE_W+PATTERN_W-1:0] scale_sum_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      scale_sum_r <= '0;
    end else if (run_r) begin
      scale_sum_r <= scale_sum_r + (NOISE_W + PATTERN_W)'(i_scale[pattern_r]);
    end
  end

  assign o_acq_scale = scale_sum_r[NOISE_W+PATTERN_W-1:PATTERN_W];

  assign o_busy = run_r || valid_r;

endmodule
