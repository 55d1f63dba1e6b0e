// =============================================================================
// flw_ldpc_shifter.sv : registered 256-wide cyclic barrel shifter
// =============================================================================

module flw_ldpc_shifter
  import flw_pkg::*;
#(
    parameter  int unsigned FIELD_W  = 5,
    localparam int unsigned AMOUNT_W = $clog2(Z)
) (
    input  logic                             i_clk,
    input  logic [       Z-1:0][FIELD_W-1:0] i_data,
    input  logic [AMOUNT_W-1:0]              i_amount,
    output logic [       Z-1:0][FIELD_W-1:0] o_data
);

  // ===========================================================================
  // Rotation network
  // ===========================================================================

  // Output field i takes input field (i + amount) mod Z
  localparam int unsigned WIDTH = Z * FIELD_W;

  logic [WIDTH-1:0] level[AMOUNT_W+1];

  always_comb begin
    level[0] = i_data;
    for (int k = 0; k < AMOUNT_W; k++) begin
      if (i_amount[k]) begin
        level[k+1] = (level[k] >> (FIELD_W << k)) | (level[k] << (WIDTH - (FIELD_W << k)));
      end else begin
        level[k+1] = level[k];
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    o_data <= level[AMOUNT_W];
  end

endmodule
