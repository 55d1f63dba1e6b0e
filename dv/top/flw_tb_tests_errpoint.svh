// =============================================================================
// flw_tb_tests_errpoint.svh : measurements of the 1e-2 point and of LMS
// =============================================================================

localparam int ERRPOINT_ROW_BITS = 256;
localparam int ERRPOINT_ROWS = 144;

typedef byte errpoint_samples_t[N_BITS];

// ===========================================================================
// Sample rows of every capture, as flw_sync writes them
// ===========================================================================

bit                errpoint_record;
errpoint_samples_t errpoint_samples[$];
int                errpoint_rows[$];

always @(posedge clk) begin
  sample_req_t request;
  request = dut.u_sync.o_sample_req;
  if (errpoint_record && tb.rst_n && request.en && request.we) begin
    int last;
    if (request.row == 0) begin
      errpoint_samples_t empty;
      errpoint_samples.push_back(empty);
      errpoint_rows.push_back(0);
    end
    last = errpoint_samples.size() - 1;
    if (last >= 0) begin
      for (int i = 0; i < ERRPOINT_ROW_BITS; i++) begin
        errpoint_samples[last][ERRPOINT_ROW_BITS*request.row+i] = byte'($signed(request.wdata[EQ_W*i+:EQ_W]));
      end
      errpoint_rows[last]++;
    end
  end
end

// One line a sector: whether it has a data field, its codeword and its
// samples, for the runner's --rows option. A sector without sync takes no
// capture, and a capture short of rows is written as a sector without data.
function automatic void write_errpoint_rows(string path);
  int capture = 0;
  int file = $fopen(path, "w");

  if (file == 0) begin
    fail($sformatf("errpoint: cannot write %s", path));
    return;
  end
  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    bit      data = 1'b0;
    int      index = -1;

    if (!word.no_sync && capture < errpoint_samples.size()) begin
      index = capture++;
      data = errpoint_rows[index] == ERRPOINT_ROWS;
      if (!data) $display("errpoint: sector %0d captured %0d rows", i, errpoint_rows[index]);
    end
    $fwrite(file, "sector %0d data %0d code ", i, data);
    for (int k = 0; k < N_BITS; k += 4) begin
      $fwrite(file, "%1h", {load_sectors[i].codeword[k][0], load_sectors[i].codeword[k+1][0],
                            load_sectors[i].codeword[k+2][0], load_sectors[i].codeword[k+3][0]});
    end
    $fwrite(file, " samples ");
    for (int k = 0; k < N_BITS; k++) begin
      $fwrite(file, "%02h", data ? errpoint_samples[index][k] : 8'h00);
    end
    $fwrite(file, "\n");
  end
  if (capture != errpoint_samples.size()) begin
    fail($sformatf("errpoint: %0d captures for %0d sectors with sync", errpoint_samples.size(),
                   capture));
  end
  $fclose(file);
endfunction

// ===========================================================================
// Test
// ===========================================================================

// Back-to-back sectors in zone 7 at the reset settings with the read stream
// always ready, as the 1e-2 point is defined. It fails on a sector dropped,
// reordered or miscorrected, not on the number that fail to decode, which is
// the measurement, nor on a good sector flagged cycle_slip, which postamble
// noise can raise and the load tests check. +offset fixes the read clock's
// offset, which is otherwise drawn within +-0.2%. +max_failed=N also fails
// the run when more than N sectors fail to decode. +gap, +jitter, +nlts and
// +precomp change the track's spacing and the plant's impairments for runs
// that take them apart.
task automatic test_errpoint();
  int           count = plusarg_int("sectors", 40);
  int           max_failed = plusarg_int("max_failed", -1);
  real          snr = plusarg_real("snr", OPERATING_SNR_DB);
  longint       gap = longint'(plusarg_int("gap", int'(LOAD_GAP_BITS)));
  string        rows_path;
  int           order[$];
  load_counts_t counts;
  int           failed;
  int           forced_failed = 0;
  int           slipped_failed = 0;
  int           good_slipped = 0;
  int           decoded = 0;
  longint       decoded_iterations = 0;
  longint       bit_errors = 0;
  logic  [31:0] zone_ctrl;

  load_new_track(LOAD_LEAD_BITS + longint'(count + 2) * (SECTOR_BITS + gap));
  load_begin(7, snr, plusarg_real("offset", (uniform() - 0.5) * 0.004));
  media.jitter_rms = plusarg_real("jitter", media.jitter_rms);
  media.nlts = plusarg_real("nlts", media.nlts);

  // Reset CTLE code in place of the swept one
  apb.read(12'h044 + 12'(8 * 7), zone_ctrl);
  apb.write(12'h044 + 12'(8 * 7), {zone_ctrl[31:4], CTLE_RESET});
  set_zone(7, 16'(plusarg_int("precomp", int'(PRECOMP_RESET))));
  sink.ready_percent = 100;

  for (int i = 0; i < count; i++) begin
    void'(place_sector('{}, snr, gap));
    order.push_back(i);
  end
  errpoint_record = 1'b1;
  open_statistics();
  load_read();
  wait_load_packets(count);
  errpoint_record = 1'b0;
  check_load_packets(order, "errpoint", counts);
  report_counts("errpoint", counts);
  check_statistics("errpoint", counts, 0);

  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    bit      good = (word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED);

    if (good) begin
      decoded++;
      decoded_iterations += longint'(word.iterations);
    end
    if (good && word.cycle_slip) good_slipped++;
    if (!good && word.forced) forced_failed++;
    if (!good && word.cycle_slip) slipped_failed++;

    // Payload bits in error, every bit of a status-only packet
    if (sink.packets[i].data.size() != SECTOR_BEATS) begin
      bit_errors += 8 * PAYLOAD_BYTES;
      continue;
    end
    foreach (sink.packets[i].data[beat]) begin
      for (int b = 0; b < 4 && 4 * beat + b < PAYLOAD_BYTES; b++) begin
        bit_errors += $countones(sink.packets[i].data[beat][8*b+:8] ^ load_sectors[i].payload[4*beat+b]);
      end
    end
  end
  failed = counts.failed + counts.no_data;
  $display("errpoint: zone 7 snr %0.2f offset %0.5f gap %0d sectors %0d failed %0d forced %0d forced_failed %0d slipped_failed %0d good_slipped %0d no_sync %0d",
           snr, media.read_offset, gap, count, failed, counts.forced, forced_failed,
           slipped_failed, good_slipped, counts.no_sync);
  $display("model rtl-zone7 snr_db %0.3f sectors %0d failures %0d bit_errors %0d mean_iterations %0.2f mean_passes %0.2f forced %0d slips %0d no_data %0d",
           snr, count, failed, bit_errors, real'(counts.iterations) / real'(count),
           real'(counts.passes) / real'(count), counts.forced, counts.cycle_slip, counts.no_data);
  if (counts.lost_before + counts.overrun + counts.truncated != 0) begin
    fail($sformatf("errpoint: sectors dropped, lost_before %0d overrun %0d truncated %0d",
                   counts.lost_before, counts.overrun, counts.truncated));
  end
  if (max_failed >= 0 && failed > max_failed) begin
    fail($sformatf("errpoint: %0d of %0d sectors failed to decode, more than %0d, at offset %0.5f and %0.2f dB, mean iterations %0.2f, %0.2f over the %0d decoded",
                   failed, count, max_failed, media.read_offset, snr,
                   real'(counts.iterations) / real'(count),
                   decoded > 0 ? real'(decoded_iterations) / real'(decoded) : 0.0, decoded));
  end

  if ($value$plusargs("rows=%s", rows_path)) write_errpoint_rows(rows_path);
endtask

// Adaptation from the reset settings on a plant away from the taps' design
// point: +fixed sectors read with LMS_EN low, then +adapted sectors of the
// same track read with it set. +swept_ctle=1 keeps the testbench's CTLE codes
// in place of the reset code. LAST_MSE of the fourth adapted sector and of
// every later one must lie below the mean of the fixed reads (equalizer,
// Convergence).
task automatic test_eq_converge();
  int           zone = plusarg_int("zone", 0);
  real          pw50 = plusarg_real("pw50", 1.15);
  real          offset = plusarg_real("offset", (uniform() - 0.5) * 0.002);
  int           fixed_count = plusarg_int("fixed", 6);
  int           adapted_count = plusarg_int("adapted", 10);
  flw_tb_sector sectors[$];
  logic  [31:0] mse;
  logic  [31:0] zone_ctrl;
  real          fixed_mean = 0.0;
  longint       worst = 0;
  int           above = 0;
  localparam int SETTLED = 3;

  case_setup(zone, 24.0, offset);
  if (plusarg_int("swept_ctle", 0) == 0) begin
    for (int z = 0; z < 8; z++) begin
      apb.read(12'h044 + 12'(8 * z), zone_ctrl);
      apb.write(12'h044 + 12'(8 * z), {zone_ctrl[31:4], CTLE_RESET});
    end
  end
  media.pw50 = pw50;
  for (int i = 0; i < ((fixed_count > adapted_count) ? fixed_count : adapted_count); i++) begin
    sectors.push_back(new_sector());
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end

  // Reset taps held
  for (int i = 0; i < fixed_count; i++) begin
    read_alone(sectors[i], mse);
    fixed_mean += real'(mse) / real'(fixed_count);
    $display("converge: fixed sector %0d LAST_MSE %0d", i, mse);
  end

  // Adaptation from the reset taps, reloaded through a bank switch
  apb.write(REG_BANK_SWITCH, 32'h3);
  wait_cycles(100);
  apb.write(REG_CTRL, 32'(zone) | 32'h100);
  for (int i = 0; i < adapted_count; i++) begin
    read_alone(sectors[i], mse);
    $display("converge: adapted sector %0d LAST_MSE %0d ratio %0.3f", i, mse,
             real'(mse) / fixed_mean);
    if (i >= SETTLED) begin
      if (longint'(mse) > worst) worst = longint'(mse);
      if (real'(mse) >= fixed_mean) above++;
    end
  end
  apb.write(REG_CTRL, 32'(zone));

  $display("converge: zone %0d ctle %0d pw50 %0.2f offset %0.5f fixed_mean %0.0f worst_settled %0d ratio %0.3f above %0d of %0d",
           zone, int'(tb.ctle_code), pw50, media.read_offset, fixed_mean, worst, real'(worst) / fixed_mean, above,
           adapted_count - SETTLED);
  if (above != 0) begin
    fail($sformatf("converge: %0d of sectors 4 to %0d at or above the fixed mean %0.0f", above,
                   adapted_count, fixed_mean));
  end
endtask

task automatic run_errpoint_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_errpoint":    test_errpoint();
    "top_eq_converge": test_eq_converge();
    default:           found = 1'b0;
  endcase
endtask
