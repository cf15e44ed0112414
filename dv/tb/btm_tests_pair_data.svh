localparam int unsigned PairSelectTrim = 0;
localparam int unsigned PairSelectGain = 1;
localparam int unsigned PairSelectStatus = 2;
localparam real TrimUnitsPerSecond = 16777216.0 * ModulatorHz;
localparam real GainOneReadout = 4194304.0;
pair_setting_t pair_setting;
real pair_skew_s[C];
real pair_gain_b[C];
int unsigned readout_checks = 0;
// the first read of PAIR_READ_DATA after the write must hold the value, and a second read, later,
// gives it anyway so that the loop can still be judged when the first is late
int unsigned late_readouts = 0;
function automatic real magnitude(input real value);
  return value < 0.0 ? -value : value;
endfunction

function automatic real trim_ns(input longint trim);
  return real'(trim) / TrimUnitsPerSecond * 1e9;
endfunction

function automatic void set_pair_channel(input int unsigned c, input real skew_ns,
                                         input real gain_b);
  pair_skew_s[c] = skew_ns * 1e-9;
  pair_gain_b[c] = gain_b;
  modulator_b[c].delay_s = pair_skew_s[c];
  modulator_b[c].gain = gain_b;
endfunction

// settings for a short run: larger steps, faster metrics and a short count
function automatic pair_setting_t quick_pair_setting();
  pair_setting_t setting;
  setting = default_pair_setting();
  setting.mu_gain = 4;
  setting.mu_delay = 7;
  setting.metric_shift = 4;
  setting.update_limit = 16384;
  setting.converge_count = 128;
  setting.disagree_time = 64;
  return setting;
endfunction

// pair ticks until every channel reports convergence, read through the readouts
int unsigned trace_every = plusarg_int("trace_every", 0);
// residual from the records: while averaging, y - a = (g - 1) a / 2 - d a' / 2 for a residual
// gain g and delay d of b, with a the model's output of a alone through the same final filter.
// runs of averaged records are fitted by least squares, a' from a windowed differentiator
localparam int unsigned DiffHalf = 20;
bit [7:0] last_status[C];
bit fit_active = 0;
real fit_y[C][$];
real fit_a[C][$];
real fit_sum[C][5];
real differentiator[2*DiffHalf+1];
function automatic void make_differentiator();
  real slope, window;
  for (int k = -int'(DiffHalf); k <= int'(DiffHalf); k++) begin
    window = 0.42 + 0.5 * $cos(Pi * k / (DiffHalf + 1)) + 0.08 * $cos(2.0 * Pi * k / (DiffHalf + 1));
    differentiator[k+DiffHalf] = (k == 0) ? 0.0 : window * $cos(Pi * k) / real'(k);
  end

  // a ramp gives exactly one
  slope = 0.0;
  for (int k = -int'(DiffHalf); k <= int'(DiffHalf); k++) slope += -real'(k) * differentiator[k+DiffHalf];
  foreach (differentiator[i]) differentiator[i] = differentiator[i] / slope;
endfunction

function automatic void fit_flush(input int unsigned c);
  real derivative, difference;
  for (int n = DiffHalf; n + DiffHalf < fit_a[c].size(); n++) begin
    derivative = 0.0;
    for (int k = -int'(DiffHalf); k <= int'(DiffHalf); k++)
      derivative += differentiator[k+DiffHalf] * fit_a[c][n-k];
    difference = fit_y[c][n] - fit_a[c][n];
    fit_sum[c][0] += fit_a[c][n] * fit_a[c][n];
    fit_sum[c][1] += fit_a[c][n] * derivative;
    fit_sum[c][2] += derivative * derivative;
    fit_sum[c][3] += fit_a[c][n] * difference;
    fit_sum[c][4] += derivative * difference;
  end
  fit_y[c].delete();
  fit_a[c].delete();
endfunction

function automatic void pair_record(input btm_record record);
  watch_record(record);
  foreach (record.status[c]) begin
    last_status[c] = record.status[c];
    if (!fit_active) continue;
    if (record.status[c][5:4] != 2'd2 || record.status[c][StatusInvalid] ||
        record.flags[FlagGap] || record.flags[FlagEpoch]) begin
      fit_flush(c);
      continue;
    end
    fit_y[c].push_back(real'(record.sample[c]));
    fit_a[c].push_back(real'(model.alone_last[c]));
  end
endfunction

// a step in gain or time shows as a difference between the record and the model's output of a
// alone, which is zero while a alone is the source. it is taken as the equivalent time step of the
// channel's tone, |y - a| / (amplitude x 2 pi f)
bit step_watch = 0;
real worst_step_ns[C];
function automatic void watch_record(input btm_record record);
  real step_ns, slope;
  if (!step_watch || record.flags[FlagGap]) return;
  foreach (record.sample[c]) begin
    if (record.status[c][StatusInvalid] || board.tone_frequency[c] <= 0.0) continue;
    slope = board.tone_amplitude[c] * 8388608.0 * 2.0 * Pi * board.tone_frequency[c];
    step_ns = magnitude(real'(record.sample[c]) - real'(model.alone_last[c])) / slope * 1e9;
    if (step_ns > worst_step_ns[c]) worst_step_ns[c] = step_ns;
  end
endfunction
