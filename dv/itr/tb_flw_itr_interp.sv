// =============================================================================
// tb_flw_itr_interp.sv : interpolator response near the band edge
// =============================================================================

module tb_flw_itr_interp;

  import flw_pkg::*;
  import flw_itr_pkg::*;

  localparam real AMPLITUDE = 100.0;
  localparam int WORDS = 3000;
  localparam int LATENCY = 4;
  localparam int WATCHDOG_CYCLES = 20000;

  // Worst error over all fractions: the coefficient design gives 0.039, 0.048
  // and 0.265 at these tones, and 0.02 is allowed for the 8-bit datapath. A
  // four-tap cubic gives 0.71 at 0.4375.
  localparam int TONES = 3;
  localparam real FREQUENCY[TONES] = '{0.125, 0.25, 0.4375};
  localparam real LIMIT[TONES] = '{0.06, 0.07, 0.29};

  logic clk = 1'b0;
  logic rst_n;
  logic [LANES-1:0][FE_W-1:0] sample;
  logic [LANES-1:0][SEL_W-1:0] select;
  logic [LANES-1:0][MU_W-1:0] mu;
  logic [COUNT_W-1:0] count;
  logic [LANES-1:0][ITR_W-1:0] out_sample;

  always #1 clk = !clk;

  flw_itr_interp dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_sample(sample),
      .i_valid (1'b1),
      .i_count (COUNT_W'(LANES)),
      .i_select(select),
      .i_mu    (mu),
      .o_count (count),
      .o_sample(out_sample)
  );

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  initial begin
    real expected[$][LANES];
    bit  passed;
    passed = 1'b1;
    rst_n = 1'b0;
    sample = '0;
    select = '0;
    mu = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int tone = 0; tone < TONES; tone++) begin
      real phase;
      real worst;
      real square;
      int  measured;
      phase = real'($urandom_range(999, 0)) / 1000.0;
      worst = 0.0;
      square = 0.0;
      measured = 0;
      expected.delete();
      for (int n = 0; n < WORDS + LATENCY; n++) begin
        real want[LANES];
        for (int k = 0; k < LANES; k++) begin
          real value;
          value = AMPLITUDE *
              $cos(6.283185307179586 * (FREQUENCY[tone] * real'(8 * n + k) + phase));
          sample[k] = FE_W'(int'($floor(value + 0.5)));
        end
        for (int k = 0; k < LANES; k++) begin
          int  base;
          int  fraction;
          real position;
          base = $urandom_range(7, 0) - 2;
          fraction = $urandom_range(255, 0);
          select[k] = SEL_W'(base + 2);
          mu[k] = MU_W'(fraction);
          position = real'(8 * (n - 2) + base) + real'(fraction) / 256.0;
          want[k] = AMPLITUDE * $cos(6.283185307179586 * (FREQUENCY[tone] * position + phase));
        end
        expected.push_back(want);
        @(negedge clk);
        if (n >= LATENCY + 8) begin
          real got[LANES];
          got = expected[n-LATENCY];
          for (int k = 0; k < LANES; k++) begin
            real error;
            error = (real'($signed(out_sample[k])) - got[k]) / AMPLITUDE;
            if (error < 0.0) error = -error;
            if (error > worst) worst = error;
            square += error * error;
            measured++;
          end
        end
      end
      $display(
          "tone %.4f fs: worst error %.3f, rms %.4f of the amplitude over %0d outputs (limit %.2f)",
          FREQUENCY[tone], worst, $sqrt(square / real'(measured)), measured, LIMIT[tone]);
      if (worst > LIMIT[tone]) passed = 1'b0;
    end

    if (count != COUNT_W'(LANES)) $fatal(1, "lane count %0d", count);
    if (!passed) $fatal(1, "interpolator error above its limit");
    $display("PASS itr_interp_band");
    $finish;
  end

endmodule
