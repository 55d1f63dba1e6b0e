// =============================================================================
// flw_eq_lms.sv : LMS adaptation of the taps and target
// =============================================================================

module flw_eq_lms
  import flw_pkg::*;
  import flw_eq_pkg::*;
#(
    parameter eq_set_t TAPS_RESET   = '0,
    parameter target_t TARGET_RESET = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Datapath stages
    input logic                                 i_sample,
    input logic        [2*LANES-1:0][ITR_W-1:0] i_window,
    input logic        [  LANES-1:0]            i_decision,
    input logic signed [ERROR_W-1:0]            i_error,
    input logic                                 i_mark_valid,
    input logic                                 i_mark_emit,
    input logic                                 i_mark_erased,

    // Control
    input logic    i_lms_en,
    input eq_cfg_t i_cfg,
    input logic    i_hold,
    input logic    i_avg_hold,
    input eq_set_t i_bank_taps,
    input target_t i_bank_target,
    input logic    i_load_taps,
    input logic    i_load_target,

    // Coefficients
    output eq_set_t o_taps,
    output target_t o_target,
    output logic    o_changed
);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic [COEFF_IDX_W-1:0] coeff_idx_t;
  typedef logic [PENDING_W-1:0] pointer_t;

  typedef enum logic [1:0] {
    KIND_TAP = 2'd0,
    KIND_G1  = 2'd1,
    KIND_G2  = 2'd2
  } kind_e;

  typedef struct packed {
    kind_e kind;
    grad_t operand;
  } operand_t;

  typedef struct packed {
    logic     enable;
    product_t increment;
  } pending_t;

  localparam int unsigned OPERAND_STAGES = 4;  // edges t+1 to t+4
  localparam acc_t ACC_MAX = acc_t'((1 <<< (ACC_W - 1)) - 1);
  localparam acc_t ACC_MIN = acc_t'(-(1 <<< (ACC_W - 1)));
  localparam acc_t ACC_HALF = acc_t'(1 <<< (ACC_FRAC_W - 1));

  function automatic acc_t load_value(input logic [TAP_W-1:0] value);
    return {value, ACC_FRAC_W'(0)} | ACC_HALF;
  endfunction

  function automatic coeff_idx_t next_index(input coeff_idx_t index);
    return (index == coeff_idx_t'(COEFFS - 1)) ? '0 : index + 1'b1;
  endfunction

  // ===========================================================================
  // Word counters
  // ===========================================================================

  // The index and pointer are those of the next word to be sampled, word w
  coeff_idx_t                           index_r;
  coeff_idx_t                           commit_index;
  pointer_t                             count_r;
  pointer_t                             commit_ptr;
  logic                                 load;
  logic       [$clog2(LMS_DELAY+1)-1:0] drop_r;

  assign load = i_load_taps || i_load_target;

  // Update of word w - LMS_DELAY, applied as word w is sampled
  assign commit_ptr = count_r - pointer_t'(LMS_DELAY);
  always_comb begin
    int index;
    index = int'(index_r) + COEFFS - LMS_DELAY;
    if (index >= COEFFS) begin
      index = index - COEFFS;
    end
    commit_index = coeff_idx_t'(index);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      count_r <= '0;
    end else if (i_sample) begin
      index_r <= next_index(index_r);
      count_r <= count_r + 1'b1;
    end
  end

  // Reset and loads discard the updates of every word sampled before them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= ($bits(drop_r))'(LMS_DELAY);
    end else if (load) begin
      drop_r <= ($bits(drop_r))'(i_sample ? LMS_DELAY - 1 : LMS_DELAY);
    end else if (i_sample && (drop_r != '0)) begin
      drop_r <= drop_r - 1'b1;
    end
  end

  // ===========================================================================
  // Operand of the sampled word
  // ===========================================================================

  coeff_idx_t index_s_r;
  operand_t   operand_r [OPERAND_STAGES];

  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      index_s_r <= index_r;
    end
  end

  // Sample x[8w + 7 - r] sits at window position 15 - r
  always_ff @(posedge i_clk) begin
    if (index_s_r < coeff_idx_t'(FIR_TAPS)) begin
      operand_r[0].kind    <= KIND_TAP;
      operand_r[0].operand <= grad_t'(i_window[2*LANES-1-int'(index_s_r[TAP_IDX_W-1:0])]);
    end else begin
      operand_r[0].kind    <= (index_s_r == coeff_idx_t'(FIR_TAPS)) ? KIND_G1 : KIND_G2;
      operand_r[0].operand <= '0;
    end
    for (int s = 1; s < OPERAND_STAGES; s++) begin
      operand_r[s] <= operand_r[s-1];
    end
  end

  // ===========================================================================
  // Gradient: target operand, shared multiplier, rounded step
  // ===========================================================================

  operand_t operand_final_r;
  kind_e    kind_product_r;
  product_t product_r;

  // Decisions of lanes 6 and 5 are a[n-1] and a[n-2] of lane 7
  always_ff @(posedge i_clk) begin
    operand_final_r.kind <= operand_r[OPERAND_STAGES-1].kind;
    unique case (operand_r[OPERAND_STAGES-1].kind)
      KIND_G1: begin
        operand_final_r.operand <= i_decision[GRAD_LANE-1] ? -grad_t'(TARGET_OPERAND)
                                                           : grad_t'(TARGET_OPERAND);
      end
      KIND_G2: begin
        operand_final_r.operand <= i_decision[GRAD_LANE-2] ? -grad_t'(TARGET_OPERAND)
                                                           : grad_t'(TARGET_OPERAND);
      end
      default: begin
        operand_final_r.operand <= operand_r[OPERAND_STAGES-1].operand;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    grad_t error;
    if (i_error > $signed(ERROR_W'(GRAD_CLIP))) begin
      error = grad_t'(GRAD_CLIP);
    end else if (i_error < -$signed(ERROR_W'(GRAD_CLIP))) begin
      error = -grad_t'(GRAD_CLIP);
    end else begin
      error = grad_t'(i_error);
    end
    kind_product_r <= operand_final_r.kind;
    product_r      <= error * operand_final_r.operand;
  end

  product_t increment;

  always_comb begin
    logic [STEP_W-1:0] step;
    logic signed [PRODUCT_W:0] rounded;
    step      = (kind_product_r == KIND_TAP) ? i_cfg.tap_step : i_cfg.target_step;
    rounded   = (PRODUCT_W + 1)'(product_r) + ((PRODUCT_W + 1)'(1) <<< (step - 1'b1));
    increment = (step == '0) ? product_r : product_t'(rounded >>> step);
  end

  // ===========================================================================
  // Updates in flight
  // ===========================================================================

  pending_t pending_r[PENDING];
  pointer_t write_ptr_r;
  logic [HOLD_TAIL_W-1:0] hold_count_r;
  logic enable;

  // The mark of word w + 1 decides the update of word w
  assign enable = i_mark_valid && i_mark_emit && !i_mark_erased && i_lms_en && !i_hold
                && (hold_count_r == '0) && !i_avg_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_count_r <= '0;
    end else if (i_hold) begin
      hold_count_r <= HOLD_TAIL_W'(HOLD_TAIL);
    end else if (hold_count_r != '0) begin
      hold_count_r <= hold_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      for (int p = 0; p < PENDING; p++) begin
        pending_r[p].enable <= 1'b0;
      end
    end else if (i_mark_valid) begin
      write_ptr_r                        <= write_ptr_r + 1'b1;
      pending_r[write_ptr_r]             <= '{enable: 1'b0, increment: increment};
      pending_r[write_ptr_r-1'b1].enable <= enable;
    end
  end

  // ===========================================================================
  // Coefficient accumulators
  // ===========================================================================

  function automatic acc_t step_down(input acc_t value, input product_t delta);
    logic signed [ACC_W:0] difference;
    difference = (ACC_W + 1)'(value) - (ACC_W + 1)'(delta);
    if (difference > (ACC_W + 1)'(ACC_MAX)) begin
      return ACC_MAX;
    end else if (difference < (ACC_W + 1)'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return acc_t'(difference);
  endfunction

  acc_t       acc_r          [COEFFS];
  pending_t   commit;
  logic       apply;
  acc_t       current;
  acc_t       updated;
  logic       paired;
  coeff_idx_t mirror_index;
  acc_t       mirror_updated;

  assign commit = pending_r[commit_ptr];
  assign apply  = i_sample && commit.enable && (drop_r == '0);

  // Selected by comparison, so that no index past the last coefficient reads
  always_comb begin
    current = '0;
    for (int i = 0; i < COEFFS; i++) begin
      if (commit_index == coeff_idx_t'(i)) begin
        current = acc_r[i];
      end
    end
  end

  assign updated = step_down(current, commit.increment);

  // The cursor tap holds and its two neighbours take each other's updates,
  // so that the taps cannot trade gain with the gain loop or phase with the
  // timing loop
  assign paired = (commit_index == coeff_idx_t'(CURSOR - 1))
               || (commit_index == coeff_idx_t'(CURSOR + 1));
  assign mirror_index = coeff_idx_t'(2 * CURSOR) - commit_index;
  assign mirror_updated = step_down(
      (commit_index == coeff_idx_t'(CURSOR - 1)) ? acc_r[CURSOR+1] : acc_r[CURSOR-1],
      commit.increment
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < FIR_TAPS; i++) begin
        acc_r[i] <= load_value(TAPS_RESET.tap[i]);
      end
      acc_r[FIR_TAPS]   <= load_value(TARGET_RESET.g1);
      acc_r[FIR_TAPS+1] <= load_value(TARGET_RESET.g2);
    end else begin
      if (apply && !load && (commit_index != coeff_idx_t'(CURSOR))) begin
        acc_r[commit_index] <= updated;
      end
      if (apply && !load && paired) begin
        acc_r[mirror_index] <= mirror_updated;
      end
      if (i_load_taps) begin
        for (int i = 0; i < FIR_TAPS; i++) begin
          acc_r[i] <= load_value(i_bank_taps.tap[i]);
        end
      end
      if (i_load_target) begin
        acc_r[FIR_TAPS]   <= load_value(i_bank_target.g1);
        acc_r[FIR_TAPS+1] <= load_value(i_bank_target.g2);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < FIR_TAPS; i++) begin
      o_taps.tap[i] = acc_r[i][ACC_W-1:ACC_FRAC_W];
    end
    o_target.g1 = acc_r[FIR_TAPS][ACC_W-1:ACC_FRAC_W];
    o_target.g2 = acc_r[FIR_TAPS+1][ACC_W-1:ACC_FRAC_W];
  end

  // Change pulse, with the accumulators that take the new state
  logic changed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      changed_r <= 1'b0;
    end else begin
      changed_r <= apply || load;
    end
  end

  assign o_changed = changed_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r < coeff_idx_t'(COEFFS));

  a_no_update_when_dropping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop_r != '0) |-> !apply);

  acc_t cursor_acc;

  assign cursor_acc = acc_r[CURSOR];

  a_cursor_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load_taps |=> $stable(cursor_acc));

  a_mark_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_mark_valid));

endmodule
