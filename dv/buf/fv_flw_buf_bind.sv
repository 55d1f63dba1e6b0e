// =============================================================================
// fv_flw_buf_bind.sv : binds the access properties into flw_buf
// =============================================================================

bind flw_buf fv_flw_buf_props u_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_sample_owner  (i_sample_owner),
    .i_llr_owner     (i_llr_owner),
    .i_fe_sample_req (i_fe_sample_req),
    .i_det_sample_req(i_det_sample_req),
    .i_det_llr_req   (i_det_llr_req),
    .i_ldpc_llr_req  (i_ldpc_llr_req),
    .i_fmt_llr_req   (i_fmt_llr_req),
    .merge_read_req  (merge_read_req),
    .acc_sample_req  (acc_sample_req),
    .acc_llr_req     (acc_llr_req),
    .merge_busy      (merge_busy),
    .sample_en       ({g_slot[2].sample_en, g_slot[1].sample_en, g_slot[0].sample_en}),
    .sample_we       ({g_slot[2].sample_we, g_slot[1].sample_we, g_slot[0].sample_we}),
    .sample_addr     ({g_slot[2].sample_addr, g_slot[1].sample_addr, g_slot[0].sample_addr}),
    .sample_wdata    ({g_slot[2].sample_wdata, g_slot[1].sample_wdata, g_slot[0].sample_wdata}),
    .llr_slot_req    ({g_slot[2].llr_slot_req, g_slot[1].llr_slot_req, g_slot[0].llr_slot_req})
);
