// =============================================================================
// flw_ldpc_ctrl.sv : decoder round sequencer and circulant issue
// =============================================================================

module flw_ldpc_ctrl
  import flw_pkg::*;
  import flw_code_pkg::*;
  import flw_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command
    input  logic         i_start,
    input  ldpc_cmd_t    i_cmd,
    input  logic         i_stop,
    output logic         o_round_start,
    output logic         o_busy,
    output logic         o_done,
    output ldpc_result_t o_result,

    // Issue, one row per cycle, one cycle ahead of the LLR read
    output stage_t o_issue,

    // Layer parity and output-pass totals
    input logic                 i_layer_checked,
    input logic                 i_layer_even,
    input logic                 i_out_final,
    input logic                 i_syndrome_zero,
    input logic [CHANGED_W-1:0] i_changed
);

  localparam int unsigned DRAIN_CYCLES = 5;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam code_edge_index_t LAST_EDGE = code_edge_index_t'(CODE_EDGES - 1);
  localparam code_column_t LAST_COLUMN = code_column_t'(CODE_COLUMNS - 1);

  // ===========================================================================
  // Round state
  // ===========================================================================

  ldpc_state_e state_r;
  ldpc_state_e state_nxt;
  logic [ITER_W-1:0] limit_r;
  logic [ITER_W-1:0] iteration_r;
  logic [ITER_W-1:0] iteration_nxt;
  code_edge_index_t edge_r;
  code_edge_index_t edge_nxt;
  code_layer_t layer_r;
  code_layer_t layer_nxt;
  pos_t pos_r;
  pos_t pos_nxt;
  code_column_t column_r;
  code_column_t column_nxt;
  logic [DRAIN_W-1:0] drain_r;
  logic [DRAIN_W-1:0] drain_nxt;
  logic stop_seen_r;
  logic converged_r;
  logic [RUN_W-1:0] run_r;
  logic done_r;
  logic start;
  logic layer_end;
  logic round_end;

  assign start = i_start && (state_r == ST_IDLE);
  assign layer_end = (pos_r == pos_t'(LAYER_ROM[layer_r].length - 1'b1));
  assign round_end = ((edge_r == LAST_EDGE) && (iteration_r == limit_r))
                   || converged_r || stop_seen_r || i_stop;

  always_comb begin
    state_nxt     = state_r;
    iteration_nxt = iteration_r;
    edge_nxt      = edge_r;
    layer_nxt     = layer_r;
    pos_nxt       = pos_r;
    column_nxt    = column_r;
    drain_nxt     = drain_r;

    unique case (state_r)
      ST_IDLE: begin
        if (start) begin
          edge_nxt  = '0;
          layer_nxt = '0;
          pos_nxt   = '0;
          drain_nxt = '0;
          if (i_cmd.iter_limit == '0) begin
            iteration_nxt = '0;
            state_nxt     = ST_DRAIN;
          end else begin
            iteration_nxt = ITER_W'(1);
            state_nxt     = ST_LAYERS;
          end
        end
      end

      ST_LAYERS: begin
        if (!layer_end) begin
          edge_nxt = edge_r + 1'b1;
          pos_nxt  = pos_r + 1'b1;
        end else if (round_end) begin
          drain_nxt = '0;
          state_nxt = ST_DRAIN;
        end else if (edge_r == LAST_EDGE) begin
          edge_nxt      = '0;
          layer_nxt     = '0;
          pos_nxt       = '0;
          iteration_nxt = iteration_r + 1'b1;
        end else begin
          edge_nxt  = edge_r + 1'b1;
          layer_nxt = layer_r + 1'b1;
          pos_nxt   = '0;
        end
      end

      ST_DRAIN: begin
        drain_nxt = drain_r + 1'b1;
        if (drain_r == DRAIN_W'(DRAIN_CYCLES - 1)) begin
          column_nxt = '0;
          state_nxt  = ST_OUTPUT;
        end
      end

      ST_OUTPUT: begin
        column_nxt = column_r + 1'b1;
        if (column_r == LAST_COLUMN) begin
          state_nxt = ST_FLUSH;
        end
      end

      ST_FLUSH: begin
        if (done_r) begin
          state_nxt = ST_IDLE;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      limit_r     <= '0;
      iteration_r <= '0;
      edge_r      <= '0;
      layer_r     <= '0;
      pos_r       <= '0;
      column_r    <= '0;
      drain_r     <= '0;
    end else begin
      state_r     <= state_nxt;
      iteration_r <= iteration_nxt;
      edge_r      <= edge_nxt;
      layer_r     <= layer_nxt;
      pos_r       <= pos_nxt;
      column_r    <= column_nxt;
      drain_r     <= drain_nxt;
      if (start) begin
        limit_r <= i_cmd.iter_limit;
      end
    end
  end

  // ===========================================================================
  // Stop and convergence
  // ===========================================================================

  // A stop is kept until the next layer boundary. The run of even layers is
  // reported one layer late, so convergence always lets one more layer finish.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_seen_r <= 1'b0;
      run_r       <= '0;
      converged_r <= 1'b0;
    end else if (start) begin
      stop_seen_r <= 1'b0;
      run_r       <= '0;
      converged_r <= 1'b0;
    end else begin
      if (state_r != ST_IDLE && i_stop) begin
        stop_seen_r <= 1'b1;
      end
      if (i_layer_checked) begin
        if (!i_layer_even) begin
          run_r <= '0;
        end else if (run_r != RUN_W'(CODE_LAYERS)) begin
          run_r <= run_r + 1'b1;
        end
        if (i_layer_even && run_r == RUN_W'(CODE_LAYERS - 1)) begin
          converged_r <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Issue register
  // ===========================================================================

  code_column_t entry_column;
  code_shift_t  entry_shift;

  assign entry_column = SCHEDULE_ROM[edge_r].column;
  assign entry_shift  = SCHEDULE_ROM[edge_r].shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_issue.valid <= 1'b0;
    end else begin
      o_issue.valid <= (state_r == ST_LAYERS) || (state_r == ST_OUTPUT);
    end
  end

  always_ff @(posedge i_clk) begin
    o_issue.out_pass     <= (state_r == ST_OUTPUT);
    o_issue.final_column <= (state_r == ST_OUTPUT) && (column_r == LAST_COLUMN);
    o_issue.first        <= (pos_r == '0);
    o_issue.last         <= layer_end;
    o_issue.group        <= LAYER_ROM[layer_r].group;
    o_issue.word         <= LAYER_ROM[layer_r].word;
    o_issue.pos          <= pos_r;
    o_issue.column       <= (state_r == ST_OUTPUT) ? column_r : entry_column;
    o_issue.shift        <= entry_shift;
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r   <= 1'b0;
      o_result <= '0;
    end else begin
      done_r <= i_out_final;
      if (i_out_final) begin
        o_result.syndrome_zero <= i_syndrome_zero;
        o_result.iterations    <= iteration_r;
        o_result.changed       <= i_changed;
      end
    end
  end

  assign o_round_start = start;
  assign o_busy = (state_r != ST_IDLE);
  assign o_done = done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_entry_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_LAYERS |-> SCHEDULE_ROM[edge_r].layer == layer_r
      && SCHEDULE_ROM[edge_r].first_in_layer == (pos_r == '0)
      && SCHEDULE_ROM[edge_r].last_in_layer == layer_end);

  a_iteration_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_LAYERS |-> iteration_r <= limit_r && iteration_r != '0);

  a_final_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_final |-> state_r == ST_FLUSH);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  c_first_round :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && i_cmd.first_round);

  c_converged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_LAYERS && layer_end && converged_r);

endmodule
