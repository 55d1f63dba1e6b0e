// =============================================================================
// flw_buf_merge.sv : multi-read averaging merge engine
// =============================================================================

module flw_buf_merge
  import flw_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start,
    input  merge_cmd_t                       i_cmd,
    input  logic                             i_clear,
    output logic                             o_busy,
    output logic                             o_done,
    output merge_result_t                    o_result,
    output sample_req_t                      o_read_req,
    input  logic          [SAMPLE_ROW_W-1:0] i_read_rdata,
    output sample_req_t                      o_acc_sample_req,
    input  logic          [SAMPLE_ROW_W-1:0] i_acc_sample_rdata,
    output llr_req_t                         o_acc_llr_req,
    input  logic          [   LLR_ROW_W-1:0] i_acc_llr_rdata
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned MERGE_LANES = 16;
  localparam int unsigned GROUPS = Z / MERGE_LANES;
  localparam int unsigned STEP_W = $clog2(GROUPS);
  localparam int unsigned ROW_SHIFT = $clog2(Z);
  localparam int unsigned DISAGREE_W = $clog2(Z) + 1;
  localparam int unsigned PART_W = $clog2(MERGE_LANES) + 1;
  localparam int unsigned SHIFT_MIN = 7;
  localparam int unsigned SHIFTS = 6;
  localparam int unsigned SHIFT_SEL_W = $clog2(SHIFTS);
  localparam int unsigned LOW_W = AVG_MANTISSA_W;
  localparam int unsigned HIGH_W = AVG_SUM_W - LOW_W;
  localparam int unsigned PRODUCT_W = AVG_SUM_W + AVG_MANTISSA_W + 1;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - SHIFT_MIN;
  localparam int AVG_MIN = -(2 ** (EQ_W - 1));
  localparam int AVG_MAX = 2 ** (EQ_W - 1) - 1;
  localparam logic [ROW_W-1:0] ALL_ROWS = ROW_W'(COLUMNS);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(COLUMNS - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(GROUPS - 1);
  localparam logic [AVG_COUNT_W-1:0] MAX_COUNT = AVG_COUNT_W'(AVG_MAX_READS);

  typedef logic signed [AVG_SUM_W-1:0] sum_t;
  typedef logic signed [EQ_W-1:0] sample_t;
  typedef logic [AVG_COUNT_W-1:0] count_t;

  // One position of the row buffer: the sum, then the new sample or average
  typedef struct packed {
    sum_t    sum;
    sample_t sample;
  } entry_t;

  typedef entry_t [MERGE_LANES-1:0] group_t;

  // One position between the lane stages: the sum split at bit 8, each part
  // times the mantissa
  typedef struct packed {
    sum_t                                    sum;
    sample_t sample;
    logic signed [HIGH_W+AVG_MANTISSA_W-1:0] high;
    logic [LOW_W+AVG_MANTISSA_W-1:0]         low;
  } partial_t;

  typedef partial_t [MERGE_LANES-1:0] partial_group_t;

  typedef enum logic [1:0] {
    ROW_KEEP  = 2'd0,
    ROW_FRESH = 2'd1,
    ROW_ADD   = 2'd2
  } row_mode_e;

  // What the lanes do with one row
  typedef struct packed {
    row_mode_e                 mode;
    logic                      raw;
    logic [AVG_MANTISSA_W-1:0] mantissa;
    logic [SHIFT_SEL_W-1:0]    shift;
  } row_cfg_t;

  // ===========================================================================
  // Reciprocal table
  // ===========================================================================

  // Hand-typed: M = round(2^S / c), with S the one shift that puts M in
  // 128..255. Entry 0 is not used, because a row of count zero stays raw.
  // verilog_format: off
  localparam logic [AVG_MANTISSA_W-1:0] MANTISSA [AVG_MAX_READS+1] = '{
    8'd0,   8'd128, 8'd128, 8'd171, 8'd128, 8'd205, 8'd171, 8'd146,
    8'd128, 8'd228, 8'd205, 8'd186, 8'd171, 8'd158, 8'd146, 8'd137,
    8'd128, 8'd241, 8'd228, 8'd216, 8'd205, 8'd195, 8'd186, 8'd178,
    8'd171, 8'd164, 8'd158, 8'd152, 8'd146, 8'd141, 8'd137, 8'd132
  };
  localparam logic [AVG_SHIFT_W-1:0] SHIFT [AVG_MAX_READS+1] = '{
    4'd0,   4'd7,   4'd8,   4'd9,   4'd9,   4'd10,  4'd10,  4'd10,
    4'd10,  4'd11,  4'd11,  4'd11,  4'd11,  4'd11,  4'd11,  4'd11,
    4'd11,  4'd12,  4'd12,  4'd12,  4'd12,  4'd12,  4'd12,  4'd12,
    4'd12,  4'd12,  4'd12,  4'd12,  4'd12,  4'd12,  4'd12,  4'd12
  };
  // verilog_format: on

  // ===========================================================================
  // Pass control
  // ===========================================================================

  logic busy_r;
  logic done_r;
  logic fetch_r;
  logic [ROW_W-1:0] fetch_row_r;
  logic [ROW_W-1:0] data_row_r;
  logic [BUF_READ_LATENCY-1:0] arrive_r;
  logic part_valid_r;
  logic pend_valid_r;
  logic run_r;
  logic [STEP_W-1:0] step_r;
  logic [ROW_W-1:0] comp_row_r;
  logic write_r;

  logic start;
  logic arrive;
  logic load;
  logic last_write;

  assign start      = i_start && !busy_r;
  assign arrive     = arrive_r[BUF_READ_LATENCY-1];
  assign load       = pend_valid_r && !run_r;
  assign last_write = write_r && (comp_row_r == LAST_ROW);

  // A row is fetched in the cycle after its predecessor is loaded. Only one
  // row is then in flight, so its read data hold until its own load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      done_r       <= 1'b0;
      fetch_r      <= 1'b0;
      arrive_r     <= '0;
      part_valid_r <= 1'b0;
      pend_valid_r <= 1'b0;
      run_r        <= 1'b0;
      write_r      <= 1'b0;
    end else begin
      done_r       <= last_write;
      fetch_r      <= start || (load && (fetch_row_r != ALL_ROWS));
      arrive_r     <= {arrive_r[BUF_READ_LATENCY-2:0], fetch_r};
      part_valid_r <= arrive;
      write_r      <= run_r && (step_r == LAST_STEP);
      if (start) begin
        busy_r <= 1'b1;
      end else if (last_write) begin
        busy_r <= 1'b0;
      end
      if (part_valid_r) begin
        pend_valid_r <= 1'b1;
      end else if (load) begin
        pend_valid_r <= 1'b0;
      end
      if (load) begin
        run_r <= 1'b1;
      end else if (run_r && (step_r == LAST_STEP)) begin
        run_r <= 1'b0;
      end
    end
  end

  // The load is the row's first step, and steps 1 to 15 follow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_row_r <= '0;
      step_r      <= '0;
    end else begin
      if (start) begin
        fetch_row_r <= '0;
      end else if (fetch_r) begin
        fetch_row_r <= fetch_row_r + 1'b1;
      end
      if (load) begin
        step_r <= STEP_W'(1);
      end else if (run_r) begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_row_r <= '0;
      comp_row_r <= '0;
    end else begin
      if (fetch_r) begin
        data_row_r <= fetch_row_r;
      end
      if (load) begin
        comp_row_r <= data_row_r;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;

  // ===========================================================================
  // Settings of the pass
  // ===========================================================================

  // The span is kept as its first and last data bit, empty when its length
  // is zero
  logic [AVG_LIMIT_W-1:0] sign_limit_r;
  logic span_any_r;
  logic [BIT_IDX_W:0] span_lo_r;
  logic [BIT_IDX_W:0] span_hi_r;
  logic [BIT_IDX_W:0] span_hi;

  assign span_hi = i_cmd.erasure.erase_start + i_cmd.erasure.erase_len - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sign_limit_r <= '0;
      span_any_r   <= 1'b0;
      span_lo_r    <= '0;
      span_hi_r    <= '0;
    end else if (start) begin
      sign_limit_r <= i_cmd.sign_limit;
      span_any_r   <= (i_cmd.erasure.erase_len != '0);
      span_lo_r    <= i_cmd.erasure.erase_start;
      span_hi_r    <= span_hi;
    end
  end

  // ===========================================================================
  // Sign check and row decision
  // ===========================================================================

  // Disagreements are counted in two steps: sixteen partial counts from the
  // read data, then their total against the limit
  logic [MERGE_LANES-1:0][PART_W-1:0] part_r;

  always_ff @(posedge i_clk) begin
    if (arrive) begin
      for (int g = 0; g < GROUPS; g++) begin
        logic [PART_W-1:0] part;
        part = '0;
        for (int l = 0; l < MERGE_LANES; l++) begin
          int position;
          position = g * MERGE_LANES + l;
          part = part + PART_W'(i_read_rdata[position*EQ_W+EQ_W-1]
                                ^ i_acc_llr_rdata[position*LLR_FIELD_W+LLR_FIELD_W-1]);
        end
        part_r[g] <= part;
      end
    end
  end

  // Per-row counts
  count_t [COLUMNS-1:0] count_r;
  count_t count_now;
  logic [DISAGREE_W-1:0] disagree;
  logic row_erased;
  logic row_rejected;
  count_t count_next;
  row_cfg_t cfg_next;

  // A row past the last reads zero, so the read never leaves the counts
  assign count_now = (data_row_r <= LAST_ROW) ? count_r[data_row_r] : '0;

  always_comb begin
    disagree = '0;
    for (int g = 0; g < GROUPS; g++) begin
      disagree = disagree + DISAGREE_W'(part_r[g]);
    end
    row_erased = span_any_r && ({1'b0, data_row_r, ROW_SHIFT'(0)} <= span_hi_r)
               && ({1'b0, data_row_r, {ROW_SHIFT{1'b1}}} >= span_lo_r);
    row_rejected = !row_erased && (count_now != '0) && (disagree > DISAGREE_W'(sign_limit_r));
    cfg_next = '0;
    count_next = count_now;
    if (row_erased || row_rejected) begin
      cfg_next.mode = ROW_KEEP;
    end else if (count_now == '0) begin
      cfg_next.mode = ROW_FRESH;
      count_next = count_t'(1);
    end else begin
      cfg_next.mode = ROW_ADD;
      count_next = count_now + 1'b1;
    end
    cfg_next.raw      = (count_next == '0);
    cfg_next.mantissa = MANTISSA[count_next];
    cfg_next.shift    = SHIFT_SEL_W'(SHIFT[count_next] - SHIFT_MIN);
  end

  row_cfg_t pend_cfg_r;
  count_t pend_count_r;
  logic [AVG_LIMIT_W-1:0] rejected_r;
  logic zero_any_r;
  logic [ROW_W-1:0] zero_first_r;
  logic [ROW_W-1:0] zero_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_cfg_r   <= '0;
      pend_count_r <= '0;
    end else if (part_valid_r) begin
      pend_cfg_r   <= cfg_next;
      pend_count_r <= count_next;
    end
  end

  // Rejected rows and the rows left at count zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rejected_r   <= '0;
      zero_any_r   <= 1'b0;
      zero_first_r <= '0;
      zero_last_r  <= '0;
    end else if (start) begin
      rejected_r <= '0;
      zero_any_r <= 1'b0;
    end else if (part_valid_r) begin
      if (row_rejected) begin
        rejected_r <= rejected_r + 1'b1;
      end
      if (count_next == '0) begin
        zero_any_r  <= 1'b1;
        zero_last_r <= data_row_r;
        if (!zero_any_r) begin
          zero_first_r <= data_row_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else if (load) begin
      count_r[data_row_r] <= pend_count_r;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  function automatic partial_t lane_products(entry_t entry, row_mode_e mode,
                                             logic [AVG_MANTISSA_W-1:0] mantissa);
    sum_t sum;
    partial_t result;

    case (mode)
      ROW_ADD:   sum = entry.sum + sum_t'(entry.sample);
      ROW_FRESH: sum = sum_t'(entry.sample);
      default:   sum = entry.sum;
    endcase

    result.sum    = sum;
    result.sample = entry.sample;
    result.high   = $signed(sum[AVG_SUM_W-1:LOW_W]) * $signed({1'b0, mantissa});
    result.low    = sum[LOW_W-1:0] * mantissa;
    return result;
  endfunction

  function automatic entry_t lane_average(partial_t partial, logic raw,
                                          logic [SHIFT_SEL_W-1:0] shift);
    logic signed [PRODUCT_W-1:0] high;
    logic signed [PRODUCT_W-1:0] low;
    logic signed [PRODUCT_W-1:0] product;
    logic signed [PRODUCT_W-1:0] rounded;
    logic signed [QUOTIENT_W-1:0] quotient;
    entry_t result;

    high       = PRODUCT_W'(partial.high);
    low        = PRODUCT_W'(partial.low);
    product    = (high <<< LOW_W) + low;
    rounded    = product + (PRODUCT_W'(1) << (SHIFT_MIN - 1 + 32'(shift)));
    quotient   = QUOTIENT_W'(rounded >>> (SHIFT_MIN + 32'(shift)));

    result.sum = partial.sum;
    if (raw) begin
      result.sample = partial.sample;
    end else if (quotient > QUOTIENT_W'(AVG_MAX)) begin
      result.sample = sample_t'(AVG_MAX);
    end else if (quotient < QUOTIENT_W'(AVG_MIN)) begin
      result.sample = sample_t'(AVG_MIN);
    end else begin
      result.sample = sample_t'(quotient);
    end
    return result;
  endfunction

  // ===========================================================================
  // Row buffer
  // ===========================================================================

  // The lanes take the first group from the read data in the load cycle and
  // the others from the bottom of the buffer, which moves down one group a
  // cycle while the results enter at the top a cycle later. The finished row
  // is written in the next row's load cycle, from buffer groups 1 to 15 and
  // with its last group straight from the second lane stage.
  group_t [GROUPS-1:0] buffer_r;
  row_cfg_t comp_cfg_r;
  row_mode_e lane_mode;
  logic [AVG_MANTISSA_W-1:0] lane_mantissa;
  group_t lane_in;
  partial_group_t lane_partial;
  partial_group_t partial_r;
  group_t lane_out;
  group_t [GROUPS-1:0] loaded;
  group_t [GROUPS-1:0] finished;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int l = 0; l < MERGE_LANES; l++) begin
        int position;
        position = g * MERGE_LANES + l;
        loaded[g][l].sample = i_read_rdata[position*EQ_W+:EQ_W];
        loaded[g][l].sum = {
          i_acc_llr_rdata[position*LLR_FIELD_W+:LLR_FIELD_W],
          i_acc_sample_rdata[position*EQ_W+:EQ_W]
        };
      end
    end
  end

  assign lane_in       = load ? loaded[0] : buffer_r[0];
  assign lane_mode     = load ? pend_cfg_r.mode : comp_cfg_r.mode;
  assign lane_mantissa = load ? pend_cfg_r.mantissa : comp_cfg_r.mantissa;

  // Lane stages
  always_comb begin
    for (int l = 0; l < MERGE_LANES; l++) begin
      lane_partial[l] = lane_products(lane_in[l], lane_mode, lane_mantissa);
    end
  end

  always_ff @(posedge i_clk) begin
    partial_r <= lane_partial;
  end

  // The second stage always works on the row of comp_cfg_r, since the
  // settings change at a load, one cycle after the first stage took them
  always_comb begin
    for (int l = 0; l < MERGE_LANES; l++) begin
      lane_out[l] = lane_average(partial_r[l], comp_cfg_r.raw, comp_cfg_r.shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_cfg_r <= '0;
    end else if (load) begin
      comp_cfg_r <= pend_cfg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      for (int g = 0; g < GROUPS - 1; g++) begin
        buffer_r[g] <= loaded[g+1];
      end
      buffer_r[GROUPS-1] <= lane_out;
    end else if (run_r) begin
      for (int g = 0; g < GROUPS - 1; g++) begin
        buffer_r[g] <= buffer_r[g+1];
      end
      buffer_r[GROUPS-1] <= lane_out;
    end
  end

  // ===========================================================================
  // Array requests
  // ===========================================================================

  // Fetches and writes never share a cycle. The accumulator is written only
  // for a row whose sum changed.
  logic acc_write;
  logic [SAMPLE_ROW_W-1:0] average_row;
  logic [SAMPLE_ROW_W-1:0] sum_low_row;
  logic [LLR_ROW_W-1:0] sum_high_row;

  assign acc_write = write_r && (comp_cfg_r.mode != ROW_KEEP);

  always_comb begin
    for (int g = 0; g < GROUPS - 1; g++) begin
      finished[g] = buffer_r[g+1];
    end
    finished[GROUPS-1] = lane_out;
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int l = 0; l < MERGE_LANES; l++) begin
        int   position;
        sum_t sum;
        position = g * MERGE_LANES + l;
        sum = finished[g][l].sum;
        average_row[position*EQ_W+:EQ_W] = finished[g][l].sample;
        sum_low_row[position*EQ_W+:EQ_W] = sum[EQ_W-1:0];
        sum_high_row[position*LLR_FIELD_W+:LLR_FIELD_W] = sum[AVG_SUM_W-1:EQ_W];
      end
    end
  end

  always_comb begin
    o_read_req.en             = fetch_r || write_r;
    o_read_req.we             = write_r;
    o_read_req.row            = write_r ? comp_row_r : fetch_row_r;
    o_read_req.wdata          = average_row;

    o_acc_sample_req.en       = fetch_r || acc_write;
    o_acc_sample_req.we       = acc_write;
    o_acc_sample_req.row      = acc_write ? comp_row_r : fetch_row_r;
    o_acc_sample_req.wdata    = sum_low_row;

    o_acc_llr_req.rd_en       = fetch_r;
    o_acc_llr_req.rd_row      = fetch_row_r;
    o_acc_llr_req.rd_quarters = '1;
    o_acc_llr_req.wr_en       = acc_write;
    o_acc_llr_req.wr_row      = comp_row_r;
    o_acc_llr_req.wr_quarters = '1;
    o_acc_llr_req.wr_data     = sum_high_row;
  end

  // ===========================================================================
  // Pass results
  // ===========================================================================

  // The span left to the detector runs from the first to the last row of
  // the span whose count is still zero, clipped to the span
  merge_result_t result_r;
  logic [BIT_IDX_W:0] zero_lo;
  logic [BIT_IDX_W:0] zero_hi;

  always_comb begin
    zero_lo = {1'b0, zero_first_r, ROW_SHIFT'(0)};
    zero_hi = {1'b0, zero_last_r, {ROW_SHIFT{1'b1}}};
    if (span_lo_r > zero_lo) begin
      zero_lo = span_lo_r;
    end
    if (span_hi_r < zero_hi) begin
      zero_hi = span_hi_r;
    end
  end

  // Held from the done pulse until the next pass ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
    end else if (last_write) begin
      result_r.erasure.erase_start <= zero_any_r ? zero_lo : '0;
      result_r.erasure.erase_len   <= zero_any_r ? zero_hi - zero_lo + 1'b1 : '0;
      result_r.rejected            <= rejected_r;
    end
  end

  assign o_result = result_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The engine's own rules are checked in simulation. The buffer's routing
  // proof runs it with free starts and clears, against which these would fail.
`ifndef FORMAL
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !busy_r);

  // A count is written only at a row's load, and then rises by one at most,
  // never past the limit
  a_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && (pend_cfg_r.mode == ROW_ADD) |-> (count_r[data_row_r] != MAX_COUNT));

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load |-> (pend_count_r == count_r[data_row_r])
               || (pend_count_r == count_r[data_row_r] + 1'b1));

  a_fetch_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fetch_r && write_r));

  a_requests_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fetch_r || write_r) |-> busy_r);

  // Every row after the first is loaded as its predecessor is written
  a_row_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r && !last_write |-> load);
`endif

endmodule
