// =============================================================================
// flw_wr.sv : write path top
// =============================================================================

module flw_wr
  import flw_pkg::*;
  import flw_wr_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    // Gate and descriptor
    input  logic                                               i_write_gate,
    input  frag_t                                              i_frag,
    input  logic          [PRECOMP_TABLE_W-1:0]                i_precomp,
    // Write data
    input  logic                                               i_wr_tvalid,
    output logic                                               o_wr_tready,
    input  logic          [          AXI_W-1:0]                i_wr_tdata,
    input  logic                                               i_wr_tlast,
    input  logic          [          TAG_W-1:0]                i_wr_tuser,
    // Write status
    output logic                                               o_wst_valid,
    output logic          [          TAG_W-1:0]                o_wst_tag,
    output write_status_e                                      o_wst_code,
    // Write bus
    output logic                                               o_wb_valid,
    input  logic                                               i_wb_ready,
    output logic          [           WB_W-1:0]                o_wb_nrz,
    output logic          [           WB_W-1:0][PRECOMP_W-1:0] o_wb_precomp,
    output logic                                               o_busy
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  // ===========================================================================
  // Gate events
  // ===========================================================================

  logic                    gate_r;
  logic                    sector_active_r;
  logic                    wait_cont_r;
  logic        [TAG_W-1:0] sector_tag_r;
  logic        [LBA_W-1:0] sector_lba_r;

  logic                    rise;
  logic                    fall;
  logic                    new_sector;
  logic                    cont_ok;
  logic                    cont_bad;
  logic                    drop_fall;
  logic                    drop_new;
  logic                    clear;

  logic                    frag_open;
  logic                    frag_end;
  logic                    sector_end;
  logic                    demand;
  word_count_t             demand_need;
  logic                    underrun;
  logic                    short_packet;
  logic                    long_packet;
  logic                    discard_event;
  logic        [TAG_W-1:0] discard_tag;

  assign rise = i_write_gate && !gate_r;
  assign fall = !i_write_gate && gate_r;
  assign new_sector = rise && !i_frag.cont;
  assign cont_ok    = rise && i_frag.cont && sector_active_r && wait_cont_r &&
      (i_frag.tag == sector_tag_r);
  assign cont_bad = rise && i_frag.cont && !cont_ok;
  assign drop_fall = fall && sector_active_r && frag_open;
  assign drop_new = new_sector && sector_active_r;
  assign clear = new_sector || drop_fall;

  // The gate counts as high out of reset, so a gate already high is ignored
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_r          <= 1'b1;
      sector_active_r <= 1'b0;
      wait_cont_r     <= 1'b0;
      sector_tag_r    <= '0;
      sector_lba_r    <= '0;
    end else begin
      gate_r <= i_write_gate;
      if (new_sector) begin
        sector_active_r <= 1'b1;
        wait_cont_r     <= 1'b0;
        sector_tag_r    <= i_frag.tag;
        sector_lba_r    <= i_frag.lba;
      end else if (drop_fall || sector_end) begin
        sector_active_r <= 1'b0;
        wait_cont_r     <= 1'b0;
      end else if (cont_ok) begin
        wait_cont_r <= 1'b0;
      end else if (frag_end) begin
        wait_cont_r <= 1'b1;
      end
    end
  end

  assign o_busy = sector_active_r;

  // ===========================================================================
  // Stages
  // ===========================================================================

  logic                      word_valid;
  logic                      word_ready;
  logic [         AXI_W-1:0] word;
  logic                      info_valid;
  logic                      info_ready;
  logic [         AXI_W-1:0] info;
  logic                      parity_ready;
  logic [PARITY_INDEX_W-1:0] parity_index;
  logic [         AXI_W-1:0] parity;

  flw_wr_in u_in (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_tvalid    (i_wr_tvalid),
      .o_wr_tready    (o_wr_tready),
      .i_wr_tdata     (i_wr_tdata),
      .i_wr_tlast     (i_wr_tlast),
      .i_wr_tuser     (i_wr_tuser),
      .i_clear        (clear),
      .i_announce     (new_sector),
      .i_announce_tag (i_frag.tag),
      .i_demand       (demand),
      .i_demand_need  (demand_need),
      .o_word_valid   (word_valid),
      .i_word_ready   (word_ready),
      .o_word         (word),
      .o_discard_event(discard_event),
      .o_discard_tag  (discard_tag),
      .o_underrun     (underrun),
      .o_short        (short_packet),
      .o_long         (long_packet)
  );

  flw_wr_coder u_coder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_lba         (sector_lba_r),
      .i_word_valid  (word_valid),
      .o_word_ready  (word_ready),
      .i_word        (word),
      .o_info_valid  (info_valid),
      .i_info_ready  (info_ready),
      .o_info        (info),
      .o_parity_ready(parity_ready),
      .i_parity_index(parity_index),
      .o_parity      (parity)
  );

  flw_wr_out u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (drop_fall),
      .i_start       (new_sector || cont_ok),
      .i_first       (new_sector),
      .i_length      (transfer_count_t'(i_frag.len[FRAG_LEN_W-1:3])),
      .i_precomp     (i_precomp),
      .o_frag_open   (frag_open),
      .o_frag_end    (frag_end),
      .o_sector_end  (sector_end),
      .o_demand      (demand),
      .o_demand_need (demand_need),
      .i_info_valid  (info_valid),
      .o_info_ready  (info_ready),
      .i_info        (info),
      .i_parity_ready(parity_ready),
      .o_parity_index(parity_index),
      .i_parity      (parity),
      .o_wb_valid    (o_wb_valid),
      .i_wb_ready    (i_wb_ready),
      .o_wb_nrz      (o_wb_nrz),
      .o_wb_precomp  (o_wb_precomp)
  );

  // ===========================================================================
  // Write status queue
  // ===========================================================================

  logic                         sector_event;
  logic                         first_event;
  wst_event_t                   first_status;
  wst_event_t                   discard_status;
  wst_event_t                   queue_r        [QUEUE_DEPTH];
  logic       [QUEUE_PTR_W-1:0] head_r;
  logic       [QUEUE_PTR_W-1:0] tail_r;
  logic       [  QUEUE_PTR_W:0] count_r;
  logic       [QUEUE_PTR_W-1:0] tail_second;
  logic                         pop;
  logic       [  QUEUE_PTR_W:0] pushes;
  logic                         wst_valid_r;
  wst_event_t                   wst_r;

  assign sector_event = drop_fall || drop_new || sector_end;
  assign first_event  = sector_event || cont_bad;

  // A sector ends first by the gate, then by its packet
  always_comb begin
    first_status.tag  = sector_event ? sector_tag_r : i_frag.tag;
    first_status.code = WST_OK;
    if (!sector_event || drop_fall || drop_new) begin
      first_status.code = WST_GATE_DROP;
    end else if (underrun) begin
      first_status.code = WST_UNDERRUN;
    end else if (short_packet) begin
      first_status.code = WST_SHORT;
    end else if (long_packet) begin
      first_status.code = WST_LONG;
    end
  end

  assign discard_status.tag = discard_tag;
  assign discard_status.code = WST_DISCARDED;

  assign pop = (count_r != '0);
  assign pushes = (QUEUE_PTR_W + 1)'(first_event) + (QUEUE_PTR_W + 1)'(discard_event);
  assign tail_second = first_event ? tail_r + 1'b1 : tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      tail_r      <= '0;
      count_r     <= '0;
      wst_valid_r <= 1'b0;
    end else begin
      head_r      <= head_r + QUEUE_PTR_W'(pop);
      tail_r      <= tail_r + QUEUE_PTR_W'(pushes);
      count_r     <= count_r + pushes - (QUEUE_PTR_W + 1)'(pop);
      wst_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_event) begin
      queue_r[tail_r] <= first_status;
    end
    if (discard_event) begin
      queue_r[tail_second] <= discard_status;
    end
    if (pop) begin
      wst_r <= queue_r[head_r];
    end
  end

  assign o_wst_valid = wst_valid_r;
  assign o_wst_tag   = wst_r.tag;
  assign o_wst_code  = wst_r.code;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + pushes <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));

  a_cont_bad_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cont_bad && sector_event));

  a_one_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sector_end |-> sector_active_r && !rise);

  a_wst_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_wst_valid));

  a_outputs_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_wb_valid && !o_wst_valid);

endmodule
