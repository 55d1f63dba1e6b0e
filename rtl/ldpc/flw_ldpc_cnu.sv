// =============================================================================
// flw_ldpc_cnu.sv : the 256 check-node units of a layer
// =============================================================================

module flw_ldpc_cnu
  import flw_pkg::*;
  import flw_ldpc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_update,
    input  logic                            i_first,
    input  pos_t                            i_pos,
    input  logic         [Z-1:0]            i_sign,
    input  logic         [Z-1:0][MAG_W-1:0] i_mag,
    input  logic         [Z-1:0]            i_hard,
    output layer_state_t                    o_state,
    output logic         [Z-1:0]            o_parity
);

  localparam row_state_t STATE_INIT = '{
      sign: 1'b0,
      index: '0,
      min2: mag_t'(MAG_MAX),
      min1: mag_t'(MAG_MAX)
  };

  // ===========================================================================
  // Two smallest magnitudes, sign and parity
  // ===========================================================================

  layer_state_t state_nxt;
  logic [Z-1:0] parity_nxt;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      row_state_t base;
      base = i_first ? STATE_INIT : o_state[i];
      state_nxt[i] = base;
      if (i_mag[i] < base.min1) begin
        state_nxt[i].min2  = base.min1;
        state_nxt[i].min1  = i_mag[i];
        state_nxt[i].index = i_pos;
      end else if (i_mag[i] < base.min2) begin
        state_nxt[i].min2 = i_mag[i];
      end
      state_nxt[i].sign = base.sign ^ i_sign[i];
      parity_nxt[i] = (i_first ? 1'b0 : o_parity[i]) ^ i_hard[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_update) begin
      o_state  <= state_nxt;
      o_parity <= parity_nxt;
    end
  end

endmodule
