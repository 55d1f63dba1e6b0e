// =============================================================================
// flw_tb_tests_ta_gate_low.svh : TA pops over gate-low backgrounds
// =============================================================================

localparam real    TAGL_SNR_DB = 30.0;
localparam logic [11:0] TAGL_FE_CFG = 12'h024;
localparam logic [31:0] TAGL_FE_CFG_RESET = 32'h1279_1580;

// TA_CFG reset fields
localparam int TAGL_THRESHOLD = 8 * 8'h30;
localparam int TAGL_RELEASE = TAGL_THRESHOLD >> 2;
localparam int TAGL_GUARD = 8 * 8'h10;
localparam int TAGL_LP_SHIFT = 3;

// Cycles of gate-low track before the pop: the VGA load comes after the
// first 100, so that the background has followed both level steps
localparam int TAGL_SETTLE_CYCLES = 500;
localparam int TAGL_VGA_CYCLES = 100;
localparam int TAGL_CLEAR_CYCLES = 20;  // IRQ.TA cleared this long before the pop
localparam int TAGL_READ_CYCLES = 40;  // IRQ_STATUS read this long before the next field
// Edges after the gate rise that the control's flag window spans
localparam int TAGL_CONTROL_EDGES = 60;

// Margins on the modelled peak of |L|, because the model does not know the
// loop correction and places the mode change at the gate edge
localparam real TAGL_RISE_MARGIN = 1.15;
localparam real TAGL_QUIET_MARGIN = 0.85;

typedef enum int {
  TAGL_ERASED,        // erased track behind the sector read before
  TAGL_WRITTEN,       // another sector's written track, not read
  TAGL_BEFORE_WEDGE,  // erased gap of a split sector that ends at its wedge
  TAGL_AFTER_WEDGE    // erased track between the wedge and the continuation
} tagl_gap_e;

typedef enum int {
  TAGL_DECAYED,   // under 1% of the pop left at the next field
  TAGL_RESIDUAL,  // 1% or more left
  TAGL_CONTROL    // pop 50 to 150 bits before the next field
} tagl_pop_e;

// =============================================================================
// Model of the TA detector
// =============================================================================

// The detector of the front-end section, Thermal asperity, on the words of
// the ADC port. With the gate low the loop correction is constant, so it only
// shifts the level that the background settles to, and the model leaves it
// out. The background runs while the read gate is low.
bit  tagl_model_on;
int  tagl_lp;
int  tagl_bk;
bit  tagl_flag;
int  tagl_guard;
bit  tagl_gate_previous;

// Window of the IRQ check
bit  tagl_window;
bit  tagl_close_on_rise;
int  tagl_since_rise;
int  tagl_peak;
int  tagl_rises;
bit  tagl_flag_at_open;
int  tagl_level_at_open;
bit  tagl_ta_at_rise;

task automatic tagl_model();
  forever begin
    int sum = 0;
    int low;
    int background;
    int deviation;

    @(posedge clk);
    if (!tagl_model_on) continue;
    for (int lane = 0; lane < LANES; lane++) sum += 2 * int'($signed(tb.adc_data[lane]));
    low = tagl_lp >>> TAGL_LP_SHIFT;
    background = tagl_bk >>> (TAGL_LP_SHIFT + 3);
    deviation = sum - background;
    tagl_lp += deviation - low;
    tagl_bk = tb.read_gate ? 0 : tagl_bk + deviation;

    // Flag, release and guard
    if (!tagl_flag && (low >= TAGL_THRESHOLD || -low >= TAGL_THRESHOLD)) begin
      tagl_flag = 1'b1;
      if (tagl_window) tagl_rises++;
    end else if (tagl_flag && low < TAGL_RELEASE && -low < TAGL_RELEASE) begin
      tagl_flag  = 1'b0;
      tagl_guard = TAGL_GUARD;
    end else if (!tagl_flag && tagl_guard > 0) begin
      tagl_guard--;
    end

    if (tagl_window && (low > tagl_peak || -low > tagl_peak)) tagl_peak = (low < 0) ? -low : low;
    if (tb.read_gate && !tagl_gate_previous) begin
      tagl_ta_at_rise = tagl_flag || tagl_guard > 0;
      tagl_since_rise = 0;
    end else begin
      tagl_since_rise++;
    end
    if (tagl_window && tagl_close_on_rise && tb.read_gate && tagl_since_rise >= TAGL_CONTROL_EDGES) begin
      tagl_window = 1'b0;
    end
    tagl_gate_previous = tb.read_gate;
  end
endtask

function automatic void tagl_model_reset();
  tagl_lp = 0;
  tagl_bk = 0;
  tagl_flag = 1'b0;
  tagl_guard = 0;
  tagl_window = 1'b0;
  tagl_gate_previous = tb.read_gate;
endfunction

function automatic void tagl_open_window(bit close_on_rise);
  int level = tagl_lp >>> TAGL_LP_SHIFT;
  tagl_window = 1'b1;
  tagl_close_on_rise = close_on_rise;
  tagl_peak = 0;
  tagl_rises = 0;
  tagl_flag_at_open = tagl_flag;
  tagl_level_at_open = (level < 0) ? -level : level;
endfunction

// Expected IRQ.TA from the window: 1 set, 0 clear, -1 not decided
function automatic int tagl_expected_irq(bit control);
  if (tagl_flag_at_open || real'(tagl_level_at_open) >= TAGL_QUIET_MARGIN * real'(TAGL_RELEASE)) begin
    return -1;
  end
  if (real'(tagl_peak) >= TAGL_RISE_MARGIN * real'(TAGL_THRESHOLD)) return 1;
  if (!control && real'(tagl_peak) <= TAGL_QUIET_MARGIN * real'(TAGL_THRESHOLD)) return 0;
  return -1;
endfunction

// =============================================================================
// Track and reads
// =============================================================================

// A sector split once, placed with its own gaps before and after the wedge
function automatic flw_tb_sector tagl_place_split(int length, longint before_wedge,
                                                  longint after_wedge, output longint wedge_start,
                                                  output longint continuation);
  flw_tb_sector sector = new(next_tag, LBA_W'({$urandom, $urandom}));
  longint       position = load_position;

  next_tag++;
  sector.track_start = position;
  sector.set_fragments('{length});
  sector.encode();
  for (int index = 0; index < 2; index++) begin
    bits_t bits = sector.expected_bits(index);
    int    codes[$];

    expected_precomp(bits, precomp_table, codes);
    media.start_fragment(position);
    foreach (bits[k]) media.write_bit(bits[k], codes[k]);
    position += longint'(sector.fragment_bits_count(index));
    if (index == 0) begin
      wedge_start = position + before_wedge;
      place_wedge(wedge_start);
      position = wedge_start + media.wedge_length[$] + after_wedge;
      continuation = position;
    end
  end
  load_sectors.push_back(sector);
  load_position = position + LOAD_GAP_BITS;
  return sector;
endfunction

// Servo gate over the wedge, as the controller gives it
bit tagl_servo_done = 1'b1;

task automatic tagl_servo(longint start, longint length);
  real servo_bit = zone_bits_per_cycle(current_zone) / 4.0;
  wait_head(real'(start) + servo_bit * (real'(SERVO_LEAD_BITS) - 1.0 - 11.0 * uniform()));
  tb.servo_gate <= 1'b1;
  wait_head(real'(start + length) + 4.0);
  tb.servo_gate <= 1'b0;
  tagl_servo_done = 1'b1;
endtask

// =============================================================================
// Rounds
// =============================================================================

// Rounds and failed rounds of each class
string tagl_classes[$];
int    tagl_runs[$];
int    tagl_failures[$];

function automatic void tagl_count(string key, bit failed);
  int index = -1;
  foreach (tagl_classes[i]) if (tagl_classes[i] == key) index = i;
  if (index < 0) begin
    tagl_classes.push_back(key);
    tagl_runs.push_back(0);
    tagl_failures.push_back(0);
    index = tagl_classes.size() - 1;
  end
  tagl_runs[index]++;
  if (failed) tagl_failures[index]++;
endfunction

// One round on a fresh track: a field read, a gate-low background with a
// pop, and the next field. The class of the round is the gap, the gain, the
// sign of the pop and where the pop ends.
task automatic tagl_round(int round);
  tagl_gap_e    kind = tagl_gap_e'(round % 4);
  int           zone = $urandom_range(7);
  real          bits = zone_bits_per_cycle(zone);
  real          offset = (uniform() - 0.5) * 0.002;
  bit           raised = ((round / 4) % 2 == 1) ^ ($urandom_range(3) == 0);
  int           raise_codes = $urandom_range(64, 21);
  real          sign = ($urandom_range(1) != 0) ? 1.0 : -1.0;
  real          amplitude = sign * (1.5 + 2.5 * uniform());
  real          decay = 100.0 + 300.0 * uniform();
  bit           control = (round + round / 4) % 4 == 3;
  real          distance = control ? 50.0 + 100.0 * uniform() : 1500.0 + 1500.0 * uniform();
  longint       settle = longint'($ceil(real'(TAGL_SETTLE_CYCLES) * bits));
  tagl_pop_e    pop_kind;
  flw_tb_sector first;
  flw_tb_sector next;
  flw_tb_sector split;
  longint       wedge_start = -1;
  longint       wedge_end = -1;
  longint       next_start;
  longint       next_end;
  longint       quiet_start;
  real          pop;
  int           vga_before = -1;
  int           vga_loaded = -1;
  int           expected_irq;
  bit           model_ta;
  logic  [31:0] irq_value;
  string        name;
  string        gain;
  string        polarity = "positive";
  string        ending;
  string        modelled = "low";
  string        vga_text = "";
  string        key;
  int           errors_before = error_count;
  status_t      word;

  if (control) pop_kind = TAGL_CONTROL;
  else if ($exp(-distance / decay) < 0.01) pop_kind = TAGL_DECAYED;
  else pop_kind = TAGL_RESIDUAL;

  // Track and zone
  load_new_track(LOAD_LEAD_BITS + 3 * (longint'(SECTOR_BITS) + LOAD_GAP_BITS) + 2 * settle + 12_000);
  load_begin(zone, TAGL_SNR_DB, offset);
  set_zone(zone, PRECOMP_RESET);
  apb.write(REG_CTRL, 32'(zone) | CTRL_TA_EN);
  current_zone = zone;

  // Layout
  case (kind)
    TAGL_ERASED: begin
      first = place_sector('{}, TAGL_SNR_DB, settle + longint'($ceil(distance)));
      next = place_sector('{}, TAGL_SNR_DB, LOAD_GAP_BITS);
      next_start = next.track_start;
      next_end = next_start + longint'(SECTOR_BITS);
      quiet_start = first.track_start + longint'(SECTOR_BITS);
    end
    TAGL_WRITTEN: begin
      first = place_sector('{}, TAGL_SNR_DB, LOAD_GAP_BITS);
      void'(place_sector('{}, TAGL_SNR_DB, LOAD_GAP_BITS));
      next = place_sector('{}, TAGL_SNR_DB, LOAD_GAP_BITS);
      next_start = next.track_start;
      next_end = next_start + longint'(SECTOR_BITS);
      quiet_start = first.track_start + longint'(SECTOR_BITS);
    end
    default: begin
      int     length = 8 * $urandom_range(1500, 200);
      longint continuation;
      if (kind == TAGL_BEFORE_WEDGE) begin
        split = tagl_place_split(length, settle + longint'($ceil(distance)),
                                 longint'($urandom_range(600, 200)), wedge_start, continuation);
        quiet_start = split.track_start + longint'(split.fragment_bits_count(0));
      end else begin
        split = tagl_place_split(length, longint'($urandom_range(600, 200)),
                                 settle + longint'($ceil(distance)), wedge_start, continuation);
        quiet_start = wedge_start + media.wedge_length[$];
      end
      wedge_end = wedge_start + media.wedge_length[$];
      next = split;
      next_start = continuation;
      next_end = continuation + longint'(split.fragment_bits_count(1));
    end
  endcase
  pop = real'(next_start) - distance;
  media.add_ta(pop, amplitude, decay);

  case (kind)
    TAGL_ERASED:       name = "erased";
    TAGL_WRITTEN:      name = "written";
    TAGL_BEFORE_WEDGE: name = "before wedge";
    default:           name = "after wedge";
  endcase
  case (pop_kind)
    TAGL_DECAYED:  ending = "decayed";
    TAGL_RESIDUAL: ending = "residual";
    default:       ending = "control";
  endcase
  gain = "normal";
  if (raised) gain = "raised";
  if (sign < 0.0) polarity = "negative";
  key = $sformatf("%s, %s gain, %s pop, %s", name, gain, polarity, ending);
  $display("round %0d: %s gap, zone %0d, offset %0.3f%%, pop %0.2f decaying over %0.0f bits, %0.0f bits before the next field (%0.2f%% left there), VGA raised by %0d codes",
           round, name, zone, 100.0 * offset, amplitude, decay, distance,
           100.0 * $exp(-distance / decay), raised ? raise_codes : 0);

  // Field before the gap
  tagl_model_reset();
  tagl_model_on = 1'b1;
  media.start_read(real'((kind == TAGL_ERASED || kind == TAGL_WRITTEN) ? first.track_start
                                                                       : split.track_start) - 500.0,
                   bits);
  if (kind == TAGL_ERASED || kind == TAGL_WRITTEN) begin
    read_window(first.tag, first.lba, 1'b0, 0, real'(first.track_start),
                real'(first.track_start + longint'(SECTOR_BITS)) + 24.0);
  end else begin
    read_window(split.tag, split.lba, 1'b0, split.fragment_len[0], real'(split.track_start),
                real'(quiet_start) + 24.0);
    if (kind == TAGL_BEFORE_WEDGE) quiet_start = quiet_start + 24;
  end
  if (wedge_start >= 0) begin
    tagl_servo_done = 1'b0;
    fork
      tagl_servo(wedge_start, wedge_end - wedge_start);
    join_none
  end
  if (kind == TAGL_AFTER_WEDGE) wait (tagl_servo_done);

  // Gate-low background: gain load, IRQ.TA cleared before the pop
  wait_head(real'(quiet_start) + real'(TAGL_VGA_CYCLES) * bits);
  vga_before = int'(tb.vga_code);
  if (raised) begin
    vga_loaded = (vga_before + raise_codes > 255) ? 255 : vga_before + raise_codes;
    apb.write(TAGL_FE_CFG, {TAGL_FE_CFG_RESET[31:8], 8'(vga_loaded)});
  end
  wait_head(pop - real'(TAGL_CLEAR_CYCLES) * bits);
  apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_TA);
  tagl_open_window(control);
  if (!control) begin
    wait_head(real'(next_start) - real'(TAGL_READ_CYCLES) * bits);
    tagl_window = 1'b0;
    apb.read(REG_IRQ_STATUS, irq_value);
  end
  wait (tagl_servo_done);

  // Next field
  if (kind == TAGL_ERASED || kind == TAGL_WRITTEN) begin
    read_window(next.tag, next.lba, 1'b0, 0, real'(next_start), real'(next_end) + 24.0);
  end else begin
    read_window(split.tag, split.lba, 1'b1, 0, real'(next_start), real'(next_end) + 24.0);
  end
  model_ta = tagl_ta_at_rise;
  if (control) begin
    tagl_window = 1'b0;
    apb.read(REG_IRQ_STATUS, irq_value);
  end
  media.reading = 1'b0;
  tagl_model_on = 1'b0;
  if (raised) vga_text = $sformatf(", %0d loaded", vga_loaded);
  if (model_ta) modelled = "high";
  $display("round %0d: VGA code %0d before the pop%s, modelled |L| peak %0d in %0d rises, TA modelled %s at the gate, %0d ADC samples clipped",
           round, vga_before, vga_text, tagl_peak, tagl_rises, modelled, afe.clipped);
  afe.clipped = 0;

  // Every announced sector once and in order
  wait_delivered(announced.size());
  wait_cycles(4);
  check_delivery_order();
  if (kind == TAGL_ERASED || kind == TAGL_WRITTEN) check_plain(first, $sformatf("round %0d, field before the gap", round));

  // Next field: clean outcome once the pop has decayed, the TA state carried
  // over in the control, and structure alone otherwise
  case (pop_kind)
    TAGL_DECAYED: begin
      word = check_word(next.tag, $sformatf("round %0d, next field", round),
                        (wedge_start >= 0) ? FLAG_SPLIT : '0, FLAG_ALL, next);
      if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
        fail($sformatf("round %0d, next field tag %0d: not decoded with the pop decayed", round,
                       next.tag));
      end
      if (word.erase_len != 0) begin
        fail($sformatf("round %0d, next field tag %0d: erasure span %0d+%0d", round, next.tag,
                       word.erase_start, word.erase_len));
      end
      if (model_ta) $display("round %0d: the model holds the TA state at the gate", round);
    end
    TAGL_CONTROL: begin
      word = check_word(next.tag, $sformatf("round %0d, next field", round), '0, '0, next);
      expected_irq = tagl_expected_irq(1'b1);
      if (expected_irq == 1) begin
        if (!word.ta || word.erase_len == 0) begin
          fail($sformatf("round %0d, next field tag %0d: flag carried over the gate, status %s",
                         round, next.tag, status_text(word)));
        end
      end
    end
    default: begin
      word = check_word(next.tag, $sformatf("round %0d, next field", round), '0, '0, next);
    end
  endcase

  // IRQ.TA where the model decides it
  expected_irq = tagl_expected_irq(control);
  if (expected_irq >= 0 && irq_value[IRQ_TA] != expected_irq[0]) begin
    fail($sformatf("round %0d: IRQ.TA %0d, %0d expected from a modelled |L| peak of %0d",
                   round, irq_value[IRQ_TA], expected_irq, tagl_peak));
  end
  if (expected_irq < 0) $display("round %0d: IRQ.TA %0d, not checked", round, irq_value[IRQ_TA]);
  else $display("round %0d: IRQ.TA %0d, checked", round, irq_value[IRQ_TA]);

  tagl_count(key, error_count != errors_before);
  if (error_count != errors_before) $display("round %0d: FAILED (%s)", round, key);
endtask

// Eight rounds, each gap twice, once at the zone's gain and once raised
// (either may flip at random), a control in rounds 3 and 6.
// +tagl_rounds= sets the count.
task automatic test_ta_gate_low();
  int rounds = 8;

  void'($value$plusargs("tagl_rounds=%d", rounds));
  case_setup(0, TAGL_SNR_DB, 0.0, CTRL_TA_EN);
  fork
    tagl_model();
  join_none
  for (int round = 0; round < rounds; round++) tagl_round(round);
  check_delivery_order();

  $display("rounds by class: gap, gain, sign, pop at the next field");
  foreach (tagl_classes[i]) begin
    $display("  %s: %0d run, %0d failed", tagl_classes[i], tagl_runs[i], tagl_failures[i]);
  end
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_ta_gate_low_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_ta_gate_low": test_ta_gate_low();
    default:           found = 1'b0;
  endcase
endtask
