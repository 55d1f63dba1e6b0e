// =============================================================================
// tb_flw_wr.sv : write path unit testbench
// =============================================================================

module tb_flw_wr;

  timeunit 1ns; timeprecision 1ps;

  import flw_pkg::*;
  import flw_code_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned HEADER_TRANSFERS = 24;
  localparam int unsigned RESYNC_TRANSFERS = 10;
  localparam int unsigned POSTAMBLE_TRANSFERS = 2;
  localparam int unsigned DATA_TRANSFERS = N_BITS / 8;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                     clk = 1'b0;
  logic                                     rst_n;
  logic                                     write_gate;
  frag_t                                    frag;
  logic          [     15:0]                precomp;
  logic                                     wr_tvalid;
  logic                                     wr_tready;
  logic          [AXI_W-1:0]                wr_tdata;
  logic                                     wr_tlast;
  logic          [TAG_W-1:0]                wr_tuser;
  logic                                     wst_valid;
  logic          [TAG_W-1:0]                wst_tag;
  write_status_e                            wst_code;
  logic                                     wb_valid;
  logic                                     wb_ready;
  logic          [      7:0]                wb_nrz;
  logic          [      7:0][PRECOMP_W-1:0] wb_precomp;
  logic                                     busy;

  always #1.25 clk = !clk;

  flw_wr u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_write_gate(write_gate),
      .i_frag      (frag),
      .i_precomp   (precomp),
      .i_wr_tvalid (wr_tvalid),
      .o_wr_tready (wr_tready),
      .i_wr_tdata  (wr_tdata),
      .i_wr_tlast  (wr_tlast),
      .i_wr_tuser  (wr_tuser),
      .o_wst_valid (wst_valid),
      .o_wst_tag   (wst_tag),
      .o_wst_code  (wst_code),
      .o_wb_valid  (wb_valid),
      .i_wb_ready  (wb_ready),
      .o_wb_nrz    (wb_nrz),
      .o_wb_precomp(wb_precomp),
      .o_busy      (busy)
  );

  // ===========================================================================
  // Watchdog and bookkeeping
  // ===========================================================================

  int unsigned cycle = 0;
  int          errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // ===========================================================================
  // Host: AXI4-Stream source
  // ===========================================================================

  class packet_c;
    bit [TAG_W-1:0] tag;
    bit [AXI_W-1:0] beats       [$];
    int             pause_before     = -1;  // beat index that waits for a release
  endclass

  packet_c host_q                    [$];
  packet_c host_packet;
  int      host_beat;
  int      host_gap_percent = 10;
  bit      host_release = 1'b0;
  bit      host_flush = 1'b0;
  bit      host_through_reset = 1'b0;

  always @(posedge clk) begin
    if (host_flush || (!rst_n && !host_through_reset)) begin
      wr_tvalid <= 1'b0;
      host_packet = null;
    end else begin
      if (wr_tvalid && wr_tready) begin
        host_beat++;
        if (host_beat == host_packet.beats.size()) begin
          host_packet = null;
        end
      end
      if (host_packet == null && host_q.size() > 0) begin
        host_packet = host_q.pop_front();
        host_beat   = 0;
      end
      if (host_packet == null) begin
        wr_tvalid <= 1'b0;
      end else if (wr_tvalid && !wr_tready) begin
        // hold the beat
      end else if ((host_packet.pause_before == host_beat) && !host_release) begin
        wr_tvalid <= 1'b0;
      end else if (($urandom % 100) < host_gap_percent) begin
        wr_tvalid <= 1'b0;
      end else begin
        wr_tvalid <= 1'b1;
        wr_tdata  <= host_packet.beats[host_beat];
        wr_tuser  <= host_packet.tag;
        wr_tlast  <= (host_beat == host_packet.beats.size() - 1);
      end
    end
  end

  // ===========================================================================
  // Writer: write bus sink and capture
  // ===========================================================================

  int        ready_percent = 100;
  bit [ 7:0] cap_nrz             [$];
  bit [15:0] cap_precomp         [$];

  always @(posedge clk) begin
    if (wb_valid && wb_ready) begin
      cap_nrz.push_back(wb_nrz);
      cap_precomp.push_back(wb_precomp);
    end
    wb_ready <= ($urandom % 100) < ready_percent;
  end

  // ===========================================================================
  // Write status monitor
  // ===========================================================================

  typedef struct packed {
    bit [TAG_W-1:0] tag;
    bit [2:0]       code;
  } wst_t;

  wst_t wst_seen[$];
  wst_t wst_expected[$];

  always @(posedge clk) begin
    if (rst_n && wst_valid) begin
      wst_seen.push_back('{tag: wst_tag, code: wst_code});
    end
  end

  function automatic void expect_status(bit [TAG_W-1:0] tag, write_status_e code);
    wst_expected.push_back('{tag: tag, code: code});
  endfunction

  task automatic check_status();
    repeat (4) @(posedge clk);
    if (wst_seen.size() != wst_expected.size()) begin
      fail($sformatf("write status: %0d strobes, expected %0d", wst_seen.size(), wst_expected.size()
           ));
    end
    for (int i = 0; i < wst_seen.size() && i < wst_expected.size(); i++) begin
      if (wst_seen[i] != wst_expected[i]) begin
        fail($sformatf(
             "write status %0d: tag %0d code %0d, expected tag %0d code %0d",
             i,
             wst_seen[i].tag,
             wst_seen[i].code,
             wst_expected[i].tag,
             wst_expected[i].code
             ));
      end
    end
    wst_seen.delete();
    wst_expected.delete();
  endtask

  // ===========================================================================
  // Reference: CRC, scrambler and parity check
  // ===========================================================================

  // Information bits of a sector from its payload, bit by bit
  function automatic void reference_info(input bit [7:0] payload[PAYLOAD_BYTES],
                                         input bit [LBA_W-1:0] lba, output bit info[K_BITS]);
    bit [63:0] crc;
    bit [15:0] prbs;
    bit [ 7:0] bytes[CODED_BYTES];
    bit        data;
    crc = {16'hFFFF, lba};
    for (int i = 0; i < PAYLOAD_BYTES; i++) begin
      bytes[i] = payload[i];
      for (int b = 7; b >= 0; b--) begin
        data = payload[i][b] ^ crc[63];
        crc  = {crc[62:0], 1'b0};
        if (data) crc ^= 64'h42F0_E1EB_A9EA_3693;
      end
    end
    for (int i = 0; i < 8; i++) begin
      bytes[PAYLOAD_BYTES+i] = crc[63-8*i-:8];
    end
    prbs = 16'hACE1;
    for (int i = 0; i < CODED_BYTES; i++) begin
      for (int b = 0; b < 8; b++) begin
        info[8*i+b] = bytes[i][7-b] ^ prbs[15];
        prbs = {prbs[14:0], prbs[15] ^ prbs[13] ^ prbs[12] ^ prbs[10]};
      end
    end
  endfunction

  // Every check row of H over the whole codeword
  function automatic int syndrome_weight(input bit codeword[N_BITS]);
    bit [Z-1:0] syndrome[LAYERS];
    int         weight;
    for (int r = 0; r < LAYERS; r++) syndrome[r] = '0;
    for (int c = 0; c < COLUMNS; c++) begin
      for (int g = 0; g < CODE_GROUPS; g++) begin
        code_circ_t circ;
        circ = CODE_COLUMN_CIRCS[c][g];
        if (circ.valid) begin
          for (int i = 0; i < Z; i++) begin
            syndrome[circ.layer][i] ^= codeword[Z*c+((i+int'(circ.shift))%Z)];
          end
        end
      end
    end
    weight = 0;
    for (int r = 0; r < LAYERS; r++) weight += $countones(syndrome[r]);
    return weight;
  endfunction

  // ===========================================================================
  // Fragments and sectors
  // ===========================================================================

  function automatic bit [7:0] mark_byte(bit [15:0] mark, int second);
    bit [7:0] value;
    for (int t = 0; t < 8; t++) value[t] = second ? mark[7-t] : mark[15-t];
    return value;
  endfunction

  // Fields and precompensation codes of one captured fragment
  task automatic check_fragment(input int start, input int count, input bit first, input bit last,
                                input bit [15:0] table_value, inout bit codeword[N_BITS],
                                inout int data_bits, input string name);
    int       index;
    int       header;
    bit [1:0] history;
    bit [7:0] expected;
    bit [9:0] bits;
    bit [2:0] entry;
    header = first ? HEADER_TRANSFERS : RESYNC_TRANSFERS;
    index  = start;
    for (int n = 0; n < header; n++) begin
      if (first) begin
        if (n < 16 || (n >= 18 && n < 22)) expected = 8'hCC;
        else if (n < 18) expected = mark_byte(SM1_PATTERN, n - 16);
        else expected = mark_byte(SM2_PATTERN, n - 22);
      end else begin
        if (n < 8) expected = 8'hCC;
        else expected = mark_byte(RESYNC_PATTERN, n - 8);
      end
      if (cap_nrz[index+n] != expected) begin
        fail($sformatf(
             "%s: header transfer %0d is %h, expected %h", name, n, cap_nrz[index+n], expected));
      end
    end
    for (int n = header; n < count - (last ? POSTAMBLE_TRANSFERS : 0); n++) begin
      for (int t = 0; t < 8; t++) begin
        if (data_bits < N_BITS) codeword[data_bits] = cap_nrz[index+n][t];
        data_bits++;
      end
    end
    if (last) begin
      for (int n = 0; n < POSTAMBLE_TRANSFERS; n++) begin
        expected = mark_byte(POSTAMBLE_PATTERN, n);
        if (cap_nrz[index+count-POSTAMBLE_TRANSFERS+n] != expected) begin
          fail($sformatf("%s: postamble transfer %0d wrong", name, n));
        end
      end
    end

    // Precompensation from the bits and their two predecessors
    history = '0;
    for (int n = 0; n < count; n++) begin
      bits = {cap_nrz[index+n], history};
      for (int t = 0; t < 8; t++) begin
        entry = {bits[t], bits[t+1], bits[t+2]};
        if (cap_precomp[index+n][2*t+:2] != table_value[2*entry+:2]) begin
          fail($sformatf("%s: precompensation of transfer %0d bit %0d", name, n, t));
          break;
        end
      end
      history = cap_nrz[index+n][7:6];
    end
  endtask

  // Raise the gate for one fragment and wait for its transfers
  task automatic gate_fragment(input bit [TAG_W-1:0] tag, input bit [LBA_W-1:0] lba, input bit cont,
                               input int length, input bit [15:0] table_value, input int transfers,
                               input int drop_after = -1);
    int start;
    int limit;
    repeat ($urandom % 8) @(posedge clk);
    frag.tag   <= tag;
    frag.lba   <= lba;
    frag.cont  <= cont;
    frag.len   <= 16'(length);
    precomp    <= table_value;
    write_gate <= 1'b1;
    @(posedge clk);
    frag    <= frag_t'($urandom);
    precomp <= 16'($urandom);
    start = cap_nrz.size();
    limit = (drop_after >= 0) ? drop_after : transfers;
    for (int wait_cycles = 0; cap_nrz.size() - start < limit; wait_cycles++) begin
      if (wait_cycles > 20 * limit + 1000) begin
        $fatal(1, "fragment of tag %0d stalled after %0d of %0d transfers", tag,
               cap_nrz.size() - start, limit);
      end
      @(posedge clk);
    end
    if (drop_after < 0) repeat ($urandom % 4) @(posedge clk);
    write_gate <= 1'b0;
    @(posedge clk);
  endtask

  // One sector written in fragments, checked against its payload
  task automatic write_sector(input bit [TAG_W-1:0] tag, input bit [LBA_W-1:0] lba,
                              input bit [7:0] payload[PAYLOAD_BYTES], input int lengths[$],
                              input string name);
    bit        codeword    [N_BITS];
    bit        info        [K_BITS];
    int        data_bits;
    int        left;
    int        start;
    int        transfers;
    int        length;
    bit        last;
    bit [15:0] table_value;
    data_bits = 0;
    left = DATA_TRANSFERS;
    for (int f = 0; f <= lengths.size(); f++) begin
      length = (f < lengths.size()) ? lengths[f] : 0;
      last = (length == 0) || (length / 8 >= left);
      transfers = (f == 0 ? HEADER_TRANSFERS : RESYNC_TRANSFERS) +
          (last ? left + POSTAMBLE_TRANSFERS : length / 8);
      table_value = 16'($urandom);
      start = cap_nrz.size();
      gate_fragment(tag, lba, f != 0, length, table_value, transfers);
      if (cap_nrz.size() - start != transfers) begin
        fail($sformatf(
             "%s: fragment %0d has %0d transfers, expected %0d",
             name,
             f,
             cap_nrz.size() - start,
             transfers
             ));
        return;
      end
      check_fragment(start, transfers, f == 0, last, table_value, codeword, data_bits, name);
      if (last) break;
      left -= length / 8;
      repeat (20 + $urandom % 200) @(posedge clk);
    end
    if (data_bits != N_BITS) fail($sformatf("%s: %0d data bits", name, data_bits));
    reference_info(payload, lba, info);
    for (int m = 0; m < K_BITS; m++) begin
      if (codeword[m] != info[m]) begin
        fail($sformatf("%s: information bit %0d differs", name, m));
        break;
      end
    end
    if (syndrome_weight(codeword) != 0) fail($sformatf("%s: nonzero syndrome", name));
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic packet_c make_packet(bit [TAG_W-1:0] tag, int beats);
    packet_c packet;
    packet = new();
    packet.tag = tag;
    for (int i = 0; i < beats; i++) packet.beats.push_back($urandom);
    return packet;
  endfunction

  // Payload bytes as written: beats in order, zeros past the written ones
  function automatic void payload_of(input packet_c packet, input int written,
                                     output bit [7:0] payload[PAYLOAD_BYTES]);
    for (int i = 0; i < SECTOR_BEATS; i++) begin
      for (int j = 0; j < 4; j++) begin
        payload[4*i+j] = (i < written && i < packet.beats.size()) ? packet.beats[i][8*j+:8] : 8'h00;
      end
    end
  endfunction

  task automatic wait_host_idle();
    while (host_packet != null || host_q.size() != 0) @(posedge clk);
  endtask

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  bit [TAG_W-1:0] next_tag = 8'h10;

  function automatic bit [TAG_W-1:0] new_tag();
    next_tag = next_tag + 8'd1;
    return next_tag;
  endfunction

  function automatic bit [LBA_W-1:0] random_lba();
    return {$urandom, $urandom};
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic normal_sectors(int count, string name);
    packet_c             packets[            $];
    bit      [TAG_W-1:0] tags   [            $];
    bit      [      7:0] payload[PAYLOAD_BYTES];
    int                  lengths[            $];
    $display("[%0d] %s", cycle, name);
    // Packets stream back to back ahead of their gates
    for (int i = 0; i < count; i++) begin
      tags.push_back(new_tag());
      packets.push_back(make_packet(tags[i], SECTOR_BEATS));
      host_q.push_back(packets[i]);
    end
    // Early data wait under backpressure until their gate rises
    if (!busy) begin
      repeat (30) @(posedge clk);
      if (!wr_tvalid || wr_tready) fail({name, ": first beat not held before its gate"});
    end
    for (int i = 0; i < count; i++) begin
      lengths.delete();
      payload_of(packets[i], SECTOR_BEATS, payload);
      write_sector(tags[i], random_lba(), payload, lengths, $sformatf("%s %0d", name, i));
      expect_status(tags[i], WST_OK);
    end
    check_status();
  endtask

  task automatic split_sector(int fragments, string name);
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload[PAYLOAD_BYTES];
    int                  lengths[            $];
    int                  left;
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    packet = make_packet(tag, SECTOR_BEATS);
    host_q.push_back(packet);
    left = DATA_TRANSFERS;
    for (int f = 0; f < fragments - 1; f++) begin
      int length;
      length = 1 + ($urandom % (left / (fragments - f)));
      // The three low bits of a length are ignored
      lengths.push_back(8 * length + int'($urandom % 8));
      left -= length;
    end
    payload_of(packet, SECTOR_BEATS, payload);
    write_sector(tag, random_lba(), payload, lengths, name);
    expect_status(tag, WST_OK);
    check_status();
  endtask

  // A length past the end makes the first fragment the whole sector
  task automatic long_fragment(string name);
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload[PAYLOAD_BYTES];
    int                  lengths[            $];
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    packet = make_packet(tag, SECTOR_BEATS);
    host_q.push_back(packet);
    lengths.push_back(N_BITS + 8 * int'($urandom % 1000));
    payload_of(packet, SECTOR_BEATS, payload);
    write_sector(tag, random_lba(), payload, lengths, name);
    expect_status(tag, WST_OK);
    check_status();
  endtask

  task automatic short_long(int beats, write_status_e code, string name);
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload[PAYLOAD_BYTES];
    int                  lengths[            $];
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    packet = make_packet(tag, beats);
    host_q.push_back(packet);
    payload_of(packet, SECTOR_BEATS, payload);
    write_sector(tag, random_lba(), payload, lengths, name);
    expect_status(tag, code);
    check_status();
    // The extra beats are gone, so the next packet starts clean
    normal_sectors(1, {name, " next"});
  endtask

  task automatic wrong_tag(string name);
    packet_c             stray;
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload[PAYLOAD_BYTES];
    int                  lengths[            $];
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    // The stray beats are drained in the sector's own preamble time, so they
    // stay few enough to leave the sector's first block in time
    stray = make_packet(8'hEE, 1 + $urandom % 4);
    packet = make_packet(tag, SECTOR_BEATS);
    host_q.push_back(stray);
    host_q.push_back(packet);
    payload_of(packet, SECTOR_BEATS, payload);
    expect_status(8'hEE, WST_DISCARDED);
    write_sector(tag, random_lba(), payload, lengths, name);
    expect_status(tag, WST_OK);
    check_status();
  endtask

  task automatic underrun(int pause_beat, string name);
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload[PAYLOAD_BYTES];
    int                  lengths[            $];
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    packet = make_packet(tag, SECTOR_BEATS);
    packet.pause_before = pause_beat;
    host_release = 1'b0;
    host_q.push_back(packet);
    payload_of(packet, pause_beat, payload);
    write_sector(tag, random_lba(), payload, lengths, name);
    expect_status(tag, WST_UNDERRUN);
    host_release = 1'b1;
    check_status();
    wait_host_idle();
    normal_sectors(1, {name, " next"});
  endtask

  // Sector A takes no beat and underruns, so its tag becomes the late tag.
  // Sector B has the same tag and is waiting when A's packet arrives, which
  // must still be drained without a strobe. With the writer held until B's
  // first beats are in, B takes its own packet. With the writer running, B
  // underruns too and its own packet is drained in turn.
  task automatic late_same_tag(bit hold_writer, string name);
    packet_c             late_packet;
    packet_c             own_packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload    [PAYLOAD_BYTES];
    int                  lengths    [            $];
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    late_packet = make_packet(tag, SECTOR_BEATS);
    late_packet.pause_before = 0;
    host_release = 1'b0;
    host_q.push_back(late_packet);
    payload_of(late_packet, 0, payload);
    write_sector(tag, random_lba(), payload, lengths, {name, ", first sector"});
    expect_status(tag, WST_UNDERRUN);

    own_packet = make_packet(tag, SECTOR_BEATS);
    host_q.push_back(own_packet);
    if (hold_writer) ready_percent = 0;
    fork
      begin
        int waited;
        while (!busy) @(posedge clk);
        repeat ($urandom % 4) @(posedge clk);
        host_release = 1'b1;
        if (hold_writer) begin
          waited = 0;
          while (!((host_packet == own_packet) && (host_beat >= 8)) && (waited < 4 * SECTOR_BEATS))
          begin
            @(posedge clk);
            waited++;
          end
          if (waited >= 4 * SECTOR_BEATS) fail({name, ": late packet not drained"});
          ready_percent = 100;
        end
      end
    join_none
    payload_of(own_packet, hold_writer ? SECTOR_BEATS : 0, payload);
    write_sector(tag, random_lba(), payload, lengths, {name, ", second sector"});
    expect_status(tag, hold_writer ? WST_OK : WST_UNDERRUN);
    wait_host_idle();
    check_status();
    normal_sectors(1, {name, ", next"});
  endtask

  // The host stops with exactly the beats a check needs and resumes only
  // after that check, so the sector must not underrun
  task automatic just_in_time(int block, string name);
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload[PAYLOAD_BYTES];
    int                  lengths[            $];
    int                  start;
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    packet = make_packet(tag, SECTOR_BEATS);
    packet.pause_before = 8 * block + 16;
    host_release = 1'b0;
    host_q.push_back(packet);
    payload_of(packet, SECTOR_BEATS, payload);
    start = cap_nrz.size();
    fork
      begin
        while (cap_nrz.size() - start < HEADER_TRANSFERS + 32 * block + 1) @(posedge clk);
        host_release = 1'b1;
      end
    join_none
    write_sector(tag, random_lba(), payload, lengths, name);
    expect_status(tag, WST_OK);
    check_status();
  endtask

  task automatic gate_drop(int drop_after, string name);
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    packet = make_packet(tag, SECTOR_BEATS);
    host_q.push_back(packet);
    gate_fragment(tag, random_lba(), 1'b0, 0, 16'h0, 0, drop_after);
    expect_status(tag, WST_GATE_DROP);
    check_status();
    wait_host_idle();
    normal_sectors(1, {name, " next"});
  endtask

  task automatic bad_continuation(string name);
    int                  start;
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload     [PAYLOAD_BYTES];
    bit                  codeword    [       N_BITS];
    bit                  info        [       K_BITS];
    int                  data_bits;
    bit      [     15:0] table_value;
    bit      [LBA_W-1:0] lba;

    $display("[%0d] %s", cycle, name);
    // A continuation with no sector in progress writes nothing
    start = cap_nrz.size();
    gate_fragment(8'h33, random_lba(), 1'b1, 0, 16'h0, 0, 0);
    repeat (40) @(posedge clk);
    if (cap_nrz.size() != start) fail({name, ": ignored continuation wrote transfers"});
    expect_status(8'h33, WST_GATE_DROP);
    check_status();

    // A continuation with another tag is ignored, the right one completes
    tag = new_tag();
    lba = random_lba();
    packet = make_packet(tag, SECTOR_BEATS);
    host_q.push_back(packet);
    table_value = 16'($urandom);
    data_bits = 0;
    start = cap_nrz.size();
    gate_fragment(tag, lba, 1'b0, 8 * 700, table_value, HEADER_TRANSFERS + 700);
    check_fragment(start, HEADER_TRANSFERS + 700, 1'b1, 1'b0, table_value, codeword, data_bits,
                   name);
    start = cap_nrz.size();
    gate_fragment(tag + 8'd1, lba, 1'b1, 0, 16'h0, 0, 0);
    repeat (40) @(posedge clk);
    if (cap_nrz.size() != start) fail({name, ": continuation with another tag wrote"});
    expect_status(tag + 8'd1, WST_GATE_DROP);
    table_value = 16'($urandom);
    start = cap_nrz.size();
    gate_fragment(tag, lba, 1'b1, 0, table_value,
                  RESYNC_TRANSFERS + DATA_TRANSFERS - 700 + POSTAMBLE_TRANSFERS);
    check_fragment(start, cap_nrz.size() - start, 1'b0, 1'b1, table_value, codeword, data_bits,
                   name);
    payload_of(packet, SECTOR_BEATS, payload);
    reference_info(payload, lba, info);
    for (int m = 0; m < K_BITS; m++) begin
      if (codeword[m] != info[m]) begin
        fail($sformatf("%s: information bit %0d differs", name, m));
        break;
      end
    end
    if (syndrome_weight(codeword) != 0) fail({name, ": nonzero syndrome"});
    expect_status(tag, WST_OK);
    check_status();
  endtask

  task automatic replaced_sector(string name);
    packet_c             packet;
    bit      [TAG_W-1:0] tag;
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    // A short packet, so nothing is left to drain when the next sector starts
    packet = make_packet(tag, 100);
    host_q.push_back(packet);

    // First fragment only, then a new sector takes over
    gate_fragment(tag, random_lba(), 1'b0, 8 * 300, 16'h0, HEADER_TRANSFERS + 300);
    expect_status(tag, WST_GATE_DROP);
    normal_sectors(1, {name, " next"});
  endtask

  task automatic reset_in_packet(string name);
    packet_c             packet;
    packet_c             fresh;
    bit      [TAG_W-1:0] tag;
    int                  start;
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    packet = make_packet(tag, SECTOR_BEATS);
    host_q.push_back(packet);

    // Reset in the middle of the data field, gate still high at release
    frag.tag   <= tag;
    frag.lba   <= random_lba();
    frag.cont  <= 1'b0;
    frag.len   <= '0;
    write_gate <= 1'b1;
    start = cap_nrz.size();
    while (cap_nrz.size() - start < 600) @(posedge clk);
    host_flush = 1'b1;
    host_q.delete();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    host_flush = 1'b0;

    // A beat waits from the first cycle after reset
    fresh = make_packet(new_tag(), SECTOR_BEATS);
    host_q.push_back(fresh);
    rst_n <= 1'b1;
    start = cap_nrz.size();
    repeat (50) @(posedge clk);
    if (cap_nrz.size() != start) fail({name, ": gate high at reset release was not ignored"});
    if (wst_seen.size() != 0) fail({name, ": strobe for a sector dropped by reset"});
    write_gate <= 1'b0;
    @(posedge clk);
    begin
      bit [7:0] payload[PAYLOAD_BYTES];
      int       lengths[            $];
      payload_of(fresh, SECTOR_BEATS, payload);
      write_sector(fresh.tag, random_lba(), payload, lengths, {name, " next"});
      expect_status(fresh.tag, WST_OK);
    end
    check_status();
  endtask

  // The host does not see the reset and sends the rest of its packet after
  // it. The tail meets the next sector as a stray packet and is discarded,
  // which costs that sector its first beats, and the sector after is clean.
  task automatic reset_host_unaware(string name);
    packet_c             packet;
    packet_c             next_packet;
    packet_c             last_packet;
    bit      [TAG_W-1:0] tag;
    bit      [      7:0] payload     [PAYLOAD_BYTES];
    int                  lengths     [            $];
    int                  start;
    $display("[%0d] %s", cycle, name);
    tag = new_tag();
    packet = make_packet(tag, SECTOR_BEATS);
    host_q.push_back(packet);
    frag.tag   <= tag;
    frag.lba   <= random_lba();
    frag.cont  <= 1'b0;
    frag.len   <= '0;
    write_gate <= 1'b1;
    start = cap_nrz.size();
    while (cap_nrz.size() - start < 400) @(posedge clk);
    host_through_reset = 1'b1;
    rst_n <= 1'b0;
    write_gate <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    host_through_reset = 1'b0;

    next_packet = make_packet(new_tag(), SECTOR_BEATS);
    last_packet = make_packet(new_tag(), SECTOR_BEATS);
    host_q.push_back(next_packet);
    host_q.push_back(last_packet);
    expect_status(tag, WST_DISCARDED);
    payload_of(next_packet, 0, payload);
    write_sector(next_packet.tag, random_lba(), payload, lengths, {name, " stray tail"});
    expect_status(next_packet.tag, WST_UNDERRUN);
    payload_of(last_packet, SECTOR_BEATS, payload);
    write_sector(last_packet.tag, random_lba(), payload, lengths, {name, " clean"});
    expect_status(last_packet.tag, WST_OK);
    check_status();
  endtask

  // ===========================================================================
  // Reset-time checks
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n && wr_tready) fail("o_wr_tready high in reset");
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n      = 1'b0;
    write_gate = 1'b0;
    frag       = '0;
    precomp    = '0;
    wb_ready   = 1'b0;
    wr_tvalid  = 1'b0;
    wr_tdata   = '0;
    wr_tlast   = 1'b0;
    wr_tuser   = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    ready_percent = 100;
    normal_sectors(2, "back to back");
    ready_percent = 60 + $urandom % 40;
    host_gap_percent = 20;
    normal_sectors(2, "backpressure");
    host_gap_percent = 5;
    split_sector(2, "split in two");
    split_sector(3, "split in three");
    long_fragment("fragment longer than the sector");
    short_long(1 + $urandom % 1053, WST_SHORT, "short");
    short_long(SECTOR_BEATS + 1 + $urandom % 30, WST_LONG, "long");
    wrong_tag("wrong tag");
    underrun(8 + $urandom % 1000, "underrun");
    underrun(0, "underrun before the first beat");
    late_same_tag(1'b1, "late packet with the waiting sector's tag, writer held");
    late_same_tag(1'b0, "late packet with the waiting sector's tag");
    just_in_time(1 + $urandom % 100, "just in time");
    gate_drop(30 + $urandom % 3000, "gate drop");
    bad_continuation("continuation");
    replaced_sector("replaced");
    reset_in_packet("reset");
    reset_host_unaware("reset, host unaware");
    ready_percent = 100;
    normal_sectors(1, "after reset");

    if (errors == 0) $display("PASS tb_flw_wr");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
