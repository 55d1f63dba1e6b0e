// =============================================================================
// flw_tb_tests_cases.svh : top-level tests of read-side special cases
// =============================================================================

localparam logic [11:0] REG_BANK_SWITCH = 12'h00C;
localparam logic [11:0] REG_STATUS = 12'h018;
localparam logic [11:0] REG_ZONE_CTRL = 12'h044;
localparam logic [11:0] REG_EQ_SHADOW = 12'h100;
localparam logic [11:0] REG_EQ_READBACK = 12'h110;
localparam logic [11:0] REG_LIMIT_SHADOW = 12'h1C0;
localparam logic [11:0] REG_LIMIT_ACTIVE = 12'h1C4;
localparam logic [11:0] REG_CNT_CLEAN = 12'h200;
localparam logic [11:0] REG_CNT_CORRECTED = 12'h204;
localparam logic [11:0] REG_CNT_FAILED = 12'h208;
localparam logic [11:0] REG_CNT_NO_DATA = 12'h20C;
localparam logic [11:0] REG_CNT_LOST = 12'h210;
localparam logic [11:0] REG_CNT_FORCED = 12'h214;
localparam logic [11:0] REG_LAST_MSE = 12'h220;
localparam logic [11:0] REG_LAST_ITERS = 12'h224;
localparam logic [11:0] REG_ITER_TOTAL = 12'h228;
localparam logic [11:0] REG_STAT_CLEAR = 12'h22C;
localparam logic [11:0] REG_SERVO_STATUS = 12'h320;

localparam int IRQ_DONE = 0;
localparam int IRQ_FAILED = 1;
localparam int IRQ_NO_SYNC = 2;
localparam int IRQ_OVERRUN = 3;
localparam int IRQ_LOST = 4;
localparam int IRQ_ITR = 6;
localparam int IRQ_SERVO = 7;
localparam int IRQ_TA = 8;
localparam int IRQ_FORCED = 9;
localparam int IRQ_BANK = 10;

localparam logic [11:0] STAT_COUNTERS[11] = '{
    12'h200, 12'h204, 12'h208, 12'h20C, 12'h210, 12'h214, 12'h218, 12'h21C, 12'h220, 12'h224,
    12'h228
};

localparam logic [31:0] CTRL_TA_EN = 32'h0000_0200;
localparam logic [31:0] LIMIT_RESET = 32'h001E_0A03;
localparam logic [31:0] EQ_RESET[4] = '{32'h0000_0000, 32'hF302_0000, 32'h0000_0E52, 32'h0000_0000};

// Flags of the status word, bits 14 to 23, as one vector
localparam logic [9:0] FLAG_SM1_MISSED = 10'h001;
localparam logic [9:0] FLAG_NO_SYNC = 10'h002;
localparam logic [9:0] FLAG_TRUNCATED = 10'h004;
localparam logic [9:0] FLAG_OVERRUN = 10'h008;
localparam logic [9:0] FLAG_FORCED = 10'h010;
localparam logic [9:0] FLAG_CYCLE_SLIP = 10'h020;
localparam logic [9:0] FLAG_TA = 10'h040;
localparam logic [9:0] FLAG_ITR_ERROR = 10'h080;
localparam logic [9:0] FLAG_SPLIT = 10'h100;
localparam logic [9:0] FLAG_LOST_BEFORE = 10'h200;
localparam logic [9:0] FLAG_ALL = 10'h3FF;

// Sectors announced by the read gate, in order
logic [TAG_W-1:0] announced[$];

// =============================================================================
// Read steps
// =============================================================================

// Next sector on the track, leaving room for the extra fragments of a split one
function automatic flw_tb_sector new_split_sector(int lengths[$]);
  flw_tb_sector sector = new_sector();
  sector.set_fragments(lengths);
  next_position += lengths.size() * (FRAGMENT_GAP + RESYNC_FIELD_BITS);
  if (next_position + SECTOR_PITCH >= TRACK_BITS) next_position = 64'd2000;
  return sector;
endfunction

task automatic wait_read_position(real position);
  while (media.read_position < position) @(posedge clk);
endtask

// One read-gate window from the first bit of a fragment to a track position
task automatic read_window(logic [TAG_W-1:0] tag, logic [LBA_W-1:0] lba, bit cont, int len,
                           real first, real stop);
  wait_field(first);
  tb.frag_tag   <= tag;
  tb.frag_lba   <= lba;
  tb.frag_cont  <= cont;
  tb.frag_len   <= FRAG_LEN_W'(len);
  tb.read_gate  <= 1'b1;
  if (!cont) announced.push_back(tag);
  @(posedge clk);
  wait_head(stop);
  tb.read_gate <= 1'b0;
  @(posedge clk);
endtask

localparam int NO_CUT = -1_000_000;

// Servo gate over the wedge in the gap after a fragment, from 1 to 12 servo
// bits before the servo preamble to past burst D
task automatic gate_wedge_after(flw_tb_sector sector, int index);
  longint wedge = wedge_position(sector, index);
  int     found = -1;
  real    servo_bit = real'(writer.rate_x7) / 28.0;
  real    preamble = real'(wedge) + servo_bit * real'(SERVO_LEAD_BITS);

  foreach (media.wedge_start[i]) if (media.wedge_start[i] == wedge) found = i;
  if (found < 0) begin
    fail($sformatf("tag %0d: no wedge at %0d", sector.tag, wedge));
    return;
  end
  wait_head(preamble - servo_bit * (1.0 + 11.0 * uniform()));
  tb.servo_gate <= 1'b1;
  wait_head(real'(wedge + media.wedge_length[found]) + 4.0);
  tb.servo_gate <= 1'b0;
endtask

// Reads every fragment of a sector with the servo gate over its wedges. A
// cut drops the gate at that data bit of the sector, negative inside the
// header, in the fragment that holds the bit or in the last one.
task automatic read_sector(flw_tb_sector sector, logic [LBA_W-1:0] lba, int cut = NO_CUT);
  for (int index = 0; index < sector.fragment_len.size(); index++) begin
    longint first = fragment_start(sector, index);
    int     data_first = sector.fragment_data_first(index);
    int     header = (index == 0) ? HEADER_BITS : RESYNC_FIELD_BITS;
    bit     last = index + 1 == sector.fragment_len.size();
    bit     cut_here = cut != NO_CUT
                       && (last || cut < data_first + sector.fragment_data_count(index));
    real    stop = real'(first + sector.fragment_bits_count(index)) + 24.0;

    if (cut_here) stop = real'(first + header + cut - data_first);
    read_window(sector.tag, lba, index != 0, sector.fragment_len[index], real'(first), stop);
    if (cut_here) break;
    if (!last) gate_wedge_after(sector, index);
  end
endtask

task automatic start_track_read(flw_tb_sector first, real offset);
  media.read_offset = offset;
  media.start_read(real'(first.track_start) - 500.0, zone_bits_per_cycle(current_zone));
endtask

task automatic read_all(flw_tb_sector sectors[$]);
  start_track_read(sectors[0], media.read_offset);
  foreach (sectors[i]) read_sector(sectors[i], sectors[i].lba);
  media.reading = 1'b0;
endtask

// Zone of the test, kept here because set_zone does not return it
int current_zone;

task automatic case_setup(int zone, real snr_db, real offset, logic [31:0] ctrl_extra = '0);
  flw_tb_probe_pkg::eq_check = 1'b1;
  set_read_channel(snr_db, offset);
  current_zone = zone;
  set_zone(zone, PRECOMP_RESET);
  if (ctrl_extra != '0) apb.write(REG_CTRL, 32'(zone) | ctrl_extra);
  writer.set_rate(zone, READY_ZONE);
  sink.ready_percent = 70;
endtask

// =============================================================================
// Media edits
// =============================================================================

// Overwrites track cells with ideal transitions
function automatic void media_overwrite(longint position, bits_t bits);
  foreach (bits[i]) begin
    media.magnetization[position+i] = bits[i] ? 8'sd1 : -8'sd1;
    media.shift[position+i] = 0.0;
  end
  media.shift[position+bits.size()] = 0.0;
endfunction

function automatic bits_t media_bits(longint position, int count);
  bits_t bits;
  for (int i = 0; i < count; i++) bits.push_back(media.magnetization[position+i] > 0);
  return bits;
endfunction

// Inserts one cell at a position and moves the rest of the sector one bit later
function automatic void media_insert_bit(longint position, longint end_position);
  for (longint k = end_position; k > position; k--) begin
    media.magnetization[k] = media.magnetization[k-1];
    media.shift[k] = media.shift[k-1];
  end
  media.shift[position] = 0.0;
  media.shift[position+1] = 0.0;
endfunction

localparam int SYNC_THRESHOLD = 2;
localparam int MARK_MARGIN = 2;

function automatic int mark_distance(bits_t bits, logic [15:0] mark, int e);
  int distance = 0;
  for (int i = 0; i < 16; i++) distance += (bits[e-15+i] != mark[15-i]);
  return distance;
endfunction

// The sync search of the specification over noiseless bits, windows ending
// at 15 to last_end: 1 for SM1, 2 for SM2, 0 for none, with the end bit in
// found_end. A window within the margin above the threshold gives -1,
// because a few bit errors could then change the outcome. Random data need
// a margin of zero, because 800 windows would almost never all clear it.
function automatic int first_mark(bits_t bits, int last_end, output int found_end,
                                  input int margin = MARK_MARGIN);
  found_end = -1;
  for (int e = 15; e <= last_end && e < bits.size(); e++) begin
    int d1 = mark_distance(bits, SM1_PATTERN, e);
    int d2 = mark_distance(bits, SM2_PATTERN, e);
    found_end = e;
    if (d1 <= SYNC_THRESHOLD) return 1;
    if (d2 <= SYNC_THRESHOLD) return 2;
    if (d1 <= SYNC_THRESHOLD + margin || d2 <= SYNC_THRESHOLD + margin) return -1;
  end
  found_end = -1;
  return 0;
endfunction

// Data that cannot be mistaken for a mark near the start of the search once
// both marks are overwritten by the tone, so that the sector without marks
// has exactly one outcome
function automatic void draw_without_marks(flw_tb_sector sector, int search_end);
  bits_t tone;
  bits_t bits;
  int    found_end;

  push_tone(tone, SM_BITS);
  do begin
    foreach (sector.payload[i]) sector.payload[i] = 8'($urandom);
    sector.encode();
    bits = sector.expected_bits(0);
    foreach (tone[i]) begin
      bits[PREAMBLE_BITS+i] = tone[i];
      bits[PREAMBLE_BITS+SM_BITS+GAP_BITS+i] = tone[i];
    end
  end while (first_mark(
      bits, search_end, found_end, 0
  ) != 0);
endfunction

// =============================================================================
// Packet checks
// =============================================================================

// Latest packet of a tag
function automatic flw_tb_read_packet packet_of_tag(logic [TAG_W-1:0] tag);
  for (int i = sink.packets.size() - 1; i >= 0; i--) begin
    if (sink.packets[i].tag == tag) return sink.packets[i];
  end
  return null;
endfunction

function automatic string status_text(status_t word);
  return $sformatf(
      "result %0d crc_ok %0d syndrome_zero %0d iterations %0d passes %0d flags %03h erasure %0d+%0d",
      word.result,
      word.crc_ok,
      word.syndrome_zero,
      word.iterations,
      word.passes,
      {
        word.lost_before,
        word.split,
        word.itr_error,
        word.ta,
        word.cycle_slip,
        word.forced,
        word.overrun,
        word.truncated,
        word.no_sync,
        word.sm1_missed
      },
      word.erase_start,
      word.erase_len);
endfunction

function automatic bit payload_matches(flw_tb_read_packet packet, flw_tb_sector sector);
  if (packet.data.size() != SECTOR_BEATS) return 1'b0;
  for (int beat = 0; beat < SECTOR_BEATS; beat++) begin
    logic [31:0] word;
    for (int b = 0; b < 4; b++) word[8*b+:8] = sector.payload[4*beat+b];
    if (packet.data[beat] != word) return 1'b0;
  end
  return 1'b1;
endfunction

// Delivered as a data packet, clean or corrected, with the written payload
function automatic status_t expect_good(flw_tb_sector sector, string what);
  flw_tb_read_packet packet = packet_of_tag(sector.tag);
  status_t           word;
  string             name = $sformatf("%s tag %0d", what, sector.tag);

  if (packet == null) begin
    fail($sformatf("%s: not delivered", name));
    return '0;
  end
  word = status_t'(packet.status);
  $display("%s: %s", name, status_text(word));
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
    fail($sformatf("%s: not decoded, %s", name, status_text(word)));
  end else if (!word.crc_ok || !word.syndrome_zero) begin
    fail($sformatf("%s: good result without crc_ok and syndrome_zero", name));
  end
  if (packet.data.size() != SECTOR_BEATS) begin
    fail($sformatf("%s: %0d beats", name, packet.data.size()));
  end else if (word.result != RESULT_FAILED && !payload_matches(packet, sector)) begin
    fail($sformatf("%s: payload differs from the written one", name));
  end
  return word;
endfunction

// Delivered as one status-only beat
function automatic status_t expect_status_only(logic [TAG_W-1:0] tag, string what);
  flw_tb_read_packet packet = packet_of_tag(tag);
  status_t           word;
  string             name = $sformatf("%s tag %0d", what, tag);

  if (packet == null) begin
    fail($sformatf("%s: not delivered", name));
    return '0;
  end
  word = status_t'(packet.status);
  $display("%s: %s", name, status_text(word));
  if (packet.data.size() != 1 || packet.data[0] != '0) begin
    fail($sformatf("%s: status-only packet of %0d beats", name, packet.data.size()));
  end
  if (word.result != RESULT_NO_DATA) begin
    fail($sformatf("%s: result %0d, no data expected", name, word.result));
  end
  return word;
endfunction

// Every announced sector delivered once and in order, and no other packet
function automatic void check_delivery_order();
  if (sink.packets.size() != announced.size()) begin
    fail($sformatf("%0d packets delivered for %0d announced sectors", sink.packets.size(),
                   announced.size()));
  end
  foreach (sink.packets[i]) begin
    if (i < announced.size() && sink.packets[i].tag != announced[i]) begin
      fail($sformatf("packet %0d has tag %0d, sector %0d was announced", i, sink.packets[i].tag,
                     announced[i]));
    end
  end
  if (sink.errors != 0) fail($sformatf("%0d read stream protocol errors", sink.errors));
endfunction

task automatic wait_delivered(int count);
  wait_read_packets(count, 400_000);
  if (sink.packets.size() < count) begin
    fail($sformatf("%0d of %0d packets delivered", sink.packets.size(), count));
  end
endtask

task automatic read_register(logic [11:0] address, output logic [31:0] value);
  apb.read(address, value);
endtask

task automatic check_register(logic [11:0] address, logic [31:0] expected_value, string name);
  logic [31:0] value;
  apb.read(address, value);
  if (value != expected_value) begin
    fail($sformatf("%s %08h, expected %08h", name, value, expected_value));
  end
endtask

// Interrupt cause: set in IRQ_STATUS, drives o_irq only while enabled,
// cleared by writing one
task automatic check_irq_cause(int cause, string name);
  logic [31:0] value;
  apb.write(REG_IRQ_ENABLE, '0);
  apb.read(REG_IRQ_STATUS, value);
  if (!value[cause]) fail($sformatf("IRQ_STATUS %08h without %s", value, name));
  wait_cycles(2);
  if (tb.irq !== 1'b0) fail($sformatf("o_irq high with every cause masked (%s pending)", name));
  apb.write(REG_IRQ_ENABLE, 32'(1) << cause);
  wait_cycles(2);
  if (value[cause] && tb.irq !== 1'b1) fail($sformatf("o_irq low with %s set and enabled", name));
  apb.write(REG_IRQ_STATUS, 32'(1) << cause);
  apb.read(REG_IRQ_STATUS, value);
  if (value[cause]) fail($sformatf("IRQ_STATUS.%s not cleared by writing one", name));
  wait_cycles(2);
  if (tb.irq !== 1'b0) fail($sformatf("o_irq high after %s was cleared", name));
  apb.write(REG_IRQ_ENABLE, '0);
endtask

// =============================================================================
// Tests
// =============================================================================

// First sync mark corrupted, then missed, then both marks missed
task automatic test_case_sync();
  flw_tb_sector sectors[$];
  flw_tb_sector normal;
  flw_tb_sector corrupted;
  flw_tb_sector missed;
  flw_tb_sector neither;
  flw_tb_sector after;
  bits_t        tone;
  status_t      word;
  int           sm1_at = PREAMBLE_BITS;
  int           sm2_at = PREAMBLE_BITS + SM_BITS + GAP_BITS;

  // The search runs 40 words past the gate; the check reaches further
  localparam int SEARCH_END = HEADER_BITS + 400;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002);
  apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_NO_SYNC));
  for (int i = 0; i < 5; i++) sectors.push_back(new_sector());
  normal    = sectors[0];
  corrupted = sectors[1];
  missed    = sectors[2];
  neither   = sectors[3];
  after     = sectors[4];

  push_tone(tone, SM_BITS);

  draw_without_marks(neither, SEARCH_END);

  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  // SM1 with five random bits flipped, beyond the threshold and its margin,
  // and chosen so that SM2 is the first mark the search finds
  begin
    bits_t original = media_bits(corrupted.track_start + sm1_at, SM_BITS);
    bits_t bits;
    int    found_end;
    int    mark;
    do begin
      int flipped[$];
      bits = original;
      while (flipped.size() < 5) begin
        int b = $urandom_range(SM_BITS - 1);
        if (!(b inside {flipped})) flipped.push_back(b);
      end
      foreach (flipped[i]) bits[flipped[i]] = !bits[flipped[i]];
      media_overwrite(corrupted.track_start + sm1_at, bits);
      mark = first_mark(media_bits(corrupted.track_start, HEADER_BITS), HEADER_BITS - 1,
                        found_end);
    end while (mark != 2 || found_end != sm2_at + SM_BITS - 1);
  end

  // SM1 replaced by the preamble tone, and both marks for the next sector
  media_overwrite(missed.track_start + sm1_at, tone);
  media_overwrite(neither.track_start + sm1_at, tone);
  media_overwrite(neither.track_start + sm2_at, tone);
  begin
    int found_end;
    if (first_mark(media_bits(normal.track_start, HEADER_BITS), HEADER_BITS - 1, found_end) != 1
        || found_end != sm1_at + SM_BITS - 1) begin
      fail("the search over the written header does not give SM1");
    end
    if (first_mark(media_bits(missed.track_start, HEADER_BITS), HEADER_BITS - 1, found_end) != 2
        || found_end != sm2_at + SM_BITS - 1) begin
      fail("the search over the header without SM1 does not give SM2");
    end
  end

  read_all(sectors);
  wait_delivered(sectors.size());
  check_delivery_order();

  word = expect_good(normal, "both marks");
  if (word.sm1_missed || word.no_sync) fail("sector with both marks reports a missed mark");
  word = expect_good(corrupted, "SM1 corrupted");
  if (!word.sm1_missed) fail("sector with SM1 corrupted lacks sm1_missed");
  word = expect_good(missed, "SM1 missed");
  if (!word.sm1_missed) fail("sector with SM1 missed lacks sm1_missed");
  word = expect_status_only(neither.tag, "both marks missed");
  if (!word.no_sync) fail("sector without marks lacks no_sync");
  if (word.sm1_missed) fail("sector without marks reports sm1_missed");
  word = expect_good(after, "sector after the one without marks");

  check_register(REG_CNT_NO_DATA, 32'd1, "CNT_NO_DATA");
  check_irq_cause(IRQ_NO_SYNC, "NO_SYNC");
endtask

// Thermal-asperity pop mid-sector of either sign, and a one-bit slip
task automatic test_case_ta(real sign = 1.0);
  flw_tb_sector sectors[$];
  flw_tb_sector popped;
  flw_tb_sector slipped;
  status_t      word;
  int           pop_bit = 18_000 + $urandom_range(4000) - 2000;
  real          decay = 300.0 + real'($urandom_range(300));
  real          amplitude = sign * (4.0 + uniform());
  int           slip_bit = $urandom_range(30_000, 6000);
  longint       ta_rises;
  longint       ta_cycles;
  longint       hold_cycles;
  longint       vga_steps;

  case_setup($urandom_range(5), 24.0, (uniform() - 0.5) * 0.002, CTRL_TA_EN);
  for (int i = 0; i < 4; i++) sectors.push_back(new_sector());
  popped  = sectors[1];
  slipped = sectors[2];
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  media.add_ta(real'(popped.track_start + HEADER_BITS + pop_bit), amplitude, decay);
  media_insert_bit(slipped.track_start + HEADER_BITS + slip_bit,
                   slipped.track_start + SECTOR_BITS + 8);
  $display("pop at data bit %0d, amplitude %0.2f, decay %0.0f bits; slip at data bit %0d",
           pop_bit, amplitude, decay, slip_bit);

  afe.clipped = 0;

  // Flag and hold counts over the read gate of the sector with the pop
  start_track_read(sectors[0], media.read_offset);
  foreach (sectors[i]) begin
    if (sectors[i] == popped) flw_tb_probe_pkg::clear_counts();
    read_sector(sectors[i], sectors[i].lba);
    if (sectors[i] == popped) begin
      ta_rises = flw_tb_probe_pkg::fe_ta_rises;
      ta_cycles = flw_tb_probe_pkg::fe_ta_cycles;
      hold_cycles = flw_tb_probe_pkg::itr_hold_cycles;
      vga_steps = flw_tb_probe_pkg::fe_vga_steps_in_ta;
    end
  end
  media.reading = 1'b0;
  $display("%0d ADC samples clipped, VGA gain %0.1f dB", afe.clipped, afe.gain_db);
  wait_delivered(sectors.size());
  check_delivery_order();

  // Pop: flag, erasure span over the pop, decoded
  word = expect_good(popped, "TA pop");
  if (!word.ta) fail("sector with a TA pop lacks the ta flag");
  if (word.erase_len == 0) begin
    fail("sector with a TA pop has no erasure span");
  end else if (int'(word.erase_start) > pop_bit
               || int'(word.erase_start) + int'(word.erase_len) < pop_bit + int'(decay)) begin
    fail($sformatf(
         "erasure span %0d+%0d does not cover the pop at %0d to %0d",
         word.erase_start,
         word.erase_len,
         pop_bit,
         pop_bit + int'(decay)
         ));
  end

  // Slip: postamble one bit late
  begin
    flw_tb_read_packet packet = packet_of_tag(slipped.tag);
    if (packet != null) begin
      word = status_t'(packet.status);
      $display("one-bit slip tag %0d: %s", slipped.tag, status_text(word));
      if (!word.cycle_slip) fail("sector with a one-bit slip lacks cycle_slip");
      if (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED) begin
        fail("sector with a one-bit slip delivered as good");
      end
    end else begin
      fail("sector with a one-bit slip not delivered");
    end
  end

  foreach (sectors[i]) begin
    if (sectors[i] != popped && sectors[i] != slipped) begin
      word = expect_good(sectors[i], "sector without a pop");
      if (word.ta || word.erase_len != 0) fail("sector without a pop has an erasure span");
    end
  end

  // Gain held over the flag, and the timing loop held as long as the flag lasted
  $display("TA flag: %0d rises, %0d cycles; timing hold %0d cycles", ta_rises, ta_cycles,
           hold_cycles);
  if (ta_rises != 1) fail($sformatf("TA flag rose %0d times for one pop", ta_rises));
  if (vga_steps != 0) fail($sformatf("VGA code moved %0d times under the TA flag", vga_steps));
  // The hold follows the flag by a few cycles, which shows when the flag is
  // still high as the gate falls
  if (hold_cycles > ta_cycles || hold_cycles + 4 < ta_cycles) begin
    fail("timing hold cycles differ from the TA flag cycles");
  end
  check_irq_cause(IRQ_TA, "TA");
endtask

// Sectors split by a servo wedge at the top zone and the largest offset
task automatic test_case_split();
  flw_tb_sector sectors[$];
  real          offset = ($urandom_range(1) != 0) ? 0.002 : -0.002;
  status_t      word;

  case_setup(7, 24.0, offset);
  flw_tb_probe_pkg::clear_counts();
  sectors.push_back(new_sector());
  sectors.push_back(new_split_sector('{8 * $urandom_range(4000, 100)}));
  sectors.push_back(new_split_sector('{8 * $urandom_range(1500, 100), 8 * $urandom_range(1500, 100)}));
  sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  $display("offset %0.4f, fragments %p and %p", offset, sectors[1].fragment_len,
           sectors[2].fragment_len);

  read_all(sectors);
  wait_delivered(sectors.size());
  check_delivery_order();

  foreach (sectors[i]) begin
    word = expect_good(sectors[i], sectors[i].split ? "split sector" : "whole sector");
    if (word.split != sectors[i].split) begin
      fail($sformatf("tag %0d: split %0d, written in %0d fragments", sectors[i].tag, word.split,
                     sectors[i].fragment_len.size()));
    end
  end

  // Gain held over each wedge
  if (flw_tb_probe_pkg::fe_hold_mode_cycles == 0) fail("no hold between fragments");
  if (flw_tb_probe_pkg::fe_vga_steps_in_hold != 0) begin
    fail($sformatf("VGA code moved %0d times in a hold", flw_tb_probe_pkg::fe_vga_steps_in_hold));
  end
endtask

// Read gate dropped with sectors still in process, inside a data field and
// before the marks
task automatic test_case_gate();
  flw_tb_sector sectors[$];
  flw_tb_sector held[$];
  flw_tb_sector rest[$];
  logic [31:0]  value;
  status_t      word;
  int           cut = $urandom_range(34_000, 1000);

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002);
  for (int i = 0; i < 6; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  held = sectors[0:2];
  rest = sectors[3:5];

  // Three sectors read with the output stalled, so that all three are still
  // in process when the gate falls for the last time
  sink.ready_percent = 0;
  read_all(held);
  wait_cycles(200);
  apb.read(REG_STATUS, value);
  if (value[7:4] != 4'd3) fail($sformatf("queue depth %0d with three sectors held", value[7:4]));
  if (sink.packets.size() != 0) fail("packet delivered with TREADY low");
  sink.ready_percent = 70;
  wait_delivered(3);

  // Gate falls at data bit `cut`, then a gate over the preamble only
  start_track_read(rest[0], media.read_offset);
  read_sector(rest[0], rest[0].lba, cut);
  read_sector(rest[1], rest[1].lba, -int'(HEADER_BITS) + 100);
  read_sector(rest[2], rest[2].lba);
  media.reading = 1'b0;
  wait_delivered(6);
  check_delivery_order();

  foreach (held[i]) void'(expect_good(held[i], "sector in process at the gate fall"));
  word = expect_status_only(rest[0].tag, $sformatf("gate fall at data bit %0d", cut));
  if (!word.truncated) fail("sector cut inside its data field lacks truncated");
  if (word.cycle_slip || word.crc_ok || word.syndrome_zero || word.iterations != 0
      || word.passes != 0 || word.changed != 0) begin
    fail("truncated sector reports decoding fields");
  end
  word = expect_status_only(rest[1].tag, "gate fall in the preamble");
  if (!word.no_sync) fail("sector cut before its marks lacks no_sync");
  if (word.truncated) fail("sector cut before its marks reports truncated");
  void'(expect_good(rest[2], "sector after the cut ones"));
endtask

// Waits for the equalizer's next data-field strobe
task automatic wait_mse_strobe(inout longint strobes);
  int waited = 0;
  while (flw_tb_probe_pkg::eq_mse_strobes == strobes && waited < 20_000) begin
    @(posedge clk);
    waited++;
  end
  if (flw_tb_probe_pkg::eq_mse_strobes == strobes) fail("no squared-error strobe of flw_eq");
  strobes = flw_tb_probe_pkg::eq_mse_strobes;
  wait_cycles(4);
endtask

// Bank switch requested in the middle of a data field
task automatic test_case_bank();
  flw_tb_sector         sectors                              [$];
  logic          [31:0] half_taps                            [4];
  logic          [31:0] limits = 32'h0001_0101;  // one pass, one iteration
  logic          [31:0] value;
  longint unsigned      mse                                  [3];
  longint               strobes = flw_tb_probe_pkg::eq_mse_strobes;
  status_t              word;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002);
  apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_BANK));
  flw_tb_probe_pkg::clear_counts();
  for (int i = 0; i < 3; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  // Taps at half their size, so that the equalized samples fall short of
  // the target and the squared error grows
  foreach (half_taps[i]) begin
    for (int t = 0; t < 4; t++) half_taps[i][8*t+:8] = 8'(signed'(EQ_RESET[i][8*t+:8]) >>> 1);
  end

  start_track_read(sectors[0], media.read_offset);
  fork
    read_sector(sectors[0], sectors[0].lba);
    begin
      wait_read_position(real'(sectors[0].track_start + HEADER_BITS + 12_000));
      foreach (half_taps[i]) apb.write(REG_EQ_SHADOW + 12'(4 * i), half_taps[i]);
      apb.write(REG_LIMIT_SHADOW, limits);
      apb.write(REG_BANK_SWITCH, 32'h9);
      apb.read(REG_BANK_SWITCH, value);
      if (value[3:0] != 4'h9) fail($sformatf("BANK_SWITCH %08h while the switch is pending", value));
      for (int i = 0; i < 4; i++) check_register(REG_EQ_READBACK + 12'(4 * i), EQ_RESET[i],
                                                 "EQ_ACTIVE before the boundary");
      check_register(REG_LIMIT_ACTIVE, LIMIT_RESET, "LIMIT_ACTIVE before the boundary");
      if (tb.irq !== 1'b0) fail("IRQ.BANK before the boundary");
    end
  join
  wait_mse_strobe(strobes);
  read_register(REG_LAST_MSE, value);
  mse[0] = value;

  // Second sector under the new sets, then the old sets back for the third
  fork
    read_sector(sectors[1], sectors[1].lba);
    begin
      wait_read_position(real'(sectors[1].track_start + HEADER_BITS + 1000));
      apb.read(REG_BANK_SWITCH, value);
      if (value[3:0] != 4'h0) fail($sformatf("BANK_SWITCH %08h after the boundary", value));
      for (int i = 0; i < 4; i++) check_register(REG_EQ_READBACK + 12'(4 * i), half_taps[i],
                                                 "EQ_ACTIVE after the boundary");
      check_register(REG_LIMIT_ACTIVE, limits, "LIMIT_ACTIVE after the boundary");
      foreach (EQ_RESET[i]) apb.write(REG_EQ_SHADOW + 12'(4 * i), EQ_RESET[i]);
      apb.write(REG_LIMIT_SHADOW, LIMIT_RESET);
      apb.write(REG_BANK_SWITCH, 32'h9);
    end
  join
  wait_mse_strobe(strobes);
  read_register(REG_LAST_MSE, value);
  mse[1] = value;
  read_sector(sectors[2], sectors[2].lba);
  media.reading = 1'b0;
  wait_mse_strobe(strobes);
  read_register(REG_LAST_MSE, value);
  mse[2] = value;
  wait_delivered(3);
  check_delivery_order();
  $display("LAST_MSE %0d, %0d, %0d", mse[0], mse[1], mse[2]);

  // Old sets for the sector in progress, new ones for the next
  word = expect_good(sectors[0], "sector with the switch requested mid-field");
  if (word.passes > 3 || word.iterations > 30) fail("old limits exceeded");
  begin
    flw_tb_read_packet packet = packet_of_tag(sectors[1].tag);
    if (packet != null) begin
      word = status_t'(packet.status);
      $display("sector under the new sets tag %0d: %s", sectors[1].tag, status_text(word));
      if (word.result != RESULT_NO_DATA && (word.passes != 1 || word.iterations > 1)) begin
        fail($sformatf("sector under the new limits used %0d passes and %0d iterations",
                       word.passes, word.iterations));
      end
    end
  end
  if (mse[1] <= mse[0]) begin
    fail($sformatf("LAST_MSE %0d with half taps, %0d before: new taps not applied", mse[1],
                   mse[0]));
  end
  if (mse[2] >= mse[1]) fail("taps not restored at the third sector");
  word = expect_good(sectors[2], "sector after the sets were restored");
  check_irq_cause(IRQ_BANK, "BANK");
endtask

// Reset while sectors are read and decoded and a sector is written, then
// both gates, a write beat, read-stream ready and an APB access in the first
// cycle after it
task automatic test_case_reset();
  flw_tb_sector  sectors    [$];
  flw_tb_sector  after_read;
  flw_tb_sector  interrupted;
  flw_tb_sector  after_write;
  flw_tb_packet  packet;
  flw_tb_capture capture;
  flw_tb_status  seen;
  logic          [31:0] value;
  bit            slverr;
  int            delivered;
  int            reset_bit = $urandom_range(30_000, 2000);
  real           start;

  // Zone 0 and reset register values, because the reset restores them
  case_setup(0, 24.0, (uniform() - 0.5) * 0.002);
  for (int i = 0; i < 4; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  after_read  = sectors[3];
  interrupted = new_sector();

  // Both gates rise in one cycle and share the descriptor, so the sector
  // written after the reset carries the tag and LBA of the sector read then
  after_write = new(after_read.tag, after_read.lba);
  after_write.track_start = next_position;
  next_position += SECTOR_PITCH;

  // Sectors 0 and 1 in process, sector 2 in capture, a sector on the write bus
  sink.ready_percent = 30;
  start_track_read(sectors[0], media.read_offset);
  read_sector(sectors[0], sectors[0].lba);
  read_sector(sectors[1], sectors[1].lba);
  packet = queue_packet(interrupted);
  interrupted.encode();
  raise_write_gate(interrupted.tag, interrupted.lba, 1'b0, 0, interrupted.track_start);
  wait_field(real'(sectors[2].track_start));
  tb.frag_tag  <= sectors[2].tag;
  tb.frag_lba  <= sectors[2].lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  announced.push_back(sectors[2].tag);
  wait_read_position(real'(sectors[2].track_start) + real'(HEADER_BITS + reset_bit));
  tb.rst_n      <= 1'b0;
  tb.write_gate <= 1'b0;
  tb.read_gate  <= 1'b0;
  @(posedge clk);
  delivered = sink.packets.size();
  $display("reset at data bit %0d of tag %0d, %0d packets delivered, %0d write beats taken",
           reset_bit, sectors[2].tag, delivered, packet.accepted);

  // Only packets completed before the reset, then the sector read after it
  begin
    logic [TAG_W-1:0] kept[$];
    for (int i = 0; i < delivered; i++) kept.push_back(announced[i]);
    announced = kept;
  end
  // The host abandons the rest of the interrupted packet
  if (source.active == packet) begin
    source.active = null;
    tb.wr_tvalid <= 1'b0;
    tb.wr_tlast  <= 1'b0;
  end
  void'(queue_packet(after_write));
  after_write.encode();
  expect_status(after_write.tag, WST_OK);

  // Released one cycle before the gate, which is placed as for any preamble
  start = real'(after_read.track_start) - 4.0 + uniform() * (8.0 - 8.0 * media.read_step);
  wait_head(start - 8.0 * media.read_step);
  tb.rst_n <= 1'b1;
  sink.ready_percent = 100;
  fork
    begin
      apb.access(1'b0, REG_ID, '0, 4'h0, value, slverr);
      if (value != 32'h464C5752 || slverr) fail($sformatf("ID %08h after reset", value));
    end
  join_none
  @(negedge clk);
  writer.pending_position = after_write.track_start;
  tb.frag_tag   <= after_read.tag;
  tb.frag_lba   <= after_read.lba;
  tb.frag_cont  <= 1'b0;
  tb.frag_len   <= '0;
  tb.read_gate  <= 1'b1;
  tb.write_gate <= 1'b1;
  announced.push_back(after_read.tag);
  @(posedge clk);
  capture = writer.captures[$];
  wait_read_position(real'(after_read.track_start + SECTOR_BITS) + 24.0);
  tb.read_gate <= 1'b0;
  media.reading = 1'b0;
  while (capture.bits.size() < SECTOR_BITS && cycle < watchdog_cycles - 10) @(posedge clk);
  lower_write_gate();
  check_capture(after_write, 0, capture, 1'b0);
  wait_status(after_write.tag, seen);
  wait_delivered(announced.size());
  check_delivery_order();
  for (int i = 0; i < delivered; i++) void'(expect_good(sectors[i], "sector delivered before reset"));
  void'(expect_good(after_read, "sector read from the first cycle after reset"));

  // The sector written across the reset is read back
  sectors = '{after_write};
  read_all(sectors);
  wait_delivered(announced.size());
  check_delivery_order();
  void'(expect_good(after_write, "sector written from the first cycle after reset"));
endtask

// Frequency offset beyond the tracking range
task automatic test_case_offset();
  flw_tb_sector sectors[$];
  real          offset = ($urandom_range(1) != 0) ? 0.01 : -0.01;

  case_setup(0, 24.0, offset);
  for (int i = 0; i < 3; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  read_all(sectors);
  wait_delivered(sectors.size());
  check_delivery_order();

  foreach (sectors[i]) begin
    flw_tb_read_packet packet = packet_of_tag(sectors[i].tag);
    status_t           word;
    if (packet == null) continue;
    word = status_t'(packet.status);
    $display("offset %0.3f tag %0d: %s", offset, sectors[i].tag, status_text(word));
    if (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED) begin
      if (!payload_matches(packet, sectors[i])) begin
        fail($sformatf("tag %0d delivered as good with wrong data at offset %0.3f",
                       sectors[i].tag, offset));
      end
    end
  end
endtask

// Sectors read 2% off frequency in each direction, in zone 0, where the loop
// range is 0.78%, so the needed frequency word lies about 2.5 times as far off
// as the clamp allows. The error is raised by a tracking update that crosses
// the clamp, which no offset forces in a given sector, so the error must fire
// at least once in the run and its reporting is checked after every sector.
// The sticky error is cleared before each sector, so that a range error in any
// sector raises IRQ.ITR.
task automatic test_case_range();
  localparam int  PER_SIGN = 3;
  localparam real OFFSET   = 0.02;
  flw_tb_sector   sectors[$];
  real            offsets[2] = '{OFFSET, -OFFSET};
  int             fired[2] = '{0, 0};

  case_setup(0, 24.0, 0.0);
  for (int i = 0; i < 2 * PER_SIGN; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  foreach (sectors[i]) begin
    int                sign = i / PER_SIGN;
    flw_tb_read_packet packet;
    status_t           word;
    logic       [31:0] status_value;
    logic       [31:0] irq;
    logic       [31:0] mse;
    string             name = $sformatf("offset %0.3f tag %0d", offsets[sign], sectors[i].tag);

    apb.write(REG_STAT_CLEAR, 32'h1);
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ITR);
    apb.read(REG_IRQ_STATUS, irq);
    if (irq[IRQ_ITR]) fail($sformatf("%s: IRQ.ITR not cleared before the read", name));
    media.read_offset = offsets[sign];
    read_alone(sectors[i], mse);
    packet = packet_of_tag(sectors[i].tag);
    if (packet == null) continue;
    word = status_t'(packet.status);
    apb.read(REG_STATUS, status_value);
    apb.read(REG_IRQ_STATUS, irq);
    $display("%s: %s, STATUS %08h, IRQ_STATUS %08h", name, status_text(word), status_value, irq);

    // Never good with wrong data
    if ((word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED)
        && !payload_matches(packet, sectors[i])) begin
      fail($sformatf("%s: delivered as good with wrong data", name));
    end

    // Sector flag, sticky error and interrupt agree
    if (word.itr_error && !status_value[0]) begin
      fail($sformatf("%s: itr_error in the status but STATUS.ITR_ERROR clear", name));
    end
    if (status_value[0] != irq[IRQ_ITR]) begin
      fail($sformatf("%s: STATUS.ITR_ERROR %0d but IRQ_STATUS.ITR %0d", name, status_value[0],
                     irq[IRQ_ITR]));
    end
    if (status_value[0]) begin
      fired[sign]++;
      check_irq_cause(IRQ_ITR, "ITR");
      flw_tb_probe_pkg::itr_clears_held = 0;
      apb.write(REG_STAT_CLEAR, 32'h1);
      apb.read(REG_STATUS, status_value);
      if (status_value[0]) begin
        int tries = 0;
        fail($sformatf("%s: STATUS.ITR_ERROR not cleared by STAT_CLEAR, o_error of flw_itr %s",
                       name, (flw_tb_probe_pkg::itr_clears_held != 0)
                       ? "still high after its clear" : "cleared"));
        // How long the error outlasts the sector, for the report
        while (status_value[0] && tries < 400) begin
          wait_cycles(100);
          apb.write(REG_STAT_CLEAR, 32'h1);
          apb.read(REG_STATUS, status_value);
          tries++;
        end
        $display("%s: STATUS.ITR_ERROR cleared by STAT_CLEAR %0d cycles later", name, 100 * tries);
      end
      apb.read(REG_IRQ_STATUS, irq);
      if (irq[IRQ_ITR]) fail($sformatf("%s: IRQ.ITR set again by STAT_CLEAR", name));
    end
  end
  check_delivery_order();
  $display("range error in %0d of %0d sectors at %0.3f and %0d of %0d at %0.3f", fired[0],
           PER_SIGN, offsets[0], fired[1], PER_SIGN, offsets[1]);
  if (fired[0] + fired[1] == 0) begin
    fail("no range error at either offset, so IRQ.ITR was not exercised");
  end
endtask

// Gates over a short stretch of the track, announcing sectors with no marks
task automatic short_gates(int count, logic [TAG_W-1:0] first_tag);
  for (int i = 0; i < count; i++) begin
    tb.frag_tag  <= first_tag + 8'(i);
    tb.frag_lba  <= LBA_W'(i);
    tb.frag_cont <= 1'b0;
    tb.frag_len  <= '0;
    tb.read_gate <= 1'b1;
    announced.push_back(first_tag + 8'(i));
    wait_cycles(12);
    tb.read_gate <= 1'b0;
    wait_cycles(80);
  end
endtask

// Counters, last-sector statistics and interrupt causes against the
// delivered status words
task automatic test_case_stats();
  flw_tb_sector      sectors[$];
  flw_tb_sector      popped;
  flw_tb_sector      wrong;
  flw_tb_sector      short_one;
  logic [LBA_W-1:0]  read_lba[$];
  logic [31:0]       value;
  int                tally[4];
  int                iterations;
  status_t           word;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002, CTRL_TA_EN);
  flw_tb_probe_pkg::clear_counts();
  sectors.push_back(new_sector());
  sectors.push_back(new_split_sector('{8 * $urandom_range(4000, 100)}));
  sectors.push_back(new_sector());
  sectors.push_back(new_sector());
  popped = sectors[2];
  wrong  = sectors[3];
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  media.add_ta(real'(popped.track_start + HEADER_BITS + 20_000), 4.5, 400.0);

  // A short packet for the write cause
  short_one = new_sector();
  void'(queue_packet(short_one, 600));
  write_sector(short_one, WST_SHORT, 4 * 600);

  // A bank switch with unchanged values, applied while the gate is low
  apb.write(REG_BANK_SWITCH, 32'hF);
  wait_cycles(20);
  check_register(REG_BANK_SWITCH, 32'h0, "BANK_SWITCH with the gate low");

  // Read-back with one wrong LBA, then a gate with no marks
  foreach (sectors[i]) read_lba.push_back(sectors[i].lba);
  read_lba[3] ^= 48'h10;
  start_track_read(sectors[0], media.read_offset);
  foreach (sectors[i]) read_sector(sectors[i], read_lba[i]);
  media.reading = 1'b0;

  // The front end drains before the gate, because the decisions on noise
  // over blank track are random and can match a mark within the threshold
  wait_cycles(100);
  short_gates(1, 8'hE0);
  wait_delivered(announced.size());
  check_delivery_order();

  void'(expect_good(sectors[0], "first sector"));
  word = expect_good(sectors[1], "split sector");
  if (!word.split) fail("split sector lacks split");
  word = expect_good(popped, "sector with a TA pop");
  if (!word.ta) fail("sector with a TA pop lacks ta");
  begin
    flw_tb_read_packet packet = packet_of_tag(wrong.tag);
    // The CRC seeded with the wrong LBA must fail the sector whatever the
    // decoder found; a status-only packet never reached the CRC check
    if (packet == null) begin
      fail("sector with a wrong LBA not delivered");
    end else begin
      word = status_t'(packet.status);
      $display("sector with a wrong LBA tag %0d: %s, %0d beats", wrong.tag, status_text(word),
               packet.data.size());
      if (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED || word.crc_ok) begin
        fail("sector with a wrong LBA delivered good");
      end else if (packet.data.size() != SECTOR_BEATS) begin
        fail("sector with a wrong LBA has no data field, so its CRC check was not reached");
      end else if (word.result != RESULT_FAILED) begin
        fail("sector with a wrong LBA not failed");
      end
    end
  end
  void'(expect_status_only(8'hE0, "gate with no marks"));

  // Squared-error sum of the last data field
  read_register(REG_LAST_MSE, value);
  $display("LAST_MSE %0d, testbench %0d over %0d strobes", value,
           flw_tb_probe_pkg::eq_mse_expected, flw_tb_probe_pkg::eq_mse_strobes);
  if (flw_tb_probe_pkg::eq_mse_strobes == 0) fail("no data field ended at the equalizer");
  if (64'(value) != flw_tb_probe_pkg::eq_mse_expected) begin
    fail($sformatf("LAST_MSE %0d, the testbench sums %0d", value,
                   flw_tb_probe_pkg::eq_mse_expected));
  end

  // Counters and last-sector statistics against the status words
  tally = '{0, 0, 0, 0};
  iterations = 0;
  foreach (sink.packets[i]) begin
    word = status_t'(sink.packets[i].status);
    tally[int'(word.result)]++;
    iterations += int'(word.iterations);
  end
  check_register(REG_CNT_CLEAN, 32'(tally[0]), "CNT_CLEAN");
  check_register(REG_CNT_CORRECTED, 32'(tally[1]), "CNT_CORRECTED");
  check_register(REG_CNT_FAILED, 32'(tally[2]), "CNT_FAILED");
  check_register(REG_CNT_NO_DATA, 32'(tally[3]), "CNT_NO_DATA");
  check_register(REG_ITER_TOTAL, 32'(iterations), "ITER_TOTAL");
  // LAST_ITERS follows the last packet that is not status-only
  foreach (sink.packets[i]) begin
    status_t packet_word = status_t'(sink.packets[i].status);
    if (packet_word.result != RESULT_NO_DATA) word = packet_word;
  end
  check_register(REG_LAST_ITERS, {21'h0, word.passes, 1'b0, word.iterations}, "LAST_ITERS");
  read_register(REG_SERVO_STATUS, value);
  if (!value[0] || value[31:16] == 0) fail($sformatf("SERVO_STATUS %08h after a wedge", value));

  // Interrupt causes of the sectors above
  check_irq_cause(IRQ_DONE, "DONE");
  check_irq_cause(IRQ_FAILED, "FAILED");
  check_irq_cause(IRQ_NO_SYNC, "NO_SYNC");
  check_irq_cause(IRQ_WRITE, "WRITE");
  check_irq_cause(IRQ_SERVO, "SERVO");
  check_irq_cause(IRQ_TA, "TA");
  check_irq_cause(IRQ_BANK, "BANK");

  // Queue full with the output stalled: the ninth sector is lost
  sink.ready_percent = 0;
  short_gates(9, 8'hF0);
  void'(announced.pop_back());
  check_register(REG_CNT_LOST, 32'd1, "CNT_LOST");
  sink.ready_percent = 70;
  wait_delivered(announced.size());
  short_gates(1, 8'hD0);
  wait_delivered(announced.size());
  check_delivery_order();
  word = status_t'(sink.packets[$].status);
  if (!word.lost_before) fail("sector after a lost one lacks lost_before");
  for (int i = 0; i < sink.packets.size() - 1; i++) begin
    word = status_t'(sink.packets[i].status);
    if (word.lost_before) begin
      fail($sformatf("packet %0d carries lost_before before the loss", i));
    end
  end
  check_irq_cause(IRQ_LOST, "LOST");

  // Counters cleared together, read from the cycle after the clear on
  apb.write(REG_STAT_CLEAR, 32'h1);
  foreach (STAT_COUNTERS[i]) begin
    check_register(STAT_COUNTERS[i], '0, $sformatf("register %03h after STAT_CLEAR",
                                                   STAT_COUNTERS[i]));
  end
endtask

// Output stalled so that every sample array is busy: a sector with no free
// array at its data field, and a sector finished by force
task automatic test_case_pressure();
  flw_tb_sector sectors[$];
  logic [31:0]  zone_ctrl;
  status_t      word;
  int           zone = $urandom_range(7, 4);

  case_setup(zone, 24.0, (uniform() - 0.5) * 0.002);
  apb.read(REG_ZONE_CTRL + 12'(8 * zone), zone_ctrl);

  // No forced release, so the seventh sector finds no array
  apb.write(REG_ZONE_CTRL + 12'(8 * zone), {8'h00, 8'hFF, zone_ctrl[15:0]});
  for (int i = 0; i < 7; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  sink.ready_percent = 0;
  read_all(sectors);
  wait_cycles(2000);
  sink.ready_percent = 70;
  wait_delivered(announced.size());
  check_delivery_order();
  for (int i = 0; i < 6; i++) void'(expect_good(sectors[i], "sector before the overrun"));
  word = expect_status_only(sectors[6].tag, "sector with no free array");
  if (!word.overrun) fail("sector with no free array lacks overrun");
  void'(check_word(sectors[6].tag, "sector with no free array", FLAG_OVERRUN));
  check_irq_cause(IRQ_OVERRUN, "OVERRUN");

  // Reset release row: the fourth sector is released while the sixth fills
  apb.write(REG_ZONE_CTRL + 12'(8 * zone), zone_ctrl);
  sectors.delete();
  sink.packets.delete();
  announced.delete();
  for (int i = 0; i < 6; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  sink.ready_percent = 0;
  read_all(sectors);
  wait_cycles(2000);
  sink.ready_percent = 70;
  wait_delivered(announced.size());
  check_delivery_order();
  for (int i = 0; i < 3; i++) void'(expect_good(sectors[i], "sector finished before the pressure"));
  begin
    flw_tb_read_packet packet = packet_of_tag(sectors[3].tag);
    if (packet != null) begin
      word = status_t'(packet.status);
      $display("sector released by force tag %0d: %s", sectors[3].tag, status_text(word));
      if (!word.forced) fail("sector waiting for an LLR array under pressure lacks forced");
      if (word.result != RESULT_FAILED || packet.data.size() != 1) begin
        fail("sector forced before its first round is not a failed status-only packet");
      end
    end
  end
  for (int i = 4; i < 6; i++) void'(expect_good(sectors[i], "sector after the forced one"));
  check_register(REG_CNT_FORCED, 32'd1, "CNT_FORCED");
  void'(check_word(sectors[3].tag, "sector released by force", FLAG_FORCED));
  check_irq_cause(IRQ_FORCED, "FORCED");
endtask

// Reads one sector on its own and returns LAST_MSE once it is delivered
task automatic read_alone(flw_tb_sector sector, output logic [31:0] mse);
  flw_tb_sector alone[$] = '{sector};
  read_all(alone);
  wait_delivered(announced.size());
  apb.read(REG_LAST_MSE, mse);
endtask

// Equalizer adaptation on a plant away from the design point of the taps
task automatic test_case_lms();
  flw_tb_sector sectors[$];
  logic [31:0]  mse;
  logic [31:0]  taps[4];
  real          fixed_mean = 0.0;
  real          pw50 = ($urandom_range(1) != 0) ? 1.15 : 0.9;
  int           zone = $urandom_range(7);
  localparam int COUNT = 6;
  localparam int SETTLED = 3;  // the fourth sector and later

  case_setup(zone, 24.0, (uniform() - 0.5) * 0.002);
  media.pw50 = pw50;
  for (int i = 0; i < COUNT; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  // Fixed taps: the reset taps stay in place
  foreach (sectors[i]) begin
    read_alone(sectors[i], mse);
    fixed_mean += real'(mse) / real'(COUNT);
    $display("PW50/T %0.2f, fixed taps, sector %0d: LAST_MSE %0d", pw50, i, mse);
  end
  for (int i = 0; i < 4; i++) check_register(REG_EQ_READBACK + 12'(4 * i), EQ_RESET[i],
                                             "EQ_ACTIVE with adaptation off");

  // Adaptation from the reset taps, reloaded through a bank switch
  apb.write(REG_BANK_SWITCH, 32'h3);
  wait_cycles(100);
  apb.write(REG_CTRL, 32'(zone) | 32'h100);
  foreach (sectors[i]) begin
    read_alone(sectors[i], mse);
    $display("PW50/T %0.2f, adaptation, sector %0d: LAST_MSE %0d (fixed mean %0.0f)", pw50, i,
             mse, fixed_mean);
    if (i >= SETTLED && real'(mse) >= fixed_mean) begin
      fail($sformatf("sector %0d with adaptation: LAST_MSE %0d, fixed taps gave %0.0f", i, mse,
                     fixed_mean));
    end
  end
  for (int i = 0; i < 4; i++) begin
    apb.read(REG_EQ_READBACK + 12'(4 * i), taps[i]);
  end
  if (taps == EQ_RESET) fail("taps unchanged after six sectors with adaptation");

  // A bank switch loads the reset taps over the adapted ones
  apb.write(REG_CTRL, 32'(zone));
  apb.write(REG_BANK_SWITCH, 32'h1);
  wait_cycles(100);
  for (int i = 0; i < 4; i++) check_register(REG_EQ_READBACK + 12'(4 * i), EQ_RESET[i],
                                             "EQ_ACTIVE after a switch");
  foreach (sectors[i]) void'(expect_good(sectors[i], "sector read with adaptation"));
endtask

task automatic run_cases_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_case_sync":   test_case_sync();
    "top_case_ta":     test_case_ta();
    "top_case_ta_negative": test_case_ta(-1.0);
    "top_case_split":  test_case_split();
    "top_case_gate":   test_case_gate();
    "top_case_bank":   test_case_bank();
    "top_case_reset":  test_case_reset();
    "top_case_offset": test_case_offset();
    "top_case_stats":    test_case_stats();
    "top_case_pressure": test_case_pressure();
    "top_case_lms":      test_case_lms();
    "top_case_range":    test_case_range();
    default:           found = 1'b0;
  endcase
endtask
