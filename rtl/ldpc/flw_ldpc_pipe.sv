// =============================================================================
// flw_ldpc_pipe.sv : decoder control pipeline and message steering
// =============================================================================

module flw_ldpc_pipe
  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sequencer
    input  stage_t               i_issue,
    input  logic                 i_round_start,
    input  logic   [ALPHA_W-1:0] i_alpha,
    output logic                 o_layer_checked,
    output logic                 o_layer_even,

    // Group banks
    output scale_table_t              o_scale,
    output logic         [GROUPS-1:0] o_state_re,
    output word_t        [GROUPS-1:0] o_state_raddr,
    output logic         [GROUPS-1:0] o_state_we,
    output word_t                     o_state_waddr,
    output logic         [GROUPS-1:0] o_sign_re,
    output code_column_t              o_sign_raddr,
    output logic         [GROUPS-1:0] o_sign_we,
    output code_column_t              o_sign_waddr,
    output pos_t         [GROUPS-1:0] o_pos,
    output logic         [GROUPS-1:0] o_use,
    output logic         [GROUPS-1:0] o_load_channel,
    input  msg_row_t     [GROUPS-1:0] i_rebuilt,

    // Barrel shifters
    output logic [GROUPS-1:0][CODE_SHIFT_W-1:0] o_amount,

    // Check stage
    output msg_row_t                       o_bypass,
    output code_group_e                    o_own,
    output logic                           o_out_pass,
    output logic                           o_update,
    output logic                           o_first,
    output pos_t                           o_check_pos,
    input  logic        [Z-1:0]            i_hard,
    input  logic        [Z-1:0][MAG_W-1:0] i_extr,
    input  logic        [Z-1:0]            i_parity,

    // Output pass
    output logic          o_out_valid,
    output logic          o_out_final,
    output column_slots_t o_out_slots,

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
    $error("flw_ldpc_pipe: the pipeline needs a buffer read latency of at least 3");
  end

  // The output pass reads column j + distance while it writes column j
  if ((COMMIT_STAGE % 2) != 1) begin : g_parity_check
    $error("flw_ldpc_pipe: read-to-write distance must be odd");
  end

  if (hazard_count(HAZARD_GAP) != 0) begin : g_hazard_check
    $error("flw_ldpc_pipe: schedule reads a column of the previous layer too early");
  end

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
    end else if (i_round_start) begin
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
      ctl_q[0] <= i_issue;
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
    end else if (i_round_start) begin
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
  // Own-message bypass
  // ===========================================================================

  msg_row_t bypass_r;
  msg_row_t bypass_sum_r;
  logic data_out_pass;
  code_group_e data_group;

  assign data_out_pass = ctl_q[DATA_STAGE].out_pass;
  assign data_group = ctl_q[DATA_STAGE].group;

  // Message of the current group; a compare per group, so that no group code
  // past the last bank is read
  msg_row_t data_rebuilt;

  always_comb begin
    data_rebuilt = i_rebuilt[0];
    for (int g = 1; g < GROUPS; g++) begin
      if (int'(data_group) == g) begin
        data_rebuilt = i_rebuilt[g];
      end
    end
  end

  // The unrotated own message waits beside the rotators for the APP
  always_ff @(posedge i_clk) begin
    bypass_r     <= data_out_pass ? i_llr_rdata : data_rebuilt;
    bypass_sum_r <= bypass_r;
  end

  // ===========================================================================
  // Layer parity
  // ===========================================================================

  logic [PARITY_GROUPS-1:0] parity_partial_r;
  logic checked_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PARITY_GROUPS; p++) begin
      parity_partial_r[p] <= |i_parity[p*PARITY_GROUP+:PARITY_GROUP];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r <= 1'b0;
    end else begin
      checked_r <= |state_we;
    end
  end

  assign o_layer_checked = checked_r;
  assign o_layer_even = !(|parity_partial_r);

  // ===========================================================================
  // LLR array requests
  // ===========================================================================

  logic out_valid;

  assign out_valid = ctl_q[CHECK_STAGE].valid && ctl_q[CHECK_STAGE].out_pass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_llr_req.rd_en <= 1'b0;
      o_llr_req.wr_en <= 1'b0;
    end else begin
      o_llr_req.rd_en <= i_issue.valid;
      o_llr_req.wr_en <= out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_llr_req.rd_row      <= i_issue.column;
    o_llr_req.rd_quarters <= '1;
    o_llr_req.wr_row      <= ctl_q[CHECK_STAGE].column;
    o_llr_req.wr_quarters <= '1;
    for (int i = 0; i < Z; i++) begin
      o_llr_req.wr_data[i*LLR_FIELD_W+:LLR_FIELD_W] <= {i_hard[i], i_extr[i]};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_scale       = scale_r;
  assign o_state_re    = state_re_r;
  assign o_state_raddr = state_raddr_r;
  assign o_state_we    = state_we;
  assign o_state_waddr = ctl_q[COMMIT_STAGE].word;
  assign o_sign_re     = bank_re;
  assign o_sign_raddr  = ctl_q[READ_STAGE].column;
  assign o_sign_we     = sign_we;
  assign o_sign_waddr  = ctl_q[CHECK_STAGE].column;
  assign o_use         = use_r;
  assign o_amount      = amount_q[SHIFT_STAGE];
  assign o_bypass      = bypass_sum_r;
  assign o_own         = ctl_q[SUM_STAGE].group;
  assign o_out_pass    = ctl_q[SUM_STAGE].out_pass;
  assign o_update      = ctl_q[CHECK_STAGE].valid && !ctl_q[CHECK_STAGE].out_pass;
  assign o_first       = ctl_q[CHECK_STAGE].first;
  assign o_check_pos   = ctl_q[CHECK_STAGE].pos;
  assign o_out_valid   = out_valid;
  assign o_out_final   = ctl_q[CHECK_STAGE].final_column;
  assign o_out_slots   = slot_q[CHECK_STAGE];

  for (genvar g = 0; g < GROUPS; g++) begin : g_bank_out
    assign o_pos[g]          = slot_q[DATA_STAGE][g].pos;
    assign o_load_channel[g] = !data_out_pass && (int'(data_group) == g);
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

  a_own_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_q[1].valid && !ctl_q[1].out_pass |->
      slot_q[1][ctl_q[1].group].valid && slot_q[1][ctl_q[1].group].pos == ctl_q[1].pos
      && slot_q[1][ctl_q[1].group].word == ctl_q[1].word);

endmodule
