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

task automatic run_meet_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_wr_causes":   test_wr_causes();
    "top_case_resync": test_case_resync();
    "top_case_meet":   test_case_meet();
    default:           found = 1'b0;
  endcase
endtask
