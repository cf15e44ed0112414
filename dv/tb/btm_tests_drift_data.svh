// drift per tick at the top level: the servo with drift gains at 1 kHz pulses, and the contexts
// whose drift reached records that the model compared
localparam longint DriftTickLimit = 64'sd1 <<< (DriftTickW - 1);

// the 1 s defaults keep their loop per pulse at a shorter pulse period when the frequency and drift
// gains, which act per base tick, grow by the ratio of 16,000 base ticks to the pulse's own (2^10
// for the 16 base ticks of 1 ms)
function automatic void scaled_servo_gains(input int unsigned scale_shift);
  servo_setting.track_phase = DefaultTrackPhase;
  servo_setting.track_freq =
      gain_of(DefaultTrackFreq.mantissa, DefaultTrackFreq.shift - scale_shift);
  servo_setting.track_drift =
      gain_of(DefaultTrackDrift.mantissa, DefaultTrackDrift.shift - scale_shift);
  servo_setting.acq_phase = DefaultAcqPhase;
  servo_setting.acq_freq = gain_of(DefaultAcqFreq.mantissa, DefaultAcqFreq.shift - scale_shift);
  servo_setting.acq_drift = gain_of(DefaultAcqDrift.mantissa, DefaultAcqDrift.shift - scale_shift);
  servo_setting.settle_limit = DefaultSettleLimit;
  servo_setting.settle_count = DefaultSettleCount;
  servo_setting.step_threshold = DefaultStepThreshold;
  servo_setting.slew_rate = DefaultSlewRate;
  servo_setting.slew_limit = DefaultSlewLimit;
  servo_setting.bias_limit = DefaultBiasLimit;
  servo_setting.lock_count = DefaultLockCount;
endfunction

// counts over the contexts that the model's tokens projected into, for every token of a record up
// to the last one received
int unsigned drift_contexts;
int unsigned drift_contexts_zero;
int unsigned drift_upper;
int unsigned drift_lower;
int unsigned drift_positive;
int unsigned drift_negative;
int unsigned drift_tokens;
longint drift_largest;
int drift_largest_label;
bit [31:0] drift_first_label;
bit [31:0] drift_first_index;
bit drift_first_valid;

function automatic bit record_received(input bit [31:0] label, input bit [31:0] index);
  if (!seen_channel[0] || label < first_label) return 0;
  return label < last_label[0] || (label == last_label[0] && index <= last_index[0]);
endfunction

function automatic void count_drift();
  bit counted[int unsigned];
  btm_model_token made_token;
  interval_ctx_t ictx;
  longint drift;
  drift_contexts = 0;
  drift_contexts_zero = 0;
  drift_upper = 0;
  drift_lower = 0;
  drift_positive = 0;
  drift_negative = 0;
  drift_tokens = 0;
  drift_largest = 0;
  drift_largest_label = -1;
  drift_first_valid = 0;
  foreach (model.done_tokens[i]) begin
    made_token = model.done_tokens[i];
    if (!record_received(made_token.token.tag.label, made_token.token.tag.index)) continue;
    ictx  = model.servo.contexts[made_token.projected];
    drift = longint'(ictx.drift);
    if (drift != 0) begin
      drift_tokens++;
      if (!drift_first_valid) begin
        drift_first_valid = 1;
        drift_first_label = made_token.token.tag.label;
        drift_first_index = made_token.token.tag.index;
      end
    end
    if (counted.exists(made_token.projected)) continue;
    counted[made_token.projected] = 1;
    if (drift == 0) begin
      drift_contexts_zero++;
      continue;
    end
    drift_contexts++;
    if (drift > 0) drift_positive++;
    else drift_negative++;
    if (drift == DriftTickLimit - 1) drift_upper++;
    else if (drift == -DriftTickLimit) drift_lower++;
    else if ((drift < 0 ? -drift : drift) > (drift_largest < 0 ? -drift_largest : drift_largest)) begin
      drift_largest = drift;
      drift_largest_label = int'(ictx.label);
    end
  end
endfunction
