// =============================================================================
// flw_itr_acq.sv : preamble DFT windows and their phases
// =============================================================================

module flw_itr_acq
  import flw_pkg::*;
  import flw_itr_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_clear,
    input  logic        [COUNT_W-1:0]            i_count,
    input  logic        [  LANES-1:0][ITR_W-1:0] i_sample,
    input  lane_tag_t   [  LANES-1:0]            i_tag,
    output logic                                 o_done,
    output logic signed [ TERR_W-1:0]            o_error_1,
    output logic signed [ TERR_W-1:0]            o_error_2
);

  localparam int unsigned WINDOWS = 2;
  localparam int unsigned LEN_W = 6;

  typedef logic signed [DFT_W-1:0] sum_t;

  // ---------------------------------------------------------------------------
  // Kernel weights 1, -j, -1, j per output
  // ---------------------------------------------------------------------------

  sum_t real_part[WINDOWS];
  sum_t imag_part[WINDOWS];
  logic [LEN_W-1:0] taken[WINDOWS];

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      real_part[w] = '0;
      imag_part[w] = '0;
      taken[w]     = '0;
      for (int k = 0; k < LANES; k++) begin
        if ((k < int'(i_count)) && (int'(i_tag[k].window) == w + 1)) begin
          taken[w] = taken[w] + 1'b1;
          case (i_tag[k].kernel)
            2'd0: real_part[w] = real_part[w] + DFT_W'($signed(i_sample[k]));
            2'd1: imag_part[w] = imag_part[w] - DFT_W'($signed(i_sample[k]));
            2'd2: real_part[w] = real_part[w] - DFT_W'($signed(i_sample[k]));
            default: imag_part[w] = imag_part[w] + DFT_W'($signed(i_sample[k]));
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------

  sum_t real_sum_r[WINDOWS];
  sum_t imag_sum_r[WINDOWS];
  logic [LEN_W-1:0] length_r[WINDOWS];
  logic [WINDOWS-1:0] start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int w = 0; w < WINDOWS; w++) begin
        real_sum_r[w] <= '0;
        imag_sum_r[w] <= '0;
        length_r[w]   <= '0;
      end
      start_r <= '0;
    end else begin
      for (int w = 0; w < WINDOWS; w++) begin
        real_sum_r[w] <= real_sum_r[w] + real_part[w];
        imag_sum_r[w] <= imag_sum_r[w] + imag_part[w];
        length_r[w]   <= length_r[w] + taken[w];
        start_r[w]    <= (taken[w] != '0) && (length_r[w] + taken[w] == LEN_W'(ACQ_LEN));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase of each window
  // ---------------------------------------------------------------------------

  logic [WINDOWS-1:0] done;

  flw_itr_cordic u_cordic_1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start_r[0]),
      .i_real (real_sum_r[0]),
      .i_imag (imag_sum_r[0]),
      .o_done (done[0]),
      .o_error(o_error_1)
  );

  flw_itr_cordic u_cordic_2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start_r[1]),
      .i_real (real_sum_r[1]),
      .i_imag (imag_sum_r[1]),
      .o_done (done[1]),
      .o_error(o_error_2)
  );

  logic first_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      first_ready_r <= 1'b0;
    end else if (done[0]) begin
      first_ready_r <= 1'b1;
    end
  end

  assign o_done = done[1] && first_ready_r;


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (length_r[0] <= LEN_W'(ACQ_LEN)) && (length_r[1] <= LEN_W'(ACQ_LEN)));

  a_first_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done[1] |-> first_ready_r);

  a_window_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r[1] |-> (length_r[0] == LEN_W'(ACQ_LEN)));

endmodule
