package btm_model_pkg;

  import btm_pkg::*;
  import btm_coef_pkg::*;
  import btm_tb_pkg::*;

  localparam longint SampleHigh = 64'sd8388607;

  // cycles from the slot that completes a word to its droop output reaching the halfband engine:
  // holding copy and issue, word queue, sinc and droop pipelines. the model warns when a
  // configuration toggle falls within the margin of that instant.
  localparam longint HalfbandLatency = 34;
  localparam longint HalfbandMargin = 40;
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
      for (int k = 0; k < taps; k += 2) out.flags |= window[k].flags;
      out.generation = in.generation;
      out.serial = in.serial;
      out.pair = in.pair;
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
      for (int k = 0; k < length && k < history.size(); k++) out.flags |= history[k].flags;
      out.generation = in.generation;
      out.serial = in.serial;
      out.pair = in.pair;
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

  // combiner of one channel with the pair loop absent (converged never set), so it only restarts and
  // falls back on instability
  class btm_pair_channel;
    bit [1:0] source;
    bit settling;
    bit a_bad;
    bit b_bad;

    function new();
      clear();
    endfunction

    function void clear();
      source = 2'd0;
      settling = 1;
      a_bad = 0;
      b_bad = 0;
    endfunction

    function model_sample_t combine(input model_sample_t a, input model_sample_t b,
                                    output bit [1:0] out_source, output bit out_settling);
      bit new_a_bad, new_b_bad;
      model_sample_t out;
      new_a_bad = a.flags[FlagUnstableBit];
      new_b_bad = b.flags[FlagUnstableBit];
      if ((a_bad && !new_a_bad) || (b_bad && !new_b_bad)) begin
        source   = 2'd0;
        settling = 1;
      end
      if (new_a_bad && new_b_bad) source = (source == 2'd1) ? 2'd1 : 2'd0;
      else if (new_a_bad) source = 2'd1;
      else if (new_b_bad) source = 2'd0;
      a_bad = new_a_bad;
      b_bad = new_b_bad;
      out = (source == 2'd1) ? b : a;
      out.generation = a.generation;
      out.serial = a.serial;
      out_source = source;
      out_settling = settling;
      return out;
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
  endclass

  // expected channel samples of one output instant
  class btm_expected_tick;
    int unsigned serial;
    longint unsigned index;
    model_sample_t sample[];
    bit filled[];
  endclass

  // transaction-level model of the chain as built (no resampler, combiner passes a alone)
  class btm_chain_model extends btm_record_checker;
    int unsigned channels;
    int unsigned modulators;
    int unsigned streams;
    int unsigned max_taps;
    int unsigned errors;
    int unsigned checked;
    int unsigned max_errors_shown;
    bit enabled;
    bit verbose;
    btm_final_bank bank[2];
    btm_model_config timeline[$];
    btm_model_config armed[$];
    int unsigned serials;

    // cycle of period 0 phase 0, and the capture settings
    longint p0_cycle;
    bit calibrated;
    int unsigned capture[2];

    // bits by stream and edge, rising cycle by group and edge
    bit edge_bit[][longint];
    longint edge_cycle[2][longint];
    longint next_word[2];
    longint start_word;
    bit running;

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
    int unsigned halfband_serial[];
    int unsigned h6_serial[];
    longint unsigned outputs[];
    btm_expected_tick expected[$];
    int unsigned record_serial;
    bit record_generation;
    bit have_record;

    function new(input int unsigned channels, input int unsigned modulators,
                 input int unsigned max_taps);
      this.channels = channels;
      this.modulators = modulators;
      this.streams = channels * modulators;
      this.max_taps = max_taps;
      errors = 0;
      checked = 0;
      max_errors_shown = 10;
      enabled = 1;
      foreach (bank[i]) bank[i] = new();
      sinc = new[streams];
      droop = new[streams];
      detector = new[streams];
      reset_rise = new[streams];
      reset_fall = new[streams];
      reset_level = new[streams];
      halfband = new[streams];
      grid = new[streams];
      halfband_serial = new[streams];
      h6_serial = new[streams];
      edge_bit = new[streams];
      final_channel = new[channels];
      outputs = new[channels];
      foreach (sinc[s]) begin
        sinc[s] = new();
        droop[s] = new();
        detector[s] = new();
        for (int k = 0; k < 6; k++) halfband[s][k] = new(k == 5);
      end
      pair = new[channels];
      foreach (final_channel[c]) begin
        final_channel[c] = new();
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
      timeline.push_back(idle);
      serials = 1;
      calibrated = 0;
      running = 0;
      have_record = 0;
      record_serial = 0;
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
      foreach (grid[s]) begin
        grid[s].delete();
      end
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

    function btm_model_config config_at(input longint cycle);
      for (int i = timeline.size() - 1; i >= 0; i--)
      if (timeline[i].cycle <= cycle) return timeline[i];
      return timeline[0];
    endfunction

    function btm_model_config config_of(input int unsigned serial);
      foreach (timeline[i]) if (timeline[i].serial == serial) return timeline[i];
      return timeline[timeline.size()-1];
    endfunction

    function longint period_of(input longint cycle);
      longint offset;
      offset = cycle - p0_cycle;
      return offset >= 0 ? offset / 400 : (offset - 399) / 400;
    endfunction

    // edge n of a group rises at p(n) plus the group's offset, so the nearest period numbers it
    function longint edge_of(input int group, input longint at_cycle);
      longint offset;
      offset = at_cycle - p0_cycle - (group == 1 ? longint'(config_at(at_cycle - 200).phase) : 0);
      return (offset + 200) >= 0 ? (offset + 200) / 400 : (offset + 200 - 399) / 400;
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

    // the slot that writes bit 0 of a word decides its generation
    function longint slot_of(input int group, input longint word);
      for (longint n = 16 * word; n < 16 * word + 16; n++)
      if (edge_cycle[group].exists(n)) return edge_cycle[group][n] + capture[group] + 3;
      return -1;
    endfunction

    function longint slot_of_last(input int group, input longint word);
      for (longint n = 16 * word + 15; n >= 16 * word; n--)
      if (edge_cycle[group].exists(n)) return edge_cycle[group][n] + capture[group] + 3;
      return -1;
    endfunction

    function void word_done(input int group, input longint word);
      btm_model_config setting;
      logic [15:0] bits;
      longint slot;
      bit last;
      slot = slot_of(group, word);
      if (slot < 0) return;
      setting = config_at(slot);
      update_run(setting, slot);
      if (running && word >= start_word) begin
        for (int c = 0; c < channels; c++) begin
          int unsigned s;
          s = c * modulators + group;
          last = edge_bit[s].exists(16 * word - 1) ? edge_bit[s][16*word-1] : 0;
          for (int j = 0; j < 16; j++) begin
            if (edge_bit[s].exists(16 * word + j)) last = edge_bit[s][16*word+j];
            bits[j] = last;
          end
          begin
            bit unstable, detected, request;
            longint arrival;
            unstable = detector[s].evaluate(bits, word_pulsed(s, word), limits, detected, request);
            if (detected) detections++;
            arrival = slot_of_last(group, word) + channels + 2 * s + HalfbandLatency;
            stream_word(s, bits, unstable, setting, arrival);
          end
        end
      end
      for (int c = 0; c < channels; c++) begin
        int unsigned s;
        s = c * modulators + group;
        for (longint n = 16 * word - 32; n < 16 * word - 16; n++) edge_bit[s].delete(n);
      end
      for (longint n = 16 * word - 32; n < 16 * word - 16; n++) edge_cycle[group].delete(n);
    endfunction

    // run rising clears the state and starts at the first word after the clearing sweep
    function void update_run(input btm_model_config setting, input longint slot);
      btm_model_config run_config;
      longint sweep_end;
      if (setting.run && !running) begin
        run_config = setting;
        for (int i = timeline.size() - 1; i > 0; i--) begin
          if (!timeline[i].run) break;
          run_config = timeline[i];
        end
        sweep_end = run_config.cycle + streams + 1;
        start_word = period_of(sweep_end) / 16 + 1;
        running = 1;
        foreach (sinc[s]) begin
          sinc[s].clear();
          droop[s].clear();
          detector[s].clear();
          for (int k = 0; k < 6; k++) halfband[s][k].clear();
          grid[s].delete();
          halfband_serial[s] = run_config.serial;
          h6_serial[s] = run_config.serial;
        end
        foreach (final_channel[c]) begin
          final_channel[c].clear();
          pair[c].clear();
          outputs[c] = 0;
        end
      end else if (!setting.run) begin
        running = 0;
      end
    endfunction

    // one stream through sinc, droop and the halfbands of the word's configuration. the halfband
    // engine drops jobs of an old generation that reach it after the toggle and clears the windows
    // of the new rate, and h6 clears a window whose stored generation differs from its input's.
    function void stream_word(input int unsigned s, input logic [15:0] bits, input bit unstable,
                              input btm_model_config setting, input longint arrival);
      model_sample_t sample, out;
      btm_model_config engine;
      sample = sinc[s].push(bits, unstable, setting.generation);
      sample.serial = setting.serial;
      sample.pair = '0;
      if (!droop[s].push(sample, out)) return;
      sample = out;
      engine = config_at(arrival);
      if (engine.serial != halfband_serial[s]) begin
        if (engine.cycle > arrival - HalfbandMargin)
          $display(
              "model: warning, stream %0d reaches the halfband %0d cycles after a toggle",
              s,
              arrival - engine.cycle
          );
        halfband_serial[s] = engine.serial;
        for (int k = 0; k <= engine.rate && k < 5; k++) halfband[s][k].clear();
      end
      if (sample.serial != halfband_serial[s]) return;
      for (int k = 0; k <= setting.rate; k++) begin
        if (!halfband[s][k].push(sample, out)) return;
        sample = out;
      end
      if (sample.serial != h6_serial[s]) begin
        halfband[s][5].clear();
        h6_serial[s] = sample.serial;
      end
      if (!halfband[s][5].push(sample, out)) return;
      grid[s].push_back(out);
      combine(s / modulators);
    endfunction

    // combiner, then the final filter with the bank of the sample's generation
    function void combine(input int unsigned c);
      model_sample_t in, out, a, b;
      bit [1:0] source;
      bit settling;
      btm_model_config setting;
      btm_expected_tick tick;
      for (int m = 0; m < modulators; m++) if (grid[c*modulators+m].size() == 0) return;
      a = grid[c*modulators].pop_front();
      if (modulators == 2) begin
        b = grid[c*modulators+1].pop_front();
        in = pair[c].combine(a, b, source, settling);
        in.pair = {settling, source};
      end else begin
        in = a;
        in.pair = '0;
      end
      setting = config_of(in.serial);
      if (!final_channel[c].push(
              in,
              setting.bank.coefficient,
              setting.bank.minimum_phase,
              setting.bank.length,
              max_taps,
              out
          ))
        return;
      tick = find_tick(out.serial, c);
      tick.sample[c] = out;
      tick.filled[c] = 1;
      if (verbose)
        $display(
            "model: configuration %0d output %0d channel %0d = %0d flags %0h pair %0h",
            tick.serial,
            tick.index,
            c,
            out.value,
            out.flags,
            out.pair
        );
    endfunction

    // outputs of each channel numbered within their configuration
    function btm_expected_tick find_tick(input int unsigned serial, input int unsigned c);
      btm_expected_tick tick;
      longint unsigned  index;
      index = 0;
      foreach (expected[i]) if (expected[i].serial == serial) index = expected[i].index + 1;
      foreach (expected[i])
      if (expected[i].serial == serial && !expected[i].filled[c]) return expected[i];
      tick = new();
      tick.serial = serial;
      tick.index = index;
      if (verbose && index == 0) $display("model: first output of configuration %0d", serial);
      tick.sample = new[channels];
      tick.filled = new[channels];
      expected.push_back(tick);
      return tick;
    endfunction

    function string mismatch(input string text);
      errors++;
      if (errors <= max_errors_shown) return text;
      return "";
    endfunction

    virtual function string check(input btm_record record);
      btm_model_config setting;
      longint unsigned index;
      if (!enabled) return "";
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
        foreach (timeline[i]) begin
          if (timeline[i].serial > record_serial && timeline[i].run &&
              timeline[i].generation == record.generation) begin
            record_serial = timeline[i].serial;
            break;
          end
        end
      end
      setting = config_of(record_serial);
      index = longint'(record.label - setting.label) *
          records_per_pulse(setting.period_ms, setting.rate) + record.index;
      while (expected.size() > 0 && (expected[0].serial < record_serial ||
             (expected[0].serial == record_serial && expected[0].index < index)))
      void'(expected.pop_front());
      if (expected.size() == 0 || expected[0].serial != record_serial || expected[0].index != index)
        return mismatch(
            $sformatf("model has no output %0d of configuration %0d", index, record_serial)
        );
      checked++;
      foreach (record.sample[c]) begin
        model_sample_t want;
        want = expected[0].sample[c];
        if (!expected[0].filled[c])
          return mismatch($sformatf("model has no channel %0d for output %0d", c, index));
        if (record.sample[c] != want.value)
          return mismatch(
              $sformatf("channel %0d sample %0d, model %0d", c, record.sample[c], want.value)
          );
        if (record.status[c] != {1'b0, want.pair, want.flags})
          return mismatch(
              $sformatf(
                  "channel %0d status %02h, model %02h",
                  c,
                  record.status[c],
                  {
                    1'b0, want.pair, want.flags
                  })
          );
      end
      return "";
    endfunction
  endclass

endpackage
