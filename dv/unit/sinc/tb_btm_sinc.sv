module tb_btm_sinc;
  import btm_pkg::*;

  parameter int unsigned NumStreams = 5;

  localparam int unsigned Taps = 76;
  localparam int unsigned HistoryBits = Taps - WordW;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  cfg_t cfg;
  logic word_valid = 1'b0;
  mod_word_t word;
  logic word_ready;
  logic sample_valid;
  stream_sample_t sample;
  logic sample_ready = 1'b0;
  logic [1:0] inject_enable = '0;
  logic [1:0][255:0] inject_mask = '0;
  sample_t [1:0] inject_sample = '0;
  logic overrun;

  // reference model state
  int unsigned coef[Taps];
  bit history[MaxStreams][HistoryBits];
  bit [3:0] flag_history[MaxStreams];
  stream_sample_t expected_q[$];

  // stimulus settings
  int unsigned seed;
  int unsigned words_per_phase;
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned stream_mode;
  bit driver_on = 1'b0;
  int unsigned words_left = 0;
  int unsigned next_stream = 0;
  bit generation = 1'b0;
  int unsigned ones_run[MaxStreams];

  longint unsigned cycle = 0;
  longint unsigned cycle_limit;
  int errors = 0;
  int unsigned received = 0;
  int unsigned processed = 0;
  int unsigned discarded = 0;
  int unsigned clipped = 0;
  int unsigned injected = 0;
  int unsigned resets = 0;

  always #1.2207 clk = ~clk;

  btm_sinc #(
      .NumStreams(NumStreams)
  ) u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .word_valid_i   (word_valid),
      .word_i         (word),
      .word_ready_o   (word_ready),
      .sample_valid_o (sample_valid),
      .sample_o       (sample),
      .sample_ready_i (sample_ready),
      .inject_enable_i(inject_enable),
      .inject_mask_i  (inject_mask),
      .inject_sample_i(inject_sample),
      .overrun_o      (overrun)
  );

  // coefficients of (1 + z^-1 + ... + z^-15)^5
  function automatic void make_coef();
    longint unsigned poly[Taps];
    longint unsigned next[Taps];
    foreach (poly[i]) poly[i] = (i == 0);
    repeat (5) begin
      foreach (next[i]) begin
        next[i] = 0;
        for (int d = 0; d < WordW; d++) if (i >= d) next[i] += poly[i-d];
      end
      poly = next;
    end
    foreach (coef[i]) coef[i] = int'(poly[i]);
  endfunction

  // history of an alternating bitstream, bit -1 set
  function automatic void clear_model();
    for (int s = 0; s < MaxStreams; s++) begin
      for (int a = 0; a < HistoryBits; a++) history[s][a] = (a % 2 == 0);
      flag_history[s] = '0;
    end
  endfunction

  function automatic stream_sample_t model_word(mod_word_t w);
    stream_sample_t out;
    longint sum;
    bit window[Taps];
    int s;
    s = w.stream;
    for (int k = 0; k < WordW; k++) window[k] = w.bits[WordW-1-k];
    for (int a = 0; a < HistoryBits; a++) window[WordW+a] = history[s][a];
    sum = 0;
    for (int k = 0; k < Taps; k++) sum += window[k] ? 2 * coef[k] : 0;
    sum = (sum - (longint'(1) << 20)) * 8;
    out.stream = w.stream;
    out.generation = w.generation;
    out.flags = NoFlags;
    out.flags.unstable = w.unstable | (|flag_history[s]);
    if (sum > longint'(SampleMax)) begin
      out.sample = SampleMax;
      out.flags.clip = 1'b1;
    end else begin
      out.sample = sample_t'(sum);
    end
    // the injection slot is chosen by the parity of the word
    if (inject_enable[w.word_parity] && inject_mask[w.word_parity][w.stream]) begin
      out.sample = inject_sample[w.word_parity];
      out.flags.clip = 1'b0;
      out.flags.test = 1'b1;
    end
    for (int a = 0; a < HistoryBits; a++) history[s][a] = window[a];
    flag_history[s] = {flag_history[s][2:0], w.unstable};
    return out;
  endfunction

  function automatic mod_word_t random_word();
    mod_word_t   w;
    int unsigned kind;
    if (stream_mode == 0) begin
      w.stream = StreamW'(next_stream);
      next_stream = (next_stream + 1 == NumStreams) ? 0 : next_stream + 1;
    end else begin
      w.stream = StreamW'($urandom_range(NumStreams - 1));
    end
    // runs of full-scale words reach the clip value
    if (ones_run[w.stream] == 0 && $urandom_range(99) < 2)
      ones_run[w.stream] = $urandom_range(8, 5);
    kind = $urandom_range(99);
    if (ones_run[w.stream] > 0) begin
      w.bits = '1;
      ones_run[w.stream]--;
    end else if (kind < 8) w.bits = '1;
    else if (kind < 12) w.bits = '0;
    else if (kind < 16) w.bits = 16'haaaa;
    else w.bits = WordW'($urandom);
    w.unstable = ($urandom_range(99) < 3);
    if ($urandom_range(999) == 0) generation = ~generation;
    w.generation = generation;
    return w;
  endfunction

  // word source and model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (word_valid && word_ready && rst_ni) begin
      if (cfg.run) begin
        expected_q.push_back(model_word(word));
        processed++;
      end else begin
        discarded++;
      end
      if (words_left > 0) words_left--;
    end
    if (!rst_ni) begin
      word_valid <= 1'b0;
    end else if (!word_valid || word_ready) begin
      if (driver_on && words_left > 0 && $urandom_range(99) < valid_pct) begin
        word_valid <= 1'b1;
        word <= random_word();
      end else begin
        word_valid <= 1'b0;
        word <= mod_word_t'($bits(mod_word_t)'($urandom));
      end
    end
  end

  // sample sink and compare
  always @(posedge clk) begin
    if (sample_valid && sample_ready && rst_ni) begin
      received++;
      if (expected_q.size() == 0) begin
        $display("unexpected sample %p", sample);
        errors++;
      end else begin
        stream_sample_t want;
        want = expected_q.pop_front();
        if (sample.flags.clip) clipped++;
        if (sample.flags.test) injected++;
        if (sample !== want) begin
          if (errors < 10) $display("cycle %0d: got %p, expected %p", cycle, sample, want);
          errors++;
        end
      end
    end
    sample_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);
    if (overrun) begin
      $display("overrun strobe");
      errors++;
    end
  end

  task automatic run_words(int unsigned count);
    words_left = count;
    driver_on  = 1'b1;
    wait (words_left == 0);
    driver_on = 1'b0;
  endtask

  task automatic drain();
    repeat (4) @(posedge clk);
    while (expected_q.size() != 0 || word_valid) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic set_run(bit run);
    @(posedge clk);
    cfg.run <= run;
    if (run && !cfg.run) clear_model();
  endtask

  task automatic pulse_reset(int unsigned cycles);
    @(posedge clk);
    rst_ni <= 1'b0;
    @(posedge clk);
    expected_q.delete();
    clear_model();
    resets++;
    repeat (cycles) @(posedge clk);
    rst_ni <= 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words_per_phase)) words_per_phase = 4000;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 60;
    void'($urandom(seed));
    cycle_limit = 64'(words_per_phase) * 100 + 100_000;
    make_coef();
    clear_model();
    cfg = '0;
    cfg.run = 1'b1;
    #0.5 rst_ni = 1'b0;

    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;

    // streams in order, then in random order with same-stream runs
    stream_mode = 0;
    run_words(words_per_phase);
    stream_mode = 1;
    run_words(words_per_phase);
    drain();

    // injection on some streams, with other masks and values for odd words
    for (int p = 0; p < 2; p++) begin
      inject_mask[p] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      inject_sample[p] = sample_t'($urandom);
    end
    inject_enable = 2'b11;
    run_words(words_per_phase / 4);
    drain();
    inject_enable = 2'b01;
    run_words(words_per_phase / 8);
    drain();
    inject_enable = '0;

    // stop and restart in mid traffic
    fork
      run_words(words_per_phase);
      begin
        repeat (words_per_phase / 2) @(posedge clk);
        set_run(1'b0);
        repeat ($urandom_range(200, 20)) @(posedge clk);
        set_run(1'b1);
      end
    join
    drain();

    // reset in mid traffic, twice
    repeat (2) begin
      fork
        run_words(words_per_phase);
        begin
          repeat ($urandom_range(words_per_phase, words_per_phase / 4)) @(posedge clk);
          pulse_reset($urandom_range(6, 1));
        end
      join
      drain();
    end

    // full speed at the end
    valid_pct   = 100;
    ready_pct   = 100;
    stream_mode = 0;
    run_words(words_per_phase);
    drain();

    $display("processed %0d, discarded %0d, received %0d, clipped %0d, injected %0d, resets %0d",
             processed, discarded, received, clipped, injected, resets);
    if (errors == 0 && received > 0 && clipped > 0 && injected > 0 && expected_q.size() == 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
