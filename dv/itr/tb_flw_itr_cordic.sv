// =============================================================================
// tb_flw_itr_cordic.sv : window phase CORDIC against its definition
// =============================================================================

module tb_flw_itr_cordic;

  import flw_pkg::*;
  import flw_itr_pkg::*;

  localparam int RANDOM_PAIRS = 200000;
  localparam int EDGE_SPAN = 24;  // values taken at each end and around zero
  localparam int INPUT_MAX = (1 << (DFT_W - 1)) - 1;
  localparam int INPUT_MIN = -(1 << (DFT_W - 1));
  localparam int LATENCY = 4;  // edges from a start to its done
  localparam int GAP = 1;  // idle edges after each done
  localparam longint CYCLES_PER_PAIR = LATENCY + GAP + 2;

  logic clk = 1'b0;
  logic rst_n;
  logic start;
  logic signed [DFT_W-1:0] real_in;
  logic signed [DFT_W-1:0] imag_in;
  logic done;
  logic signed [TERR_W-1:0] error;

  always #1 clk = !clk;

  flw_itr_cordic dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_real (real_in),
      .i_imag (imag_in),
      .o_done (done),
      .o_error(error)
  );

  // The sweep of every input pair runs far longer than the default run
  longint cycle = 0;
  longint watchdog_cycles = CYCLES_PER_PAIR * (RANDOM_PAIRS + 64'd100000);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Reference: the vectoring CORDIC as the acquisition section defines it
  // ---------------------------------------------------------------------------

  function automatic int reference(input int i_sum, input int q_sum);
    int angle[9] = '{2048, 1209, 639, 324, 163, 81, 41, 20, 10};
    longint x;
    longint y;
    longint z;
    longint e;
    if ((i_sum > 0) && (q_sum >= 0)) begin
      x = i_sum;
      y = q_sum;
    end else if ((i_sum <= 0) && (q_sum > 0)) begin
      x = q_sum;
      y = -i_sum;
    end else if ((i_sum < 0) && (q_sum <= 0)) begin
      x = -i_sum;
      y = -q_sum;
    end else begin
      x = -q_sum;
      y = i_sum;
    end
    x = 4 * x;
    y = 4 * y;
    z = 0;
    for (int i = 0; i < 9; i++) begin
      longint x_shifted = x >>> i;
      longint y_shifted = y >>> i;
      if (y >= 0) begin
        x = x + y_shifted;
        y = y - x_shifted;
        z = z + angle[i];
      end else begin
        x = x - y_shifted;
        y = y + x_shifted;
        z = z - angle[i];
      end
    end
    e = (z - 2048 + 8) >>> 4;
    if (e > 127) e = 127;
    if (e < -128) e = -128;
    return int'(e);
  endfunction

  // ---------------------------------------------------------------------------
  // One window phase through the unit
  // ---------------------------------------------------------------------------

  longint checked = 0;
  longint mismatches = 0;

  task automatic check(input int i_value, input int q_value);
    logic signed [DFT_W-1:0] i_sum;
    logic signed [DFT_W-1:0] q_sum;
    logic signed [TERR_W-1:0] result;
    int expected;
    i_sum = DFT_W'(i_value);
    q_sum = DFT_W'(q_value);
    expected = reference(int'(i_sum), int'(q_sum));
    @(negedge clk);
    start   = 1'b1;
    real_in = i_sum;
    imag_in = q_sum;
    @(negedge clk);
    start   = 1'b0;
    real_in = $urandom();
    imag_in = $urandom();
    repeat (LATENCY - 2) @(negedge clk);
    if (done) $fatal(1, "done one edge early for (%0d, %0d)", i_sum, q_sum);
    @(negedge clk);
    if (!done) $fatal(1, "no done %0d edges after the start of (%0d, %0d)", LATENCY, i_sum, q_sum);
    if (int'(error) != expected) begin
      mismatches++;
      if (mismatches <= 10) begin
        $display("ERROR (%0d, %0d): error %0d, expected %0d", i_sum, q_sum, error, expected);
      end
    end
    checked++;
    result = error;
    repeat (GAP) begin
      @(negedge clk);
      if (error != result) $fatal(1, "error not held after done for (%0d, %0d)", i_sum, q_sum);
    end
  endtask

  initial begin
    int exhaustive;
    exhaustive = $test$plusargs("exhaustive");
    rst_n = 1'b0;
    start = 1'b0;
    real_in = '0;
    imag_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (exhaustive) begin
      watchdog_cycles = CYCLES_PER_PAIR * (64'd1 << (2 * DFT_W)) + 64'd1000;
      for (int i_sum = INPUT_MIN; i_sum <= INPUT_MAX; i_sum++) begin
        for (int q_sum = INPUT_MIN; q_sum <= INPUT_MAX; q_sum++) check(i_sum, q_sum);
      end
    end else begin
      // Rails, axes and diagonals, where the fold and the widths are tightest
      for (int a = 0; a < EDGE_SPAN; a++) begin
        for (int b = 0; b < EDGE_SPAN; b++) begin
          int low[3];
          low = '{INPUT_MIN + a, a - EDGE_SPAN / 2, INPUT_MAX - a};
          foreach (low[m]) begin
            foreach (low[n]) begin
              check(low[m], low[n] + b - a);
            end
          end
        end
      end
      for (int v = INPUT_MIN; v <= INPUT_MAX; v += 7) begin
        check(v, v);
        check(v, -v);
        check(v, 0);
        check(0, v);
        check(v, INPUT_MIN);
        check(INPUT_MAX, v);
      end
      for (int k = 0; k < RANDOM_PAIRS; k++) begin
        int i_sum = $signed(DFT_W'($urandom()));
        int q_sum = $signed(DFT_W'($urandom()));
        check(i_sum, q_sum);
      end
    end

    $display("%0d window phases compared with the reference, %0d mismatches", checked, mismatches);
    if (checked == 0) $fatal(1, "no phase compared");
    if (mismatches != 0) $fatal(1, "CORDIC differs from the reference");
    $display("PASS itr_cordic");
    $finish;
  end

endmodule
