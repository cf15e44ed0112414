// a set written right after a pulse, 181 ns before a boundary, which the clock then reaches
// about 75 cycles later
task automatic ptp_drop_set(input bit [31:0] ns, input bit [31:0] label);
  host.write(PtpSetNsAddr, ns);
  host.write(PtpCommandAddr, 32'h1);
  @(ptp_pulse_event);
  if (ptp_last_crossing.label != label)
    $fatal(1, "the set to %0d ns made the reference's pulse %0d, expected %0d", ns,
           ptp_last_crossing.label, label);
endtask

// the apply armed for a pulse that the servo dropped took effect anyway: the records after it
// against the rule for an apply at that pulse, with the scoreboard alone, because the model was
// told that the apply would not start
task automatic ptp_drop_taken(input bit [31:0] label, input bit generation);
  btm_epoch epoch;
  epoch = new(generation, 0, 1, label, -1, 0);
  board.expect_epoch(epoch);
  board.checkers.delete();
  run_records(8);
  if (board.first_records.size() > 0)
    $display("ptp drop: first record after the apply taken at label %0d: %s", label,
             board.first_records[0].describe());
  finish_test();
  forever @(posedge clk);
endtask

// sets about 81 cycles apart while stopped: the pulse at the third set's boundary finds the
// servo's inbox still holding the one before, and the start armed for it must be refused as late at
// the next pulse. a start armed afterwards runs normally
task automatic test_ptp_drop();
  bit [31:0] value, second, boundary, label, stamp, freq_before, errors_before;
  bit [31:0] addend;
  longint crossing;
  int unsigned records_before;

  // 1 ms pulses of the ptp clock with the data path stopped
  set_tones(0.25, 500.0);
  ptp_bring_up();
  prepare_bank(0, 64, 0);
  second = 32'(100 + seed % 1000);
  host.write(PtpSetNsAddr, 32'd999_900_000);
  host.write(PtpSetSecLoAddr, second);
  host.write(PtpSetSecHiAddr, 32'h0);
  host.write(PtpCommandAddr, 32'h1);
  host.write(TimeSourceAddr, 32'h1);
  ptp_arm(second + 1, (second + 1) * 1000, 0, 0, 1);
  ptp_wait_apply(0, 0, 1);

  // a set waits until the local stages have switched to the new generation, up to 1,024 periods
  do begin
    repeat (1000) @(posedge clk);
    read_register(RegStatus, value);
  end while (value[1]);

  // the servo's context of a pulse at the nominal addend, and the counts before the drop
  read_register(RegFreqError, freq_before);
  read_register(RegConfigErrorCount, errors_before);
  host.write(RegIrqStatus, 32'hffff_ffff);
  records_before = board.records;

  // the boundaries b, b + 1 and b + 2 of second S + 1, each 181 ns after its set, and a start at
  // L3 = (S + 1) x 1000 + b + 2 armed after the last set, because a set is refused while an apply
  // is armed
  boundary = 32'(10 + (seed * 37) % 291);
  label = (second + 3) * 1000 + boundary + 2;
  host.write(PtpSetSecLoAddr, second + 3);
  ptp_drop_set(boundary * 1_000_000 - 181, label - 2);
  ptp_drop_set((boundary + 1) * 1_000_000 - 181, label - 1);
  addend = btm_ptp_pkg::PtpAddendNominal + 32'h0010_0000;
  host.write(PtpAddendAddr, addend);
  crossing = ptp_last_crossing.crossing;
  host.write(PtpSetNsAddr, (boundary + 2) * 1_000_000 - 181);
  host.write(PtpCommandAddr, 32'h1);
  ptp_arm(label, label, 1, 0, 1, 1);
  if (ptp_last_crossing.label != label - 1)
    $fatal(1, "the apply for %0d was armed after the reference's pulse %0d", label,
           ptp_last_crossing.label);

  // the pulse before L3 reaches the registers 18 cycles after its crossing at the latest, and L3
  // comes about 80 cycles after it
  while (longint'(cycle_now()) < crossing + 40) @(posedge clk);
  host.check(RegLastLabel, label - 1);
  read_register(RegTimestampLo, stamp);
  host.write(RegIrqStatus, 32'h1 << IrqPulse);
  @(ptp_pulse_event);
  if (ptp_last_crossing.label != label)
    $fatal(1, "the third set made the reference's pulse %0d, expected %0d", ptp_last_crossing.label,
           label);
  $display("ptp drop: pulses %0d, %0d and %0d at cycles %0d, %0d and %0d", label - 2, label - 1,
           label, ptp_by_label[label-2].crossing, ptp_by_label[label-1].crossing,
           ptp_last_crossing.crossing);

  // pulse L3 is dropped for every user, and the apply waits for the next pulse
  repeat (2500) @(posedge clk);
  read_register(RegFreqError, value);
  if (value != freq_before)
    fail($sformatf("FREQ_ERROR %08h after pulse %0d, %08h before: the servo formed its context",
                   value, label, freq_before));
  read_register(RegLastLabel, value);
  if (value != label - 1)
    fail($sformatf("LAST_LABEL %0d after the dropped pulse %0d, expected %0d", value, label,
                   label - 1));
  read_register(RegTimestampLo, value);
  if (value != stamp)
    fail($sformatf("TIMESTAMP_LO %0d after the dropped pulse %0d, expected %0d of pulse %0d",
                   value, label, stamp, label - 1));
  read_register(RegIrqStatus, value);
  if (value[IrqPulse])
    fail($sformatf("IRQ_STATUS %08h: PULSE raised by the dropped pulse %0d", value, label));
  read_register(RegStatus, value);
  if (!value[0] || (value & RefusedMask) != 0)
    fail($sformatf("STATUS %08h after the dropped pulse %0d: the apply armed for it must wait",
                   value, label));
  read_register(RegActive0, value);
  if (value[0]) begin
    fail($sformatf("ACTIVE0 %08h: the apply armed for %0d started at a pulse with no context",
                   value, label));
    ptp_drop_taken(label, value[12]);
  end

  // refused as late at L3 + 1
  @(ptp_pulse_event);
  if (ptp_last_crossing.label != label + 1)
    $fatal(1, "the reference's pulse after %0d is %0d", label, ptp_last_crossing.label);
  repeat (2500) @(posedge clk);
  host.check(RegLastLabel, label + 1);
  read_register(RegStatus, value);
  if ((value & RefusedMask) != (32'h1 << RefusedLateBit) || value[0])
    fail($sformatf("STATUS %08h after pulse %0d: the apply armed for %0d must be refused as late",
                   value, label + 1, label));
  host.check(RegCtrl, 32'h0, 32'h1);
  host.check(RegConfigErrorCount, errors_before + 1);
  read_register(RegIrqStatus, value);
  if (!value[IrqConfigError] || !value[IrqPulse])
    fail($sformatf("IRQ_STATUS %08h after pulse %0d: CONFIG_ERROR and PULSE expected", value,
                   label + 1));
  host.check(RegActive0, 32'h0, 32'h1);

  // the new addend is in the context of L3 + 1, so the unchanged FREQ_ERROR above showed no context
  read_register(RegFreqError, value);
  if (value == freq_before)
    fail($sformatf("FREQ_ERROR %08h after pulse %0d with addend %08h, the same as at nominal",
                   value, label + 1, addend));
  repeat (20_000) @(posedge clk);
  if (board.records != records_before)
    fail($sformatf("%0d records after the refused start", board.records - records_before));

  // a start at the next pulse, with no set between, yields every interval from its epoch
  ptp_arm(label + 2, label + 2, 1, 0, 1);
  ptp_wait_apply(1, 0, 1);
  polling = 1;
  run_records(plusarg_int("records", 8));
  if (board.epochs != 1 || board.first_records.size() != 1)
    fail($sformatf("%0d generations started, expected 1", board.epochs));
  else if (board.first_records[0].index != 0 || !board.first_records[0].flags[FlagEpoch] ||
           board.first_records[0].label != label + 2)
    fail($sformatf("first record %s, expected label %0d index 0 with EPOCH",
                   board.first_records[0].describe(), label + 2));
  if (board.gap_flags != 0)
    fail($sformatf("%0d records with GAP, %0d records lost", board.gap_flags, board.gap_records));
  $display("ptp drop: boundary %0d, start refused at label %0d, %0d records from label %0d",
           boundary, label + 1, board.records,
           board.first_records.size() > 0 ? board.first_records[0].label : 0);
endtask
