// =============================================================================
// flw_servo_cordic.sv : iterative CORDIC magnitude of a burst
// =============================================================================

module flw_servo_cordic
  import flw_pkg::*;
  import flw_servo_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  acc_t                   i_re,
    input  acc_t                   i_im,
    output logic                   o_busy,
    output logic                   o_done,
    output logic [AMPLITUDE_W-1:0] o_amplitude
);

  typedef logic signed [CORDIC_W-1:0] vector_t;

  function automatic vector_t magnitude_of(input acc_t value);
    magnitude_of = value[ACC_W-1] ? -vector_t'(value) : vector_t'(value);
  endfunction

  // ===========================================================================
  // Vectoring steps
  // ===========================================================================

  logic busy_r;
  logic [CORDIC_STEP_W-1:0] step_r;
  vector_t x_r;
  vector_t y_r;
  vector_t x_nxt;
  vector_t y_nxt;

  always_comb begin
    if (!y_r[CORDIC_W-1]) begin
      x_nxt = x_r + (y_r >>> step_r);
      y_nxt = y_r - (x_r >>> step_r);
    end else begin
      x_nxt = x_r - (y_r >>> step_r);
      y_nxt = y_r + (x_r >>> step_r);
    end
  end

  logic last_step;
  assign last_step = busy_r && (step_r == CORDIC_STEP_W'(CORDIC_STEPS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      o_done <= 1'b0;
    end else begin
      o_done <= last_step;
      if (i_start) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        step_r <= step_r + CORDIC_STEP_W'(1);
        if (last_step) busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      x_r <= magnitude_of(i_re);
      y_r <= magnitude_of(i_im);
    end else if (busy_r) begin
      x_r <= x_nxt;
      y_r <= y_nxt;
    end
    if (last_step) begin
      o_amplitude <= x_nxt[AMPLITUDE_SHIFT+:AMPLITUDE_W];
    end
  end

  assign o_busy = busy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_amplitude_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_step |-> (x_nxt >= 0) && (x_nxt < (vector_t'(1) <<< (AMPLITUDE_SHIFT + AMPLITUDE_W))));

endmodule
