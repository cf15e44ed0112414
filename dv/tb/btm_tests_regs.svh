localparam bit [11:0] TimestampHiAddr = 12'h04c;
localparam bit [11:0] TestPeriodAddr = 12'h208;
localparam bit [11:0] UnmappedAddr = 12'h3f0;
localparam int unsigned WindowMax = 131071;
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

  // a read returns the value of its first access cycle
  timed_transfer(0, RegCycleLo, 0, value, slverr, waits, setup);
  expected = longint'(setup) + 1 - longint'(period0_cycle);
  if (longint'(value) != expected)
    fail($sformatf("CYCLE_LO %0d for a setup cycle at counter %0d, expected the first access cycle %0d",
                   value, expected - 1, expected));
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
