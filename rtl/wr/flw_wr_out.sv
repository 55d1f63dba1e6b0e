// =============================================================================
// flw_wr_out.sv : sector fields, precompensation and write bus
// =============================================================================

module flw_wr_out
  import flw_pkg::*;
  import flw_wr_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    // Fragment control
    input  logic                                                 i_clear,
    input  logic                                                 i_start,
    input  logic                                                 i_first,
    input  transfer_count_t                                      i_length,
    input  logic            [PRECOMP_TABLE_W-1:0]                i_precomp,
    output logic                                                 o_frag_open,
    output logic                                                 o_frag_end,
    output logic                                                 o_sector_end,
    // Underrun check
    output logic                                                 o_demand,
    output word_count_t                                          o_demand_need,
    // Coded words
    input  logic                                                 i_info_valid,
    output logic                                                 o_info_ready,
    input  logic            [          AXI_W-1:0]                i_info,
    input  logic                                                 i_parity_ready,
    output logic            [ PARITY_INDEX_W-1:0]                o_parity_index,
    input  logic            [          AXI_W-1:0]                i_parity,
    // Write bus
    output logic                                                 o_wb_valid,
    input  logic                                                 i_wb_ready,
    output logic            [           WB_W-1:0]                o_wb_nrz,
    output logic            [           WB_W-1:0][PRECOMP_W-1:0] o_wb_precomp
);

  // ===========================================================================
  // Field patterns
  // ===========================================================================

  localparam logic [WB_W-1:0] TONE_BYTE = 8'hCC;  // 0011 0011 in time order
  localparam int unsigned BYTE_INDEX_W = $clog2(WORD_TRANSFERS);
  localparam int unsigned BLOCK_INDEX_W = $clog2(BLOCK_TRANSFERS);
  localparam int unsigned BLOCK_W = TRANSFER_W - BLOCK_INDEX_W;
  localparam int unsigned LAST_DEMAND_BLOCK = INFO_COLUMNS - 2;

  // Byte of a 16-bit mark in time order, most significant bit first
  function automatic logic [WB_W-1:0] mark_byte(logic [SM_BITS-1:0] mark, logic second);
    logic [WB_W-1:0] value;
    for (int bit_index = 0; bit_index < WB_W; bit_index++) begin
      value[bit_index] = second ? mark[WB_W-1-bit_index] : mark[SM_BITS-1-bit_index];
    end
    return value;
  endfunction

  function automatic logic [FIELD_COUNT_W-1:0] field_length(field_e field);
    case (field)
      FIELD_PREAMBLE: field_length = FIELD_COUNT_W'(PREAMBLE_BITS / WB_W - 1);
      FIELD_GAP:      field_length = FIELD_COUNT_W'(GAP_BITS / WB_W - 1);
      FIELD_RESYNC:   field_length = FIELD_COUNT_W'(RESYNC_BITS / WB_W - 1);
      default:        field_length = FIELD_COUNT_W'(SM_BITS / WB_W - 1);
    endcase
  endfunction

  // ===========================================================================
  // Sequencer state
  // ===========================================================================

  field_e                                               field_r;
  field_e                                               field_nxt;
  logic            [  FIELD_COUNT_W-1:0]                count_r;
  logic            [  FIELD_COUNT_W-1:0]                count_nxt;
  transfer_count_t                                      data_r;
  transfer_count_t                                      data_nxt;
  transfer_count_t                                      frag_left_r;
  transfer_count_t                                      frag_left_nxt;
  logic                                                 first_frag_r;
  logic                                                 last_frag_r;
  logic            [PRECOMP_TABLE_W-1:0]                table_r;
  logic            [                1:0]                history_r;

  logic                                                 wb_valid_r;
  logic            [           WB_W-1:0]                wb_nrz_r;
  logic            [           WB_W-1:0][PRECOMP_W-1:0] wb_precomp_r;
  logic                                                 frag_last_r;
  logic                                                 sector_last_r;
  logic                                                 demand_r;
  word_count_t                                          need_r;

  logic                                                 fields_left;
  logic                                                 info_phase;
  logic                                                 data_ok;
  logic                                                 gen_valid;
  logic                                                 load;
  logic                                                 accept;
  logic            [           WB_W-1:0]                gen_byte;
  logic            [           WB_W-1:0][PRECOMP_W-1:0] gen_precomp;
  logic            [   BYTE_INDEX_W-1:0]                byte_index;
  logic            [        BLOCK_W-1:0]                block_index;
  logic                                                 gen_frag_last;
  logic                                                 gen_demand;
  word_count_t                                          gen_need;
  transfer_count_t                                      remaining;
  logic                                                 start_last;
  logic            [ PARITY_INDEX_W-1:0]                parity_word;

  assign fields_left = (field_r != FIELD_IDLE) && (field_r != FIELD_DONE);
  assign info_phase = (data_r < transfer_count_t'(INFO_TRANSFERS));
  assign data_ok = info_phase ? i_info_valid : i_parity_ready;
  assign gen_valid = fields_left && ((field_r != FIELD_DATA) || data_ok);
  assign load = gen_valid && (!wb_valid_r || i_wb_ready);
  assign accept = wb_valid_r && i_wb_ready;

  assign byte_index = data_r[BYTE_INDEX_W-1:0];
  assign block_index = data_r[TRANSFER_W-1:BLOCK_INDEX_W];
  // Parity words follow the information words, and the index wraps to zero
  assign parity_word = data_r[BYTE_INDEX_W+:PARITY_INDEX_W] - PARITY_INDEX_W'(INFO_WORDS);
  assign o_parity_index = parity_word;
  assign o_info_ready = load && (field_r == FIELD_DATA) && info_phase &&
      (byte_index == BYTE_INDEX_W'(WORD_TRANSFERS - 1));

  // ===========================================================================
  // Transfer content
  // ===========================================================================

  always_comb begin
    case (field_r)
      FIELD_SM1:         gen_byte = mark_byte(SM1_PATTERN, count_r[0]);
      FIELD_SM2:         gen_byte = mark_byte(SM2_PATTERN, count_r[0]);
      FIELD_RESYNC_MARK: gen_byte = mark_byte(RESYNC_PATTERN, count_r[0]);
      FIELD_POSTAMBLE:   gen_byte = mark_byte(POSTAMBLE_PATTERN, count_r[0]);
      FIELD_DATA: begin
        gen_byte = info_phase ? i_info[WB_W*byte_index+:WB_W] : i_parity[WB_W*byte_index+:WB_W];
      end
      default:           gen_byte = TONE_BYTE;
    endcase
  end

  // Index of bit k is {b(k-2), b(k-1), b(k)}
  always_comb begin
    logic [WB_W+1:0] bits;
    logic [     2:0] index;
    bits = {gen_byte, history_r};
    for (int bit_index = 0; bit_index < WB_W; bit_index++) begin
      index = {bits[bit_index], bits[bit_index+1], bits[bit_index+2]};
      gen_precomp[bit_index] = table_r[PRECOMP_W*index+:PRECOMP_W];
    end
  end

  // Underrun checks ride with the transfer that triggers them
  always_comb begin
    gen_demand = 1'b0;
    gen_need   = word_count_t'(FIRST_DEMAND);
    if ((field_r == FIELD_SM1) && (count_r == '0) && first_frag_r) begin
      gen_demand = 1'b1;
    end
    if ((field_r == FIELD_DATA) && (data_r[BLOCK_INDEX_W-1:0] == '0) &&
        (block_index <= BLOCK_W'(LAST_DEMAND_BLOCK))) begin
      gen_demand = 1'b1;
      if (block_index == BLOCK_W'(LAST_DEMAND_BLOCK)) begin
        gen_need = word_count_t'(PAYLOAD_WORDS);
      end else begin
        gen_need = word_count_t'({block_index, 3'b000}) + word_count_t'(2 * BLOCK_WORDS);
      end
    end
  end

  // ===========================================================================
  // Field sequence
  // ===========================================================================

  assign remaining  = transfer_count_t'(DATA_TRANSFERS) - (i_first ? '0 : data_r);
  assign start_last = (i_length == '0) || (i_length >= remaining);

  always_comb begin
    field_nxt     = field_r;
    count_nxt     = count_r;
    data_nxt      = data_r;
    frag_left_nxt = frag_left_r;
    gen_frag_last = 1'b0;

    if (load) begin
      count_nxt = count_r + 1'b1;
      if (field_r == FIELD_DATA) begin
        data_nxt      = data_r + 1'b1;
        frag_left_nxt = frag_left_r - 1'b1;
        if (last_frag_r ? (data_nxt == transfer_count_t'(DATA_TRANSFERS)) :
                          (frag_left_r == transfer_count_t'(1))) begin
          field_nxt = last_frag_r ? FIELD_POSTAMBLE : FIELD_DONE;
          count_nxt = '0;
        end
      end else if (count_r == field_length(field_r)) begin
        count_nxt = '0;
        case (field_r)
          FIELD_PREAMBLE:  field_nxt = FIELD_SM1;
          FIELD_SM1:       field_nxt = FIELD_GAP;
          FIELD_GAP:       field_nxt = FIELD_SM2;
          FIELD_RESYNC:    field_nxt = FIELD_RESYNC_MARK;
          FIELD_POSTAMBLE: field_nxt = FIELD_DONE;
          default:         field_nxt = FIELD_DATA;
        endcase
      end
      gen_frag_last = (field_nxt == FIELD_DONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_r      <= FIELD_IDLE;
      count_r      <= '0;
      data_r       <= '0;
      frag_left_r  <= '0;
      first_frag_r <= 1'b0;
      last_frag_r  <= 1'b0;
      table_r      <= '0;
      history_r    <= '0;
    end else if (i_start) begin
      field_r      <= i_first ? FIELD_PREAMBLE : FIELD_RESYNC;
      count_r      <= '0;
      data_r       <= i_first ? '0 : data_r;
      frag_left_r  <= i_length;
      first_frag_r <= i_first;
      last_frag_r  <= start_last;
      table_r      <= i_precomp;
      history_r    <= '0;
    end else if (i_clear) begin
      field_r <= FIELD_IDLE;
    end else begin
      field_r     <= field_nxt;
      count_r     <= count_nxt;
      data_r      <= data_nxt;
      frag_left_r <= frag_left_nxt;
      if (load) begin
        history_r <= gen_byte[WB_W-1:WB_W-2];
      end
    end
  end

  // ===========================================================================
  // Write bus register
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_clear) begin
      wb_valid_r <= 1'b0;
    end else if (load) begin
      wb_valid_r <= 1'b1;
    end else if (i_wb_ready) begin
      wb_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      wb_nrz_r      <= gen_byte;
      wb_precomp_r  <= gen_precomp;
      frag_last_r   <= gen_frag_last;
      sector_last_r <= gen_frag_last && last_frag_r;
      demand_r      <= gen_demand;
      need_r        <= gen_need;
    end
  end

  assign o_wb_valid    = wb_valid_r;
  assign o_wb_nrz      = wb_nrz_r;
  assign o_wb_precomp  = wb_precomp_r;

  assign o_frag_open   = fields_left || (wb_valid_r && !i_wb_ready);
  assign o_frag_end    = accept && frag_last_r;
  assign o_sector_end  = accept && sector_last_r;
  assign o_demand      = accept && demand_r;
  assign o_demand_need = need_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Data words and parity are always ready in time, so a fragment has no gap
  a_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fields_left && !i_start && !i_clear && (!wb_valid_r || i_wb_ready) |-> gen_valid);

  a_wb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_clear)
      wb_valid_r && !i_wb_ready |=> wb_valid_r && $stable(
      wb_nrz_r
  ) && $stable(
      wb_precomp_r
  ));

  a_data_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_r <= transfer_count_t'(DATA_TRANSFERS));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && !i_first |-> (field_r == FIELD_DONE) && !wb_valid_r);

endmodule
