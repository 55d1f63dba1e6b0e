// =============================================================================
// tb_flw_fifo.sv : random traffic bench for flw_fifo
// =============================================================================

module tb_flw_fifo;

  localparam int DEPTH = 4;
  localparam int WIDTH = 8;
  localparam int TRANSFERS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] model[$];
  int cycle = 0;
  int popped = 0;
  int valid_pct;
  int ready_pct;

  always #1 clk = !clk;

  flw_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles, %0d transfers", cycle, popped);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks, all on the falling edge
  // ---------------------------------------------------------------------------

  task automatic check_flags();
    if (out_valid !== (model.size() != 0)) begin
      $fatal(1, "o_valid %b with %0d words held", out_valid, model.size());
    end
    if (in_ready !== (model.size() < DEPTH)) begin
      $fatal(1, "o_ready %b with %0d words held", in_ready, model.size());
    end
  endtask

  task automatic step(input logic reset);
    @(negedge clk);
    check_flags();
    rst_n = !reset;
    in_valid = ($urandom_range(99) < valid_pct);
    in_data = WIDTH'($urandom);
    out_ready = ($urandom_range(99) < ready_pct);
    if (reset) begin
      model.delete();
    end else begin
      if (out_valid && out_ready) begin
        if (out_data !== model[0]) begin
          $fatal(1, "o_data %h, expected %h", out_data, model[0]);
        end
        void'(model.pop_front());
        popped++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    valid_pct = 50;
    ready_pct = 50;

    // reset, then push and pop in the first cycle out of it
    repeat (3) step(1'b1);
    valid_pct = 100;
    ready_pct = 100;
    step(1'b0);
    step(1'b0);

    while (popped < TRANSFERS) begin
      if ($urandom_range(499) == 0) begin
        valid_pct = 100;
        ready_pct = 100;
        repeat ($urandom_range(3, 1)) step(1'b1);
        step(1'b0);
      end else begin
        if ($urandom_range(63) == 0) begin
          valid_pct = $urandom_range(100);
          ready_pct = $urandom_range(100);
        end
        step(1'b0);
      end
    end

    $display("PASS tb_flw_fifo %0d transfers in %0d cycles", popped, cycle);
    $finish;
  end

endmodule
