// =============================================================================
// flw_tb_tests_meet.svh : top-level tests of colliding causes and events
// =============================================================================

localparam logic [11:0] REG_UNLISTED = 12'h01C;

// =============================================================================
// Write status causes that meet on one sector
// =============================================================================

// Underruns of packets that are also short or long, gate drops of packets
// that are also short or have run dry, and packets that come after their
// sectors ran dry before any beat arrived
task automatic test_wr_causes();
  flw_tb_sector  sector;
  flw_tb_sector  other;
  flw_tb_sector  older;
  flw_tb_sector  latest;
  flw_tb_packet  packet;
  flw_tb_packet  stray;
  flw_tb_capture capture;
  flw_tb_status  seen;
  int            beats[2] = '{800, SECTOR_BEATS + 20};

  writer.set_rate(3, READY_ZONE);
  good_sector();

  // Underrun at beat 700 of a short and of a long packet
  foreach (beats[i]) begin
    sector = new_sector();
    packet = queue_packet(sector, beats[i]);
    packet.stall_beat = 700;
    other = new_sector();
    void'(queue_packet(other));
    write_sector(sector, WST_UNDERRUN, 4 * 700);
    packet.released = 1'b1;
    wait_packet(packet, $sformatf("late beats of an underrun packet of %0d beats", beats[i]));
    write_sector(other);
  end

  // Gate drop after a short packet has been taken whole
  sector = new_sector();
  packet = queue_packet(sector, 600);
  other  = new_sector();
  void'(queue_packet(other));
  sector.encode(4 * 600);
  expect_status(sector.tag, WST_GATE_DROP);
  write_window(sector, 0, 1'b0, sector.tag, 3000, capture);
  if (!packet.done) fail("short packet not taken whole before the gate drop");
  check_capture(sector, 0, capture, 1'b1);
  wait_status(sector.tag, seen);
  check_code(seen, WST_GATE_DROP, null);
  write_sector(other);

  // Gate drop after an underrun at beat 700
  sector = new_sector();
  packet = queue_packet(sector);
  packet.stall_beat = 700;
  other = new_sector();
  void'(queue_packet(other));
  sector.encode(4 * 700);
  expect_status(sector.tag, WST_GATE_DROP);
  write_window(sector, 0, 1'b0, sector.tag, 3000, capture);
  check_capture(sector, 0, capture, 1'b1);
  wait_status(sector.tag, seen);
  check_code(seen, WST_GATE_DROP, null);
  packet.released = 1'b1;
  wait_packet(packet, "rest of a packet that ran dry before its gate drop");
  write_sector(other);

  // Two sectors run dry before any beat of their packets. The later one's
  // packet is drained without a status at once, and the older one's waits
  // for the next sector and is discarded against it.
  older  = new_sector();
  latest = new_sector();
  other  = new_sector();
  write_sector(older, WST_UNDERRUN, 0);
  write_sector(latest, WST_UNDERRUN, 0);
  packet = queue_packet(latest);
  wait_packet(packet, "packet of the sector that ran dry last");
  wait_cycles(200);
  if (status.seen.size() != expected.size()) begin
    fail($sformatf("%0d write status strobes after the drained packet, %0d expected",
                   status.seen.size(), expected.size()));
  end
  stray = new(older, 4, older.tag);
  source.send(stray);
  expect_status(older.tag, WST_DISCARDED);
  void'(queue_packet(other));
  write_sector(other);
  wait_packet(stray, "packet of the older sector that ran dry");
endtask

// =============================================================================
// Continuation without its resync mark
// =============================================================================

localparam int RESYNC_THRESHOLD = 3;

// Data after a continuation's resync field that no search window of the
// fragment can take for the resync mark once the mark is replaced by the tone
function automatic void draw_without_resync(flw_tb_sector sector, int search_end);
  bits_t bits;
  int    first = sector.fragment_data_first(1);
  bit    near;
  int    draws = 0;

  do begin
    foreach (sector.payload[i]) sector.payload[i] = 8'($urandom);
    sector.encode();
    bits.delete();
    push_tone(bits, RESYNC_BITS + SM_BITS);
    for (int i = first; bits.size() < search_end; i++) bits.push_back(sector.codeword[i][0]);
    near = 1'b0;
    for (int e = 15; e < search_end && !near; e++) begin
      near = mark_distance(bits, RESYNC_PATTERN, e) <= RESYNC_THRESHOLD;
    end
    if (++draws > 5000) begin
      fail("no payload found without a near resync mark after the resync field");
      break;
    end
  end while (near);
endfunction

// A split sector whose resync mark is overwritten by the tone, between two
// plain sectors
task automatic test_case_resync();
  flw_tb_sector sectors[$];
  flw_tb_sector split;
  bits_t        tone;
  int           length = 8 * $urandom_range(4000, 100);
  status_t      word;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002);
  sectors.push_back(new_sector());
  split = new_split_sector('{length});
  sectors.push_back(split);
  sectors.push_back(new_sector());
  draw_without_resync(split, 480);
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  push_tone(tone, SM_BITS);
  media_overwrite(fragment_start(split, 1) + RESYNC_BITS, tone);
  $display("first fragment of %0d data bits, resync mark overwritten", length);

  read_all(sectors);
  wait_delivered(sectors.size());
  check_delivery_order();
  check_plain(sectors[0], "sector before the split one");
  word = check_word(split.tag, "continuation without its resync mark",
                    FLAG_TRUNCATED | FLAG_SPLIT);
  if (word.result != RESULT_NO_DATA) fail("split sector without a resync mark is not no data");
  check_plain(sectors[2], "sector after it");
  check_register(REG_CNT_NO_DATA, 32'd1, "CNT_NO_DATA");
  check_register(REG_CNT_FAILED, 32'd0, "CNT_FAILED");
  check_irq_status(32'(1 << IRQ_DONE),
                   IRQ_PRESSURE | 32'((1 << IRQ_FAILED) | (1 << IRQ_NO_SYNC)), "after the reads");
endtask

// =============================================================================
// Register accesses that meet delivery events
// =============================================================================

// A read gate over no marks, which gives a status-only packet with no_sync
task automatic pulse_read_gate();
  logic [TAG_W-1:0] tag = next_tag;

  next_tag++;
  tb.frag_tag   <= tag;
  tb.frag_lba   <= LBA_W'({$urandom, $urandom});
  tb.frag_cont  <= 1'b0;
  tb.frag_len   <= '0;
  tb.read_gate  <= 1'b1;
  announced.push_back(tag);
  wait_cycles($urandom_range(200, 100));
  tb.read_gate <= 1'b0;
  while (!tb.rd_tvalid) @(posedge clk);
endtask

// Accepts the packet that waits at the read port at edge A and ends an APB
// access phase at edge A + offset. The sink and the host are set up between
// edges, each two edges ahead of its own.
task automatic accept_with_access(int offset, bit write, logic [11:0] address,
                                  logic [31:0] wdata, output logic [31:0] rdata);
  longint accept_time = -1;
  longint access_time = -1;
  int     delivered = sink.packets.size();

  @(negedge clk);
  fork
    begin
      repeat ((offset < 0) ? -offset : 0) @(negedge clk);
      sink.ready_percent = 100;
      @(negedge clk);
      sink.ready_percent = 0;
    end
    begin
      bit slverr;
      repeat ((offset > 0) ? offset : 0) @(negedge clk);
      apb.access(write, address, wdata, write ? 4'hF : 4'h0, rdata, slverr);
      access_time = $time;
      if (slverr) fail($sformatf("PSLVERR on %03h", address));
    end
    begin
      do @(posedge clk); while (!(tb.rd_tvalid && tb.rd_tready && tb.rd_tlast));
      accept_time = $time;
    end
  join
  wait_cycles(1);
  if (access_time - accept_time != longint'(offset) * CLOCK_PERIOD
      || sink.packets.size() != delivered + 1) begin
    fail($sformatf("access at edge A + (%0d) planned, seen %0d cycles after the last beat",
                   offset, (access_time - accept_time) / CLOCK_PERIOD));
  end
endtask

// APB error responses, then a STAT_CLEAR write and an IRQ_STATUS clear placed
// at each edge around the delivery of a status-only packet
task automatic test_case_meet();
  logic [31:0] value;
  bit          slverr;
  int          clear_offsets[5] = '{-1, 0, 1, 2, 3};
  int          irq_offsets[4] = '{1, 2, 3, 4};

  // Unlisted address and read-only register
  apb.access(1'b0, REG_UNLISTED, '0, 4'h0, value, slverr);
  if (value != '0 || !slverr) fail($sformatf("read of %03h: %08h PSLVERR %0d", REG_UNLISTED, value, slverr));
  apb.access(1'b1, REG_UNLISTED, '1, 4'hF, value, slverr);
  if (!slverr) fail($sformatf("write to %03h without PSLVERR", REG_UNLISTED));
  apb.access(1'b1, REG_ID, 32'h0, 4'hF, value, slverr);
  if (slverr) fail("write to ID with PSLVERR");
  check_register(REG_ID, ID_VALUE, "ID after a write");

  case_setup($urandom_range(7), 24.0, 0.0);
  sink.ready_percent = 0;
  apb.write(REG_STAT_CLEAR, 32'h1);

  // A read set up in the third cycle after the last beat, whose access phase
  // ends at edge A + 4, is the first that includes the packet
  for (int offset = 3; offset <= 4; offset++) begin
    logic [31:0] count_before;
    read_register(REG_CNT_NO_DATA, count_before);
    pulse_read_gate();
    accept_with_access(offset, 1'b0, REG_CNT_NO_DATA, '0, value);
    if (value != count_before + 32'(offset >= 4)) begin
      fail($sformatf("CNT_NO_DATA %0d read at edge A+%0d, %0d before the packet", value, offset,
                     count_before));
    end
  end

  // A packet accepted before the edge that ends the clear's access phase is
  // cleared, and one accepted at that edge is counted after it
  foreach (clear_offsets[i]) begin
    int offset = clear_offsets[i];
    apb.write(REG_STAT_CLEAR, 32'h1);
    pulse_read_gate();
    accept_with_access(offset, 1'b1, REG_STAT_CLEAR, 32'h1, value);
    wait_cycles(8);
    check_register(REG_CNT_NO_DATA, 32'(offset <= 0),
                   $sformatf("CNT_NO_DATA after STAT_CLEAR ending at edge A + (%0d)", offset));
  end

  // A status bit set in the cycle in which it is cleared stays set. DONE is
  // set with the counters, so a clear ending at edge A+2 meets it.
  foreach (irq_offsets[i]) begin
    int offset = irq_offsets[i];
    apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DONE));
    check_irq_status('0, 32'(1 << IRQ_DONE), "DONE cleared before the packet");
    pulse_read_gate();
    accept_with_access(offset, 1'b1, REG_IRQ_STATUS, 32'(1 << IRQ_DONE), value);
    wait_cycles(8);
    apb.read(REG_IRQ_STATUS, value);
    if (value[IRQ_DONE] != (offset <= 2)) begin
      fail($sformatf("IRQ_STATUS %08h after clearing DONE at edge A+%0d", value, offset));
    end
  end

  check_delivery_order();
  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    if (word.result != RESULT_NO_DATA || !word.no_sync) begin
      fail($sformatf("gate without marks, tag %0d: %s", sink.packets[i].tag, status_text(word)));
    end
  end
endtask

// =============================================================================
// Gate edges placed against register writes
// =============================================================================

// Sets the read gate so that the edge that first samples the new level lies
// `offset` edges after the edge that ends the access phase of an APB access.
// With `first` not negative the gate moves where wait_field would move it
// for a field that starts at that track bit. Returns the offset seen, the
// time of the gate edge and the data read.
task automatic gate_at_access(bit level, int offset, bit write, logic [11:0] address,
                              logic [31:0] data, real first, output int seen,
                              output longint gate_time, output logic [31:0] rdata);
  int     write_delay = (offset < -1) ? -1 - offset : 0;
  int     gate_delay = offset + 1 + write_delay;
  longint write_edge = -1;
  longint gate_edge = -1;

  if (first >= 0.0) begin
    wait_head(first - 4.0 + uniform() * (8.0 - 8.0 * media.read_step)
              - 8.0 * media.read_step * real'(gate_delay));
  end else begin
    @(negedge clk);
  end
  fork
    begin
      bit slverr;
      repeat (write_delay) @(negedge clk);
      apb.access(write, address, data, write ? 4'hF : 4'h0, rdata, slverr);
      write_edge = $time;
      if (slverr) fail($sformatf("PSLVERR on %03h", address));
    end
    begin
      repeat (gate_delay) @(negedge clk);
      tb.read_gate <= level;
      @(posedge clk);
      gate_edge = $time;
    end
  join
  seen = int'((gate_edge - write_edge) / CLOCK_PERIOD);
  gate_time = gate_edge;
endtask

task automatic gate_at_write(bit level, int offset, logic [11:0] address, logic [31:0] data,
                             real first, output int seen, output longint gate_time);
  logic [31:0] rdata;

  gate_at_access(level, offset, 1'b1, address, data, first, seen, gate_time, rdata);
endtask

// Edge of a bank copy, which sets IRQ.BANK for the next cycle, found from
// o_irq with only BANK enabled. It is -1 when none comes within `limit`
// cycles.
task automatic watch_bank_copy(int limit, output longint copy_time);
  int waited = 0;

  copy_time = -1;
  do begin
    @(negedge clk);
    waited++;
  end while (tb.irq !== 1'b1 && waited < limit);
  if (tb.irq === 1'b1) copy_time = $time - CLOCK_PERIOD / 2;
endtask

task automatic clear_bank_irq();
  apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_BANK));
  wait_cycles(2);
  if (tb.irq !== 1'b0) fail("o_irq high with IRQ.BANK cleared and only BANK enabled");
endtask

function automatic string edge_text(longint time_value, longint reference);
  return (time_value < 0) ? "none" : $sformatf("%0d", (time_value - reference) / CLOCK_PERIOD);
endfunction

// =============================================================================
// Lost sectors that meet a STAT_CLEAR write
// =============================================================================

// With the output stalled and eight sectors queued, a sector is lost at each
// edge from two before to two after the edge that ends the access phase of a
// STAT_CLEAR write. A loss before that edge is cleared, and one at it or
// later is counted. Then CNT_LOST is read with its setup phase in the second
// and then in the third cycle after a loss, and only the later read includes
// it.
task automatic test_case_lost_clear();
  int          offsets[5] = '{-2, -1, 0, 1, 2};
  int          read_offsets[2] = '{-3, -4};
  logic [31:0] value;
  int          seen;
  longint      rise_time;
  status_t     word;

  case_setup($urandom_range(7), 24.0, 0.0);
  sink.ready_percent = 0;
  short_gates(8, 8'h40);
  apb.read(REG_STATUS, value);
  if (value[7:4] != 4'd8) fail($sformatf("STATUS %08h, expected queue depth 8", value));

  foreach (offsets[i]) begin
    apb.write(REG_STAT_CLEAR, 32'h1);
    tb.frag_tag  <= 8'h60 + 8'(i);
    tb.frag_lba  <= LBA_W'(i);
    tb.frag_cont <= 1'b0;
    tb.frag_len  <= '0;
    gate_at_write(1'b1, offsets[i], REG_STAT_CLEAR, 32'h1, -1.0, seen, rise_time);
    wait_cycles(12);
    tb.read_gate <= 1'b0;
    wait_cycles(20);
    if (seen != offsets[i]) begin
      fail($sformatf("gate rise planned %0d edges after the clear, placed at %0d", offsets[i],
                     seen));
    end
    check_register(REG_CNT_LOST, 32'(seen >= 0),
                   $sformatf("CNT_LOST, sector lost %0d edges after the edge that ends the STAT_CLEAR access phase",
                             seen));
  end

  // First read that includes a loss
  foreach (read_offsets[i]) begin
    logic [31:0] count_before;

    read_register(REG_CNT_LOST, count_before);
    tb.frag_tag  <= 8'h68 + 8'(i);
    tb.frag_lba  <= LBA_W'(i);
    tb.frag_cont <= 1'b0;
    tb.frag_len  <= '0;
    gate_at_access(1'b1, read_offsets[i], 1'b0, REG_CNT_LOST, '0, -1.0, seen, rise_time, value);
    wait_cycles(12);
    tb.read_gate <= 1'b0;
    wait_cycles(20);
    if (seen != read_offsets[i]) begin
      fail($sformatf("read planned to end %0d edges after the loss, placed at %0d",
                     -read_offsets[i], -seen));
    end
    if (value != count_before + 32'(seen <= -4)) begin
      fail($sformatf("CNT_LOST %0d read with its setup phase %0d cycles after the loss, %0d before it",
                     value, -seen - 1, count_before));
    end
  end
  apb.read(REG_STATUS, value);
  if (value[7:4] != 4'd8) fail($sformatf("STATUS %08h after the losses, expected depth 8", value));
  apb.read(REG_IRQ_STATUS, value);
  if (!value[IRQ_LOST]) fail($sformatf("IRQ_STATUS %08h without LOST", value));

  // The queued sectors leave in order, and the next one marks the loss
  sink.ready_percent = 100;
  wait_delivered(announced.size());
  short_gates(1, 8'h70);
  wait_delivered(announced.size());
  check_delivery_order();
  foreach (sink.packets[i]) begin
    word = status_t'(sink.packets[i].status);
    if (word.result != RESULT_NO_DATA || !word.no_sync
        || word.lost_before != (i + 1 == sink.packets.size())) begin
      fail($sformatf("gate without marks, tag %0d: %s", sink.packets[i].tag, status_text(word)));
    end
  end
endtask

// =============================================================================
// Bank copies that meet a register write or an announcement
// =============================================================================

localparam logic [31:0] LIMIT_ONE = 32'h0001_0101;  // one pass, one iteration
localparam logic [31:0] LIMIT_OTHER = 32'h0014_0A02;  // two passes, 20 iterations
localparam longint BANK_GAP_BITS = 64'd4000;  // room for register accesses between sectors
localparam real BANK_TAIL_BITS = 600.0;  // gate past the postamble, so the fall is the boundary
// Below the zone-7 point of the 1e-2 rate, where no sector decodes in one
// iteration, so that the limits of a sector show in its status
localparam real LIMIT_SNR_DB = 5.0;
localparam int BANK_WATCH_CYCLES = 80_000;

// Sectors for the bank tests, spaced so that the gate can stay high past
// each postamble
task automatic write_bank_sectors(int count, ref flw_tb_sector sectors[$]);
  for (int i = 0; i < count; i++) begin
    sectors.push_back(new_sector());
    next_position += BANK_GAP_BITS;
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
endtask

// A limit write in the shadow set meets the bank copy at the gate fall after
// a sector, at the edge before the copy, the copy edge and the edge after.
// The shadow set holds LIMIT_OTHER when the switch is requested mid-sector
// and is written with LIMIT_RESET. The copy takes the value that the shadow
// register held before the copy edge, and a write at that edge waits for the
// next switch.
task automatic test_case_shadow_copy();
  int           offsets[3] = '{-1, 0, 1};
  flw_tb_sector sectors[$];
  logic [31:0]  value;
  logic [31:0]  copied;
  int           seen;
  longint       fall_time;
  longint       copy_time;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002);
  write_bank_sectors($size(offsets), sectors);
  apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_BANK));
  apb.write(REG_LIMIT_SHADOW, LIMIT_RESET);
  apb.write(REG_BANK_SWITCH, 32'h8);
  wait_cycles(4);
  clear_bank_irq();

  start_track_read(sectors[0], media.read_offset);
  foreach (offsets[i]) begin
    flw_tb_sector sector = sectors[i];
    string        name = $sformatf("shadow write %0d edges after the copy edge", offsets[i]);

    apb.write(REG_LIMIT_SHADOW, LIMIT_OTHER);
    check_register(REG_LIMIT_ACTIVE, LIMIT_RESET, $sformatf("%s: LIMIT_ACTIVE before", name));
    wait_field(real'(sector.track_start));
    tb.frag_tag  <= sector.tag;
    tb.frag_lba  <= sector.lba;
    tb.frag_cont <= 1'b0;
    tb.frag_len  <= '0;
    tb.read_gate <= 1'b1;
    announced.push_back(sector.tag);

    // Switch requested mid-sector, so that the gate fall is the boundary
    wait_read_position(real'(sector.track_start + HEADER_BITS + 12_000));
    apb.write(REG_BANK_SWITCH, 32'h8);
    apb.read(REG_BANK_SWITCH, value);
    if (value[3:0] != 4'h8) fail($sformatf("%s: BANK_SWITCH %08h while pending", name, value));
    wait_head(real'(sector.track_start + SECTOR_BITS) + BANK_TAIL_BITS);
    fork
      gate_at_write(1'b0, -offsets[i], REG_LIMIT_SHADOW, LIMIT_RESET, -1.0, seen, fall_time);
      watch_bank_copy(BANK_WATCH_CYCLES, copy_time);
    join
    wait_cycles(8);
    $display("%s: gate fall %0d edges after the write, copy at the fall %s", name, seen,
             edge_text(copy_time, fall_time));
    if (seen != -offsets[i]) begin
      fail($sformatf("%s: placed %0d edges after the copy edge", name, -seen));
    end
    if (copy_time != fall_time) begin
      fail($sformatf("%s: bank copied at edge %s from the gate fall, expected at the fall", name,
                     edge_text(copy_time, fall_time)));
    end

    // Copied value, then the written value at the next switch
    copied = (offsets[i] < 0) ? LIMIT_RESET : LIMIT_OTHER;
    check_register(REG_LIMIT_ACTIVE, copied, $sformatf("%s: LIMIT_ACTIVE after the copy", name));
    check_register(REG_BANK_SWITCH, 32'h0, $sformatf("%s: BANK_SWITCH after the copy", name));
    check_register(REG_LIMIT_SHADOW, LIMIT_RESET, $sformatf("%s: LIMIT_SHADOW", name));
    clear_bank_irq();
    apb.write(REG_BANK_SWITCH, 32'h8);
    wait_cycles(4);
    check_register(REG_LIMIT_ACTIVE, LIMIT_RESET,
                   $sformatf("%s: LIMIT_ACTIVE after the next switch", name));
    clear_bank_irq();
  end
  media.reading = 1'b0;
  wait_delivered(sectors.size());
  check_delivery_order();
  foreach (sectors[i]) void'(expect_good(sectors[i], "sector before a copy"));
endtask

// A limit switch written two edges ahead of a sector's announcement, one
// edge ahead, so that the announcement is the boundary, and in the
// announcement cycle. The shadow set holds one pass and one iteration, and
// the active set the reset limits. The sector takes the new limits when the
// copy falls at or before its announcement, and otherwise keeps the reset
// limits while the copy waits for the gate fall after its data field.
task automatic test_case_bank_announce();
  int           offsets[3] = '{2, 1, 0};
  flw_tb_sector sectors[$];
  int           seen[3];
  longint       rise_time;
  longint       fall_time;
  longint       copy_time;
  status_t      word;

  case_setup(7, LIMIT_SNR_DB, (uniform() - 0.5) * 0.002);
  write_bank_sectors($size(offsets), sectors);
  apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_BANK));
  clear_bank_irq();

  start_track_read(sectors[0], media.read_offset);
  foreach (offsets[i]) begin
    flw_tb_sector sector = sectors[i];
    string        name = $sformatf("switch %0d edges ahead of the announcement", offsets[i]);
    longint       expected_copy;

    apb.write(REG_LIMIT_SHADOW, LIMIT_ONE);
    check_register(REG_LIMIT_ACTIVE, LIMIT_RESET, $sformatf("%s: LIMIT_ACTIVE before", name));
    tb.frag_tag  <= sector.tag;
    tb.frag_lba  <= sector.lba;
    tb.frag_cont <= 1'b0;
    tb.frag_len  <= '0;
    announced.push_back(sector.tag);
    fork
      begin
        gate_at_write(1'b1, offsets[i], REG_BANK_SWITCH, 32'h8, real'(sector.track_start),
                      seen[i], rise_time);
        wait_head(real'(sector.track_start + SECTOR_BITS) + BANK_TAIL_BITS);
        tb.read_gate <= 1'b0;
        @(posedge clk);
        fall_time = $time;
      end
      watch_bank_copy(BANK_WATCH_CYCLES, copy_time);
    join
    wait_cycles(8);
    expected_copy = (offsets[i] == 0) ? fall_time
                  : rise_time - longint'(offsets[i] - 1) * CLOCK_PERIOD;
    $display("%s: gate rise %0d edges after the write, copy at the rise %s, at the fall %s", name,
             seen[i], edge_text(copy_time, rise_time), edge_text(copy_time, fall_time));
    if (seen[i] != offsets[i]) fail($sformatf("%s: placed %0d edges ahead", name, seen[i]));
    if (copy_time != expected_copy) begin
      fail($sformatf("%s: bank copied at edge %s from the announcement, expected %s", name,
                     edge_text(copy_time, rise_time), edge_text(expected_copy, rise_time)));
    end
    check_register(REG_LIMIT_ACTIVE, LIMIT_ONE, $sformatf("%s: LIMIT_ACTIVE after the copy", name));

    // Reset limits back before the next sector
    apb.write(REG_LIMIT_SHADOW, LIMIT_RESET);
    apb.write(REG_BANK_SWITCH, 32'h8);
    wait_cycles(4);
    check_register(REG_LIMIT_ACTIVE, LIMIT_RESET, $sformatf("%s: LIMIT_ACTIVE restored", name));
    clear_bank_irq();
  end
  media.reading = 1'b0;
  wait_delivered(sectors.size());
  check_delivery_order();

  // Limits of each sector, seen in its passes and iterations
  foreach (sectors[i]) begin
    flw_tb_read_packet packet = packet_of_tag(sectors[i].tag);
    bit                new_limits = offsets[i] > 0;
    bit                good;

    if (packet == null) continue;
    word = status_t'(packet.status);
    good = word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED;
    $display("sector with the switch %0d edges ahead, tag %0d: %s", offsets[i], sectors[i].tag,
             status_text(word));
    if (good && !payload_matches(packet, sectors[i])) begin
      fail($sformatf("tag %0d delivered good with a payload other than the written",
                     sectors[i].tag));
    end
    if (word.no_sync || word.truncated || word.overrun || word.forced) begin
      fail($sformatf("tag %0d: %s", sectors[i].tag, status_text(word)));
    end
    if (new_limits && (word.passes > 1 || word.iterations > 1)) begin
      fail($sformatf("tag %0d announced at or after the copy used %0d passes and %0d iterations, one of each allowed",
                     sectors[i].tag, word.passes, word.iterations));
    end
    if (!new_limits && word.passes <= 1 && word.iterations <= 1) begin
      fail($sformatf("tag %0d announced before the copy stopped after %0d pass and %0d iteration, as under the new limits",
                     sectors[i].tag, word.passes, word.iterations));
    end
  end
endtask

task automatic run_meet_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_wr_causes":   test_wr_causes();
    "top_case_resync": test_case_resync();
    "top_case_meet":   test_case_meet();
    "top_case_lost_clear": test_case_lost_clear();
    "top_case_shadow_copy": test_case_shadow_copy();
    "top_case_bank_announce": test_case_bank_announce();
    default:           found = 1'b0;
  endcase
endtask
