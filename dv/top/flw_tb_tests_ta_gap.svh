// =============================================================================
// flw_tb_tests_ta_gap.svh : TA pop over erased track, gate low
// =============================================================================

localparam real         TA_GAP_SNR_DB     = 30.0;
localparam logic [31:0] TA_CFG_RESET      = 32'h0032_1030;
localparam longint      TA_GAP_AFTER_BITS = 1_000;  // split sector to the sector after it

typedef enum int {
  TA_GAP_NEW,   // pop before a new sector's preamble
  TA_GAP_CONT   // pop before a split sector's resync field
} ta_gap_case_e;

typedef struct {
  ta_gap_case_e kind;
  int           zone;
  real          offset;
  longint       erased;     // erased bits before the preamble or resync field
  longint       lead;       // pop start to that field
  real          amplitude;
  real          decay;      // in bit periods
  int           length;     // data bits of a split sector's first fragment
} ta_gap_round_t;

// =============================================================================
// Track and gates
// =============================================================================

// A sector split once after `length` data bits, its wedge 200 bits after the
// first fragment and `erased` bits of erased track from the wedge's end to
// the resync field, whose position is returned
function automatic flw_tb_sector place_gap_split(int length, longint erased,
                                                 output longint resync);
  flw_tb_sector sector = new(next_tag, LBA_W'({$urandom, $urandom}));
  longint       position = load_position;

  next_tag++;
  sector.track_start = position;
  sector.set_fragments('{length});
  sector.encode();
  resync = -1;
  for (int index = 0; index < 2; index++) begin
    bits_t bits = sector.expected_bits(index);
    int    codes[$];

    expected_precomp(bits, precomp_table, codes);
    media.start_fragment(position);
    foreach (bits[k]) media.write_bit(bits[k], codes[k]);
    position += sector.fragment_bits_count(index);
    if (index == 0) begin
      place_wedge(position + WEDGE_OFFSET_BITS);
      resync = media.wedge_start[$] + media.wedge_length[$] + erased;
      position = resync;
    end
  end
  load_position = position + TA_GAP_AFTER_BITS;
  return sector;
endfunction

// Gate of one fragment, rising as the interface asks. It is first seen low
// in a cycle whose ADC word starts 8 to 23 bits after `last`, the fragment's
// last bit. The word sampled at that edge is the one before the head's
// position at the falling edge where the gate is set, hence the extra word.
task automatic ta_gap_gate(logic [TAG_W-1:0] tag, logic [LBA_W-1:0] lba, bit cont, int len,
                             longint first, longint last, string name);
  real word = 8.0 * media.read_step;
  real fall = real'(last) + 8.0 + word + uniform() * (15.0 - word);

  if (media.read_position > real'(first) - 8.0) begin
    fail($sformatf("%s: head at %0.1f, past the field at %0d before its gate", name,
                   media.read_position, first));
  end
  wait_field(real'(first));
  tb.frag_tag  <= tag;
  tb.frag_lba  <= lba;
  tb.frag_cont <= cont;
  tb.frag_len  <= FRAG_LEN_W'(len);
  tb.read_gate <= 1'b1;
  if (!cont) announced.push_back(tag);
  wait_head(fall);
  tb.read_gate <= 1'b0;
endtask

// Servo gate from 1 to 12 servo bits before the wedge's preamble to past burst D
task automatic ta_gap_servo(int index);
  real servo_bit = zone_bits_per_cycle(current_zone) / 4.0;
  real preamble = real'(media.wedge_start[index]) + servo_bit * real'(SERVO_LEAD_BITS);

  wait_head(preamble - servo_bit * (1.0 + 11.0 * uniform()));
  tb.servo_gate <= 1'b1;
  wait_head(real'(media.wedge_start[index] + media.wedge_length[index]) + 4.0);
  tb.servo_gate <= 1'b0;
endtask

// =============================================================================
// Rounds
// =============================================================================

// Packets of the sectors announced from index `from` on, once and in order
task automatic ta_gap_order(int from, string name);
  wait_cycles(200);
  if (sink.packets.size() != announced.size()) begin
    fail($sformatf("%s: %0d packets delivered for %0d announced sectors", name,
                   sink.packets.size(), announced.size()));
  end
  for (int i = from; i < announced.size() && i < sink.packets.size(); i++) begin
    if (sink.packets[i].tag != announced[i]) begin
      fail($sformatf("%s: packet %0d has tag %0d, sector %0d was announced", name, i,
                     sink.packets[i].tag, announced[i]));
    end
  end
endtask

// Draws a round. Every round is drawn before the first runs, because the
// read stream's ready draws from the same generator in every cycle, so the
// draws of a later round would depend on the design's decoding time.
function automatic ta_gap_round_t ta_gap_draw(ta_gap_case_e kind, int zone, real sign);
  ta_gap_round_t round;
  round.kind      = kind;
  round.zone      = zone;
  round.offset    = (uniform() - 0.5) * 0.004;
  round.erased    = longint'($urandom_range(4500, 3500));
  round.lead      = longint'($urandom_range(3000, 2400));
  round.amplitude = sign * (1.5 + 2.5 * uniform());
  round.decay     = 100.0 + 300.0 * uniform();
  round.length    = 8 * $urandom_range(4500, 200);
  return round;
endfunction

// One round on a fresh track. A new sector follows a read sector after
// 3,500 to 4,500 bits of erased track, or a split sector's continuation
// follows its wedge after as much, and a pop starts over that track 2,400 to
// 3,000 bits before the preamble or resync field. The sector read across
// the gap must decode as it would with no pop. Returns 1 when it failed.
task automatic ta_gap_round(ta_gap_round_t round, int index, output bit failed);
  int           errors = error_count;
  int           from = announced.size();
  string        name;
  flw_tb_sector first;
  flw_tb_sector next;
  longint       field;
  longint       pop;
  int           wedge = -1;
  logic  [31:0] irq;
  status_t      word;

  // Track and registers
  load_new_track(LOAD_LEAD_BITS + 3 * SECTOR_BITS + 16_000);
  load_begin(round.zone, TA_GAP_SNR_DB, round.offset);
  set_zone(round.zone, PRECOMP_RESET);
  apb.write(REG_CTRL, 32'(round.zone) | CTRL_TA_EN);
  current_zone = round.zone;

  // Sectors, and the pop over the erased gap
  if (round.kind == TA_GAP_NEW) begin
    first = place_sector('{}, TA_GAP_SNR_DB, round.erased);
    next  = place_sector('{}, TA_GAP_SNR_DB, 0);
    field = next.track_start;
    name  = $sformatf("round %0d, new sector, zone %0d", index, round.zone);
  end else begin
    first = place_gap_split(round.length, round.erased, field);
    wedge = media.wedge_start.size() - 1;
    next  = place_sector('{}, TA_GAP_SNR_DB, 0);
    name  = $sformatf("round %0d, continuation, zone %0d", index, round.zone);
  end
  pop = field - round.lead;
  media.add_ta(real'(pop), round.amplitude, round.decay);
  $display("ta gap, %s: offset %0.4f%%, %0d erased bits, pop %0d bits before the field, %s%0.2f, decay %0.0f bits",
           name, 100.0 * round.offset, round.erased, round.lead, "amplitude ", round.amplitude,
           round.decay);

  // Sector or first fragment and wedge before the gap
  media.start_read(real'(first.track_start) - 500.0, zone_bits_per_cycle(round.zone));
  if (round.kind == TA_GAP_NEW) begin
    ta_gap_gate(first.tag, first.lba, 1'b0, 0, first.track_start,
                  first.track_start + SECTOR_BITS - 1, name);
  end else begin
    ta_gap_gate(first.tag, first.lba, 1'b0, round.length, first.track_start,
                  first.track_start + HEADER_BITS + round.length - 1, name);
    ta_gap_servo(wedge);
  end

  // IRQ.TA over the pop, for the log alone
  wait_head(real'(pop) - 200.0);
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_TA);
  wait_head(real'(pop) + 1500.0);
  apb.read(REG_IRQ_STATUS, irq);

  // Field after the gap
  if (round.kind == TA_GAP_NEW) begin
    ta_gap_gate(next.tag, next.lba, 1'b0, 0, next.track_start,
                  next.track_start + SECTOR_BITS - 1, name);
  end else begin
    ta_gap_gate(first.tag, first.lba, 1'b1, 0, field,
                  field + first.fragment_bits_count(1) - 1, name);
    ta_gap_gate(next.tag, next.lba, 1'b0, 0, next.track_start,
                  next.track_start + SECTOR_BITS - 1, name);
  end
  media.reading = 1'b0;

  // Every sector in order, the one across the gap as with no pop
  wait_delivered(announced.size());
  ta_gap_order(from, name);
  if (round.kind == TA_GAP_NEW) begin
    check_plain(first, {name, ", sector before the gap"});
    word = check_word(next.tag, {name, ", sector after the pop"}, '0, FLAG_ALL, next);
  end else begin
    word = check_word(first.tag, {name, ", split sector across the pop"}, FLAG_SPLIT,
                      FLAG_ALL, first);
    check_plain(next, {name, ", sector after the split one"});
  end
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
    fail($sformatf("%s: sector across the gap not decoded", name));
  end
  if (word.erase_len != 0) begin
    fail($sformatf("%s: erasure span %0d+%0d", name, word.erase_start, word.erase_len));
  end
  failed = error_count != errors;
  $display("ta gap, %s: IRQ.TA %0s over the pop, %s", name, irq[IRQ_TA] ? "set" : "clear",
           failed ? "failed" : "passed");
endtask

// New-sector rounds in zones 0 and 7, continuation rounds in zones 7 and 0,
// one of either in zones 1 to 6, all with the erased level's sign, and a
// control round with a pop of the other sign. +ta_rounds= adds rounds of
// random case and zone, one in four of them of the other sign.
task automatic test_port_ta_gap();
  ta_gap_round_t rounds[$];
  int            extra = 0;
  int            failed = 0;
  bit            lost;

  void'($value$plusargs("ta_rounds=%d", extra));
  rounds.push_back(ta_gap_draw(TA_GAP_NEW, 0, -1.0));
  rounds.push_back(ta_gap_draw(TA_GAP_NEW, 7, -1.0));
  rounds.push_back(ta_gap_draw(TA_GAP_CONT, 7, -1.0));
  rounds.push_back(ta_gap_draw(TA_GAP_CONT, 0, -1.0));
  rounds.push_back(ta_gap_draw(ta_gap_case_e'($urandom_range(1)), $urandom_range(6, 1), -1.0));
  rounds.push_back(ta_gap_draw(ta_gap_case_e'($urandom_range(1)), $urandom_range(7), 1.0));
  for (int i = 0; i < extra; i++) begin
    rounds.push_back(ta_gap_draw(ta_gap_case_e'($urandom_range(1)), $urandom_range(7),
                                 ($urandom_range(3) == 0) ? 1.0 : -1.0));
  end

  case_setup(0, TA_GAP_SNR_DB, 0.0);
  check_register(REG_TA_CFG, TA_CFG_RESET, "TA_CFG");
  foreach (rounds[i]) begin
    ta_gap_round(rounds[i], i, lost);
    failed += lost;
  end

  check_delivery_order();
  $display("ta gap: %0d of %0d rounds failed", failed, rounds.size());
endtask
