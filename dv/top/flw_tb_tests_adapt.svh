// =============================================================================
// flw_tb_tests_adapt.svh : top-level tests of equalizer and target adaptation
// =============================================================================

localparam logic [11:0] REG_TARGET_SHADOW = 12'h120;
localparam logic [31:0] CTRL_LMS_EN = 32'h0000_0100;

// An update is decided at the mark of the word after it and written with the
// word 12 words later, so 4 edges after its decision at the most words per
// cycle and fewer than 32 edges after it at the fewest
localparam int LMS_WRITE_MIN = 4;
localparam int LMS_WRITE_MAX = 31;
localparam int LMS_HOLD_TAIL = 64;

// Delay of the equalizer and target loads after a sector boundary
localparam int EQ_LOAD_DELAY = 26;

function automatic eq_set_t eq_set_of(logic [31:0] words[4]);
  eq_set_t set;
  for (int i = 0; i < 4; i++) begin
    for (int t = 0; t < 4; t++) set.tap[4*i+t] = words[i][8*t+:8];
  end
  return set;
endfunction

function automatic target_t target_of(logic [31:0] word);
  target_t target;
  target.g1 = word[7:0];
  target.g2 = word[15:8];
  return target;
endfunction

// Edge that wrote a set, counted in clock periods
function automatic longint written_edge(flw_tb_probe_pkg::eq_change_t change);
  return change.stamp / CLOCK_PERIOD - 1;
endfunction

function automatic longint edge_of(longint stamp);
  return stamp / CLOCK_PERIOD;
endfunction

// Coefficient writes between two times, from the probe's list
function automatic int changes_between(longint from_time, longint to_time);
  int count = 0;
  foreach (flw_tb_probe_pkg::eq_changes[c]) begin
    longint stamp = flw_tb_probe_pkg::eq_changes[c].stamp;
    if (stamp >= from_time && stamp < to_time) count++;
  end
  return count;
endfunction

// Every write of an update moves exactly one coefficient, because word w
// updates only coefficient w mod 18, or the two neighbours of the cursor tap,
// which take each other's updates; a load may move any number
function automatic void check_single_moves(longint load_stamp, string name);
  foreach (flw_tb_probe_pkg::eq_changes[c]) begin
    flw_tb_probe_pkg::eq_change_t change = flw_tb_probe_pkg::eq_changes[c];
    if (change.stamp != load_stamp && change.moved != 1 && !(change.moved == 2 && change.paired))
    begin
      fail($sformatf("%s: %0d coefficients written at edge %0d", name, change.moved,
                     written_edge(change)));
    end
  end
endfunction

// =============================================================================
// Tests
// =============================================================================

// Adaptation frozen over a thermal-asperity flag and its guard
task automatic test_adapt_ta();
  flw_tb_sector sectors[$];
  flw_tb_sector popped;
  int           pop_bit = 18_000 + $urandom_range(4000) - 2000;
  real          decay = 300.0 + real'($urandom_range(300));
  real          amplitude = 4.0 + uniform();
  longint       popped_from;
  longint       hold_edges = 0;
  int           frozen_writes = 0;

  case_setup($urandom_range(5), 24.0, (uniform() - 0.5) * 0.002, CTRL_TA_EN | CTRL_LMS_EN);
  for (int i = 0; i < 3; i++) sectors.push_back(new_sector());
  popped = sectors[1];
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  media.add_ta(real'(popped.track_start + HEADER_BITS + pop_bit), amplitude, decay);
  $display("pop at data bit %0d, amplitude %0.2f, decay %0.0f bits", pop_bit, amplitude, decay);

  start_track_read(sectors[0], media.read_offset);
  read_sector(sectors[0], sectors[0].lba);
  flw_tb_probe_pkg::clear_counts();
  popped_from = $time;
  read_sector(popped, popped.lba);
  read_sector(sectors[2], sectors[2].lba);
  media.reading = 1'b0;
  wait_delivered(sectors.size());
  check_delivery_order();
  void'(expect_good(sectors[0], "sector before the pop"));

  // The hold of the equalizer is the TA flag with its guard, one cycle later
  foreach (flw_tb_probe_pkg::eq_holds[h]) begin
    hold_edges += edge_of(flw_tb_probe_pkg::eq_holds[h].last)
        - edge_of(flw_tb_probe_pkg::eq_holds[h].first) + 1;
  end
  $display("TA flag %0d rises, %0d cycles; equalizer hold %0d intervals, %0d edges",
           flw_tb_probe_pkg::fe_ta_rises, flw_tb_probe_pkg::fe_ta_cycles,
           flw_tb_probe_pkg::eq_holds.size(), hold_edges);
  if (flw_tb_probe_pkg::fe_ta_rises == 0 || flw_tb_probe_pkg::eq_holds.size() == 0) begin
    fail("the pop raised no TA flag or no equalizer hold, so the freeze was not exercised");
    return;
  end
  if (hold_edges + 2 < flw_tb_probe_pkg::fe_ta_cycles
      || hold_edges > flw_tb_probe_pkg::fe_ta_cycles + 2) begin
    fail($sformatf("equalizer hold for %0d edges under a TA flag of %0d cycles", hold_edges,
                   flw_tb_probe_pkg::fe_ta_cycles));
  end

  // Adaptation ran before the pop
  if (changes_between(popped_from, flw_tb_probe_pkg::eq_holds[0].first) == 0) begin
    fail("no coefficient moved in the data field before the pop, so adaptation was not on");
  end

  // No write from the first hold edge plus the longest write delay to the last
  // write that a decision inside the hold tail could give
  foreach (flw_tb_probe_pkg::eq_holds[h]) begin
    longint first = edge_of(flw_tb_probe_pkg::eq_holds[h].first);
    longint last = edge_of(flw_tb_probe_pkg::eq_holds[h].last);
    longint frozen_from = first + LMS_WRITE_MAX + 1;
    longint frozen_to = last + LMS_HOLD_TAIL + LMS_WRITE_MIN;
    int     writes_before = 0;
    int     writes_after = 0;

    foreach (flw_tb_probe_pkg::eq_changes[c]) begin
      longint written = written_edge(flw_tb_probe_pkg::eq_changes[c]);
      if (written >= frozen_from && written <= frozen_to) begin
        if (frozen_writes < 4) begin
          fail($sformatf("coefficients written at edge %0d, inside the hold from edge %0d to %0d",
                         written, first, last));
        end
        frozen_writes++;
      end
      if (written < first) writes_before++;
      if (written > frozen_to) writes_after++;
    end
    $display("hold %0d: edges %0d to %0d, %0d writes before, %0d inside, %0d after", h, first,
             last, writes_before, frozen_writes, writes_after);
  end
  check_single_moves(-1, "adaptation over a TA");
endtask

// Bank switch of both coefficient groups written mid-sector with adaptation on
task automatic test_adapt_bank();
  flw_tb_sector         sectors                  [$];
  flw_tb_sector         first;
  logic          [31:0] new_taps                 [4];
  logic          [31:0] new_target = 32'h0000_020C;
  logic          [31:0] value;
  eq_set_t              new_set;
  target_t              new_g;
  longint               request_time;
  longint               boundary;
  longint               next_read_time;
  longint               load_stamp = -1;
  longint               load_edge = -1;

  case_setup($urandom_range(7), 24.0, (uniform() - 0.5) * 0.002, CTRL_LMS_EN);
  for (int i = 0; i < 3; i++) sectors.push_back(new_sector());
  foreach (sectors[i]) begin
    void'(queue_packet(sectors[i]));
    write_sector(sectors[i]);
  end
  first = sectors[0];

  // Reset taps at seven eighths, far from what one sector of adaptation reaches
  foreach (new_taps[i]) begin
    for (int t = 0; t < 4; t++) begin
      new_taps[i][8*t+:8] = 8'((int'(signed'(EQ_RESET[i][8*t+:8])) * 7) >>> 3);
    end
  end
  new_set = eq_set_of(new_taps);
  new_g   = target_of(new_target);

  flw_tb_probe_pkg::clear_counts();
  start_track_read(first, media.read_offset);
  fork
    begin
      // The gate stays high well past the postamble, so that the data field
      // has ended and the boundary is the cycle that samples the gate low
      wait_field(real'(first.track_start));
      tb.frag_tag  <= first.tag;
      tb.frag_lba  <= first.lba;
      tb.frag_cont <= 1'b0;
      tb.frag_len  <= '0;
      tb.read_gate <= 1'b1;
      announced.push_back(first.tag);
      wait_head(real'(first.track_start + SECTOR_BITS) + 400.0);
      tb.read_gate <= 1'b0;
      boundary = edge_of($time + CLOCK_PERIOD / 2);
    end
    begin
      wait_read_position(real'(first.track_start + HEADER_BITS + 12_000));
      foreach (new_taps[i]) apb.write(REG_EQ_SHADOW + 12'(4 * i), new_taps[i]);
      apb.write(REG_TARGET_SHADOW, new_target);
      request_time = $time;
      apb.write(REG_BANK_SWITCH, 32'h3);
      apb.read(REG_BANK_SWITCH, value);
      if (value[3:0] != 4'h3) fail($sformatf("BANK_SWITCH %08h while the switch is pending", value));
    end
  join
  wait_cycles(100);
  check_register(REG_BANK_SWITCH, 32'h0, "BANK_SWITCH after the boundary");
  for (int i = 0; i < 4; i++) begin
    check_register(REG_EQ_READBACK + 12'(4 * i), new_taps[i], "EQ_ACTIVE after the boundary");
  end
  check_register(REG_TARGET_ACTIVE, new_target, "TARGET_ACTIVE after the boundary");

  next_read_time = $time;
  read_sector(sectors[1], sectors[1].lba);
  read_sector(sectors[2], sectors[2].lba);
  media.reading = 1'b0;
  wait_delivered(sectors.size());
  check_delivery_order();
  void'(expect_good(first, "sector with the switch requested mid-field"));

  // The loaded set appears once, at the boundary plus the load delay
  foreach (flw_tb_probe_pkg::eq_changes[c]) begin
    flw_tb_probe_pkg::eq_change_t change = flw_tb_probe_pkg::eq_changes[c];
    if (load_stamp < 0 && change.taps == new_set && change.target == new_g) begin
      load_stamp = change.stamp;
      load_edge  = written_edge(change);
    end
  end
  $display("boundary at edge %0d, loaded set written at edge %0d; writes %0d before the request, %0d from the request to the load, %0d in the next sectors",
           boundary, load_edge, changes_between(0, request_time),
           changes_between(request_time, (load_stamp < 0) ? next_read_time : load_stamp),
           changes_between(next_read_time, $time));
  if (load_stamp < 0) begin
    fail("the loaded taps and target never appeared together at the equalizer");
  end else if (load_edge < boundary + EQ_LOAD_DELAY - 1 || load_edge > boundary + EQ_LOAD_DELAY + 2) begin
    fail($sformatf("loaded set written %0d edges after the boundary, %0d expected",
                   load_edge - boundary, EQ_LOAD_DELAY));
  end

  // Adaptation kept the old set up to the boundary and continued from the new
  if (changes_between(0, request_time) == 0) fail("no adaptation before the request");
  if (changes_between(request_time, boundary * CLOCK_PERIOD) == 0) begin
    fail("no adaptation between the request and the boundary");
  end
  if (load_stamp >= 0) begin
    if (changes_between(load_stamp + 1, next_read_time) != 0) begin
      fail("coefficients moved between the load and the next sector");
    end
    if (changes_between(next_read_time, $time) == 0) begin
      fail("no adaptation after the load");
    end
  end
  check_single_moves(load_stamp, "adaptation around a bank switch");
  check_irq_cause(IRQ_BANK, "BANK");
endtask

task automatic run_adapt_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_adapt_ta":   test_adapt_ta();
    "top_adapt_bank": test_adapt_bank();
    default:          found = 1'b0;
  endcase
endtask
