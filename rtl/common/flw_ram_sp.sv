// =============================================================================
// flw_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module flw_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  // Single-port shapes of the platform. The 64-word shapes would multiply the
  // macro count of the wide arrays, and 64 x 256 costs twice the area per
  // bit, so neither is offered.
  localparam flw_ram_pkg::shape_table_t SHAPE_TABLE = '{
      '{depth: 256, width: 256, area: 2751883},
      '{depth: 128, width: 64, area: 343985},
      '{depth: 256, width: 32, area: 343985}
  };

  localparam flw_ram_pkg::tiling_t TILING = flw_ram_pkg::choose_tiling(SHAPE_TABLE, DEPTH, WIDTH);
  localparam bit USE_MACROS = TILING.use_macros;
  localparam int SHAPE = TILING.shape;
  localparam int MACRO_DEPTH = TILING.macro_depth;
  localparam int MACRO_WIDTH = TILING.macro_width;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int ROWS = TILING.rows;
  localparam int COLUMNS = TILING.columns;
  localparam int TILED_BITS = TILING.tiled_bits;

  if (USE_MACROS) begin : g_macros

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------

    // The row select is rounded up to a power of two so that every value of
    // the read-side register names a row; rows past the last read as zero.
    localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROW_WIDTH-1:0] row;
    logic [ROW_WIDTH-1:0] row_r;
    logic [PADDED_WIDTH-1:0] wdata;
    logic [(2**ROW_WIDTH)-1:0][PADDED_WIDTH-1:0] row_rdata;

    if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_split
      assign macro_addr = i_addr[MACRO_ADDR_WIDTH-1:0];
      assign row = ROW_WIDTH'(i_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_WIDTH'(i_addr);
      assign row = '0;
    end

    assign wdata = PADDED_WIDTH'(i_wdata);

    for (genvar r = 0; r < 2 ** ROW_WIDTH; r++) begin : g_row
      if (r < ROWS) begin : g_used
        logic ce;

        assign ce = i_en && (row == ROW_WIDTH'(r));

        for (genvar c = 0; c < COLUMNS; c++) begin : g_column
          localparam int LSB = c * MACRO_WIDTH;

          if (SHAPE == 0) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata[LSB+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][LSB+:MACRO_WIDTH])
            );
          end else if (SHAPE == 1) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata[LSB+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][LSB+:MACRO_WIDTH])
            );
          end else begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata[LSB+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][LSB+:MACRO_WIDTH])
            );
          end
        end
      end else begin : g_empty
        assign row_rdata[r] = '0;
      end
    end

    // Read row, held like the macro outputs until the next read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    assign o_rdata = row_rdata[row_r][WIDTH-1:0];

  end else begin : g_registers

    // -------------------------------------------------------------------------
    // Register array
    // -------------------------------------------------------------------------

    // Words are plain registers with a decoded write, so that synthesis
    // builds no memory. The array is rounded up to a power of two so that
    // every address names a word, and carries no reset, as in a macro.
    localparam int WORDS = 2 ** ADDR_WIDTH;

    logic [WORDS-1:0][WIDTH-1:0] words_r;
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      for (int w = 0; w < WORDS; w++) begin
        if (i_en && i_we && (i_addr == ADDR_WIDTH'(w))) begin
          words_r[w] <= i_wdata;
        end
      end
      if (i_en && !i_we) begin
        rdata_r <= words_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // There is no reset here, so the X check starts once the enable is known
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown($past(i_en)) |-> !$isunknown(i_en));

  a_ctrl_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));

endmodule
