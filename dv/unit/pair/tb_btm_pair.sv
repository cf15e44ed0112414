module tb_btm_pair;
  import btm_pkg::*;
  import btm_pair_model_pkg::*;

  parameter int unsigned NumChannels = 5;
  parameter int unsigned NumModulators = 2;

  localparam int unsigned NumStreams = NumChannels * NumModulators;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  cfg_t                              cfg;
  cfg_t                              cfg_gen                [         2];
  pair_cfg_t                         pair_cfg;
  logic            [NumChannels-1:0] converged = '0;
  logic                              in_valid = 1'b0;
  grid_sample_t                      in_data = '0;
  logic                              in_ready;
  logic            [    StreamW-1:0] health_stream;
  logic            [    HealthW-1:0] health = '0;
  logic                              out_valid;
  channel_sample_t                   out_data;
  logic                              out_ready = 1'b0;
  logic                              fallback;
  logic                              overrun;

  int unsigned                       seed = 1;
  longint                            max_cycles = 1_000_000;
  int unsigned                       ready_pct = 70;
  int unsigned                       gap_pct = 20;
  int                                errors = 0;
  longint                            cycles = 0;
  int                                checked = 0;
  int                                fallback_count = 0;
  int                                source_seen            [         4];
  int                                settling_seen = 0;
  int unsigned                       health_table           [NumStreams];
  channel_sample_t                   expected               [         $];
  pair_model                         model;
  int unsigned                       tick_label = 0;
  int unsigned                       tick_index = 0;
  logic                              generation = 1'b0;
  bit                                ignore_outputs = 1'b0;

  always #1.2207 clk = ~clk;

  btm_pair #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators),
      .Estimator    (1'b0)
  ) dut (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .cfg_gen_i           (cfg_gen),
      .pair_cfg_i          (pair_cfg),
      .lms_cfg_i           (btm_pair_pkg::DefaultLmsCfg),
      .converged_i         (converged),
      .in_valid_i          (in_valid),
      .in_i                (in_data),
      .in_ready_o          (in_ready),
      .health_stream_o     (health_stream),
      .health_i            (health),
      .out_valid_o         (out_valid),
      .out_o               (out_data),
      .out_ready_i         (out_ready),
      .fallback_o          (fallback),
      .trim_rd_en_i        (1'b0),
      .trim_rd_channel_i   ('0),
      .trim_rd_tick_i      ('0),
      .trim_o              (),
      .readout_rd_en_i     (1'b0),
      .readout_rd_channel_i('0),
      .readout_rd_select_i ('0),
      .readout_o           (),
      .overrun_o           (overrun)
  );

  // modulator health read port, one cycle of latency
  always @(posedge clk) health <= HealthW'(health_table[health_stream]);

  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // sink with random backpressure, checked against the model
  always @(negedge clk) begin
    out_ready = ($urandom_range(99) < ready_pct);
    if (rst_n && out_valid && out_ready && !ignore_outputs) check_output(out_data);
    if (rst_n && fallback) fallback_count++;
    if (rst_n && overrun) begin
      $display("ERROR: overrun strobe");
      errors++;
    end
  end

  function automatic void check_output(input channel_sample_t got);
    channel_sample_t want;
    if (expected.size() == 0) begin
      $display("ERROR: unexpected output channel %0d sample %0d", got.channel, got.sample);
      errors++;
      return;
    end
    want = expected.pop_front();
    checked++;
    source_seen[got.pair.source]++;
    if (got.pair.pair_settling) settling_seen++;
    if (got !== want) begin
      if (errors < 20) begin
        $display("ERROR: output %0d channel %0d: got sample %0d flags %b source %0d settling %b",
                 checked, got.channel, got.sample, got.flags, got.pair.source,
                 got.pair.pair_settling);
        $display("       expected channel %0d sample %0d flags %b source %0d settling %b",
                 want.channel, want.sample, want.flags, want.pair.source, want.pair.pair_settling);
      end
      errors++;
    end
  endfunction

  // sends one sample, holding it until the handshake
  task automatic send(input grid_sample_t sample);
    while ($urandom_range(99) < gap_pct) @(negedge clk);
    in_valid = 1'b1;
    in_data  = sample;
    while (!in_ready) @(negedge clk);
    @(negedge clk);
    in_valid = 1'b0;
    in_data  = '0;
  endtask

  function automatic sample_t draw_sample(input int unsigned span);
    int value;
    value = int'($urandom_range(2 * span)) - int'(span);
    if (value > 8388607) value = 8388607;
    if (value < -8388608) value = -8388608;
    return sample_t'(value);
  endfunction

  // one tick: per channel the A and B samples, their flags, and the model's output
  typedef struct {
    bit          a_bad[NumChannels];
    bit          b_bad[NumChannels];
    int          offset[NumChannels];
    int unsigned span;
    int unsigned noise;
    int unsigned flag_pct;
  } tick_plan_t;

  task automatic run_tick(input tick_plan_t plan, input bit running);
    grid_sample_t samples[NumStreams];
    tick_tag_t tag;
    tag = '0;
    tag.label = tick_label;
    tag.index = tick_index;
    tag.locked = tick_index[0];
    tag.step = (tick_index % 7 == 3);
    tick_index++;
    for (int c = 0; c < NumChannels; c++) begin
      for (int m = 0; m < NumModulators; m++) begin
        grid_sample_t s;
        int base;
        s = '0;
        s.stream = StreamW'(c * NumModulators + m);
        s.generation = generation;
        s.tag = tag;
        s.flags.clip = ($urandom_range(99) < plan.flag_pct);
        s.flags.test = ($urandom_range(99) < plan.flag_pct);
        s.flags.invalid = ($urandom_range(99) < plan.flag_pct);
        s.flags.unstable = (m == 0) ? plan.a_bad[c] : plan.b_bad[c];
        samples[c*NumModulators+m] = s;
      end
      samples[c*NumModulators].sample = draw_sample(plan.span);
      if (NumModulators == 2) begin
        int b;
        b = int'(samples[c*2].sample) + plan.offset[c] + int'($urandom_range(2 * plan.noise)) -
            int'(plan.noise);
        if (b > 8388607) b = 8388607;
        if (b < -8388608) b = -8388608;
        samples[c*2+1].sample = sample_t'(b);
      end
    end

    if (running) begin
      for (int c = 0; c < NumChannels; c++) begin
        grid_sample_t b;
        b = (NumModulators == 2) ? samples[c*2+1] : samples[c];
        expected.push_back(model.combine(
                           c,
                           samples[c*NumModulators],
                           b,
                           converged[c],
                           health_table[c*NumModulators],
                           health_table[c*NumModulators+NumModulators-1]
                           ));
      end
    end
    for (int s = 0; s < NumStreams; s++) send(samples[s]);
  endtask

  // waits until every expected output has left, so settings can change between ticks
  task automatic drain();
    int guard;
    guard = 0;
    while (expected.size() != 0) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) $fatal(1, "drain stuck with %0d outputs expected", expected.size());
    end
    repeat (4) @(negedge clk);
  endtask

  function automatic tick_plan_t quiet_plan();
    tick_plan_t plan;
    foreach (plan.a_bad[c]) begin
      plan.a_bad[c]  = 1'b0;
      plan.b_bad[c]  = 1'b0;
      plan.offset[c] = 0;
    end
    plan.span = 6_000_000;
    plan.noise = 2000;
    plan.flag_pct = 5;
    return plan;
  endfunction

  task automatic set_pair_cfg(input int length, input int limit, input int disagree_time);
    drain();
    pair_cfg.crossfade_length = 16'(length);
    pair_cfg.disagree_limit = 24'(limit);
    pair_cfg.disagree_time = 16'(disagree_time);
    model.crossfade_length = length;
    model.limit = limit;
    model.disagree_time = disagree_time;
    repeat (40) @(negedge clk);
  endtask

  task automatic set_converged(input logic [NumChannels-1:0] value);
    drain();
    converged = value;
  endtask

  task automatic set_run(input bit value);
    drain();
    cfg.run = value;
    cfg_gen[0].run = value;
    cfg_gen[1].run = value;
    if (value) model.restart_all();
    repeat (3) @(negedge clk);
  endtask

  task automatic do_reset(input bit in_traffic);
    if (in_traffic) begin
      // reset in the middle of a tick with outputs still queued
      grid_sample_t s;
      ignore_outputs = 1'b1;
      for (int i = 0; i < NumStreams / 2 + 1; i++) begin
        s = '0;
        s.stream = StreamW'(i);
        s.sample = draw_sample(1000);
        send(s);
      end
    end
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    model.restart_all();
    repeat (3) @(negedge clk);
    ignore_outputs = 1'b0;
    rst_n = 1'b1;
  endtask

  // directed sequence for two modulators per channel
  task automatic directed_pair();
    tick_plan_t plan;
    int ch_b;
    ch_b = (NumChannels > 1) ? 1 : 0;

    // start: A alone, settling
    plan = quiet_plan();
    repeat (6) run_tick(plan, 1'b1);

    // A of channel 0 unstable: B alone and still settling, then restart on A
    for (int i = 0; i < 5; i++) begin
      plan = quiet_plan();
      plan.a_bad[0] = 1'b1;
      if (ch_b != 0) plan.b_bad[ch_b] = 1'b1;
      run_tick(plan, 1'b1);
    end
    plan = quiet_plan();
    repeat (4) run_tick(plan, 1'b1);

    // converged: crossfade into the average, several lengths
    set_pair_cfg(7, 24'h08_0000, 20);
    set_converged('1);
    repeat (12) run_tick(plan, 1'b1);
    set_converged('0);
    repeat (2) run_tick(plan, 1'b1);
    set_pair_cfg(1, 24'h08_0000, 20);
    set_converged('1);
    repeat (3) run_tick(plan, 1'b1);

    // instability while averaging, then recovery restarts the pair
    plan = quiet_plan();
    plan.a_bad[0] = 1'b1;
    repeat (3) run_tick(plan, 1'b1);
    plan = quiet_plan();
    plan.b_bad[ch_b] = 1'b1;
    repeat (3) run_tick(plan, 1'b1);
    plan = quiet_plan();
    repeat (3) run_tick(plan, 1'b1);
    set_converged('0);
    repeat (2) run_tick(plan, 1'b1);

    // long crossfade interrupted by B going unstable
    set_pair_cfg(40, 24'h08_0000, 20);
    set_converged('1);
    repeat (10) run_tick(plan, 1'b1);
    plan.b_bad[0] = 1'b1;
    run_tick(plan, 1'b1);
    plan = quiet_plan();
    repeat (3) run_tick(plan, 1'b1);
    set_converged('0);
    set_converged('1);
    repeat (45) run_tick(plan, 1'b1);

    // sustained disagreement: the healthier stream is kept, A on a tie
    drain();
    for (int s = 0; s < NumStreams; s++) health_table[s] = 5;
    health_table[1] = 2;
    if (NumChannels > 2) health_table[4] = 9;
    plan = quiet_plan();
    foreach (plan.offset[c]) plan.offset[c] = 3_000_000;
    plan.span = 2_000_000;
    repeat (30) run_tick(plan, 1'b1);
    // held on the kept stream while converged stays set
    repeat (4) run_tick(plan, 1'b1);
    set_converged('0);
    run_tick(plan, 1'b1);
    plan = quiet_plan();
    set_pair_cfg(3, 24'h08_0000, 20);
    set_converged('1);
    repeat (8) run_tick(plan, 1'b1);

    // both unstable
    plan.a_bad[0] = 1'b1;
    plan.b_bad[0] = 1'b1;
    repeat (2) run_tick(plan, 1'b1);
    plan = quiet_plan();
    repeat (3) run_tick(plan, 1'b1);

    // a steady difference equal to the limit never counts, one above it does
    set_pair_cfg(3, 64, 5);
    plan = quiet_plan();
    plan.noise = 0;
    plan.span = 2_000_000;
    foreach (plan.offset[c]) plan.offset[c] = 64;
    repeat (120) run_tick(plan, 1'b1);
    set_pair_cfg(3, 63, 5);
    repeat (60) run_tick(plan, 1'b1);
  endtask

  // random instability, convergence, health and settings at full scale
  task automatic random_pair(input int ticks);
    tick_plan_t plan;
    int bad_a[NumChannels];
    int bad_b[NumChannels];
    foreach (bad_a[c]) begin
      bad_a[c] = 0;
      bad_b[c] = 0;
    end
    for (int t = 0; t < ticks; t++) begin
      if (t % 16 == 0) begin
        logic [NumChannels-1:0] conv;
        drain();
        conv = converged;
        for (int c = 0; c < NumChannels; c++) if ($urandom_range(99) < 30) conv[c] = ~conv[c];
        converged = conv;
        for (int s = 0; s < NumStreams; s++) health_table[s] = $urandom_range(15);
        if (t % 64 == 0) begin
          set_pair_cfg($urandom_range(1) ? $urandom_range(1, 12) : $urandom_range(0, 300),
                       $urandom_range(1) ? 24'h08_0000 : $urandom_range(24'hff_ffff),
                       $urandom_range(0, 30));
        end
      end
      plan = quiet_plan();
      plan.span = 8_400_000;
      plan.noise = (t % 50 < 25) ? 1000 : 4_000_000;
      plan.flag_pct = 10;
      for (int c = 0; c < NumChannels; c++) begin
        if (bad_a[c] == 0 && $urandom_range(99) < 3) bad_a[c] = $urandom_range(1, 6);
        if (bad_b[c] == 0 && $urandom_range(99) < 3) bad_b[c] = $urandom_range(1, 6);
        plan.a_bad[c] = (bad_a[c] != 0);
        plan.b_bad[c] = (bad_b[c] != 0);
        if (bad_a[c] != 0) bad_a[c]--;
        if (bad_b[c] != 0) bad_b[c]--;
        plan.offset[c] = ($urandom_range(99) < 10) ? int'($urandom_range(4_000_000)) : 0;
      end
      run_tick(plan, 1'b1);
    end
  endtask

  initial begin
    tick_plan_t plan;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($urandom(seed));
    model = new(NumChannels, NumModulators);
    foreach (source_seen[i]) source_seen[i] = 0;
    for (int s = 0; s < NumStreams; s++) health_table[s] = 0;

    cfg = '0;
    cfg.pulse_period_ms = 10'd1000;
    cfg_gen[0] = cfg;
    cfg_gen[1] = cfg;
    pair_cfg.crossfade_length = 16'd64;
    pair_cfg.disagree_limit = 24'h08_0000;
    pair_cfg.disagree_time = 16'd256;
    model.crossfade_length = 64;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // stopped: samples accepted and discarded
    plan = quiet_plan();
    repeat (2) run_tick(plan, 1'b0);
    set_run(1'b1);

    if (NumModulators == 2) begin
      directed_pair();
      random_pair(300);

      // stop in the middle of the stream, restart clears every channel
      set_run(1'b0);
      repeat (2) run_tick(plan, 1'b0);
      set_run(1'b1);
      repeat (4) run_tick(plan, 1'b1);

      // reset under traffic, then traffic from the first cycle after reset
      do_reset(1'b1);
      cfg.run = 1'b1;
      random_pair(40);
      drain();
      if (source_seen[SourceCrossfade] == 0 || source_seen[SourceAverage] == 0 ||
          source_seen[SourceB] == 0 || settling_seen == 0) begin
        $display("ERROR: a source was never seen: %p settling %0d", source_seen, settling_seen);
        errors++;
      end
    end else begin
      plan.flag_pct = 20;
      repeat (50) run_tick(plan, 1'b1);
      set_run(1'b0);
      repeat (2) run_tick(plan, 1'b0);
      set_run(1'b1);
      repeat (20) run_tick(plan, 1'b1);
      do_reset(1'b1);
      repeat (20) run_tick(plan, 1'b1);
      drain();
    end

    if (fallback_count != model.fallbacks) begin
      $display("ERROR: %0d fallback strobes, model %0d", fallback_count, model.fallbacks);
      errors++;
    end
    if (NumModulators == 2 && model.fallbacks == 0) begin
      $display("ERROR: no disagreement fallback was exercised");
      errors++;
    end
    $display(
        "checked %0d outputs (A %0d, B %0d, average %0d, crossfade %0d), %0d fallbacks, %0d cycles",
        checked, source_seen[0], source_seen[1], source_seen[2], source_seen[3], fallback_count,
        cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
