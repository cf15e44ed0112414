package btm_tb_pkg;

  import btm_pkg::*;

  localparam real ClockHz = 409.6e6;
  localparam real CycleSeconds = 1.0 / 409.6e6;
  localparam real ModulatorHz = 1.024e6;
  localparam real Pi = 3.14159265358979323846;

  // record flags and channel status bits
  localparam int unsigned FlagGap = 0;
  localparam int unsigned FlagSettling = 1;
  localparam int unsigned FlagEpoch = 2;
  localparam int unsigned FlagLocked = 3;
  localparam int unsigned FlagHoldover = 4;
  localparam int unsigned FlagSlewing = 5;
  localparam int unsigned FlagStep = 6;
  localparam int unsigned FlagInvalid = 7;

  localparam int unsigned StatusClip = 0;
  localparam int unsigned StatusUnstable = 1;
  localparam int unsigned StatusTest = 2;
  localparam int unsigned StatusInvalid = 3;
  localparam int unsigned StatusSourceLsb = 4;
  localparam int unsigned StatusPairSettling = 6;

  function automatic real output_interval_s(input int unsigned rate);
    return 0.25e-3 * real'(1 << rate);
  endfunction

  // xorshift64* so that every component draws from its own sequence
  class btm_rng;
    longint unsigned state;
    bit have_spare;
    real spare;

    function new(input longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
      have_spare = 0;
      void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function real uniform();
      longint unsigned bits;
      bits = next() >> 11;
      return real'(bits) / 9007199254740992.0;
    endfunction

    function int unsigned below(input int unsigned limit);
      longint unsigned bits;
      if (limit == 0) return 0;
      bits = next() >> 32;
      return int'(bits % longint'(limit));
    endfunction

    function real gauss();
      real u1, u2, radius;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      u1 = uniform();
      u2 = uniform();
      if (u1 < 1e-300) u1 = 1e-300;
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(2.0 * Pi * u2);
      have_spare = 1;
      return radius * $cos(2.0 * Pi * u2);
    endfunction
  endclass

  // station oscillator: local seconds against gps seconds, clk counts local time
  class btm_oscillator;
    real offset_ppm;
    real drift_ppm_per_s;
    real gps_at_zero;
    real hit_gps;
    real hit_s;

    function new(input real offset_ppm = 0.0, input real drift_ppm_per_s = 0.0,
                 input real gps_at_zero = 0.0);
      this.offset_ppm = offset_ppm;
      this.drift_ppm_per_s = drift_ppm_per_s;
      this.gps_at_zero = gps_at_zero;
      hit_gps = 1e30;
      hit_s = 0.0;
    endfunction

    function real local_of_gps(input real gps);
      real elapsed;
      elapsed = gps - gps_at_zero;
      return elapsed * (1.0 + 1e-6 * offset_ppm) + 0.5e-6 * drift_ppm_per_s * elapsed * elapsed +
          ((gps >= hit_gps) ? hit_s : 0.0);
    endfunction

    // a phase hit moves local time by hit_s from gps instant hit_gps on, as a holdover would leave it
    function void phase_hit(input real at_gps, input real step_s);
      hit_gps = at_gps;
      hit_s   = step_s;
    endfunction

    function real gps_of_local(input real local_s);
      real before_hit;
      if (hit_s != 0.0) begin
        before_hit = smooth_gps_of_local(local_s);
        if (before_hit < hit_gps) return before_hit;
        before_hit = smooth_gps_of_local(local_s - hit_s);
        return (before_hit < hit_gps) ? hit_gps : before_hit;
      end
      return smooth_gps_of_local(local_s);
    endfunction

    function real smooth_gps_of_local(input real local_s);
      real elapsed, residual, slope;
      elapsed = local_s / (1.0 + 1e-6 * offset_ppm);
      for (int i = 0; i < 3; i++) begin
        residual = elapsed * (1.0 + 1e-6 * offset_ppm) +
            0.5e-6 * drift_ppm_per_s * elapsed * elapsed - local_s;
        slope = 1.0 + 1e-6 * offset_ppm + 1e-6 * drift_ppm_per_s * elapsed;
        elapsed = elapsed - residual / slope;
      end
      return gps_at_zero + elapsed;
    endfunction

    function real gps_of_cycle(input real cycle);
      return gps_of_local(cycle * CycleSeconds);
    endfunction
  endclass

  // sum of tones in full-scale units, evaluated at gps time
  class btm_tones;
    real amplitude[$];
    real frequency[$];
    real phase[$];

    function void add(input real amplitude, input real frequency, input real phase = 0.0);
      this.amplitude.push_back(amplitude);
      this.frequency.push_back(frequency);
      this.phase.push_back(phase);
    endfunction

    // band-limited noise: tones of equal amplitude, evenly spread in frequency with random phases
    function void add_noise(input real rms, input int unsigned count, input real low_hz,
                            input real high_hz, input btm_rng rng);
      real amplitude, spacing;
      amplitude = rms * $sqrt(2.0 / real'(count));
      spacing = (high_hz - low_hz) / real'(count - 1);
      for (int k = 0; k < count; k++)
        add(amplitude, low_hz + spacing * (real'(k) + 0.5 * (rng.uniform() - 0.5)),
            2.0 * Pi * rng.uniform());
    endfunction

    function real value(input real gps);
      real sum, cycles;
      sum = 0.0;
      foreach (amplitude[i]) begin
        cycles = frequency[i] * gps;
        cycles = cycles - $floor(cycles);
        sum = sum + amplitude[i] * $sin(2.0 * Pi * cycles + phase[i]);
      end
      return sum;
    endfunction
  endclass

  typedef enum int {
    ModNormal,
    ModStuck,
    ModOscillate
  } mod_mode_e;

  // fourth-order single-bit modulator in error-feedback form. the noise transfer function has
  // four zeros at dc and butterworth poles placed for a peak gain of 1.5, and the signal transfer
  // function is exactly one, so bit n is the input at the instant of clock edge n. stable up to
  // about 0.6 of full scale.
  class btm_modulator;
    static
    real
    Den[5] = '{
        1.0,
        -3.1943643157760087,
        3.892021387732839,
        -2.1358363653772914,
        0.44444459778053375
    };
    static real Num[5] = '{1.0, -4.0, 6.0, -4.0, 1.0};

    real gain;
    real offset;
    real delay_s;
    mod_mode_e mode;
    bit stuck_value;
    int unsigned oscillate_run;
    btm_tones tones;

    real error_history[4];
    real filter_history[4];
    bit last_bit;
    int unsigned run_count;
    bit reset_toggle;

    function new();
      gain = 1.0;
      offset = 0.0;
      delay_s = 0.0;
      mode = ModNormal;
      stuck_value = 1'b1;
      oscillate_run = 300;
      tones = new();
      clear();
    endfunction

    function void clear();
      foreach (error_history[i]) begin
        error_history[i]  = 0.0;
        filter_history[i] = 0.0;
      end
      last_bit = 0;
      run_count = 0;
      reset_toggle = 0;
    endfunction

    function real input_at(input real gps);
      return gain * tones.value(gps - delay_s) + offset;
    endfunction

    // the modulator output while its reset is asserted toggles around zero
    function bit reset_bit();
      reset_toggle = !reset_toggle;
      clear_state();
      return reset_toggle;
    endfunction

    function void clear_state();
      foreach (error_history[i]) begin
        error_history[i]  = 0.0;
        filter_history[i] = 0.0;
      end
      run_count = 0;
    endfunction

    function bit step(input real gps);
      real feedback, level, quantized, error;
      bit out_bit;
      case (mode)
        ModStuck: out_bit = stuck_value;
        ModOscillate: begin
          run_count++;
          if (run_count >= oscillate_run) begin
            run_count = 0;
            last_bit  = !last_bit;
          end
          out_bit = last_bit;
        end
        default: begin
          feedback = 0.0;
          for (int k = 1; k <= 4; k++) begin
            feedback = feedback + (Num[k] - Den[k]) * error_history[k-1] -
                Den[k] * filter_history[k-1];
          end
          level = input_at(gps) + feedback;
          out_bit = (level >= 0.0);
          quantized = out_bit ? 1.0 : -1.0;
          error = quantized - level;
          for (int k = 3; k > 0; k--) begin
            error_history[k]  = error_history[k-1];
            filter_history[k] = filter_history[k-1];
          end
          error_history[0]  = error;
          filter_history[0] = feedback;
        end
      endcase
      last_bit = out_bit;
      return out_bit;
    endfunction
  endclass

  // gps timepulse: true pulses at multiples of the period, with jitter, dropouts and glitches
  class btm_timepulse;
    real period_s;
    real jitter_rms_s;
    real width_s;
    real glitch_width_s;
    int dropout[int];
    real glitch_after_s[int];
    btm_oscillator oscillator;
    btm_rng rng;

    function new(input btm_oscillator oscillator, input longint unsigned seed);
      this.oscillator = oscillator;
      rng = new(seed);
      period_s = 1e-3;
      jitter_rms_s = 0.0;
      width_s = 10e-6;
      glitch_width_s = 1e-6;
    endfunction

    function real gps_of_pulse(input int pulse);
      return real'(pulse) * period_s;
    endfunction

    // local time of pulse k as the receiver would emit it
    function real local_of_pulse(input int pulse);
      real jitter;
      jitter = (jitter_rms_s > 0.0) ? jitter_rms_s * rng.gauss() : 0.0;
      return oscillator.local_of_gps(gps_of_pulse(pulse) + jitter);
    endfunction

    function int first_pulse_after(input real local_s);
      real gps;
      gps = oscillator.gps_of_local(local_s);
      return int'($floor(gps / period_s)) + 1;
    endfunction
  endclass

  // coefficient load checksum: ieee 802.3 crc-32 over the 32-bit words, least significant byte first
  function automatic logic [31:0] crc32_word(input logic [31:0] crc, input logic [31:0] word);
    logic [31:0] value;
    value = crc;
    for (int i = 0; i < 32; i++) begin
      if (value[0] ^ word[i]) value = (value >> 1) ^ 32'hedb8_8320;
      else value = value >> 1;
    end
    return value;
  endfunction

  function automatic logic [31:0] crc32_words(input logic [31:0] words[$]);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    foreach (words[i]) crc = crc32_word(crc, words[i]);
    return ~crc;
  endfunction

  class btm_record;
    int unsigned channels;
    bit [7:0] format;
    bit [7:0] channel_count;
    bit [2:0] rate;
    bit generation;
    bit [11:0] reserved;
    bit [15:0] gap_count;
    bit [15:0] flags;
    bit [31:0] label;
    bit [31:0] index;
    bit [7:0] status[];
    int sample[];
    longint unsigned end_cycle;
    int unsigned serial;

    function string describe();
      return $sformatf(
          "record %0d (label %0d index %0d flags %04h gap %0d gen %0d rate %0d)",
          serial,
          label,
          index,
          flags,
          gap_count,
          generation,
          rate
      );
    endfunction
  endclass

  // beats of one record to fields, returns an empty string when the layout is legal
  function automatic string parse_record(input bit [63:0] data[$], input bit [7:0] keep[$],
                                         input int unsigned channels, input btm_record record);
    int unsigned status_beats, sample_beats, beat;
    string problem;
    status_beats = (channels + 7) / 8;
    sample_beats = (channels + 1) / 2;
    problem = "";
    if (data.size() != HeaderBeats + status_beats + sample_beats)
      return $sformatf(
          "record has %0d beats, expected %0d",
          data.size(),
          HeaderBeats + status_beats + sample_beats
      );
    record.channels = channels;
    record.format = data[0][63:56];
    record.channel_count = data[0][55:48];
    record.rate = data[0][47:45];
    record.generation = data[0][44];
    record.reserved = data[0][43:32];
    record.gap_count = data[0][31:16];
    record.flags = data[0][15:0];
    record.label = data[1][63:32];
    record.index = data[1][31:0];
    record.status = new[channels];
    record.sample = new[channels];
    for (int c = 0; c < 8 * status_beats; c++) begin
      bit [7:0] value;
      value = data[HeaderBeats+c/8][8*(c%8)+:8];
      if (c < channels) record.status[c] = value;
      else if (value != 0)
        problem = $sformatf("status byte of absent channel %0d is %02h", c, value);
    end
    for (int c = 0; c < channels; c++) begin
      bit [31:0] word;
      word = data[HeaderBeats+status_beats+c/2][32*(c%2)+:32];
      if (word[31:24] != {8{word[23]}})
        problem = $sformatf("sample of channel %0d is not sign extended: %08h", c, word);
      record.sample[c] = int'(word);
    end
    for (beat = 0; beat < data.size(); beat++) begin
      bit [7:0] expected_keep;
      expected_keep = 8'hff;
      if (beat == data.size() - 1 && (channels % 2) == 1) expected_keep = 8'h0f;
      if (keep[beat] != expected_keep)
        problem = $sformatf("beat %0d tkeep %02h, expected %02h", beat, keep[beat], expected_keep);
    end
    if (record.format != RecordFormat) problem = $sformatf("format %02h", record.format);
    if (record.channel_count != channels[7:0])
      problem = $sformatf("channel count %0d, expected %0d", record.channel_count, channels);
    if (record.reserved != 0) problem = $sformatf("reserved header bits %03h", record.reserved);
    if (record.flags[15:8] != 0) problem = $sformatf("undefined record flags %04h", record.flags);
    return problem;
  endfunction

  // receives every parsed record
  virtual class btm_record_handler;
    pure virtual function void take(input btm_record record);
  endclass

  class btm_apb_host;
    virtual btm_apb_if vif;
    int unsigned errors;
    bit verbose;
    bit busy;

    function new(input virtual btm_apb_if vif);
      this.vif = vif;
      errors   = 0;
      verbose  = 0;
      busy     = 0;
    endfunction

    task idle();
      busy = 0;
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endtask

    // setup phase at the next falling edge, access phase one cycle later
    task transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                  output bit [31:0] rdata, output bit slverr, input int unsigned timeout = 64);
      int unsigned waited;
      while (busy) @(posedge vif.clk);
      busy = 1;
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? 4'hf : 4'h0;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
        if (waited > timeout) $fatal(1, "apb: no pready within %0d cycles at %03h", timeout, addr);
      end while (!vif.pready);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      @(negedge vif.clk);
      vif.psel = 0;
      vif.penable = 0;
      busy = 0;
      if (verbose)
        $display(
            "apb %s %03h %08h%s",
            write ? "write" : "read ",
            addr,
            write ? wdata : rdata,
            slverr ? " pslverr" : ""
        );
    endtask

    // a write and then a read with no idle cycle between them, the write with its own strobes
    task write_read(input bit [11:0] write_addr, input bit [31:0] wdata, input bit [3:0] strobes,
                    input bit [11:0] read_addr, output bit [31:0] rdata, output bit write_error,
                    output bit read_error, input int unsigned timeout = 64);
      while (busy) @(posedge vif.clk);
      busy = 1;
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = 1;
      vif.paddr = write_addr;
      vif.pwdata = wdata;
      vif.pstrb = strobes;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1;
      wait_ready(write_addr, timeout);
      write_error = vif.pslverr;

      @(negedge vif.clk);
      vif.penable = 0;
      vif.pwrite  = 0;
      vif.paddr   = read_addr;
      vif.pwdata  = 32'h0;
      vif.pstrb   = 4'h0;
      @(negedge vif.clk);
      vif.penable = 1;
      wait_ready(read_addr, timeout);
      rdata = vif.prdata;
      read_error = vif.pslverr;
      @(negedge vif.clk);
      vif.psel = 0;
      vif.penable = 0;
      busy = 0;
    endtask

    // two writes with no idle cycle between them: the second's setup cycle follows the first's last
    // access cycle
    task write_pair(input bit [11:0] first_addr, input bit [31:0] first_data,
                    input bit [11:0] second_addr, input bit [31:0] second_data,
                    input int unsigned timeout = 64);
      bit first_error, second_error;
      while (busy) @(posedge vif.clk);
      busy = 1;
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = 1;
      vif.paddr = first_addr;
      vif.pwdata = first_data;
      vif.pstrb = 4'hf;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1;
      wait_ready(first_addr, timeout);
      first_error = vif.pslverr;

      @(negedge vif.clk);
      vif.penable = 0;
      vif.paddr   = second_addr;
      vif.pwdata  = second_data;
      @(negedge vif.clk);
      vif.penable = 1;
      wait_ready(second_addr, timeout);
      second_error = vif.pslverr;
      @(negedge vif.clk);
      vif.psel = 0;
      vif.penable = 0;
      busy = 0;
      if (first_error || second_error) begin
        errors++;
        $display("ERROR apb writes %03h = %08h and %03h = %08h back to back: pslverr %0d and %0d",
                 first_addr, first_data, second_addr, second_data, first_error, second_error);
      end
    endtask

    task wait_ready(input bit [11:0] addr, input int unsigned timeout);
      int unsigned waited;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
        if (waited > timeout) $fatal(1, "apb: no pready within %0d cycles at %03h", timeout, addr);
      end while (!vif.pready);
    endtask

    task write(input bit [11:0] addr, input bit [31:0] data, input bit expect_error = 0);
      bit [31:0] unused;
      bit slverr;
      transfer(1, addr, data, unused, slverr);
      if (slverr != expect_error) begin
        errors++;
        $display("ERROR apb write %03h = %08h: pslverr %0d, expected %0d", addr, data, slverr,
                 expect_error);
      end
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data, input bit expect_error = 0);
      bit slverr;
      transfer(0, addr, 32'h0, data, slverr);
      if (slverr != expect_error) begin
        errors++;
        $display("ERROR apb read %03h: pslverr %0d, expected %0d", addr, slverr, expect_error);
      end
    endtask

    task check(input bit [11:0] addr, input bit [31:0] expected, input bit [31:0] mask = '1);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) != (expected & mask)) begin
        errors++;
        $display("ERROR apb read %03h = %08h, expected %08h (mask %08h)", addr, data, expected,
                 mask);
      end
    endtask
  endclass

  // axi4-stream sink with backpressure, record assembly and protocol checks
  class btm_axis_sink;
    virtual btm_axis_if vif;
    btm_record_handler handler;
    btm_rng rng;
    int unsigned channels;
    real ready_probability;
    longint unsigned stall_from;
    longint unsigned stall_until;
    int unsigned hold_cycles;
    int unsigned hold_valid;
    bit hold_done;
    longint unsigned cycle;
    longint unsigned beats_total;
    int unsigned records;
    int unsigned errors;
    bit enabled;
    bit back_to_back;
    bit [63:0] data[$];
    bit [7:0] keep[$];
    bit held_valid;
    bit [63:0] held_data;
    bit [7:0] held_keep;
    bit held_last;

    function new(input virtual btm_axis_if vif, input int unsigned channels,
                 input longint unsigned seed);
      this.vif = vif;
      this.channels = channels;
      rng = new(seed);
      ready_probability = 1.0;
      stall_from = 0;
      stall_until = 0;
      hold_cycles = 0;
      hold_valid = 0;
      hold_done = 0;
      cycle = 0;
      beats_total = 0;
      records = 0;
      errors = 0;
      enabled = 1;
      back_to_back = 1;
      held_valid = 0;
    endfunction

    function void error(input string text);
      errors++;
      $display("ERROR axis at cycle %0d: %s", cycle, text);
    endfunction

    function void drop_partial();
      data.delete();
      keep.delete();
      held_valid = 0;
    endfunction

    // tready for the next edge. with hold_cycles set, tready stays low from the start until tvalid
    // has been high for that many cycles, because a master must not wait for tready
    function bit next_ready();
      if (!enabled) return 0;
      if (hold_cycles != 0 && !hold_done) begin
        if (hold_valid < hold_cycles) return 0;
        hold_done = 1;
        $display("axis: tvalid high for %0d cycles with tready low, tready released at cycle %0d",
                 hold_valid, cycle);
      end
      if (cycle >= stall_from && cycle < stall_until) return 0;
      return (ready_probability >= 1.0) || (rng.uniform() < ready_probability);
    endfunction

    // called at every rising edge with the values of the cycle before it
    function void sample_edge();
      btm_record record;
      string problem;
      cycle++;
      if (hold_cycles != 0 && !hold_done && vif.tvalid) hold_valid++;
      if (held_valid) begin
        if (!vif.tvalid) error("tvalid dropped before the handshake");
        else if (vif.tdata != held_data || vif.tkeep != held_keep || vif.tlast != held_last)
          error("payload changed while tvalid was high and tready low");
      end
      if (back_to_back && data.size() > 0 && !vif.tvalid)
        error("tvalid low between the beats of a record");
      held_valid = vif.tvalid && !vif.tready;
      held_data  = vif.tdata;
      held_keep  = vif.tkeep;
      held_last  = vif.tlast;
      if (!(vif.tvalid && vif.tready)) return;
      beats_total++;
      data.push_back(vif.tdata);
      keep.push_back(vif.tkeep);
      if (data.size() > record_beats(channels) + 1) begin
        error($sformatf("no tlast after %0d beats", data.size()));
        drop_partial();
        return;
      end
      if (!vif.tlast) return;
      record = new();
      record.end_cycle = cycle;
      record.serial = records;
      records++;
      problem = parse_record(data, keep, channels, record);
      if (problem != "") error($sformatf("record %0d: %s", record.serial, problem));
      data.delete();
      keep.delete();
      if (handler != null && problem == "") handler.take(record);
    endfunction
  endclass

  // an extra per-record check (the transaction-level model, for one), empty string when it agrees
  virtual class btm_record_checker;
    pure virtual function string check(input btm_record record);
  endclass

  // configuration expected from an epoch on
  class btm_epoch;
    bit generation;
    int unsigned rate;
    int unsigned period_ms;
    int unsigned records_per_pulse;
    bit [31:0] label;
    int settling_records;
    int unsigned tone_start;

    function new(input bit generation, input int unsigned rate, input int unsigned period_ms,
                 input bit [31:0] label, input int settling_records = -1,
                 input int unsigned tone_start = 146);
      this.generation = generation;
      this.rate = rate;
      this.period_ms = period_ms;
      this.records_per_pulse = btm_pkg::records_per_pulse(period_ms, rate);
      this.label = label;
      this.settling_records = settling_records;
      this.tone_start = tone_start;
    endfunction
  endclass

  // invariants on every record: tags contiguous from the epoch, n records per pulse label, gaps
  // counted, epoch and settling flags, and no sample lost or repeated (a pure tone must satisfy its
  // own two-term recurrence across every gap-free run)
  class btm_scoreboard extends btm_record_handler;
    int unsigned channels;
    btm_epoch pending[$];
    btm_epoch active;
    btm_record_checker checkers[$];
    bit [31:0] next_label;
    bit [31:0] next_index;
    bit settled;
    int unsigned settling_count;
    int unsigned records;
    int unsigned settled_records;
    int unsigned generation_records;
    int unsigned gap_records;
    int unsigned gap_flags;
    int unsigned epochs;
    int unsigned errors;
    int unsigned max_errors_shown;
    int unsigned tone_checked;
    longint unsigned last_record_cycle;
    real tone_frequency[];
    real tone_amplitude[];
    real tone_tolerance;
    real tone_history[][2];
    int unsigned tone_run[];
    real worst_tone_residual;
    int unsigned expected_status_mask;
    bit [7:0] expected_status[];
    bit [15:0] flag_mask;
    bit [15:0] expected_flags;
    bit [15:0] last_flags;
    // first record of each generation, with the records of the generation before it that were
    // lost after the last one seen, counted to the end of the interval before the new epoch
    btm_record first_records[$];
    longint lost_before_first[$];

    function new(input int unsigned channels);
      this.channels = channels;
      tone_frequency = new[channels];
      tone_amplitude = new[channels];
      tone_history = new[channels];
      tone_run = new[channels];
      expected_status = new[channels];
      foreach (tone_frequency[c]) begin
        tone_frequency[c] = 0.0;
        tone_amplitude[c] = 0.0;
        tone_run[c] = 0;
        expected_status[c] = 8'h00;
      end
      tone_tolerance = 1e-4;
      worst_tone_residual = 0.0;
      expected_status_mask = 0;
      flag_mask = 0;
      expected_flags = 0;
      max_errors_shown = 20;
      records = 0;
      errors = 0;
      epochs = 0;
      gap_records = 0;
      gap_flags = 0;
      tone_checked = 0;
      settled_records = 0;
    endfunction

    function void error(input btm_record record, input string text);
      errors++;
      if (errors <= max_errors_shown) $display("ERROR %s: %s", record.describe(), text);
      if (errors == max_errors_shown) $display("further scoreboard errors are counted only");
    endfunction

    // called by the test when it arms an apply
    function void expect_epoch(input btm_epoch epoch);
      pending.push_back(epoch);
    endfunction

    function void break_runs();
      foreach (tone_run[c]) tone_run[c] = 0;
    endfunction

    function void advance(input int unsigned count);
      for (int unsigned i = 0; i < count; i++) begin
        next_index++;
        if (next_index == active.records_per_pulse) begin
          next_index = 0;
          next_label++;
        end
      end
    endfunction

    virtual function void take(input btm_record record);
      string problem;
      bit gap;
      records++;
      last_record_cycle = record.end_cycle;
      last_flags = record.flags;
      gap = record.flags[FlagGap];
      if (gap != (record.gap_count != 0)) error(record, "gap flag and gap count disagree");
      if (gap) begin
        gap_flags++;
        gap_records += record.gap_count;
        break_runs();
      end

      // a new generation starts at its epoch record unless that record was dropped
      // a stop and a restart with no record between them bring the same generation bit back
      if (active == null || record.generation != active.generation ||
          (pending.size() > 0 && record.flags[FlagEpoch])) begin
        if (pending.size() == 0) begin
          error(record, "record of a generation that no apply started");
          return;
        end
        if (active == null || next_label > pending[0].label) lost_before_first.push_back(-1);
        else
          lost_before_first.push_back(
              longint'(pending[0].label - next_label) * active.records_per_pulse - next_index);
        first_records.push_back(record);
        active = pending.pop_front();
        epochs++;
        generation_records = 0;
        settled = 0;
        settling_count = 0;
        break_runs();
        if (record.generation != active.generation)
          error(record, $sformatf(
                "generation %0d, expected %0d", record.generation, active.generation));
        next_label = active.label;
        next_index = 0;
        if (gap && record.index != 0) begin
          if (record.index > record.gap_count)
            error(record, "first record of a generation skips more indices than the gap count");
          advance(record.index);
        end
      end else if (gap) begin
        advance(record.gap_count);
      end
      generation_records++;

      if (record.label != next_label || record.index != next_index)
        error(record, $sformatf(
              "tag %0d/%0d, expected %0d/%0d", record.label, record.index, next_label, next_index));
      next_label = record.label;
      next_index = record.index;
      advance(1);
      if (record.index >= active.records_per_pulse)
        error(record, $sformatf("index beyond %0d records per pulse", active.records_per_pulse));
      if (record.rate != active.rate)
        error(record, $sformatf("rate %0d, expected %0d", record.rate, active.rate));
      if (record.flags[FlagEpoch] != (record.index == 0 && generation_records == 1 &&
                                      record.label == active.label))
        error(record, "epoch flag");

      // settling is one run of records at the start of a generation
      if (record.flags[FlagSettling]) begin
        if (settled) error(record, "settling flag after the chain had settled");
        settling_count++;
      end else if (!settled) begin
        settled = 1;
        if (active.settling_records >= 0 && settling_count != active.settling_records)
          error(record, $sformatf(
                "%0d settling records, expected %0d", settling_count, active.settling_records));
      end
      if ((record.flags & flag_mask) != (expected_flags & flag_mask))
        error(record, $sformatf(
              "flags %04h, expected %04h under mask %04h", record.flags, expected_flags, flag_mask
              ));

      foreach (record.status[c]) begin
        if (record.status[c][7]) error(record, $sformatf("channel %0d status bit 7", c));
        if ((record.status[c] & expected_status_mask) != (expected_status[c] & expected_status_mask))
          error(record, $sformatf(
                "channel %0d status %02h, expected %02h under mask %02h",
                c,
                record.status[c],
                expected_status[c],
                expected_status_mask
                ));
      end

      if (!record.flags[FlagSettling]) settled_records++;
      if (record.flags[FlagSettling] || record.flags[FlagInvalid] || record.flags[FlagStep])
        break_runs();
      else if (record.index + (record.label - active.label) * active.records_per_pulse >=
               active.tone_start)
        check_tones(record);
      else break_runs();

      foreach (checkers[i]) begin
        problem = checkers[i].check(record);
        if (problem != "") error(record, problem);
      end
    endfunction

    function void check_tones(input btm_record record);
      real coefficient, value, residual;
      foreach (tone_frequency[c]) begin
        if (tone_frequency[c] <= 0.0) continue;
        value = real'(record.sample[c]);
        if (tone_run[c] >= 2) begin
          coefficient = 2.0 * $cos(2.0 * Pi * tone_frequency[c] * output_interval_s(active.rate));
          residual = value - coefficient * tone_history[c][0] + tone_history[c][1];
          if (residual < 0) residual = -residual;
          residual = residual / (tone_amplitude[c] * 8388608.0);
          if (residual > worst_tone_residual) worst_tone_residual = residual;
          tone_checked++;
          if (residual > tone_tolerance)
            error(record, $sformatf(
                  "channel %0d breaks its tone by %e of the amplitude", c, residual));
        end
        tone_history[c][1] = tone_history[c][0];
        tone_history[c][0] = value;
        tone_run[c]++;
      end
    endfunction

    function void report();
      $display(
          "scoreboard: %0d records, %0d settled, %0d epochs, %0d gaps (%0d records), %0d tone checks, worst tone residual %e, %0d errors",
          records, settled_records, epochs, gap_flags, gap_records, tone_checked,
          worst_tone_residual, errors);
    endfunction
  endclass


  // tone phase against the true grid instants: each block of records gets a least-squares fit of
  // a sin + b cos at the known frequency, and its phase turns into a time error
  class btm_timing_meter;
    real frequency;
    int unsigned block;
    real times[$];
    real values[$];
    real errors_s[$];
    real amplitudes[$];
    real block_start[$];
    real reference_phase;
    bit have_reference;
    // grid error of each record as the fit sees it, and the split of each block's error into the
    // grid's part and the chain's part (the rest)
    real grid_values[$];
    real grid_s[$];
    real chain_s[$];
    real traced_errors_s[$];
    int unsigned untraced_blocks;

    function new(input real frequency, input int unsigned block);
      this.frequency = frequency;
      this.block = block;
      reference_phase = 0.0;
      have_reference = 0;
      untraced_blocks = 0;
    endfunction

    function void clear_block();
      times.delete();
      values.delete();
      grid_values.delete();
    endfunction

    // value in full-scale units at the record's true instant
    function void add(input real gps, input real value);
      times.push_back(gps);
      values.push_back(value);
      if (times.size() == block) fit();
    endfunction

    // the same with the record's traced grid error in seconds
    function void add_traced(input real gps, input real value, input real grid_error_s);
      grid_values.push_back(grid_error_s);
      add(gps, value);
    endfunction

    // the tone is sin(2 pi f t + phase), so a time error d makes it sin(2 pi f (t - d) + phase)
    function void fit();
      real ss, sc, cc, ys, yc, det, a, b, angle, error_phase, cycles;
      ss = 0.0;
      sc = 0.0;
      cc = 0.0;
      ys = 0.0;
      yc = 0.0;
      foreach (times[i]) begin
        real x, sn, cs;
        cycles = frequency * times[i];
        cycles = cycles - $floor(cycles);
        x  = 2.0 * Pi * cycles + reference_phase;
        sn = $sin(x);
        cs = $cos(x);
        ss += sn * sn;
        sc += sn * cs;
        cc += cs * cs;
        ys += values[i] * sn;
        yc += values[i] * cs;
      end
      det = ss * cc - sc * sc;
      if (det > 1e-9 * ss * cc) begin
        a = (ys * cc - yc * sc) / det;
        b = (yc * ss - ys * sc) / det;
        error_phase = -$atan2(b, a);
        errors_s.push_back(error_phase / (2.0 * Pi * frequency));
        amplitudes.push_back($sqrt(a * a + b * b));
        block_start.push_back(times[0]);
        split_block(errors_s[errors_s.size()-1]);
      end
      clear_block();
    endfunction

    // a block counts only when every record in it was traced
    function void split_block(input real error_s);
      real sum;
      if (grid_values.size() != times.size()) begin
        untraced_blocks++;
        return;
      end
      sum = 0.0;
      foreach (grid_values[i]) sum += grid_values[i];
      grid_s.push_back(sum / real'(grid_values.size()));
      chain_s.push_back(error_s - grid_s[grid_s.size()-1]);
      traced_errors_s.push_back(error_s);
      $display("timing block %0d from %.6f s: record %.2f ns, grid %.2f ns, chain %.2f ns",
               grid_s.size() - 1, times[0], error_s * 1e9, grid_s[grid_s.size()-1] * 1e9,
               chain_s[chain_s.size()-1] * 1e9);
    endfunction

    static function real mean_of(input real series[$]);
      real sum;
      sum = 0.0;
      foreach (series[i]) sum += series[i];
      return series.size() > 0 ? sum / series.size() : 0.0;
    endfunction

    static function real peak_of(input real series[$]);
      real peak;
      peak = 0.0;
      foreach (series[i]) if ((series[i] < 0 ? -series[i] : series[i]) > peak)
        peak = series[i] < 0 ? -series[i] : series[i];
      return peak;
    endfunction

    function real rms_s();
      real sum;
      sum = 0.0;
      foreach (errors_s[i]) sum += errors_s[i] * errors_s[i];
      return errors_s.size() > 0 ? $sqrt(sum / errors_s.size()) : 0.0;
    endfunction

    function real mean_s();
      real sum;
      sum = 0.0;
      foreach (errors_s[i]) sum += errors_s[i];
      return errors_s.size() > 0 ? sum / errors_s.size() : 0.0;
    endfunction

    function real peak_s();
      real peak;
      peak = 0.0;
      foreach (errors_s[i]) if ((errors_s[i] < 0 ? -errors_s[i] : errors_s[i]) > peak)
        peak = errors_s[i] < 0 ? -errors_s[i] : errors_s[i];
      return peak;
    endfunction
  endclass

  // pulse front end as the time base document defines it: acceptance window, stand-ins,
  // holdover with return by spacing, labels. slots and cycles are testbench edge indices.
  class btm_pulse_tracker_model;
    typedef enum int {
      Acquisition,
      Tracking,
      Holdover
    } state_e;
    typedef struct {
      bit [31:0] label;
      longint timestamp;
      longint emit_cycle;
      bit predicted;
      bit holdover_enter;
    } emitted_t;

    state_e state;
    longint anchor;
    longint window_end;
    longint period;
    longint spacing;
    bit spacing_valid;
    longint window;
    int unsigned miss_limit;
    int unsigned misses;
    bit [31:0] label;
    bit label_written;
    bit [31:0] written_label;
    bit have_candidate;
    longint candidate;
    int unsigned glitches;
    int unsigned missed;
    int unsigned late_returns;
    emitted_t emitted[$];

    function new();
      reset();
    endfunction

    function void reset();
      state = Acquisition;
      label = 32'hffff_ffff;
      label_written = 0;
      misses = 0;
      glitches = 0;
      missed = 0;
      late_returns = 0;
      have_candidate = 0;
      window = 40960;
      miss_limit = 3;
      period = 1000 * 409600;
      spacing_valid = 0;
      emitted.delete();
    endfunction

    // the servo's estimate of the pulse period while it offers one, else the nominal period
    function longint pulse_spacing();
      return spacing_valid ? spacing : period;
    endfunction

    function longint low();
      return (pulse_spacing() - window > 0) ? pulse_spacing() - window : 0;
    endfunction

    function longint high();
      return pulse_spacing() + window;
    endfunction

    function void emit(input longint timestamp, input longint emit_cycle, input bit predicted);
      emitted_t pulse;
      label = label_written ? written_label : label + 1;
      label_written = 0;
      pulse.label = label;
      pulse.timestamp = timestamp;
      pulse.emit_cycle = emit_cycle;
      pulse.predicted = predicted;
      pulse.holdover_enter = 0;
      emitted.push_back(pulse);
    endfunction

    // stand-ins due before slot t
    function void advance(input longint t);
      while (state != Acquisition && anchor + high() + 1 < t) begin
        longint due;
        due = anchor + high() + 1;
        anchor = anchor + pulse_spacing();
        missed++;
        misses++;
        emit(anchor, due + 4, 1);
        if (state != Holdover && misses >= ((miss_limit > 0) ? miss_limit : 1)) begin
          state = Holdover;
          emitted[emitted.size()-1].holdover_enter = 1;
        end
      end
    endfunction

    // a rising edge sampled at slot t
    function void rising(input longint t);
      advance(t);
      case (state)
        Acquisition: begin
          anchor = t;
          window_end = t - 1;
          state = Tracking;
          emit(t, t + 4, 0);
        end
        Tracking: begin
          if (t - anchor >= low() && t - anchor <= high() && t > window_end) begin
            window_end = anchor + high();
            anchor = t;
            misses = 0;
            emit(t, t + 4, 0);
          end else glitches++;
        end
        default: begin
          if (have_candidate && t - candidate >= low() && t - candidate <= high()) begin
            have_candidate = 0;
            window_end = candidate + high();
            misses = 0;
            state = Tracking;

            // an edge less than half a period after the last stand-in starts no interval
            if (t - anchor < pulse_spacing() / 2) begin
              late_returns++;
              anchor = t;
            end else begin
              anchor = t;
              emit(t, t + 4, 0);
            end
          end else begin
            have_candidate = 1;
            candidate = t;
          end
        end
      endcase
    endfunction
  endclass

endpackage
