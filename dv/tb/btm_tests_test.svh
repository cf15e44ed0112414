// writes are issued well clear of a sample cycle, so the first word that uses them is known exactly
task automatic test_unit_write(input int unsigned index, input bit [31:0] value,
                               input bit expect_error = 0);
  longint word;
  while (word_position(cycle_now()) < 200 || word_position(cycle_now()) > 5800) @(posedge clk);
  host.write(test_register(index), value, expect_error);
  word = next_word_after(cycle_now());
  if (expect_error) return;
  test_model.write(word, index, value);
  if (index == TestCtrlIndex) test_origin_word = word;
  if (index == DacCtrlIndex) dac_start_word = word + 1;
endtask

// records until enough settled ones are in
task automatic run_usable(input int unsigned count, input int unsigned limit);
  int unsigned target;
  target = board.records + limit;
  record_timeout = first_record_timeout();
  last_progress = cycle;
  while (test_records.usable_count < count && board.records < target) @(record_done);
  if (test_records.usable_count < count)
    fail($sformatf("%0d settled records after %0d, %0d needed", test_records.usable_count, limit,
                   count));
endtask

task automatic check_test_start();
  bit [31:0] value;
  while (cycle_now() < period0_cycle + 6400 * test_origin_word + 6000) @(posedge clk);
  read_register(test_register(TestStartIndex), value);
  if (value[27:0] != 28'(test_origin_word))
    fail($sformatf("TEST_START %0d, the write predicts word %0d", value[27:0], test_origin_word));
  else $display("TEST_START %0d as predicted", value[27:0]);
endtask

task automatic check_test_status(input bit [3:0] expected);
  bit [31:0] value;
  read_register(test_register(TestStatusIndex), value);
  if (value[3:0] != expected)
    fail($sformatf("TEST_STATUS %0h, expected %0h", value[3:0], expected));
endtask

// records with the test flag per channel, and injected words per stream
task automatic check_injected(input bit [S-1:0] streams);
  int unsigned flagged[C];
  for (int c = 0; c < C; c++) begin
    flagged[c] = 0;
    for (int r = 0; r < test_records.status[c].size(); r++)
    if (test_records.status[c][r][StatusTest]) flagged[c]++;
  end
  for (int s = 0; s < S; s++) begin
    $display("stream %0d: %0d words injected", s, test_model.injected[s]);
    if (streams[s] && test_model.injected[s] == 0) fail($sformatf("stream %0d never injected", s));
    if (!streams[s] && test_model.injected[s] != 0) fail($sformatf("stream %0d injected", s));
  end
  for (int c = 0; c < C; c++) begin
    $display("channel %0d: %0d of %0d records carry TEST", c, flagged[c],
             test_records.status[c].size());
    if (streams[c*M] && flagged[c] == 0) fail($sformatf("no record of channel %0d carries TEST", c));
    if (!streams[c*M] && flagged[c] != 0) fail($sformatf("channel %0d carries TEST", c));
  end
endtask

task automatic test_unit_bring_up();
  test_model = new(S);
  model.test_unit = test_model;
  test_records = new();
  board.checkers.push_back(test_records);
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, plusarg_int("taps", 64), 0);
  start_first(0, 0, 200, 1);
endtask

// pulses every P words on channel 0: its records against the model, then the mean and the
// fundamental of one period of the pulse train against the chain's gain
task automatic test_unit_pulse();
  int unsigned amplitude, period, per_record;
  int first, last;
  real nu, a, b, c, expected, gain;
  amplitude = plusarg_int("test_amplitude", 6000000);
  period = plusarg_int("test_period", 512);
  per_record = 16 << active_rate;
  test_unit_bring_up();
  board.tone_frequency[0] = 0.0;
  test_unit_write(TestAmplitudeIndex, amplitude);
  test_unit_write(TestPeriodIndex, period);
  test_unit_write(TestMaskIndex, 32'hf0f3);
  host.check(test_register(TestMaskIndex), 32'hf0f3 & ((64'd1 << S) - 1));

  // mode 3 is refused and must not restart the sequence
  test_unit_write(TestCtrlIndex, 32'h13, 1);
  test_unit_write(TestCtrlIndex, 32'h10 | TestModePulse);
  check_test_start();
  check_test_status(4'b0100);
  run_usable(2 * period / per_record + 4, 150);
  check_injected(4'b0011);

  // one period of the train holds every harmonic whole, so the fit separates them exactly
  test_records.last_usable(period / per_record, first, last);
  $display("pulse train: %0d settled records, records %0d to %0d", last - first + 1, first, last);
  nu = 1.0 / (16.0 * period);
  fit_tone(0, nu, 16.0 * test_origin_word - 22.5, first, last, a, b, c);
  gain = final_gain(ModulatorHz * nu) / sinc_gain(ModulatorHz * nu);
  expected = 2.0 * amplitude / period * gain;
  judge_tone("pulse train fundamental", $sqrt(a * a + b * b), $atan2(-a, b), nu, expected,
             1.2e-3 * expected + 4.0, 20.0);
  expected = real'(amplitude) / period * final_gain(0.0);
  $display("pulse train mean: %.3f LSB, expected %.3f", c, expected);
  if (c - expected > 5e-5 * expected + 4.0 || expected - c > 5e-5 * expected + 4.0)
    fail($sformatf("pulse train mean %.3f LSB, expected %.3f", c, expected));

  // period, amplitude and mask changed without a restart: the pulses move to channel 1
  board.tone_frequency[1] = 0.0;
  test_unit_write(TestPeriodIndex, 200);
  test_unit_write(TestAmplitudeIndex, 3000000);
  test_unit_write(TestMaskIndex, 32'h4);
  first = test_records.position.size();
  run_records(plusarg_int("records_after", 16));
  if (test_model.injected[2] == 0) fail("stream 2 never injected after the mask moved");
  last = 0;
  for (int r = first; r < test_records.position.size(); r++)
  if (test_records.status[1][r][StatusTest]) last++;
  $display("after the mask moved: %0d of %0d records of channel 1 carry TEST", last,
           test_records.position.size() - first);
  if (last == 0) fail("no record of channel 1 carries TEST after the mask moved");
endtask

// a step of A for P words, then -A: plateaus at the dc gain, edges where the words change. P is
// long enough for the first edge to fall on settled records.
task automatic test_unit_step();
  int unsigned amplitude, period, plateaus[2], edges_found;
  real edge0, distance, level, expected, worst, tolerance;
  amplitude = plusarg_int("test_amplitude", 4000000);
  period = plusarg_int("test_period", 1536);
  test_unit_bring_up();
  board.tone_frequency[0] = 0.0;
  test_unit_write(TestAmplitudeIndex, amplitude);
  test_unit_write(TestPeriodIndex, period);
  test_unit_write(TestMaskIndex, 32'h1);
  test_unit_write(TestCtrlIndex, 32'h10 | TestModeStep);
  check_test_start();
  check_test_status(4'b0100);
  run_records(plusarg_int("records", 132));
  check_injected(4'b0001);

  // edges lie midway between the last word of one sign and the first of the other
  edge0 = 16.0 * test_origin_word - 30.5;
  expected = real'(amplitude) * final_gain(0.0);
  tolerance = 5e-5 * expected + 16.0;
  plateaus[0] = 0;
  plateaus[1] = 0;
  edges_found = 0;
  worst = 0.0;
  foreach (test_records.position[r]) begin
    int half;
    if (!test_records.usable[r]) continue;
    half = int'($floor((test_records.position[r] - edge0) / (16.0 * period)));
    distance = test_records.position[r] - edge0 - 16.0 * period * half;
    if (distance > 16.0 * period - distance) distance = 16.0 * period - distance;
    if (half < 0 || distance < 6400.0) continue;
    level = real'(test_records.value[0][r]) * ((half % 2 == 0) ? 1.0 : -1.0);
    plateaus[half%2]++;
    if ((level > expected ? level - expected : expected - level) > worst)
      worst = level > expected ? level - expected : expected - level;
    if (level - expected > tolerance || expected - level > tolerance)
      fail($sformatf("step record %0d: %0d LSB, plateau %.1f within %.1f", r,
                     test_records.value[0][r], (half % 2 == 0) ? expected : -expected, tolerance));
  end
  $display("step plateaus: %0d records at +A, %0d at -A, expected %.2f LSB, worst %.2f LSB", plateaus[0],
           plateaus[1], expected, worst);
  if (plateaus[0] == 0 || plateaus[1] == 0) fail("a plateau of the step has no settled record");

  // the differences of a linear-phase step response are symmetric about the edge, so their
  // centroid over both plateaus finds it without interpolating between records
  for (int half = 1; edge0 + 16.0 * period * half + 6400.0 < test_records.position[$]; half++) begin
    real target, moment, total, centre;
    int count;
    target = edge0 + 16.0 * period * half;
    moment = 0.0;
    total = 0.0;
    count = 0;
    for (int r = 0; r + 1 < test_records.position.size(); r++) begin
      real difference;
      if (test_records.position[r] < target - 6400.0 || test_records.position[r+1] > target + 6400.0)
        continue;
      if (!test_records.usable[r] || !test_records.usable[r+1]) begin
        count = -1;
        break;
      end
      difference = real'(test_records.value[0][r] - test_records.value[0][r+1]);
      moment += difference * (test_records.position[r] + test_records.position[r+1]) / 2.0;
      total += difference;
      count++;
    end
    if (count < 40) continue;
    centre = moment / total;
    edges_found++;
    $display("step edge %0d: centre %.3f periods from the edge, over %0d records", half,
             centre - target, count + 1);
    if (centre - target > 1.0 || target - centre > 1.0)
      fail($sformatf("step edge %0d lies %.3f periods from where the words change", half,
                     centre - target));
  end
  if (edges_found == 0) fail("no edge of the step between settled records");
endtask

// a sine on stream 0 (channel 0) and stream 3 (b of channel 1, which the records do not carry)
task automatic test_unit_sine();
  int unsigned amplitude;
  bit [31:0] frequency;
  int first, last;
  real nu, hz, a, b, c, expected;
  amplitude = plusarg_int("test_amplitude", 5000000);
  frequency = plusarg_int("test_freq", 32'h0100_0000);
  test_unit_bring_up();
  nu = real'(frequency) / 68719476736.0;
  hz = nu * ModulatorHz;
  board.tone_frequency[0] = hz;
  board.tone_amplitude[0] = real'(amplitude) / 8388608.0;
  test_unit_write(TestAmplitudeIndex, amplitude);
  test_unit_write(TestFreqIndex, frequency);
  test_unit_write(TestMaskIndex, 32'h9);
  test_unit_write(TestCtrlIndex, 32'h10 | TestModeSine);
  check_test_start();
  check_test_status(4'b0100);
  run_usable(plusarg_int("settled", 48), 150);
  check_injected(4'b1001);
  test_records.last_usable(1, first, last);
  fit_tone(0, nu, 16.0 * test_origin_word - 22.5, first, last, a, b, c);
  expected = real'(amplitude) * final_gain(hz) / sinc_gain(hz);
  judge_tone($sformatf("injected sine at %.3f Hz", hz), $sqrt(a * a + b * b), $atan2(b, a), nu,
             expected, 1.2e-3 * expected + 4.0, 20.0);

  // a new frequency keeps the phase running, then a restart at 0.9 of full scale
  board.tone_frequency[0] = 0.0;
  test_unit_write(TestFreqIndex, 32'h0400_0000);
  run_records(8);
  test_unit_write(TestAmplitudeIndex, 7549747);
  test_unit_write(TestCtrlIndex, 32'h10 | TestModeSine);
  check_test_start();
  run_records(plusarg_int("records_after", 12));
endtask

// test_dac_o looped into modulator a of channel 0: every bit against the model's dac, and the
// tone of the records at the level of the sine
task automatic test_unit_dac();
  int unsigned amplitude;
  bit [31:0] frequency;
  int first, last;
  real nu, hz, a, b, c, expected;
  amplitude = plusarg_int("test_amplitude", 4194304);
  frequency = plusarg_int("test_freq", 32'h0100_0000);
  if (dac_loop_channel != 0) $fatal(1, "the dac test needs +dac_loop=0");
  test_unit_bring_up();
  nu = real'(frequency) / 68719476736.0;
  hz = nu * ModulatorHz;
  board.tone_frequency[0] = 0.0;
  test_unit_write(TestAmplitudeIndex, amplitude);
  test_unit_write(TestFreqIndex, frequency);
  test_unit_write(DacCtrlIndex, 32'h1);
  while (cycle_now() < period0_cycle + 6400 * dac_start_word) @(posedge clk);
  check_test_status(4'b1000);
  run_usable(plusarg_int("settled", 48), 150);
  $display("test dac: %0d looped bits checked, %0d differ", dac_bits_checked, dac_bit_errors);
  if (dac_bits_checked < 16 * 64) fail("too few looped dac bits checked");

  // bit p carries the sine of period p - 1, and the chain from the modulator input is flat
  test_records.last_usable(1, first, last);
  fit_tone(0, nu, 16.0 * dac_start_word + 1.0, first, last, a, b, c);
  expected = real'(amplitude) * final_gain(hz);
  judge_tone($sformatf("looped dac at %.3f Hz", hz), $sqrt(a * a + b * b), $atan2(b, a), nu,
             expected, 1.2e-3 * expected + 64.0, 20.0);

  // a stopped dac holds the loop low, and a restart at 1 kHz and 0.9 of full scale starts afresh
  test_unit_write(DacCtrlIndex, 32'h0);
  while (cycle_now() < period0_cycle + 6400 * dac_start_word) @(posedge clk);
  check_test_status(4'b0000);
  run_records(4);
  test_unit_write(TestAmplitudeIndex, 7549747);
  test_unit_write(TestFreqIndex, 32'h0400_0000);
  test_unit_write(DacCtrlIndex, 32'h1);
  while (cycle_now() < period0_cycle + 6400 * dac_start_word) @(posedge clk);
  check_test_status(4'b1000);
  run_records(plusarg_int("records_after", 12));
  $display("test dac: %0d looped bits checked in all, %0d differ", dac_bits_checked,
           dac_bit_errors);
endtask

// counts of every stream against the model, through a snapshot each
task automatic compare_counts(input string when);
  bit [31:0] clip, instability;
  int unsigned expected_clip, expected_instability;
  for (int s = 0; s < S; s++) begin
    host.write(test_register(CountSelectIndex), 32'(s));
    read_register(test_register(CountClipIndex), clip);
    read_register(test_register(CountInstabilityIndex), instability);
    expected_clip = test_model.clip_events[s];
    expected_instability = model.detector[s].detections - test_model.instability_base[s];
    if (expected_instability > 65535) expected_instability = 65535;
    $display("%s: stream %0d clip %0d (model %0d), instability %0d (model %0d)", when, s, clip,
             expected_clip, instability, expected_instability);
    if (clip != expected_clip || instability != expected_instability)
      fail($sformatf("%s: stream %0d counts clip %0d instability %0d, model %0d and %0d", when, s,
                     clip, instability, expected_clip, expected_instability));
  end
endtask

// clip and instability events from overdriven and stuck modulators, each burst given time to
// leave the windows before the counts are compared
task automatic test_unit_counters();
  bit [31:0] value;
  int unsigned burst, flush;
  burst = plusarg_int("burst", 8);
  flush = plusarg_int("flush", 16);
  test_unit_bring_up();
  board.tone_frequency[1] = 0.0;
  host.write(test_register(CountSelectIndex), 32'(S), 1);
  run_records(4);
  compare_counts("before any event");

  // a square wave with runs of 100 bits clips the sinc and trips the run limit
  modulator_a[1].oscillate_run = 100;
  modulator_a[1].mode = ModOscillate;
  run_records(burst);
  modulator_a[1].mode = ModNormal;
  run_records(flush);
  compare_counts("after overdriving stream 2");
  if (test_model.clip_events[2] == 0 || model.detector[2].detections == 0)
    fail("overdriving stream 2 made no clip or no instability event");

  // clear one stream, then b of channel 0 stuck low
  host.write(test_register(CountSelectIndex), 32'd2);
  host.write(test_register(CountClearIndex), 32'h1);
  forget_counts(2);
  host.check(test_register(CountClipIndex), 32'h0);
  modulator_b[0].stuck_value = 1'b0;
  modulator_b[0].mode = ModStuck;
  run_records(burst);
  modulator_b[0].mode = ModNormal;
  run_records(flush);
  compare_counts("after stream 1 was stuck");
  if (model.detector[1].detections == 0) fail("the stuck stream 1 was not detected");

  // clear every stream, then b of channel 1 overdriven under a run limit that it stays within
  host.write(test_register(CountClearIndex), 32'h2);
  for (int s = 0; s < S; s++) forget_counts(s);
  host.write(RegInstRunLimit, 32'd200);
  model.limits.run_limit = 200;
  compare_counts("after the clear of every stream");
  modulator_b[1].oscillate_run = 100;
  modulator_b[1].mode = ModOscillate;
  run_records(burst);
  modulator_b[1].mode = ModNormal;
  run_records(flush);
  compare_counts("after overdriving stream 3");
  if (test_model.clip_events[3] == 0) fail("overdriving stream 3 made no clip event");
  read_register(test_register(CountStatusIndex), value);
  if (value[1:0] != 2'b00) fail($sformatf("COUNT_STATUS %0h at the end", value[1:0]));
  read_register(RegInstabilityCount, value);
  if (value != model.detections)
    fail($sformatf("INSTABILITY_COUNT %0d, the model detected %0d", value, model.detections));
endtask

task automatic test_unit_test(input string name);
  case (name)
    "test_pulse": test_unit_pulse();
    "test_step": test_unit_step();
    "test_sine": test_unit_sine();
    "test_dac": test_unit_dac();
    "test_counters": test_unit_counters();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
