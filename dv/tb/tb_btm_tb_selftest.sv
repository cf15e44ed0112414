`timescale 1ns / 1ps

module tb_btm_tb_selftest;

  import btm_pkg::*;
  import btm_tb_pkg::*;
  import btm_model_pkg::*;
  import btm_coef_pkg::*;

  localparam int unsigned Channels = 5;
  localparam int unsigned Records = 40;
  localparam longint unsigned CycleBudget = 200_000;

  logic clk = 0;
  always #1.221 clk = !clk;

  btm_axis_if axis (.clk(clk));

  int unsigned failures = 0;
  longint unsigned cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleBudget) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  function automatic void fail(input string text);
    failures++;
    $display("ERROR %s", text);
  endfunction

  // windowed single-bin dft of a bit sequence, returns amplitude and phase of a sine
  function automatic void dft_bin(input bit bits[], input real frequency, output real amplitude,
                                  output real phase);
    real re, im, w, angle, norm;
    int n;
    n = bits.size();
    re = 0.0;
    im = 0.0;
    norm = 0.0;
    for (int i = 0; i < n; i++) begin
      w = 0.35875 - 0.48829 * $cos(2.0 * Pi * i / n) + 0.14128 * $cos(4.0 * Pi * i / n) -
          0.01168 * $cos(6.0 * Pi * i / n);
      angle = 2.0 * Pi * frequency * i / ModulatorHz;
      re = re + w * (bits[i] ? 1.0 : -1.0) * $cos(angle);
      im = im + w * (bits[i] ? 1.0 : -1.0) * $sin(angle);
      norm = norm + w;
    end
    amplitude = 2.0 * $sqrt(re * re + im * im) / norm;
    phase = $atan2(re, im);
  endfunction

  // modulator: dc density, tone amplitude and phase, in-band noise, instability modes
  task automatic check_modulator();
    btm_modulator modulator;
    bit bits[];
    int unsigned ones, longest, run;
    bit now, previous;
    real density, amplitude, phase, noise, bin_amplitude, bin_phase, spacing;
    localparam int N = 65536;

    foreach (dc_levels[i]) begin
      modulator = new();
      modulator.offset = dc_levels[i];
      ones = 0;
      for (int k = 0; k < N; k++) ones += modulator.step(k / ModulatorHz);
      density = real'(ones) / N;
      if (density - (1.0 + dc_levels[i]) / 2.0 > 2e-4 || (1.0 + dc_levels[i]) / 2.0 - density > 2e-4)
        fail($sformatf("modulator dc %f: ones density %f", dc_levels[i], density));
      else $display("modulator dc %f: ones density %f", dc_levels[i], density);
    end

    modulator = new();
    modulator.tones.add(0.5, 1000.0, 0.3);
    bits = new[N];
    for (int k = 0; k < N; k++) bits[k] = modulator.step(k / ModulatorHz);
    dft_bin(bits, 1000.0, amplitude, phase);
    $display("modulator tone: amplitude %f phase %f", amplitude, phase);
    if (amplitude < 0.4995 || amplitude > 0.5005) fail($sformatf("tone amplitude %f", amplitude));
    if (phase < 0.299 || phase > 0.301) fail($sformatf("tone phase %f", phase));

    // in-band noise from bins between 50 hz and 2 khz that are clear of the window's main lobe
    spacing = ModulatorHz / N;
    noise   = 0.0;
    for (int b = 4; b * spacing < 2000.0; b++) begin
      if (b * spacing > 1000.0 - 8 * spacing && b * spacing < 1000.0 + 8 * spacing) continue;
      dft_bin(bits, b * spacing, bin_amplitude, bin_phase);
      noise = noise + bin_amplitude * bin_amplitude / 2.0;
    end
    noise = 10.0 * $log10(noise / 1.0 + 1e-30);
    $display("modulator in-band noise %0.1f dB of full scale", noise);
    if (noise > -110.0) fail($sformatf("in-band noise %0.1f dB", noise));

    modulator = new();
    modulator.mode = ModOscillate;
    modulator.oscillate_run = 300;
    longest = 0;
    run = 0;
    for (int k = 0; k < 4000; k++) begin
      now = modulator.step(k / ModulatorHz);
      run = (k > 0 && now == previous) ? run + 1 : 1;
      previous = now;
      if (run > longest) longest = run;
    end
    if (longest != 300) fail($sformatf("oscillating modulator longest run %0d", longest));

    modulator = new();
    modulator.mode = ModStuck;
    modulator.stuck_value = 0;
    ones = 0;
    for (int k = 0; k < 1000; k++) ones += modulator.step(k / ModulatorHz);
    if (ones != 0) fail("stuck modulator toggles");

    modulator = new();
    ones = 0;
    for (int k = 0; k < 100; k++) ones += modulator.reset_bit();
    if (ones != 50) fail("modulator in reset does not toggle");
  endtask

  real dc_levels[] = '{0.0, 0.25, -0.5, 0.55};

  task automatic check_oscillator();
    btm_oscillator oscillator;
    real local_s, back;
    oscillator = new(48.7, 0.01, -0.125);
    for (int i = 0; i < 20; i++) begin
      local_s = 0.37 * i;
      back = oscillator.local_of_gps(oscillator.gps_of_local(local_s));
      if (back - local_s > 1e-14 || local_s - back > 1e-14)
        fail($sformatf("oscillator map at %f returns %e", local_s, back - local_s));
    end
    if (oscillator.gps_of_local(1.0) - oscillator.gps_of_local(0.0) > 1.0 - 48e-6)
      fail("oscillator offset has the wrong sign");
  endtask

  task automatic check_crc();
    logic [31:0] words[$];
    words.push_back(32'h3433_3231);
    words.push_back(32'h3837_3635);
    if (crc32_words(words) != 32'h9ae0_daaf)
      fail($sformatf("crc-32 of 12345678 is %08h", crc32_words(words)));
  endtask

  // record parser: synthetic records through the sink under backpressure
  class collector extends btm_record_handler;
    btm_record seen[$];
    virtual function void take(input btm_record record);
      seen.push_back(record);
    endfunction
  endclass

  bit [63:0] sent_data[$];
  bit [7:0] sent_keep[$];
  bit sent_last[$];
  btm_record sent[$];

  function automatic void build_record(input btm_rng rng, input int unsigned serial);
    btm_record record;
    int unsigned status_beats, sample_beats;
    bit [63:0] beat;
    record = new();
    record.channels = Channels;
    record.rate = 3'(rng.below(5));
    record.generation = rng.below(2);
    record.gap_count = 16'(rng.below(3));
    record.flags = 16'(rng.below(256));
    record.label = 32'(rng.next());
    record.index = serial;
    record.status = new[Channels];
    record.sample = new[Channels];
    foreach (record.status[c]) begin
      record.status[c] = 8'(rng.below(128));
      record.sample[c] = int'(rng.below(1 << 24)) - (1 << 23);
    end
    sent.push_back(record);
    status_beats = (Channels + 7) / 8;
    sample_beats = (Channels + 1) / 2;
    sent_data.push_back({
                        RecordFormat,
                        8'(Channels),
                        record.rate,
                        record.generation,
                        12'h0,
                        record.gap_count,
                        record.flags
                        });
    sent_data.push_back({record.label, record.index});
    for (int b = 0; b < status_beats; b++) begin
      beat = '0;
      for (int c = 8 * b; c < 8 * b + 8 && c < Channels; c++) beat[8*(c%8)+:8] = record.status[c];
      sent_data.push_back(beat);
    end
    for (int b = 0; b < sample_beats; b++) begin
      beat = '0;
      for (int c = 2 * b; c < 2 * b + 2 && c < Channels; c++) beat[32*(c%2)+:32] = record.sample[c];
      sent_data.push_back(beat);
    end
    for (int b = 0; b < status_beats + sample_beats + HeaderBeats; b++) begin
      sent_keep.push_back(
          (b == status_beats + sample_beats + 1 && Channels % 2 == 1) ? 8'h0f : 8'hff);
      sent_last.push_back(b == status_beats + sample_beats + 1);
    end
  endfunction

  task automatic drive_records(input btm_rng rng);
    axis.tvalid = 0;
    axis.tdata  = '0;
    axis.tkeep  = '0;
    axis.tlast  = 0;
    while (sent_data.size() > 0) begin
      bit fire;
      @(posedge clk);
      fire = axis.tvalid && axis.tready;
      @(negedge clk);
      if (fire) begin
        void'(sent_data.pop_front());
        void'(sent_keep.pop_front());
        void'(sent_last.pop_front());
        axis.tvalid = 0;
      end
      if (sent_data.size() == 0) break;
      if (axis.tvalid || rng.uniform() < 0.7) begin
        axis.tvalid = 1;
        axis.tdata  = sent_data[0];
        axis.tkeep  = sent_keep[0];
        axis.tlast  = sent_last[0];
      end
    end
  endtask

  task automatic check_parser();
    btm_axis_sink sink;
    collector seen;
    btm_rng rng;
    rng = new(7);
    seen = new();
    sink = new(axis, Channels, 11);
    sink.ready_probability = 0.6;
    sink.back_to_back = 0;
    sink.handler = seen;
    for (int i = 0; i < Records; i++) build_record(rng, i);
    fork
      forever begin
        @(posedge clk);
        sink.sample_edge();
        axis.tready <= sink.next_ready();
      end
    join_none
    drive_records(rng);
    repeat (10) @(posedge clk);
    if (sink.errors != 0) fail($sformatf("sink reported %0d errors", sink.errors));
    if (seen.seen.size() != Records) fail($sformatf("parsed %0d records", seen.seen.size()));
    foreach (seen.seen[i]) begin
      btm_record got, want;
      got  = seen.seen[i];
      want = sent[i];
      if (got.label != want.label || got.index != want.index || got.flags != want.flags ||
          got.gap_count != want.gap_count || got.rate != want.rate ||
          got.generation != want.generation)
        fail($sformatf("record %0d header differs: %s", i, got.describe()));
      foreach (want.sample[c])
      if (got.sample[c] != want.sample[c] || got.status[c] != want.status[c])
        fail($sformatf("record %0d channel %0d differs", i, c));
    end
  endtask

  task automatic check_parser_errors();
    btm_record record;
    bit [63:0] data[$];
    bit [7:0] keep[$];
    record = new();
    data   = '{{8'h01, 8'(Channels), 48'h0}, 64'h0, 64'h0, 64'h0, 64'h0, 64'h0};
    keep   = '{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'h0f};
    if (parse_record(data, keep, Channels, record) != "") fail("legal record refused");
    keep[5] = 8'hff;
    if (parse_record(data, keep, Channels, record) == "") fail("wrong tkeep accepted");
    keep[5] = 8'h0f;
    data[3][31:0] = 32'h0080_0000;
    if (parse_record(data, keep, Channels, record) == "") fail("unextended sample accepted");
    data[3] = 0;
    data.push_back(0);
    keep.push_back(8'hff);
    if (parse_record(data, keep, Channels, record) == "") fail("long record accepted");
  endtask

  // model stages against the properties their document states
  task automatic check_model_stages();
    btm_sinc_stream sinc;
    btm_droop_stream droop;
    btm_rng rng;
    model_sample_t window[32];
    model_sample_t out;
    longint csd, exact_twice, sum_twice;
    int unsigned exact, differ;
    logic [15:0] word;
    real direct;
    int bits[$];

    if (btm_droop_stream::sum_constant() != longint'(DroopSumConst))
      fail($sformatf(
           "droop constant %08h, the package holds %08h",
           btm_droop_stream::sum_constant(),
           DroopSumConst
           ));

    rng = new(3);
    exact = 0;
    differ = 0;
    for (int trial = 0; trial < 4000; trial++) begin
      foreach (window[k]) begin
        window[k].value = longint'(rng.below(1 << 24)) - 64'sd8388608;
        window[k].flags = '0;
      end
      csd = btm_droop_stream::csd_sum(window);
      sum_twice = 0;
      for (int k = 0; k < 16; k++)
      sum_twice += longint'(DroopCoef[k]) * (window[k].value + window[31-k].value);
      exact_twice = (sum_twice + (64'sd1 << 23)) >>> 24;
      if (csd == exact_twice) exact++;
      else if (csd - exact_twice == 1 || exact_twice - csd == 1) differ++;
      else fail($sformatf("droop csd sum %0d, exact %0d", csd, exact_twice));
    end
    $display("droop model: %0d exact, %0d one lsb off", exact, differ);
    if (exact < 3600) fail("droop model rounds exactly on too few outputs");

    for (int set = 0; set < 2; set++) begin
      btm_halfband_stream halfband;
      model_sample_t hb_out;
      real exact, worst;
      halfband = new(set == 1);
      worst = 0.0;
      for (int n = 0; n < 4000; n++) begin
        window[0].value = (n % 300 < 40) ? ((n % 600 < 300) ? SampleHigh : SampleLow) :
            longint'(rng.below(1 << 24)) - 64'sd8388608;
        window[0].flags = '0;
        if (halfband.push(window[0], hb_out)) begin
          exact = 0.0;
          for (int k = 0; k < halfband.taps; k++) begin
            real tap;
            int unsigned offset;
            offset = k > halfband.centre ? k - halfband.centre : halfband.centre - k;
            if (k == halfband.centre) tap = 0.5;
            else if (offset % 2 == 1)
              tap = real'(set == 1 ? H6Coef[(offset-1)/2] : HbCoef[(offset-1)/2]) / 16777216.0;
            else tap = 0.0;
            exact += tap * real'(halfband.window[k].value);
          end
          if (exact > 8388607.0) exact = 8388607.0;
          if (exact < -8388608.0) exact = -8388608.0;
          if (real'(hb_out.value) - exact > worst) worst = real'(hb_out.value) - exact;
          if (exact - real'(hb_out.value) > worst) worst = exact - real'(hb_out.value);
        end
      end
      $display("halfband model %0d: worst distance to the exact sum %f lsb", set, worst);
      if (worst > 0.6) fail("halfband model strays from the exact sum");
    end

    sinc = new();
    for (int n = 0; n < 64; n++) begin
      word = 16'(rng.next());
      for (int i = 0; i < 16; i++) bits.push_back(word[i]);
      out = sinc.push(word, 0, 0);
      direct = 0.0;
      for (int k = 0; k < 76; k++) begin
        int t;
        t = bits.size() - 1 - k;
        direct += 8.0 * btm_sinc_stream::Coef[k] * ((t >= 0 ? bits[t] : (t % 2 != 0)) ? 1.0 : -1.0);
      end
      if (real'(out.value) != direct)
        fail($sformatf("sinc output %0d, direct %f", out.value, direct));
    end
    sinc.clear();
    for (int n = 0; n < 6; n++) out = sinc.push(16'hffff, 0, 0);
    if (out.value != SampleHigh || !out.flags[FlagClipBit]) fail("sinc full scale does not clip");
    sinc.clear();
    out = sinc.push(16'haaaa, 0, 0);
    if (out.value != 0) fail($sformatf("sinc of the alternating history gives %0d", out.value));
  endtask


  // chain offset against the tap counts, and against the centre of the model's own impulse response
  task automatic check_chain_offset();
    for (int r = 0; r <= 4; r++) begin
      logic [63:0] expected;
      longint centre_twice, newest;
      btm_sinc_stream sinc;
      btm_droop_stream droop;
      btm_halfband_stream halfband[5];
      model_sample_t sample, out;
      real moment, mass, centre, predicted;
      int unsigned outputs;
      longint pulse_word;
      expected = 64'(((wide_t'(3) - (wide_t'(1024) <<< r)) <<< 31));
      if (chain_offset(r) != expected)
        fail($sformatf(
             "chain offset of rate %0d is %016h, expected %016h", r, chain_offset(r), expected));

      // output i is made with the last bit of word 2^(r + 2) (i + 1) - 1, so its centre lies the
      // chain's group delay before that bit
      newest = 64 * (1 << r) - 1;
      centre_twice = 2 * newest - chain_delay_twice(r);
      if (centre_twice != 3 - 1024 * (1 << r))
        fail($sformatf(
             "rate %0d: centre of output 0 at %0d half periods from the tap counts, grid says %0d",
             r,
             centre_twice,
             3 - 1024 * (1 << r)
             ));

      // a word of ones among alternating bits, its even bits centred at word 40 plus 7 bits
      sinc  = new();
      droop = new();
      for (int k = 0; k < 5; k++) halfband[k] = new(0);
      pulse_word = 40 * (1 << r);
      moment = 0.0;
      mass = 0.0;
      outputs = 0;
      for (longint w = 0; w < pulse_word + 80 * (1 << r); w++) begin
        sample = sinc.push((w == pulse_word) ? 16'hffff : 16'haaaa, 0, 0);
        if (!droop.push(sample, out)) continue;
        sample = out;
        begin
          bit made;
          made = 1;
          for (int k = 0; k <= r && made; k++) begin
            made   = halfband[k].push(sample, out);
            sample = out;
          end
          if (!made) continue;
        end
        moment += real'(outputs) * real'(sample.value);
        mass += real'(sample.value);
        outputs++;
      end
      centre = moment / mass;
      predicted = (16.0 * pulse_word + 7.0 - (1.5 - 512.0 * (1 << r))) / (64.0 * (1 << r));
      $display("chain rate %0d: impulse centre at input %f, grid time says %f", r, centre,
               predicted);
      if (centre - predicted > 0.01 || predicted - centre > 0.01)
        fail($sformatf("rate %0d: impulse centre %f, expected %f", r, centre, predicted));
    end
  endtask

  // exact pulses at 1 s with a fixed offset: the servo acquires, tracks and locks
  task automatic check_servo();
    btm_servo_model servo;
    servo_cfg_t cfg;
    interval_ctx_t last;
    real offset_ppm, local_cycles, true_position, error_ns, worst_ns, tick_error;
    longint cycle;
    logic [63:0] t;
    int unsigned locked_at;
    cfg.track_phase = DefaultTrackPhase;
    cfg.track_freq = DefaultTrackFreq;
    cfg.track_drift = DefaultTrackDrift;
    cfg.acq_phase = DefaultAcqPhase;
    cfg.acq_freq = DefaultAcqFreq;
    cfg.acq_drift = DefaultAcqDrift;
    cfg.settle_limit = DefaultSettleLimit;
    cfg.settle_count = DefaultSettleCount;
    cfg.step_threshold = DefaultStepThreshold;
    cfg.slew_rate = DefaultSlewRate;
    cfg.slew_limit = DefaultSlewLimit;
    cfg.bias_limit = DefaultBiasLimit;
    foreach (servo_offsets[o]) begin
      offset_ppm = servo_offsets[o];
      servo = new();
      locked_at = 0;
      worst_ns = 0.0;
      for (int k = 0; k < 1000; k++) begin
        local_cycles = 1234567.0 + real'(k) * 409600000.0 * (1.0 + offset_ppm * 1e-6);
        cycle = longint'($floor(local_cycles));
        t = {32'(cycle / 400), 32'h0} + 64'(cycle % 400) * 64'(PhaseToFrac);
        last = servo.update(32'(k), t, 0, 0, cfg, 0, 1, k == 0, 1000);
        if (servo.locked && locked_at == 0) locked_at = k;
        // the context position against the true pulse instant
        true_position = local_cycles / 400.0;
        error_ns = (real'($signed(last.position - {32'(longint'($floor(true_position))), 32'h0})) /
                    4294967296.0 - (true_position - $floor(true_position))) * 976.5625;
        if (k >= 900) begin
          if (error_ns > worst_ns) worst_ns = error_ns;
          if (-error_ns > worst_ns) worst_ns = -error_ns;
        end
      end
      tick_error = (real'(last.tick_length) / 281474976710656.0 / 64.0 - 1.0) * 1e6 - offset_ppm;
      $display(
          "servo at %0.1f ppm: locked after %0d pulses, mode %0d, worst phase error %0.2f ns over the last 100, tick length off by %e ppm",
          offset_ppm, locked_at, servo.mode, worst_ns, tick_error);
      if (servo.mode != ServoTrack || !servo.locked)
        fail($sformatf("servo at %0.1f ppm not locked", offset_ppm));
      if (worst_ns > 3.0)
        fail($sformatf("servo at %0.1f ppm: phase error %0.2f ns", offset_ppm, worst_ns));
      if (tick_error > 1e-3 || tick_error < -1e-3)
        fail($sformatf("servo at %0.1f ppm: tick length off by %e ppm", offset_ppm, tick_error));
    end
  endtask

  real servo_offsets[] = '{0.0, 31.7, -50.0};

  // contexts of 1 ms pulses at 37 ppm, then tokens of every rate: 4N per interval, contiguous indices,
  // positions one tick apart, the epoch on the first record and last on the tick before the next epoch
  task automatic check_tokens();
    btm_servo_model servo;
    btm_token_model generator;
    btm_model_config settings[$];
    btm_model_config setting;
    btm_model_token made;
    servo_cfg_t cfg;
    logic [63:0] t, previous_position;
    real step, nominal;
    int unsigned per_interval[int unsigned];
    int unsigned expected_index, expected_interval, count, lasts;
    cfg = '0;
    cfg.acq_phase = DefaultAcqPhase;
    cfg.acq_freq = DefaultAcqFreq;
    cfg.slew_limit = DefaultSlewLimit;
    cfg.settle_count = 200;
    for (int r = 0; r <= 4; r++) begin
      servo = new();
      generator = new();
      settings.delete();
      setting = new();
      setting.rate = r;
      setting.period_ms = (r <= 2) ? 1 : (r == 3 ? 2 : 4);
      setting.bank = new();
      setting.bank.delay = 24'h3f_8000;
      setting.bank.length = 64;
      for (int k = 0; k < 60; k++) begin
        longint cycle;
        cycle = 800 + longint'($floor(real'(k) * 409600.0 * setting.period_ms * (1.0 + 37e-6)));
        t = {32'(cycle / 400), 32'h0} + 64'(cycle % 400) * 64'(PhaseToFrac);
        begin
          interval_ctx_t ictx;
          ictx = '0;
          ictx.position = t;
          ictx.tick_length = 56'(longint'(64.0 * (1.0 + 37e-6) * 281474976710656.0));
          ictx.slew_limit = DefaultSlewLimit;
          ictx.base_ticks = 14'(16 * setting.period_ms);
          ictx.label = 32'(500 + k);
          ictx.run = 1;
          ictx.epoch = (k == 0 || k == 30);
          ictx.locked = 1;
          servo.contexts.push_back(ictx);
        end
        settings.push_back(setting);
      end
      per_interval.delete();
      expected_index = 0;
      expected_interval = 0;
      count = 0;
      lasts = 0;
      nominal = 64.0 * (1 << r) * (1.0 + 37e-6);
      forever begin
        made = generator.next(servo.contexts, settings);
        if (made == null) break;
        if (made.interval != expected_interval || made.token.tag.index != expected_index / 4)
          fail($sformatf(
               "rate %0d: token of interval %0d index %0d, expected %0d and %0d",
               r,
               made.interval,
               made.token.tag.index,
               expected_interval,
               expected_index / 4
               ));
        if (made.token.tag.label != 32'(500 + made.interval)) fail("token label");
        if (made.token.tag.epoch != ((made.interval == 0 || made.interval == 30) && made.tick < 4))
          fail($sformatf(
               "rate %0d: epoch flag on interval %0d tick %0d", r, made.interval, made.tick));
        if (made.token.last) begin
          lasts++;
          if (made.interval != 29 || made.tick != (16 * setting.period_ms >> r) - 1)
            fail($sformatf("rate %0d: last on interval %0d tick %0d", r, made.interval, made.tick));
        end
        if (count > 0) begin
          step = real'(made.token.position - previous_position) / 4294967296.0;
          if (step - nominal > 0.01 || nominal - step > 0.01)
            fail($sformatf("rate %0d: token step %f periods, nominal %f", r, step, nominal));
        end
        previous_position = made.token.position;
        per_interval[made.interval]++;
        count++;
        expected_index++;
        if (expected_index == (16 * setting.period_ms >> r)) begin
          expected_index = 0;
          expected_interval++;
        end
      end
      foreach (per_interval[j])
      if (j + 1 < per_interval.num() && per_interval[j] != (16 * setting.period_ms >> r))
        fail($sformatf("rate %0d: interval %0d has %0d tokens", r, j, per_interval[j]));
      if (lasts != 1) fail($sformatf("rate %0d: %0d tokens with last", r, lasts));
      $display("tokens at rate %0d: %0d tokens over %0d intervals, %0d per interval", r, count,
               per_interval.num(), 16 * setting.period_ms >> r);
    end
  endtask

  // drift per tick at the rounding and the limits, and the grid at the interval's end against the
  // servo's prediction, which must agree to one unit of 2^-32 periods while d is within its range
  task automatic check_drift();
    wide_t vectors[9][3];
    wide_t limit_drift, drift, ticks, vm, predicted, gap;
    interval_ctx_t ictx;
    btm_rng rng;
    int unsigned worst;
    limit_drift = (wide_t'(1) <<< 23) * 16000;
    vectors = '{
        '{-1, 16000, -5},
        '{1, 16000, 4},
        '{-16000, 16000, -65536},
        '{limit_drift - 1, 16000, (wide_t'(1) <<< 39) - 5},
        '{limit_drift, 16000, (wide_t'(1) <<< 39) - 1},
        '{limit_drift + 1, 16000, (wide_t'(1) <<< 39) - 1},
        '{-limit_drift + 1, 16000, -(wide_t'(1) <<< 39) + 4},
        '{-limit_drift, 16000, -(wide_t'(1) <<< 39)},
        '{-limit_drift - 1, 16000, -(wide_t'(1) <<< 39)}
    };
    foreach (vectors[i])
      if (drift_per_tick(vectors[i][0], vectors[i][1]) != vectors[i][2])
        fail($sformatf("drift per tick of %0d over %0d ticks is %0d, expected %0d",
                       vectors[i][0], vectors[i][1],
                       drift_per_tick(vectors[i][0], vectors[i][1]), vectors[i][2]));

    rng = new(77);
    worst = 0;
    for (int k = 0; k < 20000; k++) begin
      ticks = wide_t'(16 * (1 + rng.below(1000)));
      drift = wide_t'($signed(rng.next())) >>> (24 + rng.below(40));
      if (drift >= (wide_t'(1) <<< 23) * ticks || drift <= -((wide_t'(1) <<< 23) * ticks)) continue;
      ictx = '0;
      ictx.position = rng.next();
      ictx.tick_length = NominalTickLength + TickLenW'(wide_t'($signed(rng.next())) >>> 24);
      ictx.drift = 40'(drift_per_tick(drift, ticks));
      ictx.base_ticks = BaseTicksW'(ticks);
      vm = wide_t'({72'h0, ictx.tick_length}) + (drift >>> 1);
      predicted = wide_t'({64'h0, ictx.position}) + ((ticks * vm) >>> 16);
      gap = wide_t'({64'h0, grid_position(ictx, ticks <<< 16)}) - wide_t'({64'h0, predicted[63:0]});
      gap = wide_t'($signed(gap[63:0]));
      if (gap < 0) gap = -gap;
      if (gap > wide_t'(worst)) worst = int'(gap);
    end
    $display("drift per tick: grid at the interval's end within %0d units of the prediction", worst);
    if (worst > 1) fail($sformatf("grid at the interval's end %0d units off the prediction", worst));
  endtask

  // a pure tone through the resampler at 1 +/- 50 ppm comes out at the token positions: a sine fitted
  // to the outputs against their positions has the tone's gain and phase, and the rest is small
  task automatic check_resampler();
    int h[];
    longint window[16];
    logic [63:0] position, u, base;
    resampler_position_t split;
    real frequency, amplitude, where, value, s_value, c_value;
    real ss, cc, sc, ys, yc, det, fit_a, fit_b, gain_error, phase_ns, residual, worst;
    real wheres[$], values[$];
    int unsigned consumed[3];
    longint previous_n;
    bit clip, loaded;
    real phase_limit, residual_limit;
    loaded = btm_read_prototype("dv/tests/cases/btm_prototype.hex", h);
    if (loaded) begin
      $display("resampler: prototype from dv/tests/cases/btm_prototype.hex");
      phase_limit = 0.1;
      residual_limit = 8.0;
    end else begin
      // the windowed sinc of the model is coarser than the designed prototype
      $display("resampler: no dv/tests/cases/btm_prototype.hex, the model's own prototype is used");
      btm_default_prototype(h);
      phase_limit = 4.0;
      residual_limit = 250.0;
    end
    for (int p = 0; p < 512; p++) begin
      longint sum;
      sum = 0;
      for (int t = 0; t < 16; t++) sum += h[512*t+p];
      if (sum < 4194300 || sum > 4194310)
        fail($sformatf("prototype phase %0d sums to %0d", p, sum));
    end
    frequency = 0.0371;
    amplitude = 0.5 * 8388608.0;
    for (int r = 0; r <= 4; r += 2) begin
      foreach (resampler_ratios[q]) begin
        consumed   = '{0, 0, 0};
        previous_n = 0;
        wheres.delete();
        values.delete();
        base = {32'd4096, 32'h0} + chain_offset(r);
        position = base + 64'(longint'(1000.37 * 64.0 * (1 << r) * 4294967296.0));
        for (int k = 0; k < 24000; k++) begin
          u = resampler_u(
              position,
              40'(longint'(64.0 * (1.0 + resampler_ratios[q]) * 4294967296.0)),
              24'h0,
              0,
              0,
              0,
              4096,
              r
          );
          split = resampler_split(u, r);
          for (int t = 0; t < 16; t++)
          window[t] = longint
              '($floor(amplitude * $sin(2.0 * Pi * frequency * real'(split.n + 8 - t)) + 0.5));
          values.push_back(real'(resampler_sum(h, split.phase, split.lambda, window, clip)));
          wheres.push_back(real'($signed(u)) / real'(64'd1 << (38 + r)));
          if (k > 0 && split.n - previous_n >= 0 && split.n - previous_n <= 2)
            consumed[split.n-previous_n]++;
          else if (k > 0) fail($sformatf("resampler consumed %0d inputs", split.n - previous_n));
          previous_n = split.n;
          position += 64'(longint'(64.0 * (1 << r) * (1.0 + resampler_ratios[q]) * 4294967296.0));
        end
        ss = 0.0;
        cc = 0.0;
        sc = 0.0;
        ys = 0.0;
        yc = 0.0;
        foreach (values[k]) begin
          s_value = $sin(2.0 * Pi * frequency * wheres[k]);
          c_value = $cos(2.0 * Pi * frequency * wheres[k]);
          ss += s_value * s_value;
          cc += c_value * c_value;
          sc += s_value * c_value;
          ys += values[k] * s_value;
          yc += values[k] * c_value;
        end
        det = ss * cc - sc * sc;
        fit_a = (ys * cc - yc * sc) / det;
        fit_b = (yc * ss - ys * sc) / det;
        gain_error = $sqrt(fit_a * fit_a + fit_b * fit_b) / amplitude - 1.0;
        // one input is 64 x 2^r periods of 976.5625 ns
        phase_ns = $atan2(fit_b, fit_a) / (2.0 * Pi * frequency) * 64.0 * (1 << r) * 976.5625;
        worst = 0.0;
        foreach (values[k]) begin
          residual = values[k] - fit_a * $sin(2.0 * Pi * frequency * wheres[k]) -
              fit_b * $cos(2.0 * Pi * frequency * wheres[k]);
          if (residual < 0.0) residual = -residual;
          if (residual > worst) worst = residual;
        end
        $display(
            "resampler r %0d ratio %0.0f ppm: gain error %e, phase %0.3f ns, worst residual %0.2f lsb, consumed 0/1/2: %0d/%0d/%0d",
            r, resampler_ratios[q] * 1e6, gain_error, phase_ns, worst, consumed[0], consumed[1],
            consumed[2]);
        if (gain_error > 1e-4 || gain_error < -1e-4) fail("resampler gain strays");
        if (phase_ns > phase_limit || phase_ns < -phase_limit)
          fail("resampler places the tone off its positions");
        if (worst > residual_limit) fail("resampler output strays from the fitted tone");
        if (resampler_ratios[q] > 0.0 && consumed[2] == 0) fail("no tick consumed two inputs");
        if (resampler_ratios[q] < 0.0 && consumed[0] == 0) fail("no tick consumed no input");
      end
    end
  endtask

  real resampler_ratios[] = '{50e-6, -50e-6};

  // the whole model on modulator bits and exact pulses: n records per label with contiguous indices,
  // settling up to the first valid record, and a tone whose phase matches the record tags
  task automatic check_chain_model(input real offset_ppm, input int unsigned taps,
                                   input bit [23:0] group_delay, input int unsigned rate,
                                   input longint periods, input int switch_label = -1,
                                   input int unsigned switch_rate = 0);
    btm_chain_model model;
    btm_oscillator oscillator;
    btm_modulator modulator[2];
    int coefficients[];
    real values[], sum, center, x, gps, next_pulse_local, frequency, amplitude;
    real sin_sum, cos_sum, sin_sin, cos_cos, sin_cos, fit_a, fit_b, phase_error_ns, residual, worst;
    longint pulse_cycle;
    int pulse_index;
    bit [31:0] label;
    int unsigned valid_records, settling_records, expected_index, errors_before, locked_records;
    int unsigned serial, first_record;
    bit [31:0] expected_label;
    bit seen_valid;
    servo_cfg_t cfg;

    errors_before = failures;
    frequency = 37.0 / (1 << rate);
    amplitude = 0.25;
    oscillator = new(offset_ppm, 0.0, 0.0);
    for (int g = 0; g < 2; g++) begin
      modulator[g] = new();
      modulator[g].tones.add(amplitude, frequency, 0.0);
    end
    model = new(1, 2, 256);
    model.calibrate(0);
    model.auto_local_start = 1;
    begin
      int h[];
      if (btm_read_prototype("dv/tests/cases/btm_prototype.hex", h)) model.set_prototype(h);
    end
    model.keep_tokens = 1;

    // 1 kHz gains (second-order loop)
    cfg.track_phase = '{shift: 6'd19, mantissa: 16'd47186};
    cfg.track_freq = '{shift: 6'd28, mantissa: 16'd62915};
    cfg.track_drift = '0;
    cfg.acq_phase = '{shift: 6'd17, mantissa: 16'd36700};
    cfg.acq_freq = '{shift: 6'd24, mantissa: 16'd41943};
    cfg.acq_drift = '0;
    cfg.settle_limit = 32'd263_882_791;
    cfg.settle_count = 16;
    cfg.step_threshold = DefaultStepThreshold;
    cfg.slew_rate = DefaultSlewRate;
    cfg.slew_limit = DefaultSlewLimit;
    cfg.bias_limit = DefaultBiasLimit;
    model.set_servo(cfg);

    // linear-phase lowpass, delay register L - 1 ticks
    values = new[taps];
    coefficients = new[taps];
    center = (taps - 1) / 2.0;
    sum = 0.0;
    for (int i = 0; i < taps; i++) begin
      x = i - center;
      values[i] = ((x == 0.0) ? 0.45 : $sin(Pi * 0.45 * x) / (Pi * x)) *
          (0.42 - 0.5 * $cos(2.0 * Pi * i / (taps - 1)) + 0.08 * $cos(4.0 * Pi * i / (taps - 1)));
      sum += values[i];
    end
    foreach (coefficients[i]) coefficients[i] = int'($floor(values[i] / sum * 8388608.0 + 0.5));
    model.set_bank(0, coefficients, 0, taps, 24'((taps - 1) << 16), 1);
    model.set_group_delay(0, group_delay);
    model.expect_epoch(32'd1000, 1, rate, 0, 200, 1, 1);

    pulse_index = 0;
    next_pulse_local = oscillator.local_of_gps(0.0) / CycleSeconds + 5000.0;
    for (longint n = 0; n < periods; n++) begin
      for (int g = 0; g < 2; g++) begin
        longint at;
        logic [127:0] bits;
        at = 400 * n + 200 * g;
        while (real'(at) >= next_pulse_local) begin
          pulse_cycle = longint'($ceil(next_pulse_local));
          label = 32'(1000 + pulse_index);
          if (switch_label >= 0 && pulse_index == switch_label - 1002)
            model.expect_epoch(32'(switch_label), 1, switch_rate, 0, 200, 1, 0);
          if (pulse_index == 0 || label == 32'(switch_label)) model.applied(label, pulse_cycle + 7);
          model.pulse(label, pulse_cycle, 0, 0);
          pulse_index++;
          next_pulse_local = oscillator.local_of_gps(real'(pulse_index) * 1e-3) / CycleSeconds +
              5000.0;
        end
        gps = oscillator.gps_of_cycle(real'(at)) - 5000.0 * CycleSeconds;
        bits = '0;
        bits[0] = modulator[g].step(gps);
        model.push_bits(g, n, at, bits);
      end
    end

    begin
      btm_local_generation generation;
      real where, want;
      real num, den, slope;
      generation = model.local_gens[0];
      num = 0.0;
      den = 0.0;
      for (int i = 100; i < 900; i++) begin
        where = real'(generation.start_period) + 64.0 * i + 1.5 - 512.0;
        want = amplitude * $sin(2.0 * Pi * frequency * (where * 400.0 - 5000.0) * CycleSeconds);
        slope = amplitude * 2.0 * Pi * frequency *
            $cos(2.0 * Pi * frequency * (where * 400.0 - 5000.0) * CycleSeconds);
        num += (real'(generation.inputs[0][i].value) / 8388608.0 - want) * slope;
        den += slope * slope;
      end
      if (offset_ppm == 0.0 && rate == 0) begin
        $display("local inputs against T(i): %0.3f ns", num / den * 1e9);
        if (num / den * 1e9 > 1.0 || num / den * 1e9 < -1.0)
          fail("local inputs are off their instants");
      end
    end

    begin
      real num, den, slope, want, where;
      num = 0.0;
      den = 0.0;
      foreach (model.done_tokens[k]) begin
        btm_model_token made;
        made = model.done_tokens[k];

        if (!made.token.tag.locked || made.setting.serial != 1) continue;
        where = real'(made.interval) * 1e-3 + (real'(made.tick) + 12.0 + real'(taps - 1) +
            real'(group_delay) / 65536.0) * 62.5e-6 * (1 << rate);
        want = amplitude * $sin(2.0 * Pi * frequency * where);
        slope = amplitude * 2.0 * Pi * frequency * $cos(2.0 * Pi * frequency * where);
        num += (real'(made.first_value) / 8388608.0 - want) * slope;
        den += slope * slope;
      end
      $display("resampler outputs against their grid instants: %0.3f ns", num / den * 1e9);
      if (switch_label < 0 && (num / den * 1e9 > 5.0 || num / den * 1e9 < -5.0))
        fail("resampler outputs are off their grid instants");
    end

    // records in order with their tags
    valid_records = 0;
    locked_records = 0;
    settling_records = 0;
    first_record = 0;
    expected_label = 1000;
    expected_index = 0;
    seen_valid = 0;
    sin_sum = 0.0;
    cos_sum = 0.0;
    sin_sin = 0.0;
    cos_cos = 0.0;
    sin_cos = 0.0;
    fit_a = 0.0;
    fit_b = 0.0;
    serial = 1;
    foreach (model.expected[i]) begin
      btm_expected_tick record;
      model_sample_t sample;
      real tag_gps, s_value, c_value, value;
      record = model.expected[i];
      if (!record.filled[0]) continue;
      sample = record.sample[0];
      if (record.serial != serial) begin
        serial = record.serial;
        $display("chain model: %0d records of configuration 1, %0d settling, %0d valid", i,
                 settling_records, valid_records);
        rate = switch_rate;
        expected_label = 32'(switch_label);
        expected_index = 0;
        first_record = i;
        seen_valid = 0;
        valid_records = 0;
        locked_records = 0;
        settling_records = 0;
        sin_sum = 0.0;
        cos_sum = 0.0;
        sin_sin = 0.0;
        cos_cos = 0.0;
        sin_cos = 0.0;
        fit_a = 0.0;
        fit_b = 0.0;
      end
      if (record.tag.label != expected_label || record.tag.index != expected_index)
        fail($sformatf(
             "model record %0d has tag %0d/%0d, expected %0d/%0d",
             i,
             record.tag.label,
             record.tag.index,
             expected_label,
             expected_index
             ));
      if (record.tag.epoch != (i == first_record))
        fail($sformatf("model record %0d epoch flag", i));
      expected_index++;
      if (expected_index == (4 >> rate)) begin
        expected_index = 0;
        expected_label++;
      end
      if (sample.flags[FlagInvalidBit]) begin
        if (seen_valid) fail($sformatf("model record %0d invalid after a valid one", i));
        settling_records++;
        continue;
      end
      seen_valid = 1;
      valid_records++;
      tag_gps = real'(record.tag.label - 1000) * 1e-3 + real'(record.tag.index) * 0.25e-3 * (1 << rate);
      s_value = $sin(2.0 * Pi * frequency * tag_gps);
      c_value = $cos(2.0 * Pi * frequency * tag_gps);
      value = real'(sample.value) / 8388608.0;
      if (record.tag.locked) locked_records++;
      if (valid_records > 40 && record.tag.locked) begin
        sin_sin += s_value * s_value;
        cos_cos += c_value * c_value;
        sin_cos += s_value * c_value;
        fit_a += value * s_value;
        fit_b += value * c_value;
      end
    end
    begin
      real det, a, b;
      det = sin_sin * cos_cos - sin_cos * sin_cos;
      a = (fit_a * cos_cos - fit_b * sin_cos) / det;
      b = (fit_b * sin_sin - fit_a * sin_cos) / det;
      phase_error_ns = $atan2(b, a) / (2.0 * Pi * frequency) * 1e9;
      // the group delay moves the samples later by gd ticks, so the tone leads by it
      phase_error_ns -= real'(group_delay) / 65536.0 * 62.5e3 * (1 << rate);
      residual = $sqrt(a * a + b * b) / amplitude - 1.0;
    end
    $display(
        "chain model at %0.1f ppm, rate %0d, %0d taps, group delay %06h: %0d records, %0d settling, %0d valid, %0d locked, %0d tokens, servo mode %0d; tone %0.2f ns, gain error %e",
        offset_ppm, rate, taps, group_delay, model.expected.size(), settling_records, valid_records,
        locked_records, model.token_generator.made, model.servo.mode, phase_error_ns, residual);
    if (model.errors != 0) fail($sformatf("chain model reported %0d errors", model.errors));
    replay_records(model);
    if (valid_records < 20) fail("chain model made too few valid records");
    if (phase_error_ns > 5.0 || phase_error_ns < -5.0)
      fail($sformatf("chain model tone off its tags by %0.2f ns", phase_error_ns));
    if (residual > 2e-3 || residual < -2e-3) fail($sformatf("chain model gain error %e", residual));
  endtask

  task automatic check_chain_tone();
    btm_modulator modulator;
    btm_sinc_stream sinc;
    btm_droop_stream droop;
    btm_halfband_stream halfband;
    model_sample_t sample, out;
    logic [15:0] word;
    real num, den, slope, want, where;
    int unsigned i;
    modulator = new();
    modulator.tones.add(0.25, 37.0, 0.0);
    sinc = new();
    droop = new();
    halfband = new(0);
    num = 0.0;
    den = 0.0;
    i = 0;
    for (int w = 0; w < 4000; w++) begin
      for (int j = 0; j < 16; j++) word[j] = modulator.step(real'(16 * w + j) / ModulatorHz);
      sample = sinc.push(word, 0, 0);
      if (!droop.push(sample, out)) continue;
      if (!halfband.push(out, sample)) continue;
      where = 64.0 * i + 1.5 - 512.0;
      want  = 0.25 * $sin(2.0 * Pi * 37.0 * where / ModulatorHz);
      slope = 0.25 * 2.0 * Pi * 37.0 * $cos(2.0 * Pi * 37.0 * where / ModulatorHz);
      if (i > 100) begin
        num += (real'(sample.value) / 8388608.0 - want) * slope;
        den += slope * slope;
      end
      i++;
    end
    $display("chain tone against T(i): %f ns", num / den * 1e9);
  endtask

  // lock, three missing pulses into holdover, return 3 us or 15 us away: a slew that keeps the grid
  // continuous and flags slewing until it is used up, or a step flagged on 48 + 2L ticks
  task automatic check_holdover(input real shift_us, input bit late = 0);
    btm_servo_model servo;
    btm_token_model generator;
    btm_model_config settings[$];
    btm_model_config setting;
    btm_model_token made;
    servo_cfg_t cfg;
    interval_ctx_t last;
    logic [63:0] t, previous_position;
    longint cycle, period;
    int unsigned phase, step_ticks, slewing_ticks, first_step, jumps, return_interval, index;
    bit over, holdover_seen, locked_after;
    real step, tolerance;
    over = shift_us > 10.0;
    cfg.track_phase = '{shift: 6'd19, mantissa: 16'd47186};
    cfg.track_freq = '{shift: 6'd28, mantissa: 16'd62915};
    cfg.track_drift = '0;
    cfg.acq_phase = '{shift: 6'd17, mantissa: 16'd36700};
    cfg.acq_freq = '{shift: 6'd24, mantissa: 16'd41943};
    cfg.acq_drift = '0;
    cfg.settle_limit = 32'd263_882_791;
    cfg.settle_count = 16;
    cfg.step_threshold = DefaultStepThreshold;
    cfg.slew_rate = 32'h8000_0000;
    cfg.slew_limit = DefaultSlewLimit;
    cfg.bias_limit = DefaultBiasLimit;
    servo = new();
    setting = new();
    setting.rate = 0;
    setting.period_ms = 1;
    setting.bank = new();
    setting.bank.length = 64;
    setting.bank.delay = 24'(63 << 16);
    holdover_seen = 0;
    return_interval = 0;
    // a late return confirms second 44 after its stand-in and pushes no context of its own
    for (int k = 0; k < 260; k++) begin
      bit predicted, enters;
      predicted = (k >= 40 && k <= (late ? 44 : 43));
      enters = (k == 42);
      if (predicted) begin
        period = period + 1024;
      end else begin
        cycle  = 5000 + 409600 * longint'(k) + ((k > 43) ? longint'(shift_us * 409.6) : 0);
        period = cycle / 400;
        phase  = cycle % 400;
      end
      t = {32'(period), 32'h0} + 64'(phase) * 64'(PhaseToFrac);
      last = servo.update(32'(k), t, predicted, enters, cfg, 0, 1, k == 0, 1);
      settings.push_back(setting);
      if (servo.mode == ServoHoldover) holdover_seen = 1;
      if (late && k == 44) begin
        cycle = 5000 + 409600 * longint'(k) + longint'(shift_us * 409.6);
        servo.late_return({32'(cycle / 400), 32'h0} + 64'(cycle % 400) * 64'(PhaseToFrac), cfg);
        if (servo.mode != ServoTrack) fail("no track after the late return");
        if (servo.contexts.size() != k + 1) fail("a late return pushed a context");
      end
      if (k == (late ? 45 : 44)) begin
        return_interval = k;
        if (last.step != over) fail($sformatf("return %0.1f us: step %0d", shift_us, last.step));
        if (servo.mode != ServoTrack) fail("no track after the return");
      end
    end
    if (!holdover_seen) fail("servo never entered holdover");
    locked_after = servo.locked;

    // the first context after a late return slews by a whole interval at its start
    tolerance = 0.02 + (late ? 16.0 * real'(cfg.slew_rate) / 1099511627776.0 : 0.0);
    generator = new();
    step_ticks = 0;
    slewing_ticks = 0;
    first_step = 0;
    jumps = 0;
    index = 0;
    forever begin
      made = generator.next(servo.contexts, settings);
      if (made == null) break;
      if (made.token.tag.step) begin
        if (step_ticks == 0) first_step = index;
        step_ticks++;
      end
      if (made.token.tag.slewing) begin
        slewing_ticks++;
        if (made.token.tag.locked) fail("a slewing tick is locked");
      end
      if (index > 0) begin
        step = real'($signed(made.token.position - previous_position)) / 4294967296.0;
        if (step - 64.0 > tolerance || 64.0 - step > tolerance) jumps++;
        if (over && index == first_step && step_ticks == 1 &&
            (step - 64.0 - shift_us / 0.9765625 > 0.5 || step - 64.0 - shift_us / 0.9765625 < -0.5))
          fail($sformatf("step of %f periods at the first step tick", step - 64.0));
      end
      previous_position = made.token.position;
      index++;
    end
    $display(
        "holdover %sreturn %0.1f us: %0d step ticks from tick %0d, %0d slewing ticks, %0d position jumps, locked at the end %0d, %0d steps",
        late ? "late " : "", shift_us, step_ticks, first_step, slewing_ticks, jumps, locked_after,
        servo.steps);
    if (over) begin
      if (step_ticks != 48 + 2 * 64) fail($sformatf("%0d step ticks", step_ticks));
      if (first_step != (return_interval * 16 - 75))
        fail($sformatf("first step tick %0d, expected %0d", first_step, return_interval * 16 - 75));
      if (slewing_ticks != 0) fail("slewing after a step");
      if (jumps != 1) fail($sformatf("%0d position jumps around a step", jumps));
    end else begin
      if (step_ticks != 0) fail("step flags on a slew");
      if (slewing_ticks == 0) fail("no slewing ticks");
      if (jumps != 0) fail($sformatf("%0d position jumps in a slew", jumps));
    end
    if (!locked_after) fail("servo not locked at the end");
  endtask

  // inputs on a ramp, tokens that walk forward and then step back: windows certainly held, maybe
  // overwritten and certainly overwritten, and the incomplete ones below PreSpan. after n = 110 at
  // least 119 inputs had arrived, so a window from n - 7 is lost below n = 94 and may be lost (one
  // or two inputs more during the check, or the 31-input reading) below n = 96
  task automatic check_history();
    btm_chain_model model;
    btm_model_config setting;
    btm_local_generation source;
    btm_model_token made;
    resampler_position_t position[];
    model_sample_t sample;
    int steps[] = '{-3, 4, 10, 30, 100, 101, 102, 110, 97, 95, 94, 93, 70, 120};
    bit want_invalid[] = '{1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0};
    bit want_maybe[] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0};
    model = new(1, 1, 256);
    setting = new();
    setting.serial = 1;
    setting.run = 1;
    setting.rate = 0;
    setting.phase = 200;
    setting.group_delay = new[1];
    setting.group_delay[0] = 0;
    setting.bank = new();
    setting.bank.length = 64;
    setting.bank.coefficient = new[32];
    source = new(setting, 1024, 1);
    for (int i = 0; i < 200; i++) begin
      sample = '{default: 0};
      sample.value = 1000 * i;
      source.inputs[0].push_back(sample);
    end
    position = new[1];
    foreach (steps[k]) begin
      made = new();
      made.setting = setting;
      made.token.position = {32'd1024, 32'h0} + chain_offset(0) +
          64'(longint'((real'(steps[k]) + 0.25) * 274877906944.0));
      made.token.tick_length = 40'h40_0000_0000;
      made.token.last = 0;
      made.token.tag = '0;
      if (!model.token_ready(made, source, position)) fail("history token not ready");
      model.resample(made, source, position);
      sample = model.last_output[0];
      if (position[0].n != steps[k])
        fail($sformatf("history token n %0d, expected %0d", position[0].n, steps[k]));
      if (sample.flags[FlagInvalidBit] != want_invalid[k] || sample.maybe_invalid != want_maybe[k])
        fail($sformatf(
             "history token n %0d: invalid %0d maybe %0d, expected %0d and %0d",
             steps[k],
             sample.flags[FlagInvalidBit],
             sample.maybe_invalid,
             want_invalid[k],
             want_maybe[k]
             ));
      if (steps[k] >= 7 + int'(PreSpan) &&
          (sample.value - 1000 * steps[k] - 250 > 2 || sample.value - 1000 * steps[k] - 250 < -2))
        fail($sformatf("history token n %0d: ramp value %0d", steps[k], sample.value));
    end
    $display("history: held, maybe overwritten, overwritten and incomplete windows as expected");
  endtask

  // the model's own records, written as the framer would, pass its check, and a changed one does not
  task automatic replay_records(input btm_chain_model model);
    btm_expected_tick queue[$];
    btm_record record;
    string problem;
    bit valid_seen;
    int unsigned serial, passed, caught, errors_before;
    queue = model.expected;
    valid_seen = 0;
    serial = 0;
    passed = 0;
    caught = 0;
    foreach (queue[i]) begin
      model_sample_t sample;
      if (!queue[i].filled[0]) continue;
      sample = queue[i].sample[0];
      if (queue[i].serial != serial) begin
        serial = queue[i].serial;
        valid_seen = 0;
      end
      if (!sample.flags[FlagInvalidBit] && queue[i].ordinal >= model.grid_span(serial))
        valid_seen = 1;
      record = new();
      record.channels = 1;
      record.generation = model.config_of(serial).generation;
      record.label = queue[i].tag.label;
      record.index = queue[i].tag.index;
      record.status = new[1];
      record.sample = new[1];
      record.status[0] = {1'b0, sample.pair, sample.flags};
      record.sample[0] = int'(sample.value);
      record.flags = '0;
      record.flags[FlagEpoch] = queue[i].tag.epoch;
      record.flags[FlagLocked] = queue[i].tag.locked;
      record.flags[FlagHoldover] = queue[i].tag.holdover;
      record.flags[FlagSlewing] = queue[i].tag.slewing;
      record.flags[FlagStep] = queue[i].tag.step;
      record.flags[FlagInvalid] = sample.flags[FlagInvalidBit];
      record.flags[FlagSettling] = !valid_seen;
      // every fifth valid record goes in with its sample one lsb off
      if (!sample.flags[FlagInvalidBit] && i % 5 == 3) begin
        record.sample[0] = record.sample[0] ^ 1;
        errors_before = model.errors;
        problem = model.check(record);
        if (model.errors == errors_before)
          fail($sformatf("record %0d/%0d with a wrong sample passed", record.label, record.index));
        else caught++;
      end else begin
        errors_before = model.errors;
        problem = model.check(record);
        if (model.errors != errors_before)
          fail($sformatf("record %0d/%0d: %s", record.label, record.index, problem));
        else passed++;
      end
    end
    model.errors = 0;
    $display("replay: %0d records passed the model's check, %0d changed ones caught", passed,
             caught);
  endtask

  // the pair model in a loop of its own: b lags a and has its own gain, and b is evaluated with the
  // trim published for its resampler tick, a fixed number of ticks earlier as h6 would
  task automatic check_pair_loop(input real skew_ns, input real gain_b, input int unsigned latency,
                                 input int unsigned ticks);
    btm_pair_channel channel;
    btm_tones noise;
    btm_rng rng;
    pair_setting_t cfg;
    model_sample_t a, b, out;
    longint trims[$];
    real t, delay_s, residual_ns, residual_gain;
    bit [1:0] source;
    bit settling;
    int unsigned converged_at, averaged_at;
    rng = new(77);
    noise = new();
    noise.add_noise(0.1, 48, 40.0, 1800.0, rng);
    channel = new();
    cfg = default_pair_setting();
    a = '{default: 0};
    b = '{default: 0};
    converged_at = 0;
    averaged_at = 0;
    for (int k = 0; k < latency; k++) trims.push_back(0);
    for (int n = 0; n < ticks; n++) begin
      t = real'(n) / 8000.0;
      delay_s = real'(trims.pop_front()) / 16777216.0 / ModulatorHz;
      a.value = longint'($floor(noise.value(t) * 8388608.0 + 0.5 + 4.0 * rng.gauss()));
      b.value = longint'($floor(
          gain_b * noise.value(t + delay_s - skew_ns * 1e-9) * 8388608.0 + 0.5 + 4.0 * rng.gauss()));
      out = channel.combine(a, b, 0, 0, 0, cfg, 1, source, settling);
      trims.push_back(channel.trim_for_tick(2 * n));
      if (converged_at == 0 && channel.estimator.converged) converged_at = n;
      if (averaged_at == 0 && source == PairAverage) averaged_at = n;
    end
    residual_ns = real'(channel.estimator.trim_out()) / 16777216.0 / ModulatorHz * 1e9 - skew_ns;
    residual_gain = real'(channel.estimator.gain_out()) / 4194304.0 * gain_b - 1.0;
    $display("pair loop: skew %.0f ns, gain %.4f, latency %0d: converged at %0d, average at %0d, residual %.3f ns, %.5f %%",
             skew_ns, gain_b, latency, converged_at, averaged_at, residual_ns, residual_gain * 100.0);
    if (!channel.estimator.converged || averaged_at == 0)
      fail("pair model never converged or never reached the average");
    if (residual_ns > 2.0 || residual_ns < -2.0 || residual_gain > 1e-4 || residual_gain < -1e-4)
      fail("pair model residual beyond 2 ns or 0.01 %");
  endtask

  initial begin
    check_pair_loop(300.0, 1.005, 8, 6000);
    check_pair_loop(-300.0, 0.995, 8, 6000);
    check_history();
    check_holdover(3.0);
    check_holdover(15.0);
    check_holdover(3.0, 1);
    check_holdover(15.0, 1);
    check_chain_tone();
    check_model_stages();
    check_chain_model(0.0, 64, 24'h0, 0, 64 * 1024);
    check_chain_model(31.0, 64, 24'h1_8000, 0, 96 * 1024);
    check_chain_model(-47.0, 64, 24'h0_4000, 2, 160 * 1024);
    check_chain_model(12.0, 64, 24'h0, 0, 160 * 1024, 1060, 2);
    check_chain_model(-20.0, 64, 24'h0, 2, 160 * 1024, 1080, 0);
    check_chain_offset();
    check_servo();
    check_tokens();
    check_drift();
    check_resampler();
    check_oscillator();
    check_crc();
    check_parser_errors();
    check_modulator();
    check_parser();
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", failures);
    $finish;
  end

endmodule
