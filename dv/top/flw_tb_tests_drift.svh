// =============================================================================
// flw_tb_tests_drift.svh : loop state carried from one read to the next
// =============================================================================

localparam real    DRIFT_SNR_DB = 30.0;
localparam longint DRIFT_GAP_BITS = 1_000;
localparam logic [31:0] FE_CFG_RESET = 32'h1279_1580;

// Front-end tables of the gain acquisition
localparam int GAIN_LOG[32] = '{
    0, 1, 3, 4, 5, 7, 8, 9, 10, 11, 13, 14, 15, 16, 17, 18,
    19, 20, 21, 22, 22, 23, 24, 25, 26, 27, 27, 28, 29, 30, 31, 31
};
localparam int AMP_TARGET_RESET = 21;
localparam int GAIN_WIN_RESET = 1;
localparam int GAIN_WINDOW_CYCLES = 4 << GAIN_WIN_RESET;

// Edges after the gate is first seen high at which the hand-back of the gain
// must be over, in zone 0 still inside the marks
localparam int GAIN_SETTLED_EDGES = 40;

// =============================================================================
// Setup
// =============================================================================

// A fresh erased track of `bits` cells for sectors placed without the write path
task automatic drift_setup(int zone, real offset, longint bits);
  load_new_track(bits);
  load_begin(zone, DRIFT_SNR_DB, offset);
  case_setup(zone, DRIFT_SNR_DB, offset);
endtask

// Read gate from the preamble window of `first` to `stop`, as the interface asks
task automatic drift_gate(logic [TAG_W-1:0] tag, logic [LBA_W-1:0] lba, real first, real stop);
  wait_field(first);
  tb.frag_tag  <= tag;
  tb.frag_lba  <= lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  announced.push_back(tag);
  wait_head(stop);
  tb.read_gate <= 1'b0;
endtask

task automatic drift_read(flw_tb_sector sector, logic [TAG_W-1:0] tag);
  drift_gate(tag, sector.lba, real'(sector.track_start),
             real'(sector.track_start + SECTOR_BITS) + 24.0);
endtask

// A good sector under another tag than the one it was placed with
function automatic void check_plain_as(flw_tb_sector sector, logic [TAG_W-1:0] tag, string what);
  logic [TAG_W-1:0] placed = sector.tag;
  sector.tag = tag;
  check_plain(sector, what);
  sector.tag = placed;
endfunction

// Under +rfe_compare the sector outcomes and the rows are also checked
// against the reference model once every packet is in
function automatic void drift_compare_model();
  if (!rfe_on) return;
  rfe_check_rows_done();
  rfe_check_outcomes();
endfunction

// =============================================================================
// Read gate over an unwritten sector
// =============================================================================

// The gate is held over 8,000 to 37,072 bits of DC-erased track, as for a
// sector that was never written, and falls at its end. The next written
// sector follows 64 to 400 bits later, and two more after it.
task automatic test_drift_blank();
  flw_tb_sector sectors[$];
  int           zone = $urandom_range(7);
  longint       blank_bits = longint'($urandom_range(SECTOR_BITS, 8_000));
  longint       space = longint'($urandom_range(400, 64));
  longint       blank_start;
  logic [TAG_W-1:0] blank_tag;
  status_t      word;

  void'($value$plusargs("zone=%d", zone));
  drift_setup(zone, (uniform() - 0.5) * 0.002,
              LOAD_LEAD_BITS + blank_bits + space + 4 * (SECTOR_BITS + DRIFT_GAP_BITS));
  blank_start = load_position;
  load_position += blank_bits + space;
  for (int i = 0; i < 3; i++) sectors.push_back(place_sector('{}, DRIFT_SNR_DB, DRIFT_GAP_BITS));
  blank_tag = next_tag++;
  $display("blank: zone %0d, offset %0.5f, %0d erased bits under the gate, next sector %0d bits on",
           zone, media.read_offset, blank_bits, space);

  media.start_read(real'(blank_start) - 500.0, zone_bits_per_cycle(zone));
  drift_gate(blank_tag, LBA_W'({$urandom, $urandom}), real'(blank_start),
             real'(blank_start + blank_bits));
  foreach (sectors[i]) drift_read(sectors[i], sectors[i].tag);
  media.reading = 1'b0;

  wait_delivered(sectors.size() + 1);
  check_delivery_order();
  word = check_word(blank_tag, "unwritten sector", FLAG_NO_SYNC);
  foreach (sectors[i]) check_plain(sectors[i], $sformatf("blank, sector %0d after it", i));
  drift_compare_model();
endtask

// =============================================================================
// One sector read again and again
// =============================================================================

// Plain retries of one written sector in zone 7 at +0.112 %, each under its
// own tag with the head put back before the sector at a new phase
task automatic test_drift_reread();
  flw_tb_sector     sector;
  logic [TAG_W-1:0] tags[$];
  int               reads = 40;
  int               zone = 7;

  void'($value$plusargs("reads=%d", reads));
  drift_setup(zone, 0.00112, LOAD_LEAD_BITS + 2 * (SECTOR_BITS + DRIFT_GAP_BITS));
  sector = place_sector('{}, DRIFT_SNR_DB, DRIFT_GAP_BITS);
  $display("reread: zone %0d, offset %0.5f, %0d reads", zone, media.read_offset, reads);

  for (int read = 0; read < reads; read++) begin
    logic [TAG_W-1:0] tag = next_tag++;
    media.start_read(real'(sector.track_start) - 500.0 - 2500.0 * uniform(),
                     zone_bits_per_cycle(zone));
    drift_read(sector, tag);
    tags.push_back(tag);

    // Retries queue no faster than the sectors are delivered
    wait_read_packets(read + 1 - 4, 200_000);
  end
  media.reading = 1'b0;

  wait_delivered(reads);
  check_delivery_order();
  foreach (tags[i]) check_plain_as(sector, tags[i], $sformatf("reread %0d", i + 1));
  drift_compare_model();
endtask

// =============================================================================
// Failed read on a weak head
// =============================================================================

// One sector read with the head's amplitude at x0.26 to x0.37 and VGA_INIT
// 0x00 to 0x1F fails, which above x0.4 it need not. The head is then back at x1.0, VGA_INIT 0x80 is written,
// and the two sectors after it must decode.
task automatic test_drift_weak();
  flw_tb_sector sectors[$];
  int           zone = $urandom_range(7);
  real          amplitude = 0.26 + 0.11 * uniform();
  int           vga_init = $urandom_range(31);
  real          db_at_zero = afe.vga_db_at_zero;
  status_t      word;

  void'($value$plusargs("zone=%d", zone));
  void'($value$plusargs("amplitude=%f", amplitude));
  void'($value$plusargs("vga_init=%d", vga_init));
  drift_setup(zone, (uniform() - 0.5) * 0.002, LOAD_LEAD_BITS + 4 * (SECTOR_BITS + DRIFT_GAP_BITS));
  for (int i = 0; i < 3; i++) sectors.push_back(place_sector('{}, DRIFT_SNR_DB, DRIFT_GAP_BITS));
  $display("weak: zone %0d, offset %0.5f, head at x%0.3f with VGA_INIT %02h", zone,
           media.read_offset, amplitude, vga_init);

  // The weak head is a lower gain ahead of the VGA
  afe.vga_db_at_zero = db_at_zero + 20.0 * $log10(amplitude);
  apb.write(REG_FE_CFG, {FE_CFG_RESET[31:8], 8'(vga_init)});
  media.start_read(real'(sectors[0].track_start) - 500.0, zone_bits_per_cycle(zone));
  drift_read(sectors[0], sectors[0].tag);

  wait_head(real'(sectors[0].track_start + SECTOR_BITS) + 200.0);
  afe.vga_db_at_zero = db_at_zero;
  apb.write(REG_FE_CFG, FE_CFG_RESET);
  for (int i = 1; i < 3; i++) drift_read(sectors[i], sectors[i].tag);
  media.reading = 1'b0;

  wait_delivered(sectors.size());
  check_delivery_order();
  word = check_word(sectors[0].tag, "weak read", '0, '0);
  if (word.result != RESULT_FAILED) begin
    fail($sformatf("weak read: result %0d, so the case of a failed read was not set up",
                   word.result));
  end
  for (int i = 1; i < 3; i++) check_plain(sectors[i], $sformatf("weak, sector %0d after it", i));
  drift_compare_model();
endtask

// =============================================================================
// Gain acquisition window
// =============================================================================

// ADC words and VGA codes as the block samples them, one entry per edge
logic [LANES-1:0][ADC_W-1:0] drift_words[$];
logic [VGA_W-1:0]            drift_vga[$];
logic                        drift_gate_seen[$];
bit                          drift_recording;

always @(posedge clk) begin
  if (drift_recording) begin
    drift_words.push_back(tb.adc_data);
    drift_vga.push_back(tb.vga_code);
    drift_gate_seen.push_back(tb.read_gate);
  end
end

// Logarithm of the front end's gain acquisition
function automatic int gain_log(int value);
  int msb = -1;
  int fraction;
  if (value <= 0) return 0;
  for (int b = 0; b < 32; b++) if (value[b]) msb = b;
  fraction = (msb >= 5) ? (value >> (msb - 5)) & 31 : (value << (5 - msb)) & 31;
  return 32 * msb + GAIN_LOG[fraction];
endfunction

// Gain exponent of the acquisition rule from the ADC words of one window,
// with the correction `corr` in half ADC LSBs
function automatic int gain_exponent(int first, int corr);
  int sum = 0;
  int exponent;
  for (int e = first; e < first + GAIN_WINDOW_CYCLES; e++) begin
    for (int lane = 0; lane < LANES; lane++) begin
      int c = 2 * int'($signed(drift_words[e][lane])) - corr;
      if (c > 127) c = 127;
      if (c < -128) c = -128;
      sum += (c < 0) ? -c : c;
    end
  end
  exponent = gain_log(AMP_TARGET_RESET) - gain_log(sum) + 32 * (5 + GAIN_WIN_RESET);
  if (exponent > 63) exponent = 63;
  if (exponent < -128) exponent = -128;
  return exponent;
endfunction

// The first read after reset, over DC-erased track up to the preamble,
// without noise and with the reset FE_CFG. The VGA code's move by the
// hand-back must be the gain exponent that the rule gives for the preamble's
// words, those of the cycles after the gate is first seen high.
task automatic test_drift_gain_window();
  flw_tb_sector sector;
  int           zone = 0;
  int           rise = -1;
  int           moved;
  int           low;
  int           high;
  int           window_before;

  drift_setup(zone, 0.0, LOAD_LEAD_BITS + 2 * (SECTOR_BITS + DRIFT_GAP_BITS));
  media.snr_db = 300.0;
  media.jitter_rms = 0.0;
  media.nlts = 0.0;
  sector = place_sector('{}, 300.0, DRIFT_GAP_BITS);

  media.start_read(real'(sector.track_start) - 1000.0, zone_bits_per_cycle(zone));
  drift_recording = 1'b1;
  drift_read(sector, sector.tag);
  media.reading = 1'b0;
  drift_recording = 1'b0;

  foreach (drift_gate_seen[e]) begin
    if (rise < 0 && e > 0 && drift_gate_seen[e] && !drift_gate_seen[e-1]) rise = e;
  end
  if (rise < 0 || rise + GAIN_SETTLED_EDGES + 4 >= drift_vga.size()) begin
    fail("gain window: read gate rise not recorded");
    return;
  end

  // The offset loop can move the correction by one half LSB over the window,
  // which the rule is given room for
  low = gain_exponent(rise + 1, 0);
  high = low;
  for (int corr = -1; corr <= 1; corr += 2) begin
    int exponent = gain_exponent(rise + 1, corr);
    if (exponent < low) low = exponent;
    if (exponent > high) high = exponent;
  end
  window_before = gain_exponent(rise - 1, 0);
  moved = int'(drift_vga[rise+GAIN_SETTLED_EDGES]) - int'(drift_vga[rise]);
  $display("gain window: VGA %02h at the gate, moved by %0d; the preamble's words give %0d to %0d, the window two words earlier %0d",
           drift_vga[rise], moved, low, high, window_before);

  if (drift_vga[rise] != VGA_INIT_RESET) begin
    fail($sformatf("gain window: VGA code %02h at the gate, reset value expected",
                   drift_vga[rise]));
  end
  for (int e = rise + GAIN_SETTLED_EDGES - 4; e < rise + GAIN_SETTLED_EDGES; e++) begin
    if (drift_vga[e] != drift_vga[rise+GAIN_SETTLED_EDGES]) begin
      fail($sformatf("gain window: VGA code still moving %0d edges after the gate", e - rise));
      break;
    end
  end
  if (moved < low - 1 || moved > high + 1) begin
    fail($sformatf("gain window: hand-back of %0d codes, the preamble's amplitude gives %0d to %0d",
                   moved, low, high));
  end

  wait_delivered(1);
  check_delivery_order();
  check_plain(sector, "gain window");
  drift_compare_model();
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_drift_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_drift_blank":       test_drift_blank();
    "top_drift_reread":      test_drift_reread();
    "top_drift_weak":        test_drift_weak();
    "top_drift_gain_window": test_drift_gain_window();
    default:                 found = 1'b0;
  endcase
endtask
