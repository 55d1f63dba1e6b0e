// =============================================================================
// fv_flw_buf.sv : formal environment of the sector buffer
// =============================================================================

module fv_flw_buf
  import flw_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input sample_owner_e [SLOTS-1:0] i_sample_owner,
    input llr_owner_e    [SLOTS-1:0] i_llr_owner,
    input sample_req_t               i_fe_sample_req,
    input sample_req_t               i_det_sample_req,
    input llr_req_t                  i_det_llr_req,
    input llr_req_t                  i_ldpc_llr_req,
    input llr_req_t                  i_fmt_llr_req,
    input logic                      i_merge_start,
    input merge_cmd_t                i_merge_cmd,
    input logic                      i_merge_clear
);

  logic [SAMPLE_ROW_W-1:0] det_sample_rdata;
  logic [LLR_ROW_W-1:0] det_llr_rdata;
  logic [LLR_ROW_W-1:0] ldpc_llr_rdata;
  logic [LLR_ROW_W-1:0] fmt_llr_rdata;
  logic merge_done;
  merge_result_t merge_result;

  flw_buf u_buf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sample_owner    (i_sample_owner),
      .i_llr_owner       (i_llr_owner),
      .i_fe_sample_req   (i_fe_sample_req),
      .i_det_sample_req  (i_det_sample_req),
      .o_det_sample_rdata(det_sample_rdata),
      .i_det_llr_req     (i_det_llr_req),
      .o_det_llr_rdata   (det_llr_rdata),
      .i_ldpc_llr_req    (i_ldpc_llr_req),
      .o_ldpc_llr_rdata  (ldpc_llr_rdata),
      .i_fmt_llr_req     (i_fmt_llr_req),
      .o_fmt_llr_rdata   (fmt_llr_rdata),
      .i_merge_start     (i_merge_start),
      .i_merge_cmd       (i_merge_cmd),
      .i_merge_clear     (i_merge_clear),
      .o_merge_done      (merge_done),
      .o_merge_result    (merge_result)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Owners and requests follow the interface rules that flw_buf asserts: one
  // array per unit and kind, requests only while owning one, rows in range,
  // and the accumulator's owners on slot 2 alone. The merge engine's own
  // requests are bounded by assumptions in fv_flw_buf_props.
  logic initial_r = 1'b1;
  logic rules_met;
  llr_req_t [2:0] llr_req;
  llr_owner_e [2:0] port_owner;

  assign llr_req    = {i_fmt_llr_req, i_ldpc_llr_req, i_det_llr_req};
  assign port_owner = {LLR_FMT, LLR_LDPC, LLR_DET};

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  always_comb begin
    int   fe_owned;
    int   det_owned;
    int   merge_owned;
    logic acc_slot_met;
    rules_met = 1'b1;
    fe_owned = 0;
    det_owned = 0;
    merge_owned = 0;
    acc_slot_met = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      fe_owned += int'(i_sample_owner[s] == SAMPLE_FE);
      det_owned += int'(i_sample_owner[s] == SAMPLE_DET);
      merge_owned += int'(i_sample_owner[s] == SAMPLE_MERGE);
      if (s == ACC_SLOT) begin
        acc_slot_met = acc_slot_met && (i_sample_owner[s] != SAMPLE_MERGE);
      end else begin
        acc_slot_met = acc_slot_met && (i_sample_owner[s] != SAMPLE_ACC)
                     && (i_sample_owner[s] != SAMPLE_ACC_MERGE) && (i_llr_owner[s] != LLR_ACC)
                     && (i_llr_owner[s] != LLR_ACC_MERGE);
      end
    end
    rules_met = (fe_owned <= 1) && (det_owned <= 1) && (merge_owned <= 1) && acc_slot_met
              && (!i_fe_sample_req.en || ((fe_owned == 1) && i_fe_sample_req.we
                                          && (i_fe_sample_req.row < ROW_W'(COLUMNS))))
              && (!i_det_sample_req.en || ((det_owned == 1) && !i_det_sample_req.we
                                           && (i_det_sample_req.row < ROW_W'(COLUMNS))))
              && !i_fmt_llr_req.wr_en;
    for (int p = 0; p < 3; p++) begin
      int owned;
      owned = 0;
      for (int s = 0; s < SLOTS; s++) begin
        owned += int'(i_llr_owner[s] == port_owner[p]);
      end
      rules_met = rules_met && (owned <= 1)
                && (!(llr_req[p].rd_en || llr_req[p].wr_en) || (owned == 1))
                && (!llr_req[p].rd_en || (llr_req[p].rd_row < ROW_W'(COLUMNS)))
                && (!llr_req[p].wr_en || (llr_req[p].wr_row < ROW_W'(COLUMNS)))
                && (!(llr_req[p].rd_en && llr_req[p].wr_en)
                    || (llr_req[p].rd_row[0] != llr_req[p].wr_row[0])
                    || ((llr_req[p].rd_quarters & llr_req[p].wr_quarters) == '0));
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !initial_r || !i_rst_n);
  m_rules :
  assume property (@(posedge i_clk) !i_rst_n || rules_met);

endmodule
