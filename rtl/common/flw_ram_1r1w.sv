// =============================================================================
// flw_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module flw_ram_1r1w #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_re,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata
);

  // ---------------------------------------------------------------------------
  // Behavioral model
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

  // A read of the address being written in the same cycle returns the old
  // word. Callers that need the new word must bypass it themselves.
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // There is no reset here, so the X checks start once each enable is known
  a_re_known :
  assert property (@(posedge i_clk) !$isunknown($past(i_re)) |-> !$isunknown(i_re));

  a_we_known :
  assert property (@(posedge i_clk) !$isunknown($past(i_we)) |-> !$isunknown(i_we));

  a_raddr_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));

  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH));

  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH));

endmodule
