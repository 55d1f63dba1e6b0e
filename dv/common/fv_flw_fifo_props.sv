// =============================================================================
// fv_flw_fifo_props.sv : order and flag properties of flw_fifo
// =============================================================================

module fv_flw_fifo_props #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic             o_ready,
    input logic [WIDTH-1:0] i_data,
    input logic             o_valid,
    input logic             i_ready,
    input logic [WIDTH-1:0] o_data
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  logic [COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ===========================================================================
  // Tracked word
  // ===========================================================================

  // One pushed word is followed through the queue, with the number of words
  // still ahead of it. The proof chooses the word freely, so every position
  // is covered; simulation follows the next word pushed after each delivery.
  logic arm;
  logic tracking_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [WIDTH-1:0] word_r;
  logic tracked_out;

`ifdef FORMAL
  (* anyseq *) logic arm_choice;
  assign arm = arm_choice;
`else
  assign arm = 1'b1;
`endif

  assign tracked_out = tracking_r && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (!tracking_r) begin
      if (push && arm) begin
        tracking_r <= 1'b1;
        ahead_r    <= held_r - COUNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead_r == '0) begin
        tracking_r <= 1'b0;
      end else begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!tracking_r && push) begin
      word_r <= i_data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic rule_empty;
  logic rule_full;
  logic rule_order;
  logic rule_ahead;

  assign rule_empty = o_valid == (held_r != '0);
  assign rule_full  = o_ready == (held_r != COUNT_W'(DEPTH));
  assign rule_order = !tracked_out || (o_data == word_r);
  assign rule_ahead = !tracking_r || (ahead_r < held_r);

`ifndef FORMAL
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (held_r != '0));

  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (held_r != COUNT_W'(DEPTH)));

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_out |-> o_data == word_r);

  a_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < held_r);
`else
  f_empty :
  assert property (@(posedge i_clk) !i_rst_n || rule_empty);
  f_full :
  assert property (@(posedge i_clk) !i_rst_n || rule_full);
  f_order :
  assert property (@(posedge i_clk) !i_rst_n || rule_order);
  f_ahead :
  assert property (@(posedge i_clk) !i_rst_n || rule_ahead);
`endif

endmodule
