btm_test_model test_model;
longint test_origin_word = -1;
longint dac_start_word = -1;
int unsigned dac_bits_checked = 0;
int unsigned dac_bit_errors = 0;
int unsigned dac_run_length = 0;
bit dac_last_bit = 0;
// a running loop changes level about every 200 periods at 0.99 of full scale, and far more often at
// the amplitudes of these tests
localparam int unsigned DacStuckPeriods = 512;
function automatic bit [11:0] test_register(input int unsigned index);
  return RegTestBase + 12'(4 * index);
endfunction

// word k is prepared in its sample cycle, period 16k + 14 at phase 200
function automatic longint word_position(input longint unsigned at);
  return (longint'(at) - longint'(period0_cycle) + 600) % 6400;
endfunction

function automatic longint next_word_after(input longint unsigned at);
  return (longint'(at) - longint'(period0_cycle) + 600) / 6400;
endfunction

// the bit looped into a modulator input, checked against the dac of the model
function automatic bit looped_dac_bit(input longint unsigned at);
  longint period;
  bit expected;
  if (!origin_known || test_model == null) return test_dac;
  period   = (longint'(at) - longint'(period0_cycle) + 200) / 400;
  expected = test_model.dac_output(period);
  dac_bits_checked++;

  // the looped stream feeds the chain, so a wrong or stuck bit ends the run at once rather than
  // leaving the test to wait for records that never settle
  if (test_dac !== expected) begin
    dac_bit_errors++;
    fail($sformatf("test_dac_o %0b in period %0d, the model's dac gives %0b", test_dac, period,
                   expected));
    $fatal(1, "looped test dac differs from the model");
  end
  if (!test_model.dac_running || test_dac !== dac_last_bit) dac_run_length = 0;
  else dac_run_length++;
  dac_last_bit = test_dac;
  if (dac_run_length >= DacStuckPeriods) begin
    fail($sformatf("test_dac_o held at %0b for %0d periods up to period %0d while running",
                   test_dac, dac_run_length, period));
    $fatal(1, "looped test dac stuck");
  end
  return test_dac;
endfunction

// local position in modulator periods of the grid instant that a record represents
function automatic real record_position(input btm_record record);
  if (!label_gps.exists(record.label)) return -1.0;
  return (oscillator.local_of_gps(true_instant(record)) / CycleSeconds - real'(period0_cycle)) /
      400.0;
endfunction

// every record with its position, kept for the fits after the run
class btm_test_records extends btm_record_checker;
  real position[$];
  bit usable[$];
  int value[C][$];
  bit [7:0] status[C][$];
  int unsigned usable_count = 0;

  virtual function string check(input btm_record record);
    bit settled;
    settled = !record.flags[FlagSettling] && !record.flags[FlagInvalid] &&
        !record.flags[FlagGap] && label_gps.exists(record.label);
    position.push_back(record_position(record));
    usable.push_back(settled);
    if (settled) usable_count++;
    for (int c = 0; c < C; c++) begin
      value[c].push_back(record.sample[c]);
      status[c].push_back(record.status[c]);
    end
    return "";
  endfunction

  // the last unbroken run of usable records, cut to a multiple of the block
  function void last_usable(input int unsigned block, output int first, output int last);
    int unsigned count;
    last  = position.size() - 1;
    first = last + 1;
    while (first > 0 && usable[first-1]) first--;
    count = last - first + 1;
    first = last + 1 - (count / block) * block;
  endfunction
endclass

btm_test_records test_records;
// gain of final bank 0 at a frequency, its delay taken out
function automatic real final_gain(input real hz);
  real re, im, angle;
  re = 0.0;
  im = 0.0;
  foreach (bank_taps[0][i]) begin
    angle = 2.0 * Pi * hz * i / (8000.0 / real'(1 << active_rate));
    re += real'(bank_taps[0][i]) * $cos(angle);
    im += real'(bank_taps[0][i]) * $sin(angle);
  end
  return $sqrt(re * re + im * im) / 8388608.0;
endfunction

// the sinc5 /16 response that an injected sequence does not pass
function automatic real sinc_gain(input real hz);
  real x;
  x = Pi * hz / ModulatorHz;
  if (x == 0.0) return 1.0;
  return ($sin(16.0 * x) / (16.0 * $sin(x))) ** 5;
endfunction

// a sin + b cos + c at nu cycles per period from the reference position, least squares
function automatic void fit_tone(input int unsigned channel, input real nu, input real reference,
                                 input int first, input int last, output real a, output real b,
                                 output real c);
  real m[3][3], v[3], basis[3], det;
  foreach (m[i, j]) m[i][j] = 0.0;
  foreach (v[i]) v[i] = 0.0;
  for (int r = first; r <= last; r++) begin
    real angle;
    angle = 2.0 * Pi * nu * (test_records.position[r] - reference);
    basis[0] = $sin(angle);
    basis[1] = $cos(angle);
    basis[2] = 1.0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) m[i][j] += basis[i] * basis[j];
      v[i] += basis[i] * real'(test_records.value[channel][r]);
    end
  end
  det = m[0][0] * (m[1][1] * m[2][2] - m[1][2] * m[2][1]) -
      m[0][1] * (m[1][0] * m[2][2] - m[1][2] * m[2][0]) +
      m[0][2] * (m[1][0] * m[2][1] - m[1][1] * m[2][0]);
  a = (v[0] * (m[1][1] * m[2][2] - m[1][2] * m[2][1]) -
       m[0][1] * (v[1] * m[2][2] - m[1][2] * v[2]) +
       m[0][2] * (v[1] * m[2][1] - m[1][1] * v[2])) / det;
  b = (m[0][0] * (v[1] * m[2][2] - m[1][2] * v[2]) -
       v[0] * (m[1][0] * m[2][2] - m[1][2] * m[2][0]) +
       m[0][2] * (m[1][0] * v[2] - v[1] * m[2][0])) / det;
  c = (m[0][0] * (m[1][1] * v[2] - v[1] * m[2][1]) -
       m[0][1] * (m[1][0] * v[2] - v[1] * m[2][0]) +
       v[0] * (m[1][0] * m[2][1] - m[1][1] * m[2][0])) / det;
endfunction

// amplitude and time error of a fitted tone against its expected amplitude
function automatic void judge_tone(input string what, input real amplitude, input real phase,
                                   input real nu, input real expected, input real tolerance,
                                   input real limit_ns);
  real error_ns;
  error_ns = phase / (2.0 * Pi * nu) / ModulatorHz * 1e9;
  $display("%s: amplitude %.2f LSB, expected %.2f (ratio %.7f, tolerance %.1f LSB), time error %.2f ns",
           what, amplitude, expected, amplitude / expected, tolerance, error_ns);
  if (amplitude - expected > tolerance || expected - amplitude > tolerance)
    fail($sformatf("%s: amplitude %.2f LSB, expected %.2f within %.1f", what, amplitude, expected,
                   tolerance));
  if (error_ns > limit_ns || error_ns < -limit_ns)
    fail($sformatf("%s: time error %.2f ns beyond %.1f ns", what, error_ns, limit_ns));
endfunction

function automatic void forget_counts(input int unsigned s);
  test_model.clip_events[s] = 0;
  test_model.instability_base[s] = model.detector[s].detections;
endfunction
