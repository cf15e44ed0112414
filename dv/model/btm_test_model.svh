  // word offsets in the test register window
  localparam int unsigned TestCtrlIndex = 0;
  localparam int unsigned TestAmplitudeIndex = 1;
  localparam int unsigned TestPeriodIndex = 2;
  localparam int unsigned TestFreqIndex = 3;
  localparam int unsigned TestStartIndex = 4;
  localparam int unsigned TestStatusIndex = 5;
  localparam int unsigned TestMaskIndex = 8;
  localparam int unsigned DacCtrlIndex = 16;
  localparam int unsigned CountSelectIndex = 20;
  localparam int unsigned CountClipIndex = 21;
  localparam int unsigned CountInstabilityIndex = 22;
  localparam int unsigned CountClearIndex = 23;
  localparam int unsigned CountStatusIndex = 24;

  localparam int unsigned TestModePulse = 0;
  localparam int unsigned TestModeStep = 1;
  localparam int unsigned TestModeSine = 2;

  // register values that take effect from a word on
  typedef struct {
    longint word;
    int unsigned index;
    bit [31:0] value;
  } test_write_t;

  // test unit seen from the chain: the injected word sequence, the test dac and the event counts
  class btm_test_model;
    int unsigned streams;
    test_write_t writes[$];
    longint table_value[257];
    longint table_slope[257];
    longint table_curve[257];

    // word sequence from the last origin, one step per word
    bit have_origin;
    longint origin;
    longint cursor;
    longint count;
    bit negative;
    bit [31:0] phase;
    longint value_of_word[longint];
    int unsigned injected[];

    // dac: restart periods with their enable, and the state of the period dac_period
    longint dac_restart[$];
    bit dac_restart_enable[$];
    bit dac_running;
    longint dac_period;
    bit [35:0] dac_acc;
    longint dac_v1;
    longint dac_v2;
    longint dac_input;
    bit dac_bit;

    // events as the unit must count them
    int unsigned clip_events[];
    int unsigned instability_base[];

    function new(input int unsigned streams);
      real step;
      this.streams = streams;
      step = 3.14159265358979323846 / 512.0;
      for (int i = 0; i < 257; i++)
      table_value[i] = longint'($floor($sin(step * i) * 67108864.0 + 0.5));
      for (int i = 0; i < 256; i++) begin
        table_slope[i] = table_value[i+1] - table_value[i];
        table_curve[i] = longint'($floor(
            step * step / 2.0 * $sin(step * (real'(i) + 0.5)) * 1073741824.0 + 0.5));
      end
      table_slope[256] = 0;
      table_curve[256] = 0;
      injected = new[streams];
      clip_events = new[streams];
      instability_base = new[streams];
      reset();
    endfunction

    function void reset();
      writes.delete();
      have_origin = 0;
      value_of_word.delete();
      dac_restart.delete();
      dac_restart_enable.delete();
      dac_running = 0;
      dac_period = -1;
      foreach (injected[s]) begin
        injected[s] = 0;
        clip_events[s] = 0;
        instability_base[s] = 0;
      end
    endfunction

    function longint sine(input bit [31:0] phase_in, input longint amplitude);
      bit [1:0] quadrant;
      longint x, index, fraction, linear, upper, curve, magnitude, result;
      quadrant = phase_in[31:30];
      x = longint'(phase_in[29:0]);
      if (quadrant[0]) x = (64'sd1 << 30) - x;
      index = x >> 22;
      fraction = x & 64'h3f_ffff;
      linear = ((fraction >> 11) * table_slope[index] +
                (((fraction & 64'h7ff) * table_slope[index]) >> 11)) >> 11;
      upper = fraction >> 10;
      curve = (table_curve[index] * (upper * (4096 - upper))) >> 28;
      magnitude = table_value[index] + linear + curve;
      result = ((amplitude * (magnitude >> 14)) + ((amplitude * (magnitude & 64'h3fff)) >> 14) + 2048)
          >> 12;
      return quadrant[1] ? -result : result;
    endfunction

    // a write that the unit takes in the sample cycle of word k and later ones
    function void write(input longint word, input int unsigned index, input bit [31:0] value);
      test_write_t entry;
      entry.word  = word;
      entry.index = index;
      entry.value = value;
      writes.push_back(entry);
      if (index == TestCtrlIndex) begin
        have_origin = 1;
        origin = word;
        cursor = word - 1;
        foreach (value_of_word[k]) if (k >= word) value_of_word.delete(k);
      end
      // the dac restarts at the word boundary that follows the sample cycle
      if (index == DacCtrlIndex) begin
        dac_restart.push_back(16 * (word + 1));
        dac_restart_enable.push_back(value[0]);
      end
    endfunction

    function bit [31:0] register_at(input longint word, input int unsigned index);
      bit [31:0] value;
      case (index)
        TestPeriodIndex: value = 32'd64;
        TestFreqIndex: value = 32'h0400_0000;
        default: value = '0;
      endcase
      foreach (writes[i]) if (writes[i].index == index && writes[i].word <= word) value = writes[i].value;
      return value;
    endfunction

    function bit enabled_at(input longint word);
      return (register_at(word, TestCtrlIndex) & 32'h10) != 0;
    endfunction

    function bit masked(input longint word, input int unsigned s);
      bit [31:0] mask;
      mask = register_at(word, TestMaskIndex + s / 32);
      return mask[s%32];
    endfunction

    // the value of word k, with the state advanced one word at a time from the origin
    function longint word_value(input longint word);
      longint period, amplitude;
      bit [31:0] ctrl;
      if (value_of_word.exists(word)) return value_of_word[word];
      while (cursor < word) begin
        cursor++;
        period = longint'(register_at(cursor, TestPeriodIndex) & 32'hff_ffff);
        if (cursor == origin) begin
          count = 0;
          negative = 0;
          phase = '0;
        end else begin
          count = (count + 1 < period) ? count + 1 : 0;
          if (count == 0) negative = !negative;
          phase = phase + register_at(cursor, TestFreqIndex);
        end
        amplitude = longint'(register_at(cursor, TestAmplitudeIndex) & 32'h7f_ffff);
        ctrl = register_at(cursor, TestCtrlIndex);
        case (ctrl[1:0])
          TestModePulse: value_of_word[cursor] = (count == 0) ? amplitude : 0;
          TestModeStep: value_of_word[cursor] = negative ? -amplitude : amplitude;
          default: value_of_word[cursor] = sine(phase, amplitude);
        endcase
      end
      foreach (value_of_word[k]) if (k < word - 64) value_of_word.delete(k);
      return value_of_word[word];
    endfunction

    // the sinc output of stream s for word k, replaced while the stream is selected
    function void inject(input int unsigned s, input longint word, inout model_sample_t sample);
      if (!have_origin || word < origin || !enabled_at(word) || !masked(word, s)) return;
      sample.value = word_value(word);
      sample.flags[FlagTestBit] = 1;
      sample.flags[FlagClipBit] = 0;
      injected[s]++;
    endfunction

    function longint amplitude_at(input longint period);
      return longint'(register_at(period / 16, TestAmplitudeIndex) & 32'h7f_ffff);
    endfunction

    // a restart takes ENABLE and clears the accumulator and both integrators
    function void dac_begin();
      dac_period = dac_restart.pop_front();
      dac_running = dac_restart_enable.pop_front();
      dac_acc = '0;
      dac_v1 = 0;
      dac_v2 = 0;
      dac_bit = 1;
      dac_input = sine(dac_acc[35:4], amplitude_at(dac_period));
    endfunction

    function void dac_step();
      longint feedback, limit1, limit2;
      limit1 = (64'sd1 << 27) - 1;
      limit2 = (64'sd1 << 31) - 1;
      feedback = dac_bit ? 64'sd8388608 : -64'sd8388608;
      dac_v1 = dac_v1 + dac_input - feedback;
      if (dac_v1 > limit1) dac_v1 = limit1;
      if (dac_v1 < -limit1) dac_v1 = -limit1;
      dac_v2 = dac_v2 + dac_v1 - feedback;
      if (dac_v2 > limit2) dac_v2 = limit2;
      if (dac_v2 < -limit2) dac_v2 = -limit2;
      dac_acc = dac_acc + 36'(register_at(dac_period / 16, TestFreqIndex));
      dac_period++;
      dac_input = sine(dac_acc[35:4], amplitude_at(dac_period));
      dac_bit = dac_v2 >= 0;
    endfunction

    // the bit that test_dac_o holds in period p, asked for in increasing p
    function bit dac_output(input longint period);
      if (dac_period < 0) begin
        if (dac_restart.size() == 0 || dac_restart[0] > period) return 0;
        dac_begin();
      end
      while (dac_period < period) begin
        if (dac_restart.size() > 0 && dac_restart[0] == dac_period + 1) dac_begin();
        else if (dac_running) dac_step();
        else dac_period++;
      end
      return dac_running ? dac_bit : 0;
    endfunction

    // an h6 output of stream s, counted when it carries the clip flag
    function void h6_output(input int unsigned s, input model_sample_t out);
      if (out.flags[FlagClipBit] && clip_events[s] < 65535) clip_events[s]++;
    endfunction
  endclass
