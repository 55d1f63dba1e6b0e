// =============================================================================
// flw_tb_ctrl_pkg.sv : disk-controller models, AXI streams and APB host
// =============================================================================

package flw_tb_ctrl_pkg;

  import flw_pkg::*;
  import flw_tb_pkg::*;

  // ===========================================================================
  // Write packets
  // ===========================================================================

  class flw_tb_packet;
    logic [TAG_W-1:0] tag;
    logic [AXI_W-1:0] data[$];
    int stall_beat = -1;  // beat held back until released
    bit released;
    int accepted;
    bit done;
    longint accept_cycles[$];
    int burst_beats;  // first beats sent without idle cycles

    // Beats of a sector's payload, with random data past its end
    function new(flw_tb_sector sector, int beats, logic [TAG_W-1:0] tag);
      this.tag = tag;
      for (int beat = 0; beat < beats; beat++) begin
        logic [AXI_W-1:0] word;
        for (int b = 0; b < 4; b++) begin
          int index = 4 * beat + b;
          word[8*b+:8] = (index < PAYLOAD_BYTES) ? sector.payload[index] : 8'($urandom);
        end
        data.push_back(word);
      end
    endfunction
  endclass

  // ===========================================================================
  // AXI4-Stream source of write data
  // ===========================================================================

  class flw_tb_source;
    virtual flw_tb_if vif;
    flw_tb_packet     queue         [$];
    int               valid_percent      = 100;
    longint           cycle;
    int               reset_accepts;
    flw_tb_packet     active;
    int               beat;

    function new(virtual flw_tb_if vif);
      this.vif = vif;
    endfunction

    function automatic void send(flw_tb_packet packet);
      queue.push_back(packet);
    endfunction

    function automatic bit idle();
      return queue.size() == 0 && active == null;
    endfunction

    task automatic run();
      vif.wr_tvalid <= 1'b0;
      vif.wr_tdata  <= '0;
      vif.wr_tlast  <= 1'b0;
      vif.wr_tuser  <= '0;
      forever begin
        @(posedge vif.clk);
        cycle++;

        if (vif.wr_tvalid && vif.wr_tready) begin
          if (!vif.rst_n) reset_accepts++;
          active.accepted++;
          if (active.accept_cycles.size() < 64) active.accept_cycles.push_back(cycle);
          beat++;
          if (beat == active.data.size()) begin
            active.done = 1'b1;
            active = null;
          end
        end

        // Valid is held until accepted, and gaps fall only between beats
        if (active == null && queue.size() != 0) begin
          active = queue.pop_front();
          beat   = 0;
        end
        if (vif.wr_tvalid && !vif.wr_tready) continue;
        if (active != null && (beat != active.stall_beat || active.released)
            && (beat < active.burst_beats || $urandom_range(
                99
            ) < valid_percent)) begin
          vif.wr_tvalid <= 1'b1;
          vif.wr_tdata  <= active.data[beat];
          vif.wr_tlast  <= (beat == active.data.size() - 1);
          vif.wr_tuser  <= active.tag;
        end else begin
          vif.wr_tvalid <= 1'b0;
          vif.wr_tlast  <= 1'b0;
        end
      end
    endtask
  endclass

  // ===========================================================================
  // AXI4-Stream sink of read data
  // ===========================================================================

  class flw_tb_read_packet;
    logic   [   TAG_W-1:0] tag;
    logic   [   AXI_W-1:0] data       [$];
    logic   [STATUS_W-1:0] status;
    longint                last_cycle;
  endclass

  class flw_tb_sink;
    virtual flw_tb_if                   vif;
    int                                 ready_percent     = 100;
    flw_tb_read_packet                  packets      [$];
    flw_tb_read_packet                  current;
    longint                             cycle;
    int                                 errors;
    bit                                 held;
    logic              [     AXI_W-1:0] held_data;
    logic              [RD_TUSER_W-1:0] held_user;

    function new(virtual flw_tb_if vif);
      this.vif = vif;
    endfunction

    function automatic void error(string message);
      errors++;
      report_error({"read stream: ", message});
    endfunction

    task automatic run();
      logic rst_n_previous = 1'b1;

      vif.rd_tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        cycle++;

        // Stable while stalled
        if (held && vif.rst_n) begin
          if (!vif.rd_tvalid) error("TVALID taken back before acceptance");
          else if (vif.rd_tdata !== held_data || vif.rd_tuser !== held_user) begin
            error("TDATA or TUSER changed while stalled");
          end
        end
        held = vif.rst_n && vif.rd_tvalid && !vif.rd_tready;
        held_data = vif.rd_tdata;
        held_user = vif.rd_tuser;

        if (vif.rd_tvalid && vif.rd_tready) begin
          if (!vif.rst_n && !rst_n_previous) error("beat accepted in reset");
          if (current == null) begin
            current = new();
            current.tag = vif.rd_tuser[TAG_W-1:0];
          end
          if (vif.rd_tuser[TAG_W-1:0] !== current.tag) error("tag changed inside a packet");
          current.data.push_back(vif.rd_tdata);
          if (!vif.rd_tlast && vif.rd_tuser[RD_TUSER_W-1:TAG_W] !== '0) begin
            error("status bits set on a beat before the last");
          end
          if (vif.rd_tlast) begin
            current.status = vif.rd_tuser[RD_TUSER_W-1:TAG_W];
            current.last_cycle = cycle;
            packets.push_back(current);
            current = null;
          end
        end

        // A reset cuts the packet in flight
        if (!vif.rst_n) current = null;
        rst_n_previous = vif.rst_n;
        vif.rd_tready <= ($urandom_range(99) < ready_percent);
      end
    endtask
  endclass

  // ===========================================================================
  // Write status strobes
  // ===========================================================================

  class flw_tb_status;
    logic   [TAG_W-1:0] tag;
    int                 code;
    longint             cycle;
  endclass

  class flw_tb_status_monitor;
    virtual flw_tb_if vif;
    flw_tb_status     seen          [$];
    longint           cycle;
    int               reset_strobes;

    function new(virtual flw_tb_if vif);
      this.vif = vif;
    endfunction

    task automatic run();
      logic rst_n_previous = 1'b1;
      bit   reset_seen = 1'b0;

      // The strobe flop holds no defined value before the first reset edge
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (vif.wst_valid === 1'b1 && reset_seen) begin
          if (!vif.rst_n && !rst_n_previous) begin
            reset_strobes++;
          end else begin
            flw_tb_status status = new();
            status.tag   = vif.wst_tag;
            status.code  = int'(vif.wst_code);
            status.cycle = cycle;
            seen.push_back(status);
          end
        end
        if (!vif.rst_n) reset_seen = 1'b1;
        rst_n_previous = vif.rst_n;
      end
    endtask

    function automatic int find(logic [TAG_W-1:0] tag);
      foreach (seen[i]) if (seen[i].tag == tag) return i;
      return -1;
    endfunction
  endclass

  // ===========================================================================
  // APB4 host
  // ===========================================================================

  localparam int unsigned APB_WAIT_LIMIT = 16;

  class flw_tb_apb;
    virtual flw_tb_if vif;

    function new(virtual flw_tb_if vif);
      this.vif = vif;
    endfunction

    function automatic void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    task automatic access (bit write, logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] wdata,
                           logic [3:0] strobes, output logic [APB_DATA_W-1:0] rdata,
                           output bit slverr);
      int waits = 0;

      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? strobes : 4'h0;
      vif.pprot <= 3'($urandom);
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        if (++waits > APB_WAIT_LIMIT) $fatal(1, "APB access to %03h got no PREADY", address);
      end while (!vif.pready);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      idle();
    endtask

    task automatic write(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] data);
      logic [APB_DATA_W-1:0] rdata;
      bit slverr;
      access (1'b1, address, data, 4'hF, rdata, slverr);
      if (slverr) report_error($sformatf("APB write to %03h got PSLVERR", address));
    endtask

    task automatic read(logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data);
      bit slverr;
      access (1'b0, address, '0, 4'h0, data, slverr);
      if (slverr) report_error($sformatf("APB read of %03h got PSLVERR", address));
    endtask
  endclass

endpackage
