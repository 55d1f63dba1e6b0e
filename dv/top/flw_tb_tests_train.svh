// =============================================================================
// flw_tb_tests_train.svh : top-level tests of predictor training
// =============================================================================

localparam logic [11:0] REG_TRAIN_CTRL = 12'h03C;
localparam logic [11:0] REG_PRED_SHADOW = 12'h140;
localparam logic [11:0] REG_PRED_ACTIVE = 12'h180;
localparam logic [11:0] REG_TRAIN_PASSES = 12'h238;
localparam logic [11:0] REG_TRAIN_SKIPPED = 12'h23C;

localparam logic [31:0] TRAIN_CTRL_RESET = 32'h0008_0A40;
localparam logic [31:0] PRED_RESET = 32'h0040_0000;
localparam logic [31:0] BANK_PRED = 32'h4;
localparam logic [31:0] BANK_LIMIT = 32'h8;

// Training pass timing
localparam int TRAIN_ROW_BITS = 256;
localparam int TRAIN_END_CYCLES = 8;
localparam int TRAIN_MAX_ROWS = 144;
localparam int TRAIN_ROWS = 8;

// Step sizes of the tests. At a tap step of 15 no register tap moves at
// 24 dB, so every trained set keeps the taps of the set it was loaded from.
// A variance step of 10 moves each touched pattern by several table units a
// pass, so that one pass more or less changes the written scale and bias.
localparam int TRAIN_TAP_STEP = 15;
localparam int TRAIN_VAR_STEP = 10;

// The erasure test trains 16 rows with a tap step of 0, so that a bit of a
// pop moves a register tap. The noise after a span is too small for the four
// bits after it to do so, so one sector gets random bits written over the
// span end that a sector with the same pop was read with.
localparam int TRAIN_POP_ROWS = 16;
localparam int TRAIN_POP_TAP_STEP = 0;
localparam int TRAIN_POP_NOISE_BITS = 128;

localparam real    TRAIN_SNR_DB = 24.0;
localparam longint TRAIN_GAP_BITS = 24_000;  // head travel while the bench waits
localparam int     TRAIN_WAIT_CYCLES = 80_000;

// Scale and bias of variance entry (x, m), x = 6 to 16 by row
localparam int TRAIN_SCALE_TABLE[11][16] = '{
    '{252, 245, 238, 232, 226, 221, 216, 211, 207, 203, 199, 195, 192, 189, 185, 182},
    '{178, 173, 168, 164, 160, 156, 153, 149, 146, 143, 141, 138, 136, 133, 131, 129},
    '{126, 122, 119, 116, 113, 110, 108, 106, 103, 101,  99,  98,  96,  94,  93,  91},
    '{ 89,  87,  84,  82,  80,  78,  76,  75,  73,  72,  70,  69,  68,  67,  66,  65},
    '{ 63,  61,  60,  58,  57,  55,  54,  53,  52,  51,  50,  49,  48,  47,  46,  46},
    '{ 45,  43,  42,  41,  40,  39,  38,  37,  37,  36,  35,  35,  34,  33,  33,  32},
    '{ 32,  31,  30,  29,  28,  28,  27,  26,  26,  25,  25,  24,  24,  24,  23,  23},
    '{ 22,  22,  21,  20,  20,  20,  19,  19,  18,  18,  18,  17,  17,  17,  16,  16},
    '{ 16,  15,  15,  14,  14,  14,  13,  13,  13,  13,  12,  12,  12,  12,  12,  11},
    '{ 11,  11,  11,  10,  10,  10,  10,   9,   9,   9,   9,   9,   8,   8,   8,   8},
    '{  8,   8,   7,   7,   7,   7,   7,   7,   6,   6,   6,   6,   6,   6,   6,   6}
};
localparam int TRAIN_BIAS_TABLE[11][16] = '{
    '{  0,   1,   1,   2,   2,   2,   3,   3,   3,   4,   4,   4,   5,   5,   5,   5},
    '{  6,   6,   7,   7,   8,   8,   8,   9,   9,   9,  10,  10,  10,  10,  11,  11},
    '{ 11,  12,  12,  13,  13,  13,  14,  14,  14,  15,  15,  15,  16,  16,  16,  17},
    '{ 17,  17,  18,  18,  19,  19,  19,  20,  20,  20,  21,  21,  21,  22,  22,  22},
    '{ 22,  23,  23,  24,  24,  25,  25,  25,  26,  26,  26,  27,  27,  27,  27,  28},
    '{ 28,  28,  29,  29,  30,  30,  30,  31,  31,  31,  32,  32,  32,  33,  33,  33},
    '{ 34,  34,  34,  35,  35,  36,  36,  36,  37,  37,  37,  38,  38,  38,  38,  39},
    '{ 39,  40,  40,  40,  41,  41,  42,  42,  42,  43,  43,  43,  43,  44,  44,  44},
    '{ 45,  45,  46,  46,  46,  47,  47,  47,  48,  48,  48,  49,  49,  49,  50,  50},
    '{ 50,  51,  51,  51,  52,  52,  53,  53,  53,  54,  54,  54,  55,  55,  55,  55},
    '{ 56,  56,  57,  57,  57,  58,  58,  59,  59,  59,  59,  60,  60,  60,  61,  61}
};

typedef logic [PATTERNS-1:0][31:0] train_set_t;
typedef int train_state_t[4*PATTERNS+1];

// =============================================================================
// Training passes at the detector
// =============================================================================

// One training pass as the detector read it, with the monitor's capture of
// its sample and LLR rows
class train_pass_record;
  int  g1;
  int  g2;
  int  erase_start;
  int  erase_len;
  int  tap_step;
  int  var_step;
  int  rows;
  int  rows_read;
  bit  loaded;
  byte samples[];
  bit  bits[];
endclass

train_pass_record train_log[$];
train_pass_record train_current;
longint           train_cycle;
bit               train_stopped;

// Working set as the bench expects it: the set last loaded, the first logged
// pass after that load, and the next logged pass to be matched to a sector
train_set_t       train_loaded;
int               train_from;
int               train_next;

// The rows of a pass have all been captured by the monitor at its o_done,
// since the last row arrives 255 cycles before it
function automatic void train_record_edge();
  if (train_current != null) begin
    train_cycle++;
    if (dut.u_det.i_train_load) train_current.loaded = 1'b1;
    if (dut.u_det.i_stop && dut.u_det.o_busy && !train_stopped) begin
      int rows = int'((train_cycle - 1) / TRAIN_ROW_BITS) + 1;
      train_stopped = 1'b1;
      if (rows < train_current.rows_read) train_current.rows_read = rows;
    end
    if (dut.u_det.o_done) begin
      int length = TRAIN_ROW_BITS * train_current.rows_read;
      train_current.samples = new[length];
      train_current.bits = new[length];
      for (int k = 0; k < length; k++) begin
        train_current.samples[k] = trainer_samples[k];
        train_current.bits[k] = trainer_bits[k];
      end
      train_log.push_back(train_current);
      train_current = null;
    end
  end

  if (dut.u_det.i_start && dut.u_det.i_cmd.train) begin
    det_cmd_t   command = dut.u_det.i_cmd;
    train_cfg_t cfg = dut.u_det.i_train_cfg;
    int         rows = int'(command.train_rows);

    train_current             = new();
    train_current.g1          = int'($signed(command.target.g1));
    train_current.g2          = int'($signed(command.target.g2));
    train_current.erase_start = int'(command.erasure.erase_start);
    train_current.erase_len   = int'(command.erasure.erase_len);
    train_current.tap_step    = int'(cfg.tap_step);
    train_current.var_step    = int'(cfg.var_step);
    train_current.rows        = (rows < 1) ? 1 : (rows > TRAIN_MAX_ROWS) ? TRAIN_MAX_ROWS : rows;
    train_current.rows_read   = train_current.rows;
    train_current.loaded      = 1'b0;
    train_cycle               = 0;
    train_stopped             = 1'b0;
  end
endfunction

always @(posedge clk) begin
  if (!tb.rst_n) train_current = null;
  else if (trainer_on) train_record_edge();
end

// =============================================================================
// Expected sets from the model trainer
// =============================================================================

function automatic train_state_t train_model_state();
  train_state_t state;
  for (int p = 0; p < PATTERNS; p++) begin
    for (int which = 0; which < 4; which++) state[4*p+which] = flw_dpi_train_state(which, p);
  end
  state[4*PATTERNS] = flw_dpi_train_pending();
  return state;
endfunction

// Model trainer loaded from a set and run over logged passes. A negative
// erase_start keeps each pass's own erasure span. Passes ended by a load
// made no updates and are left out.
function automatic train_set_t train_model_run(train_set_t loaded, int first, int count,
                                               int erase_start, int erase_len);
  train_set_t set;

  for (int p = 0; p < PATTERNS; p++) flw_dpi_train_set_active(p, int'(loaded[p]));
  flw_dpi_train_load();
  for (int i = first; i < first + count; i++) begin
    train_pass_record pass = train_log[i];
    if (pass.loaded) continue;
    for (int k = 0; k < pass.bits.size(); k++) begin
      flw_dpi_train_set_sample(k, int'(pass.samples[k]));
      flw_dpi_train_set_bit(k, int'(pass.bits[k]));
    end
    void'(flw_dpi_train_pass(pass.g1, pass.g2, (erase_start < 0) ? pass.erase_start : erase_start,
                             (erase_start < 0) ? pass.erase_len : erase_len, pass.tap_step,
                             pass.var_step, pass.rows, pass.rows_read));
  end
  for (int p = 0; p < PATTERNS; p++) set[p] = 32'(flw_dpi_train_word(p));
  return set;
endfunction

// Set that the model trains from `loaded` over `count` logged passes from
// `first`. The model has a single working set, which the trainer monitor
// uses too. It is therefore trained again afterwards over the bench's history
// since the last load, and must come out as the monitor left it.
task automatic train_model(train_set_t loaded, int first, int count, string name,
                           output train_set_t set, input int erase_start = -1,
                           input int erase_len = 0);
  train_state_t monitor_state;
  train_state_t replay_state;
  int           differ = 0;

  set = loaded;
  @(negedge clk);
  if (first < 0 || count < 1 || first + count > train_log.size()) begin
    fail($sformatf("%s: passes %0d to %0d asked of a log of %0d", name, first, first + count - 1,
                   train_log.size()));
    return;
  end
  for (int i = first; i < first + count; i++) begin
    if (train_log[i].loaded) fail($sformatf("%s: pass %0d was ended by a load", name, i));
  end

  monitor_state = train_model_state();
  set = train_model_run(loaded, first, count, erase_start, erase_len);
  void'(train_model_run(train_loaded, train_from, train_log.size() - train_from, -1, 0));
  if (monitor_state[4*PATTERNS] == 0) flw_dpi_train_taken();
  replay_state = train_model_state();
  foreach (replay_state[i]) differ += (replay_state[i] != monitor_state[i]);
  if (differ != 0) begin
    fail($sformatf("%s: %0d words of the model's working set differ from the monitor's after %0d passes since the last load",
                   name, differ, train_log.size() - train_from));
  end
endtask

// =============================================================================
// Trainer arithmetic
// =============================================================================

function automatic logic [31:0] train_ctrl(bit enable, int rows = TRAIN_ROWS,
                                           int tap_step = TRAIN_TAP_STEP,
                                           int var_step = TRAIN_VAR_STEP);
  return {8'h00, 8'(rows), 4'h0, 4'(var_step), 4'(tap_step), 3'b000, enable};
endfunction

function automatic int train_variance(int scale);
  longint square = longint'(scale) * longint'(scale);
  longint value;

  if (scale == 0) return 129_032;
  value = ((longint'(1) << 23) + square) / (2 * square);
  return (value > 129_032) ? 129_032 : int'(value);
endfunction

function automatic void train_lookup(int variance, output int scale, output int bias);
  int x = 16;

  if (variance < 64) begin
    scale = 255;
    bias  = 0;
    return;
  end
  while (((variance >> x) & 1) == 0) x--;
  scale = TRAIN_SCALE_TABLE[x-6][(variance>>(x-4))&15];
  bias  = TRAIN_BIAS_TABLE[x-6][(variance>>(x-4))&15];
endfunction

// The tables as the detector section defines them, against the transcription
function automatic void train_check_tables();
  for (int x = 6; x <= 16; x++) begin
    for (int m = 0; m < 16; m++) begin
      real centre = real'(longint'(1) << x) * (1.0 + (real'(m) + 0.5) / 16.0);
      int  scale = int'(2048.0 / $sqrt(centre));
      int  bias = int'(8.0 * $ln(centre / 64.0));

      if (scale > 255) scale = 255;
      if (scale != TRAIN_SCALE_TABLE[x-6][m] || bias != TRAIN_BIAS_TABLE[x-6][m]) begin
        fail($sformatf("training table entry (%0d, %0d): %0d and %0d, the formulas give %0d and %0d",
                       x, m, TRAIN_SCALE_TABLE[x-6][m], TRAIN_BIAS_TABLE[x-6][m], scale, bias));
      end
    end
  end
endfunction

function automatic int train_pass_cycles(int rows);
  return TRAIN_ROW_BITS * rows + TRAIN_END_CYCLES;
endfunction

// A set with scales near the reset value and biases off their table entries,
// so that sectors still decode at 24 dB and a pass changes every pattern
function automatic train_set_t train_random_set();
  train_set_t set;

  for (int p = 0; p < PATTERNS; p++) begin
    int scale = $urandom_range(80, 52);
    int table_scale;
    int table_bias;
    int bias;

    train_lookup(train_variance(scale), table_scale, table_bias);
    bias = table_bias + ($urandom_range(1) ? 1 : -1) * $urandom_range(3, 1);
    set[p] = {8'(bias), 8'(scale), 8'($urandom_range(40) - 20), 8'($urandom_range(48) - 24)};
  end
  return set;
endfunction

// =============================================================================
// Register steps
// =============================================================================

task automatic train_read_active(output train_set_t set);
  for (int p = 0; p < PATTERNS; p++) apb.read(REG_PRED_ACTIVE + 12'(4 * p), set[p]);
endtask

task automatic train_check_active(train_set_t expected_set, string name);
  train_set_t seen;
  int         wrong = 0;

  train_read_active(seen);
  for (int p = 0; p < PATTERNS; p++) begin
    if (seen[p] !== expected_set[p]) begin
      if (wrong < 4) begin
        fail($sformatf("%s: PRED_ACTIVE[%0d] %08h, expected %08h", name, p, seen[p],
                       expected_set[p]));
      end
      wrong++;
    end
  end
  if (wrong > 4) fail($sformatf("%s: %0d patterns differ in all", name, wrong));
endtask

task automatic train_counts(output int passes, output int skipped);
  logic [31:0] value;
  apb.read(REG_TRAIN_PASSES, value);
  passes = int'(value);
  apb.read(REG_TRAIN_SKIPPED, value);
  skipped = int'(value);
endtask

task automatic train_expect_counts(int passes, int skipped, string name);
  int seen_passes;
  int seen_skipped;

  train_counts(seen_passes, seen_skipped);
  if (seen_passes != passes || seen_skipped != skipped) begin
    fail($sformatf("%s: TRAIN_PASSES %0d TRAIN_SKIPPED %0d, expected %0d and %0d", name,
                   seen_passes, seen_skipped, passes, skipped));
  end
endtask

// Working set loaded from `set` now
function automatic void train_mark_load(train_set_t set);
  train_loaded = set;
  train_from   = train_log.size();
endfunction

// Enable written from 0 to 1, which loads the working set from the active set
task automatic train_enable(logic [31:0] ctrl);
  train_set_t active;

  apb.write(REG_TRAIN_CTRL, ctrl);
  train_read_active(active);
  train_mark_load(active);
endtask

// Shadow set and predictor bank switch with the gate low
task automatic train_switch(train_set_t set);
  logic [31:0] value;

  for (int p = 0; p < PATTERNS; p++) apb.write(REG_PRED_SHADOW + 12'(4 * p), set[p]);
  apb.write(REG_BANK_SWITCH, BANK_PRED);
  wait_cycles(4);
  apb.read(REG_BANK_SWITCH, value);
  if (value[2]) fail("predictor bank switch still pending with the gate low");
  train_check_active(set, "predictors after a switch with the gate low");
  apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_BANK));
  train_mark_load(set);
endtask

task automatic train_limits(logic [31:0] limits);
  apb.write(REG_LIMIT_SHADOW, limits);
  apb.write(REG_BANK_SWITCH, BANK_LIMIT);
  wait_cycles(4);
  check_register(REG_LIMIT_ACTIVE, limits, "LIMIT_ACTIVE after a switch with the gate low");
endtask

// =============================================================================
// Expected outcomes
// =============================================================================

// The logged pass of a sector against what the bench set up: its rows, steps
// and erasure span, and the written bits as its decoded bits. Returns its
// index in the log, or -1 when no pass is left to match.
function automatic int train_take_pass(flw_tb_sector sector, status_t word, string name,
                                       logic [31:0] ctrl = train_ctrl(1'b1));
  int               index = train_next;
  int               rows = int'(ctrl[23:16]);
  train_pass_record pass;

  if (index >= train_log.size()) begin
    fail($sformatf("%s: no training pass of the sector", name));
    return -1;
  end
  train_next++;
  pass = train_log[index];
  rows = (rows < 1) ? 1 : (rows > TRAIN_MAX_ROWS) ? TRAIN_MAX_ROWS : rows;
  if (pass.rows != rows || pass.tap_step != int'(ctrl[7:4]) || pass.var_step != int'(ctrl[11:8]))
  begin
    fail($sformatf("%s: pass of %0d rows with steps %0d and %0d, TRAIN_CTRL gives %0d, %0d and %0d",
                   name, pass.rows, pass.tap_step, pass.var_step, rows, ctrl[7:4], ctrl[11:8]));
  end
  if (pass.erase_len != int'(word.erase_len)
      || (pass.erase_len != 0 && pass.erase_start != int'(word.erase_start))) begin
    fail($sformatf("%s: pass with erasure span %0d+%0d, status word %0d+%0d", name,
                   pass.erase_start, pass.erase_len, word.erase_start, word.erase_len));
  end
  for (int k = 0; k < pass.bits.size(); k++) begin
    if (pass.bits[k] != sector.codeword[k][0]) begin
      fail($sformatf("%s: decoded bit %0d of the pass is %0d, written %0d", name, k, pass.bits[k],
                     sector.codeword[k][0]));
      break;
    end
  end
  return index;
endfunction

// Good delivery of a trained sector, and the index of its pass
function automatic int train_note_pass(flw_tb_sector sector, string name,
                                       logic [31:0] ctrl = train_ctrl(1'b1));
  status_t word = expect_good(sector, name);
  return train_take_pass(sector, word, name, ctrl);
endfunction

function automatic void train_expect_no_pass(string name);
  if (train_log.size() != train_next) begin
    fail($sformatf("%s: %0d training passes at the detector, expected none", name,
                   train_log.size() - train_next));
    train_next = train_log.size();
  end
endfunction

// A write-back of the model's set over the given passes, which must differ
// from the set loaded before them so that a lost write-back shows
task automatic train_expect_trained(train_set_t loaded, int first, int count, string name,
                                    output train_set_t trained);
  train_model(loaded, first, count, name, trained);
  if (trained === loaded) begin
    fail($sformatf("%s: the model's trained set equals the loaded set, so a lost write-back would pass",
                   name));
  end
  train_check_active(trained, name);
endtask

// No write-back, although the model's set over the given passes differs from
// the set that PRED_ACTIVE must keep
task automatic train_expect_kept(train_set_t kept, train_set_t loaded, int first, int count,
                                 string name);
  train_set_t written;

  train_check_active(kept, name);
  train_model(loaded, first, count, name, written);
  if (written === kept) begin
    fail($sformatf("%s: a write-back would give the kept set, so the check cannot fail", name));
  end
endtask

// A second model set that the trained one must differ from, to show what the
// written set tells apart
task automatic train_expect_apart(train_set_t trained, train_set_t loaded, int first, int count,
                                  string name, string what);
  train_set_t other;

  train_model(loaded, first, count, name, other);
  if (other === trained) fail($sformatf("%s: the trained set is also that of %s", name, what));
endtask

// =============================================================================
// Track and reads
// =============================================================================

task automatic train_setup(int zone, int sectors, logic [31:0] ctrl_extra = '0);
  real offset = (uniform() - 0.5) * 0.002;

  load_new_track(LOAD_LEAD_BITS + longint'(sectors) * (SECTOR_BITS + TRAIN_GAP_BITS));
  load_begin(zone, TRAIN_SNR_DB, offset);
  case_setup(zone, TRAIN_SNR_DB, offset, ctrl_extra);
  train_check_tables();
  train_mark_load({PATTERNS{PRED_RESET}});
  train_next = train_log.size();
endtask

function automatic flw_tb_sector train_place(longint gap_after = TRAIN_GAP_BITS,
                                             int lengths[$] = '{});
  return place_sector(lengths, TRAIN_SNR_DB, gap_after);
endfunction

// Overwrites most of a data field with random bits, so that no round converges
function automatic void train_spoil(flw_tb_sector sector);
  bits_t bits;
  for (int i = 0; i < 30_000; i++) bits.push_back(1'($urandom));
  media_overwrite(sector.track_start + HEADER_BITS + 1000, bits);
endfunction

task automatic train_read_alone(flw_tb_sector sector);
  flw_tb_sector alone[$] = '{sector};
  read_all(alone);
  wait_delivered(announced.size());
endtask

// Data bit of a sector under the head
task automatic train_wait_bit(flw_tb_sector sector, int data_bit);
  wait_read_position(real'(sector.track_start + HEADER_BITS + data_bit));
endtask

// Reads `first` and raises the gate over `held` right behind it. The gate is
// kept high past the postamble of `held` until `first` has been delivered,
// so that no sector boundary falls between the end of the training pass of
// `first` and the gate fall, which the caller places.
task automatic train_hold_pair(flw_tb_sector first, flw_tb_sector held);
  int waited = 0;

  start_track_read(first, media.read_offset);
  read_sector(first, first.lba);
  wait_field(real'(held.track_start));
  tb.frag_tag  <= held.tag;
  tb.frag_lba  <= held.lba;
  tb.frag_cont <= 1'b0;
  tb.frag_len  <= '0;
  tb.read_gate <= 1'b1;
  announced.push_back(held.tag);
  wait_head(real'(held.track_start + SECTOR_BITS) + BANK_TAIL_BITS);
  while (packet_of_tag(first.tag) == null && waited < TRAIN_WAIT_CYCLES) begin
    @(posedge clk);
    waited++;
  end
  if (packet_of_tag(first.tag) == null) fail($sformatf("tag %0d not delivered", first.tag));
endtask

// Delivery of the held sector after the gate fall, with its own write-back
task automatic train_close_pair();
  media.reading = 1'b0;
  wait_delivered(announced.size());
  wait_cycles(20);
endtask

// Drops the gate and returns the edge that first samples it low
task automatic train_drop_gate(output longint fall_time);
  @(negedge clk);
  tb.read_gate <= 1'b0;
  @(posedge clk);
  fall_time = $time;
endtask

// A pattern whose words differ between the given sets, -1 when there is none
function automatic int train_pick_pattern(train_set_t trained, train_set_t earlier,
                                          train_set_t later);
  int choices[$];
  for (int p = 0; p < PATTERNS; p++) begin
    if (trained[p] !== earlier[p] && trained[p] !== later[p]) choices.push_back(p);
  end
  return (choices.size() == 0) ? -1 : choices[$urandom_range(choices.size() - 1)];
endfunction

// =============================================================================
// Training enabled and disabled
// =============================================================================

// The enable written in mid-sector, cleared in mid-sector and in a training
// pass, set at the boundary after a pass that ended while it was clear and
// one cycle before it, and cleared at the boundary of a write-back and one
// cycle before it
task automatic test_train_enable();
  flw_tb_sector sectors[$];
  train_set_t   set;
  train_set_t   trained;
  longint       fall_time;
  int           seen;
  int           pass;
  logic [31:0]  value;
  int           waited;

  train_setup($urandom_range(2), 12);
  for (int i = 0; i < 12; i++) sectors.push_back(train_place((i % 2 == 0) ? 64 : TRAIN_GAP_BITS));
  check_register(REG_TRAIN_CTRL, TRAIN_CTRL_RESET, "TRAIN_CTRL after reset");
  train_check_active({PATTERNS{PRED_RESET}}, "PRED_ACTIVE after reset");

  // Disabled: no pass and no write-back
  set = train_random_set();
  train_switch(set);
  train_read_alone(sectors[0]);
  void'(expect_good(sectors[0], "sector read with training disabled"));
  train_expect_counts(0, 0, "training disabled");
  train_expect_no_pass("training disabled");
  train_check_active(set, "predictors with training disabled");

  // Enabled in mid-sector: the sector is trained from the active set
  fork
    train_read_alone(sectors[1]);
    begin
      train_wait_bit(sectors[1], 12_000);
      train_enable(train_ctrl(1'b1));
    end
  join
  pass = train_note_pass(sectors[1], "sector with the enable set in its data field");
  train_expect_counts(1, 0, "enable set in mid-sector");
  train_expect_trained(train_loaded, pass, 1, "write-back after the enable was set in mid-sector",
                       trained);

  // Cleared in mid-sector: neither trained nor skipped
  fork
    train_read_alone(sectors[2]);
    begin
      train_wait_bit(sectors[2], 12_000);
      apb.write(REG_TRAIN_CTRL, train_ctrl(1'b0));
    end
  join
  void'(expect_good(sectors[2], "sector with the enable cleared in its data field"));
  train_expect_counts(1, 0, "enable cleared in mid-sector");
  train_expect_no_pass("enable cleared in mid-sector");
  train_check_active(trained, "predictors after the enable was cleared in mid-sector");

  // Cleared in a long pass, which runs to its end without a write-back
  set = train_random_set();
  train_switch(set);
  train_enable(train_ctrl(1'b1, 40));
  fork
    train_read_alone(sectors[3]);
    begin
      int passes;
      int skipped;
      waited = 0;
      do begin
        train_counts(passes, skipped);
        waited++;
      end while (passes < 2 && waited < TRAIN_WAIT_CYCLES / 4);
      apb.write(REG_TRAIN_CTRL, train_ctrl(1'b0, 40));
      if (passes < 2) fail("no training pass began on the sector with 40 rows");
      if (packet_of_tag(sectors[3].tag) != null) begin
        fail("sector delivered before the end of its 40-row training pass");
      end
    end
  join
  pass = train_note_pass(sectors[3], "sector with the enable cleared in its training pass",
                         train_ctrl(1'b1, 40));
  train_expect_counts(2, 0, "enable cleared in a training pass");
  train_expect_kept(set, set, pass, 1, "predictors after a pass that ended with the enable clear");

  // A pass that ended while the enable was clear, then the enable set in the
  // boundary cycle and one cycle before it, which makes the boundary the load
  // cycle. Neither makes a write-back, and the load drops the updates.
  for (int offset = 0; offset <= 1; offset++) begin
    flw_tb_sector first = sectors[4+2*offset];
    flw_tb_sector held = sectors[5+2*offset];
    string        name = $sformatf("enable set %0d edges before the boundary", offset);
    int           passes;
    int           skipped;
    int           first_pass;

    set = train_random_set();
    train_switch(set);
    train_enable(train_ctrl(1'b1));
    train_counts(passes, skipped);
    fork
      train_hold_pair(first, held);
      begin
        int seen_passes;
        int seen_skipped;
        waited = 0;
        do begin
          train_counts(seen_passes, seen_skipped);
          waited++;
        end while (seen_passes <= passes && waited < TRAIN_WAIT_CYCLES / 4);
        apb.write(REG_TRAIN_CTRL, train_ctrl(1'b0));
      end
    join
    first_pass = train_note_pass(first, $sformatf("%s: sector whose pass ended with the enable clear",
                                                  name));
    gate_at_write(1'b0, offset, REG_TRAIN_CTRL, train_ctrl(1'b1), -1.0, seen, fall_time);
    if (seen != offset) fail($sformatf("%s: placed %0d edges before", name, seen));
    train_mark_load(set);
    train_expect_kept(set, set, first_pass, 1, $sformatf("%s: predictors after the boundary", name));
    train_close_pair();
    pass = train_note_pass(held, $sformatf("%s: held sector", name));
    train_expect_counts(passes + 2, skipped, name);
    train_expect_trained(set, pass, 1, $sformatf("%s: write-back of the held sector", name),
                         trained);
    if (pass == first_pass + 1) begin
      train_expect_apart(trained, set, first_pass, 2, $sformatf("%s: held sector", name),
                         "both passes, without the load");
    end
  end

  // Cleared at the boundary of a write-back (made) and one cycle before it
  // (dropped). The sector behind finishes with the enable clear.
  for (int offset = 0; offset <= 1; offset++) begin
    flw_tb_sector first = sectors[8+2*offset];
    flw_tb_sector held = sectors[9+2*offset];
    string        name = $sformatf("enable cleared %0d edges before the write-back boundary",
                                   offset);
    int           passes;
    int           skipped;

    set = train_random_set();
    train_switch(set);
    train_enable(train_ctrl(1'b1));
    train_counts(passes, skipped);
    train_hold_pair(first, held);
    pass = train_note_pass(first, $sformatf("%s: first sector", name));
    train_model(set, pass, 1, name, trained);
    if (trained === set) fail($sformatf("%s: the model's trained set equals the loaded set", name));
    train_check_active(set, $sformatf("%s: predictors before the boundary", name));
    gate_at_write(1'b0, offset, REG_TRAIN_CTRL, train_ctrl(1'b0), -1.0, seen, fall_time);
    if (seen != offset) fail($sformatf("%s: placed %0d edges before", name, seen));
    train_check_active((offset == 0) ? trained : set,
                       $sformatf("%s: predictors after the boundary", name));
    train_close_pair();
    void'(expect_good(held, $sformatf("%s: held sector", name)));
    train_expect_counts(passes + 1, skipped, name);
    train_expect_no_pass($sformatf("%s: held sector", name));
    train_check_active((offset == 0) ? trained : set,
                       $sformatf("%s: predictors after the held sector", name));
  end
  check_delivery_order();
  apb.read(REG_IRQ_STATUS, value);
  if (value[IRQ_BANK]) fail("IRQ.BANK set by a write-back");
endtask

// =============================================================================
// Bank switch at a write-back
// =============================================================================

// A predictor switch pending at the boundary of a write-back, and one written
// in the boundary cycle, which waits for the next boundary
task automatic test_train_bank();
  flw_tb_sector sectors[$];
  train_set_t   set;
  train_set_t   shadow;
  logic [31:0]  value;
  longint       fall_time;
  longint       copy_time;
  int           seen;

  train_setup($urandom_range(2), 4);
  for (int i = 0; i < 4; i++) sectors.push_back(train_place((i % 2 == 0) ? 64 : TRAIN_GAP_BITS));
  apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_BANK));
  train_enable(train_ctrl(1'b1));

  for (int offset = -1; offset <= 0; offset++) begin
    flw_tb_sector first = sectors[2+2*offset];
    flw_tb_sector held = sectors[3+2*offset];
    string        name = (offset < 0) ? "switch pending at the write-back boundary"
                                      : "switch written in the write-back boundary cycle";
    int           passes;
    int           skipped;
    int           pattern;
    int           first_pass;
    int           pass;
    train_set_t   trained;
    train_set_t   held_set;
    logic [31:0]  meeting;

    set = train_random_set();
    shadow = train_random_set();
    train_switch(set);
    train_counts(passes, skipped);
    wait_cycles(2);
    if (tb.irq !== 1'b0) fail($sformatf("%s: o_irq high before the switch", name));

    train_hold_pair(first, held);
    first_pass = train_note_pass(first, $sformatf("%s: first sector", name));
    train_model(set, first_pass, 1, name, trained);
    pattern = train_pick_pattern(trained, set, shadow);
    if (pattern < 0) begin
      fail($sformatf("%s: no pattern whose trained word differs from both sets", name));
      pattern = 0;
    end
    for (int p = 0; p < PATTERNS; p++) apb.write(REG_PRED_SHADOW + 12'(4 * p), shadow[p]);
    train_check_active(set, $sformatf("%s: predictors before the boundary", name));

    if (offset < 0) begin
      apb.write(REG_BANK_SWITCH, BANK_PRED);
      apb.read(REG_BANK_SWITCH, value);
      if (value[3:0] != BANK_PRED[3:0]) fail($sformatf("%s: BANK_SWITCH %08h", name, value));
      fork
        train_drop_gate(fall_time);
        watch_bank_copy(400, copy_time);
      join
      if (copy_time != fall_time) begin
        fail($sformatf("%s: bank copied at edge %s from the gate fall, expected at the fall",
                       name, edge_text(copy_time, fall_time)));
      end
    end else begin
      fork
        begin
          gate_at_write(1'b0, 0, REG_BANK_SWITCH, BANK_PRED, -1.0, seen, fall_time);
          apb.read(REG_PRED_ACTIVE + 12'(4 * pattern), meeting);
        end
        watch_bank_copy(400, copy_time);
      join
      if (seen != 0) fail($sformatf("%s: placed %0d edges from the gate fall", name, seen));
      if (copy_time != fall_time + CLOCK_PERIOD) begin
        fail($sformatf("%s: bank copied at edge %s from the gate fall, expected 1", name,
                       edge_text(copy_time, fall_time)));
      end
      if (meeting !== trained[pattern]) begin
        fail($sformatf("%s: PRED_ACTIVE[%0d] set up in the switch's boundary cycle %08h, the write-back gives %08h",
                       name, pattern, meeting, trained[pattern]));
      end
    end
    train_mark_load(shadow);
    if (shadow === trained) fail($sformatf("%s: the shadow set equals the trained set", name));
    train_check_active(shadow, $sformatf("%s: predictors after the switch", name));
    check_register(REG_BANK_SWITCH, 32'h0, $sformatf("%s: BANK_SWITCH after the switch", name));
    for (int p = 0; p < PATTERNS; p++) begin
      check_register(REG_PRED_SHADOW + 12'(4 * p), shadow[p],
                     $sformatf("%s: PRED_SHADOW[%0d]", name, p));
    end
    apb.read(REG_IRQ_STATUS, value);
    if (!value[IRQ_BANK]) fail($sformatf("%s: IRQ_STATUS %08h without BANK", name, value));
    apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_BANK));

    // The held sector is trained from the copied set
    train_close_pair();
    pass = train_note_pass(held, $sformatf("%s: held sector", name));
    train_expect_counts(passes + 2, skipped, name);
    train_expect_trained(shadow, pass, 1, $sformatf("%s: write-back of the held sector", name),
                         held_set);
    if (pass == first_pass + 1) begin
      train_expect_apart(held_set, set, first_pass, 2, $sformatf("%s: held sector", name),
                         "both passes from the set before the switch");
    end
    check_irq_status('0, 32'(1 << IRQ_BANK), $sformatf("%s: after the held sector", name));
  end
  check_delivery_order();
endtask

// =============================================================================
// APB read at a write-back
// =============================================================================

// A read of one active predictor whose setup phase lies from one cycle
// before the boundary of a write-back to two cycles after it
task automatic test_train_read();
  int           offsets[5] = '{1, 0, -1, -2, -3};
  flw_tb_sector sectors[$];

  train_setup($urandom_range(2), 2 * $size(offsets));
  for (int i = 0; i < 2 * $size(offsets); i++) begin
    sectors.push_back(train_place((i % 2 == 0) ? 64 : TRAIN_GAP_BITS));
  end
  train_enable(train_ctrl(1'b1));

  foreach (offsets[i]) begin
    flw_tb_sector first = sectors[2*i];
    flw_tb_sector held = sectors[2*i+1];
    int           setup_cycle = -offsets[i] - 1;  // from the boundary cycle
    string        name = $sformatf("read set up %0d cycles after the write-back boundary",
                                   setup_cycle);
    int           pattern;
    int           first_pass;
    int           pass;
    train_set_t   set = train_random_set();
    train_set_t   trained;
    train_set_t   held_set;
    logic [31:0]  value;
    longint       fall_time;
    int           seen;

    train_switch(set);
    train_hold_pair(first, held);
    first_pass = train_note_pass(first, $sformatf("%s: first sector", name));
    train_model(set, first_pass, 1, name, trained);
    pattern = train_pick_pattern(trained, set, set);
    if (pattern < 0) begin
      fail($sformatf("%s: the model's trained set equals the loaded set", name));
      pattern = 0;
    end
    train_check_active(set, $sformatf("%s: predictors before the boundary", name));
    gate_at_access(1'b0, offsets[i], 1'b0, REG_PRED_ACTIVE + 12'(4 * pattern), '0, -1.0, seen,
                   fall_time, value);
    if (seen != offsets[i]) fail($sformatf("%s: placed at offset %0d", name, seen));
    $display("%s: PRED_ACTIVE[%0d] %08h, before %08h, trained %08h", name, pattern, value,
             set[pattern], trained[pattern]);
    if (value !== ((setup_cycle <= 0) ? set[pattern] : trained[pattern])) begin
      fail($sformatf("%s: PRED_ACTIVE[%0d] %08h, expected the %s value", name, pattern, value,
                     (setup_cycle <= 0) ? "earlier" : "trained"));
    end
    train_check_active(trained, $sformatf("%s: predictors after the boundary", name));

    // The held sector goes on training the same working set
    train_close_pair();
    pass = train_note_pass(held, $sformatf("%s: held sector", name));
    if (pass == first_pass + 1) begin
      train_model(set, first_pass, 2, name, held_set);
      if (held_set === trained) begin
        fail($sformatf("%s: the held sector's pass leaves the trained set unchanged", name));
      end
      train_check_active(held_set, $sformatf("%s: write-back of the held sector", name));
    end else begin
      fail($sformatf("%s: the held sector's pass does not follow the first one", name));
    end
  end
  train_expect_counts(2 * $size(offsets), 0, "read at the write-back");
  check_delivery_order();
endtask

// =============================================================================
// Sectors that are not trained on
// =============================================================================

typedef struct {
  longint cycle;
  bit     skip;
} train_event_t;

train_event_t train_events[$];
bit           train_polling;

// Polls the two counters and records each change with its cycle
task automatic train_poll();
  int passes_before;
  int skipped_before;

  train_events.delete();
  train_counts(passes_before, skipped_before);
  while (train_polling) begin
    int passes;
    int skipped;

    train_counts(passes, skipped);
    for (int i = skipped_before; i < skipped; i++) train_events.push_back('{sink.cycle, 1'b1});
    for (int i = passes_before; i < passes; i++) train_events.push_back('{sink.cycle, 1'b0});
    passes_before  = passes;
    skipped_before = skipped;
  end
endtask

function automatic string train_event_text();
  string text = "";
  foreach (train_events[i]) begin
    text = {text, $sformatf(" %s@%0d", train_events[i].skip ? "skip" : "pass",
                            train_events[i].cycle)};
  end
  return (text == "") ? " none" : text;
endfunction

// Kinds of the events in order, p for a pass and s for a skip
function automatic string train_kinds();
  string text = "";
  foreach (train_events[i]) text = {text, train_events[i].skip ? "s" : "p"};
  return text;
endfunction

// Four sectors back to back at zone 7. The first one cannot converge and
// holds the decoder for `iterations` iterations after its single pass, while
// the second and third end their passes and wait for the decoder with their
// sample arrays, and the fourth is captured into the last free array. With 26
// iterations the second sector's round ends in that capture, before the
// release row, and with 34 the second sector is released at the release row.
task automatic train_pressure(int iterations, string name, output flw_tb_sector sectors[$]);
  logic [31:0] limits = {9'h0, 7'(iterations), 2'h0, 6'(iterations), 4'h0, 4'd1};
  longint      capture_start;
  longint      capture_end;
  bit          read_done = 1'b0;

  sectors.delete();
  for (int i = 0; i < 4; i++) sectors.push_back(train_place((i == 3) ? TRAIN_GAP_BITS : 64));
  train_spoil(sectors[0]);
  train_switch(train_random_set());
  train_limits(limits);
  apb.write(REG_STAT_CLEAR, 32'h1);
  train_polling = 1'b1;
  fork
    begin
      start_track_read(sectors[0], media.read_offset);
      foreach (sectors[i]) begin
        read_sector(sectors[i], sectors[i].lba);
        if (i == 2) capture_start = sink.cycle;
      end
      capture_end = sink.cycle;
      media.reading = 1'b0;
      read_done = 1'b1;
    end
    begin
      // Reset limits from the second sector on
      train_wait_bit(sectors[0], 4000);
      apb.write(REG_LIMIT_SHADOW, LIMIT_RESET);
      apb.write(REG_BANK_SWITCH, BANK_LIMIT);
      train_wait_bit(sectors[1], 1000);
      check_register(REG_LIMIT_ACTIVE, LIMIT_RESET, $sformatf("%s: LIMIT_ACTIVE", name));
      train_poll();
    end
    begin
      wait (read_done);
      wait_delivered(announced.size());
      wait_cycles(20);
      train_polling = 1'b0;
    end
  join
  $display("%s: fourth sector read from cycle %0d to %0d, events%s", name, capture_start,
           capture_end, train_event_text());
  foreach (sectors[i]) begin
    flw_tb_read_packet packet = packet_of_tag(sectors[i].tag);
    if (packet != null) begin
      $display("%s: sector %0d tag %0d delivered in cycle %0d: %s", name, i, sectors[i].tag,
               packet.last_cycle, status_text(status_t'(packet.status)));
    end
  end
  void'(check_word(sectors[0].tag, $sformatf("%s: sector that cannot converge", name), '0,
                   FLAG_ALL & ~FLAG_FORCED));
endtask

// A failed sector, a sector with zero syndrome and a wrong LBA, a sector
// whose only pass used up the pass limit, one that finishes under the
// pressure condition and one released by force
task automatic test_train_skip();
  flw_tb_sector sectors[$];
  flw_tb_sector pressure[$];
  status_t      word;
  train_set_t   set = train_random_set();
  train_set_t   trained;
  string        kinds;
  int           pass;
  int           stopped = 0;

  train_setup(7, 12);
  for (int i = 0; i < 3; i++) sectors.push_back(train_place());
  train_spoil(sectors[0]);
  train_switch(set);
  train_enable(train_ctrl(1'b1));

  // Failed: neither trained nor skipped
  train_read_alone(sectors[0]);
  word = check_word(sectors[0].tag, "sector that cannot converge", '0);
  if (word.syndrome_zero || word.result != RESULT_FAILED) fail("spoiled sector not failed");
  train_expect_counts(0, 0, "failed sector");
  train_expect_no_pass("failed sector");
  train_check_active(set, "predictors after a failed sector");

  // Zero syndrome with the CRC failed on a wrong LBA. The round ends with
  // zero syndrome before the CRC is checked, so the sector is trained on.
  start_track_read(sectors[1], media.read_offset);
  read_sector(sectors[1], sectors[1].lba ^ 48'h1);
  media.reading = 1'b0;
  wait_delivered(announced.size());
  word = check_word(sectors[1].tag, "sector read with a wrong LBA", '0);
  if (!word.syndrome_zero || word.crc_ok || word.result != RESULT_FAILED) begin
    fail("sector with a wrong LBA not failed with syndrome_zero");
  end
  pass = train_take_pass(sectors[1], word, "sector read with a wrong LBA");
  train_expect_counts(1, 0, "sector with zero syndrome and a wrong LBA");
  train_expect_trained(train_loaded, pass, 1, "write-back after a sector with a wrong LBA",
                       trained);

  // Pass limit of one: the sample array is gone when the round converges
  set = train_random_set();
  train_switch(set);
  train_limits({9'h0, 7'd30, 2'h0, 6'd10, 4'h0, 4'd1});
  train_read_alone(sectors[2]);
  void'(expect_good(sectors[2], "sector with a pass limit of one"));
  train_limits(LIMIT_RESET);
  train_expect_counts(1, 1, "pass limit of one");
  train_expect_no_pass("pass limit of one");
  train_check_active(set, "predictors after a sector with a pass limit of one");

  // Under the pressure condition: the second sector skipped, and the third
  // and fourth trained on, each pass up to its stop if pressure stops it
  train_pressure(26, "pressure", pressure);
  word = check_word(pressure[1].tag, "pressure: sector finished in the capture", '0, FLAG_ALL,
                    pressure[1]);
  if (word.forced || !word.syndrome_zero) fail("pressure: second sector not converged unforced");
  pass = train_note_pass(pressure[2], "pressure: sector 2");
  void'(train_note_pass(pressure[3], "pressure: sector 3"));
  if (train_kinds() != "spp") begin
    fail($sformatf("pressure: events%s, expected a skip and two passes", train_event_text()));
  end
  train_expect_counts(2, 1, "pressure");
  train_expect_no_pass("pressure");
  for (int i = pass; i >= 0 && i < pass + 2 && i < train_log.size(); i++) begin
    if (train_log[i].rows_read < train_log[i].rows) stopped++;
  end
  $display("pressure: %0d of the two passes stopped", stopped);
  train_expect_trained(train_loaded, pass, 2, "pressure: predictors", trained);

  // Released by force in its wait for the decoder, so skipped when its single
  // iteration converges. The third sector then finds the fourth waiting for
  // an LLR array or in its pass and is skipped, and the fourth is trained on.
  train_pressure(34, "forced", pressure);
  word = check_word(pressure[1].tag, "forced: sector released in its wait for the decoder",
                    FLAG_FORCED, FLAG_FORCED);
  void'(expect_good(pressure[2], "forced: third sector"));
  pass = train_note_pass(pressure[3], "forced: fourth sector");
  kinds = word.syndrome_zero ? "ssp" : "sp";
  if (train_kinds() != kinds) begin
    fail($sformatf("forced: events%s, expected %s for syndrome_zero %0d of the forced sector",
                   train_event_text(), kinds, word.syndrome_zero));
  end
  train_expect_counts(1, kinds.len() - 1, "forced");
  train_expect_no_pass("forced");
  train_expect_trained(train_loaded, pass, 1, "forced: predictors", trained);
  check_delivery_order();
endtask

// =============================================================================
// Erasure span and servo wedge in a trained sector
// =============================================================================

// Two sectors with the same pop, a sector split by a wedge and a plain sector,
// each trained from the same set. The model's pass over a pop sector without
// its span must give another set than the pass with it. The second pop sector
// has random bits written over the span end of the first, and the model's
// pass that also trains the four bits after its span must give another set.
task automatic test_train_erasure();
  flw_tb_sector sectors[$];
  train_set_t   set = train_random_set();
  int           pop_bit = $urandom_range(1400, 900);
  real          decay = 300.0 + real'($urandom_range(100));
  real          amplitude = ($urandom_range(1) ? 1.0 : -1.0) * (4.0 + uniform());
  int           length = 8 * $urandom_range(200, 60);
  int           first_end = -1;
  string        names[4] = '{"sector with a TA pop", "sector with a TA pop and noise after its span",
                             "split sector", "plain sector"};
  logic [31:0]  ctrl = train_ctrl(1'b1, TRAIN_POP_ROWS, TRAIN_POP_TAP_STEP, TRAIN_VAR_STEP);

  train_setup($urandom_range(5), 5, CTRL_TA_EN);
  sectors.push_back(train_place());
  sectors.push_back(train_place());
  sectors.push_back(train_place(TRAIN_GAP_BITS, '{length}));
  sectors.push_back(train_place());
  for (int i = 0; i < 2; i++) begin
    media.add_ta(real'(sectors[i].track_start + HEADER_BITS + pop_bit), amplitude, decay);
  end
  $display("pops at data bit %0d, amplitude %0.2f, decay %0.0f bits; first fragment of %0d bits",
           pop_bit, amplitude, decay, length);
  train_enable(ctrl);

  foreach (sectors[i]) begin
    status_t    word;
    train_set_t trained;
    train_set_t whole;
    train_set_t after_span;
    int         pass;
    int         start;
    int         span;
    int         whole_apart;
    int         after_apart;

    // Random bits around the first span's end, which the decoder corrects
    if (i == 1 && first_end > 0) begin
      bits_t bits;
      for (int b = 0; b < TRAIN_POP_NOISE_BITS; b++) bits.push_back(1'($urandom));
      media_overwrite(sectors[1].track_start + HEADER_BITS + first_end - TRAIN_POP_NOISE_BITS / 2,
                      bits);
    end

    train_switch(set);
    train_read_alone(sectors[i]);
    word = expect_good(sectors[i], names[i]);
    pass = train_take_pass(sectors[i], word, names[i], ctrl);
    train_expect_counts(i + 1, 0, names[i]);
    if (pass < 0) continue;
    train_expect_trained(set, pass, 1, $sformatf("%s: write-back", names[i]), trained);
    if (i == 2 && !word.split) fail("split sector lacks split");
    if (i >= 2) continue;

    start = int'(word.erase_start);
    span  = int'(word.erase_len);
    if (!word.ta || span < 8) begin
      fail($sformatf("%s: no erasure span", names[i]));
      continue;
    end
    if (i == 0) first_end = start + span;
    if (start > pop_bit || start + span < pop_bit + int'(decay)) begin
      fail($sformatf("%s: erasure span %0d+%0d does not cover the pop at %0d to %0d", names[i],
                     start, span, pop_bit, pop_bit + int'(decay)));
    end
    if (start + span + 4 >= TRAIN_ROW_BITS * TRAIN_POP_ROWS) begin
      fail($sformatf("%s: erasure span reaches past the trained rows", names[i]));
    end

    // The span (start, span - 4) leaves out the span's bits and trains the
    // four bits after it, which the rule skips for want of predecessors
    train_model(set, pass, 1, names[i], whole, 0, 0);
    train_model(set, pass, 1, names[i], after_span, start, span - 4);
    whole_apart = train_count_apart(trained, whole);
    after_apart = train_count_apart(trained, after_span);
    $display("%s: erasure span %0d+%0d, %0d patterns differ without the span and %0d with the four bits after it",
             names[i], start, span, whole_apart, after_apart);
    if (whole_apart == 0) fail($sformatf("%s: the model trains the same set without the span", names[i]));
    if (i == 1 && after_apart == 0) begin
      fail($sformatf("%s: the model trains the same set with the four bits after the span",
                     names[i]));
    end
  end
  check_delivery_order();
endtask

function automatic int train_count_apart(train_set_t one, train_set_t other);
  int count = 0;
  for (int p = 0; p < PATTERNS; p++) count += (one[p] !== other[p]);
  return count;
endfunction

// =============================================================================
// Reset in a training pass
// =============================================================================

// Registers at their reset values after a reset, read in its first cycle
task automatic train_after_reset(string name, logic [31:0] ctrl = TRAIN_CTRL_RESET);
  check_register(REG_TRAIN_CTRL, ctrl, $sformatf("%s: TRAIN_CTRL", name));
  train_expect_counts(0, 0, name);
  train_check_active({PATTERNS{PRED_RESET}}, $sformatf("%s: PRED_ACTIVE", name));
  check_register(REG_BANK_SWITCH, 32'h0, $sformatf("%s: BANK_SWITCH", name));
  check_irq_status('0, '1, name);
endtask

// Ends a reset, with an APB access whose setup phase the edge that ends it
// samples, and checks that the access phase completes in the next cycle
task automatic train_end_reset(bit write, logic [11:0] address, logic [31:0] data,
                               output logic [31:0] rdata);
  longint start_time;
  bit     slverr;

  @(negedge clk);
  tb.rst_n <= 1'b1;
  start_time = $time;
  apb.access(write, address, data, write ? 4'hF : 4'h0, rdata, slverr);
  if (slverr) fail($sformatf("PSLVERR on %03h in the first cycle after reset", address));
  if ($time - start_time != CLOCK_PERIOD + CLOCK_PERIOD / 2) begin
    fail("APB setup phase at the edge that ends reset not completed one cycle later");
  end
endtask

// A reset in a long training pass, then a reset with a write-back due. After
// each the working set must hold the reset predictors, which the next
// write-back shows.
task automatic test_train_reset();
  flw_tb_sector sectors[$];
  train_set_t   set;
  train_set_t   trained;
  train_set_t   reset_set = {PATTERNS{PRED_RESET}};
  logic [31:0]  value;
  int           zone = $urandom_range(2);
  int           delivered;
  int           passes;
  int           skipped;
  int           pass;
  int           waited = 0;
  int           reset_after = $urandom_range(30_000, 300);

  train_setup(zone, 6);
  for (int i = 0; i < 6; i++) sectors.push_back(train_place((i == 2) ? 64 : TRAIN_GAP_BITS));
  sink.ready_percent = 100;

  // Reset in a pass of 144 rows
  set = train_random_set();
  train_switch(set);
  train_enable(train_ctrl(1'b1, TRAIN_MAX_ROWS));
  start_track_read(sectors[0], media.read_offset);
  read_sector(sectors[0], sectors[0].lba);
  media.reading = 1'b0;
  do begin
    train_counts(passes, skipped);
    waited++;
  end while (passes == 0 && waited < TRAIN_WAIT_CYCLES / 4);
  if (passes == 0) fail("no training pass began");
  wait_cycles(reset_after);
  if (packet_of_tag(sectors[0].tag) != null) fail("sector delivered inside its training pass");
  tb.rst_n <= 1'b0;
  wait_cycles($urandom_range(40, 3));
  delivered = keep_delivered();
  $display("reset %0d cycles into a training pass of %0d cycles", reset_after,
           train_pass_cycles(TRAIN_MAX_ROWS));
  train_expect_no_pass("reset in a training pass");
  train_end_reset(1'b0, REG_TRAIN_CTRL, '0, value);
  if (value != TRAIN_CTRL_RESET) fail($sformatf("TRAIN_CTRL %08h in the first cycle after reset", value));
  train_after_reset("reset in a training pass");
  train_mark_load(reset_set);

  case_setup(zone, TRAIN_SNR_DB, media.read_offset);
  train_enable(train_ctrl(1'b1));
  train_read_alone(sectors[1]);
  pass = train_note_pass(sectors[1], "sector after the reset in a training pass");
  train_expect_counts(1, 0, "sector after the reset in a training pass");
  train_expect_trained(reset_set, pass, 1, "write-back after the reset in a training pass",
                       trained);
  train_expect_apart(trained, set, pass, 1, "write-back after the reset in a training pass",
                     "the set before the reset");

  // Reset with a write-back due, ended with the enable written in the first
  // cycle after it. The held sector is dropped by the reset.
  set = train_random_set();
  train_switch(set);
  train_hold_pair(sectors[2], sectors[3]);
  pass = train_note_pass(sectors[2], "sector whose write-back was due at the reset");
  train_check_active(set, "predictors with the write-back due");
  tb.rst_n     <= 1'b0;
  tb.read_gate <= 1'b0;
  media.reading = 1'b0;
  wait_cycles($urandom_range(40, 3));
  delivered = keep_delivered();
  train_end_reset(1'b1, REG_TRAIN_CTRL, train_ctrl(1'b1), value);
  train_after_reset("reset with a write-back due", train_ctrl(1'b1));
  train_mark_load(reset_set);
  train_next = train_log.size();
  train_expect_kept(reset_set, set, pass, 1, "reset with a write-back due");

  case_setup(zone, TRAIN_SNR_DB, media.read_offset);
  train_read_alone(sectors[4]);
  pass = train_note_pass(sectors[4], "sector after the reset with a write-back due");
  train_read_alone(sectors[5]);
  void'(train_note_pass(sectors[5], "second sector after the reset with a write-back due"));
  train_expect_counts(2, 0, "sectors after the reset with a write-back due");
  train_expect_trained(reset_set, pass, 2, "write-back after the reset with a write-back due",
                       trained);
  train_expect_apart(trained, set, pass, 2, "write-back after the reset with a write-back due",
                     "the set before the reset");
  check_delivery_order();
endtask

// =============================================================================
// Back-to-back load with training
// =============================================================================

// The same back-to-back sectors read twice at zone 7, with training disabled
// and then enabled at the register's step sizes. Each sector's delay is the
// cycles from the end of its data field to the last beat of its packet.
task automatic test_train_load();
  int           count = plusarg_int("sectors", 20);
  real          snr = plusarg_real("snr", OPERATING_SNR_DB);
  int           allowed = (count + 99) / 100;
  int           order[$];
  longint       delay[2][$];
  real          mean[2];
  longint       most = 0;
  int           train_share[2];
  logic [31:0]  ctrl;
  int           rows;

  load_new_track(LOAD_LEAD_BITS + longint'(count + 2) * (SECTOR_BITS + LOAD_GAP_BITS));
  load_begin(7, snr, (uniform() - 0.5) * 0.004);
  set_zone(7, PRECOMP_RESET);
  sink.ready_percent = 80;
  for (int i = 0; i < count; i++) begin
    void'(place_sector('{}, snr, LOAD_GAP_BITS));
    order.push_back(i);
  end
  apb.read(REG_TRAIN_CTRL, ctrl);
  rows = (ctrl[23:16] == 0) ? 1 : (ctrl[23:16] > TRAIN_MAX_ROWS) ? TRAIN_MAX_ROWS : int'(ctrl[23:16]);

  for (int leg = 0; leg < 2; leg++) begin
    string        name = leg ? "load with training" : "load without training";
    load_counts_t counts;
    longint       data_end[$];
    logic [31:0]  value;
    int           passes;
    int           skipped;
    int           candidates = 0;
    int           failed;

    if (leg == 1) apb.write(REG_TRAIN_CTRL, ctrl | 32'h1);
    sink.packets.delete();
    open_statistics();
    fork
      load_read();
      foreach (load_sectors[i]) begin
        wait_head(real'(load_sectors[i].track_start + HEADER_BITS + N_BITS));
        data_end.push_back(sink.cycle);
      end
    join
    wait_load_packets(count);
    check_load_packets(order, name, counts);
    report_counts(name, counts);
    train_check_statistics(name, counts, rows);

    foreach (sink.packets[i]) begin
      status_t word = status_t'(sink.packets[i].status);
      if (i < data_end.size()) delay[leg].push_back(sink.packets[i].last_cycle - data_end[i]);
      candidates += word.syndrome_zero;
      if ((word.result == RESULT_CLEAN || word.result == RESULT_CORRECTED) && word.cycle_slip) begin
        fail($sformatf("%s: packet %0d reported good with cycle_slip", name, i));
      end
    end
    train_counts(passes, skipped);
    train_share[leg] = passes;
    mean[leg] = 0.0;
    foreach (delay[leg][i]) mean[leg] += real'(delay[leg][i]) / real'(delay[leg].size());
    $display("%s: %0d training passes and %0d skipped of %0d delivered, %0d with syndrome_zero, mean delay %0.0f cycles",
             name, passes, skipped, counts.delivered, candidates, mean[leg]);
    if (leg == 0 && passes + skipped != 0) fail($sformatf("%s: training counted", name));
    if (leg == 1 && passes + skipped != candidates) begin
      fail($sformatf("%s: %0d passes and %0d skipped for %0d sectors with syndrome_zero", name,
                     passes, skipped, candidates));
    end
    failed = counts.failed + counts.no_data;
    if (counts.lost_before + counts.overrun + counts.truncated != 0) begin
      fail($sformatf("%s: sectors dropped, lost_before %0d overrun %0d truncated %0d", name,
                     counts.lost_before, counts.overrun, counts.truncated));
    end
    if (failed > allowed) begin
      fail($sformatf("%s: %0d of %0d sectors failed, more than the %0d the 1e-2 point allows",
                     name, failed, count, allowed));
    end
    if (counts.itr_error != 0) fail($sformatf("%s: interpolator count or range error", name));
  end

  foreach (delay[1][i]) begin
    if (i < delay[0].size() && delay[1][i] - delay[0][i] > most) most = delay[1][i] - delay[0][i];
  end
  $display("load with training: %0.1f%% of %0d sectors trained on, delay added %0.0f cycles on average and %0d at most, a pass of %0d rows lasting %0d cycles",
           100.0 * real'(train_share[1]) / real'(count), count, mean[1] - mean[0], most, rows,
           train_pass_cycles(rows));

  // Each sector waits for at most one pass of its own or of an older sector;
  // the iterations of the two reads differ, by one iteration on average at most
  if (mean[1] - mean[0] > real'(train_pass_cycles(rows) + ITERATION_CYCLES)) begin
    fail($sformatf("load with training: mean delay added %0.0f cycles, beyond a pass of %0d",
                   mean[1] - mean[0], train_pass_cycles(rows)));
  end
  apb.write(REG_TRAIN_CTRL, ctrl);
endtask

// Counters against the packets, as check_statistics does, with the busy
// cycles of the training passes in DET_BUSY
task automatic train_check_statistics(string name, load_counts_t counts, int rows);
  logic [31:0] cycles;
  logic [31:0] det_busy;
  logic [31:0] value;
  int          passes;
  int          skipped;
  longint      low;
  longint      high;

  apb.write(FLW_STAT_CTRL, 32'h0);
  apb.read(FLW_CYCLES, cycles);
  apb.read(FLW_DET_BUSY, det_busy);
  train_counts(passes, skipped);
  $display("%s: detector occupancy %0.1f%% (%0d of %0d cycles)", name,
           100.0 * real'(det_busy) / real'(cycles), det_busy, cycles);

  // A training pass stopped by pressure reads at least one row
  low = longint'(PASS_CYCLES) * (counts.passes - counts.forced)
      + longint'(train_pass_cycles(1)) * passes;
  high = longint'(PASS_CYCLES) * counts.passes + longint'(train_pass_cycles(rows)) * passes;
  if (longint'(det_busy) < low || longint'(det_busy) > high) begin
    fail($sformatf("%s: DET_BUSY %0d outside %0d to %0d for %0d passes and %0d training passes",
                   name, det_busy, low, high, counts.passes, passes));
  end
  apb.read(FLW_CNT_CLEAN, value);
  if (value != counts.clean) fail($sformatf("%s: CNT_CLEAN %0d for %0d", name, value, counts.clean));
  apb.read(FLW_CNT_CORRECTED, value);
  if (value != counts.corrected)
    fail($sformatf("%s: CNT_CORRECTED %0d for %0d", name, value, counts.corrected));
  apb.read(FLW_CNT_FAILED, value);
  if (value != counts.failed) fail($sformatf("%s: CNT_FAILED %0d for %0d", name, value, counts.failed));
  apb.read(FLW_CNT_FORCED, value);
  if (value != counts.forced) fail($sformatf("%s: CNT_FORCED %0d for %0d", name, value, counts.forced));
  apb.read(FLW_ITER_TOTAL, value);
  if (value != counts.iterations)
    fail($sformatf("%s: ITER_TOTAL %0d for %0d", name, value, counts.iterations));
  apb.write(FLW_STAT_CTRL, 32'h1);
endtask

task automatic run_train_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_train_enable":  test_train_enable();
    "top_train_bank":    test_train_bank();
    "top_train_read":    test_train_read();
    "top_train_skip":    test_train_skip();
    "top_train_erasure": test_train_erasure();
    "top_train_reset":   test_train_reset();
    "top_train_load":    test_train_load();
    default:             found = 1'b0;
  endcase
endtask
