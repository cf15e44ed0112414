package btm_framer_model_pkg;

  import btm_pkg::*;

  typedef logic [63:0] beat_t;

  typedef struct {
    beat_t beats[$];
    int    label;
    int    index;
    bit    generation;
  } record_t;

  // record tagging and layout as the interface document defines them
  class framer_model;
    int channels;
    bit first;
    bit last_generation;
    bit settle;
    int gap_count;

    // header of the record in progress
    bit cur_generation;
    int cur_rate;
    int cur_label;
    int cur_index;
    bit cur_epoch;
    bit cur_settle_open;
    int span;
    bit cur_span_pending;
    tick_tag_t cur_tag;
    channel_sample_t samples[$];

    function new(input int channels_i);
      channels = channels_i;
      reset();
    endfunction

    function void reset();
      first = 1;
      last_generation = 0;
      settle = 0;
      span = 0;
      gap_count = 0;
      samples.delete();
    endfunction

    function int beats();
      return 2 + (channels + 7) / 8 + (channels + 1) / 2;
    endfunction

    // first sample of a record, whether it is kept or dropped
    function void start(input channel_sample_t s, input cfg_t gen_cfg[2], input int grid_span[2]);
      bit new_generation;
      new_generation  = first || (s.generation != last_generation);
      cur_settle_open = new_generation || settle;
      if (new_generation) span = grid_span[s.generation];
      cur_span_pending = (span != 0);
      if (span != 0) span--;
      first = 0;
      last_generation = s.generation;
      cur_generation = s.generation;
      cur_rate = int'(gen_cfg[s.generation].rate);
      cur_label = int'(s.tag.label);
      cur_index = int'(s.tag.index);
      cur_epoch = s.tag.epoch;
      cur_tag = s.tag;
      samples.delete();
    endfunction

    function bit record_invalid();
      bit invalid;
      invalid = 0;
      foreach (samples[c]) invalid |= samples[c].flags.invalid;
      return invalid;
    endfunction

    // a dropped record ends the settling of its generation like a kept one
    function void end_dropped();
      settle = cur_settle_open && (record_invalid() || cur_span_pending);
      samples.delete();
    endfunction

    function void dropped();
      if (gap_count < 65535) gap_count++;
    endfunction

    function void add(input channel_sample_t s);
      samples.push_back(s);
    endfunction

    function void stop();
      first = 1;
      samples.delete();
    endfunction

    // the record once its last sample is in, and the gap count restarts
    function record_t finish();
      record_t rec;
      logic [7:0] flags;
      bit invalid;
      int status_beats;
      status_beats = (channels + 7) / 8;
      invalid = record_invalid();
      settle = cur_settle_open && (invalid || cur_span_pending);
      flags = '0;
      flags[0] = (gap_count != 0);
      flags[1] = settle;
      flags[2] = cur_epoch;
      flags[3] = cur_tag.locked;
      flags[4] = cur_tag.holdover;
      flags[5] = cur_tag.slewing;
      flags[6] = cur_tag.step;
      flags[7] = invalid;
      rec.beats.push_back(
          {8'h01, 8'(channels), 3'(cur_rate), cur_generation, 12'h000, 16'(gap_count), 8'h00, flags
          });
      rec.beats.push_back({32'(cur_label), 32'(cur_index)});
      for (int b = 0; b < status_beats; b++) begin
        beat_t beat;
        beat = '0;
        for (int k = 0; k < 8; k++) begin
          int c;
          c = b * 8 + k;
          if (c < channels) beat[8*k+:8] = {1'b0, samples[c].pair, samples[c].flags};
        end
        rec.beats.push_back(beat);
      end
      for (int b = 0; b < (channels + 1) / 2; b++) begin
        beat_t beat;
        beat = '0;
        for (int k = 0; k < 2; k++) begin
          int c;
          c = b * 2 + k;
          if (c < channels) beat[32*k+:32] = 32'(signed'(samples[c].sample));
        end
        rec.beats.push_back(beat);
      end
      rec.label = cur_label;
      rec.index = cur_index;
      rec.generation = cur_generation;
      gap_count = 0;
      return rec;
    endfunction

  endclass

endpackage
