// =============================================================================
// fv_flw_fmt_props.sv : packet framing properties of the read formatter
// =============================================================================

module fv_flw_fmt_props
  import flw_pkg::*;
#(
    parameter int unsigned FIRST_BEAT_BOUND = 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_start,
    input fmt_cmd_t                  i_cmd,
    input logic                      o_ready,
    input logic                      o_done,
    input llr_req_t                  o_llr_req,
    input logic                      o_rd_tvalid,
    input logic                      i_rd_tready,
    input logic                      o_rd_tlast,
    input logic     [RD_TUSER_W-1:0] o_rd_tuser,
    input logic                      o_stat_valid,
    input status_t                   o_stat
);

  localparam int unsigned BEAT_W = $clog2(SECTOR_BEATS + 1);
  localparam int unsigned WAIT_W = $clog2(FIRST_BEAT_BOUND + 2);

  logic take;
  logic beat;
  status_t tuser_status;
  logic [TAG_W-1:0] tuser_tag;

  assign take = i_start && o_ready;
  assign beat = o_rd_tvalid && i_rd_tready;
  assign {tuser_status, tuser_tag} = o_rd_tuser;

  // ===========================================================================
  // Sector in flight
  // ===========================================================================

  logic open_r;
  logic has_data_r;
  logic forced_r;
  logic [TAG_W-1:0] tag_r;
  logic [BEAT_W-1:0] beats_r;
  logic [ROW_W-1:0] rows_r;
  logic [WAIT_W-1:0] wait_r;
  logic last_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      beats_r     <= '0;
      rows_r      <= '0;
      wait_r      <= '0;
      last_seen_r <= 1'b0;
    end else begin
      if (take) begin
        open_r      <= 1'b1;
        beats_r     <= '0;
        rows_r      <= '0;
        wait_r      <= '0;
        last_seen_r <= 1'b0;
      end else begin
        if (o_done) begin
          open_r <= 1'b0;
        end
        if (beat) begin
          beats_r <= beats_r + 1'b1;
          last_seen_r <= last_seen_r || o_rd_tlast;
        end
        if (o_llr_req.rd_en) begin
          rows_r <= rows_r + 1'b1;
        end
        if (open_r && (beats_r == '0) && !o_rd_tvalid && i_rd_tready
            && (wait_r <= WAIT_W'(FIRST_BEAT_BOUND))) begin
          wait_r <= wait_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      has_data_r <= i_cmd.has_data;
      forced_r   <= i_cmd.status.forced;
      tag_r      <= i_cmd.tag;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Beats only inside a sector, each with its tag; the last beat closes the
  // packet and is the only one with a status; a status-only packet is one
  // beat. Rows are read in order, once each, within the information part.
  // The first beat comes within FIRST_BEAT_BOUND cycles while the sink is ready.
  logic rule_inside;
  logic rule_tag;
  logic rule_last;
  logic rule_status_only;
  logic rule_done;
  logic rule_rows;
  logic rule_first_beat;

  always_comb begin
    rule_inside = !o_rd_tvalid || (open_r && !last_seen_r);
    rule_tag = !o_rd_tvalid || (tuser_tag == tag_r);
    rule_last = !o_rd_tvalid || (has_data_r ? (o_rd_tlast == (beats_r == BEAT_W'(SECTOR_BEATS - 1)))
                                           : o_rd_tlast)
              && (o_rd_tlast || (tuser_status == '0));
    rule_status_only = !(o_rd_tvalid && !has_data_r)
                     || (!tuser_status.crc_ok
                         && (tuser_status.result == (forced_r ? RESULT_FAILED : RESULT_NO_DATA)));
    rule_done = (o_done == o_stat_valid) && (!o_done || (open_r && last_seen_r))
              && (!(open_r && last_seen_r) || o_done) && (!o_ready || !open_r || o_done)
              && (!o_done || (o_stat == tuser_status));
    rule_rows = !o_llr_req.rd_en || (open_r && has_data_r && (o_llr_req.rd_row == rows_r)
                                     && (rows_r < ROW_W'(INFO_COLUMNS)));
    rule_first_beat = wait_r <= WAIT_W'(FIRST_BEAT_BOUND);
  end

  // Reached in the cover task of the proof
  c_status_only :
  cover property (@(posedge i_clk) i_rst_n && o_done && !has_data_r);
  c_data_beat :
  cover property (@(posedge i_clk) i_rst_n && beat && has_data_r && (beats_r == BEAT_W'(1)));

`ifndef FORMAL
  a_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_tvalid |-> open_r && !last_seen_r);

  a_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_tvalid |-> tuser_tag == tag_r);

  a_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_last);

  a_status_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_status_only);

  a_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_done);

  a_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_rows);

  a_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_first_beat);
`else
  f_inside :
  assert property (@(posedge i_clk) !i_rst_n || rule_inside);
  f_tag :
  assert property (@(posedge i_clk) !i_rst_n || rule_tag);
  f_last :
  assert property (@(posedge i_clk) !i_rst_n || rule_last);
  f_status_only :
  assert property (@(posedge i_clk) !i_rst_n || rule_status_only);
  f_done :
  assert property (@(posedge i_clk) !i_rst_n || rule_done);
  f_rows :
  assert property (@(posedge i_clk) !i_rst_n || rule_rows);
  f_first_beat :
  assert property (@(posedge i_clk) !i_rst_n || rule_first_beat);
`endif

endmodule
