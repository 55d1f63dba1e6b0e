// =============================================================================
// flw_fifo.sv : small synchronous FIFO in flops
// =============================================================================

module flw_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  // ---------------------------------------------------------------------------
  // Parameter check
  // ---------------------------------------------------------------------------

  if ((DEPTH < 2) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_depth_check
    $error("flw_fifo: DEPTH must be a power of two, at least 2");
  end

  // ---------------------------------------------------------------------------
  // Storage and pointers
  // ---------------------------------------------------------------------------

  // Pointers carry one extra bit to tell full from empty
  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_WIDTH:0] wr_ptr_r;
  logic [PTR_WIDTH:0] wr_ptr_nxt;
  logic [PTR_WIDTH:0] rd_ptr_r;
  logic [PTR_WIDTH:0] rd_ptr_nxt;
  logic [PTR_WIDTH:0] count;
  logic full;
  logic empty;
  logic push;
  logic pop;

  assign count = wr_ptr_r - rd_ptr_r;
  assign full = (count == (PTR_WIDTH + 1)'(DEPTH));
  assign empty = (count == '0);

  assign o_ready = !full;
  assign o_valid = !empty;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    if (push) begin
      wr_ptr_nxt = wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = rd_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem[wr_ptr_r[PTR_WIDTH-1:0]] <= i_data;
    end
  end

  assign o_data = mem[rd_ptr_r[PTR_WIDTH-1:0]];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef FORMAL
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full);

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !empty);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= (PTR_WIDTH + 1)'(DEPTH));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}));
`endif

endmodule
