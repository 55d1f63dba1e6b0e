// =============================================================================
// flw_tb_pkg.sv : bench constants, reference model calls and sectors
// =============================================================================

package flw_tb_pkg;

  import flw_pkg::*;

  // ===========================================================================
  // Error count of the whole bench
  // ===========================================================================

  int error_count;

  function automatic void report_error(string message);
    error_count++;
    $display("ERROR: %s", message);
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  import "DPI-C" function int flw_dpi_self_test();
  import "DPI-C" function void flw_dpi_h_clear();
  import "DPI-C" function int flw_dpi_h_add(
    int layer,
    int column,
    int shift
  );
  import "DPI-C" function longint flw_dpi_crc64(
    input byte unsigned payload[PAYLOAD_BYTES],
    longint lba
  );
  import "DPI-C" function int flw_dpi_encode(
    input byte unsigned payload[PAYLOAD_BYTES],
    longint lba
  );
  import "DPI-C" function byte unsigned flw_dpi_codeword_bit(int index);
  import "DPI-C" function int flw_dpi_syndrome_weight(input byte unsigned codeword[N_BITS]);

  // Loads H from the code package and checks the model's known answers
  function automatic void model_init();
    int count = 0;

    if (flw_dpi_self_test() != 0) $fatal(1, "reference model self test failed");
    flw_dpi_h_clear();
    for (int column = 0; column < flw_code_pkg::CODE_COLUMNS; column++) begin
      for (int group = 0; group < flw_code_pkg::CODE_GROUPS; group++) begin
        flw_code_pkg::code_circ_t circ = flw_code_pkg::CODE_COLUMN_CIRCS[column][group];
        if (circ.valid) begin
          if (flw_dpi_h_add(int'(circ.layer), column, int'(circ.shift)) != 0) begin
            $fatal(1, "bad circulant in column %0d group %0d", column, group);
          end
          count++;
        end
      end
    end
    if (count != flw_code_pkg::CODE_EDGES) $fatal(1, "H has %0d circulants", count);
  endfunction

  // ===========================================================================
  // Sector fields
  // ===========================================================================

  localparam int unsigned HEADER_BITS = PREAMBLE_BITS + SM_BITS + GAP_BITS + SM_BITS;  // 192
  localparam int unsigned RESYNC_FIELD_BITS = RESYNC_BITS + SM_BITS;  // 80
  localparam int unsigned SECTOR_TRANSFERS = SECTOR_BITS / LANES;  // 4,634

  typedef byte unsigned payload_t[PAYLOAD_BYTES];
  typedef byte unsigned codeword_t[N_BITS];
  typedef bit bits_t[$];

  function automatic void push_pattern(ref bits_t bits, input logic [15:0] pattern, int width);
    for (int i = width - 1; i >= 0; i--) bits.push_back(pattern[i]);
  endfunction

  function automatic void push_tone(ref bits_t bits, input int count);
    for (int i = 0; i < count; i++) bits.push_back(PREAMBLE_PATTERN[3-i%4]);
  endfunction

  // Channel bits of one fragment: data bits [first, first + count) of the codeword
  function automatic bits_t fragment_bits(const ref codeword_t codeword, input bit continued,
                                          int first, int count, bit last);
    bits_t bits;

    if (!continued) begin
      push_tone(bits, PREAMBLE_BITS);
      push_pattern(bits, SM1_PATTERN, SM_BITS);
      push_tone(bits, GAP_BITS);
      push_pattern(bits, SM2_PATTERN, SM_BITS);
    end else begin
      push_tone(bits, RESYNC_BITS);
      push_pattern(bits, RESYNC_PATTERN, SM_BITS);
    end
    for (int i = first; i < first + count; i++) bits.push_back(codeword[i][0]);
    if (last) push_pattern(bits, POSTAMBLE_PATTERN, POSTAMBLE_BITS);
    return bits;
  endfunction

  // Precompensation code of every bit, bits before the fragment counting as zero
  function automatic void expected_precomp(const ref bits_t bits, input logic [15:0] table_word,
                                           ref int codes[$]);
    codes.delete();
    for (int k = 0; k < bits.size(); k++) begin
      int index = {(k >= 2) ? bits[k-2] : 1'b0, (k >= 1) ? bits[k-1] : 1'b0, bits[k]};
      codes.push_back(int'(table_word[2*index+:2]));
    end
  endfunction

  // ===========================================================================
  // Zone rates
  // ===========================================================================

  // Bits per cycle of zone z are (28 + 3z) / 7
  function automatic int zone_rate_x7(int zone);
    return 28 + 3 * zone;
  endfunction

  function automatic real zone_bits_per_cycle(int zone);
    return real'(zone_rate_x7(zone)) / 7.0;
  endfunction

  // ===========================================================================
  // Random numbers and math
  // ===========================================================================

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    real u1 = uniform();
    real u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Abramowitz and Stegun 7.1.26, absolute error below 1.5e-7
  function automatic real erf(real x);
    real s = (x < 0.0) ? -1.0 : 1.0;
    real a = (x < 0.0) ? -x : x;
    real t = 1.0 / (1.0 + 0.3275911 * a);
    real poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741
                + t * (-1.453152027 + t * 1.061405429))));
    return s * (1.0 - poly * $exp(-a * a));
  endfunction

  // ===========================================================================
  // Sectors
  // ===========================================================================

  typedef enum int {
    SHAPE_GOOD,
    SHAPE_UNDERRUN,
    SHAPE_SHORT,
    SHAPE_LONG
  } packet_shape_e;

  class flw_tb_sector;
    logic [TAG_W-1:0] tag;
    logic [LBA_W-1:0] lba;
    payload_t payload;
    codeword_t codeword;
    int syndrome_weight;
    bit split;
    int fragment_len[$];  // descriptor len of each fragment
    longint track_start;  // first channel bit on the track

    function new(logic [TAG_W-1:0] tag, logic [LBA_W-1:0] lba);
      this.tag = tag;
      this.lba = lba;
      foreach (payload[i]) payload[i] = 8'($urandom);
      fragment_len.push_back(0);
    endfunction

    // Payload as the write path must write it: the first kept bytes, then zeros
    function automatic void encode(int kept_bytes = PAYLOAD_BYTES);
      payload_t written;
      foreach (written[i]) written[i] = (i < kept_bytes) ? payload[i] : 8'h00;
      syndrome_weight = flw_dpi_encode(written, longint'(lba));
      for (int i = 0; i < N_BITS; i++) codeword[i] = flw_dpi_codeword_bit(i);
      if (syndrome_weight != 0) begin
        $fatal(1, "model codeword of tag %0d has syndrome weight %0d", tag, syndrome_weight);
      end
    endfunction

    // Splits the data field at the given fragment lengths (multiples of 8)
    function automatic void set_fragments(int lengths[$]);
      fragment_len = lengths;
      fragment_len.push_back(0);
      split = lengths.size() != 0;
    endfunction

    function automatic int fragment_data_first(int index);
      int first = 0;
      for (int i = 0; i < index; i++) first += fragment_len[i];
      return first;
    endfunction

    function automatic int fragment_data_count(int index);
      if (fragment_len[index] != 0) return fragment_len[index];
      return N_BITS - fragment_data_first(index);
    endfunction

    function automatic int fragment_bits_count(int index);
      return (index == 0 ? HEADER_BITS : RESYNC_FIELD_BITS) + fragment_data_count(index) +
          (fragment_len[index] == 0 ? POSTAMBLE_BITS : 0);
    endfunction

    function automatic bits_t expected_bits(int index);
      return fragment_bits(
          codeword,
          index != 0,
          fragment_data_first(
              index
          ),
          fragment_data_count(
              index
          ),
          fragment_len[index] == 0
      );
    endfunction
  endclass

endpackage
