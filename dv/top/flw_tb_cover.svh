// =============================================================================
// flw_tb_cover.svh : cover points of the test plan
// =============================================================================

// ---------------------------------------------------------------------------
// Port events
// ---------------------------------------------------------------------------

logic                            apb_done;
logic                            apb_write_done;
logic                            apb_read_done;
logic                            wb_transfer;
logic                            delivered;
status_t                         delivered_status;

assign apb_done         = tb.psel && tb.penable && tb.pready;
assign apb_write_done   = apb_done && tb.pwrite;
assign apb_read_done    = apb_done && !tb.pwrite;
assign wb_transfer      = tb.wb_valid && tb.wb_ready;
assign delivered        = tb.rd_tvalid && tb.rd_tready && tb.rd_tlast;
assign delivered_status = status_t'(tb.rd_tuser[RD_TUSER_W-1:TAG_W]);

// ---------------------------------------------------------------------------
// Bench state seen by the cover points
// ---------------------------------------------------------------------------

logic              [31:0] cover_ctrl = '0;
logic              [31:0] cover_irq_enable = '0;
logic              [ 5:0] cover_round_iters = '0;
logic                     cover_itr_pending = 1'b0;
logic                     cover_itr_sticky = 1'b0;
logic                     cover_itr_cleared = 1'b0;
logic              [ 2:0] cover_last_code = WST_OK;
int                       cover_table_sets = 0;
logic                     cover_wb_since_table = 1'b1;
logic                     cover_packet_open = 1'b0;
logic                     cover_rst_previous = 1'b0;
int                       cover_since_reset = 0;
int                       cover_waiting = 0;
logic                     cover_write_gate_previous = 1'b0;
logic                     cover_write_cont = 1'b0;
int                       cover_write_fragment = 0;
int                       cover_write_transfers = 0;
logic                     cover_read_gate_previous = 1'b0;
int                       cover_read_fragment = 0;
logic                     cover_servo_seen = 1'b0;
logic                     cover_servo_gate_previous = 1'b0;
logic                     cover_window_open = 1'b0;
int                       cover_window_sectors = 0;
ready_mode_e              cover_ready_mode = READY_ZONE;
real                      cover_offset = 0.0;
logic              [ 3:0] cover_pass_limit = '0;
logic              [ 6:0] cover_total_iters = '0;
int                       cover_beats = 0;
int                       cover_since_zone_write = 1_000_000;
logic                     cover_gate_after_zone_write = 1'b0;
logic                     cover_write_awaits_cont = 1'b0;
logic                     cover_read_awaits_cont = 1'b0;
logic       [TAG_W-1:0]   cover_read_tag = '0;
logic                     cover_ta = 1'b0;
logic                     cover_ta_previous = 1'b0;
read_mode_e               cover_mode = MODE_IDLE;
real                      cover_head_previous = 0.0;
logic                     cover_pop_in_timing_acq = 1'b0;
logic                     cover_pop_gate_low = 1'b0;
logic                     cover_pop_negative_of[256] = '{default: 1'b0};
int                       cover_reset_offered_edges = 0;
logic              [ 3:0] cover_servo_cases = '0;
logic              [ 3:0] cover_servo_point = '0;
logic                     cover_servo_mark_found = 1'b0;
logic                     cover_reset_end_setup = 1'b0;
logic              [31:0] cover_train_ctrl = TRAIN_CTRL_RESET;

logic              [ 2:0] cover_zone;
logic                     cover_max_offset;
logic                     cover_ta_rise;
logic       [TAG_W-1:0]   delivered_tag;
logic                     delivered_data;
logic                     all_ports_offered;
logic                     servo_rise;
logic                     cover_good;
logic                     cover_read_rise;
logic                     cover_write_rise;
int                       cover_rounds;

assign cover_zone       = cover_ctrl[2:0];
assign cover_max_offset = cover_offset >= 0.002 || cover_offset <= -0.002;
assign cover_good       = delivered_status.result == RESULT_CLEAN
                          || delivered_status.result == RESULT_CORRECTED;
assign cover_read_rise  = tb.read_gate && !cover_read_gate_previous;
assign cover_write_rise = tb.write_gate && !cover_write_gate_previous;
assign cover_ta_rise    = cover_ta && !cover_ta_previous;
assign delivered_tag    = tb.rd_tuser[TAG_W-1:0];
assign delivered_data   = cover_beats != 0;
assign servo_rise       = tb.servo_gate && !cover_servo_gate_previous;
assign all_ports_offered = tb.read_gate && tb.write_gate && tb.servo_gate && tb.psel
                           && tb.penable && tb.wr_tvalid && tb.rd_tready;
assign cover_rounds     = (cover_round_iters == 0) ? 0
                          : (int'(delivered_status.iterations) + int'(cover_round_iters) - 1)
                            / int'(cover_round_iters);

always @(posedge clk) begin
  // Models are made at time zero
  if (writer != null) cover_ready_mode <= writer.mode;
  if (media != null) cover_offset <= media.read_offset;

  // Registers as written and read at the APB port
  if (apb_write_done && tb.paddr == REG_CTRL) cover_ctrl <= tb.pwdata;
  if (apb_write_done && tb.paddr == REG_IRQ_ENABLE) cover_irq_enable <= tb.pwdata;
  if (apb_read_done && tb.paddr == REG_LIMIT_ACTIVE) begin
    cover_pass_limit  <= tb.prdata[3:0];
    cover_round_iters <= tb.prdata[13:8];
    cover_total_iters <= tb.prdata[22:16];
  end
  if (apb_read_done && tb.paddr == REG_IRQ_STATUS && tb.prdata[IRQ_ITR]) cover_itr_pending <= 1'b1;
  if (apb_write_done && tb.paddr == REG_IRQ_STATUS && tb.pwdata[IRQ_ITR]) begin
    cover_itr_pending <= 1'b0;
  end
  if (apb_read_done && tb.paddr == REG_STATUS) begin
    cover_itr_sticky  <= tb.prdata[0];
    cover_itr_cleared <= 1'b0;
  end
  if (apb_write_done && tb.paddr == REG_STAT_CLEAR) cover_itr_cleared <= cover_itr_sticky;
  if (apb_write_done && tb.paddr == FLW_STAT_CTRL) begin
    cover_window_open    <= tb.pwdata[0];
    cover_window_sectors <= 0;
  end else if (delivered && cover_window_open) begin
    cover_window_sectors <= cover_window_sectors + 1;
  end

  // Precompensation tables set with sectors written in between
  if (apb_write_done && tb.paddr >= REG_ZONE_PRECOMP && tb.paddr < REG_ZONE_PRECOMP + 12'h20) begin
    if (cover_wb_since_table) cover_table_sets <= cover_table_sets + 1;
    cover_wb_since_table <= 1'b0;
  end else if (wb_transfer) begin
    cover_wb_since_table <= 1'b1;
  end

  // Write status and packet
  if (tb.wst_valid) cover_last_code <= tb.wst_code;
  if (tb.wr_tvalid && tb.wr_tready) cover_packet_open <= !tb.wr_tlast;
  cover_waiting <= (tb.wr_tvalid && !tb.wr_tready && !tb.write_gate) ? cover_waiting + 1 : 0;

  // Cycles since reset
  cover_rst_previous <= tb.rst_n;
  cover_since_reset  <= tb.rst_n ? cover_since_reset + 1 : 0;

  // Write fragments
  cover_write_gate_previous <= tb.write_gate;
  if (cover_write_rise) begin
    cover_write_cont      <= tb.frag_cont;
    cover_write_fragment  <= tb.frag_cont ? cover_write_fragment + 1 : 0;
    cover_write_transfers <= 0;
  end else if (wb_transfer) begin
    cover_write_transfers <= cover_write_transfers + 1;
  end

  // Beats of the packet in flight
  if (!tb.rst_n) cover_beats <= 0;
  else if (tb.rd_tvalid && tb.rd_tready) cover_beats <= tb.rd_tlast ? 0 : cover_beats + 1;

  // Zone written shortly before a read gate
  if (apb_write_done && tb.paddr == REG_CTRL && tb.pwdata[2:0] != cover_ctrl[2:0]) begin
    cover_since_zone_write <= 0;
  end else if (cover_since_zone_write < 1_000_000) begin
    cover_since_zone_write <= cover_since_zone_write + 1;
  end
  if (cover_read_rise) cover_gate_after_zone_write <= cover_since_zone_write < 22;

  // Split sectors waiting for their continuation
  if (cover_write_rise) cover_write_awaits_cont <= tb.frag_len != 0;
  if (cover_read_rise) cover_read_awaits_cont <= tb.frag_len != 0;
  if (!tb.rst_n) begin
    cover_write_awaits_cont <= 1'b0;
    cover_read_awaits_cont  <= 1'b0;
  end

  // Servo results of the extreme wedges at one zone and offset sign: the
  // smallest, middle and largest track numbers and a missed mark
  cover_servo_point <= {cover_zone, cover_offset < 0.0};
  if (cover_servo_point != {cover_zone, cover_offset < 0.0}) begin
    cover_servo_cases <= '0;
  end else if (apb_read_done && tb.paddr == FLW_SERVO_TRACK && cover_servo_mark_found) begin
    if (tb.prdata[15:0] == 16'h0000) cover_servo_cases[0] <= 1'b1;
    if (tb.prdata[15:0] == 16'h8000) cover_servo_cases[1] <= 1'b1;
    if (tb.prdata[15:0] == 16'hFFFF) cover_servo_cases[2] <= 1'b1;
  end else if (apb_read_done && tb.paddr == REG_SERVO_STATUS && tb.prdata[1]) begin
    cover_servo_cases[3] <= 1'b1;
  end
  if (apb_read_done && tb.paddr == REG_SERVO_STATUS) cover_servo_mark_found <= tb.prdata[1:0] == 2'b01;

  // A pop passed by the head in timing acquisition
  if (cover_read_rise) begin
    cover_pop_in_timing_acq <= 1'b0;
  end else if (media != null && tb.read_gate && cover_mode == MODE_TIMING_ACQ) begin
    foreach (media.ta_position[i]) begin
      if (media.ta_position[i] > cover_head_previous
          && media.ta_position[i] <= media.read_position) begin
        cover_pop_in_timing_acq <= 1'b1;
      end
    end
  end

  // A pop passed by the head with the read gate low and TA_EN set
  cover_pop_gate_low <= 1'b0;
  if (media != null && !tb.read_gate && cover_ctrl[9]) begin
    foreach (media.ta_position[i]) begin
      if (media.ta_position[i] > cover_head_previous
          && media.ta_position[i] <= media.read_position) begin
        cover_pop_gate_low <= 1'b1;
      end
    end
  end
  if (media != null) cover_head_previous <= media.read_position;

  // Sign of the last pop the head passed when the TA flag rises
  if (cover_read_rise && !tb.frag_cont) cover_read_tag <= tb.frag_tag;
  // The probe writes package variables, which no continuous assignment
  // follows, so they are sampled here
  cover_ta          <= flw_tb_probe_pkg::fe_ta_now;
  cover_mode        <= flw_tb_probe_pkg::fe_mode_now;
  cover_ta_previous <= cover_ta;
  if (cover_ta_rise && media != null) begin : pop_sign
    real passed;
    passed = -1.0;
    foreach (media.ta_position[i]) begin
      if (media.ta_position[i] <= media.read_position && media.ta_position[i] > passed) begin
        passed = media.ta_position[i];
        cover_pop_negative_of[cover_read_tag] <= media.ta_amplitude[i] < 0.0;
      end
    end
  end

  // Every port offered a transfer through a reset, or a setup phase and a
  // write beat at its end
  cover_reset_offered_edges <= (!tb.rst_n && all_ports_offered) ? cover_reset_offered_edges + 1 : 0;
  cover_reset_end_setup <= tb.rst_n && !cover_rst_previous && tb.psel && !tb.penable
                           && tb.wr_tvalid;
  cover_servo_gate_previous <= tb.servo_gate;

  // Training enable as written, back to its reset value in reset
  if (!tb.rst_n) cover_train_ctrl <= TRAIN_CTRL_RESET;
  else if (apb_write_done && tb.paddr == REG_TRAIN_CTRL) cover_train_ctrl <= tb.pwdata;

  // Read fragments and servo wedges between them
  cover_read_gate_previous <= tb.read_gate;
  if (cover_read_rise) begin
    cover_read_fragment <= tb.frag_cont ? cover_read_fragment + 1 : 0;
    cover_servo_seen    <= 1'b0;
  end else if (tb.servo_gate) begin
    cover_servo_seen <= 1'b1;
  end
end

// ---------------------------------------------------------------------------
// Write path
// ---------------------------------------------------------------------------

write_status_ok: cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_OK);
write_status_underrun: cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_UNDERRUN);
write_status_short: cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_SHORT);
write_status_long: cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_LONG);
write_status_discarded:
cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_DISCARDED);
write_status_gate_drop:
cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_GATE_DROP);

written_after_underrun:
cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_OK
                && cover_last_code == WST_UNDERRUN);
written_after_short:
cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_OK
                && cover_last_code == WST_SHORT);
written_after_long:
cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_OK
                && cover_last_code == WST_LONG);
written_after_discarded:
cover property (@(posedge clk) tb.wst_valid && tb.wst_code == WST_OK
                && cover_last_code == WST_DISCARDED);

precomp_table_set_three_times:
cover property (@(posedge clk) wb_transfer && cover_table_sets >= 3 && cover_wb_since_table);

writer_always_ready:
cover property (@(posedge clk) wb_transfer && cover_ready_mode == READY_ALWAYS);
writer_random_ready:
cover property (@(posedge clk) wb_transfer && cover_ready_mode == READY_RANDOM);
writer_regular_ready:
cover property (@(posedge clk) wb_transfer && cover_ready_mode == READY_ZONE);

second_fragment_written:
cover property (@(posedge clk) wb_transfer && cover_write_cont && cover_write_fragment == 1);
third_fragment_written:
cover property (@(posedge clk) wb_transfer && cover_write_cont && cover_write_fragment == 2);
continuation_ignored:
cover property (@(posedge clk) !tb.write_gate && cover_write_gate_previous && cover_write_cont
                && cover_write_transfers == 0);

reset_mid_packet_gate_high:
cover property (@(posedge clk) tb.rst_n && !cover_rst_previous && tb.write_gate
                && cover_packet_open);
beat_after_reset:
cover property (@(posedge clk) tb.rst_n && cover_since_reset <= 1 && tb.wr_tvalid);
apb_after_reset:
cover property (@(posedge clk) tb.rst_n && cover_since_reset <= 1 && tb.psel);
write_gate_after_reset:
cover property (@(posedge clk) tb.rst_n && cover_since_reset <= 1 && tb.write_gate);

data_waiting_before_gate: cover property (@(posedge clk) cover_waiting == 1000);

// ---------------------------------------------------------------------------
// Read path
// ---------------------------------------------------------------------------

read_wrong_lba:
cover property (@(posedge clk) delivered && delivered_status.result == RESULT_FAILED
                && delivered_status.syndrome_zero && !delivered_status.crc_ok);

servo_between_sectors:
cover property (@(posedge clk) cover_read_rise && !tb.frag_cont && cover_servo_seen);
servo_in_two_fragments_zone_0:
cover property (@(posedge clk) cover_read_rise && tb.frag_cont && cover_servo_seen
                && cover_read_fragment == 0 && cover_zone == 3'd0 && cover_max_offset);
servo_in_two_fragments_zone_7:
cover property (@(posedge clk) cover_read_rise && tb.frag_cont && cover_servo_seen
                && cover_read_fragment == 0 && cover_zone == 3'd7 && cover_max_offset);
servo_in_three_fragments_zone_0:
cover property (@(posedge clk) cover_read_rise && tb.frag_cont && cover_servo_seen
                && cover_read_fragment == 1 && cover_zone == 3'd0 && cover_max_offset);
servo_in_three_fragments_zone_7:
cover property (@(posedge clk) cover_read_rise && tb.frag_cont && cover_servo_seen
                && cover_read_fragment == 1 && cover_zone == 3'd7 && cover_max_offset);

load_window_top_zone:
cover property (@(posedge clk) delivered && cover_window_open && cover_zone == 3'd7
                && cover_window_sectors == 19);

forced_before_first_pass:
cover property (@(posedge clk) delivered && delivered_status.forced
                && delivered_status.passes == 0);
forced_after_passes:
cover property (@(posedge clk) delivered && delivered_status.forced
                && delivered_status.passes != 0);
forced_after_rounds:
cover property (@(posedge clk) delivered && delivered_status.forced
                && delivered_status.iterations != 0 && int'(delivered_status.passes) == cover_rounds);

ta_with_adaptation:
cover property (@(posedge clk) delivered && delivered_status.ta && cover_ctrl[8]);
bank_switch_with_adaptation:
cover property (@(posedge clk) apb_write_done && tb.paddr == REG_BANK_SWITCH
                && tb.pwdata[1:0] == 2'b11 && cover_ctrl[8] && tb.read_gate);

itr_error_in_status:
cover property (@(posedge clk) delivered && delivered_status.itr_error);
irq_itr_masked:
cover property (@(posedge clk) cover_itr_pending && !cover_irq_enable[IRQ_ITR] && !tb.irq);
irq_itr_raised:
cover property (@(posedge clk) cover_itr_pending && cover_irq_enable[IRQ_ITR] && tb.irq);
irq_itr_cleared:
cover property (@(posedge clk) apb_write_done && tb.paddr == REG_IRQ_STATUS
                && tb.pwdata[IRQ_ITR] && cover_itr_pending);
itr_error_cleared:
cover property (@(posedge clk) apb_read_done && tb.paddr == REG_STATUS && !tb.prdata[0]
                && cover_itr_sticky && cover_itr_cleared);

lost_before_flag:
cover property (@(posedge clk) delivered && delivered_status.lost_before);
lost_sectors_counted:
cover property (@(posedge clk) apb_read_done && tb.paddr == REG_CNT_LOST && tb.prdata != 0);
sequence_queue_full:
cover property (@(posedge clk) apb_read_done && tb.paddr == REG_STATUS
                && tb.prdata[7:4] == 4'd8);
write_waiting_during_read:
cover property (@(posedge clk) tb.wr_tvalid && !tb.wr_tready && tb.read_gate);

good_zone_0_plus:
cover property (@(posedge clk) delivered && cover_good && cover_zone == 3'd0
                && cover_offset >= 0.002);
good_zone_0_minus:
cover property (@(posedge clk) delivered && cover_good && cover_zone == 3'd0
                && cover_offset <= -0.002);
good_zone_7_plus:
cover property (@(posedge clk) delivered && cover_good && cover_zone == 3'd7
                && cover_offset >= 0.002);
good_zone_7_minus:
cover property (@(posedge clk) delivered && cover_good && cover_zone == 3'd7
                && cover_offset <= -0.002);

// ---------------------------------------------------------------------------
// Special cases of the newer tests
// ---------------------------------------------------------------------------

// Oldest sector released in its only round, short of the round limit, with
// its payload
llr_release_in_last_round:
cover property (@(posedge clk) delivered && delivered_data && delivered_status.forced
                && delivered_status.result == RESULT_FAILED && delivered_status.passes == 1
                && cover_pass_limit == 1 && 7'(cover_round_iters) == cover_total_iters
                && delivered_status.iterations != 0
                && 6'(delivered_status.iterations) < cover_round_iters);

zone_change_before_gate_itr:
cover property (@(posedge clk) apb_read_done && tb.paddr == REG_IRQ_STATUS
                && tb.prdata[IRQ_ITR] && cover_gate_after_zone_write);

servo_cases_zone_0_plus:
cover property (@(posedge clk) cover_servo_cases == 4'hF && cover_zone == 3'd0
                && cover_offset >= 0.002);
servo_cases_zone_0_minus:
cover property (@(posedge clk) cover_servo_cases == 4'hF && cover_zone == 3'd0
                && cover_offset <= -0.002);
servo_cases_zone_7_plus:
cover property (@(posedge clk) cover_servo_cases == 4'hF && cover_zone == 3'd7
                && cover_offset >= 0.002);
servo_cases_zone_7_minus:
cover property (@(posedge clk) cover_servo_cases == 4'hF && cover_zone == 3'd7
                && cover_offset <= -0.002);

ta_negative_mid_sector:
cover property (@(posedge clk) delivered && cover_good && delivered_status.ta
                && delivered_status.erase_start != 0 && cover_pop_negative_of[delivered_tag]);

ta_flag_at_gain_acquisition:
cover property (@(posedge clk) tb.read_gate && cover_ta && cover_mode == MODE_GAIN_ACQ);
ta_pop_in_timing_acquisition:
cover property (@(posedge clk) tb.read_gate && cover_ta_rise && cover_pop_in_timing_acq);
ta_pop_gate_low_idle:
cover property (@(posedge clk) cover_pop_gate_low && cover_mode == MODE_IDLE);
ta_pop_gate_low_hold:
cover property (@(posedge clk) cover_pop_gate_low && cover_mode == MODE_HOLD);

write_restart_before_continuation:
cover property (@(posedge clk) cover_write_rise && !tb.frag_cont && cover_write_awaits_cont);
read_restart_before_continuation:
cover property (@(posedge clk) cover_read_rise && !tb.frag_cont && cover_read_awaits_cont);

postamble_early:
cover property (@(posedge clk) delivered && delivered_status.cycle_slip
                && delivered_status.result == RESULT_FAILED
                && postamble_case_of[delivered_tag] == POSTAMBLE_EARLY);
postamble_missing:
cover property (@(posedge clk) delivered && delivered_status.cycle_slip && cover_good
                && postamble_case_of[delivered_tag] == POSTAMBLE_MISSING);
postamble_late:
cover property (@(posedge clk) delivered && delivered_status.cycle_slip && cover_good
                && postamble_case_of[delivered_tag] == POSTAMBLE_LATE);
postamble_cut:
cover property (@(posedge clk) delivered && delivered_status.cycle_slip && cover_good
                && postamble_case_of[delivered_tag] == POSTAMBLE_CUT);

status_sm1_missed:
cover property (@(posedge clk) delivered && cover_good && delivered_status.sm1_missed);
status_no_sync:
cover property (@(posedge clk) delivered && delivered_status.no_sync
                && delivered_status.result == RESULT_NO_DATA);
status_ta:
cover property (@(posedge clk) delivered && cover_good && delivered_status.ta);
status_split:
cover property (@(posedge clk) delivered && cover_good && delivered_status.split);
status_truncated_split_ta:
cover property (@(posedge clk) delivered && delivered_status.truncated
                && delivered_status.split && delivered_status.ta
                && delivered_status.result == RESULT_NO_DATA);

reset_with_every_port_offered:
cover property (@(posedge clk) tb.rst_n && !cover_rst_previous && all_ports_offered
                && cover_reset_offered_edges >= 16);
reset_end_setup_then_gates:
cover property (@(posedge clk) cover_reset_end_setup && cover_write_rise && servo_rise);

// ---------------------------------------------------------------------------
// Predictor training
// ---------------------------------------------------------------------------

train_enabled_mid_sector:
cover property (@(posedge clk) apb_write_done && tb.paddr == REG_TRAIN_CTRL && tb.pwdata[0]
                && !cover_train_ctrl[0] && tb.read_gate);
train_disabled_mid_sector:
cover property (@(posedge clk) apb_write_done && tb.paddr == REG_TRAIN_CTRL && !tb.pwdata[0]
                && cover_train_ctrl[0] && tb.read_gate);
train_enable_written_at_gate_fall:
cover property (@(posedge clk) apb_write_done && tb.paddr == REG_TRAIN_CTRL
                && !tb.read_gate && cover_read_gate_previous);
train_switch_written_at_gate_fall:
cover property (@(posedge clk) apb_write_done && tb.paddr == REG_BANK_SWITCH && tb.pwdata[2]
                && cover_train_ctrl[0] && !tb.read_gate && cover_read_gate_previous);
train_active_read_set_up_at_gate_fall:
cover property (@(posedge clk) tb.psel && !tb.penable && !tb.pwrite
                && tb.paddr >= REG_PRED_ACTIVE && tb.paddr < REG_PRED_ACTIVE + 12'h40
                && cover_train_ctrl[0] && !tb.read_gate && cover_read_gate_previous);
train_passes_counted:
cover property (@(posedge clk) apb_read_done && tb.paddr == REG_TRAIN_PASSES && tb.prdata != 0);
train_skips_counted:
cover property (@(posedge clk) apb_read_done && tb.paddr == REG_TRAIN_SKIPPED && tb.prdata != 0);
train_good_with_ta:
cover property (@(posedge clk) delivered && cover_good && delivered_status.ta
                && cover_train_ctrl[0]);
train_good_split:
cover property (@(posedge clk) delivered && cover_good && delivered_status.split
                && cover_train_ctrl[0]);
train_forced_with_zero_syndrome:
cover property (@(posedge clk) delivered && delivered_status.forced
                && delivered_status.syndrome_zero && cover_train_ctrl[0]);
train_reset_while_enabled:
cover property (@(posedge clk) !tb.rst_n && cover_rst_previous && cover_train_ctrl[0]);

// ---------------------------------------------------------------------------
// Multi-read averaging
// ---------------------------------------------------------------------------

logic avg_status_read;
assign avg_status_read = apb_read_done && tb.paddr == REG_AVG_STATUS;

avg_outcome_merged:
cover property (@(posedge clk) avg_status_read && tb.prdata[27:24] == AVG_MERGED);
avg_outcome_no_sync:
cover property (@(posedge clk) avg_status_read && tb.prdata[27:24] == AVG_NO_SYNC);
avg_outcome_slip:
cover property (@(posedge clk) avg_status_read && tb.prdata[27:24] == AVG_SLIP);
avg_outcome_truncated:
cover property (@(posedge clk) avg_status_read && tb.prdata[27:24] == AVG_TRUNCATED);
avg_outcome_eq_set:
cover property (@(posedge clk) avg_status_read && tb.prdata[27:24] == AVG_EQ_SET);
avg_outcome_no_acc:
cover property (@(posedge clk) avg_status_read && tb.prdata[27:24] == AVG_NO_ACC);
avg_outcome_reads_full:
cover property (@(posedge clk) avg_status_read && tb.prdata[27:24] == AVG_READS_FULL);
avg_row_rejected:
cover property (@(posedge clk) avg_status_read && tb.prdata[23:16] != 0);
avg_span_shrunk:
cover property (@(posedge clk) flw_tb_avg_pkg::spans_shrunk != 0);
avg_span_emptied:
cover property (@(posedge clk) flw_tb_avg_pkg::spans_emptied != 0);
