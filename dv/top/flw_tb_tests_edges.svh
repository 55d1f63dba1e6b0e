// =============================================================================
// flw_tb_tests_edges.svh : top-level tests of resets, restarts and slips
// =============================================================================

// Output values in reset
localparam logic [VGA_W-1:0] VGA_INIT_RESET = 8'h80;
localparam logic [CTLE_W-1:0] CTLE_RESET = 4'h6;
localparam logic [31:0] ID_VALUE = 32'h464C5752;

// Interrupt causes that none of the sectors below may raise
localparam logic [31:0] IRQ_PRESSURE = 32'((1 << IRQ_OVERRUN) | (1 << IRQ_LOST) | (1 << IRQ_FORCED));

// Edges after the gate rise by which the TA flag must be up so that gain
// acquisition, which loads its gain at least ten edges after the rise, sees it
localparam int GAIN_LOAD_EDGES = 8;

// =============================================================================
// Status words
// =============================================================================

function automatic logic [9:0] flags_of(status_t word);
  return {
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
  };
endfunction

// Checks a delivered packet's status word against the status word section:
// the expected flags among those in `care`, the result rules, the fields of a
// status-only packet, and the payload of a good sector when one is given
function automatic status_t check_word(logic [TAG_W-1:0] tag, string what, logic [9:0] flags,
                                       logic [9:0] care = FLAG_ALL, flw_tb_sector sector = null);
  flw_tb_read_packet packet = packet_of_tag(tag);
  status_t           word;
  string             name = $sformatf("%s tag %0d", what, tag);
  bit                status_only;
  bit                good;

  if (packet == null) begin
    fail($sformatf("%s: not delivered", name));
    return '0;
  end
  word = status_t'(packet.status);
  status_only = packet.data.size() == 1;
  good = word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED;
  $display("%s: %s, changed %0d, %0d beats", name, status_text(word), word.changed,
           packet.data.size());

  if (((flags_of(word) ^ flags) & care) != '0) begin
    fail($sformatf("%s: flags %03h, expected %03h in the flags %03h", name, flags_of(word), flags,
                   care));
  end

  // Packet shape against the result
  if (status_only) begin
    if (packet.data[0] != '0) fail($sformatf("%s: status-only beat with TDATA %08h", name,
                                             packet.data[0]));
    if (word.result != (word.forced ? RESULT_FAILED : RESULT_NO_DATA)) begin
      fail($sformatf("%s: status-only packet with result %0d", name, word.result));
    end
  end else if (packet.data.size() != SECTOR_BEATS) begin
    fail($sformatf("%s: packet of %0d beats", name, packet.data.size()));
  end else if (word.result == RESULT_NO_DATA) begin
    fail($sformatf("%s: data packet with result no data", name));
  end

  // Good exactly when a data packet has crc_ok and syndrome_zero
  if (good && !(word.crc_ok && word.syndrome_zero)) begin
    fail($sformatf("%s: good result without crc_ok and syndrome_zero", name));
  end
  if (!status_only && word.crc_ok && word.syndrome_zero && !good) begin
    fail($sformatf("%s: crc_ok and syndrome_zero but result %0d", name, word.result));
  end
  if (word.result == RESULT_CLEAN && word.changed != 0) begin
    fail($sformatf("%s: clean with %0d changed decisions", name, word.changed));
  end
  if (good && sector != null && !payload_matches(packet, sector)) begin
    fail($sformatf("%s: good with a payload other than the written one", name));
  end

  // No decoding fields without data, no span without a TA
  if (word.result == RESULT_NO_DATA && (word.crc_ok || word.syndrome_zero || word.iterations != 0
                                        || word.passes != 0 || word.changed != 0)) begin
    fail($sformatf("%s: no data with decoding fields", name));
  end
  if (!word.ta && (word.erase_start != 0 || word.erase_len != 0)) begin
    fail($sformatf("%s: erasure span %0d+%0d without ta", name, word.erase_start,
                   word.erase_len));
  end
  return word;
endfunction

// A good sector with no flag
function automatic void check_plain(flw_tb_sector sector, string what);
  status_t word = check_word(sector.tag, what, '0, FLAG_ALL, sector);
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
    fail($sformatf("%s tag %0d: not decoded", what, sector.tag));
  end
endfunction

// Interrupt causes in IRQ_STATUS: `set` must be set and `clear` clear
task automatic check_irq_status(logic [31:0] set, logic [31:0] clear, string name);
  logic [31:0] value;
  apb.read(REG_IRQ_STATUS, value);
  if ((value & set) != set || (value & clear) != '0) begin
    fail($sformatf("%s: IRQ_STATUS %08h, expected %08h set and %08h clear", name, value, set,
                   clear));
  end
endtask

// =============================================================================
// Media edits
// =============================================================================

// Removes the cell at a position and moves the rest of the sector one bit earlier
function automatic void media_delete_bit(longint position, longint end_position);
  for (longint k = position; k < end_position; k++) begin
    media.magnetization[k] = media.magnetization[k+1];
    media.shift[k] = media.shift[k+1];
  end
  media.shift[position] = 0.0;
endfunction

// =============================================================================
// Thermal asperity over a preamble
// =============================================================================

// Records the edges at which o_vga_code changes and the read gate rises
longint vga_change_times[$];
longint gate_rise_times[$];
bit     port_watch;

task automatic watch_ports();
  logic [VGA_W-1:0] vga = tb.vga_code;
  logic             gate = tb.read_gate;

  port_watch = 1'b1;
  while (port_watch) begin
    @(posedge clk);
    if (tb.vga_code !== vga) vga_change_times.push_back($time);
    if (tb.read_gate && !gate) gate_rise_times.push_back($time);
    vga = tb.vga_code;
    gate = tb.read_gate;
  end
endtask

// A pop 80 to 112 bits ahead of a preamble, so that the flag is up when gain
// acquisition starts, and one at preamble bit 80 to 110, after the gain load
// and inside timing acquisition. Both decay over the marks and the start of
// the data field, and they have opposite signs.
task automatic test_case_ta_preamble();
  flw_tb_sector sectors[$];
  int           popped[2] = '{1, 3};
  int           pop_bit[2];
  real          amplitude[2];
  real          decay[2];
  real          sign = ($urandom_range(1) != 0) ? 1.0 : -1.0;
  int           decoded = 0;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002, CTRL_TA_EN);
  for (int i = 0; i < 5; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  pop_bit[0] = -$urandom_range(112, 80);
  pop_bit[1] = $urandom_range(110, 80);
  for (int p = 0; p < 2; p++) begin
    amplitude[p] = ((p == 0) ? sign : -sign) * (4.0 + uniform());
    decay[p] = 300.0 + real'($urandom_range(300));
    media.add_ta(real'(sectors[popped[p]].track_start + pop_bit[p]), amplitude[p], decay[p]);
    $display("pop at preamble bit %0d of tag %0d, amplitude %0.2f, decay %0.0f bits", pop_bit[p],
             sectors[popped[p]].tag, amplitude[p], decay[p]);
  end

  fork
    watch_ports();
  join_none
  start_track_read(sectors[0], media.read_offset);
  foreach (sectors[i]) begin
    int     p = (i == popped[0]) ? 0 : (i == popped[1]) ? 1 : -1;
    longint rise;

    flw_tb_probe_pkg::clear_counts();
    read_sector(sectors[i], sectors[i].lba);
    rise = gate_rise_times[$];
    if (p < 0) begin
      if (flw_tb_probe_pkg::fe_ta_rises != 0) begin
        fail($sformatf("TA flag rose over the gate of tag %0d, which has no pop", sectors[i].tag));
      end
      continue;
    end

    // One flag, gain and timing held under it
    $display("tag %0d: TA flag %0d rises, %0d cycles, first %0d edges after the gate rise; timing hold %0d cycles",
             sectors[i].tag, flw_tb_probe_pkg::fe_ta_rises, flw_tb_probe_pkg::fe_ta_cycles,
             (flw_tb_probe_pkg::fe_ta_first_time - rise) / CLOCK_PERIOD,
             flw_tb_probe_pkg::itr_hold_cycles);
    if (flw_tb_probe_pkg::fe_ta_rises != 1) begin
      fail($sformatf("tag %0d: TA flag rose %0d times for one pop", sectors[i].tag,
                     flw_tb_probe_pkg::fe_ta_rises));
    end
    if (flw_tb_probe_pkg::fe_vga_steps_in_ta != 0) begin
      fail($sformatf("tag %0d: VGA code moved %0d times under the TA flag", sectors[i].tag,
                     flw_tb_probe_pkg::fe_vga_steps_in_ta));
    end
    // A search that ends without a mark holds the loops until the gate falls
    if ((flw_tb_probe_pkg::itr_hold_cycles > flw_tb_probe_pkg::fe_ta_cycles
         && flw_tb_probe_pkg::fe_hold_mode_cycles == 0)
        || flw_tb_probe_pkg::itr_hold_cycles + 4 < flw_tb_probe_pkg::fe_ta_cycles) begin
      fail($sformatf("tag %0d: timing hold cycles differ from the TA flag cycles", sectors[i].tag));
    end

    // A flag up before the gain load: no gain is loaded, so the VGA code keeps
    // its value from the gate rise until the flag and guard end
    if (p == 0) begin
      if (flw_tb_probe_pkg::fe_ta_first_time > rise + GAIN_LOAD_EDGES * CLOCK_PERIOD) begin
        fail($sformatf("tag %0d: TA flag rose %0d edges after the gate, too late for the test",
                       sectors[i].tag, (flw_tb_probe_pkg::fe_ta_first_time - rise) / CLOCK_PERIOD));
      end
      foreach (vga_change_times[c]) begin
        if (vga_change_times[c] > rise && vga_change_times[c] <= flw_tb_probe_pkg::fe_ta_last_time)
        begin
          fail($sformatf("tag %0d: VGA code moved %0d edges after the gate rise, under a TA at the gain acquisition",
                         sectors[i].tag, (vga_change_times[c] - rise) / CLOCK_PERIOD));
          break;
        end
      end
    end
  end
  media.reading = 1'b0;
  port_watch = 1'b0;
  wait_delivered(sectors.size());
  check_delivery_order();

  // Sectors without a pop are plain; a popped sector delivered with data
  // carries ta and a span from data bit 0, because the flag was up before the
  // data field and lasts into it
  foreach (sectors[i]) begin
    flw_tb_read_packet packet = packet_of_tag(sectors[i].tag);
    status_t           word;

    if (i != popped[0] && i != popped[1]) begin
      check_plain(sectors[i], "sector without a pop");
      continue;
    end
    if (packet == null) begin
      fail($sformatf("popped tag %0d not delivered", sectors[i].tag));
      continue;
    end
    // Without data: no mark found, or a false mark found too late for the
    // data field to end before the gate
    if (packet.data.size() == 1) begin
      word = check_word(sectors[i].tag, "pop over the preamble", '0,
                        FLAG_OVERRUN | FLAG_FORCED | FLAG_SPLIT | FLAG_LOST_BEFORE);
      if (word.no_sync == word.truncated || (word.truncated && word.cycle_slip)) begin
        fail($sformatf("popped tag %0d: status-only without exactly one of no_sync and truncated",
                       sectors[i].tag));
      end
      continue;
    end
    // Acquisition under a pop may fail, which the flags then show, and a
    // failing sector can be released by force
    word = check_word(sectors[i].tag, "pop over the preamble", FLAG_TA,
                      FLAG_ALL & ~(FLAG_SM1_MISSED | FLAG_CYCLE_SLIP | FLAG_ITR_ERROR | FLAG_FORCED),
                      sectors[i]);
    if (word.erase_start != 0 || word.erase_len == 0) begin
      fail($sformatf("tag %0d: erasure span %0d+%0d, expected one from data bit 0",
                     sectors[i].tag, word.erase_start, word.erase_len));
    end
    if (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED) decoded++;
  end
  $display("%0d of 2 sectors with a pop over the preamble decoded", decoded);
  check_irq_cause(IRQ_TA, "TA");
endtask

// =============================================================================
// New sector while a split sector waits for its continuation
// =============================================================================

// A split sector's first fragment is written and read, and then, at the place
// of its continuation, the gate rises with i_frag_cont low for a new sector.
// The first fragment carries all the information bits, so that its packet has
// been taken whole before the new sector starts.
task automatic test_case_restart();
  flw_tb_sector  ahead;
  flw_tb_sector  abandoned;
  flw_tb_sector  restarted;
  flw_tb_sector  behind;
  flw_tb_packet  packet;
  flw_tb_capture capture;
  flw_tb_status  seen;
  int            length = 8 * $urandom_range(4560, 4300);
  status_t       word;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002);
  ahead = new_sector();
  abandoned = new_split_sector('{length});
  restarted = new_sector();
  restarted.track_start = fragment_start(abandoned, 1);
  next_position = restarted.track_start + SECTOR_PITCH;
  behind = new_sector();
  $display("first fragment of %0d data bits, new sector at its continuation", length);

  // Write: the split sector ends with GATE_DROP at the new sector's rise
  void'(queue_packet(ahead));
  write_sector(ahead);
  packet = queue_packet(abandoned);
  void'(queue_packet(restarted));
  abandoned.encode();
  expect_status(abandoned.tag, WST_GATE_DROP);
  write_window(abandoned, 0, 1'b0, abandoned.tag, -1, capture);
  check_capture(abandoned, 0, capture, 1'b0);
  if (!packet.done) fail("packet of the split sector not taken whole by its first fragment");
  media.add_wedge(wedge_position(abandoned, 0), real'(writer.rate_x7) / 7.0, 16'($urandom),
                  8'($urandom), uniform() - 0.5);
  servo_wedge();
  if (status.find(abandoned.tag) >= 0) fail("write status of the split sector before it ended");
  write_sector(restarted);
  wait_status(abandoned.tag, seen);
  check_code(seen, WST_GATE_DROP, null);
  void'(queue_packet(behind));
  write_sector(behind);

  // Read: the split sector is truncated when the new sector is announced
  start_track_read(ahead, media.read_offset);
  read_sector(ahead, ahead.lba);
  read_window(abandoned.tag, abandoned.lba, 1'b0, length, real'(abandoned.track_start),
              real'(abandoned.track_start + abandoned.fragment_bits_count(0)) + 24.0);
  gate_wedge_after(abandoned, 0);
  read_sector(restarted, restarted.lba);
  read_sector(behind, behind.lba);
  media.reading = 1'b0;
  wait_delivered(4);
  check_delivery_order();

  check_plain(ahead, "sector before the split one");
  word = check_word(abandoned.tag, "split sector replaced by a new one", FLAG_TRUNCATED);
  if (word.result != RESULT_NO_DATA) fail("split sector replaced by a new one is not no data");
  check_plain(restarted, "sector announced in place of a continuation");
  check_plain(behind, "sector after it");
  check_register(REG_CNT_NO_DATA, 32'd1, "CNT_NO_DATA");
  check_register(REG_CNT_FAILED, 32'd0, "CNT_FAILED");
  check_irq_status(32'(1 << IRQ_DONE) | 32'(1 << IRQ_WRITE),
                   IRQ_PRESSURE | 32'(1 << IRQ_FAILED) | 32'(1 << IRQ_NO_SYNC), "after the reads");
endtask

// =============================================================================
// Postamble checks
// =============================================================================

// Postamble case of each tag, for the cover points
typedef enum int {
  POSTAMBLE_NONE,
  POSTAMBLE_EARLY,
  POSTAMBLE_MISSING,
  POSTAMBLE_LATE,
  POSTAMBLE_CUT
} postamble_case_e;

postamble_case_e postamble_case_of[256] = '{default: POSTAMBLE_NONE};

// A bit deleted mid-field (postamble one bit early), the postamble inverted
// (missing), a bit inserted between the data field and the postamble (one bit
// late with the data intact), and a gate that falls 8 to 10 bits into the
// postamble
task automatic test_case_slip();
  flw_tb_sector sectors[$];
  int           delete_bit = $urandom_range(30_000, 6000);
  int           cut = N_BITS + $urandom_range(10, 8);
  bits_t        inverted;
  bits_t        late;
  status_t      word;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002);
  for (int i = 0; i < 6; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  media_delete_bit(sectors[1].track_start + HEADER_BITS + delete_bit,
                   sectors[1].track_start + SECTOR_BITS + 8);
  push_pattern(inverted, ~POSTAMBLE_PATTERN, POSTAMBLE_BITS);
  media_overwrite(sectors[2].track_start + HEADER_BITS + N_BITS, inverted);
  media_insert_bit(sectors[3].track_start + HEADER_BITS + N_BITS,
                   sectors[3].track_start + SECTOR_BITS + 8);
  late = media_bits(sectors[3].track_start + HEADER_BITS + N_BITS, POSTAMBLE_BITS);
  if (mark_distance(late, POSTAMBLE_PATTERN, POSTAMBLE_BITS - 1) <= SYNC_THRESHOLD + MARK_MARGIN)
  begin
    fail("the postamble one bit late is within the margin of the threshold");
  end
  $display("bit deleted at data bit %0d, gate cut at data bit %0d", delete_bit, cut);
  postamble_case_of[sectors[1].tag] = POSTAMBLE_EARLY;
  postamble_case_of[sectors[2].tag] = POSTAMBLE_MISSING;
  postamble_case_of[sectors[3].tag] = POSTAMBLE_LATE;
  postamble_case_of[sectors[4].tag] = POSTAMBLE_CUT;

  start_track_read(sectors[0], media.read_offset);
  foreach (sectors[i]) read_sector(sectors[i], sectors[i].lba, (i == 4) ? cut : NO_CUT);
  media.reading = 1'b0;
  wait_delivered(sectors.size());
  check_delivery_order();

  check_plain(sectors[0], "sector before the slips");
  // A failing sector runs to its limits and can be released by force
  word = check_word(sectors[1].tag, "bit deleted mid-field", FLAG_CYCLE_SLIP,
                    FLAG_ALL & ~FLAG_FORCED, sectors[1]);
  if (word.result != RESULT_FAILED) fail("sector with a bit deleted mid-field is not failed");
  word = check_word(sectors[2].tag, "postamble inverted", FLAG_CYCLE_SLIP, FLAG_ALL, sectors[2]);
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
    fail("sector with its data intact and the postamble inverted not decoded");
  end
  word = check_word(sectors[3].tag, "postamble one bit late", FLAG_CYCLE_SLIP, FLAG_ALL,
                    sectors[3]);
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
    fail("sector with its data intact and the postamble one bit late not decoded");
  end
  word = check_word(sectors[4].tag, "gate fall inside the postamble", FLAG_CYCLE_SLIP, FLAG_ALL,
                    sectors[4]);
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
    fail("sector with its gate falling inside the postamble not decoded");
  end
  check_plain(sectors[5], "sector after the slips");
  check_irq_status(32'(1 << IRQ_DONE) | 32'(1 << IRQ_FAILED),
                   32'((1 << IRQ_OVERRUN) | (1 << IRQ_LOST) | (1 << IRQ_NO_SYNC)), "after the reads");
endtask

// =============================================================================
// Status words of the error cases
// =============================================================================

// SM1 missed, both marks missed, a TA pop mid-sector, a split sector, a split
// sector with a pop in its first fragment cut in its second, and a read with
// a wrong LBA, each with its whole status word
task automatic test_case_status();
  flw_tb_sector     sectors[$];
  flw_tb_sector     missed;
  flw_tb_sector     neither;
  flw_tb_sector     popped;
  flw_tb_sector     split;
  flw_tb_sector     cut_split;
  flw_tb_sector     wrong;
  logic [LBA_W-1:0] read_lba[$];
  bits_t            tone;
  int               pop_bit = $urandom_range(20_000, 16_000);
  int               cut_pop_bit;
  int               cut;
  int               length = 8 * $urandom_range(2500, 500);
  real              decay = 300.0 + real'($urandom_range(300));
  status_t          word;
  logic      [31:0] value;
  int               sm1_at = PREAMBLE_BITS;
  int               sm2_at = PREAMBLE_BITS + SM_BITS + GAP_BITS;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002, CTRL_TA_EN);
  sectors.push_back(new_sector());
  sectors.push_back(new_sector());
  sectors.push_back(new_sector());
  sectors.push_back(new_sector());
  sectors.push_back(new_split_sector('{8 * $urandom_range(4000, 100)}));
  sectors.push_back(new_split_sector('{length}));
  sectors.push_back(new_sector());
  sectors.push_back(new_sector());
  missed    = sectors[1];
  neither   = sectors[2];
  popped    = sectors[3];
  split     = sectors[4];
  cut_split = sectors[5];
  wrong     = sectors[6];
  draw_without_marks(neither, HEADER_BITS + 400);
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  // Marks replaced by the tone, pops in the data fields
  push_tone(tone, SM_BITS);
  media_overwrite(missed.track_start + sm1_at, tone);
  media_overwrite(neither.track_start + sm1_at, tone);
  media_overwrite(neither.track_start + sm2_at, tone);
  media.add_ta(real'(popped.track_start + HEADER_BITS + pop_bit), 4.0 + uniform(), decay);
  cut_pop_bit = length / 2;
  cut = length + $urandom_range(N_BITS - length - 1000, 1000);
  media.add_ta(real'(cut_split.track_start + HEADER_BITS + cut_pop_bit), -(4.0 + uniform()),
               decay);
  $display("pop at data bit %0d; split sector of %0d bits with a pop at %0d cut at %0d", pop_bit,
           length, cut_pop_bit, cut);

  foreach (sectors[i]) read_lba.push_back(sectors[i].lba);
  read_lba[6] ^= 48'h1;
  start_track_read(sectors[0], media.read_offset);
  foreach (sectors[i]) read_sector(sectors[i], read_lba[i], (sectors[i] == cut_split) ? cut : NO_CUT);
  media.reading = 1'b0;

  // The read path shows busy until the last queued packet has been accepted
  apb.read(REG_STATUS, value);
  if (sink.packets.size() < sectors.size() && !value[1]) begin
    fail($sformatf("STATUS %08h: read path idle with %0d of %0d packets delivered", value,
                   sink.packets.size(), sectors.size()));
  end
  wait_delivered(sectors.size());
  wait_cycles(4);
  apb.read(REG_STATUS, value);
  if (value[1] || value[7:4] != 0) fail($sformatf("STATUS %08h after the last packet", value));
  check_delivery_order();

  check_plain(sectors[0], "plain sector");
  word = check_word(missed.tag, "SM1 missed", FLAG_SM1_MISSED, FLAG_ALL, missed);
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) fail("SM1 missed: not decoded");
  word = check_word(neither.tag, "both marks missed", FLAG_NO_SYNC);
  if (word.result != RESULT_NO_DATA) fail("both marks missed: not a no-data packet");
  word = check_word(popped.tag, "TA pop mid-sector", FLAG_TA, FLAG_ALL, popped);
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) fail("TA pop: not decoded");
  if (int'(word.erase_start) > pop_bit || int'(word.erase_start) + int'(word.erase_len) < pop_bit) begin
    fail($sformatf("TA pop: erasure span %0d+%0d misses the pop at %0d", word.erase_start,
                   word.erase_len, pop_bit));
  end
  word = check_word(split.tag, "split sector", FLAG_SPLIT, FLAG_ALL, split);
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) fail("split sector: not decoded");

  // Truncated: the flags found before the fall stay, the decoding fields are zero
  word = check_word(cut_split.tag, "split sector with a pop, cut in its second fragment",
                    FLAG_TRUNCATED | FLAG_SPLIT | FLAG_TA);
  if (word.result != RESULT_NO_DATA) fail("cut split sector: not a no-data packet");
  if (int'(word.erase_start) > cut_pop_bit
      || int'(word.erase_start) + int'(word.erase_len) < cut_pop_bit) begin
    fail($sformatf("cut split sector: erasure span %0d+%0d misses the pop at %0d",
                   word.erase_start, word.erase_len, cut_pop_bit));
  end

  // Wrong LBA: the CRC fails what the decoder found
  word = check_word(wrong.tag, "wrong LBA", '0);
  if (word.result != RESULT_FAILED || word.crc_ok || !word.syndrome_zero) begin
    fail("sector read with a wrong LBA is not failed with syndrome_zero and without crc_ok");
  end
  check_plain(sectors[7], "sector after the errors");

  check_register(REG_CNT_NO_DATA, 32'd2, "CNT_NO_DATA");
  check_register(REG_CNT_FAILED, 32'd1, "CNT_FAILED");
  check_irq_status(32'((1 << IRQ_DONE) | (1 << IRQ_FAILED) | (1 << IRQ_NO_SYNC) | (1 << IRQ_TA)),
                   IRQ_PRESSURE | 32'(1 << IRQ_ITR), "after the reads");
endtask

// =============================================================================
// Ports in reset
// =============================================================================

// Checks the analog codes at every edge of a reset after its first, from
// the cycle after the first edge on, and reports the first miss of each reset
bit reset_code_watch;

task automatic watch_reset_codes();
  bit low_before = 1'b0;
  int edge_count = 0;
  bit reported = 1'b0;

  reset_code_watch = 1'b1;
  while (reset_code_watch) begin
    @(posedge clk);
    edge_count = tb.rst_n ? 0 : edge_count + 1;
    if (tb.rst_n) reported = 1'b0;
    if (low_before && !tb.rst_n && !reported
        && (tb.vga_code !== VGA_INIT_RESET || tb.ctle_code !== CTLE_RESET)) begin
      fail($sformatf("reset edge %0d: VGA code %02h and CTLE code %0h, expected %02h and %0h",
                     edge_count, tb.vga_code, tb.ctle_code, VGA_INIT_RESET, CTLE_RESET));
      reported = 1'b1;
    end
    low_before = !tb.rst_n;
  end
endtask

// Keeps the packets delivered before a reset in the expected order
function automatic int keep_delivered();
  logic [TAG_W-1:0] kept[$];
  for (int i = 0; i < sink.packets.size(); i++) kept.push_back(announced[i]);
  announced = kept;
  return sink.packets.size();
endfunction

// Two resets in mid-read. Through the first, every port is offered a
// transfer: an APB access phase, a write beat, a read sink that is ready, and
// all three gates high across its end, the servo gate over a wedge. Around
// the second, the APB setup phase and a write beat are sampled at its last
// edge and the write and servo gates rise at the next one.
task automatic test_case_reset_ports();
  flw_tb_sector  sectors[$];
  flw_tb_sector  interrupted;
  flw_tb_sector  first_after;
  flw_tb_sector  second_after;
  flw_tb_sector  readback[$];
  flw_tb_packet  packet;
  flw_tb_capture capture;
  flw_tb_status  seen;
  load_wedge_t   wedge;
  logic   [31:0] zone_ctrl;
  logic   [31:0] value;
  int            zone = $urandom_range(7, 1);
  int            delivered;
  int            kept;
  int            reset_bit = $urandom_range(20_000, 2000);
  int            reset_edges = $urandom_range(120, 20);
  int            hold_edges = $urandom_range(300, 50);
  longint        wedge_at;
  real           servo_bit = zone_bits_per_cycle(zone) / 4.0;
  real           preamble;

  case_setup(zone, 24.0, (uniform() - 0.5) * 0.002);
  fork
    watch_reset_codes();
  join_none
  apb.read(REG_ZONE_CTRL + 12'(8 * zone), zone_ctrl);
  apb.write(REG_ZONE_CTRL + 12'(8 * zone), {zone_ctrl[31:4], 4'h7});
  wait_cycles(2);
  if (tb.ctle_code !== 4'h7) fail($sformatf("CTLE code %0h, ZONE_CTRL gives 7", tb.ctle_code));
  for (int i = 0; i < 5; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  interrupted  = new_sector();
  first_after  = new_sector();
  second_after = new_sector();

  // ---------------------------------------------------------------------------
  // First reset, with two sectors in process, one in capture and one written
  // ---------------------------------------------------------------------------

  sink.ready_percent = 30;
  start_track_read(sectors[0], media.read_offset);
  read_sector(sectors[0], sectors[0].lba);
  read_sector(sectors[1], sectors[1].lba);
  packet = queue_packet(interrupted);
  interrupted.encode();
  raise_write_gate(interrupted.tag, interrupted.lba, 1'b0, 0, interrupted.track_start);

  // A wedge in the part of the captured sector that the reset drops, reached
  // after the reset has ended
  wedge_at = sectors[2].track_start + HEADER_BITS + reset_bit + 7 * reset_edges + 400;
  media.add_wedge(wedge_at, zone_bits_per_cycle(zone), 16'($urandom), 8'($urandom),
                  uniform() - 0.5);

  wait_field(real'(sectors[2].track_start));
  tb.frag_tag   <= sectors[2].tag;
  tb.frag_lba   <= sectors[2].lba;
  tb.frag_cont  <= 1'b0;
  tb.frag_len   <= '0;
  tb.read_gate  <= 1'b1;
  announced.push_back(sectors[2].tag);
  wait_read_position(real'(sectors[2].track_start) + real'(HEADER_BITS + reset_bit));
  tb.rst_n      <= 1'b0;
  tb.servo_gate <= 1'b1;
  tb.psel       <= 1'b1;
  tb.penable    <= 1'b0;
  tb.pwrite     <= 1'b0;
  tb.paddr      <= REG_ID;
  tb.pstrb      <= '0;
  sink.ready_percent = 100;
  @(posedge clk);
  tb.penable <= 1'b1;

  // The host gives up the interrupted packet and offers the next one
  if (source.active == packet) begin
    source.active = null;
    tb.wr_tvalid <= 1'b0;
    tb.wr_tlast  <= 1'b0;
  end
  void'(queue_packet(first_after));
  repeat (reset_edges - 1) @(posedge clk);
  delivered = keep_delivered();
  $display("first reset at data bit %0d of tag %0d for %0d edges, %0d packets delivered",
           reset_bit, sectors[2].tag, reset_edges, delivered);
  @(negedge clk);
  tb.rst_n <= 1'b1;

  // The access phase in progress completes one cycle after edge E
  @(posedge clk);
  if (tb.pready !== 1'b0) fail("PREADY high at the edge that ends reset");
  @(posedge clk);
  if (tb.pready !== 1'b1 || tb.pslverr !== 1'b0 || tb.prdata !== ID_VALUE) begin
    fail($sformatf("access phase across reset: PREADY %b PSLVERR %b PRDATA %08h one cycle after reset",
                   tb.pready, tb.pslverr, tb.prdata));
  end
  apb.idle();
  @(posedge clk);
  if (tb.ctle_code !== CTLE_RESET) fail("CTLE code after reset is not zone 0's reset value");

  // Gates high at edge E are ignored until they fall
  fork
    begin
      wait_cycles(hold_edges);
      tb.read_gate  <= 1'b0;
      tb.write_gate <= 1'b0;
    end
    begin
      wait_head(real'(wedge_at + media.wedge_length[$]) + 4.0);
      tb.servo_gate <= 1'b0;
    end
  join
  set_zone(zone, PRECOMP_RESET);
  wait_cycles(400);
  media.reading = 1'b0;
  if (sink.packets.size() != delivered) fail("packet delivered for a gate that was high at reset");
  check_register(REG_SERVO_STATUS, 32'h0, "SERVO_STATUS after a wedge under a servo gate high at reset");
  check_register(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the gates held across reset");
  apb.read(REG_STATUS, value);
  if (value[7:4] != 4'd0) fail($sformatf("STATUS %08h: queue not empty after reset", value));

  // The beat offered through the reset starts the packet of the next sector
  write_sector(first_after);

  // ---------------------------------------------------------------------------
  // Second reset, in the capture of sector 3, ended just before a wedge
  // ---------------------------------------------------------------------------

  wedge.start  = sectors[3].track_start + HEADER_BITS + $urandom_range(20_000, 2000);
  wedge.track  = 16'($urandom);
  wedge.number = 8'($urandom);
  wedge.offset = uniform() - 0.5;
  media.add_wedge(wedge.start, zone_bits_per_cycle(zone), wedge.track, wedge.number,
                  wedge.offset);
  wedge.length = media.wedge_length[$];
  preamble = real'(wedge.start) + servo_bit * real'(SERVO_LEAD_BITS);

  start_track_read(sectors[3], media.read_offset);
  wait_field(real'(sectors[3].track_start));
  tb.frag_tag  <= sectors[3].tag;
  tb.frag_lba  <= sectors[3].lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  announced.push_back(sectors[3].tag);
  wait_read_position(real'(wedge.start) - 1200.0);
  tb.rst_n     <= 1'b0;
  tb.read_gate <= 1'b0;
  repeat (3) @(posedge clk);
  kept = keep_delivered();
  void'(queue_packet(second_after));
  second_after.encode();
  expect_status(second_after.tag, WST_OK);

  // The servo gate is first seen high at E + 1, 1 to 12 servo bits before the
  // servo preamble, with the head one cycle further on than at this edge
  wait_head(preamble - servo_bit * (5.0 + 7.0 * uniform()) - 8.0 * media.read_step);
  tb.rst_n <= 1'b1;
  fork
    begin
      longint start_time = $time;
      logic   [31:0] id;
      bit            slverr;
      apb.access(1'b0, REG_ID, '0, 4'h0, id, slverr);
      if (id != ID_VALUE || slverr) fail($sformatf("ID %08h after the second reset", id));
      if ($time - start_time != CLOCK_PERIOD + CLOCK_PERIOD / 2) begin
        fail("APB setup phase at edge E not completed one cycle later");
      end
    end
  join_none
  @(negedge clk);
  tb.servo_gate <= 1'b1;
  writer.pending_position = second_after.track_start;
  tb.frag_tag   <= second_after.tag;
  tb.frag_lba   <= second_after.lba;
  tb.frag_cont  <= 1'b0;
  tb.frag_len   <= '0;
  tb.write_gate <= 1'b1;
  wait_cycles(2);
  capture = writer.captures[$];
  wait_head(real'(wedge.start + wedge.length) + 4.0);
  tb.servo_gate <= 1'b0;
  media.reading = 1'b0;
  load_zone = zone;
  load_servo_count = 0;
  check_servo(wedge, -1);
  while (capture.bits.size() < SECTOR_BITS && cycle < watchdog_cycles - 10) @(posedge clk);
  lower_write_gate();
  check_capture(second_after, 0, capture, 1'b0);
  wait_status(second_after.tag, seen);
  if (sink.packets.size() != kept) fail("packet delivered for the sector cut by the second reset");

  // The sectors delivered before the resets, and three read afterwards. The
  // head starts again before the two written after the resets, because the
  // erased track ahead of them reads as a DC level that the offset loop,
  // which runs with the gate low, would follow.
  set_zone(zone, PRECOMP_RESET);
  readback = '{sectors[4]};
  read_all(readback);
  readback = '{first_after, second_after};
  read_all(readback);
  readback = '{sectors[4], first_after, second_after};
  wait_delivered(announced.size());
  check_delivery_order();
  for (int i = 0; i < delivered; i++) check_plain(sectors[i], "sector delivered before reset");
  foreach (readback[i]) check_plain(readback[i], "sector read after the resets");
  reset_code_watch = 1'b0;
endtask

// =============================================================================
// Zone change ahead of a read gate
// =============================================================================

// Reads one sector and returns STATUS and IRQ_STATUS after its packet. The
// head starts ahead of the sector unless it has been placed already, because
// it runs on past the next sector while the packet is decoded.
task automatic read_one(flw_tb_sector sector, bit placed, output logic [31:0] status_value,
                        output logic [31:0] irq);
  if (!placed) start_track_read(sector, media.read_offset);
  wait_head(real'(sector.track_start) - 400.0);
  $display("tag %0d: VGA code %02h ahead of the gate", sector.tag, tb.vga_code);
  read_sector(sector, sector.lba);
  wait_delivered(announced.size());
  apb.read(REG_STATUS, status_value);
  apb.read(REG_IRQ_STATUS, irq);
endtask

// The zone, and with it the timing frequency, is changed 2 to 12 cycles
// before a read gate rises, which the interface section requires to be first
// seen high 20 edges or more after the write, and long before the next one
task automatic test_case_zone();
  flw_tb_sector sectors[$];
  int           zone_a = $urandom_range(7);
  int           zone_b = (zone_a + $urandom_range(7, 1)) % 8;
  int           lead = $urandom_range(12, 2);
  logic  [31:0] status_value;
  logic  [31:0] irq;
  longint       access_time;
  longint       rise_time;
  status_t      word;

  case_setup(zone_a, 24.0, (uniform() - 0.5) * 0.002);
  for (int i = 0; i < 4; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  fork
    watch_ports();
  join_none

  // No change: no error
  apb.write(REG_STAT_CLEAR, 32'h1);
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ITR);
  read_one(sectors[0], 1'b0, status_value, irq);
  if (status_value[0] || irq[IRQ_ITR]) begin
    fail($sformatf("zone %0d unchanged: STATUS %08h IRQ_STATUS %08h", zone_a, status_value, irq));
  end

  // Zone B written just before the gate rises
  current_zone = zone_b;
  start_track_read(sectors[1], media.read_offset);
  wait_head(real'(sectors[1].track_start)
            - real'(lead + 3) * zone_bits_per_cycle(zone_b) * (1.0 + media.read_offset));
  apb.write(REG_CTRL, 32'(zone_b));
  access_time = $time;
  read_one(sectors[1], 1'b1, status_value, irq);
  rise_time = gate_rise_times[$];
  $display("zone %0d to %0d written %0d cycles before the gate rise: STATUS %08h IRQ_STATUS %08h",
           zone_a, zone_b, (rise_time - access_time) / CLOCK_PERIOD, status_value, irq);
  if (rise_time <= access_time || rise_time - access_time > 20 * CLOCK_PERIOD) begin
    fail("the gate did not rise within 20 cycles of the zone change");
  end
  if (!status_value[0] || !irq[IRQ_ITR]) begin
    fail($sformatf("gate %0d cycles after a zone change: STATUS.ITR_ERROR %0d IRQ.ITR %0d",
                   (rise_time - access_time) / CLOCK_PERIOD, status_value[0], irq[IRQ_ITR]));
  end
  word = check_word(sectors[1].tag, "sector read right after a zone change", '0, '0, sectors[1]);
  check_irq_cause(IRQ_ITR, "ITR");
  apb.write(REG_STAT_CLEAR, 32'h1);
  check_register(REG_STATUS, 32'h0, "STATUS after STAT_CLEAR");

  // Zone A written long before the gate: no error in the next two sectors
  apb.write(REG_CTRL, 32'(zone_a));
  current_zone = zone_a;
  wait_cycles(200);
  for (int i = 2; i < 4; i++) begin
    read_one(sectors[i], 1'b0, status_value, irq);
    if (status_value[0] || irq[IRQ_ITR]) begin
      fail($sformatf("zone changed long before the gate: STATUS %08h IRQ_STATUS %08h",
                     status_value, irq));
    end
  end
  media.reading = 1'b0;
  port_watch = 1'b0;
  check_delivery_order();
  check_plain(sectors[0], "sector read before the zone change");
  check_plain(sectors[2], "sector read long after a zone change");
  check_plain(sectors[3], "second sector read long after a zone change");

  // A write of VGA_INIT with the gate low sets the VGA code
  apb.write(REG_FE_CFG, 32'h1279_155A);
  wait_cycles(2);
  if (tb.vga_code != 8'h5A) fail($sformatf("VGA code %02h after VGA_INIT 5A", tb.vga_code));
  apb.write(REG_FE_CFG, 32'h1279_1580);
  wait_cycles(2);
  if (tb.vga_code != 8'h80) fail($sformatf("VGA code %02h after VGA_INIT 80", tb.vga_code));
endtask

// =============================================================================
// Servo results at the extremes
// =============================================================================

function automatic load_wedge_t planned_wedge(logic [15:0] track, logic [7:0] number, real offset,
                                              bit mark_erased = 1'b0);
  load_wedge_t wedge;
  wedge.start       = 0;
  wedge.length      = 0;
  wedge.track       = track;
  wedge.number      = number;
  wedge.offset      = offset;
  wedge.mark_erased = mark_erased;
  return wedge;
endfunction

// Wedges ahead of, between and inside sectors at both zone extremes and the
// frequency offset of +offset: head offsets of -0.5, 0.5 and 0, the largest
// and smallest numbers and those around the middle, and a wedge whose address
// mark is overwritten by the preamble tone
task automatic test_servo_extremes();
  int           zones[2] = '{0, 7};
  real          snr = plusarg_real("snr", SERVO_SNR_DB);
  real          offset = plusarg_real("offset", 0.002);
  load_counts_t counts;
  int           order[$];

  load_new_track(64'd600_000);
  sink.ready_percent = 80;
  foreach (zones[z]) begin
    string name = $sformatf("servo zone %0d offset %0.1f%%", zones[z], 100.0 * offset);

    load_begin(zones[z], snr, offset);
    set_zone(zones[z], PRECOMP_RESET);

    // In placing order: ahead, between, inside the two-fragment sector,
    // between, inside the three-fragment sector twice
    load_wedge_plan.delete();
    load_wedge_plan.push_back(planned_wedge(16'h0000, 8'h00, -0.5));
    load_wedge_plan.push_back(planned_wedge(16'hFFFF, 8'hFF, 0.5));
    load_wedge_plan.push_back(planned_wedge(16'h8000, 8'h80, 0.0));
    load_wedge_plan.push_back(planned_wedge(16'($urandom), 8'($urandom), uniform() - 0.5, 1'b1));
    load_wedge_plan.push_back(planned_wedge(16'h7FFF, 8'h7F, 0.5 - uniform() * 0.01));
    load_wedge_plan.push_back(planned_wedge(16'h5555, 8'hAA, -0.5 + uniform() * 0.01));

    place_wedge(load_position);
    load_position += WEDGE_GAP_BITS;
    void'(place_sector('{}, snr, WEDGE_GAP_BITS));
    place_wedge(load_position - WEDGE_GAP_BITS + WEDGE_OFFSET_BITS);
    void'(place_sector('{8 * $urandom_range(4000, 100)}, snr, WEDGE_GAP_BITS));
    place_wedge(load_position - WEDGE_GAP_BITS + WEDGE_OFFSET_BITS);
    void'(place_sector('{8 * $urandom_range(1500, 100), 8 * $urandom_range(1500, 100)}, snr,
                       LOAD_GAP_BITS));
    void'(place_sector('{}, snr, 4 * WEDGE_GAP_BITS));
    if (load_wedge_plan.size() != 0) fail("servo: fewer wedges placed than planned");

    sink.packets.delete();
    load_read();
    wait_load_packets(load_sectors.size());
    order.delete();
    foreach (load_sectors[i]) order.push_back(i);
    check_load_packets(order, name, counts);
    report_counts(name, counts);
    if (counts.clean + counts.corrected != load_sectors.size()) begin
      fail($sformatf("%s: %0d of %0d sectors good at %0.1f dB", name,
                     counts.clean + counts.corrected, load_sectors.size(), snr));
    end
  end
  $display("servo: %0d wedges checked, PES tolerance %0.3f at %0.1f dB", load_servo_count,
           load_servo_tolerance, snr);
endtask

task automatic run_edges_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_case_ta_preamble": test_case_ta_preamble();
    "top_case_restart":     test_case_restart();
    "top_case_slip":        test_case_slip();
    "top_case_status":      test_case_status();
    "top_case_reset_ports": test_case_reset_ports();
    "top_servo_extremes":   test_servo_extremes();
    "top_case_zone":        test_case_zone();
    default:                found = 1'b0;
  endcase
endtask
