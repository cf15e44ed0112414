int bank_taps[2][];
bit [31:0] first_label;
function automatic int unsigned plusarg_int(input string name, input int unsigned fallback);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic real plusarg_real(input string name, input real fallback);
  real value;
  if ($value$plusargs({name, "=%f"}, value)) return value;
  return fallback;
endfunction

// minimum-phase bank: the linear design under a decaying window, so no two taps pair up
function automatic void design_minimum(input int unsigned length, output int taps[]);
  int  linear[];
  real values[];
  real sum;
  design_linear(length, linear);
  values = new[length];
  taps = new[length];
  sum = 0.0;
  for (int i = 0; i < length; i++) begin
    values[i] = real'(linear[i]) * $exp(-3.0 * i / length);
    sum = sum + values[i];
  end
  for (int i = 0; i < length; i++) taps[i] = int'($floor(values[i] / sum * 8388608.0 + 0.5));
endfunction

// a linear bank of L taps delays by (L - 1) / 2 samples at 2 fs, which is L - 1 ticks
function automatic bit [23:0] bank_delay(input int unsigned length, input bit minimum_phase);
  return minimum_phase ? 24'h0 : 24'(length - 1) << 16;
endfunction

localparam bit [31:0] FirstLabel = 32'd1000;

// group delays of the two configurations of top_backpressure, by channel modulo 4: whole and
// fractional inputs, and each channel changes kind at the second apply
localparam bit [23:0] GroupDelayFirst[4] = '{24'h030000, 24'h018000, 24'h050000, 24'h004000};
localparam bit [23:0] GroupDelaySecond[4] = '{24'h02C000, 24'h060000, 24'h07FFFF, 24'h010000};
function automatic int unsigned default_period_ms(input int unsigned rate);
  return rate <= 2 ? 1 : (rate == 3 ? 2 : 4);
endfunction

// the step threshold in seconds from the register (2^-16 periods)
function automatic real step_threshold_s();
  return real'(servo_setting.step_threshold) / 65536.0 / ModulatorHz;
endfunction

// alias bands: one tone per decimation stage, placed in the band that folds onto the passband at
// that stage, and each fitted at its alias frequency on the settled records
real alias_time[$];
real alias_value[C][$];
bit alias_active = 0;
function automatic void alias_record(input btm_record record);
  if (!alias_active || record.flags[FlagSettling] || record.flags[FlagInvalid]) return;
  if (!label_gps.exists(record.label)) return;
  alias_time.push_back(true_instant(record));
  for (int c = 0; c < C; c++) alias_value[c].push_back(real'(record.sample[c]));
endfunction

// amplitude in LSB of a tone of free phase at one frequency, mean removed
function automatic real alias_fit(input int unsigned channel, input real frequency);
  real mean, ss, sc, cc, ys, yc, det, a, b, x;
  mean = 0.0;
  foreach (alias_value[channel][i]) mean += alias_value[channel][i];
  mean = mean / real'(alias_value[channel].size());
  ss = 0.0;
  sc = 0.0;
  cc = 0.0;
  ys = 0.0;
  yc = 0.0;
  foreach (alias_time[i]) begin
    x = frequency * alias_time[i];
    x = 2.0 * Pi * (x - $floor(x));
    ss += $sin(x) * $sin(x);
    sc += $sin(x) * $cos(x);
    cc += $cos(x) * $cos(x);
    ys += (alias_value[channel][i] - mean) * $sin(x);
    yc += (alias_value[channel][i] - mean) * $cos(x);
  end
  det = ss * cc - sc * sc;
  a = (ys * cc - yc * sc) / det;
  b = (yc * ss - ys * sc) / det;
  return $sqrt(a * a + b * b);
endfunction

// gain of the loaded bank at a frequency in units of the output rate
function automatic real bank_gain(input int taps[], input real frequency_fs);
  real re, im;
  re = 0.0;
  im = 0.0;
  foreach (taps[n]) begin
    re += real'(taps[n]) * $cos(Pi * frequency_fs * real'(n));
    im -= real'(taps[n]) * $sin(Pi * frequency_fs * real'(n));
  end
  return $sqrt(re * re + im * im) / 8388608.0;
endfunction

`include "btm_tests_test_data.svh"
`include "btm_tests_pair_data.svh"
`include "btm_tests_regs_data.svh"
`include "btm_tests_capture_data.svh"
`include "btm_tests_drift_data.svh"
