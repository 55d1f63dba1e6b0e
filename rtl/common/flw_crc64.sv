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

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [AXI_W-1:0] data_t;

  // ---------------------------------------------------------------------------
  // Update matrix
  // ---------------------------------------------------------------------------

  // Bit-serial update over one word; bit 0 of the data is the first in time
  function automatic crc_t serial_step(input crc_t crc_start, input data_t data);
    crc_t crc;
    logic feedback;
    crc = crc_start;
    for (int bit_index = 0; bit_index < AXI_W; bit_index++) begin
      feedback = crc[CRC_W-1] ^ data[bit_index];
      crc = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return crc;
  endfunction

  // The update is linear, so output bit i is the parity of the register and
  // data bits that these masks select. The masks are found by stepping each
  // input bit alone.
  function automatic crc_t [CRC_W-1:0] build_crc_masks();
    crc_t [CRC_W-1:0] masks;
    crc_t column;
    masks = '0;
    for (int j = 0; j < CRC_W; j++) begin
      column = serial_step(crc_t'(1) << j, '0);
      for (int i = 0; i < CRC_W; i++) begin
        masks[i][j] = column[i];
      end
    end
    return masks;
  endfunction

  function automatic data_t [CRC_W-1:0] build_data_masks();
    data_t [CRC_W-1:0] masks;
    crc_t column;
    masks = '0;
    for (int j = 0; j < AXI_W; j++) begin
      column = serial_step('0, data_t'(1) << j);
      for (int i = 0; i < CRC_W; i++) begin
        masks[i][j] = column[i];
      end
    end
    return masks;
  endfunction

  localparam crc_t [CRC_W-1:0] CRC_MASKS = build_crc_masks();
  localparam data_t [CRC_W-1:0] DATA_MASKS = build_data_masks();

  // ---------------------------------------------------------------------------
  // Parity trees
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      o_crc[i] = ^(i_crc & CRC_MASKS[i]) ^ ^(i_data & DATA_MASKS[i]);
    end
  end

endmodule
