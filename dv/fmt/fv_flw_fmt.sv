// =============================================================================
// fv_flw_fmt.sv : formal environment of the read formatter
// =============================================================================

module fv_flw_fmt
  import flw_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start,
    input fmt_cmd_t                 i_cmd,
    input logic     [LLR_ROW_W-1:0] i_llr_rdata,
    input logic                     i_rd_tready
);

  logic ready;
  logic done;
  llr_req_t llr_req;
  logic rd_tvalid;
  logic [AXI_W-1:0] rd_tdata;
  logic rd_tlast;
  logic [RD_TUSER_W-1:0] rd_tuser;
  logic stat_valid;
  status_t stat;

  flw_fmt u_fmt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_cmd       (i_cmd),
      .o_ready     (ready),
      .o_done      (done),
      .o_llr_req   (llr_req),
      .i_llr_rdata (i_llr_rdata),
      .o_rd_tvalid (rd_tvalid),
      .i_rd_tready (i_rd_tready),
      .o_rd_tdata  (rd_tdata),
      .o_rd_tlast  (rd_tlast),
      .o_rd_tuser  (rd_tuser),
      .o_stat_valid(stat_valid),
      .o_stat      (stat)
  );

  // The scheduler starts a sector only while the formatter is ready
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !initial_r || !i_rst_n);
  m_start_ready :
  assume property (@(posedge i_clk) !i_start || ready);

`ifdef FV_INVARIANTS
  // ===========================================================================
  // Strengthening invariants for the induction proof
  // ===========================================================================

  localparam int unsigned ROW_WORDS = Z / AXI_W;

  logic inv_sector;
  logic inv_rows;
  logic inv_words;
  logic inv_output;
  logic inv_first_beat;

  always_comb begin
    int filled;
    int staged;
    int in_flight;
    int consumed;
    int stage;
    filled = int'(u_fmt.beat_r);
    staged = int'(u_fmt.plain_valid_r) + int'(u_fmt.word_valid_r) + int'(u_fmt.tvalid_r);
    in_flight = int'(u_fmt.read_r) + int'(u_fmt.arrive_r[1]) + int'(u_fmt.arrive_r[2])
              + int'(u_fmt.arrive_r[3]) + int'(u_fmt.row_full_r[0]) + int'(u_fmt.row_full_r[1]);
    consumed = u_fmt.fill_done_r ? int'(INFO_COLUMNS) : filled / int'(ROW_WORDS);

    // Sector state of the formatter and of the properties agree
    inv_sector = (u_fmt.u_props.open_r == (u_fmt.busy_r || u_fmt.done_r))
               && (!u_fmt.busy_r || !u_fmt.done_r)
               && (!u_fmt.u_props.open_r
                   || ((u_fmt.u_props.has_data_r == u_fmt.has_data_r)
                       && (u_fmt.u_props.tag_r == u_fmt.tag_r)
                       && (u_fmt.u_props.forced_r == u_fmt.status_r.forced)
                       && (u_fmt.u_props.last_seen_r == u_fmt.done_r)))
               && (u_fmt.busy_r || (!u_fmt.tvalid_r && !u_fmt.word_valid_r
                                    && !u_fmt.plain_valid_r && !u_fmt.read_r
                                    && (u_fmt.arrive_r == '0)))
               && (!u_fmt.done_r || !u_fmt.tvalid_r);

    // Rows requested, in flight, held and consumed
    inv_rows = (int'(u_fmt.held_r) == in_flight) && (u_fmt.held_r <= 2)
             && (u_fmt.write_slot_r == (u_fmt.read_slot_r ^ (u_fmt.row_full_r[0] ^ u_fmt.row_full_r[1])))
             && (!u_fmt.row_full_r[!u_fmt.read_slot_r] || u_fmt.row_full_r[u_fmt.read_slot_r])
             && (!u_fmt.busy_r || u_fmt.has_data_r
                 || ((in_flight == 0) && (u_fmt.next_row_r == ROW_W'(1)) && (u_fmt.beat_r == '0)
                     && !u_fmt.plain_valid_r && !u_fmt.word_valid_r
                     && !u_fmt.fill_done_r && (u_fmt.u_props.rows_r == '0)
                     && (u_fmt.u_props.beats_r == '0)))
             && (!u_fmt.busy_r || !u_fmt.has_data_r
                 || ((int'(u_fmt.next_row_r) == consumed + in_flight)
                     && (u_fmt.next_row_r <= ROW_W'(INFO_COLUMNS))
                     && (int'(u_fmt.u_props.rows_r) == int'(u_fmt.next_row_r) - int'(u_fmt.read_r))
                     && (!u_fmt.read_r || (u_fmt.read_row_r == u_fmt.u_props.rows_r))
                     && (u_fmt.fill_done_r == (filled == int'(SECTOR_BEATS)))
                     && (filled <= int'(SECTOR_BEATS))
                     && (!u_fmt.fill_done_r || (in_flight == 0))));

    // Words between the buffer and the output
    inv_words = !u_fmt.busy_r || !u_fmt.has_data_r
              || ((filled == int'(u_fmt.u_props.beats_r) + staged)
                  && (int'(u_fmt.u_props.beats_r) < int'(SECTOR_BEATS))
                  && (!u_fmt.plain_valid_r
                      || (u_fmt.plain_last_r == (filled == int'(SECTOR_BEATS))))
                  && (!u_fmt.word_valid_r
                      || (u_fmt.word_last_r
                          == (filled - int'(u_fmt.plain_valid_r) == int'(SECTOR_BEATS)))));

    // The output beat and the status
    inv_output = !u_fmt.tvalid_r
               || ((u_fmt.tuser_r[TAG_W-1:0] == u_fmt.tag_r)
                   && (u_fmt.tlast_r || (u_fmt.tuser_r[RD_TUSER_W-1:TAG_W] == '0))
                   && (!u_fmt.tlast_r || (u_fmt.stat_r == u_fmt.tuser_r[RD_TUSER_W-1:TAG_W]))
                   && (u_fmt.has_data_r
                       ? (u_fmt.tlast_r == (int'(u_fmt.u_props.beats_r) == int'(SECTOR_BEATS) - 1))
                       : (u_fmt.tlast_r && u_fmt.status_done_r
                          && (u_fmt.tuser_r[RD_TUSER_W-1:TAG_W] == u_fmt.final_status))));
    // Until the first beat, the wait never runs ahead of the first row's stage
    stage = u_fmt.word_valid_r ? 6 : u_fmt.plain_valid_r ? 5
          : ((u_fmt.row_full_r != '0) || (u_fmt.beat_r != '0)) ? 4
          : u_fmt.arrive_r[3] ? 3 : u_fmt.arrive_r[2] ? 2 : u_fmt.arrive_r[1] ? 1 : 0;
    inv_first_beat = !u_fmt.busy_r || u_fmt.tvalid_r || (u_fmt.u_props.beats_r != '0)
                   || (u_fmt.has_data_r ? (int'(u_fmt.u_props.wait_r) <= stage)
                                        : (u_fmt.u_props.wait_r <= 1));

    inv_output = inv_output && (!u_fmt.done_r || (u_fmt.stat_r == u_fmt.tuser_r[RD_TUSER_W-1:TAG_W]))
               && (!u_fmt.busy_r || u_fmt.has_data_r || u_fmt.status_done_r || !u_fmt.tvalid_r)
               && (!u_fmt.busy_r || u_fmt.has_data_r || !u_fmt.status_done_r || u_fmt.tvalid_r);
  end

  f_inv_sector :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_sector);
  f_inv_rows :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_rows);
  f_inv_words :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_words);
  f_inv_first_beat :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_first_beat);
  f_inv_output :
  assert property (@(posedge i_clk) !i_rst_n || initial_r || inv_output);
`endif

endmodule
