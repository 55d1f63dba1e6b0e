// =============================================================================
// flw_det_bm.sv : radix-4 branch metrics of one recursion
// =============================================================================

module flw_det_bm
  import flw_pkg::*;
  import flw_det_pkg::*;
(
    input  logic      i_clk,
    input  bm_param_t i_param,
    input  bm_in_t    i_in,
    output pair_aux_t o_aux,
    output gammas_t   o_gamma
);

  localparam int unsigned PROD_W = PRED_W + EQ_W;
  localparam int unsigned SUM_W = CONST_W + 2;
  localparam int unsigned SCALED_W = ERR_W + NOISE_W;
  localparam int unsigned SQUARE_W = 2 * WHITE_W;

  // ===========================================================================
  // B0: input register
  // ===========================================================================

  bm_in_t in_r;

  always_ff @(posedge i_clk) begin
    in_r <= i_in;
  end

  assign o_aux.e = in_r.e;
  assign o_aux.erased = in_r.erased;

  // ===========================================================================
  // B1: predictor products and a-priori value
  // ===========================================================================

  logic signed [PROD_W-1:0] prod1_r[2][PATTERNS];
  logic signed [PROD_W-1:0] prod2_r[2][PATTERNS];
  sample_t y0_r[2];
  logic signed [LA_W-1:0] la_r[2];
  logic [1:0] erased_b1_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      for (int p = 0; p < PATTERNS; p++) begin
        prod1_r[k][p] <= $signed(i_param.p1[p]) * $signed(in_r.y[1+k]);
        prod2_r[k][p] <= $signed(i_param.p2[p]) * $signed(in_r.y[k]);
      end
      y0_r[k] <= $signed(in_r.y[2+k]);
      if (i_param.later) begin
        la_r[k] <= LA_W'($signed(in_r.e[k]) * $signed({1'b0, i_param.k_ap}));
      end else begin
        la_r[k] <= '0;
      end
    end
    erased_b1_r <= in_r.erased;
  end

  // ===========================================================================
  // B2: whitened error
  // ===========================================================================

  logic signed [ERR_W-1:0] err_r[2][BRANCHES];
  logic signed [LA_W-1:0] la_b2_r[2];
  logic [1:0] erased_b2_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      for (int b = 0; b < BRANCHES; b++) begin
        logic signed [SUM_W-1:0] sum;
        logic signed [SUM_W-8:0] shifted;
        sum = (SUM_W'(y0_r[k]) <<< 8) + (SUM_W'(prod1_r[k][b>>1]) <<< 2)
            + (SUM_W'(prod2_r[k][b>>1]) <<< 2) - SUM_W'($signed(i_param.bconst[b]));
        shifted = (SUM_W - 7)'(sum >>> 7);
        if (shifted > 127) begin
          err_r[k][b] <= 8'sd127;
        end else if (shifted < -128) begin
          err_r[k][b] <= -8'sd128;
        end else begin
          err_r[k][b] <= ERR_W'(shifted);
        end
      end
    end
    la_b2_r <= la_r;
    erased_b2_r <= erased_b1_r;
  end

  // ===========================================================================
  // B3: pattern weight
  // ===========================================================================

  logic [WHITE_W-1:0] white_r[2][BRANCHES];
  logic signed [LA_W-1:0] la_b3_r[2];
  logic [1:0] erased_b3_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      for (int b = 0; b < BRANCHES; b++) begin
        logic [ERR_W-1:0] magnitude;
        logic [SCALED_W-1:0] scaled;
        magnitude = err_r[k][b][ERR_W-1] ? ERR_W'(-err_r[k][b]) : ERR_W'(err_r[k][b]);
        scaled = (magnitude * i_param.scale[b>>1]) >> 6;
        white_r[k][b] <= (scaled > 127) ? 7'd127 : WHITE_W'(scaled);
      end
    end
    la_b3_r <= la_b2_r;
    erased_b3_r <= erased_b2_r;
  end

  // ===========================================================================
  // B4: branch cost
  // ===========================================================================

  logic [BRANCH_W-1:0] cost_r[2][BRANCHES];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      logic [LA_W-1:0] cost_one;
      logic [LA_W-1:0] cost_zero;
      cost_one  = la_b3_r[k][LA_W-1] ? '0 : LA_W'(la_b3_r[k]);
      cost_zero = la_b3_r[k][LA_W-1] ? LA_W'(-la_b3_r[k]) : '0;
      for (int b = 0; b < BRANCHES; b++) begin
        logic [SQUARE_W-1:0] square;
        logic [SQUARE_W-1:0] channel;
        logic [  COST_W-1:0] cost;
        square  = white_r[k][b] * white_r[k][b];
        channel = (square >> 4) + SQUARE_W'(i_param.bias[b>>1]);
        cost    = (channel > SQUARE_W'(COST_MAX)) ? COST_W'(COST_MAX) : COST_W'(channel);
        if (erased_b3_r[k]) begin
          cost = '0;
        end
        cost_r[k][b] <= BRANCH_W'(cost) + ((b >= 16) ? BRANCH_W'(cost_one) : BRANCH_W'(cost_zero));
      end
    end
  end

  // ===========================================================================
  // B5: radix-4 branch metric
  // ===========================================================================

  // Branch of bit t is {b(t), s}; branch of bit t+1 is {b(t+1), b(t), s[3:1]}
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STATES; s++) begin
      for (int u = 0; u < 4; u++) begin
        o_gamma[s][u] <= GAMMA_W'(cost_r[0][(u%2)*16+s]) + GAMMA_W'(cost_r[1][u*8+(s>>1)]);
      end
    end
  end

endmodule
