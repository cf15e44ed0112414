module tb_btm_droop;
  import btm_pkg::*;
  import btm_coef_pkg::*;

  parameter int unsigned NumStreams = 5;

  localparam int unsigned Taps = DroopTaps;
  localparam int unsigned Half = Taps / 2;
  localparam int unsigned Frac = DroopFracBits;
  localparam int unsigned Guard = DroopGuardBits;
  localparam int unsigned Low = Frac - Guard;
  localparam int unsigned SumW = DroopSumW;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned FullHold = 40;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  cfg_t cfg;
  logic in_valid = 1'b0;
  stream_sample_t in_data;
  logic in_ready;
  logic out_valid;
  stream_sample_t out_data;
  logic out_ready = 1'b0;
  logic overrun;

  // reference model state, index 0 is the newest sample
  longint coef[Taps];
  longint sum_const;
  longint window[MaxStreams][Taps];
  sample_flags_t flag_window[MaxStreams][Taps];
  longint unsigned input_count[MaxStreams];
  stream_sample_t expected_q[$];

  // stimulus settings
  int unsigned seed;
  int unsigned inputs_per_phase;
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned stream_mode;
  bit driver_on = 1'b0;
  int unsigned inputs_left = 0;
  int unsigned next_stream = 0;
  bit stream_generation[MaxStreams];
  int unsigned generation_changes = 0;
  int pattern_pos[MaxStreams];
  int pattern_sign[MaxStreams];

  longint unsigned cycle = 0;
  longint unsigned cycle_limit;
  int errors = 0;
  int unsigned received = 0;
  int unsigned processed = 0;
  int unsigned discarded = 0;
  int unsigned clipped = 0;
  int unsigned resets = 0;
  longint max_deviation = 0;
  int unsigned deviations = 0;
  int unsigned outputs = 0;
  real error_power = 0.0;
  int unsigned full_stalls = 0;
  int unsigned full_seen = 0;
  bit release_watch = 1'b0;
  longint unsigned release_take = 0;
  longint unsigned release_give = 0;
  real rounding_power = 0.0;

  always #1.2207 clk = ~clk;

  btm_droop #(
      .NumStreams(NumStreams)
  ) u_dut (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg),
      .in_valid_i (in_valid),
      .in_i       (in_data),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_o      (out_data),
      .out_ready_i(out_ready),
      .overrun_o  (overrun)
  );

  // coefficients from the csd digits, and the tree constant in half units
  function automatic void make_coef();
    longint twice;
    twice = longint'(1) << Frac;
    for (int k = 0; k < Half; k++) begin
      coef[k] = 0;
      for (int j = 0; j < DroopCoefW; j++) begin
        if (DroopCsdPos[k][j] && DroopCsdNeg[k][j])
          $fatal(1, "digit %0d of tap %0d both signs", j, k);
        if (j > 0 && (DroopCsdPos[k][j] | DroopCsdNeg[k][j]) &&
            (DroopCsdPos[k][j-1] | DroopCsdNeg[k][j-1]))
          $fatal(1, "adjacent digits in tap %0d", k);
        if (DroopCsdPos[k][j] || DroopCsdNeg[k][j]) begin
          coef[k] += DroopCsdPos[k][j] ? (longint'(1) << j) : -(longint'(1) << j);
          twice -= longint'(1) << (SampleW + 1 + j);
          if (DroopCsdNeg[k][j]) twice += longint'(1) << (j + 1);
          if (j < Low) begin
            int unsigned bits;
            bits = (Low - j < SampleW + 1) ? Low - j : SampleW + 1;
            twice += ((longint'(1) << bits) - 1) << j;
          end
        end
      end
      if (coef[k] != longint'(DroopCoef[k])) $fatal(1, "csd of tap %0d is not the coefficient", k);
      coef[Taps-1-k] = coef[k];
    end
    sum_const = (twice + (longint'(1) << Low)) >>> (Low + 1);
    sum_const &= (longint'(1) << SumW) - 1;
    if (sum_const != longint'(DroopSumConst))
      $fatal(1, "tree constant %h, package %h", sum_const, DroopSumConst);
  endfunction

  function automatic void clear_model();
    for (int s = 0; s < MaxStreams; s++) begin
      for (int k = 0; k < Taps; k++) begin
        window[s][k] = 0;
        flag_window[s][k] = NoFlags;
      end
      input_count[s] = 0;
    end
  endfunction

  function automatic longint tree_row(longint pair, int unsigned shift, bit negate);
    longint row;
    row = pair & ((longint'(1) << (SampleW + 1)) - 1);
    if (negate) row = ~row & ((longint'(1) << (SampleW + 1)) - 1);
    row ^= longint'(1) << SampleW;
    row = row << shift;
    return (row >> Low) & ((longint'(1) << SumW) - 1);
  endfunction

  function automatic void model_input(stream_sample_t in);
    int s;
    longint sum;
    longint exact;
    longint ideal;
    longint value;
    stream_sample_t out;
    s = in.stream;
    for (int k = Taps - 1; k > 0; k--) begin
      window[s][k] = window[s][k-1];
      flag_window[s][k] = flag_window[s][k-1];
    end
    window[s][0] = longint'(in.sample);
    flag_window[s][0] = in.flags;
    input_count[s]++;
    if (input_count[s] % 2 != 0) return;

    sum   = sum_const;
    exact = 0;
    for (int k = 0; k < Half; k++) begin
      longint pair;
      pair = window[s][k] + window[s][Taps-1-k];
      exact += coef[k] * pair;
      for (int j = 0; j < DroopCoefW; j++) begin
        if (DroopCsdPos[k][j]) sum += tree_row(pair, j, 1'b0);
        if (DroopCsdNeg[k][j]) sum += tree_row(pair, j, 1'b1);
      end
    end
    sum &= (longint'(1) << SumW) - 1;
    if (sum >= (longint'(1) << (SumW - 1))) sum -= longint'(1) << SumW;
    value = sum >>> Guard;

    ideal = (exact + (longint'(1) << (Frac - 1))) >>> Frac;
    outputs++;
    if (value != ideal) deviations++;
    error_power += (real'(value) - real'(exact) / 2.0 ** Frac) ** 2;
    rounding_power += (real'(ideal) - real'(exact) / 2.0 ** Frac) ** 2;
    if (value - ideal > max_deviation) max_deviation = value - ideal;
    if (ideal - value > max_deviation) max_deviation = ideal - value;

    out.stream = in.stream;
    out.generation = in.generation;
    out.flags = NoFlags;
    for (int k = 0; k < Taps; k++) out.flags |= flag_window[s][k];
    if (value > longint'(SampleMax)) begin
      out.sample = SampleMax;
      out.flags.clip = 1'b1;
    end else if (value < longint'(SampleMin)) begin
      out.sample = SampleMin;
      out.flags.clip = 1'b1;
    end else begin
      out.sample = sample_t'(value);
    end
    expected_q.push_back(out);
  endfunction

  function automatic stream_sample_t random_input();
    stream_sample_t in;
    int s;
    int unsigned kind;
    if (stream_mode == 0) begin
      s = next_stream;
      next_stream = (next_stream + 1 == NumStreams) ? 0 : next_stream + 1;
    end else begin
      s = $urandom_range(NumStreams - 1);
    end
    in.stream = StreamW'(s);
    // runs that line up full scale with the coefficient signs drive the output into saturation
    if (pattern_pos[s] < 0 && $urandom_range(99) < 1) begin
      pattern_pos[s]  = 0;
      pattern_sign[s] = $urandom_range(1) ? 1 : -1;
    end
    kind = $urandom_range(99);
    if (pattern_pos[s] >= 0) begin
      bit positive;
      positive = (coef[Taps-1-pattern_pos[s]] >= 0) == (pattern_sign[s] > 0);
      in.sample = positive ? SampleMax : SampleMin;
      pattern_pos[s] = (pattern_pos[s] + 1 == Taps) ? -1 : pattern_pos[s] + 1;
    end else if (kind < 10) begin
      in.sample = $urandom_range(1) ? SampleMax : SampleMin;
    end else if (kind < 30) begin
      in.sample = sample_t'($signed(12'($urandom)));
    end else begin
      in.sample = sample_t'($urandom);
    end
    in.flags = NoFlags;
    for (int f = 0; f < $bits(sample_flags_t); f++) in.flags[f] = ($urandom_range(999) < 5);
    // a generation starts at an even word index, so only on the first input of a pair
    if ((input_count[s] % 2 == 0) && ($urandom_range(499) == 0)) begin
      stream_generation[s] = ~stream_generation[s];
      generation_changes++;
    end
    in.generation = stream_generation[s];
    return in;
  endfunction

  // sample source and model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (in_valid && in_ready && rst_ni) begin
      if (cfg.run) begin
        model_input(in_data);
        processed++;
        if (release_watch && release_take == 0) release_take = cycle;
      end else begin
        discarded++;
      end
      if (inputs_left > 0) inputs_left--;
    end
    if (!rst_ni) begin
      in_valid <= 1'b0;
    end else if (!in_valid || in_ready) begin
      if (driver_on && inputs_left > 0 && $urandom_range(99) < valid_pct) begin
        in_valid <= 1'b1;
        in_data  <= random_input();
      end else begin
        in_valid <= 1'b0;
        in_data  <= stream_sample_t'($bits(stream_sample_t)'({$urandom, $urandom}));
      end
    end
  end

  // output sink and compare
  always @(posedge clk) begin
    if (out_valid && out_ready && rst_ni) begin
      received++;
      if (release_watch && release_give == 0) release_give = cycle;
      if (expected_q.size() == 0) begin
        $display("unexpected output %p", out_data);
        errors++;
      end else begin
        stream_sample_t want;
        want = expected_q.pop_front();
        if (out_data.flags.clip) clipped++;
        if (out_data !== want) begin
          if (errors < 10) $display("cycle %0d: got %p, expected %p", cycle, out_data, want);
          errors++;
        end
      end
    end
    out_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);
    if (overrun) begin
      $display("overrun strobe");
      errors++;
    end
  end

  task automatic run_inputs(int unsigned count);
    inputs_left = count;
    driver_on   = 1'b1;
    wait (inputs_left == 0);
    driver_on = 1'b0;
  endtask

  task automatic drain();
    repeat (4) @(posedge clk);
    while (expected_q.size() != 0 || in_valid) @(posedge clk);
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

  function automatic int unsigned odd_streams();
    odd_streams = 0;
    for (int s = 0; s < NumStreams; s++) odd_streams += 32'(input_count[s] % 2);
  endfunction

  // output held until the input waits on 8 held outputs, then released
  task automatic fill_queue();
    int unsigned taken;
    int unsigned given;
    int unsigned odd_before;
    int unsigned held;
    longint unsigned start;
    ready_pct = 0;
    repeat (2) @(posedge clk);
    taken = processed;
    given = received;
    odd_before = odd_streams();
    start = cycle;
    inputs_left = 4 * QueueDepth + 2 * NumStreams;
    driver_on = 1'b1;
    held = 0;
    while (held < FullHold && cycle < start + 2000) begin
      @(posedge clk);
      if (in_valid && !in_ready) held++;
      else held = 0;
    end
    driver_on = 1'b0;
    if (held < FullHold) begin
      $display("input never held with the output stalled");
      errors++;
    end

    // the credit counts every processed input and frees it at its output or drop
    if (expected_q.size() != QueueDepth || received != given ||
        processed - taken != 2 * QueueDepth + odd_streams() - odd_before) begin
      $display(
          "full queue: %0d outputs owed, %0d given, %0d inputs taken with %0d to %0d odd streams",
          expected_q.size(), received - given, processed - taken, odd_before, odd_streams());
      errors++;
    end else begin
      full_seen++;
    end

    // no input before an output frees an entry
    release_take = 0;
    release_give = 0;
    release_watch = 1'b1;
    ready_pct = 100;
    drain();
    release_watch = 1'b0;
    if (release_give == 0 || (release_take != 0 && release_take <= release_give)) begin
      $display("input taken in cycle %0d, first output after the stall in cycle %0d", release_take,
               release_give);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("inputs=%d", inputs_per_phase)) inputs_per_phase = 4000;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 60;
    void'($urandom(seed));
    cycle_limit = 64'(inputs_per_phase) * 100 + 100_000;
    make_coef();
    clear_model();
    foreach (pattern_pos[s]) pattern_pos[s] = -1;
    cfg = '0;
    cfg.run = 1'b1;
    #0.5 rst_ni = 1'b0;

    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;

    // short run of full queues only
    if ($value$plusargs("full_stalls=%d", full_stalls)) begin
      stream_mode = 0;
      valid_pct   = 100;
      repeat (full_stalls) begin
        fill_queue();
        run_inputs($urandom_range(2 * NumStreams, 1));
        drain();
      end
      $display("processed %0d, received %0d, full queues %0d of %0d", processed, received,
               full_seen, full_stalls);
      if (errors == 0 && full_seen == full_stalls && expected_q.size() == 0)
        $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // streams in order, then in random order with same-stream runs
    stream_mode = 0;
    run_inputs(inputs_per_phase);
    stream_mode = 1;
    run_inputs(inputs_per_phase);
    drain();

    // stop and restart in mid traffic
    fork
      run_inputs(inputs_per_phase);
      begin
        repeat (inputs_per_phase / 2) @(posedge clk);
        set_run(1'b0);
        repeat ($urandom_range(200, 20)) @(posedge clk);
        set_run(1'b1);
      end
    join
    drain();

    // reset in mid traffic, twice
    repeat (2) begin
      fork
        run_inputs(inputs_per_phase);
        begin
          repeat ($urandom_range(inputs_per_phase, inputs_per_phase / 4)) @(posedge clk);
          pulse_reset($urandom_range(6, 1));
        end
      join
      drain();
    end

    // full speed at the end
    valid_pct   = 100;
    ready_pct   = 100;
    stream_mode = 0;
    run_inputs(inputs_per_phase);
    drain();

    $display("processed %0d, discarded %0d, received %0d, clipped %0d, resets %0d", processed,
             discarded, received, clipped, resets);
    $display("generation changes %0d", generation_changes);
    $display("differences from the exactly rounded result: %0d of %0d outputs, largest %0d LSB",
             deviations, outputs, max_deviation);
    $display("output error power %.4f LSB^2, exact rounding %.4f LSB^2", error_power / outputs,
             rounding_power / outputs);
    if (errors == 0 && received > 0 && clipped > 0 && max_deviation <= 1 && expected_q.size() == 0 &&
        generation_changes > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
