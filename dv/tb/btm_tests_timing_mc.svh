// records of the running generation until one is locked and settled
task automatic wait_locked(input int unsigned limit);
  int unsigned target;
  target = board.records + limit;
  record_timeout = first_record_timeout();
  last_progress = cycle;
  while (board.records < target &&
         !(board.last_flags[FlagLocked] && !board.last_flags[FlagSettling]))
    @(record_done);
  if (!board.last_flags[FlagLocked] || board.last_flags[FlagSettling])
    fail($sformatf("no locked, settled record within %0d records", limit));
  else $display("timing: first locked, settled record %0d/%0d", last_label[0], last_index[0]);
endtask

// the timing target on every channel with the pair loop closed: b of each channel lags a by a skew of
// its own and has a gain of its own, the loop comes in with the quick steps and then runs at the
// rate's settings, and once every channel averages and the servo has locked, each channel's tone is
// fitted against the true instants of its records
task automatic test_timing_channels();
  real skews[16] = '{
      300.0,
      -300.0,
      170.0,
      -60.0,
      240.0,
      -220.0,
      90.0,
      -150.0,
      30.0,
      -270.0,
      210.0,
      -30.0,
      130.0,
      -110.0,
      270.0,
      -190.0
  };
  real gains[16] = '{
      1.005,
      0.995,
      0.997,
      1.002,
      1.004,
      0.996,
      1.001,
      0.998,
      1.003,
      0.9955,
      1.0045,
      0.9985,
      1.0025,
      0.9965,
      1.0015,
      0.9975
  };
  pair_setting_t setting;
  longint tick;
  int unsigned rate, taps, records, target;
  int unsigned outside[C];
  real amplitude, tone_hz, spread, frequency;
  rate = plusarg_int("rate", 0);
  taps = plusarg_int("taps", 64);
  records = plusarg_int("records", 96);
  amplitude = plusarg_real("amplitude", 0.25);
  tone_hz = plusarg_real("tone_hz", 500.0) / real'(1 << rate);
  spread = plusarg_real("tone_spread", 0.05);

  // a tone of its own on each channel, the same tone on b behind the skew
  for (int c = 0; c < C; c++) begin
    frequency = tone_hz * (1.0 + spread * c);
    modulator_a[c].tones = new();
    modulator_a[c].tones.add(amplitude, frequency, 0.3 * c);
    modulator_b[c].tones = modulator_a[c].tones;
    board.tone_frequency[c] = frequency;
    board.tone_amplitude[c] = amplitude;
    set_pair_channel(c, skews[c%16], gains[c%16]);
    outside[c] = 0;
  end

  // quick steps until every channel has converged
  setting = quick_pair_setting();
  setting.energy_shift = plusarg_int("quick_energy_shift", 4);
  setting.metric_shift = plusarg_int("quick_metric_shift", 3);
  setting.converge_count = plusarg_int("quick_count", 32);
  setting.crossfade_length = plusarg_int("crossfade", 16);
  bring_up(default_period_ms(rate) * 1e-3);
  prepare_bank(0, taps, 0);
  program_pair(setting);

  // the first measured records come from ticks made before the fit starts, so their tokens are
  // kept from the start for the grid trace
  model.keep_tokens = $test$plusargs("grid_trace");
  start_first(rate, 0, 200, default_period_ms(rate));
  wait_pair_converged(plusarg_int("converge_checks", 150), plusarg_int("poll_ticks", 4));
  check_pair_readouts("quick steps");

  // the register defaults, which are the settings of r = 0, with g, trim and history kept
  setting = default_pair_setting();
  setting.crossfade_length = plusarg_int("crossfade", 16);
  write_pair_settings(setting);
  $display("pair: default settings from pair tick %0d", model.pair_ticks);
  repeat (plusarg_int("settle_ticks", 32)) pair_sync(tick);
  check_pair_readouts("settled");
  for (int c = 0; c < C; c++)
    if (model.pair[c].source != PairAverage)
      fail($sformatf("channel %0d not averaging after the change of settings", c));

  // every measured record must be the average on every channel
  wait_locked(plusarg_int("lock_records", 400));
  start_timing(plusarg_int("timing_block", 8));
  target = board.records + records;
  record_timeout = first_record_timeout();
  last_progress = cycle;
  while (board.records < target) begin
    @(record_done);
    for (int c = 0; c < C; c++)
    if (last_status[c][5:4] != 2'd2 || last_status[c][StatusInvalid] ||
          last_status[c][StatusPairSettling])
      outside[c]++;
  end
  report_timing(plusarg_real("timing_limit_ns", 20.0), plusarg_int("timing_blocks", 8));
  check_pair_readouts("end");
  for (int c = 0; c < C; c++) begin
    $display(
        "RESULT channel %0d: skew %.1f ns, b gain %.4f, tone %.2f Hz, %0d blocks of %0d records, mean %.2f ns, rms %.2f ns, peak %.2f ns",
        c, pair_skew_s[c] * 1e9, pair_gain_b[c], board.tone_frequency[c],
        meters[c].errors_s.size(), meters[c].block, meters[c].mean_s() * 1e9,
        meters[c].rms_s() * 1e9, meters[c].peak_s() * 1e9);
    if (outside[c] != 0)
      fail($sformatf("channel %0d: %0d measured records not on the average", c, outside[c]));
  end
endtask
