// =============================================================================
// tb_flw_top_xreset.sv : block netlist leaving reset from unknown state
// =============================================================================

`timescale 1ns / 1ps

module tb_flw_top_xreset;

  localparam int RESET_CYCLES = 4;
  localparam logic [7:0] VGA_INIT_RESET = 8'h80;
  localparam logic [3:0] CTLE_RESET = 4'h6;
  int   idle_cycles = 200;

  logic clk = 1'b0;
  logic rst_n;

  always #1.25 clk = !clk;

  // ===========================================================================
  // Block, every input held low
  // ===========================================================================

  logic [7:0] vga_code;
  logic [3:0] ctle_code;
  logic wb_valid;
  logic [7:0] wb_nrz;
  logic [15:0] wb_precomp;
  logic wr_tready;
  logic wst_valid;
  logic [7:0] wst_tag;
  logic [2:0] wst_code;
  logic rd_tvalid;
  logic [31:0] rd_tdata;
  logic rd_tlast;
  logic [71:0] rd_tuser;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  flw_top dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_adc_data  ('0),
      .o_vga_code  (vga_code),
      .o_ctle_code (ctle_code),
      .o_wb_valid  (wb_valid),
      .i_wb_ready  (1'b0),
      .o_wb_nrz    (wb_nrz),
      .o_wb_precomp(wb_precomp),
      .i_read_gate (1'b0),
      .i_write_gate(1'b0),
      .i_servo_gate(1'b0),
      .i_frag_lba  ('0),
      .i_frag_tag  ('0),
      .i_frag_cont (1'b0),
      .i_frag_len  ('0),
      .i_wr_tvalid (1'b0),
      .o_wr_tready (wr_tready),
      .i_wr_tdata  ('0),
      .i_wr_tlast  (1'b0),
      .i_wr_tuser  ('0),
      .o_wst_valid (wst_valid),
      .o_wst_tag   (wst_tag),
      .o_wst_code  (wst_code),
      .o_rd_tvalid (rd_tvalid),
      .i_rd_tready (1'b0),
      .o_rd_tdata  (rd_tdata),
      .o_rd_tlast  (rd_tlast),
      .o_rd_tuser  (rd_tuser),
      .i_psel      (1'b0),
      .i_penable   (1'b0),
      .i_pwrite    (1'b0),
      .i_paddr     ('0),
      .i_pwdata    ('0),
      .i_pstrb     ('0),
      .i_pprot     ('0),
      .o_prdata    (prdata),
      .o_pready    (pready),
      .o_pslverr   (pslverr),
      .o_irq       (irq)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Control outputs must be known from the cycle after the first reset edge.
  // Data outputs are only counted, because they are qualified by a valid.
  int errors = 0;
  int reset_errors = 0;
  int data_unknown = 0;

  task automatic check_outputs(input string phase, input int cycle);
    logic [16:0] control;
    control = {
      wr_tready, rd_tvalid, wb_valid, wst_valid, pready, pslverr, irq, vga_code, ctle_code
    };
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR %s cycle %0d: wr_tready %b rd_tvalid %b wb_valid %b wst_valid %b pready %b",
                 phase, cycle, wr_tready, rd_tvalid, wb_valid, wst_valid, pready);
        $display("ERROR %s cycle %0d: pslverr %b irq %b vga_code %b ctle_code %b", phase, cycle,
                 pslverr, irq, vga_code, ctle_code);
      end
    end
    if ((phase == "reset") && ({wr_tready, rd_tvalid, wb_valid, wst_valid, pready, pslverr, irq}
                               !== '0 || prdata !== '0)) begin
      errors++;
      $display("ERROR reset cycle %0d: a handshake, interrupt or read data output is not 0", cycle);
    end

    // Gates stay low, so the codes keep their reset values after reset too
    if (vga_code !== VGA_INIT_RESET || ctle_code !== CTLE_RESET) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR %s cycle %0d: VGA code %h, CTLE code %h, reset values %h and %h", phase,
                 cycle, vga_code, ctle_code, VGA_INIT_RESET, CTLE_RESET);
      end
    end
    if ($isunknown(
            {wb_nrz, wb_precomp, wst_tag, wst_code, rd_tdata, rd_tlast, rd_tuser, prdata}
        )) begin
      data_unknown++;
    end
  endtask

  initial begin
    void'($value$plusargs("IDLE=%d", idle_cycles));
    rst_n = 1'b0;
    @(posedge clk);
    for (int cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs("reset", cycle);
      @(posedge clk);
    end
    reset_errors = errors;
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < idle_cycles; cycle++) begin
      @(negedge clk);
      check_outputs("idle", cycle);
      @(posedge clk);
    end
    $display("%0d failed checks in reset, %0d in %0d cycles after reset", reset_errors,
             errors - reset_errors, idle_cycles);
    $display("%0d cycles with an unknown data output", data_unknown);
    if (errors == 0) begin
      $display("PASS tb_flw_top_xreset");
    end else begin
      $display("ERROR %0d checks failed", errors);
    end
    $finish;
  end

endmodule
