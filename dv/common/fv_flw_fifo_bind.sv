// =============================================================================
// fv_flw_fifo_bind.sv : binds the FIFO properties into every flw_fifo
// =============================================================================

bind flw_fifo fv_flw_fifo_props #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_props (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .o_ready(o_ready),
    .i_data (i_data),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_data (o_data)
);
