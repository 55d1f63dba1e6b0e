// =============================================================================
// flw_top.sv : read/write channel top level
// =============================================================================

module flw_top
  import flw_pkg::*;
  import flw_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADC and analog control
    input  logic [ LANES-1:0][ADC_W-1:0] i_adc_data,
    output logic [ VGA_W-1:0]            o_vga_code,
    output logic [CTLE_W-1:0]            o_ctle_code,

    // Write bus
    output logic                            o_wb_valid,
    input  logic                            i_wb_ready,
    output logic [LANES-1:0]                o_wb_nrz,
    output logic [LANES-1:0][PRECOMP_W-1:0] o_wb_precomp,

    // Gates and fragment descriptor
    input logic                  i_read_gate,
    input logic                  i_write_gate,
    input logic                  i_servo_gate,
    input logic [     LBA_W-1:0] i_frag_lba,
    input logic [     TAG_W-1:0] i_frag_tag,
    input logic                  i_frag_cont,
    input logic [FRAG_LEN_W-1:0] i_frag_len,

    // Write data
    input  logic             i_wr_tvalid,
    output logic             o_wr_tready,
    input  logic [AXI_W-1:0] i_wr_tdata,
    input  logic             i_wr_tlast,
    input  logic [TAG_W-1:0] i_wr_tuser,
    output logic             o_wst_valid,
    output logic [TAG_W-1:0] o_wst_tag,
    output logic [      2:0] o_wst_code,

    // Read data
    output logic                  o_rd_tvalid,
    input  logic                  i_rd_tready,
    output logic [     AXI_W-1:0] o_rd_tdata,
    output logic                  o_rd_tlast,
    output logic [RD_TUSER_W-1:0] o_rd_tuser,

    // Registers
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    output logic                    o_irq
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  cfg_t                       cfg;
  eq_set_t                    eq_bank;
  target_t                    target_bank;
  logic                       eq_switch;
  logic                       target_switch;
  eq_set_t                    eq_active;
  target_t                    target_active;
  predictor_set_t             pred_snap;
  limit_set_t                 limit_snap;
  logic                       stat_clear;
  logic                       vga_load;
  train_cfg_t                 train_cfg;
  logic                       train_load;
  logic                       train_taken;
  logic                       train_pending;
  predictor_set_t             train_set;
  logic                       train_pass;
  logic                       train_skip;

  logic                       announce;
  frag_t                      announce_frag;
  logic                       read_idle;
  logic                       boundary;
  logic                       deliver_valid;
  status_t                    deliver_status;
  logic                       wst_valid;
  logic           [TAG_W-1:0] wst_tag;
  write_status_e              wst_code;
  logic                       lost;
  logic                       itr_error;
  logic                       itr_error_r;
  logic                       itr_error_event;
  logic                       itr_error_found;
  logic                       ta;
  logic                       ta_r;
  logic                       det_busy;
  logic                       ldpc_busy;
  logic                       mse_valid;
  logic           [     31:0] mse;
  logic                       servo_valid;
  servo_result_t              servo_result;
  logic                       sched_busy;
  logic                       write_busy;
  logic           [      3:0] queue_depth;

  avg_cfg_t                   avg_cfg;
  avg_status_t                avg_status;
  logic                       avg_post;
  logic                       avg_hold;
  logic                       eq_set_changed;
  logic                       merge_start;
  merge_cmd_t                 merge_cmd;
  logic                       merge_clear;
  logic                       merge_done;
  merge_result_t              merge_result;

  flw_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .o_cfg           (cfg),
      .o_eq_bank       (eq_bank),
      .o_target_bank   (target_bank),
      .o_eq_switch     (eq_switch),
      .o_target_switch (target_switch),
      .i_eq_active     (eq_active),
      .i_target_active (target_active),
      .o_pred_active   (pred_snap),
      .o_limit_active  (limit_snap),
      .o_stat_clear    (stat_clear),
      .o_vga_load      (vga_load),
      .i_boundary      (boundary),
      .o_train_cfg     (train_cfg),
      .o_train_load    (train_load),
      .o_train_taken   (train_taken),
      .i_train_pending (train_pending),
      .i_train_set     (train_set),
      .i_train_pass    (train_pass),
      .i_train_skip    (train_skip),
      .o_avg_cfg       (avg_cfg),
      .i_avg_status    (avg_status),
      .i_avg_post      (avg_post),
      .i_deliver_valid (deliver_valid),
      .i_deliver_status(deliver_status),
      .i_wst_valid     (wst_valid),
      .i_wst_tag       (wst_tag),
      .i_wst_code      (wst_code),
      .i_lost          (lost),
      .i_itr_error     (itr_error_event),
      .i_ta_event      (ta && !ta_r),
      .i_det_busy      (det_busy),
      .i_ldpc_busy     (ldpc_busy),
      .i_mse_valid     (mse_valid),
      .i_mse           (mse),
      .i_servo_valid   (servo_valid),
      .i_servo         (servo_result),
      .i_read_busy     (sched_busy || !read_idle),
      .i_write_busy    (write_busy),
      .i_queue_depth   (queue_depth)
  );

  // The interpolator's error flag is sticky until the statistics clear, so
  // its rising edge is the event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      itr_error_r <= 1'b0;
      ta_r        <= 1'b0;
    end else begin
      itr_error_r <= itr_error;
      ta_r        <= ta;
    end
  end

  assign itr_error_event = itr_error && !itr_error_r;

  // ===========================================================================
  // Write path
  // ===========================================================================

  frag_t frag;

  assign frag = '{lba: i_frag_lba, tag: i_frag_tag, cont: i_frag_cont, len: i_frag_len};

  flw_wr u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_write_gate(i_write_gate),
      .i_frag      (frag),
      .i_precomp   (cfg.precomp),
      .i_wr_tvalid (i_wr_tvalid),
      .o_wr_tready (o_wr_tready),
      .i_wr_tdata  (i_wr_tdata),
      .i_wr_tlast  (i_wr_tlast),
      .i_wr_tuser  (i_wr_tuser),
      .o_wst_valid (wst_valid),
      .o_wst_tag   (wst_tag),
      .o_wst_code  (wst_code),
      .o_wb_valid  (o_wb_valid),
      .i_wb_ready  (i_wb_ready),
      .o_wb_nrz    (o_wb_nrz),
      .o_wb_precomp(o_wb_precomp),
      .o_busy      (write_busy)
  );

  assign o_wst_valid = wst_valid;
  assign o_wst_tag   = wst_tag;
  assign o_wst_code  = wst_code;

  // ===========================================================================
  // Read front end
  // ===========================================================================

  read_mode_e                                        mode;
  logic                                              hold;
  logic                                              cont;
  logic        [                LANES-1:0][FE_W-1:0] fe_sample;
  logic                                              fe_valid;
  read_mode_e                                        fe_mode;
  logic                                              fe_hold;
  logic                                              fe_cont;
  logic                                              err_valid;
  logic signed [flw_eq_pkg::ERR_SUM_W-1:0]           base_err;
  logic signed [flw_eq_pkg::ERR_SUM_W-1:0]           gain_err;
  itr_word_t                                         itr_word;
  eq_word_t                                          eq_word;

  flw_fe u_fe (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_adc      (i_adc_data),
      .i_mode     (mode),
      .i_hold     (hold),
      .i_cont     (cont),
      .i_ctle     (cfg.ctle),
      .i_cfg      (flw_fe_pkg::fe_cfg_t'(cfg.fe_cfg)),
      .i_vga_load (vga_load),
      .i_ta_en    (cfg.ta_en),
      .i_ta_cfg   (flw_fe_pkg::ta_cfg_t'(cfg.ta_cfg[$bits(flw_fe_pkg::ta_cfg_t)-1:0])),
      .i_err_valid(err_valid),
      .i_base_err (base_err),
      .i_gain_err (gain_err),
      .o_vga_code (o_vga_code),
      .o_ctle_code(o_ctle_code),
      .o_sample   (fe_sample),
      .o_valid    (fe_valid),
      .o_mode     (fe_mode),
      .o_hold     (fe_hold),
      .o_cont     (fe_cont),
      .o_ta       (ta)
  );

  flw_itr #(
      .FREQ_RESET(ZONE_FREQ_RESET[0])
  ) u_itr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sample     (fe_sample),
      .i_valid      (fe_valid),
      .i_freq       (cfg.freq),
      .i_mode       (fe_mode),
      .i_hold       (fe_hold),
      .i_cont       (fe_cont),
      .i_cfg        (flw_itr_pkg::itr_cfg_t'(cfg.itr_cfg)),
      .i_taps       (flw_itr_pkg::itr_taps_t'(cfg.itr_taps)),
      .i_error_clear(stat_clear),
      .o_word       (itr_word),
      .o_acq_done   (),
      .o_error      (itr_error),
      .o_error_event(itr_error_found)
  );

  // A bank switch reaches the equalizer with the first samples of the
  // boundary cycle: front end, interpolator and the two hand-offs
  localparam int unsigned EQ_LOAD_DELAY = flw_fe_pkg::FE_LATENCY + flw_itr_pkg::ITR_LATENCY + 2;

  data_mark_t                     data_mark;
  target_t                        capture_target;
  logic       [EQ_LOAD_DELAY-1:0] eq_load_r;
  logic       [EQ_LOAD_DELAY-1:0] target_load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_load_r     <= '0;
      target_load_r <= '0;
    end else begin
      eq_load_r     <= {eq_load_r[EQ_LOAD_DELAY-2:0], eq_switch};
      target_load_r <= {target_load_r[EQ_LOAD_DELAY-2:0], target_switch};
    end
  end

  flw_eq #(
      .TAPS_RESET  (EQ_TAPS_RESET),
      .TARGET_RESET(TARGET_RESET[2*TARGET_W-1:0])
  ) u_eq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_word          (itr_word),
      .i_bank_taps     (eq_bank),
      .i_bank_target   (target_bank),
      .i_load_taps     (eq_load_r[EQ_LOAD_DELAY-1]),
      .i_load_target   (target_load_r[EQ_LOAD_DELAY-1]),
      .i_lms_en        (cfg.lms_en),
      .i_cfg           (flw_eq_pkg::eq_cfg_t'(cfg.eq_cfg[$bits(flw_eq_pkg::eq_cfg_t)-1:0])),
      .i_hold          (hold),
      .i_avg_hold      (avg_hold),
      .i_data_mark     (data_mark),
      .o_word          (eq_word),
      .o_feedback      (),
      .o_err_valid     (err_valid),
      .o_base_err      (base_err),
      .o_gain_err      (gain_err),
      .o_taps          (eq_active),
      .o_target        (target_active),
      .o_capture_target(capture_target),
      .o_mse           (mse),
      .o_mse_valid     (mse_valid),
      .o_target_snap   (),
      .o_set_changed   (eq_set_changed)
  );


  // ===========================================================================
  // Sync, sequence and slots
  // ===========================================================================

  sync_event_t                      sync_event;
  sample_req_t                      fe_sample_req;
  logic                             filling;
  logic          [       ROW_W-1:0] fill_rows;
  logic                             array_free;
  logic                             queue_full;
  sample_owner_e [       SLOTS-1:0] sample_owner;
  llr_owner_e    [       SLOTS-1:0] llr_owner;

  logic                             det_start;
  det_cmd_t                         det_cmd;
  logic                             det_stop;
  logic                             det_done;
  logic                             ldpc_start;
  ldpc_cmd_t                        ldpc_cmd;
  logic                             ldpc_stop;
  logic                             ldpc_done;
  ldpc_result_t                     ldpc_result;
  logic                             fmt_start;
  fmt_cmd_t                         fmt_cmd;
  logic                             fmt_ready;
  logic                             fmt_done;

  sample_req_t                      det_sample_req;
  logic          [SAMPLE_ROW_W-1:0] det_sample_rdata;
  llr_req_t                         det_llr_req;
  logic          [   LLR_ROW_W-1:0] det_llr_rdata;
  llr_req_t                         ldpc_llr_req;
  logic          [   LLR_ROW_W-1:0] ldpc_llr_rdata;
  llr_req_t                         fmt_llr_req;
  logic          [   LLR_ROW_W-1:0] fmt_llr_rdata;

  // ADC word to eq_word_t, one edge more at each hand-off between units
  localparam int unsigned READ_LATENCY = EQ_LOAD_DELAY + flw_eq_pkg::EQ_LATENCY;
  localparam int unsigned TRACK_MARGIN = 2;
  flw_sync #(
      .TRACK_DELAY(READ_LATENCY + TRACK_MARGIN)
  ) u_sync (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_gate    (i_read_gate),
      .i_frag         (frag),
      .i_zone_freq    (cfg.freq),
      .i_sync_cfg     (cfg.sync_cfg),
      .i_word         (eq_word),
      .i_ta           (ta),
      .i_itr_error    (itr_error_found),
      .i_target       (capture_target),
      .i_array_free   (array_free),
      .i_queue_full   (queue_full),
      .o_mode         (mode),
      .o_hold         (hold),
      .o_cont         (cont),
      .o_announce     (announce),
      .o_announce_frag(announce_frag),
      .o_event        (sync_event),
      .o_data_mark    (data_mark),
      .o_sample_req   (fe_sample_req),
      .o_filling      (filling),
      .o_fill_rows    (fill_rows),
      .o_read_idle    (read_idle),
      .o_boundary     (boundary)
  );

  flw_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_announce     (announce),
      .i_announce_tag (announce_frag.tag),
      .i_announce_lba (announce_frag.lba),
      .i_event        (sync_event),
      .i_filling      (filling),
      .i_fill_rows    (fill_rows),
      .o_array_free   (array_free),
      .o_queue_full   (queue_full),
      .i_pred_snap    (pred_snap),
      .i_limit_snap   (limit_snap),
      .i_last_pass_row(cfg.last_pass_row),
      .i_release_row  (cfg.release_row),
      .i_train_en     (train_cfg.enable),
      .i_train_rows   (train_cfg.rows),
      .o_sample_owner (sample_owner),
      .o_llr_owner    (llr_owner),
      .o_det_start    (det_start),
      .o_det_cmd      (det_cmd),
      .o_det_stop     (det_stop),
      .i_det_done     (det_done),
      .o_ldpc_start   (ldpc_start),
      .o_ldpc_cmd     (ldpc_cmd),
      .o_ldpc_stop    (ldpc_stop),
      .i_ldpc_done    (ldpc_done),
      .i_ldpc_result  (ldpc_result),
      .o_fmt_start    (fmt_start),
      .o_fmt_cmd      (fmt_cmd),
      .i_fmt_ready    (fmt_ready),
      .i_fmt_done     (fmt_done),
      .o_lost         (lost),
      .o_forced       (),
      .o_train_pass   (train_pass),
      .o_train_skip   (train_skip),
      .o_queue_depth  (queue_depth),
      .o_busy         (sched_busy),
      .i_avg_cfg      (avg_cfg),
      .o_avg_status   (avg_status),
      .o_avg_post     (avg_post),
      .o_merge_start  (merge_start),
      .o_merge_cmd    (merge_cmd),
      .o_merge_clear  (merge_clear),
      .i_merge_done   (merge_done),
      .i_merge_result (merge_result),
      .o_avg_hold     (avg_hold),
      .i_eq_changed   (eq_set_changed)
  );

  flw_buf u_buf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sample_owner    (sample_owner),
      .i_llr_owner       (llr_owner),
      .i_fe_sample_req   (fe_sample_req),
      .i_det_sample_req  (det_sample_req),
      .o_det_sample_rdata(det_sample_rdata),
      .i_det_llr_req     (det_llr_req),
      .o_det_llr_rdata   (det_llr_rdata),
      .i_ldpc_llr_req    (ldpc_llr_req),
      .o_ldpc_llr_rdata  (ldpc_llr_rdata),
      .i_fmt_llr_req     (fmt_llr_req),
      .o_fmt_llr_rdata   (fmt_llr_rdata),
      .i_merge_start     (merge_start),
      .i_merge_cmd       (merge_cmd),
      .i_merge_clear     (merge_clear),
      .o_merge_done      (merge_done),
      .o_merge_result    (merge_result)
  );

  // ===========================================================================
  // Detector, decoder and formatter
  // ===========================================================================

  flw_det u_det (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (det_start),
      .i_cmd          (det_cmd),
      .i_ext_scale    (cfg.det_cfg[7:0]),
      .i_apriori_scale(cfg.det_cfg[13:8]),
      .i_dec_scale    (cfg.det_cfg[19:16]),
      .i_stop         (det_stop),
      .o_busy         (det_busy),
      .o_done         (det_done),
      .o_sample_req   (det_sample_req),
      .i_sample_rdata (det_sample_rdata),
      .o_llr_req      (det_llr_req),
      .i_llr_rdata    (det_llr_rdata),
      .i_train_cfg    (train_cfg),
      .i_pred_active  (pred_snap),
      .i_train_load   (train_load),
      .i_train_taken  (train_taken),
      .o_train_pending(train_pending),
      .o_train_set    (train_set)
  );

  flw_ldpc u_ldpc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (ldpc_start),
      .i_cmd      (ldpc_cmd),
      .i_alpha    (cfg.ldpc_cfg[2:0]),
      .i_stop     (ldpc_stop),
      .o_busy     (ldpc_busy),
      .o_done     (ldpc_done),
      .o_result   (ldpc_result),
      .o_llr_req  (ldpc_llr_req),
      .i_llr_rdata(ldpc_llr_rdata)
  );

  flw_fmt u_fmt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (fmt_start),
      .i_cmd       (fmt_cmd),
      .o_ready     (fmt_ready),
      .o_done      (fmt_done),
      .o_llr_req   (fmt_llr_req),
      .i_llr_rdata (fmt_llr_rdata),
      .o_rd_tvalid (o_rd_tvalid),
      .i_rd_tready (i_rd_tready),
      .o_rd_tdata  (o_rd_tdata),
      .o_rd_tlast  (o_rd_tlast),
      .o_rd_tuser  (o_rd_tuser),
      .o_stat_valid(deliver_valid),
      .o_stat      (deliver_status)
  );

  // ===========================================================================
  // Servo
  // ===========================================================================

  flw_servo u_servo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_servo_gate(i_servo_gate),
      .i_adc       (i_adc_data),
      .i_cfg       (cfg.servo_cfg),
      .o_valid     (servo_valid),
      .o_result    (servo_result)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_write_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_wr_tready);
  a_no_read_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rd_tvalid);
  a_no_wb_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_wb_valid);

  // A training pass reads its rows of both arrays and writes neither
  logic             training_r;
  logic [ROW_W-1:0] training_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      training_r      <= 1'b0;
      training_rows_r <= '0;
    end else if (det_start) begin
      training_r      <= det_cmd.train;
      training_rows_r <= det_cmd.train_rows;
    end else if (det_done) begin
      training_r <= 1'b0;
    end
  end

  a_train_reads_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      training_r |-> !det_llr_req.wr_en && !(det_sample_req.en && det_sample_req.we));
  a_train_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      training_r |-> (!det_sample_req.en || (det_sample_req.row < training_rows_r))
      && (!det_llr_req.rd_en || (det_llr_req.rd_row < training_rows_r)));
  a_train_taken_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (train_taken && !(training_r && det_done)) |=> !train_pending);

endmodule
