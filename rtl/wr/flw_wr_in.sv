// =============================================================================
// flw_wr_in.sv : write data input, packet rules and zero fill
// =============================================================================

module flw_wr_in
  import flw_pkg::*;
  import flw_wr_pkg::*;
#(
    parameter int FIFO_DEPTH = 4
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // AXI4-Stream slave
    input  logic                    i_wr_tvalid,
    output logic                    o_wr_tready,
    input  logic        [AXI_W-1:0] i_wr_tdata,
    input  logic                    i_wr_tlast,
    input  logic        [TAG_W-1:0] i_wr_tuser,
    // Sector control
    input  logic                    i_clear,
    input  logic                    i_announce,
    input  logic        [TAG_W-1:0] i_announce_tag,
    // Underrun check at a demand transfer
    input  logic                    i_demand,
    input  word_count_t             i_demand_need,
    // Payload words toward the coder
    output logic                    o_word_valid,
    input  logic                    i_word_ready,
    output logic        [AXI_W-1:0] o_word,
    // Status
    output logic                    o_discard_event,
    output logic        [TAG_W-1:0] o_discard_tag,
    output logic                    o_underrun,
    output logic                    o_short,
    output logic                    o_long
);

  // ===========================================================================
  // State
  // ===========================================================================

  packet_state_e             state_r;
  packet_state_e             state_nxt;
  logic                      waiting_r;
  logic                      waiting_nxt;
  logic          [TAG_W-1:0] waiting_tag_r;
  logic          [TAG_W-1:0] waiting_tag_nxt;
  logic                      late_r;
  logic                      late_nxt;
  logic          [TAG_W-1:0] late_tag_r;
  logic          [TAG_W-1:0] late_tag_nxt;
  word_count_t               words_r;
  word_count_t               words_nxt;
  logic                      pad_r;
  logic                      pad_nxt;
  logic                      underrun_r;
  logic                      underrun_nxt;
  logic                      short_r;
  logic                      short_nxt;
  logic                      long_r;
  logic                      long_nxt;

  logic                      fifo_rst_n;
  logic                      fifo_ready;
  logic                      fifo_push;
  logic          [AXI_W-1:0] fifo_data;
  logic                      beat;
  logic                      host_push;
  logic                      pad_push;
  logic                      tag_match;
  logic                      late_match;
  logic                      discard_event;
  logic                      underrun;
  word_count_t               words_seen;
  logic          [AXI_W-1:0] stream_word;

  // ===========================================================================
  // Ready and input FIFO
  // ===========================================================================

  // The packet of a sector that took no beat before its underrun is drained
  // when it shows up, also while a sector with the same tag waits, so it
  // cannot hold back the packets behind it. Ready follows the offered tag.
  assign late_match = late_r && (i_wr_tuser == late_tag_r);

  always_comb begin
    o_wr_tready = 1'b0;
    case (state_r)
      PKT_FIRST:   o_wr_tready = (waiting_r && fifo_ready) || late_match;
      PKT_DATA:    o_wr_tready = fifo_ready;
      PKT_DISCARD: o_wr_tready = 1'b1;
      default:     o_wr_tready = 1'b0;
    endcase
    o_wr_tready = o_wr_tready && i_rst_n;
  end

  assign beat = i_wr_tvalid && o_wr_tready;

  // Byte j of the beat is TDATA[8j+7:8j], most significant bit first
  always_comb begin
    for (int byte_index = 0; byte_index < AXI_W / 8; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        stream_word[8*byte_index+bit_index] = i_wr_tdata[8*byte_index+7-bit_index];
      end
    end
  end

  assign tag_match = (state_r == PKT_FIRST) && waiting_r && (i_wr_tuser == waiting_tag_r) &&
      !late_match;
  assign host_push = beat && ((state_r == PKT_DATA) || tag_match);
  assign pad_push = pad_r && (words_r < word_count_t'(PAYLOAD_WORDS)) && fifo_ready;
  assign fifo_push = host_push || pad_push;
  assign fifo_data = host_push ? stream_word : '0;

  assign discard_event = beat && (state_r == PKT_FIRST) && !tag_match && !late_match;

  // Words of the sector including a beat taken at this edge
  assign words_seen = words_r + word_count_t'(host_push);

  assign underrun = i_demand && (waiting_r || (state_r == PKT_DATA)) &&
      (words_seen < i_demand_need);

  // A clear drops whatever the coder has not taken yet
  assign fifo_rst_n = i_rst_n && !i_clear;

  flw_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(AXI_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (fifo_data),
      .o_valid(o_word_valid),
      .i_ready(i_word_ready),
      .o_data (o_word)
  );

  // ===========================================================================
  // Packet state
  // ===========================================================================

  always_comb begin
    state_nxt       = state_r;
    waiting_nxt     = waiting_r;
    waiting_tag_nxt = waiting_tag_r;
    late_nxt        = late_r;
    late_tag_nxt    = late_tag_r;
    words_nxt       = words_r + word_count_t'(fifo_push);
    pad_nxt         = pad_r;
    underrun_nxt    = underrun_r;
    short_nxt       = short_r;
    long_nxt        = long_r;

    // Beat
    if (beat) begin
      case (state_r)
        PKT_FIRST: begin
          if (tag_match) begin
            waiting_nxt = 1'b0;
            late_nxt    = 1'b0;
            if (i_wr_tlast) begin
              short_nxt = 1'b1;
              pad_nxt   = 1'b1;
            end else begin
              state_nxt = PKT_DATA;
            end
          end else begin
            if (late_match) begin
              late_nxt = 1'b0;
            end
            if (!i_wr_tlast) begin
              state_nxt = PKT_DISCARD;
            end
          end
        end
        PKT_DATA: begin
          if (words_seen == word_count_t'(PAYLOAD_WORDS)) begin
            if (i_wr_tlast) begin
              state_nxt = PKT_FIRST;
            end else begin
              long_nxt  = 1'b1;
              state_nxt = PKT_DISCARD;
            end
          end else if (i_wr_tlast) begin
            short_nxt = 1'b1;
            pad_nxt   = 1'b1;
            state_nxt = PKT_FIRST;
          end
        end
        default: begin
          if (i_wr_tlast) begin
            state_nxt = PKT_FIRST;
          end
        end
      endcase
    end

    // Underrun: zeros for the rest, late beats dropped
    if (underrun) begin
      if (waiting_r && !tag_match) begin
        late_nxt     = 1'b1;
        late_tag_nxt = waiting_tag_r;
      end
      underrun_nxt = 1'b1;
      pad_nxt      = 1'b1;
      waiting_nxt  = 1'b0;
      if (state_nxt == PKT_DATA) begin
        state_nxt = PKT_DISCARD;
      end
    end

    // Sector ended early or replaced
    if (i_clear) begin
      waiting_nxt = 1'b0;
      pad_nxt     = 1'b0;
      words_nxt   = '0;
      if (state_nxt == PKT_DATA) begin
        state_nxt = PKT_DISCARD;
      end
    end

    // New sector
    if (i_announce) begin
      waiting_nxt     = 1'b1;
      waiting_tag_nxt = i_announce_tag;
      words_nxt       = '0;
      pad_nxt         = 1'b0;
      underrun_nxt    = 1'b0;
      short_nxt       = 1'b0;
      long_nxt        = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= PKT_FIRST;
      waiting_r     <= 1'b0;
      waiting_tag_r <= '0;
      late_r        <= 1'b0;
      late_tag_r    <= '0;
      words_r       <= '0;
      pad_r         <= 1'b0;
      underrun_r    <= 1'b0;
      short_r       <= 1'b0;
      long_r        <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      waiting_r     <= waiting_nxt;
      waiting_tag_r <= waiting_tag_nxt;
      late_r        <= late_nxt;
      late_tag_r    <= late_tag_nxt;
      words_r       <= words_nxt;
      pad_r         <= pad_nxt;
      underrun_r    <= underrun_nxt;
      short_r       <= short_nxt;
      long_r        <= long_nxt;
    end
  end

  assign o_discard_event = discard_event;
  assign o_discard_tag   = i_wr_tuser;
  assign o_underrun      = underrun_r;
  assign o_short         = short_r;
  assign o_long          = long_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_wr_tready);

  a_axi_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_tvalid && !o_wr_tready |=> i_wr_tvalid);

  a_words_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) words_r <= word_count_t'(PAYLOAD_WORDS));

  a_no_push_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready);

  a_host_or_pad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(host_push && pad_push));

  a_waiting_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_r |-> !pad_r);

endmodule
