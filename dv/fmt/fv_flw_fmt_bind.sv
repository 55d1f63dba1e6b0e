// =============================================================================
// fv_flw_fmt_bind.sv : binds the framing properties into flw_fmt
// =============================================================================

bind flw_fmt fv_flw_fmt_props u_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (i_start),
    .i_cmd       (i_cmd),
    .o_ready     (o_ready),
    .o_done      (o_done),
    .o_llr_req   (o_llr_req),
    .o_rd_tvalid (o_rd_tvalid),
    .i_rd_tready (i_rd_tready),
    .o_rd_tlast  (o_rd_tlast),
    .o_rd_tuser  (o_rd_tuser),
    .o_stat_valid(o_stat_valid),
    .o_stat      (o_stat)
);
