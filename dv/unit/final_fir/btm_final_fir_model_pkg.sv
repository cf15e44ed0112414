package btm_final_fir_model_pkg;
  import btm_pkg::*;

  localparam int HistoryLimit = 256;

  class final_fir_model;
    int unsigned       channels;
    int unsigned       max_taps;

    int                coef       [          2] [HistoryLimit];
    fir_mode_e         mode       [          2];
    int unsigned       length     [          2];

    // newest sample at index 0
    int                samples    [MaxChannels] [           $];
    bit          [3:0] flags      [MaxChannels] [           $];
    longint            count      [MaxChannels];

    int unsigned       wide_pairs;
    int unsigned       clipped;
    int unsigned       outputs;

    function new(int unsigned channels, int unsigned max_taps);
      this.channels = channels;
      this.max_taps = max_taps;
      wide_pairs = 0;
      clipped = 0;
      outputs = 0;
      for (int b = 0; b < 2; b++) begin
        mode[b]   = ModeLinear;
        length[b] = MinTaps;
        for (int k = 0; k < HistoryLimit; k++) coef[b][k] = 0;
      end
      clear();
    endfunction

    function void clear();
      for (int c = 0; c < MaxChannels; c++) begin
        samples[c].delete();
        flags[c].delete();
        count[c] = 0;
      end
    endfunction

    // the length rule of the bank settings
    function int unsigned effective_length(int unsigned raw);
      int unsigned even;
      even = raw & ~32'd1;
      if (even < MinTaps) return MinTaps;
      if (even > max_taps) return max_taps;
      return even;
    endfunction

    function void set_bank(int b, fir_mode_e bank_mode, int unsigned raw_length);
      mode[b]   = bank_mode;
      length[b] = effective_length(raw_length);
    endfunction

    function void set_coef(int b, int unsigned addr, int value);
      coef[b][addr] = value;
    endfunction

    function longint sample_at(int c, int unsigned age);
      if (age < samples[c].size()) return longint'(samples[c][age]);
      return 0;
    endfunction

    function bit [3:0] flags_at(int c, int unsigned age);
      if (age < flags[c].size()) return flags[c][age];
      return 4'b0;
    endfunction

    // one input; returns 1 with the expected output on every second input of a channel
    function bit push(input channel_sample_t in, input int b, output channel_sample_t out);
      int c;
      int unsigned len;
      longint acc;
      longint pair;
      longint y;
      bit [3:0] window_flags;
      bit clip;

      c = int'(in.channel);
      samples[c].push_front(int'(in.sample));
      flags[c].push_front(in.flags);
      if (samples[c].size() > HistoryLimit) begin
        void'(samples[c].pop_back());
        void'(flags[c].pop_back());
      end
      count[c]++;
      if (count[c] % 2 == 1) return 0;

      len = length[b];
      acc = 0;
      if (mode[b] == ModeLinear) begin
        for (int unsigned k = 0; k < len / 2; k++) begin
          pair = sample_at(c, k) + sample_at(c, len - 1 - k);
          if (pair > 64'sd8388607 || pair < -64'sd8388608) wide_pairs++;
          acc += longint'(coef[b][k]) * pair;
        end
      end else begin
        for (int unsigned k = 0; k < len; k++) acc += longint'(coef[b][k]) * sample_at(c, k);
      end

      window_flags = 4'b0;
      for (int unsigned a = 0; a < len; a++) window_flags |= flags_at(c, a);

      y = (acc + 64'sd4194304) >>> 23;
      clip = 1'b0;
      if (y > 64'sd8388607) begin
        y = 64'sd8388607;
        clip = 1'b1;
      end else if (y < -64'sd8388608) begin
        y = -64'sd8388608;
        clip = 1'b1;
      end
      if (clip) clipped++;
      outputs++;

      out = in;
      out.sample = sample_t'(y);
      out.flags = sample_flags_t'(window_flags);
      out.flags.clip = out.flags.clip | clip;
      return 1;
    endfunction
  endclass

endpackage
