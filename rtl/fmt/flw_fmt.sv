// =============================================================================
// flw_fmt.sv : read formatter, descrambler, CRC check and AXI out
// =============================================================================

module flw_fmt
  import flw_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Command from the scheduler
    input  logic                      i_start,
    input  fmt_cmd_t                  i_cmd,
    output logic                      o_ready,
    output logic                      o_done,
    // LLR array
    output llr_req_t                  o_llr_req,
    input  logic     [ LLR_ROW_W-1:0] i_llr_rdata,
    // Read data stream
    output logic                      o_rd_tvalid,
    input  logic                      i_rd_tready,
    output logic     [     AXI_W-1:0] o_rd_tdata,
    output logic                      o_rd_tlast,
    output logic     [RD_TUSER_W-1:0] o_rd_tuser,
    // Sector statistics
    output logic                      o_stat_valid,
    output status_t                   o_stat
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned BUFFER_ROWS   = 2;
  localparam int unsigned ROW_WORDS     = Z / AXI_W;                // 8
  localparam int unsigned WORD_IN_ROW_W = $clog2(ROW_WORDS);
  localparam int unsigned BEAT_W        = $clog2(SECTOR_BEATS);
  localparam int unsigned HELD_W        = $clog2(BUFFER_ROWS + 1);
  localparam int unsigned CRC_WORD      = SECTOR_BEATS % ROW_WORDS;  // 6, in the last row
  localparam logic [15:0] CRC_SEED_TOP  = 16'hFFFF;
  // verilog_format: on

  typedef logic [BEAT_W-1:0] beat_t;

  // ===========================================================================
  // Command
  // ===========================================================================

  logic                busy_r;
  logic                has_data_r;
  logic    [TAG_W-1:0] tag_r;
  status_t             status_r;
  logic                start;
  logic                last_accept;

  assign start = i_start && !busy_r;
  assign last_accept = o_rd_tvalid && i_rd_tready && o_rd_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (start) begin
      busy_r <= 1'b1;
    end else if (last_accept) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      has_data_r <= i_cmd.has_data;
      tag_r      <= i_cmd.tag;
      status_r   <= i_cmd.status;
    end
  end

  assign o_ready = !busy_r;

  // ===========================================================================
  // Row reads
  // ===========================================================================

  logic [         ROW_W-1:0] next_row_r;
  logic [        HELD_W-1:0] held_r;
  logic                      read_r;
  logic [         ROW_W-1:0] read_row_r;
  logic [BUF_READ_LATENCY:1] arrive_r;
  logic                      issue;
  logic                      row_consumed;

  // A row is requested only when a buffer row is free for it
  assign issue = busy_r && has_data_r && (next_row_r < ROW_W'(INFO_COLUMNS)) &&
      (held_r < HELD_W'(BUFFER_ROWS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r     <= 1'b0;
      next_row_r <= '0;
      held_r     <= '0;
      arrive_r   <= '0;
    end else begin
      arrive_r <= {arrive_r[BUF_READ_LATENCY-1:1], read_r};
      if (start) begin
        read_r     <= i_cmd.has_data;
        next_row_r <= ROW_W'(1);
        held_r     <= HELD_W'(i_cmd.has_data);
      end else begin
        read_r <= issue;
        if (issue) begin
          next_row_r <= next_row_r + 1'b1;
        end
        held_r <= held_r + HELD_W'(issue) - HELD_W'(row_consumed);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      read_row_r <= '0;
    end else if (issue) begin
      read_row_r <= next_row_r;
    end
  end

  always_comb begin
    o_llr_req             = '0;
    o_llr_req.rd_en       = read_r;
    o_llr_req.rd_row      = read_row_r;
    o_llr_req.rd_quarters = '1;
  end

  // ===========================================================================
  // Hard decision buffer
  // ===========================================================================

  logic [          Z-1:0] hard;
  logic [          Z-1:0] rows_r       [BUFFER_ROWS];
  logic [BUFFER_ROWS-1:0] row_full_r;
  logic                   write_slot_r;
  logic                   read_slot_r;

  always_comb begin
    for (int field = 0; field < Z; field++) begin
      hard[field] = i_llr_rdata[LLR_FIELD_W*field+LLR_MAG_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive_r[BUF_READ_LATENCY]) begin
      rows_r[write_slot_r] <= hard;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      row_full_r   <= '0;
      write_slot_r <= 1'b0;
      read_slot_r  <= 1'b0;
    end else begin
      if (arrive_r[BUF_READ_LATENCY]) begin
        row_full_r[write_slot_r] <= 1'b1;
        write_slot_r             <= !write_slot_r;
      end
      if (row_consumed) begin
        row_full_r[read_slot_r] <= 1'b0;
        read_slot_r             <= !read_slot_r;
      end
    end
  end

  // ===========================================================================
  // Descrambler and CRC
  // ===========================================================================

  // Scrambler state ahead of word 1,054, the first stored CRC word. The
  // scrambler restarts at every sector, so it is a constant: ACE1 advanced by
  // 1,054 x 32 steps. An assertion below checks it against the descrambler.
  localparam logic [SCRAMBLER_W-1:0] STORED_STATE = 16'hAEE4;

  logic                        fill_done_r;
  beat_t                       beat_r;
  logic    [  SCRAMBLER_W-1:0] scrambler_r;
  logic    [        CRC_W-1:0] crc_r;
  logic    [        CRC_W-1:0] stored_crc_r;
  logic    [  SCRAMBLER_W-1:0] scrambler_in;
  logic    [  SCRAMBLER_W-1:0] scrambler_out;
  logic    [  SCRAMBLER_W-1:0] scrambler_crc_high;
  logic    [  SCRAMBLER_W-1:0] scrambler_unused;
  logic    [        CRC_W-1:0] crc_in;
  logic    [        CRC_W-1:0] crc_out;
  logic    [        AXI_W-1:0] coded_word;
  logic    [        AXI_W-1:0] plain_word;
  logic    [        AXI_W-1:0] stored_high;
  logic    [        AXI_W-1:0] stored_low;
  logic    [        CRC_W-1:0] stored_crc;
  logic    [WORD_IN_ROW_W-1:0] word_in_row;
  logic                        last_beat;
  logic                        word_ready;
  logic                        fill;
  logic    [        AXI_W-1:0] beat_data;

  // Two word stages sit ahead of the output register: the descrambled word,
  // then the word whose CRC step is done. The CRC has therefore taken the
  // last word before the last beat is loaded.
  logic                        plain_valid_r;
  logic    [        AXI_W-1:0] plain_r;
  logic                        plain_last_r;
  logic                        word_valid_r;
  logic    [        AXI_W-1:0] word_data_r;
  logic                        word_last_r;
  logic                        step;
  logic                        out_load;

  assign word_in_row = beat_r[WORD_IN_ROW_W-1:0];
  assign last_beat = (beat_r == beat_t'(SECTOR_BEATS - 1));
  assign word_ready = busy_r && has_data_r && row_full_r[read_slot_r] && !fill_done_r;
  assign fill = word_ready && (!plain_valid_r || step);
  assign step = plain_valid_r && (!word_valid_r || out_load);
  assign row_consumed = fill && ((word_in_row == WORD_IN_ROW_W'(ROW_WORDS - 1)) || last_beat);

  // Descrambler
  assign coded_word = rows_r[read_slot_r][AXI_W*word_in_row+:AXI_W];
  assign scrambler_in = (beat_r == '0) ? SCRAMBLER_SEED : scrambler_r;

  flw_scrambler u_descrambler (
      .i_state(scrambler_in),
      .i_data (coded_word),
      .o_data (plain_word),
      .o_state(scrambler_out)
  );

  // Stored CRC, descrambled with the constant keys of words 1,054 and 1,055
  flw_scrambler u_stored_high (
      .i_state(STORED_STATE),
      .i_data (rows_r[read_slot_r][AXI_W*CRC_WORD+:AXI_W]),
      .o_data (stored_high),
      .o_state(scrambler_crc_high)
  );

  flw_scrambler u_stored_low (
      .i_state(scrambler_crc_high),
      .i_data (rows_r[read_slot_r][AXI_W*(CRC_WORD+1)+:AXI_W]),
      .o_data (stored_low),
      .o_state(scrambler_unused)
  );

  always_comb begin
    for (int bit_index = 0; bit_index < AXI_W; bit_index++) begin
      stored_crc[CRC_W-1-bit_index] = stored_high[bit_index];
      stored_crc[AXI_W-1-bit_index] = stored_low[bit_index];
    end
  end

  // CRC step on the registered word, from the seed loaded at the start
  assign crc_in = crc_r;

  flw_crc64 u_crc (
      .i_crc (crc_in),
      .i_data(plain_r),
      .o_crc (crc_out)
  );

  // Stream bit 8j + t of a word is TDATA[8j + 7 - t]
  always_comb begin
    for (int byte_index = 0; byte_index < AXI_W / 8; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        beat_data[8*byte_index+7-bit_index] = plain_r[8*byte_index+bit_index];
      end
    end
  end

  // ===========================================================================
  // Word stages
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plain_valid_r <= 1'b0;
      word_valid_r  <= 1'b0;
      fill_done_r   <= 1'b0;
      beat_r        <= '0;
    end else begin
      if (start) begin
        fill_done_r <= 1'b0;
        beat_r      <= '0;
      end else if (fill) begin
        beat_r <= beat_r + 1'b1;
        if (last_beat) begin
          fill_done_r <= 1'b1;
        end
      end
      if (fill) begin
        plain_valid_r <= 1'b1;
      end else if (step) begin
        plain_valid_r <= 1'b0;
      end
      if (step) begin
        word_valid_r <= 1'b1;
      end else if (out_load) begin
        word_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill) begin
      scrambler_r   <= scrambler_out;
      plain_r       <= plain_word;
      plain_last_r  <= last_beat;
      if (last_beat) begin
        stored_crc_r <= stored_crc;
      end
    end
    if (start) begin
      crc_r <= {CRC_SEED_TOP, i_cmd.lba};
    end else if (step) begin
      crc_r <= crc_out;
    end
    if (step) begin
      word_data_r <= beat_data;
      word_last_r <= plain_last_r;
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  logic    crc_ok;
  status_t final_status;

  assign crc_ok = (crc_r == stored_crc_r);

  always_comb begin
    final_status = status_r;
    if (has_data_r) begin
      final_status.crc_ok = crc_ok;
      if (crc_ok && status_r.syndrome_zero) begin
        if ((status_r.passes == 3'd1) && (status_r.changed == '0)) begin
          final_status.result = RESULT_CLEAN;
        end else begin
          final_status.result = RESULT_CORRECTED;
        end
      end else begin
        final_status.result = RESULT_FAILED;
      end
    end else begin
      final_status.crc_ok = 1'b0;
      final_status.result = status_r.forced ? RESULT_FAILED : RESULT_NO_DATA;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic                  tvalid_r;
  logic [     AXI_W-1:0] tdata_r;
  logic                  tlast_r;
  logic [RD_TUSER_W-1:0] tuser_r;
  logic                  status_done_r;
  logic                  done_r;
  status_t               stat_r;
  logic                  status_only;
  logic                  status_load;

  assign out_load = word_valid_r && (!o_rd_tvalid || i_rd_tready);

  // The status-only beat is loaded with the command
  assign status_only = busy_r && !has_data_r && !status_done_r;
  assign status_load = status_only && (!o_rd_tvalid || i_rd_tready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r      <= 1'b0;
      status_done_r <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      done_r <= last_accept;
      if (start) begin
        status_done_r <= 1'b0;
      end else if (status_load) begin
        status_done_r <= 1'b1;
      end
      if (out_load || status_load) begin
        tvalid_r <= 1'b1;
      end else if (i_rd_tready) begin
        tvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      tdata_r <= word_data_r;
      tlast_r <= word_last_r;
      tuser_r <= {word_last_r ? final_status : '0, tag_r};
      if (word_last_r) begin
        stat_r <= final_status;
      end
    end else if (status_load) begin
      tdata_r <= '0;
      tlast_r <= 1'b1;
      tuser_r <= {final_status, tag_r};
      stat_r  <= final_status;
    end
  end

  assign o_rd_tvalid  = tvalid_r;
  assign o_rd_tdata   = tdata_r;
  assign o_rd_tlast   = tlast_r;
  assign o_rd_tuser   = tuser_r;
  assign o_done       = done_r;
  assign o_stat_valid = done_r;
  assign o_stat       = stat_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef FORMAL
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready);

  a_axi_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_tvalid && !i_rd_tready |=> o_rd_tvalid && $stable(
      o_rd_tdata
  ) && $stable(
      o_rd_tlast
  ) && $stable(
      o_rd_tuser
  ));

  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrive_r[BUF_READ_LATENCY] |-> !row_full_r[write_slot_r]);

  a_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= HELD_W'(BUFFER_ROWS));

  a_done_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (arrive_r == '0) && !read_r);

  a_stored_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill && last_beat |-> scrambler_out == STORED_STATE);

  a_word_stage_empty_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !word_valid_r && !plain_valid_r);

  a_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_llr_req.wr_en);

  a_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rd_tvalid);
`endif

endmodule
