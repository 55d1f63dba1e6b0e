// =============================================================================
// fakeram7_128x64.sv : simulation model of the 128 x 64 single-port macro
// =============================================================================

module fakeram7_128x64 #(
    localparam int DEPTH = 128,
    localparam int WIDTH = 64,
    localparam int ADDR_WIDTH = 7
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // A read updates the output; a write or an idle cycle leaves it as it was
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_ce_known :
  assert property (@(posedge clk) !$isunknown($past(ce_in)) |-> !$isunknown(ce_in));

  a_ctrl_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));

endmodule
