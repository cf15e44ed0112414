// a running r = 0 grid at 1 ms pulses on the ptp clock, the host servo off unless asked
task automatic ptp_running(input bit servo, input real tone_hz = 500.0);
  set_tones(0.25, tone_hz);
  ptp_bring_up();
  prepare_bank(0, 64, 0);
  ptp_select_source(servo);
  ptp_start_run(0, 3);
endtask

// q and p of a step at a period, as the ptp document splits it
function automatic void split_step(input longint step_ns, input longint period_ns, output longint q,
                                   output longint p);
  longint shifted;
  shifted = step_ns + period_ns / 2;
  q = shifted >= 0 ? shifted / period_ns : -((-shifted + period_ns - 1) / period_ns);
  p = step_ns - q * period_ns;
endfunction

// a step written in the middle of an interval: pending until the next boundary, then the label
// jump, the STEP and PTP_APPLIED interrupts and LAST_LABEL
task automatic ptp_step(input longint step_ns);
  bit [31:0] value, label_before;
  longint q, p;
  ptp_crossing_t crossing;
  split_step(step_ns, longint'(active_period_ms) * 1_000_000, q, p);
  ptp_next_pulse();
  label_before = ptp_last_crossing.label;
  repeat (100_000) @(posedge clk);
  host_irq_seen = 0;
  host.write(PtpStepAddr, 32'(step_ns));
  read_register(PtpStatusAddr, value);
  if (!value[0]) fail($sformatf("PTP_STATUS %08h: no step pending after a PTP_STEP write", value));
  ptp_next_pulse();
  crossing = ptp_last_crossing;
  if (crossing.label != label_before + 32'(1 + q) || !crossing.pulse.step ||
      longint'($signed(crossing.pulse.remainder)) != p)
    fail($sformatf("step %0d ns: reference pulse label %0d remainder %0d step %0d, expected label %0d remainder %0d",
                   step_ns, crossing.label, $signed(crossing.pulse.remainder), crossing.pulse.step,
                   label_before + 32'(1 + q), p));
  repeat (2000) @(posedge clk);
  read_register(PtpStatusAddr, value);
  if (value[0]) fail($sformatf("PTP_STATUS %08h: step still pending after its boundary", value));
  read_register(RegLastLabel, value);
  if (value != crossing.label)
    fail($sformatf("LAST_LABEL %0d after a step to label %0d", value, crossing.label));
  read_register(RegIrqStatus, value);
  value |= host_irq_seen;
  if (!value[IrqStep] || !value[IrqPtpApplied])
    fail($sformatf("IRQ_STATUS %08h after a step: STEP and PTP_APPLIED expected", value));
  $display("ptp: step %0d ns at label %0d, q %0d, p %0d ns", step_ns, crossing.label, q, p);
endtask

// finding 14: more than half a period (-0.7 ms is q = -1, p = +0.3 ms, and +0.7 ms is q = 1,
// p = -0.3 ms), whole periods of both signs and a few ns of both signs
task automatic test_ptp_steps();
  ptp_running(0);
  run_records(48);
  ptp_step(-700_000);
  run_records(24);
  ptp_step(2_000_000);
  run_records(24);
  ptp_step(-3_000_000);
  run_records(24);
  ptp_step(700_000);
  run_records(24);
  ptp_step(-30);
  run_records(24);
  ptp_step(25);
  run_records(24);
  ptp_read_time();
  if (ptp_label_jumps != 4) fail($sformatf("%0d label jumps followed, expected 4", ptp_label_jumps));
  if (ptp_step_records == 0) fail("no record carried the STEP flag");
endtask

// finding 16: r = 0 at 1 ms to r = 4 at 4 ms, refused at a pulse with n mod 4 = 2, taken at n mod 4
// = 0 with the epoch in the 4 ms numbering; a period that does not divide 1,000 ms first
task automatic test_ptp_period();
  bit [31:0] value, label, errors_before;
  longint index;
  set_tones(0.25, 500.0 / 16.0);
  ptp_bring_up();
  prepare_bank(0, 64, 0);
  prepare_bank(1, 64, 1);
  ptp_select_source(0);
  ptp_start_run(0, 3);
  run_records(24);
  read_register(RegConfigErrorCount, errors_before);

  ptp_next_pulse();
  label = ptp_last_crossing.label + 3;
  ptp_arm(label, label, 1, 0, 3, 1);
  ptp_expect_refused((32'h1 << RefusedPtpPeriodBit) | (32'h1 << RefusedPtpGridBit),
                     "period 3 ms in ptp mode");

  // n mod 4 = 2
  ptp_next_pulse();
  label = ptp_last_crossing.label + 3;
  while (label % 4 != 2) label++;
  ptp_arm(label, label, 1, 4, 4, 1, 1);
  ptp_expect_refused(32'h1 << RefusedPtpGridBit, "4 ms at n mod 4 = 2");
  read_register(RegConfigErrorCount, value);
  if (value != errors_before + 2)
    fail($sformatf("CONFIG_ERROR_COUNT %0d after two refusals, was %0d", value, errors_before));
  read_register(RegActive0, value);
  if (value[25:16] != 1 || value[6:4] != 0) fail($sformatf("ACTIVE0 %08h after refused applies", value));

  // n mod 4 = 0, the epoch labelled in the 4 ms numbering
  ptp_next_pulse();
  label = ptp_last_crossing.label + 3;
  index = ptp_last_crossing.index + 3;
  while (label % 4 != 0) begin
    label++;
    index++;
  end
  ptp_arm(label, 32'(index / 4), 1, 4, 4, 0, 1);
  ptp_wait_apply(1, 4, 4, 1);
  read_register(RegStatus, value);
  if ((value & RefusedMask) != 0) fail($sformatf("STATUS %08h after the period change", value));
  repeat (3) ptp_next_pulse();
  if (ptp_last_crossing.period_ms != 4 || ptp_last_crossing.label != 32'(index / 4) + 3)
    fail($sformatf("reference pulse label %0d at %0d ms after the change, expected label %0d",
                   ptp_last_crossing.label, ptp_last_crossing.period_ms, 32'(index / 4) + 3));
  repeat (200) @(posedge clk);
  read_register(RegLastLabel, value);
  if (value != ptp_last_crossing.label)
    fail($sformatf("LAST_LABEL %0d, the 4 ms boundary is labelled %0d", value, ptp_last_crossing.label));
  host.check(RegGlitchCount, 32'h0);
  host.check(RegMissedCount, 32'h0);
  run_records(plusarg_int("records", 6));
endtask

// finding 17 and the write refusals while running: set, TIME_SOURCE, NEXT_LABEL, PTP_ADDEND and
// PTP_STEP limits, PTP_SET_NS, an armed apply skipped by a step, latched time reads
task automatic test_ptp_refusals();
  bit [31:0] value, label, errors_before;
  ptp_running(0);
  run_records(16);

  host.write(PtpSetNsAddr, 32'd1_000_000_000, 1);
  host.write(PtpSetNsAddr, 32'h4000_0000, 1);
  host.write(PtpSetNsAddr, 32'd999_999_999);
  host.check(PtpSetNsAddr, 32'd999_999_999);
  host.write(PtpCommandAddr, 32'h1, 1);
  host.write(TimeSourceAddr, 32'h0, 1);
  host.write(TimeSourceAddr, 32'h1, 1);
  host.check(TimeSourceAddr, 32'h1);
  host.write(RegNextLabel, 32'd77, 1);
  host.write(PtpAddendAddr, 32'h70AF_FFFF, 1);
  host.write(PtpAddendAddr, 32'h7150_0001, 1);
  host.write(PtpAddendAddr, 32'h0000_0000, 1);
  host.write(PtpAddendAddr, 32'hFFFF_FFFF, 1);
  host.write(PtpStepAddr, 32'd1_000_000_001, 1);
  host.write(PtpStepAddr, 32'(-64'sd1_000_000_001), 1);
  host.write(PtpStepAddr, 32'h8000_0000, 1);
  ptp_read_time();

  // the limits themselves are taken, and the last write of each kind is the one pending
  ptp_next_pulse();
  repeat (1000) @(posedge clk);
  read_register(RegIrqStatus, value);
  host.write(RegIrqStatus, value);
  host_irq_seen = 0;
  host.write(PtpAddendAddr, 32'h70B0_0000);
  host.write(PtpAddendAddr, 32'h7150_0000);
  host.write(PtpStepAddr, 32'd1_000_000_000);
  host.write(PtpStepAddr, 32'(-64'sd1_000_000_000));
  host.check(PtpStepAddr, 32'(-64'sd1_000_000_000));
  host.write(PtpStepAddr, 32'h0);
  host.write(PtpAddendAddr, btm_ptp_pkg::PtpAddendNominal);
  host.check(PtpStatusAddr, 32'h0000_0013, 32'h0000_001b);
  ptp_next_pulse();
  repeat (1000) @(posedge clk);
  host.check(PtpStatusAddr, 32'h0000_0010, 32'h0000_001f);
  host.check(PtpAddendActiveAddr, btm_ptp_pkg::PtpAddendNominal);
  read_register(RegIrqStatus, value);
  value |= host_irq_seen;
  if (value[IrqStep] || !value[IrqPtpApplied])
    fail($sformatf("IRQ_STATUS %08h after a pending step of zero: PTP_APPLIED alone expected", value));
  ptp_read_time();
  run_records(8);

  // an apply armed three pulses ahead, skipped by a step of five periods at the next boundary
  read_register(RegConfigErrorCount, errors_before);
  ptp_next_pulse();
  label = ptp_last_crossing.label + 3;
  ptp_arm(label, label, 1, 0, 1, 1);
  host.write(PtpStepAddr, 32'd5_000_000);
  ptp_expect_refused(32'h1 << RefusedLateBit, "apply skipped by a step");
  host.check(RegConfigErrorCount, errors_before + 1);
  read_register(RegIrqStatus, value);
  value |= host_irq_seen;
  if (!value[IrqConfigError]) fail($sformatf("IRQ_STATUS %08h: no CONFIG_ERROR for the skipped apply", value));
  run_records(16);
  for (int k = 0; k < 4; k++) begin
    repeat (1000 + 37 * k) @(posedge clk);
    ptp_read_time();
  end
endtask

// strobes of one input at the minimum width and spacing, two cycles high and two low
task automatic ptp_burst(input int index, input int unsigned count);
  for (int unsigned k = 0; k < count; k++) begin
    ptp_event[index] = 1'b1;
    #(2 * PeriodNs);
    ptp_event[index] = 1'b0;
    #(2 * PeriodNs);
  end
endtask

task automatic ptp_drain_all(input int unsigned expected, input string what);
  int unsigned checked_before;
  checked_before = host_entries_checked;
  ptp_drain_captures();
  if (host_entries_checked - checked_before != expected)
    fail($sformatf("%s: %0d entries read, expected %0d", what, host_entries_checked - checked_before, expected));
  if (ptp_entries_expected.size() != 0)
    fail($sformatf("%s: %0d entries of the reference not read", what, ptp_entries_expected.size()));
endtask

// finding 18: the fifo full across an epoch with losses on both inputs, then the minimum spacing
task automatic test_ptp_capture();
  bit [31:0] value, label;
  real now_s;
  ptp_running(0);
  run_records(8);
  ptp_stop_host();
  ptp_stop_master();
  ptp_drain_captures();
  host.write(RegCounterClear, 32'h1);
  host.write(RegIrqStatus, 32'hffff_ffff);

  // sixteen entries, then losses of both inputs label_before and after an epoch
  now_s = real'(cycle_now()) * CycleSeconds;
  for (int k = 0; k < 16; k++) ptp_strobe_local[k % 2].push_back(now_s + 2e-6 + 1e-6 * k);
  ptp_strobe_local[0].push_back(now_s + 30e-6);
  ptp_strobe_local[1].push_back(now_s + 31e-6);
  ptp_strobe_local[0].push_back(now_s + 32e-6);
  ptp_next_pulse();
  label = ptp_last_crossing.label + 2;
  ptp_arm(label, label, 1, 0, 1);
  ptp_wait_apply(1, 0, 1);
  now_s = real'(cycle_now()) * CycleSeconds;
  ptp_strobe_local[1].push_back(now_s + 5e-6);
  ptp_strobe_local[0].push_back(now_s + 6e-6);
  repeat (8000) @(posedge clk);
  host.check(PtpStatusAddr, 32'h0000_1010, 32'h0000_1f10);
  host.check(PtpLost0Addr, 32'd3);
  host.check(PtpLost1Addr, 32'd2);
  read_register(RegIrqStatus, value);
  if (!value[IrqPtpLost] || !value[IrqPtpCapture])
    fail($sformatf("IRQ_STATUS %08h with the fifo full: PTP_LOST and PTP_CAPTURE expected", value));
  if (ptp_lost_model[0] != 3 || ptp_lost_model[1] != 2)
    fail($sformatf("the reference lost %0d and %0d events, the test drove 3 and 2", ptp_lost_model[0],
                   ptp_lost_model[1]));
  ptp_drain_all(16, "full fifo");

  // the next entry carries both counts
  now_s = real'(cycle_now()) * CycleSeconds;
  ptp_strobe_local[1].push_back(now_s + 3e-6);
  repeat (4000) @(posedge clk);
  host.check(PtpCaptureInfoAddr, {8'h0, 8'd2, 8'd3, 5'h0, 1'b1, 1'b1, 1'b1});
  ptp_drain_all(1, "entry after the losses");
  run_records(8);

  // minimum width and spacing on both inputs, the second burst in step with the first
  @(posedge clk);
  #(PeriodNs * 0.3);
  ptp_burst(0, 5);
  repeat (20) @(posedge clk);
  #(PeriodNs * 0.6);
  fork
    ptp_burst(0, 3);
    ptp_burst(1, 3);
  join
  repeat (100) @(posedge clk);
  ptp_drain_all(11, "strobes at the minimum spacing");
  host.check(PtpLost0Addr, 32'd3);
  host.check(PtpLost1Addr, 32'd2);

  // the records of the new generation follow the epoch that the full fifo straddled
  while (board.epochs < 2) run_records(1);
  run_records(8);
  if (board.first_records[$].label != label)
    fail($sformatf("first record of the new generation has label %0d, the epoch is %0d",
                   board.first_records[$].label, label));
endtask

// a reset with records running and strobes arriving, the first access in the first cycle after
// it, the ptp unit at its reset values, and the host's sequence again from there
task automatic test_ptp_reset();
  bit [31:0] value;
  ptp_running(1);
  run_records(16);
  ptp_stop_host();
  reset_dut();
  ptp_read_time();
  host.check(TimeSourceAddr, 32'h0);
  host.check(PtpStatusAddr, 32'h0);
  host.check(PtpAddendAddr, btm_ptp_pkg::PtpAddendNominal);
  host.check(PtpAddendActiveAddr, btm_ptp_pkg::PtpAddendNominal);
  host.check(PtpEventEnableAddr, 32'h0);
  host.check(PtpCaptureInfoAddr, 32'h0);
  host.check(PtpLost0Addr, 32'h0);
  host.check(PtpLost1Addr, 32'h0);
  host.check(RegActive0, 32'h03E8_0000);
  if (ptp_strobes_sent[0] + ptp_strobes_sent[1] == 0) fail("no strobe was driven");
  period0_cycle = ptp_origin;
  model.calibrate(ptp_origin);
  active_generation = 0;

  // stopped, but an armed apply still holds the source
  host.write(RegApplyLabel, 32'hffff_0000);
  host.write(RegCtrl, 32'h1);
  host.write(TimeSourceAddr, 32'h1, 1);
  host.check(TimeSourceAddr, 32'h0);
  host.write(RegCtrl, 32'h2);
  host.check(RegCtrl, 32'h0);

  // the master kept sending through the reset: captures again, then the host's whole sequence
  ptp_stop_master();
  host_entries_checked = 0;
  load_prototype();
  program_servo(1);
  prepare_bank(0, 64, 0);
  ptp_select_source(1);
  ptp_start_run(0, 3);
  run_records(12);
  if (host_entries_checked == 0) fail("no capture entry after the reset");
  ptp_read_time();
endtask

task automatic ptp_wait_gps_label(input bit [31:0] label);
  bit [31:0] last;
  for (int i = 0; i < 20; i++) begin
    @(pulse_event);
    repeat (2000) @(posedge clk);
    read_register(RegLastLabel, last);
    if (last == label) return;
  end
  fail($sformatf("LAST_LABEL %0d, label %0d not reached in 20 pulses", last, label));
endtask

// finding 17 in gps mode: NEXT_LABEL written past an armed label refuses the apply as late
task automatic test_ptp_gps_late();
  bit [31:0] value, errors_before;
  bring_up(1e-3);
  host.write(RegNextLabel, 32'd5000);
  tracker.label_written = 1;
  tracker.written_label = 32'd5000;
  arm_apply(32'd5000, 0, 0, 0, 200, 1);
  fork
    drive_pulses();
  join_none
  @(apply_event);
  ptp_wait_gps_label(32'd5001);
  read_register(RegConfigErrorCount, errors_before);
  arm_apply(32'd5005, 0, 0, 0, 200, 1, 1);
  host.write(RegNextLabel, 32'd5010);
  tracker.label_written = 1;
  tracker.written_label = 32'd5010;
  ptp_wait_gps_label(32'd5011);
  repeat (200) @(posedge clk);
  read_register(RegStatus, value);
  if ((value & RefusedMask) != (32'h1 << RefusedLateBit) || value[0])
    fail($sformatf("STATUS %08h after NEXT_LABEL skipped the armed label", value));
  host.check(RegCtrl, 32'h0, 32'h1);
  host.check(RegConfigErrorCount, errors_before + 1);
  read_register(RegIrqStatus, value);
  if (!value[IrqConfigError]) fail($sformatf("IRQ_STATUS %08h: no CONFIG_ERROR", value));
  disable_pulses();
endtask
