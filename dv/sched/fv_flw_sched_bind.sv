// =============================================================================
// fv_flw_sched_bind.sv : binds the scheduler properties into flw_sched
// =============================================================================

bind flw_sched fv_flw_sched_props #(
`ifdef FORMAL
    .RELEASE_BOUND(8)
`else
    .RELEASE_BOUND(48)
`endif
) u_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_announce    (i_announce),
    .i_announce_tag(i_announce_tag),
    .i_event       (i_event),
    .i_filling     (i_filling),
    .i_fill_rows   (i_fill_rows),
    .i_release_row (i_release_row),
    .o_array_free  (o_array_free),
    .o_queue_full  (o_queue_full),
    .o_sample_owner(o_sample_owner),
    .o_llr_owner   (o_llr_owner),
    .o_det_start   (o_det_start),
    .o_det_cmd     (o_det_cmd),
    .o_det_stop    (o_det_stop),
    .i_det_done    (i_det_done),
    .o_ldpc_start  (o_ldpc_start),
    .i_ldpc_done   (i_ldpc_done),
    .i_ldpc_result (i_ldpc_result),
    .i_train_en    (i_train_en),
    .o_train_pass  (o_train_pass),
    .o_train_skip  (o_train_skip),
    .o_fmt_start   (o_fmt_start),
    .o_fmt_cmd     (o_fmt_cmd),
    .i_fmt_done    (i_fmt_done),
    .o_lost        (o_lost),
    .o_merge_start (o_merge_start),
    .i_merge_done  (i_merge_done),
    // An averaged read is no training candidate, which the ports do not show
    .i_ldpc_avg    (ctrl_r[ldpc_entry_r].avg)
);
