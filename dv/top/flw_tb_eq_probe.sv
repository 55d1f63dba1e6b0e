// =============================================================================
// flw_tb_eq_probe.sv : equalizer slicer and data-field squared error
// =============================================================================

module flw_tb_eq_probe
  import flw_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_hold,
    input data_mark_t              i_data_mark,
    input timing_feedback_t        o_feedback,
    input target_t                 o_capture_target,
    input eq_set_t                 o_taps,
    input target_t                 o_target,
    input logic             [31:0] o_mse,
    input logic                    o_mse_valid
);

  typedef int lane_squares_t[LANES];

  int               a1 = -1;
  int               a2 = -1;
  bit               held_valid;
  timing_feedback_t held;
  bit               computed_valid;
  lane_squares_t    computed;
  lane_squares_t    previous;
  longint unsigned  sum;
  longint unsigned  expected;
  bit               strobe_due;
  eq_set_t          taps_r;
  target_t          target_r;
  bit               coefficients_seen;
  bit               hold_r;

  function automatic int moved_coefficients(eq_set_t taps, target_t target);
    int count = 0;
    for (int i = 0; i < FIR_TAPS; i++) count += (taps.tap[i] !== taps_r.tap[i]);
    count += (target.g1 !== target_r.g1) + (target.g2 !== target_r.g2);
    return count;
  endfunction

  function automatic void error(string message);
    if (flw_tb_probe_pkg::eq_check) flw_tb_pkg::report_error(message);
  endfunction

  // A word's feedback is seen at edge t+5, its target at t+6 and its data
  // mark at t+7, counting from the edge that samples it on i_word
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1 = -1;
      a2 = -1;
      held_valid = 0;
      computed_valid = 0;
      strobe_due = 0;
      coefficients_seen = 0;
      hold_r = 0;
    end else begin
      // Strobe one edge after the mark of data word 4,607
      if (o_mse_valid === 1'b1) begin
        flw_tb_probe_pkg::eq_mse_strobes++;
        if (!strobe_due || 64'(o_mse) != expected) begin
          flw_tb_probe_pkg::eq_mse_mismatches++;
          error($sformatf("flw_eq o_mse %0d, the data field sums to %0d%s", o_mse, expected,
                          strobe_due ? "" : " (no last mark before it)"));
        end
        strobe_due = 0;
      end

      // Mark of the word computed at the previous edge
      if (computed_valid) begin
        if (i_data_mark.emit === 1'b1) begin
          automatic int              offset = int'(i_data_mark.offset);
          automatic longint unsigned word_sum = 0;
          for (int lane = offset; lane < LANES; lane++) word_sum += longint'(previous[lane]);
          for (int lane = 0; lane < offset; lane++) word_sum += longint'(computed[lane]);
          sum = (i_data_mark.first === 1'b1) ? word_sum : sum + word_sum;
          flw_tb_probe_pkg::eq_data_words++;
          if (i_data_mark.last === 1'b1) begin
            expected = sum;
            strobe_due = 1;
            flw_tb_probe_pkg::eq_mse_expected = sum;
          end
        end
        previous = computed;
      end

      // Slicer and squared errors with the target the word used
      computed_valid = held_valid;
      if (held_valid) begin
        automatic int g1 = int'(signed'(o_capture_target.g1));
        automatic int g2 = int'(signed'(o_capture_target.g2));
        for (int lane = 0; lane < LANES; lane++) begin
          automatic int y = int'(signed'(held.sample[lane]));
          automatic int a = (y >= g1 * a1 + g2 * a2) ? 1 : -1;
          automatic int ideal = 32 * a + g1 * a1 + g2 * a2;
          automatic int difference = y - ideal;
          automatic int magnitude = (difference < 0) ? -difference : difference;
          if (magnitude > 127) magnitude = 127;
          if (ideal != int'(signed'(held.ideal[lane]))) begin
            if (flw_tb_probe_pkg::eq_ideal_mismatches < 4) begin
              error($sformatf("flw_eq ideal %0d for y %0d, slicer gives %0d",
                              int'(signed'(held.ideal[lane])), y, ideal));
            end
            flw_tb_probe_pkg::eq_ideal_mismatches++;
          end
          computed[lane] = magnitude * magnitude;
          a2 = a1;
          a1 = a;
        end
      end
      held_valid = (o_feedback.valid === 1'b1);
      held = o_feedback;

      // Taps seen to move, stamped with the first edge that samples them
      if (o_taps !== taps_r) flw_tb_probe_pkg::eq_tap_changes++;
      if (coefficients_seen && (o_taps !== taps_r || o_target !== target_r)) begin
        flw_tb_probe_pkg::eq_change_t change;
        change.stamp  = $time;
        change.taps   = o_taps;
        change.target = o_target;
        change.moved  = moved_coefficients(o_taps, o_target);
        change.paired = (o_taps.tap[flw_eq_pkg::CURSOR-1] !== taps_r.tap[flw_eq_pkg::CURSOR-1])
                     && (o_taps.tap[flw_eq_pkg::CURSOR+1] !== taps_r.tap[flw_eq_pkg::CURSOR+1]);
        flw_tb_probe_pkg::eq_changes.push_back(change);
      end
      taps_r = o_taps;
      target_r = o_target;
      coefficients_seen = 1;

      // Hold intervals as sampled
      if (i_hold === 1'b1 && !hold_r) begin
        flw_tb_probe_pkg::eq_hold_t hold;
        hold.first = $time;
        hold.last  = $time;
        flw_tb_probe_pkg::eq_holds.push_back(hold);
      end else if (i_hold === 1'b1) begin
        flw_tb_probe_pkg::eq_holds[$].last = $time;
      end
      hold_r = (i_hold === 1'b1);
    end
  end

endmodule

bind flw_eq flw_tb_eq_probe eq_probe (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_hold          (i_hold),
    .i_data_mark     (i_data_mark),
    .o_feedback      (o_feedback),
    .o_capture_target(o_capture_target),
    .o_taps          (o_taps),
    .o_target        (o_target),
    .o_mse           (o_mse),
    .o_mse_valid     (o_mse_valid)
);
