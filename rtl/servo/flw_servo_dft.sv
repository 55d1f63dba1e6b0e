// =============================================================================
// flw_servo_dft.sv : masked tone-bin DFT of one ADC word
// =============================================================================

module flw_servo_dft
  import flw_pkg::*;
  import flw_servo_pkg::*;
(
    input  logic                                i_clk,
    input  logic        [ LANES-1:0][ADC_W-1:0] i_word,
    input  logic        [ LANES-1:0]            i_mask,
    output logic signed [TERM_W-1:0]            o_re,
    output logic signed [TERM_W-1:0]            o_im
);

  localparam int unsigned DIFF_W = ADC_W + 1;
  localparam int unsigned PAIR_W = ADC_W + 2;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [TERM_W-1:0] term_t;

  function automatic term_t times_axis(input diff_t value);
    times_axis = term_t'(value) <<< 8;
  endfunction

  // 181 = 128 + 32 + 16 + 4 + 1
  function automatic term_t times_diagonal(input pair_t value);
    term_t wide;
    wide = term_t'(value);
    times_diagonal = (wide <<< 7) + (wide <<< 5) + (wide <<< 4) + (wide <<< 2) + wide;
  endfunction

  // ===========================================================================
  // Stage 1: lane differences
  // ===========================================================================

  sample_t [LANES-1:0] masked;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      masked[lane] = i_mask[lane] ? sample_t'(i_word[lane]) : '0;
    end
  end

  diff_t axis_re;
  diff_t axis_im;
  diff_t odd_a;
  diff_t odd_b;

  assign axis_re = diff_t'(masked[0]) - diff_t'(masked[4]);
  assign axis_im = diff_t'(masked[2]) - diff_t'(masked[6]);
  assign odd_a   = diff_t'(masked[1]) - diff_t'(masked[5]);
  assign odd_b   = diff_t'(masked[7]) - diff_t'(masked[3]);

  diff_t axis_re_r;
  diff_t axis_im_r;
  pair_t diag_re_r;
  pair_t diag_im_r;

  always_ff @(posedge i_clk) begin
    axis_re_r <= axis_re;
    axis_im_r <= axis_im;
    diag_re_r <= pair_t'(odd_a) + pair_t'(odd_b);
    diag_im_r <= pair_t'(odd_a) - pair_t'(odd_b);
  end

  // ===========================================================================
  // Stage 2: weighted sums
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    o_re <= times_axis(axis_re_r) + times_diagonal(diag_re_r);
    o_im <= times_axis(axis_im_r) + times_diagonal(diag_im_r);
  end

endmodule
