// =============================================================================
// flw_gls_top.sv : block netlist shell for the top-level testbench
// =============================================================================

// The testbench reads unit ports and a few registers by hierarchical name in
// its front-end, training and gate tests, and binds probes into four units.
// The flat netlist has neither, so this shell gives the names as unknown
// values and the binds empty targets. Only tests that use none of them can
// pass on the netlist.

module flw_top (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [47:0] i_adc_data,
    output logic [ 7:0] o_vga_code,
    output logic [ 3:0] o_ctle_code,
    output logic        o_wb_valid,
    input  logic        i_wb_ready,
    output logic [ 7:0] o_wb_nrz,
    output logic [15:0] o_wb_precomp,
    input  logic        i_read_gate,
    input  logic        i_write_gate,
    input  logic        i_servo_gate,
    input  logic [47:0] i_frag_lba,
    input  logic [ 7:0] i_frag_tag,
    input  logic        i_frag_cont,
    input  logic [15:0] i_frag_len,
    input  logic        i_wr_tvalid,
    output logic        o_wr_tready,
    input  logic [31:0] i_wr_tdata,
    input  logic        i_wr_tlast,
    input  logic [ 7:0] i_wr_tuser,
    output logic        o_wst_valid,
    output logic [ 7:0] o_wst_tag,
    output logic [ 2:0] o_wst_code,
    output logic        o_rd_tvalid,
    input  logic        i_rd_tready,
    output logic [31:0] o_rd_tdata,
    output logic        o_rd_tlast,
    output logic [71:0] o_rd_tuser,
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq
);

  flw_top_netlist u_netlist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adc_data  (i_adc_data),
      .o_vga_code  (o_vga_code),
      .o_ctle_code (o_ctle_code),
      .o_wb_valid  (o_wb_valid),
      .i_wb_ready  (i_wb_ready),
      .o_wb_nrz    (o_wb_nrz),
      .o_wb_precomp(o_wb_precomp),
      .i_read_gate (i_read_gate),
      .i_write_gate(i_write_gate),
      .i_servo_gate(i_servo_gate),
      .i_frag_lba  (i_frag_lba),
      .i_frag_tag  (i_frag_tag),
      .i_frag_cont (i_frag_cont),
      .i_frag_len  (i_frag_len),
      .i_wr_tvalid (i_wr_tvalid),
      .o_wr_tready (o_wr_tready),
      .i_wr_tdata  (i_wr_tdata),
      .i_wr_tlast  (i_wr_tlast),
      .i_wr_tuser  (i_wr_tuser),
      .o_wst_valid (o_wst_valid),
      .o_wst_tag   (o_wst_tag),
      .o_wst_code  (o_wst_code),
      .o_rd_tvalid (o_rd_tvalid),
      .i_rd_tready (i_rd_tready),
      .o_rd_tdata  (o_rd_tdata),
      .o_rd_tlast  (o_rd_tlast),
      .o_rd_tuser  (o_rd_tuser),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_prdata    (o_prdata),
      .o_pready    (o_pready),
      .o_pslverr   (o_pslverr),
      .o_irq       (o_irq)
  );

  flw_gls_fe_view u_fe ();
  flw_gls_itr_view u_itr ();
  flw_gls_eq_view u_eq ();
  flw_gls_sync_view u_sync ();
  flw_gls_det_view u_det ();

endmodule

// Unit ports and registers named by the testbench, never driven
module flw_gls_fe_view;
  logic [flw_pkg::LANES-1:0][flw_pkg::FE_W-1:0] o_sample;
  logic o_valid;
  flw_pkg::read_mode_e o_mode;
  logic o_hold;
  logic [flw_pkg::VGA_W-1:0] vga_r;
  logic signed [flw_fe_pkg::EXPO_W-1:0] exponent_r;
  logic signed [flw_fe_pkg::EXPO_W:0] pending_r;
  logic signed [flw_fe_pkg::LOOP_W-1:0] offset_r;
endmodule

module flw_gls_itr_view;
  flw_pkg::itr_word_t o_word;
  logic o_acq_done;
  logic o_error;
endmodule

module flw_gls_eq_view;
  flw_pkg::eq_word_t o_word;
endmodule

module flw_gls_sync_view;
  flw_pkg::read_mode_e o_mode;
  logic o_hold;
  flw_pkg::sample_req_t o_sample_req;
  flw_pkg::sync_event_t o_event;
  flw_pkg::read_mode_e mode_r;
  logic rise;
  logic fall;
endmodule

module flw_gls_det_view;
  logic i_start;
  flw_pkg::det_cmd_t i_cmd;
  logic i_stop;
  logic o_busy;
  logic o_done;
  flw_pkg::sample_req_t o_sample_req;
  logic [flw_pkg::SAMPLE_ROW_W-1:0] i_sample_rdata;
  flw_pkg::llr_req_t o_llr_req;
  logic [flw_pkg::LLR_ROW_W-1:0] i_llr_rdata;
  flw_pkg::train_cfg_t i_train_cfg;
  flw_pkg::predictor_set_t i_pred_active;
  logic i_train_load;
  logic i_train_taken;
  logic o_train_pending;
  flw_pkg::predictor_set_t o_train_set;
endmodule
