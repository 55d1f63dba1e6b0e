// =============================================================================
// flw_sync.sv : read mode sequencer and data-field capture
// =============================================================================

module flw_sync
  import flw_pkg::*;
  import flw_sync_pkg::*;
#(
    parameter int unsigned TRACK_DELAY = 24
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_read_gate,
    input  frag_t                   i_frag,
    input  logic        [     23:0] i_zone_freq,
    input  logic        [     31:0] i_sync_cfg,
    input  eq_word_t                i_word,
    input  logic                    i_ta,
    input  logic                    i_itr_error,
    input  target_t                 i_target,
    input  logic                    i_array_free,
    input  logic                    i_queue_full,
    output read_mode_e              o_mode,
    output logic                    o_hold,
    output logic                    o_cont,
    output logic                    o_announce,
    output frag_t                   o_announce_frag,
    output sync_event_t             o_event,
    output data_mark_t              o_data_mark,
    output sample_req_t             o_sample_req,
    output logic                    o_filling,
    output logic        [ROW_W-1:0] o_fill_rows,
    output logic                    o_read_idle,
    output logic                    o_boundary
);

  // ===========================================================================
  // Gate edges
  // ===========================================================================

  // The gate register resets high, so a gate already high when reset is
  // released gives no rise until it has fallen once.
  logic gate_r;
  logic open_r;
  logic rise;
  logic fall;
  logic split_pending_r;
  logic [TAG_W-1:0] split_tag_r;
  logic continues;

  // A continuation is taken only for the split sector pending here. Any
  // other one is ignored with its fall, so the loops keep holding.
  assign continues = split_pending_r && (i_frag.tag == split_tag_r);
  assign rise = i_read_gate && !gate_r && (!i_frag.cont || continues);
  assign fall = !i_read_gate && gate_r && open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_r <= 1'b1;
      open_r <= 1'b0;
    end else begin
      gate_r <= i_read_gate;
      if (rise) begin
        open_r <= 1'b1;
      end else if (fall) begin
        open_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Mode sequencer
  // ===========================================================================

  read_mode_e mode_r;
  read_mode_e mode_nxt;
  logic cont_r;
  logic [ACQ_W-1:0] count_r;
  logic [ACQ_W-1:0] count_nxt;
  logic [ACQ_W-1:0] acq_len_r;
  logic [ACQ_W-1:0] acq_len_nxt;
  logic [ACQ_W-1:0] acq_len;
  logic capture_data_start;
  logic capture_data_end;
  logic capture_search_end;
  logic fifo_valid;
  logic capture_current;

  // Half a preamble is 8 x ZONE_FREQ cycles, a quarter for the resync field
  always_comb begin
    acq_len = i_frag.cont ? ACQ_W'(i_zone_freq[23:20]) : i_zone_freq[23:19];
    if (acq_len == '0) begin
      acq_len = ACQ_W'(1);
    end
  end

  // A fragment still waiting for its delayed rise is newer than the one the
  // capture side reports on, and must keep its own mode
  assign capture_current = !fifo_valid;

  always_comb begin
    mode_nxt    = mode_r;
    count_nxt   = count_r;
    acq_len_nxt = acq_len_r;
    if (rise) begin
      mode_nxt    = MODE_GAIN_ACQ;
      count_nxt   = acq_len - 1'b1;
      acq_len_nxt = acq_len;
    end else if (fall) begin
      mode_nxt = split_pending_r ? MODE_HOLD : MODE_IDLE;
    end else begin
      unique case (mode_r)
        MODE_GAIN_ACQ: begin
          if (count_r == '0) begin
            mode_nxt  = MODE_TIMING_ACQ;
            count_nxt = acq_len_r - 1'b1;
          end else begin
            count_nxt = count_r - 1'b1;
          end
        end
        MODE_TIMING_ACQ: begin
          if (count_r == '0) begin
            mode_nxt = MODE_SYNC_SEARCH;
          end else begin
            count_nxt = count_r - 1'b1;
          end
        end
        // A search without a mark holds the loops, so that they do not follow
        // the erased track of an unwritten sector until the gate falls
        MODE_SYNC_SEARCH: begin
          if (capture_data_start && capture_current) begin
            mode_nxt = MODE_DATA;
          end else if (capture_search_end && capture_current) begin
            mode_nxt = MODE_HOLD;
          end
        end

        // A gate held past the fragment's data ends the mode as a fall would,
        // so that the loops do not follow the erased track behind it
        MODE_DATA: begin
          if (capture_data_end && capture_current) begin
            mode_nxt = split_pending_r ? MODE_HOLD : MODE_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r          <= MODE_IDLE;
      cont_r          <= 1'b0;
      count_r         <= '0;
      acq_len_r       <= ACQ_W'(1);
      split_pending_r <= 1'b0;
    end else begin
      mode_r    <= mode_nxt;
      count_r   <= count_nxt;
      acq_len_r <= acq_len_nxt;
      if (rise) begin
        cont_r          <= i_frag.cont;
        split_pending_r <= (i_frag.len != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rise) begin
      split_tag_r <= i_frag.tag;
    end
  end

  // ===========================================================================
  // Announcement and hold
  // ===========================================================================

  logic  announce_r;
  logic  rise_r;
  frag_t frag_r;
  logic  hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      announce_r <= 1'b0;
      rise_r     <= 1'b0;
      hold_r     <= 1'b0;
    end else begin
      announce_r <= rise && !i_frag.cont;
      rise_r     <= rise;
      hold_r     <= (mode_nxt == MODE_HOLD) || i_ta;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rise) begin
      frag_r <= i_frag;
    end
  end

  // ===========================================================================
  // Delay toward the capture side
  // ===========================================================================

  // Interpolator error events travel with the mode of their cycle
  typedef struct packed {
    read_mode_e mode;
    logic       start;
    logic       itr_error;
  } track_t;

  track_t [TRACK_DELAY-1:0] track_r;
  track_t tracked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= '0;
    end else begin
      track_r[0] <= '{mode: mode_r, start: rise_r, itr_error: i_itr_error};
      for (int i = 1; i < TRACK_DELAY; i++) begin
        track_r[i] <= track_r[i-1];
      end
    end
  end

  assign tracked = track_r[TRACK_DELAY-1];

  // Fragments wait here for their delayed rise
  fragment_t push_fragment;
  fragment_t pop_fragment;
  logic fifo_ready;
  logic capture_start;

  assign push_fragment.lost = !frag_r.cont && i_queue_full;
  assign push_fragment.frag = frag_r;
  assign capture_start = tracked.start && fifo_valid;

  flw_fifo #(
      .DEPTH(4),
      .WIDTH($bits(fragment_t))
  ) u_fragments (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rise_r),
      .o_ready(fifo_ready),
      .i_data (push_fragment),
      .o_valid(fifo_valid),
      .i_ready(tracked.start),
      .o_data (pop_fragment)
  );

  // ===========================================================================
  // Capture
  // ===========================================================================

  logic live;
  logic armed;
  logic timing;
  logic capture_idle;
  logic tracked_itr_error;

  assign live = (tracked.mode == MODE_GAIN_ACQ) || (tracked.mode == MODE_TIMING_ACQ)
              || (tracked.mode == MODE_SYNC_SEARCH) || (tracked.mode == MODE_DATA);
  assign armed = (tracked.mode == MODE_TIMING_ACQ) || (tracked.mode == MODE_SYNC_SEARCH)
               || (tracked.mode == MODE_DATA);
  assign timing = (tracked.mode == MODE_TIMING_ACQ);
  assign tracked_itr_error = tracked.itr_error && (tracked.mode != MODE_IDLE);

  flw_sync_capture u_capture (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word      (i_word),
      .i_live      (live),
      .i_armed     (armed),
      .i_timing    (timing),
      .i_start     (capture_start),
      .i_fragment  (pop_fragment),
      .i_cfg       (sync_cfg_t'(i_sync_cfg)),
      .i_ta        (i_ta),
      .i_itr_error (tracked_itr_error),
      .i_target    (i_target),
      .i_array_free(i_array_free),
      .o_data_start(capture_data_start),
      .o_data_end  (capture_data_end),
      .o_search_end(capture_search_end),
      .o_data_mark (o_data_mark),
      .o_event     (o_event),
      .o_sample_req(o_sample_req),
      .o_filling   (o_filling),
      .o_fill_rows (o_fill_rows),
      .o_idle      (capture_idle)
  );

  // ===========================================================================
  // Sector boundaries
  // ===========================================================================

  logic read_idle;
  logic read_idle_r;

  assign read_idle = !i_read_gate && (mode_nxt == MODE_IDLE) && !fifo_valid && !rise_r
                   && capture_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_idle_r <= 1'b0;
    end else begin
      read_idle_r <= read_idle;
    end
  end

  // The boundary is taken straight from the gate, so that a bank copy lands
  // at the edge that first samples the gate at its new level. The registered
  // announcement comes one cycle later, when the copy is already done.
  assign o_boundary      = (rise && !i_frag.cont) || read_idle;

  assign o_mode          = mode_r;
  assign o_hold          = hold_r;
  assign o_cont          = cont_r;
  assign o_announce      = announce_r;
  assign o_announce_frag = frag_r;
  assign o_read_idle     = read_idle_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_fragment_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise_r |-> fifo_ready);

  a_start_has_fragment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked.start |-> fifo_valid);

  a_gate_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_read_gate));

  a_cont_at_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rise |=> (o_cont == $past(i_frag.cont)) && (o_mode == MODE_GAIN_ACQ));

  a_cont_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rise |=> $stable(o_cont));

  a_announce_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) announce_r |=> !announce_r);

  // The scheduler takes a sector's sets in the cycle after its boundary
  a_no_boundary_at_announce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) announce_r |-> !o_boundary);

endmodule
