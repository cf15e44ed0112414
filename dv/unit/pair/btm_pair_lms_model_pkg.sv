package btm_pair_lms_model_pkg;

  import btm_pkg::*;
  import btm_pair_pkg::*;

  typedef logic signed [127:0] wide_t;

  typedef struct {
    longint a1;
    longint a2;
    longint h1;
    longint h2;
    longint h3;
    longint h4;
    int     fill;
    longint energy;
    longint slope_energy;
    longint age;
    longint update;
    longint residual;
    longint count;
    bit     converged;
    longint gain;
    longint trim;
    int     status;
  } lms_channel_t;

  localparam longint MetricStart = (64'd1 << 31) - 1;

  // estimator written from the unit document
  class lms_model;
    int           channels;
    lms_channel_t state    [];
    lms_cfg_t     cfg;
    int           updates;

    function new(input int channels_i);
      channels = channels_i;
      state = new[channels];
      cfg = DefaultLmsCfg;
      updates = 0;
      start_all();
    endfunction

    function void start_all();
      foreach (state[c]) begin
        state[c] = '{default: 0};
        state[c].residual = MetricStart;
        state[c].gain = 64'sh4000_0000;
      end
    endfunction

    static function longint clamp(input longint value, input longint low, input longint high);
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    static function longint sat24(input longint value);
      return clamp(value, -(64'sd1 <<< 23), (64'sd1 <<< 23) - 1);
    endfunction

    static function int log2_floor(input longint value);
      int k;
      k = 0;
      for (int i = 1; i < 31; i++) if (value >= (64'sd1 <<< i)) k = i;
      return k;
    endfunction

    static function longint energy_of(input longint square);
      return clamp(square >>> 15, 0, MetricStart);
    endfunction

    static function longint smooth(input longint state, input longint value, input int shift);
      return state + ((value - state) >>> shift);
    endfunction

    // floor((value - state) / 2^shift + 1/2), unbiased for small steps
    static function longint smooth_rounded(input longint state, input longint value,
                                           input int shift);
      return state + (((value - state) * 2 + (64'sd1 <<< shift)) >>> (shift + 1));
    endfunction

    // floor(p x 2^(pre - t) + 1/2), limited to +/-limit
    static function longint scaled_step(input longint product, input int pre, input int t,
                                        input longint limit);
      wide_t value;
      value = wide_t'(product);
      if (t <= pre) value = value <<< (pre - t);
      else value = (value + (wide_t'(1) <<< (t - pre - 1))) >>> (t - pre);
      if (value > wide_t'(limit)) return limit;
      if (value < -wide_t'(limit)) return -limit;
      return longint'(value);
    endfunction

    function longint applied_gain(input int c);
      return state[c].gain >>> 8;
    endfunction

    // gB as the combiner forms it, with its clip flag
    function longint apply_gain(input int c, input longint b, output bit clip);
      longint value;
      value = (applied_gain(c) * b + (64'sd1 <<< 21)) >>> 22;
      clip  = (value != sat24(value));
      return sat24(value);
    endfunction

    function longint applied_trim(input int c);
      return state[c].trim >>> 4;
    endfunction

    function void pair(input int c, input longint a, input longint b, input bit flagged,
                       input int rate);
      lms_channel_t st;
      longint x, y, d, slope, err, centre, dg, dt, rv, limit, residual_limit;
      int kp, kd, shift, energy_step;
      bit energy_ok, slope_ok;
      st = state[c];
      st.status = 0;
      if (flagged) begin
        st.a1 = 0;
        st.a2 = 0;
        st.h1 = 0;
        st.h2 = 0;
        st.h3 = 0;
        st.h4 = 0;
        st.fill = 0;
        st.energy = 0;
        st.slope_energy = 0;
        st.age = 0;
        st.update = 0;
        st.residual = MetricStart;
        st.count = 0;
        st.converged = 0;
        st.status = 8'h08;
        state[c] = st;
        return;
      end

      x = st.h1 - st.h3;
      y = b - st.h4;
      d = 8 * x - y;
      slope = sat24(d >>> 4);
      err = sat24(st.a2 - st.h2);
      centre = st.h2;

      if (st.fill == 4) begin
        if (st.age < 65535) st.age++;
        energy_step = log2_floor(st.age);
        if (energy_step > int'(cfg.energy_shift)) energy_step = int'(cfg.energy_shift);
        st.energy = smooth(st.energy, energy_of(centre * centre), energy_step);
        st.slope_energy = smooth(st.slope_energy, energy_of(slope * slope), energy_step);
        kp = log2_floor(st.energy);
        kd = log2_floor(st.slope_energy);
        energy_ok = (st.age >= (64'sd1 <<< cfg.energy_shift)) && (st.energy > cfg.energy_threshold);
        slope_ok = energy_ok && (st.slope_energy > cfg.slope_threshold);
        if (energy_ok) begin
          updates++;
          dg = scaled_step(err * centre, 16, kp + cfg.mu_gain + 1, GainStepMax);
          st.gain = clamp(st.gain + dg, 64'sh3000_0000, 64'sh5000_0000);
          shift = kd + cfg.mu_delay + 4 - rate;
          if (shift < 0) shift = 0;
          dt = slope_ok ? scaled_step(err * slope, 24, shift, TrimStepMax) : 0;
          st.trim = clamp(st.trim + dt, -(64'sd1 <<< 31), (64'sd1 <<< 31) - 1);
          rv = clamp(longint'((wide_t'(err * err) <<< 25) >>> kp), 0, MetricStart);
          st.residual = smooth(st.residual, rv, cfg.metric_shift);
          st.update = smooth_rounded(st.update, dt, cfg.metric_shift);
          limit = longint'(cfg.update_limit);
          residual_limit = longint'(cfg.residual_limit);
          if (st.converged) begin
            limit *= 2;
            residual_limit *= 2;
          end
          if (st.update <= limit && st.update >= -limit && st.residual <= residual_limit) begin
            if (st.count < 65535) st.count++;
          end else begin
            st.count = 0;
          end
          st.converged = (st.count >= cfg.converge_count);
        end
        st.status = (slope_ok << 2) | (energy_ok << 1);
      end
      st.status |= st.converged;

      st.a2 = st.a1;
      st.a1 = a;
      st.h4 = st.h3;
      st.h3 = st.h2;
      st.h2 = st.h1;
      st.h1 = b;
      if (st.fill < 4) st.fill++;
      state[c] = st;
    endfunction

  endclass

endpackage
