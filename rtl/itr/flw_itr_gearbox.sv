// =============================================================================
// flw_itr_gearbox.sv : packs interpolator outputs into eight-sample words
// =============================================================================

module flw_itr_gearbox
  import flw_pkg::*;
  import flw_itr_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [COUNT_W-1:0]            i_count,
    input  logic      [  LANES-1:0][ITR_W-1:0] i_sample,
    output itr_word_t                          o_word,
    output logic      [COUNT_W-1:0]            o_fill
);

  localparam int unsigned HELD = LANES - 1;
  localparam int unsigned JOINED = LANES + HELD;

  logic [HELD-1:0][ITR_W-1:0] held_r;
  logic [HELD-1:0][ITR_W-1:0] held_nxt;
  logic [COUNT_W-1:0] fill_r;
  logic [COUNT_W-1:0] fill_nxt;
  logic [JOINED-1:0][ITR_W-1:0] joined;
  logic [COUNT_W:0] total;
  logic emit;

  // ---------------------------------------------------------------------------
  // Append the new outputs behind the held ones
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int j = 0; j < JOINED; j++) begin
      joined[j] = '0;
      if (j < int'(fill_r)) begin
        joined[j] = held_r[j];
      end else if (j - int'(fill_r) < LANES) begin
        joined[j] = i_sample[j-int'(fill_r)];
      end
    end

    total = (COUNT_W + 1)'(fill_r) + (COUNT_W + 1)'(i_count);
    emit  = total >= (COUNT_W + 1)'(LANES);

    if (emit) begin
      fill_nxt = COUNT_W'(total - (COUNT_W + 1)'(LANES));
      for (int j = 0; j < HELD; j++) begin
        held_nxt[j] = joined[LANES+j];
      end
    end else begin
      fill_nxt = COUNT_W'(total);
      for (int j = 0; j < HELD; j++) begin
        held_nxt[j] = joined[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r       <= '0;
      o_word.valid <= 1'b0;
    end else begin
      fill_r       <= fill_nxt;
      o_word.valid <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    held_r <= held_nxt;
    if (emit) begin
      o_word.sample <= joined[LANES-1:0];
    end
  end

  assign o_fill = fill_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r < COUNT_W'(LANES));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count <= COUNT_W'(LANES));

endmodule
