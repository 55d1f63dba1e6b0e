// =============================================================================
// tb_flw_regs.sv : register block bench against the register map
// =============================================================================

module tb_flw_regs;

  import flw_pkg::*;
  import flw_regs_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            psel = 1'b0;
  logic                            penable = 1'b0;
  logic                            pwrite = 1'b0;
  logic           [APB_ADDR_W-1:0] paddr = '0;
  logic           [APB_DATA_W-1:0] pwdata = '0;
  logic           [           3:0] pstrb = '0;
  logic           [APB_DATA_W-1:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;

  cfg_t                            cfg;
  eq_set_t                         eq_bank;
  target_t                         target_bank;
  logic                            eq_switch;
  logic                            target_switch;
  eq_set_t                         eq_active;
  target_t                         target_active;
  predictor_set_t                  pred_active;
  limit_set_t                      limit_active;
  logic                            stat_clear;
  logic                            vga_load;
  train_cfg_t                      train_cfg;
  logic                            train_load;
  logic                            train_taken;
  logic                            train_pending = 1'b0;
  predictor_set_t                  train_set = '0;
  logic                            train_pass = 1'b0;
  logic                            train_skip = 1'b0;
  int                              train_loads;
  int                              train_takes;
  int                              vga_loads;
  logic           [           7:0] vga_load_value;

  logic                            boundary = 1'b0;
  logic                            deliver_valid = 1'b0;
  status_t                         deliver_status = '0;
  logic                            wst_valid = 1'b0;
  logic           [     TAG_W-1:0] wst_tag = '0;
  write_status_e                   wst_code = WST_OK;
  logic                            lost = 1'b0;
  logic                            itr_error = 1'b0;
  logic                            ta_event = 1'b0;
  logic                            det_busy = 1'b0;
  logic                            ldpc_busy = 1'b0;
  logic                            mse_valid = 1'b0;
  logic           [          31:0] mse = '0;
  logic                            servo_valid = 1'b0;
  servo_result_t                   servo = '0;

  avg_cfg_t                        avg_cfg;
  avg_status_t                     avg_status = '0;
  logic                            avg_post = 1'b0;
  int                              avg_clears = 0;
  int                              avg_pending_cycles = 0;

  int                              failures = 0;
  int unsigned                     cycles = 0;

  always #1 clk = ~clk;

  // Active sets as the equalizer holds them with adaptation off, loaded one
  // cycle after the switch as the top's load delay does at its shortest
  logic eq_load_r;
  logic target_load_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      eq_load_r     <= 1'b0;
      target_load_r <= 1'b0;
      eq_active     <= EQ_TAPS_RESET;
      target_active <= TARGET_RESET[2*TARGET_W-1:0];
    end else begin
      eq_load_r     <= eq_switch;
      target_load_r <= target_switch;
      if (eq_load_r) eq_active <= eq_bank;
      if (target_load_r) target_active <= target_bank;
    end
  end

  // VGA_INIT loads with the field the front end sees in the same cycle
  always @(posedge clk) begin
    if (rst_n && vga_load) begin
      vga_loads++;
      vga_load_value = cfg.fe_cfg[7:0];
    end
  end

  // Loads and takes of the training working set, counted at the edges
  always @(posedge clk) begin
    if (rst_n && train_load) train_loads++;
    if (rst_n && train_taken) train_takes++;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: bench hung");
  end

  flw_regs u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .o_cfg           (cfg),
      .o_eq_bank       (eq_bank),
      .o_target_bank   (target_bank),
      .o_eq_switch     (eq_switch),
      .o_target_switch (target_switch),
      .i_eq_active     (eq_active),
      .i_target_active (target_active),
      .o_pred_active   (pred_active),
      .o_limit_active  (limit_active),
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
      .i_itr_error     (itr_error),
      .i_ta_event      (ta_event),
      .i_det_busy      (det_busy),
      .i_ldpc_busy     (ldpc_busy),
      .i_mse_valid     (mse_valid),
      .i_mse           (mse),
      .i_servo_valid   (servo_valid),
      .i_servo         (servo),
      .i_read_busy     (1'b0),
      .i_write_busy    (1'b0),
      .i_queue_depth   (4'd0)
  );

  // Scheduler stand-in for CLEAR: pending from the cycle after the request
  // for avg_pending_cycles cycles, then applied
  int avg_pending_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      avg_pending_left = 0;
    end else begin
      if (avg_pending_left > 0) avg_pending_left--;
      if (avg_cfg.clear) begin
        avg_clears++;
        avg_pending_left = avg_pending_cycles;
      end
    end
    #0.1;
    avg_status.clear_pending = (avg_pending_left > 0);
  end

  // ===========================================================================
  // APB host
  // ===========================================================================

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      failures++;
      $error("%s", what);
    end
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    check(pready, $sformatf("no ready in the access phase of %03h", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, strb, rdata, err);
    check(!err, $sformatf("error on write to %03h", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    logic        err;
    apb(1'b0, addr, '0, 4'h0, rdata, err);
    check(!err, $sformatf("error on read of %03h", addr));
    check(rdata == value, $sformatf("%03h reads %08h, expected %08h", addr, rdata, value));
  endtask

  // STAT_CLEAR write, left in its access phase
  task automatic start_clear();
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h22C;
    pwdata = 32'h1;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
  endtask

  // A clear, then a read of addr set up in the cycle after its access phase,
  // with a packet reported in that cycle when report is set
  task automatic expect_clear_read(input logic [11:0] addr, input bit report, input string name);
    start_clear();
    @(negedge clk);
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = addr;
    pstrb         = 4'h0;
    deliver_valid = report;
    @(negedge clk);
    penable       = 1'b1;
    deliver_valid = 1'b0;
    check(pready && (prdata == '0), $sformatf("%s %08h right after a clear", name, prdata));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [31:0] zone_freq_reset(input int z);
    return 32'($rtoi(8.0 / (4.0 + 3.0 * z / 7.0) * 4194304.0 + 0.5));
  endfunction

  function automatic predictor_set_t random_set();
    predictor_set_t set;
    for (int p = 0; p < PATTERNS; p++) set.pattern[p] = 32'($urandom);
    return set;
  endfunction

  // ===========================================================================
  // Multi-read averaging
  // ===========================================================================

  function automatic logic [31:0] avg_status_word(input avg_status_t status);
    return {4'd0, status.outcome, status.rejected, 7'd0, status.reads, 2'd0, status.busy,
            status.held};
  endfunction

  // Scheduler status flops change at the edge after the current cycle
  task automatic avg_change_at_edge(input avg_status_t next);
    @(posedge clk);
    #0.2;
    avg_status.held     = next.held;
    avg_status.busy     = next.busy;
    avg_status.reads    = next.reads;
    avg_status.rejected = next.rejected;
    avg_status.outcome  = next.outcome;
  endtask

  // Setup phase of a read driven now, in the cycle that ends at the next edge
  task automatic start_read(input logic [11:0] addr);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pstrb   = 4'h0;
  endtask

  task automatic finish_read(output logic [31:0] rdata);
    @(negedge clk);
    penable = 1'b1;
    check(pready, "no ready in the access phase");
    rdata = prdata;
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // One posting: status at the edge ending this cycle, post in the next
  task automatic avg_post_outcome(input avg_outcome_e outcome, input logic [4:0] reads,
                                  input logic [7:0] rejected);
    avg_status_t next;
    next          = avg_status;
    next.outcome  = outcome;
    next.reads    = reads;
    next.rejected = rejected;
    next.busy     = 1'b0;
    avg_change_at_edge(next);
    avg_post = 1'b1;
    @(posedge clk);
    #0.2;
    avg_post = 1'b0;
  endtask

  task automatic avg_checks();
    logic [31:0] rdata;
    avg_status_t random_status;
    bit          pending;

    // Settings and their masks
    write_reg(12'h1D0, 32'hFFFF_FFFD);
    expect_reg(12'h1D0, 32'h0000_FF01);
    check(avg_cfg.en && (avg_cfg.sign_limit == 8'hFF), "AVG_CTRL fields reach the scheduler");
    write_reg(12'h1D0, 32'h0000_2100, 4'h2);
    expect_reg(12'h1D0, 32'h0000_2101);
    write_reg(12'h1D4, 32'h89AB_CDEF);
    write_reg(12'h1D8, 32'hFFFF_4567);
    expect_reg(12'h1D4, 32'h89AB_CDEF);
    expect_reg(12'h1D8, 32'h0000_4567);
    check(avg_cfg.lba == 48'h4567_89AB_CDEF, "AVG_LBA reaches the scheduler");
    write_reg(12'h1DC, 32'hFFFF_FFFF);
    expect_reg(12'h1DC, 32'h0000_0000);
    check(avg_clears == 0, "clear request without a write of CLEAR");

    // CLEAR: one request, read as one from the cycle after the access phase
    // until the scheduler applies it, and never stored
    avg_pending_cycles = 6;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h1D0;
    pwdata  = 32'h0000_2103;
    pstrb   = 4'h1;
    @(negedge clk);
    penable = 1'b1;
    check(!avg_cfg.clear, "clear request in the access phase");
    @(negedge clk);
    check(avg_cfg.clear, "no clear request in the cycle after the access phase");
    start_read(12'h1D0);
    finish_read(rdata);
    check(rdata == 32'h0000_2103, $sformatf("AVG_CTRL %08h right after CLEAR", rdata));
    check(!avg_cfg.clear, "clear request longer than one cycle");
    for (int c = 0; c < 8; c++) begin
      @(negedge clk);
      start_read(12'h1D0);
      pending = avg_status.clear_pending;
      finish_read(rdata);
      check(rdata[1] == pending, $sformatf("CLEAR reads %0d with the scheduler's flag %0d",
                                           rdata[1], pending));
    end
    expect_reg(12'h1D0, 32'h0000_2101);
    check(avg_clears == 1, $sformatf("%0d clear requests for one write", avg_clears));
    write_reg(12'h1D0, 32'h0000_2101);
    check(avg_clears == 1, "clear request on a write of zero to CLEAR");
    avg_pending_cycles = 1;
    write_reg(12'h1D0, 32'h0000_2103);
    expect_reg(12'h1D0, 32'h0000_2103);
    expect_reg(12'h1D0, 32'h0000_2101);
    check(avg_clears == 2, "clear applied at once not requested");

    // Status fields
    for (int n = 0; n < 20; n++) begin
      random_status = avg_status_t'($bits(avg_status_t)'($urandom));
      random_status.clear_pending = 1'b0;
      random_status.outcome = avg_outcome_e'($urandom_range(9, 0));
      avg_status = random_status;
      expect_reg(12'h1DC, avg_status_word(random_status));
    end
    avg_status = '0;

    // A read set up in the cycle that ends at the posting edge finds every
    // field as before, one set up in the next cycle every field as after
    write_reg(12'h22C, 32'h1);
    write_reg(12'h010, 32'hFFFF_FFFF);
    write_reg(12'h014, 32'h0000_0800);
    avg_status.held  = 1'b1;
    avg_status.busy  = 1'b1;
    avg_status.reads = 5'd2;
    @(negedge clk);
    start_read(12'h1DC);
    fork
      avg_post_outcome(AVG_MERGED, 5'd3, 8'd4);
    join_none
    finish_read(rdata);
    check(rdata == 32'h0000_0023, $sformatf(
          "AVG_STATUS %08h set up in the cycle that ends at the posting edge", rdata));
    expect_reg(12'h1DC, 32'h0104_0031);

    avg_status.busy = 1'b1;
    @(negedge clk);
    fork
      avg_post_outcome(AVG_EQ_SET, 5'd3, 8'd4);
    join_none
    @(negedge clk);
    start_read(12'h1DC);
    finish_read(rdata);
    check(rdata == 32'h0604_0031, $sformatf(
          "AVG_STATUS %08h set up in the cycle after the posting edge", rdata));

    // The interrupt and the counter follow one cycle later
    avg_status.busy = 1'b1;
    write_reg(12'h010, 32'hFFFF_FFFF);
    @(negedge clk);
    fork
      avg_post_outcome(AVG_SLIP, 5'd3, 8'd4);
    join_none
    @(negedge clk);
    start_read(12'h010);
    finish_read(rdata);
    check(rdata[11] == 1'b0, "AVG interrupt read in the cycle after the posting edge");
    avg_status.busy = 1'b1;
    @(negedge clk);
    fork
      avg_post_outcome(AVG_NO_SYNC, 5'd3, 8'd4);
    join_none
    @(negedge clk);
    @(negedge clk);
    start_read(12'h24C);
    finish_read(rdata);
    check(rdata == 32'd3, $sformatf("CNT_AVG_UNMERGED %0d in the second cycle after the third", rdata));
    expect_reg(12'h248, 32'd1);
    expect_reg(12'h010, 32'h0000_0800);
    check(irq, "AVG interrupt not raised");
    write_reg(12'h010, 32'h0000_0800);
    expect_reg(12'h010, 32'h0000_0000);
    repeat (2) @(negedge clk);
    check(!irq, "AVG interrupt not cleared");

    // A post in the access phase of STAT_CLEAR is cleared, one in the cycle
    // after it is counted
    avg_status.outcome = AVG_MERGED;
    start_clear();
    avg_post = 1'b1;
    @(negedge clk);
    psel     = 1'b0;
    penable  = 1'b0;
    avg_post = 1'b0;
    expect_reg(12'h248, 32'd0);
    expect_reg(12'h24C, 32'd0);
    start_clear();
    @(negedge clk);
    psel               = 1'b0;
    penable            = 1'b0;
    avg_post           = 1'b1;
    avg_status.outcome = AVG_NO_ACC;
    @(negedge clk);
    avg_post = 1'b0;
    expect_reg(12'h248, 32'd0);
    expect_reg(12'h24C, 32'd1);
    start_clear();
    @(negedge clk);
    psel               = 1'b0;
    penable            = 1'b0;
    avg_post           = 1'b1;
    avg_status.outcome = AVG_MERGED;
    @(negedge clk);
    avg_post = 1'b0;
    expect_reg(12'h248, 32'd1);
    expect_reg(12'h24C, 32'd0);
    write_reg(12'h010, 32'hFFFF_FFFF);
    write_reg(12'h014, 32'h0000_0000);
    avg_status = '0;
    write_reg(12'h1D0, 32'h0000_4001);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [31:0] rdata;
    logic [31:0] value;
    logic        err;

    repeat (4) @(negedge clk);
    check(!pready, "ready in reset");
    check(train_load, "training load not high in reset");
    rst_n = 1'b1;

    // Reset values of the register map, the first access in the first cycle
    // after reset
    expect_reg(12'h000, 32'h464C_5752);
    expect_reg(12'h004, 32'h0001_0000);
    expect_reg(12'h008, 32'h0000_0000);
    expect_reg(12'h00C, 32'h0000_0000);
    expect_reg(12'h010, 32'h0000_0000);
    expect_reg(12'h014, 32'h0000_0000);
    expect_reg(12'h020, 32'h0000_0302);
    expect_reg(12'h024, 32'h1279_1580);
    expect_reg(12'h028, 32'hB800_1163);
    expect_reg(12'h02C, 32'h0000_0042);
    expect_reg(12'h030, 32'h0001_0808);
    expect_reg(12'h034, 32'h0000_0006);
    expect_reg(12'h038, 32'h0032_1030);
    expect_reg(12'h03C, 32'h0008_0A40);
    expect_reg(12'h238, 32'h0000_0000);
    expect_reg(12'h23C, 32'h0000_0000);
    check(!train_load, "training load after reset without a cause");
    for (int z = 0; z < ZONES; z++) begin
      expect_reg(12'(12'h040 + 8 * z), zone_freq_reset(z));
      expect_reg(12'(12'h044 + 8 * z), 32'h008C_3A06);
      expect_reg(12'(12'h080 + 4 * z), 32'h0000_0220);
      expect_reg(12'(12'h0A0 + 4 * z), 32'h0608_4004);
    end
    expect_reg(12'h100, 32'h0000_0000);
    expect_reg(12'h104, 32'hF302_0000);
    expect_reg(12'h108, 32'h0000_0E52);
    expect_reg(12'h10C, 32'h0000_0000);
    expect_reg(12'h114, 32'hF302_0000);
    expect_reg(12'h120, 32'h0000_010A);
    expect_reg(12'h124, 32'h0000_010A);
    for (int p = 0; p < PATTERNS; p++) begin
      expect_reg(12'(12'h140 + 4 * p), 32'h0040_0000);
      expect_reg(12'(12'h180 + 4 * p), 32'h0040_0000);
    end
    expect_reg(12'h1C0, 32'h001E_0A03);
    expect_reg(12'h1C4, 32'h001E_0A03);
    expect_reg(12'h300, 32'h0000_0002);
    expect_reg(12'h1D0, 32'h0000_4000);
    expect_reg(12'h1D4, 32'h0000_0000);
    expect_reg(12'h1D8, 32'h0000_0000);
    expect_reg(12'h1DC, 32'h0000_0000);
    expect_reg(12'h248, 32'h0000_0000);
    expect_reg(12'h24C, 32'h0000_0000);
    check(!avg_cfg.en && (avg_cfg.sign_limit == 8'd64) && !avg_cfg.clear,
          "averaging settings after reset");

    // Unmapped address and read-only write
    apb(1'b0, 12'h7F0, '0, 4'h0, rdata, err);
    check(err && (rdata == '0), "unmapped read gives an error and zero");
    apb(1'b1, 12'h7F0, 32'hFFFF_FFFF, 4'hF, rdata, err);
    check(err, "unmapped write gives an error");
    apb(1'b1, 12'h000, 32'h1234_5678, 4'hF, rdata, err);
    check(!err, "read-only write gives no error");
    expect_reg(12'h000, 32'h464C_5752);

    // Byte strobes and field masks
    write_reg(12'h020, 32'hAABB_CCDD, 4'b0101);
    expect_reg(12'h020, 32'h00BB_03DD);
    write_reg(12'h008, 32'hFFFF_FFFF);
    expect_reg(12'h008, 32'h0000_0307);
    check(cfg.zone == 3'd7 && cfg.lms_en && cfg.ta_en, "CTRL fields reach the units");
    check(cfg.freq == 24'(zone_freq_reset(7)), "zone 7 frequency selected");
    write_reg(12'h008, 32'h0000_0002);
    write_reg(12'h054, 32'hFFFF_FFFF);
    expect_reg(12'h054, 32'h00FF_FF0F);
    check(cfg.ctle == 4'hF && cfg.release_row == 8'hFF, "zone 2 control selected");

    // Every configuration word, zone word and shadow keeps what is written
    // and reaches its unit, then takes its reset value back
    begin
      logic [11:0] words[6] = '{12'h024, 12'h028, 12'h02C, 12'h030, 12'h038, 12'h300};
      logic [31:0] resets[6] = '{
          32'h1279_1580,
          32'h0000_1228,
          32'h0000_0042,
          32'h0001_0808,
          32'h0032_1030,
          32'h0000_0002
      };
      logic [31:0] value;
      logic [31:0] seen[6];
      foreach (words[i]) begin
        value = $urandom;
        write_reg(words[i], value);
        expect_reg(words[i], value);
        seen = '{cfg.fe_cfg, cfg.itr_cfg, cfg.eq_cfg, cfg.det_cfg, cfg.ta_cfg, cfg.servo_cfg};
        check(seen[i] == value, $sformatf("word %03h reaches its unit", words[i]));
        write_reg(words[i], resets[i]);
        expect_reg(words[i], resets[i]);
      end
      for (int z = 0; z < ZONES; z++) begin
        value = $urandom;
        write_reg(12'(12'h040 + 8 * z), value);
        expect_reg(12'(12'h040 + 8 * z), value & 32'h00FF_FFFF);
        write_reg(12'h008, 32'(z));
        expect_reg(12'h008, 32'(z));
        check(cfg.freq == value[23:0], $sformatf("zone %0d frequency reaches the units", z));
        write_reg(12'(12'h040 + 8 * z), zone_freq_reset(z));
        value = $urandom;
        write_reg(12'(12'h080 + 4 * z), value);
        expect_reg(12'(12'h080 + 4 * z), value & 32'h0000_FFFF);
        check(cfg.precomp == value[15:0], $sformatf("zone %0d table reaches the writer", z));
        write_reg(12'(12'h080 + 4 * z), 32'h0000_0220);
        value = $urandom;
        write_reg(12'(12'h0A0 + 4 * z), value);
        expect_reg(12'(12'h0A0 + 4 * z), value);
        check(cfg.itr_taps == value, $sformatf("zone %0d timing taps reach the unit", z));
        write_reg(12'(12'h0A0 + 4 * z), 32'h0608_4004);
      end
      write_reg(12'h008, 32'h0000_0002);
      for (int p = 0; p < PATTERNS; p++) begin
        value = $urandom;
        write_reg(12'(12'h140 + 4 * p), value);
        expect_reg(12'(12'h140 + 4 * p), value);
        expect_reg(12'(12'h180 + 4 * p), 32'h0040_0000);
        write_reg(12'(12'h140 + 4 * p), 32'h0040_0000);
      end
    end

    // One VGA_INIT load for each write of byte 0 of FE_CFG, with the new field
    vga_loads = 0;
    write_reg(12'h024, 32'h1279_15A5);
    repeat (2) @(posedge clk);
    check(vga_loads == 1 && vga_load_value == 8'hA5, $sformatf(
          "%0d VGA_INIT loads of %02h after a write of A5", vga_loads, vga_load_value));
    write_reg(12'h024, 32'h0000_0000, 4'b1110);
    repeat (2) @(posedge clk);
    check(vga_loads == 1, "VGA_INIT load on a write without byte 0");
    write_reg(12'h024, 32'h1279_1580);
    repeat (2) @(posedge clk);
    check(vga_loads == 2 && vga_load_value == 8'h80, "VGA_INIT load of the reset value");

    // Bank switch: shadows wait for a sector boundary
    write_reg(12'h120, 32'h0000_2233);
    write_reg(12'h1C0, 32'h0011_0504);
    expect_reg(12'h124, 32'h0000_010A);
    write_reg(12'h00C, 32'h0000_000A);
    expect_reg(12'h00C, 32'h0000_000A);
    expect_reg(12'h124, 32'h0000_010A);
    @(negedge clk);
    boundary = 1'b1;
    #0.1;
    check(limit_active == limit_set_t'({4'd3, 6'd10, 7'd30}),
          "active limits kept up to the edge that ends the boundary cycle");
    @(negedge clk);
    boundary = 1'b0;
    check(limit_active == limit_set_t'({4'd4, 6'd5, 7'd17}),
          "active limits copied at the edge that ends the boundary cycle");
    expect_reg(12'h00C, 32'h0000_0000);
    expect_reg(12'h124, 32'h0000_2233);
    expect_reg(12'h1C4, 32'h0011_0504);
    check(target_active == 16'h2233, "target active");

    // Shadow written in the copy cycle: the old value is copied
    write_reg(12'h00C, 32'h0000_0002);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h120;
    pwdata = 32'h0000_4455;
    pstrb  = 4'hF;
    @(negedge clk);
    penable  = 1'b1;
    boundary = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    boundary = 1'b0;
    expect_reg(12'h124, 32'h0000_2233);
    expect_reg(12'h120, 32'h0000_4455);

    // Interrupt status: the bank switches above raised BANK
    expect_reg(12'h010, 32'h0000_0400);
    write_reg(12'h010, 32'h0000_07FF);
    expect_reg(12'h010, 32'h0000_0000);

    // Set wins over a clear in the same cycle
    write_reg(12'h014, 32'h0000_0010);
    @(negedge clk);
    lost = 1'b1;
    @(negedge clk);
    lost = 1'b0;
    expect_reg(12'h010, 32'h0000_0010);
    repeat (2) @(negedge clk);
    check(irq, "interrupt raised for an enabled status bit");
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h010;
    pwdata = 32'h0000_0010;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    lost = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    lost = 1'b0;
    expect_reg(12'h010, 32'h0000_0010);
    write_reg(12'h010, 32'h0000_0010);
    expect_reg(12'h010, 32'h0000_0000);
    repeat (2) @(negedge clk);
    check(!irq, "interrupt cleared");

    // Counters from delivered sectors, and a clear that meets an event
    for (int n = 0; n < 5; n++) begin
      @(negedge clk);
      deliver_valid = 1'b1;
      deliver_status = '0;
      deliver_status.result = (n < 3) ? RESULT_CORRECTED : RESULT_FAILED;
      deliver_status.iterations = 7'(n + 3);
      deliver_status.passes = 3'd2;
    end
    @(negedge clk);
    deliver_valid = 1'b0;
    expect_reg(12'h204, 32'd3);
    expect_reg(12'h208, 32'd2);
    expect_reg(12'h224, 32'h0000_0207);
    expect_reg(12'h228, 32'd25);
    expect_reg(12'h214, 32'd0);
    @(negedge clk);
    deliver_valid = 1'b1;
    deliver_status = '0;
    deliver_status.result = RESULT_FAILED;
    deliver_status.forced = 1'b1;
    @(negedge clk);
    deliver_valid = 1'b0;
    expect_reg(12'h214, 32'd1);
    expect_reg(12'h208, 32'd3);
    start_clear();
    deliver_valid = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    deliver_valid = 1'b0;
    expect_reg(12'h204, 32'd0);
    expect_reg(12'h208, 32'd0);
    expect_reg(12'h214, 32'd0);

    // A read set up in the cycle after the access phase of a clear sees zero,
    // and a packet reported in that cycle is counted after the clear
    for (int n = 0; n < 2; n++) begin
      @(negedge clk);
      deliver_valid = 1'b1;
      deliver_status = '0;
      deliver_status.result = RESULT_CLEAN;
      deliver_status.iterations = 7'd4;
      deliver_status.passes = 3'd1;
    end
    @(negedge clk);
    deliver_valid = 1'b0;
    expect_reg(12'h200, 32'd2);
    expect_clear_read(12'h200, 1'b1, "CNT_CLEAN");
    expect_reg(12'h200, 32'd1);
    expect_reg(12'h228, 32'd4);

    // The sticky timing error reads clear right after a clear
    @(negedge clk);
    itr_error = 1'b1;
    @(negedge clk);
    itr_error = 1'b0;
    expect_reg(12'h018, 32'h0000_0001);
    expect_clear_read(12'h018, 1'b0, "STATUS");
    expect_reg(12'h018, 32'h0000_0000);
    write_reg(12'h010, 32'h0000_0040);

    // Occupancy window: CYCLES, DET_BUSY and LDPC_BUSY count the cycles
    // from the one after the clear to the access phase that closes it
    expect_reg(12'h230, 32'h0000_0001);
    expect_reg(12'h1D0, 32'h0000_4000);
    expect_reg(12'h1D4, 32'h0000_0000);
    check(!avg_cfg.en && (avg_cfg.lba == '0), "averaging settings after a reset");
    start_clear();
    @(negedge clk);
    psel      = 1'b0;
    penable   = 1'b0;
    ldpc_busy = 1'b1;
    repeat (9) @(negedge clk);
    det_busy = 1'b1;
    repeat (4) @(negedge clk);
    det_busy = 1'b0;
    repeat (6) @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h230;
    pwdata = 32'h0;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (5) @(negedge clk);
    ldpc_busy = 1'b0;
    det_busy  = 1'b1;
    expect_reg(12'h234, 32'd21);
    expect_reg(12'h21C, 32'd21);
    expect_reg(12'h218, 32'd4);
    expect_reg(12'h230, 32'h0000_0000);
    det_busy = 1'b0;
    write_reg(12'h230, 32'h1);
    repeat (3) @(negedge clk);
    expect_reg(12'h218, 32'd4);
    apb(1'b0, 12'h234, '0, 4'h0, rdata, err);
    check(rdata > 32'd21, "CYCLES continues once COUNT is set again");

    // Write status and servo results
    @(negedge clk);
    wst_valid = 1'b1;
    wst_tag   = 8'h5A;
    wst_code  = WST_UNDERRUN;
    @(negedge clk);
    wst_valid = 1'b0;
    expect_reg(12'h240, 32'h0000_015A);
    expect_reg(12'h010, 32'h0000_0223);
    @(negedge clk);
    servo_valid = 1'b1;
    servo.track = 16'h1234;
    servo.pes   = 16'hFFF0;
    @(negedge clk);
    servo_valid = 1'b0;
    expect_reg(12'h304, 32'h0000_1234);
    expect_reg(12'h31C, 32'h0000_FFF0);
    expect_reg(12'h320, 32'h0001_0001);

    // ===========================================================================
    // Predictor training
    // ===========================================================================

    // TRAIN_CTRL fields and their mask
    write_reg(12'h010, 32'h0000_07FF);
    write_reg(12'h03C, 32'hFFFF_FFFE);
    expect_reg(12'h03C, 32'h00FF_0FF0);
    check(
        !train_cfg.enable && (train_cfg.tap_step == 4'hF) && (train_cfg.var_step == 4'hF)
          && (train_cfg.rows == 8'hFF),
        "TRAIN_CTRL fields reach the detector");
    write_reg(12'h03C, 32'h0008_0840);
    @(negedge clk);
    check((train_cfg.tap_step == 4'h4) && (train_cfg.var_step == 4'h8) && (train_cfg.rows == 8'd8),
          "TRAIN_CTRL reset fields");

    // One load in the cycle after a write that sets EN, none for a write
    // that keeps it set
    train_loads = 0;
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h03C;
    pwdata = 32'h0008_0841;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    check(!train_load, "load in the access phase of the enable write");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check(train_load && train_cfg.enable, "load with the enable set in the cycle after the write");
    @(negedge clk);
    check(!train_load, "load longer than one cycle");
    write_reg(12'h03C, 32'h0008_0841);
    repeat (2) @(negedge clk);
    check(train_loads == 1, $sformatf("%0d loads for one enable", train_loads));

    // Write-back at a boundary, with a read of the active set set up in the
    // boundary cycle and one in the cycle after
    begin
      predictor_set_t trained;
      logic [31:0] old_value;
      trained = random_set();
      train_set   = trained;
      old_value   = 32'h0040_0000;
      train_takes = 0;
      @(negedge clk);
      train_pending = 1'b1;
      boundary      = 1'b1;
      psel          = 1'b1;
      pwrite        = 1'b0;
      paddr         = 12'h180 + 12'(4 * 5);
      pstrb         = 4'h0;
      #0.1;
      check(train_taken, "taken not high at a boundary with a set pending");
      @(negedge clk);
      boundary      = 1'b0;
      train_pending = 1'b0;
      penable       = 1'b1;
      check(prdata == old_value, $sformatf(
            "read set up in the write-back cycle gives %08h, expected %08h", prdata, old_value));
      check(pred_active == trained, "trained set not written at the boundary");
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      expect_reg(12'h180 + 12'(4 * 5), trained.pattern[5]);
      for (int p = 0; p < PATTERNS; p++) begin
        expect_reg(12'(12'h180 + 4 * p), trained.pattern[p]);
        expect_reg(12'(12'h140 + 4 * p), 32'h0040_0000);
      end
      expect_reg(12'h00C, 32'h0000_0000);
      expect_reg(12'h010, 32'h0000_0000);
      check(train_takes == 1, $sformatf("%0d takes for one write-back", train_takes));
      check(train_loads == 1, "a write-back loaded the working set");
    end

    // A predictor bank switch at the same boundary wins, takes the pending set
    // away and loads the working set in the next cycle
    begin
      predictor_set_t trained;
      trained = random_set();
      train_set = trained;
      write_reg(12'h140, 32'h1122_3344);
      write_reg(12'h00C, 32'h0000_0004);
      train_loads = 0;
      train_takes = 0;
      @(negedge clk);
      train_pending = 1'b1;
      boundary = 1'b1;
      #0.1;
      check(train_taken, "taken not high when the bank switch wins");
      @(negedge clk);
      boundary      = 1'b0;
      train_pending = 1'b0;
      check(train_load, "no load in the cycle after a predictor switch");
      @(negedge clk);
      expect_reg(12'h180, 32'h1122_3344);
      for (int p = 1; p < PATTERNS; p++) expect_reg(12'(12'h180 + 4 * p), 32'h0040_0000);
      check((train_loads == 1) && (train_takes == 1), $sformatf(
            "%0d loads and %0d takes at a switch over a write-back", train_loads, train_takes));
      expect_reg(12'h010, 32'h0000_0400);
      write_reg(12'h010, 32'h0000_0400);
    end

    // A set that turns pending in the load cycle after a switch, which is a
    // boundary too, is neither written nor taken
    begin
      predictor_set_t trained;
      trained = random_set();
      train_set = trained;
      write_reg(12'h148, 32'h0102_0304);
      write_reg(12'h00C, 32'h0000_0004);
      train_takes = 0;
      @(negedge clk);
      boundary = 1'b1;
      @(negedge clk);
      train_pending = 1'b1;
      #0.1;
      check(train_load && !train_taken, "taken in the load cycle after a switch");
      @(negedge clk);
      boundary      = 1'b0;
      train_pending = 1'b0;
      check(pred_active.pattern[2] == 32'h0102_0304, "trained set written in a load cycle");
      check(train_takes == 0, "a take in a load cycle");
      write_reg(12'h010, 32'h0000_0400);
      write_reg(12'h148, 32'h0040_0000);
    end

    // A write that sets EN with its access phase in the cycle before a
    // boundary: the boundary is the load cycle, so no write-back and no take
    begin
      predictor_set_t kept;
      predictor_set_t trained;
      write_reg(12'h03C, 32'h0008_0840);
      kept = pred_active;
      trained = random_set();
      train_set   = trained;
      train_takes = 0;
      @(negedge clk);
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = 12'h03C;
      pwdata = 32'h0008_0841;
      pstrb  = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      psel          = 1'b0;
      penable       = 1'b0;
      boundary      = 1'b1;
      train_pending = 1'b1;
      #0.1;
      check(train_load && !train_taken, "taken in the load cycle of an enable write");
      @(negedge clk);
      boundary      = 1'b0;
      train_pending = 1'b0;
      check(pred_active == kept, "trained set written in the load cycle of an enable write");
      check(train_takes == 0, "a take in the load cycle of an enable write");
    end

    // A write that clears EN in the boundary cycle: the write-back is made
    begin
      predictor_set_t trained;
      trained = random_set();
      train_set = trained;
      @(negedge clk);
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = 12'h03C;
      pwdata = 32'h0008_0840;
      pstrb  = 4'hF;
      @(negedge clk);
      penable       = 1'b1;
      boundary      = 1'b1;
      train_pending = 1'b1;
      @(negedge clk);
      psel          = 1'b0;
      penable       = 1'b0;
      boundary      = 1'b0;
      train_pending = 1'b0;
      check(pred_active == trained, "write-back lost to a write clearing EN in its cycle");
      check(!train_cfg.enable, "EN still set after the write");
    end

    // With EN clear a boundary drops the pending set, and taken still clears it
    begin
      predictor_set_t kept;
      predictor_set_t trained;
      kept = pred_active;
      trained = random_set();
      train_set   = trained;
      train_takes = 0;
      @(negedge clk);
      boundary = 1'b1;
      train_pending = 1'b1;
      @(negedge clk);
      boundary = 1'b0;
      train_pending = 1'b0;
      check(pred_active == kept, "write-back made with EN clear");
      check(train_takes == 1, "no take at a boundary with EN clear");
    end

    // A write that sets EN in the boundary cycle, with a set pending and a
    // predictor switch there: no write-back, one load of the copied set
    begin
      predictor_set_t trained;
      trained = random_set();
      train_set = trained;
      write_reg(12'h140, 32'h0040_0000);
      write_reg(12'h00C, 32'h0000_0004);
      train_loads = 0;
      @(negedge clk);
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = 12'h03C;
      pwdata = 32'h0008_0841;
      pstrb  = 4'hF;
      @(negedge clk);
      penable       = 1'b1;
      boundary      = 1'b1;
      train_pending = 1'b1;
      @(negedge clk);
      psel          = 1'b0;
      penable       = 1'b0;
      boundary      = 1'b0;
      train_pending = 1'b0;
      check(train_load && (pred_active == {PATTERNS{32'h0040_0000}}),
            "load of the copied set in the cycle after an enable write at a switch");
      @(negedge clk);
      check(train_loads == 1, $sformatf("%0d loads for an enable write at a switch", train_loads));
      write_reg(12'h010, 32'h0000_0400);
    end

    // A predictor switch written in the boundary cycle of a write-back is
    // applied at the next boundary and wins there
    begin
      predictor_set_t trained;
      trained = random_set();
      train_set = trained;
      write_reg(12'h144, 32'h5566_7788);
      @(negedge clk);
      psel   = 1'b1;
      pwrite = 1'b1;
      paddr  = 12'h00C;
      pwdata = 32'h0000_0004;
      pstrb  = 4'hF;
      @(negedge clk);
      penable       = 1'b1;
      boundary      = 1'b1;
      train_pending = 1'b1;
      @(negedge clk);
      psel          = 1'b0;
      penable       = 1'b0;
      boundary      = 1'b0;
      train_pending = 1'b0;
      check(pred_active == trained, "write-back lost to a switch written in its cycle");
      expect_reg(12'h00C, 32'h0000_0004);
      @(negedge clk);
      boundary      = 1'b1;
      train_pending = 1'b1;
      @(negedge clk);
      boundary      = 1'b0;
      train_pending = 1'b0;
      expect_reg(12'h184, 32'h5566_7788);
      expect_reg(12'h180, 32'h0040_0000);
      write_reg(12'h010, 32'h0000_0400);
      write_reg(12'h144, 32'h0040_0000);
    end

    // Training counters: the scheduler's pulse follows the decision by one
    // cycle, so a pulse in the cycle after the clear's access phase is
    // cleared and one a cycle later is counted
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      train_pass = 1'b1;
      train_skip = (n != 0);
    end
    @(negedge clk);
    train_pass = 1'b0;
    train_skip = 1'b0;
    @(negedge clk);
    expect_reg(12'h238, 32'd3);
    expect_reg(12'h23C, 32'd2);
    start_clear();
    @(negedge clk);
    psel       = 1'b0;
    penable    = 1'b0;
    train_pass = 1'b1;
    @(negedge clk);
    train_pass = 1'b0;
    train_skip = 1'b1;
    @(negedge clk);
    train_skip = 1'b0;
    psel       = 1'b1;
    pwrite     = 1'b0;
    paddr      = 12'h23C;
    @(negedge clk);
    penable = 1'b1;
    check(prdata == 32'd1, $sformatf("TRAIN_SKIPPED %0d in the second cycle after a skip", prdata));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_reg(12'h238, 32'd0);
    expect_clear_read(12'h23C, 1'b0, "TRAIN_SKIPPED");
    write_reg(12'h03C, 32'h0008_0840);
    write_reg(12'h010, 32'h0000_07FF);
    expect_reg(12'h010, 32'h0000_0000);

    avg_checks();

    // Reset in mid-traffic, then an access in the first cycle after it
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h034;
    pwdata = 32'h3;
    pstrb  = 4'hF;
    rst_n  = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(!pready, "no ready while in reset");
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    expect_reg(12'h034, 32'h0000_0006);
    expect_reg(12'h124, 32'h0000_010A);
    expect_reg(12'h03C, 32'h0008_0A40);
    expect_reg(12'h184, 32'h0040_0000);
    value = 32'h0;
    expect_reg(12'h010, value);
    expect_reg(12'h230, 32'h0000_0001);
    expect_reg(12'h1D0, 32'h0000_4000);
    expect_reg(12'h1D4, 32'h0000_0000);
    check(!avg_cfg.en && (avg_cfg.lba == '0), "averaging settings after a reset");

    // An access phase held across the end of reset completes one cycle after
    // it, with the address and data it holds
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h034;
    pwdata  = 32'h5;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(!pready, "no ready while in reset");
    rst_n = 1'b1;
    @(negedge clk);
    check(pready, "held access completes in the cycle after reset ends");
    @(negedge clk);
    check(!pready, "held access completes once");
    psel    = 1'b0;
    penable = 1'b0;
    expect_reg(12'h034, 32'h0000_0005);

    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("PASS regs_unit");
    $finish;
  end

endmodule
