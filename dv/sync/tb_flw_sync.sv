// =============================================================================
// tb_flw_sync.sv : directed sector streams through the sync unit
// =============================================================================

module tb_flw_sync;

  import flw_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int unsigned TRACK_DELAY = 24;
  localparam int unsigned DATA_WORDS = N_BITS / 8;

  int front_latency = 20;
  int lookahead = 0;  // bits after a word's last bit before it can leave the front end
  int rate_num = 7;  // bits per cycle = rate_num / rate_den
  int rate_den = 1;
  int ta_back = 8;
  int ta_fwd = 16;
  int reset_sector = -1;
  int reset_data = 0;
  bit reset_done = 1'b0;
  string test_name = "sync";

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  logic read_gate;
  frag_t frag;
  logic [23:0] zone_freq;
  logic [31:0] sync_cfg;
  eq_word_t word;
  logic ta;
  logic itr_error;
  target_t target;
  logic array_free;
  logic queue_full;
  read_mode_e mode;
  logic hold;
  logic cont;
  logic announce;
  frag_t announce_frag;
  sync_event_t sync_event;
  sample_req_t sample_req;
  logic filling;
  logic [ROW_W-1:0] fill_rows;
  logic read_idle;
  logic boundary;
  logic boundary_r;

  flw_sync #(
      .TRACK_DELAY(TRACK_DELAY)
  ) u_sync (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_read_gate    (read_gate),
      .i_frag         (frag),
      .i_zone_freq    (zone_freq),
      .i_sync_cfg     (sync_cfg),
      .i_word         (word),
      .i_ta           (ta),
      .i_itr_error    (itr_error),
      .i_target       (target),
      .i_array_free   (array_free),
      .i_queue_full   (queue_full),
      .o_mode         (mode),
      .o_hold         (hold),
      .o_cont         (cont),
      .o_announce     (announce),
      .o_announce_frag(announce_frag),
      .o_event        (sync_event),
      .o_sample_req   (sample_req),
      .o_filling      (filling),
      .o_fill_rows    (fill_rows),
      .o_read_idle    (read_idle),
      .o_boundary     (boundary)
  );

  // Boundary of the cycle that an edge ends
  always @(posedge clk) boundary_r <= boundary;

  // ===========================================================================
  // Sector content
  // ===========================================================================

  function automatic bit data_bit(int sector, int index);
    logic [31:0] mix;
    mix = 32'(index) * 32'h9E37_79B1 + 32'(sector) * 32'h85EB_CA6B;
    mix = mix ^ (mix >> 15);
    return mix[7];
  endfunction

  function automatic logic [EQ_W-1:0] data_sample(int sector, int index);
    return EQ_W'(index * 37 + sector * 11 + (index >> 7));
  endfunction

  // ===========================================================================
  // Track
  // ===========================================================================

  typedef struct {
    int tag;
    bit corrupt_sm1;
    bit corrupt_sm2;
    bit slip;
    bit lost;
    bit overrun;
    int truncate_at;  // data bits before the gate falls, -1 for none
    int split_at[$];  // fragment lengths, in data bits
    int ta_at;        // data bit of a TA pulse, -1 for none
    int ta_len;       // cycles
    int held;         // bits the gate stays high past each fragment, 0 for the usual 4
    int lead;         // noise bits from the gate to the preamble, -1 for a random count
    int flips[$];     // decisions in error, counted from the first preamble bit
    int cut;          // bits from the end of each fragment to its gate fall, -1 for the usual 4,
                      // never fewer than 8 after a postamble
    int post_fall;    // bits from the last data bit to the last gate fall, -1 for none
    int stray;        // stray continuation gates: 1 in each wedge, 2 also before the sector
    int itr_at[$];    // cycles from the first rise to each interpolator error event
  } sector_t;

  typedef struct {
    int start;
    int stop;
    int data_end;  // first bit after the data, or after the postamble of the last fragment
    frag_t frag;
    int sector;
    bit stray;     // continuation gate that must have no effect
  } fragment_t;

  bit track_bit[$];
  logic [EQ_W-1:0] track_sample[$];
  int track_data_index[$];  // data bit of the sector, or -1
  fragment_t fragments[$];
  sector_t sectors[$];

  function automatic void push_bits(logic [63:0] bits, int count);
    for (int i = count - 1; i >= 0; i--) begin
      track_bit.push_back(bits[i]);
      track_sample.push_back(EQ_W'($urandom));
      track_data_index.push_back(-1);
    end
  endfunction

  function automatic void push_tone(int count);
    for (int i = 0; i < count; i++) begin
      push_bits(64'(PREAMBLE_PATTERN[3-(i%4)]), 1);
    end
  endfunction

  function automatic void push_noise(int count);
    for (int i = 0; i < count; i++) begin
      push_bits(64'($urandom_range(1)), 1);
    end
  endfunction

  function automatic logic [15:0] corrupt(logic [15:0] mark);
    return mark ^ 16'h8421 ^ 16'h0010;
  endfunction

  // A continuation gate over erased track with a tag that no sector waits for
  function automatic void push_stray(int number, sector_t sector);
    fragment_t piece;
    push_noise(8);
    piece.start = track_bit.size();
    piece.stop = piece.start + 600;
    piece.data_end = piece.stop;
    piece.sector = number;
    piece.stray = 1'b1;
    piece.frag.tag = TAG_W'(sector.tag ^ 8'h5A);
    piece.frag.lba = '0;
    piece.frag.cont = 1'b1;
    piece.frag.len = '0;
    fragments.push_back(piece);
    push_noise(600 + $urandom_range(40, 120));
  endfunction

  function automatic void build_sector(int number, sector_t sector);
    int data_index;
    int lengths[$];
    int remaining;
    fragment_t piece;
    data_index = 0;
    lengths = sector.split_at;
    piece.stray = 1'b0;
    push_noise($urandom_range(40, 120));
    if (sector.stray == 2) push_stray(number, sector);
    for (int f = 0; f <= lengths.size(); f++) begin
      int length;
      length = (f < lengths.size()) ? lengths[f] : N_BITS - data_index;
      piece.start = track_bit.size();
      piece.sector = number;
      piece.frag.tag = TAG_W'(sector.tag);
      piece.frag.lba = LBA_W'(sector.tag * 3);
      piece.frag.cont = (f != 0);
      piece.frag.len = (f < lengths.size()) ? FRAG_LEN_W'(length) : '0;
      if (f == 0) begin
        int preamble;
        push_noise((sector.lead >= 0) ? sector.lead : $urandom_range(0, 64));
        preamble = track_bit.size();
        push_tone(PREAMBLE_BITS);
        push_bits(64'(sector.corrupt_sm1 ? corrupt(SM1_PATTERN) : SM1_PATTERN), SM_BITS);
        push_tone(GAP_BITS);
        push_bits(64'(sector.corrupt_sm2 ? corrupt(SM2_PATTERN) : SM2_PATTERN), SM_BITS);
        foreach (sector.flips[i]) track_bit[preamble+sector.flips[i]] ^= 1'b1;
      end else begin
        push_noise($urandom_range(0, 16));
        push_tone(RESYNC_BITS);
        push_bits(64'(RESYNC_PATTERN), SM_BITS);
      end
      remaining = length;
      if ((sector.truncate_at >= 0) && (data_index + length > sector.truncate_at)) begin
        remaining = sector.truncate_at - data_index;
      end
      for (int i = 0; i < remaining; i++) begin
        track_bit.push_back(data_bit(number, data_index + i));
        track_sample.push_back(data_sample(number, data_index + i));
        track_data_index.push_back(data_index + i);
      end
      data_index += remaining;
      if (remaining < length) begin
        piece.stop = track_bit.size();
        piece.data_end = piece.stop;
        fragments.push_back(piece);
        break;
      end
      if (f == lengths.size()) begin
        if (sector.slip) push_noise(1);
        push_bits(64'(POSTAMBLE_PATTERN), POSTAMBLE_BITS);
      end
      piece.data_end = track_bit.size();
      piece.stop = track_bit.size() + ((sector.held != 0) ? sector.held : 4);
      if (sector.cut >= 0) begin
        piece.stop = track_bit.size() + ((f == lengths.size()) ? 8 : sector.cut);
      end
      if ((sector.post_fall >= 0) && (f == lengths.size())) begin
        piece.stop = track_bit.size() - POSTAMBLE_BITS - int'(sector.slip) + sector.post_fall;
      end
      fragments.push_back(piece);
      push_noise($urandom_range(60, 200) + sector.held);
      if ((sector.stray != 0) && (f < lengths.size())) push_stray(number, sector);
    end
  endfunction

  // ===========================================================================
  // Stream driver
  // ===========================================================================

  // Words leave the front end a fixed number of cycles after their last bit
  typedef struct {
    longint   due;
    eq_word_t word;
  } pending_word_t;

  pending_word_t pending[$];
  longint bits_in = 0;
  int fragment_index = 0;
  bit driving = 1'b0;
  bit done_driving = 1'b0;
  int next_word = 0;
  longint rate_acc = 0;
  int ta_left = 0;
  int current_sector = -1;
  longint itr_due[$];
  bit stray_high = 1'b0;
  read_mode_e stray_mode;
  longint stray_fall = -1;

  // Data bit at the front-end input, for the erasure checks
  int data_at_input = 0;
  int ta_start_data = 0;
  int ta_end_data = 0;
  int ta_sector = -1;
  int errors = 0;

  always @(negedge clk) begin
    ta <= 1'b0;
    itr_error <= 1'b0;
    word.valid <= 1'b0;
    if (driving) begin
      longint bits_before;
      bits_before = bits_in;
      rate_acc += rate_num;
      bits_in += rate_acc / rate_den;
      rate_acc = rate_acc % rate_den;
      if (bits_in > track_bit.size()) bits_in = track_bit.size();
      if ((bits_before > 0) && (track_data_index[bits_before-1] >= 0))
        data_at_input = track_data_index[bits_before-1];

      // Gate and descriptor
      if (fragment_index < fragments.size()) begin
        fragment_t piece;
        piece = fragments[fragment_index];
        if (!read_gate && (bits_in > piece.start)) begin
          read_gate <= 1'b1;
          frag <= piece.frag;
          if (piece.stray) begin
            stray_high = 1'b1;
            stray_mode = mode;
          end else begin
            current_sector = piece.sector;
            if (!piece.frag.cont) begin
              data_at_input = 0;
              foreach (sectors[piece.sector].itr_at[i]) itr_due.push_back(cycle + sectors[piece.sector].itr_at[i]);
            end
            expect_rise(piece);
          end
        end else if (read_gate && (bits_in >= piece.stop)) begin
          read_gate <= 1'b0;
          if (piece.stray) begin
            stray_high = 1'b0;
            stray_fall = cycle;
          end else begin
            expect_fall(piece);
          end
          fragment_index++;
        end
      end else if (read_gate == 1'b0) begin
        done_driving = (bits_in >= track_bit.size());
      end

      // TA pulse in ADC time
      if ((current_sector >= 0) && (sectors[current_sector].ta_at >= 0)
          && (data_at_input >= sectors[current_sector].ta_at) && (ta_sector != current_sector)) begin
        ta_sector = current_sector;
        ta_left = sectors[current_sector].ta_len;
        ta_start_data = data_at_input;
      end
      if (ta_left > 0) begin
        ta <= 1'b1;
        ta_left--;
        if (ta_left == 0) ta_end_data = data_at_input;
      end

      // Interpolator error events
      while ((itr_due.size() > 0) && (itr_due[0] <= cycle)) begin
        itr_error <= 1'b1;
        void'(itr_due.pop_front());
      end

      // Complete words enter the latency queue
      while (8 * (next_word + 1) + lookahead <= bits_in) begin
        pending_word_t item;
        item.due = cycle + front_latency;
        item.word.valid = 1'b1;
        for (int l = 0; l < LANES; l++) begin
          item.word.decision[l] = track_bit[8*next_word+l];
          item.word.sample[l]   = track_sample[8*next_word+l];
        end
        pending.push_back(item);
        next_word++;
      end
    end
    if ((pending.size() > 0) && (pending[0].due <= cycle)) begin
      word <= pending.pop_front().word;
    end
  end

  // ===========================================================================
  // Expectations
  // ===========================================================================

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // Mode timing after a rise
  longint rise_cycle = -1;
  int acq_len = 0;
  bit expect_hold = 1'b0;
  longint fall_cycle = -1;
  int announced = 0;
  int expected_announces = 0;
  fragment_t live_piece;
  longint flight_from = -1;

  // The continuation flag of the last taken rise, from the cycle of its mode
  bit cont_before = 1'b0;
  bit cont_after = 1'b0;
  longint cont_from = 0;
  int cont_checked = 0;

  function automatic void expect_rise(fragment_t piece);
    cont_before = cont_after;
    cont_after  = piece.frag.cont;
    cont_from   = cycle + 1;
    rise_cycle  = cycle;
    live_piece  = piece;
    flight_from = cycle + 2;
    acq_len = piece.frag.cont ? int'(zone_freq[23:20]) : int'(zone_freq[23:19]);
    if (!piece.frag.cont) expected_announces++;
  endfunction

  // Both marks corrupted, so the search ends at its window
  function automatic bit blank(sector_t sector);
    return sector.corrupt_sm1 && sector.corrupt_sm2 && !sector.overrun && !sector.lost;
  endfunction

  // A gate held past the data, or past a search without a mark, must have
  // ended the mode before it falls
  function automatic void expect_fall(fragment_t piece);
    read_mode_e want;
    fall_cycle  = cycle;
    expect_hold = (piece.frag.len != 0);
    want = expect_hold ? MODE_HOLD : MODE_IDLE;
    if (blank(sectors[piece.sector]) && !piece.frag.cont && (mode != MODE_HOLD)) begin
      fail($sformatf("mode %s at the fall of a gate after a search without a mark", mode.name()));
    end
    if ((sectors[piece.sector].held != 0) && (mode != want)) begin
      fail($sformatf("mode %s at the fall of a gate held past the data, expected %s", mode.name(),
                     want.name()));
    end
  endfunction

  // The gate is driven at a negedge and first seen high at the next edge
  always @(negedge clk) begin
    if (rst_n && (rise_cycle >= 0)) begin
      longint age;
      read_mode_e want;
      age = cycle - rise_cycle;
      if ((age >= 1) && (age <= acq_len)) want = MODE_GAIN_ACQ;
      else if ((age > acq_len) && (age <= 2 * acq_len)) want = MODE_TIMING_ACQ;
      else want = MODE_SYNC_SEARCH;
      if ((age >= 1) && (age <= 2 * acq_len) && (mode != want)) begin
        fail($sformatf(
             "mode %s at %0d cycles after the rise, expected %s", mode.name(), age, want.name()));
      end
      // The mode ends under a held gate only once the data have passed
      if ((age > 2 * acq_len) && (mode != MODE_SYNC_SEARCH) && (mode != MODE_DATA)
          && read_gate) begin
        if ((mode == MODE_HOLD) && blank(sectors[live_piece.sector])) begin
          if (!hold) fail("hold low after a search without a mark");
        end else if ((mode != (live_piece.frag.len != 0 ? MODE_HOLD : MODE_IDLE))
            || (bits_in < live_piece.data_end)) begin
          fail($sformatf("mode %s in the search", mode.name()));
        end else if ((mode == MODE_HOLD) && !hold) begin
          fail("hold low after the fragment under a held gate");
        end
      end
      if (age == 1) begin
        if (announce != !frag.cont) fail("announce pulse missing or extra");
        if (announce && !boundary_r) fail("no boundary in the announcement cycle");
        if (boundary) fail("boundary in the cycle after a rise");
        if (announce && (announce_frag != frag)) fail("announced descriptor differs");
      end
    end
    if (rst_n && (fall_cycle >= 0) && (cycle == fall_cycle + 2)) begin
      if (mode != (expect_hold ? MODE_HOLD : MODE_IDLE)) begin
        fail($sformatf("mode %s after the gate fall", mode.name()));
      end
      if (expect_hold && !hold) fail("hold low in a wedge");
      rise_cycle = -1;
    end
    if (rst_n && announce) announced++;

    // Set at every taken rise with the mode, and kept until the next one
    if (rst_n) begin
      bit want_cont;
      want_cont = (cycle >= cont_from) ? cont_after : cont_before;
      if (cont !== want_cont) begin
        fail($sformatf("o_cont %0d in mode %s, expected %0d", cont, mode.name(), want_cont));
      end
      if (cont_after && (cycle >= cont_from)) cont_checked++;
    end

    // A stray continuation leaves the mode as it was, with the hold
    if (rst_n && (stray_high || ((stray_fall >= 0) && (cycle <= stray_fall + 3)))) begin
      if (mode != stray_mode) begin
        fail($sformatf("mode %s under a stray continuation gate, expected %s", mode.name(),
                       stray_mode.name()));
      end
      if ((stray_mode == MODE_HOLD) && !hold) fail("hold low under a stray continuation gate");
      if (announce) fail("announcement at a stray continuation gate");
    end
  end

  // ===========================================================================
  // Event and row checks
  // ===========================================================================

  int sector_seen = 0;
  int rows_written = 0;
  bit started = 1'b0;
  int events = 0;
  int start_events = 0;
  int end_events = 0;

  function automatic logic [SAMPLE_ROW_W-1:0] expected_row(int sector, int row);
    logic [SAMPLE_ROW_W-1:0] value;
    for (int i = 0; i < Z; i++) begin
      value[EQ_W*i+:EQ_W] = data_sample(sector, Z * row + i);
    end
    return value;
  endfunction

  always @(negedge clk) begin

    // Idle only with no sector between its rise and its last event
    if (rst_n && read_idle && (mode == MODE_HOLD)) fail("o_read_idle high in a hold");
    if (rst_n && read_idle && (reset_sector < 0) && (current_sector >= 0) && (flight_from >= 0)
        && (cycle >= flight_from) && !sectors[current_sector].lost
        && (sector_seen <= current_sector)) begin
      fail($sformatf("o_read_idle high with sector %0d in flight", current_sector));
    end

    if (rst_n && sample_req.en) begin
      if (!started) fail("row written before the data start");
      if (!sample_req.we) fail("row read by the sync unit");
      if (int'(sample_req.row) != rows_written) begin
        fail($sformatf("row %0d written, expected %0d", sample_req.row, rows_written));
      end
      if (sample_req.wdata != expected_row(sector_seen, int'(sample_req.row))) begin
        fail($sformatf("sector %0d row %0d content differs", sector_seen, sample_req.row));
      end
      rows_written++;
      if (int'(fill_rows) != rows_written) begin
        fail($sformatf("fill %0d after %0d rows", fill_rows, rows_written));
      end
    end
    if (rst_n && (sync_event.kind != SYNC_EVT_NONE)) begin
      sector_t sector;
      events++;
      while ((sector_seen < sectors.size()) && (sectors[sector_seen].lost
             || (reset_done && (sector_seen == reset_sector))))
      sector_seen++;
      if (sector_seen >= sectors.size()) begin
        fail("event with no sector left");
      end else begin
        sector = sectors[sector_seen];
        if (int'(sync_event.frag.tag) != sector.tag) begin
          fail($sformatf("event for tag %0d, expected %0d", sync_event.frag.tag, sector.tag));
        end
        if (sync_event.kind == SYNC_EVT_DATA_START) begin
          start_events++;
          if (started) fail("second data start");
          started = 1'b1;
          rows_written = 0;
          if (sync_event.sm1_missed != sector.corrupt_sm1) fail("sm1_missed at the start");
        end else begin
          end_events++;
          check_end(sector);
          started = 1'b0;
          sector_seen++;
        end
      end
    end
  end

  function automatic void check_end(sector_t sector);
    bit want_data;
    string who;
    who = $sformatf("tag %0d", sector.tag);
    want_data = !sector.overrun && (sector.truncate_at < 0)
              && !(sector.corrupt_sm1 && sector.corrupt_sm2);
    if (want_data != (sync_event.kind == SYNC_EVT_DATA_END)) begin
      fail($sformatf("%s ended with %s", who, sync_event.kind.name()));
    end
    if (sync_event.overrun != sector.overrun) fail({who, " overrun flag"});
    if (sync_event.no_sync != (sector.corrupt_sm1 && sector.corrupt_sm2 && !sector.overrun))
      fail({who, " no_sync flag"});
    if (sync_event.truncated != ((sector.truncate_at >= 0) && !sector.overrun))
      fail({who, " truncated flag"});
    if (sync_event.itr_error != (sector.itr_at.size() != 0)) fail({who, " itr_error flag"});
    if (want_data) begin
      if (rows_written != COLUMNS) fail($sformatf("%s: %0d rows written", who, rows_written));
      // A gate cut inside the postamble leaves it unchecked
      if (sync_event.cycle_slip != (sector.slip || (sector.post_fall >= 0)))
        fail({who, " cycle_slip flag"});
      if (sync_event.sm1_missed != sector.corrupt_sm1) fail({who, " sm1_missed flag"});
      if (sync_event.split != (sector.split_at.size() != 0)) fail({who, " split flag"});
      if (sync_event.target != target) fail({who, " target snapshot"});
    end
    if ((sector.truncate_at >= 0) && !sector.overrun) begin
      if (rows_written < (sector.truncate_at / 8) / 32) begin
        fail($sformatf("%s truncated with only %0d rows", who, rows_written));
      end
    end
    if (sector.overrun && (rows_written != 0)) fail({who, " overrun wrote rows"});
    if (sector.ta_at >= 0) begin
      int start;
      int stop;
      start = int'(sync_event.erasure.erase_start);
      stop  = start + int'(sync_event.erasure.erase_len);
      if (!sync_event.ta) fail({who, " TA not flagged"});
      if ((start > ta_start_data) || (start < ta_start_data - 8 * ta_back - 8 * 8 * (front_latency + 4)))
        fail($sformatf("%s erasure start %0d for a TA at %0d", who, start, ta_start_data));
      if ((stop < start) || (stop > ta_end_data + 8 * ta_fwd + 8))
        fail($sformatf("%s erasure end %0d for a TA ending at %0d", who, stop, ta_end_data));
      if (stop <= ta_start_data - 8 * ta_back) fail({who, " erasure ends before the TA"});
    end else if (sync_event.ta || (sync_event.erasure != '0)) begin
      fail({who, " erasure without a TA"});
    end
  endfunction

  // ===========================================================================
  // Sequences
  // ===========================================================================

  function automatic sector_t plain(int tag);
    sector_t sector;
    sector.tag = tag;
    sector.corrupt_sm1 = 1'b0;
    sector.corrupt_sm2 = 1'b0;
    sector.slip = 1'b0;
    sector.lost = 1'b0;
    sector.overrun = 1'b0;
    sector.truncate_at = -1;
    sector.split_at = {};
    sector.ta_at = -1;
    sector.ta_len = 0;
    sector.held = 0;
    sector.lead = -1;
    sector.flips = {};
    sector.cut = -1;
    sector.post_fall = -1;
    sector.stray = 0;
    sector.itr_at = {};
    return sector;
  endfunction

  initial begin
    sector_t sector;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("LATENCY=%d", front_latency));
    void'($value$plusargs("LOOKAHEAD=%d", lookahead));
    void'($value$plusargs("RATE_NUM=%d", rate_num));
    void'($value$plusargs("RATE_DEN=%d", rate_den));
    void'($value$plusargs("RESET_SECTOR=%d", reset_sector));
    void'($value$plusargs("RESET_DATA=%d", reset_data));
    if ((front_latency > TRACK_DELAY - 2) || (front_latency < TRACK_DELAY - 6))
      $fatal(1, "front latency outside the track delay window");

    // Zone frequency from the rate: 8 / bits per cycle in Q2.22
    zone_freq = 24'((64'(8 * rate_den) << 22) / 64'(rate_num));
    sync_cfg = {8'(ta_fwd), 8'(ta_back), 4'd0, 4'd3, 4'd0, 4'd2};
    target = 16'h1A2B;
    array_free = 1'b1;
    queue_full = 1'b0;
    read_gate = 1'b0;
    frag = '0;

    // Sector lists
    unique case (test_name)
      "sync_marks": begin
        sectors.push_back(plain(1));
        sector = plain(2);
        sector.corrupt_sm1 = 1'b1;
        sectors.push_back(sector);
        sector = plain(3);
        sector.corrupt_sm1 = 1'b1;
        sector.corrupt_sm2 = 1'b1;
        sectors.push_back(sector);
        sectors.push_back(plain(4));
      end
      "sync_slip": begin
        sector = plain(5);
        sector.slip = 1'b1;
        sectors.push_back(sector);
        sectors.push_back(plain(6));
      end
      "sync_trunc": begin
        sector = plain(7);
        sector.truncate_at = 8 * $urandom_range(100, 4000);
        sectors.push_back(sector);
        sectors.push_back(plain(8));
      end
      "sync_split": begin
        sector = plain(9);
        sector.split_at = {8 * $urandom_range(10, 2000), 8 * $urandom_range(10, 2000)};
        sectors.push_back(sector);
        sector = plain(10);
        sector.split_at = {8 * $urandom_range(2000, 4000)};
        sectors.push_back(sector);
        sectors.push_back(plain(11));
      end
      "sync_overrun": begin
        sector = plain(12);
        sector.overrun = 1'b1;
        sectors.push_back(sector);
        sector = plain(13);
        sector.lost = 1'b1;
        sectors.push_back(sector);
        sectors.push_back(plain(14));
      end
      "sync_reset": begin
        sectors.push_back(plain(20));
        sectors.push_back(plain(21));
        sectors.push_back(plain(22));
      end
      "sync_held": begin
        sector = plain(23);
        sector.held = $urandom_range(400, 900);
        sectors.push_back(sector);
        sector = plain(24);
        sector.split_at = {8 * $urandom_range(10, 2000)};
        sector.held = $urandom_range(400, 900);
        sectors.push_back(sector);
        sectors.push_back(plain(25));
      end
      "sync_early": begin

        // Decision errors of track 78, sector 3 of the slip runner (zone 7,
        // +0.2%, 4.87 dB), where the tone ending at preamble bit 63 came
        // within 2 of SM2. The search opens 25 bits later in the preamble here
        // than at the top level, so as many noise bits ahead of the preamble
        // put the first armed word on bits 57 to 64, as in that run.
        sectors.push_back(plain(26));
        sector = plain(27);
        sector.lead = 25;
        sector.flips = {0, 7, 29, 37, 39, 41, 49, 50, 57, 61, 63, 69, 73};
        sectors.push_back(sector);
        sectors.push_back(plain(28));
      end
      "sync_blank": begin

        // An unwritten sector read with the gate over its whole length
        sectors.push_back(plain(30));
        sector = plain(31);
        sector.corrupt_sm1 = 1'b1;
        sector.corrupt_sm2 = 1'b1;
        sectors.push_back(sector);
        sector = plain(32);
        sector.split_at = {8 * $urandom_range(10, 2000)};
        sector.corrupt_sm1 = 1'b1;
        sector.corrupt_sm2 = 1'b1;
        sectors.push_back(sector);
        sectors.push_back(plain(33));
      end
      "sync_cut": begin

        // Gates first seen low just after the last data bit of a fragment,
        // 8 bits after the last postamble bit, and inside the postamble
        sector = plain(34);
        sector.split_at = {8 * $urandom_range(10, 1000), 8 * $urandom_range(10, 1000),
                           8 * $urandom_range(10, 1000), 8 * $urandom_range(10, 1000)};
        sector.cut = 0;
        sectors.push_back(sector);
        sector = plain(45);
        sector.split_at = {8 * $urandom_range(10, 1000), 8 * $urandom_range(10, 1000),
                           8 * $urandom_range(10, 1000)};
        sector.cut = 0;
        sectors.push_back(sector);
        sector = plain(35);
        sector.cut = 0;
        sectors.push_back(sector);
        sector = plain(36);
        sector.split_at = {8 * $urandom_range(10, 4000)};
        sector.cut = 0;
        sector.post_fall = $urandom_range(0, POSTAMBLE_BITS / 2);
        sectors.push_back(sector);
        sector = plain(37);
        sector.cut = 0;
        sectors.push_back(sector);
      end
      "sync_stray": begin

        // Continuation gates with another tag in the wedges, and one with no
        // sector pending
        sector = plain(38);
        sector.split_at = {8 * $urandom_range(10, 2000), 8 * $urandom_range(10, 2000)};
        sector.stray = 1;
        sectors.push_back(sector);
        sector = plain(39);
        sector.stray = 2;
        sectors.push_back(sector);
        sector = plain(40);
        sector.split_at = {8 * $urandom_range(10, 4000)};
        sector.stray = 2;
        sectors.push_back(sector);
      end
      "sync_itr": begin

        // Error events in a sector's acquisition, ahead of its delayed rise
        sector = plain(41);
        sector.itr_at = {$urandom_range(2, TRACK_DELAY - 4)};
        sectors.push_back(sector);
        sectors.push_back(plain(42));
        sector = plain(43);
        sector.itr_at = {$urandom_range(2, 8), $urandom_range(9, TRACK_DELAY - 4)};
        sectors.push_back(sector);
        sectors.push_back(plain(44));
      end
      "sync_ta": begin
        sector = plain(15);
        sector.ta_at = 8 * $urandom_range(100, 4000);
        sector.ta_len = 20;
        sectors.push_back(sector);
        sectors.push_back(plain(16));
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    foreach (sectors[i]) build_sector(i, sectors[i]);

    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    driving = 1'b1;

    // Overrun and lost sectors are set up while their marks pass
    fork
      begin
        foreach (sectors[i]) begin
          wait (current_sector == i);
          array_free = !sectors[i].overrun;
          queue_full = sectors[i].lost;
        end
      end
    join_none

    // Reset inside a data field; the stream keeps running through it
    if (reset_sector >= 0) begin
      wait ((current_sector == reset_sector) && (data_at_input >= reset_data));
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      if (sector_seen == reset_sector) sector_seen++;
      reset_done = 1'b1;
      started = 1'b0;
      rows_written = 0;
      rise_cycle = -1;
      fall_cycle = -1;
      cont_before = 1'b0;
      cont_after = 1'b0;
      rst_n = 1'b1;
    end

    wait (done_driving);
    repeat (TRACK_DELAY + front_latency + 20) @(negedge clk);
    while ((sector_seen < sectors.size()) && (sectors[sector_seen].lost
           || (reset_done && (sector_seen == reset_sector))))
    sector_seen++;
    if (sector_seen != sectors.size())
      fail($sformatf("%0d of %0d sectors reported", sector_seen, sectors.size()));
    if (announced != expected_announces)
      fail($sformatf("%0d announcements, expected %0d", announced, expected_announces));
    if (!read_idle || !boundary) fail("not idle at the end");
    foreach (fragments[i]) begin
      if (fragments[i].frag.cont && !fragments[i].stray && (cont_checked == 0))
        fail("o_cont never seen high for a continuation");
    end
    $display("%s: %0d sectors, %0d events (%0d starts, %0d ends)", test_name, sectors.size(),
             events, start_events, end_events);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
