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
    output metrics_t o_current,
    output metrics_t o_metrics
);

  // ===========================================================================
  // Recursion step
  // ===========================================================================

  metrics_t metrics_r;
  metrics_t metrics_nxt;
  metrics_t current;

  assign current = i_init ? i_init_metrics : metrics_r;

  // Forward: the predecessors of s share s[1:0] as their two newest bits.
  // Backward: the successors of s carry s[3:2] as their two oldest bits.
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      metric_t cand[4];
      for (int k = 0; k < 4; k++) begin
        if (FORWARD) begin
          cand[k] = current[(s%4)*4+k] + METRIC_W'(i_gamma[(s%4)*4+k][s/4]);
        end else begin
          cand[k] = current[k*4+s/4] + METRIC_W'(i_gamma[s][k]);
        end
      end
      metrics_nxt[s] = metric_min4(cand[0], cand[1], cand[2], cand[3]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      metrics_r <= metrics_nxt;
    end
  end

  assign o_current = current;
  assign o_metrics = metrics_r;

endmodule
