  // pair settings as the registers hold them
  typedef struct {
    int unsigned mu_gain;
    int unsigned mu_delay;
    int unsigned energy_shift;
    int unsigned metric_shift;
    longint energy_threshold;
    longint slope_threshold;
    longint update_limit;
    longint residual_limit;
    int unsigned converge_count;
    int unsigned crossfade_length;
    longint disagree_limit;
    int unsigned disagree_time;
  } pair_setting_t;

  function automatic pair_setting_t default_pair_setting();
    pair_setting_t setting;
    setting.mu_gain = 6;
    setting.mu_delay = 8;
    setting.energy_shift = 6;
    setting.metric_shift = 6;
    setting.energy_threshold = 2048;
    setting.slope_threshold = 256;
    setting.update_limit = 8192;
    setting.residual_limit = 16384;
    setting.converge_count = 1024;
    setting.crossfade_length = 64;
    setting.disagree_limit = 64'h08_0000;
    setting.disagree_time = 256;
    return setting;
  endfunction

  localparam longint GainOne = 64'sd1 <<< 30;
  localparam longint GainLow = 64'sh3000_0000;
  localparam longint GainHigh = 64'sh5000_0000;
  localparam longint Max31 = (64'sd1 <<< 31) - 1;
  localparam int unsigned PairBlock = 16;

  typedef enum bit [1:0] {
    PairA = 2'd0,
    PairB = 2'd1,
    PairAverage = 2'd2,
    PairCrossfade = 2'd3
  } pair_source_e;

  function automatic longint clamp_wide(input wide_t value, input longint low, input longint high);
    if (value < wide_t'(low)) return low;
    if (value > wide_t'(high)) return high;
    return longint'(value);
  endfunction

  function automatic longint sat24(input longint value);
    if (value > SampleHigh) return SampleHigh;
    if (value < SampleLow) return SampleLow;
    return value;
  endfunction

  function automatic int unsigned leading_one(input longint value);
    for (int k = 62; k > 0; k--) if (value[k]) return k;
    return 0;
  endfunction

  // floor(x / 2^n + 1/2)
  function automatic wide_t round_shift(input wide_t value, input int unsigned n);
    return ((value <<< 1) + (wide_t'(1) <<< n)) >>> (n + 1);
  endfunction

  // estimator state of one channel
  class btm_pair_estimator;
    longint a1, a2;
    longint h1, h2, h3, h4;
    int unsigned fill;
    longint energy;
    longint slope_energy;
    int unsigned age;
    longint residual;
    longint step_mean;
    int unsigned count;
    bit converged;
    longint gain;
    longint trim;
    bit energy_ok;
    bit slope_ok;
    bit flagged;
    longint pairs;

    function new();
      clear();
    endfunction

    function void clear();
      gain = GainOne;
      trim = 0;
      restart();
      pairs = 0;
    endfunction

    // everything but the gain and the trim
    function void restart();
      a1 = 0;
      a2 = 0;
      h1 = 0;
      h2 = 0;
      h3 = 0;
      h4 = 0;
      fill = 0;
      energy = 0;
      slope_energy = 0;
      age = 0;
      residual = Max31;
      step_mean = 0;
      count = 0;
      converged = 0;
      energy_ok = 0;
      slope_ok = 0;
    endfunction

    function longint gain_out();
      return gain >>> 8;
    endfunction

    function longint trim_out();
      return trim >>> 4;
    endfunction

    function bit [31:0] status();
      return {28'h0, flagged, slope_ok, energy_ok, converged};
    endfunction

    function void update(input longint a, input longint gb, input bit a_bad, input bit b_bad,
                         input int unsigned rate, input pair_setting_t cfg);
      wide_t c, e, d, s, product, power;
      longint dg, dt, q;
      int unsigned kp, kd, shift, energy_step;
      bit limits_met;
      pairs++;
      flagged = a_bad || b_bad;
      if (flagged) begin
        restart();
        return;
      end

      c = wide_t'(h2);
      e = wide_t'(sat24(a2 - h2));
      d = 8 * (wide_t'(h1) - wide_t'(h3)) - (wide_t'(gb) - wide_t'(h4));
      s = wide_t'(sat24(longint'(d >>> 4)));

      if (fill == 4) begin
        // the energies follow the mean of the pairs seen so far until the shift reaches
        // energy_shift, and no update is made before that
        if (age < 65535) age++;
        energy_step = leading_one(age) < cfg.energy_shift ? leading_one(age) : cfg.energy_shift;
        power = (c * c) >>> 15;
        if (power > wide_t'(Max31)) power = wide_t'(Max31);
        energy = energy + longint'((power - wide_t'(energy)) >>> energy_step);
        power = (s * s) >>> 15;
        if (power > wide_t'(Max31)) power = wide_t'(Max31);
        slope_energy = slope_energy + longint'((power - wide_t'(slope_energy)) >>> energy_step);
        kp = leading_one(energy);
        kd = leading_one(slope_energy);
        energy_ok = age >= (1 << cfg.energy_shift) && energy > cfg.energy_threshold;
        slope_ok = energy_ok && slope_energy > cfg.slope_threshold;

        if (energy_ok) begin
          product = (e * c) <<< 16;
          dg = clamp_wide(round_shift(product, kp + cfg.mu_gain + 1), -(64'sd1 <<< 20),
                          64'sd1 <<< 20);
          gain = clamp_wide(wide_t'(gain) + wide_t'(dg), GainLow, GainHigh);

          shift = (int'(kd + cfg.mu_delay + 4) - int'(rate) > 0) ?
              kd + cfg.mu_delay + 4 - rate : 0;
          dt = 0;
          if (slope_ok) begin
            product = (e * s) <<< 24;
            dt = clamp_wide(round_shift(product, shift), -(64'sd1 <<< 24), 64'sd1 <<< 24);
          end
          trim = clamp_wide(wide_t'(trim) + wide_t'(dt), -(64'sd1 <<< 31), Max31);

          power = ((e * e) <<< 25) >>> kp;
          q = (power > wide_t'(Max31)) ? Max31 : longint'(power);
          residual = residual + ((q - residual) >>> cfg.metric_shift);
          step_mean = step_mean +
              longint'(round_shift(wide_t'(dt - step_mean), cfg.metric_shift));
          limits_met = (step_mean < 0 ? -step_mean : step_mean) <=
              (converged ? 2 : 1) * cfg.update_limit &&
              residual <= (converged ? 2 : 1) * cfg.residual_limit;
          count = limits_met ? (count < 65535 ? count + 1 : 65535) : 0;
          converged = count >= cfg.converge_count;
        end
      end else begin
        energy_ok = 0;
        slope_ok = 0;
      end

      a2 = a1;
      a1 = a;
      h4 = h3;
      h3 = h2;
      h2 = h1;
      h1 = gb;
      if (fill < 4) fill++;
    endfunction
  endclass

  // combiner and estimator of one channel
  class btm_pair_channel;
    pair_source_e source;
    bit settling;
    bit from_b;
    bit hold;
    bit a_bad;
    bit b_bad;
    longint weight;
    longint difference;
    int unsigned above;
    btm_pair_estimator estimator;
    bit fallback;
    int unsigned fallbacks;
    int unsigned fallbacks_b;

    // trims published at the end of each block of pair ticks, by block parity
    longint published[2];
    longint pair_tick;

    function new();
      estimator = new();
      clear();
    endfunction

    // resampler tick m of the run belongs to pair block m / 2k, whose slot holds block b - 2
    function longint trim_for_tick(input longint tick);
      return published[(tick/(2*PairBlock))%2];
    endfunction

    function void clear();
      source = PairA;
      settling = 1;
      from_b = 0;
      hold = 0;
      a_bad = 0;
      b_bad = 0;
      weight = 0;
      difference = 0;
      above = 0;
      fallback = 0;
      fallbacks = 0;
      fallbacks_b = 0;
      estimator.clear();
      published[0] = 0;
      published[1] = 0;
      pair_tick = 0;
    endfunction

    function model_sample_t apply_gain(input model_sample_t b);
      model_sample_t out;
      wide_t product;
      out = b;
      product = (wide_t'(estimator.gain_out()) * wide_t'(b.value) + (wide_t'(1) <<< 21)) >>> 22;
      out.value = longint'(product);
      saturate(out);
      return out;
    endfunction

    // one pair: gain on b, combiner rules with the convergence of the previous pair, then the
    // estimator
    function model_sample_t combine(input model_sample_t a, input model_sample_t b,
                                    input int unsigned health_a, input int unsigned health_b,
                                    input int unsigned rate, input pair_setting_t cfg,
                                    input bit estimate, output bit [1:0] out_source,
                                    output bit out_settling);
      model_sample_t gb, out;
      bit new_a_bad, new_b_bad, restarted, conv, disagree;
      longint average, origin, new_difference, step, mix, magnitude;
      int unsigned new_above, length;
      pair_source_e next;

      gb = apply_gain(b);
      conv = estimate && estimator.converged;
      new_a_bad = a.flags[FlagUnstableBit];
      new_b_bad = b.flags[FlagUnstableBit];
      fallback = 0;

      // restart after a modulator reset
      restarted = (a_bad && !new_a_bad) || (b_bad && !new_b_bad);
      if (restarted) begin
        source = PairA;
        settling = 1;
        from_b = 0;
        hold = 0;
        weight = 0;
        difference = 0;
        above = 0;
      end
      if (hold && !conv) hold = 0;

      // smoothed difference
      magnitude = a.value - gb.value;
      if (magnitude < 0) magnitude = -magnitude;
      new_difference = (source == PairAverage) ? difference : 0;
      new_above = (source == PairAverage) ? above : 0;
      new_difference = new_difference - (new_difference >>> 4) + magnitude;
      if ((new_difference >>> 4) > cfg.disagree_limit) new_above = new_above < 65535 ? new_above + 1 : 65535;
      else new_above = 0;
      disagree = (new_difference >>> 4) > cfg.disagree_limit && new_above >= cfg.disagree_time;

      length = cfg.crossfade_length == 0 ? 1 : cfg.crossfade_length;
      step = ((64'sd1 <<< 32) + length - 1) / length;

      // next source
      if (new_a_bad && new_b_bad) next = (source == PairB) ? PairB : PairA;
      else if (new_a_bad) next = PairB;
      else if (new_b_bad) next = PairA;
      else begin
        case (source)
          PairA, PairB: begin
            next = source;
            if (conv && !hold && !restarted) begin
              settling = 0;
              from_b = (source == PairB);
              weight = step;
              next = (weight >= (64'sd1 <<< 32)) ? PairAverage : PairCrossfade;
            end
          end
          PairCrossfade: begin
            weight = weight + step;
            next = (weight >= (64'sd1 <<< 32)) ? PairAverage : PairCrossfade;
          end
          default: begin
            next = PairAverage;
            if (disagree) begin
              next = (health_b < health_a) ? PairB : PairA;
              hold = 1;
              fallback = 1;
              fallbacks++;
              if (next == PairB) fallbacks_b++;
            end
          end
        endcase
      end
      source = next;
      difference = (source == PairAverage) ? new_difference : 0;
      above = (source == PairAverage) ? new_above : 0;
      if (source != PairCrossfade) weight = 0;

      // output
      average = (a.value + gb.value + 1) >>> 1;
      case (source)
        PairA: out = a;
        PairB: out = gb;
        default: begin
          out = a;
          out.flags = a.flags | gb.flags;
          if (source == PairAverage) out.value = average;
          else begin
            origin = from_b ? gb.value : a.value;
            mix = weight >>> 16;
            out.value = origin + (((average - origin) * mix + (64'sd1 <<< 15)) >>> 16);
          end
        end
      endcase
      out.generation = a.generation;
      out.serial = a.serial;
      out.tag = a.tag;
      out.maybe_invalid = a.maybe_invalid || (source != PairA && gb.maybe_invalid);
      a_bad = new_a_bad;
      b_bad = new_b_bad;
      out_source = source;
      out_settling = settling;

      if (estimate) estimator.update(a.value, gb.value, new_a_bad, new_b_bad, rate, cfg);
      if ((pair_tick + 1) % PairBlock == 0)
        published[(pair_tick/PairBlock)%2] = estimator.trim_out();
      pair_tick++;
      return out;
    endfunction
  endclass

  // modulator health figures as the modulator interface keeps them: a detection adds 4 up to 15,
  // and a word without one whose number is a multiple of 256 takes 1 off
  localparam int unsigned HealthMax = 15;
  localparam int unsigned HealthStep = 4;
  localparam longint HealthDecayWords = 256;

  // the pair unit reads a figure some words after the model has evaluated them, because the
  // model runs the combiner as soon as its inputs are known. a change within this many words of the
  // newest word may or may not be seen by the design
  localparam longint HealthUnsureWords = 64;

  class btm_pair_health;
    int unsigned figure[];
    int unsigned previous[];
    longint changed_word[];
    longint newest_word;

    function new(input int unsigned streams);
      figure = new[streams];
      previous = new[streams];
      changed_word = new[streams];
      clear();
    endfunction

    function void clear();
      foreach (figure[s]) begin
        figure[s] = 0;
        previous[s] = 0;
        changed_word[s] = -HealthUnsureWords - 1;
      end
      newest_word = -1;
    endfunction

    function void word(input int unsigned s, input longint number, input bit detected);
      int unsigned old;
      old = figure[s];
      if (detected) figure[s] = (old + HealthStep > HealthMax) ? HealthMax : old + HealthStep;
      else if (number % HealthDecayWords == 0 && old > 0) figure[s] = old - 1;
      if (figure[s] != old) begin
        previous[s] = old;
        changed_word[s] = number;
      end
      if (number > newest_word) newest_word = number;
    endfunction

    // the figures the design may hold for stream s
    function void candidates(input int unsigned s, output int unsigned values[$]);
      values.delete();
      values.push_back(figure[s]);
      if (newest_word - changed_word[s] < HealthUnsureWords) values.push_back(previous[s]);
    endfunction

    // a fallback goes to b only when b's figure is lower, and that must hold for every figure the
    // design may see
    function bit fallback_certain(input int unsigned stream_a, input int unsigned stream_b);
      int unsigned values_a[$], values_b[$];
      bit to_b, first;
      candidates(stream_a, values_a);
      candidates(stream_b, values_b);
      first = 1;
      foreach (values_a[i])
      foreach (values_b[j]) begin
        if (first) to_b = values_b[j] < values_a[i];
        else if (to_b != (values_b[j] < values_a[i])) return 0;
        first = 0;
      end
      return 1;
    endfunction
  endclass
