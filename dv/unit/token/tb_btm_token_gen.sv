module tb_btm_token_gen;
  import btm_pkg::*;

  localparam int unsigned LinearShortDelay = 63 << 16;
  localparam int unsigned LinearLongDelay = 255 << 16;
  localparam int unsigned MaxDelay = 24'hff_ffff;
  localparam int unsigned LeadTicks = 12;
  localparam int unsigned StepBase = 48;
  // bounds on the time token_valid stays low once the token's contexts are held
  localparam int unsigned WaitBound = 16;
  localparam int unsigned RestartWaitBound = 4 * ContextDepth + 32;
  localparam int unsigned OccupancyLimit = ContextDepth - 8;

  typedef struct {
    bit          run;
    int unsigned rate;
    bit          bank;
    int unsigned period_ms;
    int unsigned intervals;
  } segment_t;

  typedef struct {
    grid_token_t token;
    int          interval;
    int          projected;
    int          need;
    bit          restart;
  } expected_t;

  logic          clk = 1'b0;
  logic          rst_n = 1'b1;
  logic          ctx_valid = 1'b0;
  interval_ctx_t ctx_in = '0;
  cfg_t          cfg_gen                    [2];
  bank_cfg_t     bank_cfg                   [2];
  logic          token_valid;
  grid_token_t   token;
  logic          token_ready = 1'b0;
  logic          overrun;

  // test controls
  string         test_name = "rate0";
  int unsigned   seed = 1;
  longint        max_cycles = 2_000_000;
  int unsigned   ready_pct = 60;
  int unsigned   late_pct = 10;
  int unsigned   margin_min = 10;
  int unsigned   margin_max = 30;
  int unsigned   gap_min = 3;
  int unsigned   gap_max = 12;

  // scenario and model
  segment_t      segments                   [$];
  interval_ctx_t ctxs                       [$];
  int unsigned   ctx_rate                   [$];
  int unsigned   ctx_delay                  [$];
  int unsigned   ctx_length                 [$];
  int            ctx_segment                [$];
  expected_t     expected                   [$];
  int            push_at                    [$];
  int            token_end                  [$];
  int unsigned   bank_delay                 [2];
  int unsigned   bank_length                [2];

  // run state
  int            errors = 0;
  longint        cycles = 0;
  int            pushed = 0;
  int            accepted = 0;
  int            first_open = 0;
  longint        last_push_cycle = 0;
  int unsigned   push_gap = 0;
  int            push_margin = 0;
  bit            push_late = 1'b0;
  longint        late_since = -1;
  int unsigned   late_wait = 0;
  longint        pushed_cycle               [$];
  longint        accept_cycle = 0;
  bit            valid_seen = 1'b0;
  int unsigned   max_wait = 0;
  int unsigned   max_restart_wait = 0;
  int unsigned   peak_count = 0;
  int unsigned   idle_peak_count = 0;
  int            late_pushes = 0;
  int            waits_seen = 0;
  int            stalls = 0;
  bit            in_reset = 1'b0;
  int            reset_after = -1;
  bit            flood = 1'b0;
  int            flood_limit = ContextDepth;
  int            overruns = 0;

  always #1.2207 clk = ~clk;

  btm_token_gen dut (
      .clk          (clk),
      .rst_ni       (rst_n),
      .ctx_valid_i  (ctx_valid),
      .ctx_i        (ctx_in),
      .cfg_gen_i    (cfg_gen),
      .bank_cfg_i   (bank_cfg),
      .token_valid_o(token_valid),
      .token_o      (token),
      .token_ready_i(token_ready),
      .overrun_o    (overrun)
  );

  // 64-bit random
  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic longint signed random_range(longint signed low, longint signed high);
    logic [63:0] span;
    span = 64'(high - low + 1);
    return low + longint'(random64() % span);
  endfunction

  // slew after k base ticks, from the grid time document
  function automatic logic signed [95:0] slew_after(interval_ctx_t c, logic [63:0] k);
    logic signed [95:0] slew;
    logic signed [95:0] magnitude;
    logic signed [95:0] rest;
    slew = 96'(c.slew);
    magnitude = (slew < 0) ? -slew : slew;
    rest = magnitude - $signed(96'(k) * 96'(c.slew_rate));
    if (rest < 0) rest = '0;
    return (slew < 0) ? -rest : rest;
  endfunction

  // tick length at base offset kf, grown by the drift every base tick: the local one (shift 32) and
  // the mean from the interval's start (shift 33), modulo 2^56
  function automatic logic [TickLenW-1:0] drifted_length(interval_ctx_t c, logic [63:0] kf,
                                                         int shift);
    logic signed [127:0] product;
    logic [127:0] sum;
    product = $signed({64'h0, kf}) * $signed({{88{c.drift[39]}}, c.drift});
    sum = 128'(c.tick_length) + 128'(product >>> shift);
    return sum[TickLenW-1:0];
  endfunction

  // local position of base offset kf (16 fraction bits) in an interval
  function automatic logic [63:0] grid_position(interval_ctx_t c, logic [63:0] kf);
    logic [127:0] product;
    logic signed [127:0] slew_term;
    logic [127:0] sum;
    product = 128'(kf) * 128'(drifted_length(c, kf, 33));
    slew_term = 128'(slew_after(c, kf >> 16) >>> 8);
    sum = 128'(c.position) + (product >> 32) + 128'(slew_term);
    return sum[63:0];
  endfunction

  // expected tokens of the whole scenario, in order
  task automatic build_model();
    int total;
    int step_left;
    bit triggered       [int];
    bit prev_run;
    bit prev_generation;
    total = ctxs.size();
    expected.delete();
    token_end.delete();
    step_left = 0;
    prev_run = 1'b0;
    prev_generation = 1'b0;
    for (int j = 0; j < total; j++) begin
      int unsigned r;
      int unsigned ticks;
      logic [63:0] d0;
      bit restart;
      r = ctx_rate[j];
      ticks = ctxs[j].base_ticks >> r;
      d0 = 64'(LeadTicks * 65536 + ctx_delay[j]);
      restart = !prev_run || ctxs[j].epoch || ctxs[j].generation != prev_generation;
      if (ctxs[j].run && ticks != 0) begin
        for (int m = 0; m < ticks; m++) begin
          logic [63:0] bf;
          int jp;
          bit last;
          expected_t e;
          logic signed [95:0] tick_slew;
          logic signed [95:0] tick_magnitude;
          bf = ((64'(m) << 16) + d0) << r;
          jp = j;
          while (jp < total && bf >= (64'(ctxs[jp].base_ticks) << 16)) begin
            bf -= 64'(ctxs[jp].base_ticks) << 16;
            jp++;
          end
          if (jp >= total) begin
            token_end.push_back(expected.size());
            return;
          end
          last = (m == ticks - 1) && ctxs[j+1].epoch;
          e.token = '0;
          e.token.position = grid_position(ctxs[jp], bf);
          e.token.tick_length = TokenTickLenW'(drifted_length(ctxs[jp], bf, 32) >> 16);
          e.token.generation = ctxs[j].generation;
          e.token.last = last;
          e.token.tag.label = ctxs[j].label;
          e.token.tag.index = IndexW'(m / 4);
          e.token.tag.epoch = ctxs[j].epoch && m < 4;
          e.token.tag.holdover = ctxs[j].holdover;
          tick_slew = slew_after(ctxs[j], 64'(m) << r);
          tick_magnitude = (tick_slew < 0) ? -tick_slew : tick_slew;
          e.token.tag.slewing = tick_magnitude > $signed(96'(ctxs[j].slew_limit) << 8);
          e.token.tag.locked = ctxs[j].locked && !e.token.tag.slewing;
          if (ctxs[jp].step && !triggered.exists(jp)) begin
            triggered[jp] = 1'b1;
            step_left = StepBase + 2 * ctx_length[j];
          end
          e.token.tag.step = (step_left > 0);
          if (step_left > 0) step_left--;
          e.interval = j;
          e.projected = jp;
          e.need = (m == ticks - 1) ? ((jp > j + 1) ? jp : j + 1) : jp;
          e.restart = (m == 0) && restart;
          expected.push_back(e);
        end
        prev_run = 1'b1;
        prev_generation = ctxs[j].generation;
      end else begin
        prev_run = 1'b0;
      end
      token_end.push_back(expected.size());
    end
  endtask

  // when each context may be pushed: before the first token that needs it
  task automatic build_pacing();
    int total;
    int k;
    total = ctxs.size();
    push_at.delete();
    while (token_end.size() < total) token_end.push_back(expected.size());
    k = 0;
    for (int j = 0; j < total; j++) begin
      while (k < expected.size() && expected[k].need < j) k++;
      push_at.push_back(k);
    end
  endtask

  // contexts of a servo at the pulse rate: offset within +/-50 ppm, slow drift, jitter, slews
  task automatic build_contexts(
      input logic [63:0] start_position, input int slew_at[$], input longint signed slew_value[$],
      input int step_at[$], input int holdover_from, input int holdover_to, input int label_jump_at,
      input logic [31:0] label_jump, input logic [SlewRateW-1:0] slew_rate);
    logic [63:0] position;
    logic [TickLenW-1:0] tick_length;
    longint signed drift;
    logic signed [SlewW-1:0] slew;
    logic [31:0] label;
    bit generation;
    int index;
    interval_ctx_t previous;
    ctxs.delete();
    ctx_rate.delete();
    ctx_delay.delete();
    ctx_length.delete();
    ctx_segment.delete();
    position = start_position;
    tick_length = NominalTickLength +
        TickLenW'(random_range(-64'sd900_000_000_000, 64'sd900_000_000_000));
    drift = random_range(-2_000_000, 2_000_000);
    slew = '0;
    label = 32'd1_000 + $urandom_range(5000);
    generation = $urandom_range(1);
    index = 0;
    previous = '0;
    for (int s = 0; s < segments.size(); s++) begin
      if (s > 0) generation = ~generation;
      for (int i = 0; i < segments[s].intervals; i++) begin
        interval_ctx_t c;
        c = '0;
        if (index > 0) begin
          logic [127:0] advance;
          logic signed [95:0] decayed;
          advance = 128'(previous.base_ticks) * 128'(previous.tick_length + TickLenW'(drift / 2));
          advance = advance >> 16;
          position = position + advance[63:0] + 64'(random_range(-60_000_000, 60_000_000));
          decayed = slew_after(previous, 64'(previous.base_ticks));
          slew = decayed[SlewW-1:0];
          tick_length = tick_length + TickLenW'(drift);
          label = label + 1;
        end
        foreach (slew_at[n]) begin
          if (slew_at[n] == index) slew = SlewW'(slew_value[n]);
        end
        if (index == label_jump_at) label = label_jump;
        c.step = 1'b0;
        foreach (step_at[n]) c.step |= (step_at[n] == index);
        if (c.step) begin
          slew = '0;
          position = position + 64'(random_range(-64'sd3_000_000_000, 64'sd3_000_000_000)) * 7;
        end
        c.position = position;
        c.tick_length = tick_length;

        // drift per base tick of a servo, now and then any 40-bit value and both limits
        c.drift = 40'(drift * 65536 / longint'(16 * segments[s].period_ms));
        if ($urandom_range(7) == 0) c.drift = 40'(random64());
        if (index == 5) c.drift = {1'b1, 39'h0};
        if (index == 6) c.drift = {1'b0, {39{1'b1}}};

        // tick lengths that wrap past 2^56 and below 0 within the interval
        if (index == 7) begin
          c.tick_length = ~TickLenW'(1 << 16);
          c.drift = {1'b0, {39{1'b1}}};
        end
        if (index == 8) begin
          c.tick_length = TickLenW'(1 << 10);
          c.drift = {1'b1, 39'h0};
        end
        c.slew = slew;
        c.slew_rate = slew_rate;
        c.slew_limit = DefaultSlewLimit;
        c.base_ticks = BaseTicksW'(16 * segments[s].period_ms);
        c.label = label;
        c.generation = generation;
        c.run = segments[s].run;
        c.epoch = (i == 0);
        c.holdover = (index >= holdover_from && index <= holdover_to);
        c.locked = !c.holdover && index >= 3 && !(slew > $signed(48'(DefaultSlewLimit) << 8) ||
                                                  -slew > $signed(48'(DefaultSlewLimit) << 8));
        ctxs.push_back(c);
        ctx_rate.push_back(segments[s].rate);
        ctx_delay.push_back(bank_delay[segments[s].bank]);
        ctx_length.push_back(bank_length[segments[s].bank]);
        ctx_segment.push_back(s);
        previous = c;
        index++;
      end
    end
  endtask

  function automatic cfg_t segment_cfg(int s, bit generation);
    cfg_t c;
    c = '0;
    c.run = segments[s].run;
    c.rate = RateW'(segments[s].rate);
    c.bank = segments[s].bank;
    c.phase_offset = DefaultPhaseOffset;
    c.pulse_period_ms = PulsePeriodW'(segments[s].period_ms);
    c.generation = generation;
    return c;
  endfunction

  // scenario per test
  task automatic build_scenario(string name, int variant);
    int slew_at[$];
    longint signed slew_value[$];
    int step_at[$];
    int holdover_from;
    int holdover_to;
    int label_jump_at;
    logic [63:0] start;
    logic [SlewRateW-1:0] slew_rate;
    int unsigned r;
    int unsigned shortest;
    segments.delete();
    slew_at.delete();
    slew_value.delete();
    bank_delay[0] = LinearShortDelay;
    bank_length[0] = 64;
    bank_delay[1] = LinearLongDelay;
    bank_length[1] = 256;
    start = random64();
    slew_rate = DefaultSlewRate;
    step_at.delete();
    holdover_from = -1;
    holdover_to   = -1;
    label_jump_at = -1;
    if (name.substr(0, 3) == "rate") begin
      // shortest pulse period, a bank change, then a longer period
      r = name.substr(4, 4).atoi();
      shortest = (r <= 2) ? 1 : (1 << (r - 2));
      segments.push_back('{1'b1, r, 1'b0, shortest, 40});
      segments.push_back('{1'b1, r, 1'b1, shortest, 40});
      segments.push_back('{1'b1, r, 1'b0, 3 * shortest, 30});
      segments.push_back('{1'b0, r, 1'b0, shortest, 80});
      slew_at = '{4, 44};
      slew_value = '{64'sd3_100_000_000, -64'sd2_700_000_000};
      step_at = '{26, 100};
      holdover_from = 20;
      holdover_to = 23;
      label_jump_at = 30;
      if (r == 0) start = 64'hffff_fff0_0000_0000 + random64() % (64'd1 << 36);
      if (r >= 3) slew_rate = DefaultSlewRate * 4;
    end else if (name == "epochs") begin
      // rate changes up and down, bank changes, a stop and a restart
      segments.push_back('{1'b1, 0, 1'b0, 1, 30});
      segments.push_back('{1'b1, 2, 1'b1, 1, 80});
      segments.push_back('{1'b1, 4, 1'b0, 4, 30});
      segments.push_back('{1'b0, 4, 1'b0, 4, 20});
      segments.push_back('{1'b1, 1, 1'b1, 1, 60});
      segments.push_back('{1'b1, 3, 1'b0, 2, 30});
      segments.push_back('{1'b0, 0, 1'b0, 1, 80});
      slew_at = '{10, 150};
      slew_value = '{-64'sd1_900_000_000, 64'sd2_500_000_000};
      step_at = '{215};
      holdover_from = 100;
      holdover_to = 104;
      label_jump_at = 120;
    end else if (name == "deep") begin
      // largest bank delay at r = 2 with 1 ms pulses, entered at an epoch with every context of
      // the walk already held
      bank_delay[1] = MaxDelay;
      segments.push_back('{1'b1, 2, 1'b0, 1, 60});
      segments.push_back('{1'b1, 2, 1'b1, 1, 160});
      segments.push_back('{1'b0, 2, 1'b1, 1, 90});
      slew_at = '{30, 130};
      slew_value = '{64'sd2_000_000_000, -64'sd2_400_000_000};
      step_at = '{150};
      label_jump_at = 60;
    end else if (name == "idle") begin
      // long stops before and after a short run
      segments.push_back('{1'b0, 0, 1'b0, 1, 300});
      segments.push_back('{1'b1, 2, 1'b1, 1, 100});
      segments.push_back('{1'b0, 2, 1'b0, 1, 300});
      step_at = '{380};
    end else if (name == "late") begin
      segments.push_back('{1'b1, 0, 1'b1, 1, 40});
      segments.push_back('{1'b1, 3, 1'b0, 2, 40});
      segments.push_back('{1'b0, 0, 1'b0, 1, 40});
      slew_at = '{8};
      slew_value = '{64'sd2_000_000_000};
      step_at = '{65};
    end else if (name == "throughput") begin
      segments.push_back('{1'b1, 0, 1'b0, 1, 40});
      segments.push_back('{1'b1, 2, 1'b1, 1, 100});
      segments.push_back('{1'b1, 4, 1'b0, 4, 40});
      segments.push_back('{1'b1, 0, 1'b1, 1, 150});
      segments.push_back('{1'b0, 0, 1'b0, 1, 80});
      slew_at = '{5};
      slew_value = '{64'sd3_000_000_000};
      // two steps one pointer wrap apart
      step_at = '{20, 276};
    end else if (name == "field") begin
      // 1 s pulses as in the field, the widest tick counts and offsets
      segments.push_back('{1'b1, 0, 1'b1, 1000, 3});
      segments.push_back('{1'b1, 4, 1'b0, 1000, 2});
      segments.push_back('{1'b0, 0, 1'b0, 1000, 2});
      slew_at = '{1};
      slew_value = '{-64'sd90_000_000_000};
      step_at = '{2};
      holdover_from = 4;
      holdover_to = 4;
      label_jump_at = 3;
    end else if (name == "overrun") begin
      segments.push_back('{1'b1, 0, 1'b0, 1, 200});
    end else if (name == "reset") begin
      segments.push_back('{1'b1, variant == 0 ? 1 : 2, 1'b1, 1, 60});
      segments.push_back('{1'b1, 0, 1'b0, 1, 40});
      segments.push_back('{1'b0, 0, 1'b0, 1, 80});
      slew_at = '{7};
      slew_value = '{-64'sd2_200_000_000};
      step_at = '{70};
    end else begin
      $fatal(1, "unknown test %s", name);
    end
    bank_cfg[0] = '{
        mode: ModeLinear,
        length: TapsW'(bank_length[0]),
        delay: BankDelayW'(bank_delay[0])
    };
    bank_cfg[1] = '{
        mode: ModeLinear,
        length: TapsW'(bank_length[1]),
        delay: BankDelayW'(bank_delay[1])
    };
    build_contexts(start, slew_at, slew_value, step_at, holdover_from, holdover_to, label_jump_at,
                   32'd1_800_000_000, slew_rate);
    build_model();
    build_pacing();
    begin
      int flag_count[7];
      flag_count = '{default: 0};
      foreach (expected[k]) begin
        flag_count[0] += int'(expected[k].token.last);
        flag_count[1] += int'(expected[k].token.tag.epoch);
        flag_count[2] += int'(expected[k].token.tag.locked);
        flag_count[3] += int'(expected[k].token.tag.holdover);
        flag_count[4] += int'(expected[k].token.tag.slewing);
        flag_count[5] += int'(expected[k].token.tag.step);
        flag_count[6] += int'(expected[k].restart);
      end
      $display("scenario %s/%0d: %0d contexts, %0d tokens", name, variant, ctxs.size(),
               expected.size());
      $display(
          "  flags: last %0d epoch %0d locked %0d holdover %0d slewing %0d step %0d, restarts %0d",
          flag_count[0], flag_count[1], flag_count[2], flag_count[3], flag_count[4], flag_count[5],
          flag_count[6]);
    end
  endtask

  function automatic void new_push_plan();
    push_gap = $urandom_range(gap_max, gap_min);
    push_margin = $urandom_range(margin_max, margin_min);
    push_late = ($urandom_range(99) < late_pct);
    late_wait = $urandom_range(60, 15);
    late_since = -1;
  endfunction

  function automatic void clear_run();
    pushed = 0;
    accepted = 0;
    first_open = 0;
    valid_seen = 1'b0;
    pushed_cycle.delete();
    accept_cycle = cycles;
    last_push_cycle = cycles - 1000;
    new_push_plan();
  endfunction

  // pusher: contexts in order, paced against token consumption like a servo in real time
  always @(negedge clk) begin
    ctx_valid <= 1'b0;
    if (!in_reset && rst_n && pushed < ctxs.size()) begin
      bit allowed;
      int j;
      j = pushed;
      while (first_open < ctxs.size() && accepted >= token_end[first_open]) first_open++;
      allowed = (j - first_open) < int'(OccupancyLimit) && (cycles - last_push_cycle) >= push_gap;
      if (flood) begin
        allowed = (cycles - last_push_cycle) >= 2 && pushed < flood_limit;
      end else if (push_late) begin
        if (accepted >= push_at[j]) begin
          if (late_since < 0) late_since = cycles;
          allowed &= (cycles - late_since) >= late_wait;
        end else begin
          allowed = 1'b0;
        end
      end else begin
        allowed &= accepted + push_margin >= push_at[j];
      end
      if (allowed) begin
        if (j == 0 || ctx_segment[j] != ctx_segment[j-1]) begin
          cfg_gen[ctxs[j].generation] <= segment_cfg(ctx_segment[j], ctxs[j].generation);
        end
        if (push_late && push_at[j] < expected.size() && accepted == push_at[j]) late_pushes++;
        ctx_valid <= 1'b1;
        ctx_in <= ctxs[j];
        pushed_cycle.push_back(cycles);
        pushed++;
        last_push_cycle = cycles;
        new_push_plan();
      end
    end
  end

  // consumer with random stalls
  always @(negedge clk) begin
    token_ready <= ($urandom_range(99) < ready_pct);
  end

  // token check, wait measurement and FIFO occupancy
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n && overrun) overruns++;
    if (cycles > max_cycles) $fatal(1, "watchdog: %0d cycles", cycles);
    if (rst_n && !in_reset) begin
      if (32'(dut.count) > peak_count) peak_count = 32'(dut.count);
      if (token_valid && !valid_seen) begin
        valid_seen = 1'b1;
        if (accepted >= expected.size()) begin
          $error("token beyond the %0d expected: label %0d index %0d", expected.size(),
                 token.tag.label, token.tag.index);
          errors++;
        end else begin
          longint ready_at;
          int unsigned waited;
          expected_t e;
          e = expected[accepted];
          if (e.need >= pushed) begin
            $error("token %0d made before context %0d was pushed", accepted, e.need);
            errors++;
          end else begin
            ready_at = accept_cycle;
            if (pushed_cycle[e.need] > ready_at) ready_at = pushed_cycle[e.need];
            waited = int'(cycles - ready_at);
            if (e.restart) begin
              if (waited > max_restart_wait) max_restart_wait = waited;
            end else if (waited > max_wait) begin
              max_wait = waited;
            end
          end
        end
      end
      if (token_valid && !token_ready) stalls++;
      if (token_valid && token_ready) begin
        if (accepted < expected.size()) begin
          expected_t e;
          e = expected[accepted];
          if (token !== e.token) begin
            errors++;
            if (errors < 20) begin
              $display("  context  pos %h len %h drift %h", ctxs[e.projected].position,
                       ctxs[e.projected].tick_length, ctxs[e.projected].drift);
              $display("  got      pos %h len %h gen %b last %b tag %p", token.position,
                       token.tick_length, token.generation, token.last, token.tag);
              $display("  expected pos %h len %h gen %b last %b tag %p", e.token.position,
                       e.token.tick_length, e.token.generation, e.token.last, e.token.tag);
              $error("token %0d (interval %0d tick of label %0d, projected into %0d) differs",
                     accepted, e.interval, e.token.tag.label, e.projected);
            end
          end
        end
        accepted <= accepted + 1;
        accept_cycle <= cycles;
        valid_seen = 1'b0;
        if (reset_after >= 0 && accepted + 1 == reset_after) in_reset = 1'b1;
      end
    end
  end

  // idle stretches: once the last running interval is done and the contexts pushed ahead of it
  // are drained, every further context must be dropped as it arrives
  bit idle_drained = 1'b0;
  always @(posedge clk) begin
    if (rst_n && !in_reset && pushed > 0 && !ctxs[pushed-1].run &&
        accepted >= token_end[pushed-1]) begin
      if (32'(dut.count) <= 1) idle_drained = 1'b1;
      if (idle_drained && 32'(dut.count) > idle_peak_count) idle_peak_count = 32'(dut.count);
    end else begin
      idle_drained = 1'b0;
    end
  end

  task automatic run_to_end();
    longint quiet;
    quiet = 0;
    while (quiet < 400) begin
      @(posedge clk);
      if (accepted >= expected.size() && pushed >= ctxs.size()) quiet++;
      if (in_reset) return;
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("late_pct=%d", late_pct));
    void'($urandom(seed));
    if (test_name == "late") late_pct = 100;
    if (test_name == "throughput") begin
      ready_pct  = 100;
      late_pct   = 0;
      margin_min = 40;
      margin_max = 60;
    end
    if (test_name == "deep") begin
      ready_pct  = 25;
      late_pct   = 0;
      margin_min = 150;
      margin_max = 250;
    end
    if (test_name == "idle") begin
      gap_min  = 4;
      late_pct = 0;
    end
    cfg_gen[0] = '0;
    cfg_gen[1] = '0;
    cfg_gen[1].generation = 1'b1;

    // power-on reset with a falling edge
    #1 rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (10) @(negedge clk);

    if (test_name == "overrun") begin
      // a push into a full FIFO is a design error: strobed once, dropped, and the FIFO stays full;
      // the two assertions that flag it are off for this part
      build_scenario("overrun", 0);
      clear_run();
      flood = 1'b1;
      ready_pct = 0;
      rst_n = 1'b1;
      in_reset = 1'b0;
      while (pushed < ContextDepth) @(posedge clk);
      repeat (20) @(posedge clk);
      $assertoff;
      flood_limit = ContextDepth + 1;
      while (pushed <= ContextDepth) @(posedge clk);
      repeat (20) @(posedge clk);
      if (overruns != 1 || 32'(dut.count) != ContextDepth) begin
        $error("overrun strobes %0d, FIFO count %0d after a push into a full FIFO", overruns,
               dut.count);
        errors++;
      end
      $display("overrun strobes %0d, FIFO count %0d", overruns, dut.count);
      @(negedge clk);
      in_reset = 1'b1;
      rst_n = 1'b0;
      repeat (5) @(negedge clk);
      $asserton;
      flood = 1'b0;
      ready_pct = 60;
      build_scenario("rate0", 1);
      clear_run();
      rst_n = 1'b1;
      in_reset = 1'b0;
    end else if (test_name == "reset") begin
      // first stream cut by a reset in mid-traffic, second stream from the first cycle after it
      build_scenario("reset", 0);
      reset_after = expected.size() / 2;
      clear_run();
      rst_n = 1'b1;
      in_reset = 1'b0;
      while (!in_reset) @(posedge clk);
      $display("reset after %0d of %0d tokens, %0d contexts pushed", accepted, expected.size(),
               pushed);
      reset_after = -1;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (5) @(negedge clk);
      build_scenario("reset", 1);
      clear_run();
      last_push_cycle = cycles - 1000;
      push_gap = 0;
      push_late = 1'b0;
      push_margin = 1000;
      rst_n = 1'b1;
      in_reset = 1'b0;
    end else begin
      build_scenario(test_name, 0);
      clear_run();
      rst_n = 1'b1;
      in_reset = 1'b0;
    end
    run_to_end();

    if (accepted != expected.size()) begin
      $error("%0d tokens accepted, %0d expected", accepted, expected.size());
      errors++;
    end
    if (max_wait > WaitBound) begin
      $error("token_valid low for %0d cycles with its contexts held (bound %0d)", max_wait,
             WaitBound);
      errors++;
    end
    if (max_restart_wait > RestartWaitBound) begin
      $error("first token after a restart waited %0d cycles", max_restart_wait);
      errors++;
    end
    if (test_name == "idle" && idle_peak_count > 2) begin
      $error("%0d contexts held while nothing runs", idle_peak_count);
      errors++;
    end
    if (test_name == "deep" && peak_count < 67) begin
      $error("deepest lead held only %0d contexts", peak_count);
      errors++;
    end
    if (test_name == "deep" && max_restart_wait < 3 * 60) begin
      $error("the epoch walk over the deepest lead was not exercised (%0d cycles)",
             max_restart_wait);
      errors++;
    end
    if (test_name == "late" && late_pushes == 0) begin
      $error("no context was pushed while the generator waited for it");
      errors++;
    end
    $display("tokens %0d, contexts %0d, cycles %0d, stalled cycles %0d, late pushes %0d", accepted,
             ctxs.size(), cycles, stalls, late_pushes);
    $display("peak FIFO count %0d, idle peak %0d, longest wait %0d, after a restart %0d",
             peak_count, idle_peak_count, max_wait, max_restart_wait);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
