// =============================================================================
// flw_itr_cordic.sv : preamble phase of one DFT window
// =============================================================================

module flw_itr_cordic
  import flw_itr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  logic signed [ DFT_W-1:0] i_real,
    input  logic signed [ DFT_W-1:0] i_imag,
    output logic                     o_done,
    output logic signed [TERR_W-1:0] o_error
);

  localparam int unsigned ITERATIONS = 9;
  localparam int unsigned PER_CYCLE = 3;
  localparam int unsigned ROUNDS = ITERATIONS / PER_CYCLE;
  localparam logic signed [ANGLE_W-1:0] ANGLE[ITERATIONS] = '{
      14'sd2048,
      14'sd1209,
      14'sd639,
      14'sd324,
      14'sd163,
      14'sd81,
      14'sd41,
      14'sd20,
      14'sd10
  };

  typedef logic signed [CORDIC_W-1:0] vector_t;

  vector_t x_r;
  vector_t y_r;
  logic signed [ANGLE_W-1:0] z_r;
  logic [ROUNDS-1:0] round_r;
  logic busy_r;

  // ---------------------------------------------------------------------------
  // Quadrant fold
  // ---------------------------------------------------------------------------

  vector_t fold_x;
  vector_t fold_y;

  always_comb begin
    if ((i_real > 0) && (i_imag >= 0)) begin
      fold_x = CORDIC_W'(i_real);
      fold_y = CORDIC_W'(i_imag);
    end else if ((i_real <= 0) && (i_imag > 0)) begin
      fold_x = CORDIC_W'(i_imag);
      fold_y = -CORDIC_W'(i_real);
    end else if ((i_real < 0) && (i_imag <= 0)) begin
      fold_x = -CORDIC_W'(i_real);
      fold_y = -CORDIC_W'(i_imag);
    end else begin
      fold_x = -CORDIC_W'(i_imag);
      fold_y = CORDIC_W'(i_real);
    end
  end

  // ---------------------------------------------------------------------------
  // Three micro-rotations per cycle
  // ---------------------------------------------------------------------------

  vector_t x_nxt;
  vector_t y_nxt;
  logic signed [ANGLE_W-1:0] z_nxt;

  always_comb begin
    x_nxt = x_r;
    y_nxt = y_r;
    z_nxt = z_r;
    for (int i = 0; i < PER_CYCLE; i++) begin
      vector_t x_shifted;
      vector_t y_shifted;
      vector_t mask;
      logic signed [ANGLE_W-1:0] angle;

      // The round is kept one-hot, so each shift select is a plain AND-OR
      // of fixed shifts and no decode sits ahead of the adders. The mask is
      // signed to keep the shifts arithmetic.
      x_shifted = '0;
      y_shifted = '0;
      angle     = '0;
      for (int r = 0; r < ROUNDS; r++) begin
        mask = vector_t'({CORDIC_W{round_r[r]}});
        x_shifted |= mask & (x_nxt >>> (r * PER_CYCLE + i));
        y_shifted |= mask & (y_nxt >>> (r * PER_CYCLE + i));
        angle |= ANGLE_W'(mask) & ANGLE[r*PER_CYCLE+i];
      end

      if (y_nxt >= 0) begin
        x_nxt = x_nxt + y_shifted;
        y_nxt = y_nxt - x_shifted;
        z_nxt = z_nxt + angle;
      end else begin
        x_nxt = x_nxt - y_shifted;
        y_nxt = y_nxt + x_shifted;
        z_nxt = z_nxt - angle;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      x_r <= fold_x <<< 2;
      y_r <= fold_y <<< 2;
      z_r <= '0;
    end else if (busy_r) begin
      x_r <= x_nxt;
      y_r <= y_nxt;
      z_r <= z_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Control and result
  // ---------------------------------------------------------------------------

  logic signed [  ANGLE_W:0] centered;
  logic signed [ANGLE_W-4:0] error;

  assign centered = (ANGLE_W + 1)'(z_r) - (ANGLE_W + 1)'(2048) + (ANGLE_W + 1)'(8);
  assign error = (ANGLE_W - 3)'(centered >>> 4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      round_r <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        round_r <= ROUNDS'(1);
      end else if (busy_r) begin
        round_r <= round_r << 1;
        if (round_r[ROUNDS-1]) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (error > (ANGLE_W - 3)'(127)) begin
      o_error = TERR_W'(127);
    end else if (error < -(ANGLE_W - 3)'(128)) begin
      o_error = TERR_W'(-128);
    end else begin
      o_error = TERR_W'(error);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_round_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> $onehot(round_r));

  a_done_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(ROUNDS+1) o_done);

endmodule
