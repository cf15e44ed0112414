package btm_servo_ref_pkg;
  import btm_pkg::*;

  typedef logic signed [127:0] wide_t;

  localparam wide_t Two16 = 128'sd1 << 16;
  localparam wide_t Two32 = 128'sd1 << 32;
  localparam wide_t Two43 = 128'sd1 << 43;
  localparam wide_t Two47 = 128'sd1 << 47;
  localparam wide_t Two48 = 128'sd1 << 48;
  localparam wide_t Two56 = 128'sd1 << 56;
  localparam wide_t Two63 = 128'sd1 << 63;
  localparam wide_t Two64 = 128'sd1 << 64;
  localparam wide_t Two31 = 128'sd1 << 31;
  localparam wide_t Two39 = 128'sd1 << 39;

  // floor division by a power of two, and wraps, written without shifts of signed values
  function automatic wide_t floor_div(wide_t value, int unsigned bits);
    wide_t d;
    wide_t q;
    d = 128'sd1 <<< bits;
    q = value / d;
    if ((value % d) != 0 && value < 0) q = q - 1;
    return q;
  endfunction

  function automatic wide_t wrap_unsigned(wide_t value, wide_t modulus);
    wide_t r;
    r = value % modulus;
    if (r < 0) r = r + modulus;
    return r;
  endfunction

  function automatic wide_t wrap_signed(wide_t value, wide_t modulus);
    wide_t r;
    r = wrap_unsigned(value, modulus);
    if (r >= modulus / 2) r = r - modulus;
    return r;
  endfunction

  function automatic wide_t absolute(wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic wide_t limit(wide_t value, wide_t low, wide_t high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic logic [31:0] sat32(wide_t value);
    return 32'(limit(value, -Two31, Two31 - 1));
  endfunction

  function automatic wide_t slew_at(wide_t slew, wide_t ticks, wide_t rate);
    wide_t m;
    m = absolute(slew) - ticks * rate;
    if (m < 0) m = 0;
    return (slew < 0) ? -m : m;
  endfunction

  function automatic wide_t gain_apply(wide_t es, servo_gain_t gain, int unsigned extra);
    return floor_div(es * wide_t'(gain.mantissa) * (128'sd1 <<< extra), gain.shift);
  endfunction

  // drift per base tick d = floor(a x 2^16 / P_prev), limited to 40 bits
  function automatic wide_t drift_per_tick(wide_t a, wide_t ticks);
    wide_t q;
    q = (a * Two16) / ticks;
    if ((a * Two16) % ticks != 0 && a < 0) q = q - 1;
    return limit(q, -Two39, Two39 - 1);
  endfunction

  // local tick length at base offset kf, and the mean tick length from the interval's start
  function automatic wide_t local_tick(interval_ctx_t ctx, wide_t kf);
    return wrap_unsigned(
        wide_t'(ctx.tick_length) + floor_div(kf * wide_t'($signed(ctx.drift)), 32), Two56
    );
  endfunction

  function automatic wide_t mean_tick(interval_ctx_t ctx, wide_t kf);
    return wrap_unsigned(
        wide_t'(ctx.tick_length) + floor_div(kf * wide_t'($signed(ctx.drift)), 33), Two56
    );
  endfunction

  // grid position of base offset kf (16 fraction bits) in the interval of a context
  function automatic wide_t grid_position(interval_ctx_t ctx, wide_t kf);
    wide_t pos;
    pos = wide_t'(ctx.position) + floor_div(kf * mean_tick(ctx, kf), 32) +
        floor_div(slew_at(wide_t'(ctx.slew), floor_div(kf, 16), wide_t'(ctx.slew_rate)), 8);
    return wrap_unsigned(pos, Two64);
  endfunction

  class servo_ref;
    servo_mode_e mode;
    int unsigned settle;
    wide_t theta;
    wide_t v;
    wide_t a;
    wide_t slew;
    wide_t bias;
    wide_t ticks_prev;
    wide_t rate_prev;
    wide_t vm_next;
    int unsigned lock_n;
    bit late_slew;
    bit locked;
    servo_status_t status;
    bit lock_lost;
    bit step;
    bit step_pending;
    wide_t last_error;

    function new();
      reset();
    endfunction

    function void reset();
      mode = ServoIdle;
      settle = 0;
      theta = 0;
      v = 0;
      a = 0;
      slew = 0;
      bias = 0;
      ticks_prev = 0;
      rate_prev = 0;
      vm_next = 0;
      lock_n = 0;
      late_slew = 0;
      locked = 0;
      status = '0;
      lock_lost = 0;
      step = 0;
      step_pending = 0;
      last_error = 0;
    endfunction

    function automatic wide_t position(pulse_t pulse);
      return wrap_unsigned(
          wide_t'(pulse.period) * Two32 + wide_t'(pulse.phase) * wide_t'(PhaseToFrac) -
                           wide_t'(HalfCycleFrac),
          Two64
      );
    endfunction

    // late return: no context, the step flag waits for the next one
    function void late_return(pulse_t pulse, servo_cfg_t sc);
      wide_t t, e;
      if (mode != ServoHoldover) return;
      t = position(pulse);
      e = wrap_signed(t - theta, Two64);
      last_error = e;
      theta = t;
      bias = 0;
      lock_n = 0;
      mode = ServoTrack;

      // the slew is taken to the end of the stand-in's interval here, so the next event uses it as is
      late_slew = 1;
      if (absolute(e) <= wide_t'(sc.step_threshold) * Two16) begin
        slew = limit(slew_at(slew, ticks_prev, rate_prev) - e * 256, -Two47, Two47 - 1);
      end else begin
        slew = 0;
        step_pending = 1;
      end
    endfunction

    function interval_ctx_t process(pulse_t pulse, bit enter, cfg_t cfg, bit epoch, servo_cfg_t sc);
      interval_ctx_t ctx;
      wide_t t, vm, theta_p, slew_next, e, es, d, ticks;
      bit predicted_made;
      bit tracking;
      servo_gain_t gp, gf, gd;
      bit slewing;
      bit locked_before;
      bit accepted;

      t = position(pulse);
      step = step_pending;
      step_pending = 0;
      accepted = 0;
      predicted_made = (mode != ServoIdle);

      if (mode == ServoIdle) begin
        theta = t;
        v = 64 * Two48;
        a = 0;
        slew = 0;
        bias = 0;
        settle = 0;
        mode = ServoAcquire;
      end else begin
        vm = v + floor_div(a, 1);
        theta_p = wrap_unsigned(theta + floor_div(ticks_prev * vm, 16), Two64);
        slew_next = late_slew ? slew : slew_at(slew, ticks_prev, rate_prev);
        late_slew = 0;
        e = wrap_signed(t - theta_p, Two64);
        es = limit(e, -Two43, Two43 - 1);
        if (pulse.predicted) begin
          theta = theta_p;
          v = wrap_unsigned(v + a, Two56);
          slew = slew_next;
          if (mode == ServoAcquire) settle = 0;
          if (enter) mode = ServoHoldover;
        end else if (mode == ServoHoldover) begin
          accepted = 1;
          last_error = e;
          theta = t;
          v = wrap_unsigned(v + a, Two56);
          bias = 0;
          lock_n = 0;
          mode = ServoTrack;
          if (absolute(e) <= wide_t'(sc.step_threshold) * Two16) begin
            slew = limit(slew_next - e * 256, -Two47, Two47 - 1);
          end else begin
            slew = 0;
            step = 1;
          end
        end else begin
          accepted = 1;
          last_error = e;
          tracking = (mode == ServoTrack);
          gp = tracking ? sc.track_phase : sc.acq_phase;
          gf = tracking ? sc.track_freq : sc.acq_freq;
          gd = tracking ? sc.track_drift : sc.acq_drift;
          theta = wrap_unsigned(theta_p + gain_apply(es, gp, 0), Two64);
          v = wrap_unsigned(v + a + gain_apply(es, gf, 16), Two56);
          a = wrap_signed(a + gain_apply(es, gd, 16), Two48);
          slew = slew_next;
          if (!tracking) begin
            if (absolute(e) <= wide_t'(sc.settle_limit)) settle++;
            else settle = 0;
            if (settle >= ((sc.settle_count == 0) ? 1 : sc.settle_count)) begin
              mode   = ServoTrack;
              bias   = 0;
              lock_n = 0;
            end
          end else begin
            if (lock_n < 65535) lock_n++;
            bias = wrap_signed(bias + floor_div(es - bias, 10), Two48);
            if (absolute(bias) > wide_t'(sc.bias_limit)) begin
              mode   = ServoAcquire;
              settle = 0;
            end
          end
        end
      end

      // drift per tick over the interval just ended, and the drift rescaled to a new pulse period
      ticks = wide_t'(16 * cfg.pulse_period_ms);
      d = predicted_made ? drift_per_tick(a, ticks_prev) : 0;
      if (predicted_made && ticks != ticks_prev) a = wrap_signed(floor_div(d * ticks, 16), Two48);

      // the pulse spacing uses the interval-mean tick length, the context the one at its start
      vm_next = v + floor_div(a, 1);
      slewing = absolute(slew) > wide_t'(sc.slew_limit) * 256;
      locked_before = locked;
      locked = (mode == ServoTrack) && lock_n >= int'(sc.lock_count) && !slewing;
      lock_lost = locked_before && !locked;

      ctx = '0;
      ctx.position = 64'(theta);
      ctx.tick_length = 56'(v);
      ctx.slew = 48'(slew);
      ctx.slew_rate = sc.slew_rate;
      ctx.slew_limit = sc.slew_limit;
      ctx.base_ticks = BaseTicksW'(16 * cfg.pulse_period_ms);
      ctx.drift = 40'(d);
      ctx.label = pulse.label;
      ctx.generation = cfg.generation;
      ctx.run = cfg.run;
      ctx.epoch = epoch;
      ctx.locked = locked;
      ctx.holdover = (mode == ServoHoldover);
      ctx.step = step;

      ticks_prev = wide_t'(ctx.base_ticks);
      rate_prev = wide_t'(sc.slew_rate);

      status.mode = mode;
      status.locked = locked;
      status.slewing = slewing;
      if (accepted) status.phase_error = sat32(floor_div(last_error, 8));
      status.freq_error = sat32(floor_div(v - 64 * Two48, 12));
      status.drift = sat32(a);
      status.slew_remaining = sat32(floor_div(slew, 16));
      return ctx;
    endfunction
  endclass

endpackage
