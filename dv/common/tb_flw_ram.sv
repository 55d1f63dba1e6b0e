// =============================================================================
// tb_flw_ram.sv : random traffic bench for the RAM wrappers
// =============================================================================

module tb_flw_ram;

  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  int   cycle = 0;
  logic register_done;
  logic macro_done;

  always #1 clk = !clk;

  // Small arrays, built from registers
  tb_flw_ram_pair #(
      .SP_DEPTH(24),
      .SP_WIDTH(12),
      .DP_DEPTH(16),
      .DP_WIDTH(10)
  ) u_registers (
      .clk   (clk),
      .o_done(register_done)
  );

  // Macro tiles in rows and columns, with a partly used last row and column
  tb_flw_ram_pair #(
      .SP_DEPTH(144),
      .SP_WIDTH(100),
      .DP_DEPTH(72),
      .DP_WIDTH(90)
  ) u_macros (
      .clk   (clk),
      .o_done(macro_done)
  );

  // ---------------------------------------------------------------------------
  // Watchdog and end
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  initial begin
    wait (register_done && macro_done);
    $display("PASS tb_flw_ram");
    $finish;
  end

endmodule
