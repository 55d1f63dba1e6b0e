// =============================================================================
// flw_tb_plant_pkg.sv : media, writer and analog front-end models
// =============================================================================

package flw_tb_plant_pkg;

  import flw_pkg::*;
  import flw_tb_pkg::*;

  // ===========================================================================
  // Media
  // ===========================================================================

  localparam logic [15:0] SERVO_AM_PATTERN = 16'hE2B4;
  localparam int SERVO_LEAD_BITS = 8;

  // 0.5 dB above the SNR of the plant description at which the fixed-point C
  // model, read through its front end with the short timing-error path at
  // zone 7 and the reset settings, fails one sector in a hundred. That point
  // was 4.37 dB (make errate ERRATE_SETTINGS=reset) with the runner's read
  // gate one word late, and is 4.39 dB with the gate in place; the bench
  // still reads at the earlier value.
  localparam real OPERATING_SNR_DB = 4.87;
  // CTLE code of each zone, zone 0 first, from the sweep of the plant
  // description. Zones 1 to 6 have not been swept and keep the reset code.
  localparam logic [3:0] ZONE_CTLE[8] = '{4'd10, 4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd3};
  // Noise of the earlier read-back runs, which took the SNR on the transition
  localparam real HIGH_SNR_DB = 17.8;
  localparam int NOISE_LOBES = 8;
  localparam real PI = 3.141592653589793;

  // Servo bits of a wedge from the erased lead-in through the pad: preamble,
  // address mark, track and wedge numbers as Manchester pairs
  function automatic void servo_field_bits(logic [15:0] track, logic [7:0] wedge, ref bit servo[$]);
    logic [15:0] gray = track ^ (track >> 1);
    logic [7:0] wedge_gray = wedge ^ (wedge >> 1);

    servo.delete();
    for (int i = 0; i < SERVO_LEAD_BITS; i++) servo.push_back(1'b0);
    for (int i = 0; i < 64; i++) servo.push_back(PREAMBLE_PATTERN[3-i%4]);
    for (int i = 15; i >= 0; i--) servo.push_back(SERVO_AM_PATTERN[i]);
    for (int i = 15; i >= 0; i--) begin
      servo.push_back(gray[i]);
      servo.push_back(!gray[i]);
    end
    for (int i = 7; i >= 0; i--) begin
      servo.push_back(wedge_gray[i]);
      servo.push_back(!wedge_gray[i]);
    end
    for (int i = 0; i < 8; i++) servo.push_back(1'b0);
  endfunction

  // Main tap h(0) of the bit response, the signal of the SNR
  function automatic real main_tap(real pw50);
    return erf(1.6651092223153954 / pw50) / 2.0;
  endfunction

  class flw_tb_media;
    // Plant settings
    real    pw50                = 1.0;  // in bit periods
    real    snr_db              = 30.0;
    real    jitter_rms          = 0.0;  // in bit periods
    real    nlts                = 0.0;  // late shift of a transition right after another
    real    read_offset         = 0.0;  // f of the plant's Timing: samples (1 + f) B / 8 bits apart

    // Track: magnetization of every bit cell and the shift of a transition into it
    byte    magnetization [];
    real    shift         [];
    longint write_pointer;
    longint wedge_start   [$ ];
    longint wedge_length  [$ ];
    real    burst_begin   [$ ];
    real    burst_end     [$ ];
    real    burst_gain    [$ ];

    // Thermal-asperity pops
    real    ta_position   [$ ];
    real    ta_amplitude  [$ ];
    real    ta_decay      [$ ];

    // Read head
    bit     reading;
    real    read_position;
    real    read_step;
    real    noise_sigma;
    real    cell_noise    [longint];

    function new(longint track_bits);
      magnetization = new[track_bits];
      shift = new[track_bits];
      foreach (magnetization[i]) begin
        magnetization[i] = -1;
        shift[i] = 0.0;
      end
    endfunction

    // Writer
    function automatic void start_fragment(longint position);
      write_pointer = position;
    endfunction

    function automatic void write_bit(bit nrz, int code);
      longint k = write_pointer;
      byte a = nrz ? 8'sd1 : -8'sd1;

      if (k < 2 || k >= magnetization.size()) $fatal(1, "write outside the track at %0d", k);
      magnetization[k] = a;
      shift[k] = 0.0;
      if (a != magnetization[k-1]) begin
        shift[k] = jitter_rms * gaussian() - real'(code) / 32.0;
        if (magnetization[k-1] != magnetization[k-2]) shift[k] += nlts;
      end
      write_pointer++;
    endfunction

    // Servo wedge of the servo format, four servo bits per cycle in every zone
    function automatic void add_wedge(longint start, real bits_per_cycle, logic [15:0] track,
                                      logic [7:0] wedge, real offset);
      real servo_bit = bits_per_cycle / 4.0;  // in data bit periods
      real y = (offset < 0.0) ? offset + 0.5 : offset - 0.5;
      real amplitudes[4] = '{0.5 + offset, 0.5 - offset, 0.5 + y, 0.5 - y};
      bit servo[$];
      longint length;
      real burst_start;

      servo_field_bits(track, wedge, servo);

      // Bursts A to D
      burst_start = real'(start) + servo_bit * real'(servo.size());
      for (int burst = 0; burst < 4; burst++) begin
        burst_begin.push_back(burst_start + servo_bit * real'(40 * burst));
        burst_end.push_back(burst_start + servo_bit * real'(40 * burst + 40));
        burst_gain.push_back(amplitudes[burst]);
        for (int i = 0; i < 32; i++) servo.push_back(PREAMBLE_PATTERN[3-i%4]);
        for (int i = 0; i < 8; i++) servo.push_back(1'b0);
      end

      // One transition at most per cell, because a servo bit is at least one cell
      length = longint'($ceil(servo_bit * real'(servo.size())));
      for (longint k = start; k < start + length; k++) begin
        int index = int'($floor(real'(k - start) / servo_bit));
        if (index >= servo.size()) index = servo.size() - 1;
        magnetization[k] = servo[index] ? 8'sd1 : -8'sd1;
        shift[k] = real'(start) + servo_bit * real'(index) - real'(k);
      end
      wedge_start.push_back(start);
      wedge_length.push_back(length);
    endfunction

    function automatic void add_ta(real position, real amplitude, real decay_bits);
      ta_position.push_back(position);
      ta_amplitude.push_back(amplitude);
      ta_decay.push_back(decay_bits);
    endfunction

    // Noiseless readback at time t (in write bit periods)
    function automatic real signal(real t);
      int     window = int'($ceil(3.0 * pw50)) + 3;
      longint center = longint'($floor(t));
      longint low = center - window;
      longint high = center + window;
      real    scale = 1.6651092223153954 / pw50;  // 2 sqrt(ln 2) / PW50
      real    value;

      if (low < 1) low = 1;
      if (high >= magnetization.size()) high = magnetization.size() - 1;
      value = real'(magnetization[low-1]);
      for (longint k = low; k <= high; k++) begin
        if (magnetization[k] != magnetization[k-1]) begin
          real step = real'(magnetization[k] - magnetization[k-1]) / 2.0;
          value += step * (1.0 + erf(scale * (t - real'(k) - shift[k])));
        end
      end

      foreach (burst_begin[i]) begin
        if (t >= burst_begin[i] && t < burst_end[i]) value *= burst_gain[i];
      end

      foreach (ta_position[i]) begin
        if (t >= ta_position[i])
          value += ta_amplitude[i] * $exp(-(t - ta_position[i]) / ta_decay[i]);
      end
      return value;
    endfunction

    // Read head at a random phase before a track position
    function automatic void start_read(real position, real bits_per_cycle);
      real samples_per_bit = real'(LANES) / bits_per_cycle;

      read_step = (1.0 + read_offset) / samples_per_bit;
      read_position = position + read_step * uniform();
      noise_sigma = main_tap(pw50) * $pow(10.0, -snr_db / 20.0);
      cell_noise.delete();
      reading = 1'b1;
    endfunction

    // Noise band-limited to half the bit rate: one Gaussian value per bit
    // period, interpolated with an eight-lobe Lanczos kernel
    function automatic real noise(real t);
      longint center = longint'($floor(t));
      real    sum = 0.0;

      for (longint j = center - NOISE_LOBES + 1; j <= center + NOISE_LOBES; j++) begin
        real x = t - real'(j);
        real kernel = 1.0;
        if (!cell_noise.exists(j)) cell_noise[j] = noise_sigma * gaussian();
        if (x != 0.0) begin
          kernel = $sin(PI * x) * $sin(PI * x / NOISE_LOBES)
                 / (PI * x * PI * x / NOISE_LOBES);
        end
        sum += cell_noise[j] * kernel;
      end
      return sum;
    endfunction

    function automatic real next_sample();
      real value = signal(read_position) + noise(read_position);
      read_position += read_step;
      return value;
    endfunction
  endclass

  // ===========================================================================
  // Writer: write-bus ready pattern and capture of every write-gate window
  // ===========================================================================

  typedef enum int {
    READY_ZONE,    // exactly bits_per_cycle / 8 of cycles
    READY_RANDOM,  // same share on average, random
    READY_ALWAYS
  } ready_mode_e;

  class flw_tb_capture;
    logic [TAG_W-1:0] tag;
    logic cont;
    int len;
    longint rise_cycle;
    longint fall_cycle;
    bit open;
    bit after_reset;  // gate was high when reset was released
    bits_t bits;
    int codes[$];
    longint first_cycle;
    longint last_cycle;
    longint gap_cycles[$];  // valid low while a transfer was expected
  endclass

  class flw_tb_writer;
    virtual flw_tb_if vif;
    flw_tb_media      media;
    ready_mode_e      mode                        = READY_ZONE;
    int               rate_x7                     = zone_rate_x7(0);
    int               accumulator;
    longint           cycle;
    flw_tb_capture    captures               [$];
    flw_tb_capture    current;
    longint           pending_position;
    int               transfers_without_gate;

    function new(virtual flw_tb_if vif, flw_tb_media media);
      this.vif   = vif;
      this.media = media;
    endfunction

    function automatic void set_rate(int zone, ready_mode_e mode);
      this.rate_x7 = zone_rate_x7(zone);
      this.mode = mode;
    endfunction

    function automatic bit next_ready();
      case (mode)
        READY_ALWAYS: return 1'b1;
        READY_RANDOM: return ($urandom_range(55) < rate_x7);
        default: begin
          accumulator += rate_x7;
          if (accumulator >= 56) begin
            accumulator -= 56;
            return 1'b1;
          end
          return 1'b0;
        end
      endcase
    endfunction

    task automatic run();
      logic gate_seen = 1'b0;
      logic rst_seen = 1'b0;

      vif.wb_ready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        cycle++;

        // Gate windows
        if (vif.write_gate && !gate_seen) begin
          current = new();
          current.tag = vif.frag_tag;
          current.cont = vif.frag_cont;
          current.len = int'(vif.frag_len);
          current.rise_cycle = cycle;
          current.open = 1'b1;
          current.first_cycle = -1;
          captures.push_back(current);
          media.start_fragment(pending_position);
        end
        // A gate high at reset release opens a window that must stay empty
        if (vif.rst_n && !rst_seen && vif.write_gate && gate_seen) begin
          if (current != null) current.open = 1'b0;
          current = new();
          current.after_reset = 1'b1;
          current.rise_cycle = cycle;
          current.open = 1'b1;
          current.first_cycle = -1;
          captures.push_back(current);
        end

        // Transfers
        if (vif.wb_valid && vif.wb_ready) begin
          if (current == null || !current.open) begin
            transfers_without_gate++;
          end else begin
            if (current.first_cycle < 0) current.first_cycle = cycle;
            current.last_cycle = cycle;
            for (int lane = 0; lane < LANES; lane++) begin
              current.bits.push_back(vif.wb_nrz[lane]);
              current.codes.push_back(int'(vif.wb_precomp[lane]));
              media.write_bit(vif.wb_nrz[lane], int'(vif.wb_precomp[lane]));
            end
          end
        end else if (vif.wb_ready && current != null && current.open
                     && current.first_cycle >= 0) begin
          current.gap_cycles.push_back(cycle);
        end

        // A transfer at the edge that sees the gate fall still belongs to the window
        if (!vif.write_gate && gate_seen && current != null) begin
          current.open = 1'b0;
          current.fall_cycle = cycle;
        end

        gate_seen = vif.write_gate;
        rst_seen  = vif.rst_n;
        vif.wb_ready <= next_ready();
      end
    endtask
  endclass

  // ===========================================================================
  // Analog front end
  // ===========================================================================

  class flw_tb_afe;
    virtual flw_tb_if vif;
    flw_tb_media      media;
    real              gain_db          = -12.0;
    real              vga_db_at_zero   = -12.0;
    real              vga_db_per_code  = 24.0 / 256.0;
    real              previous;
    real              adc_lsb_per_unit = 16.0;
    int               clipped;

    function new(virtual flw_tb_if vif, flw_tb_media media);
      this.vif   = vif;
      this.media = media;
    endfunction

    function automatic logic [ADC_W-1:0] convert(real value);
      real    scaled = value * adc_lsb_per_unit;
      longint code = longint'($floor(scaled + 0.5));
      if (code > 31) begin
        code = 31;
        clipped++;
      end else if (code < -32) begin
        code = -32;
        clipped++;
      end
      return ADC_W'(code);
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.clk);

        // VGA settles in dB toward the code's gain
        if (!$isunknown(vif.vga_code)) begin
          real target = vga_db_at_zero + real'(vif.vga_code) * vga_db_per_code;
          gain_db += (target - gain_db) / 16.0;
        end

        for (int lane = 0; lane < LANES; lane++) begin
          real input_value = 0.0;
          real gain = $pow(10.0, gain_db / 20.0);
          real boost = $isunknown(vif.ctle_code) ? 0.0 : real'(vif.ctle_code) / 16.0;
          real amplified;
          real output_value;

          if (media.reading) input_value = media.next_sample();
          amplified = gain * input_value;
          output_value = amplified + boost * (amplified - previous);
          previous = amplified;
          vif.adc_data[lane] <= convert(output_value);
        end
      end
    endtask
  endclass

endpackage
