// =============================================================================
// flw_tb_tests_write.svh : top-level write-path tests
// =============================================================================

task automatic test_wr_random();
  int sectors = 10;
  int zone = $urandom_range(7);

  set_zone(zone, 16'($urandom));
  writer.set_rate(zone, READY_ZONE);
  for (int i = 0; i < sectors; i++) begin
    if (i % 4 == 3) begin
      zone = $urandom_range(7);
      set_zone(zone, 16'($urandom));
      writer.set_rate(zone, READY_ZONE);
    end
    source.valid_percent = $urandom_range(100, 60);
    good_sector();
  end
  check_write_registers(expected[$].tag, WST_OK, sectors);
endtask

task automatic check_write_registers(logic [TAG_W-1:0] tag, int code, int written);
  logic [31:0] value;
  apb.read(REG_WR_LAST, value);
  if (value[7:0] != tag || int'(value[10:8]) != code) begin
    fail($sformatf("WR_LAST %08h, expected tag %0d code %0d", value, tag, code));
  end
  apb.read(REG_CNT_WRITTEN, value);
  if (value != 32'(written)) fail($sformatf("CNT_WRITTEN %0d, expected %0d", value, written));
endtask

task automatic test_wr_framing();
  flw_tb_sector sector;
  flw_tb_sector other;
  flw_tb_packet packet;
  flw_tb_capture capture;
  flw_tb_status seen;
  logic [31:0] value;

  apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_WRITE));
  writer.set_rate(3, READY_ZONE);
  good_sector();

  // Underrun at beat 700, the rest of the packet sent after the status
  sector = new_sector();
  packet = queue_packet(sector);
  packet.stall_beat = 700;
  other = new_sector();
  void'(queue_packet(other));
  write_sector(sector, WST_UNDERRUN, 4 * 700);
  packet.released = 1'b1;
  wait_packet(packet, "late beats of the underrun packet");
  write_sector(other);

  // Short packet, next packet right behind it
  sector = new_sector();
  void'(queue_packet(sector, 600));
  other = new_sector();
  void'(queue_packet(other));
  write_sector(sector, WST_SHORT, 4 * 600);
  write_sector(other);

  // Long packet
  sector = new_sector();
  void'(queue_packet(sector, SECTOR_BEATS + 20));
  other = new_sector();
  void'(queue_packet(other));
  write_sector(sector, WST_LONG);
  write_sector(other);

  // Packet with a tag that no sector announced, short enough to be dropped
  // before the announced sector needs its first beat
  sector = new_sector();
  packet = new(sector, 4, sector.tag ^ 8'h80);
  source.send(packet);
  expect_status(packet.tag, WST_DISCARDED);
  void'(queue_packet(sector));
  write_sector(sector);
  wait_status(packet.tag, seen);
  check_code(seen, WST_DISCARDED, null);

  // Gate falls after 1,500 transfers
  sector = new_sector();
  packet = queue_packet(sector);
  other  = new_sector();
  void'(queue_packet(other));
  sector.encode();
  expect_status(sector.tag, WST_GATE_DROP);
  write_window(sector, 0, 1'b0, sector.tag, 1500, capture);
  check_capture(sector, 0, capture, 1'b1);
  wait_status(sector.tag, seen);
  check_code(seen, WST_GATE_DROP, null);
  wait_packet(packet, "rest of the packet after a gate drop");
  write_sector(other);

  // Continuation with no sector in progress
  other = new_sector();
  other.encode();
  expect_status(other.tag, WST_GATE_DROP);
  raise_write_gate(other.tag, other.lba, 1'b1, 0, other.track_start);
  capture = writer.captures[$];
  wait_cycles(400);
  lower_write_gate();
  if (capture.bits.size() != 0) fail("continuation with no sector in progress was written");
  wait_status(other.tag, seen);
  check_code(seen, WST_GATE_DROP, null);
  good_sector();

  // Interrupt and status registers
  if (tb.irq !== 1'b1) fail("IRQ low after write errors with IRQ.WRITE enabled");
  apb.read(REG_IRQ_STATUS, value);
  if (!value[IRQ_WRITE]) fail($sformatf("IRQ_STATUS %08h without WRITE", value));
  apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_WRITE));
  apb.read(REG_IRQ_STATUS, value);
  if (value[IRQ_WRITE]) fail("IRQ_STATUS.WRITE not cleared");
endtask

task automatic test_wr_reset();
  flw_tb_sector         first;
  flw_tb_sector         second;
  flw_tb_sector         third;
  flw_tb_packet         packet;
  flw_tb_capture        capture;
  logic          [31:0] value;
  bit                   slverr;

  writer.set_rate(7, READY_ZONE);
  good_sector();

  // Reset in the middle of a sector and of its packet
  first  = new_sector();
  packet = queue_packet(first);
  second = new_sector();
  void'(queue_packet(second));
  first.encode();
  raise_write_gate(first.tag, first.lba, 1'b0, 0, first.track_start);
  capture = writer.captures[$];

  // Late in the packet, so that its rest is dropped before the next sector
  // needs data
  while (packet.accepted < SECTOR_BEATS - 4) @(posedge clk);
  reset_block($urandom_range(20, 1));
  wait_cycles(300);
  lower_write_gate();

  // The rest of the interrupted packet is discarded against the next sector
  expect_status(first.tag, WST_DISCARDED);
  write_sector(second);
  wait_packet(packet, "rest of the interrupted packet");

  // Idle reset: a beat, an APB access and a write gate in the first cycle after it
  third = new_sector();
  third.encode();
  tb.rst_n <= 1'b0;
  @(posedge clk);
  void'(queue_packet(third));
  wait_cycles($urandom_range(10, 2));
  expect_status(third.tag, WST_OK);
  writer.pending_position = third.track_start;
  tb.frag_tag <= third.tag;
  tb.frag_lba <= third.lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len <= '0;
  tb.rst_n <= 1'b1;
  @(posedge clk);
  tb.write_gate <= 1'b1;
  apb.access(1'b0, REG_ID, '0, 4'h0, value, slverr);
  if (value != 32'h464C5752 || slverr) fail($sformatf("ID %08h after reset", value));
  capture = writer.captures[$];
  while (capture.bits.size() < SECTOR_BITS) begin
    @(posedge clk);
    if (cycle > watchdog_cycles - 10) break;
  end
  lower_write_gate();
  check_capture(third, 0, capture, 1'b0);
  good_sector();
endtask

task automatic test_wr_backpressure();
  ready_mode_e modes[5] = '{READY_ALWAYS, READY_RANDOM, READY_ZONE, READY_ZONE, READY_RANDOM};
  int          zones[5] = '{7, 7, 7, 0, 0};

  for (int i = 0; i < 5; i++) begin
    writer.set_rate(zones[i], modes[i]);
    source.valid_percent = 50;
    good_sector();
  end
endtask

task automatic test_wr_early();
  flw_tb_sector first = new_sector();
  flw_tb_sector second = new_sector();
  flw_tb_packet packet;

  writer.set_rate(5, READY_ZONE);
  packet = queue_packet(first);
  void'(queue_packet(second));
  wait_cycles(3000);
  if (packet.accepted != 0)
    fail($sformatf("%0d beats taken before any write gate", packet.accepted));
  write_sector(first);
  wait_cycles(2000);
  write_sector(second);
endtask

task automatic test_wr_split();
  flw_tb_sector  sector;
  flw_tb_capture capture;
  flw_tb_status  seen;
  int            lengths [$];

  writer.set_rate(6, READY_ZONE);

  // Two and three fragments
  sector = new_sector();
  sector.set_fragments('{8 * $urandom_range(4000, 1)});
  void'(queue_packet(sector));
  write_sector(sector);

  sector  = new_sector();
  lengths = '{8 * $urandom_range(1500, 1), 8 * $urandom_range(1500, 1)};
  sector.set_fragments(lengths);
  void'(queue_packet(sector));
  write_sector(sector);

  // A continuation with another tag is ignored
  sector = new_sector();
  sector.set_fragments('{8 * $urandom_range(2000, 100)});
  void'(queue_packet(sector));
  sector.encode();
  expect_status(sector.tag, WST_OK);
  expect_status(sector.tag ^ 8'h40, WST_GATE_DROP);
  write_window(sector, 0, 1'b0, sector.tag, -1, capture);
  check_capture(sector, 0, capture, 1'b0);
  media.add_wedge(wedge_position(sector, 0), real'(writer.rate_x7) / 7.0, 16'($urandom),
                  8'($urandom), uniform() - 0.5);
  servo_wedge();
  raise_write_gate(sector.tag ^ 8'h40, sector.lba, 1'b1, 0, sector.track_start + 50_000);
  capture = writer.captures[$];
  wait_cycles(300);
  lower_write_gate();
  if (capture.bits.size() != 0) fail("continuation with another tag was written");
  write_window(sector, 1, 1'b1, sector.tag, -1, capture);
  check_capture(sector, 1, capture, 1'b0);
  wait_status(sector.tag, seen);
  check_code(seen, WST_OK, capture);
  good_sector();
endtask


task automatic run_write_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_wr_random":       test_wr_random();
    "top_wr_framing":      test_wr_framing();
    "top_wr_reset":        test_wr_reset();
    "top_wr_backpressure": test_wr_backpressure();
    "top_wr_early":        test_wr_early();
    "top_wr_split":        test_wr_split();
    default:               found = 1'b0;
  endcase
endtask
