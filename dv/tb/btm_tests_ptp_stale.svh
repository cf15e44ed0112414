// cycles from a set's strobe to the crossing of a boundary lead_ns after the set value, at the
// addend in force: the clock holds the set value in the cycle after the strobe
function automatic longint ptp_stale_cycles(input int unsigned lead_ns);
  ptp_wide_t addend;
  addend = btm_ptp_model::addend_units(ptp_ref.addend_reg);
  return 1 + longint'(((ptp_wide_t'(lead_ns) <<< 32) + addend - 1) / addend);
endfunction

// the next pulse of the reference clock, which must carry the given label
task automatic ptp_stale_wait(input bit [31:0] label);
  while (int'(ptp_last_crossing.label - label) < 0) @(posedge clk);
  if (ptp_last_crossing.label != label)
    $fatal(1, "the reference's pulse after %0d is %0d", label - 1, ptp_last_crossing.label);
endtask

// the apply armed for the stale pulse took effect there. the run goes on to the set's own pulse,
// which the servo's checker sees dropped while running, and ends there
task automatic ptp_stale_taken(input bit [31:0] value, input bit [31:0] label);
  fail($sformatf("ACTIVE0 %08h: the start armed for %0d took effect at a pulse stamped before the set",
                 value, label));
  ptp_stale_wait(label + 1);
  while (longint'(cycle_now()) < ptp_last_crossing.crossing + 2 * PtpPulseBound) @(posedge clk);
  read_register(RegLastLabel, value);
  $display("ptp stale: LAST_LABEL %0d after the set's pulse %0d at cycle %0d", value, label + 1,
           ptp_last_crossing.crossing);
  finish_test();
  forever @(posedge clk);
endtask

// one round: sets for boundaries b and b + 1 of second S + 1 right after each other, then a set
// for b + 2 whose access cycle lies offset cycles after the crossing of b + 1 (pulse L2), and the
// arm for L2 two cycles after the set. L2 was stamped before the set's strobe, so the apply must
// wait and be refused as late at the first pulse after the set that reaches the registers
task automatic ptp_stale_round(input int unsigned round, input bit [31:0] set_second,
                               input int unsigned offset);
  bit [31:0] boundary, lead, label, value, errors_before, reasons_before, refused_at;
  longint cycles, first_crossing, crossing, set_access;
  int unsigned records_before;

  boundary = 32'(10 + (seed * 37 + round * 97) % 291);
  lead = 32'(126 + (seed * 53 + round * 41) % 100);
  label = set_second * 1000 + boundary + 1;
  cycles = ptp_stale_cycles(lead);

  // clear of the last pulse's context and well before the next, shadows for a start at L2,
  // nothing armed
  while (longint'(cycle_now()) < ptp_last_crossing.crossing + 3000 ||
         longint'(cycle_now()) > ptp_last_crossing.crossing + 300_000)
    @(posedge clk);
  host.write(RegShRun, 32'h1);
  host.write(RegShRate, 32'h0);
  host.write(RegShBank, 32'h0);
  host.write(RegShPhase, 32'd200);
  host.write(RegShPulsePeriod, 32'd1);
  host.write(RegApplyLabel, label);
  host.write(PtpSetSecLoAddr, set_second);
  host.write(RegIrqStatus, 32'hffff_ffff);
  read_register(RegConfigErrorCount, errors_before);
  read_register(RegStatus, value);
  reasons_before = value & RefusedMask;
  records_before = board.records;

  // boundary b, then b + 1 right after its crossing
  host.write(PtpSetNsAddr, boundary * 1_000_000 - lead);
  host.write(PtpCommandAddr, 32'h1);
  ptp_stale_wait(label - 1);
  first_crossing = ptp_last_crossing.crossing;
  host.write(PtpSetNsAddr, (boundary + 1) * 1_000_000 - lead);
  host.write(PtpCommandAddr, 32'h1);
  crossing = ptp_write_access[PtpCommandAddr] + 1 + cycles;

  // set for b + 2 in the crossing cycle of L2 or up to two cycles after it, arm right behind it
  host.write(PtpSetNsAddr, (boundary + 2) * 1_000_000 - lead);
  set_access = crossing + offset;
  @(posedge clk);
  if (longint'(cycle_now()) >= set_access - 1)
    $fatal(1, "cycle %0d is too late for a set with its access cycle in %0d", cycle_now(),
           set_access);
  while (longint'(cycle_now()) < set_access - 1) @(posedge clk);
  host.write_pair(PtpCommandAddr, 32'h1, RegCtrl, 32'h1);
  ptp_armed_label = label;
  ptp_armed_epoch = label;
  ptp_armed_refused = 1;
  ptp_armed_period = 1;
  ptp_armed = 1;

  // placement as intended, on the bus and on the reference clock
  if (ptp_write_access[PtpCommandAddr] != set_access || ptp_write_access[RegCtrl] != set_access + 2)
    $fatal(1, "the set's access cycle is %0d and the arm's %0d, intended %0d and %0d",
           ptp_write_access[PtpCommandAddr], ptp_write_access[RegCtrl], set_access, set_access + 2);
  if (ptp_last_crossing.label != label || ptp_last_crossing.crossing != crossing)
    $fatal(1, "the reference's last pulse is %0d at cycle %0d, intended %0d at cycle %0d",
           ptp_last_crossing.label, ptp_last_crossing.crossing, label, crossing);
  $display(
      "ptp stale: round %0d, boundary %0d, lead %0d ns: pulse %0d at cycle %0d, pulse %0d (L2) at %0d (+%0d), set access %0d (L2 + %0d), arm access %0d (L2 + %0d)",
      round, boundary, lead, label - 1, first_crossing, label, crossing, crossing - first_crossing,
      set_access, set_access - crossing, set_access + 2, set_access + 2 - crossing);

  // L2 is a pulse event, and the apply neither starts nor is refused at it
  while (longint'(cycle_now()) < crossing + PtpPulseBound + 4) @(posedge clk);
  read_register(RegActive0, value);
  if (value[0]) ptp_stale_taken(value, label);
  host.check(RegLastLabel, label);
  read_register(RegStatus, value);
  if (!value[0] || (value & RefusedMask) != reasons_before)
    fail($sformatf("STATUS %08h after pulse %0d from before the set: the apply must stay armed",
                   value, label));
  host.check(RegConfigErrorCount, errors_before);
  read_register(RegIrqStatus, value);
  if (!value[IrqPulse] || value[IrqApplyDone] || value[IrqConfigError])
    fail($sformatf("IRQ_STATUS %08h after pulse %0d: PULSE alone expected", value, label));

  // the set's own pulse L2 + 1, which the servo may drop while it still holds L2
  ptp_stale_wait(label + 1);
  $display("ptp stale: round %0d, pulse %0d of the set at cycle %0d (L2 + %0d)", round, label + 1,
           ptp_last_crossing.crossing, ptp_last_crossing.crossing - crossing);
  while (longint'(cycle_now()) < ptp_last_crossing.crossing + 2 * PtpPulseBound) @(posedge clk);
  read_register(RegLastLabel, value);
  refused_at = label + 1;
  if (value == label) begin
    read_register(RegStatus, value);
    if (!value[0] || (value & RefusedMask) != reasons_before)
      fail($sformatf("STATUS %08h after the dropped pulse %0d: the apply must still wait", value,
                     label + 1));
    read_register(RegActive0, value);
    if (value[0]) ptp_stale_taken(value, label);
    refused_at = label + 2;
    ptp_stale_wait(refused_at);
    while (longint'(cycle_now()) < ptp_last_crossing.crossing + 2 * PtpPulseBound) @(posedge clk);
    host.check(RegLastLabel, refused_at);
  end else if (value != label + 1)
    fail($sformatf("LAST_LABEL %0d after pulse %0d, expected %0d or %0d", value, label + 1, label,
                   label + 1));

  // refused as late at the first pulse after the set that reached the registers
  read_register(RegActive0, value);
  if (value[0]) ptp_stale_taken(value, label);
  read_register(RegStatus, value);
  if ((value & RefusedMask) != (32'h1 << RefusedLateBit) || value[0])
    fail($sformatf("STATUS %08h after pulse %0d: the apply armed for %0d must be refused as late",
                   value, refused_at, label));
  host.check(RegCtrl, 32'h0, 32'h1);
  host.check(RegConfigErrorCount, errors_before + 1);
  read_register(RegIrqStatus, value);
  if (!value[IrqConfigError] || value[IrqApplyDone])
    fail($sformatf("IRQ_STATUS %08h after pulse %0d: CONFIG_ERROR without APPLY_DONE expected",
                   value, refused_at));
  repeat (20_000) @(posedge clk);
  if (board.records != records_before)
    fail($sformatf("%0d records after the refused start", board.records - records_before));
  host.check(RegConfigErrorCount, errors_before + 1);
  host.check(RegActive0, 32'h0, 32'h1);
  $display("ptp stale: round %0d, start at %0d refused as late at pulse %0d%s", round, label,
           refused_at, refused_at == label + 1 ? "" : ", the servo dropped the one before");
endtask

// a set in the crossing cycle of a pulse or up to two cycles after it, with the arm for that pulse
// behind it: the pulse carries the time before the set, and no start may take effect at it. a
// start armed afterwards runs normally
task automatic test_ptp_stale();
  bit [31:0] value, second, start;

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

  // offsets 0, 1 and 2 in an order set by the seed
  for (int unsigned round = 0; round < 3; round++)
    ptp_stale_round(round, second + 3 + 2 * round, (round + seed) % 3);

  // a start at a later pulse of the set clock yields every interval from its epoch
  start = ptp_last_crossing.label + 1;
  ptp_arm(start, start, 1, 0, 1);
  ptp_wait_apply(1, 0, 1);
  polling = 1;
  run_records(plusarg_int("records", 8));
  if (board.epochs != 1 || board.first_records.size() != 1)
    fail($sformatf("%0d generations started, expected 1", board.epochs));
  else if (board.first_records[0].index != 0 || !board.first_records[0].flags[FlagEpoch] ||
           board.first_records[0].label != start)
    fail($sformatf("first record %s, expected label %0d index 0 with EPOCH",
                   board.first_records[0].describe(), start));
  if (board.gap_flags != 0)
    fail($sformatf("%0d records with GAP, %0d records lost", board.gap_flags, board.gap_records));
  $display("ptp stale: %0d records from label %0d", board.records,
           board.first_records.size() > 0 ? board.first_records[0].label : 0);
endtask
