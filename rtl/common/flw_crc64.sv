// =============================================================================
// flw_crc64.sv : CRC-64 update over 32 stream bits
// =============================================================================

module flw_crc64
  import flw_pkg::*;
(
    input  logic [CRC_W-1:0] i_crc,
    input  logic [AXI_W-1:0] i_data,
    output logic [CRC_W-1:0] o_crc
);

  // Bit 0 of i_data is the first bit in time
  always_comb begin
    logic [CRC_W-1:0] crc;
    logic             feedback;

    crc = i_crc;
    for (int bit_index = 0; bit_index < AXI_W; bit_index++) begin
      feedback = crc[CRC_W-1] ^ i_data[bit_index];
      crc      = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    o_crc = crc;
  end

endmodule
