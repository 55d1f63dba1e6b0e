// =============================================================================
// flw_tb_tests_train_model.svh : predictor training against the reference model
// =============================================================================

// ===========================================================================
// Trainer model
// ===========================================================================

import "DPI-C" function void flw_dpi_train_set_active(
  input int pattern,
  input int word
);
import "DPI-C" function void flw_dpi_train_load();
import "DPI-C" function void flw_dpi_train_set_sample(
  input int k,
  input int value
);
import "DPI-C" function void flw_dpi_train_set_bit(
  input int k,
  input int value
);
import "DPI-C" function int flw_dpi_train_pass(
  input int g1,
  input int g2,
  input int erase_start,
  input int erase_len,
  input int tap_step,
  input int var_step,
  input int rows,
  input int rows_read
);
import "DPI-C" function int flw_dpi_train_word(input int pattern);
import "DPI-C" function int flw_dpi_train_pending();
import "DPI-C" function void flw_dpi_train_taken();
import "DPI-C" function int flw_dpi_train_state(
  input int which,
  input int pattern
);
import "DPI-C" function void flw_dpi_train_save();
import "DPI-C" function void flw_dpi_train_restore();

localparam logic [11:0] TRAINER_CTRL = 12'h03C;
localparam logic [11:0] TRAINER_PASSES = 12'h238;
localparam logic [11:0] TRAINER_SKIPPED = 12'h23C;
localparam logic [11:0] TRAINER_SHADOW = 12'h140;
localparam logic [11:0] TRAINER_ACTIVE = 12'h180;
localparam logic [31:0] TRAINER_RESET_WORD = 32'h0040_0000;
localparam int TRAINER_ROW_BITS = 256;
localparam int TRAINER_REPORTS = 8;

// ===========================================================================
// Monitor: training passes, loads and write-backs at the detector's ports
// ===========================================================================

typedef struct {
  longint due;
  int     row;
  bit     llr;
} trainer_capture_t;

bit                 trainer_on;
int                 trainer_reports;
longint             trainer_edge;
longint             trainer_release_edge;

// Active and shadow sets as the registers must hold them
logic        [31:0] trainer_active         [PATTERNS];
logic        [31:0] trainer_shadow         [PATTERNS];
bit                 trainer_enable;
bit                 trainer_bank_pending;
longint             trainer_enable_load = -1;  // edge that must carry the load of EN

// Training pass in progress
bit                 trainer_running;
longint             trainer_start_edge;
det_cmd_t           trainer_cmd;
train_cfg_t         trainer_cfg;
int                 trainer_rows;
int                 trainer_rows_read;
bit                 trainer_stopped;
bit                 trainer_loaded;
int                 trainer_sample_rows;
int                 trainer_llr_rows;
trainer_capture_t     trainer_captures       [$];
byte                trainer_samples        [N_BITS];
bit                 trainer_bits           [N_BITS];

// Edges of the last stop, o_done and write-back
longint             trainer_stop_edge = -1;
longint             trainer_done_edge = -1;
longint             trainer_taken_edge = -1;

// Write-back seen at i_train_taken, settled at the next edge
bit                 trainer_taken;
bit                 trainer_taken_enable;
logic        [31:0] trainer_taken_words    [PATTERNS];

// Counts for the tests
int                 trainer_passes_seen;
int                 trainer_passes_compared;
int                 trainer_updates;
int                 trainer_writebacks;
int                 trainer_words_wrong;
int                 trainer_pending_wrong;
predictor_set_t     trainer_last_predictors;  // of the last detector pass that was not training
bit                 trainer_last_seen;

initial begin
  trainer_on = $test$plusargs("test=top_train") || $test$plusargs("trainer_compare");
end

function automatic void trainer_report(string message);
  if (trainer_reports++ < TRAINER_REPORTS) fail(message);
  else error_count++;
endfunction

function automatic logic [31:0] trainer_word(predictor_t predictor);
  return {predictor.bias, predictor.inv_scale, predictor.p2, predictor.p1};
endfunction

function automatic void trainer_model_load();
  for (int p = 0; p < PATTERNS; p++) flw_dpi_train_set_active(p, int'(trainer_active[p]));
  flw_dpi_train_load();
endfunction

function automatic void trainer_monitor_reset();
  foreach (trainer_active[p]) begin
    trainer_active[p] = TRAINER_RESET_WORD;
    trainer_shadow[p] = TRAINER_RESET_WORD;
  end
  trainer_enable       = 1'b0;
  trainer_bank_pending = 1'b0;
  trainer_enable_load  = -1;
  trainer_running      = 1'b0;
  trainer_taken        = 1'b0;
  trainer_captures.delete();
  trainer_model_load();
  trainer_release_edge = trainer_edge + 1;
endfunction

// Register writes that the monitor follows, effective from the next edge
function automatic void trainer_snoop_apb();
  logic [31:0] data = tb.pwdata;
  if (!(tb.psel && tb.penable && tb.pwrite && tb.pready)) return;
  if (tb.paddr == TRAINER_CTRL && tb.pstrb[0]) begin
    if (!trainer_enable && data[0]) trainer_enable_load = trainer_edge + 1;
    trainer_enable = data[0];
  end
  if (tb.paddr == REG_BANK_SWITCH && tb.pstrb[0] && data[2]) trainer_bank_pending = 1'b1;
  if (tb.paddr >= TRAINER_SHADOW && tb.paddr < TRAINER_SHADOW + 12'(4 * PATTERNS)) begin
    int p = int'(tb.paddr - TRAINER_SHADOW) / 4;
    for (int b = 0; b < 4; b++) if (tb.pstrb[b]) trainer_shadow[p][8*b+:8] = data[8*b+:8];
  end
endfunction

// A load takes the shadow set after a bank switch and the active set
// otherwise. A switch still pending at the load of an EN write is told apart
// by the port value, because both loads fall in the same cycle when they meet.
function automatic void trainer_check_load();
  bit          enable_load = trainer_edge == trainer_enable_load;
  bit          switched = 1'b0;
  logic [31:0] seen[PATTERNS];

  foreach (seen[p]) seen[p] = trainer_word(dut.u_det.i_pred_active.pattern[p]);
  if (trainer_bank_pending) begin
    switched = !enable_load || seen != trainer_active;
  end else if (!enable_load && trainer_edge > trainer_release_edge + 2) begin
    trainer_report($sformatf("edge %0d: i_train_load without a bank switch or an EN write",
                           trainer_edge));
  end
  if (switched) begin
    trainer_active = trainer_shadow;
    trainer_bank_pending = 1'b0;
  end
  foreach (seen[p]) begin
    if (seen[p] != trainer_active[p]) begin
      trainer_report($sformatf("edge %0d: load of pattern %0d from %08h, active set %08h", trainer_edge,
                             p, seen[p], trainer_active[p]));
      break;
    end
  end
  trainer_model_load();
  if (trainer_running) trainer_loaded = 1'b1;
endfunction

function automatic void trainer_start();
  trainer_running     = 1'b1;
  trainer_start_edge  = trainer_edge;
  trainer_cmd         = dut.u_det.i_cmd;
  trainer_cfg         = dut.u_det.i_train_cfg;
  trainer_rows        = int'(trainer_cmd.train_rows);
  trainer_rows_read   = trainer_rows;
  trainer_stopped     = 1'b0;
  trainer_loaded      = 1'b0;
  trainer_sample_rows = 0;
  trainer_llr_rows    = 0;
  trainer_captures.delete();
  trainer_passes_seen++;
  if (trainer_rows < 1 || trainer_rows > COLUMNS) begin
    trainer_report($sformatf("edge %0d: training pass of %0d rows", trainer_edge, trainer_rows));
    trainer_rows = (trainer_rows < 1) ? 1 : COLUMNS;
  end
endfunction

// Row reads at cycle 1 + 256 j, data BUF_READ_LATENCY later
function automatic void trainer_requests(longint cycle);
  sample_req_t sample = dut.u_det.o_sample_req;
  llr_req_t    llr = dut.u_det.o_llr_req;
  int          row = int'((cycle - 1) / TRAINER_ROW_BITS);
  bit          on_time = cycle >= 1 && (cycle - 1) % TRAINER_ROW_BITS == 0 && row < trainer_rows_read;

  if (sample.en && sample.we || llr.wr_en) begin
    trainer_report($sformatf("edge %0d: write to an array in a training pass", trainer_edge));
  end
  if (sample.en && !sample.we) begin
    if (!on_time || int'(sample.row) != row) begin
      trainer_report($sformatf("training cycle %0d: sample row %0d read, expected %s", cycle,
                             sample.row, on_time ? $sformatf("row %0d", row) : "no read"));
    end
    trainer_captures.push_back('{trainer_edge + BUF_READ_LATENCY, int'(sample.row), 1'b0});
  end
  if (llr.rd_en) begin
    if (!on_time || int'(llr.rd_row) != row || llr.rd_quarters != 4'hF) begin
      trainer_report($sformatf("training cycle %0d: LLR row %0d quarters %b read, expected %s",
                             cycle, llr.rd_row, llr.rd_quarters,
                             on_time ? $sformatf("row %0d", row) : "no read"));
    end
    trainer_captures.push_back('{trainer_edge + BUF_READ_LATENCY, int'(llr.rd_row), 1'b1});
  end
endfunction

function automatic void trainer_take_rows();
  while (trainer_captures.size() != 0 && trainer_captures[0].due <= trainer_edge) begin
    trainer_capture_t capture = trainer_captures.pop_front();
    int             first = TRAINER_ROW_BITS * capture.row;
    if (capture.llr) begin
      logic [LLR_ROW_W-1:0] data = dut.u_det.i_llr_rdata;
      for (int i = 0; i < TRAINER_ROW_BITS; i++) trainer_bits[first+i] = data[LLR_FIELD_W*i+4];
      trainer_llr_rows++;
    end else begin
      logic [SAMPLE_ROW_W-1:0] data = dut.u_det.i_sample_rdata;
      for (int i = 0; i < TRAINER_ROW_BITS; i++) trainer_samples[first+i] = byte'($signed(data[EQ_W*i+:EQ_W]));
      trainer_sample_rows++;
    end
  end
endfunction

// Model pass over the rows read, unless a load ended the pass
function automatic void trainer_done(longint cycle);
  int updates;

  trainer_running = 1'b0;
  trainer_done_edge = trainer_edge;
  trainer_take_rows();
  if (cycle != longint'(TRAINER_ROW_BITS * trainer_rows_read + 8)) begin
    trainer_report($sformatf("edge %0d: training pass of %0d rows done in cycle %0d, expected %0d",
                           trainer_edge, trainer_rows_read, cycle, TRAINER_ROW_BITS * trainer_rows_read + 8));
  end
  if (trainer_sample_rows != trainer_rows_read || trainer_llr_rows != trainer_rows_read) begin
    trainer_report($sformatf("edge %0d: %0d sample and %0d LLR rows read, expected %0d", trainer_edge,
                           trainer_sample_rows, trainer_llr_rows, trainer_rows_read));
  end
  if (trainer_loaded) return;
  for (int k = 0; k < TRAINER_ROW_BITS * trainer_rows_read; k++) begin
    flw_dpi_train_set_sample(k, int'(trainer_samples[k]));
    flw_dpi_train_set_bit(k, int'(trainer_bits[k]));
  end
  updates = flw_dpi_train_pass(
      int'($signed(trainer_cmd.target.g1)),
      int'($signed(trainer_cmd.target.g2)),
      int'(trainer_cmd.erasure.erase_start),
      int'(trainer_cmd.erasure.erase_len),
      int'(trainer_cfg.tap_step),
      int'(trainer_cfg.var_step),
      trainer_rows,
      trainer_rows_read
  );
  trainer_updates += updates;
  trainer_passes_compared++;
endfunction

// Trained set at the write-back against the model's
function automatic void trainer_check_taken();
  if (flw_dpi_train_pending() == 0) return;
  for (int p = 0; p < PATTERNS; p++) begin
    logic [31:0] seen = trainer_word(dut.u_det.o_train_set.pattern[p]);
    logic [31:0] model = 32'(flw_dpi_train_word(p));
    trainer_taken_words[p] = model;
    if (seen != model) begin
      trainer_words_wrong++;
      trainer_report($sformatf(
                   "edge %0d: write-back of pattern %0d is %08h, model %08h (T1 %0d T2 %0d V %0d)",
                   trainer_edge, p, seen, model, flw_dpi_train_state(0, p),
                   flw_dpi_train_state(1, p), flw_dpi_train_state(2, p)));
    end
  end
  trainer_taken = 1'b1;
  trainer_taken_edge = trainer_edge;
  trainer_taken_enable = trainer_enable;
  flw_dpi_train_taken();
endfunction

function automatic void trainer_monitor_edge();
  longint cycle;
  bit     pending_expected;

  if (!tb.rst_n) begin
    trainer_monitor_reset();
    return;
  end
  trainer_edge++;
  cycle = trainer_edge - trainer_start_edge;

  // o_train_pending as the last edge left the model, held low in a pass
  pending_expected = flw_dpi_train_pending() != 0 && !trainer_running;
  if (dut.u_det.o_train_pending !== pending_expected && trainer_edge > trainer_release_edge + 2) begin
    if (trainer_pending_wrong++ == 0) begin
      trainer_report($sformatf("edge %0d: o_train_pending %b, model %b", trainer_edge,
                             dut.u_det.o_train_pending, pending_expected));
    end
  end

  // A write-back settles unless a bank switch at the same boundary loads now
  if (trainer_taken) begin
    trainer_taken = 1'b0;
    if (!dut.u_det.i_train_load && trainer_taken_enable) begin
      trainer_active = trainer_taken_words;
      trainer_writebacks++;
    end
  end
  if (trainer_edge == trainer_enable_load && !dut.u_det.i_train_load) begin
    trainer_report($sformatf("edge %0d: no load after EN was set", trainer_edge));
  end
  if (dut.u_det.i_train_load) trainer_check_load();

  if (trainer_running) begin
    trainer_take_rows();
    trainer_requests(cycle);
    if (dut.u_det.i_stop && dut.u_det.o_busy && !trainer_stopped) begin
      int rows = int'((cycle - 1) / TRAINER_ROW_BITS) + 1;
      trainer_stopped = 1'b1;
      trainer_stop_edge = trainer_edge;
      if (rows < trainer_rows_read) trainer_rows_read = rows;
    end
    if (dut.u_det.o_done) trainer_done(cycle);
  end
  if (dut.u_det.i_start) begin
    det_cmd_t command = dut.u_det.i_cmd;
    if (command.train) begin
      trainer_start();
    end else begin
      trainer_last_predictors = command.predictors;
      trainer_last_seen = 1'b1;
    end
  end

  if (dut.u_det.i_train_taken) trainer_check_taken();
  trainer_snoop_apb();
endfunction

always @(posedge clk) begin
  if (trainer_on) trainer_monitor_edge();
end

// ===========================================================================
// Sample rows of the sector being read, as flw_sync writes them
// ===========================================================================

bit  trainer_record;
int  trainer_record_rows;
byte trainer_record_samples[N_BITS];

always @(posedge clk) begin
  sample_req_t request;
  request = dut.u_sync.o_sample_req;
  if (trainer_record && tb.rst_n && request.en && request.we) begin
    for (int i = 0; i < TRAINER_ROW_BITS; i++) begin
      trainer_record_samples[TRAINER_ROW_BITS*request.row+i] = byte'($signed(request.wdata[EQ_W*i+:EQ_W]));
    end
    trainer_record_rows++;
  end
end

// ===========================================================================
// Least-squares predictors of the trained bits
// ===========================================================================

// Sums per pattern over the trained bits, in NRZ units
real trainer_sum_00[PATTERNS];
real trainer_sum_01[PATTERNS];
real trainer_sum_02[PATTERNS];
real trainer_sum_11[PATTERNS];
real trainer_sum_12[PATTERNS];
real trainer_sum_22[PATTERNS];
int  trainer_count[PATTERNS];

// Samples and bits of the trained sectors, for the spread of the error power
typedef byte trainer_row_samples_t[N_BITS];
trainer_row_samples_t trainer_history[$];
flw_tb_sector       trainer_history_sector[$];

// Noise after the target's ideal value of the written bits, as the trainer
// forms it but without the saturation
function automatic real trainer_noise(flw_tb_sector sector, byte sample, int k, int g1, int g2);
  real ideal = real'(2 * int'(sector.codeword[k]) - 1)
             + real'(g1) / 32.0 * real'(2 * int'(sector.codeword[k-1]) - 1)
             + real'(g2) / 32.0 * real'(2 * int'(sector.codeword[k-2]) - 1);
  return real'(sample) / 8.0 - ideal;
endfunction

function automatic int trainer_pattern(flw_tb_sector sector, int k);
  return {sector.codeword[k][0], sector.codeword[k-1][0], sector.codeword[k-2][0],
          sector.codeword[k-3][0]};
endfunction

function automatic void trainer_least_squares_add(flw_tb_sector sector, int rows, int g1, int g2);
  trainer_history.push_back(trainer_record_samples);
  trainer_history_sector.push_back(sector);
  for (int k = 4; k < TRAINER_ROW_BITS * rows; k++) begin
    int  p = trainer_pattern(sector, k);
    real n0 = trainer_noise(sector, trainer_record_samples[k], k, g1, g2);
    real n1 = trainer_noise(sector, trainer_record_samples[k-1], k - 1, g1, g2);
    real n2 = trainer_noise(sector, trainer_record_samples[k-2], k - 2, g1, g2);
    trainer_sum_00[p] += n0 * n0;
    trainer_sum_01[p] += n0 * n1;
    trainer_sum_02[p] += n0 * n2;
    trainer_sum_11[p] += n1 * n1;
    trainer_sum_12[p] += n1 * n2;
    trainer_sum_22[p] += n2 * n2;
    trainer_count[p]++;
  end
endfunction

// Scale and bias entries of a working variance, from the detector section's
// formula at the centre of the variance's table interval
function automatic void trainer_table(real variance, output int scale, output int bias);
  int  value = (variance < 0.0) ? 0 : ((variance > 129032.0) ? 129032 : int'($floor(variance)));
  int  x = 16;
  real centre;
  if (value < 64) begin
    scale = 255;
    bias  = 0;
    return;
  end
  while (!value[x]) x--;
  centre = (2.0 ** x) * (1.0 + (real'((value >> (x - 4)) & 15) + 0.5) / 16.0);
  scale = int'($floor(2048.0 / $sqrt(centre) + 0.5));
  if (scale > 255) scale = 255;
  bias = int'($floor(8.0 * $ln(centre / 64.0) + 0.5));
  if (bias < 0) bias = 0;
endfunction

// ===========================================================================
// Convergence test
// ===========================================================================

// Training from reset predictors on media noise with transition jitter as
// a main part of it. The trained set must match the least-squares
// predictors of the same samples and written bits within the LMS spread,
// and sectors read after the training must decode with it.
//
// Tolerances, with mu = 2^-(TAP_STEP + 5), J the least-squares error power
// and lambda the smaller eigenvalue of the pattern's 2x2 noise correlation:
//   tap, register steps: 4 * 64 * sqrt(mu J / 2) + 64 |P| exp(-mu lambda N) + 1
//     (the LMS steady-state spread, the unfinished part of the slowest mode
//     after N updates of the pattern, and the floor of T >> 12)
//   variance, 2^-11 NRZ^2: 4 * sqrt(w / (2 - w)) * sd(8 a^2) + 3, w = 2^-VAR_STEP
//     (the spread of the leaky average over the squared error, with sd taken
//     from the residuals of the fit, and the floor of e to 1/16, which adds
//     8/3 on average)
// The scale and bias must lie between the table entries of the two ends of
// the variance interval.
localparam int CONVERGE_TAP_STEP = 2;
localparam int CONVERGE_VAR_STEP = 8;
localparam int CONVERGE_SECTORS = 6;
localparam int CONVERGE_LATER_SECTORS = 2;
localparam real CONVERGE_SNR_DB = 14.0;
localparam real CONVERGE_JITTER = 0.12;
localparam int CONVERGE_ZONE = 4;

task automatic trainer_check_active(string when);
  logic [31:0] value;
  for (int p = 0; p < PATTERNS; p++) begin
    apb.read(TRAINER_ACTIVE + 12'(4 * p), value);
    if (value != trainer_active[p]) begin
      fail($sformatf("%s: PRED_ACTIVE[%0d] %08h, expected %08h", when, p, value, trainer_active[p]));
    end
  end
endtask

task automatic test_train_converge();
  flw_tb_sector sectors[$];
  int           total = CONVERGE_SECTORS + CONVERGE_LATER_SECTORS;
  logic [31:0]  value;
  int           failures = 0;
  real          mu = 2.0 ** (-(CONVERGE_TAP_STEP + 5));
  real          weight = 2.0 ** (-CONVERGE_VAR_STEP);
  int           g1 = 10;
  int           g2 = 1;

  case_setup(CONVERGE_ZONE, CONVERGE_SNR_DB, (uniform() - 0.5) * 0.002);
  media.jitter_rms = CONVERGE_JITTER;
  sink.ready_percent = 100;
  trainer_check_active("after reset");
  apb.read(REG_TARGET_ACTIVE, value);
  g1 = int'($signed(value[7:0]));
  g2 = int'($signed(value[15:8]));
  apb.write(TRAINER_CTRL, {8'h00, 8'(COLUMNS), 4'h0, 4'(CONVERGE_VAR_STEP), 4'(CONVERGE_TAP_STEP),
                             4'h1});
  write_sectors(total, sectors);

  trainer_history.delete();
  trainer_history_sector.delete();
  foreach (trainer_sum_00[p]) begin
    trainer_sum_00[p] = 0.0;
    trainer_sum_01[p] = 0.0;
    trainer_sum_02[p] = 0.0;
    trainer_sum_11[p] = 0.0;
    trainer_sum_12[p] = 0.0;
    trainer_sum_22[p] = 0.0;
    trainer_count[p]  = 0;
  end

  foreach (sectors[i]) begin
    int      passes_before = trainer_passes_compared;
    status_t word;
    string   name = $sformatf("sector %0d", i);

    // Training is switched off after the training sectors, so the set read
    // back is the one the later sectors use
    if (i == CONVERGE_SECTORS) begin
      apb.write(TRAINER_CTRL, {8'h00, 8'(COLUMNS), 4'h0, 4'(CONVERGE_VAR_STEP),
                                 4'(CONVERGE_TAP_STEP), 4'h0});
    end
    trainer_record = 1'b1;
    trainer_record_rows = 0;
    start_track_read(sectors[i], media.read_offset);
    read_sector(sectors[i], sectors[i].lba);
    media.reading = 1'b0;
    wait_delivered(i + 1);
    trainer_record = 1'b0;
    wait_cycles(20);
    word = expect_good(sectors[i], name);
    if (trainer_record_rows != COLUMNS) begin
      fail($sformatf("%s: %0d sample rows written", name, trainer_record_rows));
      continue;
    end

    if (i >= CONVERGE_SECTORS) begin
      if (!trainer_last_seen || trainer_word(trainer_last_predictors.pattern[0]) != trainer_active[0])
        fail($sformatf("%s: detected without the trained set", name));
      for (int p = 0; p < PATTERNS; p++) begin
        if (trainer_word(trainer_last_predictors.pattern[p]) != trainer_active[p]) begin
          fail($sformatf("%s: pattern %0d detected with %08h, trained %08h", name, p,
                         trainer_word(trainer_last_predictors.pattern[p]), trainer_active[p]));
          break;
        end
      end
      continue;
    end

    // The training pass read the rows that flw_sync wrote and the written bits
    if (trainer_passes_compared != passes_before + 1) begin
      fail($sformatf("%s: %0d training passes compared", name, trainer_passes_compared - passes_before));
      continue;
    end
    for (int k = 0; k < N_BITS; k++) begin
      if (trainer_samples[k] != trainer_record_samples[k] || trainer_bits[k] != sectors[i].codeword[k][0])
      begin
        fail($sformatf("%s: bit %0d read by the training pass as sample %0d bit %0d, written %0d %0d",
                       name, k, trainer_samples[k], trainer_bits[k], trainer_record_samples[k],
                       sectors[i].codeword[k]));
        break;
      end
    end
    if (word.erase_len != 0) fail($sformatf("%s: erasure span in a clean read", name));
    trainer_least_squares_add(sectors[i], COLUMNS, g1, g2);

    // The boundary after the pass writes the set back
    wait_cycles(50);
    trainer_check_active(name);
  end

  check_register(TRAINER_PASSES, 32'(CONVERGE_SECTORS), "TRAIN_PASSES");
  check_register(TRAINER_SKIPPED, 32'h0, "TRAIN_SKIPPED");
  if (trainer_writebacks != CONVERGE_SECTORS) begin
    fail($sformatf("%0d write-backs for %0d training passes", trainer_writebacks, CONVERGE_SECTORS));
  end

  // Least squares per pattern against the trained set
  for (int p = 0; p < PATTERNS; p++) begin
    real r11 = trainer_sum_11[p], r12 = trainer_sum_12[p], r22 = trainer_sum_22[p];
    real r1 = trainer_sum_01[p], r2 = trainer_sum_02[p];
    real n = real'(trainer_count[p]);
    real det = r11 * r22 - r12 * r12;
    real p1 = -(r22 * r1 - r12 * r2) / det;
    real p2 = -(r11 * r2 - r12 * r1) / det;
    real error_power = (trainer_sum_00[p] + p1 * r1 + p2 * r2) / n;
    real lambda = ((r11 + r22) / 2.0 - $sqrt((r11 - r22) * (r11 - r22) / 4.0 + r12 * r12)) / n;
    real variance = 2048.0 * error_power;
    real spread = 4.0 * 64.0 * $sqrt(mu * error_power / 2.0);
    real tap_limit_1 = spread + 64.0 * magnitude(p1) * $exp(-mu * lambda * n) + 1.0;
    real tap_limit_2 = spread + 64.0 * magnitude(p2) * $exp(-mu * lambda * n) + 1.0;
    real square_sum = 0.0;
    real variance_limit;
    int  scale_low, scale_high, bias_low, bias_high;
    predictor_t trained = predictor_t'({trainer_active[p]});
    int  trained_p1 = int'($signed(trained.p1));
    int  trained_p2 = int'($signed(trained.p2));
    bit  ok;

    // Spread of 8 a^2 about its mean, from the residuals of the fit
    foreach (trainer_history[s]) begin
      flw_tb_sector        sector = trainer_history_sector[s];
      trainer_row_samples_t samples = trainer_history[s];
      for (int k = 4; k < TRAINER_ROW_BITS * COLUMNS; k++) begin
        if (trainer_pattern(sector, k) == p) begin
          real error = trainer_noise(sector, samples[k], k, g1, g2)
                     + p1 * trainer_noise(sector, samples[k-1], k - 1, g1, g2)
                     + p2 * trainer_noise(sector, samples[k-2], k - 2, g1, g2);
          square_sum += (2048.0 * error * error - variance) ** 2;
        end
      end
    end
    variance_limit = 4.0 * $sqrt(weight / (2.0 - weight)) * $sqrt(square_sum / n) + 3.0;

    trainer_table(variance + 2.7 + variance_limit, scale_low, bias_high);
    trainer_table(variance + 2.7 - variance_limit, scale_high, bias_low);
    ok = magnitude(real'(trained_p1) - 64.0 * p1) <= tap_limit_1
         && magnitude(real'(trained_p2) - 64.0 * p2) <= tap_limit_2
         && int'(trained.inv_scale) >= scale_low && int'(trained.inv_scale) <= scale_high
         && int'(trained.bias) >= bias_low && int'(trained.bias) <= bias_high;
    $display("pattern %2d: %0d bits, trained p1 %0d p2 %0d scale %0d bias %0d; least squares p1 %0.2f +- %0.2f p2 %0.2f +- %0.2f variance %0.1f +- %0.1f (scale %0d to %0d, bias %0d to %0d) %s",
             p, trainer_count[p], trained_p1, trained_p2, trained.inv_scale, trained.bias, 64.0 * p1,
             tap_limit_1, 64.0 * p2, tap_limit_2, variance, variance_limit, scale_low, scale_high,
             bias_low, bias_high, ok ? "ok" : "OUT");
    if (!ok) failures++;
  end
  if (failures != 0) fail($sformatf("%0d patterns outside the least-squares tolerance", failures));
  $display("training: %0d passes, %0d compared with the model, %0d updates, %0d write-backs, %0d words differ",
           trainer_passes_seen, trainer_passes_compared, trainer_updates, trainer_writebacks,
           trainer_words_wrong);
  check_delivery_order();
endtask

// ===========================================================================
// Shared steps of the pass, boundary and reset tests
// ===========================================================================

localparam int MODEL_TAP_STEP = 4;
localparam int MODEL_VAR_STEP = 8;
localparam int STOP_ROWS = 144;
localparam int BOUNDARY_HELD_ROWS = 8;
localparam int BOUNDARY_DECODE_CYCLES = 3_400;  // end of the data field to the training pass
localparam int BOUNDARY_MARGIN_CYCLES = 1_200;  // end of the held field to o_done

typedef logic [31:0] trainer_words_t[PATTERNS];

function automatic trainer_words_t trainer_working_set();
  trainer_words_t words;
  foreach (words[p]) words[p] = trainer_word(dut.u_det.o_train_set.pattern[p]);
  return words;
endfunction

function automatic bit trainer_is_reset_set(trainer_words_t words);
  foreach (words[p]) if (words[p] != TRAINER_RESET_WORD) return 1'b0;
  return 1'b1;
endfunction

// The model's set after the last pass run again over `rows_read` rows from
// `loaded`, without disturbing the monitor's working set
function automatic trainer_words_t trainer_side_pass(trainer_words_t loaded, int rows_read);
  trainer_words_t words;

  flw_dpi_train_save();
  foreach (loaded[p]) flw_dpi_train_set_active(p, int'(loaded[p]));
  flw_dpi_train_load();
  void'(flw_dpi_train_pass(int'($signed(trainer_cmd.target.g1)), int'($signed(trainer_cmd.target.g2)),
                           int'(trainer_cmd.erasure.erase_start), int'(trainer_cmd.erasure.erase_len),
                           int'(trainer_cfg.tap_step), int'(trainer_cfg.var_step), trainer_rows,
                           rows_read));
  foreach (words[p]) words[p] = 32'(flw_dpi_train_word(p));
  flw_dpi_train_restore();
  return words;
endfunction

task automatic trainer_wait_pass(int passes_before, string name);
  int waited = 0;
  while (trainer_passes_seen <= passes_before && waited < TRAIN_WAIT_CYCLES) begin
    @(negedge clk);
    waited++;
  end
  if (trainer_passes_seen <= passes_before) fail($sformatf("%s: no training pass began", name));
endtask

task automatic trainer_wait_edge(longint edge_number);
  while (trainer_edge < edge_number) @(negedge clk);
endtask

// ===========================================================================
// Training pass stopped by pressure
// ===========================================================================

// Three sectors back to back. The first is trained with 144 rows from a
// random set, the second waits for the detector behind that pass, and the
// capture of the third into the last free sample array stops the pass. The
// second and third have a pass limit of one, so both are skipped and the
// write-back at the gate fall after the third holds the stopped pass alone.
task automatic test_train_stop();
  flw_tb_sector   sectors[$];
  logic [31:0]    limits = {9'h0, 7'd30, 2'h0, 6'd10, 4'h0, 4'd1};
  trainer_words_t loaded;
  trainer_words_t shorter;
  longint         second_end;
  longint         third_end;
  int             passes_before;
  int             writebacks_before;
  int             wrong_before;
  status_t        word;

  train_setup($urandom_range(7), 3);
  for (int i = 0; i < 3; i++) sectors.push_back(train_place((i == 2) ? TRAIN_GAP_BITS : 64));
  train_switch(train_random_set());
  train_enable(train_ctrl(1'b1, STOP_ROWS, MODEL_TAP_STEP, MODEL_VAR_STEP));
  loaded = trainer_active;
  passes_before = trainer_passes_seen;
  writebacks_before = trainer_writebacks;
  wrong_before = trainer_words_wrong;

  fork
    begin
      start_track_read(sectors[0], media.read_offset);
      read_sector(sectors[0], sectors[0].lba);
      read_sector(sectors[1], sectors[1].lba);
      second_end = trainer_edge;
      read_sector(sectors[2], sectors[2].lba);
      third_end = trainer_edge;
      media.reading = 1'b0;
    end
    begin
      train_wait_bit(sectors[0], 4000);
      apb.write(REG_LIMIT_SHADOW, limits);
      apb.write(REG_BANK_SWITCH, BANK_LIMIT);
      train_wait_bit(sectors[1], 1000);
      check_register(REG_LIMIT_ACTIVE, limits, "stop: LIMIT_ACTIVE for the sectors behind");
    end
  join
  wait_delivered(announced.size());
  wait_cycles(20);

  // The pass, its stop in the third capture and its rows
  $display("stop: third capture from edge %0d to %0d, stop at edge %0d, %0d of %0d rows read, done at edge %0d, write-back at edge %0d",
           second_end, third_end, trainer_stop_edge, trainer_rows_read, trainer_rows,
           trainer_done_edge, trainer_taken_edge);
  if (trainer_passes_seen != passes_before + 1 || trainer_passes_compared != passes_before + 1) begin
    fail($sformatf("stop: %0d training passes seen and %0d compared, expected one",
                   trainer_passes_seen - passes_before, trainer_passes_compared - passes_before));
  end
  if (!trainer_stopped || trainer_rows_read >= trainer_rows) begin
    fail($sformatf("stop: pass not stopped, %0d of %0d rows read", trainer_rows_read, trainer_rows));
  end else if (trainer_stop_edge < second_end || trainer_stop_edge > third_end) begin
    fail($sformatf("stop: i_stop at edge %0d, outside the third capture (edges %0d to %0d)",
                   trainer_stop_edge, second_end, third_end));
  end

  // Sectors and counters: one pass and two skips
  word = expect_good(sectors[0], "stop: sector of the stopped pass");
  if (word.forced) fail("stop: sector of the stopped pass carries forced");
  void'(expect_good(sectors[1], "stop: second sector"));
  void'(expect_good(sectors[2], "stop: third sector"));
  train_expect_counts(1, 2, "stop");

  // Write-back of the stopped pass
  if (trainer_writebacks != writebacks_before + 1) begin
    fail($sformatf("stop: %0d write-backs after the stopped pass, expected one",
                   trainer_writebacks - writebacks_before));
  end
  if (trainer_words_wrong != wrong_before) fail("stop: write-back differs from the model");
  trainer_check_active("stop: PRED_ACTIVE after the write-back");
  if (trainer_active == loaded) fail("stop: write-back equals the loaded set");

  // The last row read must show in the set, or a pass cut one row short
  // would pass unseen
  shorter = trainer_side_pass(loaded, trainer_rows_read - 1);
  if (shorter == trainer_active) begin
    fail($sformatf("stop: %0d and %0d rows give the same set", trainer_rows_read - 1,
                   trainer_rows_read));
  end
  check_delivery_order();
endtask

// ===========================================================================
// Training pass that ends in a boundary cycle
// ===========================================================================

typedef struct {
  int fall;      // first edge with the gate low, from the edge of o_done
  int setup;     // setup phase of the PRED_ACTIVE read, from the edge of o_done
  bit trained;   // read returns the trained value
} boundary_case_t;

// A sector trained while the gate stays high over the sector behind it. The
// gate falls in the cycle of o_done, so the write-back waits for the next
// boundary, the cycle after. A read set up in that cycle returns the earlier
// value and one set up a cycle later the trained value. With the fall two
// cycles after o_done the write-back waits for it.
//
// The rows are chosen so that the pass ends about 1,200 cycles after the held
// sector's field, with the gate high over erased track all that time.
task automatic test_train_boundary();
  boundary_case_t cases[3] = '{'{0, 1, 1'b0}, '{0, 2, 1'b1}, '{2, 2, 1'b0}};
  flw_tb_sector   sectors[$];
  int             writebacks_before;
  int             zone = $urandom_range(7);
  real            field_cycles = real'(SECTOR_BITS) / zone_bits_per_cycle(zone);
  int             rows = int'($ceil((field_cycles + real'(BOUNDARY_MARGIN_CYCLES
                                     - BOUNDARY_DECODE_CYCLES)) / real'(TRAIN_ROW_BITS)));
  logic [31:0]    ctrl = train_ctrl(1'b1, rows, MODEL_TAP_STEP, MODEL_VAR_STEP);

  train_setup(zone, 2 * $size(cases));
  for (int i = 0; i < 2 * $size(cases); i++) begin
    sectors.push_back(train_place((i % 2 == 0) ? 64 : TRAIN_GAP_BITS));
  end
  train_switch(train_random_set());
  train_enable(ctrl);
  writebacks_before = trainer_writebacks;
  $display("boundary: zone %0d, %0d rows a pass", zone, rows);

  foreach (cases[i]) begin
    flw_tb_sector   first = sectors[2*i];
    flw_tb_sector   held = sectors[2*i+1];
    string          name = $sformatf("gate fall %0d and read set up %0d cycles after o_done",
                                     cases[i].fall, cases[i].setup);
    int             passes = trainer_passes_seen;
    int             pattern = -1;
    longint         done_edge;
    longint         first_end;
    longint         held_end;
    trainer_words_t earlier;
    trainer_words_t trained;
    logic [31:0]    value;
    bit             slverr;

    // First sector, and the gate raised over the held one
    start_track_read(first, media.read_offset);
    read_sector(first, first.lba);
    first_end = trainer_edge;
    wait_field(real'(held.track_start));
    tb.frag_tag  <= held.tag;
    tb.frag_lba  <= held.lba;
    tb.frag_cont <= 1'b0;
    tb.frag_len  <= '0;
    tb.read_gate <= 1'b1;
    announced.push_back(held.tag);

    // The held sector's own pass is cut to 8 rows, which needs no load
    trainer_wait_pass(passes, name);
    done_edge = trainer_start_edge + longint'(train_pass_cycles(rows));
    apb.write(REG_TRAIN_CTRL, train_ctrl(1'b1, BOUNDARY_HELD_ROWS, MODEL_TAP_STEP,
                                         MODEL_VAR_STEP));
    wait_head(real'(held.track_start + SECTOR_BITS) + BANK_TAIL_BITS);
    held_end = trainer_edge;
    $display("%s: pass started %0d edges after the first field, held field over %0d edges before o_done",
             name, trainer_start_edge - first_end, done_edge - held_end);
    if (trainer_edge >= done_edge + cases[i].fall - 1) begin
      fail($sformatf("%s: held sector still under the head at the end of the pass", name));
    end

    // Gate fall against o_done
    trainer_wait_edge(done_edge + cases[i].fall - 1);
    tb.read_gate <= 1'b0;

    // Read against o_done, of a pattern that the write-back changes
    trainer_wait_edge(done_edge);
    if (trainer_done_edge != done_edge) begin
      fail($sformatf("%s: o_done at edge %0d, expected %0d", name, trainer_done_edge, done_edge));
    end
    earlier = trainer_active;
    foreach (trained[p]) trained[p] = 32'(flw_dpi_train_word(p));
    foreach (trained[p]) begin
      if (trained[p] != earlier[p]) begin
        pattern = p;
        break;
      end
    end
    if (pattern < 0) begin
      fail($sformatf("%s: the pass changes no pattern", name));
      pattern = 0;
    end
    trainer_wait_edge(done_edge + cases[i].setup - 1);
    apb.access(1'b0, REG_PRED_ACTIVE + 12'(4 * pattern), '0, 4'h0, value, slverr);
    $display("%s: PRED_ACTIVE[%0d] %08h, earlier %08h, trained %08h, write-back %0d edges after o_done",
             name, pattern, value, earlier[pattern], trained[pattern],
             trainer_taken_edge - done_edge);
    if (slverr) fail($sformatf("%s: PSLVERR", name));
    if (value != (cases[i].trained ? trained[pattern] : earlier[pattern])) begin
      fail($sformatf("%s: PRED_ACTIVE[%0d] %08h, expected the %s value", name, pattern, value,
                     cases[i].trained ? "trained" : "earlier"));
    end
    trainer_check_active($sformatf("%s: PRED_ACTIVE after the boundary", name));
    if (trainer_active != trained) fail($sformatf("%s: write-back not made", name));

    // Held sector, trained and written back at the gate-low boundary
    train_close_pair();
    void'(expect_good(first, $sformatf("%s: first sector", name)));
    void'(expect_good(held, $sformatf("%s: held sector", name)));
    apb.write(REG_TRAIN_CTRL, ctrl);
  end

  train_expect_counts(2 * $size(cases), 0, "boundary");
  if (trainer_writebacks != writebacks_before + 2 * $size(cases)) begin
    fail($sformatf("boundary: %0d write-backs for %0d training passes",
                   trainer_writebacks - writebacks_before, 2 * $size(cases)));
  end
  trainer_check_active("boundary: PRED_ACTIVE at the end");
  check_delivery_order();
endtask

// ===========================================================================
// Load of the working set at reset
// ===========================================================================

// Reset with the working set trained, ended with an APB access whose setup
// phase the edge that ends it samples. The working set must hold the reset
// predictors from that edge on, before any load of an EN write, and
// i_train_load must be high with the reset predictors through the reset.
task automatic trainer_reset(bit write, logic [11:0] address, logic [31:0] data, int watch,
                             string name, output logic [31:0] rdata);
  int cycles = $urandom_range(40, 3);
  int load_low = 0;
  int wrong_set = 0;
  int delivered;

  @(negedge clk);
  tb.rst_n     <= 1'b0;
  tb.read_gate <= 1'b0;
  media.reading = 1'b0;
  for (int c = 0; c < cycles; c++) begin
    @(negedge clk);
    if (c == 0) continue;
    if (dut.u_det.i_train_load !== 1'b1) load_low++;
    for (int p = 0; p < PATTERNS; p++) begin
      if (trainer_word(dut.u_det.i_pred_active.pattern[p]) != TRAINER_RESET_WORD) begin
        wrong_set++;
        break;
      end
    end
  end
  if (load_low != 0) fail($sformatf("%s: i_train_load low in %0d reset cycles", name, load_low));
  if (wrong_set != 0) begin
    fail($sformatf("%s: i_pred_active not the reset predictors in %0d reset cycles", name,
                   wrong_set));
  end
  delivered = keep_delivered();

  fork
    train_end_reset(write, address, data, rdata);
    begin
      int wrong = 0;
      int pending = 0;
      @(negedge clk);
      for (int c = 0; c < watch; c++) begin
        @(negedge clk);
        if (!trainer_is_reset_set(trainer_working_set())) wrong++;
        if (dut.u_det.o_train_pending !== 1'b0) pending++;
      end
      if (wrong != 0) begin
        fail($sformatf("%s: working set not the reset predictors in %0d of the first %0d cycles",
                       name, wrong, watch));
      end
      if (pending != 0) fail($sformatf("%s: o_train_pending high after the reset", name));
    end
  join
endtask

// The first reset is ended with a read of a trained PRED_ACTIVE register and
// leaves EN clear for 200 cycles, so no load of an EN write follows. The
// second is ended with the EN write, whose load comes two edges later. Each
// reset follows a write-back, and the sector after it must be trained from
// the reset predictors.
task automatic test_train_reset_load();
  flw_tb_sector sectors[$];
  int           zone = $urandom_range(7);
  logic [31:0]  ctrl = train_ctrl(1'b1, TRAIN_ROWS, MODEL_TAP_STEP, MODEL_VAR_STEP);
  logic [31:0]  value;
  int           pattern = -1;
  int           writebacks;

  train_setup(zone, 3);
  for (int i = 0; i < 3; i++) sectors.push_back(train_place());
  sink.ready_percent = 100;

  // Trained set written back before the first reset
  train_enable(ctrl);
  train_read_alone(sectors[0]);
  void'(expect_good(sectors[0], "sector before the first reset"));
  wait_cycles(20);
  trainer_check_active("before the first reset");
  foreach (trainer_active[p]) begin
    if (trainer_active[p] != TRAINER_RESET_WORD) begin
      pattern = p;
      break;
    end
  end
  if (pattern < 0 || trainer_is_reset_set(trainer_working_set())) begin
    fail("before the first reset: the working set holds the reset predictors");
    pattern = 0;
  end

  trainer_reset(1'b0, TRAINER_ACTIVE + 12'(4 * pattern), '0, 200, "reset with EN clear after it",
                value);
  if (value != TRAINER_RESET_WORD) begin
    fail($sformatf("PRED_ACTIVE[%0d] %08h in the first cycle after reset", pattern, value));
  end
  train_after_reset("reset with EN clear after it");

  // Trained again from the reset predictors, then the reset ended by EN
  case_setup(zone, TRAIN_SNR_DB, media.read_offset);
  train_enable(ctrl);
  train_read_alone(sectors[1]);
  void'(expect_good(sectors[1], "sector after the first reset"));
  wait_cycles(20);
  trainer_check_active("after the first reset");
  if (trainer_is_reset_set(trainer_working_set())) fail("after the first reset: nothing trained");

  trainer_reset(1'b1, TRAINER_CTRL, ctrl, 2, "reset ended by an EN write", value);
  train_after_reset("reset ended by an EN write", ctrl);

  case_setup(zone, TRAIN_SNR_DB, media.read_offset);
  writebacks = trainer_writebacks;
  train_read_alone(sectors[2]);
  void'(expect_good(sectors[2], "sector after the second reset"));
  wait_cycles(20);
  train_expect_counts(1, 0, "sector after the second reset");
  trainer_check_active("after the second reset");
  if (trainer_writebacks != writebacks + 1) fail("no write-back after the second reset");
  check_delivery_order();
endtask

task automatic run_train_model_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_train_converge":   test_train_converge();
    "top_train_stop":       test_train_stop();
    "top_train_boundary":   test_train_boundary();
    "top_train_reset_load": test_train_reset_load();
    default:                found = 1'b0;
  endcase
endtask
