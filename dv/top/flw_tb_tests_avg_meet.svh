// =============================================================================
// flw_tb_tests_avg_meet.svh : averaging events met at chosen cycles
// =============================================================================

localparam logic [31:0] TARGET_RESET = 32'h0000_010A;
localparam int AVG_FILL_ROWS = 144;
localparam longint AVG_GATE_GAP_BITS = 64;

// Registers sampled around a posting edge
localparam int AVG_PROBE_STATUS = 0;
localparam int AVG_PROBE_IRQ = 1;
localparam int AVG_PROBE_COUNT = 2;

// =============================================================================
// Cycle-exact steps
// =============================================================================

function automatic longint avg_edge();
  return flw_tb_avg_timing_pkg::edges;
endfunction

// Returns at the falling edge after rising edge `last`
task automatic avg_wait_edge(longint last);
  do @(negedge clk); while (avg_edge() < last);
endtask

// An APB read whose setup phase ends at rising edge `setup`, or as soon
// after it as the bus allows; `seen` is the edge that ended its setup phase
task automatic avg_read_at(logic [11:0] address, longint setup, output logic [31:0] value,
                           output longint seen);
  avg_wait_edge(setup - 1);
  seen = avg_edge() + 1;
  apb.read(address, value);
endtask

// An APB write whose access phase ends at rising edge `access`
task automatic avg_write_at(logic [11:0] address, logic [31:0] data, longint access,
                            output longint seen);
  avg_wait_edge(access - 2);
  seen = avg_edge() + 2;
  apb.write(address, data);
endtask

task automatic avg_wait_count(ref int count, input int initial_count, input int limit,
                              input string what);
  int waited = 0;
  while (count == initial_count && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (count == initial_count) fail($sformatf("%s: not seen in %0d cycles", what, limit));
endtask

function automatic logic [31:0] avg_status_word(int outcome, int rejected, int reads, bit busy,
                                                bit held);
  return (32'(outcome) << 24) | (32'(rejected) << 16) | (32'(reads) << 4) | (32'(busy) << 1)
      | 32'(held);
endfunction

// Sectors placed on the track without the write path, `gap` bits apart
task automatic avg_place(int count, longint gap, ref flw_tb_sector sectors[$]);
  longint position = next_position;
  for (int i = 0; i < count; i++) begin
    flw_tb_sector sector = new(next_tag, LBA_W'({$urandom, $urandom}));
    bits_t        bits;
    int           codes[$];

    next_tag++;
    sector.track_start = position;
    sector.encode();
    bits = sector.expected_bits(0);
    expected_precomp(bits, precomp_table, codes);
    media.start_fragment(position);
    foreach (bits[k]) media.write_bit(bits[k], codes[k]);
    position += SECTOR_BITS + gap;
    sectors.push_back(sector);
  end
  next_position = position + SECTOR_PITCH;
  if (next_position + SECTOR_PITCH >= TRACK_BITS) next_position = 64'd2000;
endtask

// The rest of a merged read once its gate has fallen
task automatic avg_merged_tail(flw_tb_sector sector, logic [TAG_W-1:0] tag, int reads,
                               string what, output bit good, input int held = 1);
  flw_tb_read_packet packet;
  avg_wait_packet(tag, what, packet);
  good = avg_check_packet(packet, sector, 1'b1, what);
  avg_check_posted(AVG_MERGED, reads, what, held);
endtask

// =============================================================================
// Session opened behind a hard sector
// =============================================================================

// A hard sector and a sector behind it are read at a low SNR, and the session
// is opened in the data field of the first. AVG_STATUS and STATUS are read in
// turn until the accumulator is held.
task automatic test_avg_behind();
  flw_tb_sector      sectors[$];
  flw_tb_sector      hard;
  flw_tb_sector      behind;
  flw_tb_sector      sector;
  flw_tb_read_packet packet;
  status_t           word;
  logic [TAG_W-1:0]  tags[2];
  longint            depth_edge     [$];
  int                depth_value    [$];
  longint            held_edge      [$];
  bit                held_value     [$];
  longint            last_busy_edge = -1;
  longint            first_empty_edge = -1;
  longint            first_held_edge = -1;
  bit                good;

  avg_setup($urandom_range(7), AVG_HIGH_SNR_DB);
  avg_place(3, 2000, sectors);
  hard   = sectors[0];
  behind = sectors[1];
  sector = sectors[2];
  apb.write(REG_AVG_LBA_LO, sector.lba[31:0]);
  apb.write(REG_AVG_LBA_HI, 32'(sector.lba[47:32]));

  // Both sectors at 3 dB, where neither decodes in its first round
  media.snr_db = 3.0;
  foreach (tags[i]) tags[i] = avg_tag();
  hard.tag   = tags[0];
  behind.tag = tags[1];
  start_track_read(hard, (uniform() - 0.5) * 0.002);
  fork
    begin
      read_sector(hard, hard.lba);
      read_sector(behind, behind.lba);
      media.reading = 1'b0;
    end
    begin
      logic   [31:0] value;
      longint        seen;
      int            waited = 0;

      wait_read_position(real'(hard.track_start + HEADER_BITS + 12_000));
      apb.write(REG_AVG_CTRL, AVG_CTRL_EN | (32'(AVG_SIGN_LIMIT_RESET) << 8));
      while (first_held_edge < 0 && waited < 200_000) begin
        avg_read_at(REG_STATUS, avg_edge() + 1, value, seen);
        depth_edge.push_back(seen);
        depth_value.push_back(int'(value[7:4]));
        avg_read_at(REG_AVG_STATUS, avg_edge() + 1, value, seen);
        held_edge.push_back(seen);
        held_value.push_back(value[0]);
        if (value[0]) first_held_edge = seen;
        waited += 4;
      end
      avg_read_at(REG_STATUS, avg_edge() + 1, value, seen);
      depth_edge.push_back(seen);
      depth_value.push_back(int'(value[7:4]));
    end
  join
  media.snr_db = AVG_HIGH_SNR_DB;

  if (first_held_edge < 0) fail("accumulator never held behind the hard sector");
  foreach (depth_edge[i]) begin
    if (depth_value[i] != 0) last_busy_edge = depth_edge[i];
    else if (first_empty_edge < 0) first_empty_edge = depth_edge[i];
  end
  $display("queue depth last above zero at edge %0d, zero from edge %0d, HELD first read at %0d",
           last_busy_edge, first_empty_edge, first_held_edge);
  foreach (held_edge[i]) begin
    if (held_value[i] && held_edge[i] <= last_busy_edge) begin
      fail($sformatf("HELD read at edge %0d with the queue depth above zero at edge %0d",
                     held_edge[i], last_busy_edge));
    end
  end
  if (first_empty_edge >= 0 && first_held_edge > first_empty_edge + 3) begin
    fail($sformatf("HELD first read %0d cycles after the queue read empty",
                   first_held_edge - first_empty_edge));
  end
  if (depth_value[$] != 0) fail("queue not empty once the accumulator is held");

  // Both sectors delivered once, in order, the first after several passes
  packet = packet_of_tag(tags[0]);
  if (packet == null) fail("hard sector not delivered");
  else begin
    word = status_t'(packet.status);
    $display("hard sector: %s", status_text(word));
    if (word.passes < 2) fail($sformatf("hard sector took %0d passes", word.passes));
    if (word.overrun || word.lost_before || word.forced) begin
      fail("hard sector overrun, lost or forced");
    end
  end
  packet = packet_of_tag(tags[1]);
  if (packet == null) fail("sector behind the hard one not delivered");
  else begin
    word = status_t'(packet.status);
    $display("sector behind: %s", status_text(word));
    if (word.overrun || word.lost_before) fail("sector behind the hard one overrun or lost");
  end
  avg_check_silent("sectors before the session");

  avg_merged_read(sector, 1, 1'b1, "first read after the hold", good);
  if (!good) fail("first read after the hold not decoded");
  avg_merged_read(sector, 2, 1'b0, "second read after the hold", good);
  avg_close();
  avg_finish("top_avg_behind");
endtask

// =============================================================================
// Merge end and the release row
// =============================================================================

localparam int ROW_BITS = 256;
localparam int DET_PASS_CYCLES = 2420;

// Rows of a detector pass in a zone, the least distance from the last-pass
// row to the release row that the session rule allows
function automatic int avg_pass_rows(int zone);
  int bits_x7 = DET_PASS_CYCLES * zone_rate_x7(zone);
  return (bits_x7 + 7 * ROW_BITS - 1) / (7 * ROW_BITS);
endfunction

// An averaged read with a normal sector right behind it on the track, the
// release row at the session rule's least distance from last-pass row 0 in
// zone 3, where that distance is shortest against a merge pass
task automatic test_avg_release_edge();
  localparam int ZONE = 3;
  flw_tb_sector      sectors[$];
  flw_tb_sector      sector;
  flw_tb_sector      trailing;
  flw_tb_read_packet packet;
  status_t           word;
  logic [TAG_W-1:0]  tags[2];
  logic       [31:0] zone_ctrl;
  int                release_row = avg_pass_rows(ZONE);
  int                captures_before;
  longint            release_edge;
  longint            slack;
  bit                good;

  avg_setup(ZONE, AVG_HIGH_SNR_DB);
  avg_place(2, AVG_GATE_GAP_BITS, sectors);
  sector   = sectors[0];
  trailing = sectors[1];
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "read alone", good);
  if (!good) fail("read alone not decoded");

  apb.read(REG_ZONE_CTRL + 12'(8 * ZONE), zone_ctrl);
  apb.write(REG_ZONE_CTRL + 12'(8 * ZONE), {8'h0, 8'(release_row), 8'h0, zone_ctrl[7:0]});
  foreach (tags[i]) tags[i] = avg_tag();
  flw_tb_avg_pkg::expect_merge(1'b0);
  start_track_read(sector, (uniform() - 0.5) * 0.002);
  sector.tag   = tags[0];
  trailing.tag = tags[1];
  read_sector(sector, sector.lba);
  captures_before = flw_tb_avg_timing_pkg::captures;
  read_sector(trailing, trailing.lba);
  media.reading = 1'b0;

  avg_wait_packet(tags[1], "normal sector behind the averaged read", packet);
  if (!avg_check_packet(packet, trailing, 1'b0, "normal sector behind the averaged read")) begin
    fail("normal sector behind the averaged read not decoded");
  end
  packet = packet_of_tag(tags[0]);
  if (packet != null) begin
    word = status_t'(packet.status);
    void'(avg_check_packet(packet, sector, 1'b1, "averaged read before the release row"));
    if (!word.forced || word.result != RESULT_FAILED || packet.data.size() != 1) begin
      fail($sformatf("averaged read past its last-pass row: %s in %0d beats", status_text(word),
                     packet.data.size()));
    end
  end
  avg_check_posted(AVG_MERGED, 2, "averaged read before the release row");

  // The row count reaches the release row when row release_row - 1 is written
  if (flw_tb_avg_timing_pkg::captures != captures_before + 1) begin
    fail("no single capture of the normal sector followed the averaged read");
  end else begin
    release_edge = flw_tb_avg_timing_pkg::fill_edge[release_row-1];
    slack = release_edge - flw_tb_avg_timing_pkg::merge_done_edge;
    $display("zone %0d, release row %0d: merge from edge %0d to %0d, normal sector rows from %0d,",
             ZONE, release_row, flw_tb_avg_timing_pkg::merge_start_edge,
             flw_tb_avg_timing_pkg::merge_done_edge, flw_tb_avg_timing_pkg::fill_edge[0]);
    $display("  release row reached at edge %0d, %0d cycles after the merge's done cycle",
             release_edge, slack);
    if (flw_tb_avg_timing_pkg::merge_start_edge >= flw_tb_avg_timing_pkg::fill_edge[0]) begin
      fail("merge started after the capture of the normal sector began");
    end
    if (slack < 1) fail($sformatf("merge still ran %0d cycles at the release row", 1 - slack));
  end
  apb.write(REG_ZONE_CTRL + 12'(8 * ZONE), zone_ctrl);
  avg_close();
  avg_finish("top_avg_release_edge");
endtask

// =============================================================================
// Bank switches against merges
// =============================================================================

// Equalizer switch written with its access phase in the cycle of a merge
// start, found from the cycles between the last row of a capture and the
// merge start of an earlier read; then a target switch between two reads,
// with READS above zero and at zero
task automatic test_avg_bank_merge();
  flw_tb_sector sectors[$];
  flw_tb_sector sector;
  status_t      word;
  bit           good;
  longint       lead = -1;
  bit           hit = 1'b0;

  avg_setup($urandom_range(5), AVG_HIGH_SNR_DB);
  avg_place(1, AVG_GATE_GAP_BITS, sectors);
  sector = sectors[0];
  foreach (EQ_RESET[i]) apb.write(REG_EQ_SHADOW + 12'(4 * i), EQ_RESET[i]);
  apb.write(REG_TARGET_SHADOW, TARGET_RESET);
  avg_open(sector);

  for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
    logic   [TAG_W-1:0] tag;
    int                 starts;
    int                 captures;
    longint             access;
    longint             seen;
    logic        [31:0] value;
    longint             value_seen;

    // A read that sets the lead from the last captured row to the merge start
    flw_tb_avg_pkg::expect_merge(1'b1);
    tag = avg_tag();
    starts = flw_tb_avg_timing_pkg::merge_starts;
    avg_read(sector, tag);
    avg_wait_count(flw_tb_avg_timing_pkg::merge_starts, starts, 50_000, "merge start");
    if (flw_tb_avg_timing_pkg::fill_rows == AVG_FILL_ROWS) begin
      lead = flw_tb_avg_timing_pkg::merge_start_edge
          - flw_tb_avg_timing_pkg::fill_edge[AVG_FILL_ROWS-1];
    end
    avg_merged_tail(sector, tag, 1, $sformatf("attempt %0d: read before the switch", attempt),
                    good);
    $display("attempt %0d: merge start %0d cycles after the last captured row", attempt, lead);
    if (lead < 3) begin
      fail($sformatf("merge start %0d cycles after the last row, too soon to aim a write", lead));
      break;
    end

    // The switch at the predicted merge start
    flw_tb_avg_pkg::expect_merge(1'b0);
    tag = avg_tag();
    starts = flw_tb_avg_timing_pkg::merge_starts;
    captures = flw_tb_avg_timing_pkg::captures;
    fork
      avg_read(sector, tag);
      begin
        while (flw_tb_avg_timing_pkg::captures == captures
               || flw_tb_avg_timing_pkg::fill_rows < AVG_FILL_ROWS) begin
          @(negedge clk);
        end
        access = flw_tb_avg_timing_pkg::fill_edge[AVG_FILL_ROWS-1] + lead;
        avg_write_at(REG_BANK_SWITCH, 32'h1, access, seen);
        avg_read_at(REG_BANK_SWITCH, seen + 1, value, value_seen);
        if (value_seen == seen + 1 && !value[0]) begin
          fail("BANK_SWITCH read zero in the boundary cycle after the write");
        end
        avg_read_at(REG_BANK_SWITCH, seen + 3, value, value_seen);
        if (value[0]) fail("BANK_SWITCH still pending with the gate low after the data field");
      end
    join
    if (flw_tb_avg_timing_pkg::merge_starts != starts + 1) begin
      fail("no merge start for the read with the switch");
      break;
    end
    hit = seen == flw_tb_avg_timing_pkg::merge_start_edge;
    $display("attempt %0d: switch access phase ends at edge %0d, merge start cycle at %0d", attempt,
             seen, flw_tb_avg_timing_pkg::merge_start_edge);
    avg_merged_tail(sector, tag, 2, $sformatf("attempt %0d: read with the switch at its merge",
                                              attempt), good);
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_BANK);

    // The switch acts from the next read on, which is not merged
    avg_unmerged_read(sector, AVG_EQ_SET, 2, $sformatf("attempt %0d: read after the switch",
                                                        attempt), NO_CUT, word);
    apb.write(REG_AVG_CTRL, AVG_CTRL_EN | AVG_CTRL_CLEAR | (32'(AVG_SIGN_LIMIT_RESET) << 8));
    wait_cycles(4);
    if (!hit) $display("attempt %0d missed the merge start cycle", attempt);
  end
  if (!hit) fail("no switch met the merge start cycle in three attempts");

  // Target switch between two merged reads
  avg_merged_read(sector, 1, 1'b1, "first read of a new sum", good);
  apb.write(REG_BANK_SWITCH, 32'h2);
  wait_cycles(8);
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_BANK);
  avg_unmerged_read(sector, AVG_EQ_SET, 1, "read after a target switch", NO_CUT, word);
  avg_unmerged_read(sector, AVG_EQ_SET, 1, "second read after the target switch", NO_CUT, word);

  // With READS zero the next read starts a new record
  apb.write(REG_AVG_CTRL, AVG_CTRL_EN | AVG_CTRL_CLEAR | (32'(AVG_SIGN_LIMIT_RESET) << 8));
  wait_cycles(4);
  check_register(REG_AVG_STATUS, avg_status_word(AVG_EQ_SET, flw_tb_avg_pkg::model_rejected, 0,
                                                 1'b0, 1'b1), "AVG_STATUS after CLEAR");
  apb.write(REG_BANK_SWITCH, 32'h2);
  wait_cycles(8);
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_BANK);
  avg_merged_read(sector, 1, 1'b1, "read after a target switch with READS zero", good);
  avg_merged_read(sector, 2, 1'b0, "next read of that record", good);
  avg_close();
  avg_finish("top_avg_bank_merge");
endtask

// =============================================================================
// AVG_STATUS read at the posting edge
// =============================================================================

// Registers read around the predicted posting edge of merged reads. The
// posting edge is the edge that ends the cycle of o_merge_done, and the merge
// length of the first read predicts it for the others. Each read is judged
// by its actual setup edge against the actual posting edge.
task automatic test_avg_status_edge();
  flw_tb_sector sectors[$];
  flw_tb_sector sector;
  bit           good;
  longint       duration;
  int           plan_register[5][$];
  int           plan_offset  [5][$];
  bit           key_seen     [3][4];  // register, offset + 1 (0, +1, +2)
  string        names        [3] = '{"AVG_STATUS", "IRQ_STATUS", "CNT_AVG_MERGED"};

  plan_register[0] = '{AVG_PROBE_STATUS, AVG_PROBE_STATUS, AVG_PROBE_IRQ};
  plan_offset[0]   = '{-2, 0, 2};
  plan_register[1] = '{AVG_PROBE_STATUS, AVG_PROBE_STATUS, AVG_PROBE_COUNT};
  plan_offset[1]   = '{-1, 1, 3};
  plan_register[2] = '{AVG_PROBE_IRQ, AVG_PROBE_IRQ, AVG_PROBE_COUNT};
  plan_offset[2]   = '{-1, 1, 3};
  plan_register[3] = '{AVG_PROBE_COUNT, AVG_PROBE_COUNT, AVG_PROBE_IRQ};
  plan_offset[3]   = '{0, 2, 4};
  plan_register[4] = '{AVG_PROBE_COUNT, AVG_PROBE_COUNT, AVG_PROBE_STATUS};
  plan_offset[4]   = '{-1, 1, 3};

  avg_setup($urandom_range(7), AVG_HIGH_SNR_DB);
  avg_place(1, AVG_GATE_GAP_BITS, sectors);
  sector = sectors[0];
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "first read", good);
  duration = flw_tb_avg_timing_pkg::merge_done_edge - flw_tb_avg_timing_pkg::merge_start_edge;
  $display("first merge: %0d cycles from start to done", duration);

  foreach (plan_register[p]) begin
    logic   [TAG_W-1:0] tag = avg_tag();
    int                 reads = p + 2;
    int                 starts = flw_tb_avg_timing_pkg::merge_starts;
    int                 previous_rejected = flw_tb_avg_pkg::model_rejected;
    longint             predicted;
    longint             posting;
    logic        [31:0] baseline;
    longint             baseline_seen;
    logic        [31:0] values[$];
    longint             seen[$];
    logic        [31:0] old_status;
    logic        [31:0] new_status;
    string              what = $sformatf("read %0d", reads);

    flw_tb_avg_pkg::expect_merge(1'b0);
    avg_read(sector, tag);
    avg_wait_count(flw_tb_avg_timing_pkg::merge_starts, starts, 50_000, "merge start");
    predicted = flw_tb_avg_timing_pkg::merge_start_edge + duration;
    avg_read_at(REG_AVG_STATUS, predicted - 24, baseline, baseline_seen);
    for (int k = 0; k < plan_register[p].size(); k++) begin
      logic   [31:0] value;
      longint        edge_seen;
      logic   [11:0] address = (plan_register[p][k] == AVG_PROBE_STATUS) ? REG_AVG_STATUS
                             : (plan_register[p][k] == AVG_PROBE_IRQ) ? REG_IRQ_STATUS
                             : REG_CNT_AVG_MERGED;
      avg_read_at(address, predicted + plan_offset[p][k], value, edge_seen);
      values.push_back(value);
      seen.push_back(edge_seen);
    end
    if (flw_tb_avg_timing_pkg::merge_dones != starts + 1) begin
      fail($sformatf("%s: merge not done", what));
    end
    posting = flw_tb_avg_timing_pkg::merge_done_edge;
    $display("%s: merge of %0d cycles, posting edge %0d, predicted %0d", what,
             posting - flw_tb_avg_timing_pkg::merge_start_edge, posting, predicted);

    old_status = avg_status_word(AVG_MERGED, previous_rejected, reads - 1, 1'b1, 1'b1);
    new_status = avg_status_word(AVG_MERGED, flw_tb_avg_pkg::model_rejected, reads, 1'b0, 1'b1);
    if (baseline !== old_status) begin
      fail($sformatf("%s: AVG_STATUS %08h in the merge, expected %08h", what, baseline,
                     old_status));
    end
    foreach (values[k]) begin
      int    offset = int'(seen[k] - posting);
      int    kind = plan_register[p][k];
      bit    after = (kind == AVG_PROBE_STATUS) ? offset >= 1 : offset >= 2;
      string label = $sformatf("%s: %s set up %0d cycles after the posting edge", what,
                               names[kind], offset);
      if (offset >= 0 && offset <= 2) key_seen[kind][offset+1] = 1'b1;
      if (offset == -1 && kind == AVG_PROBE_STATUS) key_seen[kind][0] = 1'b1;
      case (kind)
        AVG_PROBE_STATUS: begin
          if (values[k] !== (after ? new_status : old_status)) begin
            fail($sformatf("%s: %08h, expected %08h (%s)", label, values[k],
                           after ? new_status : old_status, (values[k] === old_status
                           || values[k] === new_status) ? "the other side" : "a mix"));
          end
        end
        AVG_PROBE_IRQ: begin
          if (values[k][IRQ_AVG] !== after) begin
            fail($sformatf("%s: AVG bit %0d, expected %0d", label, values[k][IRQ_AVG], after));
          end
        end
        default: begin
          if (values[k] !== 32'(avg_merged_posts + int'(after))) begin
            fail($sformatf("%s: %0d, expected %0d", label, values[k],
                           avg_merged_posts + int'(after)));
          end
        end
      endcase
      $display("%s: %08h", label, values[k]);
    end
    avg_merged_tail(sector, tag, reads, what, good);
  end

  // Every key cycle was reached
  if (!key_seen[AVG_PROBE_STATUS][1]) fail("no AVG_STATUS read set up in the posting cycle");
  if (!key_seen[AVG_PROBE_STATUS][2]) fail("no AVG_STATUS read set up in the cycle after it");
  for (int kind = AVG_PROBE_IRQ; kind <= AVG_PROBE_COUNT; kind++) begin
    if (!key_seen[kind][2] || !key_seen[kind][3]) begin
      fail($sformatf("%s not read set up one and two cycles after the posting edge",
                     names[kind]));
    end
  end
  avg_close();
  avg_finish("top_avg_status_edge");
endtask

// =============================================================================
// Interpolator error
// =============================================================================

// The loop's tracking range is ZONE_FREQ plus or minus 2^16, taken when the
// fragment starts. Moving ZONE_FREQ in the data field by a little more than
// that must leave the read alone.
localparam logic [31:0] AVG_FREQ_STEP = 32'h0001_0400;

// STAT_CLEAR clears the averaging counters with the others
task automatic avg_stat_clear();
  apb.write(REG_STAT_CLEAR, 32'h1);
  avg_merged_posts   = 0;
  avg_unmerged_posts = 0;
endtask

// Head speed past the loop's range: ZONE_FREQ of zone z is 56 / (28 + 3z)
// samples a bit, and the range 2^16 of Q2.22 is (28 + 3z) / 3584 of it
function automatic real avg_range_offset(int zone);
  real range = real'(zone_rate_x7(zone)) / 3584.0;
  return range + range * range + 0.0002;
endfunction

// Raises the head speed linearly over `cycles` from data bit 4,000 on
task automatic avg_ramp_offset(flw_tb_sector sector, real offset, int cycles);
  real base;
  wait_read_position(real'(sector.track_start + HEADER_BITS + 4000));
  base = media.read_step;
  for (int i = 1; i <= cycles; i++) begin
    @(posedge clk);
    media.read_step = base * (1.0 + offset * real'(i) / real'(cycles));
  end
endtask

task automatic test_avg_itr();
  flw_tb_sector      sectors[$];
  flw_tb_sector      sector;
  flw_tb_read_packet packet;
  status_t           word;
  logic       [31:0] frequency;
  logic       [31:0] value;
  logic       [31:0] avg_value;
  logic [TAG_W-1:0]  tag;
  int                zone = $urandom_range(7);
  int                lead = $urandom_range(12, 2);
  int                reads = 1;
  int                starts;
  int                outcome;
  bit                itr_reached = 1'b0;
  bit                good;

  avg_setup(zone, AVG_HIGH_SNR_DB);
  avg_place(1, AVG_GATE_GAP_BITS, sectors);
  sector = sectors[0];
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "first read", good);
  if (!good) fail("first read not decoded");
  apb.read(REG_ZONE_FREQ + 12'(8 * zone), frequency);

  // ZONE_FREQ rewritten a few cycles before the gate rises, so the error is
  // the sector's own and the read must not merge
  avg_stat_clear();
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ITR);
  tag = avg_tag();
  sector.tag = tag;
  start_track_read(sector, 0.0);
  wait_head(real'(sector.track_start) - real'(lead + 3) * zone_bits_per_cycle(zone));
  apb.write(REG_ZONE_FREQ + 12'(8 * zone), frequency + 32'h1);
  read_sector(sector, sector.lba);
  media.reading = 1'b0;
  sector.tag = sectors[0].tag;
  avg_wait_packet(tag, "read with ZONE_FREQ written before its gate", packet);
  word = (packet == null) ? '0 : status_t'(packet.status);
  apb.read(REG_STATUS, value);
  if (!value[0]) fail("STATUS.ITR_ERROR clear after ZONE_FREQ was written before the gate");
  apb.read(REG_AVG_STATUS, avg_value);
  $display("ZONE_FREQ written %0d cycles before the gate: itr_error %0d, outcome %0d", lead,
           word.itr_error, avg_value[27:24]);
  if (!word.itr_error) fail("itr_error clear after ZONE_FREQ was written before the gate");
  void'(avg_check_packet(packet, sector, 1'b0, "read with ZONE_FREQ written before its gate"));
  avg_check_posted(AVG_ITR_ERROR, reads, "read with ZONE_FREQ written before its gate");
  apb.write(REG_ZONE_FREQ + 12'(8 * zone), frequency);
  wait_cycles(100);

  // The head speeds up in the data field to just past the tracking range
  avg_stat_clear();
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ITR);
  tag = avg_tag();
  sector.tag = tag;
  flw_tb_avg_pkg::merge_optional = 1'b1;
  starts = flw_tb_avg_timing_pkg::merge_starts;
  start_track_read(sector, 0.0);
  fork
    read_sector(sector, sector.lba);
    avg_ramp_offset(sector, avg_range_offset(zone), 3000);
  join
  media.reading = 1'b0;
  sector.tag = sectors[0].tag;
  avg_wait_packet(tag, "read with the head speeding up", packet);
  flw_tb_avg_pkg::merge_optional = 1'b0;
  word = (packet == null) ? '0 : status_t'(packet.status);
  outcome = avg_outcome_of(word);
  apb.read(REG_STATUS, value);
  $display("head sped up by %0.4f%%: %s, STATUS %08h", 100.0 * avg_range_offset(zone),
           status_text(word), value);
  if (word.itr_error && !value[0]) fail("itr_error without STATUS.ITR_ERROR");
  if (outcome == AVG_MERGED) reads++;
  void'(avg_check_packet(packet, sector, outcome == AVG_MERGED, "read with the head speeding up"));
  avg_check_posted(outcome, reads, "read with the head speeding up");
  if ((flw_tb_avg_timing_pkg::merge_starts != starts) != (outcome == AVG_MERGED)) begin
    fail("merge start and outcome of the read with the head speeding up disagree");
  end
  if (outcome == AVG_ITR_ERROR) itr_reached = 1'b1;
  wait_cycles(100);

  // ZONE_FREQ moved in the data field, which the fragment's loop does not see
  avg_stat_clear();
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ITR);
  tag = avg_tag();
  sector.tag = tag;
  flw_tb_avg_pkg::merge_optional = 1'b1;
  start_track_read(sector, 0.0);
  fork
    read_sector(sector, sector.lba);
    begin
      wait_read_position(real'(sector.track_start + HEADER_BITS + 12_000));
      apb.write(REG_ZONE_FREQ + 12'(8 * zone), frequency + AVG_FREQ_STEP);
    end
  join
  media.reading = 1'b0;
  sector.tag = sectors[0].tag;
  avg_wait_packet(tag, "read with ZONE_FREQ moved in its data", packet);
  flw_tb_avg_pkg::merge_optional = 1'b0;
  apb.write(REG_ZONE_FREQ + 12'(8 * zone), frequency);
  word = (packet == null) ? '0 : status_t'(packet.status);
  if (word.itr_error) fail("read with ZONE_FREQ moved in its data has itr_error");
  if (word.cycle_slip) fail("read with ZONE_FREQ moved in its data slipped");
  apb.read(REG_STATUS, value);
  if (value[0]) fail("STATUS.ITR_ERROR set by a ZONE_FREQ write in the data field");
  reads++;
  void'(avg_check_packet(packet, sector, 1'b1, "read with ZONE_FREQ moved in its data"));
  avg_check_posted(AVG_MERGED, reads, "read with ZONE_FREQ moved in its data");
  if (!itr_reached) fail("the head speeding up past the loop's range gave another outcome");

  // The zone's frequency put back long before the next gate
  wait_cycles(100);
  avg_stat_clear();
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ITR);
  avg_merged_read(sector, reads + 1, 1'b0, "read after the error", good);
  if (!good) fail("read after the error not decoded");
  apb.read(REG_STATUS, value);
  if (value[0]) fail("STATUS.ITR_ERROR set by the read after the error");
  avg_close();
  avg_finish("top_avg_itr");
endtask

// =============================================================================
// EN and CLEAR in the announced and decoding phases
// =============================================================================

// A write while the read is announced, its access phase before the first row
// of its capture
task automatic avg_write_announced(flw_tb_sector sector, logic [TAG_W-1:0] tag,
                                   logic [31:0] ctrl, string what);
  int     captures = flw_tb_avg_timing_pkg::captures;
  longint access;
  fork
    avg_read(sector, tag);
    begin
      while (!tb.read_gate) @(negedge clk);
      @(negedge clk);
      access = avg_edge() + 2;
      apb.write(REG_AVG_CTRL, ctrl);
      if (flw_tb_avg_timing_pkg::captures != captures) begin
        fail($sformatf("%s: write after the capture began", what));
      end
    end
  join
  // Row 0 is written a row's time after the data start at the earliest
  if (flw_tb_avg_timing_pkg::captures != captures + 1) begin
    fail($sformatf("%s: no capture", what));
  end else begin
    longint row_cycles = longint'(real'(ROW_BITS) / zone_bits_per_cycle(current_zone)) + 1;
    $display("%s: write at edge %0d, first row at edge %0d", what, access,
             flw_tb_avg_timing_pkg::fill_edge[0]);
    if (flw_tb_avg_timing_pkg::fill_edge[0] - access <= row_cycles) begin
      fail($sformatf("%s: write not shown to precede the data start", what));
    end
  end
endtask

// A write while the merged read is decoded: after its merge, with the detector
// reading, before its packet
task automatic avg_write_decoding(logic [TAG_W-1:0] tag, logic [31:0] ctrl, int starts,
                                  string what, output longint access);
  longint reads_before;
  avg_wait_count(flw_tb_avg_timing_pkg::merge_dones, starts, 50_000, {what, ": merge done"});
  reads_before = flw_tb_avg_timing_pkg::det_reads;
  while (flw_tb_avg_timing_pkg::det_reads < reads_before + 40) @(negedge clk);
  access = avg_edge() + 2;
  apb.write(REG_AVG_CTRL, ctrl);
  if (packet_of_tag(tag) != null) fail($sformatf("%s: packet delivered before the write", what));
  $display("%s: write at edge %0d, %0d cycles after the merge", what, access,
           access - flw_tb_avg_timing_pkg::merge_done_edge);
endtask

task automatic test_avg_phases();
  flw_tb_sector      sectors[$];
  flw_tb_sector      sector;
  flw_tb_read_packet packet;
  logic [TAG_W-1:0]  tag;
  logic       [31:0] value;
  longint            access;
  longint            seen;
  int                starts;
  bit                good;
  logic       [31:0] enabled = AVG_CTRL_EN | (32'(AVG_SIGN_LIMIT_RESET) << 8);

  avg_setup($urandom_range(7), AVG_HIGH_SNR_DB);
  avg_place(1, AVG_GATE_GAP_BITS, sectors);
  sector = sectors[0];
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "first read", good);

  // CLEAR while announced: the read merges under the old sum, then READS is zero
  flw_tb_avg_pkg::expect_merge(1'b0);
  tag = avg_tag();
  avg_write_announced(sector, tag, enabled | AVG_CTRL_CLEAR, "CLEAR while announced");
  avg_merged_tail(sector, tag, 0, "read with CLEAR while announced", good);
  check_register(REG_AVG_CTRL, enabled, "AVG_CTRL after the clear");
  avg_merged_read(sector, 1, 1'b1, "read after the clear", good);
  avg_merged_read(sector, 2, 1'b0, "second read after the clear", good);

  // CLEAR while decoding: no averaged read is in process, so it acts at once
  flw_tb_avg_pkg::expect_merge(1'b0);
  tag = avg_tag();
  starts = flw_tb_avg_timing_pkg::merge_dones;
  fork
    avg_read(sector, tag);
    begin
      avg_write_decoding(tag, enabled | AVG_CTRL_CLEAR, starts, "CLEAR while decoding", access);
      avg_read_at(REG_AVG_CTRL, access + 1, value, seen);
      if (seen == access + 1 && !value[1]) fail("CLEAR reads zero in the cycle after its write");
      avg_read_at(REG_AVG_STATUS, access + 3, value, seen);
      if (value[8:4] != 0) begin
        fail($sformatf("READS %0d in the third cycle after CLEAR while decoding", value[8:4]));
      end
      avg_read_at(REG_AVG_CTRL, access + 5, value, seen);
      if (value[1]) fail("CLEAR still pending with no averaged read in process");
    end
  join
  avg_merged_tail(sector, tag, 0, "read with CLEAR while decoding", good);
  if (!good) fail("read with CLEAR while decoding not decoded");
  avg_merged_read(sector, 1, 1'b1, "read after the clear while decoding", good);

  // EN cleared while announced: the read merges, then the accumulator is freed
  flw_tb_avg_pkg::expect_merge(1'b0);
  tag = avg_tag();
  avg_write_announced(sector, tag, AVG_CTRL_RESET, "EN cleared while announced");
  avg_merged_tail(sector, tag, 2, "read with EN cleared while announced", good, 0);
  begin
    logic [TAG_W-1:0] single = avg_tag();
    avg_read(sector, single);
    avg_wait_packet(single, "read after the session", packet);
    if (!avg_check_packet(packet, sector, 1'b0, "read after the session")) begin
      fail("read after the session not decoded");
    end
    avg_check_silent("read after the session");
  end

  // EN cleared while decoding: the read has posted, so the accumulator is freed
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "read of a new session", good);
  flw_tb_avg_pkg::expect_merge(1'b0);
  tag = avg_tag();
  starts = flw_tb_avg_timing_pkg::merge_dones;
  fork
    avg_read(sector, tag);
    begin
      avg_write_decoding(tag, AVG_CTRL_RESET, starts, "EN cleared while decoding", access);
      avg_read_at(REG_AVG_STATUS, access + 5, value, seen);
      if (value[0]) fail("accumulator held in the fifth cycle after EN cleared while decoding");
    end
  join
  avg_merged_tail(sector, tag, 2, "read with EN cleared while decoding", good, 0);
  if (!good) fail("read with EN cleared while decoding not decoded");
  avg_finish("top_avg_phases");
endtask

task automatic run_avg_meet_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_avg_behind":       test_avg_behind();
    "top_avg_release_edge": test_avg_release_edge();
    "top_avg_bank_merge":   test_avg_bank_merge();
    "top_avg_status_edge":  test_avg_status_edge();
    "top_avg_itr":          test_avg_itr();
    "top_avg_phases":       test_avg_phases();
    default:                found = 1'b0;
  endcase
endtask
