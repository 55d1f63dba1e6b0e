// =============================================================================
// flw_tb_tests_read.svh : top-level read-back tests
// =============================================================================

// Plant settings of the read-back tests
task automatic set_read_channel(real snr_db, real offset);
  void'($value$plusargs("vga_db_per_code=%f", afe.vga_db_per_code));
  void'($value$plusargs("vga_db_at_zero=%f", afe.vga_db_at_zero));
  media.pw50 = 1.0;
  media.snr_db = snr_db;
  media.jitter_rms = 0.02;
  media.nlts = 0.05;
  media.read_offset = offset;

  // CTLE field of ZONE_CTRL, zone by zone
  for (int z = 0; z < 8; z++) begin
    logic [31:0] zone_ctrl;
    apb.read(12'h044 + 12'(8 * z), zone_ctrl);
    apb.write(12'h044 + 12'(8 * z), {zone_ctrl[31:4], ZONE_CTLE[z]});
  end
endtask

// Writes count good sectors at the zone and appends them to sectors
task automatic write_sectors(int count, ref flw_tb_sector sectors[$]);
  for (int i = 0; i < count; i++) begin
    flw_tb_sector sector = new_sector();
    void'(queue_packet(sector));
    write_sector(sector);
    sectors.push_back(sector);
  end
endtask

// At the falling edge the front end has taken the samples of the cycle, so the
// head position is that of the first sample presented after the next edge
task automatic wait_head(real position);
  do @(negedge clk); while (media.read_position < position);
endtask

// Returns at a falling edge where a gate set at once puts the field starting
// at track bit `first` on the ADC port in the cycle after the gate is first
// seen high, within 4 bits, although the head moves up to 7 bits a cycle
task automatic wait_field(real first);
  wait_head(first - 4.0 + uniform() * (8.0 - 8.0 * media.read_step));
endtask

// Reads the sectors in one pass over the track, each under its own read gate
task automatic read_sectors(flw_tb_sector sectors[$], logic [LBA_W-1:0] read_lba[$], int zone);
  media.start_read(real'(sectors[0].track_start) - 500.0, zone_bits_per_cycle(zone));
  foreach (sectors[i]) begin
    wait_field(real'(sectors[i].track_start));
    tb.frag_tag  <= sectors[i].tag;
    tb.frag_lba  <= read_lba[i];
    tb.frag_cont <= 1'b0;
    tb.frag_len  <= '0;
    tb.read_gate <= 1'b1;
    wait_head(real'(sectors[i].track_start + SECTOR_BITS) + 24.0);
    tb.read_gate <= 1'b0;
  end
  media.reading = 1'b0;
  $display("read-back: zone %0d, SNR %0.2f dB, offset %0.5f, %0d ADC samples clipped", zone,
           media.snr_db, media.read_offset, afe.clipped);
endtask

task automatic wait_read_packets(int count, int limit);
  int waited = 0;
  while (sink.packets.size() < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic test_readback(real snr_db);
  flw_tb_sector             sectors [$];
  logic         [LBA_W-1:0] read_lba[$];
  int                       count = 5;
  int                       zone = $urandom_range(7);

  real                      offset = (uniform() - 0.5) * 0.004;

  void'($value$plusargs("offset=%f", offset));
  set_read_channel(snr_db, offset);
  set_zone(zone, PRECOMP_RESET);
  writer.set_rate(zone, READY_ZONE);
  sink.ready_percent = 70;
  write_sectors(count, sectors);
  foreach (sectors[i]) read_lba.push_back(sectors[i].lba);

  // The last sector is read with a wrong LBA and must fail on its CRC
  read_lba[count-1] ^= 48'h1;

  read_sectors(sectors, read_lba, zone);
  wait_read_packets(count, 200_000);
  check_read_packets(sectors, count - 1);
endtask

// Alignment of a failed sector's decisions with the written codeword, by
// eighths of the payload: the delivered payload with the scrambler key put
// back gives the decisions, and a slip shows as the shift at which they agree
// with the codeword again. A positive shift means that data bit m was read
// from written bit m + shift.
function automatic string alignment_profile(flw_tb_read_packet packet, flw_tb_sector sector);
  localparam int BITS = PAYLOAD_BYTES * 8;
  localparam int SPAN = 12;
  bit          hard[];
  logic [15:0] key = 16'hACE1;
  string       text = "";

  hard = new[BITS];
  for (int m = 0; m < BITS; m++) begin
    logic [7:0] value = packet.data[m/32][8*((m/8)%4)+:8];
    hard[m] = value[7-m%8] ^ key[15];
    key = {key[14:0], key[15] ^ key[13] ^ key[12] ^ key[10]};
  end
  for (int part = 0; part < 8; part++) begin
    int first = part * BITS / 8;
    int last = (part + 1) * BITS / 8;
    int best_shift = 0;
    int best_errors = BITS;
    for (int shift = -SPAN; shift <= SPAN; shift++) begin
      int errors = 0;
      for (int m = first; m < last; m++) begin
        int k = m + shift;
        errors += (k < 0 || k >= N_BITS) ? 1 : int'(hard[m] != sector.codeword[k][0]);
      end
      if (errors < best_errors) begin
        best_errors = errors;
        best_shift  = shift;
      end
    end
    text = {text, $sformatf(" %0d (%0d%%)", best_shift, 100 * best_errors / (last - first))};
  end
  return text;
endfunction

function automatic void check_read_packets(flw_tb_sector sectors[$], int wrong_lba_index);
  if (sink.packets.size() != sectors.size()) begin
    fail($sformatf(
         "%0d read packets delivered for %0d sectors", sink.packets.size(), sectors.size()));
  end
  foreach (sink.packets[i]) begin
    flw_tb_read_packet packet = sink.packets[i];
    status_t           word = status_t'(packet.status);
    bit                good = (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED);
    string             name;

    if (i >= sectors.size()) break;
    name = $sformatf("read sector %0d tag %0d", i, sectors[i].tag);
    $display("%s: result %0d status %016h", name, word.result, packet.status);
    if (packet.tag != sectors[i].tag) begin
      fail($sformatf("%s: delivered tag %0d out of order", name, packet.tag));
      continue;
    end
    if (good && !(word.crc_ok && word.syndrome_zero)) begin
      fail($sformatf("%s: result %0d without crc_ok and syndrome_zero", name, word.result));
    end
    if (i == wrong_lba_index) begin
      if (word.result != RESULT_FAILED || word.crc_ok || !word.syndrome_zero) begin
        fail($sformatf(
             "%s: wrong LBA gave result %0d crc_ok %0d syndrome_zero %0d",
             name,
             word.result,
             word.crc_ok,
             word.syndrome_zero
             ));
      end
    end else if (!good) begin
      fail($sformatf("%s: result %0d status %016h at %0.1f dB", name, word.result, packet.status,
                     media.snr_db
           ));
    end
    if (word.result == RESULT_NO_DATA) begin
      if (packet.data.size() != 1)
        fail($sformatf("%s: status-only packet of %0d beats", name, packet.data.size()));
      continue;
    end
    if (packet.data.size() != SECTOR_BEATS) begin
      fail($sformatf("%s: %0d beats", name, packet.data.size()));
      continue;
    end
    // Where a failed sector's payload goes wrong: bit errors per eighth
    if (!good && i != wrong_lba_index) begin
      int    errors[8] = '{default: 0};
      int    first_error = -1;
      string profile = "";
      for (int index = 0; index < PAYLOAD_BYTES; index++) begin
        logic [7:0] difference = packet.data[index/4][8*(index%4)+:8] ^ sectors[i].payload[index];
        if (difference != 0 && first_error < 0) first_error = 8 * index;
        errors[8*index/PAYLOAD_BYTES] += $countones(difference);
      end
      foreach (errors[k]) profile = {profile, $sformatf(" %0d", errors[k])};
      $display("%s: payload bit errors by eighth%s, first in byte at data bit %0d", name, profile,
               first_error);
      $display("%s: best shift and its bit errors by eighth%s", name,
               alignment_profile(packet, sectors[i]));
    end
    if (good) begin
      for (int beat = 0; beat < SECTOR_BEATS; beat++) begin
        logic [31:0] word_expected;
        for (int b = 0; b < 4; b++) word_expected[8*b+:8] = sectors[i].payload[4*beat+b];
        if (packet.data[beat] != word_expected) begin
          fail($sformatf(
               "%s: beat %0d is %08h, written %08h", name, beat, packet.data[beat], word_expected
               ));
          break;
        end
      end
    end
  end
  if (sink.errors != 0) fail($sformatf("%0d read stream protocol errors", sink.errors));
endfunction


task automatic run_read_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_readback":           test_readback(HIGH_SNR_DB);
    "top_readback_operating": test_readback(OPERATING_SNR_DB);
    default:        found = 1'b0;
  endcase
endtask
