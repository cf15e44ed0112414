  // grid time: servo, interval contexts, tokens and resampler arithmetic

  typedef logic signed [127:0] wide_t;

  localparam int unsigned PreSpan = 17;
  localparam int unsigned HistoryDepth = 32;
  localparam int unsigned PrototypeSize = 8192;
  localparam int unsigned RecordAlign = 12;
  localparam int unsigned LocalStartStep = 1024;

  // margin of inputs that may arrive while a token is processed
  localparam int unsigned HeldMargin = 2;

  function automatic wide_t wide_of_gain(input servo_gain_t gain);
    return wide_t'({112'h0, gain.mantissa});
  endfunction

  function automatic wide_t wide_abs(input wide_t value);
    return value < 0 ? -value : value;
  endfunction

  // (1.5 - 512 x 2^r) periods in 2^-32 units, modulo 2^64
  function automatic logic [63:0] chain_offset(input int unsigned rate);
    wide_t value;
    value = (wide_t'(3) <<< 31) - (wide_t'(512) <<< (32 + rate));
    return value[63:0];
  endfunction

  // the group delay of sinc, droop and h1 to h(r+1) from their tap counts, in periods times 2
  function automatic longint chain_delay_twice(input int unsigned rate);
    longint twice;
    twice = 76 - 1;
    twice += (DroopTaps - 1) * 16;
    for (int k = 0; k <= rate; k++) twice += (HbTaps - 1) * 32 * (1 << k);
    return twice;
  endfunction

  // slew left after k base ticks
  function automatic wide_t slew_after(input logic signed [SlewW-1:0] slew,
                                       input logic [SlewRateW-1:0] rate, input wide_t k);
    wide_t magnitude, step;
    magnitude = wide_abs(wide_t'(slew));
    step = k * wide_t'({96'h0, rate});
    magnitude = magnitude > step ? magnitude - step : 0;
    return slew < 0 ? -magnitude : magnitude;
  endfunction

  // drift per base tick over an interval of the given base ticks, rounded down, limited to 40 bits
  function automatic wide_t drift_per_tick(input wide_t drift, input wide_t ticks);
    wide_t scaled, quotient, bound;
    scaled = drift <<< 16;
    quotient = scaled / ticks;
    if (scaled % ticks != 0 && scaled < 0) quotient -= 1;
    bound = wide_t'(1) <<< 39;
    if (quotient >= bound) quotient = bound - 1;
    if (quotient < -bound) quotient = -bound;
    return quotient;
  endfunction

  // the tick length grows by the drift every base tick: the local one at kf (shift 32), and the mean
  // one from the interval's start (shift 33), modulo 2^56
  function automatic wide_t drifted_tick(input interval_ctx_t ictx, input wide_t kf,
                                         input int unsigned shift);
    wide_t length;
    length = wide_t'({72'h0, ictx.tick_length}) + ((kf * wide_t'($signed(ictx.drift))) >>> shift);
    return wide_t'({72'h0, length[TickLenW-1:0]});
  endfunction

  // local position of base offset kf (16 fraction bits) in an interval
  function automatic logic [63:0] grid_position(input interval_ctx_t ictx, input wide_t kf);
    wide_t sum;
    sum = wide_t'({64'h0, ictx.position});
    sum += (kf * drifted_tick(ictx, kf, 33)) >>> 32;
    sum += slew_after(ictx.slew, ictx.slew_rate, kf >>> 16) >>> 8;
    return sum[63:0];
  endfunction

  // windowed-sinc prototype, 16 taps by 512 phases, 22 fraction bits. every phase is corrected to a sum
  // of one and a first moment of zero, so its delay at low frequencies is exact
  function automatic void btm_default_prototype(output int h[]);
    real kernel[16];
    real s0, s1, s2, m0, m1, d, w, alpha, beta, det;
    h = new[PrototypeSize];
    for (int p = 0; p < 512; p++) begin
      s0 = 0.0;
      s1 = 0.0;
      s2 = 0.0;
      m0 = 0.0;
      m1 = 0.0;
      for (int t = 0; t < 16; t++) begin
        d = real'(t) - 8.0 + real'(p) / 512.0;
        kernel[t] = (d == 0.0) ? 0.9 : $sin(Pi * 0.9 * d) / (Pi * d);
        w = 0.42 + 0.5 * $cos(Pi * d / 8.0) + 0.08 * $cos(2.0 * Pi * d / 8.0);
        kernel[t] = kernel[t] * w;
        m0 += kernel[t];
        m1 += kernel[t] * d;
        s0 += 1.0;
        s1 += d;
        s2 += d * d;
      end
      // kernel + alpha + beta d with sum 1 and first moment 0
      det   = s0 * s2 - s1 * s1;
      alpha = ((1.0 - m0) * s2 + m1 * s1) / det;
      beta  = (-m1 * s0 - (1.0 - m0) * s1) / det;
      for (int t = 0; t < 16; t++) begin
        d = real'(t) - 8.0 + real'(p) / 512.0;
        h[512*t+p] = int'($floor((kernel[t] + alpha + beta * d) * 4194304.0 + 0.5));
      end
    end
  endfunction

  class btm_servo_event;
    bit [31:0] label;
    longint slot;
    bit predicted;
    bit holdover_enter;
    bit late;
    servo_cfg_t servo;
    btm_model_config setting;
    bit epoch;
  endclass

  // third-order servo, once per pulse event
  class btm_servo_model;
    servo_mode_e mode;
    logic [63:0] theta;
    logic [TickLenW-1:0] v;
    logic signed [DriftW-1:0] a;
    logic signed [SlewW-1:0] slew;
    logic signed [47:0] bias;
    int unsigned settle;
    int unsigned lock_n;
    bit late_slew;
    bit locked;
    bit slewing;
    int unsigned lock_lost;
    int unsigned steps;
    int unsigned late_returns;
    bit step_pending;
    logic signed [63:0] last_error;
    interval_ctx_t contexts[$];

    function new();
      clear();
    endfunction

    function void clear();
      mode = ServoIdle;
      theta = '0;
      v = NominalTickLength;
      a = '0;
      slew = '0;
      bias = '0;
      settle = 0;
      lock_n = 0;
      late_slew = 0;
      locked = 0;
      slewing = 0;
      lock_lost = 0;
      steps = 0;
      late_returns = 0;
      step_pending = 0;
      last_error = '0;
      contexts.delete();
    endfunction

    // one pulse event at position t (2^-32 periods), pushes and returns its ictx
    function interval_ctx_t update(input bit [31:0] label, input logic [63:0] t, input bit predicted,
                                   input bit holdover_enter, input servo_cfg_t cfg,
                                   input bit generation, input bit run, input bit epoch,
                                   input int unsigned pulse_period_ms);
      interval_ctx_t ictx, previous;
      wide_t vm, theta_p, slew_next, error, limited, term, slew_wide, bound, drift_tick, ticks;
      servo_gain_t gain_phase, gain_freq, gain_drift;
      servo_mode_e prior;
      bit step, was_locked;
      step = step_pending;
      step_pending = 0;
      prior = mode;
      was_locked = locked;

      if (mode != ServoIdle && contexts.size() > 0) begin
        previous = contexts[$];
        vm = wide_t'({72'h0, v}) + (wide_t'(a) >>> 1);
        vm = wide_t'({72'h0, vm[TickLenW-1:0]});
        theta_p = wide_t'({64'h0, theta}) + ((wide_t'({114'h0, previous.base_ticks}) * vm) >>> 16);
        theta_p = wide_t'({64'h0, theta_p[63:0]});
        slew_next = late_slew ? wide_t'(slew) :
            slew_after(slew, previous.slew_rate, wide_t'({114'h0, previous.base_ticks}));
        late_slew = 0;
      end

      // a stand-in in idle, which the front end never emits, starts acquisition like a pulse
      if (mode == ServoIdle) begin
        begin
          theta = t;
          v = NominalTickLength;
          a = '0;
          slew = '0;
          bias = '0;
          settle = 0;
          mode = ServoAcquire;
        end
      end else if (predicted) begin
        theta = theta_p[63:0];
        v = TickLenW'(wide_t'({72'h0, v}) + wide_t'(a));
        slew = slew_next[SlewW-1:0];
        if (mode == ServoAcquire) settle = 0;
        if (holdover_enter) mode = ServoHoldover;
      end else begin
        error = wide_t'({64'h0, t}) - theta_p;
        error = wide_t'($signed(error[63:0]));
        last_error = error[63:0];
        if (mode == ServoHoldover) begin
          theta = t;
          v = TickLenW'(wide_t'({72'h0, v}) + wide_t'(a));
          bias = '0;
          lock_n = 0;
          mode = ServoTrack;
          if (wide_abs(error) <= (wide_t'({96'h0, cfg.step_threshold}) <<< 16)) begin
            slew_wide = slew_next - (error <<< 8);
            bound = wide_t'(1) <<< (SlewW - 1);
            if (slew_wide >= bound) slew_wide = bound - 1;
            if (slew_wide < -bound) slew_wide = -bound;
            slew = slew_wide[SlewW-1:0];
          end else begin
            slew = '0;
            step = 1;
            steps++;
          end
        end else begin
          gain_phase = (mode == ServoTrack) ? cfg.track_phase : cfg.acq_phase;
          gain_freq = (mode == ServoTrack) ? cfg.track_freq : cfg.acq_freq;
          gain_drift = (mode == ServoTrack) ? cfg.track_drift : cfg.acq_drift;
          limited = error;
          if (limited > (wide_t'(1) <<< 43) - 1) limited = (wide_t'(1) <<< 43) - 1;
          if (limited < -(wide_t'(1) <<< 43)) limited = -(wide_t'(1) <<< 43);
          term = (limited * wide_of_gain(gain_phase)) >>> gain_phase.shift;
          theta = 64'(theta_p + term);
          term = ((limited * wide_of_gain(gain_freq)) <<< 16) >>> gain_freq.shift;
          v = TickLenW'(wide_t'({72'h0, v}) + wide_t'(a) + term);
          term = ((limited * wide_of_gain(gain_drift)) <<< 16) >>> gain_drift.shift;
          a = DriftW'(wide_t'(a) + term);
          slew = slew_next[SlewW-1:0];
          if (prior == ServoAcquire) begin
            if (wide_abs(error) <= wide_t'({96'h0, cfg.settle_limit})) settle++;
            else settle = 0;
            if (settle >= ((cfg.settle_count > 0) ? cfg.settle_count : 1)) begin
              mode = ServoTrack;
              bias = '0;
              lock_n = 0;
            end
          end else begin
            if (lock_n < 65535) lock_n++;
            term = (limited - wide_t'(bias)) >>> 10;
            bias = 48'(wide_t'(bias) + term);
            if (wide_abs(wide_t'(bias)) > wide_t'({96'h0, cfg.bias_limit})) begin
              mode   = ServoAcquire;
              settle = 0;
            end
          end
        end
      end

      locked = (mode == ServoTrack) && lock_n >= int'(cfg.lock_count) &&
          (wide_abs(wide_t'(slew)) <= (wide_t'({106'h0, cfg.slew_limit}) <<< 8));
      slewing = wide_abs(wide_t'(slew)) > (wide_t'({106'h0, cfg.slew_limit}) <<< 8);
      if (was_locked && !locked) lock_lost++;

      // drift per tick over the interval just ended, rescaled when the pulse period changed
      ticks = wide_t'(16 * pulse_period_ms);
      drift_tick = 0;
      if (prior != ServoIdle && contexts.size() > 0) begin
        drift_tick = drift_per_tick(wide_t'(a), wide_t'({114'h0, previous.base_ticks}));
        if (ticks != wide_t'({114'h0, previous.base_ticks}))
          a = DriftW'((drift_tick * ticks) >>> 16);
      end

      ictx.position = theta;
      ictx.tick_length = v;
      ictx.drift = 40'(drift_tick);
      ictx.slew = slew;
      ictx.slew_rate = cfg.slew_rate;
      ictx.slew_limit = cfg.slew_limit;
      ictx.base_ticks = BaseTicksW'(16 * pulse_period_ms);
      ictx.label = label;
      ictx.generation = generation;
      ictx.run = run;
      ictx.epoch = epoch;
      ictx.locked = locked;
      ictx.holdover = (mode == ServoHoldover);
      ictx.step = step;
      contexts.push_back(ictx);
      return ictx;
    endfunction

    // confirming edge less than half a period after the last stand-in: no context, the grid keeps
    // its course to the end of the stand-in's interval and slews (or steps at the next context) from there
    function void late_return(input logic [63:0] t, input servo_cfg_t cfg);
      wide_t error, slew_wide, bound, slew_end;
      bit was_locked;
      if (mode != ServoHoldover) return;
      was_locked = locked;
      late_returns++;
      error = wide_t'({64'h0, t}) - wide_t'({64'h0, theta});
      error = wide_t'($signed(error[63:0]));
      last_error = error[63:0];
      theta = t;
      bias = '0;
      lock_n = 0;
      mode = ServoTrack;
      late_slew = 1;
      slew_end = wide_t'(slew);
      if (contexts.size() > 0)
        slew_end = slew_after(slew, contexts[$].slew_rate, wide_t'({114'h0, contexts[$].base_ticks}));
      if (wide_abs(error) <= (wide_t'({96'h0, cfg.step_threshold}) <<< 16)) begin
        slew_wide = slew_end - (error <<< 8);
        bound = wide_t'(1) <<< (SlewW - 1);
        if (slew_wide >= bound) slew_wide = bound - 1;
        if (slew_wide < -bound) slew_wide = -bound;
        slew = slew_wide[SlewW-1:0];
      end else begin
        slew = '0;
        step_pending = 1;
        steps++;
      end
      slewing = wide_abs(wide_t'(slew)) > (wide_t'({106'h0, cfg.slew_limit}) <<< 8);
      locked = lock_n >= int'(cfg.lock_count) && !slewing;
      if (was_locked && !locked) lock_lost++;
    endfunction
  endclass

  // one token with the model's own bookkeeping
  class btm_model_token;
    grid_token_t token;
    int unsigned interval;
    int unsigned tick;
    int unsigned projected;
    btm_model_config setting;
    longint first_value;
  endclass

  // tick side and projected side of the token generator
  class btm_token_model;
    int unsigned interval;
    int unsigned tick;
    int step_interval;
    int unsigned step_left;
    longint unsigned made;

    function new();
      clear();
    endfunction

    function void clear();
      interval = 0;
      tick = 0;
      step_interval = -1;
      step_left = 0;
      made = 0;
    endfunction

    // next token from the contexts, null while a ictx it needs is missing
    function btm_model_token next(input interval_ctx_t contexts[$],
                                  input btm_model_config settings[$]);
      btm_model_token  made_token;
      btm_model_config setting;
      interval_ctx_t   ictx;
      wide_t bf, span;
      int unsigned ticks, rate, projected, length;
      logic [23:0] delay;
      logic [63:0] position;
      wide_t slew_left;
      bit slewing_now;

      while (interval < contexts.size() &&
               (!contexts[interval].run || (contexts[interval].base_ticks >> settings[interval].rate) == 0)) begin
        interval++;
        tick = 0;
      end
      if (interval >= contexts.size()) return null;
      ictx = contexts[interval];
      setting = settings[interval];
      rate = setting.rate;
      ticks = int'(ictx.base_ticks) >> rate;
      delay = setting.bank.delay;
      length = setting.bank.length;

      bf = ((wide_t'(tick) <<< 16) + (wide_t'(RecordAlign) <<< 16) + wide_t'({104'h0, delay})) <<<
            rate;
      projected = interval;
      forever begin
        span = wide_t'({114'h0, contexts[projected].base_ticks}) <<< 16;
        if (bf < span) break;
        bf -= span;
        projected++;
        if (projected >= contexts.size()) return null;
      end
      if (tick == ticks - 1 && interval + 1 >= contexts.size()) return null;

      made_token = new();
      made_token.interval = interval;
      made_token.tick = tick;
      made_token.projected = projected;
      made_token.setting = setting;
      position = grid_position(contexts[projected], bf);
      made_token.token.position = position;
      made_token.token.tick_length = TokenTickLenW'(drifted_tick(contexts[projected], bf, 32) >>> 16);
      made_token.token.generation = ictx.generation;
      made_token.token.last = (tick == ticks - 1) && contexts[interval+1].epoch;
      made_token.token.tag.label = ictx.label;
      made_token.token.tag.index = tick >> 2;
      made_token.token.tag.epoch = ictx.epoch && tick < 4;
      made_token.token.tag.holdover = ictx.holdover;
      slew_left = slew_after(ictx.slew, ictx.slew_rate, wide_t'(tick) <<< rate);
      slewing_now = wide_abs(slew_left) > (wide_t'({106'h0, ictx.slew_limit}) <<< 8);
      made_token.token.tag.slewing = slewing_now;
      made_token.token.tag.locked = ictx.locked && !slewing_now;
      if (contexts[projected].step && int'(projected) != step_interval) begin
        step_interval = projected;
        step_left = 48 + 2 * length;
      end
      made_token.token.tag.step = step_left > 0;
      if (step_left > 0) step_left--;

      made++;
      tick++;
      if (tick >= ticks) begin
        tick = 0;
        interval++;
      end
      return made_token;
    endfunction
  endclass

  // resampler arithmetic of one stream and token
  typedef struct {
    longint n;
    int unsigned phase;
    int unsigned lambda;
    logic [31:0] phase_register;
    logic [63:0] u;
  } resampler_position_t;

  function automatic resampler_position_t resampler_split(input logic [63:0] u,
                                                          input int unsigned rate);
    resampler_position_t position;
    logic signed [63:0] signed_u;
    signed_u = u;
    position.n = longint'(signed_u >>> (38 + rate));
    position.phase = int'((u >> (29 + rate)) & 64'h1ff);
    position.lambda = int'((u >> (11 + rate)) & 64'h3ffff);
    position.phase_register = 32'(u >> (11 + rate));
    position.u = u;
    return position;
  endfunction

  function automatic logic [63:0] resampler_u(
      input logic [63:0] position, input logic [TokenTickLenW-1:0] tick_length,
      input logic [23:0] group_delay, input longint trim, input int unsigned phase_offset,
      input bit is_b, input longint unsigned start_period, input int unsigned rate);
    wide_t u, delay, local_delay, base;
    delay = (wide_t'({104'h0, group_delay}) * wide_t'({88'h0, tick_length}) <<< rate) >>> 16;
    local_delay = 0;
    if (is_b)
      local_delay = (wide_t'(trim) <<< 8) - wide_t'(phase_offset) * wide_t'({96'h0, PhaseToFrac});
    base = (wide_t'(start_period) <<< 32) + wide_t'({64'h0, chain_offset(rate)});
    u = wide_t'({64'h0, position}) + delay + local_delay - base;
    return u[63:0];
  endfunction

  // interpolated coefficients and the rounded sum over x[n + 8 - t]
  function automatic longint resampler_sum(input int h[], input int unsigned phase,
                                           input int unsigned lambda, input longint window[16],
                                           output bit clip);
    longint acc, coefficient, here, next;
    int unsigned k;
    acc = 0;
    for (int t = 0; t < 16; t++) begin
      k = 512 * t + phase;
      here = h[k];
      next = (k + 1 < PrototypeSize) ? h[k+1] : 0;
      coefficient = 16 * here + (((next - here) * longint'(lambda)) >>> 14);
      acc += coefficient * window[t];
    end
    acc  = (acc + (64'sd1 <<< 25)) >>> 26;
    clip = 0;
    if (acc > SampleHigh) begin
      acc  = SampleHigh;
      clip = 1;
    end else if (acc < SampleLow) begin
      acc  = SampleLow;
      clip = 1;
    end
    return acc;
  endfunction

  // prototype file: a comment line, then 8,192 lines of six hex digits (24-bit two's complement)
  function automatic bit btm_read_prototype(input string path, output int h[]);
    logic [23:0] words[PrototypeSize];
    int file;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    $fclose(file);
    foreach (words[k]) words[k] = 'x;
    $readmemh(path, words);
    h = new[PrototypeSize];
    foreach (words[k]) begin
      if ($isunknown(words[k])) return 0;
      h[k] = int'($signed(words[k]));
    end
    return 1;
  endfunction
