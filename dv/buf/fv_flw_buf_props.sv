// =============================================================================
// fv_flw_buf_props.sv : array access only by the owning unit
// =============================================================================

module fv_flw_buf_props
  import flw_pkg::*;
(
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input sample_owner_e [SLOTS-1:0]                   i_sample_owner,
    input llr_owner_e    [SLOTS-1:0]                   i_llr_owner,
    input sample_req_t                                 i_fe_sample_req,
    input sample_req_t                                 i_det_sample_req,
    input llr_req_t                                    i_det_llr_req,
    input llr_req_t                                    i_ldpc_llr_req,
    input llr_req_t                                    i_fmt_llr_req,
    // Requests of the merge engine
    input sample_req_t                                 merge_read_req,
    input sample_req_t                                 acc_sample_req,
    input llr_req_t                                    acc_llr_req,
    input logic                                        merge_busy,
    // Access at each slot's arrays, one cycle after the request
    input logic          [SLOTS-1:0]                   sample_en,
    input logic          [SLOTS-1:0]                   sample_we,
    input logic          [SLOTS-1:0][       ROW_W-1:0] sample_addr,
    input logic          [SLOTS-1:0][SAMPLE_ROW_W-1:0] sample_wdata,
    input llr_req_t      [SLOTS-1:0]                   llr_slot_req
);

  localparam int unsigned PORTS = 4;
  localparam int unsigned PORT_FMT = 2;
  localparam int unsigned PORT_ACC = 3;

  // ===========================================================================
  // Owners and requests of the previous cycle
  // ===========================================================================

  logic valid_r;
  logic [SLOTS-1:0] fe_owned_r;
  logic [SLOTS-1:0] det_owned_r;
  logic [SLOTS-1:0] merge_owned_r;
  logic [SLOTS-1:0] acc_owned_r;
  logic [PORTS-1:0][SLOTS-1:0] llr_owned_r;
  sample_req_t fe_req_r;
  sample_req_t det_req_r;
  sample_req_t merge_req_r;
  sample_req_t acc_req_r;
  llr_req_t [PORTS-1:0] llr_req_r;

  always_ff @(posedge i_clk) begin
    valid_r <= i_rst_n;
    for (int s = 0; s < SLOTS; s++) begin
      fe_owned_r[s]            <= (i_sample_owner[s] == SAMPLE_FE);
      det_owned_r[s]           <= (i_sample_owner[s] == SAMPLE_DET);
      merge_owned_r[s]         <= (i_sample_owner[s] == SAMPLE_MERGE) && (s != ACC_SLOT);
      acc_owned_r[s]           <= (i_sample_owner[s] == SAMPLE_ACC_MERGE) && (s == ACC_SLOT);
      llr_owned_r[0][s]        <= (i_llr_owner[s] == LLR_DET);
      llr_owned_r[1][s]        <= (i_llr_owner[s] == LLR_LDPC);
      llr_owned_r[2][s]        <= (i_llr_owner[s] == LLR_FMT);
      llr_owned_r[PORT_ACC][s] <= (i_llr_owner[s] == LLR_ACC_MERGE) && (s == ACC_SLOT);
    end
    fe_req_r            <= i_fe_sample_req;
    det_req_r           <= i_det_sample_req;
    merge_req_r         <= merge_read_req;
    acc_req_r           <= acc_sample_req;
    llr_req_r[0]        <= i_det_llr_req;
    llr_req_r[1]        <= i_ldpc_llr_req;
    llr_req_r[2]        <= i_fmt_llr_req;
    llr_req_r[PORT_ACC] <= acc_llr_req;
  end

  // ===========================================================================
  // Merge engine requests
  // ===========================================================================

  // The engine's requests follow the same rules as the units' requests: only
  // while it owns the arrays, rows in range, and an LLR read and write in
  // one cycle only in different RAMs. While it runs, flw_sched holds its
  // owners.
  logic merge_rules;

  always_comb begin
    logic merge_owned;
    merge_owned = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (s != ACC_SLOT) begin
        merge_owned = merge_owned || (i_sample_owner[s] == SAMPLE_MERGE);
      end
    end
    merge_rules = (!merge_read_req.en || (merge_owned && (merge_read_req.row < ROW_W'(COLUMNS))))
                && (!acc_sample_req.en || ((i_sample_owner[ACC_SLOT] == SAMPLE_ACC_MERGE)
                                           && (acc_sample_req.row < ROW_W'(COLUMNS))))
                && (!acc_llr_req.rd_en || ((i_llr_owner[ACC_SLOT] == LLR_ACC_MERGE)
                                           && (acc_llr_req.rd_row < ROW_W'(COLUMNS))))
                && (!acc_llr_req.wr_en || ((i_llr_owner[ACC_SLOT] == LLR_ACC_MERGE)
                                           && (acc_llr_req.wr_row < ROW_W'(COLUMNS))))
                && (!(acc_llr_req.rd_en && acc_llr_req.wr_en)
                    || (acc_llr_req.rd_row[0] != acc_llr_req.wr_row[0])
                    || ((acc_llr_req.rd_quarters & acc_llr_req.wr_quarters) == '0))
                && (!merge_busy || (merge_owned && (i_sample_owner[ACC_SLOT] == SAMPLE_ACC_MERGE)
                                    && (i_llr_owner[ACC_SLOT] == LLR_ACC_MERGE)));
  end

`ifdef FORMAL
  m_merge_rules :
  assume property (@(posedge i_clk) !i_rst_n || merge_rules);
`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Every access at an array is the request of the unit that owned the slot
  // in the request cycle, with that unit's row, kind and write data, and
  // every request of an owner reaches its array. The detector and the
  // formatter never write.
  logic rule_sample_access;
  logic rule_llr_access;

  always_comb begin
    rule_sample_access = 1'b1;
    rule_llr_access    = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      logic fe_hit;
      logic det_hit;
      logic merge_hit;
      logic acc_hit;
      logic llr_hit;
      fe_hit = fe_owned_r[s] && fe_req_r.en;
      det_hit = det_owned_r[s] && det_req_r.en;
      merge_hit = merge_owned_r[s] && merge_req_r.en;
      acc_hit = acc_owned_r[s] && acc_req_r.en;
      rule_sample_access = rule_sample_access
          && (sample_en[s] == (fe_hit || det_hit || merge_hit || acc_hit))
          && (!fe_hit || (sample_we[s] == fe_req_r.we) && (sample_addr[s] == fe_req_r.row)
              && (!fe_req_r.we || (sample_wdata[s] == fe_req_r.wdata)))
          && (!det_hit || fe_hit || (!sample_we[s] && (sample_addr[s] == det_req_r.row)))
          && (!merge_hit || (sample_we[s] == merge_req_r.we) && (sample_addr[s] == merge_req_r.row)
              && (!merge_req_r.we || (sample_wdata[s] == merge_req_r.wdata)))
          && (!acc_hit || (sample_we[s] == acc_req_r.we) && (sample_addr[s] == acc_req_r.row)
              && (!acc_req_r.we || (sample_wdata[s] == acc_req_r.wdata)));
      llr_hit = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (llr_owned_r[p][s]) begin
          llr_hit = 1'b1;
          rule_llr_access = rule_llr_access
              && (llr_slot_req[s].rd_en == llr_req_r[p].rd_en)
              && (llr_slot_req[s].wr_en == (llr_req_r[p].wr_en && (p != PORT_FMT)))
              && (!llr_slot_req[s].rd_en || (llr_slot_req[s].rd_row == llr_req_r[p].rd_row)
                  && (llr_slot_req[s].rd_quarters == llr_req_r[p].rd_quarters))
              && (!llr_slot_req[s].wr_en || (llr_slot_req[s].wr_row == llr_req_r[p].wr_row)
                  && (llr_slot_req[s].wr_quarters == llr_req_r[p].wr_quarters)
                  && (llr_slot_req[s].wr_data == llr_req_r[p].wr_data));
        end
      end
      rule_llr_access = rule_llr_access
          && (llr_hit || (!llr_slot_req[s].rd_en && !llr_slot_req[s].wr_en));
    end
  end

`ifndef FORMAL
  a_sample_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !valid_r) rule_sample_access);

  a_llr_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !valid_r) rule_llr_access);
`else
  f_sample_access :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r || rule_sample_access);
  f_llr_access :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r || rule_llr_access);
`endif

endmodule
