// =============================================================================
// fv_flw_fmt.sv : formal environment of the read formatter
// =============================================================================

module fv_flw_fmt
  import flw_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start,
    input fmt_cmd_t                 i_cmd,
    input logic     [LLR_ROW_W-1:0] i_llr_rdata,
    input logic                     i_rd_tready
);

  logic ready;
  logic done;
  llr_req_t llr_req;
  logic rd_tvalid;
  logic [AXI_W-1:0] rd_tdata;
  logic rd_tlast;
  logic [RD_TUSER_W-1:0] rd_tuser;
  logic stat_valid;
  status_t stat;

  flw_fmt u_fmt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_cmd       (i_cmd),
      .o_ready     (ready),
      .o_done      (done),
      .o_llr_req   (llr_req),
      .i_llr_rdata (i_llr_rdata),
      .o_rd_tvalid (rd_tvalid),
      .i_rd_tready (i_rd_tready),
      .o_rd_tdata  (rd_tdata),
      .o_rd_tlast  (rd_tlast),
      .o_rd_tuser  (rd_tuser),
      .o_stat_valid(stat_valid),
      .o_stat      (stat)
  );

  // The scheduler starts a sector only while the formatter is ready
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !initial_r || !i_rst_n);
  m_start_ready :
  assume property (@(posedge i_clk) !i_start || ready);

endmodule
