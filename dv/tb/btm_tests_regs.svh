// one transfer driven here, so that its wait states (access cycles with pready low) are counted
task automatic timed_transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                              output bit [31:0] rdata, output bit slverr,
                              output int unsigned waits, output longint unsigned setup);
  while (host.busy) @(posedge clk);
  host.busy = 1;
  @(posedge clk);
  setup = cycle_now();
  @(negedge clk);
  apb.psel = 1;
  apb.penable = 0;
  apb.pwrite = write;
  apb.paddr = addr;
  apb.pwdata = write ? wdata : 32'h0;
  apb.pstrb = write ? 4'hf : 4'h0;
  apb.pprot = 3'b000;
  @(negedge clk);
  apb.penable = 1;
  waits = 0;
  forever begin
    @(posedge clk);
    if (apb.pready) break;
    waits++;
    if (waits > 64) $fatal(1, "apb: no pready within 64 cycles at %03h", addr);
  end
  rdata  = apb.prdata;
  slverr = apb.pslverr;
  @(negedge clk);
  host.idle();
endtask

task automatic check_waits(input string what, input bit write, input bit [11:0] addr,
                           input bit [31:0] wdata, input int unsigned expected_waits,
                           input bit expected_error);
  bit [31:0] data;
  bit slverr;
  int unsigned waits;
  longint unsigned setup;
  timed_transfer(write, addr, wdata, data, slverr, waits, setup);
  $display("apb timing: %s at %03h, %0d wait states%s", what, addr, waits,
           slverr ? ", pslverr" : "");
  if (waits != expected_waits)
    fail($sformatf("%s at %03h: %0d wait states, expected %0d", what, addr, waits, expected_waits));
  if (slverr != expected_error)
    fail($sformatf("%s at %03h: pslverr %0d, expected %0d", what, addr, slverr, expected_error));
  if (!write && slverr && data != 0) fail($sformatf("%s at %03h returned %08h", what, addr, data));
endtask

// wait states of every kind of access, the cycle a read samples, the WINDOW limit, the timestamp
// pair, and a run with the largest window and a glitch between two pulses
task automatic test_regs_bus();
  bit [31:0] value, low, high;
  bit slverr;
  int unsigned waits;
  longint unsigned setup;
  longint expected;
  set_tones(0.25);
  bring_up(1e-3);

  // the data path is stopped, so no engine read meets the group delay read
  check_waits("register read", 0, RegId, 0, 1, 0);
  check_waits("register write", 1, RegIrqEnable, 0, 0, 0);
  check_waits("group delay read", 0, RegGroupDelayBase, 0, 2, 0);
  check_waits("group delay write", 1, RegGroupDelayBase, 0, 0, 0);
  check_waits("test window read", 0, TestPeriodAddr, 0, 1, 0);
  check_waits("test window write", 1, TestPeriodAddr, 64, 1, 0);
  check_waits("refused write", 1, RegWindow, WindowMax + 1, 0, 1);
  check_waits("write to a read-only register", 1, RegId, 0, 0, 1);
  check_waits("unmapped read", 0, UnmappedAddr, 0, 1, 1);
  check_waits("group delay read of channel C", 0, RegGroupDelayBase + 12'(4 * C), 0, 1, 1);

  // WINDOW on both sides of its limit, each refusal leaving the last accepted value
  host.check(RegWindow, 40960);
  host.write(RegWindow, WindowMax);
  host.check(RegWindow, WindowMax);
  host.write(RegWindow, WindowMax + 1, 1);
  host.check(RegWindow, WindowMax);
  host.write(RegWindow, 32'hffff_ffff, 1);
  host.check(RegWindow, WindowMax);
  host.write(RegWindow, 32'h0002_0000 | 32'd100, 1);
  host.check(RegWindow, WindowMax);
  tracker.window = WindowMax;
  host.check(TimestampHiAddr, 0);

  prepare_bank(0, 64, 0);
  start_first(0, 0, 200, 1);

  // cycle_lo returns the count of the setup cycle, although other registers are sampled one cycle later
  timed_transfer(0, RegCycleLo, 0, value, slverr, waits, setup);
  expected = longint'(setup) - longint'(period0_cycle);
  if (longint'(value) != expected)
    fail($sformatf("CYCLE_LO %0d, expected %0d, the count of its setup cycle", value, expected));
  host.check(RegCycleHi, 0);

  // a pulse between the two halves: HI is the half latched by the LO read
  read_register(RegTimestampLo, low);
  expected = tracker.emitted[tracker.emitted.size()-1].timestamp - longint'(period0_cycle);
  if (longint'(low) != expected)
    fail($sformatf("TIMESTAMP_LO %0d, the last pulse was sampled at counter %0d", low, expected));
  @(pulse_event);
  repeat (200) @(posedge clk);
  read_register(TimestampHiAddr, high);
  if (high != 32'(expected >> 32))
    fail($sformatf("TIMESTAMP_HI %08h after a pulse between the reads, expected %08h", high,
                   32'(expected >> 32)));
  read_register(RegTimestampLo, low);
  expected = tracker.emitted[tracker.emitted.size()-1].timestamp - longint'(period0_cycle);
  if (longint'(low) != expected)
    fail($sformatf("TIMESTAMP_LO %0d after the pulse, expected %0d", low, expected));
  $display("timestamp pair read across a pulse at counter %0d; the counter stays below 2^32 in a run",
           expected);

  // the largest window still rejects a glitch halfway between two pulses
  pulses.glitch_after_s[pulse_number+2] = 0.5e-3;
  run_records(24);
  read_register(RegGlitchCount, value);
  if (value != 1) fail($sformatf("GLITCH_COUNT %0d with the largest window, expected 1", value));
endtask

// a stop protects the stopped bank until the local stages halt: writes at once are refused, an
// apply in the window is refused, the other bank stays writable, no record of the stopped run
// leaves after the fifo has emptied, and the bank reloaded as soon as it is free serves the restart
task automatic test_stop_bank();
  bit [31:0] status, value, unused;
  bit refused;
  bit [31:0] label;
  int unsigned polls;
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);
  prepare_bank(1, 64, 1);
  start_first(0, 0, 200, 1);
  run_records(12);

  // stop at the pulse after next, and the bank writes at once
  label = tracker.label + 2;
  arm_apply(label, 0, 0, 0, 200, 1);
  @(apply_event);
  repeat (200) @(posedge clk);
  stop_generation = active_generation;
  stop_cycle = apply_cycle;
  stop_watch = 1;
  read_register(RegStatus, status);
  $display("stop at label %0d, STATUS %08h %0d cycles after it", label, status, cycle - stop_cycle);
  if (!status[StatusTransition] || !status[StatusBank0Protected] || !status[7])
    fail($sformatf("STATUS %08h right after the stop, expected bits 1, 5 and 7", status));
  host.write(RegBank0Cfg, {15'h0, 1'b0, 7'h0, 9'd64}, 1);
  host.write(RegBank0Delay, {8'h0, bank_delay(64, 0)}, 1);
  host.write(RegCoefSelect, 32'h0, 1);
  host.write(RegBank1Delay, {8'h0, bank_delay(64, 1)});
  read_register(RegStatus, status);
  if (!status[StatusTransition])
    fail($sformatf("STATUS %08h: the window closed before the apply could be tried", status));

  // an apply inside the window is refused, with SH_BANK taken into the shadow copy
  host.write(RegIrqStatus, '1);
  arm_apply(tracker.label + 1, 1, 0, 1, 200, 1, 1);
  host.check(RegShBank, 1);
  begin
    bit [31:0] refused_label;
    refused_label = tracker.label + 1;
    while (tracker.label < refused_label) @(pulse_event);
  end
  repeat (2000) @(posedge clk);
  read_register(RegStatus, status);
  if (!status[StatusRefusedTransition])
    fail($sformatf("STATUS %08h after an apply in the stop window, expected REFUSED_TRANSITION",
                   status));
  read_register(RegConfigErrorCount, value);
  if (value != 1) fail($sformatf("CONFIG_ERROR_COUNT %0d after the refused apply", value));
  read_register(RegIrqStatus, value);
  if (!value[IrqConfigError]) fail("no CONFIG_ERROR interrupt after the refused apply");
  check_active(0, 0, 0, 1, 200);

  // poll until the bank is free, probing it on the way
  polls = 0;
  forever begin
    read_register(RegStatus, status);
    if (!status[StatusBank0Protected]) break;
    polls++;
    if (!status[StatusTransition])
      fail($sformatf("STATUS %08h: bank 0 protected outside a transition", status));
    host.transfer(1, RegBank0Delay, {8'h0, bank_delay(64, 0)}, unused, refused);
    if (!refused) fail("bank 0 written while the stopped run could still read it");
    repeat (2000) @(posedge clk);
  end
  if (status[StatusTransition]) fail($sformatf("STATUS %08h: bank 0 free inside a transition", status));
  $display("bank 0 protected for %0d polls (%0d cycles) after the stop; %0d records of the stopped run left after it",
           polls, cycle - stop_cycle, stop_tail_records);
  if (polls == 0) fail("bank 0 was free at once after the stop");

  // reload at once with other taps, then a pulse period passes with no record of the stopped run
  prepare_bank(0, 64, 1);
  prepare_bank(1, 64, 0);
  repeat (409600) @(posedge clk);
  if (stop_late_records != 0)
    fail($sformatf("%0d records of the stopped run left after the fifo had emptied",
                   stop_late_records));
  stop_watch = 0;
  apply_next(0, 0, 200, 1);
  run_records(12);
  apply_next(0, 1, 200, 1);
  run_records(12);
endtask
