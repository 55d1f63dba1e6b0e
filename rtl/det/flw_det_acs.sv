// =============================================================================
// flw_det_acs.sv : radix-4 add-compare-select over 16 states
// =============================================================================

module flw_det_acs
  import flw_pkg::*;
  import flw_det_pkg::*;
#(
    parameter bit FORWARD = 1'b1
) (
    input  logic     i_clk,
    input  logic     i_step,
    input  logic     i_init,
    input  metrics_t i_init_metrics,
    input  gammas_t  i_gamma,
    output metrics_t o_metrics,
    output metrics_t o_next
);

  // ===========================================================================
  // Recursion step
  // ===========================================================================

  // The register holds the metrics that enter the next step. A step that is
  // to start from the initial metrics has them loaded in the cycle before, so
  // the start select sits at the end of the loop, away from the adders.
  metrics_t metrics_r;
  metrics_t metrics_nxt;

  // Forward: the predecessors of s share s[1:0] as their two newest bits.
  // Backward: the successors of s carry s[3:2] as their two oldest bits.
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      metric_t cand[4];
      for (int k = 0; k < 4; k++) begin
        if (FORWARD) begin
          cand[k] = metrics_r[(s%4)*4+k] + METRIC_W'(i_gamma[(s%4)*4+k][s/4]);
        end else begin
          cand[k] = metrics_r[k*4+s/4] + METRIC_W'(i_gamma[s][k]);
        end
      end
      metrics_nxt[s] = metric_min4(cand[0], cand[1], cand[2], cand[3]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_init) begin
      metrics_r <= i_init_metrics;
    end else if (i_step) begin
      metrics_r <= metrics_nxt;
    end
  end

  assign o_metrics = metrics_r;
  assign o_next    = metrics_nxt;

endmodule
