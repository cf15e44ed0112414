package btm_pair_model_pkg;

  import btm_pkg::*;

  localparam int SmoothShift = 4;

  typedef struct {
    int     source;
    bit     settling;
    bit     from_b;
    bit     hold;
    bit     a_bad;
    bit     b_bad;
    longint weight;
    longint smooth;
    int     count;
  } channel_model_t;

  // per channel combiner written from the unit document
  class pair_model;
    int             channels;
    int             modulators;
    channel_model_t state            [];
    int             crossfade_length;
    longint         limit;
    int             disagree_time;
    int             fallbacks;

    function new(input int channels_i, input int modulators_i);
      channels = channels_i;
      modulators = modulators_i;
      state = new[channels];
      crossfade_length = 64;
      limit = 24'h08_0000;
      disagree_time = 256;
      fallbacks = 0;
      restart_all();
    endfunction

    function void restart_all();
      foreach (state[c]) begin
        state[c].source = 0;
        state[c].settling = 1;
        state[c].from_b = 0;
        state[c].hold = 0;
        state[c].a_bad = 0;
        state[c].b_bad = 0;
        state[c].weight = 0;
        state[c].smooth = 0;
        state[c].count = 0;
      end
    endfunction

    // ceil(2^32 / L), with L = 0 taken as 1
    function longint step();
      longint length;
      length = (crossfade_length == 0) ? 1 : crossfade_length;
      return ((64'd1 << 32) + length - 1) / length;
    endfunction

    static function longint round_shift16(input longint value);
      return (value + 32768) >>> 16;
    endfunction

    function channel_sample_t combine(input int c, input grid_sample_t a, input grid_sample_t b,
                                      input bit converged, input int health_a, input int health_b);
      channel_sample_t out;
      channel_model_t  st;
      bit a_bad, b_bad, restart, enter, above, fire;
      int base_source, next_source;
      longint sa, sb, avg, diff, smooth, weight, x, d, y;
      int count;

      st = state[c];
      out = '0;
      out.channel = ChannelW'(c);
      out.generation = a.generation;
      out.tag = a.tag;

      if (modulators == 1) begin
        out.sample = a.sample;
        out.flags = a.flags;
        out.pair.source = SourceA;
        out.pair.pair_settling = 1'b0;
        return out;
      end

      sa = longint'(a.sample);
      sb = longint'(b.sample);
      a_bad = a.flags.unstable;
      b_bad = b.flags.unstable;
      restart = (st.a_bad && !a_bad) || (st.b_bad && !b_bad);
      base_source = restart ? 0 : st.source;
      if (restart) begin
        st.settling = 1;
        st.hold = 0;
        st.weight = 0;
        st.smooth = 0;
        st.count = 0;
      end
      if (st.hold && !converged) st.hold = 0;

      avg = (sa + sb + 1) >>> 1;
      diff = (sa > sb) ? sa - sb : sb - sa;

      // disagreement, evaluated only while averaging
      smooth = (base_source == 2) ? st.smooth : 0;
      count = (base_source == 2) ? st.count : 0;
      smooth = smooth - (smooth >>> SmoothShift) + diff;
      above = (smooth >>> SmoothShift) > limit;
      count = above ? ((count == 65535) ? count : count + 1) : 0;
      fire = (base_source == 2) && !a_bad && !b_bad && above && (count >= disagree_time);

      enter = 0;
      weight = (base_source == 3) ? st.weight : 0;
      if (a_bad && b_bad) begin
        next_source = (base_source == 1) ? 1 : 0;
      end else if (a_bad) begin
        next_source = 1;
      end else if (b_bad) begin
        next_source = 0;
      end else begin
        case (base_source)
          0, 1: begin
            if (converged && !st.hold && !restart) begin
              enter = 1;
              st.from_b = (base_source == 1);
              weight = step();
              next_source = (weight >= (64'd1 << 32)) ? 2 : 3;
            end else begin
              next_source = base_source;
            end
          end
          3: begin
            weight = weight + step();
            next_source = (weight >= (64'd1 << 32)) ? 2 : 3;
          end
          default: begin
            if (fire) begin
              next_source = (health_a <= health_b) ? 0 : 1;
              st.hold = 1;
              fallbacks++;
            end else begin
              next_source = 2;
            end
          end
        endcase
      end
      if (enter) st.settling = 0;

      case (next_source)
        0: begin
          y = sa;
          out.flags = a.flags;
        end
        1: begin
          y = sb;
          out.flags = b.flags;
        end
        2: begin
          y = avg;
          out.flags = a.flags | b.flags;
        end
        default: begin
          x = st.from_b ? sb : sa;
          d = avg - x;
          y = x + round_shift16(d * ((weight >> 16) & 16'hffff));
          out.flags = a.flags | b.flags;
        end
      endcase

      out.sample = sample_t'(y);
      out.pair.source = pair_source_e'(next_source);
      out.pair.pair_settling = st.settling;

      st.source = next_source;
      st.a_bad = a_bad;
      st.b_bad = b_bad;
      st.weight = (next_source == 3) ? weight : 0;
      st.smooth = (next_source == 2) ? smooth : 0;
      st.count = (next_source == 2) ? count : 0;
      state[c] = st;
      return out;
    endfunction

  endclass

endpackage
