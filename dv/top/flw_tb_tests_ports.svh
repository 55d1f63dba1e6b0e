// =============================================================================
// flw_tb_tests_ports.svh : late tags, gate edges and short resets at the ports
// =============================================================================

localparam real    PORTS_SNR_DB = 30.0;

// Zone frequency word of the register reset table
function automatic logic [31:0] zone_freq_reset(int zone);
  return 32'(longint'($floor(8.0 / zone_bits_per_cycle(zone) * 4194304.0 + 0.5)));
endfunction

// =============================================================================
// Late packet with the tag of the waiting sector
// =============================================================================

// Next track place for a sector that reuses the tag of an earlier one
function automatic flw_tb_sector sector_with_tag(logic [TAG_W-1:0] tag);
  flw_tb_sector sector = new(tag, LBA_W'({$urandom, $urandom}));
  sector.track_start = next_position;
  next_position += SECTOR_PITCH;
  if (next_position + SECTOR_PITCH >= TRACK_BITS) next_position = 64'd2000;
  return sector;
endfunction

// Cycles in which a beat of a packet that must drain is offered and not
// taken, from its first beat to its TLAST, one count per watched packet
int drain_stalls[2];

function automatic bit offered(flw_tb_packet packet);
  if (packet.done) return 1'b0;
  if (source.active == packet) return 1'b1;
  foreach (source.queue[i]) if (source.queue[i] == packet) return 1'b1;
  return 1'b0;
endfunction

task automatic watch_drain(flw_tb_packet packet, int slot);
  drain_stalls[slot] = 0;
  while (offered(packet)) begin
    @(posedge clk);
    if (tb.wr_tvalid === 1'b1 && tb.wr_tready !== 1'b1 && source.active == packet) begin
      drain_stalls[slot]++;
    end
  end
endtask

// Write status of a tag among the strobes from index `from` on, because the
// sectors here share their tag with an earlier one
task automatic wait_status_from(logic [TAG_W-1:0] tag, int from, output flw_tb_status seen);
  int waited = 0;
  seen = null;
  while (seen == null) begin
    for (int i = from; i < status.seen.size() && seen == null; i++) begin
      if (status.seen[i].tag == tag) seen = status.seen[i];
    end
    if (seen != null) break;
    @(posedge clk);
    if (++waited > STATUS_TIMEOUT) begin
      fail($sformatf("no write status for tag %0d", tag));
      return;
    end
  end
endtask

// Waits for a packet that must drain. A packet still held at the port after
// the limit is left there, because taking TVALID back would break the stream
// protocol, and the cases after it are skipped.
bit late_stuck;

task automatic wait_drained(flw_tb_packet packet, string name, int limit = 3000);
  int waited = 0;
  while (!packet.done && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (packet.done) return;
  fail($sformatf("%s: %0d of %0d beats taken", name, packet.accepted, packet.data.size()));
  late_stuck = 1'b1;
endtask

// Writes a sector of the same tag as one that ran dry before any beat, with
// the late packet offered at a chosen point: `lead` cycles before the gate
// rise when positive, -lead cycles after it otherwise
task automatic late_case(int lead, string name);
  flw_tb_sector  first = new_sector();
  flw_tb_sector  second;
  flw_tb_packet  late;
  flw_tb_packet  own;
  flw_tb_capture capture;
  flw_tb_status  seen;
  bit            waits = lead <= 0;
  int            from;

  if (late_stuck) return;
  write_sector(first, WST_UNDERRUN, 0);
  second = sector_with_tag(first.tag);
  late = new(first, SECTOR_BEATS, first.tag);
  late.burst_beats = SECTOR_BEATS;
  own = new(second, SECTOR_BEATS, second.tag);
  own.burst_beats = 24;
  if (lead > 0) begin
    $display("%s: tag %0d, LBA %012h then %012h, late packet sent %0d cycles before the gate",
             name, first.tag, first.lba, second.lba, lead);
  end else begin
    $display("%s: tag %0d, LBA %012h then %012h, late packet sent %0d cycles after the gate",
             name, first.tag, first.lba, second.lba, -lead);
  end

  // The late packet drains at once, and nothing of it reaches the second
  // sector, which runs dry unless its own packet can arrive in time
  second.encode(0);
  expect_status(second.tag, WST_UNDERRUN);
  from = status.seen.size();
  if (lead > 0) begin
    source.send(late);
    fork
      watch_drain(late, 0);
    join_none
    wait_cycles(lead);
    raise_write_gate(second.tag, second.lba, 1'b0, 0, second.track_start);
    capture = writer.captures[$];
    source.send(own);
  end else begin
    raise_write_gate(second.tag, second.lba, 1'b0, 0, second.track_start);
    capture = writer.captures[$];
    wait_cycles(-lead);
    source.send(late);
    source.send(own);
    fork
      watch_drain(late, 0);
    join_none
  end
  for (int waited = 0; capture.bits.size() < SECTOR_BITS && waited < 4 * SECTOR_TRANSFERS; waited++)
    @(posedge clk);
  lower_write_gate();
  check_capture(second, 0, capture, 1'b0);
  wait_status_from(second.tag, from, seen);
  check_code(seen, WST_UNDERRUN, capture);
  fork
    watch_drain(own, 1);
  join_none
  wait_drained(late, {name, ": late packet"});
  if (drain_stalls[0] != 0) begin
    fail($sformatf("%s: o_wr_tready low in %0d cycles while the late packet drained", name,
                   drain_stalls[0]));
  end

  // The second sector ran dry before any beat, so its own packet is late too
  wait_drained(own, {name, ": packet of the second sector"});
  if (drain_stalls[1] != 0) begin
    fail($sformatf("%s: o_wr_tready low in %0d cycles while the second packet drained", name,
                   drain_stalls[1]));
  end
  if (waits) $display("%s: late packet offered while the second sector waited", name);
endtask

// The late packet drains with no sector waiting, and the next sector of the
// same tag takes its own packet
task automatic late_case_drained();
  flw_tb_sector  first = new_sector();
  flw_tb_sector  second;
  flw_tb_packet  late;
  flw_tb_capture capture;
  flw_tb_status  seen;
  int            from;

  if (late_stuck) return;
  write_sector(first, WST_UNDERRUN, 0);
  second = sector_with_tag(first.tag);
  late = new(first, SECTOR_BEATS, first.tag);
  late.burst_beats = SECTOR_BEATS;
  source.send(late);
  fork
    watch_drain(late, 0);
  join_none
  wait_drained(late, "drained before the gate: late packet");
  if (drain_stalls[0] != 0) begin
    fail($sformatf("drained before the gate: o_wr_tready low in %0d cycles", drain_stalls[0]));
  end
  void'(queue_packet(second));
  second.encode();
  expect_status(second.tag, WST_OK);
  from = status.seen.size();
  write_window(second, 0, 1'b0, second.tag, -1, capture);
  check_capture(second, 0, capture, 1'b0);
  wait_status_from(second.tag, from, seen);
  check_code(seen, WST_OK, capture);
endtask

task automatic test_port_late_tag();
  writer.set_rate(7, READY_ZONE);
  good_sector();
  late_case(-$urandom_range(8, 0), "offered after the gate");
  late_case($urandom_range(6, 1), "offered before the gate");
  late_case_drained();
  if (!late_stuck) good_sector();
endtask

// =============================================================================
// Read gate falls just after a fragment's data
// =============================================================================

// Moves the head forward by less than one word, at a falling edge with the
// read gate low, so that a later ADC word starts at a chosen track position
task automatic align_word(real position);
  real word = 8.0 * media.read_step;
  real shift;

  @(negedge clk);
  shift = (position - media.read_position) - word * $floor((position - media.read_position) / word);
  media.read_position += shift;
endtask

// Drops the gate so that the word sampled at the edge that first sees it low
// starts at `position`, which align_word has put on a word boundary
task automatic fall_at(real position, string name);
  real word = 8.0 * media.read_step;

  wait_head(position + word - 0.01);
  if (media.read_position > position + word + 0.01) begin
    fail($sformatf("%s: head at %0.3f, %0.3f wanted", name, media.read_position,
                   position + word));
  end
  tb.read_gate <= 1'b0;
endtask

// A split sector read with the first fragment's gate falling `first_after`
// bits after its last data bit and the last fragment's `last_after` bits
// after its own, counted to the start of the ADC word sampled with the gate
// first low
task automatic read_split_margins(flw_tb_sector sector, int zone, real first_after,
                                  real last_after);
  longint first_start = fragment_start(sector, 0);
  longint last_start = fragment_start(sector, 1);
  real    first_data_end = real'(first_start + HEADER_BITS + sector.fragment_len[0] - 1);
  real    last_data_end = real'(last_start + RESYNC_FIELD_BITS + sector.fragment_data_count(1) - 1);

  set_zone(zone, PRECOMP_RESET);
  current_zone = zone;
  wait_cycles(40);
  media.start_read(real'(first_start) - 500.0, zone_bits_per_cycle(zone));
  align_word(first_data_end + first_after);

  wait_field(real'(first_start));
  tb.frag_tag  <= sector.tag;
  tb.frag_lba  <= sector.lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= FRAG_LEN_W'(sector.fragment_len[0]);
  tb.read_gate <= 1'b1;
  announced.push_back(sector.tag);
  fall_at(first_data_end + first_after, $sformatf("tag %0d first fragment", sector.tag));
  gate_wedge_after(sector, 0);

  align_word(last_data_end + last_after);
  wait_field(real'(last_start));
  tb.frag_cont <= 1'b1;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  fall_at(last_data_end + last_after, $sformatf("tag %0d last fragment", sector.tag));
  media.reading = 1'b0;
  $display("tag %0d: zone %0d, first fragment of %0d bits ends %0.2f bits before its gate falls, last %0.2f",
           sector.tag, zone, sector.fragment_len[0], first_after, last_after);
endtask

// Two split sectors in each of zones 0 to 2. The first fragments' falls are
// spread over 0.3 to 3.3 bits. Three last fragments fall inside the
// postamble, 0 to 7 bits after the data, and three 8 to 24 bits past it,
// where the postamble must have been checked. Each read sets the next
// sector's zone right after its gate falls.
task automatic test_port_fall_margin();
  localparam int  COUNT = 6;
  localparam real CHECKED_AFTER = real'(POSTAMBLE_BITS + 8);
  flw_tb_sector sectors[$];
  real          first_after[COUNT];
  real          last_after[COUNT];

  case_setup(0, PORTS_SNR_DB, (uniform() - 0.5) * 0.002);
  for (int i = 0; i < COUNT; i++) begin
    sectors.push_back(new_split_sector('{8 * $urandom_range(4000, 100)}));
    first_after[i] = 0.3 + 3.0 * (real'(i) + uniform()) / real'(COUNT);
    last_after[i]  = (i % 2 == 0) ? 7.0 * (real'(i / 2) + uniform()) / 3.0
                   : CHECKED_AFTER + 16.0 * (real'(i / 2) + uniform()) / 3.0;
  end
  // +fall_first= and +fall_last= give every sector the same distances
  foreach (sectors[i]) begin
    void'($value$plusargs("fall_first=%f", first_after[i]));
    void'($value$plusargs("fall_last=%f", last_after[i]));
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  foreach (sectors[i]) read_split_margins(sectors[i], i % 3, first_after[i], last_after[i]);
  wait_delivered(sectors.size());
  check_delivery_order();
  foreach (sectors[i]) begin
    status_t word = check_word(sectors[i].tag,
                               $sformatf("falls %0.2f and %0.2f bits after the data",
                                         first_after[i], last_after[i]),
                               FLAG_SPLIT,
                               (last_after[i] >= CHECKED_AFTER) ? FLAG_ALL
                                                                : FLAG_ALL & ~FLAG_CYCLE_SLIP,
                               sectors[i]);
    if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
      fail($sformatf("tag %0d: not decoded", sectors[i].tag));
    end
  end
endtask

// =============================================================================
// Continuation gate with another tag inside a split sector
// =============================================================================

// Between the wedge and the continuation, a gate with i_frag_cont high,
// another tag and len 0 is held over 600 bits of erased track
task automatic read_split_wrong_tag(flw_tb_sector sector, logic [TAG_W-1:0] other);
  longint wedge = wedge_position(sector, 0);
  longint wedge_end = wedge;
  longint last_start = fragment_start(sector, 1);

  foreach (media.wedge_start[i]) begin
    if (media.wedge_start[i] == wedge) wedge_end = wedge + media.wedge_length[i];
  end
  read_window(sector.tag, sector.lba, 1'b0, sector.fragment_len[0], real'(sector.track_start),
              real'(sector.track_start + sector.fragment_bits_count(0)) + 24.0);
  gate_wedge_after(sector, 0);

  wait_head(real'(wedge_end) + 40.0);
  tb.frag_tag  <= other;
  tb.frag_lba  <= LBA_W'({$urandom, $urandom});
  tb.frag_cont <= 1'b1;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  wait_head(real'(wedge_end) + 640.0);
  tb.read_gate <= 1'b0;
  if (media.read_position + 16.0 > real'(last_start)) begin
    fail($sformatf("tag %0d: wrong-tag gate runs into the continuation", sector.tag));
  end
  $display("tag %0d: gate with tag %0d from %0d to %0d bits after the wedge", sector.tag, other,
           40, 640);

  read_window(sector.tag, sector.lba, 1'b1, 0, real'(last_start),
              real'(last_start + sector.fragment_bits_count(1)) + 24.0);
endtask

task automatic test_port_wrong_cont();
  flw_tb_sector sectors[$];
  logic [TAG_W-1:0] others[2];

  case_setup($urandom_range(7), PORTS_SNR_DB, (uniform() - 0.5) * 0.002);
  sectors.push_back(new_split_sector('{8 * $urandom_range(4000, 100)}));
  sectors.push_back(new_split_sector('{8 * $urandom_range(4000, 100)}));
  sectors.push_back(new_sector());
  others[0] = sectors[0].tag ^ 8'h5A;
  others[1] = sectors[1].tag ^ 8'($urandom_range(255, 1));
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  start_track_read(sectors[0], media.read_offset);
  read_split_wrong_tag(sectors[0], others[0]);
  read_split_wrong_tag(sectors[1], others[1]);
  read_sector(sectors[2], sectors[2].lba);
  media.reading = 1'b0;
  wait_delivered(sectors.size());
  check_delivery_order();
  for (int i = 0; i < 2; i++) begin
    status_t word = check_word(sectors[i].tag, "split sector with a wrong-tag continuation gate",
                               FLAG_SPLIT, FLAG_ALL, sectors[i]);
    if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
      fail($sformatf("tag %0d: not decoded", sectors[i].tag));
    end
  end
  check_plain(sectors[2], "sector after the split ones");
endtask

// =============================================================================
// Range error raised by a sector's own acquisition
// =============================================================================

// Sectors read at 0.9% to 1.5%, beyond the span's 0.78%, which step 1 of
// every preamble acquisition reports. The first and third start with the
// sticky error cleared, the second with it still set by the first.
task automatic test_port_itr_flag();
  flw_tb_sector sectors[$];
  int           zone = $urandom_range(7);
  real          sign = ($urandom_range(1) != 0) ? 1.0 : -1.0;

  case_setup(zone, PORTS_SNR_DB, 0.0);
  for (int i = 0; i < 3; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  foreach (sectors[i]) begin
    real               offset = ((i == 2) ? -sign : sign) * (0.009 + 0.006 * uniform());
    string             name = $sformatf("zone %0d, offset %0.3f%%", zone, 100.0 * offset);
    logic       [31:0] status_value;
    logic       [31:0] irq;
    logic       [31:0] mse;
    status_t           word;
    flw_tb_read_packet packet;

    if (i != 1) begin
      apb.write(REG_STAT_CLEAR, 32'h1);
      apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ITR);
      check_register(REG_STATUS, 32'h0, $sformatf("%s: STATUS before the read", name));
    end
    media.read_offset = offset;
    read_alone(sectors[i], mse);
    packet = packet_of_tag(sectors[i].tag);
    apb.read(REG_STATUS, status_value);
    apb.read(REG_IRQ_STATUS, irq);
    $display("%s: STATUS %08h, IRQ_STATUS %08h", name, status_value, irq);
    if (!status_value[0]) fail($sformatf("%s: STATUS.ITR_ERROR clear", name));
    if (i != 1 && !irq[IRQ_ITR]) fail($sformatf("%s: IRQ.ITR clear", name));
    if (packet == null) begin
      fail($sformatf("%s: not delivered", name));
      continue;
    end
    word = check_word(sectors[i].tag, name, FLAG_ITR_ERROR, FLAG_ITR_ERROR);
    if ((word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED)
        && !payload_matches(packet, sectors[i])) begin
      fail($sformatf("%s: delivered as good with wrong data", name));
    end
  end
  check_delivery_order();
endtask

// =============================================================================
// Gates that rise at the first edge after a short reset
// =============================================================================

// Reset of `edges` edges with every gate low at the last one and high from
// edge E on, the read and write gates for the first resets only. The servo
// gate is high at the earlier reset edges too.
task automatic reset_under_gates(int edges, bit data_gates, int held);
  logic [31:0] value;

  @(posedge clk);
  tb.rst_n      <= 1'b0;
  tb.servo_gate <= edges > 1;
  repeat (edges - 1) @(posedge clk);
  tb.servo_gate <= 1'b0;
  tb.frag_tag   <= 8'hC0 + 8'(edges);
  tb.frag_lba   <= LBA_W'({$urandom, $urandom});
  tb.frag_cont  <= 1'b0;
  tb.frag_len   <= '0;
  @(posedge clk);
  tb.rst_n      <= 1'b1;
  tb.servo_gate <= 1'b1;
  if (data_gates) begin
    writer.pending_position = next_position;
    tb.read_gate  <= 1'b1;
    tb.write_gate <= 1'b1;
  end
  wait_cycles(held);

  check_register(REG_SERVO_STATUS, 32'h0, $sformatf("reset of %0d edges: SERVO_STATUS", edges));
  apb.read(REG_IRQ_STATUS, value);
  if (value[IRQ_SERVO]) fail($sformatf("reset of %0d edges: IRQ.SERVO set", edges));
  tb.servo_gate <= 1'b0;
  tb.read_gate  <= 1'b0;
  tb.write_gate <= 1'b0;
  wait_cycles(60);
  check_register(REG_SERVO_STATUS, 32'h0, $sformatf("reset of %0d edges: SERVO_STATUS after the fall",
                                                    edges));
  apb.read(REG_STATUS, value);
  if (value[7:4] != 0) fail($sformatf("reset of %0d edges: queue depth %0d", edges, value[7:4]));
  if (data_gates && writer.captures[$].bits.size() != 0) begin
    fail($sformatf("reset of %0d edges: %0d bits written under a write gate high from edge E",
                   edges, writer.captures[$].bits.size()));
  end

  // A rise after the fall is taken: the search finds no address mark
  tb.servo_gate <= 1'b1;
  wait_cycles(held);
  tb.servo_gate <= 1'b0;
  wait_cycles(60);
  apb.read(REG_SERVO_STATUS, value);
  if (value != 32'h0001_0003) begin
    fail($sformatf("reset of %0d edges: SERVO_STATUS %08h after a rise over no wedge", edges,
                   value));
  end
  $display("reset of %0d edges, gates held %0d cycles from edge E", edges, held);
endtask

task automatic test_port_servo_reset();
  int order[4] = '{1, 2, 3, 4};

  order.shuffle();
  media.reading = 1'b0;
  foreach (order[i]) reset_under_gates(order[i], i < 2, $urandom_range(400, 150));
  if (sink.packets.size() != 0) fail($sformatf("%0d packets after the resets", sink.packets.size()));
  writer.set_rate(0, READY_ZONE);
  good_sector();
endtask

// =============================================================================
// Reset of one edge from non-reset register values
// =============================================================================

// Reset sampled low at exactly one edge, with every gate dropped at it
task automatic one_edge_reset();
  @(negedge clk);
  tb.rst_n      <= 1'b0;
  tb.read_gate  <= 1'b0;
  tb.write_gate <= 1'b0;
  tb.servo_gate <= 1'b0;
  @(negedge clk);
  tb.rst_n <= 1'b1;
endtask

// Non-reset values in the zone and frequency registers, the active zone's
// frequency word among them
task automatic load_other_registers(int zone);
  apb.write(REG_ZONE_FREQ + 12'(8 * zone), zone_freq_reset(zone) + 32'd12_000);
  apb.write(REG_ZONE_FREQ, zone_freq_reset(7) - 32'd9_000);
  apb.write(REG_CTRL, 32'(zone));
  wait_cycles(40);
endtask

typedef enum int {
  RESET_NONE,    // gate placed as for any sector
  RESET_EDGE,    // one reset edge, gate rising at the edge after edge E
  RESET_SLOW     // the same, with 0.5 samples a bit in the active zone at the reset edge
} short_reset_e;

// A sector read at the reset values, after a reset of one edge as `mode` gives
task automatic read_after_reset(flw_tb_sector sector, short_reset_e mode, int zone, string name);
  real start;
  real word;

  current_zone = 0;
  media.read_offset = (uniform() - 0.5) * 0.002;
  media.start_read(real'(sector.track_start) - 300.0, zone_bits_per_cycle(0));
  word = 8.0 * media.read_step;
  start = real'(sector.track_start) - 4.0 + uniform() * (8.0 - word);

  // The gate is set at the falling edge 3 or 4 cycles after the one at
  // which the head is found, so the head is found that many words early
  case (mode)
    RESET_EDGE: begin
      wait_head(start - 3.0 * word);
      one_edge_reset();
      @(negedge clk);
    end
    RESET_SLOW: begin
      // The write completes at the edge before the reset edge, so the
      // frequency word is seen at the reset edge alone
      wait_head(start - 4.0 * word);
      apb.write(REG_ZONE_FREQ + 12'(8 * zone), 32'h0020_0000);
      tb.rst_n <= 1'b0;
      @(posedge clk);
      tb.rst_n <= 1'b1;
      @(negedge clk);
      @(negedge clk);
    end
    default: wait_head(start);
  endcase
  tb.frag_tag  <= sector.tag;
  tb.frag_lba  <= sector.lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  announced.push_back(sector.tag);
  if (media.read_position < real'(sector.track_start) - 4.0
      || media.read_position >= real'(sector.track_start) + 4.0) begin
    fail($sformatf("%s: preamble %0.2f bits from the head at the gate", name,
                   media.read_position - real'(sector.track_start)));
  end
  wait_head(real'(sector.track_start + SECTOR_BITS) + 24.0);
  tb.read_gate <= 1'b0;
  media.reading = 1'b0;
  wait_delivered(announced.size());
  check_plain(sector, name);

  // The queue depth and busy bit follow the last beat by a few cycles
  wait_cycles(40);
  check_register(REG_STATUS, 32'h0, {name, ": STATUS"});
endtask

// Resets of one edge from idle with non-reset registers, with an unsupported
// frequency word at the reset edge, and in the data field of a read at
// non-reset registers. Sectors after them are read at the reset values and
// must decode with no flag and no range error.
task automatic test_port_short_reset();
  flw_tb_sector sectors[$];
  int           zone = $urandom_range(7, 1);
  int           cut = $urandom_range(30_000, 2000);

  case_setup(0, PORTS_SNR_DB, 0.0);
  for (int i = 0; i < 7; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  load_other_registers(zone);
  read_after_reset(sectors[0], RESET_EDGE, zone, "sector read from the edge after a reset from idle");
  load_other_registers(zone);
  read_after_reset(sectors[1], RESET_SLOW, zone,
                   "sector read from the edge after a reset with 0.5 samples a bit");

  // The cut sector is dropped by the reset without a packet
  load_other_registers(zone);
  media.read_offset = 0.002;
  media.start_read(real'(sectors[2].track_start) - 500.0, zone_bits_per_cycle(zone));
  wait_field(real'(sectors[2].track_start));
  tb.frag_tag  <= sectors[2].tag;
  tb.frag_lba  <= sectors[2].lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  wait_head(real'(sectors[2].track_start) + real'(HEADER_BITS + cut));
  one_edge_reset();
  $display("reset of one edge at data bit %0d of a read in zone %0d", cut, zone);
  read_after_reset(sectors[3], RESET_NONE, zone, "sector read after a reset in a data field");
  load_other_registers(zone);
  read_after_reset(sectors[4], RESET_EDGE, zone, "sector read from the edge after a reset after a read");

  // In a data field again, with 0.5 samples a bit written so that the reset
  // edge alone sees it, while words are still on their way to timing recovery
  load_other_registers(zone);
  media.read_offset = 0.002;
  media.start_read(real'(sectors[5].track_start) - 500.0, zone_bits_per_cycle(zone));
  wait_field(real'(sectors[5].track_start));
  tb.frag_tag  <= sectors[5].tag;
  tb.frag_lba  <= sectors[5].lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  wait_head(real'(sectors[5].track_start) + real'(HEADER_BITS + cut));
  apb.write(REG_ZONE_FREQ + 12'(8 * zone), 32'h0020_0000);
  tb.rst_n     <= 1'b0;
  tb.read_gate <= 1'b0;
  @(posedge clk);
  tb.rst_n <= 1'b1;
  read_after_reset(sectors[6], RESET_NONE, zone,
                   "sector read after a reset in a data field with 0.5 samples a bit");
  check_delivery_order();
endtask

// =============================================================================
// New sector after a split sector that the controller leaves
// =============================================================================

localparam longint LEFT_GAP_BITS = 1_000;
localparam int     LEFT_LEAD_MIN = 2_000;  // cycles from the wedge to the new sector's gate
localparam int     LEFT_LEAD_MAX = 5_000;

typedef enum int {
  LEFT_ZONE_AT_FALL,  // CTRL.ZONE written in the access phase ending at the fall's edge
  LEFT_ZONE_LATER,    // CTRL.ZONE written between the wedge and the new sector
  LEFT_ERASED         // first fragment never written, zone kept
} left_case_e;

// Drops the gate as fall_at does, with a CTRL write whose access phase ends
// at the edge that first sees the gate low. Returns the time of that edge.
task automatic fall_with_zone(real position, int zone, string name, output longint write_time);
  real    word = 8.0 * media.read_step;
  longint access_end;

  wait_head(position - 0.01);
  fork
    begin
      apb.write(REG_CTRL, 32'(zone));
      access_end = $time;
    end
  join_none
  @(negedge clk);
  if (media.read_position > position + word + 0.01) begin
    fail($sformatf("%s: head at %0.3f, %0.3f wanted", name, media.read_position,
                   position + word));
  end
  tb.read_gate <= 1'b0;
  @(posedge clk);
  write_time = $time;
  @(negedge clk);
  if (access_end != write_time) begin
    fail($sformatf("%s: CTRL access phase ended %0d cycles after the gate fall", name,
                   (access_end - write_time) / CLOCK_PERIOD));
  end
endtask

// Plain gate of a new sector, placed as the interface asks. Returns the time
// of the edge that first sees it high.
task automatic left_gate(flw_tb_sector sector, output longint rise_time);
  wait_field(real'(sector.track_start));
  tb.frag_tag  <= sector.tag;
  tb.frag_lba  <= sector.lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  announced.push_back(sector.tag);
  @(posedge clk);
  rise_time = $time;
  wait_head(real'(sector.track_start + SECTOR_BITS) + 24.0);
  tb.read_gate <= 1'b0;
endtask

// A split sector S whose first fragment is read up to just past its data and
// whose wedge is read, and no continuation. The controller then reads a new
// sector N and a second one N2, `lead` cycles after the wedge, in `next_zone`
// for the zone cases (the head restarts there at the new rate) and further
// down the same track otherwise.
task automatic left_split_case(left_case_e kind, int zone, int next_zone);
  real          offset = (uniform() - 0.5) * 0.004;
  int           length = 8 * $urandom_range(4500, 200);
  real          after = 0.3 + 3.0 * uniform();
  int           lead = $urandom_range(LEFT_LEAD_MAX, LEFT_LEAD_MIN);
  int           read_zone = (kind == LEFT_ERASED) ? zone : next_zone;
  real          lead_bits = real'(lead) * zone_bits_per_cycle(read_zone) * (1.0 + offset);
  string        name;
  flw_tb_sector split;
  flw_tb_sector first;
  flw_tb_sector second;
  longint       wedge_end;
  longint       write_time = -1;
  longint       wedge_time;
  longint       rise_time;
  longint       unused_time;
  real          data_end;
  logic  [31:0] value;
  logic  [31:0] good;
  status_t      word;

  // Track and zone
  load_new_track(LOAD_LEAD_BITS + 3 * (SECTOR_BITS + FRAGMENT_GAP + LEFT_GAP_BITS)
                 + longint'(lead_bits) + 4000);
  load_begin(zone, PORTS_SNR_DB, offset);
  set_zone(zone, PRECOMP_RESET);
  current_zone = zone;
  writer.set_rate(zone, READY_ZONE);

  // S, then N and N2, after S's continuation on the same track or after
  // erased track where the head restarts
  split = place_sector('{length}, PORTS_SNR_DB, 0);
  wedge_end = media.wedge_start[$] + media.wedge_length[$];
  if (kind == LEFT_ERASED) begin
    longint fragment_end = split.track_start + split.fragment_bits_count(0);
    for (longint k = split.track_start; k < fragment_end; k++) begin
      media.magnetization[k] = -8'sd1;
      media.shift[k] = 0.0;
    end
    load_position = longint'($ceil(real'(wedge_end) + lead_bits));
    if (load_position < split.track_start + SECTOR_BITS + FRAGMENT_GAP + RESYNC_FIELD_BITS
                        + LOAD_GAP_BITS) begin
      load_position = split.track_start + SECTOR_BITS + FRAGMENT_GAP + RESYNC_FIELD_BITS
                    + LOAD_GAP_BITS;
    end
  end else begin
    load_position += longint'(lead_bits) + 1000;
  end
  first = place_sector('{}, PORTS_SNR_DB, LEFT_GAP_BITS);
  second = place_sector('{}, PORTS_SNR_DB, LEFT_GAP_BITS);
  case (kind)
    LEFT_ZONE_AT_FALL: name = $sformatf("zone %0d to %0d at the fall", zone, next_zone);
    LEFT_ZONE_LATER:   name = $sformatf("zone %0d to %0d after the wedge", zone, next_zone);
    default:           name = $sformatf("zone %0d, first fragment erased", zone);
  endcase
  $display("left split, %s: offset %0.4f%%, first fragment of %0d bits, gate falls %0.2f %s",
           name, 100.0 * offset, length, after, "bits after its data");
  apb.write(REG_STAT_CLEAR, 32'h1);

  // First fragment of S and its wedge
  data_end = real'(split.track_start + HEADER_BITS + length - 1);
  media.start_read(real'(split.track_start) - 500.0, zone_bits_per_cycle(zone));
  align_word(data_end + after);
  wait_field(real'(split.track_start));
  tb.frag_tag  <= split.tag;
  tb.frag_lba  <= split.lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= FRAG_LEN_W'(length);
  tb.read_gate <= 1'b1;
  announced.push_back(split.tag);
  if (kind == LEFT_ZONE_AT_FALL) begin
    fall_with_zone(data_end + after, next_zone, $sformatf("%s, tag %0d", name, split.tag),
                   write_time);
  end else begin
    fall_at(data_end + after, $sformatf("%s, tag %0d", name, split.tag));
  end
  gate_wedge_after(split, 0);
  wedge_time = $time;

  // N and N2, the head moved to the new zone for the zone cases
  if (kind != LEFT_ERASED) begin
    @(negedge clk);
    current_zone = next_zone;
    media.start_read(real'(first.track_start) - lead_bits, zone_bits_per_cycle(next_zone));
  end
  if (kind == LEFT_ZONE_LATER) begin
    wait_cycles($urandom_range(lead - 200, 20));
    apb.write(REG_CTRL, 32'(next_zone));
    write_time = $time;
  end
  left_gate(first, rise_time);
  left_gate(second, unused_time);
  media.reading = 1'b0;
  $display("left split, %s: new sector's gate %0d cycles after the servo gate fell", name,
           (rise_time - wedge_time) / CLOCK_PERIOD);
  if (write_time >= 0) begin
    $display("left split, %s: CTRL written %0d cycles before the new sector's gate", name,
             (rise_time - write_time) / CLOCK_PERIOD);
    if (rise_time - write_time < 20 * CLOCK_PERIOD) begin
      fail($sformatf("%s: gate within 20 edges of the zone write", name));
    end
  end

  // S alone is cut short, and N and N2 decode with no flag
  wait_delivered(announced.size());
  wait_cycles(4);
  if (kind == LEFT_ERASED) begin
    word = check_word(split.tag, {name, ", split sector"}, FLAG_NO_SYNC,
                      FLAG_ALL & ~FLAG_ITR_ERROR);
  end else begin
    word = check_word(split.tag, {name, ", split sector"}, FLAG_TRUNCATED);
  end
  if (word.result != RESULT_NO_DATA || packet_of_tag(split.tag) == null
      || packet_of_tag(split.tag).data.size() != 1) begin
    fail($sformatf("%s, split sector tag %0d: not a status-only packet", name, split.tag));
  end
  check_plain(first, {name, ", new sector"});
  check_plain(second, {name, ", second new sector"});

  check_register(REG_CNT_NO_DATA, 32'd1, {name, ": CNT_NO_DATA"});
  check_register(REG_CNT_FAILED, 32'd0, {name, ": CNT_FAILED"});
  apb.read(REG_CNT_CLEAN, value);
  apb.read(REG_CNT_CORRECTED, good);
  if (value + good != 32'd2) begin
    fail($sformatf("%s: %0d clean and %0d corrected, 2 good sectors expected", name, value, good));
  end
  if (kind != LEFT_ERASED) begin
    apb.read(REG_STATUS, value);
    if (value[0]) fail($sformatf("%s: STATUS.ITR_ERROR set", name));
  end
endtask

// Zone 0 to 7 with CTRL written at the fall, zone 7 to 0 with it written
// after the wedge, an erased first fragment in zones 7 and 0, and a zone
// change between two of zones 1 to 6 at either time.
// +left_rounds= adds rounds of random case and zones.
task automatic test_port_left_split();
  int rounds = 0;
  int middle;

  void'($value$plusargs("left_rounds=%d", rounds));
  case_setup(0, PORTS_SNR_DB, 0.0);
  left_split_case(LEFT_ZONE_AT_FALL, 0, 7);
  left_split_case(LEFT_ZONE_LATER, 7, 0);
  left_split_case(LEFT_ERASED, 7, 7);
  left_split_case(LEFT_ERASED, 0, 0);
  middle = $urandom_range(6, 1);
  left_split_case(left_case_e'($urandom_range(1)), middle, (middle + $urandom_range(4, 0)) % 6 + 1);
  for (int i = 0; i < rounds; i++) begin
    int zone = $urandom_range(7);
    left_split_case(left_case_e'($urandom_range(2)), zone, (zone + $urandom_range(7, 1)) % 8);
  end
  check_delivery_order();
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_ports_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_port_late_tag":    test_port_late_tag();
    "top_port_fall_margin": test_port_fall_margin();
    "top_port_wrong_cont":  test_port_wrong_cont();
    "top_port_itr_flag":    test_port_itr_flag();
    "top_port_servo_reset": test_port_servo_reset();
    "top_port_short_reset": test_port_short_reset();
    "top_port_left_split":  test_port_left_split();
    "top_port_ta_gap":      test_port_ta_gap();
    default:                found = 1'b0;
  endcase
endtask
