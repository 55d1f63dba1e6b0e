// =============================================================================
// flw_tb_tests_servo_late.svh : servo marks ending in the first searched word
// =============================================================================

localparam logic [11:0] FLW_SERVO_CFG = 12'h300;

localparam longint LATE_PITCH_BITS = 4000;  // track per wedge, room for the head after burst D
localparam int LATE_RESTART_CYCLES = 16;  // head restart ahead of the gate rise
localparam int LATE_WORDS = 25;  // words 0 to 24 hold the preamble sums and every searched window
localparam int LATE_FIRST_SEARCHED = 72;
localparam int LATE_LAST_SEARCHED = 99;
localparam int LATE_SWITCHED_MIN = 8;
localparam int LATE_MISS_MARGIN = 3;  // extra distance of every window over a wedge expected to miss

// DFT weights of the servo unit section, Tone DFT
localparam int LATE_COS[8] = '{256, 181, 0, -181, -256, -181, 0, 181};
localparam int LATE_SIN[8] = '{0, 181, 256, 181, 0, -181, -256, -181};

typedef enum int {
  LATE_WORD_18,    // gate rise late, mark ends in word 18
  LATE_WORD_19,    // gate rise late, mark ends in word 19
  LATE_IN_FORMAT,  // gate rise 1 to 16 servo bits before the preamble
  LATE_BEYOND      // mark ends in word 17, ahead of the search
} late_kind_e;

typedef struct {
  int  parity;
  int  mark_end;  // -1 when no window is within the tolerance
  int  distance;
  int  closest_other;  // smallest distance of the windows searched before the mark, -1 for none
  real phase;  // of the preamble sums, in degrees
} late_model_t;

int late_samples[LATE_WORDS*8];
int late_previous_parity = -1;
int late_switched;  // marks in word 18 after a wedge of the other parity
int late_counts[4];

// =============================================================================
// Model of the parity and the mark search
// =============================================================================

// Servo unit section, Bit phase and Address mark, on the words captured at
// the ports from the gate rise on
function automatic late_model_t late_model(int tolerance);
  late_model_t model;
  longint      real_sum = 0;
  longint      imag_sum = 0;
  longint      low;
  longint      high;

  for (int n = 5 * LANES; n < 13 * LANES; n++) begin
    real_sum += longint'(late_samples[n] * LATE_COS[n%LANES]);
    imag_sum += longint'(late_samples[n] * LATE_SIN[n%LANES]);
  end
  low = (real_sum < 0) ? -real_sum : real_sum;
  high = (imag_sum < 0) ? -imag_sum : imag_sum;
  if (low > high) begin
    longint swap = low;
    low  = high;
    high = swap;
  end
  model.parity = (128 * low < 53 * high) ? 1 : 0;
  model.phase = $atan2(real'(imag_sum), real'(real_sum)) * 180.0 / PI;

  model.mark_end = -1;
  model.distance = 16;
  model.closest_other = -1;
  for (int e = LATE_FIRST_SEARCHED; e <= LATE_LAST_SEARCHED && model.mark_end < 0; e++) begin
    int distance = 0;
    for (int i = 0; i < 16; i++) begin
      bit decision = late_samples[2*(e-15+i)+model.parity] >= 0;
      distance += int'(decision ^ SERVO_AM_PATTERN[15-i]);
    end
    if (distance <= tolerance) begin
      model.mark_end = e;
      model.distance = distance;
    end else if (model.closest_other < 0 || distance < model.closest_other) begin
      model.closest_other = distance;
    end
  end
  return model;
endfunction

// A track number whose Manchester pairs keep every searched window at least
// LATE_MISS_MARGIN bits past the tolerance, for a mark that ends at stream
// bit 71, so that the search must end without a mark
function automatic logic [15:0] late_clear_track(int tolerance);
  logic [15:0] track;
  bit          bits[$];
  int          closest;

  do begin
    track = 16'($urandom);
    closest = 16;
    servo_field_bits(track, 8'd0, bits);
    // Stream bit e is written bit e + 8 of the preamble
    for (int e = LATE_FIRST_SEARCHED; e <= LATE_LAST_SEARCHED; e++) begin
      int distance = 0;
      for (int i = 0; i < 16; i++) begin
        distance += int'(bits[SERVO_LEAD_BITS+e+8-15+i] ^ SERVO_AM_PATTERN[15-i]);
      end
      if (distance < closest) closest = distance;
    end
  end while (closest < tolerance + LATE_MISS_MARGIN);
  return track;
endfunction

// =============================================================================
// Placement
// =============================================================================

// Phase lead of the plant's CTLE at the servo tone (8 samples per period),
// in samples. The preamble sums see the bit centres this much earlier, so
// the placement moves the wedge back by it to keep the centres on samples.
function automatic real late_ctle_lead(int code);
  real gain = real'(code) / 16.0;
  real omega = PI / 4.0;
  return $atan2(gain * $sin(omega), 1.0 + gain * (1.0 - $cos(omega))) / omega;
endfunction

function automatic int late_parity_of(int value);
  return ((value % 2) + 2) % 2;
endfunction

// Samples from the preamble start to sample 0, of the given parity
function automatic int late_draw_lead(late_kind_e kind, int parity);
  int low;
  int high;
  int lead;

  case (kind)
    LATE_WORD_18: begin
      low  = 8;
      high = 15;
    end
    LATE_WORD_19: begin
      low  = 4;
      high = 7;
    end
    LATE_BEYOND: begin
      low  = 16;
      high = 17;
    end
    default: begin
      low  = -31;
      high = -2;
    end
  endcase
  do lead = low + int'($urandom_range(high - low)); while (late_parity_of(lead + 1) != parity);
  return lead;
endfunction

// =============================================================================
// One wedge
// =============================================================================

// The head restarts ahead of each wedge at the position that puts the bit
// centres of the preamble, as the DFT sees them, on samples. With lead s
// the centre of preamble bit i lies on sample -s + 2i + 1 at the bit nearest
// the middle of words 5 to 12, and drifts from there with the frequency offset.
task automatic late_wedge(late_kind_e kind, int tolerance, real ctle_lead);
  real         bits_per_cycle = zone_bits_per_cycle(load_zone);
  real         servo_bit = bits_per_cycle / 4.0;
  int          parity = (late_previous_parity < 0) ? $urandom_range(1) : 1 - late_previous_parity;
  int          lead = late_draw_lead(kind, parity);
  int          reference = (72 + lead) / 2;
  int          centre = 2 * reference + 1 - lead;
  longint      start = load_position;
  load_wedge_t wedge;
  real         step;
  real         preamble;
  real         sample_zero;
  real         last_centre;
  int          mark_end;
  late_model_t model;
  string       name;

  if (kind == LATE_BEYOND) begin
    load_wedge_plan.push_back(planned_wedge(late_clear_track(tolerance), 8'($urandom),
                                            uniform() - 0.5));
  end
  place_wedge(start);
  wedge = load_wedges[$];
  load_position += LATE_PITCH_BITS;

  // Head at the planned sample grid
  @(negedge clk);
  media.start_read(real'(start), bits_per_cycle);
  step = media.read_step;
  preamble = real'(start) + servo_bit * real'(SERVO_LEAD_BITS);
  sample_zero = preamble + servo_bit * (real'(reference) + 0.5) - step * (real'(centre) + ctle_lead);
  media.read_position = sample_zero - 8.0 * real'(LATE_RESTART_CYCLES - 1) * step;
  last_centre = real'(centre) + servo_bit / step * real'(79 - reference);
  mark_end = (int'($floor(last_centre + 0.5)) - parity) / 2;
  if (late_parity_of(int'($floor(last_centre + 0.5))) != parity) begin
    fail($sformatf("late: placement puts the last mark bit at sample %0.3f, parity %0d",
                   last_centre, parity));
  end

  // Word 0 is the one sampled at the edge that first sees the gate high
  repeat (LATE_RESTART_CYCLES) @(negedge clk);
  if (magnitude(media.read_position - 8.0 * step - sample_zero) > 1e-6) begin
    fail($sformatf("late: sample 0 at %0.4f, planned %0.4f", media.read_position - 8.0 * step,
                   sample_zero));
  end
  tb.servo_gate <= 1'b1;
  for (int word = 0; word < LATE_WORDS; word++) begin
    @(posedge clk);
    if (word == 0 && tb.servo_gate !== 1'b1) fail("late: gate not high at word 0");
    for (int lane = 0; lane < LANES; lane++) begin
      late_samples[word*LANES+lane] = int'($signed(tb.adc_data[lane]));
    end
  end
  wait_head(real'(start + wedge.length) + 4.0);
  tb.servo_gate <= 1'b0;

  model = late_model(tolerance);
  name = $sformatf("wedge %0d at bit %0d", load_servo_count, start);
  $display("late: %s %s s %0d p %0d previous p %0d e %0d (word %0d), last mark bit at %0.3f",
           name, kind.name(), lead, parity, late_previous_parity, mark_end, mark_end / 4,
           last_centre);
  $display("late: %s port words give p %0d e %0d at distance %0d, closest earlier window %s, phase %0.1f",
           name, model.parity, model.mark_end, model.distance,
           (model.closest_other >= 0) ? $sformatf("%0d", model.closest_other) : "none",
           model.phase);

  // The bench's own placement must give the planned parity and mark
  if (model.parity != parity) begin
    fail($sformatf("late: %s: port words give parity %0d, placement %0d", name, model.parity,
                   parity));
  end
  if (kind == LATE_BEYOND) begin
    if (model.mark_end >= 0) begin
      fail($sformatf("late: %s: port words give a mark ending at %0d, none expected", name,
                     model.mark_end));
    end
    wedge.mark_erased = 1'b1;
  end else if (model.mark_end != mark_end) begin
    fail($sformatf("late: %s: port words give a mark ending at %0d, placement %0d", name,
                   model.mark_end, mark_end));
  end

  if (model.mark_end / 4 == 18 && late_previous_parity >= 0 && model.parity != late_previous_parity) begin
    late_switched++;
  end
  late_counts[int'(kind)]++;
  late_previous_parity = model.parity;
  check_servo(wedge, -1);
endtask

// =============================================================================
// Rounds and test
// =============================================================================

task automatic late_round(int zone, real offset, int tolerance, late_kind_e kinds[$]);
  real ctle_lead;

  load_new_track(LOAD_LEAD_BITS + longint'(kinds.size() + 1) * LATE_PITCH_BITS);
  load_begin(zone, SERVO_SNR_DB, offset);
  set_zone(zone, PRECOMP_RESET);
  apb.write(FLW_SERVO_CFG, 32'(tolerance));
  wait_cycles(2);
  ctle_lead = late_ctle_lead(int'(tb.ctle_code));
  $display("late: round at zone %0d, offset %0.2f%%, AM_TOL %0d, CTLE code %0d leads by %0.3f samples",
           zone, 100.0 * offset, tolerance, tb.ctle_code, ctle_lead);
  foreach (kinds[i]) late_wedge(kinds[i], tolerance, ctle_lead);
  media.reading = 1'b0;
endtask

// Nine marks in word 18, two in word 19, two in-format and one ahead of the
// search, in random order, the first round starting in-format
function automatic void late_mix(bit first_round, ref late_kind_e kinds[$]);
  kinds.delete();
  repeat (9) kinds.push_back(LATE_WORD_18);
  repeat (2) kinds.push_back(LATE_WORD_19);
  repeat (2) kinds.push_back(LATE_IN_FORMAT);
  kinds.push_back(LATE_BEYOND);
  for (int i = kinds.size() - 1; i > 0; i--) begin
    int         j = $urandom_range(i);
    late_kind_e swap = kinds[i];
    kinds[i] = kinds[j];
    kinds[j] = swap;
  end
  if (first_round) kinds.push_front(LATE_IN_FORMAT);
endfunction

// Every wedge has the other sample parity than the one before it
task automatic test_servo_late();
  int         zones[6] = '{0, 0, 0, 7, 7, 7};
  real        offsets[6] = '{0.0, 0.002, -0.002, 0.0, 0.002, -0.002};
  late_kind_e kinds[$];

  load_servo_count = 0;
  sink.ready_percent = 80;
  foreach (zones[r]) begin
    late_mix(r == 0, kinds);
    late_round(zones[r], offsets[r], 2, kinds);
  end

  // AM_TOL 4 with the gate in the format's place
  kinds.delete();
  repeat (8) kinds.push_back(LATE_IN_FORMAT);
  late_round(0, 0.002, 4, kinds);
  late_round(7, -0.002, 4, kinds);

  $display("late: %0d wedges, %0d in word 18, %0d in word 19, %0d in-format, %0d ahead of the search",
           load_servo_count, late_counts[LATE_WORD_18], late_counts[LATE_WORD_19],
           late_counts[LATE_IN_FORMAT], late_counts[LATE_BEYOND]);
  $display("late: %0d marks in word 18 after a wedge of the other parity", late_switched);
  if (late_switched < LATE_SWITCHED_MIN) begin
    fail($sformatf("late: %0d marks in word 18 after a parity change, fewer than %0d",
                   late_switched, LATE_SWITCHED_MIN));
  end
endtask

// =============================================================================
// Dispatch
// =============================================================================

task automatic run_servo_late_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_servo_late": test_servo_late();
    default:          found = 1'b0;
  endcase
endtask
