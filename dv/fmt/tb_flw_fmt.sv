// =============================================================================
// tb_flw_fmt.sv : read formatter unit testbench
// =============================================================================

module tb_flw_fmt;

  timeunit 1ns; timeprecision 1ps;

  import flw_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned FIRST_BEAT_CYCLE = 8;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n;
  logic                      start;
  fmt_cmd_t                  cmd;
  logic                      ready;
  logic                      done;
  llr_req_t                  llr_req;
  logic     [ LLR_ROW_W-1:0] llr_rdata;
  logic                      rd_tvalid;
  logic                      rd_tready;
  logic     [     AXI_W-1:0] rd_tdata;
  logic                      rd_tlast;
  logic     [RD_TUSER_W-1:0] rd_tuser;
  logic                      stat_valid;
  status_t                   stat;

  always #1.25 clk = !clk;

  flw_fmt u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_cmd       (cmd),
      .o_ready     (ready),
      .o_done      (done),
      .o_llr_req   (llr_req),
      .i_llr_rdata (llr_rdata),
      .o_rd_tvalid (rd_tvalid),
      .i_rd_tready (rd_tready),
      .o_rd_tdata  (rd_tdata),
      .o_rd_tlast  (rd_tlast),
      .o_rd_tuser  (rd_tuser),
      .o_stat_valid(stat_valid),
      .o_stat      (stat)
  );

  int unsigned cycle = 0;
  int          errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ===========================================================================
  // LLR array model
  // ===========================================================================

  logic [LLR_ROW_W-1:0] array_rows   [         COLUMNS];
  logic [LLR_ROW_W-1:0] return_q     [BUF_READ_LATENCY];
  logic                 return_valid [BUF_READ_LATENCY];
  bit                   owned = 1'b0;

  // A read in cycle c returns its row in cycle c + BUF_READ_LATENCY, and
  // garbage fills every other cycle
  always @(posedge clk) begin
    for (int i = BUF_READ_LATENCY - 1; i > 0; i--) begin
      return_q[i]     <= return_q[i-1];
      return_valid[i] <= return_valid[i-1];
    end
    return_valid[0] <= llr_req.rd_en;
    if (llr_req.rd_en && rst_n) begin
      if (!owned) fail("LLR read while the formatter does not own the array");
      if (llr_req.rd_quarters != '1) fail("partial row read");
      if (llr_req.rd_row >= ROW_W'(INFO_COLUMNS)) fail("read of a parity row");
      return_q[0] <= array_rows[llr_req.rd_row];
    end
    if (rst_n && llr_req.wr_en) fail("LLR write from the formatter");
  end

  always_comb begin
    if (return_valid[BUF_READ_LATENCY-1]) llr_rdata = return_q[BUF_READ_LATENCY-1];
    else llr_rdata = {LLR_ROW_W / 32{32'hDEAD_BEEF}};
  end

  // ===========================================================================
  // Reference: payload to hard decisions
  // ===========================================================================

  function automatic bit [63:0] crc_of(input bit [7:0] payload[PAYLOAD_BYTES],
                                       input bit [LBA_W-1:0] lba);
    bit [63:0] crc;
    bit        feedback;
    crc = {16'hFFFF, lba};
    for (int i = 0; i < PAYLOAD_BYTES; i++) begin
      for (int b = 7; b >= 0; b--) begin
        feedback = payload[i][b] ^ crc[63];
        crc      = {crc[62:0], 1'b0};
        if (feedback) crc ^= 64'h42F0_E1EB_A9EA_3693;
      end
    end
    return crc;
  endfunction

  // Fill the array: scrambled payload and CRC in bit 4, noise elsewhere
  task automatic fill_array(input bit [7:0] payload[PAYLOAD_BYTES], input bit [63:0] crc);
    bit [ 7:0] bytes[CODED_BYTES];
    bit [15:0] prbs;
    int        m;
    for (int i = 0; i < PAYLOAD_BYTES; i++) bytes[i] = payload[i];
    for (int i = 0; i < 8; i++) bytes[PAYLOAD_BYTES+i] = crc[63-8*i-:8];
    for (int r = 0; r < COLUMNS; r++) begin
      for (int w = 0; w < LLR_ROW_W / 32; w++) array_rows[r][32*w+:32] = $urandom;
    end
    prbs = 16'hACE1;
    for (int i = 0; i < CODED_BYTES; i++) begin
      for (int b = 0; b < 8; b++) begin
        m = 8 * i + b;
        array_rows[m/Z][LLR_FIELD_W*(m%Z)+4] = bytes[i][7-b] ^ prbs[15];
        prbs = {prbs[14:0], prbs[15] ^ prbs[13] ^ prbs[12] ^ prbs[10]};
      end
    end
  endtask

  // ===========================================================================
  // Sink
  // ===========================================================================

  int          ready_percent = 100;
  logic [31:0] beats_data          [$];
  logic [71:0] beats_user          [$];
  logic        beats_last          [$];
  int          last_beat_cycle;
  int          first_beat_cycle;
  int          start_cycle;
  bit          last_seen = 1'b0;
  bit          done_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rd_tvalid && rd_tready) begin
      if (beats_data.size() == 0) first_beat_cycle = cycle;
      beats_data.push_back(rd_tdata);
      beats_user.push_back(rd_tuser);
      beats_last.push_back(rd_tlast);
      if (rd_tlast) last_beat_cycle = cycle;
    end
    rd_tready <= ($urandom % 100) < ready_percent;
  end

  // o_done, o_stat_valid and o_ready follow the last beat by one cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      last_seen <= 1'b0;
    end else begin
      if (start && ready) start_cycle = cycle;
      if (done != last_seen) fail("o_done not in the cycle after the last beat");
      if (done && (!stat_valid || !ready)) fail("o_stat_valid or o_ready missing with o_done");
      if (done) done_seen = 1'b1;
      last_seen <= rd_tvalid && rd_tready && rd_tlast;
    end
  end

  // ===========================================================================
  // One sector
  // ===========================================================================

  task automatic issue(input fmt_cmd_t command);
    while (!ready) @(posedge clk);
    beats_data.delete();
    beats_user.delete();
    beats_last.delete();
    owned     = command.has_data;
    done_seen = 1'b0;
    start <= 1'b1;
    cmd   <= command;
    @(posedge clk);
    start <= 1'b0;
    cmd   <= fmt_cmd_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  task automatic wait_done(string name);
    int limit;
    limit = 0;
    while (!done_seen) begin
      @(posedge clk);
      if (++limit > 50_000) $fatal(1, "%s: no o_done", name);
    end
    owned = 1'b0;
  endtask

  function automatic status_t expected_status(status_t given, bit has_data, bit crc_match);
    status_t value;
    value = given;
    if (has_data) begin
      value.crc_ok = crc_match;
      if (crc_match && given.syndrome_zero) begin
        value.result = (given.passes == 3'd1 && given.changed == 8'd0) ? RESULT_CLEAN :
            RESULT_CORRECTED;
      end else begin
        value.result = RESULT_FAILED;
      end
    end else begin
      value.crc_ok = 1'b0;
      value.result = given.forced ? RESULT_FAILED : RESULT_NO_DATA;
    end
    return value;
  endfunction

  function automatic status_t random_status();
    status_t value;
    value = status_t'({$urandom, $urandom});
    value.passes = 3'(1 + $urandom % 4);
    if ($urandom % 2) value.changed = '0;
    if ($urandom % 4 != 0) value.syndrome_zero = 1'b1;
    value.crc_ok = 1'b0;
    value.result = RESULT_CLEAN;
    return value;
  endfunction

  // kind: 0 good data, 1 flipped payload bit, 2 wrong LBA
  int force_passes = -1;
  int force_changed = -1;
  int force_syndrome = -1;

  task automatic data_sector(int kind, string name);
    bit       [      7:0] payload [PAYLOAD_BYTES];
    bit       [LBA_W-1:0] lba;
    bit       [     63:0] crc;
    fmt_cmd_t             command;
    status_t              want;
    int                   flip;
    for (int i = 0; i < PAYLOAD_BYTES; i++) payload[i] = 8'($urandom);
    lba = {$urandom, $urandom};
    crc = crc_of(payload, lba);
    if (kind == 1) begin
      flip = $urandom % PAYLOAD_BYTES;
      payload[flip] ^= 8'(1 << ($urandom % 8));
    end
    fill_array(payload, crc);
    command.has_data = 1'b1;
    command.tag      = 8'($urandom);
    command.lba      = (kind == 2) ? lba ^ 48'h1 : lba;
    command.status   = random_status();
    if (force_passes >= 0) command.status.passes = 3'(force_passes);
    if (force_changed >= 0) command.status.changed = 8'(force_changed);
    if (force_syndrome >= 0) command.status.syndrome_zero = 1'(force_syndrome);
    want = expected_status(command.status, 1'b1, kind == 0);
    issue(command);
    wait_done(name);

    if (beats_data.size() != SECTOR_BEATS) begin
      fail($sformatf("%s: %0d beats", name, beats_data.size()));
      return;
    end
    for (int i = 0; i < SECTOR_BEATS; i++) begin
      for (int j = 0; j < 4; j++) begin
        if (beats_data[i][8*j+:8] != payload[4*i+j]) begin
          fail($sformatf(
               "%s: beat %0d byte %0d is %h, expected %h",
               name,
               i,
               j,
               beats_data[i][8*j+:8],
               payload[4*i+j]
               ));
          return;
        end
      end
      if (beats_user[i][7:0] != command.tag) fail($sformatf("%s: tag on beat %0d", name, i));
      if (beats_last[i] != (i == SECTOR_BEATS - 1))
        fail($sformatf("%s: TLAST on beat %0d", name, i));
      if (i < SECTOR_BEATS - 1 && beats_user[i][71:8] != '0) begin
        fail($sformatf("%s: status on beat %0d", name, i));
      end
    end
    if (status_t'(beats_user[SECTOR_BEATS-1][71:8]) != want) begin
      fail($sformatf("%s: status %h, expected %h", name, beats_user[SECTOR_BEATS-1][71:8], want));
    end
    if (stat != want) fail({name, ": o_stat differs from the status word"});
    if (ready_percent == 100) begin
      if (first_beat_cycle != start_cycle + FIRST_BEAT_CYCLE) begin
        fail($sformatf("%s: first beat in cycle %0d", name, first_beat_cycle - start_cycle));
      end
      if (last_beat_cycle != first_beat_cycle + SECTOR_BEATS - 1) begin
        fail($sformatf("%s: %0d cycles for the packet", name, last_beat_cycle - first_beat_cycle + 1
             ));
      end
    end
  endtask

  task automatic status_sector(string name);
    fmt_cmd_t command;
    status_t  want;
    command.has_data      = 1'b0;
    command.tag           = 8'($urandom);
    command.lba           = {$urandom, $urandom};
    command.status        = random_status();
    command.status.forced = 1'($urandom);
    want                  = expected_status(command.status, 1'b0, 1'b0);
    issue(command);
    wait_done(name);
    if (beats_data.size() != 1) fail($sformatf("%s: %0d beats", name, beats_data.size()));
    else begin
      if (beats_data[0] != '0) fail({name, ": TDATA not zero"});
      if (!beats_last[0]) fail({name, ": TLAST low"});
      if (beats_user[0][7:0] != command.tag) fail({name, ": tag"});
      if (status_t'(beats_user[0][71:8]) != want) fail({name, ": status"});
      if (ready_percent == 100 && first_beat_cycle != start_cycle + 2) begin
        fail($sformatf("%s: beat in cycle %0d", name, first_beat_cycle - start_cycle));
      end
    end
  endtask

  task automatic reset_mid_packet(string name);
    bit [7:0] payload[PAYLOAD_BYTES];
    fmt_cmd_t command;
    for (int i = 0; i < PAYLOAD_BYTES; i++) payload[i] = 8'($urandom);
    fill_array(payload, crc_of(payload, '0));
    command.has_data = 1'b1;
    command.tag      = 8'h5A;
    command.lba      = '0;
    command.status   = random_status();
    issue(command);
    repeat (100 + $urandom % 500) @(posedge clk);
    rst_n <= 1'b0;
    // A read in the cycle that ends at this edge is still owned
    @(posedge clk);
    owned = 1'b0;
    repeat ($urandom % 3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (rd_tvalid) fail({name, ": o_rd_tvalid high after reset"});
    if (!ready) fail({name, ": not ready in the first cycle after reset"});
    // Let the array model drain the reads issued before reset
    repeat (BUF_READ_LATENCY + 1) @(posedge clk);
  endtask

  // ===========================================================================
  // Reset-time checks
  // ===========================================================================

  always @(posedge clk) begin
    if (cycle > 2 && !rst_n && $past(!rst_n) && (rd_tvalid || done)) begin
      fail("output active in reset");
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    start = 1'b0;
    cmd = '0;
    rd_tready = 1'b0;
    for (int i = 0; i < BUF_READ_LATENCY; i++) return_valid[i] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // A command in the first cycle after reset
    status_sector("status only after reset");
    ready_percent = 100;
    data_sector(0, "clean path");
    status_sector("status only");
    data_sector(1, "payload bit flipped");
    data_sector(2, "wrong LBA");
    // Every row of the result rule
    for (int passes = 1; passes <= 2; passes++) begin
      for (int changed = 0; changed <= 1; changed++) begin
        for (int syndrome = 0; syndrome <= 1; syndrome++) begin
          force_passes   = passes;
          force_changed  = changed * (1 + $urandom % 255);
          force_syndrome = syndrome;
          data_sector(0, $sformatf("result p%0d c%0d s%0d", passes, changed, syndrome));
        end
      end
    end
    force_passes   = -1;
    force_changed  = -1;
    force_syndrome = -1;
    ready_percent  = 30 + $urandom % 60;
    for (int i = 0; i < 6; i++) begin
      data_sector(0, $sformatf("backpressure %0d", i));
      if (($urandom % 2) == 1) status_sector($sformatf("status only %0d", i));
    end
    data_sector(1, "backpressure flipped");
    reset_mid_packet("reset");
    ready_percent = 100;
    data_sector(0, "after reset");

    if (errors == 0) $display("PASS tb_flw_fmt");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
