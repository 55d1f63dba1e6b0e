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
  // Macro choice
  // ---------------------------------------------------------------------------

  // Register-file shapes of the platform
  localparam flw_ram_pkg::shape_table_t SHAPE_TABLE = '{
      '{depth: 32, width: 46, area: 82413},
      '{depth: 64, width: 64, area: 229324},
      '{depth: 128, width: 64, area: 275188}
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

    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [ROW_WIDTH-1:0] read_row;
    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row_r;
    logic [PADDED_WIDTH-1:0] wdata;
    logic [(2**ROW_WIDTH)-1:0][PADDED_WIDTH-1:0] row_rdata;

    if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_split
      assign macro_raddr = i_raddr[MACRO_ADDR_WIDTH-1:0];
      assign macro_waddr = i_waddr[MACRO_ADDR_WIDTH-1:0];
      assign read_row = ROW_WIDTH'(i_raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
      assign write_row = ROW_WIDTH'(i_waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
    end else begin : g_single
      assign macro_raddr = MACRO_ADDR_WIDTH'(i_raddr);
      assign macro_waddr = MACRO_ADDR_WIDTH'(i_waddr);
      assign read_row = '0;
      assign write_row = '0;
    end

    assign wdata = PADDED_WIDTH'(i_wdata);

    for (genvar r = 0; r < 2 ** ROW_WIDTH; r++) begin : g_row
      if (r < ROWS) begin : g_used
        logic ren;
        logic wen;

        assign ren = i_re && (read_row == ROW_WIDTH'(r));
        assign wen = i_we && (write_row == ROW_WIDTH'(r));

        for (genvar c = 0; c < COLUMNS; c++) begin : g_column
          localparam int LSB = c * MACRO_WIDTH;

          // The macros have a bit mask, which the wrapper keeps at all ones
          if (SHAPE == 0) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][LSB+:MACRO_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wdata[LSB+:MACRO_WIDTH]),
                .wmask_in ('1)
            );
          end else if (SHAPE == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][LSB+:MACRO_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wdata[LSB+:MACRO_WIDTH]),
                .wmask_in ('1)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][LSB+:MACRO_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wdata[LSB+:MACRO_WIDTH]),
                .wmask_in ('1)
            );
          end
        end
      end else begin : g_empty
        assign row_rdata[r] = '0;
      end
    end

    // Read row, held like the macro outputs until the next read
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];

  end else begin : g_registers

    // -------------------------------------------------------------------------
    // Register array
    // -------------------------------------------------------------------------

    // Words are plain registers with a decoded write, so that synthesis
    // builds no memory. The array is rounded up to a power of two so that
    // every address names a word.
    localparam int WORDS = 2 ** ADDR_WIDTH;

    logic [WORDS-1:0][WIDTH-1:0] words_r;
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      for (int w = 0; w < WORDS; w++) begin
        if (i_we && (i_waddr == ADDR_WIDTH'(w))) begin
          words_r[w] <= i_wdata;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= words_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end

  // A read of the address being written in the same cycle returns the old
  // word, in the macros as in the registers. Callers that need the new word
  // must bypass it themselves.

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
