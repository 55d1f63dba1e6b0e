// =============================================================================
// flw_ldpc_bank.sv : check-state and edge-sign bank of one group
// =============================================================================

module flw_ldpc_bank
  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_ldpc_pkg::*;
#(
    parameter int unsigned ROWS = Z
) (
    input logic i_clk,

    // Check-state bank
    input logic                  i_state_re,
    input word_t                 i_state_raddr,
    input logic                  i_state_we,
    input word_t                 i_state_waddr,
    input row_state_t [ROWS-1:0] i_state_wdata,

    // Edge-sign bank
    input logic                    i_sign_re,
    input code_column_t            i_sign_raddr,
    input logic                    i_sign_we,
    input code_column_t            i_sign_waddr,
    input logic         [ROWS-1:0] i_sign_wdata,

    // Message rebuild
    input  pos_t                    i_pos,
    input  logic                    i_use,
    input  scale_table_t            i_scale,
    input  logic                    i_load_channel,
    input  msg_t         [ROWS-1:0] i_channel,
    output msg_t         [ROWS-1:0] o_rebuilt,
    output msg_t         [ROWS-1:0] o_rotate
);

  // ===========================================================================
  // Banks
  // ===========================================================================

  row_state_t [ROWS-1:0] state;
  logic [ROWS-1:0] edge_sign;

  flw_ram_1r1w #(
      .DEPTH(GROUP_LAYERS),
      .WIDTH(ROWS * ROW_STATE_W)
  ) u_state_bank (
      .i_clk  (i_clk),
      .i_re   (i_state_re),
      .i_raddr(i_state_raddr),
      .o_rdata(state),
      .i_we   (i_state_we),
      .i_waddr(i_state_waddr),
      .i_wdata(i_state_wdata)
  );

  flw_ram_1r1w #(
      .DEPTH(CODE_COLUMNS),
      .WIDTH(ROWS)
  ) u_sign_bank (
      .i_clk  (i_clk),
      .i_re   (i_sign_re),
      .i_raddr(i_sign_raddr),
      .o_rdata(edge_sign),
      .i_we   (i_sign_we),
      .i_waddr(i_sign_waddr),
      .i_wdata(i_sign_wdata)
  );

  // ===========================================================================
  // Message rebuild
  // ===========================================================================

  flw_ldpc_rebuild #(
      .ROWS(ROWS)
  ) u_rebuild (
      .i_state    (state),
      .i_edge_sign(edge_sign),
      .i_pos      (i_pos),
      .i_use      (i_use),
      .i_scale    (i_scale),
      .o_msg      (o_rebuilt)
  );

  // The own bank's rotator carries the channel row during the layers
  always_ff @(posedge i_clk) begin
    o_rotate <= i_load_channel ? i_channel : o_rebuilt;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The RAM returns old data on a same-address collision, which would be a
  // missed update here
  a_state_collision :
  assert property (@(posedge i_clk) i_state_we && i_state_re |-> i_state_waddr != i_state_raddr);

  a_sign_collision :
  assert property (@(posedge i_clk) i_sign_we && i_sign_re |-> i_sign_waddr != i_sign_raddr);

endmodule
