// =============================================================================
// flw_scrambler.sv : PRBS scrambler over 32 stream bits
// =============================================================================

module flw_scrambler
  import flw_pkg::*;
(
    input  logic [SCRAMBLER_W-1:0] i_state,
    input  logic [      AXI_W-1:0] i_data,
    output logic [      AXI_W-1:0] o_data,
    output logic [SCRAMBLER_W-1:0] o_state
);

  // Bit 0 of i_data is the first bit in time. The same step descrambles.
  always_comb begin
    logic [SCRAMBLER_W-1:0] state;
    logic                   feedback;

    state = i_state;
    for (int bit_index = 0; bit_index < AXI_W; bit_index++) begin
      o_data[bit_index] = i_data[bit_index] ^ state[SCRAMBLER_W-1];
      feedback          = ^(state & SCRAMBLER_TAPS);
      state             = {state[SCRAMBLER_W-2:0], feedback};
    end
    o_state = state;
  end

endmodule
