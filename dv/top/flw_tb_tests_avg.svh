// =============================================================================
// flw_tb_tests_avg.svh : top-level tests of multi-read averaging
// =============================================================================

localparam logic [11:0] REG_AVG_CTRL = 12'h1D0;
localparam logic [11:0] REG_AVG_LBA_LO = 12'h1D4;
localparam logic [11:0] REG_AVG_LBA_HI = 12'h1D8;
localparam logic [11:0] REG_AVG_STATUS = 12'h1DC;
localparam logic [11:0] REG_CNT_AVG_MERGED = 12'h248;
localparam logic [11:0] REG_CNT_AVG_UNMERGED = 12'h24C;

localparam int IRQ_AVG = 11;
localparam logic [31:0] AVG_CTRL_EN = 32'h0000_0001;
localparam logic [31:0] AVG_CTRL_CLEAR = 32'h0000_0002;
localparam logic [31:0] AVG_CTRL_RESET = 32'h0000_4000;
localparam int AVG_SIGN_LIMIT_RESET = 64;

// Near the SNR at which a single read fails about half the sectors. Single
// reads of top_avg_session decoded 6 of 12 sectors at 3.45 dB and 9 of 12 at
// 3.5 dB in zone 7, and 6 of 12 at 3.4 dB in zone 0 (seed 2). The test runs
// at +snr=3.5.
localparam real AVG_SNR_DB = 3.6;
localparam real AVG_HIGH_SNR_DB = 24.0;
localparam int AVG_WAIT_CYCLES = 400_000;

// Tallies of the outcomes posted, for the averaging counters
int avg_merged_posts;
int avg_unmerged_posts;

// =============================================================================
// Session steps
// =============================================================================

typedef struct packed {
  logic [3:0] outcome;
  logic [7:0] rejected;
  logic [4:0] reads;
  logic       busy;
  logic       held;
} avg_status_view_t;

function automatic avg_status_view_t avg_fields(logic [31:0] value);
  avg_status_view_t view;
  view.held     = value[0];
  view.busy     = value[1];
  view.reads    = value[8:4];
  view.rejected = value[23:16];
  view.outcome  = value[27:24];
  return view;
endfunction

// Outcome of an averaged read from the flags of its own status word, in the
// order of the checks, with the accumulator held and no set change
function automatic int avg_outcome_of(status_t word);
  if (word.no_sync) return AVG_NO_SYNC;
  if (word.truncated || word.overrun) return AVG_TRUNCATED;
  if (word.cycle_slip) return AVG_SLIP;
  if (word.itr_error) return AVG_ITR_ERROR;
  return AVG_MERGED;
endfunction

task automatic avg_setup(int zone, real snr_db, logic [31:0] ctrl_extra = '0);
  case_setup(zone, snr_db, 0.0, ctrl_extra);
  flw_tb_avg_pkg::start(1'b1);
  avg_merged_posts   = 0;
  avg_unmerged_posts = 0;
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_AVG);
endtask

task automatic avg_wait_held(bit held, string what);
  logic [31:0] value;
  int          reads = 0;
  do begin
    apb.read(REG_AVG_STATUS, value);
    reads++;
  end while (value[0] != held && reads < 2000);
  if (value[0] != held) fail($sformatf("%s: AVG_STATUS.HELD stays %0d", what, value[0]));
endtask

// Opens a session on a sector and waits until the accumulator is held
task automatic avg_open(flw_tb_sector sector, int sign_limit = AVG_SIGN_LIMIT_RESET,
                        bit wait_held = 1'b1);
  apb.write(REG_AVG_LBA_LO, sector.lba[31:0]);
  apb.write(REG_AVG_LBA_HI, 32'(sector.lba[47:32]));
  apb.write(REG_AVG_CTRL, AVG_CTRL_EN | (32'(sign_limit) << 8));
  if (wait_held) avg_wait_held(1'b1, "session opened");
endtask

task automatic avg_close(bit wait_free = 1'b1);
  apb.write(REG_AVG_CTRL, AVG_CTRL_RESET);
  if (wait_free) avg_wait_held(1'b0, "session closed");
endtask

// One read of a sector under its own tag, with a new frequency offset
task automatic avg_read(flw_tb_sector sector, logic [TAG_W-1:0] tag, int cut = NO_CUT);
  logic [TAG_W-1:0] written_tag = sector.tag;
  sector.tag = tag;
  start_track_read(sector, (uniform() - 0.5) * 0.002);
  read_sector(sector, sector.lba, cut);
  media.reading = 1'b0;
  sector.tag = written_tag;
endtask

function automatic logic [TAG_W-1:0] avg_tag();
  return next_tag++;
endfunction

task automatic avg_wait_packet(logic [TAG_W-1:0] tag, string what,
                               output flw_tb_read_packet packet);
  int waited = 0;
  packet = packet_of_tag(tag);
  while (packet == null && waited < AVG_WAIT_CYCLES) begin
    @(posedge clk);
    waited++;
    packet = packet_of_tag(tag);
  end
  if (packet == null) fail($sformatf("%s: tag %0d not delivered", what, tag));
endtask

// AVG_STATUS, the interrupt and the counters after an averaged read
// A reads or held of -1 is not checked
task automatic avg_check_posted(int outcome, int reads, string what, int held = 1);
  logic [31:0]      value;
  avg_status_view_t view;

  if (outcome == AVG_MERGED) avg_merged_posts++;
  else avg_unmerged_posts++;
  apb.read(REG_AVG_STATUS, value);
  view = avg_fields(value);
  $display("%s: AVG_STATUS %08h (outcome %0d, reads %0d, rejected %0d, held %0d)", what, value,
           view.outcome, view.reads, view.rejected, view.held);
  if (int'(view.outcome) != outcome) begin
    fail($sformatf("%s: outcome %0d, expected %0d", what, view.outcome, outcome));
  end
  if (reads >= 0 && int'(view.reads) != reads) begin
    fail($sformatf("%s: READS %0d, expected %0d", what, view.reads, reads));
  end
  if (held >= 0 && int'(view.held) != held) begin
    fail($sformatf("%s: HELD %0d, expected %0d", what, view.held, held));
  end
  if (view.busy) fail($sformatf("%s: BUSY with no merge due", what));
  if (outcome == AVG_MERGED && int'(view.rejected) != flw_tb_avg_pkg::model_rejected) begin
    fail($sformatf("%s: REJECTED %0d, model %0d", what, view.rejected,
                   flw_tb_avg_pkg::model_rejected));
  end

  apb.read(REG_IRQ_STATUS, value);
  if (!value[IRQ_AVG]) fail($sformatf("%s: IRQ_STATUS %08h without AVG", what, value));
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_AVG);
  check_register(REG_CNT_AVG_MERGED, 32'(avg_merged_posts), {what, ": CNT_AVG_MERGED"});
  check_register(REG_CNT_AVG_UNMERGED, 32'(avg_unmerged_posts), {what, ": CNT_AVG_UNMERGED"});
endtask

// No outcome posted since the last check
task automatic avg_check_silent(string what);
  logic [31:0] value;
  apb.read(REG_IRQ_STATUS, value);
  if (value[IRQ_AVG]) begin
    fail($sformatf("%s: IRQ_STATUS.AVG set by a sector that is no averaged read", what));
  end
  check_register(REG_CNT_AVG_MERGED, 32'(avg_merged_posts), {what, ": CNT_AVG_MERGED"});
  check_register(REG_CNT_AVG_UNMERGED, 32'(avg_unmerged_posts), {what, ": CNT_AVG_UNMERGED"});
endtask

// Packet of a read: a good result carries the written payload, and a merged
// read reports the model's new erasure span
function automatic bit avg_check_packet(flw_tb_read_packet packet, flw_tb_sector sector,
                                        bit merged, string what);
  status_t word;
  bit      good;

  if (packet == null) return 1'b0;
  word = status_t'(packet.status);
  good = word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED;
  $display("%s tag %0d: %s", what, packet.tag, status_text(word));
  if (good && !(word.crc_ok && word.syndrome_zero)) begin
    fail($sformatf("%s: good result without crc_ok and syndrome_zero", what));
  end
  if (good && !payload_matches(packet, sector)) begin
    fail($sformatf("%s: payload differs from the written one", what));
  end
  if (word.result != RESULT_NO_DATA && !word.forced && packet.data.size() != SECTOR_BEATS) begin
    fail($sformatf("%s: %0d beats", what, packet.data.size()));
  end
  if (word.overrun || word.lost_before) fail($sformatf("%s: overrun or lost sector", what));
  if (merged) begin
    int start_expected = 0;
    int len_expected = 0;
    if (flw_tb_avg_pkg::model_span_lo <= flw_tb_avg_pkg::model_span_hi) begin
      start_expected = flw_tb_avg_pkg::model_span_lo;
      len_expected = flw_tb_avg_pkg::model_span_hi - flw_tb_avg_pkg::model_span_lo + 1;
    end
    if (int'(word.erase_start) != start_expected || int'(word.erase_len) != len_expected) begin
      fail($sformatf("%s: erasure %0d+%0d, model %0d+%0d", what, word.erase_start,
                     word.erase_len, start_expected, len_expected));
    end
  end
  return good;
endfunction

// A read that the test expects merged: model entry, read, and every check
task automatic avg_merged_read(flw_tb_sector sector, int reads, bit clear_before, string what,
                               output bit good);
  logic              [TAG_W-1:0] tag = avg_tag();
  flw_tb_read_packet             packet;

  flw_tb_avg_pkg::expect_merge(clear_before);
  avg_read(sector, tag);
  avg_wait_packet(tag, what, packet);
  good = avg_check_packet(packet, sector, 1'b1, what);
  avg_check_posted(AVG_MERGED, reads, what);
endtask

// A read that the test expects not merged
task automatic avg_unmerged_read(flw_tb_sector sector, int outcome, int reads, string what,
                                 int cut = NO_CUT, output status_t word);
  logic              [TAG_W-1:0] tag = avg_tag();
  flw_tb_read_packet             packet;

  avg_read(sector, tag, cut);
  avg_wait_packet(tag, what, packet);
  void'(avg_check_packet(packet, sector, 1'b0, what));
  word = (packet == null) ? '0 : status_t'(packet.status);
  avg_check_posted(outcome, reads, what);
endtask

function automatic void avg_finish(string name);
  flw_tb_avg_pkg::check_plan_done(name);
  $display("%s: %0d merges, longest %0d cycles; %0d detector row reads checked, %0d averaged",
           name, flw_tb_avg_pkg::merges_done, flw_tb_avg_pkg::merge_cycles_max,
           flw_tb_avg_pkg::rows_checked, flw_tb_avg_pkg::rows_averaged_checked);
  if (flw_tb_avg_pkg::merges_done > 0 && flw_tb_avg_pkg::rows_averaged_checked == 0) begin
    fail("no detector read of an averaged row was checked");
  end
  check_delivery_order();
endfunction

// =============================================================================
// Tests
// =============================================================================

// Sectors read four times each, in a session of their own, near the SNR at
// which a single read fails half the sectors
task automatic test_avg_session();
  flw_tb_sector sectors[$];
  int           count = 2;
  int           reads = 4;
  int           zone = $urandom_range(7);
  real          snr_db = AVG_SNR_DB;
  int           good_on_read[4] = '{default: 0};
  int           good_first = 0;
  int           good_last = 0;
  int           recovered = 0;
  int           unmerged = 0;

  void'($value$plusargs("avg_sectors=%d", count));
  void'($value$plusargs("snr=%f", snr_db));
  void'($value$plusargs("zone=%d", zone));
  void'($value$plusargs("avg_reads=%d", reads));
  if (reads < 1 || reads > 4) fail($sformatf("+avg_reads=%0d outside 1 to 4", reads));
  avg_setup(zone, snr_db);
  write_sectors(count, sectors);

  // Sector positions wrap on the track, so a later sector would overwrite
  // an earlier one and the earlier sector's reads return a foreign codeword
  foreach (sectors[s]) begin
    for (int other = 0; other < s; other++) begin
      if (sectors[other].track_start == sectors[s].track_start) begin
        fail($sformatf("sector %0d written over sector %0d; +avg_sectors=%0d exceeds the track",
                       s, other, count));
      end
    end
  end

  foreach (sectors[s]) begin
    int    merged = 0;
    int    first_good = 0;
    bit    clear_due = 1'b1;
    bit    average_good = 1'b0;
    string marks = "";  // a read is M merged or U not, and + decoded or - not

    avg_open(sectors[s]);
    for (int read = 1; read <= reads; read++) begin
      logic              [TAG_W-1:0] tag = avg_tag();
      flw_tb_read_packet             packet;
      status_t                       word;
      int                            outcome;
      bit                            good;
      string                         what = $sformatf("sector %0d read %0d", s, read);

      flw_tb_avg_pkg::expect_merge(clear_due);
      avg_read(sectors[s], tag);
      avg_wait_packet(tag, what, packet);
      word = (packet == null) ? '0 : status_t'(packet.status);

      // Near the decoder's limit noise alone can hide both marks or upset the
      // postamble check, so the outcome follows the read's own flags. The
      // planned merge of a read that must not merge is taken back.
      outcome = avg_outcome_of(word);
      if (outcome == AVG_MERGED) begin
        merged++;
        clear_due = 1'b0;
      end else begin
        if (flw_tb_avg_pkg::clear_plan.size() != 0) void'(flw_tb_avg_pkg::clear_plan.pop_back());
        unmerged++;
      end

      good = avg_check_packet(packet, sectors[s], outcome == AVG_MERGED, what);
      avg_check_posted(outcome, merged, what);
      if (word.forced) fail($sformatf("%s: released by force while read alone", what));
      if (outcome == AVG_MERGED) average_good = good;
      else if (merged == 0) average_good = good;
      good_on_read[read-1] += good;
      if (good && first_good == 0) first_good = read;
      marks = {marks, $sformatf(" %s%s", outcome == AVG_MERGED ? "M" : "U", good ? "+" : "-")};
    end
    avg_close();
    $display("sector %0d: reads%s, %0d merged, first decoded on read %0d", s, marks, merged,
             first_good);
    if (first_good == 1) good_first++;
    if (first_good != 0) recovered++;
    good_last += average_good;
  end
  $display("SNR %0.2f dB zone %0d: %0d of %0d sectors decoded on one read, %0d at the last merge",
           snr_db, zone, good_first, count, good_last);
  $display("%0d sectors decoded by some read, %0d of %0d reads not merged", recovered, unmerged,
           reads * count);
  $display("decoded on read 1 to 4: %0d %0d %0d %0d", good_on_read[0], good_on_read[1],
           good_on_read[2], good_on_read[3]);
  if (good_last < good_first) begin
    fail("fewer sectors decoded after the last merged read than after the first read");
  end
  avg_finish("top_avg_session");
endtask

// A pop on the first read healed by the second, a pop in rows that every
// read has added, and a read with a sign limit of zero
task automatic test_avg_pop();
  flw_tb_sector sectors[$];
  flw_tb_sector sector;
  int           pops[4] = '{256 * 60 + 120, 256 * 61 + 120, 0, 256 * 20 + 120};
  real          decays[4] = '{150.0, 500.0, 0.0, 300.0};
  int           span_lo[2];
  int           span_hi[2];
  bit           good;

  avg_setup($urandom_range(5), AVG_HIGH_SNR_DB, CTRL_TA_EN);
  write_sectors(1, sectors);
  sector = sectors[0];
  avg_open(sector);
  for (int read = 0; read < 5; read++) begin
    logic              [TAG_W-1:0] tag = avg_tag();
    flw_tb_read_packet             packet;
    status_t                       word;
    string                         what = $sformatf("read %0d", read + 1);

    media.ta_position.delete();
    media.ta_amplitude.delete();
    media.ta_decay.delete();
    if (read < 4 && decays[read] > 0.0) begin
      media.add_ta(real'(sector.track_start + HEADER_BITS + pops[read]), 4.5, decays[read]);
    end
    // A low SNR and a limit of zero, so that sign disagreements reject rows
    if (read == 4) begin
      media.snr_db = 8.0;
      apb.write(REG_AVG_CTRL, AVG_CTRL_EN);
    end
    flw_tb_avg_pkg::expect_merge(read == 0);
    avg_read(sector, tag);
    avg_wait_packet(tag, what, packet);
    good = avg_check_packet(packet, sector, 1'b1, what);
    avg_check_posted(AVG_MERGED, read + 1, what);
    if (packet == null) continue;
    word = status_t'(packet.status);
    if (!good) fail($sformatf("%s: not decoded at %0.1f dB", what, media.snr_db));
    if (read < 2) begin
      span_lo[read] = flw_tb_avg_pkg::cmd_span_lo;
      span_hi[read] = flw_tb_avg_pkg::cmd_span_hi;
      $display("%s: own span rows %0d to %0d", what, span_lo[read] / 256, span_hi[read] / 256);
      if (!word.ta) fail($sformatf("%s: pop without the ta flag", what));
      if (span_lo[read] > pops[read] || span_hi[read] < pops[read] + int'(decays[read]) / 2) begin
        fail($sformatf("%s: read's span %0d to %0d misses the pop at %0d", what, span_lo[read],
                       span_hi[read], pops[read]));
      end
    end
    case (read)
      0: begin
        if (int'(word.erase_start) != span_lo[0]
            || int'(word.erase_start) + int'(word.erase_len) - 1 != span_hi[0]) begin
          fail($sformatf("read 1: reported span %0d+%0d, its own span is %0d to %0d",
                         word.erase_start, word.erase_len, span_lo[0], span_hi[0]));
        end
      end
      1: begin
        // Only rows that both spans touch stay without a sum
        int lo = (span_lo[0] / 256 > span_lo[1] / 256) ? 256 * (span_lo[0] / 256) : span_lo[1];
        int hi = (span_hi[0] / 256 < span_hi[1] / 256) ? 256 * (span_hi[0] / 256) + 255
                                                        : span_hi[1];
        if (lo > hi) begin
          if (word.erase_len != 0) fail("read 2: span reported where no row lacks a sum");
        end else if (int'(word.erase_start) != lo
                     || int'(word.erase_start) + int'(word.erase_len) - 1 != hi) begin
          fail($sformatf("read 2: reported span %0d+%0d, expected %0d to %0d", word.erase_start,
                         word.erase_len, lo, hi));
        end
        if (flw_tb_avg_pkg::spans_shrunk == 0) fail("read 2: the pops left no span to shrink");
        for (int r = span_lo[0] / 256; r <= span_hi[0] / 256; r++) begin
          bit second_touches = r >= span_lo[1] / 256 && r <= span_hi[1] / 256;
          if (flw_tb_avg_pkg::model_count[r] != (second_touches ? 0 : 1)) begin
            fail($sformatf("read 2: row %0d count %0d in the model", r,
                           flw_tb_avg_pkg::model_count[r]));
          end
        end
      end
      2: if (word.erase_len != 0 || word.ta) fail("read 3: span or ta without a pop");
      3: begin
        if (!word.ta) fail("read 4: pop without the ta flag");
        if (word.erase_len != 0) fail("read 4: span reported in rows that all have a sum");
        if (flw_tb_avg_pkg::spans_emptied == 0) fail("read 4: no span emptied");
      end
      default: begin
        if (flw_tb_avg_pkg::model_rejected == 0) begin
          fail("read 5: no row rejected at a sign limit of zero");
        end
      end
    endcase
  end
  media.ta_position.delete();
  media.ta_amplitude.delete();
  media.ta_decay.delete();
  avg_close();
  avg_finish("top_avg_pop");
endtask

// Equalizer bank switch with the shadow equal to the active set
task automatic avg_eq_switch();
  foreach (EQ_RESET[i]) apb.write(REG_EQ_SHADOW + 12'(4 * i), EQ_RESET[i]);
  apb.write(REG_BANK_SWITCH, 32'h1);
  wait_cycles(8);
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_BANK);
endtask

// Every outcome that one session on one sector can give, then a session
// opened behind a sector in process
task automatic test_avg_reasons();
  flw_tb_sector sectors[$];
  flw_tb_sector sector;
  flw_tb_sector leading;
  flw_tb_sector trailing;
  status_t      word;
  bit           good;
  int           slip_bit = $urandom_range(30_000, 6000);
  byte          saved_cells[$];
  real          saved_shift[$];
  longint       slip_at;
  longint       sector_end;

  avg_setup($urandom_range(5), AVG_HIGH_SNR_DB);
  write_sectors(3, sectors);
  leading = sectors[0];
  sector = sectors[1];
  trailing = sectors[2];
  avg_open(sector);

  avg_merged_read(sector, 1, 1'b1, "first read", good);
  if (!good) fail("first read not decoded");

  avg_unmerged_read(sector, AVG_NO_SYNC, 1, "gate dropped in the preamble",
                    -int'(HEADER_BITS) + 100, word);
  if (!word.no_sync) fail("read cut in its preamble lacks no_sync");
  avg_unmerged_read(sector, AVG_TRUNCATED, 1, "gate dropped in the data field",
                    $urandom_range(30_000, 2000), word);
  if (!word.truncated) fail("read cut in its data field lacks truncated");

  // One cell inserted for one read, then the track put back
  slip_at = sector.track_start + HEADER_BITS + slip_bit;
  sector_end = sector.track_start + SECTOR_BITS + 8;
  for (longint k = slip_at; k <= sector_end; k++) begin
    saved_cells.push_back(media.magnetization[k]);
    saved_shift.push_back(media.shift[k]);
  end
  media_insert_bit(slip_at, sector_end);
  avg_unmerged_read(sector, AVG_SLIP, 1, "one-bit slip", NO_CUT, word);
  if (!word.cycle_slip) fail("read with a one-bit slip lacks cycle_slip");
  foreach (saved_cells[i]) begin
    media.magnetization[slip_at+i] = saved_cells[i];
    media.shift[slip_at+i] = saved_shift[i];
  end

  // A predictor switch leaves the record alone
  apb.write(REG_BANK_SWITCH, 32'h4);
  wait_cycles(8);
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_BANK);
  avg_merged_read(sector, 2, 1'b0, "read after a predictor switch", good);

  // An equalizer switch after merged reads ends merging until a clear
  avg_eq_switch();
  avg_unmerged_read(sector, AVG_EQ_SET, 2, "read after an equalizer switch", NO_CUT, word);
  avg_unmerged_read(sector, AVG_EQ_SET, 2, "second read after the switch", NO_CUT, word);
  apb.write(REG_AVG_CTRL, AVG_CTRL_EN | AVG_CTRL_CLEAR | (32'(AVG_SIGN_LIMIT_RESET) << 8));
  wait_cycles(4);
  check_register(REG_AVG_CTRL, AVG_CTRL_EN | (32'(AVG_SIGN_LIMIT_RESET) << 8),
                 "AVG_CTRL after CLEAR");
  avg_merged_read(sector, 1, 1'b1, "read after CLEAR", good);

  // A switch before any merged read starts a new record
  avg_close();
  avg_eq_switch();
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "first read after a switch", good);
  avg_close();

  // Session opened while the sector before is in process: the averaged read
  // right behind it finds no accumulator, and the next read merges. A normal
  // sector follows the last averaged read on the track.
  begin
    logic              [TAG_W-1:0] tags[3];
    flw_tb_read_packet             packet;

    foreach (tags[i]) tags[i] = avg_tag();
    start_track_read(leading, (uniform() - 0.5) * 0.002);
    leading.tag = tags[0];
    fork
      read_sector(leading, leading.lba);
      begin
        wait_read_position(real'(leading.track_start + HEADER_BITS + 20_000));
        avg_open(sector, AVG_SIGN_LIMIT_RESET, 1'b0);
      end
    join
    sector.tag = tags[1];
    read_sector(sector, sector.lba);
    media.reading = 1'b0;
    avg_wait_packet(tags[0], "sector before the session", packet);
    void'(avg_check_packet(packet, leading, 1'b0, "sector before the session"));
    avg_wait_packet(tags[1], "read without an accumulator", packet);
    void'(avg_check_packet(packet, sector, 1'b0, "read without an accumulator"));
    avg_check_posted(AVG_NO_ACC, -1, "read without an accumulator", -1);
    avg_wait_held(1'b1, "session opened behind a sector");

    tags[2] = avg_tag();
    flw_tb_avg_pkg::expect_merge(1'b1);
    start_track_read(sector, (uniform() - 0.5) * 0.002);
    sector.tag = avg_tag();
    trailing.tag = tags[2];
    read_sector(sector, sector.lba);
    read_sector(trailing, trailing.lba);
    media.reading = 1'b0;
    avg_wait_packet(tags[2], "normal sector behind an averaged read", packet);
    if (!avg_check_packet(packet, trailing, 1'b0, "normal sector behind an averaged read")) begin
      fail("normal sector behind an averaged read not decoded");
    end
    packet = packet_of_tag(sector.tag);
    void'(avg_check_packet(packet, sector, 1'b1, "averaged read before a normal sector"));
    avg_check_posted(AVG_MERGED, 1, "averaged read before a normal sector");
  end
  avg_close();
  avg_finish("top_avg_reasons");
endtask

// EN and CLEAR written while an averaged read is captured and while it merges
task automatic test_avg_ctrl();
  flw_tb_sector sectors[$];
  flw_tb_sector sector;
  bit           good;
  int           waited;
  logic [31:0]  value;

  avg_setup($urandom_range(7), AVG_HIGH_SNR_DB);
  write_sectors(1, sectors);
  sector = sectors[0];
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "first read", good);

  // CLEAR while captured: the read merges under the old sum
  flw_tb_avg_pkg::expect_merge(1'b0);
  begin
    logic              [TAG_W-1:0] tag = avg_tag();
    flw_tb_read_packet             packet;
    fork
      avg_read(sector, tag);
      begin
        wait_read_position(real'(sector.track_start + HEADER_BITS + 15_000));
        apb.write(REG_AVG_CTRL, AVG_CTRL_EN | AVG_CTRL_CLEAR | (32'(AVG_SIGN_LIMIT_RESET) << 8));
        apb.read(REG_AVG_CTRL, value);
        if (!value[1]) fail("CLEAR reads zero while pending");
      end
    join
    avg_wait_packet(tag, "read with CLEAR while captured", packet);
    void'(avg_check_packet(packet, sector, 1'b1, "read with CLEAR while captured"));
    avg_check_posted(AVG_MERGED, 0, "read with CLEAR while captured");
  end
  check_register(REG_AVG_CTRL, AVG_CTRL_EN | (32'(AVG_SIGN_LIMIT_RESET) << 8),
                 "AVG_CTRL after the clear");
  avg_merged_read(sector, 1, 1'b1, "read after the clear", good);

  // CLEAR while merging
  flw_tb_avg_pkg::expect_merge(1'b0);
  begin
    logic              [TAG_W-1:0] tag = avg_tag();
    flw_tb_read_packet             packet;
    avg_read(sector, tag);
    waited = 0;
    while (!flw_tb_avg_pkg::merge_running && waited < 50_000) begin
      @(posedge clk);
      waited++;
    end
    if (!flw_tb_avg_pkg::merge_running) fail("no merge began");
    wait_cycles($urandom_range(2000, 10));
    apb.write(REG_AVG_CTRL, AVG_CTRL_EN | AVG_CTRL_CLEAR | (32'(AVG_SIGN_LIMIT_RESET) << 8));
    avg_wait_packet(tag, "read with CLEAR while merging", packet);
    void'(avg_check_packet(packet, sector, 1'b1, "read with CLEAR while merging"));
    avg_check_posted(AVG_MERGED, 0, "read with CLEAR while merging");
  end
  avg_merged_read(sector, 1, 1'b1, "read after the second clear", good);

  // EN cleared while captured: the read merges, then the accumulator is freed
  flw_tb_avg_pkg::expect_merge(1'b0);
  begin
    logic              [TAG_W-1:0] tag = avg_tag();
    flw_tb_read_packet             packet;
    fork
      avg_read(sector, tag);
      begin
        wait_read_position(real'(sector.track_start + HEADER_BITS + 15_000));
        apb.write(REG_AVG_CTRL, AVG_CTRL_RESET);
        apb.read(REG_AVG_STATUS, value);
        if (!value[0]) fail("accumulator freed while an averaged read is captured");
      end
    join
    avg_wait_packet(tag, "read with EN cleared while captured", packet);
    void'(avg_check_packet(packet, sector, 1'b1, "read with EN cleared while captured"));
    avg_check_posted(AVG_MERGED, 2, "read with EN cleared while captured", 0);
  end

  // With the session closed the sector is a single read and posts nothing
  begin
    logic              [TAG_W-1:0] tag = avg_tag();
    flw_tb_read_packet             packet;
    avg_read(sector, tag);
    avg_wait_packet(tag, "read after the session", packet);
    if (!avg_check_packet(packet, sector, 1'b0, "read after the session")) begin
      fail("read after the session not decoded");
    end
    avg_check_silent("read after the session");
  end

  // EN cleared while merging
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "read of a new session", good);
  flw_tb_avg_pkg::expect_merge(1'b0);
  begin
    logic              [TAG_W-1:0] tag = avg_tag();
    flw_tb_read_packet             packet;
    avg_read(sector, tag);
    waited = 0;
    while (!flw_tb_avg_pkg::merge_running && waited < 50_000) begin
      @(posedge clk);
      waited++;
    end
    if (!flw_tb_avg_pkg::merge_running) fail("no merge began");
    wait_cycles($urandom_range(2000, 10));
    apb.write(REG_AVG_CTRL, AVG_CTRL_RESET);
    avg_wait_packet(tag, "read with EN cleared while merging", packet);
    void'(avg_check_packet(packet, sector, 1'b1, "read with EN cleared while merging"));
    avg_check_posted(AVG_MERGED, 2, "read with EN cleared while merging", 0);
  end
  avg_finish("top_avg_ctrl");
endtask

// Reset in a merge pass, an APB read in the first cycle after it, and a new
// session from an empty sum
task automatic test_avg_reset();
  flw_tb_sector sectors[$];
  flw_tb_sector sector;
  bit           good;
  int           waited = 0;
  int           zone = $urandom_range(7);
  logic [31:0]  value;
  logic [TAG_W-1:0] tag;

  avg_setup(zone, AVG_HIGH_SNR_DB);
  write_sectors(1, sectors);
  sector = sectors[0];
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "first read", good);

  flw_tb_avg_pkg::expect_merge(1'b0);
  tag = avg_tag();
  avg_read(sector, tag);
  while (!flw_tb_avg_pkg::merge_running && waited < 50_000) begin
    @(posedge clk);
    waited++;
  end
  if (!flw_tb_avg_pkg::merge_running) fail("no merge began");
  wait_cycles($urandom_range(2000, 10));
  tb.rst_n <= 1'b0;
  wait_cycles($urandom_range(20, 3));
  void'(keep_delivered());
  train_end_reset(1'b0, REG_AVG_STATUS, '0, value);
  if (value != 32'h0) fail($sformatf("AVG_STATUS %08h in the first cycle after reset", value));
  check_register(REG_AVG_CTRL, AVG_CTRL_RESET, "AVG_CTRL after reset");
  check_register(REG_AVG_STATUS, 32'h0, "AVG_STATUS after reset");
  check_register(REG_CNT_AVG_MERGED, 32'h0, "CNT_AVG_MERGED after reset");
  check_register(REG_CNT_AVG_UNMERGED, 32'h0, "CNT_AVG_UNMERGED after reset");

  // A new session after reset starts from an empty sum
  avg_setup(zone, AVG_HIGH_SNR_DB);
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "first read after reset", good);
  if (!good) fail("first read after reset not decoded");
  avg_merged_read(sector, 2, 1'b0, "second read after reset", good);
  avg_close();
  avg_finish("top_avg_reset");
endtask

// An averaged read with a normal sector right behind it, at the earliest
// release row that the session rule allows, so that the averaged read is
// released by force after its merge
task automatic test_avg_next();
  flw_tb_sector      sectors[$];
  flw_tb_sector      sector;
  flw_tb_sector      trailing;
  flw_tb_read_packet packet;
  status_t           word;
  logic [TAG_W-1:0]  tags[2];
  bit                good;

  avg_setup(0, AVG_HIGH_SNR_DB);
  write_sectors(2, sectors);
  sector   = sectors[0];
  trailing = sectors[1];
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "read alone", good);
  if (!good) fail("read alone not decoded");

  // Last-pass row 0 and release row 38, a detector pass apart at 1.6 Gb/s
  apb.write(REG_ZONE_CTRL, 32'h0026_0006);
  foreach (tags[i]) tags[i] = avg_tag();
  flw_tb_avg_pkg::expect_merge(1'b0);
  start_track_read(sector, (uniform() - 0.5) * 0.002);
  sector.tag   = tags[0];
  trailing.tag = tags[1];
  read_sector(sector, sector.lba);
  read_sector(trailing, trailing.lba);
  media.reading = 1'b0;
  avg_wait_packet(tags[1], "normal sector behind the averaged read", packet);
  if (!avg_check_packet(packet, trailing, 1'b0, "normal sector behind the averaged read")) begin
    fail("normal sector behind the averaged read not decoded");
  end
  packet = packet_of_tag(tags[0]);
  if (packet != null) begin
    word = status_t'(packet.status);
    void'(avg_check_packet(packet, sector, 1'b1, "averaged read released after its merge"));
    if (!word.forced || word.result != RESULT_FAILED || packet.data.size() != 1) begin
      fail($sformatf("averaged read released by force: %s in %0d beats", status_text(word),
                     packet.data.size()));
    end
  end
  avg_check_posted(AVG_MERGED, 2, "averaged read released after its merge");
  apb.write(REG_ZONE_CTRL, 32'h008C_3A06);
  avg_close();
  avg_finish("top_avg_next");
endtask

// A split sector read three times, the third with one cell inserted into its
// first fragment. Either a mark flags the slip, or the sign check keeps every
// row shifted by it out of the sum.
task automatic test_avg_split_slip();
  flw_tb_sector      sector;
  flw_tb_read_packet packet;
  status_t           word;
  bit                good;
  int                first_len = 8 * 2500;
  int                slip_bit = 256 * 19 + $urandom_range(200, 20);
  int                counts_before[COLUMNS];
  byte               saved_cells[$];
  real               saved_shift[$];
  longint            slip_at;
  longint            fragment_end;
  logic [TAG_W-1:0]  tag;
  logic [31:0]       value;
  avg_status_view_t  view;

  avg_setup($urandom_range(7), AVG_HIGH_SNR_DB);
  sector = new_split_sector('{first_len});
  void'(queue_packet(sector));
  write_sector(sector);
  avg_open(sector);
  avg_merged_read(sector, 1, 1'b1, "first read", good);
  avg_merged_read(sector, 2, 1'b0, "second read", good);
  foreach (counts_before[r]) counts_before[r] = flw_tb_avg_pkg::model_count[r];

  slip_at = fragment_start(sector, 0) + HEADER_BITS + slip_bit;
  fragment_end = fragment_start(sector, 0) + sector.fragment_bits_count(0) + 8;
  for (longint k = slip_at; k <= fragment_end; k++) begin
    saved_cells.push_back(media.magnetization[k]);
    saved_shift.push_back(media.shift[k]);
  end
  media_insert_bit(slip_at, fragment_end);
  $display("cell inserted at data bit %0d of a first fragment of %0d bits", slip_bit, first_len);

  flw_tb_avg_pkg::merge_optional = 1'b1;
  tag = avg_tag();
  avg_read(sector, tag);
  avg_wait_packet(tag, "read with a slip", packet);
  flw_tb_avg_pkg::merge_optional = 1'b0;
  apb.read(REG_AVG_STATUS, value);
  view = avg_fields(value);
  word = (packet == null) ? '0 : status_t'(packet.status);
  if (view.outcome == AVG_SLIP) begin
    $display("read with a slip: flagged, %s", status_text(word));
    void'(avg_check_packet(packet, sector, 1'b0, "read with a slip"));
    if (!word.cycle_slip) fail("outcome SLIP without cycle_slip");
    avg_check_posted(AVG_SLIP, 2, "read with a slip");
  end else if (view.outcome == AVG_MERGED) begin
    void'(avg_check_packet(packet, sector, 1'b1, "read with a slip"));
    avg_check_posted(AVG_MERGED, 3, "read with a slip");
    $display("read with a slip: merged with %0d rows rejected", view.rejected);
    for (int r = slip_bit / 256 + 1; r < first_len / 256; r++) begin
      if (flw_tb_avg_pkg::model_count[r] != counts_before[r]) begin
        fail($sformatf("row %0d, shifted by the slip, entered the sum", r));
      end
    end
  end else begin
    fail($sformatf("read with a slip: outcome %0d", view.outcome));
  end
  foreach (saved_cells[i]) begin
    media.magnetization[slip_at+i] = saved_cells[i];
    media.shift[slip_at+i] = saved_shift[i];
  end
  avg_close();
  avg_finish("top_avg_split_slip");
endtask

// 31 merged reads and one more, which finds READS at its limit
task automatic test_avg_full();
  flw_tb_sector      sectors[$];
  flw_tb_sector      sector;
  status_t           word;
  bit                good;

  avg_setup($urandom_range(7), AVG_HIGH_SNR_DB);
  write_sectors(1, sectors);
  sector = sectors[0];
  avg_open(sector);
  for (int read = 1; read <= AVG_MAX_READS; read++) begin
    avg_merged_read(sector, read, read == 1, $sformatf("read %0d", read), good);
    if (!good) fail($sformatf("read %0d not decoded", read));
  end
  avg_unmerged_read(sector, AVG_READS_FULL, AVG_MAX_READS, "read at the limit", NO_CUT, word);
  if (!avg_check_packet(packet_of_tag(next_tag - 1), sector, 1'b0, "read at the limit")) begin
    fail("read at the limit not decoded as a single read");
  end
  avg_close();
  avg_finish("top_avg_full");
endtask

`include "flw_tb_tests_avg_meet.svh"

task automatic run_avg_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_avg_session": test_avg_session();
    "top_avg_pop":     test_avg_pop();
    "top_avg_reasons": test_avg_reasons();
    "top_avg_ctrl":    test_avg_ctrl();
    "top_avg_reset":   test_avg_reset();
    "top_avg_full":    test_avg_full();
    "top_avg_next":    test_avg_next();
    "top_avg_split_slip": test_avg_split_slip();
    default:           run_avg_meet_test(name, found);
  endcase
endtask
