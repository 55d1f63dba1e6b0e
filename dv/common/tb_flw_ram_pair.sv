// =============================================================================
// tb_flw_ram_pair.sv : random traffic on one pair of RAM wrappers
// =============================================================================

module tb_flw_ram_pair #(
    parameter int SP_DEPTH = 24,
    parameter int SP_WIDTH = 12,
    parameter int DP_DEPTH = 16,
    parameter int DP_WIDTH = 10
) (
    input  logic clk,
    output logic o_done
);

  localparam int SP_ADDR_WIDTH = $clog2(SP_DEPTH);
  localparam int DP_ADDR_WIDTH = $clog2(DP_DEPTH);
  localparam int CYCLES = 30000;

  logic rst_n;
  int reads_checked = 0;
  int collisions = 0;

  logic sp_en;
  logic sp_we;
  logic [SP_ADDR_WIDTH-1:0] sp_addr;
  logic [SP_WIDTH-1:0] sp_wdata;
  logic [SP_WIDTH-1:0] sp_rdata;

  logic dp_re;
  logic [DP_ADDR_WIDTH-1:0] dp_raddr;
  logic [DP_WIDTH-1:0] dp_rdata;
  logic dp_we;
  logic [DP_ADDR_WIDTH-1:0] dp_waddr;
  logic [DP_WIDTH-1:0] dp_wdata;

  // Reference contents, with a flag per word once written
  logic [SP_WIDTH-1:0] sp_model[SP_DEPTH];
  bit sp_written[SP_DEPTH];
  logic [DP_WIDTH-1:0] dp_model[DP_DEPTH];
  bit dp_written[DP_DEPTH];

  // Expected read data after the next edge; unknown until a written word is read
  logic [SP_WIDTH-1:0] sp_expect;
  bit sp_expect_known = 1'b0;
  logic [DP_WIDTH-1:0] dp_expect;
  bit dp_expect_known = 1'b0;

  flw_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) dut_sp (
      .i_clk  (clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (sp_addr),
      .i_wdata(sp_wdata),
      .o_rdata(sp_rdata)
  );

  flw_ram_1r1w #(
      .DEPTH(DP_DEPTH),
      .WIDTH(DP_WIDTH)
  ) dut_dp (
      .i_clk  (clk),
      .i_re   (dp_re),
      .i_raddr(dp_raddr),
      .o_rdata(dp_rdata),
      .i_we   (dp_we),
      .i_waddr(dp_waddr),
      .i_wdata(dp_wdata)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and checks, all on the falling edge
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    if (sp_expect_known && (sp_rdata !== sp_expect)) begin
      $fatal(1, "%m: single-port read %h, expected %h", sp_rdata, sp_expect);
    end
    if (dp_expect_known && (dp_rdata !== dp_expect)) begin
      $fatal(1, "%m: 1r1w read %h, expected %h", dp_rdata, dp_expect);
    end
    reads_checked += int'(sp_expect_known) + int'(dp_expect_known);
  endtask

  // The bench reset only holds the enables low; the wrappers have no reset
  task automatic step(input logic reset, input logic force_access);
    @(negedge clk);
    check_outputs();
    rst_n = !reset;

    sp_en = !reset && (force_access || ($urandom_range(3) != 0));
    sp_we = $urandom_range(1);
    sp_addr = SP_ADDR_WIDTH'($urandom_range(SP_DEPTH - 1));
    sp_wdata = SP_WIDTH'($urandom);

    dp_re = !reset && (force_access || ($urandom_range(3) != 0));
    dp_we = !reset && (force_access || ($urandom_range(3) != 0));
    dp_raddr = DP_ADDR_WIDTH'($urandom_range(DP_DEPTH - 1));
    dp_waddr = ($urandom_range(3) == 0) ? dp_raddr : DP_ADDR_WIDTH'($urandom_range(DP_DEPTH - 1));
    dp_wdata = DP_WIDTH'($urandom);

    // Read data holds when not reading, so expectations only move on a read
    if (sp_en && sp_we) begin
      sp_model[sp_addr]   = sp_wdata;
      sp_written[sp_addr] = 1'b1;
    end else if (sp_en) begin
      sp_expect = sp_model[sp_addr];
      sp_expect_known = sp_written[sp_addr];
    end else if (!sp_expect_known) begin
      sp_expect = sp_rdata;
      sp_expect_known = !$isunknown(sp_rdata);
    end

    // A read of the word being written returns the old word
    if (dp_re) begin
      dp_expect = dp_model[dp_raddr];
      dp_expect_known = dp_written[dp_raddr];
      collisions += int'(dp_we && (dp_waddr == dp_raddr) && dp_written[dp_raddr]);
    end else if (!dp_expect_known) begin
      dp_expect = dp_rdata;
      dp_expect_known = !$isunknown(dp_rdata);
    end
    if (dp_we) begin
      dp_model[dp_waddr]   = dp_wdata;
      dp_written[dp_waddr] = 1'b1;
    end
  endtask

  initial begin
    o_done = 1'b0;
    rst_n = 1'b0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    dp_re = 1'b0;
    dp_we = 1'b0;
    dp_raddr = '0;
    dp_waddr = '0;
    dp_wdata = '0;

    // access both RAMs in the first cycle after reset
    repeat (2) step(1'b1, 1'b0);
    step(1'b0, 1'b1);

    for (int i = 0; i < CYCLES; i++) begin
      if ($urandom_range(999) == 0) begin
        repeat ($urandom_range(4, 1)) step(1'b1, 1'b0);
        step(1'b0, 1'b1);
      end else begin
        step(1'b0, 1'b0);
      end
    end
    step(1'b0, 1'b0);

    if (collisions == 0) begin
      $fatal(1, "%m: no read-during-write collision was exercised");
    end
    $display("%m: %0d reads checked, %0d collisions", reads_checked, collisions);
    o_done = 1'b1;
  end

endmodule
