// =============================================================================
// flw_det_bm.sv : radix-4 branch metrics of one recursion
// =============================================================================

module flw_det_bm
  import flw_pkg::*;
  import flw_det_pkg::*;
#(
    parameter bit PREDICT = 1'b1
) (
    input  logic      i_clk,
    input  bm_param_t i_param,
    input  bm_in_t    i_in,
    output pair_aux_t o_aux,
    output gammas_t   o_gamma
);

  localparam int unsigned PROD_W = PRED_W + EQ_W;
  localparam int unsigned SUM_W = CONST_W + 2;
  localparam int unsigned MAG_W = ERR_W;
  localparam int unsigned SCALED_W = MAG_W + NOISE_W - 1;
  localparam int unsigned SQUARE_W = 2 * WHITE_W + 1;
  localparam int unsigned CHANNEL_W = COST_W;
  localparam int unsigned ACQ_SUM_W = IDEAL_W + 1;

  // Without prediction the cost depends only on the three newest bits of the
  // branch, so each holds for four branches and four states
  localparam int unsigned ERRORS = PREDICT ? BRANCHES : TRIPLES;
  localparam int unsigned SHARE_SHIFT = PREDICT ? 0 : 2;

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
  // B1: whitened error and a-priori value
  // ===========================================================================

  logic signed [ERR_W-1:0] err_r[2][ERRORS];
  logic signed [LA_W-1:0] la_r[2];
  logic [1:0] erased_b1_r;

  function automatic logic signed [ERR_W-1:0] saturate(logic signed [SUM_W-8:0] value);
    if (value > 127) begin
      return 8'sd127;
    end else if (value < -128) begin
      return -8'sd128;
    end else begin
      return ERR_W'(value);
    end
  endfunction

  if (PREDICT) begin : g_predict
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < 2; k++) begin
        for (int p = 0; p < PATTERNS; p++) begin
          logic signed [PROD_W-1:0] prod1;
          logic signed [PROD_W-1:0] prod2;
          logic signed [ SUM_W-1:0] filtered;
          prod1 = $signed(i_param.p1[p]) * $signed(in_r.y[1+k]);
          prod2 = $signed(i_param.p2[p]) * $signed(in_r.y[k]);
          filtered = (SUM_W'(in_r.y[2+k]) <<< 8) + (SUM_W'(prod1) <<< 2) + (SUM_W'(prod2) <<< 2);
          for (int j = 0; j < 2; j++) begin
            logic signed [SUM_W-1:0] sum;
            sum = filtered - SUM_W'($signed(i_param.bconst[2*p+j]));
            err_r[k][2*p+j] <= saturate((SUM_W - 7)'(sum >>> 7));
          end
        end
      end
    end
  end else begin : g_plain
    // (256 y - 64 I) >> 7 is taken as (4 y - I) >> 1
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < 2; k++) begin
        for (int x = 0; x < TRIPLES; x++) begin
          logic signed [ACQ_SUM_W-1:0] sum;
          sum = (ACQ_SUM_W'(in_r.y[2+k]) <<< 2) - ACQ_SUM_W'(i_param.ideal[x]);
          err_r[k][x] <= saturate((SUM_W - 7)'(sum >>> 1));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      if (i_param.later) begin
        la_r[k] <= LA_W'($signed(in_r.e[k]) * $signed({1'b0, i_param.k_ap}));
      end else begin
        la_r[k] <= '0;
      end
    end
    erased_b1_r <= in_r.erased;
  end

  // ===========================================================================
  // B2: pattern weight and a-priori cost of the four bit pairs
  // ===========================================================================

  logic [WHITE_W-1:0] white_r[2][ERRORS];
  logic [GAMMA_W-1:0] apriori_r[4];
  logic [1:0] erased_b2_r;

  // The magnitude is taken as (err ^ sign) + sign, and the sign term is added
  // to the product rather than ahead of the multiplier.
  always_ff @(posedge i_clk) begin
    logic [LA_W-1:0] cost_one [2];
    logic [LA_W-1:0] cost_zero[2];
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < ERRORS; j++) begin
        logic [MAG_W-1:0] flipped;
        logic [NOISE_W-1:0] scale;
        logic [SCALED_W-1:0] scaled;
        flipped = MAG_W'(err_r[k][j]) ^ {MAG_W{err_r[k][j][ERR_W-1]}};
        scale = PREDICT ? i_param.scale[j>>1] : i_param.acq_scale;
        scaled = (SCALED_W'(flipped) * SCALED_W'(scale)
               + (err_r[k][j][ERR_W-1] ? SCALED_W'(scale) : '0)) >> 6;
        white_r[k][j] <= (scaled > 127) ? WHITE_W'(127) : WHITE_W'(scaled);
      end
      cost_one[k]  = la_r[k][LA_W-1] ? '0 : LA_W'(la_r[k]);
      cost_zero[k] = la_r[k][LA_W-1] ? LA_W'(-la_r[k]) : '0;
    end
    for (int u = 0; u < 4; u++) begin
      apriori_r[u] <= GAMMA_W'(u[0] ? cost_one[0] : cost_zero[0])
                    + GAMMA_W'(u[1] ? cost_one[1] : cost_zero[1]);
    end
    erased_b2_r <= erased_b1_r;
  end

  // ===========================================================================
  // B3: branch costs and radix-4 branch metric
  // ===========================================================================

  // (v * v >> 4) + W is formed as (v * v + 16 W) >> 4, so the bias joins
  // the squarer's partial products.
  logic [CHANNEL_W-1:0] cost[2][ERRORS];
  logic [CHANNEL_W-1:0] channel[2][BRANCHES];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < ERRORS; j++) begin
        logic [SQUARE_W-1:0] bias;
        logic [SQUARE_W-1:0] square;
        bias   = PREDICT ? SQUARE_W'(i_param.bias[j>>1]) : '0;
        square = (SQUARE_W'(white_r[k][j]) * SQUARE_W'(white_r[k][j]) + (bias << 4)) >> 4;
        if (erased_b2_r[k]) begin
          cost[k][j] = '0;
        end else if (square > SQUARE_W'(COST_MAX)) begin
          cost[k][j] = CHANNEL_W'(COST_MAX);
        end else begin
          cost[k][j] = CHANNEL_W'(square);
        end
      end
      for (int b = 0; b < BRANCHES; b++) begin
        channel[k][b] = cost[k][b>>SHARE_SHIFT];
      end
    end
  end

  // Branch of bit t is {b(t), s}; branch of bit t+1 is {b(t+1), b(t), s[3:1]}
  localparam int unsigned GAMMA_STATES = STATES >> SHARE_SHIFT;

  gamma_t gamma_r[GAMMA_STATES][4];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GAMMA_STATES; g++) begin
      for (int u = 0; u < 4; u++) begin
        int s;
        s = g << SHARE_SHIFT;
        gamma_r[g][u] <= GAMMA_W'(channel[0][(u%2)*16+s]) + GAMMA_W'(channel[1][u*8+(s>>1)])
                       + apriori_r[u];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      for (int u = 0; u < 4; u++) begin
        o_gamma[s][u] = gamma_r[s>>SHARE_SHIFT][u];
      end
    end
  end

endmodule
