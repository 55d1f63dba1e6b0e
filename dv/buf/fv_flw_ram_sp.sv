// =============================================================================
// fv_flw_ram_sp.sv : RAM wrapper with free read data, for proofs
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

  (* anyseq *) logic [WIDTH-1:0] rdata;

  assign o_rdata = rdata;

endmodule
