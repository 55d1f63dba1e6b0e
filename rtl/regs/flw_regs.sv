// =============================================================================
// flw_regs.sv : APB4 registers, parameter banks, statistics, interrupt
// =============================================================================

module flw_regs
  import flw_pkg::*;
  import flw_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    output logic                    o_irq,

    // Configuration
    output cfg_t o_cfg,

    // Equalizer and target sets as switched, loaded into flw_eq and read
    // back from it
    output eq_set_t o_eq_bank,
    output target_t o_target_bank,
    output logic    o_eq_switch,
    output logic    o_target_switch,
    input  eq_set_t i_eq_active,
    input  target_t i_target_active,

    // Active sets, which a sector takes in the cycle after its announcement
    output predictor_set_t o_pred_active,
    output limit_set_t     o_limit_active,
    output logic           o_stat_clear,
    output logic           o_vga_load,

    // Sector boundary
    input logic i_boundary,

    // Predictor training
    output train_cfg_t     o_train_cfg,
    output logic           o_train_load,
    output logic           o_train_taken,
    input  logic           i_train_pending,
    input  predictor_set_t i_train_set,
    input  logic           i_train_pass,
    input  logic           i_train_skip,

    // Multi-read averaging
    output avg_cfg_t    o_avg_cfg,
    input  avg_status_t i_avg_status,
    input  logic        i_avg_post,

    // Events and statistics
    input logic                      i_deliver_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input status_t                   i_deliver_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      i_wst_valid,
    input logic          [TAG_W-1:0] i_wst_tag,
    input write_status_e             i_wst_code,
    input logic                      i_lost,
    input logic                      i_itr_error,
    input logic                      i_ta_event,
    input logic                      i_det_busy,
    input logic                      i_ldpc_busy,
    input logic                      i_mse_valid,
    input logic          [     31:0] i_mse,
    input logic                      i_servo_valid,
    input servo_result_t             i_servo,
    input logic                      i_read_busy,
    input logic                      i_write_busy,
    input logic          [      3:0] i_queue_depth
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned EQ_WORDS = FIR_TAPS / 4;
  localparam int unsigned BANK_EQ = 0;
  localparam int unsigned BANK_TGT = 1;
  localparam int unsigned BANK_PRED = 2;
  localparam int unsigned BANK_LIM = 3;
  localparam int unsigned COUNTERS = 11;

  typedef enum int unsigned {
    CNT_CLEAN     = 0,
    CNT_CORRECTED = 1,
    CNT_FAILED    = 2,
    CNT_NO_DATA   = 3,
    CNT_LOST      = 4,
    CNT_FORCED    = 5,
    CNT_DET_BUSY  = 6,
    CNT_LDPC_BUSY = 7,
    CNT_LAST_MSE  = 8,
    CNT_LAST_ITER = 9,
    CNT_ITER_SUM  = 10
  } counter_e;

  // ===========================================================================
  // APB phases
  // ===========================================================================

  logic                  capture;
  logic                  access;
  logic                  wr_en;
  logic [APB_ADDR_W-1:0] addr_r;
  logic [APB_DATA_W-1:0] wmask;
  logic                  pready_r;
  logic                  pslverr_r;
  logic [APB_DATA_W-1:0] prdata_r;
  logic [APB_DATA_W-1:0] prdata_nxt;
  logic                  hit_nxt;

  // A transfer is captured in its first cycle with i_psel high, which is
  // its setup phase, or the first cycle after reset of an access phase that
  // reset cut, so that such an access still completes.
  assign capture = i_psel && !pready_r;
  assign access  = i_psel && i_penable && pready_r;
  assign wr_en   = access && i_pwrite;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      wmask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
      addr_r    <= '0;
    end else begin
      pready_r <= capture;
      if (capture) begin
        addr_r    <= {i_paddr[APB_ADDR_W-1:2], 2'b00};
        pslverr_r <= !hit_nxt;
        prdata_r  <= (hit_nxt && !i_pwrite) ? prdata_nxt : '0;
      end else if (access) begin
        pslverr_r <= 1'b0;
        prdata_r  <= '0;
      end
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pready_r && pslverr_r;
  assign o_prdata  = prdata_r;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Word match; the byte lanes of the address are ignored
  function automatic logic is_addr(input logic [APB_ADDR_W-1:0] a, input logic [APB_ADDR_W-1:0] b);
    return (a | 12'd3) == (b | 12'd3);
  endfunction

  // ===========================================================================
  // Plain read-write registers
  // ===========================================================================

  logic [        31:0]       ctrl_r;
  logic [        31:0]       sync_cfg_r;
  logic [        31:0]       fe_cfg_r;
  logic [        31:0]       itr_cfg_r;
  logic [        31:0]       eq_cfg_r;
  logic [        31:0]       det_cfg_r;
  logic [        31:0]       ldpc_cfg_r;
  logic [        31:0]       ta_cfg_r;
  logic [        31:0]       servo_cfg_r;
  logic [   ZONES-1:0][23:0] zone_freq_r;
  logic [   ZONES-1:0][31:0] zone_ctrl_r;
  logic [   ZONES-1:0][15:0] zone_precomp_r;
  logic [   ZONES-1:0][31:0] zone_itr_taps_r;
  logic [IRQ_BITS-1:0]       irq_enable_r;
  logic [        31:0]       train_ctrl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r       <= '0;
      train_ctrl_r <= TRAIN_CTRL_RESET;
      sync_cfg_r   <= SYNC_CFG_RESET;
      fe_cfg_r     <= FE_CFG_RESET;
      itr_cfg_r    <= ITR_CFG_RESET;
      eq_cfg_r     <= EQ_CFG_RESET;
      det_cfg_r    <= DET_CFG_RESET;
      ldpc_cfg_r   <= LDPC_CFG_RESET;
      ta_cfg_r     <= TA_CFG_RESET;
      servo_cfg_r  <= SERVO_CFG_RESET;
      irq_enable_r <= '0;
      for (int z = 0; z < ZONES; z++) begin
        zone_freq_r[z]    <= ZONE_FREQ_RESET[z];
        zone_ctrl_r[z]    <= ZONE_CTRL_RESET;
        zone_precomp_r[z] <= PRECOMP_RESET;
        zone_itr_taps_r[z] <= ITR_TAPS_RESET;
      end
    end else if (wr_en) begin
      if (is_addr(addr_r, REG_CTRL)) begin
        ctrl_r <= merge(ctrl_r, i_pwdata, wmask) & 32'h0000_0307;
      end
      if (is_addr(addr_r, REG_SYNC_CFG)) sync_cfg_r <= merge(sync_cfg_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_FE_CFG)) fe_cfg_r <= merge(fe_cfg_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_ITR_CFG)) itr_cfg_r <= merge(itr_cfg_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_EQ_CFG)) eq_cfg_r <= merge(eq_cfg_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_DET_CFG)) det_cfg_r <= merge(det_cfg_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_LDPC_CFG)) ldpc_cfg_r <= merge(ldpc_cfg_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_TA_CFG)) ta_cfg_r <= merge(ta_cfg_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_SERVO_CFG)) servo_cfg_r <= merge(servo_cfg_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_TRAIN_CTRL)) begin
        train_ctrl_r <= merge(train_ctrl_r, i_pwdata, wmask) & TRAIN_CTRL_MASK;
      end
      if (is_addr(addr_r, REG_IRQ_ENABLE)) begin
        irq_enable_r <= IRQ_BITS'(merge(32'(irq_enable_r), i_pwdata, wmask));
      end
      for (int z = 0; z < ZONES; z++) begin
        if (is_addr(addr_r, REG_ZONE_BASE + 12'(8 * z))) begin
          zone_freq_r[z] <= 24'(merge({8'd0, zone_freq_r[z]}, i_pwdata, wmask));
        end
        if (is_addr(addr_r, REG_ZONE_BASE + 12'(8 * z + 4))) begin
          zone_ctrl_r[z] <= merge(zone_ctrl_r[z], i_pwdata, wmask) & 32'h00FF_FF0F;
        end
        if (is_addr(addr_r, REG_PRECOMP_BASE + 12'(4 * z))) begin
          zone_precomp_r[z] <= 16'(merge({16'd0, zone_precomp_r[z]}, i_pwdata, wmask));
        end
        if (is_addr(addr_r, REG_ITR_TAPS_BASE + 12'(4 * z))) begin
          zone_itr_taps_r[z] <= merge(zone_itr_taps_r[z], i_pwdata, wmask);
        end
      end
    end
  end

  // ===========================================================================
  // Parameter banks
  // ===========================================================================

  eq_set_t                    eq_shadow_r;
  eq_set_t                    eq_bank_r;
  target_t                    target_shadow_r;
  target_t                    target_bank_r;
  predictor_set_t             pred_shadow_r;
  predictor_set_t             pred_active_r;
  limit_set_t                 limit_shadow_r;
  limit_set_t                 limit_active_r;
  logic           [BANKS-1:0] pending_r;
  logic           [BANKS-1:0] pending_set;
  logic           [BANKS-1:0] apply;
  logic                       write_back;

  assign pending_set = (wr_en && is_addr(
      addr_r, REG_BANK_SWITCH
  )) ? (i_pwdata[BANKS-1:0] & {BANKS{i_pstrb[0]}}) : '0;
  assign apply = i_boundary ? pending_r : '0;

  // ===========================================================================
  // Predictor training
  // ===========================================================================

  logic train_enable_set;
  logic train_load_r;

  // A bank switch at the boundary wins over the trained set, and the enable
  // is taken as it stands in the boundary cycle. A set that turns pending in
  // the cycle of a load was trained before the load, so it is neither written
  // nor taken there, and the load clears it in the detector.
  assign write_back = i_boundary && i_train_pending && !train_load_r && train_ctrl_r[0]
                    && !apply[BANK_PRED];
  assign o_train_taken = i_boundary && i_train_pending && !train_load_r;

  assign train_enable_set = wr_en && is_addr(
      addr_r, REG_TRAIN_CTRL
  ) && i_pstrb[0] && i_pwdata[0] && !train_ctrl_r[0];

  // The load comes in the cycle after the switch or the write, when the
  // active set and the enable hold their new values. It is high in reset, so
  // that the working set takes the reset predictors at the edge ending it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_load_r <= 1'b1;
    end else begin
      train_load_r <= apply[BANK_PRED] || train_enable_set;
    end
  end

  assign o_train_load = train_load_r;

  always_comb begin
    o_train_cfg          = '0;
    o_train_cfg.enable   = train_ctrl_r[0];
    o_train_cfg.tap_step = train_ctrl_r[7:4];
    o_train_cfg.var_step = train_ctrl_r[11:8];
    o_train_cfg.rows     = train_ctrl_r[16+:ROW_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~apply) | pending_set;
    end
  end

  // Shadows and active sets hold no control state, but they take reset
  // values so that a channel read after reset works without set-up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_shadow_r <= EQ_TAPS_RESET;
      target_shadow_r <= TARGET_RESET[2*TARGET_W-1:0];
      pred_shadow_r <= {PATTERNS{PRED_RESET}};
      limit_shadow_r <= '{
          passes: LIMIT_RESET[3:0],
          round_iters: LIMIT_RESET[13:8],
          total_iters: LIMIT_RESET[22:16]
      };
    end else if (wr_en) begin
      for (int i = 0; i < EQ_WORDS; i++) begin
        if (is_addr(addr_r, REG_EQ_SHADOW + 12'(4 * i))) begin
          eq_shadow_r.tap[4*i+:4] <= merge(eq_shadow_r.tap[4*i+:4], i_pwdata, wmask);
        end
      end
      if (is_addr(addr_r, REG_TARGET_SHADOW)) begin
        target_shadow_r <= 16'(merge({16'd0, target_shadow_r}, i_pwdata, wmask));
      end
      for (int p = 0; p < PATTERNS; p++) begin
        if (is_addr(addr_r, REG_PRED_SHADOW + 12'(4 * p))) begin
          pred_shadow_r.pattern[p] <= merge(pred_shadow_r.pattern[p], i_pwdata, wmask);
        end
      end
      if (is_addr(addr_r, REG_LIMIT_SHADOW)) begin
        limit_shadow_r <= '{
            passes: i_pstrb[0] ? i_pwdata[3:0] : limit_shadow_r.passes,
            round_iters: i_pstrb[1] ? i_pwdata[13:8] : limit_shadow_r.round_iters,
            total_iters: i_pstrb[2] ? i_pwdata[22:16] : limit_shadow_r.total_iters
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_bank_r <= EQ_TAPS_RESET;
      target_bank_r <= TARGET_RESET[2*TARGET_W-1:0];
      pred_active_r <= {PATTERNS{PRED_RESET}};
      limit_active_r <= '{
          passes: LIMIT_RESET[3:0],
          round_iters: LIMIT_RESET[13:8],
          total_iters: LIMIT_RESET[22:16]
      };
    end else begin
      if (apply[BANK_EQ]) eq_bank_r <= eq_shadow_r;
      if (apply[BANK_TGT]) target_bank_r <= target_shadow_r;
      if (apply[BANK_PRED]) begin
        pred_active_r <= pred_shadow_r;
      end else if (write_back) begin
        pred_active_r <= i_train_set;
      end
      if (apply[BANK_LIM]) limit_active_r <= limit_shadow_r;
    end
  end

  // The equalizer loads the switched set when the switch reaches it, and
  // adapts it from there
  assign o_eq_bank       = eq_bank_r;
  assign o_target_bank   = target_bank_r;
  assign o_eq_switch     = apply[BANK_EQ];
  assign o_target_switch = apply[BANK_TGT];
  assign o_pred_active   = pred_active_r;
  assign o_limit_active  = limit_active_r;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  logic [COUNTERS-1:0][31:0] count_r;
  logic [        31:0]       cycles_r;
  logic                      count_en_r;
  logic [        31:0]       wr_last_r;
  logic [        31:0]       written_r;
  logic                      itr_error_r;
  logic [        31:0]       train_passes_r;
  logic [        31:0]       train_skipped_r;
  logic                      stat_clear;
  logic                      deliver_data;
  logic                      deliver_failed;

  assign stat_clear   = wr_en && is_addr(addr_r, REG_STAT_CLEAR) && i_pwdata[0] && i_pstrb[0];
  assign o_stat_clear = stat_clear;

  // VGA_INIT load, in the cycle after the write when o_cfg holds the new field
  logic vga_load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vga_load_r <= 1'b0;
    end else begin
      vga_load_r <= wr_en && is_addr(addr_r, REG_FE_CFG) && i_pstrb[0];
    end
  end

  assign o_vga_load = vga_load_r;

  // Events and the clear are registered together, so that a clear and an
  // event of one cycle still meet, and the counters start from flops. A lost
  // sector is not, because the scheduler reports it two cycles after its
  // announcement, where a packet comes one cycle after its last beat.
  logic           stat_clear_r;
  logic           deliver_valid_r;
  result_e        deliver_result_r;
  logic           deliver_forced_r;
  logic           deliver_no_sync_r;
  logic           deliver_overrun_r;
  logic    [ 2:0] deliver_passes_r;
  logic    [ 6:0] deliver_iterations_r;
  logic           itr_error_event_r;
  logic           det_busy_r;
  logic           ldpc_busy_r;
  logic           cycle_r;
  logic           mse_valid_r;
  logic    [31:0] mse_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_clear_r      <= 1'b0;
      deliver_valid_r   <= 1'b0;
      itr_error_event_r <= 1'b0;
      det_busy_r        <= 1'b0;
      ldpc_busy_r       <= 1'b0;
      cycle_r           <= 1'b0;
      mse_valid_r       <= 1'b0;
    end else begin
      stat_clear_r      <= stat_clear;
      deliver_valid_r   <= i_deliver_valid;
      itr_error_event_r <= i_itr_error;
      det_busy_r        <= i_det_busy && count_en_r;
      ldpc_busy_r       <= i_ldpc_busy && count_en_r;
      cycle_r           <= count_en_r;
      mse_valid_r       <= i_mse_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    deliver_result_r     <= i_deliver_status.result;
    deliver_forced_r     <= i_deliver_status.forced;
    deliver_no_sync_r    <= i_deliver_status.no_sync;
    deliver_overrun_r    <= i_deliver_status.overrun;
    deliver_passes_r     <= i_deliver_status.passes;
    deliver_iterations_r <= i_deliver_status.iterations;
    mse_r                <= i_mse;
  end

  // The clear reaches the counters at the edge after the one that ends its
  // access phase, so a read set up in between is given the cleared value
  logic [COUNTERS-1:0][31:0] count_read;
  logic [        31:0]       cycles_read;
  logic                      itr_error_read;
  logic [        31:0]       train_passes_read;
  logic [        31:0]       train_skipped_read;

  assign train_passes_read  = stat_clear_r ? '0 : train_passes_r;
  assign train_skipped_read = stat_clear_r ? '0 : train_skipped_r;
  assign count_read         = stat_clear_r ? '0 : count_r;
  assign cycles_read        = stat_clear_r ? '0 : cycles_r;
  assign itr_error_read     = itr_error_r && !stat_clear_r;

  assign deliver_data       = deliver_valid_r && (deliver_result_r != RESULT_NO_DATA);
  assign deliver_failed     = deliver_valid_r && (deliver_result_r == RESULT_FAILED);

  // Occupancy window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_en_r <= 1'b1;
    end else if (wr_en && is_addr(addr_r, REG_STAT_CTRL) && i_pstrb[0]) begin
      count_en_r <= i_pwdata[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      cycles_r    <= '0;
      itr_error_r <= 1'b0;
    end else if (stat_clear_r) begin
      count_r     <= '0;
      cycles_r    <= '0;
      itr_error_r <= 1'b0;
    end else begin
      if (deliver_valid_r) begin
        case (deliver_result_r)
          RESULT_CLEAN:     count_r[CNT_CLEAN] <= count_r[CNT_CLEAN] + 32'd1;
          RESULT_CORRECTED: count_r[CNT_CORRECTED] <= count_r[CNT_CORRECTED] + 32'd1;
          RESULT_FAILED:    count_r[CNT_FAILED] <= count_r[CNT_FAILED] + 32'd1;
          default:          count_r[CNT_NO_DATA] <= count_r[CNT_NO_DATA] + 32'd1;
        endcase
        if (deliver_forced_r) begin
          count_r[CNT_FORCED] <= count_r[CNT_FORCED] + 32'd1;
        end
      end
      if (deliver_data) begin
        count_r[CNT_LAST_ITER] <= {21'd0, deliver_passes_r, 1'b0, deliver_iterations_r};
        count_r[CNT_ITER_SUM]  <= count_r[CNT_ITER_SUM] + {25'd0, deliver_iterations_r};
      end
      if (i_lost) count_r[CNT_LOST] <= count_r[CNT_LOST] + 32'd1;
      if (det_busy_r) count_r[CNT_DET_BUSY] <= count_r[CNT_DET_BUSY] + 32'd1;
      if (ldpc_busy_r) count_r[CNT_LDPC_BUSY] <= count_r[CNT_LDPC_BUSY] + 32'd1;
      if (cycle_r) cycles_r <= cycles_r + 32'd1;
      if (mse_valid_r) count_r[CNT_LAST_MSE] <= mse_r;
      if (itr_error_event_r) itr_error_r <= 1'b1;
    end
  end

  // The scheduler's pulses come one cycle after the decoder acknowledgement
  // that decides them, so an event in the access phase of a clear is cleared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stat_clear_r) begin
      train_passes_r  <= '0;
      train_skipped_r <= '0;
    end else begin
      if (i_train_pass) train_passes_r <= train_passes_r + 32'd1;
      if (i_train_skip) train_skipped_r <= train_skipped_r + 32'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_last_r <= '0;
      written_r <= '0;
    end else if (i_wst_valid) begin
      wr_last_r <= {21'd0, i_wst_code, i_wst_tag};
      if (i_wst_code == WST_OK) begin
        written_r <= written_r + 32'd1;
      end
    end
  end

  // ===========================================================================
  // Multi-read averaging
  // ===========================================================================

  logic [31:0] avg_ctrl_r;
  logic [31:0] avg_lba_lo_r;
  logic [15:0] avg_lba_hi_r;
  logic        avg_clear_r;
  logic [31:0] avg_merged_r;
  logic [31:0] avg_unmerged_r;
  logic        avg_merged_post;
  logic        avg_unmerged_post;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_ctrl_r   <= AVG_CTRL_RESET;
      avg_lba_lo_r <= '0;
      avg_lba_hi_r <= '0;
    end else if (wr_en) begin
      if (is_addr(addr_r, REG_AVG_CTRL)) begin
        avg_ctrl_r <= merge(avg_ctrl_r, i_pwdata, wmask) & AVG_CTRL_MASK;
      end
      if (is_addr(addr_r, REG_AVG_LBA_LO)) avg_lba_lo_r <= merge(avg_lba_lo_r, i_pwdata, wmask);
      if (is_addr(addr_r, REG_AVG_LBA_HI)) begin
        avg_lba_hi_r <= 16'(merge({16'd0, avg_lba_hi_r}, i_pwdata, wmask));
      end
    end
  end

  // The request lives here for one cycle, then as the scheduler's pending
  // flag, so that CLEAR reads one from the cycle after the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_clear_r <= 1'b0;
    end else begin
      avg_clear_r <= wr_en && is_addr(addr_r, REG_AVG_CTRL) && i_pstrb[0] && i_pwdata[1];
    end
  end

  always_comb begin
    o_avg_cfg            = '0;
    o_avg_cfg.en         = avg_ctrl_r[0];
    o_avg_cfg.clear      = avg_clear_r;
    o_avg_cfg.sign_limit = avg_ctrl_r[8+:AVG_LIMIT_W];
    o_avg_cfg.lba        = {avg_lba_hi_r, avg_lba_lo_r};
  end

  assign avg_merged_post   = i_avg_post && (i_avg_status.outcome == AVG_MERGED);
  assign avg_unmerged_post = i_avg_post && (i_avg_status.outcome != AVG_MERGED);

  // A post in the cycle of the registered clear comes after the clear's
  // access phase, so it is counted from zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_merged_r   <= '0;
      avg_unmerged_r <= '0;
    end else if (stat_clear_r) begin
      avg_merged_r   <= 32'(avg_merged_post);
      avg_unmerged_r <= 32'(avg_unmerged_post);
    end else begin
      if (avg_merged_post) avg_merged_r <= avg_merged_r + 32'd1;
      if (avg_unmerged_post) avg_unmerged_r <= avg_unmerged_r + 32'd1;
    end
  end

  // ===========================================================================
  // Servo results
  // ===========================================================================

  servo_result_t        servo_r;
  logic                 servo_valid_r;
  logic          [15:0] servo_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      servo_r       <= '0;
      servo_valid_r <= 1'b0;
      servo_count_r <= '0;
    end else if (i_servo_valid) begin
      servo_r       <= i_servo;
      servo_valid_r <= 1'b1;
      servo_count_r <= servo_count_r + 16'd1;
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;

  always_comb begin
    irq_set              = '0;
    irq_set[IRQ_DONE]    = deliver_valid_r;
    irq_set[IRQ_FAILED]  = deliver_failed;
    irq_set[IRQ_NO_SYNC] = deliver_valid_r && deliver_no_sync_r;
    irq_set[IRQ_OVERRUN] = deliver_valid_r && deliver_overrun_r;
    irq_set[IRQ_LOST]    = i_lost;
    irq_set[IRQ_WRITE]   = i_wst_valid && (i_wst_code != WST_OK);
    irq_set[IRQ_ITR]     = i_itr_error;
    irq_set[IRQ_SERVO]   = i_servo_valid;
    irq_set[IRQ_TA]      = i_ta_event;
    irq_set[IRQ_FORCED]  = deliver_valid_r && deliver_forced_r;
    irq_set[IRQ_BANK]    = |apply;
    irq_set[IRQ_AVG]     = i_avg_post;
  end

  assign irq_clear = (wr_en && is_addr(
      addr_r, REG_IRQ_STATUS
  )) ? (i_pwdata[IRQ_BITS-1:0] & wmask[IRQ_BITS-1:0]) : '0;

  // Set wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
    end
  end

  logic irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(((irq_status_r & ~irq_clear) | irq_set) & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // ===========================================================================
  // Read decode
  // ===========================================================================

  logic [ZONE_W-1:0] zone;

  assign zone = ctrl_r[ZONE_W-1:0];

  always_comb begin
    prdata_nxt = '0;
    hit_nxt    = 1'b1;
    case ({
      i_paddr[APB_ADDR_W-1:2], 2'b00
    })
      REG_ID: prdata_nxt = ID_VALUE;
      REG_VERSION: prdata_nxt = VERSION_VALUE;
      REG_CTRL: prdata_nxt = ctrl_r;
      REG_BANK_SWITCH: prdata_nxt = {28'd0, pending_r};
      REG_IRQ_STATUS: prdata_nxt = 32'(irq_status_r);
      REG_IRQ_ENABLE: prdata_nxt = 32'(irq_enable_r);
      REG_STATUS:
      prdata_nxt = {24'd0, i_queue_depth, 1'b0, i_write_busy, i_read_busy, itr_error_read};
      REG_SYNC_CFG: prdata_nxt = sync_cfg_r;
      REG_FE_CFG: prdata_nxt = fe_cfg_r;
      REG_ITR_CFG: prdata_nxt = itr_cfg_r;
      REG_EQ_CFG: prdata_nxt = eq_cfg_r;
      REG_DET_CFG: prdata_nxt = det_cfg_r;
      REG_LDPC_CFG: prdata_nxt = ldpc_cfg_r;
      REG_TA_CFG: prdata_nxt = ta_cfg_r;
      REG_TRAIN_CTRL: prdata_nxt = train_ctrl_r;
      REG_TRAIN_PASSES: prdata_nxt = train_passes_read;
      REG_TRAIN_SKIPPED: prdata_nxt = train_skipped_read;
      REG_TARGET_SHADOW: prdata_nxt = {16'd0, target_shadow_r};
      REG_TARGET_ACTIVE: prdata_nxt = {16'd0, i_target_active};
      REG_LIMIT_SHADOW:
      prdata_nxt = {
        9'd0,
        limit_shadow_r.total_iters,
        2'd0,
        limit_shadow_r.round_iters,
        4'd0,
        limit_shadow_r.passes
      };
      REG_LIMIT_ACTIVE:
      prdata_nxt = {
        9'd0,
        limit_active_r.total_iters,
        2'd0,
        limit_active_r.round_iters,
        4'd0,
        limit_active_r.passes
      };
      REG_STAT_CLEAR: prdata_nxt = '0;
      REG_STAT_CTRL: prdata_nxt = {31'd0, count_en_r};
      REG_CYCLES: prdata_nxt = cycles_read;
      REG_WR_LAST: prdata_nxt = wr_last_r;
      REG_CNT_WRITTEN: prdata_nxt = written_r;
      REG_AVG_CTRL:
      prdata_nxt = avg_ctrl_r | {30'd0, avg_clear_r || i_avg_status.clear_pending, 1'b0};
      REG_AVG_LBA_LO: prdata_nxt = avg_lba_lo_r;
      REG_AVG_LBA_HI: prdata_nxt = {16'd0, avg_lba_hi_r};
      REG_AVG_STATUS:
      prdata_nxt = {
        4'd0,
        i_avg_status.outcome,
        i_avg_status.rejected,
        7'd0,
        i_avg_status.reads,
        2'd0,
        i_avg_status.busy,
        i_avg_status.held
      };
      REG_AVG_MERGED: prdata_nxt = stat_clear_r ? '0 : avg_merged_r;
      REG_AVG_UNMERGED: prdata_nxt = stat_clear_r ? '0 : avg_unmerged_r;
      REG_SERVO_CFG: prdata_nxt = servo_cfg_r;
      12'h304: prdata_nxt = {16'd0, servo_r.track};
      12'h308: prdata_nxt = {16'd0, servo_r.wedge};
      12'h30C: prdata_nxt = {16'd0, servo_r.burst[0]};
      12'h310: prdata_nxt = {16'd0, servo_r.burst[1]};
      12'h314: prdata_nxt = {16'd0, servo_r.burst[2]};
      12'h318: prdata_nxt = {16'd0, servo_r.burst[3]};
      12'h31C: prdata_nxt = {16'd0, servo_r.pes};
      12'h320: prdata_nxt = {servo_count_r, 14'd0, servo_r.am_missed, servo_valid_r};
      default: begin
        hit_nxt = 1'b0;
        for (int z = 0; z < ZONES; z++) begin
          if (is_addr(i_paddr, REG_ZONE_BASE + 12'(8 * z))) begin
            prdata_nxt = {8'd0, zone_freq_r[z]};
            hit_nxt    = 1'b1;
          end
          if (is_addr(i_paddr, REG_ZONE_BASE + 12'(8 * z + 4))) begin
            prdata_nxt = zone_ctrl_r[z];
            hit_nxt    = 1'b1;
          end
          if (is_addr(i_paddr, REG_PRECOMP_BASE + 12'(4 * z))) begin
            prdata_nxt = {16'd0, zone_precomp_r[z]};
            hit_nxt    = 1'b1;
          end
          if (is_addr(i_paddr, REG_ITR_TAPS_BASE + 12'(4 * z))) begin
            prdata_nxt = zone_itr_taps_r[z];
            hit_nxt    = 1'b1;
          end
        end
        for (int i = 0; i < EQ_WORDS; i++) begin
          if (is_addr(i_paddr, REG_EQ_SHADOW + 12'(4 * i))) begin
            prdata_nxt = eq_shadow_r.tap[4*i+:4];
            hit_nxt    = 1'b1;
          end
          if (is_addr(i_paddr, REG_EQ_ACTIVE + 12'(4 * i))) begin
            prdata_nxt = i_eq_active.tap[4*i+:4];
            hit_nxt    = 1'b1;
          end
        end
        for (int p = 0; p < PATTERNS; p++) begin
          if (is_addr(i_paddr, REG_PRED_SHADOW + 12'(4 * p))) begin
            prdata_nxt = pred_shadow_r.pattern[p];
            hit_nxt    = 1'b1;
          end
          if (is_addr(i_paddr, REG_PRED_ACTIVE + 12'(4 * p))) begin
            prdata_nxt = pred_active_r.pattern[p];
            hit_nxt    = 1'b1;
          end
        end
        for (int c = 0; c < COUNTERS; c++) begin
          if (is_addr(i_paddr, REG_STAT_BASE + 12'(4 * c))) begin
            prdata_nxt = count_read[c];
            hit_nxt    = 1'b1;
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Configuration bundle
  // ===========================================================================

  always_comb begin
    o_cfg               = '0;
    o_cfg.zone          = zone;
    o_cfg.lms_en        = ctrl_r[8];
    o_cfg.ta_en         = ctrl_r[9];
    o_cfg.freq          = zone_freq_r[zone];
    o_cfg.ctle          = zone_ctrl_r[zone][CTLE_W-1:0];
    o_cfg.last_pass_row = zone_ctrl_r[zone][8+:ROW_W];
    o_cfg.release_row   = zone_ctrl_r[zone][16+:ROW_W];
    o_cfg.precomp       = zone_precomp_r[zone];
    o_cfg.sync_cfg      = sync_cfg_r;
    o_cfg.fe_cfg        = fe_cfg_r;
    o_cfg.itr_cfg       = itr_cfg_r;
    o_cfg.itr_taps      = zone_itr_taps_r[zone];
    o_cfg.eq_cfg        = eq_cfg_r;
    o_cfg.det_cfg       = det_cfg_r;
    o_cfg.ldpc_cfg      = ldpc_cfg_r;
    o_cfg.ta_cfg        = ta_cfg_r;
    o_cfg.servo_cfg     = servo_cfg_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // No transfer is accepted in reset, and every access completes at once
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);
  a_zero_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable) |=> o_pready);
  a_ready_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);
  a_error_only_with_ready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);
  // The trained set never lands with a predictor switch, and the detector
  // is told at every boundary that finds a set pending
  a_write_back_loses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_back && apply[BANK_PRED]));
  a_write_back_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_back |-> o_train_taken);
  a_write_back_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_back |=> o_pred_active == $past(
      i_train_set
  ));
  a_train_load_after_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply[BANK_PRED] |=> o_train_load);
  a_train_load_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_train_load |-> $past(
      apply[BANK_PRED] || train_enable_set || !i_rst_n
  ));
  a_train_ctrl_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (train_ctrl_r & ~TRAIN_CTRL_MASK) == '0);

  a_avg_ctrl_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (avg_ctrl_r & ~AVG_CTRL_MASK) == '0);
  a_avg_post_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_avg_post |-> (i_avg_status.outcome != AVG_NONE));

  a_pending_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_boundary && !pending_set[BANK_LIM] && pending_r[BANK_LIM]) |=> !pending_r[BANK_LIM]);

endmodule
