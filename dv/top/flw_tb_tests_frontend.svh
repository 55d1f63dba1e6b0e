// =============================================================================
// flw_tb_tests_frontend.svh : top-level tests of front end against the reference model
// =============================================================================

// ===========================================================================
// Read front end model
// ===========================================================================

import "DPI-C" function void flw_dpi_rfe_set(
  input int which,
  input int value
);
import "DPI-C" function void flw_dpi_rfe_reset();
import "DPI-C" function int flw_dpi_rfe_edge(
  input longint adc,
  input int     read_gate,
  input int     tag,
  input longint lba,
  input int     cont,
  input int     len
);
import "DPI-C" function int flw_dpi_rfe_row(
  output int     row,
  output longint when
);
import "DPI-C" function int flw_dpi_rfe_row_sample(input int index);
import "DPI-C" function void flw_dpi_rfe_clear_error();
import "DPI-C" function void flw_dpi_rfe_load_vga();
import "DPI-C" function int flw_dpi_rfe_probe(
  input int which,
  input int lane
);
import "DPI-C" function int flw_dpi_rfe_event(
  output int     kind,
  output int     tag,
  output int     flags,
  output int     erase_start,
  output int     erase_len,
  output longint when
);

// Setting numbers of flw_dpi_rfe_set
localparam int RFE_FE_CFG = 0;
localparam int RFE_TA_CFG = 1;
localparam int RFE_ITR_CFG = 2;
localparam int RFE_SYNC_CFG = 3;
localparam int RFE_CTRL = 4;
localparam int RFE_ZONE_FREQ = 5;
localparam int RFE_CTLE = 6;
localparam int RFE_TRACK_DELAY = 9;
localparam int RFE_DATA_LAG = 10;
localparam int RFE_ITR_TAPS = 11;

// Unit outputs of flw_dpi_rfe_probe
localparam int PROBE_FE_SAMPLE = 0;
localparam int PROBE_FE_VALID = 1;
localparam int PROBE_FE_TA = 2;
localparam int PROBE_ITR_VALID = 3;
localparam int PROBE_ITR_SAMPLE = 4;
localparam int PROBE_ITR_ACQ_DONE = 5;
localparam int PROBE_EQ_VALID = 6;
localparam int PROBE_EQ_SAMPLE = 7;
localparam int PROBE_EQ_DECISION = 8;
localparam int PROBE_SYNC_MODE = 10;
localparam int PROBE_SYNC_HOLD = 11;
localparam int PROBE_FE_MODE = 23;
localparam int PROBE_FE_HOLD = 24;
localparam int PROBE_ITR_ERROR = 25;
localparam int PROBE_FE_CONT = 27;
localparam int PROBE_SYNC_CONT = 28;
localparam int PROBE_UNITS = 9;

// Model event kinds and flags, as sync_event_t
localparam int RFE_EVT_DATA_END = 3;
localparam int RFE_EVT_NO_DATA = 4;

localparam logic [11:0] REG_SYNC_CFG = 12'h020;
localparam logic [11:0] REG_FE_CFG = 12'h024;
localparam logic [11:0] REG_ITR_CFG = 12'h028;
localparam logic [11:0] REG_TA_CFG = 12'h038;
localparam logic [11:0] REG_ZONE_FREQ = 12'h040;
localparam logic [11:0] REG_ITR_TAPS = 12'h0A0;
localparam logic [11:0] REG_EQ_ACTIVE = 12'h110;
localparam logic [11:0] REG_TARGET_ACTIVE = 12'h124;
localparam logic [11:0] RFE_REG_STAT_CLEAR = 12'h22C;

localparam int RFE_REPORTS = 6;

// ===========================================================================
// Monitor: ADC words in, VGA code and sample-array writes out
// ===========================================================================

bit               rfe_on;
longint           rfe_edges;
int               rfe_vga = -1;
int               rfe_ctle = -1;
logic      [23:0] rfe_zone_freq[ZONES];
logic      [ 3:0] rfe_zone_ctle[ZONES];
logic      [31:0] rfe_zone_taps[ZONES];
logic      [ 2:0] rfe_zone;
int               rfe_vga_errors;
int               rfe_vga_checked;
int               rfe_ctle_errors;
int               rfe_rows_seen;
int               rfe_row_errors;
int               rfe_row_late;
int               rfe_reports;
int               rfe_first_vga_edge = -1;
int               rfe_unit_errors[PROBE_UNITS];
longint           rfe_unit_first[PROBE_UNITS];
string            rfe_unit_name[PROBE_UNITS] = '{
  "fe o_sample",
  "itr o_word",
  "eq o_word",
  "sync o_mode",
  "fe o_mode",
  "itr o_acq_done",
  "sync o_cont",
  "fe o_cont",
  "fe o_ta"
};

initial begin
  // +rfe_compare runs the comparison alongside any other read test
  rfe_on = $test$plusargs("test=top_frontend") || $test$plusargs("rfe_compare");
  void'($value$plusargs("rfe_trace_from=%d", rfe_trace_from));
  void'($value$plusargs("rfe_trace_to=%d", rfe_trace_to));
  begin
    int value;
    if ($value$plusargs("rfe_track_delay=%d", value)) flw_dpi_rfe_set(RFE_TRACK_DELAY, value);
    if ($value$plusargs("rfe_data_lag=%d", value)) flw_dpi_rfe_set(RFE_DATA_LAG, value);
  end
  rfe_settings_reset();
end

// Zone settings as the register bank resets them
function automatic void rfe_settings_reset();
  for (int z = 0; z < ZONES; z++) begin
    rfe_zone_freq[z] = 24'($rtoi(8.0 / (4.0 + 3.0 * z / 7.0) * 4194304.0 + 0.5));
    rfe_zone_ctle[z] = 4'h6;
    rfe_zone_taps[z] = 32'h06084004;
  end
  rfe_zone = '0;
endfunction

function automatic void rfe_report(string message);
  if (rfe_reports++ < RFE_REPORTS) fail(message);
  else error_count++;
endfunction

// A STAT_CLEAR write clears the sticky timing error at the edge that ends its
// access phase
function automatic bit rfe_error_clear();
  return tb.psel && tb.penable && tb.pwrite && tb.pready && tb.paddr == RFE_REG_STAT_CLEAR
      && tb.pwdata[0] && tb.pstrb[0];
endfunction

// APB writes of the settings the front end reads, effective from the next edge
function automatic void rfe_snoop_apb();
  logic [31:0] data = tb.pwdata;
  if (!(tb.psel && tb.penable && tb.pwrite && tb.pready)) return;
  if (tb.pstrb != 4'hF) return;
  case (tb.paddr)
    REG_CTRL: begin
      rfe_zone = data[2:0];
      flw_dpi_rfe_set(RFE_CTRL, int'(data));
      flw_dpi_rfe_set(RFE_ZONE_FREQ, int'(rfe_zone_freq[rfe_zone]));
      flw_dpi_rfe_set(RFE_CTLE, int'(rfe_zone_ctle[rfe_zone]));
      flw_dpi_rfe_set(RFE_ITR_TAPS, int'(rfe_zone_taps[rfe_zone]));
    end
    REG_FE_CFG: begin
      flw_dpi_rfe_set(RFE_FE_CFG, int'(data));
      flw_dpi_rfe_load_vga();
    end
    REG_ITR_CFG:  flw_dpi_rfe_set(RFE_ITR_CFG, int'(data));
    REG_SYNC_CFG: flw_dpi_rfe_set(RFE_SYNC_CFG, int'(data));
    REG_TA_CFG:   flw_dpi_rfe_set(RFE_TA_CFG, int'(data));
    default: begin
      if (tb.paddr >= REG_ZONE_FREQ && tb.paddr < REG_ZONE_FREQ + 12'(8 * ZONES)) begin
        int z = int'(tb.paddr - REG_ZONE_FREQ) / 8;
        if (tb.paddr[2] == 1'b0) rfe_zone_freq[z] = data[23:0];
        else rfe_zone_ctle[z] = data[3:0];
        if (3'(z) == rfe_zone) begin
          flw_dpi_rfe_set(RFE_ZONE_FREQ, int'(rfe_zone_freq[rfe_zone]));
          flw_dpi_rfe_set(RFE_CTLE, int'(rfe_zone_ctle[rfe_zone]));
        end
      end
      if (tb.paddr >= REG_ITR_TAPS && tb.paddr < REG_ITR_TAPS + 12'(4 * ZONES)) begin
        int z = int'(tb.paddr - REG_ITR_TAPS) / 4;
        rfe_zone_taps[z] = data;
        if (3'(z) == rfe_zone) flw_dpi_rfe_set(RFE_ITR_TAPS, int'(data));
      end
    end
  endcase
endfunction

// Unit output ports against the model, at every edge
function automatic void rfe_unit_mismatch(int unit, string message);
  if (rfe_unit_errors[unit]++ == 0) begin
    rfe_unit_first[unit] = rfe_edges;
    fail($sformatf("edge %0d: %s", rfe_edges, message));
  end
endfunction

// Edges between +rfe_trace_from and +rfe_trace_to print the timing
// recovery ports next to the model's state
longint rfe_trace_from = -1;
longint rfe_trace_to = -1;

function automatic void rfe_trace();
  itr_word_t itr_word = dut.u_itr.o_word;
  string     lanes = "";
  if (rfe_edges < rfe_trace_from || rfe_edges > rfe_trace_to) return;
  for (int k = 0; k < LANES; k++) begin
    lanes = {lanes, $sformatf(" %0d/%0d", int'($signed(itr_word.sample[k])),
                              flw_dpi_rfe_probe(PROBE_ITR_SAMPLE, k))};
  end
  $display("trace %0d: mode %0d acq %0d/%0d valid %0d/%0d%s | w %0d p %0d D %0d e %0d %0d d %0d M %0d f %0d fill %0d G %0d corr %0d",
           rfe_edges, dut.u_sync.o_mode, dut.u_itr.o_acq_done, flw_dpi_rfe_probe(5, 0),
           itr_word.valid, flw_dpi_rfe_probe(PROBE_ITR_VALID, 0), lanes,
           flw_dpi_rfe_probe(12, 0), flw_dpi_rfe_probe(13, 0), flw_dpi_rfe_probe(14, 0),
           flw_dpi_rfe_probe(15, 0), flw_dpi_rfe_probe(16, 0), flw_dpi_rfe_probe(17, 0),
           flw_dpi_rfe_probe(18, 0), flw_dpi_rfe_probe(19, 0), flw_dpi_rfe_probe(20, 0),
           flw_dpi_rfe_probe(21, 0), flw_dpi_rfe_probe(22, 0));
endfunction

function automatic void rfe_check_units();
  itr_word_t itr_word = dut.u_itr.o_word;
  eq_word_t  eq_word = dut.u_eq.o_word;
  string     lanes = "";

  if (int'(dut.u_fe.o_valid) != flw_dpi_rfe_probe(PROBE_FE_VALID, 0)) begin
    rfe_unit_mismatch(0, $sformatf("fe o_valid %0d, model %0d", dut.u_fe.o_valid,
                                   flw_dpi_rfe_probe(PROBE_FE_VALID, 0)));
  end else if (dut.u_fe.o_valid) begin
    for (int i = 0; i < LANES; i++) begin
      if (int'($signed(dut.u_fe.o_sample[i])) != flw_dpi_rfe_probe(PROBE_FE_SAMPLE, i)) begin
        for (int k = 0; k < LANES; k++) begin
          lanes = {lanes, $sformatf(" %0d/%0d", int'($signed(dut.u_fe.o_sample[k])),
                                    flw_dpi_rfe_probe(PROBE_FE_SAMPLE, k))};
        end
        rfe_unit_mismatch(0, {"fe o_sample (block/model):", lanes});
        break;
      end
    end
  end

  lanes = "";
  if (int'(itr_word.valid) != flw_dpi_rfe_probe(PROBE_ITR_VALID, 0)) begin
    rfe_unit_mismatch(1, $sformatf("itr o_word valid %0d, model %0d", itr_word.valid,
                                   flw_dpi_rfe_probe(PROBE_ITR_VALID, 0)));
  end else if (itr_word.valid) begin
    for (int i = 0; i < LANES; i++) begin
      if (int'($signed(itr_word.sample[i])) != flw_dpi_rfe_probe(PROBE_ITR_SAMPLE, i)) begin
        for (int k = 0; k < LANES; k++) begin
          lanes = {lanes, $sformatf(" %0d/%0d", int'($signed(itr_word.sample[k])),
                                    flw_dpi_rfe_probe(PROBE_ITR_SAMPLE, k))};
        end
        rfe_unit_mismatch(1, {"itr o_word (block/model):", lanes});
        break;
      end
    end
  end

  lanes = "";
  if (int'(eq_word.valid) != flw_dpi_rfe_probe(PROBE_EQ_VALID, 0)) begin
    rfe_unit_mismatch(2, $sformatf("eq o_word valid %0d, model %0d", eq_word.valid,
                                   flw_dpi_rfe_probe(PROBE_EQ_VALID, 0)));
  end else if (eq_word.valid) begin
    for (int i = 0; i < LANES; i++) begin
      if (int'($signed(eq_word.sample[i])) != flw_dpi_rfe_probe(PROBE_EQ_SAMPLE, i)
          || int'(eq_word.decision[i]) != flw_dpi_rfe_probe(PROBE_EQ_DECISION, i)) begin
        for (int k = 0; k < LANES; k++) begin
          lanes = {lanes, $sformatf(" %0d,%0d/%0d,%0d", int'($signed(eq_word.sample[k])),
                                    eq_word.decision[k], flw_dpi_rfe_probe(PROBE_EQ_SAMPLE, k),
                                    flw_dpi_rfe_probe(PROBE_EQ_DECISION, k))};
        end
        rfe_unit_mismatch(2, {"eq o_word (block/model):", lanes});
        break;
      end
    end
  end

  if (int'(dut.u_sync.o_mode) != flw_dpi_rfe_probe(PROBE_SYNC_MODE, 0)
      || int'(dut.u_sync.o_hold) != flw_dpi_rfe_probe(PROBE_SYNC_HOLD, 0)) begin
    rfe_unit_mismatch(3, $sformatf("sync o_mode %0d o_hold %0d, model %0d %0d", dut.u_sync.o_mode,
                                   dut.u_sync.o_hold, flw_dpi_rfe_probe(PROBE_SYNC_MODE, 0),
                                   flw_dpi_rfe_probe(PROBE_SYNC_HOLD, 0)));
  end

  if (int'(dut.u_fe.o_mode) != flw_dpi_rfe_probe(PROBE_FE_MODE, 0)
      || int'(dut.u_fe.o_hold) != flw_dpi_rfe_probe(PROBE_FE_HOLD, 0)) begin
    rfe_unit_mismatch(4, $sformatf("fe o_mode %0d o_hold %0d, model %0d %0d", dut.u_fe.o_mode,
                                   dut.u_fe.o_hold, flw_dpi_rfe_probe(PROBE_FE_MODE, 0),
                                   flw_dpi_rfe_probe(PROBE_FE_HOLD, 0)));
  end

  if (int'(dut.u_itr.o_acq_done) != flw_dpi_rfe_probe(PROBE_ITR_ACQ_DONE, 0)
      || int'(dut.u_itr.o_error) != flw_dpi_rfe_probe(PROBE_ITR_ERROR, 0)) begin
    rfe_unit_mismatch(5, $sformatf("itr o_acq_done %0d o_error %0d, model %0d %0d",
                                   dut.u_itr.o_acq_done, dut.u_itr.o_error,
                                   flw_dpi_rfe_probe(PROBE_ITR_ACQ_DONE, 0),
                                   flw_dpi_rfe_probe(PROBE_ITR_ERROR, 0)));
  end

  if (int'(flw_tb_probe_pkg::sync_cont) != flw_dpi_rfe_probe(PROBE_SYNC_CONT, 0)) begin
    rfe_unit_mismatch(6, $sformatf("sync o_cont %0d, model %0d", flw_tb_probe_pkg::sync_cont,
                                   flw_dpi_rfe_probe(PROBE_SYNC_CONT, 0)));
  end

  if (int'(flw_tb_probe_pkg::fe_cont) != flw_dpi_rfe_probe(PROBE_FE_CONT, 0)) begin
    rfe_unit_mismatch(7, $sformatf("fe o_cont %0d, model %0d", flw_tb_probe_pkg::fe_cont,
                                   flw_dpi_rfe_probe(PROBE_FE_CONT, 0)));
  end

  if (int'(dut.u_fe.o_ta) != flw_dpi_rfe_probe(PROBE_FE_TA, 0)) begin
    rfe_unit_mismatch(8, $sformatf("fe o_ta %0d, model %0d", dut.u_fe.o_ta,
                                   flw_dpi_rfe_probe(PROBE_FE_TA, 0)));
  end
endfunction

// Row write seen at the buffer against the model's next row
function automatic void rfe_check_row(sample_req_t request);
  int     row;
  longint when;
  int     wrong = 0;
  int     first = -1;

  rfe_rows_seen++;
  if (flw_dpi_rfe_row(row, when) == 0) begin
    rfe_row_errors++;
    rfe_report($sformatf("edge %0d: row %0d written, the model writes no row", rfe_edges,
                         request.row));
    return;
  end
  for (int i = 0; i < Z; i++) begin
    int seen = int'($signed(request.wdata[EQ_W*i+:EQ_W]));
    if (seen != flw_dpi_rfe_row_sample(i)) begin
      if (first < 0) first = i;
      wrong++;
    end
  end
  if (int'(request.row) != row || wrong != 0) begin
    rfe_row_errors++;
    rfe_report($sformatf(
               "edge %0d: row %0d written, model row %0d; %0d of 256 samples differ, first %0d: %0d, model %0d",
               rfe_edges,
               request.row,
               row,
               wrong,
               first,
               (first < 0) ? 0 : int'($signed(request.wdata[EQ_W*first+:EQ_W])),
               (first < 0) ? 0 : flw_dpi_rfe_row_sample(first)
               ));
  end
  if (when != rfe_edges) begin
    if (rfe_row_late++ == 0) begin
      rfe_report($sformatf("row %0d written at edge %0d, model edge %0d", request.row, rfe_edges,
                           when));
    end
  end
endfunction

always @(posedge clk) begin
  if (rfe_on) rfe_edge(dut.u_sync.o_sample_req);
end

function automatic void rfe_edge(sample_req_t request);
  int outputs;

  if (!tb.rst_n) begin
    flw_dpi_rfe_reset();
    rfe_settings_reset();
    flw_dpi_rfe_set(RFE_ZONE_FREQ, int'(rfe_zone_freq[rfe_zone]));
    flw_dpi_rfe_set(RFE_CTLE, int'(rfe_zone_ctle[rfe_zone]));
    flw_dpi_rfe_set(RFE_ITR_TAPS, int'(rfe_zone_taps[rfe_zone]));
    rfe_edges = 0;
    rfe_vga   = -1;
    rfe_ctle  = -1;
    return;
  end

  // Codes registered at the previous edge
  if (rfe_vga >= 0) begin
    rfe_vga_checked++;
    if (int'(tb.vga_code) != rfe_vga) begin
      if (rfe_vga_errors++ == 0) begin
        rfe_first_vga_edge = int'(rfe_edges);
        rfe_report($sformatf("edge %0d: VGA code %0d, model %0d", rfe_edges, tb.vga_code, rfe_vga));
      end
    end
    if (int'(tb.ctle_code) != rfe_ctle) begin
      if (rfe_ctle_errors++ == 0) begin
        rfe_report($sformatf("edge %0d: CTLE code %0d, model %0d", rfe_edges, tb.ctle_code,
                             rfe_ctle));
      end
    end
  end

  rfe_trace();
  rfe_check_units();
  if (request.en && request.we) rfe_check_row(request);

  if (rfe_error_clear()) flw_dpi_rfe_clear_error();
  outputs = flw_dpi_rfe_edge(longint'(tb.adc_data), int'(tb.read_gate), int'(tb.frag_tag),
                             longint'(tb.frag_lba), int'(tb.frag_cont), int'(tb.frag_len));
  rfe_vga  = outputs & 8'hFF;
  rfe_ctle = (outputs >> 8) & 4'hF;
  rfe_edges++;
  rfe_snoop_apb();
endfunction

// ===========================================================================
// Checks after the read
// ===========================================================================

// Rows the model wrote that the block did not
function automatic void rfe_check_rows_done();
  int     row;
  longint when;
  int     missing = 0;
  while (flw_dpi_rfe_row(row, when) != 0) begin
    if (missing++ == 0) rfe_report($sformatf("model row %0d at edge %0d was not written", row, when));
  end
  if (missing != 0) rfe_report($sformatf("%0d model rows not written", missing));
endfunction

// Sector outcome of the model against the delivered status
function automatic void rfe_check_outcomes();
  int     kind, tag, flags, erase_start, erase_len;
  longint when;
  int     outcome_flags[int];
  int     outcome_start[int];
  int     outcome_len[int];

  while (flw_dpi_rfe_event(kind, tag, flags, erase_start, erase_len, when) != 0) begin
    if (kind == RFE_EVT_DATA_END || kind == RFE_EVT_NO_DATA) begin
      outcome_flags[tag] = flags;
      outcome_start[tag] = erase_start;
      outcome_len[tag]   = erase_len;
    end
  end
  foreach (sink.packets[i]) begin
    status_t word = status_t'(sink.packets[i].status);
    int      tag_seen = int'(sink.packets[i].tag);
    int      seen = {
      word.sm1_missed,
      word.no_sync,
      word.truncated,
      word.overrun,
      word.cycle_slip,
      1'b0,
      word.split,
      word.ta
    };
    if (!outcome_flags.exists(tag_seen)) begin
      rfe_report($sformatf("tag %0d delivered, the model has no outcome", tag_seen));
      continue;
    end
    // itr_error is not compared: the model has no count-invariant error
    if (seen != (outcome_flags[tag_seen] & 8'hFB)
        || int'(word.erase_start) != outcome_start[tag_seen]
        || int'(word.erase_len) != outcome_len[tag_seen]) begin
      rfe_report($sformatf(
                 "tag %0d: sync flags %08b erasure %0d+%0d, model %08b erasure %0d+%0d",
                 tag_seen,
                 seen,
                 word.erase_start,
                 word.erase_len,
                 outcome_flags[tag_seen] & 8'hFB,
                 outcome_start[tag_seen],
                 outcome_len[tag_seen]
                 ));
    end
  end
endfunction

function automatic void rfe_show_units();
  $display("front end: VGA code compared at %0d edges, %0d differ (first at edge %0d)",
           rfe_vga_checked, rfe_vga_errors, rfe_first_vga_edge);
  for (int u = 0; u < PROBE_UNITS; u++) begin
    $display("front end: %s differs at %0d edges (first at edge %0d)", rfe_unit_name[u],
             rfe_unit_errors[u], rfe_unit_errors[u] ? rfe_unit_first[u] : -1);
  end
endfunction

// Active sets the model assumes, which are their reset values
task automatic rfe_check_active_sets();
  logic [31:0] data;
  bit          slverr;
  logic [31:0] taps[4] = '{32'h0000_0000, 32'hF302_0000, 32'h0000_0E52, 32'h0000_0000};
  for (int i = 0; i < 4; i++) begin
    apb.access(1'b0, REG_EQ_ACTIVE + 12'(4 * i), '0, 4'h0, data, slverr);
    if (data != taps[i]) fail($sformatf("EQ_ACTIVE[%0d] %08h, model %08h", i, data, taps[i]));
  end
  apb.access(1'b0, REG_TARGET_ACTIVE, '0, 4'h0, data, slverr);
  if (data != 32'h0000_010A) fail($sformatf("TARGET_ACTIVE %08h, model 0000010A", data));
endtask

// ===========================================================================
// Tests
// ===========================================================================

// Sectors written and read back at zones 0 and 7 with a frequency offset of
// 0.2% of opposite signs; every sample row is compared with the model
task automatic test_frontend_rows();
  int     zones[2] = '{0, 7};
  real    sign = ($urandom_range(1) == 0) ? 1.0 : -1.0;
  int     delivered = 0;

  rfe_check_active_sets();
  sink.ready_percent = 100;
  foreach (zones[k]) begin
    flw_tb_sector             sectors [$];
    logic         [LBA_W-1:0] read_lba[$];

    set_read_channel(24.0, sign * 0.002);
    sign = -sign;
    set_zone(zones[k], PRECOMP_RESET);
    writer.set_rate(zones[k], READY_ZONE);
    write_sectors(2, sectors);
    foreach (sectors[i]) read_lba.push_back(sectors[i].lba);
    read_sectors(sectors, read_lba, zones[k]);
    delivered += sectors.size();
    wait_read_packets(delivered, 200_000);
  end
  wait_cycles(50);

  rfe_check_rows_done();
  rfe_check_outcomes();
  $display("front end: %0d rows compared, %0d wrong, %0d at another edge", rfe_rows_seen,
           rfe_row_errors, rfe_row_late);
  rfe_show_units();
  if (rfe_rows_seen != 4 * COLUMNS)
    fail($sformatf("%0d rows written for 4 sectors", rfe_rows_seen));
endtask

// A split sector whose first fragment is read and whose continuation never
// is, a zone write in the gap and two new sectors in the new zone. Then a
// split sector whose first fragment was never written, so that its search
// ends without a mark, and a new sector in the same zone. The new sectors
// rise while the read path holds for the split one and must be acquired from
// their own preambles. +blank_only reads the second case alone.
task automatic test_frontend_left_split();
  int               zone_first = 0;
  int               zone_next = 7;
  real              offset = ($urandom_range(1) != 0) ? 0.002 : -0.002;
  int               blank_len = 8 * $urandom_range(1000, 200);
  longint           blank_space = longint'($urandom_range(6000, 1000));
  longint           blank_start;
  logic [TAG_W-1:0] blank_tag;
  flw_tb_sector     split;
  flw_tb_sector     after[$];
  flw_tb_sector     after_blank;
  bit               blank_only = $test$plusargs("blank_only");
  status_t          word;

  drift_setup(zone_first, offset, LOAD_LEAD_BITS + 4 * (SECTOR_BITS + DRIFT_GAP_BITS) + 2 * FRAGMENT_GAP
              + longint'(blank_len) + blank_space);
  split = place_sector('{8 * $urandom_range(1000, 200)}, DRIFT_SNR_DB, DRIFT_GAP_BITS);
  for (int i = 0; i < 2; i++) after.push_back(place_sector('{}, DRIFT_SNR_DB, DRIFT_GAP_BITS));
  blank_start = load_position;
  load_position += longint'(blank_len) + blank_space;
  blank_tag = next_tag++;
  after_blank = place_sector('{}, DRIFT_SNR_DB, DRIFT_GAP_BITS);
  $display("left split: offset %0.4f, first fragment of %0d bits in zone %0d, new sectors in zone %0d; unwritten first fragment of %0d bits, new sector %0d bits on",
           offset, split.fragment_len[0], zone_first, zone_next, blank_len, blank_space);

  // First fragment and the wedge after it, then the zone write
  if (!blank_only) begin
    media.start_read(real'(split.track_start) - 500.0, zone_bits_per_cycle(zone_first));
    read_window(split.tag, split.lba, 1'b0, split.fragment_len[0], real'(split.track_start),
                real'(split.track_start + split.fragment_bits_count(0)) + 24.0);
    gate_wedge_after(split, 0);
    wait_cycles($urandom_range(500, 100));
  end
  current_zone = zone_next;
  load_zone = zone_next;
  set_zone(zone_next, PRECOMP_RESET);
  writer.set_rate(zone_next, READY_ZONE);
  wait_cycles($urandom_range(4000, 2000));

  // New sectors in the new zone
  if (blank_only) begin
    media.start_read(real'(blank_start) - 500.0, zone_bits_per_cycle(zone_next));
  end else begin
    media.start_read(real'(after[0].track_start) - 500.0 - 2000.0 * uniform(),
                     zone_bits_per_cycle(zone_next));
    foreach (after[i]) drift_read(after[i], after[i].tag);
  end

  // Unwritten first fragment, then a new sector in the same zone
  read_window(blank_tag, LBA_W'({$urandom, $urandom}), 1'b0, blank_len, real'(blank_start),
              real'(blank_start + blank_len));
  drift_read(after_blank, after_blank.tag);
  media.reading = 1'b0;

  wait_delivered(blank_only ? 2 : 5);
  check_delivery_order();
  if (!blank_only) begin
    word = check_word(split.tag, "left split sector", FLAG_TRUNCATED);
    foreach (after[i]) check_plain(after[i], $sformatf("new sector %0d after the left split sector", i));
  end
  word = check_word(blank_tag, "unwritten split sector", FLAG_NO_SYNC);
  check_plain(after_blank, "new sector after the unwritten split sector");
  rfe_check_rows_done();
  rfe_check_outcomes();
  rfe_show_units();
endtask

// Split sector of two fragments whose wedge is followed by `erased` bits of
// erased track before the continuation, placed as place_sector does
function automatic flw_tb_sector place_split_after_gap(int first_len, longint erased,
                                                       output longint cont_start,
                                                       output longint wedge);
  flw_tb_sector sector = new(next_tag, LBA_W'({$urandom, $urandom}));
  longint       position = load_position;

  next_tag++;
  sector.track_start = position;
  sector.set_fragments('{first_len});
  sector.encode();
  for (int index = 0; index < 2; index++) begin
    bits_t bits = sector.expected_bits(index);
    int    codes[$];

    if (index == 1) begin
      wedge = position + WEDGE_OFFSET_BITS;
      place_wedge(wedge);
      position = wedge + media.wedge_length[$] + erased;
      cont_start = position;
    end
    expected_precomp(bits, precomp_table, codes);
    media.start_fragment(position);
    foreach (bits[k]) media.write_bit(bits[k], codes[k]);
    position += sector.fragment_bits_count(index);
  end
  load_sectors.push_back(sector);
  load_snr.push_back(DRIFT_SNR_DB);
  load_position = position + DRIFT_GAP_BITS;
  return sector;
endfunction

// Flag rises over the erased track up to 64 bits ahead of a gate window, and
// flag cycles from there to the gate's fall
task automatic ta_gap_window(logic [TAG_W-1:0] tag, logic [LBA_W-1:0] lba, bit cont, int len,
                             longint first, longint stop, output longint rises,
                             output longint ta_cycles);
  wait_head(real'(first) - 64.0);
  rises = flw_tb_probe_pkg::fe_ta_rises;
  flw_tb_probe_pkg::clear_counts();
  read_window(tag, lba, cont, len, real'(first), real'(stop) + 24.0);
  ta_cycles = flw_tb_probe_pkg::fe_ta_cycles;
endtask

// With CTRL.TA_EN set, a pop of the erased level's sign passes under the head
// with the read gate low, in the erased track between two sectors and in the
// erased track after the wedge of a split sector. In zones 0 to 3 even the
// smallest pop clips the ADC for 7 cycles or more. Neither the flag nor its
// guard may reach the next gate.
task automatic test_frontend_ta_gap();
  int               zone = $urandom_range(3);
  real              offset = (uniform() - 0.5) * 0.002;
  longint           gap_bits = longint'($urandom_range(4500, 3500));
  longint           hold_bits = longint'($urandom_range(4500, 3500));
  int               first_len = 8 * $urandom_range(1000, 200);
  longint           lead[2];
  real              amplitude[2];
  real              decay[2];
  longint           pop[2];
  longint           cont_start;
  longint           wedge;
  longint           wedge_end;
  longint           ta_cycles[2];
  longint           rises[2];
  real              servo_bit;
  flw_tb_sector     leading;
  flw_tb_sector     trailing;
  flw_tb_sector     split;
  status_t          word;

  void'($value$plusargs("zone=%d", zone));
  foreach (lead[i]) begin
    lead[i]      = longint'($urandom_range(3000, 2400));
    amplitude[i] = -1.5 - 2.5 * uniform();
    decay[i]     = 100.0 + 300.0 * uniform();
  end

  // Track: a sector, erased track, a sector, then the split sector
  load_new_track(LOAD_LEAD_BITS + 3 * (SECTOR_BITS + DRIFT_GAP_BITS) + gap_bits + hold_bits + 4000);
  load_begin(zone, DRIFT_SNR_DB, offset);
  case_setup(zone, DRIFT_SNR_DB, offset, CTRL_TA_EN);
  leading = place_sector('{}, DRIFT_SNR_DB, gap_bits);
  trailing = place_sector('{}, DRIFT_SNR_DB, DRIFT_GAP_BITS);
  split = place_split_after_gap(first_len, hold_bits, cont_start, wedge);
  wedge_end = wedge + media.wedge_length[$];
  pop[0] = trailing.track_start - lead[0];
  pop[1] = cont_start - lead[1];
  foreach (pop[i]) media.add_ta(real'(pop[i]), amplitude[i], decay[i]);
  $display("ta gap: zone %0d, offset %0.5f, %0d erased bits between sectors, pop %0.2f over %0.0f bits %0d bits ahead of the preamble",
           zone, offset, gap_bits, amplitude[0], decay[0], lead[0]);
  $display("ta gap: first fragment %0d bits, %0d erased bits after the wedge, pop %0.2f over %0.0f bits %0d bits ahead of the resync field",
           first_len, hold_bits, amplitude[1], decay[1], lead[1]);

  // Sector, erased track with the pop, next sector
  media.start_read(real'(leading.track_start) - 500.0, zone_bits_per_cycle(zone));
  drift_read(leading, leading.tag);
  flw_tb_probe_pkg::clear_counts();
  ta_gap_window(trailing.tag, trailing.lba, 1'b0, 0, trailing.track_start,
                trailing.track_start + SECTOR_BITS, rises[0], ta_cycles[0]);

  // First fragment, wedge, erased track with the pop, continuation
  read_window(split.tag, split.lba, 1'b0, first_len, real'(split.track_start),
              real'(split.track_start + split.fragment_bits_count(0)) + 24.0);
  servo_bit = zone_bits_per_cycle(zone) / 4.0;
  wait_head(real'(wedge) + servo_bit * (real'(SERVO_LEAD_BITS) - 1.0 - 11.0 * uniform()));
  tb.servo_gate <= 1'b1;
  wait_head(real'(wedge_end) + 4.0);
  tb.servo_gate <= 1'b0;
  flw_tb_probe_pkg::clear_counts();
  ta_gap_window(split.tag, split.lba, 1'b1, 0, cont_start, cont_start + split.fragment_bits_count(1),
                rises[1], ta_cycles[1]);
  media.reading = 1'b0;

  wait_delivered(3);
  check_delivery_order();
  $display("ta gap: TA flag rises in the erased track %0d and %0d, flag cycles from 64 bits ahead of the next gate to its fall %0d and %0d",
           rises[0], rises[1], ta_cycles[0], ta_cycles[1]);
  foreach (ta_cycles[i]) begin
    if (ta_cycles[i] != 0) begin
      fail($sformatf("TA flag high for %0d cycles at and after the %s gate", ta_cycles[i],
                     i == 0 ? "next sector's" : "continuation's"));
    end
  end
  check_plain(leading, "sector ahead of the erased track");
  check_plain(trailing, "sector after the pop");
  word = check_word(split.tag, "split sector after the pop", FLAG_SPLIT, FLAG_ALL, split);
  if (word.result != RESULT_CLEAN && word.result != RESULT_CORRECTED) begin
    fail($sformatf("split sector tag %0d: not decoded", split.tag));
  end
  rfe_check_rows_done();
  rfe_check_outcomes();
  rfe_show_units();
endtask

task automatic run_frontend_test(string name, inout bit found);
  found = 1'b1;
  case (name)
    "top_frontend_rows":       test_frontend_rows();
    "top_frontend_left_split": test_frontend_left_split();
    "top_frontend_ta_gap":     test_frontend_ta_gap();
    default:                   found = 1'b0;
  endcase
endtask
