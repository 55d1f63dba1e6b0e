// =============================================================================
// flw_wr_coder.sv : CRC, scrambler and QC-LDPC encoder
// =============================================================================

module flw_wr_coder
  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_wr_pkg::*;
#(
    parameter int WORD_FIFO_DEPTH = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic [         LBA_W-1:0] i_lba,
    // Payload words from the input stage
    input  logic                      i_word_valid,
    output logic                      o_word_ready,
    input  logic [         AXI_W-1:0] i_word,
    // Scrambled words toward the field sequencer
    output logic                      o_info_valid,
    input  logic                      i_info_ready,
    output logic [         AXI_W-1:0] o_info,
    // Parity words
    output logic                      o_parity_ready,
    input  logic [PARITY_INDEX_W-1:0] i_parity_index,
    output logic [         AXI_W-1:0] o_parity
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned STEPS = CODE_GROUPS;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned PARITY_STEPS = PARITY_COLUMNS;
  localparam int unsigned PARITY_STEP_W = $clog2(PARITY_STEPS + 1);
  localparam int unsigned PARITY_SECOND_REUSE = 6;  // layer where p0 enters again
  localparam int unsigned BLOCK_INDEX_W = $clog2(BLOCK_WORDS);
  localparam int unsigned COLUMN_W = $clog2(INFO_COLUMNS);

  typedef logic [Z-1:0] block_t;

  // Rotation of the code convention: result[i] = block[(i + shift) mod Z]
  function automatic block_t rotate(block_t block, code_shift_t shift);
    block_t value;
    value = block;
    for (int stage = 0; stage < CODE_SHIFT_W; stage++) begin
      if (shift[stage]) begin
        value = (value >> (1 << stage)) | (value << (Z - (1 << stage)));
      end
    end
    return value;
  endfunction

  // ===========================================================================
  // Word stage: CRC and scrambler
  // ===========================================================================

  word_count_t                   word_r;
  logic        [      CRC_W-1:0] crc_r;
  logic        [SCRAMBLER_W-1:0] scrambler_r;
  logic        [      CRC_W-1:0] crc_in;
  logic        [      CRC_W-1:0] crc_out;
  logic        [SCRAMBLER_W-1:0] scrambler_in;
  logic        [SCRAMBLER_W-1:0] scrambler_out;
  logic        [      AXI_W-1:0] plain_word;
  logic        [      AXI_W-1:0] scrambled_word;
  logic                          payload_word;
  logic                          first_word_r;
  logic                          payload_word_r;
  logic                          info_word_r;
  logic                          word_go;
  logic                          fifo_rst_n;
  logic                          info_fifo_ready;

  assign payload_word = payload_word_r;
  assign word_go = info_word_r && info_fifo_ready && (!payload_word || i_word_valid);
  assign o_word_ready = word_go && payload_word;

  // CRC words carry the register most significant bit first
  always_comb begin
    plain_word = i_word;
    if (!payload_word) begin
      for (int bit_index = 0; bit_index < AXI_W; bit_index++) begin
        plain_word[bit_index] = word_r[0] ? crc_r[AXI_W-1-bit_index] : crc_r[CRC_W-1-bit_index];
      end
    end
  end

  assign crc_in = first_word_r ? {16'hFFFF, i_lba} : crc_r;
  assign scrambler_in = first_word_r ? SCRAMBLER_SEED : scrambler_r;

  flw_crc64 u_crc (
      .i_crc (crc_in),
      .i_data(plain_word),
      .o_crc (crc_out)
  );

  flw_scrambler u_scrambler (
      .i_state(scrambler_in),
      .i_data (plain_word),
      .o_data (scrambled_word),
      .o_state(scrambler_out)
  );

  // Decodes of the word count are kept in registers beside it, because they
  // select the inputs of the CRC and scrambler trees
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      word_r         <= '0;
      first_word_r   <= 1'b1;
      payload_word_r <= 1'b1;
      info_word_r    <= 1'b1;
    end else if (word_go) begin
      word_r         <= word_r + 1'b1;
      first_word_r   <= 1'b0;
      payload_word_r <= (word_r < word_count_t'(PAYLOAD_WORDS - 1));
      info_word_r    <= (word_r < word_count_t'(INFO_WORDS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_go) begin
      scrambler_r <= scrambler_out;
      if (payload_word) begin
        crc_r <= crc_out;
      end
    end
  end

  // ===========================================================================
  // Word FIFO toward the write bus
  // ===========================================================================

  assign fifo_rst_n = i_rst_n && !i_clear;

  flw_fifo #(
      .DEPTH(WORD_FIFO_DEPTH),
      .WIDTH(AXI_W)
  ) u_info_fifo (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_valid(word_go),
      .o_ready(info_fifo_ready),
      .i_data (scrambled_word),
      .o_valid(o_info_valid),
      .i_ready(i_info_ready),
      .o_data (o_info)
  );

  // ===========================================================================
  // Block assembly
  // ===========================================================================

  logic   [      Z-AXI_W-1:0] block_r;
  block_t                     encode_block_r;
  logic   [     COLUMN_W-1:0] encode_column_r;
  logic                       block_done;
  logic   [BLOCK_INDEX_W-1:0] word_in_block;

  assign word_in_block = word_r[BLOCK_INDEX_W-1:0];
  assign block_done = word_go && (word_in_block == BLOCK_INDEX_W'(BLOCK_WORDS - 1));

  always_ff @(posedge i_clk) begin
    if (word_go && !block_done) begin
      block_r[AXI_W*word_in_block+:AXI_W] <= scrambled_word;
    end
    if (block_done) begin
      encode_block_r  <= {scrambled_word, block_r};
      encode_column_r <= word_r[WORD_COUNT_W-1:BLOCK_INDEX_W];
    end
  end

  // ===========================================================================
  // Encoder: three rotate-and-XOR steps per block
  // ===========================================================================

  logic        [      STEP_W-1:0] step_r;
  logic                           lookup_valid_r;
  code_layer_t                    lookup_layer_r;
  code_shift_t                    lookup_shift_r;
  logic                           lookup_last_r;
  logic                           rotate_valid_r;
  code_layer_t                    rotate_layer_r;
  logic                           rotate_last_r;
  block_t                         rotated_r;
  block_t                         accumulator_r  [LAYERS];
  logic                           last_block_r;
  code_circ_t                     circ;
  logic                           info_done;

  logic        [CODE_GROUP_W-1:0] step_group;

  // The lookup table is padded to a power of two, so no index runs past it
  localparam int unsigned TABLE_ENTRIES = 2 ** (COLUMN_W + CODE_GROUP_W);

  code_circ_t [TABLE_ENTRIES-1:0] circ_table;

  for (genvar column = 0; column < 2 ** COLUMN_W; column++) begin : g_column
    for (genvar group = 0; group < 2 ** CODE_GROUP_W; group++) begin : g_group
      if ((column < INFO_COLUMNS) && (group < CODE_GROUPS)) begin : g_entry
        assign circ_table[(column<<CODE_GROUP_W)+group] = CODE_COLUMN_CIRCS[column][group];
      end else begin : g_pad
        assign circ_table[(column<<CODE_GROUP_W)+group] = '0;
      end
    end
  end

  assign step_group = (step_r < STEP_W'(STEPS)) ? step_r[CODE_GROUP_W-1:0] : '0;
  assign circ = circ_table[{encode_column_r, step_group}];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      step_r         <= STEP_W'(STEPS);
      lookup_valid_r <= 1'b0;
      rotate_valid_r <= 1'b0;
      last_block_r   <= 1'b0;
    end else begin
      if (block_done) begin
        step_r       <= '0;
        last_block_r <= (word_r[WORD_COUNT_W-1:BLOCK_INDEX_W] == COLUMN_W'(INFO_COLUMNS - 1));
      end else if (step_r != STEP_W'(STEPS)) begin
        step_r <= step_r + 1'b1;
      end
      lookup_valid_r <= (step_r != STEP_W'(STEPS)) && circ.valid;
      rotate_valid_r <= lookup_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_layer_r <= circ.layer;
    lookup_shift_r <= circ.shift;
    lookup_last_r  <= last_block_r && (step_r == STEP_W'(STEPS - 1));
    rotate_layer_r <= lookup_layer_r;
    rotate_last_r  <= lookup_last_r;
    rotated_r      <= rotate(encode_block_r, lookup_shift_r);
  end

  assign info_done = rotate_valid_r && rotate_last_r;

  // ===========================================================================
  // Staircase parity, one block per cycle
  // ===========================================================================

  logic   [PARITY_STEP_W-1:0] parity_step_r;
  logic                       parity_busy_r;
  logic                       parity_ready_r;
  block_t                     parity0_r;
  block_t                     all_layers;

  always_comb begin
    all_layers = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      all_layers ^= accumulator_r[layer];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      parity_step_r  <= '0;
      parity_busy_r  <= 1'b0;
      parity_ready_r <= 1'b0;
    end else if (info_done) begin
      parity_step_r <= '0;
      parity_busy_r <= 1'b1;
    end else if (parity_busy_r) begin
      parity_step_r <= parity_step_r + 1'b1;
      if (parity_step_r == PARITY_STEP_W'(PARITY_STEPS - 1)) begin
        parity_busy_r  <= 1'b0;
        parity_ready_r <= 1'b1;
      end
    end
  end

  // Parity block t + 1 replaces accumulator t, so the accumulators hold p1..p11
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        accumulator_r[layer] <= '0;
      end
    end else if (rotate_valid_r) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (rotate_layer_r == code_layer_t'(layer)) begin
          accumulator_r[layer] <= accumulator_r[layer] ^ rotated_r;
        end
      end
    end else if (parity_busy_r) begin
      if (parity_step_r == '0) begin
        parity0_r <= all_layers;
      end else if (parity_step_r == PARITY_STEP_W'(1)) begin
        accumulator_r[0] <= accumulator_r[0] ^ rotate(parity0_r, code_shift_t'(1));
      end else begin
        for (int layer = 1; layer < LAYERS - 1; layer++) begin
          if (parity_step_r == PARITY_STEP_W'(layer + 1)) begin
            accumulator_r[layer] <= accumulator_r[layer] ^ accumulator_r[layer-1] ^
                ((layer == PARITY_SECOND_REUSE) ? parity0_r : '0);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Parity word read
  // ===========================================================================

  logic   [PARITY_STEP_W-1:0] parity_block;
  logic   [BLOCK_INDEX_W-1:0] parity_word;
  block_t                     parity_selected;

  assign parity_block = PARITY_STEP_W'(i_parity_index[PARITY_INDEX_W-1:BLOCK_INDEX_W]);
  assign parity_word  = i_parity_index[BLOCK_INDEX_W-1:0];

  always_comb begin
    parity_selected = parity0_r;
    for (int layer = 0; layer < LAYERS - 1; layer++) begin
      if (parity_block == PARITY_STEP_W'(layer + 1)) begin
        parity_selected = accumulator_r[layer];
      end
    end
  end

  assign o_parity       = parity_selected[AXI_W*parity_word+:AXI_W];
  assign o_parity_ready = parity_ready_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_word_decodes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (first_word_r == (word_r == '0))
      && (payload_word_r == (word_r < word_count_t'(PAYLOAD_WORDS)))
      && (info_word_r == (word_r < word_count_t'(INFO_WORDS))));

  // A block is done at most every eight words, so the steps never overlap
  a_steps_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      block_done |-> (step_r == STEP_W'(STEPS)));

  a_info_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (step_r != STEP_W'(STEPS)) |-> circ.valid);

  a_no_encode_in_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      parity_busy_r |-> !rotate_valid_r && !lookup_valid_r);

  a_info_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) word_go |-> info_fifo_ready);

endmodule
