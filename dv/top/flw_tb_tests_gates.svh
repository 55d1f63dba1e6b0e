// =============================================================================
// flw_tb_tests_gates.svh : read gate placement and first-fragment slips
// =============================================================================

// =============================================================================
// Gate trace
// =============================================================================

// +gate_trace prints the loop state at every read gate edge and every capture
// event, for comparing what a sector finds at its gate against a passing read
bit gate_trace_on;

initial gate_trace_on = $test$plusargs("gate_trace");

always @(posedge clk) begin
  if (gate_trace_on && tb.rst_n) begin
    if (dut.u_sync.rise || dut.u_sync.fall) begin
      $display("gate %s at %0t: mode %0d, VGA %0d, gain exponent %0d, pending %0d, offset %0d",
               dut.u_sync.rise ? "rise" : "fall", $time, dut.u_sync.mode_r, dut.u_fe.vga_r,
               dut.u_fe.exponent_r, dut.u_fe.pending_r, dut.u_fe.offset_r);
    end
    if (dut.u_sync.o_event.kind != SYNC_EVT_NONE) begin
      $display("event %0d at %0t: tag %0d, mode %0d, VGA %0d, no_sync %0d, cycle_slip %0d",
               dut.u_sync.o_event.kind, $time, dut.u_sync.o_event.frag.tag, dut.u_sync.mode_r,
               dut.u_fe.vga_r, dut.u_sync.o_event.no_sync, dut.u_sync.o_event.cycle_slip);
    end
  end
end

// =============================================================================
// Setup
// =============================================================================

localparam real    GATES_SNR_DB = 24.0;
localparam longint HELD_GAP_BITS = 9_000;  // unwritten track after each held sector
localparam int     HELD_MIN_BITS = 5_000;  // gate held past the postamble
localparam int     HELD_MAX_BITS = 8_000;
localparam longint WINDOW_GAP_BITS = 1_000;  // room to put the head back before each sector

// Sectors go straight onto an erased track
task automatic gates_setup(int zone, int count, longint gap_bits);
  real offset = (uniform() - 0.5) * 0.002;

  load_new_track(LOAD_LEAD_BITS + longint'(count + 1) * (SECTOR_BITS + gap_bits));
  load_begin(zone, GATES_SNR_DB, offset);
  case_setup(zone, GATES_SNR_DB, offset);
endtask

// Gate set at the early or the late end of the window that wait_field draws
// from. The head is put back 400 bits or more before the sector at a phase
// that brings the first sample after the gate's edge within one sample step
// of the chosen end, instead of within the whole cycle's travel.
task automatic gate_at(flw_tb_sector sector, bit late);
  real first = real'(sector.track_start);
  real step;
  real target;
  int  cycles;

  @(negedge clk);
  start_track_read(sector, media.read_offset);
  step   = media.read_step;
  target = late ? first + 4.0 - step : first - 4.0;
  cycles = int'($ceil(400.0 / (8.0 * step)));
  media.read_position = target - real'(cycles) * 8.0 * step + step * uniform();
  wait_head(target);
  $display("tag %0d: gate set with the head %0.2f bits from the preamble", sector.tag,
           media.read_position - first);
  tb.frag_tag  <= sector.tag;
  tb.frag_lba  <= sector.lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  announced.push_back(sector.tag);
endtask

task automatic gates_finish(flw_tb_sector sectors[$], string name);
  media.reading = 1'b0;
  wait_delivered(sectors.size());
  check_delivery_order();
  foreach (sectors[i]) check_plain(sectors[i], $sformatf("%s, sector %0d", name, i));
endtask

// =============================================================================
// Gate held past the postamble
// =============================================================================

// Three sectors in a row, each with its gate held high over thousands of bits
// of unwritten track after its postamble. The gain tracking of the data field
// must not follow that track into the next sector's acquisition.
task automatic test_gate_held();
  flw_tb_sector sectors[$];
  int           zone = $urandom_range(7);

  gates_setup(zone, 3, HELD_GAP_BITS);
  for (int i = 0; i < 3; i++) sectors.push_back(place_sector('{}, GATES_SNR_DB, HELD_GAP_BITS));
  $display("held: zone %0d", zone);

  start_track_read(sectors[0], media.read_offset);
  foreach (sectors[i]) begin
    int held = $urandom_range(HELD_MAX_BITS, HELD_MIN_BITS);

    wait_field(real'(sectors[i].track_start));
    tb.frag_tag  <= sectors[i].tag;
    tb.frag_lba  <= sectors[i].lba;
    tb.frag_cont <= 1'b0;
    tb.frag_len  <= '0;
    tb.read_gate <= 1'b1;
    announced.push_back(sectors[i].tag);
    wait_head(real'(sectors[i].track_start + SECTOR_BITS + held));
    tb.read_gate <= 1'b0;
    $display("held: tag %0d, gate held %0d bits past the postamble", sectors[i].tag, held);
  end
  gates_finish(sectors, "held");
endtask

// =============================================================================
// Gate at the ends of the preamble window
// =============================================================================

// Sectors read with the gate at the early and the late end of the 4-bit window
// for the preamble start, in turn
task automatic test_gate_window();
  flw_tb_sector sectors[$];
  int           zone = $urandom_range(7);

  gates_setup(zone, 4, WINDOW_GAP_BITS);
  for (int i = 0; i < 4; i++) sectors.push_back(place_sector('{}, GATES_SNR_DB, WINDOW_GAP_BITS));
  $display("window: zone %0d", zone);

  foreach (sectors[i]) begin
    gate_at(sectors[i], i % 2 == 1);
    wait_head(real'(sectors[i].track_start + SECTOR_BITS) + 24.0);
    tb.read_gate <= 1'b0;
  end
  gates_finish(sectors, "window");
endtask

// =============================================================================
// Slip in the first fragment of a split sector
// =============================================================================

// A bit deleted inside the first fragment's data moves the rest of that
// fragment one bit earlier, as a slip of the timing loop would. The resync
// mark realigns the count and the postamble is on time, so only the position
// of the resync mark can show the slip, and cycle_slip must be set.
task automatic test_gate_resync_slip();
  flw_tb_sector sectors[$];
  flw_tb_sector split;
  int           first_len = 8 * $urandom_range(3000, 1000);
  int           delete_bit = $urandom_range(first_len - 64, first_len / 2);
  status_t      word;

  case_setup($urandom_range(7), GATES_SNR_DB, (uniform() - 0.5) * 0.002);
  sectors.push_back(new_sector());
  split = new_split_sector('{first_len});
  sectors.push_back(split);
  sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  media_delete_bit(split.track_start + HEADER_BITS + delete_bit,
                   split.track_start + split.fragment_bits_count(0) + 8);
  $display("resync slip: first fragment of %0d bits, bit deleted at data bit %0d", first_len,
           delete_bit);

  read_all(sectors);
  wait_delivered(sectors.size());
  check_delivery_order();
  check_plain(sectors[0], "sector before the slip");
  word = check_word(split.tag, "slip in the first fragment", FLAG_SPLIT | FLAG_CYCLE_SLIP,
                    FLAG_ALL & ~FLAG_FORCED, split);
  check_plain(sectors[2], "sector after the slip");
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_gates_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_gate_held":   test_gate_held();
    "top_gate_window": test_gate_window();
    "top_gate_resync_slip": test_gate_resync_slip();
    default:           found = 1'b0;
  endcase
endtask
