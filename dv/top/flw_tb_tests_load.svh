// =============================================================================
// flw_tb_tests_load.svh : top-level tests of servo and sectors under load
// =============================================================================

// Register offsets, named as in the register header
localparam logic [11:0] FLW_STATUS = 12'h018;
localparam logic [11:0] FLW_CNT_CLEAN = 12'h200;
localparam logic [11:0] FLW_CNT_CORRECTED = 12'h204;
localparam logic [11:0] FLW_CNT_FAILED = 12'h208;
localparam logic [11:0] FLW_CNT_NO_DATA = 12'h20C;
localparam logic [11:0] FLW_CNT_LOST = 12'h210;
localparam logic [11:0] FLW_CNT_FORCED = 12'h214;
localparam logic [11:0] FLW_DET_BUSY = 12'h218;
localparam logic [11:0] FLW_LDPC_BUSY = 12'h21C;
localparam logic [11:0] FLW_ITER_TOTAL = 12'h228;
localparam logic [11:0] FLW_STAT_CLEAR = 12'h22C;
localparam logic [11:0] FLW_STAT_CTRL = 12'h230;
localparam logic [11:0] FLW_CYCLES = 12'h234;
localparam logic [11:0] FLW_SERVO_TRACK = 12'h304;
localparam logic [11:0] FLW_SERVO_WEDGE = 12'h308;
localparam logic [11:0] FLW_SERVO_BURST = 12'h30C;
localparam logic [11:0] FLW_SERVO_PES = 12'h31C;
localparam logic [11:0] FLW_SERVO_STATUS = 12'h320;

localparam int FLW_IRQ_DONE = 0;
localparam int FLW_IRQ_FAILED = 1;
localparam int FLW_IRQ_NO_SYNC = 2;
localparam int FLW_IRQ_OVERRUN = 3;
localparam int FLW_IRQ_LOST = 4;
localparam int FLW_IRQ_SERVO = 7;
localparam int FLW_IRQ_FORCED = 9;

// Track layout
localparam longint LOAD_GAP_BITS = 64;  // back to back: postamble to next preamble
localparam longint LOAD_LEAD_BITS = 2000;
localparam longint WEDGE_GAP_BITS = 2000;  // a sector gap that holds a wedge
localparam int WEDGE_OFFSET_BITS = 200;  // wedge start after the previous fragment

// Noise of the scheduling tests, which do not measure error rate
localparam real LOAD_SNR_DB = 24.0;
localparam real SERVO_SNR_DB = 30.0;

// Busy cycles of a decoder iteration, of the end of a round and of a detector pass
localparam int ITERATION_CYCLES = 421;
localparam int ROUND_CYCLES = 161;
localparam int PASS_CYCLES = 2420;

typedef struct {
  longint      start;
  longint      length;
  logic [15:0] track;
  logic [7:0]  number;
  real         offset;
  bit          mark_erased;  // address mark overwritten by the preamble tone
} load_wedge_t;

typedef enum int {
  WINDOW_READ,
  WINDOW_SERVO
} window_kind_e;

typedef struct {
  window_kind_e kind;
  longint       start;
  longint       stop;
  int           sector;
  int           fragment;
  int           wedge;
} load_window_t;

// Sector outcome counts of one read
typedef struct {
  int delivered;
  int clean;
  int corrected;
  int failed;
  int no_data;
  int forced;
  int lost_before;
  int overrun;
  int no_sync;
  int cycle_slip;
  int itr_error;
  int truncated;
  int iterations;
  int passes;
  int pass_histogram[8];
  int iteration_min;
  int iteration_max;
} load_counts_t;

flw_tb_sector load_sectors[$];
real          load_snr[$];  // plant SNR of each sector
real          load_lead[$];  // head position before the first preamble bit at the gate rise
load_wedge_t  load_wedges[$];
longint       load_position;
int           load_zone;
real          load_servo_tolerance = 0.06;
int           load_servo_count;  // wedge count that SERVO_STATUS must show
int           load_release_after = -1;  // sector after which the output stall ends
int           load_release_percent = 70;
bit           load_restart = 1'b1;  // new random phase for every sector
load_wedge_t  load_wedge_plan[$];  // numbers and head offsets of the next wedges placed

// ===========================================================================
// Track
// ===========================================================================

// Replaces the track by an erased one of the given length
function automatic void load_new_track(longint bits);
  media = new(bits);
  writer.media = media;
  afe.media = media;
  load_position = LOAD_LEAD_BITS;
endfunction

task automatic load_begin(int zone, real snr_db, real offset);
  load_sectors.delete();
  load_snr.delete();
  load_lead.delete();
  load_wedges.delete();
  load_zone = zone;
  set_read_channel(snr_db, offset);
endtask

function automatic real plusarg_real(string name, real default_value);
  real value = default_value;
  void'($value$plusargs({name, "=%f"}, value));
  return value;
endfunction

function automatic int plusarg_int(string name, int default_value);
  int value = default_value;
  void'($value$plusargs({name, "=%d"}, value));
  return value;
endfunction

// Overwrites a wedge's address mark with the continued preamble tone
function automatic void erase_servo_mark(longint start, real servo_bit);
  int first = SERVO_LEAD_BITS + 64;
  for (longint k = start + longint'($ceil(servo_bit * real'(first)));
       real'(k) < real'(start) + servo_bit * real'(first + 16); k++) begin
    int index = int'($floor(real'(k - start) / servo_bit));
    media.magnetization[k] = PREAMBLE_PATTERN[3-(index-SERVO_LEAD_BITS)%4] ? 8'sd1 : -8'sd1;
    media.shift[k] = real'(start) + servo_bit * real'(index) - real'(k);
  end
endfunction

function automatic void place_wedge(longint start);
  load_wedge_t wedge;
  wedge.start  = start;
  wedge.track  = 16'($urandom);
  wedge.number = 8'($urandom);
  wedge.offset = uniform() - 0.5;
  if (load_wedge_plan.size() != 0) begin
    load_wedge_t planned = load_wedge_plan.pop_front();
    wedge.track       = planned.track;
    wedge.number      = planned.number;
    wedge.offset      = planned.offset;
    wedge.mark_erased = planned.mark_erased;
  end
  media.add_wedge(start, zone_bits_per_cycle(load_zone), wedge.track, wedge.number, wedge.offset);
  wedge.length = media.wedge_length[$];
  if (wedge.mark_erased) erase_servo_mark(start, zone_bits_per_cycle(load_zone) / 4.0);
  load_wedges.push_back(wedge);
endfunction

// The fragments go straight onto the track from the model's codeword, with the
// zone's precompensation, so that long runs do not spend time on the write path
function automatic flw_tb_sector place_sector(int lengths[$], real snr_db, longint gap_after);
  flw_tb_sector sector = new(next_tag, LBA_W'({$urandom, $urandom}));
  longint       position = load_position;

  next_tag++;
  sector.track_start = position;
  if (lengths.size() != 0) sector.set_fragments(lengths);
  sector.encode();
  for (int index = 0; index < sector.fragment_len.size(); index++) begin
    bits_t bits = sector.expected_bits(index);
    int    codes[$];

    expected_precomp(bits, precomp_table, codes);
    media.start_fragment(position);
    foreach (bits[k]) media.write_bit(bits[k], codes[k]);
    position += sector.fragment_bits_count(index);
    if (index + 1 < sector.fragment_len.size()) begin
      place_wedge(position + WEDGE_OFFSET_BITS);
      position += FRAGMENT_GAP;
    end
  end
  load_sectors.push_back(sector);
  load_snr.push_back(snr_db);
  load_position = position + gap_after;
  return sector;
endfunction

function automatic longint fragment_start(flw_tb_sector sector, int index);
  longint position = sector.track_start;
  for (int i = 0; i < index; i++) position += sector.fragment_bits_count(i) + FRAGMENT_GAP;
  return position;
endfunction

// Gate windows of the placed sectors and wedges in track order
function automatic void load_windows(ref load_window_t windows[$]);
  windows.delete();
  foreach (load_sectors[s]) begin
    for (int f = 0; f < load_sectors[s].fragment_len.size(); f++) begin
      load_window_t window;
      window.kind = WINDOW_READ;
      window.start = fragment_start(load_sectors[s], f);
      window.stop = window.start + load_sectors[s].fragment_bits_count(f);
      window.sector = s;
      window.fragment = f;
      window.wedge = -1;
      windows.push_back(window);
    end
  end
  foreach (load_wedges[w]) begin
    load_window_t window;
    int at = windows.size();
    window.kind = WINDOW_SERVO;
    window.start = load_wedges[w].start;
    window.stop = load_wedges[w].start + load_wedges[w].length;
    window.sector = -1;
    window.fragment = -1;
    window.wedge = w;
    foreach (windows[i]) begin
      if (at == windows.size() && windows[i].start > window.start) at = i;
    end
    windows.insert(at, window);
  end
endfunction

// ===========================================================================
// Read of the placed track
// ===========================================================================

// Every sector starts at a new random phase and at its own SNR. The head is
// restarted in the gap before the sector, where every gate is low. For runs
// that probe the gate margins of the interface, +rise_shift moves every read
// gate's rise later by that many bits, and +fall_after sets how many bits
// after its fragment the gate falls (24 by default).
task automatic load_read();
  load_window_t windows[$];
  real          rise_shift;
  real          fall_after;
  real          bits_per_cycle = zone_bits_per_cycle(load_zone);
  real          servo_bit = bits_per_cycle / 4.0;

  load_windows(windows);
  load_restart = plusarg_int("restart", 1) != 0;
  rise_shift = plusarg_real("rise_shift", 0.0);
  fall_after = plusarg_real("fall_after", 24.0);
  $display("read: zone %0d, frequency offset %0.5f, %0d sectors, %0d wedges", load_zone,
           media.read_offset, load_sectors.size(), load_wedges.size());
  media.snr_db = load_snr[0];
  media.start_read(real'(windows[0].start) - 500.0, bits_per_cycle);
  foreach (windows[i]) begin
    load_window_t window = windows[i];

    if (window.kind == WINDOW_SERVO) begin
      // Gate from 1 to 12 servo bits before the servo preamble to past burst D
      real preamble = real'(window.start) + servo_bit * real'(SERVO_LEAD_BITS);
      wait_head(preamble - servo_bit * (1.0 + 11.0 * uniform()));
      tb.servo_gate <= 1'b1;
      wait_head(real'(window.stop) + 4.0);
      tb.servo_gate <= 1'b0;
      check_servo(load_wedges[window.wedge], (i + 1 < windows.size()) ? windows[i+1].start : -1);
      continue;
    end

    if (window.fragment == 0 && i != 0 && load_restart) begin
      media.snr_db = load_snr[window.sector];
      media.start_read(media.read_position, bits_per_cycle);
    end
    wait_field(real'(window.start) + rise_shift);
    tb.frag_tag  <= load_sectors[window.sector].tag;
    tb.frag_lba  <= load_sectors[window.sector].lba;
    tb.frag_cont <= (window.fragment != 0);
    tb.frag_len  <= FRAG_LEN_W'(load_sectors[window.sector].fragment_len[window.fragment]);
    tb.read_gate <= 1'b1;
    if (window.fragment == 0) load_lead.push_back(real'(window.start) - media.read_position);
    wait_head(real'(window.stop) + fall_after);
    tb.read_gate <= 1'b0;
    if (window.sector == load_release_after
        && window.fragment + 1 == load_sectors[window.sector].fragment_len.size()) begin
      sink.ready_percent = load_release_percent;
    end
  end
  media.reading = 1'b0;
endtask

// ===========================================================================
// Servo results
// ===========================================================================

function automatic real signed_fraction(logic [31:0] value);
  return real'($signed(value[15:0])) / 32768.0;
endfunction

function automatic real magnitude(real value);
  return (value < 0.0) ? -value : value;
endfunction

function automatic real balance(real first, real second);
  return (first + second == 0.0) ? 0.0 : (first - second) / (first + second);
endfunction

task automatic check_servo(load_wedge_t wedge, longint next_start);
  logic [31:0] irq;
  logic [31:0] status_value;
  logic [31:0] track;
  logic [31:0] number;
  logic [31:0] pes;
  logic [31:0] burst     [4];
  real         amplitude [4];
  int          polls = 0;
  real         x = wedge.offset;
  real         y = (x < 0.0) ? x + 0.5 : x - 0.5;
  string       name = $sformatf("wedge %0d at bit %0d", load_servo_count, wedge.start);

  do begin
    apb.read(REG_IRQ_STATUS, irq);
    polls++;
  end while (!irq[FLW_IRQ_SERVO] && polls < 60);
  if (!irq[FLW_IRQ_SERVO]) begin
    fail($sformatf("%s: no IRQ.SERVO", name));
    return;
  end
  apb.read(FLW_SERVO_STATUS, status_value);
  apb.read(FLW_SERVO_TRACK, track);
  apb.read(FLW_SERVO_WEDGE, number);
  apb.read(FLW_SERVO_PES, pes);
  for (int b = 0; b < 4; b++) apb.read(FLW_SERVO_BURST + 12'(4 * b), burst[b]);
  apb.write(REG_IRQ_STATUS, 32'(1) << FLW_IRQ_SERVO);
  load_servo_count++;

  // A mark that is not found gives am_missed and no other result
  if (wedge.mark_erased) begin
    $display("servo: zone %0d %s expected without a mark: status %08h", load_zone, name,
             status_value);
    if (!status_value[1] || status_value[31:16] != 16'(load_servo_count)) begin
      fail($sformatf("%s: SERVO_STATUS %08h, expected am_missed and wedge count %0d", name,
                     status_value, load_servo_count));
    end
    if (track != 0 || number != 0 || pes != 0 || burst[0] != 0 || burst[1] != 0 || burst[2] != 0
        || burst[3] != 0) begin
      fail($sformatf("%s: results beside am_missed: track %08h wedge %08h PES %08h bursts %0d %0d %0d %0d",
                     name, track, number, pes, burst[0], burst[1], burst[2], burst[3]));
    end
    return;
  end

  $display("servo: zone %0d %s track %04h wedge %02h offset %0.4f pes %0.4f bursts %0d %0d %0d %0d",
           load_zone, name, track[15:0], number[7:0], x, signed_fraction(pes), burst[0][15:0],
           burst[1][15:0], burst[2][15:0], burst[3][15:0]);
  if (status_value[1:0] != 2'b01 || status_value[31:16] != 16'(load_servo_count)) begin
    fail($sformatf(
         "%s: SERVO_STATUS %08h, expected valid, mark found, wedge count %0d",
         name,
         status_value,
         load_servo_count
         ));
  end
  if (track != {16'h0, wedge.track}) begin
    fail($sformatf("%s: track %08h, written %04h", name, track, wedge.track));
  end
  if (number != {24'h0, wedge.number}) begin
    fail($sformatf("%s: wedge number %08h, written %02h", name, number, wedge.number));
  end

  // The plant gives A - B = 2x and C - D = 2y with A + B = C + D = 1
  for (int b = 0; b < 4; b++) amplitude[b] = real'(burst[b][15:0]);
  if (magnitude(signed_fraction(pes) - 2.0 * x) > load_servo_tolerance) begin
    fail($sformatf("%s: PES %0.4f, head offset gives %0.4f", name, signed_fraction(pes), 2.0 * x));
  end
  if (magnitude(balance(amplitude[2], amplitude[3]) - 2.0 * y) > load_servo_tolerance) begin
    fail($sformatf(
         "%s: bursts C %0d D %0d give %0.4f, head offset gives %0.4f",
         name,
         burst[2][15:0],
         burst[3][15:0],
         balance(
             amplitude[2], amplitude[3]
         ),
         2.0 * y
         ));
  end
  if (magnitude(balance(amplitude[0] + amplitude[1], amplitude[2] + amplitude[3]))
      > load_servo_tolerance) begin
    fail($sformatf("%s: A + B and C + D differ, bursts %0d %0d %0d %0d", name, burst[0][15:0],
                   burst[1][15:0], burst[2][15:0], burst[3][15:0]));
  end
  if (next_start >= 0 && media.read_position > real'(next_start) - 8.0) begin
    fail($sformatf("%s: the bench read the result too late for the next gate", name));
  end
endtask

// ===========================================================================
// Delivered sectors
// ===========================================================================

// Checks the packets against the sectors in expected order and counts outcomes
function automatic void check_load_packets(int order[$], string name,
                                           output load_counts_t counts);
  counts = '{default: 0};
  counts.iteration_min = 127;
  if (sink.packets.size() != order.size()) begin
    fail($sformatf("%s: %0d packets delivered for %0d queued sectors", name, sink.packets.size(),
                   order.size()));
  end
  foreach (sink.packets[i]) begin
    flw_tb_read_packet packet = sink.packets[i];
    status_t           word = status_t'(packet.status);
    flw_tb_sector      sector;
    bit                good = (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED);
    string             label;
    int                errors = 0;
    int                first_error = -1;  // data bit of the first payload error
    int                fragment_errors[$];
    string             profile = "";

    if (i >= order.size()) break;
    sector = load_sectors[order[i]];
    label = $sformatf("%s sector %0d tag %0d", name, order[i], sector.tag);
    if (packet.tag != sector.tag) begin
      fail($sformatf("%s: packet %0d has tag %0d, out of order", label, i, packet.tag));
      continue;
    end
    counts.delivered++;
    case (word.result)
      RESULT_CLEAN:     counts.clean++;
      RESULT_CORRECTED: counts.corrected++;
      RESULT_FAILED:    counts.failed++;
      default:          counts.no_data++;
    endcase
    counts.forced += word.forced;
    counts.lost_before += word.lost_before;
    counts.overrun += word.overrun;
    counts.no_sync += word.no_sync;
    counts.cycle_slip += word.cycle_slip;
    counts.itr_error += word.itr_error;
    counts.truncated += word.truncated;
    counts.iterations += int'(word.iterations);
    counts.passes += int'(word.passes);
    counts.pass_histogram[word.passes]++;
    if (packet.data.size() > 1) begin
      if (int'(word.iterations) < counts.iteration_min) counts.iteration_min = word.iterations;
      if (int'(word.iterations) > counts.iteration_max) counts.iteration_max = word.iterations;
    end

    if (good && !(word.crc_ok && word.syndrome_zero)) begin
      fail($sformatf("%s: result %0d without crc_ok and syndrome_zero", label, word.result));
    end
    if (word.split != (sector.fragment_len.size() > 1) && !word.no_sync) begin
      fail($sformatf("%s: split flag %0d for %0d fragments", label, word.split,
                     sector.fragment_len.size()));
    end

    // Status-only packets: no data, or failed when forced before the first
    // round or in a detector pass
    if (packet.data.size() == 1) begin
      if (word.result != (word.forced ? RESULT_FAILED : RESULT_NO_DATA)) begin
        fail($sformatf("%s: one-beat packet with result %0d forced %0d", label, word.result,
                       word.forced));
      end
      if (word.forced && word.syndrome_zero) begin
        fail($sformatf("%s: forced status-only packet with status %016h", label, packet.status));
      end
    end else if (packet.data.size() != SECTOR_BEATS || word.result == RESULT_NO_DATA) begin
      fail($sformatf("%s: %0d beats with result %0d", label, packet.data.size(), word.result));
      continue;
    end

    for (int beat = 0; beat < packet.data.size() && packet.data.size() == SECTOR_BEATS; beat++) begin
      for (int b = 0; b < 4; b++) begin
        logic [7:0] difference = packet.data[beat][8*b+:8] ^ sector.payload[4*beat+b];
        int         fragment = 0;
        for (int k = 7; k >= 0 && first_error < 0; k--) begin
          if (difference[k]) first_error = 8 * (4 * beat + b) + 7 - k;
        end
        errors += $countones(difference);
        while (fragment + 1 < sector.fragment_len.size()
               && 8 * (4 * beat + b) >= sector.fragment_data_first(fragment + 1)) begin
          fragment++;
        end
        while (fragment_errors.size() <= fragment) fragment_errors.push_back(0);
        fragment_errors[fragment] += $countones(difference);
      end
    end
    foreach (fragment_errors[f]) profile = {profile, $sformatf(" %0d", fragment_errors[f])};
    if (good && errors != 0) fail($sformatf("%s: %0d payload bits differ from the written", label,
                                            errors));
    $display("%s: result %0d passes %0d iterations %0d changed %0d forced %0d slip %0d snr %0.2f gate %0.2f bits ahead%s",
             label, word.result, word.passes, word.iterations, word.changed, word.forced,
             word.cycle_slip, load_snr[order[i]], load_lead[order[i]],
             (word.result == RESULT_FAILED && packet.data.size() > 1)
             ? $sformatf(" payload bit errors %0d from data bit %0d, by fragment%s", errors,
                         first_error, profile) : "");
  end
  if (sink.errors != 0) fail($sformatf("%s: %0d read stream protocol errors", name, sink.errors));
endfunction

function automatic void report_counts(string name, load_counts_t counts);
  string histogram = "";
  for (int p = 0; p < 8; p++) begin
    if (counts.pass_histogram[p] != 0)
      histogram = {histogram, $sformatf(" %0d:%0d", p, counts.pass_histogram[p])};
  end
  $display("%s: %0d delivered, clean %0d corrected %0d failed %0d no data %0d forced %0d",
           name, counts.delivered, counts.clean, counts.corrected, counts.failed, counts.no_data,
           counts.forced);
  $display("%s: flags lost_before %0d overrun %0d no_sync %0d cycle_slip %0d itr_error %0d",
           name, counts.lost_before, counts.overrun, counts.no_sync, counts.cycle_slip,
           counts.itr_error);
  if (counts.delivered != 0) begin
    $display("%s: passes per sector mean %0.2f (sectors by passes%s), iterations mean %0.2f min %0d max %0d",
             name, real'(counts.passes) / real'(counts.delivered), histogram,
             real'(counts.iterations) / real'(counts.delivered), counts.iteration_min,
             counts.iteration_max);
  end
endfunction

task automatic wait_load_packets(int count);
  wait_read_packets(count, 60_000 + 2_000 * count);
endtask

// Opens the statistics window, which starts CYCLES and the busy counters at zero
task automatic open_statistics();
  apb.write(FLW_STAT_CTRL, 32'h1);
  apb.write(FLW_STAT_CLEAR, 32'h1);
endtask

// Closes the window and checks the counters against the delivered packets
task automatic check_statistics(string name, load_counts_t counts, int lost);
  logic [31:0] value;
  logic [31:0] cycles;
  logic [31:0] det_busy;
  logic [31:0] ldpc_busy;
  logic [31:0] irq;
  int          expected_irq[int];
  int          rounds_low;
  int          rounds_high;
  longint      ldpc_low;
  longint      ldpc_high;

  apb.write(FLW_STAT_CTRL, 32'h0);
  apb.read(FLW_CYCLES, cycles);
  apb.read(FLW_DET_BUSY, det_busy);
  apb.read(FLW_LDPC_BUSY, ldpc_busy);
  if (cycles != 0) begin
    $display("%s: occupancy over %0d cycles: decoder %0.1f%% (%0d busy), detector %0.1f%% (%0d busy)",
             name, cycles, 100.0 * real'(ldpc_busy) / real'(cycles), ldpc_busy,
             100.0 * real'(det_busy) / real'(cycles), det_busy);
  end
  if (cycles == 0 || ldpc_busy > cycles || det_busy > cycles) begin
    fail($sformatf("%s: CYCLES %0d, LDPC_BUSY %0d, DET_BUSY %0d", name, cycles, ldpc_busy,
                   det_busy));
  end
  // A round of k begun iterations is busy for more than 421 (k - 1) + 161 and
  // at most 421 k + 161 cycles, and a full pass for 2,420. Every pass is
  // followed by a round, except a pass stopped by force, and a release while
  // waiting for the decoder adds a round.
  rounds_low = counts.passes - counts.forced;
  rounds_high = counts.passes + counts.forced;
  ldpc_low = longint'(ITERATION_CYCLES) * (counts.iterations - rounds_high)
      + longint'(ROUND_CYCLES) * rounds_low;
  ldpc_high = longint'(ITERATION_CYCLES) * counts.iterations + longint'(ROUND_CYCLES) * rounds_high;
  if (longint'(ldpc_busy) < ldpc_low || longint'(ldpc_busy) > ldpc_high) begin
    fail($sformatf("%s: LDPC_BUSY %0d outside %0d to %0d for %0d iterations in %0d to %0d rounds",
                   name, ldpc_busy, ldpc_low, ldpc_high, counts.iterations, rounds_low,
                   rounds_high));
  end
  if (longint'(det_busy) > longint'(PASS_CYCLES) * counts.passes
      || longint'(det_busy) < longint'(PASS_CYCLES) * rounds_low) begin
    fail($sformatf("%s: DET_BUSY %0d for %0d passes of %0d cycles, %0d of them forced", name,
                   det_busy, counts.passes, PASS_CYCLES, counts.forced));
  end

  apb.read(FLW_CNT_CLEAN, value);
  if (value != counts.clean) fail($sformatf("%s: CNT_CLEAN %0d for %0d", name, value, counts.clean));
  apb.read(FLW_CNT_CORRECTED, value);
  if (value != counts.corrected)
    fail($sformatf("%s: CNT_CORRECTED %0d for %0d", name, value, counts.corrected));
  apb.read(FLW_CNT_FAILED, value);
  if (value != counts.failed) fail($sformatf("%s: CNT_FAILED %0d for %0d", name, value, counts.failed));
  apb.read(FLW_CNT_NO_DATA, value);
  if (value != counts.no_data)
    fail($sformatf("%s: CNT_NO_DATA %0d for %0d", name, value, counts.no_data));
  apb.read(FLW_CNT_FORCED, value);
  if (value != counts.forced) fail($sformatf("%s: CNT_FORCED %0d for %0d", name, value, counts.forced));
  apb.read(FLW_CNT_LOST, value);
  if (value != lost) fail($sformatf("%s: CNT_LOST %0d for %0d", name, value, lost));
  apb.read(FLW_ITER_TOTAL, value);
  if (value != counts.iterations)
    fail($sformatf("%s: ITER_TOTAL %0d for %0d", name, value, counts.iterations));

  // Interrupt status of the packet events, then cleared
  expected_irq[FLW_IRQ_DONE] = (counts.delivered != 0);
  expected_irq[FLW_IRQ_FAILED] = (counts.failed != 0);
  expected_irq[FLW_IRQ_NO_SYNC] = (counts.no_sync != 0);
  expected_irq[FLW_IRQ_OVERRUN] = (counts.overrun != 0);
  expected_irq[FLW_IRQ_LOST] = (lost != 0);
  expected_irq[FLW_IRQ_FORCED] = (counts.forced != 0);
  apb.read(REG_IRQ_STATUS, irq);
  foreach (expected_irq[b]) begin
    if (irq[b] != expected_irq[b][0]) begin
      fail($sformatf("%s: IRQ_STATUS bit %0d is %0d, expected %0d", name, b, irq[b],
                     expected_irq[b]));
    end
  end
  apb.write(REG_IRQ_STATUS, irq);
endtask

// ===========================================================================
// Tests
// ===========================================================================

// Wedges between sectors and inside split sectors at both zone extremes
task automatic test_servo();
  int           zones[2] = '{0, 7};
  real          snr = plusarg_real("snr", SERVO_SNR_DB);
  load_counts_t counts;
  int           order[$];

  load_servo_tolerance = plusarg_real("servo_tolerance", load_servo_tolerance);
  load_new_track(64'd600_000);
  sink.ready_percent = 80;
  foreach (zones[z]) begin
    // Split sectors are read at the largest frequency offset
    load_begin(zones[z], snr, plusarg_real("offset", $urandom_range(1) ? 0.002 : -0.002));
    set_zone(zones[z], PRECOMP_RESET);
    place_wedge(load_position);
    load_position += WEDGE_GAP_BITS;
    void'(place_sector('{}, snr, WEDGE_GAP_BITS));
    place_wedge(load_position - WEDGE_GAP_BITS + WEDGE_OFFSET_BITS);
    void'(place_sector('{8 * $urandom_range(4000, 100)}, snr, WEDGE_GAP_BITS));
    place_wedge(load_position - WEDGE_GAP_BITS + WEDGE_OFFSET_BITS);
    void'(place_sector('{8 * $urandom_range(1500, 100), 8 * $urandom_range(1500, 100)}, snr,
                       LOAD_GAP_BITS));
    void'(place_sector('{}, snr, 4 * WEDGE_GAP_BITS));
    sink.packets.delete();
    load_read();
    wait_load_packets(load_sectors.size());
    order.delete();
    foreach (load_sectors[i]) order.push_back(i);
    check_load_packets(order, $sformatf("servo zone %0d", zones[z]), counts);
    report_counts($sformatf("servo zone %0d", zones[z]), counts);
    if (counts.clean + counts.corrected != load_sectors.size()) begin
      fail($sformatf("servo zone %0d: %0d of %0d sectors good at %0.1f dB", zones[z],
                     counts.clean + counts.corrected, load_sectors.size(), snr));
    end
  end
  $display("servo: %0d wedges checked, PES tolerance %0.3f at %0.1f dB", load_servo_count,
           load_servo_tolerance, snr);
endtask

// Back-to-back sectors at 2.8 Gb/s at the operating point. The run fails on a
// sector dropped, reordered, repeated or miscorrected, and on more failed
// sectors than the 1e-2 point allows, and on an interpolator error, which
// breaks the invariant that every slip is flagged. A sector without sync
// fails like one that does not decode, and a failed sector with a slip is not
// a drop.
task automatic test_load();
  int           count = plusarg_int("sectors", 20);
  real          snr = plusarg_real("snr", OPERATING_SNR_DB);
  int           allowed = (count + 99) / 100;
  int           order[$];
  load_counts_t counts;
  int           failed;
  int           slipped_failed = 0;

  load_new_track(LOAD_LEAD_BITS + longint'(count + 2) * (SECTOR_BITS + LOAD_GAP_BITS));
  load_begin(7, snr, (uniform() - 0.5) * 0.004);
  set_zone(7, PRECOMP_RESET);
  sink.ready_percent = 80;
  for (int i = 0; i < count; i++) begin
    void'(place_sector('{}, snr, LOAD_GAP_BITS));
    order.push_back(i);
  end
  open_statistics();
  load_read();
  wait_load_packets(count);
  check_load_packets(order, "load", counts);
  report_counts("load", counts);
  check_statistics("load", counts, 0);

  // Good sectors with a slip
  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    bit      good = (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED);

    if (good && word.cycle_slip) fail($sformatf("load: packet %0d reported good with cycle_slip", i));
    if (!good && word.cycle_slip) slipped_failed++;
  end

  failed = counts.failed + counts.no_data;
  $display("load: %0d of %0d sectors failed at %0.2f dB (the 1e-2 point allows %0d), %0d with cycle_slip (%0d of them failed), %0d released by force",
           failed, count, snr, allowed, counts.cycle_slip, slipped_failed, counts.forced);
  if (counts.lost_before + counts.overrun + counts.truncated != 0) begin
    fail($sformatf("load: sectors dropped, lost_before %0d overrun %0d truncated %0d",
                   counts.lost_before, counts.overrun, counts.truncated));
  end
  if (failed > allowed) begin
    fail($sformatf("load: %0d of %0d sectors failed, more than the %0d the 1e-2 point allows",
                   failed, count, allowed));
  end
  if (counts.itr_error != 0) fail("load: interpolator count or range error");
endtask

// A burst of hard sectors among back-to-back sectors needs their sample arrays
task automatic test_forced();
  int           count = plusarg_int("sectors", 14);
  int           first_hard = 3;
  int           hard = plusarg_int("hard", 4);
  real          snr = plusarg_real("snr", LOAD_SNR_DB);
  real          hard_snr = plusarg_real("hard_snr", snr - 3.0);
  int           order[$];
  load_counts_t counts;

  load_new_track(LOAD_LEAD_BITS + longint'(count + 2) * (SECTOR_BITS + LOAD_GAP_BITS));
  load_begin(7, snr, (uniform() - 0.5) * 0.004);
  set_zone(7, PRECOMP_RESET);
  sink.ready_percent = 80;
  for (int i = 0; i < count; i++) begin
    bit is_hard = (i >= first_hard && i < first_hard + hard);
    void'(place_sector('{}, is_hard ? hard_snr : snr, LOAD_GAP_BITS));
    order.push_back(i);
  end
  open_statistics();
  load_read();
  wait_load_packets(count);
  check_load_packets(order, "forced", counts);
  report_counts("forced", counts);
  check_statistics("forced", counts, 0);

  if (counts.forced == 0) fail("forced: the hard sectors caused no forced release");
  if (counts.overrun + counts.lost_before != 0) fail("forced: sectors overrun or lost");
  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    bit      is_hard = (i >= first_hard && i < first_hard + hard);
    bit      good = (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED);

    if (i >= count) break;
    // Sectors ahead of the burst, and easy sectors that were not released, are undisturbed
    if (!is_hard && !word.forced && !good)
      fail($sformatf("forced: easy sector %0d not released but result %0d", i, word.result));
    if (i < first_hard && word.forced) fail($sformatf("forced: sector %0d ahead of the burst forced", i));
  end
endtask

// One hard sector whose single pass is followed by a long decoder round, then
// easy sectors back to back. The two sectors after it wait for the decoder
// with their LLR arrays, so the third waits for an LLR array until the hard
// sector is released by force.
task automatic test_llr_release();
  int           count = plusarg_int("sectors", 8);
  real          snr = plusarg_real("snr", OPERATING_SNR_DB);
  real          hard_snr = plusarg_real("hard_snr", 3.2);
  logic [31:0]  limits = {9'h0, 7'd60, 2'h0, 6'd60, 4'h0, 4'd1};
  logic [31:0]  value;
  int           order[$];
  load_counts_t counts;

  load_new_track(LOAD_LEAD_BITS + longint'(count + 2) * (SECTOR_BITS + LOAD_GAP_BITS));
  load_begin(7, snr, (uniform() - 0.5) * 0.004);
  set_zone(7, PRECOMP_RESET);
  apb.write(REG_LIMIT_SHADOW, limits);
  apb.write(REG_BANK_SWITCH, 32'h8);
  apb.read(REG_BANK_SWITCH, value);
  check_register(REG_LIMIT_ACTIVE, limits, "LIMIT_ACTIVE with the read gate low");
  sink.ready_percent = 80;
  for (int i = 0; i < count; i++) begin
    void'(place_sector('{}, (i == 0) ? hard_snr : snr, LOAD_GAP_BITS));
    order.push_back(i);
  end
  open_statistics();
  load_read();
  wait_load_packets(count);
  check_load_packets(order, "llr release", counts);
  report_counts("llr release", counts);
  check_statistics("llr release", counts, 0);

  // The hard sector may slip at its SNR, and the easy ones must be good
  if (counts.overrun + counts.lost_before + counts.no_sync != 0)
    fail("llr release: sectors overrun, lost or without sync");
  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    bit      good = (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED);

    if (i >= count) break;
    if (i == 0) begin
      // Released in its round, which ends at a layer boundary with its decisions
      if (!word.forced || word.result != RESULT_FAILED || sink.packets[i].data.size() == 1
          || word.passes != 1 || word.iterations >= 60) begin
        fail($sformatf("llr release: hard sector result %0d forced %0d passes %0d iterations %0d beats %0d",
                       word.result, word.forced, word.passes, word.iterations,
                       sink.packets[i].data.size()));
      end
    end else if (word.forced || !good) begin
      fail($sformatf("llr release: easy sector %0d result %0d forced %0d passes %0d", i,
                     word.result, word.forced, word.passes));
    end
  end
  apb.write(REG_LIMIT_SHADOW, LIMIT_RESET);
  apb.write(REG_BANK_SWITCH, 32'h8);
endtask

// Rounds that a sector with `iterations` used has had: every round before
// the last runs to its limit, because a round ends early only at zero
// syndrome, which finishes the sector
function automatic int rounds_of(int iterations, int round_limit, int total_limit);
  int used = 0;
  int rounds = 0;
  while (used < iterations) begin
    int limit = (total_limit - used < round_limit) ? total_limit - used : round_limit;
    used += (limit < 1) ? 1 : limit;
    rounds++;
  end
  return rounds;
endfunction

// Hard sectors among back-to-back sectors, so that sample arrays are needed:
// no detector pass may run when a sector is finished by force
task automatic test_forced_finish();
  int           count = plusarg_int("sectors", 14);
  int           first_hard = 3;
  int           hard = plusarg_int("hard", 4);
  real          snr = plusarg_real("snr", LOAD_SNR_DB);
  real          hard_snr = plusarg_real("hard_snr", snr - 3.0);
  int           order[$];
  load_counts_t counts;
  logic [31:0]  limits;
  int           round_limit;
  int           total_limit;
  int           forced_after_round = 0;

  load_new_track(LOAD_LEAD_BITS + longint'(count + 2) * (SECTOR_BITS + LOAD_GAP_BITS));
  load_begin(7, snr, (uniform() - 0.5) * 0.004);
  set_zone(7, PRECOMP_RESET);
  apb.read(REG_LIMIT_ACTIVE, limits);
  round_limit = (limits[13:8] == 0) ? 1 : int'(limits[13:8]);
  total_limit = int'(limits[22:16]);
  sink.ready_percent = 80;
  for (int i = 0; i < count; i++) begin
    bit is_hard = (i >= first_hard && i < first_hard + hard);
    void'(place_sector('{}, is_hard ? hard_snr : snr, LOAD_GAP_BITS));
    order.push_back(i);
  end
  open_statistics();
  load_read();
  wait_load_packets(count);
  check_load_packets(order, "forced finish", counts);
  report_counts("forced finish", counts);
  check_statistics("forced finish", counts, 0);

  // A forced sector has had as many passes as rounds, except one forced in
  // its first pass, which is a status-only packet
  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    int      rounds;

    if (i >= count || !word.forced) continue;
    rounds = rounds_of(int'(word.iterations), round_limit, total_limit);
    if (sink.packets[i].data.size() == 1) begin
      if (word.passes > 1) begin
        fail($sformatf("forced finish: sector %0d forced before a round after %0d passes", i,
                       word.passes));
      end
      continue;
    end
    forced_after_round++;
    $display("forced finish: sector %0d forced with %0d passes, %0d iterations in %0d rounds", i,
             word.passes, word.iterations, rounds);
    if (int'(word.passes) != rounds) begin
      fail($sformatf("forced finish: sector %0d has %0d passes for %0d rounds, so a pass ran at its release",
                     i, word.passes, rounds));
    end
    if (word.result == RESULT_FAILED && word.crc_ok && word.syndrome_zero) begin
      fail($sformatf("forced finish: sector %0d failed with crc_ok and syndrome_zero", i));
    end
  end
  if (forced_after_round == 0) begin
    fail("forced finish: no sector was forced after a decoder round, so the case was not exercised");
  end
endtask

// The output stream stalled over eleven announced sectors, with a write packet
// waiting under backpressure throughout
task automatic test_stall();
  int           stalled = 11;
  int           after = 2;
  real          snr = plusarg_real("snr", LOAD_SNR_DB);
  int           order[$];
  load_counts_t counts;
  flw_tb_sector write_sector_item;
  flw_tb_packet write_packet;
  logic [31:0]  value;

  load_new_track(LOAD_LEAD_BITS + longint'(stalled + after + 4) * (SECTOR_BITS + LOAD_GAP_BITS)
                 + 64'd40_000);
  load_begin(7, snr, (uniform() - 0.5) * 0.004);
  set_zone(7, PRECOMP_RESET);
  writer.set_rate(7, READY_ZONE);

  // The queue holds sectors 0 to 7, sectors 8 to 10 are lost, and the gap
  // before sector 11 lets the first packet leave the queue
  for (int i = 0; i < stalled + after; i++) begin
    void'(place_sector('{}, snr, (i == stalled - 1) ? 64'd30_000 : LOAD_GAP_BITS));
    if (i < 8 || i >= stalled) order.push_back(i);
  end

  write_sector_item = new_sector();
  write_sector_item.track_start = load_position + 64'd2000;
  write_packet = queue_packet(write_sector_item);

  sink.ready_percent = 0;
  load_release_after = stalled - 1;
  load_release_percent = 60;
  open_statistics();
  fork
    load_read();
    begin
      // Queue depth while the stall holds eight sectors
      wait_head(real'(load_sectors[stalled-1].track_start + SECTOR_BITS));
      apb.read(FLW_STATUS, value);
      if (value[7:4] != 4'd8) fail($sformatf("stall: STATUS %08h, expected queue depth 8", value));
    end
  join
  wait_load_packets(order.size());
  load_release_after = -1;
  check_load_packets(order, "stall", counts);
  report_counts("stall", counts);
  check_statistics("stall", counts, stalled - 8);

  // Expected outcome of the stall as the interface section describes it
  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    int      index = (i < order.size()) ? order[i] : -1;
    bit      good = (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED);
    bit      released = (index >= 3 && index <= 5);

    if (index < 0) break;
    if (released && !(word.forced && sink.packets[i].data.size() == 1)) begin
      fail($sformatf("stall: sector %0d not released by force as a status-only packet", index));
    end
    if (!released && (word.forced || !good)) begin
      fail($sformatf("stall: sector %0d result %0d forced %0d", index, word.result, word.forced));
    end
    if (word.lost_before != (index == stalled)) begin
      fail($sformatf("stall: sector %0d lost_before %0d", index, word.lost_before));
    end

    // The sector after the erased gap is read like any other
    if (index == stalled && (word.sm1_missed || word.no_sync || word.truncated || word.overrun
                             || word.cycle_slip || word.itr_error || word.split || word.ta)) begin
      fail($sformatf("stall: sector %0d after the erased gap has flags in status %h", index,
                     sink.packets[i].status));
    end
  end

  // The write packet waited through the reads, and is written now
  if (write_packet.accepted != 0) begin
    fail($sformatf("stall: %0d write beats taken with no write gate", write_packet.accepted));
  end
  write_sector(write_sector_item);
endtask

// Read-back at both zone extremes and both offset limits
task automatic test_sweep();
  int           count = plusarg_int("sectors", 3);
  real          snr = plusarg_real("snr", OPERATING_SNR_DB);
  int           zones[4] = '{0, 0, 7, 7};
  real          offsets[4] = '{0.002, -0.002, 0.002, -0.002};
  int           order[$];
  load_counts_t counts;

  load_new_track(LOAD_LEAD_BITS + longint'(4 * count + 4) * (SECTOR_BITS + 64'd3000));
  sink.ready_percent = 70;
  for (int leg = 0; leg < 4; leg++) begin
    string name = $sformatf("sweep zone %0d offset %0.1f%%", zones[leg], 100.0 * offsets[leg]);

    load_begin(zones[leg], snr, offsets[leg]);
    set_zone(zones[leg], PRECOMP_RESET);
    order.delete();
    for (int i = 0; i < count; i++) begin
      void'(place_sector('{}, snr, LOAD_GAP_BITS + longint'($urandom_range(2900))));
      order.push_back(i);
    end
    sink.packets.delete();
    load_read();
    wait_load_packets(count);
    check_load_packets(order, name, counts);
    report_counts(name, counts);
    if (counts.cycle_slip + counts.itr_error + counts.no_sync != 0)
      fail($sformatf("%s: timing lock lost or cycle slip", name));
    if (counts.overrun + counts.lost_before + counts.forced != 0)
      fail($sformatf("%s: sectors overrun, lost or forced", name));
    if (counts.failed + counts.no_data > count / 100) begin
      fail($sformatf("%s: %0d of %0d sectors not decoded, more than the 1e-2 point allows", name,
                     counts.failed + counts.no_data, count));
    end
    load_position += 64'd3000;
  end
endtask

task automatic run_load_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_servo":  test_servo();
    "top_load":   test_load();
    "top_forced": test_forced();
    "top_forced_finish": test_forced_finish();
    "top_llr_release": test_llr_release();
    "top_stall":  test_stall();
    "top_sweep":  test_sweep();
    default:      found = 1'b0;
  endcase
endtask
