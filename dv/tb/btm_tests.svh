task automatic prepare_bank(input bit bank, input int unsigned length, input bit minimum_phase,
                            input bit corrupt_crc = 0);
  bit [23:0] delay;
  if (minimum_phase) design_minimum(length, bank_taps[bank]);
  else design_linear(length, bank_taps[bank]);
  delay = bank_delay(length, minimum_phase);
  if (minimum_phase && $test$plusargs("tone_delay"))
    delay = tone_delay(bank_taps[bank],
                       board.tone_frequency[0] * output_interval_s(plusarg_int("rate", 0)) / 2.0);
  load_bank(bank, bank_taps[bank], minimum_phase, length, delay, corrupt_crc);
endtask

// reset and the oscillator and pulse model from plusargs, pulses not yet running
task automatic bring_up(input real period_s);
  oscillator.offset_ppm = plusarg_real("offset_ppm", 0.0);
  oscillator.drift_ppm_per_s = plusarg_real("drift_ppm", 0.0);
  pulses.period_s = period_s;
  pulses.jitter_rms_s = plusarg_real("jitter_ns", 0.0) * 1e-9;
  reset_dut();
  host.check(RegBuild, {7'h0, 9'(MaxTaps), 6'h0, 2'(M), 8'(C)});
  load_prototype();
  // $rtoi truncates, where int'() would round the added half once more and turn 1 ms into 2 ms,
  // which halves the frequency gains
  program_servo($rtoi(period_s * 1000.0 + 0.5));
endtask

// the first pulse after reset is accepted at once, so it carries the first apply
task automatic start_first(input int unsigned rate, input bit bank, input int unsigned phase,
                           input int unsigned period_ms);
  host.write(RegNextLabel, FirstLabel);
  tracker.label_written = 1;
  tracker.written_label = FirstLabel;
  arm_apply(FirstLabel, 1, rate, bank, phase, period_ms);
  fork
    drive_pulses();
  join_none
  @(apply_event);
  repeat (200) @(posedge clk);
  calibrate_time();
  polling = 1;
  check_active(1, rate, bank, period_ms, phase);
  active_rate = rate;
  active_period_ms = period_ms;
  active_label = FirstLabel;
  first_label = FirstLabel;
endtask

// apply two pulses ahead and wait for it
task automatic apply_next(input int unsigned rate, input bit bank, input int unsigned phase,
                          input int unsigned period_ms, input bit run = 1,
                          input bit expect_refusal = 0);
  bit [31:0] label;
  bit [31:0] status;

  // an apply during a transition is refused, so wait until the last one has reached the records
  do begin
    @(pulse_event);
    repeat (2000) @(posedge clk);
    read_register(RegStatus, status);
  end while (status[1] && !expect_refusal);
  label = tracker.label + 2;
  arm_apply(label, run, rate, bank, phase, period_ms, expect_refusal);
  if (expect_refusal) begin
    while (tracker.label < label) @(pulse_event);
  end else begin
    @(apply_event);
  end
  repeat (200) @(posedge clk);
  if (!expect_refusal) begin
    check_active(run, rate, bank, period_ms, phase);
    active_rate = rate;
    active_period_ms = period_ms;
    active_label = label;
  end
endtask

// c = 1, m = 2, r = 0, 64-tap linear bank through the coefficient port, apply at a pulse
task automatic test_smoke();
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  start_first(0, 0, 200, 1);
  run_records(40);
  check_record_count();
endtask

// one configuration from plusargs: rate, taps, minimum, period_ms, records, phase, ready
task automatic test_run();
  int unsigned rate, taps, period_ms, records, phase;
  bit minimum_phase;
  rate = plusarg_int("rate", 0);
  taps = plusarg_int("taps", 64);
  minimum_phase = plusarg_int("minimum", 0);
  period_ms = plusarg_int("period_ms", default_period_ms(rate));
  records = plusarg_int("records", 40);
  phase = plusarg_int("phase", 200);
  sink.ready_probability = plusarg_real("ready", 1.0);
  set_tones(plusarg_real("amplitude", 0.25), plusarg_real("tone_hz", 37.0) / (1 << rate));
  bring_up(period_ms * 1e-3);
  host.write(RegCapture, {
             7'h0, 9'(plusarg_int("capture_b", 0)), 7'h0, 9'(plusarg_int("capture_a", 0))});
  model.set_capture(plusarg_int("capture_a", 0), plusarg_int("capture_b", 0));
  prepare_bank(0, taps, minimum_phase);
  start_first(rate, 0, phase, period_ms);
  if ($test$plusargs("servo_trace"))
    fork
      forever begin
        @(pulse_event);
        repeat (8000) @(posedge clk);
        show_servo();
      end
    join_none
  if ($test$plusargs("timing")) start_timing(plusarg_int("timing_block", 8));
  run_records(records);
  if ($test$plusargs("timing"))
    report_timing(plusarg_real("timing_limit_ns", 20.0), plusarg_int("timing_blocks", 4));
  if (dump_enabled) write_dump(first_label, bank_taps[0], minimum_phase);
endtask

// rate up and down, bank switch between lengths and modes, phase offset 0 and 399
task automatic test_reconfigure();
  set_tones(0.25, 9.0);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  prepare_bank(1, plusarg_int("taps1", 256), 1);
  start_first(0, 0, 200, 1);
  run_records(plusarg_int("records", 24));
  apply_next(2, 0, 0, 1);
  run_records(plusarg_int("records", 24) / 4);
  apply_next(0, 1, 399, 1);
  run_records(plusarg_int("records", 24));
  apply_next(1, 1, 399, 1);
  run_records(plusarg_int("records", 24) / 2);
  apply_next(0, 0, 200, 1);
  run_records(plusarg_int("records", 24));
endtask

// every channel's group delay into the shadow copy, read back and given to the model. a write
// during a transition would be refused
task automatic write_group_delays(input bit [23:0] delays[4]);
  for (int c = 0; c < C; c++) begin
    host.write(RegGroupDelayBase + 12'(4 * c), {8'h0, delays[c%4]});
    host.check(RegGroupDelayBase + 12'(4 * c), {8'h0, delays[c%4]});
    model.set_group_delay(c, delays[c%4]);
  end
endtask

// the sink stalls until the fifo overflows, once inside a generation and once from well before an
// epoch to after the new generation's first ticks, with a group delay of its own on each channel
task automatic test_backpressure();
  bit [31:0] gaps;
  longint unsigned stall;
  btm_record first;
  longint lost, expected_gap;
  int unsigned records_per_pulse;
  int unsigned settled;
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  prepare_bank(1, 64, 1);
  model.set_paced(1);
  sink.ready_probability = 0.3;
  write_group_delays(GroupDelayFirst);
  start_first(0, 0, 200, 1);
  run_records(20);

  // records every 102,400 cycles into a fifo of 32 records: stall for more than it holds
  stall = 64'd102_400 * (RecordsInFifo + 6);
  sink.stall_from = sink.cycle;
  sink.stall_until = sink.cycle + stall;
  record_timeout = stall + 64'd4_000_000;
  #((sink.stall_until - sink.cycle) * PeriodNs);
  run_records(RecordsInFifo + 8);
  if (board.gap_flags == 0) fail("no gap was marked after the fifo overflowed");
  read_register(RegGapCount, gaps);
  if (gaps != board.gap_records)
    fail($sformatf("GAP_COUNT %0d, records report %0d lost", gaps, board.gap_records));

  // overflow again across the epoch, which comes five pulses into the stall. the 64-tap linear
  // bank's records run about 5 ms behind their tags, so the old generation's last records meet a
  // full fifo, and the stall of 15 ms holds the new generation's catch-up back for a while
  write_group_delays(GroupDelaySecond);
  @(pulse_event);
  stall = 64'd102_400 * (RecordsInFifo + 28);
  sink.stall_from = sink.cycle;
  sink.stall_until = sink.cycle + stall;
  record_timeout = stall + 64'd4_000_000;
  repeat (2) @(pulse_event);
  apply_next(0, 1, 200, 1);
  #((sink.stall_until - sink.cycle) * PeriodNs);
  run_records(RecordsInFifo + 16);
  read_register(RegGapCount, gaps);
  if (gaps != board.gap_records)
    fail($sformatf("GAP_COUNT %0d, records report %0d lost", gaps, board.gap_records));
  if (board.epochs != 2) fail($sformatf("%0d epochs seen across the overflow", board.epochs));

  // first record of the new generation: its gap count covers the old generation's records lost
  // after the last one received and any of its own before it, and it carries EPOCH only when it
  // is the epoch record itself
  if (board.first_records.size() == 2) begin
    first = board.first_records[1];
    lost = board.lost_before_first[1];
    records_per_pulse = btm_pkg::records_per_pulse(active_period_ms, active_rate);
    expected_gap = lost + longint'(first.label - active_label) * records_per_pulse + first.index;
    if (expected_gap > 65535) expected_gap = 65535;
    $display(
        "epoch under backpressure: first record of generation %0d is %0d/%0d, gap %0d, flags %04h; %0d records of the old generation lost before it",
        first.generation, first.label, first.index, first.gap_count, first.flags, lost);
    if (lost <= 0) fail("the fifo did not overflow before the epoch");
    if (first.generation != active_generation)
      fail($sformatf(
           "first record after the epoch has generation %0d, ACTIVE0 shows %0d",
           first.generation,
           active_generation
           ));
    if (longint'(first.gap_count) != expected_gap || first.flags[FlagGap] != (expected_gap != 0))
      fail($sformatf(
           "first record after the epoch: gap %0d, flag %0d, expected %0d",
           first.gap_count,
           first.flags[FlagGap],
           expected_gap
           ));
    if (first.flags[FlagEpoch] != (first.label == active_label && first.index == 0))
      fail($sformatf(
           "first record after the epoch, %0d/%0d: EPOCH %0d",
           first.label,
           first.index,
           first.flags[FlagEpoch]
           ));
  end else begin
    fail($sformatf("%0d generations started, expected 2", board.first_records.size()));
  end

  // the new generation past its settling, so that the new group delays reach compared samples
  settled = board.settled_records;
  run_records(80);
  if (board.settled_records - settled < 16)
    fail($sformatf("%0d settled records after the second epoch", board.settled_records - settled));
  check_record_count();
endtask

// a failed crc leaves the bank invalid and an apply that selects it is refused
task automatic test_crc();
  bit [31:0] value;
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  prepare_bank(1, 64, 0, 1);
  start_first(0, 0, 200, 1);
  run_records(8);
  host.write(RegIrqStatus, '1);
  apply_next(0, 1, 200, 1, 1, 1);
  check_active(1, 0, 0, 1, 200);
  read_register(RegConfigErrorCount, value);
  if (value != 1) fail($sformatf("CONFIG_ERROR_COUNT %0d after a refused apply", value));
  read_register(RegIrqStatus, value);
  if (!value[IrqConfigError]) fail("no configuration error interrupt after a refused apply");
  run_records(8);

  // half a record per pulse at r = 3 and 1 ms is refused as well
  apply_next(3, 0, 200, 1, 1, 1);
  check_active(1, 0, 0, 1, 200);
  read_register(RegConfigErrorCount, value);
  if (value != 2) fail($sformatf("CONFIG_ERROR_COUNT %0d after a fractional N", value));
  run_records(8);

  // the active bank is protected: selecting it or writing data to it must be refused
  begin
    bit [31:0] unused;
    bit select_error, data_error;
    host.transfer(1, RegCoefSelect, 32'h0, unused, select_error);
    host.transfer(1, RegCoefData, 32'h0, unused, data_error);
    if (!select_error && !data_error) fail("a coefficient write to the active bank was accepted");
  end
  prepare_bank(1, 64, 0);
  apply_next(0, 1, 200, 1);
  run_records(8);
  host.write(12'h3f0, 32'h1, 1);
  host.write(RegId, 32'h1, 1);
endtask

// one modulator stuck, first a on channel 0, then b
task automatic test_unstable();
  bit [31:0] value;
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  host.write(RegResetCtrl, 32'h1);
  model.limits.auto_reset = 1;
  host.write(RegIrqEnable, 32'h1 << IrqInstability);
  start_first(0, 0, 200, 1);
  run_records(12);
  modulator_a[0].mode = ModStuck;
  board.tone_frequency[0] = 0.0;
  wait (irq);
  read_register(RegInstabilityLast, value);
  if (value[7:0] != 0) fail($sformatf("INSTABILITY_LAST %0d, expected stream 0", value[7:0]));
  modulator_a[0].mode = ModNormal;
  host.write(RegIrqStatus, '1);
  run_records(40);
  if (M == 2) begin
    modulator_b[0].mode = ModOscillate;
    wait (irq);
    read_register(RegInstabilityLast, value);
    if (value[7:0] != 1) fail($sformatf("INSTABILITY_LAST %0d, expected stream 1", value[7:0]));
    modulator_b[0].mode = ModNormal;
    run_records(40);
  end
  read_register(RegInstabilityCount, value);
  if (value != model.detections)
    fail($sformatf("INSTABILITY_COUNT %0d, the model detected %0d", value, model.detections));
  for (int s = 0; s < S; s++)
    foreach (model.reset_fall[s][i])
      if (model.reset_fall[s][i] - model.reset_rise[s][i] != 100 * 400)
        fail($sformatf(
             "reset pulse of stream %0d lasts %0d cycles, expected 40000",
             s,
             model.reset_fall[s][i] - model.reset_rise[s][i]
             ));
  if (model.reset_rise[0].size() == 0) fail("no reset pulse on stream 0");
  if (M == 2 && model.reset_rise[1].size() == 0) fail("no reset pulse on stream 1");
endtask

// reset in the middle of a record, then the whole bring-up again
task automatic test_reset();
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  start_first(0, 0, 200, 1);
  run_records(10);
  wait (axis.tvalid && !axis.tlast);
  #(PeriodNs * 0.37);
  disable_pulses();
  reset_dut();
  load_prototype();
  program_servo(1);
  prepare_bank(0, 64, 1);
  start_first(0, 0, 200, 1);
  run_records(10);
endtask

// glitches 100 us after a true pulse and single dropouts leave the records contiguous
task automatic test_timepulse();
  bit [31:0] value;
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  start_first(0, 0, 200, 1);
  for (int k = 0; k < 4; k++) pulses.glitch_after_s[pulse_number+2+3*k] = 100e-6;
  pulses.dropout[pulse_number+6] = 1;
  run_records(64);
  read_register(RegGlitchCount, value);
  if (value != 4) fail($sformatf("GLITCH_COUNT %0d, expected 4", value));
  read_register(RegMissedCount, value);
  if (value != 1) fail($sformatf("MISSED_COUNT %0d, expected 1", value));

  // four pulses missing: holdover at the third stand-in, then a return confirmed by spacing
  begin
    int first_missing;
    @(pulse_event);
    first_missing = pulse_number + 1;
    for (int k = 0; k < 4; k++) pulses.dropout[first_missing+k] = 1;
    #(3.6 * 409600.0 * PeriodNs);
    tracker.advance(longint'(cycle_now()) - 4);
    read_register(RegTimeStatus, value);
    if (value[1:0] != 2'b10 || tracker.state != btm_pulse_tracker_model::Holdover)
      fail($sformatf("TIME_STATUS %0h in holdover, model state %0d", value, tracker.state));
    while (pulse_number < first_missing + 5) @(pulse_event);
    repeat (100) @(posedge clk);
    read_register(RegTimeStatus, value);
    if (value[1:0] != 2'b01 || tracker.state != btm_pulse_tracker_model::Tracking)
      fail($sformatf("TIME_STATUS %0h after the return, model state %0d", value, tracker.state));
    read_register(RegMissedCount, value);
    if (value != tracker.missed)
      fail($sformatf("MISSED_COUNT %0d, model %0d", value, tracker.missed));
    read_register(RegLastLabel, value);
    if (value != tracker.label) fail($sformatf("LAST_LABEL %0d, model %0d", value, tracker.label));
    run_records(16);
  end
endtask

task automatic disable_pulses();
  if (pulse_driver != null) pulse_driver.kill();
  timepulse = 1'b0;
endtask

task automatic run_test(input string name);
  case (name)
    "smoke": test_smoke();
    "run": test_run();
    "reconfigure": test_reconfigure();
    "backpressure": test_backpressure();
    "crc": test_crc();
    "unstable": test_unstable();
    "reset": test_reset();
    "timepulse": test_timepulse();
    "holdover_return": test_holdover_return();
    "holdover_late": test_holdover_late();
    "bank_shorten": test_bank_shorten();
    "stop_protect": test_stop_protect();
    "rate_epoch": test_rate_epoch();
    "alias": test_alias();
    "regs_bus": test_regs_bus();
    "stop_bank": test_stop_bank();
    "capture": test_capture();
    "drift": test_drift();
    "timing_channels": test_timing_channels();
    "pair_read_reset": test_pair_read_reset();
    "modclk": test_modclk();
    "test_pulse", "test_step", "test_sine", "test_dac", "test_counters": test_unit_test(name);
    default: run_pair_test(name);
  endcase
endtask

// records of the running generation up to the first without SETTLING, and the last flags seen
task automatic run_until_settled(input int unsigned limit);
  int unsigned target;
  target = board.records + limit;
  record_timeout = first_record_timeout();
  last_progress = cycle;
  @(record_done);
  while (board.records < target && !board.settled) @(record_done);
  if (!board.settled) fail($sformatf("still settling after %0d records", limit));
endtask

// PHASE_ERROR (2^-24 periods) within a bound on a number of pulses in a row
task automatic wait_converged(input real bound_ns, input int unsigned in_row,
                              input int unsigned max_pulses);
  bit [31:0] value;
  int unsigned row;
  real error_ns;
  row = 0;
  for (int i = 0; i < max_pulses && row < in_row; i++) begin
    @(pulse_event);
    repeat (8000) @(posedge clk);
    read_register(RegPhaseError, value);
    error_ns = real'(signed'(value)) / 16777216.0 / ModulatorHz * 1e9;
    row = (error_ns < bound_ns && error_ns > -bound_ns) ? row + 1 : 0;
  end
  if (row < in_row)
    fail($sformatf("PHASE_ERROR not within %.1f ns for %0d pulses in a row", bound_ns, in_row));
endtask

// the timepulse returns from holdover with a phase error just under or just over the step
// threshold: the slew is flagged until it is within the slew limit, the step is flagged and
// interrupts, and records are back within the target once locked
task automatic test_holdover_return();
  bit over;
  int first_missing;
  real hit;
  bit [31:0] value;
  over = plusarg_int("step_over", 0);
  set_tones(0.25, plusarg_real("tone_hz", 500.0));
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  start_first(0, 0, 200, 1);
  run_records(plusarg_int("records", 160));

  // the threshold cases need the servo's own error well inside the margin of 12.5 ns
  wait_converged(10.0, 8, 200);
  start_timing(8);
  run_records(60);
  report_timing(20.0, 2);

  // a phase hit in the middle of five missing pulses, holdover at the third stand-in
  @(pulse_event);
  first_missing = pulse_number + 1;
  for (int k = 0; k < 5; k++) pulses.dropout[first_missing+k] = 1;
  hit = step_threshold_s() * (over ? 1.05 : 0.95);
  oscillator.phase_hit(pulses.gps_of_pulse(first_missing + 3) + 0.5e-3, hit);

  // the hit is a jump of the signal seen on the grid, so only a lost sample breaks the tone here
  board.tone_tolerance = 2e-3;
  $display("phase hit of %.1f ns against a step threshold of %.1f ns", hit * 1e9,
           step_threshold_s() * 1e9);
  host.write(RegIrqStatus, '1);
  while (pulse_number < first_missing + 7) @(pulse_event);
  repeat (4000) @(posedge clk);
  read_register(RegIrqStatus, value);
  if (value[IrqHoldover] != 1) fail("no HOLDOVER interrupt while five pulses were missing");
  if (value[IrqStep] != over)
    fail($sformatf("STEP interrupt %0d after a return %s the threshold", value[IrqStep],
                   over ? "over" : "under"));

  // the model checks the STEP, SLEWING and LOCKED flags of every record on the way
  start_timing(8);
  run_records(plusarg_int("records_after", 120));
  report_timing(20.0, 4);
  $display("records flagged after the return: %0d step, %0d slewing", step_records,
           slewing_records);
  if (over && step_records == 0) fail("no record carries STEP after a step");
  if (!over && step_records != 0) fail("a slewed return flagged STEP");
  if (!over && slewing_records == 0) fail("no record carries SLEWING after a slewed return");
endtask

// a late return: with a narrow acceptance window, a phase hit in holdover makes the confirming pulse
// come after the stand-in of its own interval, so the servo takes it without a context and slews
task automatic test_holdover_late();
  int first_missing;
  int unsigned window;
  real hit;
  bit [31:0] value;
  set_tones(0.25, plusarg_real("tone_hz", 500.0));
  bring_up(1e-3);
  window = plusarg_int("window", 64);
  host.write(RegWindow, window);
  tracker.window = window;
  prepare_bank(0, 64, 0);
  start_first(0, 0, 200, 1);
  run_records(plusarg_int("records", 100));

  // three times the jitter, so that the servo is in track before the pulses go
  wait_converged(45.0, 8, 100);

  // five pulses missing, holdover at the third stand-in, the hit before the first returning pulse
  @(pulse_event);
  first_missing = pulse_number + 1;
  for (int k = 0; k < 5; k++) pulses.dropout[first_missing+k] = 1;
  hit = plusarg_real("hit_ns", 250.0) * 1e-9;
  oscillator.phase_hit(pulses.gps_of_pulse(first_missing + 3) + 0.5e-3, hit);
  board.tone_tolerance = 2e-3;
  $display("phase hit of %.1f ns in holdover, window %0d cycles, step threshold %.1f ns", hit * 1e9,
           window, step_threshold_s() * 1e9);
  host.write(RegIrqStatus, '1);
  step_records = 0;
  slewing_records = 0;
  while (pulse_number < first_missing + 8) @(pulse_event);
  repeat (4000) @(posedge clk);
  if (tracker.late_returns != 1)
    fail($sformatf("%0d late returns in the time base model, expected 1", tracker.late_returns));
  read_register(RegIrqStatus, value);
  if (value[IrqHoldover] != 1) fail("no HOLDOVER interrupt while five pulses were missing");
  if (value[IrqStep] != 0) fail("STEP interrupt after a late return under the threshold");
  read_register(RegTimeStatus, value);
  if (value[1:0] != 2'b01) fail($sformatf("TIME_STATUS %0h after the late return", value));

  // every record on the way is checked by the model, timing once the slew is within its limit
  start_timing(8);
  run_records(plusarg_int("records_after", 120));
  report_timing(20.0, 4);
  $display("records flagged after the late return: %0d step, %0d slewing", step_records,
           slewing_records);
  if (step_records != 0) fail("a record carries STEP after a slewed late return");
  if (slewing_records == 0) fail("no record carries SLEWING after the late return");
endtask

// a shorter lead: 256 to 64 taps at an epoch, with INVALID and SETTLING records and N records
// per interval throughout
task automatic test_bank_shorten();
  int unsigned epochs_before;
  set_tones(0.25, plusarg_real("tone_hz", 500.0));
  bring_up(1e-3);
  prepare_bank(0, 256, 0);
  prepare_bank(1, 64, 0);
  start_first(0, 0, 200, 1);
  run_until_settled(200);
  start_timing(8);
  run_records(plusarg_int("records", 40));
  report_timing(20.0, 2);
  invalid_records = 0;
  epochs_before = board.epochs;
  apply_next(0, 1, 200, 1);
  while (board.epochs == epochs_before) @(record_done);
  if (!board.last_flags[FlagSettling]) fail("first record after the shorter lead is not SETTLING");
  run_until_settled(200);
  $display("%0d settling records after the change to 64 taps, %0d invalid", board.settling_count,
           invalid_records);
  if (invalid_records == 0) fail("no INVALID record after the change to a shorter lead");
  start_timing(8);
  run_records(plusarg_int("records", 40));
  report_timing(20.0, 2);
endtask

// after RUN is cleared the local stages still run until the last old tick, and the prototype
// and the banks must stay protected until STATUS bit 7 falls
task automatic test_stop_protect();
  bit [31:0] status, unused;
  bit refused;
  int unsigned window_polls;
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  start_first(0, 0, 200, 1);
  run_records(12);
  apply_next(0, 0, 200, 1, 0);
  window_polls = 0;
  forever begin
    read_register(RegStatus, status);
    if (!status[7]) break;
    window_polls++;
    host.transfer(1, RegCoefSelect, 32'(CoefTargetPrototype), unused, refused);
    if (!refused) fail("prototype selected while the local stages still ran");
    host.transfer(1, RegBank0Delay, {8'h0, bank_delay(64, 0)}, unused, refused);
    if (!refused) fail("bank 0 written while the local stages still ran");
    repeat (4000) @(posedge clk);
  end
  $display("prototype protected for %0d polls after the stop", window_polls);
  if (window_polls == 0) fail("the prototype was free at once after RUN was cleared");
  load_prototype();
  prepare_bank(0, 64, 0);
  apply_next(0, 0, 200, 1);
  run_records(12);
endtask

// a rate change whose first ticks consume two inputs (+50 ppm) or none (-50 ppm): the epoch is
// placed so that the projected position of its first tick lies half a tick's drift from an
// input boundary, where the servo's error of a few nanoseconds cannot move the crossing
task automatic test_rate_epoch();
  int unsigned rate_new, epoch_after, epochs_before;
  real ppm, tick_s, instant_gps, position, fraction, target, shift;
  int first_pulse;
  rate_new = plusarg_int("rate_new", 2);
  epoch_after = plusarg_int("epoch_after", 40);
  set_tones(0.25, plusarg_real("tone_hz", 37.0));
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  ppm = oscillator.offset_ppm;
  tick_s = 62.5e-6 * real'(1 << rate_new);
  target = ppm > 0 ? 1.0 - 0.5 * ppm * 1e-6 : 0.5 * (-ppm) * 1e-6;

  // move the station's phase before the first pulse, twice in case the first pulse changes
  for (int pass = 0; pass < 2; pass++) begin
    first_pulse = pulses.first_pulse_after(real'(cycle_now() + 100) * CycleSeconds);
    instant_gps = pulses.gps_of_pulse(first_pulse + epoch_after) + 75.0 * tick_s;
    position = (oscillator.local_of_gps(instant_gps) / CycleSeconds - real'(period0_cycle)) / 400.0;
    fraction = (position - 1.5) / (64.0 * real'(1 << rate_new));
    fraction = fraction - $floor(fraction);
    shift = target - fraction;
    if (shift < 0.0) shift = shift + 1.0;
    oscillator.gps_at_zero = oscillator.gps_at_zero -
        shift * 64.0 * real'(1 << rate_new) / ModulatorHz / (1.0 + ppm * 1e-6);
  end
  for (int m = 0; m < 4; m++) begin
    instant_gps = pulses.gps_of_pulse(first_pulse + epoch_after) + (75.0 + m) * tick_s;
    position = (oscillator.local_of_gps(instant_gps) / CycleSeconds - real'(period0_cycle)) / 400.0;
    $display("tick %0d of the new rate: input position %.6f", m,
             (position - 1.5) / (64.0 * real'(1 << rate_new)));
  end
  start_first(0, 0, 200, 1);
  while (tracker.label + 2 < FirstLabel + epoch_after) @(pulse_event);
  epochs_before = board.epochs;
  begin
    bit [31:0] label;
    label = FirstLabel + epoch_after;
    arm_apply(label, 1, rate_new, 0, 200, 1);
    @(apply_event);
    repeat (200) @(posedge clk);
    check_active(1, rate_new, 0, 1, 200);
    active_rate = rate_new;
  end
  while (board.epochs == epochs_before) @(record_done);
  run_until_settled(200);
  run_records(plusarg_int("records", 8));
endtask

// the tone of stage j sits at F - g fs below the stage's output rate F and folds onto g fs. tones
// are dealt to the channels in turn, and each channel shares the 0.6 of full scale that its
// modulator takes equally among its tones.
task automatic test_alias();
  int unsigned rate, records, stages;
  real fs, limit_db, line, gain, rejection;
  real stage_rate[$], alias_fs[$], amplitude[$], floor_rms[C];
  real blank_fs[$] = '{0.08, 0.12, 0.16, 0.20, 0.24, 0.28, 0.32, 0.38};
  real spread[$] = '{0.10, 0.14, 0.18, 0.22, 0.26, 0.30};
  string stage_name[$];
  int unsigned per_channel[C];
  rate = plusarg_int("rate", 0);
  records = plusarg_int("records", 48);
  limit_db = plusarg_real("reject_db", 130.0);
  fs = 4000.0 / real'(1 << rate);

  // sinc, droop, H1 to H(r + 1), H6
  stage_rate.push_back(64000.0);
  stage_name.push_back("sinc");
  stage_rate.push_back(32000.0);
  stage_name.push_back("droop");
  for (int s = 0; s <= rate; s++) begin
    stage_rate.push_back(16000.0 / real'(1 << s));
    stage_name.push_back($sformatf("H%0d", s + 1));
  end
  stage_rate.push_back(2.0 * fs);
  stage_name.push_back("H6");
  stages = stage_rate.size();

  // H6 at its worst point (1.64 fs), the last halfband near its band edge, the rest spread out
  for (int j = 0; j < stages - 2; j++) alias_fs.push_back(spread[j]);
  alias_fs.push_back(0.40);
  alias_fs.push_back(0.36);
  for (int c = 0; c < C; c++) begin
    per_channel[c] = 0;
    modulator_a[c].tones = new();
    modulator_b[c].tones = new();
    board.tone_frequency[c] = 0.0;
  end
  for (int j = 0; j < stages; j++) per_channel[j%C]++;
  for (int j = 0; j < stages; j++) begin
    real frequency;
    amplitude.push_back(0.6 / real'(per_channel[j%C]));
    frequency = stage_rate[j] - alias_fs[j] * fs;
    modulator_a[j%C].tones.add(amplitude[j], frequency, 0.3 * j);
    modulator_b[j%C].tones.add(amplitude[j], frequency, 0.3 * j);
    $display("alias tone %0d: %s band, %.3f Hz at %.3f of full scale on channel %0d, folds onto %.2f fs",
             j, stage_name[j], frequency, amplitude[j], j % C, alias_fs[j]);
  end

  bring_up(default_period_ms(rate) * 1e-3);
  prepare_bank(0, 64, 0);
  start_first(rate, 0, 200, default_period_ms(rate));
  run_until_settled(200);
  alias_active = 1;
  run_records(records);
  alias_active = 0;
  $display("alias: %0d settled records fitted", alias_time.size());
  if (alias_time.size() < records) fail($sformatf("only %0d records fitted", alias_time.size()));

  // the floor is the fit at frequencies where no tone folds
  for (int c = 0; c < C; c++) begin
    real sum, peak, level;
    sum  = 0.0;
    peak = 0.0;
    foreach (blank_fs[k]) begin
      level = alias_fit(c, blank_fs[k] * fs);
      sum += level * level;
      if (level > peak) peak = level;
    end
    floor_rms[c] = $sqrt(sum / real'(blank_fs.size()));
    $display("alias: channel %0d floor %.4f LSB rms, %.4f LSB peak over %0d empty frequencies", c,
             floor_rms[c], peak, blank_fs.size());
  end

  // residual against the tone, with the bank's own gain at the alias frequency taken out
  for (int j = 0; j < stages; j++) begin
    real level, tone_lsb;
    level = alias_fit(j % C, alias_fs[j] * fs);
    gain = bank_gain(bank_taps[0], alias_fs[j]);
    tone_lsb = amplitude[j] * 8388608.0;
    rejection = 20.0 * $log10(tone_lsb * gain / level);
    line = tone_lsb * $pow(10.0, -limit_db / 20.0) * gain;
    $display(
        "alias: %-5s band %10.3f Hz -> %.2f fs: residual %.4f LSB, bank gain %.5f, rejection %.1f dB, floor at %.1f dB",
        stage_name[j], stage_rate[j] - alias_fs[j] * fs, alias_fs[j], level, gain, rejection,
        20.0 * $log10(tone_lsb * gain / floor_rms[j%C]));
    if (level > line)
      fail($sformatf("%s band: rejection %.1f dB, below %.0f dB", stage_name[j], rejection,
                     limit_db));

    // the limit is shown only where it lies 10 dB or more above the floor
    if (line < 3.0 * floor_rms[j%C])
      fail($sformatf(
           "%s band: the %.0f dB level (%.4f LSB) is within 10 dB of the floor (%.4f LSB rms)",
           stage_name[j],
           limit_db,
           line,
           floor_rms[j%C]
           ));
  end
endtask

`include "btm_tests_test.svh"
`include "btm_tests_pair.svh"
`include "btm_tests_regs.svh"
`include "btm_tests_capture.svh"
`include "btm_tests_drift.svh"
`include "btm_tests_timing_mc.svh"
`include "btm_tests_pair_read.svh"
`include "btm_tests_modclk.svh"
