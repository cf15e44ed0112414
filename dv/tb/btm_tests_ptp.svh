// host side of the ptp tests: capture entries against the reference, exchanges and the servo
ptp_wide_t host_t2[int];
ptp_wide_t host_t3[int];
int unsigned host_read[2];
int host_first_exchange;
int host_used_exchange;
real host_integral;
real host_offset_ns;
real host_offsets_ns[$];
real host_fit_time[$];
real host_fit_offset[$];
int unsigned host_in_bound;
bit host_synchronized;
bit host_steering;
bit host_step_pending;
int unsigned host_entries_checked;
int unsigned host_steps;
process host_process;
bit host_quit = 0;
process master_process;
process strobe_process[2];

localparam real HostKp = 0.3;
localparam real HostKi = 0.05;
localparam real HostStepNs = 20000.0;
localparam real HostBoundNs = 40.0;
localparam int unsigned HostLockCount = 8;
localparam int unsigned HostFitExchanges = 6;
int unsigned host_irq_seen;

function automatic real slope_of(input real x[$], input real y[$]);
  real mx, my, sxy, sxx;
  mx = 0.0;
  my = 0.0;
  foreach (x[i]) begin
    mx += x[i] / x.size();
    my += y[i] / y.size();
  end
  sxy = 0.0;
  sxx = 0.0;
  foreach (x[i]) begin
    sxy += (x[i] - mx) * (y[i] - my);
    sxx += (x[i] - mx) * (x[i] - mx);
  end
  return sxx > 0.0 ? sxy / sxx : 0.0;
endfunction

function automatic ptp_wide_t units_of_entry(input bit [47:0] sec, input bit [29:0] ns,
                                             input bit [15:0] frac);
  return ptp_wide_t'({80'h0, sec}) * PtpSecondUnits + (ptp_wide_t'({98'h0, ns}) <<< 32) +
      (ptp_wide_t'({112'h0, frac}) <<< 16);
endfunction

function automatic real ns_of_units(input ptp_wide_t units);
  return real'(longint'(units >>> 16)) / 65536.0;
endfunction

task automatic ptp_start_network(input real first_second_after_s);
  real now_gps;
  if (master_process != null) master_process.kill();
  for (int k = 0; k < 2; k++) if (strobe_process[k] != null) strobe_process[k].kill();
  ptp_event = '0;
  ptp_rng = new(seed + 41);
  ptp_t1.delete();
  ptp_t4.delete();
  for (int k = 0; k < 2; k++) begin
    ptp_strobe_local[k].delete();
    ptp_strobe_driven[k].delete();
  end
  host_t2.delete();
  host_t3.delete();
  host_read = '{0, 0};
  host_first_exchange = 0;
  host_used_exchange = -1;
  host_integral = 0.0;
  host_in_bound = 0;
  host_synchronized = 0;
  host_steering = 0;
  host_step_pending = 0;
  host_offsets_ns.delete();
  host_fit_time.delete();
  host_fit_offset.delete();

  // the master's second begins first_second_after_s from now
  now_gps = oscillator.gps_of_cycle(real'(cycle_now()));
  ptp_master_offset = 1.0 - (now_gps + first_second_after_s);
  ptp_cable_s = plusarg_real("cable_ns", 1500.0) * 1e-9;
  ptp_variation_s = plusarg_real("delay_rms_ns", 15.0) * 1e-9;
  fork
    begin
      strobe_process[0] = process::self();
      ptp_drive_strobes(0);
    end
    begin
      strobe_process[1] = process::self();
      ptp_drive_strobes(1);
    end
    begin
      master_process = process::self();
      ptp_master();
    end
  join_none
  #1;
endtask

// the host leaves its loop between transfers, so the bus is never left in the middle of one
task automatic ptp_stop_host();
  if (host_process == null) return;
  host_quit = 1;
  while (host_process != null) @(posedge clk);
endtask

// the master stops, and the strobes it queued are driven before the test goes on
task automatic ptp_stop_master();
  if (master_process != null) master_process.kill();
  master_process = null;
  for (int k = 0; k < 2; k++) ptp_strobe_local[k].delete();
  repeat (2 * 409_600 * ptp_sync_interval_s / 1e-3) @(posedge clk);
endtask

// one capture entry read in the documented order, popped by the last word, and compared with the
// next entry the reference wrote
task automatic ptp_read_entry(output bit valid, output ptp_model_entry_t entry);
  bit [31:0] info, frac, ns, sec_lo, sec_hi;
  ptp_model_entry_t expected;
  read_register(PtpCaptureInfoAddr, info);
  valid = info[0];
  entry = '{default: 0};
  if (!valid) return;
  read_register(PtpCaptureFracAddr, frac);
  read_register(PtpCaptureNsAddr, ns);
  read_register(PtpCaptureSecLoAddr, sec_lo);
  read_register(PtpCaptureSecHiAddr, sec_hi);
  entry.event_index = info[1];
  entry.lost = info[2];
  entry.lost0 = info[15:8];
  entry.lost1 = info[23:16];
  entry.sec = {sec_hi[15:0], sec_lo};
  entry.ns = ns[29:0];
  entry.frac = frac[15:0];
  if (info[31:24] != 0 || info[7:3] != 0 || frac[31:16] != 0 || ns[31:30] != 0 || sec_hi[31:16] != 0)
    fail($sformatf("capture entry with bits set outside its fields: info %08h", info));
  if (ptp_entries_expected.size() == 0) begin
    fail($sformatf("capture entry of input %0d at %0d.%09d read with none written by the reference",
                   entry.event_index, entry.sec, entry.ns));
    return;
  end
  expected = ptp_entries_expected.pop_front();
  host_entries_checked++;
  if (entry != expected)
    fail($sformatf(
         "capture entry input %0d lost %0d/%0d/%0d at %0d.%09d+%04h, expected input %0d lost %0d/%0d/%0d at %0d.%09d+%04h",
         entry.event_index, entry.lost, entry.lost0, entry.lost1, entry.sec, entry.ns, entry.frac,
         expected.event_index, expected.lost, expected.lost0, expected.lost1, expected.sec,
         expected.ns, expected.frac));
endtask

// entries paired with the frames of their input after skipping the lost ones
task automatic ptp_drain_captures();
  bit valid;
  ptp_model_entry_t entry;
  forever begin
    ptp_read_entry(valid, entry);
    if (!valid) return;
    host_read[0] += entry.lost0;
    host_read[1] += entry.lost1;
    if (entry.event_index == 0) host_t2[host_read[0]] = units_of_entry(entry.sec, entry.ns, entry.frac);
    else host_t3[host_read[1]] = units_of_entry(entry.sec, entry.ns, entry.frac);
    host_read[entry.event_index]++;
  end
endtask

// the newest exchange with all four times that the servo has not used, its offset in units of
// 2^-32 ns and the master's time of its sync
function automatic bit host_exchange(output ptp_wide_t offset, output real at_s);
  for (int k = int'(host_read[0]) - 1; k > host_used_exchange && k >= host_first_exchange; k--) begin
    if (host_t2.exists(k) && host_t3.exists(k) && k < ptp_t1.size() && k < ptp_t4.size()) begin
      offset = ((host_t2[k] - ptp_t1[k]) - (ptp_t4[k] - host_t3[k])) >>> 1;
      at_s = ns_of_units(ptp_t1[k] - ptp_wide_t'(ptp_master_second) * PtpSecondUnits) * 1e-9;
      host_used_exchange = k;
      return 1;
    end
  end
  return 0;
endfunction

// pi servo of the host, once a pulse: a step beyond the threshold, otherwise an addend
task automatic host_servo();
  real offset_ns, at_s, y;
  ptp_wide_t offset;
  longint correction;
  bit [31:0] addend;
  if (!host_exchange(offset, at_s)) return;
  offset_ns = ns_of_units(offset);
  host_offset_ns = offset_ns;
  host_offsets_ns.push_back(offset_ns);
  if (offset_ns > HostStepNs || offset_ns < -HostStepNs) begin
    host.write(PtpStepAddr, 32'($rtoi(-offset_ns)));
    host_integral = 0.0;
    host_in_bound = 0;
    host_step_pending = 1;
    host_steps++;
    if (host_synchronized) host.write(PtpSyncAddr, 32'h0);
    host_synchronized = 0;
    host_first_exchange = int'(host_read[0]) + 4;
    return;
  end

  // a line through the first exchanges gives the frequency, the loop takes over from there
  if (!host_steering) begin
    host_fit_time.push_back(at_s);
    host_fit_offset.push_back(offset_ns * 1e-9);
    if (host_fit_time.size() < HostFitExchanges) return;
    host_integral = slope_of(host_fit_time, host_fit_offset) * 1e-3;
    host_steering = 1;
  end
  host_integral += HostKi * offset_ns * 1e-9;
  y = (HostKp * offset_ns * 1e-9 + host_integral) / 1e-3;
  correction = longint'(y * 625.0 * 16777216.0);
  if (correction > 5_242_880) correction = 5_242_880;
  if (correction < -5_242_880) correction = -5_242_880;
  addend = 32'(longint'(btm_ptp_pkg::PtpAddendNominal) - correction);
  host.write(PtpAddendAddr, addend);
  if (offset_ns < HostBoundNs && offset_ns > -HostBoundNs) host_in_bound++;
  else host_in_bound = 0;
  if (!host_synchronized && host_in_bound >= HostLockCount) begin
    host.write(PtpSyncAddr, 32'h1);
    host_synchronized = 1;
  end else if (host_synchronized && (offset_ns > 4.0 * HostBoundNs || offset_ns < -4.0 * HostBoundNs)) begin
    host.write(PtpSyncAddr, 32'h0);
    host_synchronized = 0;
  end
endtask

// interrupt service: captures on every interrupt, the servo after each pulse
task automatic ptp_host(input bit servo);
  bit [31:0] status;
  host_process = process::self();
  forever begin
    while (irq !== 1'b1 && !host_quit) @(posedge clk);
    if (host_quit) begin
      host_quit = 0;
      host_process = null;
      return;
    end
    read_register(RegIrqStatus, status);
    host.write(RegIrqStatus, status);
    host_irq_seen |= status;
    if (status[IrqPtpCapture] || status[IrqPulse]) ptp_drain_captures();
    if (status[IrqPtpApplied] && host_step_pending) host_step_pending = 0;
    if (status[IrqPulse] && servo) host_servo();
    repeat (4) @(posedge clk);
  end
endtask

// the clock to the master's time from the first exchange, while the data path is stopped
task automatic ptp_set_from_exchange();
  ptp_wide_t offset;
  real at_s;
  bit [31:0] ns, sec_lo, sec_hi, frac;
  ptp_wide_t now, value;
  int unsigned waited;
  waited = 0;
  while (!host_exchange(offset, at_s)) begin
    repeat (1000) @(posedge clk);
    ptp_drain_captures();
    if (++waited > 2000) $fatal(1, "no complete exchange to set the clock from");
  end
  read_register(PtpTimeNsAddr, ns);
  read_register(PtpTimeSecLoAddr, sec_lo);
  read_register(PtpTimeSecHiAddr, sec_hi);
  read_register(PtpTimeFracAddr, frac);
  ptp_check_latched(ns, sec_lo, sec_hi, frac);

  // the writes after the read take about 40 cycles, which the host allows for
  now = units_of_entry({sec_hi[15:0], sec_lo}, ns[29:0], 16'h0) + (ptp_wide_t'(frac) & 64'hffff_ffff);
  value = now - offset + (ptp_wide_t'(100) <<< 32);
  begin
    ptp_model_time_t set_value;
    set_value = btm_ptp_model::resolve(value);
    host.write(PtpSetNsAddr, {2'b00, set_value.ns});
    host.write(PtpSetSecLoAddr, set_value.sec[31:0]);
    host.write(PtpSetSecHiAddr, {16'h0, set_value.sec[47:32]});
    host.write(PtpCommandAddr, 32'h1);
    $display("ptp: host set the clock to %0d.%09d", set_value.sec, set_value.ns);
  end
  host_first_exchange = int'(host_read[0]) + 2;
endtask

task automatic ptp_check_latched(input bit [31:0] ns, input bit [31:0] sec_lo, input bit [31:0] sec_hi,
                                 input bit [31:0] frac);
  if (ns != {2'b00, ptp_latched.ns} || sec_lo != ptp_latched.sec[31:0] ||
      sec_hi != {16'h0, ptp_latched.sec[47:32]} || frac != ptp_latched.frac)
    fail($sformatf("PTP_TIME read %0d.%09d+%08h, the reference latched %0d.%09d+%08h",
                   {sec_hi[15:0], sec_lo}, ns, frac, ptp_latched.sec, ptp_latched.ns,
                   ptp_latched.frac));
endtask

task automatic ptp_read_time();
  bit [31:0] ns, sec_lo, sec_hi, frac;
  read_register(PtpTimeNsAddr, ns);
  read_register(PtpTimeSecLoAddr, sec_lo);
  read_register(PtpTimeSecHiAddr, sec_hi);
  read_register(PtpTimeFracAddr, frac);
  ptp_check_latched(ns, sec_lo, sec_hi, frac);
endtask

// reset, the reference's origin against CYCLE_LO and the latched time, prototype and bank
task automatic ptp_bring_up();
  bit [31:0] counter;
  longint unsigned setup;
  oscillator.offset_ppm = plusarg_real("offset_ppm", 0.0);
  oscillator.drift_ppm_per_s = plusarg_real("drift_ppm", 0.0);
  fork
    ptp_follow_resets();
  join_none
  sink.handler = ptp_handler;
  reset_dut();
  if (!ptp_live) fail("the ptp reference did not start at reset");
  @(posedge clk);
  setup = cycle_now();
  #(PeriodNs * 0.1);
  read_register(RegCycleLo, counter);
  if (longint'(setup) - longint'(counter) != ptp_origin)
    fail($sformatf("CYCLE_LO read in cycle %0d is %0d, the reference starts in cycle %0d", setup,
                   counter, ptp_origin));
  period0_cycle = ptp_origin;
  model.calibrate(ptp_origin);
  origin_known = 1;
  calibration_pending = 0;
  ptp_read_time();
  host.check(TimeSourceAddr, 32'h0);
  host.check(PtpAddendActiveAddr, btm_ptp_pkg::PtpAddendNominal);
  host.check(PtpStatusAddr, 32'h0);
  load_prototype();
  program_servo(1);
endtask

// an apply at a pulse of the ptp clock: apply_label in the numbering in force, epoch_label in the
// numbering of the new period
task automatic ptp_arm(input bit [31:0] apply_label, input bit [31:0] epoch_label, input bit run,
                       input int unsigned rate, input int unsigned period_ms,
                       input bit expect_refusal = 0, input bit bank = 0);
  btm_epoch epoch;
  bit next_generation;
  next_generation = active_generation ^ 1'b1;
  host.write(RegShRun, {31'h0, run});
  host.write(RegShRate, 32'(rate));
  host.write(RegShBank, {31'h0, bank});
  host.write(RegShPhase, 32'd200);
  host.write(RegShPulsePeriod, 32'(period_ms));
  host.write(RegApplyLabel, apply_label);
  ptp_armed_label = apply_label;
  ptp_armed_epoch = epoch_label;
  ptp_armed_refused = expect_refusal;
  ptp_armed_period = period_ms;
  if (!expect_refusal) begin
    if (run) begin
      epoch = new(next_generation, rate, period_ms, epoch_label, -1, plusarg_int("tone_start", 0));
      board.expect_epoch(epoch);
    end
    model.expect_epoch(epoch_label, run, rate, bank, 200, period_ms, next_generation);
  end
  ptp_armed = 1;
  host.write(RegCtrl, 32'h1);
endtask

task automatic ptp_wait_apply(input bit run, input int unsigned rate, input int unsigned period_ms,
                              input bit bank = 0);
  int unsigned applies, refusals;
  applies = ptp_applies;
  refusals = ptp_refusals;
  while (ptp_applies == applies && ptp_refusals == refusals) repeat (16) @(posedge clk);
  if (ptp_applies == applies) fail("an apply expected to take effect was refused or late");
  repeat (400) @(posedge clk);
  check_active(run, rate, bank, period_ms, 200);
  active_rate = rate;
  active_period_ms = period_ms;
endtask

// STATUS reasons, CONFIG_ERROR and the arm after a refused apply
task automatic ptp_expect_refused(input bit [31:0] reasons, input string what);
  bit [31:0] value;
  int unsigned applies, refusals;
  applies = ptp_applies;
  refusals = ptp_refusals;
  while (ptp_applies == applies && ptp_refusals == refusals) repeat (16) @(posedge clk);
  if (ptp_refusals == refusals) fail({what, ": the apply took effect"});
  repeat (400) @(posedge clk);
  read_register(RegStatus, value);
  if ((value & RefusedMask) != reasons)
    fail($sformatf("%s: STATUS %08h, expected reasons %08h", what, value, reasons));
  if (value[0]) fail({what, ": the apply is still armed"});
  read_register(RegCtrl, value);
  if (value[0]) fail({what, ": CTRL still shows the apply armed"});
endtask

// the first pulse of a second: the next second's label, which the generator marks at 1 s
function automatic bit [31:0] ptp_next_second();
  return 32'(ptp_master_second + 1);
endfunction

// the host brings the clock to the master and selects ptp while stopped, the first boundary of a
// second applies 1 ms pulses with the path still stopped
task automatic ptp_select_source(input bit servo);
  bit [31:0] value;
  host.write(RegIrqEnable, (32'h1 << IrqPulse) | (32'h1 << IrqPtpCapture) | (32'h1 << IrqPtpApplied));
  host.write(PtpEventEnableAddr, 32'h3);
  ptp_start_network(plusarg_real("first_second_ms", 3.0) * 1e-3);
  ptp_set_from_exchange();
  read_register(PtpTimeNsAddr, value);
  read_register(PtpTimeSecLoAddr, value);
  if (value != 32'(ptp_master_second))
    $fatal(1, "the clock was set to second %0d after the master's second %0d had passed", value,
           ptp_master_second);
  fork
    ptp_host(servo);
  join_none
  host.write(TimeSourceAddr, 32'h1);
  read_register(PtpStatusAddr, value);
  if (!value[4]) fail($sformatf("PTP_STATUS %08h after TIME_SOURCE = 1", value));
  ptp_arm(ptp_next_second(), 32'(ptp_wide_t'(ptp_master_second + 1) * 1000), 0, 0, 1);
  ptp_wait_apply(0, 0, 1);
endtask

// the next pulse of the reference clock after the present cycle
task automatic ptp_next_pulse();
  int unsigned seen;
  seen = ptp_pulses_seen;
  while (ptp_pulses_seen == seen) repeat (8) @(posedge clk);
endtask

// LAST_LABEL still holds the epoch pulse's label in the old numbering, so the label is taken from
// the next pulse
task automatic ptp_start_run(input int unsigned rate, input int unsigned after_pulses);
  bit [31:0] label;
  ptp_next_pulse();
  label = ptp_last_crossing.label;
  ptp_arm(label + after_pulses, label + after_pulses, 1, rate, default_period_ms(rate));
  ptp_wait_apply(1, rate, default_period_ms(rate));
  polling = 1;
endtask

task automatic ptp_report_timing();
  real sum, squares, peak;
  int unsigned count;
  ptp_timing = 0;
  foreach (ptp_grid_meters[c]) begin
    $display(
        "ptp timing channel %0d against the ptp clock's grid: %0d blocks, mean %.2f ns, rms %.2f ns, peak %.2f ns",
        c, ptp_grid_meters[c].errors_s.size(), ptp_grid_meters[c].mean_s() * 1e9,
        ptp_grid_meters[c].rms_s() * 1e9, ptp_grid_meters[c].peak_s() * 1e9);
    $display(
        "ptp timing channel %0d against the master: %0d blocks, mean %.2f ns, rms %.2f ns, peak %.2f ns",
        c, ptp_master_meters[c].errors_s.size(), ptp_master_meters[c].mean_s() * 1e9,
        ptp_master_meters[c].rms_s() * 1e9, ptp_master_meters[c].peak_s() * 1e9);
    if (ptp_grid_meters[c].errors_s.size() < plusarg_int("timing_blocks", 4))
      fail($sformatf("channel %0d: %0d timing blocks against the ptp grid", c,
                     ptp_grid_meters[c].errors_s.size()));
    else if (ptp_grid_meters[c].peak_s() > plusarg_real("timing_limit_ns", 20.0) * 1e-9)
      fail($sformatf("channel %0d: peak error %.2f ns against the ptp grid", c,
                     ptp_grid_meters[c].peak_s() * 1e9));
    if (ptp_master_meters[c].errors_s.size() < plusarg_int("master_blocks", 4))
      fail($sformatf("channel %0d: %0d locked timing blocks against the master", c,
                     ptp_master_meters[c].errors_s.size()));
  end
  sum = 0.0;
  squares = 0.0;
  peak = 0.0;
  count = 0;
  foreach (host_offsets_ns[i])
  if (i >= host_offsets_ns.size() / 2) begin
    sum += host_offsets_ns[i];
    squares += host_offsets_ns[i] * host_offsets_ns[i];
    if ((host_offsets_ns[i] < 0 ? -host_offsets_ns[i] : host_offsets_ns[i]) > peak)
      peak = host_offsets_ns[i] < 0 ? -host_offsets_ns[i] : host_offsets_ns[i];
    count++;
  end
  if (count > 0)
    $display("ptp host: %0d exchanges in the second half, offset mean %.2f ns, rms %.2f ns, peak %.2f ns, %0d steps",
             count, sum / count, $sqrt(squares / count), peak, host_steps);
  $display("ptp: %0d pulses, %0d capture entries checked, %0d locked records, %0d step records, %0d label jumps",
           ptp_pulses_seen, host_entries_checked, ptp_locked_records, ptp_step_records,
           ptp_label_jumps);
endtask

// master, cable, phy strobes and the host servo at 1 kHz, every record against the model and
// the tone phase against the ptp clock's grid and the master
task automatic test_ptp_run();
  int unsigned rate;
  rate = plusarg_int("rate", 0);
  set_tones(plusarg_real("amplitude", 0.25), plusarg_real("tone_hz", 500.0) / (1 << rate));
  ptp_bring_up();
  prepare_bank(0, plusarg_int("taps", 64), 0);
  ptp_select_source(1);
  ptp_start_run(rate, 3);
  foreach (ptp_grid_meters[c]) begin
    ptp_grid_meters[c] = new(board.tone_frequency[c], plusarg_int("timing_block", 8));
    ptp_grid_meters[c].reference_phase = modulator_a[c].tones.phase[0];
    ptp_master_meters[c] = new(board.tone_frequency[c], plusarg_int("timing_block", 8));
    ptp_master_meters[c].reference_phase = modulator_a[c].tones.phase[0];
  end
  ptp_timing = 1;
  run_records(plusarg_int("records", 200));
  ptp_report_timing();
  if (!host_synchronized) fail("the host servo never set PTP_SYNC");
  ptp_read_time();
endtask

task automatic run_ptp_test(input string name);
  ptp_handler = new();
  ptp_handler.board = board;
  case (name)
    "ptp_run": test_ptp_run();
    "ptp_steps": test_ptp_steps();
    "ptp_period": test_ptp_period();
    "ptp_refusals": test_ptp_refusals();
    "ptp_capture": test_ptp_capture();
    "ptp_reset": test_ptp_reset();
    "ptp_gps_late": test_ptp_gps_late();
    "ptp_drop": test_ptp_drop();
    "ptp_stale": test_ptp_stale();
    "ptp_source_pulse": test_ptp_source_pulse();
    default: $fatal(1, "unknown test %s", name);
  endcase

  // records still waiting for a local start count as unchecked
  model.finish();
  if (model.checked != board.records)
    fail($sformatf("%0d records received, %0d compared with the model", board.records, model.checked));
endtask

`include "btm_tests_ptp_corners.svh"
`include "btm_tests_ptp_drop.svh"
`include "btm_tests_ptp_stale.svh"
`include "btm_tests_ptp_source.svh"
