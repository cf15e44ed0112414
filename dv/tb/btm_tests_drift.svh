// the servo with drift gains, r = 0 and a 64-tap linear bank, at 1 ms pulses unless +period_ms says
// otherwise. +servo_gains=default starts from the 1 s register defaults and +scaled_after=K moves to
// the defaults scaled for the pulse period after the pulse of label FirstLabel + K - 1.
// +group_delay sets every channel's GROUP_DELAY, and +timing runs until +blocks blocks are fitted.
task automatic test_drift();
  int unsigned scaled_after, records, blocks, limit_records, group_delay, period_ms, scale_shift;
  bit scaled;
  string gains;
  period_ms   = plusarg_int("period_ms", 1);

  // the nearest power of two to the ratio of 16,000 base ticks to the pulse's own
  scale_shift = $rtoi($ln(1000.0 / real'(period_ms)) / $ln(2.0) + 0.5);
  set_tones(plusarg_real("amplitude", 0.25), plusarg_real("tone_hz", 500.0));
  bring_up(period_ms * 1e-3);
  scaled = !$test$plusargs("servo_gains=default");
  gains  = "of 1 s";
  if (scaled) gains = $sformatf("scaled by 2^%0d for %0d ms", scale_shift, period_ms);
  scaled_servo_gains(scaled ? scale_shift : 0);
  write_servo();
  $display("drift: servo gains %s, track drift %0d x 2^-%0d, acquisition drift %0d x 2^-%0d",
           gains, servo_setting.track_drift.mantissa, servo_setting.track_drift.shift,
           servo_setting.acq_drift.mantissa, servo_setting.acq_drift.shift);
  model.keep_tokens = 1;
  prepare_bank(0, 64, 0);

  // a group delay brings the token's tick length into the records. the modulators see the same
  // delay ahead of them, so the compensated records stay on the grid
  group_delay = plusarg_int("group_delay", 0);
  for (int c = 0; c < C && group_delay > 0; c++) begin
    host.write(RegGroupDelayBase + 12'(4 * c), group_delay);
    model.set_group_delay(c, 24'(group_delay));
    modulator_a[c].delay_s = real'(group_delay) / 65536.0 * output_interval_s(0) / 4.0;
    modulator_b[c].delay_s = modulator_a[c].delay_s;
  end
  start_first(0, 0, 200, period_ms);

  // the write lands between two pulses, so the model and the servo take it at the same event
  scaled_after = plusarg_int("scaled_after", 0);
  if (!scaled && scaled_after > 0) begin
    while (tracker.label + 1 < FirstLabel + scaled_after) @(pulse_event);
    repeat (100000) @(posedge clk);
    scaled_servo_gains(scale_shift);
    write_servo();
    $display("drift: gains scaled by 2^%0d from the pulse after label %0d", scale_shift,
             tracker.label);
  end

  records = plusarg_int("records", 24);
  if ($test$plusargs("timing")) begin
    start_timing(plusarg_int("timing_block", 8));
    blocks = plusarg_int("blocks", 8);
    limit_records = records;
    records = 0;
    while (records < limit_records && meters[0].errors_s.size() < blocks) begin
      run_records(4);
      records += 4;
    end
    report_timing(plusarg_real("timing_limit_ns", 20.0), plusarg_int("timing_blocks", 4));
  end else begin
    run_records(records);
    if ($test$plusargs("grid_trace")) report_contexts();
  end
  report_drift();
endtask

// contexts with a drift per tick behind the records received, against the plusarg minimums
task automatic report_drift();
  int unsigned minimum, large_log2;
  longint magnitude;
  real magnitude_log2;
  count_drift();
  magnitude = drift_largest < 0 ? -drift_largest : drift_largest;
  magnitude_log2 = magnitude > 0 ? $ln(real'(magnitude)) / $ln(2.0) : 0.0;
  $display(
      "drift: %0d contexts behind the records with d != 0 (%0d positive, %0d negative, %0d at the upper limit, %0d at the lower), %0d with d = 0, %0d ticks with d != 0",
      drift_contexts, drift_positive, drift_negative, drift_upper, drift_lower,
      drift_contexts_zero, drift_tokens);
  if (drift_first_valid)
    $display(
        "drift: first record with a tick of d != 0 is %0d/%0d, last record %0d/%0d",
        drift_first_label,
        drift_first_index,
        last_label[0],
        last_index[0]
    );
  if (drift_largest != 0)
    $display(
        "drift: largest d inside the limits %0d (2^%.2f, the limit is 2^39), context of label %0d",
        drift_largest,
        magnitude_log2,
        drift_largest_label
    );
  show_servo();
  minimum = plusarg_int("drift_contexts", 1);
  if (drift_contexts < minimum)
    fail($sformatf(
         "%0d contexts with d != 0 behind the records, at least %0d needed", drift_contexts, minimum
         ));
  large_log2 = plusarg_int("drift_large", 0);
  if (large_log2 > 0 && magnitude < (64'sd1 <<< large_log2))
    fail($sformatf(
         "no context within the limits with abs(d) >= 2^%0d behind the records", large_log2));
  if ($test$plusargs("drift_limit") && drift_upper + drift_lower == 0)
    fail("no context with d at a limit behind the records");
  if ($test$plusargs("drift_negative") && drift_negative == 0)
    fail("no context with d below zero behind the records");
endtask
