module tb_btm_modif;
  import btm_pkg::*;

  parameter int unsigned NumChannels = 3;
  parameter int unsigned NumModulators = 2;
  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam int unsigned Groups = NumModulators;
  localparam int unsigned LogDepth = 4096;
  localparam int unsigned Period = CyclesPerPeriod;
  localparam int unsigned CyclesPerWord = 16 * CyclesPerPeriod;

  // the modulator model changes its output this long after the edge that raises its clock
  localparam realtime Tco = 1.5ns;
  localparam realtime HalfClock = 1.2207ns;

  // ready-low bound per round, as stated in the unit document
  localparam int unsigned StallBound = (NumModulators == 2) ? 5100 - 2 * NumStreams :
                                                              6300 - 2 * NumStreams;

  // clock, cycle count and time base
  logic clk = 1'b0;
  always #(HalfClock) clk = ~clk;

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  int unsigned period_base = 32'h0000_1000;

  function automatic int unsigned phase_of(longint c);
    return int'(c % Period);
  endfunction

  function automatic int unsigned period_of(longint c);
    return period_base + int'(c / Period);
  endfunction

  // dut
  logic                           rst_n = 1'b1;
  logic         [     PhaseW-1:0] mod_phase;
  logic         [           31:0] mod_period;
  cfg_t                           cfg;
  capture_cfg_t                   capture_cfg;
  inst_cfg_t                      inst_cfg;
  logic                           pulse_valid = 1'b0;
  logic         [            7:0] pulse_stream = '0;
  logic                           mod_clk_a;
  logic                           mod_clk_b;
  logic         [ NumStreams-1:0] mod_rst;
  logic         [NumChannels-1:0] data_a = '0;
  logic         [NumChannels-1:0] data_b = '0;
  logic                           word_valid;
  mod_word_t                      word;
  logic                           word_ready = 1'b0;
  logic                           instability;
  logic         [            7:0] instability_stream;
  logic         [            7:0] health_stream = '0;
  logic         [            3:0] health;
  logic                           overrun;
  logic         [           31:0] gen_start_period   [2];

  assign mod_phase  = PhaseW'(phase_of(cyc));
  assign mod_period = period_of(cyc);

  btm_modif #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) dut (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .mod_phase_i         (mod_phase),
      .mod_period_i        (mod_period),
      .cfg_i               (cfg),
      .capture_cfg_i       (capture_cfg),
      .inst_cfg_i          (inst_cfg),
      .reset_pulse_valid_i (pulse_valid),
      .reset_pulse_stream_i(pulse_stream),
      .mod_clk_a_o         (mod_clk_a),
      .mod_clk_b_o         (mod_clk_b),
      .mod_rst_o           (mod_rst),
      .mod_data_a_i        (data_a),
      .mod_data_b_i        (data_b),
      .word_valid_o        (word_valid),
      .word_o              (word),
      .word_ready_i        (word_ready),
      .instability_o       (instability),
      .instability_stream_o(instability_stream),
      .health_stream_i     (health_stream),
      .health_o            (health),
      .gen_start_period_o  (gen_start_period),
      .overrun_o           (overrun)
  );

  // results
  int errors = 0;
  bit debug = 1'b0;
  string test_name;
  int unsigned seed = 1;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, message);
  endfunction

  // test random numbers, independent of the design
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + (rand32() % (high - low + 1));
  endfunction

  // modulator model
  typedef enum int {
    SegConst,
    SegDensity
  } seg_kind_e;

  typedef struct {
    int unsigned first;
    int unsigned length;
    seg_kind_e   kind;
    int unsigned value;
  } segment_t;

  segment_t segments[NumStreams][$];
  bit unstable_active[NumStreams];
  bit unstable_value[NumStreams];
  bit unstable_recovers[NumStreams];

  bit log_bit[NumStreams][LogDepth];
  int unsigned log_label[NumStreams][LogDepth];
  bit log_valid[NumStreams][LogDepth];
  longint rise_cycle[2][LogDepth];
  int unsigned rise_label[2][LogDepth];
  int unsigned last_rise_label[2];
  longint last_rise_cycle[2];
  bit group_started[2];
  int skips = 0;
  int skips_at_last_bit = 0;
  int skips_at_first_bit = 0;

  function automatic bit hash_bit(int unsigned s, int unsigned n);
    int unsigned x;
    x = (n * 32'h9e37_79b1) ^ (s * 32'h85eb_ca6b) ^ (seed * 32'hc2b2_ae35);
    x ^= x >> 15;
    x *= 32'h2c1b_3c6d;
    x ^= x >> 12;
    x *= 32'h297a_2d39;
    x ^= x >> 15;
    return x[17];
  endfunction

  function automatic bit model_bit(int unsigned s, int unsigned n);
    if (unstable_active[s]) return unstable_value[s];
    foreach (segments[s][i]) begin
      int unsigned j;
      j = n - segments[s][i].first;
      if (j < segments[s][i].length) begin
        if (segments[s][i].kind == SegConst) return segments[s][i].value[0];
        // evenly spread ones, value per 128 bits
        return ((((j % 128) + 1) * segments[s][i].value) / 128) !=
            (((j % 128) * segments[s][i].value) / 128);
      end
    end
    return hash_bit(s, n);
  endfunction

  task automatic launch(input int unsigned g, input int unsigned n, input longint c);
    logic [NumChannels-1:0] bits;
    if (group_started[g]) begin
      if (n - last_rise_label[g] == 2) begin
        skips++;
        if (((n - 1) % 16) == 15) skips_at_last_bit++;
        if (((n - 1) % 16) == 0) skips_at_first_bit++;
      end
    end
    group_started[g] = 1'b1;
    last_rise_label[g] = n;
    last_rise_cycle[g] = c;
    rise_cycle[g][n%LogDepth] = c;
    rise_label[g][n%LogDepth] = n;
    for (int ch = 0; ch < NumChannels; ch++) begin
      int unsigned s;
      s = ch * NumModulators + g;
      if (unstable_active[s] && unstable_recovers[s] && mod_rst[s]) unstable_active[s] = 1'b0;
      bits[ch] = model_bit(s, n);
      log_bit[s][n%LogDepth] = bits[ch];
      log_label[s][n%LogDepth] = n;
      log_valid[s][n%LogDepth] = 1'b1;
    end
    if (g == 0) data_a <= #(Tco - HalfClock) bits;
    else data_b <= #(Tco - HalfClock) bits;
  endtask

  // edges are seen at the falling clk edge of their first high cycle
  logic prev_clk_a = 1'b0;
  logic prev_clk_b = 1'b0;

  always @(negedge clk) begin
    if (mod_clk_a && !prev_clk_a) begin
      if (phase_of(cyc) != 0) fail("A rose away from phase 0");
      launch(0, period_of(cyc), cyc);
    end
    if ((NumModulators == 2) && mod_clk_b && !prev_clk_b) begin
      if (phase_of(cyc) != cfg_offset_used) fail("B rose away from its offset");
      launch(1, period_of(cyc), cyc);
    end
    prev_clk_a = mod_clk_a;
    prev_clk_b = mod_clk_b;
  end

  // offset as sampled by group B: in its last high cycle and in the first cycle after reset
  int unsigned cfg_offset_used = 200;
  int b_count = 0;
  bit b_level = 1'b0;
  bit b_fresh = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_count = 0;
      b_level = 1'b0;
      b_fresh = 1'b1;
    end else begin
      if (b_fresh) b_count = 0;
      else if (mod_clk_b != b_level) b_count = 1;
      else if (b_count < 200) b_count++;
      b_fresh = 1'b0;
      b_level = mod_clk_b;
      if ((b_level && (b_count == 200)) || (!b_level && (b_count == 0))) begin
        cfg_offset_used = (cfg.phase_offset > 399) ? 399 : cfg.phase_offset;
      end
    end
  end

  // expected bit of an edge number, where a skipped edge repeats the bit before it
  function automatic bit bit_at(int unsigned s, int unsigned n);
    for (int back = 0; back < 4; back++) begin
      int unsigned m;
      m = n - back;
      if (log_valid[s][m%LogDepth] && (log_label[s][m%LogDepth] == m))
        return log_bit[s][m%LogDepth];
    end
    fail($sformatf("no launched bit near edge %0d of stream %0d", n, s));
    return 1'b0;
  endfunction

  function automatic logic [15:0] expected_bits(int unsigned s, int unsigned k);
    logic [15:0] w;
    for (int j = 0; j < 16; j++) w[j] = bit_at(s, 16 * k + j);
    return w;
  endfunction

  // configuration history
  longint gen_cycle[$];
  bit gen_value[$];
  int unsigned capture_used[2];

  function automatic bit generation_at(longint c);
    bit v;
    v = 1'b0;
    foreach (gen_cycle[i]) if (gen_cycle[i] <= c) v = gen_value[i];
    return v;
  endfunction

  function automatic bit expected_generation(int unsigned g, int unsigned k);
    int unsigned n;
    n = 16 * k;
    if (!((rise_label[g][n%LogDepth] == n))) n = n + 1;
    if (rise_label[g][n%LogDepth] != n) begin
      fail($sformatf("no edge for bit 0 of word %0d group %0d", k, g));
      return 1'b0;
    end
    return generation_at(rise_cycle[g][n%LogDepth] + capture_used[g] + 3);
  endfunction

  // run control model: address sweep after reset and at every start
  typedef enum int {
    DutClear,
    DutIdle,
    DutRun
  } dut_state_e;

  dut_state_e dut_state = DutClear;
  int unsigned clear_index = 0;
  int unsigned start_word = 0;
  bit clock_a_seen = 1'b0;
  bit clock_b_seen = 1'b0;
  bit marking = 1'b0;
  bit marking_period = 1'b0;
  int unsigned exp_word = 0;
  int unsigned exp_stream = 0;
  bit expecting = 1'b0;
  int rounds_done = 0;
  bit round_generation_seen = 1'b0;
  bit round_generation = 1'b0;
  int generation_starts = 0;
  int skips_ahead = 0;
  int start_residue = -1;
  int words_checked = 0;
  int runs_started = 0;

  // detector model
  typedef struct {
    int          mode;    // 0 normal, 1 reset, 2 blanking
    bit          seen;
    int unsigned left;
    bit          last;
    int unsigned run;
    int unsigned ones;
    int unsigned words;
    int unsigned health;
  } detect_t;

  detect_t det[NumStreams];
  int unsigned strobe_queue[$];
  int cover_run_detect = 0;
  int cover_run_at_limit = 0;
  int cover_low_detect = 0;
  int cover_low_at_limit = 0;
  int cover_high_detect = 0;
  int cover_high_at_limit = 0;
  int cover_pulsed_words = 0;
  int cover_blank_words = 0;
  int cover_decay = 0;
  int cover_reset_wait_timeout = 0;
  int cover_auto_pulses = 0;
  int cover_host_pulses = 0;
  int cover_generation_words[2];

  task automatic clear_model();
    foreach (det[s])
      det[s] = '{mode: 0, seen: 0, left: 0, last: 0, run: 0, ones: 0, words: 0, health: 0};
  endtask

  // marks of pulse visits per period
  bit mark_bit[NumStreams][LogDepth];
  int unsigned mark_label[NumStreams][LogDepth];

  function automatic bit pulsed_word(int unsigned s, int unsigned k);
    bit p;
    p = 1'b0;
    for (int j = 0; j < 16; j++) begin
      int unsigned n;
      n = 16 * k + j;
      if ((mark_label[s][n%LogDepth] == n) && mark_bit[s][n%LogDepth]) p = 1'b1;
    end
    return p;
  endfunction

  task automatic model_word(input int unsigned s, input int unsigned k, input logic [15:0] bits,
                            output bit flag, output bit detect);
    detect_t d;
    int mode;
    int unsigned left;
    bit pulsed;
    d = det[s];
    pulsed = pulsed_word(s, k);
    flag = 1'b1;
    detect = 1'b0;
    mode = d.mode;
    left = d.left;
    if ((mode == 1) && !pulsed && (d.seen || (d.left == 0))) begin
      if (!d.seen) cover_reset_wait_timeout++;
      mode = 2;
      left = inst_cfg.blanking;
    end
    if ((mode == 2) && (left == 0)) mode = 0;
    if (pulsed) begin
      if (debug) $display("cycle %0d: stream %0d word %0d pulsed, mode %0d", cyc, s, k, mode);
      cover_pulsed_words++;
      d = '{
          mode: 1,
          seen: 1,
          left: 0,
          last: 0,
          run: 0,
          ones: 0,
          words: 0,
          health: d.health
      };
    end else if (mode == 1) begin
      d = '{
          mode: 1,
          seen: 0,
          left: d.left - 1,
          last: 0,
          run: 0,
          ones: 0,
          words: 0,
          health: d.health
      };
    end else if (mode == 2) begin
      cover_blank_words++;
      d = '{
          mode: 2,
          seen: 0,
          left: left - 1,
          last: 0,
          run: 0,
          ones: 0,
          words: 0,
          health: d.health
      };
    end else begin
      // bit by bit run lengths, then the density window
      int unsigned run;
      int unsigned longest;
      bit last;
      int unsigned ones;
      int unsigned words;
      bit window_end;
      bit run_over;
      bit low;
      bit high;
      run = d.run;
      last = d.last;
      longest = 0;
      for (int j = 0; j < 16; j++) begin
        if ((run != 0) && (bits[j] == last)) run = (run == 65535) ? run : run + 1;
        else run = 1;
        last = bits[j];
        if (run > longest) longest = run;
      end
      ones = d.ones + $countones(bits);
      if (ones > 4095) ones = 4095;
      words = (d.words + 1) % 256;
      window_end = (inst_cfg.density_window != 0) && (words >= inst_cfg.density_window);
      run_over = (inst_cfg.run_limit != 0) && (longest > inst_cfg.run_limit);
      low = window_end && (ones < inst_cfg.density_low);
      high = window_end && (ones > inst_cfg.density_high);
      if (debug && window_end) $display("window end stream %0d word %0d ones %0d", s, k, ones);
      if ((inst_cfg.run_limit != 0) && (longest == inst_cfg.run_limit)) cover_run_at_limit++;
      if (window_end && (ones == inst_cfg.density_low)) cover_low_at_limit++;
      if (window_end && (ones == inst_cfg.density_high)) cover_high_at_limit++;
      if (run_over) cover_run_detect++;
      if (low) cover_low_detect++;
      if (high) cover_high_detect++;
      if (run_over || low || high) begin
        detect   = 1'b1;
        d.health = (d.health > 11) ? 15 : d.health + 4;
        if (inst_cfg.auto_reset && (inst_cfg.reset_width != 0)) begin
          d = '{
              mode: 1,
              seen: 0,
              left: 2,
              last: 0,
              run: 0,
              ones: 0,
              words: 0,
              health: d.health
          };
        end else begin
          d = '{
              mode: 2,
              seen: 0,
              left: inst_cfg.blanking,
              last: 0,
              run: 0,
              ones: 0,
              words: 0,
              health: d.health
          };
        end
      end else begin
        flag = 1'b0;
        if (window_end || (inst_cfg.density_window == 0)) begin
          ones  = 0;
          words = 0;
        end
        d = '{
            mode: 0,
            seen: 0,
            left: 0,
            last: last,
            run: run,
            ones: ones,
            words: words,
            health: d.health
        };
      end
    end
    if (!detect && ((k % 256) == 0) && (d.health != 0)) begin
      d.health--;
      cover_decay++;
    end
    det[s] = d;
  endtask

  // pulse model: stream s is visited in phases s + 2 (request sampled) to s + 4 (update)
  bit pending[NumStreams];
  bit visit_pending[NumStreams];
  bit visit_active[NumStreams];
  bit visit_new[NumStreams];
  int unsigned pulse_count[NumStreams];
  logic [NumStreams-1:0] rst_model = '0;
  bit visits_enabled = 1'b0;

  // health reads
  int quiet_cycles = 0;
  bit health_check_armed = 1'b0;
  int unsigned health_check_stream = 0;
  int unsigned health_check_value = 0;
  int health_checks = 0;

  // overrun
  int overruns = 0;
  bit expect_overrun = 1'b0;
  bit stop_checking = 1'b0;

  always @(posedge clk) begin
    longint c;
    int unsigned phase;
    int unsigned period;
    c = cyc;
    phase = phase_of(c);
    period = period_of(c);

    if (!rst_n) begin
      dut_state = DutClear;
      clear_index = 0;
      clock_a_seen = 1'b0;
      clock_b_seen = 1'b0;
      marking = 1'b0;
      expecting = 1'b0;
      strobe_queue.delete();
      foreach (pending[s]) pending[s] = 1'b0;
      rst_model = '0;
      visits_enabled = 1'b0;
      clear_model();
      group_started[0] = 1'b0;
      group_started[1] = 1'b0;
      quiet_cycles = 0;
      health_check_armed = 1'b0;
      if (mod_clk_a || mod_clk_b || (mod_rst != '0) || word_valid || instability || overrun ||
          (health != '0)) begin
        fail("outputs not idle in reset");
      end
    end else begin
      // modulator resets
      if (mod_rst !== rst_model) begin
        fail($sformatf("mod_rst %h expected %h", mod_rst, rst_model));
      end
      if (phase == 0) visits_enabled = 1'b1;
      if (visits_enabled && (phase >= 4) && (phase < NumStreams + 4)) begin
        int unsigned s;
        s = phase - 4;
        if (marking_period) begin
          mark_label[s][period%LogDepth] = period;
          mark_bit[s][period%LogDepth]   = visit_active[s] || visit_new[s];
        end
        rst_model[s] = visit_new[s];
      end
      // the width is taken one cycle before the update
      if (visits_enabled && (phase >= 3) && (phase < NumStreams + 3)) begin
        int unsigned s;
        s = phase - 3;
        if (visit_pending[s]) begin
          pulse_count[s] = inst_cfg.reset_width;
          visit_new[s]   = (inst_cfg.reset_width != 0);
        end else if (visit_active[s]) begin
          pulse_count[s]--;
          visit_new[s] = (pulse_count[s] != 0);
        end else begin
          visit_new[s] = 1'b0;
        end
      end
      if (visits_enabled && (phase >= 2) && (phase < NumStreams + 2)) begin
        int unsigned s;
        s = phase - 2;
        visit_pending[s] = pending[s];
        visit_active[s] = rst_model[s];
        pending[s] = 1'b0;
      end
      if (phase == 0)
        marking_period = (dut_state == DutRun) && (marking || (period / 16 == start_word));
      if (pulse_valid && (pulse_stream < NumStreams)) begin
        pending[pulse_stream] = 1'b1;
        cover_host_pulses++;
      end
      if (instability) begin
        strobe_queue.push_back(instability_stream);
        if (inst_cfg.auto_reset && (inst_cfg.reset_width != 0) && (instability_stream < NumStreams)) begin
          pending[instability_stream] = 1'b1;
          cover_auto_pulses++;
        end
      end

      // health read answered one cycle after its request
      if (health_check_armed) begin
        if (health != health_check_value) begin
          fail($sformatf(
               "health of stream %0d is %0d, expected %0d",
               health_check_stream,
               health,
               health_check_value
               ));
        end
        health_checks++;
      end
      quiet_cycles = word_valid ? 0 : quiet_cycles + 1;
      health_check_armed = (quiet_cycles > 8) && (health_stream < NumStreams) && !stop_checking;
      health_check_stream = health_stream;
      if (health_stream < NumStreams) health_check_value = det[health_stream].health;

      // words to the sinc
      if (word_valid && word_ready && !stop_checking) begin
        if (!expecting) begin
          fail("word while none is expected");
        end else begin
          int unsigned g;
          logic [15:0] bits;
          bit flag;
          bit detect;
          bit generation;
          g = exp_stream % NumModulators;
          bits = expected_bits(exp_stream, exp_word);
          generation = expected_generation(g, exp_word);
          model_word(exp_stream, exp_word, bits, flag, detect);
          if (word.stream != exp_stream) begin
            fail($sformatf("stream %0d, expected %0d (word %0d)", word.stream, exp_stream, exp_word
                 ));
          end
          if (word.bits != bits) begin
            fail($sformatf(
                 "stream %0d word %0d bits %h expected %h", exp_stream, exp_word, word.bits, bits));
          end
          if (word.generation != generation) begin
            fail($sformatf(
                 "stream %0d word %0d generation %0d expected %0d",
                 exp_stream,
                 exp_word,
                 word.generation,
                 generation
                 ));
          end
          if (word.word_parity != exp_word[0]) begin
            fail($sformatf("stream %0d word %0d parity %0d", exp_stream, exp_word, word.word_parity
                 ));
          end
          cover_generation_words[word.generation]++;
          if ((exp_stream == 0) && (!round_generation_seen || (generation != round_generation))) begin
            if (gen_start_period[generation] != 32'(16 * exp_word)) begin
              fail($sformatf(
                   "start period of generation %0d is %h, expected %h",
                   generation,
                   gen_start_period[generation],
                   32'(16 * exp_word)
                   ));
            end
            generation_starts++;
          end
          if (exp_stream == 0) begin
            round_generation_seen = 1'b1;
            round_generation = generation;
          end
          if (word.unstable != flag) begin
            fail($sformatf(
                 "stream %0d word %0d unstable %0d expected %0d",
                 exp_stream,
                 exp_word,
                 word.unstable,
                 flag
                 ));
          end
          if (detect) begin
            if (strobe_queue.size() == 0) begin
              fail($sformatf("no instability strobe for stream %0d word %0d", exp_stream, exp_word
                   ));
            end else begin
              int unsigned strobe;
              strobe = strobe_queue.pop_front();
              if (strobe != exp_stream) begin
                fail($sformatf("instability strobe for stream %0d, expected %0d", strobe, exp_stream
                     ));
              end
            end
          end
          words_checked++;
          exp_stream++;
          if (exp_stream == NumStreams) begin
            exp_stream = 0;
            exp_word++;
            rounds_done++;
          end
        end
      end

      // run control
      unique case (dut_state)
        DutClear: begin
          clear_model();
          if (clear_index < NumStreams - 1) clear_index++;
          else if (clock_a_seen && clock_b_seen) begin
            start_word = ((period / 1024 + 1) * 64) % (1 << 28);
            if (cfg.run) begin
              dut_state = DutRun;
              marking = 1'b0;
              exp_word = start_word;
              round_generation_seen = 1'b0;
              exp_stream = 0;
              expecting = 1'b1;
              runs_started++;
              if (strobe_queue.size() != 0) fail("instability strobes left over at a start");
              strobe_queue.delete();
            end else begin
              dut_state = DutIdle;
            end
          end
        end
        DutIdle: begin
          clear_index = 0;
          if (cfg.run) begin
            dut_state = DutClear;
            expecting = 1'b0;
            if (word_valid) fail("words of the last run are still waiting at a start");
          end
        end
        default: begin
          if (period / 16 == start_word) marking = 1'b1;
          if (!cfg.run) dut_state = DutIdle;
        end
      endcase
      if (mod_clk_a) clock_a_seen = 1'b1;
      if (mod_clk_b) clock_b_seen = 1'b1;

      if (overrun) begin
        overruns++;
        if (!expect_overrun) fail("overrun");
        else stop_checking = 1'b1;
      end
    end
  end

  // sinc model: one word per two cycles at most, with programmed stalls
  int stall_left = 0;
  bit ready_even = 1'b0;
  int ready_mode = 0;  // 0 every second cycle, 1 random, 2 always
  int stall_at_round = -1;
  int stall_length = 0;
  int stall_rounds_seen = -1;

  always @(negedge clk) begin
    bit take;
    ready_even = !ready_even;
    if ((stall_length != 0) && word_valid && (rounds_done != stall_rounds_seen)) begin
      stall_rounds_seen = rounds_done;
      stall_left = stall_length;
    end
    unique case (ready_mode)
      0: take = ready_even;
      1: take = ready_even && (rand32() % 4 != 0);
      default: take = 1'b1;
    endcase
    if (stall_left > 0) begin
      stall_left--;
      take = 1'b0;
    end
    word_ready = take;
    // health read port, sweeping the streams
    health_stream = (health_stream + 1 >= NumStreams) ? '0 : health_stream + 1'b1;
  end

  // scenario helpers, all driven at the falling edge
  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // the local switch changes the generation only at period boundaries that start a word (one in
  // 1,024 periods at the top level), visible from the cycle after phase 0
  task automatic set_generation(input bit value, input int unsigned periods = 16);
    @(negedge clk);
    while (!(((period_of(cyc) % periods) == 0) && (phase_of(cyc) == 1))) @(negedge clk);
    cfg.generation = value;
    gen_cycle.push_back(cyc);
    gen_value.push_back(value);
  endtask

  // While the interface is idle or in reset the time base is moved ahead to a few periods before
  // a multiple of 1,024, which stands for an idle time of up to a millisecond. The step is a
  // multiple of 4 periods, so no edge number looks like a skipped edge.
  task automatic skip_to_start();
    longint unsigned now_period;
    longint unsigned boundary;
    longint unsigned target;
    now_period = longint'(period_of(cyc));
    boundary   = (now_period / 1024 + 1) * 1024;
    if (boundary < now_period + 12) boundary += 1024;
    while ((start_residue >= 0) && (((boundary / 16) % 256) != longint'(start_residue))) begin
      boundary += 1024;
    end
    target = boundary - 8 + (now_period % 4);
    period_base = period_base + 32'(target - now_period);
    skips_ahead++;
  endtask

  task automatic set_run(input bit value);
    @(negedge clk);
    if (value && !cfg.run && (dut_state == DutIdle)) skip_to_start();
    if (value) begin
      capture_used[0] = capture_cfg.capture_a;
      capture_used[1] = capture_cfg.capture_b;
    end
    cfg.run = value;
  endtask

  // raise run and wait for the sweep to end, so the start word is known
  task automatic start_run();
    int runs_before;
    runs_before = runs_started;
    set_run(1'b1);
    while (runs_started == runs_before) @(negedge clk);
  endtask

  // the start word is the next multiple of 64 after the sweep, up to 1,024 periods away
  task automatic wait_start_near();
    while (period_of(cyc) / 16 + 1 < start_word) @(negedge clk);
  endtask

  task automatic host_pulse(input int unsigned s);
    @(negedge clk);
    pulse_valid  = 1'b1;
    pulse_stream = 8'(s);
    @(negedge clk);
    pulse_valid = 1'b0;
  endtask

  task automatic wait_rounds(input int n);
    int target;
    target = rounds_done + n;
    while (rounds_done < target) @(negedge clk);
  endtask

  task automatic wait_word(input int unsigned k);
    while (!expecting || (exp_word < k)) @(negedge clk);
  endtask

  task automatic wait_a_rise_label(input int unsigned residue);
    int unsigned seen;
    seen = last_rise_label[0];
    while (!((last_rise_label[0] != seen) && ((last_rise_label[0] % 16) == residue))) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_b_rise_label(input int unsigned residue);
    int unsigned seen;
    seen = last_rise_label[1];
    while (!((last_rise_label[1] != seen) && ((last_rise_label[1] % 16) == residue))) begin
      @(negedge clk);
    end
  endtask

  // a run that starts, checks a few rounds and stops
  task automatic run_rounds(input int n);
    set_run(1'b1);
    wait_rounds(n);
    set_run(1'b0);
    cycles(3 * Period);
  endtask

  task automatic default_settings();
    cfg = '0;
    cfg.phase_offset = 9'd200;
    cfg.pulse_period_ms = 10'd1000;
    capture_cfg.capture_a = 9'd100;
    capture_cfg.capture_b = 9'd100;
    inst_cfg.run_limit = 16'd64;
    inst_cfg.density_window = 8'd16;
    inst_cfg.density_low = 12'd12;
    inst_cfg.density_high = 12'd244;
    inst_cfg.reset_width = 16'd100;
    inst_cfg.blanking = 16'd64;
    inst_cfg.auto_reset = 1'b0;
    gen_cycle.push_back(0);
    gen_value.push_back(1'b0);
  endtask

  // capture cycles swept for each phase offset
  task automatic test_capture();
    int unsigned offsets[3] = '{0, 200, 399};
    int unsigned pairs  [$];
    pairs = '{0, 0, 399, 399, 0, 399, 399, 0, 1, 398, 2, 3, 200, 100, 17, 250};
    if (NumChannels > 8) pairs = '{0, 0, 399, 399, 0, 399, 399, 0, 3, 200};
    foreach (offsets[o]) begin
      for (int p = 0; p < pairs.size(); p += 2) begin
        @(negedge clk);
        cfg.phase_offset = 9'(offsets[o]);
        capture_cfg.capture_a = 9'(pairs[p]);
        capture_cfg.capture_b = 9'(pairs[p+1]);
        cycles(3 * Period);
        if (p % 4 == 2) set_generation(!cfg.generation);
        start_run();
        wait_start_near();
        fork
          wait_rounds(3);
          begin
            cycles(rand_range(100, 2 * CyclesPerWord));
            set_generation(!cfg.generation);
            cycles(rand_range(1, CyclesPerWord));
            set_generation(!cfg.generation);
          end
        join
        set_run(1'b0);
        cycles(3 * Period);
      end
    end
    if (runs_started < 3 * pairs.size() / 2) fail("runs missing");
  endtask

  // phase offset changes in mid-run, including skips at both ends of a word
  task automatic test_offset();
    int unsigned next;
    set_run(1'b1);
    wait_rounds(1);
    for (int i = 0; i < 24; i++) begin
      if (NumModulators == 2) begin
        unique case (i % 6)
          0: wait_b_rise_label(14);
          1: wait_b_rise_label(15);
          default: cycles(rand_range(1, 3 * Period));
        endcase
      end else begin
        cycles(rand_range(1, 3 * Period));
      end
      cycles(rand_range(1, 150));
      unique case (i % 6)
        0, 1: next = (cfg.phase_offset == 0) ? 399 : rand_range(0, cfg.phase_offset - 1);
        2: next = 399;
        3: next = 0;
        4: next = rand_range(0, 399);
        default: next = 200;
      endcase
      @(negedge clk);
      cfg.phase_offset = 9'(next);
      if (i % 4 == 3) set_generation(!cfg.generation);
      cycles(rand_range(1, 2 * CyclesPerWord));
    end
    wait_rounds(2);
    set_run(1'b0);
    cycles(2 * Period);
    if ((NumModulators == 2) && ((skips_at_last_bit == 0) || (skips_at_first_bit == 0))) begin
      fail($sformatf(
           "offset skips not covered: %0d at bit 15, %0d at bit 0",
           skips_at_last_bit,
           skips_at_first_bit
           ));
    end
  endtask

  // first word of a generation against the switch period: every capture cycle and offset by the
  // slot rule of the unit document, then switches at multiples of 1,024 periods in simulation
  task automatic test_switch();
    int unsigned combos;
    int unsigned tuples [$];
    combos = 0;
    for (int unsigned o = 0; o < Period; o++) begin
      for (int unsigned c = 0; c < Period; c++) begin
        for (int unsigned skip = 0; skip < 4; skip++) begin
          longint switch_cycle;
          longint slot_first;
          longint slot_before;
          int unsigned m;
          m = 64;
          // the switch is seen from the cycle after phase 0 of period 16 m
          switch_cycle = longint'(16 * m) * Period + 1;
          // bit 0 of word m and of word m - 1, from their own edge or from the next one after a skip
          slot_first = longint'(16 * m) * Period + o + c + 3 + ((skip % 2) ? Period : 0);
          slot_before = longint'(16 * (m - 1)) * Period + o + c + 3 + ((skip / 2) ? Period : 0);
          if ((slot_first < switch_cycle) || (slot_before >= switch_cycle)) begin
            fail($sformatf(
                 "offset %0d capture %0d skip %0d: first word is not word %0d", o, c, skip, m));
          end
          combos++;
        end
      end
    end
    $display("first word of a generation checked for %0d offset, capture and skip cases", combos);

    tuples = '{0, 399, 399, 399, 0, 0, 17, 250, 200};
    for (int t = 0; t < tuples.size(); t += 3) begin
      capture_cfg.capture_a = 9'(tuples[t]);
      capture_cfg.capture_b = 9'(tuples[t+1]);
      cfg.phase_offset = 9'(tuples[t+2]);
      cycles(3 * Period);
      start_run();
      wait_start_near();
      set_generation(!cfg.generation, 1024);
      wait_rounds(3);
      if (t == 0) begin
        // the next switch point, 64 words on
        set_generation(!cfg.generation, 1024);
        wait_rounds(3);
      end
      set_run(1'b0);
      cycles(3 * Period);
    end
    if (generation_starts < 4) fail($sformatf("%0d generation starts checked", generation_starts));
  endtask

  // streams of the unstable test, spread over the channels
  function automatic int unsigned pick(input int unsigned i);
    return (i * (NumStreams / 6 + 1)) % NumStreams;
  endfunction

  task automatic add_segment(input int unsigned s, input int unsigned first,
                             input int unsigned length, input seg_kind_e kind,
                             input int unsigned value);
    segment_t seg;
    seg.first  = first;
    seg.length = length;
    seg.kind   = kind;
    seg.value  = value;
    segments[s].push_back(seg);
  endtask

  // a run of exactly length bits, with opposite bits on both sides
  task automatic add_run(input int unsigned s, input int unsigned first, input int unsigned length,
                         input bit value);
    add_segment(s, first - 1, 1, SegConst, !value);
    add_segment(s, first + length, 1, SegConst, !value);
    add_segment(s, first, length, SegConst, value);
  endtask

  task automatic stop_run();
    set_run(1'b0);
    cycles(3 * Period);
    foreach (segments[s]) segments[s].delete();
    foreach (unstable_active[s]) unstable_active[s] = 1'b0;
  endtask

  task automatic test_unstable();
    int unsigned k0;
    int unsigned w;
    int unsigned s_run;
    int unsigned s_density;
    int unsigned s_stuck;
    int unsigned s_host;
    inst_cfg.run_limit = 16'd40;
    inst_cfg.density_window = 8'd8;
    inst_cfg.density_low = 12'd32;
    inst_cfg.density_high = 12'd96;
    inst_cfg.blanking = 16'd3;
    inst_cfg.reset_width = 16'd20;
    inst_cfg.auto_reset = 1'b0;
    s_run = pick(0);
    s_density = pick(1);
    s_stuck = pick(2);
    s_host = pick(3);

    // run lengths at the limit and above it, across word boundaries
    start_run();
    k0 = exp_word;
    add_run(s_run, 16 * (k0 + 2) + 5, 40, 1'b1);
    add_run(s_run, 16 * (k0 + 6) + 9, 41, 1'b0);
    add_run(s_run, 16 * (k0 + 14) + 15, 42, 1'b1);
    wait_word(k0 + 20);
    stop_run();

    // windows of 8 words from the start word: 32 ones, then 31, blanking, then 96 and 97
    start_run();
    w = exp_word - ((exp_word - start_word) % 8) + 8;
    add_segment(s_density, 16 * w, 128, SegDensity, 32);
    add_segment(s_density, 16 * (w + 8), 128, SegDensity, 31);
    add_segment(s_density, 16 * (w + 19), 128, SegDensity, 96);
    add_segment(s_density, 16 * (w + 27), 128, SegDensity, 97);
    wait_word(w + 38);
    stop_run();

    // a stuck modulator without automatic reset, and host pulses on another stream
    start_run();
    k0 = exp_word;
    unstable_value[s_stuck] = 1'b1;
    unstable_recovers[s_stuck] = 1'b0;
    unstable_active[s_stuck] = 1'b1;
    wait_word(k0 + 4);
    host_pulse(s_host);
    wait_word(k0 + 12);
    host_pulse(s_host);
    wait_word(k0 + 24);
    stop_run();

    // with automatic reset, recovering modulators and pulses during blanking
    inst_cfg.auto_reset = 1'b1;
    start_run();
    k0 = exp_word;
    unstable_value[s_stuck] = 1'b0;
    unstable_recovers[s_stuck] = 1'b1;
    unstable_active[s_stuck] = 1'b1;
    add_run(s_run, 16 * (k0 + 3), 45, 1'b1);
    wait_word(k0 + 6);
    host_pulse(s_host);
    wait_word(k0 + 9);
    host_pulse(s_stuck);
    wait_word(k0 + 14);
    unstable_value[s_density] = 1'b1;
    unstable_recovers[s_density] = 1'b1;
    unstable_active[s_density] = 1'b1;
    wait_word(k0 + 30);
    stop_run();

    // a width set to zero between the request and its visit: no pulse, the detector times out
    inst_cfg.auto_reset  = 1'b1;
    inst_cfg.reset_width = 16'd20;
    start_run();
    k0 = exp_word;
    unstable_value[s_stuck] = 1'b1;
    unstable_recovers[s_stuck] = 1'b0;
    unstable_active[s_stuck] = 1'b1;
    for (int attempt = 0; (attempt < 3) && (cover_reset_wait_timeout == 0); attempt++) begin
      int detections;
      detections = cover_run_detect;
      while (cover_run_detect == detections) @(negedge clk);
      inst_cfg.reset_width = 16'd0;
      wait_word(exp_word + 6);
      inst_cfg.reset_width = 16'd20;
    end
    stop_run();
    if (cover_reset_wait_timeout == 0) fail("reset wait without a pulse not covered");

    // a width of zero turns the automatic reset off
    inst_cfg.reset_width = 16'd0;
    start_run();
    k0 = exp_word;
    unstable_value[s_run] = 1'b1;
    unstable_recovers[s_run] = 1'b1;
    unstable_active[s_run] = 1'b1;
    wait_word(k0 + 12);
    stop_run();

    // a pulse that starts in the last period of a word marks that word
    inst_cfg.reset_width = 16'd20;
    start_run();
    for (int i = 0; i < 3; i++) begin
      while (!(((period_of(cyc) % 16) == 15) && (phase_of(cyc) == 0))) @(negedge clk);
      host_pulse(s_host);
      wait_word(exp_word + 8);
    end
    stop_run();

    // short host pulses that end before the start word must not mark the words after it
    inst_cfg.reset_width = 16'd3;
    for (int i = 0; i < 3; i++) begin
      start_run();
      host_pulse(s_host);
      wait_word(start_word + 4);
      stop_run();
    end

    // health decay: a detection, then the word whose number is a multiple of 256
    start_residue = 192;
    start_run();
    start_residue = -1;
    unstable_value[s_run] = 1'b1;
    unstable_recovers[s_run] = 1'b0;
    unstable_active[s_run] = 1'b1;
    begin
      int detections;
      detections = cover_run_detect;
      while (cover_run_detect == detections) @(negedge clk);
    end
    unstable_active[s_run] = 1'b0;
    wait_word(start_word + 66);
    stop_run();

    if (cover_run_detect == 0 || cover_run_at_limit == 0) fail("run length limit not covered");
    if (cover_low_detect == 0 || cover_low_at_limit == 0) fail("density low limit not covered");
    if (cover_high_detect == 0 || cover_high_at_limit == 0) fail("density high limit not covered");
    if (cover_auto_pulses == 0 || cover_host_pulses == 0) fail("pulses not covered");
    if (cover_pulsed_words == 0 || cover_blank_words == 0) fail("blanking not covered");
    if (cover_decay == 0) fail("health decay not covered");
  endtask

  // sinc stalls up to the stated bound at the worst capture settings
  task automatic test_backpressure();
    cfg.phase_offset = 9'd399;
    capture_cfg.capture_a = 9'd0;
    capture_cfg.capture_b = 9'd399;
    cycles(3 * Period);
    stall_length = StallBound;
    set_run(1'b1);
    wait_rounds(4);
    if (NumModulators == 2) begin
      // a skip at the last bit of a word makes group B complete one period late
      wait_b_rise_label(14);
      cycles(10);
      cfg.phase_offset = 9'd398;
      wait_rounds(3);
    end
    ready_mode   = 1;
    stall_length = StallBound / 2;
    wait_rounds(3);
    set_run(1'b0);
    cycles(2 * Period);
    stall_length = 0;
    ready_mode   = 0;
  endtask

  task automatic test_overrun();
    expect_overrun = 1'b1;
    cfg.phase_offset = 9'd399;
    capture_cfg.capture_a = 9'd0;
    capture_cfg.capture_b = 9'd399;
    cycles(3 * Period);
    set_run(1'b1);
    wait_rounds(1);
    // the output queue holds whole rounds when S is small, so the stall also covers their periods
    stall_length = StallBound + 1000 + ((NumStreams < 8) ? 3 * CyclesPerWord : 0);
    for (int i = 0; (i < 8 * CyclesPerWord) && (overruns == 0); i++) @(negedge clk);
    if (overruns == 0) fail("no overrun reported beyond the bound");
    set_run(1'b0);
    stall_length = 0;
    cycles(3 * Period);
  endtask

  // reset in mid-traffic, with pulses and detections in progress
  task automatic test_reset();
    inst_cfg.run_limit = 16'd40;
    inst_cfg.reset_width = 16'd30;
    inst_cfg.blanking = 16'd2;
    inst_cfg.auto_reset = 1'b1;
    unstable_value[pick(0)] = 1'b1;
    unstable_recovers[pick(0)] = 1'b1;
    set_run(1'b1);
    for (int i = 0; i < 4; i++) begin
      wait_rounds(1);
      unstable_active[pick(0)] = 1'b1;
      host_pulse(pick(1));
      cycles(rand_range(10, CyclesPerWord));
      // asynchronous assertion in mid-cycle, synchronous release
      #(0.3ns);
      rst_n = 1'b0;
      skip_to_start();
      cycles(rand_range(2, 40));
      // one release lands late in the last period of a word, before either clock has risen
      if (i == 1) begin
        while (!(((period_of(cyc) % 16) == 15) && (phase_of(cyc) == 300))) @(negedge clk);
      end
      @(posedge clk);
      #(0.1ns);
      rst_n = 1'b1;
      // accesses in the first cycle after reset
      @(negedge clk);
      pulse_valid  = 1'b1;
      pulse_stream = 8'(pick(2));
      @(negedge clk);
      pulse_valid = 1'b0;
      wait_rounds(2);
    end
    set_run(1'b0);
    cycles(3 * Period);
  endtask

  // smallest distance between the read of a holding entry and the copy that overwrites it
  longint hold_slack = 1_000_000;

  for (genvar g = 0; g < NumModulators; g++) begin : gen_slack
    longint read_cycle[NumChannels];
    bit read_seen[NumChannels];
    always @(posedge clk) begin
      if (!rst_n || !dut.run) begin
        foreach (read_seen[e]) read_seen[e] = 1'b0;
      end else begin
        if (dut.gen_group[g].u_buffer.copy_busy_q) begin
          int e;
          e = int'(dut.gen_group[g].u_buffer.copy_entry_q);
          if (read_seen[e] && (cyc - read_cycle[e] < hold_slack)) hold_slack = cyc - read_cycle[e];
          read_seen[e] = 1'b0;
        end
        if (dut.bank_read[g]) begin
          read_cycle[int'(dut.issue_entry)] = cyc;
          read_seen[int'(dut.issue_entry)]  = 1'b1;
        end
      end
    end
  end

  // watchdog
  longint cycle_limit = 4_000_000;

  always @(posedge clk) begin
    if (cyc > cycle_limit) $fatal(1, "watchdog: %0d cycles", cyc);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "capture";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("period_base=%h", period_base));
    debug = $test$plusargs("modif_debug");
    rng_state = 32'h1234_5678 ^ (seed * 32'h9e37_79b1);
    default_settings();
    foreach (unstable_active[s]) begin
      unstable_active[s] = 1'b0;
      unstable_value[s] = 1'b0;
      unstable_recovers[s] = 1'b0;
    end
    clear_model();
    #(0.1ns);
    rst_n = 1'b0;
    cycles(5);
    @(posedge clk);
    #(0.1ns);
    rst_n = 1'b1;
    cycles(3 * Period);
    case (test_name)
      "capture": test_capture();
      "offset": test_offset();
      "unstable": test_unstable();
      "backpressure": test_backpressure();
      "overrun": test_overrun();
      "reset": test_reset();
      "switch": test_switch();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if ((words_checked == 0) && !expect_overrun) fail("no words checked");
    $display("%s: %0d words in %0d rounds, %0d runs, %0d skips, %0d health reads, %0d cycles",
             test_name, words_checked, rounds_done, runs_started, skips, health_checks, cyc);
    $display("%0d generation starts checked, %0d idle skips", generation_starts, skips_ahead);
    $display("smallest holding slack %0d cycles, ready-low bound %0d cycles", hold_slack,
             StallBound);
    $display("detections: run %0d, low %0d, high %0d, auto pulses %0d, host pulses %0d, decays %0d",
             cover_run_detect, cover_low_detect, cover_high_detect, cover_auto_pulses,
             cover_host_pulses, cover_decay);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
