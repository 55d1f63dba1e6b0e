// =============================================================================
// flw_servo_divider.sv : shift-subtract divider for the position error
// =============================================================================

module flw_servo_divider
  import flw_pkg::*;
  import flw_servo_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic        [AMPLITUDE_W-1:0] i_a,
    input  logic        [AMPLITUDE_W-1:0] i_b,
    output logic                          o_busy,
    output logic                          o_done,
    output logic signed [      PES_W-1:0] o_pes
);

  localparam int unsigned DENOM_W = AMPLITUDE_W + 1;
  localparam int unsigned REMAINDER_W = DENOM_W + 1;
  localparam logic [QUOTIENT_W-1:0] QUOTIENT_MAX = QUOTIENT_W'((1 << PES_FRAC) - 1);

  typedef logic [REMAINDER_W-1:0] remainder_t;

  // ===========================================================================
  // Operands
  // ===========================================================================

  logic a_less;
  logic [AMPLITUDE_W-1:0] numerator;
  logic [DENOM_W-1:0] denominator;

  assign a_less      = (i_a < i_b);
  assign numerator   = a_less ? (i_b - i_a) : (i_a - i_b);
  assign denominator = DENOM_W'(i_a) + DENOM_W'(i_b);

  // ===========================================================================
  // Restoring steps, one quotient bit per cycle
  // ===========================================================================

  logic busy_r;
  logic negative_r;
  logic [DIVIDER_STEP_W-1:0] step_r;
  logic [DENOM_W-1:0] denominator_r;
  remainder_t remainder_r;
  logic [QUOTIENT_W-2:0] quotient_r;

  remainder_t trial;
  remainder_t difference;
  logic quotient_bit;

  // The first step compares the numerator itself, later ones the doubled remainder
  assign trial        = (step_r == '0) ? remainder_r : (remainder_r << 1);
  assign difference   = trial - REMAINDER_W'(denominator_r);
  assign quotient_bit = (trial >= REMAINDER_W'(denominator_r));

  logic last_step;
  assign last_step = busy_r && (step_r == DIVIDER_STEP_W'(QUOTIENT_W - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      step_r <= '0;
    end else if (busy_r) begin
      step_r <= step_r + DIVIDER_STEP_W'(1);
      if (last_step) busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      negative_r    <= a_less;
      denominator_r <= denominator;
      remainder_r   <= REMAINDER_W'(numerator);
      quotient_r    <= '0;
    end else if (busy_r) begin
      remainder_r <= quotient_bit ? difference : trial;
      quotient_r  <= {quotient_r[QUOTIENT_W-3:0], quotient_bit};
    end
  end

  // ===========================================================================
  // Saturation and sign
  // ===========================================================================

  logic [QUOTIENT_W-1:0] quotient_final;
  logic [QUOTIENT_W-1:0] magnitude;

  assign quotient_final = {quotient_r, quotient_bit};
  assign magnitude = (denominator_r == '0) ? '0
                   : (quotient_final > QUOTIENT_MAX) ? QUOTIENT_MAX : quotient_final;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
      o_pes  <= '0;
    end else begin
      o_done <= last_step;
      if (last_step) begin
        o_pes <= negative_r ? -$signed(PES_W'(magnitude)) : $signed(PES_W'(magnitude));
      end
    end
  end

  assign o_busy = busy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_remainder_below_denominator :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && (step_r != '0) && (denominator_r != '0) |-> remainder_r < REMAINDER_W'(denominator_r));

endmodule
