// with PULSE alone enabled, irq_o rises two cycles after the pulse reaches the registers
localparam longint SourceIrqLatency = 2;
localparam longint SourcePulseSpacing = 409_600;
localparam bit [31:0] SourceFirstLabel = 32'd7000;

task automatic source_irq_clear();
  host.write(RegIrqStatus, 32'hffff_ffff);
  repeat (3) @(posedge clk);
  #(PeriodNs * 0.25);
  if (irq !== 1'b0) $fatal(1, "irq_o still high after IRQ_STATUS was cleared");
endtask

// irq_o is sampled a quarter cycle after each edge, where cycle_now() is the cycle that edge began
task automatic source_pulse_cycle(output longint arrival, input longint limit = 1_000_000);
  longint waited;
  waited = 0;
  forever begin
    @(posedge clk);
    #(PeriodNs * 0.25);
    if (irq === 1'b1) break;
    if (++waited > limit) $fatal(1, "no pulse reached the registers in %0d cycles", limit);
  end
  arrival = longint'(cycle_now()) - SourceIrqLatency;
endtask

// two writes with no idle cycle between them, the first with its access cycle at the given cycle
task automatic source_write_pair(input longint access, input bit [11:0] first_addr,
                                 input bit [31:0] first_data, input bit [11:0] second_addr,
                                 input bit [31:0] second_data, output longint first_access,
                                 output longint second_access);
  int unsigned errors;
  while (host.busy) @(posedge clk);
  @(posedge clk);
  if (longint'(cycle_now()) > access - 1)
    $fatal(1, "write pair for access cycle %0d started in cycle %0d", access, cycle_now());
  while (longint'(cycle_now()) < access - 1) @(posedge clk);
  errors = host.errors;
  host.write_pair(first_addr, first_data, second_addr, second_data, 4);
  first_access  = ptp_write_access[first_addr];
  second_access = ptp_write_access[second_addr];
  if (host.errors != errors)
    $fatal(1, "writes %03h = %08h and %03h = %08h back to back: pslverr", first_addr, first_data,
           second_addr, second_data);
  if (first_access != access || second_access != access + 2)
    $fatal(1, "write pair in access cycles %0d and %0d, placed at %0d and %0d", first_access,
           second_access, access, access + 2);
endtask

// stopped, nothing armed and the prototype free
task automatic source_wait_stopped();
  bit [31:0] value;
  int unsigned polls;
  polls = 0;
  do begin
    repeat (1000) @(posedge clk);
    read_register(RegStatus, value);
    if (++polls > 1000) $fatal(1, "STATUS %08h: the data path did not come to a stop", value);
  end while (value[0] || value[1] || value[7]);
endtask

task automatic source_shadow_start(input bit [31:0] label);
  host.write(RegShRun, 32'h1);
  host.write(RegShRate, 32'h0);
  host.write(RegShBank, 32'h0);
  host.write(RegShPhase, 32'd200);
  host.write(RegShPulsePeriod, 32'd1);
  host.write(RegApplyLabel, label);
endtask

// the arm after a pulse of the old source: nothing started, refused or counted
task automatic source_check_ignored(input string what, input bit [31:0] label,
                                    input bit [31:0] errors_before, output bit started);
  bit [31:0] value;
  read_register(RegActive0, value);
  started = value[0];
  if (started)
    fail($sformatf("%s: ACTIVE0 %08h, a configuration started at the pulse of the old source",
                   what, value));
  read_register(RegStatus, value);
  if (!value[0] || (value & RefusedMask) != 0)
    fail($sformatf("%s: STATUS %08h, the apply must stay armed with no outcome", what, value));
  read_register(RegIrqStatus, value);
  if (!value[IrqPulse] || value[IrqConfigError] || value[IrqApplyDone])
    fail($sformatf("%s: IRQ_STATUS %08h, PULSE alone expected", what, value));
  host.check(RegConfigErrorCount, errors_before);
  read_register(RegLastLabel, value);
  if (value != label) fail($sformatf("%s: LAST_LABEL %0d, the pulse was %0d", what, value, label));
endtask

// the first pulse of the new source past the armed label
task automatic source_check_late(input string what, input bit [31:0] label,
                                 input bit [31:0] errors_before);
  bit [31:0] value;
  read_register(RegStatus, value);
  if ((value & RefusedMask) != (32'h1 << RefusedLateBit) || value[0])
    fail($sformatf("%s: STATUS %08h, refused as late expected", what, value));
  host.check(RegCtrl, 32'h0, 32'h1);
  host.check(RegConfigErrorCount, errors_before + 1);
  read_register(RegIrqStatus, value);
  if (!value[IrqConfigError] || value[IrqApplyDone])
    fail($sformatf("%s: IRQ_STATUS %08h, CONFIG_ERROR without APPLY_DONE expected", what, value));
  host.check(RegActive0, 32'h0, 32'h1);
  host.check(RegLastLabel, label);
endtask

// gps to ptp: a start armed for the coming timepulse, which reaches the registers two cycles after
// the TIME_SOURCE write, in the access cycle of APPLY_ARM
task automatic source_gps_to_ptp();
  bit [31:0] value, label, errors_before, second;
  longint first, second_pulse, spacing, target, arrival, source_access, arm_access, crossing;
  int unsigned records_before;
  bit started;

  // 1 ms timepulses with the data path stopped, bank 0 valid
  ptp_bring_up();
  prepare_bank(0, 64, 0);
  host.write(RegIrqEnable, 32'h1 << IrqPulse);
  host.write(RegNextLabel, SourceFirstLabel);
  tracker.label_written = 1;
  tracker.written_label = SourceFirstLabel;
  arm_apply(SourceFirstLabel, 0, 0, 0, 200, 1);
  fork
    drive_pulses();
  join_none
  @(apply_event);

  // the generator takes the period in force in either mode, so the reference follows the apply
  repeat (100) @(posedge clk);
  ptp_in.period_ms = 1;
  repeat (100) @(posedge clk);
  check_active(0, 0, 0, 1, 200);
  source_wait_stopped();

  // generator boundaries half a period from the timepulses, their pulses synchronized
  host.write(PtpSyncAddr, 32'h1);
  source_irq_clear();
  source_pulse_cycle(first);
  second = 32'(100 + seed % 1000);
  host.write(PtpSetNsAddr, 32'd500_000);
  host.write(PtpSetSecLoAddr, second);
  host.write(PtpSetSecHiAddr, 32'h0);
  host.write(PtpCommandAddr, 32'h1);
  source_irq_clear();
  source_pulse_cycle(second_pulse);
  spacing = second_pulse - first;
  $display("ptp source: timepulses reach the registers in cycles %0d and %0d, %0d apart", first,
           second_pulse, spacing);
  if (spacing != SourcePulseSpacing)
    $fatal(1, "timepulses %0d cycles apart, %0d expected at 1 ms without offset or jitter", spacing,
           SourcePulseSpacing);
  read_register(PtpStatusAddr, value);
  if (!value[3]) $fatal(1, "PTP_STATUS %08h: the synchronized bit is not in force", value);
  read_register(RegLastLabel, label);
  if (label != tracker.label)
    $fatal(1, "LAST_LABEL %0d, the time base model has %0d", label, tracker.label);
  label = label + 1;

  source_shadow_start(label);
  read_register(RegConfigErrorCount, errors_before);
  read_register(RegStatus, value);
  if (!value[2] || !value[4] || value[0] || value[1])
    $fatal(1, "STATUS %08h before the source change: bank and prototype valid, stopped", value);
  read_register(RegTimeStatus, value);
  $display("ptp source: TIME_STATUS %02h in gps mode", value);
  records_before = board.records;

  // TIME_SOURCE two cycles before the timepulse, APPLY_ARM with it
  source_irq_clear();
  target = second_pulse + spacing;
  fork
    source_write_pair(target - 2, TimeSourceAddr, 32'h1, RegCtrl, 32'h1, source_access,
                      arm_access);
    source_pulse_cycle(arrival, 2 * SourcePulseSpacing);
  join
  $display("ptp source: TIME_SOURCE = 1 in access cycle %0d, APPLY_ARM for label %0d in %0d, timepulse %0d reached the registers in cycle %0d",
           source_access, label, arm_access, tracker.label, arrival);
  if (arrival != target)
    $fatal(1, "the timepulse reached the registers in cycle %0d, placed for cycle %0d", arrival,
           target);
  if (tracker.label != label)
    $fatal(1, "the timepulse in cycle %0d is label %0d in the time base model, armed for %0d",
           arrival, tracker.label, label);

  // the front end ignores the timepulse from here and is held in acquisition
  disable_pulses();
  tracker.state = btm_pulse_tracker_model::Acquisition;
  repeat (100) @(posedge clk);
  source_check_ignored("gps to ptp", label, errors_before, started);
  read_register(RegTimeStatus, value);
  if (value[2])
    fail($sformatf("TIME_STATUS %02h after the timepulse of label %0d: LOCKED from a pulse of the old source",
                   value, label));
  host.check(TimeSourceAddr, 32'h1);
  host.check(PtpStatusAddr, 32'h10, 32'h10);
  if (started) return;

  // refused as late at the first generator pulse, whose label lies far past the timepulse's
  crossing = ptp_last_crossing.crossing + SourcePulseSpacing;
  while (longint'(cycle_now()) < crossing - 2000) @(posedge clk);
  read_register(RegStatus, value);
  if (!value[0] || (value & RefusedMask) != 0)
    fail($sformatf("STATUS %08h before the first generator pulse: the apply must still be armed",
                   value));
  ptp_next_pulse();
  if (ptp_last_crossing.crossing != crossing || !ptp_last_crossing.source_ptp ||
      !ptp_last_crossing.pulse.synchronized || int'(ptp_last_crossing.label - label) <= 0)
    $fatal(1, "reference pulse %0d at cycle %0d (source %0d, synchronized %0d), expected a synchronized generator pulse past %0d at cycle %0d",
           ptp_last_crossing.label, ptp_last_crossing.crossing, ptp_last_crossing.source_ptp,
           ptp_last_crossing.pulse.synchronized, label, crossing);
  repeat (2500) @(posedge clk);
  source_check_late("gps to ptp", ptp_last_crossing.label, errors_before);
  read_register(RegTimeStatus, value);
  if (!value[2])
    fail($sformatf("TIME_STATUS %02h after the synchronized generator pulse %0d: LOCKED expected",
                   value, ptp_last_crossing.label));
  if (board.records != records_before)
    fail($sformatf("%0d records with the data path stopped", board.records - records_before));
  $display("ptp source: gps to ptp, apply for label %0d refused as late at generator pulse %0d (crossing cycle %0d)",
           label, ptp_last_crossing.label, crossing);
endtask

// crossing and arrival of the next generator pulse
task automatic source_generator_pulse(output longint crossing, output longint arrival);
  int unsigned seen;
  source_irq_clear();
  seen = ptp_pulses_seen;
  source_pulse_cycle(arrival);
  crossing = ptp_last_crossing.crossing;
  if (ptp_pulses_seen != seen + 1 || arrival < crossing || arrival > crossing + PtpPulseBound)
    $fatal(1, "pulse in cycle %0d after %0d reference pulses, the last crossed in cycle %0d",
           arrival, ptp_pulses_seen - seen, crossing);
endtask

// ptp to gps: the mirror, a generator pulse two cycles after TIME_SOURCE = 0
task automatic source_ptp_to_gps();
  bit [31:0] value, label, errors_before, second;
  longint first_crossing, first_arrival, second_crossing, second_arrival, latency, spacing;
  longint target, arrival, source_access, arm_access;
  int unsigned records_before;
  bit started;

  // 1 ms generator pulses with the data path stopped, after a reset
  disable_pulses();
  reset_dut();
  period0_cycle = ptp_origin;
  model.calibrate(ptp_origin);
  origin_known = 1;
  calibration_pending = 0;
  load_prototype();
  program_servo(1);
  prepare_bank(0, 64, 0);
  second = 32'(200 + seed % 1000);
  host.write(PtpSetNsAddr, 32'd999_900_000);
  host.write(PtpSetSecLoAddr, second);
  host.write(PtpSetSecHiAddr, 32'h0);
  host.write(PtpCommandAddr, 32'h1);
  host.write(TimeSourceAddr, 32'h1);
  ptp_arm(second + 1, (second + 1) * 1000, 0, 0, 1);
  ptp_wait_apply(0, 0, 1);
  source_wait_stopped();
  host.write(RegIrqEnable, 32'h1 << IrqPulse);

  // latency from the crossing to the registers, twice
  ptp_next_pulse();
  repeat (100) @(posedge clk);
  source_generator_pulse(first_crossing, first_arrival);
  source_generator_pulse(second_crossing, second_arrival);
  latency = first_arrival - first_crossing;
  spacing = second_crossing - first_crossing;
  $display("ptp source: generator pulses cross in cycles %0d and %0d and reach the registers in %0d and %0d",
           first_crossing, second_crossing, first_arrival, second_arrival);
  if (second_arrival - second_crossing != latency || spacing != SourcePulseSpacing)
    $fatal(1, "generator latency %0d then %0d cycles, crossings %0d apart", latency,
           second_arrival - second_crossing, spacing);
  label = ptp_last_crossing.label + 1;

  source_shadow_start(label);
  read_register(RegConfigErrorCount, errors_before);
  read_register(RegStatus, value);
  if (!value[2] || !value[4] || value[0] || value[1])
    $fatal(1, "STATUS %08h before the source change: bank and prototype valid, stopped", value);
  records_before = board.records;

  // TIME_SOURCE two cycles before the generator pulse, APPLY_ARM with it
  source_irq_clear();
  target = second_crossing + spacing + latency;
  fork
    source_write_pair(target - 2, TimeSourceAddr, 32'h0, RegCtrl, 32'h1, source_access,
                      arm_access);
    source_pulse_cycle(arrival, 2 * SourcePulseSpacing);
  join
  $display("ptp source: TIME_SOURCE = 0 in access cycle %0d, APPLY_ARM for label %0d in %0d, generator pulse %0d (crossing cycle %0d) reached the registers in cycle %0d",
           source_access, label, arm_access, ptp_last_crossing.label, ptp_last_crossing.crossing,
           arrival);
  if (arrival != target || ptp_last_crossing.label != label ||
      ptp_last_crossing.crossing != second_crossing + spacing)
    $fatal(1, "generator pulse %0d reached the registers in cycle %0d, placed for label %0d in cycle %0d",
           ptp_last_crossing.label, arrival, label, target);

  repeat (100) @(posedge clk);
  source_check_ignored("ptp to gps", label, errors_before, started);
  host.check(TimeSourceAddr, 32'h0);
  host.check(PtpStatusAddr, 32'h0, 32'h10);
  if (started) return;

  // the first timepulse after the change, labelled past the armed label, refuses the apply
  host.write(RegNextLabel, label + 1);
  tracker.label_written = 1;
  tracker.written_label = label + 1;
  source_irq_clear();
  fork
    drive_pulses();
  join_none
  source_pulse_cycle(arrival, 2 * SourcePulseSpacing);
  repeat (100) @(posedge clk);
  if (tracker.label != label + 1)
    $fatal(1, "the first timepulse is label %0d in the time base model, %0d was written",
           tracker.label, label + 1);
  source_check_late("ptp to gps", label + 1, errors_before);
  if (board.records != records_before)
    fail($sformatf("%0d records with the data path stopped", board.records - records_before));
  $display("ptp source: ptp to gps, apply for label %0d refused as late at timepulse %0d in cycle %0d",
           label, label + 1, arrival);
  disable_pulses();
endtask

task automatic test_ptp_source_pulse();
  source_gps_to_ptp();
  source_ptp_to_gps();
endtask
