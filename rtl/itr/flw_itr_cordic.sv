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
  localparam int unsigned STAGES = 3;
  localparam int unsigned X_W = CORDIC_W - 1;
  localparam int ERROR_MAX = (1 << (TERR_W - 1)) - 1;
  localparam int ERROR_MIN = -(1 << (TERR_W - 1));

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

  // Signed width of y before each rotation. The bounds hold for every pair
  // of 14-bit inputs, so each difference is taken modulo its own width and
  // its carry chain ends there. x is never negative and stays below 2^17.
  localparam int unsigned Y_W[ITERATIONS+1] = '{17, 16, 16, 15, 14, 14, 13, 12, 11, 10};

  // Rotations taken in the cycles after the load. The last one only turns
  // the angle.
  localparam int unsigned STAGE_FIRST[STAGES+1] = '{2, 4, 6, ITERATIONS - 1};

  // The angle is held less the 2048 of the first rotation and plus the 8 of
  // the rounding, so the error is a plain shift of it
  localparam logic signed [ANGLE_W-1:0] ANGLE_START = ANGLE_W'(8);

  typedef logic signed [CORDIC_W-1:0] vector_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;

  typedef struct packed {
    vector_t x;
    vector_t y;
    angle_t  z;
  } state_t;

  function automatic vector_t narrow(input vector_t value, input int unsigned width);
    return (value <<< (CORDIC_W - width)) >>> (CORDIC_W - width);
  endfunction

  function automatic state_t rotate(input state_t state, input int unsigned i);
    state_t  next;
    vector_t x_shifted;
    vector_t y_shifted;
    x_shifted = state.x >>> i;
    y_shifted = state.y >>> i;
    if (state.y >= 0) begin
      next.x = state.x + y_shifted;
      next.y = state.y - x_shifted;
      next.z = state.z + ANGLE[i];
    end else begin
      next.x = state.x - y_shifted;
      next.y = state.y + x_shifted;
      next.z = state.z - ANGLE[i];
    end
    next.x = vector_t'({1'b0, next.x[X_W-1:0]});
    next.y = narrow(next.y, Y_W[i+1]);
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Quadrant fold and the first two rotations
  // ---------------------------------------------------------------------------

  // The fold leaves y >= 0, so rotation 0 always takes the y >= 0 branch and
  // gives 4 (x + y) and 4 (y - x). Their shifts by one drop no bit, so
  // rotation 1 is a sum of multiples of the folded inputs as well.
  vector_t real_wide;
  vector_t imag_wide;
  vector_t fold_sum;
  vector_t fold_difference;
  state_t  load;

  assign real_wide = CORDIC_W'(i_real);
  assign imag_wide = CORDIC_W'(i_imag);

  always_comb begin
    if ((i_real > 0) && (i_imag >= 0)) begin
      fold_sum        = real_wide + imag_wide;
      fold_difference = imag_wide - real_wide;
    end else if ((i_real <= 0) && (i_imag > 0)) begin
      fold_sum        = imag_wide - real_wide;
      fold_difference = -real_wide - imag_wide;
    end else if ((i_real < 0) && (i_imag <= 0)) begin
      fold_sum        = -real_wide - imag_wide;
      fold_difference = real_wide - imag_wide;
    end else begin
      fold_sum        = real_wide - imag_wide;
      fold_difference = real_wide + imag_wide;
    end
    if (fold_difference >= 0) begin
      load.x = (fold_sum <<< 2) + (fold_difference <<< 1);
      load.y = (fold_difference <<< 2) - (fold_sum <<< 1);
      load.z = ANGLE_START + ANGLE[1];
    end else begin
      load.x = (fold_sum <<< 2) - (fold_difference <<< 1);
      load.y = (fold_difference <<< 2) + (fold_sum <<< 1);
      load.z = ANGLE_START - ANGLE[1];
    end
    load.y = narrow(load.y, Y_W[2]);
  end

  // ---------------------------------------------------------------------------
  // Rotations 2 to 8, two a cycle
  // ---------------------------------------------------------------------------

  state_t stage_r[STAGES];
  state_t stage_out[STAGES];
  logic [STAGES-1:0] valid_r;
  angle_t last_plus;
  angle_t last_minus;
  angle_t z_r;

  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      stage_out[s] = stage_r[s];
      for (int i = STAGE_FIRST[s]; i < STAGE_FIRST[s+1]; i++) begin
        stage_out[s] = rotate(stage_out[s], i);
      end
    end
  end

  // Both angles of the last rotation are formed while its sign settles
  assign last_plus  = stage_out[STAGES-1].z + ANGLE[ITERATIONS-1];
  assign last_minus = stage_out[STAGES-1].z - ANGLE[ITERATIONS-1];

  always_ff @(posedge i_clk) begin
    stage_r[0] <= load;
    for (int s = 1; s < STAGES; s++) begin
      stage_r[s] <= stage_out[s-1];
    end
    if (valid_r[STAGES-1]) begin
      z_r <= (stage_out[STAGES-1].y >= 0) ? last_plus : last_minus;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      o_done  <= 1'b0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_start};
      o_done  <= valid_r[STAGES-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Timing error
  // ---------------------------------------------------------------------------

  angle_t error;

  assign error = z_r >>> 4;

  always_comb begin
    if (error > ANGLE_W'(ERROR_MAX)) begin
      o_error = TERR_W'(ERROR_MAX);
    end else if (error < ANGLE_W'(ERROR_MIN)) begin
      o_error = TERR_W'(ERROR_MIN);
    end else begin
      o_error = TERR_W'(error);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (valid_r == '0));

  a_done_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(STAGES+1) o_done);

  a_x_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> !stage_r[0].x[CORDIC_W-1]);

endmodule
