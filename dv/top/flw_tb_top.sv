// =============================================================================
// flw_tb_top.sv : top-level testbench of flw_top
// =============================================================================

module flw_tb_top;

  import flw_pkg::*;
  import flw_tb_pkg::*;
  import flw_tb_plant_pkg::*;
  import flw_tb_ctrl_pkg::*;

  localparam longint TRACK_BITS = 64'd600_000;
  localparam longint SECTOR_PITCH = 64'd38_000;
  localparam logic [15:0] PRECOMP_RESET = 16'h0220;
  localparam int STATUS_TIMEOUT = 40_000;
  localparam longint FRAGMENT_GAP = 64'd2000;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_ZONE_PRECOMP = 12'h080;
  localparam logic [11:0] REG_WR_LAST = 12'h240;
  localparam logic [11:0] REG_CNT_WRITTEN = 12'h244;
  localparam int IRQ_WRITE = 5;

  localparam longint CLOCK_PERIOD = 2;

  logic clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = !clk;

  flw_tb_if tb (.clk(clk));

  // ===========================================================================
  // Design under test
  // ===========================================================================

  flw_top dut (
      .i_clk       (clk),
      .i_rst_n     (tb.rst_n),
      .i_adc_data  (tb.adc_data),
      .o_vga_code  (tb.vga_code),
      .o_ctle_code (tb.ctle_code),
      .o_wb_valid  (tb.wb_valid),
      .i_wb_ready  (tb.wb_ready),
      .o_wb_nrz    (tb.wb_nrz),
      .o_wb_precomp(tb.wb_precomp),
      .i_read_gate (tb.read_gate),
      .i_write_gate(tb.write_gate),
      .i_servo_gate(tb.servo_gate),
      .i_frag_lba  (tb.frag_lba),
      .i_frag_tag  (tb.frag_tag),
      .i_frag_cont (tb.frag_cont),
      .i_frag_len  (tb.frag_len),
      .i_wr_tvalid (tb.wr_tvalid),
      .o_wr_tready (tb.wr_tready),
      .i_wr_tdata  (tb.wr_tdata),
      .i_wr_tlast  (tb.wr_tlast),
      .i_wr_tuser  (tb.wr_tuser),
      .o_wst_valid (tb.wst_valid),
      .o_wst_tag   (tb.wst_tag),
      .o_wst_code  (tb.wst_code),
      .o_rd_tvalid (tb.rd_tvalid),
      .i_rd_tready (tb.rd_tready),
      .o_rd_tdata  (tb.rd_tdata),
      .o_rd_tlast  (tb.rd_tlast),
      .o_rd_tuser  (tb.rd_tuser),
      .i_psel      (tb.psel),
      .i_penable   (tb.penable),
      .i_pwrite    (tb.pwrite),
      .i_paddr     (tb.paddr),
      .i_pwdata    (tb.pwdata),
      .i_pstrb     (tb.pstrb),
      .i_pprot     (tb.pprot),
      .o_prdata    (tb.prdata),
      .o_pready    (tb.pready),
      .o_pslverr   (tb.pslverr),
      .o_irq       (tb.irq)
  );

  // ===========================================================================
  // Models
  // ===========================================================================

  flw_tb_media                 media;
  flw_tb_writer                writer;
  flw_tb_afe                   afe;
  flw_tb_source                source;
  flw_tb_sink                  sink;
  flw_tb_status_monitor        status;
  flw_tb_apb                   apb;

  string                       test_name;
  longint                      cycle;
  longint                      watchdog_cycles = 2_000_000;
  logic                 [15:0] precomp_table = PRECOMP_RESET;
  flw_tb_status                expected                      [$];
  flw_tb_packet                packet_of                     [logic [TAG_W-1:0]];

  function automatic void fail(string message);
    report_error(message);
  endfunction

  // ===========================================================================
  // Watchdog and reset checks
  // ===========================================================================

  logic rst_n_previous = 1'b1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles in %s", cycle, test_name);

    // Outputs take their reset values from the first edge of a reset
    if (!tb.rst_n && !rst_n_previous) begin
      if (tb.wr_tready !== 1'b0 || tb.rd_tvalid !== 1'b0 || tb.wb_valid !== 1'b0
          || tb.wst_valid !== 1'b0) begin
        fail($sformatf(
             "stream outputs not idle in reset: wr_tready %b rd_tvalid %b wb_valid %b wst_valid %b",
             tb.wr_tready,
             tb.rd_tvalid,
             tb.wb_valid,
             tb.wst_valid
             ));
      end
      if (tb.pready !== 1'b0 || tb.pslverr !== 1'b0 || tb.prdata !== '0 || tb.irq !== 1'b0) begin
        fail($sformatf(
             "APB outputs not idle in reset: pready %b pslverr %b prdata %h irq %b",
             tb.pready,
             tb.pslverr,
             tb.prdata,
             tb.irq
             ));
      end
    end

    // The block accepts nothing at an edge that samples reset low, and its own
    // offers are withdrawn from the next edge on
    if (!tb.rst_n) begin
      if (tb.wr_tvalid && tb.wr_tready) fail("write data beat accepted in reset");
      if (tb.psel && tb.penable && tb.pready) fail("APB access completed in reset");
    end
    if (!tb.rst_n && !rst_n_previous) begin
      if (tb.wb_valid && tb.wb_ready) fail("write bus transfer in reset");
      if (tb.rd_tvalid && tb.rd_tready) fail("read data beat accepted in reset");
    end
    rst_n_previous <= tb.rst_n;
  end

  // ===========================================================================
  // Controller steps
  // ===========================================================================

  task automatic reset_block(int cycles);
    tb.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    tb.rst_n <= 1'b1;
  endtask

  task automatic set_zone(int zone, logic [15:0] table_word);
    apb.write(REG_ZONE_PRECOMP + 12'(4 * zone), {16'h0, table_word});
    apb.write(REG_CTRL, 32'(zone));
    precomp_table = table_word;
  endtask

  task automatic raise_write_gate(logic [TAG_W-1:0] tag, logic [LBA_W-1:0] lba, bit cont, int len,
                                  longint position);
    writer.pending_position = position;
    tb.frag_tag   <= tag;
    tb.frag_lba   <= lba;
    tb.frag_cont  <= cont;
    tb.frag_len   <= FRAG_LEN_W'(len);
    tb.write_gate <= 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic lower_write_gate();
    repeat ($urandom_range(12, 2)) @(posedge clk);
    tb.write_gate <= 1'b0;
    tb.frag_tag   <= 8'($urandom);
    tb.frag_lba   <= LBA_W'({$urandom, $urandom});
    tb.frag_cont  <= 1'($urandom);
    tb.frag_len   <= FRAG_LEN_W'($urandom);
    repeat ($urandom_range(30, 4)) @(posedge clk);
  endtask

  // One gate window; stops after `limit` transfers when limit is not negative
  task automatic write_window(flw_tb_sector sector, int index, bit cont, logic [TAG_W-1:0] tag,
                              int limit, output flw_tb_capture capture);
    int     transfers = (limit >= 0) ? limit : sector.fragment_bits_count(index) / LANES;
    longint position = sector.track_start;
    longint waited = 0;

    for (int i = 0; i < index; i++) begin
      position += sector.fragment_bits_count(i) + FRAGMENT_GAP;
    end
    raise_write_gate(tag, sector.lba, cont, sector.fragment_len[index], position);
    capture = writer.captures[$];
    while (capture.bits.size() < transfers * LANES) begin
      @(posedge clk);
      if (++waited > 4 * transfers + 4000) begin
        fail($sformatf(
             "tag %0d fragment %0d: write bus gave %0d of %0d transfers",
             tag,
             index,
             capture.bits.size() / LANES,
             transfers
             ));
        break;
      end
    end
    lower_write_gate();
  endtask

  function automatic void expect_status(logic [TAG_W-1:0] tag, int code);
    flw_tb_status item = new();
    item.tag  = tag;
    item.code = code;
    expected.push_back(item);
  endfunction

  task automatic wait_status(logic [TAG_W-1:0] tag, output flw_tb_status seen);
    int waited = 0;
    seen = null;
    while (status.find(
    tag
    ) < 0) begin
      @(posedge clk);
      if (++waited > STATUS_TIMEOUT) begin
        fail($sformatf("no write status for tag %0d", tag));
        return;
      end
    end
    seen = status.seen[status.find(tag)];
  endtask

  // ===========================================================================
  // Checks of the write bus
  // ===========================================================================

  function automatic string field_name(int index, int bit_index, int data_count);
    int header = (index == 0) ? HEADER_BITS : RESYNC_FIELD_BITS;
    if (bit_index < header) return (index == 0) ? "preamble to SM2" : "resync field";
    if (bit_index < header + data_count) return $sformatf("data bit %0d", bit_index - header);
    return "postamble";
  endfunction

  function automatic void check_capture(flw_tb_sector sector, int index, flw_tb_capture capture,
                                        bit prefix_only);
    bits_t expected_bits = sector.expected_bits(index);
    int    codes[$];
    int    mismatches = 0;
    string name = $sformatf("tag %0d fragment %0d", sector.tag, index);

    expected_precomp(expected_bits, precomp_table, codes);
    if (prefix_only ? capture.bits.size() > expected_bits.size()
                    : capture.bits.size() != expected_bits.size()) begin
      fail($sformatf(
           "%s: %0d bits written, %0d expected", name, capture.bits.size(), expected_bits.size()));
    end
    for (int k = 0; k < capture.bits.size() && k < expected_bits.size(); k++) begin
      if (capture.bits[k] != expected_bits[k] || capture.codes[k] != codes[k]) begin
        if (mismatches < 4) begin
          fail($sformatf(
               "%s: bit %0d (%s) nrz %0d precomp %0d, expected nrz %0d precomp %0d",
               name,
               k,
               field_name(
                   index, k, sector.fragment_data_count(index)
               ),
               capture.bits[k],
               capture.codes[k],
               expected_bits[k],
               codes[k]
               ));
        end
        mismatches++;
      end
    end
    if (mismatches > 4) fail($sformatf("%s: %0d mismatching bits in all", name, mismatches));

    foreach (capture.gap_cycles[i]) begin
      if (capture.gap_cycles[i] > capture.first_cycle && capture.gap_cycles[i] < capture.last_cycle) begin
        fail($sformatf(
             "%s: write bus valid low in cycle %0d inside the fragment", name, capture.gap_cycles[i]
             ));
        break;
      end
    end

    // Syndrome of the data field as written, when the whole field is in one window
    if (!prefix_only && !sector.split && capture.bits.size() == expected_bits.size()) begin
      codeword_t written;
      int weight;
      foreach (written[i]) written[i] = capture.bits[HEADER_BITS+i];
      weight = flw_dpi_syndrome_weight(written);
      if (weight != 0)
        fail($sformatf("%s: written data field has syndrome weight %0d", name, weight));
    end
  endfunction

  function automatic void check_code(flw_tb_status seen, int code, flw_tb_capture capture);
    if (seen == null) return;
    if (seen.code != code) begin
      fail($sformatf("tag %0d: write status code %0d, expected %0d", seen.tag, seen.code, code));
      if (capture != null && packet_of.exists(seen.tag)) begin
        flw_tb_packet packet = packet_of[seen.tag];
        string cycles = "";
        foreach (packet.accept_cycles[i]) begin
          if (i < 24)
            cycles = {cycles, $sformatf(" %0d", packet.accept_cycles[i] - capture.rise_cycle)};
        end
        $display("  gate rise in cycle %0d, first transfer %0d cycles later, beats taken at%s",
                 capture.rise_cycle, capture.first_cycle - capture.rise_cycle, cycles);
      end
    end
    if (capture != null && code == WST_OK && seen.cycle < capture.last_cycle) begin
      fail($sformatf("tag %0d: write status before the last transfer", seen.tag));
    end
  endfunction

  // Every strobe seen matches exactly one expected strobe
  function automatic void check_all_status();
    flw_tb_status pending[$] = expected;
    foreach (status.seen[i]) begin
      int match = -1;
      foreach (pending[j]) begin
        if (match < 0 && pending[j].tag == status.seen[i].tag
            && pending[j].code == status.seen[i].code) begin
          match = j;
        end
      end
      if (match < 0) begin
        fail($sformatf(
             "unexpected write status tag %0d code %0d in cycle %0d",
             status.seen[i].tag,
             status.seen[i].code,
             status.seen[i].cycle
             ));
      end else begin
        pending.delete(match);
      end
    end
    foreach (pending[j]) begin
      fail($sformatf("missing write status tag %0d code %0d", pending[j].tag, pending[j].code));
    end
    if (status.reset_strobes != 0) fail("write status strobe in reset");
    if (source.reset_accepts != 0) fail("write beat accepted in reset");
    if (writer.transfers_without_gate != 0) begin
      fail($sformatf("%0d write bus transfers with the gate low", writer.transfers_without_gate));
    end
    foreach (writer.captures[i]) begin
      if (writer.captures[i].after_reset && writer.captures[i].bits.size() != 0) begin
        fail("write bus transfers under a gate that was high at reset release");
      end
    end
  endfunction

  // ===========================================================================
  // Sector sequences
  // ===========================================================================

  logic   [TAG_W-1:0] next_tag = 8'd1;
  longint             next_position = 64'd2000;

  function automatic flw_tb_sector new_sector();
    flw_tb_sector sector = new(next_tag, LBA_W'({$urandom, $urandom}));
    next_tag++;
    sector.track_start = next_position;
    next_position += SECTOR_PITCH;
    if (next_position + SECTOR_PITCH >= TRACK_BITS) next_position = 64'd2000;
    return sector;
  endfunction

  function automatic flw_tb_packet queue_packet(flw_tb_sector sector, int beats = SECTOR_BEATS);
    flw_tb_packet packet = new(sector, beats, sector.tag);

    // The first 24 beats come without gaps, because the write path counts as
    // run dry at block b with fewer than 8b + 16 beats taken
    packet.burst_beats = 24;
    source.send(packet);
    packet_of[sector.tag] = packet;
    return packet;
  endfunction

  // Writes a sector whose packet is already queued and checks it
  task automatic write_sector(flw_tb_sector sector, int code = WST_OK,
                              int kept_bytes = PAYLOAD_BYTES);
    flw_tb_capture capture;
    flw_tb_status  seen;

    sector.encode(kept_bytes);
    expect_status(sector.tag, code);
    for (int index = 0; index < sector.fragment_len.size(); index++) begin
      write_window(sector, index, index != 0, sector.tag, -1, capture);
      check_capture(sector, index, capture, 1'b0);
      if (index + 1 < sector.fragment_len.size()) begin
        media.add_wedge(wedge_position(sector, index), real'(writer.rate_x7) / 7.0, 16'($urandom),
                        8'($urandom), uniform() - 0.5);
        servo_wedge();
      end
    end
    wait_status(sector.tag, seen);
    check_code(seen, code, capture);
  endtask

  task automatic good_sector();
    flw_tb_sector sector = new_sector();
    void'(queue_packet(sector));
    write_sector(sector);
  endtask

  // Wedge in the gap after a fragment
  function automatic longint wedge_position(flw_tb_sector sector, int index);
    longint position = sector.track_start;
    for (int i = 0; i <= index; i++) position += sector.fragment_bits_count(i) + FRAGMENT_GAP;
    return position - FRAGMENT_GAP + 200;
  endfunction

  task automatic servo_wedge();
    tb.servo_gate <= 1'b1;
    repeat ($urandom_range(200, 60)) @(posedge clk);
    tb.servo_gate <= 1'b0;
    repeat ($urandom_range(20, 4)) @(posedge clk);
  endtask

  task automatic wait_packet(flw_tb_packet packet, string name);
    int waited = 0;
    while (!packet.done) begin
      @(posedge clk);
      if (++waited > STATUS_TIMEOUT) begin
        fail($sformatf("%s: %0d of %0d beats taken", name, packet.accepted, packet.data.size()));
        return;
      end
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "flw_tb_tests_write.svh"
  `include "flw_tb_tests_read.svh"
  `include "flw_tb_tests_cases.svh"
  `include "flw_tb_tests_load.svh"
  `include "flw_tb_tests_frontend.svh"
  `include "flw_tb_tests_adapt.svh"
  `include "flw_tb_tests_edges.svh"
  `include "flw_tb_tests_meet.svh"
  `include "flw_tb_tests_train.svh"
  `include "flw_tb_tests_train_model.svh"
  `include "flw_tb_tests_gates.svh"
  `include "flw_tb_tests_avg.svh"
  `include "flw_tb_tests_ta_gap.svh"
  `include "flw_tb_tests_ports.svh"
  `include "flw_tb_tests_drift.svh"
  `include "flw_tb_tests_errpoint.svh"
  `include "flw_tb_tests_ta_gate_low.svh"
  `include "flw_tb_tests_servo_late.svh"

  // ===========================================================================
  // Cover points
  // ===========================================================================

  `include "flw_tb_cover.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    tb.rst_n = 1'b0;
    tb.read_gate = 1'b0;
    tb.write_gate = 1'b0;
    tb.servo_gate = 1'b0;
    tb.frag_lba = '0;
    tb.frag_tag = '0;
    tb.frag_cont = 1'b0;
    tb.frag_len = '0;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test= given");
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    model_init();

    media = new(TRACK_BITS);
    writer = new(tb, media);
    afe = new(tb, media);
    source = new(tb);
    sink = new(tb);
    status = new(tb);
    apb = new(tb);
    apb.idle();
    fork
      writer.run();
      afe.run();
      source.run();
      sink.run();
      status.run();
    join_none

    reset_block($urandom_range(8, 3));
    wait_cycles(2);

    begin
      bit found = 1'b0;
      if (!found) run_write_test(test_name, found);
      if (!found) run_read_test(test_name, found);
      if (!found) run_cases_test(test_name, found);
      if (!found) run_adapt_test(test_name, found);
      if (!found) run_edges_test(test_name, found);
      if (!found) run_meet_test(test_name, found);
      if (!found) run_train_test(test_name, found);
      if (!found) run_load_test(test_name, found);
      if (!found) run_frontend_test(test_name, found);
      if (!found) run_train_model_test(test_name, found);
      if (!found) run_gates_test(test_name, found);
      if (!found) run_avg_test(test_name, found);
      if (!found) run_ports_test(test_name, found);
      if (!found) run_drift_test(test_name, found);
      if (!found) run_errpoint_test(test_name, found);
      if (!found) run_ta_gate_low_test(test_name, found);
      if (!found) run_servo_late_test(test_name, found);
      if (!found) $fatal(1, "unknown test %s", test_name);
    end

    wait_cycles(100);
    check_all_status();
    if (error_count != 0) $fatal(1, "%s: %0d errors", test_name, error_count);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
