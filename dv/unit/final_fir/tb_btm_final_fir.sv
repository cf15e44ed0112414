module tb_btm_final_fir;
  import btm_pkg::*;
  import btm_final_fir_model_pkg::*;

  parameter int unsigned NumChannels = 3;
  parameter int unsigned MaxTaps = 256;

  localparam int unsigned SweepCycles = NumChannels << ($clog2(MaxTaps) - 1);

  typedef struct {
    channel_sample_t data;
    longint unsigned due;
  } source_item_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock edge, so the asynchronous reset acts on the power-up state
  initial #0.1 rst_ni = 1'b0;
  cfg_t cfg;
  cfg_t cfg_gen[2];
  bank_cfg_t bank_cfg[2];
  logic coef_write_valid;
  coef_write_t coef_write;
  logic in_valid;
  channel_sample_t in_data;
  logic in_ready;
  logic out_valid;
  channel_sample_t out_data;
  logic out_ready;
  logic overrun;

  final_fir_model model;
  source_item_t source_q[$];
  channel_sample_t expected_q[$];
  longint unsigned accept_cycle_q[$];
  longint unsigned tick_start_q[$];
  int bank_of_gen[2];

  longint unsigned cycle = 0;
  longint unsigned cycle_limit;
  int unsigned seed;
  int unsigned ticks;
  int unsigned tick_cycles;
  int unsigned ready_pct;
  int mode_arg[2];
  int length_arg[2];
  bit tone;
  bit do_switch;
  bit do_run_toggle;
  bit do_reset;
  bit extreme;
  bit check_ready;
  bit swap_banks;
  bit check_span;
  int unsigned bank_steps[2];

  int errors = 0;
  int unsigned received = 0;
  int unsigned accepted = 0;
  int unsigned discarded = 0;
  int unsigned ready_low = 0;
  longint unsigned tick_count[MaxChannels];
  bit run_prev = 1'b0;
  bit draining = 1'b0;
  int unsigned stale = 0;
  int unsigned late = 0;
  bit settled = 1'b0;
  int unsigned tag_count = 0;
  longint unsigned tick_start = 0;
  longint unsigned latency_min = '1;
  longint unsigned latency_max = 0;
  longint unsigned tick_span_max = 0;
  longint unsigned reset_release = 0;

  always #1.2207 clk = ~clk;

  btm_final_fir #(
      .NumChannels(NumChannels),
      .MaxTaps    (MaxTaps)
  ) u_dut (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .cfg_gen_i         (cfg_gen),
      .bank_cfg_i        (bank_cfg),
      .coef_write_valid_i(coef_write_valid),
      .coef_write_i      (coef_write),
      .in_valid_i        (in_valid),
      .in_i              (in_data),
      .in_ready_o        (in_ready),
      .out_valid_o       (out_valid),
      .out_o             (out_data),
      .out_ready_i       (out_ready),
      .overrun_o         (overrun)
  );

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // source, a whole tick back to back
  always @(posedge clk) begin
    if (!rst_ni) begin
      in_valid <= 1'b0;
    end else if (!in_valid || in_ready) begin
      if (source_q.size() > 0 && cycle >= source_q[0].due) begin
        in_valid <= 1'b1;
        in_data  <= source_q.pop_front().data;
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  // sink
  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_pct);
  end

  // input monitor and model
  always @(posedge clk) begin
    run_prev <= cfg.run;
    if (!rst_ni) begin
      settled  <= 1'b0;
      draining <= 1'b0;
      stale = 0;
    end else begin
      if (cfg.run && !run_prev) begin
        model.clear();
        if (draining) begin
          // the two output slots may still hold results from before the stop
          while (expected_q.size() > 2) begin
            void'(expected_q.pop_back());
            void'(accept_cycle_q.pop_back());
            void'(tick_start_q.pop_back());
          end
          stale = expected_q.size();
        end
        draining <= 1'b0;
      end
      if (!cfg.run && run_prev) draining <= 1'b1;
      if (in_valid && in_ready) begin
        if (cfg.run && run_prev) begin
          channel_sample_t out;
          longint unsigned start;
          accepted++;
          settled <= 1'b1;
          if (!settled && cycle - reset_release < SweepCycles) begin
            errors++;
            $display("input taken %0d cycles after reset, before the sweep ended",
                     cycle - reset_release);
          end
          start = (in_data.channel == '0) ? cycle : tick_start;
          tick_start <= start;
          if (model.push(in_data, bank_of_gen[in_data.generation], out)) begin
            expected_q.push_back(out);
            accept_cycle_q.push_back(cycle);
            tick_start_q.push_back(start);
          end
        end else begin
          discarded++;
        end
      end
      if (in_valid && !in_ready && settled && cfg.run && run_prev) ready_low++;
    end
  end

  // output monitor
  always @(posedge clk) begin
    if (rst_ni && out_valid && out_ready) begin
      received++;
      if (stale != 0 && expected_q.size() > 0 && out_data !== expected_q[0]) begin
        // the new run has started, what was held before the stop is gone
        repeat (stale) begin
          if (expected_q.size() > 0) begin
            void'(expected_q.pop_front());
            void'(accept_cycle_q.pop_front());
            void'(tick_start_q.pop_front());
          end
        end
        stale = 0;
      end else if (stale != 0) begin
        stale--;
        late++;
      end
      if (expected_q.size() == 0) begin
        errors++;
        $display("unexpected output: channel %0d sample %0d", out_data.channel,
                 $signed(out_data.sample));
      end else begin
        channel_sample_t exp;
        longint unsigned latency;
        longint unsigned span;
        exp = expected_q.pop_front();
        latency = cycle - accept_cycle_q.pop_front();
        span = cycle - tick_start_q.pop_front();
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (32'(out_data.channel) == NumChannels - 1 && span > tick_span_max) tick_span_max = span;
        // an idle lane and the output free: first output K + 12 and last C x K + 12 cycles after
        // the tick's first sample
        if (check_span) begin
          int unsigned steps;
          steps = bank_steps[bank_of_gen[exp.generation]];
          if ((out_data.channel == '0 && span > steps + 12) ||
              (32'(out_data.channel) == NumChannels - 1 && span > NumChannels * steps + 12)) begin
            errors++;
            $display("output of channel %0d %0d cycles after its tick's first sample, K = %0d",
                     out_data.channel, span, steps);
          end
        end
        if (out_data !== exp) begin
          errors++;
          if (errors < 10) begin
            $display("mismatch at output %0d cycle %0d", received, cycle);
            $display("  got      ch %0d sample %0d flags %b gen %0d pair %b tag %h",
                     out_data.channel, $signed(out_data.sample), out_data.flags,
                     out_data.generation, out_data.pair, out_data.tag);
            $display("  expected ch %0d sample %0d flags %b gen %0d pair %b tag %h", exp.channel,
                     $signed(exp.sample), exp.flags, exp.generation, exp.pair, exp.tag);
          end
        end
      end
    end
    if (rst_ni && overrun) begin
      errors++;
      $display("overrun strobe at cycle %0d", cycle);
    end
  end

  function automatic int random_coef(int unsigned len, bit scaled);
    int limit;
    if (!scaled) return int'($urandom) >>> 8;
    limit = (1 << 24) / int'(len);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  // windowed-sinc lowpass, cutoff below the output Nyquist frequency, sum one in Q1.23
  function automatic void lowpass(int unsigned len, output int taps[HistoryLimit]);
    real g[HistoryLimit];
    real sum;
    real t;
    real pi;
    pi  = 3.14159265358979;
    sum = 0.0;
    for (int unsigned k = 0; k < len; k++) begin
      t = real'(k) - (real'(len) - 1.0) / 2.0;
      g[k] = (t == 0.0) ? 0.44 : $sin(2.0 * pi * 0.22 * t) / (pi * t);
      g[k] = g[k] * (0.42 - 0.5 * $cos(2.0 * pi * (real'(k) + 0.5) / real'(len)) +
                     0.08 * $cos(4.0 * pi * (real'(k) + 0.5) / real'(len)));
      sum += g[k];
    end
    for (int unsigned k = 0; k < HistoryLimit; k++) begin
      taps[k] = (k < len) ? int'(g[k] / sum * 8388608.0) : 0;
    end
  endfunction

  // host load of one bank, with prototype writes mixed in that the filter must ignore
  task automatic load_bank(int b, fir_mode_e bank_mode, int unsigned raw_length, int kind);
    int unsigned len;
    int unsigned words;
    int taps[HistoryLimit];
    len = model.effective_length(raw_length);
    words = (bank_mode == ModeLinear) ? len / 2 : len;
    bank_steps[b] = words;
    if (kind == 2) lowpass(len, taps);
    for (int unsigned k = 0; k < HistoryLimit; k++) begin
      if (kind == 0) taps[k] = random_coef(len, $urandom_range(1));
      else if (kind == 1) taps[k] = -8388608;
    end
    bank_cfg[b].mode   <= bank_mode;
    bank_cfg[b].length <= TapsW'(raw_length);
    bank_cfg[b].delay  <= BankDelayW'($urandom);
    model.set_bank(b, bank_mode, raw_length);
    for (int unsigned k = 0; k < words; k++) begin
      @(posedge clk);
      coef_write_valid  <= 1'b1;
      coef_write.target <= 2'(b);
      coef_write.addr   <= 8'(k);
      coef_write.data   <= CoefW'(taps[k]);
      model.set_coef(b, k, taps[k]);
      if (k % 3 == 1) begin
        @(posedge clk);
        coef_write.target <= CoefTargetPrototype;
        coef_write.data   <= CoefW'($urandom);
      end
    end
    @(posedge clk);
    coef_write_valid <= 1'b0;
    coef_write <= '0;
  endtask

  function automatic sample_t input_sample(int c, longint unsigned n, int kind);
    real phase;
    int unsigned pick;
    if (kind == 1) return SampleMin;
    if (kind == 2) return SampleMax;
    if (tone) begin
      phase = 2.0 * 3.14159265358979 * (0.021 + 0.0137 * c) * real'(n);
      return sample_t'(int'(8388607.0 * 0.891250938 * $sin(phase)));
    end
    pick = $urandom_range(15);
    if (pick == 0) return SampleMin;
    if (pick == 1) return SampleMax;
    return sample_t'($urandom);
  endfunction

  // one tick of every channel, released at the given cycle
  task automatic push_tick(bit generation, longint unsigned due, int kind);
    tick_tag_t tag;
    tag = tick_tag_t'(70'({$urandom, $urandom, $urandom}));
    tag.index = tag_count++;
    for (int c = 0; c < NumChannels; c++) begin
      source_item_t item;
      item.due = due;
      item.data = '0;
      item.data.channel = ChannelW'(c);
      item.data.sample = input_sample(c, tick_count[c]++, kind);
      item.data.flags = ($urandom_range(40) == 0) ? sample_flags_t'(4'($urandom)) : NoFlags;
      item.data.pair = pair_status_t'(3'($urandom));
      item.data.generation = generation;
      item.data.tag = tag;
      source_q.push_back(item);
    end
  endtask

  task automatic run_ticks(bit generation, int unsigned count, int kind);
    for (int unsigned t = 0; t < count; t++) begin
      while (source_q.size() > 0) @(posedge clk);
      push_tick(generation, cycle + tick_cycles, kind);
      repeat (tick_cycles) @(posedge clk);
    end
  endtask

  function automatic bit generation_pending(bit generation);
    foreach (source_q[i]) if (source_q[i].data.generation == generation) return 1;
    if (in_valid && in_data.generation == generation) return 1;
    foreach (expected_q[i]) if (expected_q[i].generation == generation) return 1;
    return 0;
  endfunction

  task automatic drain();
    while (source_q.size() > 0 || in_valid || expected_q.size() > 0) @(posedge clk);
    repeat (40) @(posedge clk);
  endtask

  task automatic apply_reset(int kind);
    rst_ni <= 1'b0;
    repeat (3) @(posedge clk);
    source_q.delete();
    expected_q.delete();
    accept_cycle_q.delete();
    tick_start_q.delete();
    model.clear();
    for (int c = 0; c < MaxChannels; c++) tick_count[c] = 0;
    push_tick(1'b0, 0, kind);
    @(posedge clk);
    rst_ni <= 1'b1;
    reset_release = cycle;
    // the first cycle after reset must not take a transfer
    @(posedge clk);
    if (in_ready !== 1'b0) begin
      errors++;
      $display("in_ready high in the first cycle after reset");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 40;
    if (!$value$plusargs("tick_cycles=%d", tick_cycles)) tick_cycles = 0;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("mode0=%d", mode_arg[0])) mode_arg[0] = 0;
    if (!$value$plusargs("len0=%d", length_arg[0])) length_arg[0] = 64;
    if (!$value$plusargs("mode1=%d", mode_arg[1])) mode_arg[1] = 1;
    if (!$value$plusargs("len1=%d", length_arg[1])) length_arg[1] = 64;
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = 20_000_000;
    tone = $test$plusargs("tone");
    do_switch = $test$plusargs("switch");
    do_run_toggle = $test$plusargs("run_toggle");
    do_reset = $test$plusargs("reset_mid");
    extreme = $test$plusargs("extreme");
    check_ready = $test$plusargs("check_ready");
    swap_banks = $test$plusargs("swap_banks");
    check_span = $test$plusargs("check_span");
    void'($urandom(seed));

    model = new(NumChannels, MaxTaps);
    bank_of_gen[0] = swap_banks ? 1 : 0;
    bank_of_gen[1] = swap_banks ? 0 : 1;
    for (int c = 0; c < MaxChannels; c++) tick_count[c] = 0;

    cfg = '0;
    cfg.run = 1'b1;
    for (int g = 0; g < 2; g++) begin
      cfg_gen[g] = '0;
      cfg_gen[g].run = 1'b1;
      cfg_gen[g].generation = 1'(g);
      cfg_gen[g].bank = 1'(bank_of_gen[g]);
      bank_cfg[g] = '0;
    end
    coef_write_valid = 1'b0;
    coef_write = '0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;

    // source offers from the first cycle after reset
    apply_reset(extreme ? 1 : 0);
    load_bank(bank_of_gen[0], fir_mode_e'(mode_arg[0]), length_arg[0],
              extreme ? 1 : (tone ? 2 : 0));
    load_bank(bank_of_gen[1], fir_mode_e'(mode_arg[1]), length_arg[1],
              extreme ? 1 : (tone ? 2 : 0));

    if (extreme) begin
      run_ticks(1'b0, ticks, 1);
      run_ticks(1'b0, ticks, 2);
    end
    run_ticks(1'b0, ticks, 0);

    if (do_switch) begin
      // bank switch at the generation change, then reload the idle bank
      if (extreme) begin
        run_ticks(1'b1, ticks, 1);
        run_ticks(1'b1, ticks, 2);
      end
      run_ticks(1'b1, ticks / 2, 0);
      while (generation_pending(1'b0)) @(posedge clk);
      load_bank(bank_of_gen[0], fir_mode_e'(mode_arg[1]), length_arg[1], tone ? 2 : 0);
      run_ticks(1'b1, ticks / 2, 0);
      run_ticks(1'b0, ticks, 0);
    end

    if (do_run_toggle) begin
      // stop in mid-traffic, outputs after the stop must be a prefix of the expected ones
      fork
        run_ticks(1'b0, 6, 0);
        begin
          repeat (tick_cycles + NumChannels / 2 + 3) @(posedge clk);
          cfg.run <= 1'b0;
          repeat (3 * tick_cycles + 3 * NumChannels + 20) @(posedge clk);
          cfg.run <= 1'b1;
        end
      join
      run_ticks(1'b0, ticks, 0);
    end

    if (do_reset) begin
      // reset while a tick is being delivered and outputs are pending
      fork
        run_ticks(1'b0, 4, 0);
        begin
          repeat (2 * tick_cycles + NumChannels / 2 + 5) @(posedge clk);
          apply_reset(0);
        end
      join
      run_ticks(1'b0, ticks, 0);
    end

    drain();

    $display(
        "inputs accepted %0d discarded %0d, outputs %0d (model %0d, clipped %0d, wide pairs %0d)",
        accepted, discarded, received, model.outputs, model.clipped, model.wide_pairs);
    $display("input stalls %0d, outputs after a restart %0d, cycles %0d", ready_low, late, cycle);
    $display("output latency %0d to %0d cycles, longest tick from first input to last output %0d",
             latency_min, latency_max, tick_span_max);
    if (received < NumChannels * ticks / 2) begin
      errors++;
      $display("too few outputs");
    end
    if (tone && mode_arg[0] == ModeLinear && model.wide_pairs == 0) begin
      errors++;
      $display("no pre-added pair beyond 24 bits");
    end
    if (tone && model.clipped != 0) begin
      errors++;
      $display("tone clipped");
    end
    if (check_ready && ready_low != 0) begin
      errors++;
      $display("input ready low %0d cycles at the budget rate", ready_low);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
