// the model finishes a pair tick, and the design gets half a tick to follow it
task automatic pair_sync(output longint tick);
  longint previous;
  forever begin
    previous = model.pair_ticks;
    while (model.pair_ticks == previous) @(posedge clk);
    tick = model.pair_ticks;
    repeat (25600 << active_rate) @(posedge clk);
    if (model.pair_ticks == tick) return;
  end
endtask

// settings take effect from the next pair, so they are written between two ticks
task automatic write_pair_settings(input pair_setting_t setting);
  longint tick;
  pair_sync(tick);
  host.write(RegPairLmsStep, {
             16'h0,
             4'(setting.metric_shift),
             4'(setting.energy_shift),
             4'(setting.mu_delay),
             4'(setting.mu_gain)
             });
  host.write(RegPairLmsEnergy, 32'(setting.energy_threshold));
  host.write(RegPairLmsSlope, 32'(setting.slope_threshold));
  host.write(RegPairLmsUpdateLimit, 32'(setting.update_limit));
  host.write(RegPairLmsResidualLimit, 32'(setting.residual_limit));
  host.write(RegPairLmsCount, 32'(setting.converge_count));
  host.write(RegPairCrossfade, 32'(setting.crossfade_length));
  host.write(RegPairDisagreeLimit, 32'(setting.disagree_limit));
  host.write(RegPairDisagreeTime, 32'(setting.disagree_time));
  if (model.pair_ticks != tick) fail("pair settings were written across a pair tick");
  model.set_pair(setting);
  pair_setting = setting;
endtask

task automatic read_pair(input int unsigned c, input int unsigned select, output bit [31:0] value);
  bit [31:0] first;
  host.write(RegPairRead, {22'h0, 2'(select), 1'b0, 7'(c)});
  read_register(RegPairReadData, first);
  repeat (4) @(posedge clk);
  read_register(RegPairReadData, value);
  if (first != value) begin
    if (late_readouts < 3)
      fail($sformatf("PAIR_READ_DATA %08h in the access after PAIR_READ, %08h later", first, value));
    else errors++;
    late_readouts++;
  end
endtask

// PAIR_READ read back with no idle cycle after each write. bit 31 is high only in the cycle after
// the write's access cycle, before the first access cycle of any read, so every read returns it low.
// select 3 answers zero, and the estimator takes channel and select from pwdata whatever the
// strobes while the fields keep the bytes left unstrobed
task automatic check_pair_read_register();
  longint tick;
  bit [31:0] written, value, answer;
  bit write_error, read_error;
  btm_pair_estimator expected;
  pair_sync(tick);
  for (int c = 0; c < C; c++) begin
    for (int select = 0; select < 4; select++) begin
      written = {22'h0, 2'(select), 1'b0, 7'(c)};
      host.write_read(RegPairRead, written, 4'hf, RegPairRead, value, write_error, read_error);
      if (write_error || read_error)
        fail($sformatf(
             "PAIR_READ write %08h: pslverr on the write %0d, on the read %0d",
             written,
             write_error,
             read_error
             ));
      if (value != written)
        fail($sformatf("PAIR_READ reads %08h right after a write of %08h", value, written));
      if (select == 3) begin
        read_register(RegPairReadData, answer);
        if (answer != 0)
          fail($sformatf("PAIR_READ_DATA %08h for select 3, channel %0d", answer, c));
      end
    end
  end

  // byte lanes
  expected = model.pair[0].estimator;
  host.write_read(RegPairRead, {22'h0, 2'(PairSelectGain), 1'b0, 7'h0}, 4'b0001, RegPairRead, value,
                  write_error, read_error);
  read_register(RegPairReadData, answer);
  if (write_error || read_error || value != {22'h0, 2'd3, 1'b0, 7'h0} ||
      answer != 32'(expected.gain_out()))
    fail($sformatf(
         "PAIR_READ with lane 0 alone: pslverr %0d %0d, reads %08h, data %08h, model gain %06h",
         write_error,
         read_error,
         value,
         answer,
         expected.gain_out()
         ));
  host.write_read(RegPairRead, {22'h0, 2'(PairSelectStatus), 1'b0, 7'h0}, 4'b0010, RegPairRead,
                  value, write_error, read_error);
  read_register(RegPairReadData, answer);
  if (write_error || read_error || value != {22'h0, 2'(PairSelectStatus), 1'b0, 7'h0} ||
      answer != expected.status())
    fail($sformatf(
         "PAIR_READ with lane 1 alone: pslverr %0d %0d, reads %08h, data %08h, model status %0h",
         write_error,
         read_error,
         value,
         answer,
         expected.status()
         ));
  if (model.pair_ticks != tick) fail("PAIR_READ checks were taken across a pair tick");
  $display("pair read register: %0d channels, selects 0 to 3 and single lanes read back", C);
endtask

// readouts of every channel against the model, between two pair ticks
task automatic check_pair_readouts(input string when, input bit show = 1);
  longint tick;
  bit [31:0] trim, gain, status;
  btm_pair_estimator expected;
  pair_sync(tick);
  for (int c = 0; c < C; c++) begin
    expected = model.pair[c].estimator;
    read_pair(c, PairSelectTrim, trim);
    read_pair(c, PairSelectGain, gain);
    read_pair(c, PairSelectStatus, status);
    readout_checks++;
    if (trim != 32'(expected.trim_out()) || gain != 32'(expected.gain_out()) ||
        status != expected.status())
      fail($sformatf(
           "%s, channel %0d after pair tick %0d: trim %0d gain %06h status %0h, model %0d %06h %0h",
           when,
           c,
           tick,
           signed'(trim),
           gain,
           status,
           expected.trim_out(),
           expected.gain_out(),
           expected.status()
           ));
    if (show)
      $display(
          "pair %s: channel %0d tick %0d trim %.3f ns (residual %.3f ns) gain %.6f (residual %.5f %%) status %0h",
          when, c, tick, trim_ns(signed'(trim)), trim_ns(signed'(trim)) - pair_skew_s[c] * 1e9,
          real'(signed'(gain)) / GainOneReadout,
          (real'(signed'(gain)) / GainOneReadout * pair_gain_b[c] - 1.0) * 100.0, status);
  end
  if (model.pair_ticks != tick) fail("pair readouts were taken across a pair tick");
endtask

// b lags a by the skew and has its own gain, and both see the same signal
task automatic set_pair_signal(input real skew_ns, input real gain_b, input bit noise,
                               input real level_dbfs, input real tone_hz = 500.0);
  btm_rng noise_rng;
  real high_hz;
  noise_rng = new(seed + 101);
  high_hz = 0.4 * 4000.0 / real'(1 << plusarg_int("rate", 0));
  for (int c = 0; c < C; c++) begin
    modulator_a[c].tones = new();
    if (noise) begin
      modulator_a[c].tones.add_noise($pow(10.0, level_dbfs / 20.0), 48, high_hz / 40.0, high_hz,
                                     noise_rng);
      board.tone_frequency[c] = 0.0;
    end else begin
      modulator_a[c].tones.add($pow(10.0, level_dbfs / 20.0), tone_hz * (1.0 + 0.1 * c), 0.3 * c);
      board.tone_frequency[c] = tone_hz * (1.0 + 0.1 * c);
      board.tone_amplitude[c] = $pow(10.0, level_dbfs / 20.0);
    end
    modulator_b[c].tones = modulator_a[c].tones;
    set_pair_channel(c, skew_ns, gain_b);
  end
endtask

// bring-up at r with a 64-tap bank, linear unless +minimum, the pair settings written before the
// first pulse. the linear bank's lead holds the first pair tick back by 75 ticks, 31 M cycles at r = 4
task automatic start_pair(input int unsigned rate, input pair_setting_t setting);
  bring_up(default_period_ms(rate) * 1e-3);
  prepare_bank(0, 64, 1'(plusarg_int("minimum", 0)));
  program_pair(setting);
  start_first(rate, 0, 200, default_period_ms(rate));
endtask

task automatic program_pair(input pair_setting_t setting);
  host.write(RegPairLmsStep, {
             16'h0,
             4'(setting.metric_shift),
             4'(setting.energy_shift),
             4'(setting.mu_delay),
             4'(setting.mu_gain)
             });
  host.write(RegPairLmsEnergy, 32'(setting.energy_threshold));
  host.write(RegPairLmsSlope, 32'(setting.slope_threshold));
  host.write(RegPairLmsUpdateLimit, 32'(setting.update_limit));
  host.write(RegPairLmsResidualLimit, 32'(setting.residual_limit));
  host.write(RegPairLmsCount, 32'(setting.converge_count));
  host.write(RegPairCrossfade, 32'(setting.crossfade_length));
  host.write(RegPairDisagreeLimit, 32'(setting.disagree_limit));
  host.write(RegPairDisagreeTime, 32'(setting.disagree_time));
  model.set_pair(setting);
  pair_setting = setting;
endtask

task automatic wait_pair_converged(input int unsigned max_checks, input int unsigned spacing = 16);
  bit [31:0] status;
  bit all;
  longint tick;
  for (int i = 0; i < max_checks; i++) begin
    repeat (spacing) pair_sync(tick);
    if (trace_every != 0 && i % trace_every == trace_every - 1) check_pair_readouts("converging");
    all = 1;
    for (int c = 0; c < C; c++) begin
      read_pair(c, PairSelectStatus, status);
      if (status[0] != model.pair[c].estimator.converged)
        fail($sformatf("channel %0d converged %0d at pair tick %0d, model %0d", c, status[0], tick,
                       model.pair[c].estimator.converged));
      all &= status[0];
    end
    if (all) begin
      $display("pair: every channel converged at pair tick %0d", tick);
      return;
    end
  end
  check_pair_readouts("not converged");
  fail($sformatf("no convergence within %0d pair ticks", spacing * max_checks));
endtask

// residuals of the readouts against the true skew and gain, worst over a number of checks
task automatic measure_pair_residual(input int unsigned checks, input int unsigned spacing,
                                     input real delay_limit_ns, input real gain_limit);
  real worst_delay, worst_gain, delay, gain_error, sum_delay;
  real channel_delay[C], channel_gain[C], channel_sum[C];
  longint tick;
  bit [31:0] trim, gain;
  worst_delay = 0.0;
  worst_gain = 0.0;
  sum_delay = 0.0;
  foreach (channel_delay[c]) begin
    channel_delay[c] = 0.0;
    channel_gain[c]  = 0.0;
    channel_sum[c]   = 0.0;
  end
  for (int i = 0; i < checks; i++) begin
    repeat (spacing - 1) pair_sync(tick);
    check_pair_readouts("measure", 0);
    for (int c = 0; c < C; c++) begin
      read_pair(c, PairSelectTrim, trim);
      read_pair(c, PairSelectGain, gain);
      delay = trim_ns(signed'(trim)) - pair_skew_s[c] * 1e9;
      gain_error = real'(signed'(gain)) / GainOneReadout * pair_gain_b[c] - 1.0;
      sum_delay += delay;
      channel_sum[c] += delay;
      if (magnitude(delay) > worst_delay) worst_delay = magnitude(delay);
      if (magnitude(gain_error) > worst_gain) worst_gain = magnitude(gain_error);
      if (magnitude(delay) > channel_delay[c]) channel_delay[c] = magnitude(delay);
      if (magnitude(gain_error) > channel_gain[c]) channel_gain[c] = magnitude(gain_error);
    end
  end
  if (C > 1)
    for (int c = 0; c < C; c++)
      $display("pair residual, channel %0d (skew %.1f ns, gain %.4f): worst delay %.3f ns, mean %.3f ns, worst gain %.5f %%",
               c, pair_skew_s[c] * 1e9, pair_gain_b[c], channel_delay[c],
               channel_sum[c] / real'(checks), channel_gain[c] * 100.0);
  $display("pair residual over %0d checks %0d ticks apart: worst delay %.3f ns, mean %.3f ns, worst gain %.5f %%",
           checks, spacing, worst_delay, sum_delay / real'(checks * C), worst_gain * 100.0);
  if (worst_delay > delay_limit_ns)
    fail($sformatf("pair delay residual %.3f ns beyond %.1f ns", worst_delay, delay_limit_ns));
  if (worst_gain > gain_limit)
    fail($sformatf("pair gain residual %.5f %% beyond %.4f %%", worst_gain * 100.0,
                   gain_limit * 100.0));
endtask

task automatic start_record_fit();
  make_differentiator();
  for (int c = 0; c < C; c++) begin
    fit_y[c].delete();
    fit_a[c].delete();
    foreach (fit_sum[c][i]) fit_sum[c][i] = 0.0;
  end
  fit_active = 1;
endtask

task automatic report_record_fit(input real delay_limit_ns, input real gain_limit);
  real determinant, half_gain, slope, delay_ns, gain_error;
  fit_active = 0;
  for (int c = 0; c < C; c++) begin
    fit_flush(c);
    determinant = fit_sum[c][0] * fit_sum[c][2] - fit_sum[c][1] * fit_sum[c][1];
    if (fit_sum[c][0] == 0.0 || determinant <= 0.0) begin
      fail($sformatf("channel %0d: no averaged records to fit", c));
      continue;
    end
    half_gain = (fit_sum[c][3] * fit_sum[c][2] - fit_sum[c][4] * fit_sum[c][1]) / determinant;
    slope = (fit_sum[c][0] * fit_sum[c][4] - fit_sum[c][1] * fit_sum[c][3]) / determinant;
    gain_error = 2.0 * half_gain;
    delay_ns = -2.0 * slope * output_interval_s(active_rate) * 1e9;
    $display("pair residual from the records, channel %0d: delay %.3f ns, gain %.5f %%", c,
             delay_ns, gain_error * 100.0);
    if (magnitude(delay_ns) > delay_limit_ns)
      fail($sformatf("channel %0d: record delay residual %.3f ns", c, delay_ns));
    if (magnitude(gain_error) > gain_limit)
      fail($sformatf("channel %0d: record gain residual %.5f %%", c, gain_error * 100.0));
  end
endtask

// the trim readout of every channel after every pair tick, on the way in: it must never pass
// the skew by more than the bound
task automatic watch_trim_bound(input real bound, input int unsigned ticks);
  longint tick, peak_tick[C];
  bit [31:0] trim;
  real toward, peak[C];
  foreach (peak[c]) begin
    peak[c] = 0.0;
    peak_tick[c] = 0;
  end
  for (int i = 0; i < ticks; i++) begin
    pair_sync(tick);
    for (int c = 0; c < C; c++) begin
      read_pair(c, PairSelectTrim, trim);
      if (trim != 32'(model.pair[c].estimator.trim_out()))
        fail($sformatf("channel %0d after pair tick %0d: trim %0d, model %0d", c, tick,
                       signed'(trim), model.pair[c].estimator.trim_out()));
      toward = pair_skew_s[c] < 0.0 ? -trim_ns(signed'(trim)) : trim_ns(signed'(trim));
      if (toward > peak[c]) begin
        peak[c] = toward;
        peak_tick[c] = tick;
      end
    end
  end
  for (int c = 0; c < C; c++) begin
    $display("pair trim bound: channel %0d peaks at %.1f ns toward a skew of %.1f ns, pair tick %0d",
             c, peak[c], magnitude(pair_skew_s[c] * 1e9), peak_tick[c]);
    if (peak[c] > bound * magnitude(pair_skew_s[c] * 1e9))
      fail($sformatf("channel %0d: the trim reaches %.1f ns, beyond %.2f times the skew", c,
                     peak[c], bound));
  end
endtask

// 300 ns and 0.5 % on band-limited noise at -20 dBFS with quick settings: trim and gain move
// toward the truth, and every record and readout matches the model
task automatic test_pair_short();
  bit [31:0] trim, gain;
  real first_delay, last_delay;
  set_pair_signal(plusarg_real("skew_ns", 300.0), plusarg_real("gain_b", 1.005), 1, -20.0);
  start_pair(0, quick_pair_setting());
  if ($test$plusargs("trim_bound")) watch_trim_bound(plusarg_real("trim_bound", 1.1),
                                                     plusarg_int("bound_ticks", 240));
  run_records(8);
  check_pair_readouts("start");
  check_pair_read_register();
  read_pair(0, PairSelectTrim, trim);
  first_delay = trim_ns(signed'(trim)) - pair_skew_s[0] * 1e9;
  for (int k = 0; k < plusarg_int("checks", 6); k++) begin
    run_records(plusarg_int("records", 16));
    check_pair_readouts($sformatf("check %0d", k));
  end
  read_pair(0, PairSelectTrim, trim);
  read_pair(0, PairSelectGain, gain);
  last_delay = trim_ns(signed'(trim)) - pair_skew_s[0] * 1e9;
  $display("pair short: trim residual %.1f ns at the first check, %.1f ns at the last", first_delay,
           last_delay);
  if (magnitude(last_delay) > 0.1 * magnitude(pair_skew_s[0] * 1e9))
    fail($sformatf("trim residual still %.1f ns at the end", last_delay));
  if (magnitude(real'(signed'(gain)) / GainOneReadout * pair_gain_b[0] - 1.0) > 1e-3)
    fail("gain residual still above 0.1 %");
endtask

// the pair target at rate r: quick settings, then the default steps by register writes, then the
// residuals of the readouts and of the records once converged
task automatic test_pair_target();
  int unsigned rate;
  pair_setting_t setting;
  rate = plusarg_int("rate", 0);
  set_pair_signal(300.0, 1.005, 1, -20.0);
  setting = quick_pair_setting();
  setting.metric_shift = plusarg_int("metric_shift", 6);
  setting.converge_count = plusarg_int("converge_count", 1024);
  start_pair(rate, setting);
  run_records(plusarg_int("quick_records", 80 >> rate));
  check_pair_readouts("quick steps");
  setting.mu_gain = 6;
  setting.mu_delay = plusarg_int("mu_delay", 8);
  setting.update_limit = plusarg_int("update_limit", 8192);
  write_pair_settings(setting);
  wait_pair_converged(plusarg_int("converge_checks", 200));
  start_record_fit();
  measure_pair_residual(plusarg_int("checks", 32), 16, 2.0, 1e-4);
  report_record_fit(2.0, 1e-4);
endtask

// the pair target at a slow rate, brought in as a host would: quick steps with a short start-up
// hold and a short count until the channel converges, then the rate's own settings from the
// interface document, and the residuals once the last quick updates have reached the resampler.
// the count of 16,384 clears the converged bit again, but the combiner keeps the average
task automatic test_pair_slow();
  pair_setting_t setting;
  longint tick;
  set_pair_signal(300.0, 1.005, 1, -20.0);
  setting = quick_pair_setting();
  setting.energy_shift = plusarg_int("quick_energy_shift", 4);
  setting.metric_shift = plusarg_int("quick_metric_shift", 3);
  setting.converge_count = plusarg_int("quick_count", 32);
  setting.crossfade_length = plusarg_int("crossfade", 16);
  start_pair(plusarg_int("rate", 4), setting);
  wait_pair_converged(plusarg_int("converge_checks", 100), plusarg_int("poll_ticks", 4));
  check_pair_readouts("quick steps");

  setting.mu_gain = 6;
  setting.mu_delay = plusarg_int("mu_delay", 14);
  setting.energy_shift = 6;
  setting.metric_shift = plusarg_int("metric_shift", 8);
  setting.update_limit = plusarg_int("update_limit", 128);
  setting.converge_count = plusarg_int("converge_count", 16384);
  write_pair_settings(setting);
  $display("pair: rate settings from pair tick %0d", model.pair_ticks);
  repeat (plusarg_int("settle_ticks", 32)) pair_sync(tick);
  check_pair_readouts("settled");
  for (int c = 0; c < C; c++)
    if (model.pair[c].source != PairAverage)
      fail($sformatf("channel %0d not averaging after the change of settings", c));

  start_record_fit();
  measure_pair_residual(plusarg_int("checks", 16), plusarg_int("spacing", 8), 2.0, 1e-4);
  report_record_fit(2.0, 1e-4);
  for (int c = 0; c < C; c++)
    if (model.pair[c].source != PairAverage) fail($sformatf("channel %0d left the average", c));
endtask

// below the energy threshold nothing moves: trim 0, gain one, no convergence, then the signal
// rises and the loop starts
task automatic test_pair_low_energy();
  set_pair_signal(300.0, 1.005, 1, plusarg_real("level_dbfs", -80.0));
  start_pair(0, quick_pair_setting());
  for (int k = 0; k < plusarg_int("checks", 4); k++) begin
    run_records(8);
    check_pair_readouts("quiet");
    if (model.pair[0].estimator.trim_out() != 0 || model.pair[0].estimator.gain_out() != 24'h40_0000 ||
        model.pair[0].estimator.energy_ok)
      fail("the estimator moved below the energy threshold");
  end
  set_pair_signal(300.0, 1.005, 1, -20.0);
  run_records(16);
  check_pair_readouts("loud");
  if (model.pair[0].estimator.trim_out() == 0) fail("the trim did not move above the threshold");
endtask

task automatic start_step_watch();
  foreach (worst_step_ns[c]) worst_step_ns[c] = 0.0;
  step_watch = 1;
endtask

task automatic end_step_watch(input string name, input real limit_ns);
  step_watch = 0;
  foreach (worst_step_ns[c]) begin
    $display("step watch %s: channel %0d, largest departure from a alone %.3f ns", name, c,
             worst_step_ns[c]);
    if (worst_step_ns[c] > limit_ns)
      fail($sformatf("%s: channel %0d departs from a alone by %.3f ns", name, c, worst_step_ns[c]));
  end
endtask

// convergence on a tone, then the crossfade into the average: the output never departs from a
// alone by more than the residual, and the tone's recurrence holds on every record
task automatic test_pair_crossfade();
  set_pair_signal(300.0, 1.005, 0, -12.0);
  start_pair(0, quick_pair_setting());
  run_records(16);
  start_step_watch();
  wait_pair_converged(plusarg_int("converge_checks", 100));
  run_records(plusarg_int("crossfade_records", 40));
  check_pair_readouts("averaged");
  end_step_watch("through the crossfade", 1.0);
  for (int c = 0; c < C; c++)
    if (last_status[c][5:4] != 2'd2) fail($sformatf("channel %0d not averaging", c));
endtask

// b of channel 0 lost halfway through convergence: a alone continues, the trim is frozen and the
// channel restarts after the reset pulse. then, once converged and averaged, a of the last channel
// is lost and b alone continues without a step. that detection leaves a flagged for a long blanking
// time without a reset pulse, so b alone lasts long enough to be measured past the stuck words
task automatic test_pair_unstable();
  bit [31:0] frozen;
  bit [31:0] status;
  bit [31:0] value;
  real tone_hz;
  set_pair_signal(300.0, 1.005, 0, -12.0);
  start_pair(0, quick_pair_setting());
  host.write(RegResetCtrl, 32'h1);
  model.limits.auto_reset = 1;
  host.write(RegIrqEnable, 32'h1 << IrqInstability);
  run_records(plusarg_int("half_records", 40));
  check_pair_readouts("halfway");
  start_step_watch();

  // b of channel 0 oscillates until the detector pulses its reset, and the trim holds while flagged
  modulator_b[0].mode = ModOscillate;
  wait (irq);
  read_register(RegInstabilityLast, value);
  if (value[7:0] != 1) fail($sformatf("INSTABILITY_LAST %0d, expected stream 1", value[7:0]));
  modulator_b[0].mode = ModNormal;
  host.write(RegIrqStatus, '1);
  status = 0;
  for (int k = 0; k < 40 && !status[3]; k++) begin
    check_pair_readouts("b lost", 0);
    read_pair(0, PairSelectStatus, status);
  end
  read_pair(0, PairSelectTrim, frozen);
  check_pair_readouts("b flagged");
  read_pair(0, PairSelectStatus, value);
  if (!status[3] || !value[3]) fail("channel 0 not flagged for two pair ticks after b was lost");
  read_pair(0, PairSelectTrim, value);
  if (value != frozen) fail("the trim moved while b was flagged");
  run_records(24);
  check_pair_readouts("restarted");

  // converge and average, then lose a of the last channel
  wait_pair_converged(plusarg_int("converge_checks", 100));
  run_records(plusarg_int("crossfade_records", 40));
  end_step_watch("b lost before convergence", 1.0);
  host.write(RegResetCtrl, 32'h0);
  model.limits.auto_reset = 0;
  host.write(RegBlanking, 32'(plusarg_int("blanking", 2000)));
  model.limits.blanking = plusarg_int("blanking", 2000);
  tone_hz = board.tone_frequency[C-1];
  board.tone_frequency[C-1] = 0.0;
  modulator_a[C-1].mode = ModStuck;
  wait (irq);
  modulator_a[C-1].mode = ModNormal;
  host.write(RegIrqStatus, '1);

  // the stuck words reach the records through the final filter before the flag does
  run_records(40);
  check_pair_readouts("a flagged");
  if (last_status[C-1][5:4] != 2'd1) fail($sformatf("channel %0d is not on b alone", C - 1));
  board.tone_frequency[C-1] = tone_hz;
  board.tone_run[C-1] = 0;
  start_step_watch();
  run_records(40);
  end_step_watch("b alone after a was lost", 2.0);
  if (last_status[C-1][5:4] != 2'd1 || last_status[C-1][6])
    fail($sformatf("channel %0d status %02h, expected b alone without settling", C - 1,
                   last_status[C-1]));
  run_records(plusarg_int("blanking", 2000) / 16 - 40);
  check_pair_readouts("a returned");
  if (last_status[C-1][5:4] != 2'd0 || !last_status[C-1][6])
    fail($sformatf("channel %0d status %02h after a returned, expected a alone and settling",
                   C - 1, last_status[C-1]));
  board.tone_run[C-1] = 0;
  start_step_watch();
  run_records(16);
  end_step_watch("after a returned", 1.0);
  check_pair_readouts("end");
endtask

// converged and averaging, then b's gain drops to a fifth, more than the gain limit can make up. the
// smoothed difference passes the limit, and the combiner falls back to a (equal health), raises
// PAIR_FALLBACK and holds there
task automatic test_pair_disagree();
  bit [31:0] value;
  set_pair_signal(300.0, 1.005, 0, -12.0);
  start_pair(0, quick_pair_setting());
  host.write(RegIrqEnable, 32'h1 << IrqPairFallback);
  wait_pair_converged(plusarg_int("converge_checks", 100));
  run_records(plusarg_int("crossfade_records", 40));
  if (last_status[0][5:4] != 2'd2) fail("channel 0 not averaging before the disagreement");
  read_register(RegIrqStatus, value);
  if (value[IrqPairFallback]) fail("PAIR_FALLBACK raised before the disagreement");
  modulator_b[0].gain = 0.2;
  board.tone_frequency[0] = 0.0;
  wait (irq);
  read_register(RegIrqStatus, value);
  if (!value[IrqPairFallback]) fail("the interrupt is not PAIR_FALLBACK");
  host.write(RegIrqStatus, '1);
  run_records(24);
  check_pair_readouts("after the fallback");
  for (int c = 0; c < C; c++)
    if (model.pair[c].fallbacks != (c == 0))
      fail($sformatf("channel %0d: %0d fallbacks in the model", c, model.pair[c].fallbacks));
  if (last_status[0][5:4] != 2'd0) fail("channel 0 did not fall back to a alone");
  run_records(32);
  if (last_status[0][5:4] != 2'd0) fail("channel 0 left a alone while b still disagrees");
endtask

// every channel with its own skew, both signs, and its own gain on band-limited noise, quick
// settings throughout: each converges to its own values, and every record matches the model
task automatic test_pair_channels();
  real skews[4] = '{300.0, -300.0, 170.0, -60.0};
  real gains[4] = '{1.005, 0.995, 0.997, 1.002};
  set_pair_signal(0.0, 1.0, 1, -20.0);
  for (int c = 0; c < C; c++) set_pair_channel(c, skews[c%4], gains[c%4]);
  start_pair(0, quick_pair_setting());
  run_records(8);
  check_pair_readouts("start");
  wait_pair_converged(plusarg_int("converge_checks", 100));
  start_record_fit();
  measure_pair_residual(plusarg_int("checks", 16), 16, 2.0, 1e-4);
  report_record_fit(2.0, 1e-4);
  for (int c = 0; c < C; c++)
    if (model.pair[c].source != PairAverage)
      fail($sformatf("channel %0d not averaging at the end", c));
endtask

// a of channel 0 is stuck long enough for four detections, so its health figure rises to 15,
// then returns and the channel converges again. once averaging, a takes an offset that leaves it
// unflagged. the smoothed difference passes the limit, and because a's figure is still the higher,
// the combiner falls back to b alone. channel 1 keeps averaging
task automatic test_pair_fallback_b();
  bit [31:0] value;
  pair_setting_t setting;
  longint tick;
  int unsigned detections, blanking;
  set_pair_signal(300.0, 1.005, 0, -12.0);
  setting = quick_pair_setting();
  setting.converge_count = plusarg_int("converge_count", 32);
  setting.crossfade_length = 16;
  setting.disagree_time = 16;
  start_pair(0, setting);
  host.write(RegIrqEnable, 32'h1 << IrqPairFallback);
  wait_pair_converged(plusarg_int("converge_checks", 100));
  while (model.pair[0].source != PairAverage) pair_sync(tick);
  check_pair_readouts("averaged");

  // short blanking, so the stuck modulator is detected again every few words
  blanking = plusarg_int("blanking", 8);
  host.write(RegBlanking, 32'(blanking));
  model.limits.blanking = blanking;
  board.tone_frequency[0] = 0.0;
  detections = model.detector[0].detections;
  modulator_a[0].mode = ModStuck;
  while (model.detector[0].detections < detections + 4) repeat (400) @(posedge clk);
  modulator_a[0].mode = ModNormal;
  $display("pair fallback: a of channel 0 detected %0d times, health a %0d b %0d",
           model.detector[0].detections - detections, model.health.figure[0],
           model.health.figure[1]);
  if (model.health.figure[0] != 15) fail("health of a is not 15 after four detections");

  // a returns, the channel restarts on a alone and converges again
  while (model.pair[0].source != PairA || !model.pair[0].settling) pair_sync(tick);
  check_pair_readouts("restarted");
  wait_pair_converged(plusarg_int("converge_checks", 100));
  while (model.pair[0].source != PairAverage) pair_sync(tick);
  check_pair_readouts("averaged again");
  read_register(RegIrqStatus, value);
  if (value[IrqPairFallback]) fail("PAIR_FALLBACK raised before the disagreement");

  // a offset while its health figure is still above b's
  modulator_a[0].offset = plusarg_real("offset", 0.25);
  wait (irq);
  $display("pair fallback: PAIR_FALLBACK at pair tick %0d, health a %0d b %0d", model.pair_ticks,
           model.health.figure[0], model.health.figure[1]);
  read_register(RegIrqStatus, value);
  if (!value[IrqPairFallback]) fail("the interrupt is not PAIR_FALLBACK");
  host.write(RegIrqStatus, '1);
  run_records(24);
  check_pair_readouts("after the fallback");
  for (int c = 0; c < C; c++)
    if (model.pair[c].fallbacks != (c == 0) || model.pair[c].fallbacks_b != (c == 0))
      fail($sformatf("channel %0d: %0d fallbacks, %0d to b, in the model", c,
                     model.pair[c].fallbacks, model.pair[c].fallbacks_b));
  if (last_status[0][5:4] != 2'd1 || last_status[0][6])
    fail($sformatf("channel 0 status %02h, expected b alone without settling", last_status[0]));
  run_records(32);
  check_pair_readouts("b alone");
  if (last_status[0][5:4] != 2'd1) fail("channel 0 left b alone while a still disagrees");
  for (int c = 1; c < C; c++)
    if (last_status[c][5:4] != 2'd2) fail($sformatf("channel %0d not averaging", c));
endtask

// a few pair ticks at rate r with readouts after every check, too short for convergence. a small
// energy_shift keeps the start-up hold within the run
task automatic test_pair_rate();
  longint tick;
  pair_setting_t setting;
  setting = quick_pair_setting();
  setting.energy_shift = plusarg_int("energy_shift", setting.energy_shift);
  set_pair_signal(300.0, 1.005, 1, -20.0);
  start_pair(plusarg_int("rate", 4), setting);
  for (int k = 0; k < plusarg_int("checks", 4); k++) begin
    repeat (plusarg_int("ticks", 2)) pair_sync(tick);
    check_pair_readouts($sformatf("check %0d", k));
  end
  if (model.pair[0].estimator.trim == 0) fail("the trim did not move");
endtask

// one tone through the whole chain with the pair loop running, dumped for the double-precision
// reference. the combiner starts on a alone and averages once the channel converges
task automatic test_precision();
  int unsigned rate;
  bit minimum_phase;
  pair_setting_t setting;
  rate = plusarg_int("rate", 0);
  minimum_phase = 1'(plusarg_int("minimum", 0));
  set_tones(plusarg_real("amplitude", 0.5), plusarg_real("tone_hz", 500.0) / real'(1 << rate));
  for (int c = 0; c < C; c++)
    set_pair_channel(c, plusarg_real("skew_ns", 300.0), plusarg_real("gain_b", 1.005));
  setting = quick_pair_setting();
  setting.metric_shift = plusarg_int("metric_shift", setting.metric_shift);
  setting.energy_shift = plusarg_int("energy_shift", setting.energy_shift);
  setting.converge_count = plusarg_int("converge_count", setting.converge_count);
  setting.crossfade_length = plusarg_int("crossfade", setting.crossfade_length);
  bring_up(default_period_ms(rate) * 1e-3);
  prepare_bank(0, plusarg_int("taps", 256), minimum_phase);
  program_pair(setting);
  start_first(rate, 0, 200, default_period_ms(rate));
  run_records(plusarg_int("records", 400));
  for (int c = 0; c < C; c++)
    $display("precision: channel %0d source %0d settling %0d after %0d pair ticks", c,
             model.pair[c].source, model.pair[c].settling, model.pair_ticks);
  if (dump_enabled) write_dump(first_label, bank_taps[0], minimum_phase);
endtask

task automatic run_pair_test(input string name);
  case (name)
    "pair_short": test_pair_short();
    "pair_target": test_pair_target();
    "pair_slow": test_pair_slow();
    "pair_low_energy": test_pair_low_energy();
    "pair_crossfade": test_pair_crossfade();
    "pair_unstable": test_pair_unstable();
    "pair_disagree": test_pair_disagree();
    "pair_channels": test_pair_channels();
    "pair_fallback_b": test_pair_fallback_b();
    "pair_rate": test_pair_rate();
    "precision": test_precision();
    default: $fatal(1, "unknown test %s", name);
  endcase
  $display("pair: %0d readout checks, %0d readouts late", readout_checks, late_readouts);
endtask
