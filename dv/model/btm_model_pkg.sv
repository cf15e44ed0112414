package btm_model_pkg;

  import btm_pkg::*;
  import btm_coef_pkg::*;
  import btm_tb_pkg::*;

  localparam longint SampleHigh = 64'sd8388607;
  localparam longint SampleLow = -64'sd8388608;

  // flags use the bit positions of sample_flags_t
  localparam int unsigned FlagClipBit = 0;
  localparam int unsigned FlagUnstableBit = 1;
  localparam int unsigned FlagTestBit = 2;
  localparam int unsigned FlagInvalidBit = 3;

  typedef struct {
    longint value;
    bit [3:0] flags;
    bit generation;
    int unsigned serial;
    bit [2:0] pair;
    tick_tag_t tag;
    bit maybe_invalid;
  } model_sample_t;

  function automatic void saturate(inout model_sample_t sample);
    if (sample.value > SampleHigh) begin
      sample.value = SampleHigh;
      sample.flags[FlagClipBit] = 1;
    end else if (sample.value < SampleLow) begin
      sample.value = SampleLow;
      sample.flags[FlagClipBit] = 1;
    end
  endfunction

  // sinc5 /16 of one stream, the direct 76-tap form of the comb
  class btm_sinc_stream;
    static longint Coef[76];
    static bit coef_ready = 0;
    bit recent[76];
    bit unstable_history[4];

    static function void make_coef();
      longint box[16];
      longint product[$];
      longint next[$];
      if (coef_ready) return;
      foreach (box[i]) box[i] = 1;
      product.push_back(1);
      repeat (5) begin
        next.delete();
        for (int i = 0; i < product.size() + 15; i++) next.push_back(0);
        foreach (product[i]) for (int k = 0; k < 16; k++) next[i+k] += product[i] * box[k];
        product = next;
      end
      foreach (Coef[k]) Coef[k] = product[k];
      coef_ready = 1;
    endfunction

    function new();
      make_coef();
      clear();
    endfunction

    // history of the alternating sequence: b(-1) = 1, b(-2) = 0, and so on
    function void clear();
      foreach (recent[k]) recent[k] = (k % 2 == 0);
      foreach (unstable_history[i]) unstable_history[i] = 0;
    endfunction

    function model_sample_t push(input logic [15:0] bits, input bit unstable, input bit generation);
      model_sample_t out;
      longint sum;
      for (int k = 75; k >= 16; k--) recent[k] = recent[k-16];
      for (int k = 0; k < 16; k++) recent[k] = bits[15-k];
      sum = 0;
      foreach (recent[k]) if (recent[k]) sum += Coef[k];
      out.flags = '0;
      out.generation = generation;
      out.tag = '0;
      out.maybe_invalid = 0;
      out.flags[FlagUnstableBit] = unstable;
      foreach (unstable_history[i]) if (unstable_history[i]) out.flags[FlagUnstableBit] = 1;
      for (int i = 3; i > 0; i--) unstable_history[i] = unstable_history[i-1];
      unstable_history[0] = unstable;
      out.value = 16 * sum - 64'sd8388608;
      if (sum == 64'sd1048576) begin
        out.value = SampleHigh;
        out.flags[FlagClipBit] = 1;
      end
      return out;
    endfunction
  endclass

  // droop fir /2 of one stream: csd rows, sign bits inverted, truncated columns, constant
  class btm_droop_stream;
    model_sample_t window[32];
    bit phase;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (window[k]) begin
        window[k].value = 0;
        window[k].flags = '0;
        window[k].generation = 0;
      end
      phase = 0;
    endfunction

    static function longint csd_sum(input model_sample_t window[32]);
      longint pair, pattern, row, sum;
      sum = 0;
      for (int k = 0; k < 16; k++) begin
        pair = window[k].value + window[31-k].value;
        for (int j = 0; j < 25; j++) begin
          if (!DroopCsdPos[k][j] && !DroopCsdNeg[k][j]) continue;
          pattern = DroopCsdPos[k][j] ? pair : ~pair;
          pattern = (pattern & 64'h1ff_ffff) ^ 64'h100_0000;
          row = ((pattern << j) >> 18) & 64'hffff_ffff;
          sum = sum + row;
        end
      end
      sum = (sum + longint'(DroopSumConst)) & 64'hffff_ffff;
      if (sum >= 64'sh8000_0000) sum = sum - 64'sh1_0000_0000;
      return sum >>> 6;
    endfunction

    // the constant of the droop tree from its defining sum, computed in half units
    static function longint sum_constant();
      longint twice;
      int unsigned low_digits;
      twice = 64'sd1 << 24;
      for (int k = 0; k < 16; k++) begin
        for (int j = 0; j < 25; j++) begin
          if (!DroopCsdPos[k][j] && !DroopCsdNeg[k][j]) continue;
          twice = twice - (64'sd1 << (25 + j));
          if (DroopCsdNeg[k][j]) twice = twice + (64'sd1 << (j + 1));
          if (j < 18) begin
            low_digits = (18 - j < 25) ? 18 - j : 25;
            twice = twice + (((64'sd1 << low_digits) - 1) << j);
          end
        end
      end
      return ((twice + (64'sd1 << 18)) >>> 19) & 64'hffff_ffff;
    endfunction

    function bit push(input model_sample_t in, output model_sample_t out);
      for (int k = 31; k > 0; k--) window[k] = window[k-1];
      window[0] = in;
      phase = !phase;
      if (phase) return 0;
      out.value = csd_sum(window);
      out.flags = '0;
      foreach (window[k]) out.flags |= window[k].flags;
      out.generation = in.generation;
      out.serial = in.serial;
      out.pair = in.pair;
      out.tag = in.tag;
      out.maybe_invalid = 0;
      saturate(out);
      return 1;
    endfunction
  endclass

  // halfband /2 of one stream and stage: pre-added pairs, csd rows with the sign bit inverted, columns
  // below 2^18 dropped, constant with the rounding half and the expected value of the dropped bits
  class btm_halfband_stream;
    model_sample_t window[];
    bit phase;
    bit generation;
    int unsigned taps;
    int unsigned centre;
    int unsigned pairs;
    bit long_set;

    function new(input bit long_set);
      this.long_set = long_set;
      taps = long_set ? H6Taps : HbTaps;
      centre = (taps - 1) / 2;
      pairs = (taps + 1) / 4;
      window = new[taps];
      clear();
    endfunction

    function void clear();
      foreach (window[k]) begin
        window[k].value = 0;
        window[k].flags = '0;
        window[k].generation = 0;
        window[k].serial = 0;
        window[k].pair = '0;
        window[k].tag = '0;
        window[k].maybe_invalid = 0;
      end
      phase = 0;
    endfunction

    function bit digit_pos(input int unsigned k, input int unsigned j);
      if (k == pairs) return j == 23;
      return long_set ? H6CsdPos[k][j] : HbCsdPos[k][j];
    endfunction

    function bit digit_neg(input int unsigned k, input int unsigned j);
      if (k == pairs) return 0;
      return long_set ? H6CsdNeg[k][j] : HbCsdNeg[k][j];
    endfunction

    // rounded constant of the kept columns, from the doubled defining sum
    function longint sum_constant();
      longint twice;
      twice = 64'sd1 << 24;
      for (int k = 0; k <= pairs; k++) begin
        for (int j = 0; j < 25; j++) begin
          if (!digit_pos(k, j) && !digit_neg(k, j)) continue;
          twice = twice - (64'sd1 << (25 + j));
          if (digit_neg(k, j)) twice = twice + (64'sd1 << (j + 1));
          for (int bit_index = 0; bit_index < 25 && bit_index + j < 18; bit_index++)
          twice = twice + (64'sd1 << (bit_index + j));
        end
      end
      return (twice + (64'sd1 << 18)) >>> 19;
    endfunction

    function longint csd_sum();
      longint pair_sum, pattern, sum;
      sum = sum_constant();
      for (int k = 0; k <= pairs; k++) begin
        if (k == pairs) pair_sum = window[centre].value;
        else pair_sum = window[centre-2*k-1].value + window[centre+2*k+1].value;
        for (int j = 0; j < 25; j++) begin
          if (!digit_pos(k, j) && !digit_neg(k, j)) continue;
          pattern = (pair_sum + (64'sd1 << 24)) & 64'h1ff_ffff;
          if (digit_neg(k, j)) pattern = (64'sd1 << 25) - 1 - pattern;
          sum = sum + ((pattern << j) >>> 18);
        end
      end
      return sum >>> 6;
    endfunction

    function bit push(input model_sample_t in, output model_sample_t out);
      for (int k = taps - 1; k > 0; k--) window[k] = window[k-1];
      window[0] = in;
      phase = !phase;
      if (phase) return 0;
      out.value = csd_sum();
      out.flags = window[centre].flags;
      out.maybe_invalid = window[centre].maybe_invalid;
      for (int k = 0; k < taps; k += 2) begin
        out.flags |= window[k].flags;
        out.maybe_invalid |= window[k].maybe_invalid;
      end
      out.generation = in.generation;
      out.serial = in.serial;
      out.pair = in.pair;
      out.tag = in.tag;
      saturate(out);
      return 1;
    endfunction
  endclass

  // final filter of one channel
  class btm_final_channel;
    model_sample_t   history[$];
    longint unsigned count;

    function new();
      clear();
    endfunction

    function void clear();
      history.delete();
      count = 0;
    endfunction

    function bit push(input model_sample_t in, input int coefficient[], input bit minimum_phase,
                      input int unsigned length, input int unsigned max_taps,
                      output model_sample_t out);
      longint acc, pair, newer, older;
      history.push_front(in);
      if (history.size() > max_taps) void'(history.pop_back());
      count++;
      if (count % 2 == 1) return 0;
      acc = 0;
      if (minimum_phase) begin
        for (int k = 0; k < length; k++)
        if (k < history.size()) acc += longint'(coefficient[k]) * history[k].value;
      end else begin
        for (int k = 0; k < length / 2; k++) begin
          newer = (k < history.size()) ? history[k].value : 0;
          older = (length - 1 - k < history.size()) ? history[length-1-k].value : 0;
          pair  = newer + older;
          acc += longint'(coefficient[k]) * pair;
        end
      end
      out.value = (acc + (64'sd1 << 22)) >>> 23;
      out.flags = '0;
      out.maybe_invalid = 0;
      for (int k = 0; k < length && k < history.size(); k++) begin
        out.flags |= history[k].flags;
        out.maybe_invalid |= history[k].maybe_invalid;
      end
      out.generation = in.generation;
      out.serial = in.serial;
      out.pair = in.pair;
      out.tag = in.tag;
      saturate(out);
      return 1;
    endfunction
  endclass

  // instability detector of one stream: run length, ones density, reset and blanking modes
  class btm_detector_stream;
    typedef enum int {
      DetectNormal,
      DetectReset,
      DetectBlanking
    } mode_e;

    mode_e mode;
    bit last_bit;
    int unsigned run_length;
    bit run_started;
    int unsigned window_words;
    int unsigned window_ones;
    int unsigned blanking_left;
    bit pulsed_seen;
    int unsigned words_waited;
    int unsigned detections;

    function new();
      clear();
    endfunction

    function void clear();
      mode = DetectNormal;
      clear_limits();
      blanking_left = 0;
      pulsed_seen   = 0;
      words_waited  = 0;
    endfunction

    function void clear_limits();
      run_length   = 0;
      run_started  = 0;
      window_words = 0;
      window_ones  = 0;
    endfunction

    // returns the unstable flag of the word, and whether it requests a reset pulse
    function bit evaluate(input logic [15:0] bits, input bit pulsed, input inst_cfg_t limits,
                          output bit detected, output bit request);
      bit flagged, over;
      detected = 0;
      request  = 0;
      if (mode == DetectReset && !pulsed) begin
        if (pulsed_seen || words_waited >= 2) begin
          mode = DetectBlanking;
          blanking_left = limits.blanking;
        end else words_waited++;
      end
      if (mode == DetectBlanking && blanking_left == 0) mode = DetectNormal;
      if (pulsed) begin
        flagged = 1;
        mode = DetectReset;
        pulsed_seen = 1;
        clear_limits();
        return flagged;
      end
      if (mode == DetectReset) return 1;
      if (mode == DetectBlanking) begin
        blanking_left--;
        return 1;
      end

      over = 0;
      for (int j = 0; j < 16; j++) begin
        if (run_started && bits[j] == last_bit) begin
          if (run_length < 65535) run_length++;
        end else run_length = 1;
        run_started = 1;
        last_bit = bits[j];
        if (limits.run_limit != 0 && run_length > limits.run_limit) over = 1;
      end
      if (limits.density_window != 0) begin
        for (int j = 0; j < 16; j++) if (bits[j] && window_ones < 4095) window_ones++;
        window_words++;
        if (window_words >= limits.density_window) begin
          if (window_ones < limits.density_low || window_ones > limits.density_high) over = 1;
          window_words = 0;
          window_ones  = 0;
        end
      end
      if (!over) return 0;
      detected = 1;
      detections++;
      clear_limits();
      if (limits.auto_reset && limits.reset_width != 0) begin
        request = 1;
        mode = DetectReset;
        pulsed_seen = 0;
        words_waited = 0;
      end else begin
        mode = DetectBlanking;
        blanking_left = limits.blanking;
      end
      return 1;
    endfunction
  endclass

  class btm_final_bank;
    int coefficient[];
    bit minimum_phase;
    int unsigned length;
    bit [23:0] delay;
    bit valid;

    function btm_final_bank copy();
      copy = new();
      copy.coefficient = coefficient;
      copy.minimum_phase = minimum_phase;
      copy.length = length;
      copy.delay = delay;
      copy.valid = valid;
    endfunction
  endclass

  typedef enum int {
    LocalAwaited,
    LocalStarted,
    LocalSkipped
  } local_state_e;

  // one configuration from the cycle in which the registers make it active
  class btm_model_config;
    longint cycle;
    int unsigned serial;
    bit generation;
    bit run;
    int unsigned rate;
    bit bank_select;
    int unsigned phase;
    int unsigned period_ms;
    bit [31:0] label;
    btm_final_bank bank;
    bit [23:0] group_delay[];
    bit epoch_taken;
    local_state_e local_state;
    longint start_period;
    longint earliest_start;
    bit earliest_known;
  endclass

  `include "btm_grid_model.svh"
  `include "btm_ptp_grid_model.svh"
  `include "btm_test_model.svh"
  `include "btm_pair_model.svh"

  // inputs of the resampler of one generation, counted from its local start
  class btm_local_generation;
    btm_model_config setting;
    longint start_period;
    model_sample_t inputs[][$];
    longint held[];

    function new(input btm_model_config setting, input longint start_period,
                 input int unsigned streams);
      this.setting = setting;
      this.start_period = start_period;
      inputs = new[streams];
      held = new[streams];
      foreach (held[s]) held[s] = 0;
    endfunction
  endclass

  // a packed word of every stream of one group, waiting for its local configuration
  class btm_pending_word;
    int group;
    longint word;
    logic [15:0] bits[];
    bit pulsed[];
  endclass

  // expected channel samples of one record
  class btm_expected_tick;
    int unsigned serial;
    longint unsigned index;
    int unsigned ordinal;
    tick_tag_t tag;
    model_sample_t sample[];
    bit filled[];
    longint alone[];
  endclass

  // transaction-level model of the chain on the grid: local stages on the local configuration, servo,
  // tokens, resampler, h6, combiner without the pair loop, final filter and framer tags
  class btm_chain_model extends btm_record_checker;
    int unsigned channels;
    int unsigned modulators;
    int unsigned streams;
    int unsigned max_taps;
    int unsigned errors;
    int unsigned checked;
    int unsigned unchecked;
    int unsigned max_errors_shown;
    bit enabled;
    bit verbose;
    bit paced;
    bit auto_local_start;
    btm_final_bank bank[2];
    btm_model_config timeline[$];
    btm_model_config armed[$];
    int unsigned serials;

    // cycle of period 0 phase 0, and the capture settings
    longint p0_cycle;
    bit calibrated;
    int unsigned capture[2];
    longint edge_delta;

    // bits by stream and edge, rising cycle by group and edge
    bit edge_bit[][longint];
    longint edge_cycle[2][longint];
    longint next_word[2];
    btm_pending_word pending[$];
    bit draining;
    btm_model_config local_setting;

    btm_sinc_stream sinc[];
    btm_droop_stream droop[];
    btm_detector_stream detector[];
    inst_cfg_t limits;
    longint reset_rise[][$];
    longint reset_fall[][$];
    bit reset_level[];
    int unsigned detections;
    btm_halfband_stream halfband[][6];
    btm_final_channel final_channel[];
    model_sample_t grid[][$];
    btm_pair_channel pair[];
    btm_final_channel final_alone[];
    longint alone_last[];
    pair_setting_t pair_cfg;
    btm_pair_health health;
    longint pair_ticks;
    int unsigned resampled_ticks;
    int unsigned h6_serial[];
    btm_expected_tick expected[$];
    int unsigned record_serial;
    bit record_generation;
    bit have_record;
    bit record_valid_seen;
    bit record_any_valid;
    btm_record deferred[$];
    int unsigned deferred_serial[$];
    int unsigned ordinal_serial;
    int unsigned ordinal_next;

    // grid time
    servo_cfg_t servo_cfg;
    bit [23:0] group_delay_shadow[];
    int prototype[];
    int unsigned miss_limit;
    int unsigned stand_ins;
    int unsigned tracker_taken;
    btm_servo_model servo;
    btm_servo_event pulses[$];
    btm_model_config context_setting[$];
    longint context_period[$];
    int unsigned context_phase[$];
    logic [31:0] half_cycle;
    longint anchor_period;
    int unsigned anchor_phase;
    bit have_anchor;
    btm_token_model token_generator;
    btm_model_token tokens[$];
    btm_model_token done_tokens[$];
    model_sample_t last_output[];
    bit keep_tokens;
    btm_local_generation local_gens[$];
    int unsigned grid_serial;
    longint local_start_errors;

    // test unit, when a test programs it
    btm_test_model test_unit;

    // inputs and positions of one generation for scripts/btm_chain_ref.py
    bit dump_enabled;
    logic [15:0] dump_words[][$];
    int unsigned dump_serial[];
    int unsigned dump_restarts;
    string dump_lines[$];

    function new(input int unsigned channels, input int unsigned modulators,
                 input int unsigned max_taps);
      this.channels = channels;
      this.modulators = modulators;
      this.streams = channels * modulators;
      this.max_taps = max_taps;
      errors = 0;
      checked = 0;
      unchecked = 0;
      max_errors_shown = 10;
      enabled = 1;
      paced = 0;
      auto_local_start = 0;
      keep_tokens = 0;
      dump_enabled = 0;
      dump_restarts = 0;
      // a diagnostic run can take pulse positions at the slot edge itself
      half_cycle = $test$plusargs("model_slot_edge") ? 32'h0 : HalfCycleFrac;
      foreach (bank[i]) bank[i] = new();
      sinc = new[streams];
      droop = new[streams];
      detector = new[streams];
      reset_rise = new[streams];
      reset_fall = new[streams];
      reset_level = new[streams];
      halfband = new[streams];
      grid = new[streams];
      h6_serial = new[streams];
      edge_bit = new[streams];
      dump_words = new[streams];
      dump_serial = new[streams];
      final_channel = new[channels];
      group_delay_shadow = new[channels];
      last_output = new[streams];
      health = new(streams);
      foreach (sinc[s]) begin
        sinc[s] = new();
        droop[s] = new();
        detector[s] = new();
        for (int k = 0; k < 6; k++) halfband[s][k] = new(k == 5);
      end
      pair = new[channels];
      final_alone = new[channels];
      alone_last = new[channels];
      foreach (final_channel[c]) begin
        final_channel[c] = new();
        final_alone[c] = new();
        pair[c] = new();
      end
      capture[0] = 0;
      capture[1] = 0;
      limits.run_limit = 64;
      limits.density_window = 16;
      limits.density_low = 12;
      limits.density_high = 244;
      limits.reset_width = 100;
      limits.blanking = 64;
      limits.auto_reset = 0;
      btm_default_prototype(prototype);
      servo = new();
      token_generator = new();
      reset();
    endfunction

    // modulator reset outputs as seen at the ports
    function void reset_change(input longint at_cycle, input logic [255:0] level);
      foreach (reset_level[s]) begin
        if (level[s] && !reset_level[s]) reset_rise[s].push_back(at_cycle);
        if (!level[s] && reset_level[s]) reset_fall[s].push_back(at_cycle);
        reset_level[s] = level[s];
      end
    endfunction

    function bit reset_high_at(input int unsigned s, input longint at_cycle);
      bit high;
      high = 0;
      foreach (reset_rise[s][i]) begin
        if (reset_rise[s][i] <= at_cycle &&
            (i >= reset_fall[s].size() || reset_fall[s][i] > at_cycle))
          high = 1;
      end
      return high;
    endfunction

    // a word is pulsed when the reset of its stream is high at phase s + 4 or s + 5 of one of its periods
    function bit word_pulsed(input int unsigned s, input longint word);
      longint at;
      if (reset_rise[s].size() == 0) return 0;
      for (longint p = 16 * word; p < 16 * word + 16; p++) begin
        at = p0_cycle + 400 * p + s + 4;
        if (reset_high_at(s, at) || reset_high_at(s, at + 1)) return 1;
      end
      return 0;
    endfunction

    // block reset: configuration back to stopped, generation 0
    function void reset();
      btm_model_config idle;
      timeline.delete();
      armed.delete();
      expected.delete();
      idle = new();
      idle.cycle = 0;
      idle.serial = 0;
      idle.generation = 0;
      idle.run = 0;
      idle.rate = 0;
      idle.bank_select = 0;
      idle.phase = 200;
      idle.period_ms = 1000;
      idle.bank = bank[0].copy();
      idle.group_delay = new[channels];
      idle.local_state = LocalStarted;
      idle.start_period = 0;
      idle.earliest_known = 0;
      idle.epoch_taken = 1;
      timeline.push_back(idle);
      local_setting = idle;
      serials = 1;
      calibrated = 0;
      edge_delta = 0;
      have_record = 0;
      record_serial = 0;
      record_valid_seen = 0;
      record_any_valid = 0;
      deferred.delete();
      deferred_serial.delete();
      ordinal_serial = 0;
      ordinal_next   = 0;
      foreach (edge_bit[s]) begin
        edge_bit[s].delete();
        reset_rise[s].delete();
        reset_fall[s].delete();
        reset_level[s] = 0;
      end
      detections = 0;
      for (int g = 0; g < 2; g++) begin
        edge_cycle[g].delete();
        next_word[g] = -1;
      end
      pending.delete();
      draining = 0;
      foreach (grid[s]) grid[s].delete();
      foreach (group_delay_shadow[c]) group_delay_shadow[c] = '0;
      servo_cfg.track_phase = DefaultTrackPhase;
      servo_cfg.track_freq = DefaultTrackFreq;
      servo_cfg.track_drift = DefaultTrackDrift;
      servo_cfg.acq_phase = DefaultAcqPhase;
      servo_cfg.acq_freq = DefaultAcqFreq;
      servo_cfg.acq_drift = DefaultAcqDrift;
      servo_cfg.settle_limit = DefaultSettleLimit;
      servo_cfg.settle_count = DefaultSettleCount;
      servo_cfg.step_threshold = DefaultStepThreshold;
      servo_cfg.slew_rate = DefaultSlewRate;
      servo_cfg.slew_limit = DefaultSlewLimit;
      servo_cfg.bias_limit = DefaultBiasLimit;
      miss_limit = 3;
      stand_ins = 0;
      tracker_taken = 0;
      servo.clear();
      pulses.delete();
      context_setting.delete();
      context_period.delete();
      context_phase.delete();
      have_anchor   = 0;
      anchor_period = 0;
      anchor_phase  = 0;
      token_generator.clear();
      tokens.delete();
      done_tokens.delete();
      local_gens.delete();
      grid_serial = 0;
      if (test_unit != null) test_unit.reset();
      resampled_ticks = 0;
      pair_cfg = default_pair_setting();
      health.clear();
      pair_ticks = 0;
      clear_local();
      clear_grid();
    endfunction

    function void clear_local();
      foreach (sinc[s]) begin
        sinc[s].clear();
        droop[s].clear();
        for (int k = 0; k < 5; k++) halfband[s][k].clear();
      end
    endfunction

    function void clear_grid();
      foreach (sinc[s]) begin
        halfband[s][5].clear();
        h6_serial[s] = 0;
        grid[s].delete();
      end
      foreach (final_channel[c]) begin
        final_channel[c].clear();
        final_alone[c].clear();
        pair[c].clear();
      end
      resampled_ticks = 0;
    endfunction

    // period 0 starts in the cycle after the edge that releases the reset synchronizer
    function void calibrate(input longint period0_cycle);
      p0_cycle   = period0_cycle;
      calibrated = 1;
    endfunction

    function void set_capture(input int unsigned capture_a, input int unsigned capture_b);
      capture[0] = capture_a > 399 ? 399 : capture_a;
      capture[1] = capture_b > 399 ? 399 : capture_b;
    endfunction

    function void set_bank(input bit select, input int coefficients[], input bit minimum_phase,
                           input int unsigned length, input bit [23:0] delay, input bit valid);
      int unsigned used;
      used = length & ~32'h1;
      if (used < 64) used = 64;
      if (used > max_taps) used = max_taps;
      bank[select].coefficient = coefficients;
      bank[select].minimum_phase = minimum_phase;
      bank[select].length = used;
      bank[select].delay = delay;
      bank[select].valid = valid;
    endfunction

    function void set_servo(input servo_cfg_t cfg);
      servo_cfg = cfg;
    endfunction

    function void set_miss_limit(input int unsigned limit);
      miss_limit = limit;
    endfunction

    function void set_group_delay(input int unsigned c, input bit [23:0] delay);
      if (c < channels) group_delay_shadow[c] = delay;
    endfunction

    function void set_prototype(input int h[]);
      prototype = new[PrototypeSize];
      foreach (prototype[k]) prototype[k] = (k < h.size()) ? h[k] : 0;
    endfunction

    // every pulse the time base model has emitted since the last call, in order
    function void take_pulses(input btm_pulse_tracker_model tracker);
      while (tracker_taken < tracker.emitted.size()) begin
        pulse(tracker.emitted[tracker_taken].label, tracker.emitted[tracker_taken].timestamp,
              tracker.emitted[tracker_taken].predicted, 0);
        tracker_taken++;
      end
    endfunction

    // register writes that the model needs: servo settings, MISS_LIMIT and the group delays
    function void register_write(input bit [11:0] addr, input bit [31:0] data);
      case (addr & 12'hffc)
        RegGainTrackPhase: servo_cfg.track_phase = data[21:0];
        RegGainTrackFreq: servo_cfg.track_freq = data[21:0];
        RegGainTrackDrift: servo_cfg.track_drift = data[21:0];
        RegGainAcqPhase: servo_cfg.acq_phase = data[21:0];
        RegGainAcqFreq: servo_cfg.acq_freq = data[21:0];
        RegGainAcqDrift: servo_cfg.acq_drift = data[21:0];
        RegSettleLimit: servo_cfg.settle_limit = data;
        RegSettleCount: servo_cfg.settle_count = data[7:0];
        RegStepThreshold: servo_cfg.step_threshold = data;
        RegSlewRate: servo_cfg.slew_rate = data;
        RegSlewLimit: servo_cfg.slew_limit = data[SlewLimitW-1:0];
        RegBiasLimit: servo_cfg.bias_limit = data;
        RegLockCount: servo_cfg.lock_count = data[LockCountW-1:0];
        RegMissLimit: miss_limit = data[7:0];
        default: begin
          if (addr >= RegGroupDelayBase && addr < RegGroupDelayBase + 4 * channels)
            set_group_delay((addr - RegGroupDelayBase) / 4, data[23:0]);
        end
      endcase
    endfunction

    function void set_pair(input pair_setting_t cfg);
      pair_cfg = cfg;
    endfunction

    function void set_paced(input bit on);
      paced = on;
    endfunction

    function void expect_epoch(input bit [31:0] label, input bit run, input int unsigned rate,
                               input bit bank_select, input int unsigned phase,
                               input int unsigned period_ms, input bit generation);
      btm_model_config next;
      next = new();
      next.cycle = -1;
      next.serial = serials++;
      next.generation = generation;
      next.run = run;
      next.rate = rate;
      next.bank_select = bank_select;
      next.phase = phase;
      next.period_ms = period_ms;
      next.label = label;
      next.bank = bank[bank_select].copy();
      next.group_delay = group_delay_shadow;
      next.local_state = LocalAwaited;
      next.start_period = -1;
      next.earliest_known = 0;
      next.epoch_taken = 0;
      armed.push_back(next);
    endfunction

    // the testbench reports the cycle in which the registers apply the armed configuration
    function void applied(input bit [31:0] label, input longint cycle);
      btm_model_config next;
      if (armed.size() == 0 || armed[0].label != label) return;
      next = armed.pop_front();
      next.cycle = cycle;
      timeline.push_back(next);
      if (verbose)
        $display(
            "model: configuration %0d (label %0d rate %0d bank %0d phase %0d) from cycle %0d",
            next.serial,
            label,
            next.rate,
            next.bank_select,
            next.phase,
            cycle
        );
    endfunction

    function btm_model_config config_of(input int unsigned serial);
      foreach (timeline[i]) if (timeline[i].serial == serial) return timeline[i];
      return timeline[timeline.size()-1];
    endfunction

    function btm_model_config config_before(input btm_model_config setting);
      btm_model_config prior;
      prior = timeline[0];
      foreach (timeline[i]) if (timeline[i].serial < setting.serial) prior = timeline[i];
      return prior;
    endfunction

    function longint period_of(input longint cycle);
      longint offset;
      offset = cycle - p0_cycle;
      return offset >= 0 ? offset / 400 : (offset - 399) / 400;
    endfunction

    // first period that is a multiple of 1,024 and begins after the cycle
    function longint start_after(input longint cycle);
      longint period;
      period = period_of(cycle) + 1;
      return ((period + LocalStartStep - 1) / LocalStartStep) * LocalStartStep;
    endfunction

    function string mismatch(input string text);
      errors++;
      if (errors <= max_errors_shown) return text;
      return "";
    endfunction

    function void model_error(input string text);
      errors++;
      if (errors <= max_errors_shown) $display("ERROR model: %s", text);
    endfunction

    // group a rises in phase 0 and group b in phase offset of its own period, so edge n of either
    // group lies in period n counted from the phase that group a shows
    function longint edge_of(input int group, input longint at_cycle);
      longint offset, nearest;
      offset = at_cycle - p0_cycle;
      if (group == 0) begin
        nearest = (offset + 200) >= 0 ? (offset + 200) / 400 : (offset + 200 - 399) / 400;
        edge_delta = offset - 400 * nearest;
        return nearest;
      end
      offset = offset - edge_delta;
      return offset >= 0 ? offset / 400 : (offset - 399) / 400;
    endfunction

    function void push_bits(input int group, input longint unsigned edge_index,
                            input longint unsigned at_cycle, input logic [127:0] bits);
      longint edge_number;
      if (!calibrated) return;
      edge_number = edge_of(group, longint'(at_cycle));
      edge_cycle[group][edge_number] = at_cycle;
      for (int c = 0; c < channels; c++) edge_bit[c*modulators+group][edge_number] = bits[c];
      if (next_word[group] < 0) next_word[group] = edge_number / 16 + 1;
      while ((edge_number + 1) / 16 > next_word[group]) begin
        word_done(group, next_word[group]);
        next_word[group]++;
      end
      if (edge_number % 16 == 15 && edge_number / 16 == next_word[group]) begin
        word_done(group, next_word[group]);
        next_word[group]++;
      end
    endfunction

    // the slot that writes bit 0 of a word
    function longint slot_of(input int group, input longint word);
      for (longint n = 16 * word; n < 16 * word + 16; n++)
      if (edge_cycle[group].exists(n)) return edge_cycle[group][n] + capture[group] + 3;
      return -1;
    endfunction

    function void word_done(input int group, input longint word);
      btm_pending_word entry;
      bit last;
      if (slot_of(group, word) < 0) return;
      entry = new();
      entry.group = group;
      entry.word = word;
      entry.bits = new[channels];
      entry.pulsed = new[channels];
      for (int c = 0; c < channels; c++) begin
        int unsigned s;
        s = c * modulators + group;
        last = edge_bit[s].exists(16 * word - 1) ? edge_bit[s][16*word-1] : 0;
        for (int j = 0; j < 16; j++) begin
          if (edge_bit[s].exists(16 * word + j)) last = edge_bit[s][16*word+j];
          entry.bits[c][j] = last;
        end
        entry.pulsed[c] = word_pulsed(s, word);
      end
      pending.push_back(entry);
      for (int c = 0; c < channels; c++) begin
        int unsigned s;
        s = c * modulators + group;
        for (longint n = 16 * word - 32; n < 16 * word - 16; n++) edge_bit[s].delete(n);
      end
      for (longint n = 16 * word - 32; n < 16 * word - 16; n++) edge_cycle[group].delete(n);
      drain_words();
    endfunction

    // earliest legal local start of an applied configuration, once it can be told
    function bit earliest_start(input btm_model_config setting, output longint period);
      btm_model_config prior;
      period = start_after(setting.cycle);
      prior  = config_before(setting);
      if (!prior.run || prior.local_state != LocalStarted) return 1;
      if (!prior.earliest_known) return 0;
      if (prior.earliest_start > period) period = prior.earliest_start;
      return 1;
    endfunction

    // local configuration of a word, null while a local start is still unknown
    function btm_model_config word_setting(input longint word);
      btm_model_config chosen;
      longint period;
      foreach (timeline[i]) begin
        if (i == 0 || timeline[i].cycle < 0 || timeline[i].local_state != LocalAwaited) continue;
        // the old generation keeps its words until its last token has every input
        if (!earliest_start(timeline[i], period)) continue;
        if (16 * word < period) continue;
        // a stop needs no report, its words are dropped from the earliest legal switch on
        if (!timeline[i].run) begin
          timeline[i].local_state  = LocalStarted;
          timeline[i].start_period = period;
          continue;
        end
        if (!auto_local_start) return null;
        // from a stop the interface sweeps its state at the switch and packs from the next boundary
        if (!config_before(timeline[i]).run) period += LocalStartStep;
        local_start(timeline[i].generation, 32'(period));
      end
      chosen = timeline[0];
      foreach (timeline[i])
      if (timeline[i].local_state == LocalStarted && timeline[i].start_period <= 16 * word)
        chosen = timeline[i];
      return chosen;
    endfunction

    // LOCAL_START after a local switch to the configuration of this generation
    function void local_start(input bit generation, input bit [31:0] period);
      btm_model_config setting;
      btm_local_generation started;
      longint earliest;
      int found;
      found = -1;
      foreach (timeline[i]) begin
        if (i == 0 || timeline[i].cycle < 0 || timeline[i].local_state != LocalAwaited ||
            !timeline[i].run)
          continue;
        if (timeline[i].generation == generation) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        foreach (timeline[i])
        if (timeline[i].local_state == LocalStarted && timeline[i].generation == generation &&
            i > 0 && timeline[i].run && timeline[i].start_period != longint'(period))
          model_error($sformatf(
                      "LOCAL_START %0d for generation %0d, the model started it at %0d",
                      period,
                      generation,
                      timeline[i].start_period
                      ));
        return;
      end
      // the register still shows the previous use of the generation bit until the new start
      foreach (timeline[i])
      if (i > 0 && i < found && timeline[i].local_state == LocalStarted &&
          timeline[i].generation == generation && timeline[i].start_period == longint'(period))
        return;
      for (int i = 1; i < found; i++)
      if (timeline[i].local_state == LocalAwaited && timeline[i].run)
        timeline[i].local_state = LocalSkipped;
      setting = timeline[found];
      if (period % LocalStartStep != 0)
        model_error($sformatf("LOCAL_START %0d is not a multiple of 1,024", period));
      if (earliest_start(setting, earliest)) begin
        if (longint'(period) < earliest)
          model_error($sformatf(
                      "LOCAL_START %0d of generation %0d is before the earliest legal period %0d",
                      period,
                      generation,
                      earliest
                      ));
        else if (longint'(period) > earliest + LocalStartStep)
          $display(
              "model: warning, LOCAL_START %0d of generation %0d is %0d periods after the earliest %0d",
              period,
              generation,
              longint'(period) - earliest,
              earliest
          );
      end
      setting.local_state = LocalStarted;
      setting.start_period = period;
      started = new(setting, period, streams);
      local_gens.push_back(started);
      if (verbose)
        $display("model: configuration %0d starts its words at period %0d", setting.serial, period);
      if (!draining) drain_words();
      retry_deferred();
    endfunction

    function btm_local_generation local_of(input int unsigned serial);
      foreach (local_gens[i]) if (local_gens[i].setting.serial == serial) return local_gens[i];
      return null;
    endfunction

    // words in order, each once its local configuration is known
    function void drain_words();
      btm_pending_word entry;
      btm_model_config setting;
      draining = 1;
      while (pending.size() > 0) begin
        entry   = pending[0];
        setting = word_setting(entry.word);
        if (setting == null) break;
        void'(pending.pop_front());
        if (setting != local_setting) begin
          if (setting.run) begin
            clear_local();
            if (!local_setting.run || !config_before(setting).run) begin
              foreach (detector[s]) detector[s].clear();
              health.clear();
            end
          end
          local_setting = setting;
        end
        if (!setting.run || 16 * entry.word < setting.start_period) continue;
        for (int c = 0; c < channels; c++) begin
          bit unstable, detected, request;
          int unsigned s;
          s = c * modulators + entry.group;
          unstable =
              detector[s].evaluate(entry.bits[c], entry.pulsed[c], limits, detected, request);
          if (detected) detections++;
          health.word(s, entry.word, detected);
          stream_word(s, entry.bits[c], unstable, setting, entry.word);
        end
      end
      draining = 0;
      advance_grid();
    endfunction

    // one stream through sinc, droop and h1 to h(r+1) of its local configuration
    function void stream_word(input int unsigned s, input logic [15:0] bits, input bit unstable,
                              input btm_model_config setting, input longint word);
      model_sample_t sample, out;
      btm_local_generation target;
      if (dump_enabled) begin
        if (dump_serial[s] != setting.serial && dump_words[s].size() > 0) dump_restarts++;
        dump_serial[s] = setting.serial;
        dump_words[s].push_back(bits);
      end
      sample = sinc[s].push(bits, unstable, setting.generation);
      if (test_unit != null) test_unit.inject(s, word, sample);
      sample.serial = setting.serial;
      sample.pair = '0;
      if (!droop[s].push(sample, out)) return;
      sample = out;
      for (int k = 0; k <= setting.rate; k++) begin
        if (!halfband[s][k].push(sample, out)) return;
        sample = out;
      end
      target = local_of(setting.serial);
      if (target != null) target.inputs[s].push_back(sample);
    endfunction

    // pulse events from the time base model, in emission order
    function void pulse(input bit [31:0] label, input longint slot, input bit predicted,
                        input bit holdover_enter);
      btm_servo_event event_item;
      btm_model_config setting;
      bit enters;
      event_item = new();
      event_item.label = label;
      event_item.slot = slot;
      event_item.predicted = predicted;
      event_item.servo = servo_cfg;
      setting = timeline[timeline.size()-1];
      event_item.epoch = 0;
      if (timeline.size() > 1 && !setting.epoch_taken && setting.label == label) begin
        setting.epoch_taken = 1;
        event_item.epoch = 1;
      end
      event_item.setting = setting;
      enters = 0;
      if (predicted) begin
        if (stand_ins < 255) stand_ins++;
        enters = (stand_ins == ((miss_limit > 0) ? miss_limit : 1));
      end else stand_ins = 0;
      if (holdover_enter != enters)
        $display(
            "model: note, holdover entry %0d reported, %0d derived for label %0d",
            holdover_enter,
            enters,
            label
        );
      event_item.holdover_enter = holdover_enter | enters;
      event_item.late = 0;
      pulses.push_back(event_item);
      advance_grid();
    endfunction

    // a confirming edge that the time base model took as a late return (no pulse, no label)
    function void late_return(input longint slot);
      btm_servo_event event_item;
      event_item = new();
      event_item.label = '0;
      event_item.slot = slot;
      event_item.predicted = 0;
      event_item.holdover_enter = 0;
      event_item.late = 1;
      event_item.servo = servo_cfg;
      event_item.setting = timeline[timeline.size()-1];
      event_item.epoch = 0;
      stand_ins = 0;
      pulses.push_back(event_item);
      advance_grid();
    endfunction

    // stand-in spacing from the last context while the servo tracks or holds over with the active
    // pulse period, otherwise the nominal period
    function bit spacing_of(input int unsigned period_ms, output longint periods,
                            output int unsigned phase);
      wide_t estimate, mean;
      interval_ctx_t ictx;
      periods = 1024 * longint'(period_ms);
      phase   = 0;
      if (servo.contexts.size() == 0) return 0;
      if (servo.mode != ServoTrack && servo.mode != ServoHoldover) return 0;
      ictx = servo.contexts[$];
      if (int'(ictx.base_ticks) != 16 * int'(period_ms)) return 0;
      mean = wide_t'({72'h0, servo.v}) + (wide_t'(servo.a) >>> 1);
      estimate = (wide_t'({114'h0, ictx.base_ticks}) * mean) >>> 16;
      periods = longint'(estimate >>> 32);
      phase = int'(((estimate & wide_t'(64'hffff_ffff)) * 400) >>> 32);
      return 1;
    endfunction

    function void process_pulses();
      btm_servo_event event_item;
      logic [63:0] t;
      longint cycle_offset, period;
      int unsigned phase;
      while (pulses.size() > 0) begin
        event_item = pulses.pop_front();
        cycle_offset = event_item.slot - p0_cycle;
        period = cycle_offset >= 0 ? cycle_offset / 400 : (cycle_offset - 399) / 400;
        phase = int'(cycle_offset - 400 * period);
        if (event_item.predicted && have_anchor) begin
          longint spacing_periods;
          int unsigned spacing_phase;
          void'(spacing_of(event_item.setting.period_ms, spacing_periods, spacing_phase));
          period = anchor_period + spacing_periods;
          phase  = anchor_phase + spacing_phase;
          if (phase >= 400) begin
            phase -= 400;
            period++;
          end
          if (period * 400 + longint'(phase) != cycle_offset)
            model_error($sformatf(
                        "stand-in of label %0d at period %0d phase %0d, the time base model has cycle %0d",
                        event_item.label,
                        period,
                        phase,
                        cycle_offset
                        ));
        end
        anchor_period = period;
        anchor_phase = phase;
        have_anchor = 1;
        t = {32'(period), 32'h0} + 64'(phase) * 64'(PhaseToFrac) - 64'(half_cycle);
        if (event_item.late) begin
          servo.late_return(t, event_item.servo);
          if (verbose)
            $display(
                "model: late return at period %0d phase %0d, error %0d, slew %0d, mode %0d",
                period,
                phase,
                servo.last_error,
                servo.slew,
                servo.mode
            );
          continue;
        end
        void'(servo.update(
            event_item.label,
            t,
            event_item.predicted,
            event_item.holdover_enter,
            event_item.servo,
            event_item.setting.generation,
            event_item.setting.run,
            event_item.epoch,
            event_item.setting.period_ms
        ));
        context_setting.push_back(event_item.setting);
        context_period.push_back(period);
        context_phase.push_back(phase);
        if (verbose)
          $display(
              "model: context %0d label %0d position %016h tick %014h slew %0d mode %0d%s%s",
              servo.contexts.size() - 1,
              event_item.label,
              servo.contexts[$].position,
              servo.contexts[$].tick_length,
              servo.contexts[$].slew,
              servo.mode,
              event_item.predicted ? " predicted" : "",
              event_item.epoch ? " epoch" : ""
          );
      end
    endfunction

    // b's trim for a token, from the trims published by the estimator. the first token of a run
    // reads the slots that its start clears
    function longint b_trim(input int unsigned c, input btm_model_token made_token);
      if (made_token.setting.serial != grid_serial && !config_before(made_token.setting).run)
        return 0;
      return pair[c].trim_for_tick(resampled_ticks);
    endfunction

    // tokens whose inputs are complete, through the resampler and the grid stages
    function void advance_grid();
      btm_model_token made_token;
      btm_local_generation source;
      resampler_position_t position[];
      process_pulses();
      if (local_gens.size() == 0) return;
      position = new[streams];
      forever begin
        if (tokens.size() == 0) begin
          made_token = token_generator.next(servo.contexts, context_setting);
          if (made_token == null) break;
          tokens.push_back(made_token);
        end
        made_token = tokens[0];
        source = local_of(made_token.setting.serial);
        if (source == null) break;
        if (!token_ready(made_token, source, position)) break;
        void'(tokens.pop_front());
        resample(made_token, source, position);
        if (keep_tokens) done_tokens.push_back(made_token);
      end
    endfunction

    function bit token_ready(input btm_model_token made_token, input btm_local_generation source,
                             inout resampler_position_t position[]);
      logic [63:0] u;
      int unsigned c;
      bit is_b;
      foreach (position[s]) begin
        c = s / modulators;
        is_b = (s % modulators) == 1;
        u = resampler_u(
            made_token.token.position,
            made_token.token.tick_length,
            source.setting.group_delay[c],
            is_b ? b_trim(c, made_token) : 0,
            source.setting.phase,
            is_b,
            source.start_period,
            source.setting.rate
        );
        position[s] = resampler_split(u, source.setting.rate);
        if (position[s].n + 8 >= longint'(source.inputs[s].size())) return 0;
      end
      return 1;
    endfunction

    function void resample(input btm_model_token made_token, input btm_local_generation source,
                           input resampler_position_t position[]);
      model_sample_t out;
      longint window[16];
      longint n, newest, index;
      bit clip, incomplete, lost, maybe_lost;
      btm_model_config prior;
      if (made_token.setting.serial != grid_serial) begin
        prior = config_before(made_token.setting);
        if (!prior.run) clear_grid();
        grid_serial = made_token.setting.serial;
      end
      resampled_ticks++;
      if (dump_enabled) begin
        string line;
        line = $sformatf("tick %0d %0d %0d", made_token.setting.serial, made_token.token.tag.label,
                         made_token.token.tag.index);
        foreach (position[s]) line = {line, $sformatf(" %0h", position[s].u)};
        dump_lines.push_back(line);
      end
      foreach (position[s]) begin
        n = position[s].n;
        out.flags = '0;
        out.maybe_invalid = 0;
        for (int t = 0; t < 16; t++) begin
          index = n + 8 - t;
          if (index >= 0) begin
            window[t] = source.inputs[s][index].value;
            out.flags |= source.inputs[s][index].flags;
          end else window[t] = 0;
        end
        out.flags[FlagInvalidBit] = 0;
        newest = n + 9;
        if (newest > source.held[s]) source.held[s] = newest;
        incomplete = (n - 7) < longint'(PreSpan);
        lost = (n - 7) < source.held[s] - longint'(HistoryDepth);
        maybe_lost = (n - 7) < source.held[s] + longint'(HeldMargin) - longint'(HistoryDepth);
        out.value = resampler_sum(prototype, position[s].phase, position[s].lambda, window, clip);
        if (clip) out.flags[FlagClipBit] = 1;
        out.flags[FlagInvalidBit] = incomplete || lost;
        out.maybe_invalid = maybe_lost && !lost;
        out.generation = made_token.token.generation;
        out.serial = made_token.setting.serial;
        out.pair = '0;
        out.tag = made_token.token.tag;
        if (verbose && s == 0)
          $display(
              "model: token %0d/%0d tick %0d of interval %0d, stream 0 n %0d phase %0d lambda %0d = %0d flags %0h",
              out.tag.label,
              out.tag.index,
              made_token.tick,
              made_token.interval,
              n,
              position[s].phase,
              position[s].lambda,
              out.value,
              out.flags
          );
        if (keep_tokens && s == 0) made_token.first_value = out.value;
        last_output[s] = out;
        grid_sample(s, out);
      end
      if (made_token.token.last) last_token_done(made_token, source, position);
    endfunction

    // the old generation is done once its last token had input n + 8 of every stream
    function void last_token_done(input btm_model_token made_token,
                                  input btm_local_generation source,
                                  input resampler_position_t position[]);
      longint newest, period;
      newest = -1;
      foreach (position[s]) if (position[s].n + 8 > newest) newest = position[s].n + 8;
      period = source.start_period + 64 * (longint'(1) << source.setting.rate) * (newest + 1);
      source.setting.earliest_start =
          ((period + LocalStartStep - 1) / LocalStartStep) * LocalStartStep;
      source.setting.earliest_known = 1;
      foreach (timeline[i]) begin
        longint earliest;
        if (timeline[i].local_state != LocalStarted || timeline[i].serial <= source.setting.serial)
          continue;
        if (config_before(timeline[i]) != source.setting) continue;
        if (earliest_start(timeline[i], earliest) && timeline[i].start_period < earliest)
          model_error($sformatf(
                      "LOCAL_START %0d of configuration %0d is before the earliest legal period %0d",
                      timeline[i].start_period,
                      timeline[i].serial,
                      earliest
                      ));
      end
    endfunction

    // h6 of one stream, then the combiner and final filter once every stream of the channel is in
    function void grid_sample(input int unsigned s, input model_sample_t in);
      model_sample_t out;
      if (in.serial != h6_serial[s]) begin
        halfband[s][5].clear();
        h6_serial[s] = in.serial;
      end
      if (!halfband[s][5].push(in, out)) return;
      if (test_unit != null) test_unit.h6_output(s, out);
      grid[s].push_back(out);
      combine(s / modulators);
    endfunction

    // combiner, then the final filter with the bank of the sample's generation
    function void combine(input int unsigned c);
      model_sample_t in, out, a, b, alone;
      bit have_alone;
      bit [1:0] source;
      bit settling;
      btm_model_config setting;
      btm_expected_tick tick;
      for (int m = 0; m < modulators; m++) if (grid[c*modulators+m].size() == 0) return;
      a = grid[c*modulators].pop_front();
      if (modulators == 2) begin
        longint gain;
        b = grid[c*modulators+1].pop_front();
        gain = pair[c].estimator.gain_out();
        in = pair[c].combine(
            a,
            b,
            health.figure[c*modulators],
            health.figure[c*modulators+1],
            config_of(a.serial).rate,
            pair_cfg,
            1,
            source,
            settling
        );
        if (pair[c].fallback && !health.fallback_certain(c * modulators, c * modulators + 1))
          model_error($sformatf(
                      "fallback of channel %0d at pair tick %0d: health a %0d, b %0d changed too recently to tell the stream",
                      c,
                      pair_ticks,
                      health.figure[c*modulators],
                      health.figure[c*modulators+1]
                      ));
        if (c == channels - 1) pair_ticks++;
        in.pair = {settling, source};
        if (dump_enabled)
          dump_lines.push_back($sformatf("pair %0d %0d %0d %0d %0d", c, gain, source,
                                         pair[c].weight, pair[c].from_b));
      end else begin
        in = a;
        in.pair = '0;
      end
      setting = config_of(in.serial);

      // a alone through its own final filter, for the residual measured on the records
      have_alone = final_alone[c].push(
          a, setting.bank.coefficient, setting.bank.minimum_phase, setting.bank.length, max_taps, alone);
      if (!final_channel[c].push(
              in,
              setting.bank.coefficient,
              setting.bank.minimum_phase,
              setting.bank.length,
              max_taps,
              out
          ))
        return;
      tick = find_tick(out, c);
      tick.sample[c] = out;
      tick.filled[c] = 1;
      tick.alone[c] = have_alone ? alone.value : 0;
      if (verbose)
        $display(
            "model: configuration %0d record %0d/%0d channel %0d = %0d flags %0h pair %0h%s",
            tick.serial,
            tick.tag.label,
            tick.tag.index,
            c,
            out.value,
            out.flags,
            out.pair,
            out.maybe_invalid ? " maybe invalid" : ""
        );
    endfunction

    function btm_expected_tick find_tick(input model_sample_t out, input int unsigned c);
      btm_expected_tick tick;
      for (int i = expected.size() - 1; i >= 0 && i >= int'(expected.size()) - 4; i--)
      if (expected[i].serial == out.serial && expected[i].tag.label == out.tag.label &&
          expected[i].tag.index == out.tag.index && !expected[i].filled[c])
        return expected[i];
      tick = new();
      tick.serial = out.serial;
      tick.tag = out.tag;
      tick.index = expected.size();
      if (out.serial != ordinal_serial) begin
        ordinal_serial = out.serial;
        ordinal_next   = 0;
      end
      tick.ordinal = ordinal_next++;
      tick.sample  = new[channels];
      tick.filled  = new[channels];
      tick.alone   = new[channels];
      expected.push_back(tick);
      return tick;
    endfunction

    virtual function string check(input btm_record record);
      if (!enabled) return "";
      retry_deferred();
      if (verbose)
        $display(
            "dut: record label %0d index %0d gen %0d flags %04h channel 0 = %0d status %02h at cycle %0d",
            record.label,
            record.index,
            record.generation,
            record.flags,
            record.sample[0],
            record.status[0],
            record.end_cycle
        );
      if (!have_record || record.generation != record_generation) begin
        have_record = 1;
        record_generation = record.generation;
        record_valid_seen = 0;
        record_any_valid = 0;
        foreach (timeline[i]) begin
          if (timeline[i].serial > record_serial && timeline[i].run &&
              timeline[i].generation == record.generation) begin
            record_serial = timeline[i].serial;
            break;
          end
        end
      end
      // a stop and a restart with no record between them bring the same generation bit back
      if (record.flags[FlagEpoch]) begin
        foreach (timeline[i]) begin
          if (timeline[i].serial > record_serial && timeline[i].run &&
              timeline[i].generation == record.generation && timeline[i].label == record.label) begin
            record_serial = timeline[i].serial;
            record_valid_seen = 0;
            record_any_valid = 0;
            break;
          end
        end
      end
      // a record can leave before the model knows the local start of its generation (its first
      // ticks are incomplete and need no input), so it waits here until LOCAL_START is reported
      if (deferred.size() > 0 || (!has_expected(
              record, record_serial
          ) && config_of(
              record_serial
          ).local_state == LocalAwaited)) begin
        deferred.push_back(record);
        deferred_serial.push_back(record_serial);
        return "";
      end
      return compare(record, record_serial);
    endfunction

    function bit has_expected(input btm_record record, input int unsigned serial);
      foreach (expected[i])
      if (expected[i].serial == serial && expected[i].tag.label == record.label &&
          expected[i].tag.index == record.index)
        return 1;
      return 0;
    endfunction

    // deferred records in order, as far as the model has them
    function void retry_deferred();
      string problem;
      while (deferred.size() > 0) begin
        if (!has_expected(
                deferred[0], deferred_serial[0]
            ) && config_of(
                deferred_serial[0]
            ).local_state == LocalAwaited)
          break;
        problem = compare(deferred[0], deferred_serial[0]);
        if (problem != "")
          $display(
              "ERROR record %0d/%0d (deferred): %s", deferred[0].label, deferred[0].index, problem
          );
        void'(deferred.pop_front());
        void'(deferred_serial.pop_front());
      end
    endfunction

    // records still deferred at the end of a test are errors
    function void finish();
      retry_deferred();
      foreach (deferred[i])
      model_error($sformatf(
                  "record %0d/%0d never checked, the local start of its generation was not reported",
                  deferred[i].label,
                  deferred[i].index
                  ));
      deferred.delete();
      deferred_serial.delete();
    endfunction

    function string compare(input btm_record record, input int unsigned record_serial);
      btm_expected_tick want;
      bit dut_invalid, invalid, settling;
      int found;
      found = -1;
      foreach (expected[i]) begin
        if (expected[i].serial == record_serial && expected[i].tag.label == record.label &&
            expected[i].tag.index == record.index) begin
          found = i;
          break;
        end
      end
      if (found < 0)
        return mismatch(
            $sformatf(
                "model has no record %0d/%0d of configuration %0d (%0d words wait for a local start, %0d contexts, %0d tokens made)",
                record.label,
                record.index,
                record_serial,
                pending.size(),
                servo.contexts.size(),
                token_generator.made)
        );
      // records dropped in a gap still end the settling time when the model has them valid
      for (int i = 0; i < found; i++) begin
        bit settled;
        settled = expected[i].ordinal >= grid_span(record_serial) && !expected_invalid(expected[i]);
        if (expected[i].serial == record_serial && settled) record_valid_seen = 1;
      end
      repeat (found) void'(expected.pop_front());
      want = expected.pop_front();
      checked++;
      foreach (alone_last[c]) alone_last[c] = want.alone[c];

      // tag flags of the last tick
      if (record.flags[FlagLocked] != want.tag.locked || record.flags[FlagHoldover] != want.tag.holdover ||
          record.flags[FlagSlewing] != want.tag.slewing || record.flags[FlagStep] != want.tag.step)
        flag_error(record, $sformatf(
                   "flags %04h, model tag locked %0d holdover %0d slewing %0d step %0d",
                   record.flags,
                   want.tag.locked,
                   want.tag.holdover,
                   want.tag.slewing,
                   want.tag.step
                   ));
      if (!record.flags[FlagGap] && record.flags[FlagEpoch] != want.tag.epoch)
        flag_error(record, $sformatf(
                   "EPOCH flag %0d, model %0d", record.flags[FlagEpoch], want.tag.epoch));

      dut_invalid = 0;
      foreach (record.sample[c]) begin
        model_sample_t sample;
        if (!want.filled[c])
          return mismatch(
              $sformatf(
                  "model has no channel %0d for record %0d/%0d", c, record.label, record.index)
          );
        sample  = want.sample[c];
        invalid = record.status[c][StatusInvalid];
        dut_invalid |= invalid;
        if (invalid) begin
          unchecked++;
          if (!sample.flags[FlagInvalidBit] && !sample.maybe_invalid &&
              !(paced && !record_any_valid))
            return mismatch($sformatf("channel %0d invalid, the model has it valid", c));
          continue;
        end
        if (sample.flags[FlagInvalidBit])
          return mismatch($sformatf("channel %0d valid, the model has it invalid", c));
        if (record.sample[c] != sample.value)
          return mismatch(
              $sformatf("channel %0d sample %0d, model %0d", c, record.sample[c], sample.value)
          );
        if (record.status[c] != {1'b0, sample.pair, sample.flags})
          return mismatch(
              $sformatf(
                  "channel %0d status %02h, model %02h",
                  c,
                  record.status[c],
                  {
                    1'b0, sample.pair, sample.flags
                  })
          );
      end
      if (record.flags[FlagInvalid] != dut_invalid)
        flag_error(record, $sformatf(
                   "INVALID flag %0d, channels say %0d", record.flags[FlagInvalid], dut_invalid));
      if (!dut_invalid) record_any_valid = 1;
      if (!dut_invalid && want.ordinal >= grid_span(want.serial)) record_valid_seen = 1;
      settling = !record_valid_seen;
      if (!record.flags[FlagGap] && record.flags[FlagSettling] != settling)
        flag_error(record, $sformatf(
                   "SETTLING flag %0d, expected %0d (record %0d of its generation)",
                   record.flags[FlagSettling],
                   settling,
                   want.ordinal
                   ));
      return "";
    endfunction

    // a flag mismatch is counted and shown here, the sample comparison goes on
    function void flag_error(input btm_record record, input string text);
      model_error($sformatf("record %0d/%0d: %s", record.label, record.index, text));
    endfunction

    // records of a generation whose h6 and final filter windows may reach before it
    function int unsigned grid_span(input int unsigned serial);
      return config_of(serial).bank.length / 2 + 7;
    endfunction

    function bit expected_invalid(input btm_expected_tick tick);
      foreach (tick.filled[c])
      if (!tick.filled[c] || tick.sample[c].flags[FlagInvalidBit] || tick.sample[c].maybe_invalid)
        return 1;
      return 0;
    endfunction
  endclass

endpackage
