module tb_btm_pair_lms;
  import btm_pkg::*;
  import btm_pair_pkg::*;
  import btm_pair_model_pkg::*;
  import btm_pair_lms_model_pkg::*;

  parameter int unsigned NumChannels = 2;

  localparam int unsigned NumStreams = 2 * NumChannels;
  localparam int unsigned NumTones = 48;
  localparam real FullScale = 8388608.0;
  localparam real PeriodNs = 976.5625;
  localparam real Pi = 3.14159265358979;

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  cfg_t                                 cfg;
  cfg_t                                 cfg_gen                 [          2];
  pair_cfg_t                            pair_cfg;
  lms_cfg_t                             lms_cfg;
  logic                                 in_valid = 1'b0;
  grid_sample_t                         in_data = '0;
  logic                                 in_ready;
  logic            [       StreamW-1:0] health_stream;
  logic            [       HealthW-1:0] health = '0;
  logic                                 out_valid;
  channel_sample_t                      out_data;
  logic                                 fallback;
  logic                                 overrun;
  logic                                 trim_rd_en = 1'b0;
  logic            [      ChannelW-1:0] trim_rd_channel = '0;
  logic            [     TrimTickW-1:0] trim_rd_tick = '0;
  logic signed     [         TrimW-1:0] trim;
  logic                                 readout_rd_en = 1'b0;
  logic            [      ChannelW-1:0] readout_rd_channel = '0;
  logic            [ReadoutSelectW-1:0] readout_rd_select = '0;
  logic            [      ReadoutW-1:0] readout;

  string                                test_name = "converge";
  int unsigned                          seed = 1;
  longint                               max_cycles = 10_000_000;
  int                                   latency = 8;
  int                                   lead = -1;
  bit                                   generation = 1'b0;
  int                                   check_every = 1;
  int unsigned                          ready_pct = 100;
  int unsigned                          gap_pct = 0;
  logic                                 out_ready = 1'b1;
  int                                   rate = 0;
  int                                   mu_delay = -1;
  int                                   settle_ticks = 3000;
  int                                   restart_ticks = 3000;
  int                                   measure_ticks = 2000;
  int                                   trace_every = 0;
  int                                   update_limit = -1;
  int                                   metric_shift = -1;
  int                                   converge_count = 256;
  int                                   errors = 0;
  longint                               cycles = 0;
  int                                   checked = 0;
  int                                   readouts = 0;
  channel_sample_t                      expected                [          $];
  pair_model                            combiner;
  lms_model                             model;

  // signal of each channel: tones, B's skew (periods) and gain, B's own noise
  real                                  tone_freq               [NumChannels] [NumTones];
  real                                  tone_phase              [NumChannels] [NumTones];
  real                                  tone_amp                [NumChannels];
  real                                  skew                    [NumChannels];
  real                                  b_gain                  [NumChannels];
  real                                  noise_rms = 8.0;
  bit                                   a_bad                   [NumChannels];
  bit                                   b_bad                   [NumChannels];
  longint                               used_trim               [NumChannels] [       $];
  longint                               published               [NumChannels] [       $];
  longint                               last_used               [NumChannels];
  longint                               trim_readout            [NumChannels];
  longint                               run_ticks = 0;
  longint                               reader_tick = 0;
  int                                   lead_max = 0;
  int                                   trim_reads = 0;
  longint                               tick = 0;
  bit                                   ignore_outputs = 1'b0;

  always #1.2207 clk = ~clk;

  btm_pair #(
      .NumChannels  (NumChannels),
      .NumModulators(2),
      .Estimator    (1'b1)
  ) dut (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .cfg_gen_i           (cfg_gen),
      .pair_cfg_i          (pair_cfg),
      .lms_cfg_i           (lms_cfg),
      .converged_i         ('0),
      .in_valid_i          (in_valid),
      .in_i                (in_data),
      .in_ready_o          (in_ready),
      .health_stream_o     (health_stream),
      .health_i            (health),
      .out_valid_o         (out_valid),
      .out_o               (out_data),
      .out_ready_i         (out_ready),
      .fallback_o          (fallback),
      .trim_rd_en_i        (trim_rd_en),
      .trim_rd_channel_i   (trim_rd_channel),
      .trim_rd_tick_i      (trim_rd_tick),
      .trim_o              (trim),
      .readout_rd_en_i     (readout_rd_en),
      .readout_rd_channel_i(readout_rd_channel),
      .readout_rd_select_i (readout_rd_select),
      .readout_o           (readout),
      .overrun_o           (overrun)
  );

  // deferred write-backs, reported as coverage of the single-port rule
  int hist_deferred = 0;
  int loop_deferred = 0;
  always @(posedge clk) begin
    if (rst_n && dut.g_pair.g_estimator.u_lms.hist_defer_q) hist_deferred++;
    if (rst_n && dut.g_pair.g_estimator.u_lms.loop_defer_q) loop_deferred++;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // every output against the combiner model fed with the estimator model's gain
  always @(negedge clk) begin
    out_ready = ($urandom_range(99) < ready_pct);
    if (rst_n && out_valid && out_ready && !ignore_outputs) check_output(out_data);
    if (rst_n && overrun) begin
      $display("ERROR: overrun strobe");
      errors++;
    end
  end

  function automatic void check_output(input channel_sample_t got);
    channel_sample_t want;
    if (expected.size() == 0) begin
      $display("ERROR: unexpected output channel %0d", got.channel);
      errors++;
      return;
    end
    want = expected.pop_front();
    checked++;
    if (got !== want) begin
      if (errors < 20) begin
        $display("ERROR: tick %0d channel %0d: got sample %0d flags %b source %0d settling %b",
                 tick, got.channel, got.sample, got.flags, got.pair.source, got.pair.pair_settling);
        $display("       expected channel %0d sample %0d flags %b source %0d settling %b",
                 want.channel, want.sample, want.flags, want.pair.source, want.pair.pair_settling);
      end
      errors++;
    end
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = (real'($urandom_range(1_000_000)) + 1.0) / 1_000_002.0;
    u2 = real'($urandom_range(1_000_000)) / 1_000_000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  // band-limited noise, 0.005 to 0.225 of the 2 fs rate, rms level in dBFS
  task automatic make_signal(input int c, input real level_dbfs);
    for (int i = 0; i < NumTones; i++) begin
      tone_freq[c][i]  = 0.005 + 0.22 * real'($urandom_range(1_000_000)) / 1_000_000.0;
      tone_phase[c][i] = 2.0 * Pi * real'($urandom_range(1_000_000)) / 1_000_000.0;
    end
    set_level(c, level_dbfs);
  endtask

  task automatic set_level(input int c, input real level_dbfs);
    tone_amp[c] = FullScale * (10.0 ** (level_dbfs / 20.0)) * $sqrt(2.0 / real'(NumTones));
  endtask

  function automatic real signal_at(input int c, input real t);
    real sum;
    sum = 0.0;
    for (int i = 0; i < NumTones; i++)
    sum += $cos(2.0 * Pi * tone_freq[c][i] * t + tone_phase[c][i]);
    return tone_amp[c] * sum;
  endfunction

  function automatic longint quantize(input real value);
    longint q;
    q = longint'($floor(value + 0.5));
    return lms_model::sat24(q);
  endfunction

  // one 2 fs sample is 128 x 2^r modulator periods
  function automatic real samples_per_period();
    return 1.0 / (128.0 * real'(1 << rate));
  endfunction

  task automatic read_trim(input int c, input longint resampler_tick, output longint value);
    @(negedge clk);
    trim_rd_en = 1'b1;
    trim_rd_channel = ChannelW'(c);
    trim_rd_tick = TrimTickW'(resampler_tick);
    @(negedge clk);
    trim_rd_en = 1'b0;
    @(negedge clk);
    value = longint'(trim);
  endtask

  task automatic read_out(input int c, input int select, output longint value);
    @(negedge clk);
    readout_rd_en = 1'b1;
    readout_rd_channel = ChannelW'(c);
    readout_rd_select = ReadoutSelectW'(select);
    @(negedge clk);
    readout_rd_en = 1'b0;
    @(negedge clk);
    value = (select == ReadStatus) ? longint'(readout) : longint'($signed(readout));
  endtask

  // called at a falling edge, holds the sample until the handshake
  task automatic send(input grid_sample_t sample);
    while ($urandom_range(99) < gap_pct) @(negedge clk);
    in_valid = 1'b1;
    in_data  = sample;
    while (!in_ready) @(negedge clk);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // readouts and the trim port against the model
  task automatic check_readouts();
    longint value;
    for (int c = 0; c < NumChannels; c++) begin
      read_out(c, ReadTrim, value);
      trim_readout[c] = value;
      if (value != model.applied_trim(c)) begin
        if (errors < 20)
          $display(
              "ERROR: tick %0d channel %0d trim readout %0d, model %0d",
              tick,
              c,
              value,
              model.applied_trim(
                  c
              )
          );
        errors++;
      end
      read_out(c, ReadGain, value);
      if (value != model.applied_gain(c)) begin
        if (errors < 20)
          $display(
              "ERROR: tick %0d channel %0d gain readout %0d, model %0d",
              tick,
              c,
              value,
              model.applied_gain(
                  c
              )
          );
        errors++;
      end
      read_out(c, ReadStatus, value);
      if (value != longint'(model.state[c].status)) begin
        if (errors < 20)
          $display(
              "ERROR: tick %0d channel %0d status %02x, model %02x",
              tick,
              c,
              value,
              model.state[c].status
          );
        errors++;
      end
      readouts += 3;
    end
  endtask

  // trim used for pair tick p of the run, published at the end of block b - 2
  function automatic longint expected_trim(input int c, input longint p);
    longint block;
    block = p / PairBlock;
    return (block < 2) ? 0 : published[c][block-2];
  endfunction

  function automatic void restart_run();
    run_ticks   = 0;
    reader_tick = 0;
    for (int c = 0; c < NumChannels; c++) begin
      used_trim[c].delete();
      published[c].delete();
    end
  endfunction

  // resampler stand-in: reads ahead of the estimator by the lead, each tick once, with the
  // index of either of the tick's two resampler ticks
  task automatic read_ahead();
    longint target, port_trim;
    bit read_port;
    target = run_ticks + ((lead >= 0) ? lead : $urandom_range(PairBlock - 1));
    read_port = (tick % check_every == 0);
    while (reader_tick <= target) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (!read_port) begin
          used_trim[c].push_back(expected_trim(c, reader_tick));
          continue;
        end
        read_trim(c, 2 * reader_tick + $urandom_range(1), port_trim);
        trim_reads++;
        if (port_trim != expected_trim(c, reader_tick)) begin
          if (errors < 20)
            $display(
                "ERROR: run tick %0d channel %0d trim port %0d for tick %0d, expected %0d",
                run_ticks,
                c,
                port_trim,
                reader_tick,
                expected_trim(
                    c, reader_tick
                )
            );
          errors++;
        end
        used_trim[c].push_back(port_trim);
      end
      if (read_port && int'(reader_tick - run_ticks) > lead_max)
        lead_max = int'(reader_tick - run_ticks);
      reader_tick++;
    end
  endtask

  // one tick: B through the resampler stand-in, delayed by H6
  task automatic run_tick();
    grid_sample_t samples[NumStreams];
    tick_tag_t tag;
    longint a_q, b_q, gb;
    bit clip;
    real t, shift;

    read_ahead();

    tag = '0;
    tag.index = 32'(tick);
    for (int c = 0; c < NumChannels; c++) begin
      longint used;
      grid_sample_t a, b;
      used = (run_ticks >= latency) ? used_trim[c][run_ticks-latency] : 0;
      last_used[c] = used;
      t = real'(tick);
      shift = (real'(used) / real'(1 << 24) - skew[c]) * samples_per_period();
      a_q = quantize(signal_at(c, t));
      b_q = quantize(b_gain[c] * signal_at(c, t + shift) + noise_rms * gauss());
      a = '0;
      a.stream = StreamW'(2 * c);
      a.sample = sample_t'(a_q);
      a.flags.unstable = a_bad[c];
      a.generation = generation;
      a.tag = tag;
      b = '0;
      b.stream = StreamW'(2 * c + 1);
      b.sample = sample_t'(b_q);
      b.flags.unstable = b_bad[c];
      b.generation = generation;
      b.tag = tag;
      samples[2*c] = a;
      samples[2*c+1] = b;

      gb = model.apply_gain(c, b_q, clip);
      b.sample = sample_t'(gb);
      b.flags.clip = clip;
      expected.push_back(combiner.combine(c, a, b, model.state[c].converged, 0, 0));
      model.pair(c, a_q, gb, a_bad[c] | b_bad[c], rate);
    end

    // publication after the last tick of a block
    if (run_ticks % PairBlock == PairBlock - 1) begin
      for (int c = 0; c < NumChannels; c++) published[c].push_back(model.applied_trim(c));
    end
    run_ticks++;

    for (int s = 0; s < NumStreams; s++) send(samples[s]);

    // the hold ends once every channel is written back
    tick++;
    if (tick % check_every == 0) begin
      @(negedge clk);
      while (!in_ready) @(negedge clk);
      check_readouts();
    end
    if (trace_every > 0 && tick % trace_every == 0)
      for (int c = 0; c < NumChannels; c++)
        $display("trace tick %0d channel %0d delay %0.4f ns update %0d count %0d", tick, c,
                 delay_residual_ns(c), model.state[c].update, model.state[c].count);
  endtask

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // residuals of channel c against the true skew and gain
  function automatic real delay_residual_ns(input int c);
    return (real'(model.state[c].trim) / real'(64'd1 << 28) - skew[c]) * PeriodNs;
  endfunction

  function automatic real gain_residual(input int c);
    return real'(model.applied_gain(c)) / real'(1 << 22) * b_gain[c] - 1.0;
  endfunction

  // runs n ticks and records the worst residuals over the last `window` of them
  task automatic run_measured(input int n, input int window, output real worst_delay[NumChannels],
                              output real worst_gain[NumChannels]);
    real mean_delay[NumChannels];
    for (int c = 0; c < NumChannels; c++) mean_delay[c] = 0.0;
    for (int c = 0; c < NumChannels; c++) begin
      worst_delay[c] = 0.0;
      worst_gain[c]  = 0.0;
    end
    for (int i = 0; i < n; i++) begin
      run_tick();
      if (i >= n - window) begin
        for (int c = 0; c < NumChannels; c++) begin
          mean_delay[c] += delay_residual_ns(c) / real'(window);
          if (magnitude(delay_residual_ns(c)) > worst_delay[c])
            worst_delay[c] = magnitude(delay_residual_ns(c));
          if (magnitude(gain_residual(c)) > worst_gain[c])
            worst_gain[c] = magnitude(gain_residual(c));
        end
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      $display("channel %0d: mean delay residual %0.4f ns over %0d ticks", c, mean_delay[c],
               window);
    end
  endtask

  task automatic check_target(input string what, input real worst_delay[NumChannels],
                              input real worst_gain[NumChannels]);
    for (int c = 0; c < NumChannels; c++) begin
      $display("%s channel %0d: update %0d residual %0d count %0d energy %0d slope energy %0d",
               what, c, model.state[c].update, model.state[c].residual, model.state[c].count,
               model.state[c].energy, model.state[c].slope_energy);
      $display(
          "%s channel %0d: skew %0.1f ns gain %0.4f %%: residual delay %0.4f ns, gain %0.6f %%, converged %0d",
          what, c, skew[c] * PeriodNs, (b_gain[c] - 1.0) * 100.0, worst_delay[c],
          worst_gain[c] * 100.0, model.state[c].converged);
      if (worst_delay[c] >= 2.0 || worst_gain[c] >= 1.0e-4) begin
        $display("ERROR: %s channel %0d misses the pair target", what, c);
        errors++;
      end
      if (!model.state[c].converged) begin
        $display("ERROR: %s channel %0d not converged", what, c);
        errors++;
      end
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    restart_run();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (test_name == "sweep_readout") read_in_sweep("reset");
    else @(negedge clk);
    while (!in_ready) @(negedge clk);
  endtask

  // trim 0, gain one, status 0
  function automatic logic [ReadoutW-1:0] start_readout(input int select);
    return (select == 1) ? 32'h0040_0000 : 32'h0;
  endfunction

  // called at the falling edge where the sweep starts: one read a cycle from the last channel
  // down, so the reads meet channels that the sweep has not reached yet
  task automatic read_in_sweep(input string when);
    logic [ReadoutW-1:0] want[$];
    logic [ReadoutW-1:0] expected_value;
    for (int k = 0; k < NumChannels + 2; k++) begin
      if (k >= 2) begin
        expected_value = want.pop_front();
        readouts++;
        if (readout !== expected_value) begin
          if (errors < 20)
            $display(
                "ERROR: %s: readout %0d of the sweep (channel %0d select %0d) %08x, start value %08x",
                when,
                k - 2,
                NumChannels + 1 - k,
                (k - 2) % 4,
                readout,
                expected_value
            );
          errors++;
        end
      end
      readout_rd_en = (k < NumChannels);
      readout_rd_channel = ChannelW'(NumChannels - 1 - k);
      readout_rd_select = ReadoutSelectW'(k % 4);
      if (k < NumChannels) want.push_back(start_readout(k % 4));
      @(negedge clk);
    end
    readout_rd_en = 1'b0;
  endtask

  // stop and start: the sweep clears every channel's estimator and combiner state
  task automatic stop_start();
    cfg.run = 1'b0;
    cfg_gen[0].run = 1'b0;
    cfg_gen[1].run = 1'b0;
    repeat (20) @(negedge clk);
    cfg.run = 1'b1;
    cfg_gen[0].run = 1'b1;
    cfg_gen[1].run = 1'b1;
    model.start_all();
    combiner.restart_all();
    restart_run();
    @(negedge clk);
    while (!in_ready) @(negedge clk);
  endtask

  // reset in the middle of a tick, then traffic from the first cycle the unit accepts
  task automatic reset_in_traffic();
    grid_sample_t s;
    ignore_outputs = 1'b1;
    for (int i = 0; i < NumStreams / 2 + 1; i++) begin
      s = '0;
      s.stream = StreamW'(i);
      s.sample = sample_t'($urandom_range(2000)) - sample_t'(1000);
      send(s);
    end
    rst_n = 1'b0;
    expected.delete();
    model.start_all();
    combiner.restart_all();
    restart_run();
    repeat (3) @(negedge clk);
    ignore_outputs = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);
    while (!in_ready) @(negedge clk);
  endtask

  // readouts from the first cycle of the sweep after power-up, after a stop and start and after a
  // reset, each once the channels hold the state of a run
  task automatic test_sweep_readout();
    for (int c = 0; c < NumChannels; c++) begin
      make_signal(c, -20.0);
      skew[c]   = ((c % 2) ? -300.0 : 300.0) / PeriodNs;
      b_gain[c] = (c % 2) ? 0.995 : 1.005;
    end
    check_readouts();
    repeat (settle_ticks) run_tick();
    repeat (50) @(negedge clk);
    cfg.run = 1'b0;
    cfg_gen[0].run = 1'b0;
    cfg_gen[1].run = 1'b0;
    repeat (20) @(negedge clk);
    check_readouts();
    cfg.run = 1'b1;
    cfg_gen[0].run = 1'b1;
    cfg_gen[1].run = 1'b1;
    model.start_all();
    combiner.restart_all();
    restart_run();
    read_in_sweep("start");
    while (!in_ready) @(negedge clk);
    check_readouts();
    repeat (settle_ticks) run_tick();
    repeat (50) @(negedge clk);
    model.start_all();
    combiner.restart_all();
    do_reset();
    check_readouts();
    repeat (settle_ticks) run_tick();
  endtask

  // convergence, a stop and start, a reset in traffic, each followed by convergence again
  task automatic test_restart();
    real worst_delay[NumChannels], worst_gain[NumChannels];
    longint value;
    for (int c = 0; c < NumChannels; c++) begin
      make_signal(c, -20.0);
      skew[c]   = (300.0 - 200.0 * real'(c)) / PeriodNs;
      b_gain[c] = 1.0 + 0.005 - 0.004 * real'(c);
    end
    repeat (2000) run_tick();
    stop_start();
    for (int c = 0; c < NumChannels; c++) begin
      read_out(c, ReadTrim, value);
      if (value != 0 || model.state[c].trim != 0) begin
        $display("ERROR: channel %0d trim not cleared by the start", c);
        errors++;
      end
    end
    repeat (2000) run_tick();
    reset_in_traffic();
    for (int c = 0; c < NumChannels; c++) begin
      read_out(c, ReadGain, value);
      if (value != (64'sd1 <<< 22)) begin
        $display("ERROR: channel %0d gain not cleared by the reset", c);
        errors++;
      end
    end
    run_measured(2500, 1000, worst_delay, worst_gain);
    check_target("restart", worst_delay, worst_gain);
  endtask

  task automatic set_lms(input lms_cfg_t value);
    lms_cfg   = value;
    model.cfg = value;
    repeat (2) @(negedge clk);
  endtask

  // skews of both signs and gains of both signs, then the target
  task automatic test_converge();
    real worst_delay[NumChannels], worst_gain[NumChannels];
    int converged_at[NumChannels];
    real entry_delay[NumChannels], entry_gain[NumChannels];
    real peak_trim[NumChannels];
    for (int c = 0; c < NumChannels; c++) begin
      make_signal(c, -20.0);
      skew[c] = ((c % 2) ? -300.0 : 300.0) / PeriodNs;
      b_gain[c] = (c % 2) ? 0.995 : 1.005;
      converged_at[c] = -1;
      peak_trim[c] = 0.0;
    end
    for (int i = 0; i < settle_ticks; i++) begin
      run_tick();
      for (int c = 0; c < NumChannels; c++) begin
        real trim_ns;
        trim_ns = real'(model.state[c].trim) / real'(64'd1 << 28) * PeriodNs;
        if (magnitude(trim_ns) > magnitude(peak_trim[c])) peak_trim[c] = trim_ns;
        if (converged_at[c] < 0 && model.state[c].converged) begin
          converged_at[c] = i;
          entry_delay[c]  = delay_residual_ns(c);
          entry_gain[c]   = gain_residual(c);
        end
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      $display("channel %0d converged at tick %0d with residuals %0.3f ns and %0.5f %%", c,
               converged_at[c], entry_delay[c], entry_gain[c] * 100.0);
      $display("channel %0d: largest trim %0.1f ns for a skew of %0.1f ns", c, peak_trim[c],
               skew[c] * PeriodNs);
      if (magnitude(entry_delay[c]) >= 2.0 || magnitude(entry_gain[c]) >= 1.0e-4) begin
        $display("ERROR: channel %0d reported converged outside the pair target", c);
        errors++;
      end
      if (converged_at[c] < int'(lms_cfg.converge_count)) begin
        $display("ERROR: channel %0d converged before its count", c);
        errors++;
      end
    end
    run_measured(measure_ticks, measure_ticks, worst_delay, worst_gain);
    check_target("converge", worst_delay, worst_gain);
  endtask

  function automatic real readout_ns(input int c);
    return real'(trim_readout[c]) / real'(1 << 24) * PeriodNs;
  endfunction

  // start-up: the trim read from the unit approaches each skew without passing it by more than
  // a tenth, and a restart after an unstable flag leaves the converged trim within a tenth
  task automatic test_startup();
    real worst_delay[NumChannels], worst_gain[NumChannels];
    real peak[NumChannels], side[NumChannels], skew_ns[NumChannels], restart_worst[NumChannels];
    for (int c = 0; c < NumChannels; c++) begin
      make_signal(c, -20.0);
      skew[c] = ((c % 2) ? -300.0 : 300.0) / PeriodNs;
      b_gain[c] = (c % 2) ? 0.995 : 1.005;
      skew_ns[c] = skew[c] * PeriodNs;
      side[c] = (c % 2) ? -1.0 : 1.0;
      peak[c] = 0.0;
      restart_worst[c] = 0.0;
    end
    for (int i = 0; i < settle_ticks; i++) begin
      run_tick();
      for (int c = 0; c < NumChannels; c++)
      if (side[c] * readout_ns(c) > peak[c]) peak[c] = side[c] * readout_ns(c);
    end
    for (int c = 0; c < NumChannels; c++) begin
      $display("startup channel %0d: peak trim %0.1f ns for a skew of %0.1f ns, converged %0d", c,
               side[c] * peak[c], skew_ns[c], model.state[c].converged);
      if (peak[c] > 1.1 * magnitude(skew_ns[c])) begin
        $display("ERROR: startup channel %0d trim overshoots the skew by more than 10 %%", c);
        errors++;
      end
      if (!model.state[c].converged) begin
        $display("ERROR: startup channel %0d not converged after %0d ticks", c, settle_ticks);
        errors++;
      end
    end

    // restart after a modulator reset: B of even channels, A of odd channels
    for (int c = 0; c < NumChannels; c++) begin
      if (c % 2) a_bad[c] = 1'b1;
      else b_bad[c] = 1'b1;
    end
    repeat (50) run_tick();
    for (int c = 0; c < NumChannels; c++) begin
      a_bad[c] = 1'b0;
      b_bad[c] = 1'b0;
    end
    for (int i = 0; i < restart_ticks; i++) begin
      run_tick();
      for (int c = 0; c < NumChannels; c++)
      if (magnitude(readout_ns(c) - skew_ns[c]) > restart_worst[c])
        restart_worst[c] = magnitude(readout_ns(c) - skew_ns[c]);
    end
    for (int c = 0; c < NumChannels; c++) begin
      $display("startup channel %0d: largest trim error %0.2f ns after the restart", c,
               restart_worst[c]);
      if (restart_worst[c] > 0.1 * magnitude(skew_ns[c])) begin
        $display("ERROR: startup channel %0d trim left the skew by more than 10 %% on restart", c);
        errors++;
      end
    end
    run_measured(1000, 1000, worst_delay, worst_gain);
    check_target("startup", worst_delay, worst_gain);
  endtask

  // below the energy threshold nothing moves, then the level rises
  task automatic test_low_energy();
    real worst_delay[NumChannels], worst_gain[NumChannels];
    longint value;
    for (int c = 0; c < NumChannels; c++) begin
      make_signal(c, -75.0);
      skew[c]   = ((c % 2) ? -300.0 : 300.0) / PeriodNs;
      b_gain[c] = (c % 2) ? 0.995 : 1.005;
    end
    noise_rms = 0.5;
    repeat (600) run_tick();
    for (int c = 0; c < NumChannels; c++) begin
      if (model.state[c].trim != 0 || model.state[c].gain != 64'sh4000_0000 ||
          model.state[c].converged) begin
        $display("ERROR: channel %0d moved below the energy threshold", c);
        errors++;
      end
      read_out(c, ReadStatus, value);
      if (value[1]) begin
        $display("ERROR: channel %0d reports energy above the threshold", c);
        errors++;
      end
    end
    if (model.updates != 0) begin
      $display("ERROR: %0d updates below the threshold", model.updates);
      errors++;
    end
    for (int c = 0; c < NumChannels; c++) set_level(c, -20.0);
    noise_rms = 8.0;
    repeat (3000) run_tick();
    run_measured(1500, 1500, worst_delay, worst_gain);
    check_target("low energy then -20 dBFS", worst_delay, worst_gain);
  endtask

  // B of channel 0 and A of channel 1 unstable while the trim converges
  task automatic test_unstable();
    real worst_delay[NumChannels], worst_gain[NumChannels];
    longint trim_before[NumChannels], gain_before[NumChannels];
    int converged_at;
    for (int c = 0; c < NumChannels; c++) begin
      make_signal(c, -20.0);
      skew[c]   = ((c % 2) ? -300.0 : 300.0) / PeriodNs;
      b_gain[c] = (c % 2) ? 0.995 : 1.005;
    end
    repeat (150) run_tick();
    for (int c = 0; c < NumChannels; c++) begin
      if (model.state[c].trim == 0) begin
        $display("ERROR: channel %0d trim has not started to move", c);
        errors++;
      end
      trim_before[c] = model.applied_trim(c);
      gain_before[c] = model.applied_gain(c);
      if (c % 2) a_bad[c] = 1'b1;
      else b_bad[c] = 1'b1;
    end
    for (int i = 0; i < 200; i++) begin
      run_tick();
      for (int c = 0; c < NumChannels; c++) begin
        if (model.applied_trim(
                c
            ) != trim_before[c] || model.applied_gain(
                c
            ) != gain_before[c]) begin
          $display("ERROR: channel %0d updated while flagged", c);
          errors++;
        end
        if (model.state[c].converged) begin
          $display("ERROR: channel %0d converged while flagged", c);
          errors++;
        end
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      a_bad[c] = 1'b0;
      b_bad[c] = 1'b0;
    end
    converged_at = -1;
    for (int i = 0; i < 3000; i++) begin
      run_tick();
      if (converged_at < 0 && model.state[0].converged) converged_at = i;
    end
    $display("channel 0 converged again %0d ticks after the restart", converged_at);

    // a converged pair loses B: the output moves to A alone without a step
    begin
      real step_sum, signal_sum;
      step_sum   = 0.0;
      signal_sum = 0.0;
      for (int i = 0; i < 200; i++) begin
        real a_value, b_value;
        a_value = signal_at(0, real'(tick));
        run_tick();
        b_value = b_gain[0] * real'(model.applied_gain(
            0
        )) / real'(1 << 22) * signal_at(
            0,
            real'(tick - 1) + (real'(last_used[0]) / real'(1 << 24) - skew[0]) * samples_per_period()
        );
        step_sum += (0.5 * (a_value + b_value) - a_value) ** 2;
        signal_sum += a_value ** 2;
      end
      $display("step from the average to A alone: %0.1f dB of the signal", 10.0 * $log10
               (step_sum / signal_sum + 1.0e-30));
      if (step_sum / signal_sum > 1.0e-6) begin
        $display("ERROR: leaving the average would step by more than -60 dB");
        errors++;
      end
    end
    b_bad[0] = 1'b1;
    repeat (50) run_tick();
    b_bad[0] = 1'b0;
    repeat (2500) run_tick();
    run_measured(1000, 1000, worst_delay, worst_gain);
    check_target("unstable and restart", worst_delay, worst_gain);
  endtask

  // large skew, near full scale, and a gain beyond the limit
  task automatic test_limits();
    for (int c = 0; c < NumChannels; c++) begin
      make_signal(c, -12.0);
      skew[c]   = ((c % 2) ? -2.5 : 2.5);
      b_gain[c] = (c % 2) ? 0.97 : 0.7;
    end
    noise_rms = 0.5;
    repeat (4000) run_tick();
    for (int c = 0; c < NumChannels; c++) begin
      $display("limits channel %0d: trim %0.4f periods (skew %0.4f), gain %0.6f, converged %0d", c,
               real'(model.applied_trim(c)) / real'(1 << 24), skew[c], real'(model.applied_gain(c
               )) / real'(1 << 22), model.state[c].converged);
    end

    // the gain stops at its limit, the residual then keeps the channel unconverged
    if (model.state[0].gain != 64'sh5000_0000 || model.state[0].converged) begin
      $display("ERROR: channel 0 gain not held at its upper limit, or converged");
      errors++;
    end
    if (NumChannels > 1) begin
      if (magnitude(delay_residual_ns(1)) > 2.0 || !model.state[1].converged) begin
        $display("ERROR: channel 1 large skew not followed");
        errors++;
      end
    end
  endtask

  // reads of channel c issued in back-to-back cycles from the negedge after the last handshake of
  // a tick, on the readout port (live trim) or on the trim port; result k belongs to the read
  // sampled at the k-th rising edge after that negedge
  task automatic read_burst(input int c, input bit trim_port, input longint resampler_tick,
                            input int count, output longint values[$]);
    values.delete();
    for (int k = 0; k < count + 2; k++) begin
      if (k >= 2) values.push_back(trim_port ? longint'(trim) : longint'($signed(readout)));
      if (k < count) begin
        trim_rd_en = trim_port;
        trim_rd_channel = ChannelW'(c);
        trim_rd_tick = TrimTickW'(resampler_tick);
        readout_rd_en = !trim_port;
        readout_rd_channel = ChannelW'(c);
        readout_rd_select = ReadoutSelectW'(ReadTrim);
      end else begin
        trim_rd_en = 1'b0;
        readout_rd_en = 1'b0;
      end
      @(negedge clk);
    end
  endtask

  // trim reads in the cycle that writes back the last pair of a block, so that it publishes the
  // slot that a read of the same block selects. the cycle of the write-back is found first from
  // the live trim readout, which shows a write-back from the next cycle on. a read of the block's
  // own last tick (lead 0) must still return the value of block b - 2, and a read of the next
  // block the value of block b - 1
  task automatic test_read_at_publish();
    longint values[$], old_trim, new_trim, want;
    int c, write_at, block_ends, distinct;
    c = NumChannels - 1;
    for (int ch = 0; ch < NumChannels; ch++) begin
      make_signal(ch, -20.0);
      skew[ch]   = ((ch % 2) ? -300.0 : 300.0) / PeriodNs;
      b_gain[ch] = (ch % 2) ? 0.995 : 1.005;
    end
    check_every = 1;
    repeat (100) run_tick();

    // run_tick returns at the negedge after the last handshake when it makes no check
    check_every = 1 << 20;
    write_at = -1;
    for (int i = 0; i < 50 && write_at < 0; i++) begin
      old_trim = model.applied_trim(c);
      run_tick();
      new_trim = model.applied_trim(c);
      if (old_trim == new_trim) continue;
      read_burst(c, 1'b0, 0, 40, values);
      for (int k = 0; k < values.size(); k++) begin
        if (values[k] == new_trim && write_at < 0) write_at = k - 1;
        if (values[k] != ((write_at < 0) ? old_trim : new_trim)) begin
          $display("ERROR: tick %0d live trim readout %0d at cycle %0d, model %0d then %0d", tick,
                   values[k], k, old_trim, new_trim);
          errors++;
        end
      end
    end
    $display("write-back of channel %0d in cycle %0d after the last handshake of its tick", c,
             write_at);
    if (write_at < 1) begin
      $display("ERROR: no write-back found from the live trim readout");
      errors++;
      return;
    end

    block_ends = 0;
    distinct = 0;
    while (block_ends < 16) begin
      while (run_ticks % PairBlock != PairBlock - 1) run_tick();
      run_tick();
      if (block_ends % 2 == 0) begin
        // lead 0 up to the write-back itself
        read_burst(c, 1'b1, 2 * (run_ticks - 1) + 1, write_at + 1, values);
        want = expected_trim(c, run_ticks - 1);
        if (want != published[c][(run_ticks-1)/PairBlock]) distinct++;
        for (int k = write_at - 1; k <= write_at; k++) begin
          trim_reads++;
          if (values[k] != want) begin
            $display("ERROR: tick %0d lead 0 trim read in cycle %0d: %0d, block b - 2 %0d", tick, k,
                     values[k], want);
            errors++;
          end
        end
      end else begin
        // next block, around the write-back
        read_burst(c, 1'b1, 2 * run_ticks, write_at + 2, values);
        want = expected_trim(c, run_ticks);
        for (int k = write_at - 1; k <= write_at + 1; k++) begin
          trim_reads++;
          if (values[k] != want) begin
            $display("ERROR: tick %0d trim read of the next block in cycle %0d: %0d, block b - 1 %0d",
                     tick, k, values[k], want);
            errors++;
          end
        end
      end
      block_ends++;
    end
    $display("%0d block ends read at their write-back, %0d where blocks b and b - 2 differ",
             block_ends, distinct);
    if (distinct < 4) begin
      $display("ERROR: the trim did not move enough to tell the blocks apart");
      errors++;
    end
    check_every = 1;
    repeat (4) run_tick();
  endtask

  // generation and rate changes inside a run, off the block boundaries
  task automatic test_generation();
    real worst_delay[NumChannels], worst_gain[NumChannels];
    for (int c = 0; c < NumChannels; c++) begin
      make_signal(c, -20.0);
      skew[c]   = ((c % 2) ? -300.0 : 300.0) / PeriodNs;
      b_gain[c] = (c % 2) ? 0.995 : 1.005;
    end
    repeat (1203) run_tick();
    generation = 1'b1;
    cfg_gen[1].rate = RateW'(1);
    rate = 1;
    repeat (1500) run_tick();
    generation = 1'b0;
    cfg_gen[0].rate = RateW'(0);
    rate = 0;
    repeat (1009) run_tick();
    run_measured(1500, 1500, worst_delay, worst_gain);
    check_target("generation", worst_delay, worst_gain);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("lead=%d", lead));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("mu_delay=%d", mu_delay));
    void'($value$plusargs("settle_ticks=%d", settle_ticks));
    void'($value$plusargs("restart_ticks=%d", restart_ticks));
    void'($value$plusargs("measure_ticks=%d", measure_ticks));
    void'($value$plusargs("trace_every=%d", trace_every));
    void'($value$plusargs("update_limit=%d", update_limit));
    void'($value$plusargs("metric_shift=%d", metric_shift));
    void'($value$plusargs("converge_count=%d", converge_count));
    void'($value$plusargs("check_every=%d", check_every));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($urandom(seed));
    combiner = new(NumChannels, 2);
    model = new(NumChannels);
    cfg = '0;
    cfg.run = 1'b1;
    cfg.rate = RateW'(rate);
    cfg_gen[0] = cfg;
    cfg_gen[1] = cfg;
    pair_cfg.crossfade_length = 16'd32;
    pair_cfg.disagree_limit = 24'h10_0000;
    pair_cfg.disagree_time = 16'd1000;
    combiner.crossfade_length = 32;
    combiner.limit = 24'h10_0000;
    combiner.disagree_time = 1000;
    lms_cfg = DefaultLmsCfg;
    lms_cfg.converge_count = ConvergeCountW'(converge_count);
    if (mu_delay >= 0) lms_cfg.mu_delay = ShiftW'(mu_delay);
    if (update_limit >= 0) lms_cfg.update_limit = EnergyW'(update_limit);
    if (metric_shift >= 0) lms_cfg.metric_shift = ShiftW'(metric_shift);
    model.cfg = lms_cfg;
    foreach (a_bad[c]) begin
      a_bad[c] = 1'b0;
      b_bad[c] = 1'b0;
      trim_readout[c] = 0;
    end
    repeat (4) @(negedge clk);
    do_reset();

    case (test_name)
      "converge": test_converge();
      "startup": test_startup();
      "low_energy": test_low_energy();
      "unstable": test_unstable();
      "limits": test_limits();
      "restart": test_restart();
      "generation": test_generation();
      "read_at_publish": test_read_at_publish();
      "sweep_readout": test_sweep_readout();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (50) @(negedge clk);
    if (expected.size() != 0) begin
      $display("ERROR: %0d outputs missing", expected.size());
      errors++;
    end
    $display("%0d ticks, %0d outputs and %0d readouts checked, %0d model updates, %0d cycles",
             tick, checked, readouts, model.updates, cycles);
    $display("deferred write-backs: %0d history, %0d loop state", hist_deferred, loop_deferred);
    $display("%0d trim reads checked, largest lead %0d ticks", trim_reads, lead_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
