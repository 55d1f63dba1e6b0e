// =============================================================================
// tb_model_ldpc.sv : flw_ldpc against the C reference model
// =============================================================================

module tb_model_ldpc;

  timeunit 1ns; timeprecision 1ps;

  import flw_pkg::*;
  import flw_model_dpi_pkg::*;
  import flw_code_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned RESULTS = 5;
  localparam int unsigned READ_OFFSET = 3;
  localparam int unsigned OUT_READ_OFFSET = 8;
  localparam int unsigned OUT_WRITE_OFFSET = 15;
  localparam int unsigned DONE_OFFSET = 161;
  localparam int unsigned ROUND_WATCHDOG = 30_000;
  localparam int unsigned REPORT_LIMIT = 8;
  localparam int unsigned MAX_CYCLES = 32_768;

  // Result vector layout of the model
  localparam int unsigned R_SYNDROME_ZERO = 0;
  localparam int unsigned R_ITERATIONS = 1;
  localparam int unsigned R_CHANGED = 2;
  localparam int unsigned R_LAYERS = 3;
  localparam int unsigned R_CIRCULANTS = 4;

  // ===========================================================================
  // Model
  // ===========================================================================

  import "DPI-C" function void flw_dpi_ldpc_round(
    input int iter_limit,
    input int alpha,
    input int stop_cycle
  );
  import "DPI-C" function int flw_dpi_ldpc_result(input int index);

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic                         start;
  ldpc_cmd_t                    cmd;
  logic         [          2:0] alpha;
  logic                         stop;
  logic                         busy;
  logic                         done;
  ldpc_result_t                 result;
  llr_req_t                     llr_req;
  logic         [LLR_ROW_W-1:0] llr_rdata;

  always #1.25 clk = !clk;

  flw_ldpc u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_cmd      (cmd),
      .i_alpha    (alpha),
      .i_stop     (stop),
      .o_busy     (busy),
      .o_done     (done),
      .o_result   (result),
      .o_llr_req  (llr_req),
      .i_llr_rdata(llr_rdata)
  );

  // ===========================================================================
  // Buffer port model and access log
  // ===========================================================================

  logic [LLR_ROW_W-1:0] llr_mem[COLUMNS];

  logic [QUARTERS-1:0] llr_quarters_1, llr_quarters_2;
  logic [LLR_ROW_W-1:0] llr_data_1, llr_data_2;

  int unsigned cycle;
  int unsigned round_start;
  int          read_row    [MAX_CYCLES];
  int          write_row   [MAX_CYCLES];
  bit          busy_seen   [MAX_CYCLES];
  int unsigned port_errors;

  always @(posedge clk) begin
    int unsigned offset;
    offset = cycle - round_start;
    cycle          <= cycle + 1;

    llr_quarters_1 <= llr_req.rd_en ? llr_req.rd_quarters : '0;
    llr_data_1     <= llr_mem[llr_req.rd_row];
    llr_quarters_2 <= llr_quarters_1;
    llr_data_2     <= llr_data_1;
    for (int q = 0; q < QUARTERS; q++) begin
      if (llr_quarters_2[q])
        llr_rdata[q*LLR_QUARTER_W+:LLR_QUARTER_W] <= llr_data_2[q*LLR_QUARTER_W+:LLR_QUARTER_W];
    end

    if (llr_req.wr_en) begin
      for (int q = 0; q < QUARTERS; q++) begin
        if (llr_req.wr_quarters[q])
          llr_mem[llr_req.wr_row][q*LLR_QUARTER_W+:LLR_QUARTER_W] <= llr_req.wr_data[q*LLR_QUARTER_W+:LLR_QUARTER_W];
      end
    end

    if (rst_n && offset < MAX_CYCLES) begin
      read_row[offset]  <= llr_req.rd_en ? int'(llr_req.rd_row) : -1;
      write_row[offset] <= llr_req.wr_en ? int'(llr_req.wr_row) : -1;
      busy_seen[offset] <= busy;
    end

    if (rst_n && llr_req.rd_en && llr_req.rd_quarters != '1) begin
      port_errors <= port_errors + 1;
      $display("ERROR cycle %0d: read of quarters %b, expected whole rows", offset,
               llr_req.rd_quarters);
    end
    if (rst_n && llr_req.wr_en && llr_req.wr_quarters != '1) begin
      port_errors <= port_errors + 1;
      $display("ERROR cycle %0d: write of quarters %b, expected whole rows", offset,
               llr_req.wr_quarters);
    end
    if (rst_n && llr_req.rd_en && llr_req.wr_en && llr_req.rd_row[0] == llr_req.wr_row[0]) begin
      port_errors <= port_errors + 1;
      $display("ERROR cycle %0d: read row %0d and write row %0d in one bank", offset,
               llr_req.rd_row, llr_req.wr_row);
    end
  end

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  int           model   [RESULTS];
  int unsigned  errors;

  task automatic model_ldpc_round(int limit, int factor, int stop_cycle);
    for (int k = 0; k < N_BITS; k++) flw_dpi_set_field(k, int'(fields[k]));
    flw_dpi_ldpc_round(limit, factor, stop_cycle);
    for (int k = 0; k < N_BITS; k++) expected[k] = 8'(flw_dpi_field(k));
    for (int i = 0; i < RESULTS; i++) model[i] = flw_dpi_ldpc_result(i);
  endtask

  // Expected row access of a cycle of the round, -1 for none
  function automatic int expected_read(int unsigned offset, int unsigned circulants);
    if (offset >= READ_OFFSET && offset < READ_OFFSET + circulants) begin
      return int'(CODE_SCHEDULE[(offset-READ_OFFSET)%CODE_EDGES].column);
    end
    if (offset >= circulants + OUT_READ_OFFSET && offset < circulants + OUT_READ_OFFSET + COLUMNS) begin
      return int'(offset - circulants - OUT_READ_OFFSET);
    end
    return -1;
  endfunction

  function automatic int expected_write(int unsigned offset, int unsigned circulants);
    if (offset >= circulants + OUT_WRITE_OFFSET && offset < circulants + OUT_WRITE_OFFSET + COLUMNS) begin
      return int'(offset - circulants - OUT_WRITE_OFFSET);
    end
    return -1;
  endfunction

  task automatic channel_from_plant(int snr);
    int seed;
    seed = int'($urandom);
    model_plant(seed, snr);
    model_plant_cfg(snr);
    foreach (fields[k]) fields[k] = 8'h00;
    model_det_pass();
    fields = expected;
  endtask

  task automatic run_round(string name, int limit, int factor, int stop_cycle);
    int unsigned mismatches;
    int unsigned timing;
    int unsigned circulants;
    int unsigned length;

    model_ldpc_round(limit, factor, stop_cycle);
    circulants = model[R_CIRCULANTS];
    length = circulants + DONE_OFFSET;
    for (int r = 0; r < COLUMNS; r++) begin
      for (int i = 0; i < Z; i++)
      llr_mem[r][i*LLR_FIELD_W+:LLR_FIELD_W] = fields[Z*r+i][LLR_FIELD_W-1:0];
    end

    @(negedge clk);
    round_start = cycle;
    start = 1'b1;
    cmd.iter_limit = 6'(limit);
    cmd.first_round = 1'b1;
    alpha = 3'(factor);
    @(negedge clk);
    start = 1'b0;
    while (!done) begin
      stop = stop_cycle > 0 && cycle - round_start == stop_cycle;
      @(negedge clk);
      if (cycle - round_start > ROUND_WATCHDOG)
        $fatal(1, "%s: no o_done after %0d cycles", name, ROUND_WATCHDOG);
    end
    stop   = 1'b0;
    timing = 0;
    if (cycle - round_start != length) begin
      timing++;
      $display("ERROR %s: o_done in cycle %0d, expected %0d", name, cycle - round_start, length);
    end
    if (result.syndrome_zero != model[R_SYNDROME_ZERO][0] || int'(result.iterations) != model[R_ITERATIONS]
        || int'(result.changed) != model[R_CHANGED]) begin
      timing++;
      $display(
          "ERROR %s: result syndrome_zero %0d iterations %0d changed %0d, expected %0d %0d %0d",
          name, result.syndrome_zero, result.iterations, result.changed, model[R_SYNDROME_ZERO],
          model[R_ITERATIONS], model[R_CHANGED]);
    end
    repeat (2) @(negedge clk);

    // Access cycles
    for (int unsigned c = 0; c <= length && c < MAX_CYCLES; c++) begin
      int exp_read;
      int exp_write;
      exp_read  = expected_read(c, circulants);
      exp_write = expected_write(c, circulants);
      if (read_row[c] != exp_read || write_row[c] != exp_write || busy_seen[c] != (c >= 1 && c <= length)) begin
        if (timing < REPORT_LIMIT) begin
          $display("ERROR %s: cycle %0d read %0d write %0d busy %0d, expected %0d %0d %0d", name,
                   c, read_row[c], write_row[c], busy_seen[c], exp_read, exp_write,
                   c >= 1 && c <= length);
        end
        timing++;
      end
    end

    // Written fields
    mismatches = 0;
    for (int k = 0; k < N_BITS; k++) begin
      logic [LLR_FIELD_W-1:0] seen;
      seen = llr_mem[k/Z][(k%Z)*LLR_FIELD_W+:LLR_FIELD_W];
      if (seen != expected[k][LLR_FIELD_W-1:0]) begin
        if (mismatches < REPORT_LIMIT) begin
          $display("ERROR %s: bit %0d channel field %02h expected %02h seen %02h", name, k,
                   fields[k], expected[k], seen);
        end
        mismatches++;
      end
    end
    $display(
        "%s: limit %0d alpha %0d stop %0d, model layers %0d iterations %0d syndrome_zero %0d changed %0d, %0d fields differ, %0d timing or result errors",
        name, limit, factor, stop_cycle, model[R_LAYERS], model[R_ITERATIONS],
        model[R_SYNDROME_ZERO], model[R_CHANGED], mismatches, timing);
    errors += mismatches + timing;
  endtask

  initial begin
    errors = 0;
    port_errors = 0;
    cycle = 0;
    round_start = 0;
    rst_n = 1'b0;
    start = 1'b0;
    stop = 1'b0;
    cmd = '0;
    alpha = '0;
    llr_rdata = '0;

    if (flw_dpi_rd_init() != 0) $fatal(1, "model self test failed");

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Clean codeword, one iteration
    channel_from_plant(3000);
    foreach (fields[k]) fields[k] = {3'b000, codeword[k][0], 4'($urandom_range(15, 1))};
    run_round("noiseless", 1, 6, 0);

    // Detector output near the waterfall
    channel_from_plant(int'($urandom_range(620, 540)));
    run_round("snr", 8, int'($urandom_range(7, 0)), 0);

    // High noise, limit reached
    channel_from_plant(400);
    run_round("limit", int'($urandom_range(3, 1)), 6, 0);

    // Stop in mid-round
    channel_from_plant(450);
    run_round("stop", 20, 6, int'($urandom_range(4000, 1)));

    // Limit 0, output pass only
    channel_from_plant(600);
    run_round("zero_limit", 0, 6, 0);

    // Random fields, negative zeros included
    foreach (fields[k]) fields[k] = 8'($urandom_range(31, 0));
    run_round("random_fields", 2, int'($urandom_range(7, 0)), 0);

    if (errors != 0 || port_errors != 0) begin
      $error("model_ldpc: %0d field, result or timing errors, %0d port errors", errors,
             port_errors);
    end else begin
      $display("PASS model_ldpc");
    end
    $finish;
  end

endmodule
