// =============================================================================
// flw_ldpc_syndrome.sv : output-pass syndrome and changed-bit count
// =============================================================================

module flw_ldpc_syndrome
  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Output pass, one column per cycle
    input logic                  i_valid,
    input logic                  i_final,
    input column_slots_t         i_slots,
    input logic          [Z-1:0] i_hard,
    input logic          [Z-1:0] i_channel_hard,

    // Totals
    output logic                 o_final,
    output logic                 o_syndrome_zero,
    output logic [CHANGED_W-1:0] o_changed
);

  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK + 1);
  localparam int unsigned COLUMN_COUNT_W = $clog2(Z + 1);
  localparam int unsigned OR_GROUP = 64;
  localparam int unsigned OR_GROUPS = (CODE_LAYERS * Z) / OR_GROUP;

  // ===========================================================================
  // Rotation into layer row order
  // ===========================================================================

  logic [GROUPS-1:0][Z-1:0] rotated;
  column_slots_t slots_r;
  logic valid_r;
  logic final_r;

  for (genvar g = 0; g < GROUPS; g++) begin : g_rotate
    flw_ldpc_shifter #(
        .FIELD_W(1)
    ) u_shifter (
        .i_clk   (i_clk),
        .i_data  (i_hard),
        .i_amount(i_slots[g].shift),
        .o_data  (rotated[g])
    );
  end

  // ===========================================================================
  // Changed decisions of one column
  // ===========================================================================

  logic [Z-1:0] changed_bits;
  logic [CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_r;

  assign changed_bits = i_hard ^ i_channel_hard;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_count_r[c] <= CHUNK_COUNT_W'($countones(changed_bits[c*CHUNK+:CHUNK]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      final_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      final_r <= i_valid && i_final;
    end
  end

  always_ff @(posedge i_clk) begin
    slots_r <= i_slots;
  end

  // ===========================================================================
  // Accumulation
  // ===========================================================================

  logic [CODE_LAYERS-1:0][Z-1:0] syndrome_r;
  logic [COLUMN_COUNT_W-1:0] column_count_r;
  logic column_valid_r;
  logic sum_final_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syndrome_r <= '0;
    end else if (i_clear) begin
      syndrome_r <= '0;
    end else if (valid_r) begin
      for (int l = 0; l < CODE_LAYERS; l++) begin
        for (int g = 0; g < GROUPS; g++) begin
          if (int'(CODE_LAYER_GROUP[l]) == g && slots_r[g].valid &&
              slots_r[g].word == LAYER_WORD[l]) begin
            syndrome_r[l] <= syndrome_r[l] ^ rotated[g];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [COLUMN_COUNT_W-1:0] total;
    total = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      total = total + COLUMN_COUNT_W'(chunk_count_r[c]);
    end
    column_count_r <= total;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_valid_r <= 1'b0;
      sum_final_r    <= 1'b0;
      o_changed      <= '0;
    end else begin
      column_valid_r <= valid_r;
      sum_final_r    <= final_r;
      if (i_clear) begin
        o_changed <= '0;
      end else if (column_valid_r) begin
        o_changed <= o_changed + CHANGED_W'(column_count_r);
      end
    end
  end

  // ===========================================================================
  // Zero test
  // ===========================================================================

  logic [OR_GROUPS-1:0] partial_r;
  logic [CODE_LAYERS*Z-1:0] syndrome_flat;

  assign syndrome_flat = syndrome_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < OR_GROUPS; p++) begin
      partial_r[p] <= |syndrome_flat[p*OR_GROUP+:OR_GROUP];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_final <= 1'b0;
    end else begin
      o_final <= sum_final_r;
    end
  end

  assign o_syndrome_zero = !(|partial_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_valid && !valid_r);

  a_final_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_final |=> !o_final);

endmodule
