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

localparam int unsigned PowerUpEdges = 4;
// records that the sink had taken when rst_n last fell, where RECORD_COUNT starts from zero
int unsigned records_at_reset = 0;
// cycles with tvalid low around a RECORD_COUNT read, longer than a record takes from the fifo write
// to tvalid
localparam int unsigned RecordCountQuiet = 256;
function automatic void check_clock_rise(input longint unsigned at);
  if (!check_clock_phase || !origin_known || (at - period0_cycle) % 400 == 0) return;
  if (clock_phase_errors < 4)
    fail($sformatf(
         "mod_clk_a_o rises in cycle %0d, phase %0d of the time base", at, (at - period0_cycle) % 400
         ));
  else errors++;
  clock_phase_errors++;
endfunction

// resampler prototype through the coefficient port, 8,192 words with their crc
localparam int unsigned PrototypeWords = 8192;
localparam string PrototypeFile = "dv/tests/cases/btm_prototype.hex";
int prototype[];
// servo gains for the pulse rate: the per-pulse gains stay, and the frequency gains, which act per
// base tick, halve with every doubling of the pulse period
servo_cfg_t servo_setting;
function automatic servo_gain_t gain_of(input int unsigned mantissa, input int unsigned shift);
  servo_gain_t gain;
  gain.mantissa = 16'(mantissa);
  gain.shift = 6'(shift);
  return gain;
endfunction

// the local stages report the start period of each generation, which the model needs
localparam bit [11:0] LocalStartAddr = 12'h06c;
bit polling = 0;
bit [31:0] local_start_last;
longint unsigned apply_cycle = 0;
// timing against the true grid instants, on locked records past settling
btm_timing_meter meters[C];
bit measure_timing = 0;
bit timing_unlocked = 0;
real previous_instant;
bit previous_instant_valid = 0;
function automatic real true_instant(input btm_record record);
  return label_gps[record.label] + real'(record.index) * output_interval_s(record.rate);
endfunction

// a minimum-phase bank has no single group delay, so its delay register can be set to the bank's
// phase delay at the tone, which is what the tone fit sees (+tone_delay). 16 fraction bits of a tick,
// where one bank input sample is two ticks.
real tone_delay_ticks = -1.0;
real tone_delay_register_ticks = 0.0;
function automatic bit [23:0] tone_delay(input int taps[], input real cycles_per_sample);
  real omega, real_part, imaginary_part, sum, moment, centroid, turn;
  bit [23:0] register;
  omega = 2.0 * Pi * cycles_per_sample;
  real_part = 0.0;
  imaginary_part = 0.0;
  sum = 0.0;
  moment = 0.0;
  foreach (taps[i]) begin
    real_part += real'(taps[i]) * $cos(omega * i);
    imaginary_part -= real'(taps[i]) * $sin(omega * i);
    sum += real'(taps[i]);
    moment += real'(taps[i]) * i;
  end

  // phase delay nearest the centroid
  centroid = moment / sum;
  turn = -$atan2(imaginary_part, real_part) - omega * centroid;
  turn = turn - 2.0 * Pi * $floor(turn / (2.0 * Pi) + 0.5);
  tone_delay_ticks = 2.0 * (centroid + turn / omega);
  register = 24'($rtoi(tone_delay_ticks * 65536.0 + 0.5));
  tone_delay_register_ticks = real'(register) / 65536.0;
  return register;
endfunction

int unsigned untimed_records = 0;
int unsigned step_records = 0;
int unsigned slewing_records = 0;
int unsigned invalid_records = 0;
// locked, settled and complete records only, unless a debug run measures every record
function automatic bit measurable(input btm_record record);
  if (record.flags[FlagInvalid] || record.flags[FlagStep] || record.flags[FlagSlewing]) return 0;
  return timing_unlocked || (record.flags[FlagLocked] && !record.flags[FlagSettling]);
endfunction

function automatic void time_record(input btm_record record);
  real instant, grid_error_s;
  if (record.flags[FlagStep]) step_records++;
  if (record.flags[FlagSlewing]) slewing_records++;
  if (record.flags[FlagInvalid]) invalid_records++;
  if (!label_gps.exists(record.label)) begin
    if (untimed_records++ < 4) fail($sformatf("%s: no pulse of this label was sent", record.describe()));
    else errors++;
    previous_instant_valid = 0;
    return;
  end
  instant = true_instant(record);
  if (previous_instant_valid && !record.flags[FlagGap] && !record.flags[FlagEpoch]) begin
    real step;
    step = instant - previous_instant - output_interval_s(record.rate);
    if ((step > 1e-9 || step < -1e-9) && untimed_records++ >= 4) errors++;
    else if (step > 1e-9 || step < -1e-9)
      fail($sformatf(
           "%s: tag lies %.3f us after the previous one, expected %.3f us",
           record.describe(),
           (instant - previous_instant) * 1e6,
           output_interval_s(record.rate) * 1e6
           ));
  end
  previous_instant = instant;
  previous_instant_valid = 1;
  if (!measure_timing) return;
  if (!measurable(record)) begin
    foreach (meters[c]) meters[c].clear_block();
    return;
  end
  if (grid_trace && trace_record(record, grid_error_s))
    foreach (meters[c]) meters[c].add_traced(instant, real'(record.sample[c]) / 8388608.0, grid_error_s);
  else foreach (meters[c]) meters[c].add(instant, real'(record.sample[c]) / 8388608.0);
endfunction

// position error of the grid against the oscillator model: each token's position against the true
// local instant of its projected tick, and each context against its pulse
bit grid_trace = 0;
real token_error_ns[bit [63:0]];
int unsigned tokens_traced = 0;
real record_grid_sum = 0.0;
int unsigned record_grid_count = 0;
function automatic real local_periods_of_gps(input real gps);
  return (oscillator.local_of_gps(gps) / CycleSeconds - real'(period0_cycle)) / 400.0;
endfunction

function automatic real periods_of_position(input logic [63:0] position);
  return real'(position[63:32]) + real'(position[31:0]) / 4294967296.0;
endfunction

function automatic void trace_tokens();
  btm_model_token made_token;
  real offset_ticks, gps;
  while (tokens_traced < model.done_tokens.size()) begin
    made_token = model.done_tokens[tokens_traced++];
    if (!label_gps.exists(made_token.token.tag.label)) continue;
    offset_ticks = real'(made_token.tick) + real'(RecordAlign) +
        real'(made_token.setting.bank.delay) / 65536.0;
    gps = label_gps[made_token.token.tag.label] +
        offset_ticks * output_interval_s(made_token.setting.rate) / 4.0;
    token_error_ns[{made_token.token.tag.label, 32'(made_token.tick)}] =
        (periods_of_position(made_token.token.position) - local_periods_of_gps(gps)) * 1e9 /
        ModulatorHz;
  end
endfunction

// grid error of a measured record: the token errors of its ticks weighted by h6 and the bank of the
// run (bank 0), which is the time error the tone fit should see if the data path adds none. the
// error is returned with the sign of the fit, in seconds.
function automatic bit trace_record(input btm_record record, output real grid_error_s);
  real weight, weighted, total;
  int unsigned ticks;
  int tick;
  bit [31:0] label;
  bit [63:0] key;
  grid_error_s = 0.0;
  trace_tokens();
  ticks = (16 * active_period_ms) >> record.rate;
  weighted = 0.0;
  total = 0.0;
  for (int q = 0; q < bank_taps[0].size(); q++) begin
    for (int n = 0; n < btm_coef_pkg::H6Taps; n++) begin
      int distance;
      distance = n - int'(btm_coef_pkg::H6Taps / 2);
      if (distance == 0) weight = real'(btm_coef_pkg::H6Centre);
      else if (distance % 2 != 0)
        weight = real'(btm_coef_pkg::H6Coef[((distance < 0 ? -distance : distance) - 1) / 2]);
      else continue;
      weight = weight * real'(bank_taps[0][q]);
      label = record.label;
      tick = 4 * int'(record.index) + 3 - 2 * q - n;
      while (tick < 0) begin
        label--;
        tick += int'(ticks);
      end
      key = {label, 32'(tick)};
      if (!token_error_ns.exists(key)) return 0;
      weighted += weight * token_error_ns[key];
      total += weight;
    end
  end
  record_grid_sum += weighted / total;
  record_grid_count++;
  grid_error_s = -weighted / total * 1e-9;
  return 1;
endfunction

function automatic void report_contexts();
  real gps, error_ns, true_length, ppm;
  real locked_sum, locked_squares, locked_peak;
  int unsigned locked_count;
  locked_sum = 0.0;
  locked_squares = 0.0;
  locked_peak = 0.0;
  locked_count = 0;
  for (int k = 0; k < model.servo.contexts.size(); k++) begin
    interval_ctx_t ictx;
    ictx = model.servo.contexts[k];
    if (!label_gps.exists(ictx.label)) continue;
    gps = label_gps[ictx.label];
    error_ns = (periods_of_position(ictx.position) - local_periods_of_gps(gps)) * 1e9 / ModulatorHz;
    // the context holds the tick length at the start of its interval
    true_length = (local_periods_of_gps(gps + 1e-3) - local_periods_of_gps(gps)) / 16.0;
    ppm = (real'(ictx.tick_length) / 281474976710656.0 / true_length - 1.0) * 1e6;
    $display("grid: context %0d label %0d position error %.2f ns, tick length error %.4f ppm%s%s",
             k, ictx.label, error_ns, ppm, ictx.locked ? " locked" : "",
             ictx.holdover ? " holdover" : "");
    if (ictx.locked) begin
      locked_sum += error_ns;
      locked_squares += error_ns * error_ns;
      if ((error_ns < 0 ? -error_ns : error_ns) > locked_peak)
        locked_peak = error_ns < 0 ? -error_ns : error_ns;
      locked_count++;
    end
  end
  if (locked_count > 0)
    $display("grid: %0d locked contexts, position error mean %.2f ns, rms %.2f ns, peak %.2f ns",
             locked_count, locked_sum / real'(locked_count),
             $sqrt(locked_squares / real'(locked_count)), locked_peak);
  foreach (tracker.emitted[k]) begin
    if (!label_gps.exists(tracker.emitted[k].label)) continue;
    $display("grid: pulse label %0d slot %0d, %.2f ns after its true instant%s",
             tracker.emitted[k].label, tracker.emitted[k].timestamp,
             (real'(tracker.emitted[k].timestamp - longint'(period0_cycle)) - 0.5 -
              local_periods_of_gps(label_gps[tracker.emitted[k].label]) * 400.0) * 1e9 / ClockHz,
             tracker.emitted[k].predicted ? " predicted" : "");
  end
  if (record_grid_count > 0)
    $display("grid: %0d measured records, mean error of the grid as the tone fit sees it %.2f ns",
             record_grid_count, -record_grid_sum / real'(record_grid_count));
endfunction

longint unsigned period0_cycle;
longint unsigned first_edge_a;
bit calibration_pending;
bit check_clock_phase;
bit origin_known;
int unsigned clock_phase_errors;
// the first record of a generation waits for the lead of its bank, up to 268 ticks
function automatic longint unsigned first_record_timeout();
  return 64'd4_000_000 + 64'd300 * 64'd25_600 * (64'd1 << active_rate);
endfunction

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
                                   input bit minimum_phase);
  int file;
  string line;
  file = $fopen(dump_path, "w");
  if (file == 0) begin
    fail({"cannot write the dump ", dump_path});
    return;
  end
  $fdisplay(file, "param channels %0d modulators %0d rate %0d period_ms %0d label0 %0d minimum %0d",
            C, M, active_rate, active_period_ms, label0, minimum_phase);
  $fdisplay(file, "param restarts %0d", model.dump_restarts);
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

  // words of 16 bits as the sinc takes them, oldest bit in bit 0
  for (int s = 0; s < S; s++) begin
    for (int start = 0; start < model.dump_words[s].size(); start += 256) begin
      $fwrite(file, "words %0d", s);
      for (int i = start; i < start + 256 && i < model.dump_words[s].size(); i++)
      $fwrite(file, " %04h", model.dump_words[s][i]);
      $fwrite(file, "\n");
    end
  end
  foreach (model.dump_lines[i]) $fdisplay(file, "%s", model.dump_lines[i]);
  foreach (dump_records[i]) $fdisplay(file, "%s", dump_records[i]);
  $fclose(file);
endfunction
