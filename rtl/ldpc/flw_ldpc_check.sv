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

  logic [Z-1:0][MAG_W-1:0] mag;

  // ===========================================================================
  // Sum stage
  // ===========================================================================

  flw_ldpc_sum u_sum (
      .i_clk         (i_clk),
      .i_msg         (i_msg),
      .i_bypass      (i_bypass),
      .i_own         (i_own),
      .i_out_pass    (i_out_pass),
      .o_sign        (o_sign),
      .o_mag         (mag),
      .o_hard        (o_hard),
      .o_extr        (o_extr),
      .o_channel_hard(o_channel_hard)
  );

  // ===========================================================================
  // Check-node stage
  // ===========================================================================

  flw_ldpc_cnu u_cnu (
      .i_clk   (i_clk),
      .i_update(i_update),
      .i_first (i_first),
      .i_pos   (i_pos),
      .i_sign  (o_sign),
      .i_mag   (mag),
      .i_hard  (o_hard),
      .o_state (o_state),
      .o_parity(o_parity)
  );

endmodule
