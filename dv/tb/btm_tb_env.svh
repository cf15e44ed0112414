// the framer flags settling for the chain's refill plus half the longest final filter
localparam int unsigned SettleChain = 17;
localparam int SettleRecords = SettleChain + 128;

// settings of the running test
int unsigned errors = 0;
int unsigned active_rate = 0;
int unsigned active_period_ms = 1000;
bit active_generation = 0;
bit [31:0] active_label = 0;

function automatic void fail(input string text);
  errors++;
  $display("ERROR at cycle %0d: %s", cycle, text);
endfunction

// outputs that reset holds low
function automatic void check_reset_outputs(input string when);
  if (apb.pready !== 1'b0 || apb.pslverr !== 1'b0 || apb.prdata !== 32'h0)
    fail({"apb outputs not idle ", when});
  if (axis.tvalid !== 1'b0 || axis.tlast !== 1'b0) fail({"stream outputs not idle ", when});
  if (irq !== 1'b0) fail({"irq_o high ", when});
  if (mod_clk_a !== 1'b0 || mod_clk_b !== 1'b0 || mod_rst !== '0 || test_dac !== 1'b0)
    fail({"modulator outputs not low ", when});
endfunction

// reset with an apb transfer held during it that must not complete, then the first access in
// the first cycle after the synchronizer releases
task automatic reset_dut(input int unsigned cycles = 16);
  // rst_n starts high so that its fall is an event the asynchronous resets see
  if ($realtime == 0) #(PeriodNs * 0.1);
  rst_n = 1'b0;
  #(PeriodNs * 0.3);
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
  armed_valid = 0;
  board.pending.delete();
  board.active = null;
  rst_n = 1'b1;
  @(posedge clk);
  #(PeriodNs * 0.25);
  check_reset_outputs("before the synchronizer released");
  @(posedge clk);
  model.calibrate(longint'(cycle_now()));
  period0_cycle = cycle_now();
  calibration_pending = 1;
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

longint unsigned period0_cycle;
longint unsigned first_edge_a;
bit calibration_pending;
bit check_clock_phase;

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
      epoch = new(
          next_generation,
          rate,
          period_ms,
          label,
          settling_records,
          SettleChain + 1 + model.bank[bank].length / 2
      );
      board.expect_epoch(epoch);
    end
    model.expect_epoch(label, run, rate, bank, phase, period_ms, next_generation);
    armed_label = label;
    armed_period_ms = period_ms;
    armed_valid = 1;
  end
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
  record_timeout = 64'd4_000_000;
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

// windowed-sinc lowpass for the final filter, cut at 0.45 of the output rate, q1.23
function automatic void design_linear(input int unsigned length, output int taps[]);
  real center, x, ideal, window, sum;
  real values[];
  values = new[length];
  taps = new[length];
  center = (length - 1) / 2.0;
  sum = 0.0;
  for (int i = 0; i < length; i++) begin
    x = i - center;
    ideal = (x == 0.0) ? 0.45 : $sin(Pi * 0.45 * x) / (Pi * x);
    window = 0.42 - 0.5 * $cos(2.0 * Pi * i / (length - 1)) +
        0.08 * $cos(4.0 * Pi * i / (length - 1));
    values[i] = ideal * window;
    sum = sum + values[i];
  end
  for (int i = 0; i < length; i++) taps[i] = int'($floor(values[i] / sum * 8388608.0 + 0.5));
endfunction

// input of scripts/btm_chain_ref.py
function automatic void write_dump(input bit [31:0] label0, input int final_taps[],
                                   input int averaged);
  int file;
  string line;
  file = $fopen(dump_path, "w");
  $fdisplay(file,
            "param channels %0d modulators %0d rate %0d period_ms %0d label0 %0d averaged %0d", C,
            M, active_rate, active_period_ms, label0, averaged);
  $fdisplay(file, "epoch_gps %.15e", epoch_gps);
  line = "final";
  foreach (final_taps[i]) line = {line, $sformatf(" %0d", final_taps[i])};
  $fdisplay(file, "%s", line);
  for (int c = 0; c < C; c++)
  foreach (modulator_a[c].tones.amplitude[i])
  $fdisplay(
      file,
      "tone %0d %.12e %.12e %.12e",
      c,
      modulator_a[c].tones.amplitude[i],
      modulator_a[c].tones.frequency[i],
      modulator_a[c].tones.phase[i]
  );
  for (int s = 0; s < S; s++) begin
    for (int start = 0; start < dump_bits[s].size(); start += 4096) begin
      $fwrite(file, "bits %0d ", s);
      for (int i = start; i < start + 4096 && i < dump_bits[s].size(); i++)
      $fwrite(file, "%0d", dump_bits[s][i]);
      $fwrite(file, "\n");
    end
  end
  foreach (dump_records[i]) $fdisplay(file, "%s", dump_records[i]);
  $fclose(file);
endfunction

task automatic finish_test();
  bit [31:0] value;
  record_timeout = 0;
  board.report();
  $display("model: %0d records compared sample by sample, %0d detections", model.checked,
           model.detections);
  $display("cycles %0d, pulses %0d, records %0d, beats %0d", cycle, pulses_sent, sink.records,
           sink.beats_total);
  read_register(RegErrorInfo, value);
  if (value != 0) fail($sformatf("ERROR_INFO %08h: an internal queue overran", value));
  errors += board.errors + sink.errors + host.errors + model.errors;
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED (%0d errors)", errors);
  $finish;
endtask
