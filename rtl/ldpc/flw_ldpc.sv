// =============================================================================
// flw_ldpc.sv : layered normalized min-sum decoder
// =============================================================================

module flw_ldpc
  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command from the scheduler
    input  logic                       i_start,
    input  ldpc_cmd_t                  i_cmd,
    input  logic         [ALPHA_W-1:0] i_alpha,
    input  logic                       i_stop,
    output logic                       o_busy,
    output logic                       o_done,
    output ldpc_result_t               o_result,

    // LLR array
    output llr_req_t                 o_llr_req,
    input  logic     [LLR_ROW_W-1:0] i_llr_rdata
);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  stage_t issue;
  logic round_start;
  logic layer_checked;
  logic layer_even;
  logic out_final;
  logic syndrome_zero;
  logic [CHANGED_W-1:0] changed;

  flw_ldpc_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_cmd          (i_cmd),
      .i_stop         (i_stop),
      .o_round_start  (round_start),
      .o_busy         (o_busy),
      .o_done         (o_done),
      .o_result       (o_result),
      .o_issue        (issue),
      .i_layer_checked(layer_checked),
      .i_layer_even   (layer_even),
      .i_out_final    (out_final),
      .i_syndrome_zero(syndrome_zero),
      .i_changed      (changed)
  );

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  scale_table_t scale;
  logic [GROUPS-1:0] state_re;
  word_t [GROUPS-1:0] state_raddr;
  logic [GROUPS-1:0] state_we;
  word_t state_waddr;
  logic [GROUPS-1:0] sign_re;
  code_column_t sign_raddr;
  logic [GROUPS-1:0] sign_we;
  code_column_t sign_waddr;
  pos_t [GROUPS-1:0] pos;
  logic [GROUPS-1:0] use_msg;
  logic [GROUPS-1:0] load_channel;
  msg_row_t [GROUPS-1:0] rebuilt;
  logic [GROUPS-1:0][CODE_SHIFT_W-1:0] amount;
  msg_row_t bypass;
  code_group_e own;
  logic sum_out_pass;
  logic check_update;
  logic check_first;
  pos_t check_pos;
  logic [Z-1:0] hard;
  logic [Z-1:0][MAG_W-1:0] extr;
  logic [Z-1:0] parity;
  logic out_valid;
  logic out_final_column;
  column_slots_t out_slots;

  flw_ldpc_pipe u_pipe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue        (issue),
      .i_round_start  (round_start),
      .i_alpha        (i_alpha),
      .o_layer_checked(layer_checked),
      .o_layer_even   (layer_even),
      .o_scale        (scale),
      .o_state_re     (state_re),
      .o_state_raddr  (state_raddr),
      .o_state_we     (state_we),
      .o_state_waddr  (state_waddr),
      .o_sign_re      (sign_re),
      .o_sign_raddr   (sign_raddr),
      .o_sign_we      (sign_we),
      .o_sign_waddr   (sign_waddr),
      .o_pos          (pos),
      .o_use          (use_msg),
      .o_load_channel (load_channel),
      .i_rebuilt      (rebuilt),
      .o_amount       (amount),
      .o_bypass       (bypass),
      .o_own          (own),
      .o_out_pass     (sum_out_pass),
      .o_update       (check_update),
      .o_first        (check_first),
      .o_check_pos    (check_pos),
      .i_hard         (hard),
      .i_extr         (extr),
      .i_parity       (parity),
      .o_out_valid    (out_valid),
      .o_out_final    (out_final_column),
      .o_out_slots    (out_slots),
      .o_llr_req      (o_llr_req),
      .i_llr_rdata    (i_llr_rdata)
  );

  // ===========================================================================
  // Banks and message rebuild
  // ===========================================================================

  layer_state_t check_state;
  logic [Z-1:0] check_sign;
  msg_row_t [GROUPS-1:0] rotate_in_r;
  msg_row_t [GROUPS-1:0] rotated;

  for (genvar g = 0; g < GROUPS; g++) begin : g_bank
    flw_ldpc_bank u_bank (
        .i_clk         (i_clk),
        .i_state_re    (state_re[g]),
        .i_state_raddr (state_raddr[g]),
        .i_state_we    (state_we[g]),
        .i_state_waddr (state_waddr),
        .i_state_wdata (check_state),
        .i_sign_re     (sign_re[g]),
        .i_sign_raddr  (sign_raddr),
        .i_sign_we     (sign_we[g]),
        .i_sign_waddr  (sign_waddr),
        .i_sign_wdata  (check_sign),
        .i_pos         (pos[g]),
        .i_use         (use_msg[g]),
        .i_scale       (scale),
        .i_load_channel(load_channel[g]),
        .i_channel     (i_llr_rdata),
        .o_rebuilt     (rebuilt[g]),
        .o_rotate      (rotate_in_r[g])
    );
  end

  // ===========================================================================
  // Barrel shifters
  // ===========================================================================

  for (genvar g = 0; g < GROUPS; g++) begin : g_shifter
    flw_ldpc_shifter #(
        .FIELD_W(MSG_W)
    ) u_shifter (
        .i_clk   (i_clk),
        .i_data  (rotate_in_r[g]),
        .i_amount(amount[g]),
        .o_data  (rotated[g])
    );
  end

  // ===========================================================================
  // Check-node units
  // ===========================================================================

  logic [Z-1:0] channel_hard;

  flw_ldpc_check u_check (
      .i_clk         (i_clk),
      .i_msg         (rotated),
      .i_bypass      (bypass),
      .i_own         (own),
      .i_out_pass    (sum_out_pass),
      .i_update      (check_update),
      .i_first       (check_first),
      .i_pos         (check_pos),
      .o_sign        (check_sign),
      .o_hard        (hard),
      .o_extr        (extr),
      .o_channel_hard(channel_hard),
      .o_state       (check_state),
      .o_parity      (parity)
  );

  // ===========================================================================
  // Output pass
  // ===========================================================================

  flw_ldpc_syndrome u_syndrome (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (round_start),
      .i_valid        (out_valid),
      .i_final        (out_final_column),
      .i_slots        (out_slots),
      .i_hard         (hard),
      .i_channel_hard (channel_hard),
      .o_final        (out_final),
      .o_syndrome_zero(syndrome_zero),
      .o_changed      (changed)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_busy);

endmodule
