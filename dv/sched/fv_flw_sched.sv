// =============================================================================
// fv_flw_sched.sv : formal environment of the scheduler
// =============================================================================

module fv_flw_sched
  import flw_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_announce,
    input sync_event_e              i_event_kind,
    input sync_event_t              i_event_flags,
    input logic                     i_det_done,
    input logic                     i_ldpc_done,
    input ldpc_result_t             i_ldpc_result,
    input logic                     i_fmt_ready,
    input logic                     i_fmt_done,
    input logic         [ROW_W-1:0] i_fill_rows,
    input logic         [ROW_W-1:0] i_last_pass_row,
    input logic         [ROW_W-1:0] i_release_row,
    input limit_set_t               i_limit_snap
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned STOP_BOUND = 4;

  // ===========================================================================
  // Design
  // ===========================================================================

  sync_event_t sync_event;
  logic array_free;
  logic queue_full;
  sample_owner_e [SLOTS-1:0] sample_owner;
  llr_owner_e [SLOTS-1:0] llr_owner;
  logic det_start;
  det_cmd_t det_cmd;
  logic det_stop;
  logic ldpc_start;
  ldpc_cmd_t ldpc_cmd;
  logic ldpc_stop;
  logic fmt_start;
  fmt_cmd_t fmt_cmd;
  logic lost;
  logic forced;
  logic [3:0] queue_depth;
  logic busy;
  logic capturing_r;

  // Tags number the sectors in announcement order, so that an event names
  // the sector that the capture pointer reaches
  logic [TAG_W-1:0] announce_tag_r;
  logic [TAG_W-1:0] capture_tag_r;

  always_comb begin
    sync_event          = i_event_flags;
    sync_event.kind     = i_event_kind;
    sync_event.frag     = '0;
    sync_event.frag.tag = capture_tag_r;
  end

  flw_sched #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_announce     (i_announce),
      .i_announce_tag (announce_tag_r),
      .i_announce_lba ('0),
      .i_event        (sync_event),
      .i_filling      (capturing_r),
      .i_fill_rows    (i_fill_rows),
      .o_array_free   (array_free),
      .o_queue_full   (queue_full),
      .i_pred_snap    ('0),
      .i_limit_snap   (i_limit_snap),
      .i_last_pass_row(i_last_pass_row),
      .i_release_row  (i_release_row),
      .o_sample_owner (sample_owner),
      .o_llr_owner    (llr_owner),
      .o_det_start    (det_start),
      .o_det_cmd      (det_cmd),
      .o_det_stop     (det_stop),
      .i_det_done     (i_det_done),
      .o_ldpc_start   (ldpc_start),
      .o_ldpc_cmd     (ldpc_cmd),
      .o_ldpc_stop    (ldpc_stop),
      .i_ldpc_done    (i_ldpc_done),
      .i_ldpc_result  (i_ldpc_result),
      .o_fmt_start    (fmt_start),
      .o_fmt_cmd      (fmt_cmd),
      .i_fmt_ready    (i_fmt_ready),
      .i_fmt_done     (i_fmt_done),
      .o_lost         (lost),
      .o_forced       (forced),
      .o_queue_depth  (queue_depth),
      .o_busy         (busy)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Engines answer once per start, never in the start cycle
  logic det_busy_r;
  logic ldpc_busy_r;
  logic fmt_busy_r;
  logic [3:0] pending_r;
  logic det_stopped_r;
  logic ldpc_stopped_r;
  logic [2:0] det_stop_wait_r;
  logic [2:0] ldpc_stop_wait_r;
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
    if (!i_rst_n) begin
      det_busy_r  <= 1'b0;
      ldpc_busy_r <= 1'b0;
      fmt_busy_r  <= 1'b0;
      capturing_r <= 1'b0;
      pending_r   <= '0;
      announce_tag_r   <= '0;
      capture_tag_r    <= '0;
      det_stopped_r    <= 1'b0;
      ldpc_stopped_r   <= 1'b0;
      det_stop_wait_r  <= '0;
      ldpc_stop_wait_r <= '0;
    end else begin
      det_busy_r  <= (det_busy_r && !i_det_done) || det_start;
      ldpc_busy_r <= (ldpc_busy_r && !i_ldpc_done) || ldpc_start;
      fmt_busy_r  <= (fmt_busy_r && !i_fmt_done) || fmt_start;
      if (i_event_kind == SYNC_EVT_DATA_START) begin
        capturing_r <= 1'b1;
      end else if ((i_event_kind == SYNC_EVT_DATA_END) || (i_event_kind == SYNC_EVT_NO_DATA)) begin
        capturing_r <= 1'b0;
      end
      pending_r <= pending_r + 4'(i_announce && !queue_full)
                 - 4'((i_event_kind == SYNC_EVT_DATA_END) || (i_event_kind == SYNC_EVT_NO_DATA));
      announce_tag_r <= announce_tag_r + TAG_W'(i_announce && !queue_full);
      capture_tag_r <= capture_tag_r
                     + TAG_W'((i_event_kind == SYNC_EVT_DATA_END) || (i_event_kind == SYNC_EVT_NO_DATA));
      det_stopped_r <= (det_stopped_r || det_stop) && !i_det_done;
      ldpc_stopped_r <= (ldpc_stopped_r || ldpc_stop) && !i_ldpc_done;
      det_stop_wait_r <= det_stopped_r && !i_det_done ? det_stop_wait_r + 1'b1 : '0;
      ldpc_stop_wait_r <= ldpc_stopped_r && !i_ldpc_done ? ldpc_stop_wait_r + 1'b1 : '0;
    end
  end

  m_reset_first :
  assume property (@(posedge i_clk) !initial_r || !i_rst_n);
  m_det_done :
  assume property (@(posedge i_clk) !i_det_done || det_busy_r);
  m_ldpc_done :
  assume property (@(posedge i_clk) !i_ldpc_done || ldpc_busy_r);
  m_fmt_done :
  assume property (@(posedge i_clk) !i_fmt_done || fmt_busy_r);
  m_fmt_ready :
  assume property (@(posedge i_clk) !i_fmt_ready || !fmt_busy_r);
  // A stopped engine answers within STOP_BOUND cycles
  m_det_stop :
  assume property (@(posedge i_clk) !det_stopped_r || i_det_done
                   || (det_stop_wait_r < 3'(STOP_BOUND)));
  m_ldpc_stop :
  assume property (@(posedge i_clk) !ldpc_stopped_r || i_ldpc_done
                   || (ldpc_stop_wait_r < 3'(STOP_BOUND)));
  m_event_kind :
  assume property (@(posedge i_clk) i_event_kind <= SYNC_EVT_NO_DATA
                   && i_event_kind != SYNC_EVT_ANNOUNCE);
  m_data_start :
  assume property (@(posedge i_clk) (i_event_kind != SYNC_EVT_DATA_START)
                   || ((pending_r != '0) && !capturing_r && array_free));
  m_data_end :
  assume property (@(posedge i_clk) (i_event_kind != SYNC_EVT_DATA_END) || capturing_r);
  m_no_data :
  assume property (@(posedge i_clk) (i_event_kind != SYNC_EVT_NO_DATA) || (pending_r != '0));

  // ===========================================================================
  // Properties of the environment itself
  // ===========================================================================

  f_progress_cover :
  cover property (@(posedge i_clk) i_rst_n && fmt_start && fmt_cmd.status.forced);

endmodule
