// =============================================================================
// fv_flw_fifo.sv : formal environment of the common FIFO
// =============================================================================

module fv_flw_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready
);

  logic             ready;
  logic             valid;
  logic [WIDTH-1:0] data;

  flw_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data)
  );

  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge i_clk) !initial_r || !i_rst_n);

endmodule
