// =============================================================================
// flw_tb_probes.sv : unit-port probes bound into the read path
// =============================================================================

package flw_tb_probe_pkg;

  // Front end
  longint fe_ta_cycles;
  longint fe_ta_rises;
  longint fe_vga_steps_in_ta;
  longint fe_vga_steps_in_hold;
  longint fe_hold_mode_cycles;
  longint fe_ta_first_time;  // first and last edge that saw the flag, -1 before
  longint fe_ta_last_time;

  // Flag and mode at the last edge, for the cover points
  bit                  fe_ta_now;
  flw_pkg::read_mode_e fe_mode_now;

  // Continuation flags on the sequencer's and the front end's outputs, as
  // the last edge left them
  bit                  sync_cont;
  bit                  fe_cont;

  // Timing recovery
  longint itr_hold_cycles;
  longint itr_error_rises;
  longint itr_clears_held;  // clears after which o_error was still high
  longint itr_held_last;    // time of the last such clear

  // Equalizer: squared-error sum of the last data field as the testbench
  // computes it from the filter outputs, and tap movements
  longint unsigned eq_mse_expected;
  longint          eq_mse_strobes;
  longint          eq_mse_mismatches;
  longint          eq_ideal_mismatches;
  longint          eq_data_words;
  longint          eq_tap_changes;
  bit              eq_check;  // report equalizer mismatches as errors

  // Equalizer coefficients and hold, stamped with the simulation time of the
  // edge that samples them, one clock period after the edge that wrote a set
  typedef struct {
    longint           stamp;
    flw_pkg::eq_set_t taps;
    flw_pkg::target_t target;
    int               moved;  // coefficients that differ from the set before
    bit               paired;  // both neighbours of the cursor tap among them
  } eq_change_t;

  typedef struct {
    longint first;  // first edge that samples i_hold high
    longint last;   // last edge that samples it high
  } eq_hold_t;

  eq_change_t      eq_changes[$];
  eq_hold_t        eq_holds[$];

  function automatic void clear_counts();
    fe_ta_cycles         = 0;
    fe_ta_rises          = 0;
    fe_vga_steps_in_ta   = 0;
    fe_vga_steps_in_hold = 0;
    fe_hold_mode_cycles  = 0;
    fe_ta_first_time     = -1;
    fe_ta_last_time      = -1;
    itr_hold_cycles      = 0;
    itr_error_rises      = 0;
    itr_clears_held      = 0;
    eq_mse_strobes       = 0;
    eq_mse_mismatches    = 0;
    eq_ideal_mismatches  = 0;
    eq_data_words        = 0;
    eq_tap_changes       = 0;
    eq_changes.delete();
    eq_holds.delete();
  endfunction

endpackage

// =============================================================================
// Front end: TA flag and VGA code against the freeze rules
// =============================================================================

module flw_tb_fe_probe
  import flw_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input read_mode_e             i_mode,
    input logic                   o_ta,
    input logic                   o_cont,
    input logic       [VGA_W-1:0] o_vga_code
);

  logic       ta_r;
  logic [VGA_W-1:0] vga_r;
  read_mode_e mode_r;

  // The VGA code must not move across an edge that saw the TA flag or a hold
  always @(posedge i_clk) begin
    if (i_rst_n && ta_r === 1'b1 && o_vga_code !== vga_r) begin
      flw_tb_probe_pkg::fe_vga_steps_in_ta++;
    end
    if (i_rst_n && mode_r === MODE_HOLD && o_vga_code !== vga_r) begin
      flw_tb_probe_pkg::fe_vga_steps_in_hold++;
    end
    if (i_rst_n && o_ta === 1'b1) begin
      flw_tb_probe_pkg::fe_ta_cycles++;
      if (flw_tb_probe_pkg::fe_ta_first_time < 0) flw_tb_probe_pkg::fe_ta_first_time = $time;
      flw_tb_probe_pkg::fe_ta_last_time = $time;
    end
    if (i_rst_n && o_ta === 1'b1 && ta_r !== 1'b1) flw_tb_probe_pkg::fe_ta_rises++;
    if (i_rst_n && i_mode === MODE_HOLD) flw_tb_probe_pkg::fe_hold_mode_cycles++;
    flw_tb_probe_pkg::fe_ta_now   = i_rst_n && o_ta === 1'b1;
    flw_tb_probe_pkg::fe_mode_now = i_rst_n ? i_mode : MODE_IDLE;
    ta_r   <= i_rst_n ? o_ta : 1'b0;
    vga_r  <= o_vga_code;
    mode_r <= i_rst_n ? i_mode : MODE_IDLE;
  end

  always_comb flw_tb_probe_pkg::fe_cont = o_cont;

endmodule

// =============================================================================
// Sync: continuation flag
// =============================================================================

module flw_tb_sync_probe (
    input logic o_cont
);

  always_comb flw_tb_probe_pkg::sync_cont = o_cont;

endmodule

// =============================================================================
// Timing recovery: hold cycles
// =============================================================================

module flw_tb_itr_probe (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,
    input logic i_error_clear,
    input logic o_error
);

  logic clear_r;
  logic error_r;

  // A clear sampled at one edge leaves o_error low after it, unless the
  // error is raised again at the same edge
  always @(posedge i_clk) begin
    if (i_rst_n && i_hold === 1'b1) flw_tb_probe_pkg::itr_hold_cycles++;
    if (i_rst_n && o_error === 1'b1 && error_r !== 1'b1) flw_tb_probe_pkg::itr_error_rises++;
    if (i_rst_n && clear_r === 1'b1 && o_error === 1'b1) begin
      flw_tb_probe_pkg::itr_clears_held++;
      flw_tb_probe_pkg::itr_held_last = $time;
    end
    clear_r <= i_rst_n ? i_error_clear : 1'b0;
    error_r <= i_rst_n ? o_error : 1'b0;
  end

endmodule

// =============================================================================
// Binds, by unit name and unit ports only
// =============================================================================

bind flw_fe flw_tb_fe_probe fe_probe (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_mode    (i_mode),
    .o_ta      (o_ta),
    .o_cont    (o_cont),
    .o_vga_code(o_vga_code)
);

bind flw_sync flw_tb_sync_probe sync_probe (.o_cont(o_cont));

bind flw_itr flw_tb_itr_probe itr_probe (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_hold       (i_hold),
    .i_error_clear(i_error_clear),
    .o_error      (o_error)
);
