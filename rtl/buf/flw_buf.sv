// =============================================================================
// flw_buf.sv : three-slot sector buffer routed by owner
// =============================================================================

module flw_buf
  import flw_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  sample_owner_e [       SLOTS-1:0] i_sample_owner,
    input  llr_owner_e    [       SLOTS-1:0] i_llr_owner,
    input  sample_req_t                      i_fe_sample_req,
    input  sample_req_t                      i_det_sample_req,
    output logic          [SAMPLE_ROW_W-1:0] o_det_sample_rdata,
    input  llr_req_t                         i_det_llr_req,
    output logic          [   LLR_ROW_W-1:0] o_det_llr_rdata,
    input  llr_req_t                         i_ldpc_llr_req,
    output logic          [   LLR_ROW_W-1:0] o_ldpc_llr_rdata,
    input  llr_req_t                         i_fmt_llr_req,
    output logic          [   LLR_ROW_W-1:0] o_fmt_llr_rdata,
    input  logic                             i_merge_start,
    input  merge_cmd_t                       i_merge_cmd,
    input  logic                             i_merge_clear,
    output logic                             o_merge_done,
    output merge_result_t                    o_merge_result
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = COLUMNS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned SAMPLE_PORTS = 4;
  localparam int unsigned SAMPLE_PORT_FE = 0;
  localparam int unsigned SAMPLE_PORT_DET = 1;
  localparam int unsigned SAMPLE_PORT_MERGE = 2;
  localparam int unsigned SAMPLE_PORT_ACC = 3;
  localparam int unsigned LLR_PORTS = 4;
  localparam int unsigned PORT_DET = 0;
  localparam int unsigned PORT_LDPC = 1;
  localparam int unsigned PORT_FMT = 2;
  localparam int unsigned PORT_ACC = 3;

  typedef logic [SLOTS-1:0] slot_mask_t;

  // The merge engine's read port reaches slots 0 and 1 and its accumulator
  // ports slot 2 alone, so no other pair of port and slot is wired
  function automatic bit sample_reaches(int port, int slot);
    return (port == SAMPLE_PORT_MERGE) ? (slot != ACC_SLOT)
         : (port == SAMPLE_PORT_ACC) ? (slot == ACC_SLOT) : 1'b1;
  endfunction

  function automatic bit llr_reaches(int port, int slot);
    return (port != PORT_ACC) || (slot == ACC_SLOT);
  endfunction

  // ===========================================================================
  // Merge engine
  // ===========================================================================

  sample_req_t merge_read_req;
  sample_req_t acc_sample_req;
  llr_req_t acc_llr_req;
  logic merge_busy;
  logic [SAMPLE_ROW_W-1:0] merge_read_rdata;
  logic [SAMPLE_ROW_W-1:0] acc_sample_rdata;
  logic [LLR_ROW_W-1:0] acc_llr_rdata;

  flw_buf_merge u_merge (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (i_merge_start),
      .i_cmd             (i_merge_cmd),
      .i_clear           (i_merge_clear),
      .o_busy            (merge_busy),
      .o_done            (o_merge_done),
      .o_result          (o_merge_result),
      .o_read_req        (merge_read_req),
      .i_read_rdata      (merge_read_rdata),
      .o_acc_sample_req  (acc_sample_req),
      .i_acc_sample_rdata(acc_sample_rdata),
      .o_acc_llr_req     (acc_llr_req),
      .i_acc_llr_rdata   (acc_llr_rdata)
  );

  // ===========================================================================
  // Owner decode
  // ===========================================================================

  slot_mask_t [SAMPLE_PORTS-1:0] sample_owned;
  slot_mask_t [LLR_PORTS-1:0] llr_owned;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      sample_owned[SAMPLE_PORT_FE][s] = (i_sample_owner[s] == SAMPLE_FE);
      sample_owned[SAMPLE_PORT_DET][s] = (i_sample_owner[s] == SAMPLE_DET);
      sample_owned[SAMPLE_PORT_MERGE][s] = (i_sample_owner[s] == SAMPLE_MERGE) &&
          sample_reaches(SAMPLE_PORT_MERGE, s);
      sample_owned[SAMPLE_PORT_ACC][s] = (i_sample_owner[s] == SAMPLE_ACC_MERGE) &&
          sample_reaches(SAMPLE_PORT_ACC, s);
      llr_owned[PORT_DET][s] = (i_llr_owner[s] == LLR_DET);
      llr_owned[PORT_LDPC][s] = (i_llr_owner[s] == LLR_LDPC);
      llr_owned[PORT_FMT][s] = (i_llr_owner[s] == LLR_FMT);
      llr_owned[PORT_ACC][s] = (i_llr_owner[s] == LLR_ACC_MERGE) && llr_reaches(PORT_ACC, s);
    end
  end

  // ===========================================================================
  // Request stage
  // ===========================================================================

  // The owner table of the request cycle travels with the request, so an
  // owner change right after a unit's last request cannot redirect it. The
  // RAM enables are also gated by reset, which drops a request in flight.
  sample_req_t [SAMPLE_PORTS-1:0] sample_req;
  llr_req_t [LLR_PORTS-1:0] llr_req;
  logic [SAMPLE_PORTS-1:0] sample_en_r;
  sample_req_t [SAMPLE_PORTS-1:0] sample_req_r;
  slot_mask_t [SAMPLE_PORTS-1:0] sample_sel_r;
  logic [LLR_PORTS-1:0] llr_rd_en_r;
  logic [LLR_PORTS-1:0] llr_wr_en_r;
  llr_req_t [LLR_PORTS-1:0] llr_req_r;
  slot_mask_t [LLR_PORTS-1:0] llr_sel_r;

  assign sample_req[SAMPLE_PORT_FE]    = i_fe_sample_req;
  assign sample_req[SAMPLE_PORT_DET]   = i_det_sample_req;
  assign sample_req[SAMPLE_PORT_MERGE] = merge_read_req;
  assign sample_req[SAMPLE_PORT_ACC]   = acc_sample_req;

  assign llr_req[PORT_DET]  = i_det_llr_req;
  assign llr_req[PORT_LDPC] = i_ldpc_llr_req;
  assign llr_req[PORT_FMT]  = i_fmt_llr_req;
  assign llr_req[PORT_ACC]  = acc_llr_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_en_r <= '0;
      llr_rd_en_r <= '0;
      llr_wr_en_r <= '0;
    end else begin
      for (int p = 0; p < SAMPLE_PORTS; p++) begin
        sample_en_r[p] <= sample_req[p].en;
      end
      for (int p = 0; p < LLR_PORTS; p++) begin
        llr_rd_en_r[p] <= llr_req[p].rd_en;
        llr_wr_en_r[p] <= llr_req[p].wr_en && (p != PORT_FMT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < SAMPLE_PORTS; p++) begin
      sample_req_r[p] <= sample_req[p];
      sample_sel_r[p] <= sample_owned[p];
    end
    for (int p = 0; p < LLR_PORTS; p++) begin
      llr_req_r[p] <= llr_req[p];
      llr_sel_r[p] <= llr_owned[p];
    end

    // The detector and the formatter never write, so their write data need
    // no register
    sample_req_r[SAMPLE_PORT_DET].we    <= 1'b0;
    sample_req_r[SAMPLE_PORT_DET].wdata <= '0;
    llr_req_r[PORT_FMT].wr_data         <= '0;
  end

  // ===========================================================================
  // Arrays
  // ===========================================================================

  logic [SLOTS-1:0][SAMPLE_ROW_W-1:0] sample_rdata;
  logic [SLOTS-1:0][BANKS-1:0][QUARTERS-1:0][LLR_QUARTER_W-1:0] llr_rdata;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot

    // Sample array, selected port
    logic sample_en;
    logic sample_we;
    logic [ROW_W-1:0] sample_addr;
    logic [SAMPLE_ROW_W-1:0] sample_wdata;

    always_comb begin
      sample_en    = 1'b0;
      sample_we    = 1'b0;
      sample_addr  = sample_req_r[SAMPLE_PORT_DET].row;
      sample_wdata = sample_req_r[SAMPLE_PORT_FE].wdata;
      for (int p = 0; p < SAMPLE_PORTS; p++) begin
        if (sample_reaches(p, s) && sample_sel_r[p][s]) begin
          sample_en    = sample_en_r[p];
          sample_we    = sample_req_r[p].we;
          sample_addr  = sample_req_r[p].row;
          sample_wdata = sample_req_r[p].wdata;
        end
      end
    end

    flw_ram_sp #(
        .DEPTH(COLUMNS),
        .WIDTH(SAMPLE_ROW_W)
    ) u_sample (
        .i_clk  (i_clk),
        .i_en   (sample_en && i_rst_n),
        .i_we   (sample_we),
        .i_addr (sample_addr),
        .i_wdata(sample_wdata),
        .o_rdata(sample_rdata[s])
    );

    // LLR array, selected port
    llr_req_t llr_slot_req;

    always_comb begin
      llr_slot_req       = llr_req_r[PORT_DET];
      llr_slot_req.rd_en = 1'b0;
      llr_slot_req.wr_en = 1'b0;
      for (int p = 0; p < LLR_PORTS; p++) begin
        if (llr_reaches(p, s) && llr_sel_r[p][s]) begin
          llr_slot_req       = llr_req_r[p];
          llr_slot_req.rd_en = llr_rd_en_r[p];
          llr_slot_req.wr_en = llr_wr_en_r[p];
        end
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
        logic wr_hit;
        logic rd_hit;
        logic [BANK_ADDR_W-1:0] addr;

        assign wr_hit = llr_slot_req.wr_en && (llr_slot_req.wr_row[0] == 1'(b))
                      && llr_slot_req.wr_quarters[q];
        assign rd_hit = llr_slot_req.rd_en && (llr_slot_req.rd_row[0] == 1'(b))
                      && llr_slot_req.rd_quarters[q];
        assign addr = wr_hit ? llr_slot_req.wr_row[ROW_W-1:1] : llr_slot_req.rd_row[ROW_W-1:1];

        flw_ram_sp #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(LLR_QUARTER_W)
        ) u_llr (
            .i_clk  (i_clk),
            .i_en   ((wr_hit || rd_hit) && i_rst_n),
            .i_we   (wr_hit),
            .i_addr (addr),
            .i_wdata(llr_slot_req.wr_data[q*LLR_QUARTER_W+:LLR_QUARTER_W]),
            .o_rdata(llr_rdata[s][b][q])
        );
      end
    end
  end

  // ===========================================================================
  // Read return
  // ===========================================================================

  // Stage 2 holds which slot and bank answer each port's read. flw_sync
  // never reads, so the sample ports that read start at the detector's.
  logic [SAMPLE_PORTS-1:SAMPLE_PORT_DET] sample_rd_r;
  slot_mask_t [SAMPLE_PORTS-1:SAMPLE_PORT_DET] sample_slot_r;
  logic [LLR_PORTS-1:0] llr_rd_r;
  slot_mask_t [LLR_PORTS-1:0] llr_slot_r;
  logic [LLR_PORTS-1:0] llr_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_rd_r <= '0;
      llr_rd_r    <= '0;
    end else begin
      for (int p = SAMPLE_PORT_DET; p < SAMPLE_PORTS; p++) begin
        sample_rd_r[p] <= sample_en_r[p] && !sample_req_r[p].we && (sample_sel_r[p] != '0);
      end
      for (int p = 0; p < LLR_PORTS; p++) begin
        llr_rd_r[p] <= llr_rd_en_r[p] && (llr_sel_r[p] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = SAMPLE_PORT_DET; p < SAMPLE_PORTS; p++) begin
      sample_slot_r[p] <= sample_sel_r[p];
    end
    for (int p = 0; p < LLR_PORTS; p++) begin
      llr_slot_r[p] <= llr_sel_r[p];
      llr_bank_r[p] <= llr_req_r[p].rd_row[0];
    end
  end

  logic [SAMPLE_PORTS-1:SAMPLE_PORT_DET][SAMPLE_ROW_W-1:0] sample_mux;
  logic [LLR_PORTS-1:0][LLR_ROW_W-1:0] llr_mux;

  always_comb begin
    for (int p = SAMPLE_PORT_DET; p < SAMPLE_PORTS; p++) begin
      sample_mux[p] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (sample_reaches(p, s) && sample_slot_r[p][s]) begin
          sample_mux[p] = sample_rdata[s];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LLR_PORTS; p++) begin
      llr_mux[p] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (llr_reaches(p, s) && llr_slot_r[p][s]) begin
          llr_mux[p] = llr_rdata[s][llr_bank_r[p]];
        end
      end
    end
  end

  logic [SAMPLE_PORTS-1:SAMPLE_PORT_DET][SAMPLE_ROW_W-1:0] sample_rdata_r;
  logic [LLR_PORTS-1:0][LLR_ROW_W-1:0] llr_rdata_r;

  always_ff @(posedge i_clk) begin
    for (int p = SAMPLE_PORT_DET; p < SAMPLE_PORTS; p++) begin
      if (sample_rd_r[p]) begin
        sample_rdata_r[p] <= sample_mux[p];
      end
    end
    for (int p = 0; p < LLR_PORTS; p++) begin
      if (llr_rd_r[p]) begin
        llr_rdata_r[p] <= llr_mux[p];
      end
    end
  end

  assign o_det_sample_rdata = sample_rdata_r[SAMPLE_PORT_DET];
  assign merge_read_rdata   = sample_rdata_r[SAMPLE_PORT_MERGE];
  assign acc_sample_rdata   = sample_rdata_r[SAMPLE_PORT_ACC];
  assign o_det_llr_rdata    = llr_rdata_r[PORT_DET];
  assign o_ldpc_llr_rdata   = llr_rdata_r[PORT_LDPC];
  assign o_fmt_llr_rdata    = llr_rdata_r[PORT_FMT];
  assign acc_llr_rdata      = llr_rdata_r[PORT_ACC];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Access and ownership rules, one expression each
  logic rule_fe_one;
  logic rule_det_sample_one;
  logic rule_llr_one;
  logic rule_fe_owns;
  logic rule_fe_writes;
  logic rule_det_sample_owns;
  logic rule_det_sample_reads;
  logic rule_llr_owns;
  logic rule_llr_share;
  logic rule_fmt_reads;
  logic rule_merge_one;
  logic rule_merge_owns;
  logic rule_merge_held;
  logic rule_acc_slot;
  logic rule_rows;

  always_comb begin
    rule_fe_one = (sample_owned[SAMPLE_PORT_FE] & (sample_owned[SAMPLE_PORT_FE] - 1'b1)) == '0;
    rule_det_sample_one = (sample_owned[SAMPLE_PORT_DET] & (sample_owned[SAMPLE_PORT_DET] - 1'b1))
                        == '0;
    rule_merge_one = (sample_owned[SAMPLE_PORT_MERGE] & (sample_owned[SAMPLE_PORT_MERGE] - 1'b1))
                   == '0;
    rule_acc_slot = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (s == ACC_SLOT) begin
        rule_acc_slot = rule_acc_slot && (i_sample_owner[s] != SAMPLE_MERGE);
      end else begin
        rule_acc_slot = rule_acc_slot
                      && (i_sample_owner[s] != SAMPLE_ACC) && (i_sample_owner[s] != SAMPLE_ACC_MERGE)
                      && (i_llr_owner[s] != LLR_ACC) && (i_llr_owner[s] != LLR_ACC_MERGE);
      end
    end
    rule_llr_one = 1'b1;
    rule_llr_owns = 1'b1;
    rule_llr_share = 1'b1;
    rule_rows = 1'b1;
    for (int p = 0; p < SAMPLE_PORTS; p++) begin
      rule_rows = rule_rows && (!sample_req[p].en || (sample_req[p].row < ROW_W'(COLUMNS)));
    end
    for (int p = 0; p < LLR_PORTS; p++) begin
      rule_llr_one = rule_llr_one && ((llr_owned[p] & (llr_owned[p] - 1'b1)) == '0);
      rule_llr_owns = rule_llr_owns
                    && (!(llr_req[p].rd_en || llr_req[p].wr_en) || (llr_owned[p] != '0));
      rule_llr_share = rule_llr_share
                     && (!(llr_req[p].rd_en && llr_req[p].wr_en)
                         || (llr_req[p].rd_row[0] != llr_req[p].wr_row[0])
                         || ((llr_req[p].rd_quarters & llr_req[p].wr_quarters) == '0));
      rule_rows = rule_rows
                && (!llr_req[p].rd_en || (llr_req[p].rd_row < ROW_W'(COLUMNS)))
                && (!llr_req[p].wr_en || (llr_req[p].wr_row < ROW_W'(COLUMNS)));
    end
    rule_fe_owns = !i_fe_sample_req.en || (sample_owned[SAMPLE_PORT_FE] != '0);
    rule_fe_writes = !i_fe_sample_req.en || i_fe_sample_req.we;
    rule_det_sample_owns = !i_det_sample_req.en || (sample_owned[SAMPLE_PORT_DET] != '0);
    rule_merge_owns       = (!merge_read_req.en || (sample_owned[SAMPLE_PORT_MERGE] != '0))
                          && (!acc_sample_req.en || (sample_owned[SAMPLE_PORT_ACC] != '0));
    rule_merge_held = !merge_busy
                    || ((i_sample_owner[ACC_SLOT] == SAMPLE_ACC_MERGE)
                        && (i_llr_owner[ACC_SLOT] == LLR_ACC_MERGE)
                        && (sample_owned[SAMPLE_PORT_MERGE] != '0));
    rule_det_sample_reads = !i_det_sample_req.en || !i_det_sample_req.we;
    rule_fmt_reads = !i_fmt_llr_req.wr_en;
  end

  a_fe_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_fe_one);

  a_det_sample_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_det_sample_one);

  a_llr_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_llr_one);

  a_fe_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_fe_owns);

  a_fe_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_fe_writes);

  a_det_sample_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_det_sample_owns);

  a_det_sample_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_det_sample_reads);

  a_llr_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_llr_owns);

  a_llr_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_llr_share);

  a_fmt_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_fmt_reads);

  a_merge_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_merge_one);

  a_merge_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_merge_owns);

  a_merge_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_merge_held);

  a_acc_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_acc_slot);

  a_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rule_rows);

`ifndef FORMAL
  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_fe_sample_req.en,
        i_det_sample_req.en,
        i_det_llr_req.rd_en,
        i_det_llr_req.wr_en,
        i_ldpc_llr_req.rd_en,
        i_ldpc_llr_req.wr_en,
        i_fmt_llr_req.rd_en,
        i_fmt_llr_req.wr_en,
        i_merge_start,
        i_merge_clear
      }
  ));
`endif

`ifdef FORMAL
  // Same rules in the single-expression form of the formal tools
  f_fe_one :
  assert property (@(posedge i_clk) !i_rst_n || rule_fe_one);
  f_det_sample_one :
  assert property (@(posedge i_clk) !i_rst_n || rule_det_sample_one);
  f_llr_one :
  assert property (@(posedge i_clk) !i_rst_n || rule_llr_one);
  f_fe_owns :
  assert property (@(posedge i_clk) !i_rst_n || rule_fe_owns);
  f_fe_writes :
  assert property (@(posedge i_clk) !i_rst_n || rule_fe_writes);
  f_det_sample_owns :
  assert property (@(posedge i_clk) !i_rst_n || rule_det_sample_owns);
  f_det_sample_reads :
  assert property (@(posedge i_clk) !i_rst_n || rule_det_sample_reads);
  f_llr_owns :
  assert property (@(posedge i_clk) !i_rst_n || rule_llr_owns);
  f_llr_share :
  assert property (@(posedge i_clk) !i_rst_n || rule_llr_share);
  f_fmt_reads :
  assert property (@(posedge i_clk) !i_rst_n || rule_fmt_reads);
  f_merge_one :
  assert property (@(posedge i_clk) !i_rst_n || rule_merge_one);
  f_merge_owns :
  assert property (@(posedge i_clk) !i_rst_n || rule_merge_owns);
  f_merge_held :
  assert property (@(posedge i_clk) !i_rst_n || rule_merge_held);
  f_acc_slot :
  assert property (@(posedge i_clk) !i_rst_n || rule_acc_slot);
  f_rows :
  assert property (@(posedge i_clk) !i_rst_n || rule_rows);
`endif

endmodule
