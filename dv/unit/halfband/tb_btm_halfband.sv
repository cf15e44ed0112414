module tb_btm_halfband;
  import btm_pkg::*;

  parameter int unsigned NumStreams = 6;

  // model constants, from the arithmetic in doc/halfband.rst
  localparam int unsigned Guard = 6;
  localparam int unsigned MaxHistory = 32;
  localparam int unsigned NumStages = 6;
  localparam int unsigned H6 = 5;
  localparam longint Offset = longint'(1) << 24;

  typedef struct {
    int sample;
    sample_flags_t flags;
    bit            generation;
    tick_tag_t     tag;
    bit            optional;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  cfg_t cfg;
  cfg_t cfg_gen[2];

  logic droop_valid = 1'b0;
  stream_sample_t droop_data;
  logic droop_ready;
  logic local_valid;
  stream_sample_t local_data;
  logic local_ready = 1'b0;
  logic grid_in_valid = 1'b0;
  grid_sample_t grid_in;
  logic grid_in_ready;
  logic grid_out_valid;
  grid_sample_t grid_out;
  logic grid_out_ready = 1'b0;
  logic overrun;

  always #1.2207 clk = ~clk;

  btm_halfband #(
      .NumStreams(NumStreams)
  ) u_dut (
      .clk          (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .cfg_gen_i    (cfg_gen),
      .droop_valid_i(droop_valid),
      .droop_i      (droop_data),
      .droop_ready_o(droop_ready),
      .local_valid_o(local_valid),
      .local_o      (local_data),
      .local_ready_i(local_ready),
      .grid_valid_i (grid_in_valid),
      .grid_i       (grid_in),
      .grid_ready_o (grid_in_ready),
      .grid_valid_o (grid_out_valid),
      .grid_o       (grid_out),
      .grid_ready_i (grid_out_ready),
      .overrun_o    (overrun)
  );

  // test settings
  int unsigned seed = 1;
  int unsigned rate = 0;
  int unsigned bursts = 20;
  int unsigned pace = 2;
  int unsigned local_stall = 0;
  int unsigned grid_stall = 30;
  int unsigned max_cycles = 2_000_000;
  int unsigned rate_changes = 0;
  int unsigned resets = 0;
  int unsigned stops = 0;
  int unsigned check_bound = 0;
  int unsigned back_to_back = 0;
  int unsigned verbose = 0;
  int unsigned event_at[];
  bit grid_hold;
  bit droop_hold;
  bit force_ready;

  // model state
  int model_history[NumStreams][NumStages][MaxHistory];
  sample_flags_t model_flags[NumStreams][NumStages][MaxHistory];
  int unsigned model_count[NumStreams][NumStages];
  bit model_h6_generation[NumStreams];
  int unsigned model_rate;
  bit model_generation;
  bit model_running;
  expect_t expect_local[NumStreams][$];
  expect_t expect_grid[NumStreams][$];

  // stimulus state
  stream_sample_t droop_queue[$];
  grid_sample_t grid_queue[$];
  int unsigned droop_gap;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned local_seen;
  int unsigned grid_seen;
  int unsigned clip_seen;
  int unsigned tag_counter;
  real worst_error;

  // burst measurement
  longint unsigned burst_start;
  longint unsigned burst_last;
  int unsigned burst_h6;
  int unsigned burst_stall;
  bit stalled;
  int unsigned low_run;
  int unsigned low_run_max;
  int unsigned burst_time_max;
  bit burst_open;

  // model

  function automatic int pairs_of(int unsigned stage);
    return (stage == H6) ? (btm_coef_pkg::H6Taps + 1) / 4 : (btm_coef_pkg::HbTaps + 1) / 4;
  endfunction

  function automatic int frac_of(int unsigned stage);
    return (stage == H6) ? btm_coef_pkg::H6FracBits : btm_coef_pkg::HbFracBits;
  endfunction

  function automatic longint coef_of(int unsigned stage, int k);
    if (k == pairs_of(stage)) begin
      return (stage == H6) ? longint'(btm_coef_pkg::H6Centre) : longint'(btm_coef_pkg::HbCentre);
    end
    return (stage == H6) ? longint'(btm_coef_pkg::H6Coef[k]) : longint'(btm_coef_pkg::HbCoef[k]);
  endfunction

  // digit j of coefficient k: +1, -1 or 0
  function automatic int digit_of(int unsigned stage, int k, int j);
    longint value;
    int d;
    if (k < pairs_of(stage)) begin
      if (stage == H6) begin
        if (btm_coef_pkg::H6CsdPos[k][j]) return 1;
        if (btm_coef_pkg::H6CsdNeg[k][j]) return -1;
      end else begin
        if (btm_coef_pkg::HbCsdPos[k][j]) return 1;
        if (btm_coef_pkg::HbCsdNeg[k][j]) return -1;
      end
      return 0;
    end
    // centre: canonical signed digits, lowest first
    value = coef_of(stage, k);
    for (int i = 0; i <= j; i++) begin
      d = 0;
      if ((value & 1) != 0) d = ((value & 3) == 1) ? 1 : -1;
      value = (value - d) / 2;
      if (i == j) return d;
    end
    return 0;
  endfunction

  // sign offsets, ones of negative digits, rounding and truncation estimate
  function automatic longint constant_of(int unsigned stage);
    int keep;
    longint twice;
    keep  = frac_of(stage) - Guard;
    twice = longint'(1) << frac_of(stage);
    for (int k = 0; k <= pairs_of(stage); k++) begin
      for (int j = 0; j < 32; j++) begin
        int d;
        d = digit_of(stage, k, j);
        if (d != 0) begin
          twice -= 2 * (Offset << j);
          if (d < 0) twice += 2 * (longint'(1) << j);
          for (int b = 0; b < 25; b++) if (b + j < keep) twice += longint'(1) << (b + j);
        end
      end
    end
    return (twice + (longint'(1) << keep)) >>> (keep + 1);
  endfunction

  function automatic longint kept(longint value, int shift, int keep);
    if (shift >= keep) return value << (shift - keep);
    return value >> (keep - shift);
  endfunction

  // one output from history (newest at 0)
  function automatic void compute(int unsigned stream, int unsigned stage, output int result,
                                  output sample_flags_t flags);
    int k_max;
    int centre;
    int keep;
    longint total;
    longint pair;
    longint y;
    k_max  = pairs_of(stage);
    centre = 2 * k_max - 1;
    keep   = frac_of(stage) - Guard;
    total  = constant_of(stage);
    flags  = model_flags[stream][stage][centre];
    for (int i = 0; i <= 2 * centre; i += 2) flags |= model_flags[stream][stage][i];
    for (int k = 0; k <= k_max; k++) begin
      if (k < k_max) begin
        pair = longint'(model_history[stream][stage][centre-(2*k+1)]) +
            longint'(model_history[stream][stage][centre+(2*k+1)]);
      end else begin
        pair = longint'(model_history[stream][stage][centre]);
      end
      for (int j = 0; j < 32; j++) begin
        int d;
        d = digit_of(stage, k, j);
        if (d > 0) total += kept(pair + Offset, j, keep);
        if (d < 0) total += kept(Offset - 1 - pair, j, keep);
      end
    end
    if (total >= (longint'(1) << 31) || total < -(longint'(1) << 31)) begin
      $display("model sum out of range at stream %0d stage %0d", stream, stage);
      errors++;
    end
    y = total >>> Guard;

    // against the exact filter: within one lsb before saturation
    begin
      real ideal;
      ideal = 0.0;
      for (int k = 0; k < k_max; k++) begin
        ideal += real'(coef_of(stage, k)) * (real'(model_history[stream][stage][centre-(2*k+1)]) +
                                             real'(model_history[stream][stage][centre+(2*k+1)]));
      end
      ideal += real'(coef_of(stage, k_max)) * real'(model_history[stream][stage][centre]);
      ideal = ideal / real'(longint'(1) << frac_of(stage));
      if (ideal - real'(y) > 1.0 || real'(y) - ideal > 1.0) begin
        $display("model output %0d is %f from the exact filter", y, real'(y) - ideal);
        errors++;
      end
      if (ideal - real'(y) > worst_error) worst_error = ideal - real'(y);
      if (real'(y) - ideal > worst_error) worst_error = real'(y) - ideal;
    end

    if (y > 8388607) begin
      y = 8388607;
      flags.clip = 1'b1;
    end else if (y < -8388608) begin
      y = -8388608;
      flags.clip = 1'b1;
    end
    result = int'(y);
  endfunction

  function automatic void model_clear(int unsigned first, int unsigned last);
    for (int s = 0; s < NumStreams; s++) begin
      for (int unsigned t = first; t <= last; t++) begin
        model_count[s][t] = 0;
        for (int i = 0; i < MaxHistory; i++) begin
          model_history[s][t][i] = 0;
          model_flags[s][t][i]   = '0;
        end
      end
      if (last == H6) model_h6_generation[s] = 1'b0;
    end
  endfunction

  // returns 1 when this input completes a pair
  function automatic bit model_step(int unsigned stream, int unsigned stage, int sample,
                                    sample_flags_t flags, output int result,
                                    output sample_flags_t result_flags);
    for (int i = MaxHistory - 1; i > 0; i--) begin
      model_history[stream][stage][i] = model_history[stream][stage][i-1];
      model_flags[stream][stage][i]   = model_flags[stream][stage][i-1];
    end
    model_history[stream][stage][0] = sample;
    model_flags[stream][stage][0]   = flags;
    model_count[stream][stage]++;
    result = 0;
    result_flags = '0;
    if (model_count[stream][stage][0] != 1'b0) return 1'b0;
    compute(stream, stage, result, result_flags);
    return 1'b1;
  endfunction

  function automatic void model_droop(stream_sample_t in);
    int value;
    sample_flags_t flags;
    expect_t e;
    value = int'(in.sample);
    flags = in.flags;
    for (int unsigned stage = 0; stage <= model_rate; stage++) begin
      if (!model_step(in.stream, stage, value, flags, value, flags)) return;
    end
    e.sample = value;
    e.flags = flags;
    e.generation = in.generation;
    e.tag = '0;
    e.optional = 1'b0;
    if (verbose) $display("%0d: model local %0d", cycle, value);
    expect_local[in.stream].push_back(e);
  endfunction

  function automatic void model_grid(grid_sample_t in);
    int value;
    sample_flags_t flags;
    expect_t e;
    if (!cfg_gen[in.generation].run) return;
    if (in.generation != model_h6_generation[in.stream]) begin
      model_count[in.stream][H6] = 0;
      for (int i = 0; i < MaxHistory; i++) begin
        model_history[in.stream][H6][i] = 0;
        model_flags[in.stream][H6][i]   = '0;
      end
      model_h6_generation[in.stream] = in.generation;
    end
    if (!model_step(in.stream, H6, int'(in.sample), in.flags, value, flags)) return;
    e.sample = value;
    e.flags = flags;
    e.generation = in.generation;
    e.tag = in.tag;
    e.optional = 1'b0;
    expect_grid[in.stream].push_back(e);
  endfunction

  // outputs still owed may be lost from here on
  function automatic void expect_optional();
    for (int s = 0; s < NumStreams; s++) begin
      foreach (expect_local[s][i]) expect_local[s][i].optional = 1'b1;
      foreach (expect_grid[s][i]) expect_grid[s][i].optional = 1'b1;
    end
  endfunction

  function automatic void expect_flush();
    for (int s = 0; s < NumStreams; s++) begin
      expect_local[s].delete();
      expect_grid[s].delete();
    end
  endfunction

  function automatic bit same(expect_t e, int sample, sample_flags_t flags, bit generation,
                              tick_tag_t tag);
    return e.sample == sample && e.flags == flags && e.generation == generation && e.tag == tag;
  endfunction

  // a lost optional output drops the rest of its block
  task automatic check(input bit grid, input int stream, input int sample,
                       input sample_flags_t flags, input bit generation, input tick_tag_t tag);
    expect_t head;
    int size;
    size = grid ? expect_grid[stream].size() : expect_local[stream].size();
    if (size > 0) begin
      head = grid ? expect_grid[stream][0] : expect_local[stream][0];
      if (head.optional && !same(head, sample, flags, generation, tag)) begin
        while (size > 0 && head.optional) begin
          if (grid) void'(expect_grid[stream].pop_front());
          else void'(expect_local[stream].pop_front());
          size--;
          if (size > 0) head = grid ? expect_grid[stream][0] : expect_local[stream][0];
        end
      end
    end
    if (size == 0) begin
      $display("%0d: unexpected %s output stream %0d sample %0d", cycle, grid ? "grid" : "local",
               stream, sample);
      errors++;
      return;
    end
    if (!same(head, sample, flags, generation, tag)) begin
      $display(
          "%0d: %s mismatch stream %0d: got %0d flags %b gen %0d, expected %0d flags %b gen %0d",
          cycle, grid ? "grid" : "local", stream, sample, flags, generation, head.sample,
          head.flags, head.generation);
      errors++;
    end
    if (grid) void'(expect_grid[stream].pop_front());
    else void'(expect_local[stream].pop_front());
  endtask

  function automatic int owed();
    int n;
    n = 0;
    for (int s = 0; s < NumStreams; s++) begin
      foreach (expect_local[s][i]) n += int'(!expect_local[s][i].optional);
      foreach (expect_grid[s][i]) n += int'(!expect_grid[s][i].optional);
    end
    return n;
  endfunction

  // bus models

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      droop_valid <= 1'b0;
      grid_in_valid <= 1'b0;
      local_ready <= 1'b0;
      grid_out_ready <= 1'b0;
      droop_gap = 0;
    end else begin
      // droop side
      if (droop_valid && droop_ready) begin
        if (verbose) begin
          $display("%0d: droop in %0d gen %0d running %0d", cycle, droop_data.sample,
                   droop_data.generation, model_running);
        end
        if (model_running && droop_data.generation == model_generation) model_droop(droop_data);
        droop_valid <= 1'b0;
        droop_gap  = pace - 1;
        burst_last = cycle;
      end else if (droop_gap > 0) begin
        droop_gap--;
      end
      if (droop_valid && !droop_ready) begin
        low_run++;
        if (low_run > low_run_max) low_run_max = low_run;
      end else begin
        low_run = 0;
      end
      if ((!droop_valid || droop_ready) && droop_gap == 0 && droop_queue.size() > 0 &&
          !droop_hold) begin
        droop_data  <= droop_queue.pop_front();
        droop_valid <= 1'b1;
      end

      // local output, looped into the H6 input with a fresh tag
      if (local_valid && local_ready) begin
        grid_sample_t g;
        if (verbose) $display("%0d: dut local %0d", cycle, local_data.sample);
        check(1'b0, local_data.stream, int'(local_data.sample), local_data.flags,
              local_data.generation, '0);
        local_seen++;
        g.stream = local_data.stream;
        g.sample = local_data.sample;
        g.flags = local_data.flags;
        g.generation = local_data.generation;
        g.tag = '{
            label: $urandom,
            index: tag_counter,
            epoch: 1'($urandom),
            locked: 1'b1,
            holdover: 1'b0,
            slewing: 1'b0,
            step: 1'($urandom)
        };
        tag_counter++;
        grid_queue.push_back(g);
      end
      if (local_valid && !local_ready) begin
        burst_stall++;
        if (!stalled) burst_stall += 2;
      end
      stalled = local_valid && !local_ready;
      local_ready <= force_ready || ($urandom_range(99) >= local_stall);

      if (grid_in_valid && grid_in_ready) begin
        if (model_running) model_grid(grid_in);
        grid_in_valid <= 1'b0;
        burst_h6++;
      end
      if ((!grid_in_valid || grid_in_ready) && grid_queue.size() > 0 && model_running &&
          !grid_hold && $urandom_range(
              3
          ) != 0) begin
        grid_in <= grid_queue.pop_front();
        grid_in_valid <= 1'b1;
      end

      if (grid_out_valid && grid_out_ready) begin
        check(1'b1, grid_out.stream, int'(grid_out.sample), grid_out.flags, grid_out.generation,
              grid_out.tag);
        grid_seen++;
        if (grid_out.flags.clip) clip_seen++;
      end
      grid_out_ready <= force_ready || ($urandom_range(99) >= grid_stall);
    end
  end

  // sequences

  function automatic stream_sample_t make_sample(int unsigned stream, int unsigned kind);
    stream_sample_t s;
    s.stream = StreamW'(stream);
    case (kind)
      0: s.sample = sample_t'($urandom);
      1: s.sample = SampleMax;
      2: s.sample = SampleMin;
      default: s.sample = sample_t'($signed($urandom_range(2000)) - 1000);
    endcase
    s.flags = ($urandom_range(199) == 0) ? sample_flags_t'($urandom) : '0;
    s.generation = cfg.generation;
    return s;
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_droop_idle();
    while (droop_queue.size() > 0 || droop_valid) @(posedge clk);
  endtask

  // quiet: nothing owed and no activity for a while
  task automatic wait_quiet();
    int unsigned idle;
    idle = 0;
    while (idle < 64) begin
      @(posedge clk);
      if (local_valid || grid_out_valid || grid_in_valid || grid_queue.size() > 0 || droop_valid)
        idle = 0;
      else idle++;
    end
  endtask

  task automatic wait_ready();
    while (!droop_ready) @(posedge clk);
  endtask

  task automatic apply(bit run, int unsigned new_rate);
    cfg_t c;
    c = cfg;
    c.run = run;
    c.rate = RateW'(new_rate);
    c.generation = !cfg.generation;
    cfg_gen[c.generation] <= c;
    cfg <= c;
  endtask

  task automatic send_burst(int unsigned first, int unsigned last, int unsigned kind);
    for (int unsigned s = first; s <= last; s++) droop_queue.push_back(make_sample(s, kind));
  endtask

  // half of the epochs hold the H6 input, so an H1 to H5 job is the last before the sweep
  task automatic change_rate(int unsigned new_rate);
    bit hold;
    hold = 1'($urandom);
    if (hold) begin
      grid_hold = 1'b1;
      while (grid_in_valid) @(posedge clk);
      wait_cycles(12);
    end
    apply(1'b1, new_rate);
    @(posedge clk);
    expect_optional();
    model_clear(0, H6 - 1);
    model_rate = new_rate;
    model_generation = cfg.generation;
    $display("%0d: rate %0d, generation %0d", cycle, new_rate, cfg.generation);
    if (hold) begin
      wait_cycles(NumStreams + 16);
      grid_hold = 1'b0;
    end
  endtask

  task automatic reset_now();
    rst_n <= 1'b0;
    droop_queue.delete();
    grid_queue.delete();
    wait_cycles(3);
    expect_flush();
    model_clear(0, H6);
    cfg.generation <= 1'b0;
    cfg_gen[0] <= '{run: 1'b1, rate: RateW'(model_rate), default: '0};
    cfg <= '{run: 1'b1, rate: RateW'(model_rate), default: '0};
    model_generation = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    wait_ready();
    $display("%0d: reset done", cycle);
  endtask

  function automatic void expect_drop_optional();
    for (int s = 0; s < NumStreams; s++) begin
      while (expect_local[s].size() > 0 && expect_local[s][0].optional) begin
        void'(expect_local[s].pop_front());
      end
      while (expect_grid[s].size() > 0 && expect_grid[s][0].optional) begin
        void'(expect_grid[s].pop_front());
      end
    end
  endfunction

  // a stop of one cycle, a few cycles or a while; the short ones end with jobs in flight.
  // Outputs made before the stop drain before new inputs, so none is taken for a new one.
  task automatic stop_and_start();
    int unsigned length;
    int unsigned idle;
    length = $urandom_range(2);
    force_ready = 1'b1;
    if (length == 0) begin
      droop_hold = 1'b1;
      apply(1'b0, model_rate);
      @(posedge clk);
      apply(1'b1, model_rate);
    end else begin
      apply(1'b0, model_rate);
    end
    @(posedge clk);
    model_running = 1'b0;
    expect_optional();
    grid_queue.delete();
    if (length != 0) begin
      if (length == 1) droop_queue.delete();
      else wait_cycles($urandom_range(200, 20));
      wait_droop_idle();
      apply(1'b1, model_rate);
      @(posedge clk);
    end
    model_clear(0, H6);
    model_generation = cfg.generation;
    droop_hold = 1'b1;
    while (droop_ready) @(posedge clk);
    wait_ready();
    idle = 0;
    while (idle < 4) begin
      @(posedge clk);
      idle = (local_valid || grid_out_valid) ? 0 : idle + 1;
    end
    expect_drop_optional();
    model_running = 1'b1;
    droop_hold = 1'b0;
    force_ready = 1'b0;
    $display("%0d: restarted after a stop of kind %0d, generation %0d", cycle, length,
             cfg.generation);
  endtask

  function automatic void schedule(int unsigned kind, int unsigned count, int unsigned phase);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned b;
      b = (bursts * (4 * i + phase)) / (4 * count + 4);
      while (b < bursts - 1 && event_at[b] != 0) b++;
      event_at[b] = kind;
    end
  endfunction

  // one burst per call, with events placed inside it
  task automatic run_burst(int unsigned b);
    int unsigned kind;
    int unsigned cut;
    kind = ($urandom_range(9) == 0) ? $urandom_range(3, 1) : 0;
    if (kind == 3) kind = 0;
    if (!back_to_back) wait_quiet();
    burst_start = cycle;
    burst_last = cycle;
    burst_h6 = 0;
    burst_stall = 0;
    burst_open = 1'b1;
    cut = $urandom_range(NumStreams - 1);
    if (event_at[b] == 1) begin
      // the epoch lands inside the burst
      send_burst(0, cut, kind);
      wait_droop_idle();
      change_rate($urandom_range(MaxRate));
      burst_open = 1'b0;
      if (cut < NumStreams - 1) send_burst(cut + 1, NumStreams - 1, kind);
    end else if (event_at[b] == 2) begin
      send_burst(0, NumStreams - 1, kind);
      wait_cycles($urandom_range(2 * NumStreams + 40, 3));
      stop_and_start();
      burst_open = 1'b0;
    end else if (event_at[b] == 3) begin
      send_burst(0, NumStreams - 1, kind);
      wait_cycles($urandom_range(2 * NumStreams + 40, 3));
      reset_now();
      burst_open = 1'b0;
    end else begin
      send_burst(0, NumStreams - 1, kind);
    end
    wait_droop_idle();
    if (burst_open && check_bound != 0) begin
      int unsigned limit;
      int unsigned taken;
      // bound from the specification, with each local stall's length plus two cycles
      limit = 2 * (NumStreams * (model_rate + 1) + burst_h6) + 16 + burst_stall;
      taken = int'(burst_last - burst_start);
      if (taken > burst_time_max) burst_time_max = taken;
      if (taken > limit) begin
        $display("%0d: burst took %0d cycles, bound %0d", cycle, taken, limit);
        errors++;
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("bursts=%d", bursts));
    void'($value$plusargs("pace=%d", pace));
    void'($value$plusargs("local_stall=%d", local_stall));
    void'($value$plusargs("grid_stall=%d", grid_stall));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("rate_changes=%d", rate_changes));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("stops=%d", stops));
    void'($value$plusargs("check_bound=%d", check_bound));
    void'($value$plusargs("back_to_back=%d", back_to_back));
    void'($value$plusargs("verbose=%d", verbose));
    void'($urandom(seed));

    // rate changes, stops and resets spread over the run, never two in one burst
    event_at = new[bursts];
    foreach (event_at[b]) event_at[b] = 0;
    schedule(1, rate_changes, 2);
    schedule(2, stops, 4);
    schedule(3, resets, 3);

    model_rate = rate;
    model_generation = 1'b0;
    model_running = 1'b1;
    model_clear(0, H6);
    cfg = '{run: 1'b1, rate: RateW'(rate), default: '0};
    cfg_gen[0] = cfg;
    cfg_gen[1] = cfg;
    cfg_gen[1].generation = 1'b1;

    // a falling edge before the first clock, as the reset is asynchronous
    #0.1 rst_n = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
    wait_ready();
    $display("%0d: sweep done, %0d streams, rate %0d", cycle, NumStreams, rate);

    for (int unsigned b = 0; b < bursts; b++) run_burst(b);

    // drain everything owed
    begin
      longint unsigned limit;
      limit = cycle + 20 * NumStreams + 20_000;
      while (owed() > 0 && cycle < limit) @(posedge clk);
      wait_quiet();
    end

    for (int s = 0; s < NumStreams; s++) begin
      foreach (expect_local[s][i]) begin
        if (!expect_local[s][i].optional) begin
          $display("local output of stream %0d never came: %0d", s, expect_local[s][i].sample);
          errors++;
        end
      end
      foreach (expect_grid[s][i]) begin
        if (!expect_grid[s][i].optional) begin
          $display("grid output of stream %0d never came: %0d", s, expect_grid[s][i].sample);
          errors++;
        end
      end
    end

    $display("%0d cycles, %0d local and %0d grid outputs checked, %0d clipped", cycle, local_seen,
             grid_seen, clip_seen);
    $display("largest distance of the model from the exact filter %f lsb", worst_error);
    if (check_bound != 0) begin
      $display("longest burst %0d cycles, longest droop_ready_o low %0d cycles", burst_time_max,
               low_run_max);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
