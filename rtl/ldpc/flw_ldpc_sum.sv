// =============================================================================
// flw_ldpc_sum.sv : message sums of the check-node rows
// =============================================================================

module flw_ldpc_sum
  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_ldpc_pkg::*;
(
    input  logic                                i_clk,
    input  msg_row_t    [GROUPS-1:0]            i_msg,
    input  msg_row_t                            i_bypass,
    input  code_group_e                         i_own,
    input  logic                                i_out_pass,
    output logic        [     Z-1:0]            o_sign,
    output logic        [     Z-1:0][MAG_W-1:0] o_mag,
    output logic        [     Z-1:0]            o_hard,
    output logic        [     Z-1:0][MAG_W-1:0] o_extr,
    output logic        [     Z-1:0]            o_channel_hard
);

  function automatic sum_t value(input msg_t msg);
    sum_t magnitude;
    magnitude = sum_t'({1'b0, msg.mag});
    return msg.sign ? -magnitude : magnitude;
  endfunction

  // ===========================================================================
  // Sums
  // ===========================================================================

  logic [Z-1:0] sign_nxt;
  logic [Z-1:0] hard_nxt;
  logic [Z-1:0] channel_hard_nxt;
  logic [Z-1:0][MAG_W-1:0] extr_nxt;
  logic [Z-1:0][MAG_W-1:0] mag_nxt;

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
    o_mag          <= mag_nxt;
    o_hard         <= hard_nxt;
    o_extr         <= extr_nxt;
    o_channel_hard <= channel_hard_nxt;
  end

endmodule
