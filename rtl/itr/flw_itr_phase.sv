// =============================================================================
// flw_itr_phase.sv : phase accumulator placing the outputs of a cycle
// =============================================================================

module flw_itr_phase
  import flw_pkg::*;
  import flw_itr_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_restart,
    input  logic        [ STEP_W-1:0]            i_restart_step,
    input  logic        [ STEP_W-1:0]            i_step,
    input  logic signed [   PH_W-1:0]            i_delta,
    output logic        [COUNT_W-1:0]            o_count,
    output logic        [  LANES-1:0][SEL_W-1:0] o_select,
    output logic        [  LANES-1:0][ MU_W-1:0] o_mu,
    output logic                                 o_range_error
);

  localparam logic signed [PH_W-1:0] CYCLE = PH_W'(LANES) <<< PH_FRAC;
  localparam logic signed [PH_W-1:0] LOWEST = -(PH_W'(2) <<< PH_FRAC);

  // ---------------------------------------------------------------------------
  // Offset table, one cycle ahead of its use

  // The table holds k * step + delta - 8, so a position of this cycle is
  // negative and the wrapped accumulator needs no subtract in the loop
  // ---------------------------------------------------------------------------

  // In reset the step input takes the register file's frequency, which after
  // a single reset edge is still the one from before reset. The table is
  // therefore formed with zone 0's reset frequency, two samples per bit, in
  // reset and at the first edge after it.
  localparam logic [STEP_W-1:0] STEP_RESET = STEP_W'(2) << PH_FRAC;

  logic signed [PH_W-1:0] table_r[TABLE_N];
  logic [STEP_W-1:0] step;
  logic step_valid_r;

  // A restart forms the table at its own step, because the loop's step may
  // still be the one held across a wedge or from another zone
  assign step = i_restart ? i_restart_step : i_step;

  always_ff @(posedge i_clk) begin
    step_valid_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TABLE_N; k++) begin
      if (!i_rst_n || !step_valid_r) begin
        table_r[k] <= $signed(PH_W'(k) * PH_W'(STEP_RESET)) - CYCLE;
      end else begin
        table_r[k] <= $signed(PH_W'(k) * PH_W'(step)) + i_delta - CYCLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Positions and count
  // ---------------------------------------------------------------------------

  logic signed [PH_W-1:0] position_r;
  logic signed [PH_W-1:0] position_nxt;
  logic signed [PH_W-1:0] place[TABLE_N];
  logic [COUNT_W-1:0] count;
  logic range_error;

  always_comb begin
    for (int k = 0; k < TABLE_N; k++) begin
      place[k] = position_r + table_r[k];
    end

    count = COUNT_W'(LANES);
    for (int k = LANES - 1; k >= 0; k--) begin
      if (place[k] >= 0) begin
        count = COUNT_W'(k);
      end
    end

    position_nxt = place[count];
    range_error  = (place[LANES] < 0) || (place[0] < LOWEST - CYCLE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r    <= '0;
      o_count       <= '0;
      o_range_error <= 1'b0;
    end else begin
      position_r    <= i_restart ? '0 : position_nxt;
      o_count       <= count;
      o_range_error <= range_error;
    end
  end

  // ---------------------------------------------------------------------------
  // Base sample and fraction of each lane
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LANES; k++) begin
      o_select[k] <= SEL_W'(place[k] >>> PH_FRAC) + SEL_W'(LANES + 2);
      o_mu[k]     <= place[k][PH_FRAC-1-:MU_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_position_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_range_error |-> (position_r >= LOWEST) && (position_r < CYCLE));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(LANES));

  a_restart_without_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> (i_delta == '0));

  a_restart_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart && step_valid_r |=> (table_r[1] == $signed(PH_W'($past(i_restart_step))) - CYCLE));

endmodule
