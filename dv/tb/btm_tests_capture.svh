// trim readouts against the model, and each within the limit of zero
task automatic check_capture_trim(input string when);
  bit [31:0] trim;
  real value_ns;
  check_pair_readouts(when, 0);
  for (int c = 0; c < C; c++) begin
    read_pair(c, PairSelectTrim, trim);
    value_ns = trim_ns(signed'(trim));
    $display("capture %s: channel %0d trim %.3f ns", when, c, value_ns);
    if (magnitude(value_ns) > capture_trim_ns) capture_trim_ns = magnitude(value_ns);
    if (magnitude(value_ns) > CaptureTrimLimitNs)
      fail($sformatf("%s: trim of channel %0d is %.3f ns, beyond %.1f ns", when, c, value_ns,
                     CaptureTrimLimitNs));
  end
endtask

// a and b of every channel sample the same tone with no skew. the tone is fitted while every channel
// runs on a alone, then a of the last channel is stuck so that the combiner takes b alone there, and
// the tone is fitted again. channel 0 stays on a, so it shows whether the grid itself moved between
// the two fits
task automatic test_capture();
  int unsigned phase, capture_a, capture_b, blocks, last, blanking, skipped;
  real a_fit[C], b_fit[C];
  real tone_hz, stuck_gps, difference, drift;
  bit [31:0] value;
  phase = plusarg_int("phase", 399);
  capture_a = plusarg_int("capture_a", 0);
  capture_b = plusarg_int("capture_b", 0);
  blocks = plusarg_int("blocks", 1);
  last = C - 1;
  capture_trim_ns = 0.0;
  set_pair_signal(plusarg_real("skew_ns", 0.0), 1.0, 0, plusarg_real("level_dbfs", -12.0),
                  plusarg_real("tone_hz", 500.0));
  bring_up(1e-3);
  host.write(RegCapture, {7'h0, 9'(capture_b), 7'h0, 9'(capture_a)});
  model.set_capture(capture_a, capture_b);

  // a detection without reset flags a for the blanking time, which must outlast the fit on b
  blanking = plusarg_int("blanking", 2000);
  host.write(RegBlanking, 32'(blanking));
  model.limits.blanking = blanking;
  host.write(RegIrqEnable, 32'h1 << IrqInstability);
  prepare_bank(0, 64, 0);
  start_first(0, 0, phase, 1);
  run_until_settled(200);
  $display("capture: first settled record at cycle %0d", cycle);
  check_capture_trim("settled");

  // a alone. at 0 ppm without jitter every pulse lands where the servo expects it, so the grid
  // stands still from the first pulse and records count before lock
  start_step_watch();
  start_timing(8);
  timing_unlocked = 1;
  run_records(8 * blocks);
  report_timing(20.0, blocks);
  end_step_watch("a alone", 0.01);
  foreach (meters[c]) a_fit[c] = meters[c].mean_s() * 1e9;
  check_capture_trim("a alone");
  for (int c = 0; c < C; c++)
    if (last_status[c][5:4] != 2'd0)
      fail($sformatf("channel %0d status %02h during the fit on a alone", c, last_status[c]));

  // records already sent hold a alone, so a can be stuck at once
  host.write(RegIrqStatus, '1);
  tone_hz = board.tone_frequency[last];
  board.tone_frequency[last] = 0.0;
  modulator_a[last].mode = ModStuck;
  stuck_gps = oscillator.gps_of_cycle(real'(cycle_now()));
  for (int k = 0; k < 100 && !irq; k++) repeat (1000) @(posedge clk);
  if (!irq) fail("no instability interrupt within 100,000 cycles of a stuck modulator");
  read_register(RegInstabilityLast, value);
  if (value[7:0] != last * M)
    fail($sformatf("INSTABILITY_LAST %0d, expected stream %0d", value[7:0], last * M));
  host.write(RegIrqStatus, '1);
  skipped = board.records;
  do run_records(1); while (previous_instant < stuck_gps + CaptureSpanS);
  $display("capture: a stuck at %.6f s, b alone from cycle %0d, %0d records skipped", stuck_gps,
           cycle, board.records - skipped);

  // b alone on the last channel
  board.tone_frequency[last] = tone_hz;
  board.tone_run[last] = 0;
  start_timing(8);
  timing_unlocked = 1;
  run_records(8 * blocks);
  report_timing(20.0, blocks);
  foreach (meters[c]) b_fit[c] = meters[c].mean_s() * 1e9;
  check_capture_trim("b alone");
  if (last_status[last][5:4] != 2'd1)
    fail($sformatf("channel %0d status %02h, expected b alone", last, last_status[last]));
  for (int c = 0; c < last; c++)
    if (last_status[c][5:4] != 2'd0)
      fail($sformatf("channel %0d status %02h, expected a alone", c, last_status[c]));
  modulator_a[last].mode = ModNormal;

  difference = b_fit[last] - a_fit[last];
  drift = b_fit[0] - a_fit[0];
  $display("capture: phase %0d, capture a %0d b %0d: a %.3f ns, b %.3f ns, b - a %.3f ns", phase,
           capture_a, capture_b, a_fit[last], b_fit[last], difference);
  if (magnitude(difference) > CaptureLimitNs)
    fail($sformatf("phase %0d, capture a %0d b %0d: b lies %.3f ns from a, beyond %.1f ns", phase,
                   capture_a, capture_b, difference, CaptureLimitNs));
  if (last != 0 && magnitude(drift) > CaptureLimitNs)
    fail($sformatf("channel 0 on a alone moved by %.3f ns between the two fits", drift));
  $display("capture summary: phase %0d, capture a %0d b %0d, b - a %.3f ns, channel 0 moved %.3f ns, trim within %.3f ns",
           phase, capture_a, capture_b, difference, drift, capture_trim_ns);
endtask
