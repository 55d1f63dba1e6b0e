// =============================================================================
// flw_det_llr.sv : a-posteriori values and output fields
// =============================================================================

module flw_det_llr
  import flw_pkg::*;
  import flw_det_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_later,
    input  logic       [ KAP_W-1:0] i_k_ap,
    input  logic       [KEXT_W-1:0] i_k_ext,
    input  logic       [KDEC_W-1:0] i_k_dec,
    input  logic                    i_valid,
    input  logic       [PAIR_W-1:0] i_entry,
    input  metrics_t                i_alpha,
    input  metrics_t                i_beta,
    input  pair_aux_t               i_aux,
    output logic                    o_valid,
    output logic       [PAIR_W-1:0] o_entry,
    output llr_field_t [       1:0] o_field
);

  localparam int unsigned STAGES = LLR_LATENCY - 1;
  localparam int unsigned EXT_W = METRIC_W + 1;
  localparam int unsigned MAG_W = 8;
  localparam int unsigned OUT_W = 6;

  // ===========================================================================
  // Control and companions along the stages
  // ===========================================================================

  logic      [STAGES-1:0] valid_r;
  logic      [PAIR_W-1:0] entry_r [STAGES];
  pair_aux_t              aux_r   [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r[0] <= i_entry;
    aux_r[0]   <= i_aux;
    for (int k = 1; k < STAGES; k++) begin
      entry_r[k] <= entry_r[k-1];
      aux_r[k]   <= aux_r[k-1];
    end
  end

  // ===========================================================================
  // L1: state sums
  // ===========================================================================

  metrics_t sum_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STATES; s++) begin
      sum_r[s] <= i_alpha[s] + i_beta[s];
    end
  end

  // ===========================================================================
  // L2: minima of four
  // ===========================================================================

  // Group g: 0 and 1 hold b(t-1) = 0 and 1 (state bit 3), 2 and 3 hold
  // b(t-2) = 0 and 1 (state bit 2); each group has two halves of four states
  metric_t half_r[4][2];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < 4; g++) begin
      for (int h = 0; h < 2; h++) begin
        metric_t cand[4];
        for (int k = 0; k < 4; k++) begin
          int idx;
          idx = h * 4 + k;
          if (g < 2) begin
            cand[k] = sum_r[(g%2)*8+idx];
          end else begin
            cand[k] = sum_r[(idx/4)*8+(g%2)*4+(idx%4)];
          end
        end
        half_r[g][h] <= metric_min4(cand[0], cand[1], cand[2], cand[3]);
      end
    end
  end

  // ===========================================================================
  // L3: a-posteriori values and a-priori values
  // ===========================================================================

  logic signed [METRIC_W-1:0] app_r[2];
  logic signed [LA_W-1:0] la_r[2];

  always_ff @(posedge i_clk) begin
    metric_t best[4];
    for (int g = 0; g < 4; g++) begin
      best[g] = metric_min2(half_r[g][0], half_r[g][1]);
    end
    app_r[1] <= $signed(best[1] - best[0]);
    app_r[0] <= $signed(best[3] - best[2]);
    for (int k = 0; k < 2; k++) begin
      if (i_later) begin
        la_r[k] <= LA_W'($signed(aux_r[1].e[k]) * $signed({1'b0, i_k_ap}));
      end else begin
        la_r[k] <= '0;
      end
    end
  end

  // ===========================================================================
  // L4: extrinsic value
  // ===========================================================================

  logic [MAG_W-1:0] ext_mag_r[2];
  logic [1:0] ext_neg_r;
  logic [1:0] app_neg_l4_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      logic signed [EXT_W-1:0] ext;
      logic [EXT_W-1:0] magnitude;
      ext = EXT_W'(app_r[k]) - EXT_W'(la_r[k]);
      magnitude = ext[EXT_W-1] ? EXT_W'(-ext) : EXT_W'(ext);
      ext_mag_r[k] <= (magnitude > 255) ? 8'd255 : MAG_W'(magnitude);
      ext_neg_r[k] <= ext[EXT_W-1];
      app_neg_l4_r[k] <= app_r[k][METRIC_W-1];
    end
  end

  // ===========================================================================
  // L5: detector and decoder parts
  // ===========================================================================

  logic signed [OUT_W-1:0] det_r[2];
  logic signed [OUT_W-1:0] dec_r[2];
  logic [1:0] app_neg_l5_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      logic [MAG_W+KEXT_W-1:0] scaled;
      logic [OUT_W-1:0] det_mag;
      logic [APRIORI_W-1:0] e_mag;
      logic [OUT_W-1:0] dec_mag;
      apriori_t e;
      scaled  = (ext_mag_r[k] * i_k_ext + 32) >> 6;
      det_mag = (scaled > (MAG_W + KEXT_W)'(LLR_MAX)) ? OUT_W'(LLR_MAX) : OUT_W'(scaled);
      if (aux_r[3].erased[k]) begin
        det_mag = '0;
      end
      det_r[k] <= ext_neg_r[k] ? -$signed(det_mag) : $signed(det_mag);
      e = aux_r[3].e[k];
      e_mag = e[APRIORI_W-1] ? APRIORI_W'(-e) : APRIORI_W'(e);
      dec_mag = OUT_W'((e_mag * i_k_dec + 4) >> 3);
      if (!i_later) begin
        dec_mag = '0;
      end
      dec_r[k] <= e[APRIORI_W-1] ? -$signed(dec_mag) : $signed(dec_mag);
    end
    app_neg_l5_r <= app_neg_l4_r;
  end

  // ===========================================================================
  // L6: channel-form fields, registered by the caller
  // ===========================================================================

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic signed [OUT_W:0] total;
      logic signed [OUT_W:0] clamped;
      total = (OUT_W + 1)'(det_r[k]) + (OUT_W + 1)'(dec_r[k]);
      if (total > $signed(7'(LLR_MAX))) begin
        clamped = 7'(LLR_MAX);
      end else if (total < -$signed(7'(LLR_MAX))) begin
        clamped = -$signed(7'(LLR_MAX));
      end else begin
        clamped = total;
      end
      o_field[k].hard  = (clamped < 0) || ((clamped == 0) && app_neg_l5_r[k]);
      o_field[k].value = clamped[OUT_W] ? LLR_MAG_W'(-clamped) : LLR_MAG_W'(clamped);
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_entry = entry_r[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Nothing in flight survives a reset
  a_quiet_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_valid [* STAGES]);

endmodule
