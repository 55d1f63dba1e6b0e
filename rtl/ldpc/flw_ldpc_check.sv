// =============================================================================
// flw_ldpc_check.sv : message sums and the 256 check-node units
// =============================================================================

module flw_ldpc_check
  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_ldpc_pkg::*;
(
    input logic i_clk,

    // Sum stage
    input msg_row_t    [GROUPS-1:0] i_msg,
    input msg_row_t                 i_bypass,
    input code_group_e              i_own,
    input logic                     i_out_pass,

    // Check-node stage
    input  logic                            i_update,
    input  logic                            i_first,
    input  pos_t                            i_pos,
    output logic         [Z-1:0]            o_sign,
    output logic         [Z-1:0]            o_hard,
    output logic         [Z-1:0][MAG_W-1:0] o_extr,
    output logic         [Z-1:0]            o_channel_hard,
    output layer_state_t                    o_state,
    output logic         [Z-1:0]            o_parity
);

  localparam row_state_t STATE_INIT = '{
      sign: 1'b0,
      index: '0,
      min2: mag_t'(MAG_MAX),
      min1: mag_t'(MAG_MAX)
  };

  function automatic sum_t value(input msg_t msg);
    sum_t magnitude;
    magnitude = sum_t'({1'b0, msg.mag});
    return msg.sign ? -magnitude : magnitude;
  endfunction

  // ===========================================================================
  // Sum stage
  // ===========================================================================

  logic [Z-1:0] sign_nxt;
  logic [Z-1:0] hard_nxt;
  logic [Z-1:0] channel_hard_nxt;
  logic [Z-1:0][MAG_W-1:0] extr_nxt;
  logic [Z-1:0][MAG_W-1:0] mag_nxt;
  logic [Z-1:0][MAG_W-1:0] mag_r;

  // Message of the own group; a compare per group, so that no group code past
  // the last bank is read
  msg_row_t own_msg;

  always_comb begin
    own_msg = i_msg[0];
    for (int g = 1; g < GROUPS; g++) begin
      if (int'(i_own) == g) begin
        own_msg = i_msg[g];
      end
    end
  end

  // A zero APP keeps the channel decision
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      sum_t extrinsic;
      sum_t app;
      sum_t magnitude;
      extrinsic = value(i_msg[0][i]) + value(i_msg[1][i]) + value(i_msg[2][i]);
      app = extrinsic + value(i_bypass[i]);
      magnitude = extrinsic[SUM_W-1] ? -extrinsic : extrinsic;

      sign_nxt[i] = extrinsic[SUM_W-1];
      mag_nxt[i] = (magnitude > sum_t'(MAG_MAX)) ? mag_t'(MAG_MAX) : magnitude[MAG_W-1:0];
      channel_hard_nxt[i] = i_out_pass ? i_bypass[i].sign : own_msg[i].sign;
      hard_nxt[i] = app[SUM_W-1] || ((app == '0) && channel_hard_nxt[i]);

      if (extrinsic > sum_t'(EXTR_MAX)) begin
        extr_nxt[i] = MAG_W'(EXTR_MAX);
      end else if (extrinsic < -sum_t'(EXTR_MAX)) begin
        extr_nxt[i] = MAG_W'(-sum_t'(EXTR_MAX));
      end else begin
        extr_nxt[i] = extrinsic[MAG_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_sign         <= sign_nxt;
    mag_r          <= mag_nxt;
    o_hard         <= hard_nxt;
    o_extr         <= extr_nxt;
    o_channel_hard <= channel_hard_nxt;
  end

  // ===========================================================================
  // Check-node stage
  // ===========================================================================

  layer_state_t state_nxt;
  logic [Z-1:0] parity_nxt;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      row_state_t base;
      base = i_first ? STATE_INIT : o_state[i];
      state_nxt[i] = base;
      if (mag_r[i] < base.min1) begin
        state_nxt[i].min2  = base.min1;
        state_nxt[i].min1  = mag_r[i];
        state_nxt[i].index = i_pos;
      end else if (mag_r[i] < base.min2) begin
        state_nxt[i].min2 = mag_r[i];
      end
      state_nxt[i].sign = base.sign ^ o_sign[i];
      parity_nxt[i] = (i_first ? 1'b0 : o_parity[i]) ^ o_hard[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_update) begin
      o_state  <= state_nxt;
      o_parity <= parity_nxt;
    end
  end

endmodule
