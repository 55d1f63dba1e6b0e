// =============================================================================
// flw_ldpc_pkg.sv : decoder types and derived code tables
// =============================================================================

package flw_ldpc_pkg;

  import flw_pkg::*;
  import flw_code_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned MAG_W          = LLR_MAG_W;                 // 4
  localparam int unsigned MSG_W          = MAG_W + 1;                 // sign-magnitude
  localparam int unsigned MAG_MAX        = (1 << MAG_W) - 1;          // 15
  localparam int unsigned POS_W          = 6;                         // edge position in a layer
  localparam int unsigned SUM_W          = 7;                         // -60..60
  localparam int unsigned EXTR_MAX       = 7;
  localparam int unsigned ALPHA_W        = 3;
  localparam int unsigned GROUPS         = CODE_GROUPS;
  localparam int unsigned GROUP_LAYERS   = CODE_LAYERS / CODE_GROUPS;  // 4
  localparam int unsigned WORD_W         = $clog2(GROUP_LAYERS);
  localparam int unsigned ROW_STATE_W    = 2 * MAG_W + POS_W + 1;      // 15
  localparam int unsigned ITER_W         = 6;
  localparam int unsigned CHANGED_W      = 16;
  localparam int unsigned CHUNK          = 16;                         // popcount chunk
  localparam int unsigned CHUNKS         = Z / CHUNK;
  localparam int unsigned RUN_W          = $clog2(CODE_LAYERS + 1);

  // Cycles from the LLR read to the own-layer writes, and the gap that the
  // schedule must keep between a layer and a column of the previous one
  localparam int unsigned READ_STAGE     = BUF_READ_LATENCY - 1;      // bank reads
  localparam int unsigned DATA_STAGE     = BUF_READ_LATENCY;          // rebuild
  localparam int unsigned SIGN_STAGE     = BUF_READ_LATENCY + 3;      // edge-sign write
  localparam int unsigned COMMIT_STAGE   = BUF_READ_LATENCY + 4;      // state write
  localparam int unsigned HAZARD_GAP     = COMMIT_STAGE - READ_STAGE;  // 5
  // verilog_format: on

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // One message or channel value in sign-magnitude form, sign 1 = negative
  typedef struct packed {
    logic sign;
    mag_t mag;
  } msg_t;

  // Compressed state of one check row
  typedef struct packed {
    logic sign;
    pos_t index;
    mag_t min2;
    mag_t min1;
  } row_state_t;

  typedef row_state_t [Z-1:0] layer_state_t;
  typedef msg_t [Z-1:0] msg_row_t;
  typedef mag_t [MAG_MAX:0] scale_table_t;

  // Circulant of a column in one group bank
  typedef struct packed {
    logic        valid;
    word_t       word;
    code_shift_t shift;
    pos_t        pos;
  } slot_t;

  // Per-layer constants read by the sequencer
  typedef struct packed {
    code_group_e        group;
    word_t              word;
    code_layer_length_t length;
  } layer_entry_t;

  // Tables read with a register as index have an entry for every value of
  // that register; entries past the code are zero
  localparam int unsigned LAYER_SLOTS = 2 ** CODE_LAYER_W;  // 16
  localparam int unsigned COLUMN_SLOTS = 2 ** CODE_COLUMN_W;  // 256
  localparam int unsigned EDGE_SLOTS = 2 ** CODE_EDGE_W;  // 512

  typedef word_t [CODE_LAYERS-1:0] layer_words_t;
  typedef layer_entry_t [LAYER_SLOTS-1:0] layer_rom_t;
  typedef code_edge_t [EDGE_SLOTS-1:0] schedule_rom_t;
  typedef slot_t [GROUPS-1:0] column_slots_t;
  typedef column_slots_t [COLUMN_SLOTS-1:0] column_rom_t;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_LAYERS = 3'd1,
    ST_DRAIN  = 3'd2,
    ST_OUTPUT = 3'd3,
    ST_FLUSH  = 3'd4
  } ldpc_state_e;

  // Control word that travels down the pipeline with each row
  typedef struct packed {
    logic         valid;
    logic         out_pass;
    logic         first;
    logic         last;
    logic         final_column;
    code_group_e  group;
    word_t        word;
    pos_t         pos;
    code_column_t column;
    code_shift_t  shift;
  } stage_t;

  // ===========================================================================
  // Derived code tables
  // ===========================================================================

  // Word of a layer inside its group bank
  function automatic word_t layer_word(input int unsigned layer);
    int unsigned count;
    count = 0;
    for (int unsigned l = 0; l < layer; l++) begin
      if (CODE_LAYER_GROUP[l] == CODE_LAYER_GROUP[layer]) begin
        count++;
      end
    end
    return word_t'(count);
  endfunction

  function automatic layer_words_t build_layer_words();
    layer_words_t words;
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      words[l] = layer_word(l);
    end
    return words;
  endfunction

  localparam layer_words_t LAYER_WORD = build_layer_words();

  function automatic layer_rom_t build_layer_rom();
    layer_rom_t rom;
    rom = '0;
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      rom[l].group  = CODE_LAYER_GROUP[l];
      rom[l].word   = layer_word(l);
      rom[l].length = CODE_LAYER_LENGTH[l];
    end
    return rom;
  endfunction

  localparam layer_rom_t LAYER_ROM = build_layer_rom();

  function automatic schedule_rom_t build_schedule_rom();
    schedule_rom_t rom;
    for (int unsigned e = 0; e < EDGE_SLOTS; e++) begin
      if (e < CODE_EDGES) begin
        rom[e] = CODE_SCHEDULE[e];
      end else begin
        rom[e] = '0;
      end
    end
    return rom;
  endfunction

  localparam schedule_rom_t SCHEDULE_ROM = build_schedule_rom();

  function automatic column_rom_t build_column_rom();
    column_rom_t rom;
    code_circ_t  circ;
    pos_t        position[CODE_LAYERS*CODE_COLUMNS];
    int unsigned layer;
    for (int unsigned j = CODE_COLUMNS; j < COLUMN_SLOTS; j++) begin
      rom[j] = '0;
    end
    for (int unsigned e = 0; e < CODE_EDGES; e++) begin
      layer = int'(CODE_SCHEDULE[e].layer);
      position[layer*CODE_COLUMNS+int'(CODE_SCHEDULE[e].column)] =
          pos_t'(e - int'(CODE_LAYER_START[layer]));
    end
    for (int unsigned j = 0; j < CODE_COLUMNS; j++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        circ = CODE_COLUMN_CIRCS[j][g];
        rom[j][g].valid = circ.valid;
        rom[j][g].word = circ.valid ? layer_word(int'(circ.layer)) : '0;
        rom[j][g].shift = circ.valid ? circ.shift : '0;
        rom[j][g].pos = circ.valid ? position[int'(circ.layer)*CODE_COLUMNS+j] : '0;
      end
    end
    return rom;
  endfunction

  localparam column_rom_t COLUMN_ROM = build_column_rom();

  // Count of schedule entries that read a column of the previous layer
  // sooner than the pipeline allows
  function automatic int unsigned hazard_count(input int unsigned gap);
    int unsigned  count;
    int unsigned  previous;
    int unsigned  start;
    code_column_t column;
    count = 0;
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      previous = (l + CODE_LAYERS - 1) % CODE_LAYERS;
      start = int'(CODE_LAYER_START[l]);
      for (int unsigned e = 0; e < gap; e++) begin
        column = CODE_SCHEDULE[start+e].column;
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (CODE_COLUMN_CIRCS[column][g].valid &&
              int'(CODE_COLUMN_CIRCS[column][g].layer) == previous) begin
            count++;
          end
        end
      end
    end
    return count;
  endfunction

endpackage
