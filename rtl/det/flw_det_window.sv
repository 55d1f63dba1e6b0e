// =============================================================================
// flw_det_window.sv : recursion starts, forward metrics and window assembly
// =============================================================================

module flw_det_window
  import flw_pkg::*;
  import flw_det_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input det_sched_t i_sched,

    // Recursions
    output logic      o_fwd_init,
    input  metrics_t  i_alpha,
    input  metrics_t  i_acq_beta,
    output metrics_t  o_beta_init,
    input  pair_aux_t i_bwd_aux,

    // Output stage
    output metrics_t                       o_alpha_stored,
    output pair_aux_t                      o_aux,
    input  logic                           i_llr_valid,
    input  logic       [       PAIR_W-1:0] i_llr_entry,
    input  llr_field_t [              1:0] i_llr_field,
    output logic       [LLR_QUARTER_W-1:0] o_window
);

  localparam bit FIRST = (ENGINE == 0);
  localparam bit LAST = (ENGINE == ENGINES - 1);

  // ===========================================================================
  // Recursion starts
  // ===========================================================================

  metrics_t beta_init_r;

  assign o_fwd_init = i_sched.fwd_zero || (FIRST && i_sched.fwd_first);

  // The acquisition result of its last step is held here until the backward
  // recursion has finished the window before
  always_ff @(posedge i_clk) begin
    if (i_sched.init_load) begin
      beta_init_r <= (LAST && i_sched.init_last) ? '0 : i_acq_beta;
    end
  end

  assign o_beta_init = beta_init_r;

  // ===========================================================================
  // Forward metrics of one window
  // ===========================================================================

  // The address order alternates from window to window, so the backward read
  // of an entry meets the forward write of the same address in one cycle and
  // gets the old word.
  logic [STATES*METRIC_W-1:0] alpha_rdata;

  flw_ram_1r1w #(
      .DEPTH(PAIRS),
      .WIDTH(STATES * METRIC_W)
  ) u_alpha_ram (
      .i_clk  (i_clk),
      .i_re   (i_sched.alpha_re),
      .i_raddr(i_sched.alpha_raddr),
      .o_rdata(alpha_rdata),
      .i_we   (i_sched.alpha_we),
      .i_waddr(i_sched.alpha_waddr),
      .i_wdata(i_alpha)
  );

  assign o_alpha_stored = alpha_rdata;

  // ===========================================================================
  // Branch side data
  // ===========================================================================

  localparam int unsigned AUX_DELAY = BM_LATENCY - 1;

  pair_aux_t aux_delay_r[AUX_DELAY];

  always_ff @(posedge i_clk) begin
    aux_delay_r[0] <= i_bwd_aux;
    for (int k = 1; k < AUX_DELAY; k++) begin
      aux_delay_r[k] <= aux_delay_r[k-1];
    end
  end

  assign o_aux = aux_delay_r[AUX_DELAY-1];

  // ===========================================================================
  // Window assembly
  // ===========================================================================

  llr_field_t [WIN_BITS-1:0] window_r;
  logic [LLR_QUARTER_W-1:0] hold_r;

  always_ff @(posedge i_clk) begin
    if (i_llr_valid) begin
      window_r[2*i_llr_entry]   <= i_llr_field[0];
      window_r[2*i_llr_entry+1] <= i_llr_field[1];
    end
    if (i_sched.hold_load) begin
      hold_r <= window_r;
    end
  end

  assign o_window = hold_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A window is held in the cycle after its last field, that of pair 0, is
  // written
  a_hold_after_last_field :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sched.hold_load |-> $past(
      i_llr_valid && (i_llr_entry == '0)
  ));

endmodule
