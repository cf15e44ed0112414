// reset with an apb transfer held during it that must not complete, then the first access in
// the first cycle after the synchronizer releases
task automatic reset_dut(input int unsigned cycles = 16);
  // at power-up the reset synchronizer may already output reset, so its fall would be no event and
  // the units would keep their power-up state until the first edge. rst_n is therefore held high
  // for a few edges, with the checkers off, until the synchronizer has released, and then dropped.
  if ($realtime == 0) begin
    $assertoff;
    repeat (PowerUpEdges) @(posedge clk);
    #(PeriodNs * 0.3);
  end
  polling = 0;
  while (host.busy) @(posedge clk);
  sink_live = 0;
  sink.drop_partial();
  records_at_reset = sink.records;
  rst_n = 1'b0;
  #(PeriodNs * 0.05);
  $asserton;
  #(PeriodNs * 0.25);
  check_reset_outputs("right after rst_n fell");
  @(negedge clk);
  apb.psel = 1'b1;
  apb.penable = 1'b0;
  apb.paddr = RegId;
  apb.pwrite = 1'b0;
  @(negedge clk);
  apb.penable = 1'b1;
  repeat (cycles) begin
    @(negedge clk);
    check_reset_outputs("in reset");
  end
  host.idle();
  sink.drop_partial();
  model.reset();
  tracker.reset();
  emitted_reported = 0;
  label_gps.delete();
  local_start_last = 0;
  armed_valid = 0;
  board.pending.delete();
  board.active = null;
  rst_n = 1'b1;
  sink_live = 1;
  @(posedge clk);
  #(PeriodNs * 0.25);
  check_reset_outputs("before the synchronizer released");
  @(posedge clk);
  model.calibrate(longint'(cycle_now()));
  period0_cycle = cycle_now();
  calibration_pending = 1;
  origin_known = 0;
  first_edge_a = 0;
  host.check(RegId, BlockId);
  active_generation = 0;
endtask

task automatic read_register(input bit [11:0] addr, output bit [31:0] data);
  host.read(addr, data);
endtask

// final filter bank through the coefficient port, with its crc
task automatic load_bank(input bit bank, input int coefficients[], input bit minimum_phase,
                         input int unsigned length, input bit [23:0] delay,
                         input bit corrupt_crc = 0);
  logic [31:0] words [$];
  logic [31:0] crc;
  bit   [31:0] value;
  host.write(bank ? RegBank1Cfg : RegBank0Cfg, {15'h0, minimum_phase, 7'h0, 9'(length)});
  host.write(bank ? RegBank1Delay : RegBank0Delay, {8'h0, delay});
  host.write(RegCoefSelect, {31'h0, bank});
  for (int i = 0; i < (minimum_phase ? length : length / 2); i++) begin
    value = {8'h0, 24'(coefficients[i])};
    words.push_back(value);
    host.write(RegCoefData, value);
  end
  crc = crc32_words(words);
  host.check(RegCoefAddr, words.size(), 32'h1ff);
  host.check(RegCoefCrcActual, crc);
  host.write(RegCoefCrc, corrupt_crc ? crc ^ 32'h0000_0100 : crc);
  host.write(RegCoefCheck, 32'h1);
  read_register(RegIrqStatus, value);
  if (value[IrqCrcError] != corrupt_crc)
    fail($sformatf(
         "crc error interrupt %0d after a %s load",
         value[IrqCrcError],
         corrupt_crc ? "corrupt" : "good"
         ));
  host.write(RegIrqStatus, 32'h1 << IrqCrcError);
  model.set_bank(bank, coefficients, minimum_phase, length, delay, !corrupt_crc);
endtask

task automatic load_prototype(input bit corrupt_crc = 0);
  logic [23:0] table_words[PrototypeWords];
  logic [31:0] words[$];
  logic [31:0] crc;
  bit   [31:0] value;
  int file;
  file = $fopen(PrototypeFile, "r");
  if (file == 0) begin
    $fatal(1, "prototype %s not found", PrototypeFile);
  end
  $fclose(file);
  $readmemh(PrototypeFile, table_words);
  prototype = new[PrototypeWords];
  host.write(RegCoefSelect, 32'(CoefTargetPrototype));
  for (int i = 0; i < PrototypeWords; i++) begin
    value = {8'h0, table_words[i]};
    prototype[i] = int'({{8{table_words[i][23]}}, table_words[i]});
    words.push_back(value);
    host.write(RegCoefData, value);
  end
  crc = crc32_words(words);
  host.check(RegCoefAddr, PrototypeWords, 32'h3fff);
  host.check(RegCoefCrcActual, crc);
  host.write(RegCoefCrc, corrupt_crc ? ~crc : crc);
  host.write(RegCoefCheck, 32'h1);
  read_register(RegStatus, value);
  if (value[4] == corrupt_crc)
    fail($sformatf("PROTOTYPE_VALID %0d after a %s load", value[4], corrupt_crc ? "corrupt" : "good"));
  read_register(RegIrqStatus, value);
  if (value[IrqCrcError] != corrupt_crc)
    fail($sformatf("crc error interrupt %0d after a prototype load", value[IrqCrcError]));
  host.write(RegIrqStatus, 32'h1 << IrqCrcError);
  if (!corrupt_crc) model.set_prototype(prototype);
endtask

task automatic program_servo(input int unsigned period_ms);
  int unsigned extra;
  servo_setting.track_phase = DefaultTrackPhase;
  servo_setting.track_freq = DefaultTrackFreq;
  servo_setting.track_drift = DefaultTrackDrift;
  servo_setting.acq_phase = DefaultAcqPhase;
  servo_setting.acq_freq = DefaultAcqFreq;
  servo_setting.acq_drift = DefaultAcqDrift;
  servo_setting.settle_limit = DefaultSettleLimit;
  servo_setting.settle_count = DefaultSettleCount;
  servo_setting.step_threshold = DefaultStepThreshold;
  servo_setting.slew_rate = DefaultSlewRate;
  servo_setting.slew_limit = DefaultSlewLimit;
  servo_setting.bias_limit = DefaultBiasLimit;
  servo_setting.lock_count = DefaultLockCount;
  if (period_ms < 1000) begin
    extra = $clog2(period_ms);
    servo_setting.track_phase = gain_of(47186, 19);
    servo_setting.track_freq = gain_of(62915, 28 + extra);
    servo_setting.track_drift = gain_of(0, 0);
    servo_setting.acq_phase = gain_of(36700, 17);
    servo_setting.acq_freq = gain_of(41943, 24 + extra);
    servo_setting.acq_drift = gain_of(0, 0);
    servo_setting.settle_limit = 32'd263_882_791;
    servo_setting.settle_count = 8'd16;
    servo_setting.lock_count = 16'd16;
  end
  servo_setting.lock_count = 16'(plusarg_int("lock_count", servo_setting.lock_count));
  servo_setting.step_threshold = plusarg_int("step_threshold", servo_setting.step_threshold);
  servo_setting.slew_rate = plusarg_int("slew_rate", servo_setting.slew_rate);
  write_servo();
endtask

task automatic write_servo();
  host.write(RegGainTrackPhase, 32'(servo_setting.track_phase));
  host.write(RegGainTrackFreq, 32'(servo_setting.track_freq));
  host.write(RegGainTrackDrift, 32'(servo_setting.track_drift));
  host.write(RegGainAcqPhase, 32'(servo_setting.acq_phase));
  host.write(RegGainAcqFreq, 32'(servo_setting.acq_freq));
  host.write(RegGainAcqDrift, 32'(servo_setting.acq_drift));
  host.write(RegSettleLimit, servo_setting.settle_limit);
  host.write(RegSettleCount, 32'(servo_setting.settle_count));
  host.write(RegStepThreshold, servo_setting.step_threshold);
  host.write(RegSlewRate, servo_setting.slew_rate);
  host.write(RegSlewLimit, 32'(servo_setting.slew_limit));
  host.write(RegBiasLimit, servo_setting.bias_limit);
  host.write(RegLockCount, 32'(servo_setting.lock_count));
  model.set_servo(servo_setting);
endtask

task automatic poll_local_start();
  bit [31:0] value;
  fork
    watch_modulator_clocks();
  join_none
  forever begin
    repeat (50000) @(posedge clk);
    if (polling) begin
      read_register(LocalStartAddr, value);

      // the register keeps the previous start of a generation until its words begin, so only a
      // start after the last apply is new
      if (polling && value != local_start_last &&
          longint'(value) * 400 + longint'(period0_cycle) > longint'(apply_cycle)) begin
        local_start_last = value;
        model.local_start(active_generation, value);
      end
    end
  end
endtask

task automatic start_timing(input int unsigned block);
  timing_unlocked = $test$plusargs("timing_unlocked");
  grid_trace = $test$plusargs("grid_trace");
  if (grid_trace) model.keep_tokens = 1;
  foreach (meters[c]) begin
    meters[c] = new(board.tone_frequency[c], block);
    meters[c].reference_phase = modulator_a[c].tones.phase[0];
  end
  measure_timing = 1;
endtask

// rms and peak of the block errors, against the limit, with a minimum number of blocks
task automatic report_timing(input real limit_ns, input int unsigned minimum_blocks);
  measure_timing = 0;
  show_servo();
  if (grid_trace) report_contexts();
  if (tone_delay_ticks >= 0.0)
    $display(
        "timing bank: phase delay at the tone %.6f ticks, register %.6f ticks, its rounding adds %.3f ns to the fit",
        tone_delay_ticks, tone_delay_register_ticks,
        (tone_delay_ticks - tone_delay_register_ticks) * output_interval_s(active_rate) / 4.0 * 1e9);
  foreach (meters[c]) begin
    $display(
        "timing channel %0d: %0d blocks of %0d records at %.3f Hz, mean %.2f ns, rms %.2f ns, peak %.2f ns, amplitude %.6f",
        c, meters[c].errors_s.size(), meters[c].block, meters[c].frequency,
        meters[c].mean_s() * 1e9, meters[c].rms_s() * 1e9, meters[c].peak_s() * 1e9,
        meters[c].amplitudes.size() > 0 ? meters[c].amplitudes[0] : 0.0);
    if (grid_trace) report_split(c);
    if (meters[c].errors_s.size() < minimum_blocks)
      fail($sformatf(
           "channel %0d: %0d timing blocks measured, at least %0d needed",
           c,
           meters[c].errors_s.size(),
           minimum_blocks
           ));
    else if (meters[c].peak_s() > limit_ns * 1e-9)
      fail($sformatf(
           "channel %0d: peak time error %.2f ns beyond %.1f ns", c, meters[c].peak_s() * 1e9, limit_ns
           ));
  end
endtask

// the record error of each traced block against the grid error at the same records, and the chain's
// part as the difference. a block with an untraced record is left out of all three.
task automatic report_split(input int unsigned c);
  btm_timing_meter meter;
  meter = meters[c];
  $display(
      "timing split channel %0d: %0d blocks, %0d records, record mean %.2f ns peak %.2f ns, grid mean %.2f ns peak %.2f ns, chain mean %.2f ns peak %.2f ns, %0d blocks untraced",
      c, meter.grid_s.size(), meter.grid_s.size() * meter.block,
      btm_timing_meter::mean_of(meter.traced_errors_s) * 1e9,
      btm_timing_meter::peak_of(meter.traced_errors_s) * 1e9,
      btm_timing_meter::mean_of(meter.grid_s) * 1e9, btm_timing_meter::peak_of(meter.grid_s) * 1e9,
      btm_timing_meter::mean_of(meter.chain_s) * 1e9, btm_timing_meter::peak_of(meter.chain_s) * 1e9,
      meter.untraced_blocks);
endtask

// the first pulse's timestamp fixes the cycle of period 0 exactly: a timestamp is the counter
// value in the cycle that begins at the sampling edge
task automatic calibrate_time();
  bit [31:0] stamp;
  longint sampled;
  if (!calibration_pending || tracker.emitted.size() == 0) return;
  calibration_pending = 0;
  read_register(RegTimestampLo, stamp);
  sampled = tracker.emitted[tracker.emitted.size()-1].timestamp;
  if (sampled - longint'(stamp) != longint'(period0_cycle))
    $display(
        "note: counter is zero in cycle %0d, reset release suggests %0d",
        sampled - longint'(stamp),
        period0_cycle
    );
  period0_cycle = sampled - longint'(stamp);
  model.calibrate(period0_cycle);
  origin_known = 1;

  // a read returns the counter of its setup cycle, which is the cycle the host drives psel in
  if (check_clock_phase) begin
    bit [31:0] counter;
    longint unsigned setup;
    @(posedge clk);
    setup = cycle_now();
    #(PeriodNs * 0.1);
    read_register(RegCycleLo, counter);
    if (longint'(setup) - longint'(counter) != longint'(period0_cycle))
      fail($sformatf(
           "CYCLE_LO read in cycle %0d is %0d, so the counter is zero in cycle %0d, not %0d",
           setup,
           counter,
           longint'(setup) - longint'(counter),
           period0_cycle
           ));
  end
  if (check_clock_phase && (first_edge_a - period0_cycle) % 400 != 0)
    fail($sformatf(
         "mod_clk_a_o rises at cycle %0d, phase %0d of the time base, expected phase 0",
         first_edge_a,
         (first_edge_a - period0_cycle) % 400
         ));
endtask

// shadow writes and an armed apply at the pulse of the given label
task automatic arm_apply(input bit [31:0] label, input bit run, input int unsigned rate,
                         input bit bank, input int unsigned phase, input int unsigned period_ms,
                         input bit expect_refusal = 0, input int settling_records = SettleRecords);
  btm_epoch epoch;
  bit next_generation;
  // a negation passed straight into a bit argument arrives as 255 in this verilator
  next_generation = active_generation ^ 1'b1;
  host.write(RegShRun, {31'h0, run});
  host.write(RegShRate, 32'(rate));
  host.write(RegShBank, {31'h0, bank});
  host.write(RegShPhase, 32'(phase));
  host.write(RegShPulsePeriod, 32'(period_ms));
  host.write(RegApplyLabel, label);
  host.write(RegCtrl, 32'h1);
  if (!expect_refusal) begin
    if (run) begin
      // the model judges settling by the first record without INVALID, and tones are checked
      // from the first settled record on
      epoch = new(next_generation, rate, period_ms, label, -1, plusarg_int("tone_start", 0));
      board.expect_epoch(epoch);
    end
    model.expect_epoch(label, run, rate, bank, phase, period_ms, next_generation);
    clock_armed = 1;
    clock_armed_run = run;
    clock_armed_offset = phase;
    armed_label = label;
    armed_period_ms = period_ms;
    armed_valid = 1;
  end
endtask

// servo readouts, phase error and slew in 2^-24 periods, frequency error in 2^-36 periods a tick
task automatic show_servo();
  bit [31:0] status, phase_error, freq_error, slew;
  read_register(RegTimeStatus, status);
  read_register(RegPhaseError, phase_error);
  read_register(RegFreqError, freq_error);
  read_register(RegSlewRemaining, slew);
  $display("servo: TIME_STATUS %02h, phase error %.2f ns, frequency %.4f ppm, slew %.2f ns", status,
           real'(signed'(phase_error)) / 16777216.0 / ModulatorHz * 1e9,
           real'(signed'(freq_error)) / 4398047.0,
           real'(signed'(slew)) / 16777216.0 / ModulatorHz * 1e9);
endtask

task automatic show_time_status();
  bit [31:0] last, glitches, missed, status, stamp;
  read_register(RegLastLabel, last);
  read_register(RegGlitchCount, glitches);
  read_register(RegMissedCount, missed);
  read_register(RegTimeStatus, status);
  read_register(RegTimestampLo, stamp);
  $display(
      "time base: last label %0d, %0d glitches, %0d missed, status %0h, timestamp %0d, %0d pulses sent",
      last, glitches, missed, status, stamp, pulses_sent);
endtask

// waits until the time base has seen the pulse of a label
task automatic wait_label(input bit [31:0] label, input int unsigned max_pulses = 20);
  bit [31:0] last;
  for (int i = 0; i < max_pulses; i++) begin
    read_register(RegLastLabel, last);
    if (last >= label) return;
    @(pulse_event);
    repeat (20) @(posedge clk);
  end
  show_time_status();
  $fatal(1, "label %0d not reached", label);
endtask

task automatic next_label(output bit [31:0] label);
  read_register(RegLastLabel, label);
  label = label + 1;
endtask

task automatic check_active(input bit run, input int unsigned rate, input bit bank,
                            input int unsigned period_ms, input int unsigned phase);
  bit [31:0] value;
  read_register(RegActive0, value);
  if (value[0] != run || value[6:4] != rate || value[8] != bank || value[25:16] != period_ms)
    fail($sformatf(
         "ACTIVE0 %08h after an apply of run %0d rate %0d bank %0d period %0d",
         value,
         run,
         rate,
         bank,
         period_ms
         ));
  active_generation = value[12];
  read_register(RegActive1, value);
  if (value[8:0] != phase) fail($sformatf("ACTIVE1 %08h, expected phase %0d", value, phase));
endtask

task automatic run_records(input int unsigned count);
  int unsigned target;
  target = board.records + count;
  record_timeout = first_record_timeout();
  last_progress = cycle;
  while (board.records < target) @(record_done);
endtask

// tones per channel, each inside the passband of every rate
task automatic set_tones(input real amplitude, input real base_hz = 37.0);
  for (int c = 0; c < C; c++) begin
    real frequency;
    frequency = base_hz * (1.0 + 0.37 * c);
    modulator_a[c].tones = new();
    modulator_a[c].tones.add(amplitude, frequency, 0.1 * c);
    modulator_b[c].tones = new();
    modulator_b[c].tones.add(amplitude, frequency, 0.1 * c);
    board.tone_frequency[c] = frequency;
    board.tone_amplitude[c] = amplitude;
  end
endtask

// RECORD_COUNT against the records received since reset. the stream must be idle before and after
// the read, or a record may sit in the fifo that the sink has not counted. the register and the
// difference of the sink's counts both wrap at 2^32
task automatic check_record_count();
  bit [31:0] count;
  bit [31:0] received;
  longint unsigned beats;
  int unsigned quiet;
  for (int attempt = 0; attempt < 8; attempt++) begin
    quiet = 0;
    while (quiet < RecordCountQuiet) begin
      @(posedge clk);
      quiet = axis.tvalid ? 0 : quiet + 1;
    end
    beats = sink.beats_total;
    received = sink.records - records_at_reset;
    read_register(RegRecordCount, count);
    repeat (RecordCountQuiet) @(posedge clk);
    if (!axis.tvalid && sink.beats_total == beats) begin
      $display("RECORD_COUNT %0d, %0d records received since reset", count, received);
      if (count != received)
        fail($sformatf("RECORD_COUNT %0d, but %0d records were received since reset", count,
                       received));
      return;
    end
  end
  fail("no idle stream around a RECORD_COUNT read in 8 attempts");
endtask

task automatic finish_test();
  bit [31:0] value;
  record_timeout = 0;
  if (sink.hold_cycles != 0 && !sink.hold_done)
    fail($sformatf("tready held low, tvalid high for only %0d of %0d cycles", sink.hold_valid,
                   sink.hold_cycles));
  board.report();
  $display("model: %0d records compared sample by sample, %0d detections", model.checked,
           model.detections);
  $display("cycles %0d, pulses %0d, records %0d, beats %0d", cycle, pulses_sent, sink.records,
           sink.beats_total);
  clock_report();
  read_register(RegErrorInfo, value);
  if (value != 0) fail($sformatf("ERROR_INFO %08h: an internal queue overran", value));
  $display("errors: testbench %0d, scoreboard %0d, sink %0d, apb %0d, model %0d", errors,
           board.errors, sink.errors, host.errors, model.errors);
  errors += board.errors + sink.errors + host.errors + model.errors;
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED (%0d errors)", errors);
  $finish;
endtask

`include "btm_tb_modclk.svh"
