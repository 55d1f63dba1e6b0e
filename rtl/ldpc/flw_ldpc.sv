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

  localparam int unsigned SHIFT_STAGE = DATA_STAGE + 1;
  localparam int unsigned SUM_STAGE = DATA_STAGE + 2;
  localparam int unsigned CHECK_STAGE = SIGN_STAGE;
  localparam int unsigned LAST_STAGE = COMMIT_STAGE;
  localparam int unsigned PARITY_GROUP = 16;
  localparam int unsigned PARITY_GROUPS = Z / PARITY_GROUP;

  // ===========================================================================
  // Build checks
  // ===========================================================================

  if (BUF_READ_LATENCY < 3) begin : g_latency_check
    $error("flw_ldpc: the pipeline needs a buffer read latency of at least 3");
  end

  // The output pass reads column j + distance while it writes column j
  if ((COMMIT_STAGE % 2) != 1) begin : g_parity_check
    $error("flw_ldpc: read-to-write distance must be odd");
  end

  if (hazard_count(HAZARD_GAP) != 0) begin : g_hazard_check
    $error("flw_ldpc: schedule reads a column of the previous layer too early");
  end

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
  // Normalization table
  // ===========================================================================

  // Scaled magnitude floor((m * f + 4) / 8), f = 1..7 or 8 for a zero code
  scale_table_t scale_r;
  logic [ALPHA_W:0] factor;

  assign factor = (i_alpha == '0) ? (ALPHA_W + 1)'(8) : {1'b0, i_alpha};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r <= '0;
    end else if (round_start) begin
      for (int m = 0; m <= MAG_MAX; m++) begin
        scale_r[m] <= mag_t'((m * int'(factor) + 4) >> 3);
      end
    end
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  stage_t ctl_q[LAST_STAGE+1];
  column_slots_t slot_q[1:LAST_STAGE];
  logic [GROUPS-1:0][CODE_SHIFT_W-1:0] amount_q[2:LAST_STAGE];
  column_slots_t slot_lookup;
  logic [GROUPS-1:0][CODE_SHIFT_W-1:0] amount;

  assign slot_lookup = COLUMN_ROM[ctl_q[0].column];

  // Shift of each bank's rotator into the current row order
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (ctl_q[1].out_pass) begin
        amount[g] = -slot_q[1][g].shift;
      end else if (int'(ctl_q[1].group) == g) begin
        amount[g] = ctl_q[1].shift;
      end else begin
        amount[g] = ctl_q[1].shift - slot_q[1][g].shift;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= LAST_STAGE; k++) begin
        ctl_q[k] <= '0;
      end
    end else begin
      ctl_q[0] <= issue;
      for (int k = 1; k <= LAST_STAGE; k++) begin
        ctl_q[k] <= ctl_q[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_q[1]   <= slot_lookup;
    amount_q[2] <= amount;
    slot_q[2]   <= slot_q[1];
    for (int k = 3; k <= LAST_STAGE; k++) begin
      slot_q[k]   <= slot_q[k-1];
      amount_q[k] <= amount_q[k-1];
    end
  end

  // ===========================================================================
  // Bank controls
  // ===========================================================================

  logic [GROUPS-1:0][GROUP_LAYERS-1:0] committed_r;
  logic [GROUPS-1:0] bank_re;
  logic [GROUPS-1:0] sign_we;
  logic [GROUPS-1:0] state_we;
  layer_state_t check_state;
  logic [Z-1:0] check_sign;
  logic [GROUPS-1:0] use_r;
  logic [GROUPS-1:0] state_re_r;
  word_t [GROUPS-1:0] state_raddr_r;

  // The state banks are registers whose read enable and address each fan out
  // to a whole layer of check state, so both are taken from registers loaded
  // beside ctl_q[READ_STAGE] rather than from the reset port and the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_re_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        state_re_r[g] <= ctl_q[READ_STAGE-1].valid && slot_q[READ_STAGE-1][g].valid;
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      state_raddr_r[g] <= slot_q[READ_STAGE-1][g].word;
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_enable
    // Enables are gated by reset because the pipeline holds random state until
    // the first reset edge
    assign bank_re[g] = i_rst_n && ctl_q[READ_STAGE].valid && slot_q[READ_STAGE][g].valid;
    assign sign_we[g] = i_rst_n && ctl_q[CHECK_STAGE].valid && !ctl_q[CHECK_STAGE].out_pass
                      && (int'(ctl_q[CHECK_STAGE].group) == g);
    assign state_we[g] = i_rst_n && ctl_q[COMMIT_STAGE].valid && !ctl_q[COMMIT_STAGE].out_pass
                       && ctl_q[COMMIT_STAGE].last && (int'(ctl_q[COMMIT_STAGE].group) == g);
  end

  // A layer not yet committed in this round contributes nothing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= '0;
    end else if (round_start) begin
      committed_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (state_we[g]) begin
          committed_r[g][ctl_q[COMMIT_STAGE].word] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      use_r[g] <= slot_q[READ_STAGE][g].valid && committed_r[g][slot_q[READ_STAGE][g].word];
    end
  end

  // ===========================================================================
  // Banks and message rebuild
  // ===========================================================================

  msg_row_t channel;
  msg_row_t [GROUPS-1:0] rebuilt;
  msg_row_t [GROUPS-1:0] rotate_in_r;
  msg_row_t [GROUPS-1:0] rotated;
  msg_row_t bypass_r;
  msg_row_t bypass_sum_r;
  logic data_out_pass;
  code_group_e data_group;

  assign channel = i_llr_rdata;
  assign data_out_pass = ctl_q[DATA_STAGE].out_pass;
  assign data_group = ctl_q[DATA_STAGE].group;

  for (genvar g = 0; g < GROUPS; g++) begin : g_bank
    flw_ldpc_bank u_bank (
        .i_clk         (i_clk),
        .i_state_re    (state_re_r[g]),
        .i_state_raddr (state_raddr_r[g]),
        .i_state_we    (state_we[g]),
        .i_state_waddr (ctl_q[COMMIT_STAGE].word),
        .i_state_wdata (check_state),
        .i_sign_re     (bank_re[g]),
        .i_sign_raddr  (ctl_q[READ_STAGE].column),
        .i_sign_we     (sign_we[g]),
        .i_sign_waddr  (ctl_q[CHECK_STAGE].column),
        .i_sign_wdata  (check_sign),
        .i_pos         (slot_q[DATA_STAGE][g].pos),
        .i_use         (use_r[g]),
        .i_scale       (scale_r),
        .i_load_channel(!data_out_pass && (int'(data_group) == g)),
        .i_channel     (channel),
        .o_rebuilt     (rebuilt[g]),
        .o_rotate      (rotate_in_r[g])
    );
  end

  // Message of the current group; a compare per group, so that no group code
  // past the last bank is read
  msg_row_t data_rebuilt;

  always_comb begin
    data_rebuilt = rebuilt[0];
    for (int g = 1; g < GROUPS; g++) begin
      if (int'(data_group) == g) begin
        data_rebuilt = rebuilt[g];
      end
    end
  end

  // The unrotated own message waits beside the rotators for the APP
  always_ff @(posedge i_clk) begin
    bypass_r     <= data_out_pass ? channel : data_rebuilt;
    bypass_sum_r <= bypass_r;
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
        .i_amount(amount_q[SHIFT_STAGE][g]),
        .o_data  (rotated[g])
    );
  end

  // ===========================================================================
  // Check-node units
  // ===========================================================================

  logic [Z-1:0] hard;
  logic [Z-1:0] channel_hard;
  logic [Z-1:0][MAG_W-1:0] extr;
  logic [Z-1:0] parity;
  logic check_update;

  assign check_update = ctl_q[CHECK_STAGE].valid && !ctl_q[CHECK_STAGE].out_pass;

  flw_ldpc_check u_check (
      .i_clk         (i_clk),
      .i_msg         (rotated),
      .i_bypass      (bypass_sum_r),
      .i_own         (ctl_q[SUM_STAGE].group),
      .i_out_pass    (ctl_q[SUM_STAGE].out_pass),
      .i_update      (check_update),
      .i_first       (ctl_q[CHECK_STAGE].first),
      .i_pos         (ctl_q[CHECK_STAGE].pos),
      .o_sign        (check_sign),
      .o_hard        (hard),
      .o_extr        (extr),
      .o_channel_hard(channel_hard),
      .o_state       (check_state),
      .o_parity      (parity)
  );

  // ===========================================================================
  // Layer parity
  // ===========================================================================

  logic [PARITY_GROUPS-1:0] parity_partial_r;
  logic checked_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PARITY_GROUPS; p++) begin
      parity_partial_r[p] <= |parity[p*PARITY_GROUP+:PARITY_GROUP];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r <= 1'b0;
    end else begin
      checked_r <= |state_we;
    end
  end

  assign layer_checked = checked_r;
  assign layer_even = !(|parity_partial_r);

  // ===========================================================================
  // Output pass
  // ===========================================================================

  logic out_valid;

  assign out_valid = ctl_q[CHECK_STAGE].valid && ctl_q[CHECK_STAGE].out_pass;

  flw_ldpc_syndrome u_syndrome (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (round_start),
      .i_valid        (out_valid),
      .i_final        (ctl_q[CHECK_STAGE].final_column),
      .i_slots        (slot_q[CHECK_STAGE]),
      .i_hard         (hard),
      .i_channel_hard (channel_hard),
      .o_final        (out_final),
      .o_syndrome_zero(syndrome_zero),
      .o_changed      (changed)
  );

  // ===========================================================================
  // LLR array requests
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_llr_req.rd_en <= 1'b0;
      o_llr_req.wr_en <= 1'b0;
    end else begin
      o_llr_req.rd_en <= issue.valid;
      o_llr_req.wr_en <= out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_llr_req.rd_row      <= issue.column;
    o_llr_req.rd_quarters <= '1;
    o_llr_req.wr_row      <= ctl_q[CHECK_STAGE].column;
    o_llr_req.wr_quarters <= '1;
    for (int i = 0; i < Z; i++) begin
      o_llr_req.wr_data[i*LLR_FIELD_W+:LLR_FIELD_W] <= {hard[i], extr[i]};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_llr_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_req.rd_en && o_llr_req.wr_en |->
      (o_llr_req.rd_row[0] != o_llr_req.wr_row[0])
      || ((o_llr_req.rd_quarters & o_llr_req.wr_quarters) == '0));

  a_write_in_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_req.wr_en |-> !o_llr_req.rd_en || ctl_q[0].out_pass);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_own_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_q[1].valid && !ctl_q[1].out_pass |->
      slot_q[1][ctl_q[1].group].valid && slot_q[1][ctl_q[1].group].pos == ctl_q[1].pos
      && slot_q[1][ctl_q[1].group].word == ctl_q[1].word);

  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_busy);

endmodule
