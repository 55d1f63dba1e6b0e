// =============================================================================
// flw_ldpc_rebuild.sv : check-to-variable messages from compressed state
// =============================================================================

module flw_ldpc_rebuild
  import flw_pkg::*;
  import flw_ldpc_pkg::*;
#(
    parameter int unsigned ROWS = Z
) (
    input  row_state_t   [ROWS-1:0] i_state,
    input  logic         [ROWS-1:0] i_edge_sign,
    input  pos_t                    i_pos,
    input  logic                    i_use,
    input  scale_table_t            i_scale,
    output msg_t         [ROWS-1:0] o_msg
);

  // ===========================================================================
  // Per-row rebuild
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < ROWS; i++) begin
      mag_t raw;
      raw = (i_state[i].index == i_pos) ? i_state[i].min2 : i_state[i].min1;
      o_msg[i].sign = i_state[i].sign ^ i_edge_sign[i];
      o_msg[i].mag = i_scale[raw];
      if (!i_use) begin
        o_msg[i] = '0;
      end
    end
  end

endmodule
