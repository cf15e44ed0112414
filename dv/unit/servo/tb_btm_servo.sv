module tb_btm_servo;
  import btm_pkg::*;
  import btm_servo_ref_pkg::*;

  localparam real Nominal = 1.024e6;
  localparam longint unsigned CyclesPerMs = 64'd409_600;
  localparam longint unsigned PeriodsPerMs = 64'd1_024;
  localparam longint unsigned DefaultWindowCycles = 64'd40_960;
  localparam int MissLimit = 3;
  localparam int EventGap = 700;
  localparam int PushBound = 2000;
  localparam real NoiseBudget = 4.4;
  localparam real PeakBudget = 18.5;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock edge, so the asynchronous reset acts on the power-up state
  initial #0.1 rst_ni = 1'b0;
  logic pulse_valid = 1'b0;
  pulse_t pulse = '0;
  logic holdover_enter = 1'b0;
  logic late_valid = 1'b0;
  pulse_t late = '0;
  cfg_t cfg;
  logic epoch = 1'b0;
  servo_cfg_t servo_cfg;
  logic ctx_valid;
  interval_ctx_t ctx;
  servo_status_t status;
  logic lock_lost;
  logic step;
  logic spacing_valid;
  logic [31:0] spacing_cycles;
  logic [31:0] spacing_periods;
  logic [PhaseW-1:0] spacing_phase;
  logic [BaseTicksW-1:0] spacing_ticks;
  logic inbox_ready;

  always #1.221 clk = ~clk;

  btm_servo dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .pulse_valid_i    (pulse_valid),
      .pulse_i          (pulse),
      .holdover_enter_i (holdover_enter),
      .late_valid_i     (late_valid),
      .late_i           (late),
      .cfg_i            (cfg),
      .epoch_i          (epoch),
      .servo_cfg_i      (servo_cfg),
      .ptp_i            (1'b0),
      .ptp_pulse_i      ('0),
      .ctx_valid_o      (ctx_valid),
      .ctx_o            (ctx),
      .status_o         (status),
      .lock_lost_o      (lock_lost),
      .step_o           (step),
      .spacing_valid_o  (spacing_valid),
      .spacing_cycles_o (spacing_cycles),
      .spacing_periods_o(spacing_periods),
      .spacing_phase_o  (spacing_phase),
      .spacing_ticks_o  (spacing_ticks),
      .inbox_ready_o    (inbox_ready)
  );

  // oscillator and gps model
  real y0;
  real drift_rate;
  real onset;
  real stop_at;
  real jump_at;
  real jump;
  real jitter_ns;
  real start_frac;
  longint unsigned start_int;

  // local periods ahead of nominal at gps time tau
  function automatic real deviation(real tau);
    real d;
    real ts;
    d = y0 * tau;
    if (onset > 0.0) begin
      if (tau < onset) d += drift_rate * tau * tau * tau / (6.0 * onset);
      else
        d += drift_rate * (onset * onset / 6.0 + onset / 2.0 * (tau - onset) +
                           (tau - onset) * (tau - onset) / 2.0);
    end else begin
      ts = (stop_at > 0.0 && tau > stop_at) ? stop_at : tau;
      d += drift_rate * ts * ts / 2.0 + drift_rate * ts * (tau - ts);
    end
    if (jump_at > 0.0 && tau > jump_at) d += jump;
    return Nominal * d;
  endfunction

  // integral of the drift profile's rate of change, for reports
  function automatic real slope_time(real tau);
    if (onset > 0.0) return (tau < onset) ? tau * tau / (2.0 * onset) : onset / 2.0 + (tau - onset);
    if (stop_at > 0.0 && tau > stop_at) return stop_at;
    return tau;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // pulse period, 1 s unless a test runs at 1 kHz
  int pulse_ms = 1000;
  longint unsigned window_cycles = DefaultWindowCycles;
  longint unsigned pulse_cycles = 64'd409_600_000;
  longint unsigned pulse_periods = 64'd1_024_000;
  real pulse_s = 1.0;

  // pulses from label_base on are pulse_ms apart, from ms_base milliseconds of gps time
  longint ms_base = 0;
  longint label_base = 0;
  int new_period_ms = 0;

  function automatic real pulse_time(longint n);
    return real'(n - label_base) * pulse_s + real'(ms_base) / 1000.0;
  endfunction

  // slot of pulse n, in cycles
  function automatic longint unsigned slot_of(longint n);
    real jit;
    real frac;
    jit  = gauss() * jitter_ns * 1e-9;
    frac = 400.0 * (start_frac + Nominal * jit + deviation(pulse_time(n) + jit));
    return 400 * start_int + CyclesPerMs * longint'(ms_base) +
        pulse_cycles * longint'(n - label_base) + longint'($ceil(frac));
  endfunction

  // bench state
  servo_ref model = new();
  interval_ctx_t expected[$];
  longint sent_cycle[$];
  longint cycle_count = 0;
  int errors = 0;
  int contexts = 0;
  int lock_losses = 0;
  int steps = 0;
  int strobe_lock_lost = 0;
  int strobe_step = 0;
  int first_lock = -1;
  int late_returns = 0;
  longint return_label = -1000000;
  real return_peak;
  real settled_peak;
  int returns = 0;
  int holdovers = 0;
  int max_latency = 0;
  bit measuring = 0;
  real error_sum;
  real error_square;
  real error_peak;
  longint error_count;
  real steady_square;
  real steady_peak;
  longint steady_count;
  interval_ctx_t last_ctx;
  int unsigned ctx_seen = 0;
  longint continuity_label = -1;
  bit continuity_after_late;
  real continuity_jump;

  always @(posedge clk) cycle_count++;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("error: %s", message);
  endtask

  // grid error in ns at base offset kf (16 fraction bits) of an interval, against true gps time
  function automatic real grid_error(interval_ctx_t c, wide_t kf);
    wide_t pos;
    wide_t nominal_pos;
    wide_t diff;
    real   tau;
    pos = grid_position(c, kf);
    nominal_pos = (wide_t'(start_int) + wide_t'(PeriodsPerMs) * wide_t'(ms_base) +
                   wide_t'(pulse_periods) * (wide_t'(c.label) - wide_t'(label_base))) * Two32 +
        64 * kf * Two16;
    diff = wrap_signed(pos - nominal_pos, Two64);
    tau = pulse_time(longint'(c.label)) + real'(kf) / 65536.0 / 16000.0;
    return ((real'(diff) / 4294967296.0) - start_frac - deviation(tau)) / Nominal * 1e9;
  endfunction

  // grid error of every 500th base tick of a locked interval
  function automatic void measure(interval_ctx_t c);
    real err_ns;
    for (int k = 0; k < int'(c.base_ticks); k += (c.base_ticks >= 500) ? 500 : 1) begin
      if (absolute(
              slew_at(wide_t'(c.slew), wide_t'(k), wide_t'(c.slew_rate))
          ) > wide_t'(c.slew_limit) * 256)
        continue;
      err_ns = grid_error(c, wide_t'(k) * Two16);
      error_sum += err_ns;
      error_square += err_ns * err_ns;
      error_count++;
      if ((err_ns < 0.0 ? -err_ns : err_ns) > error_peak)
        error_peak = (err_ns < 0.0 ? -err_ns : err_ns);
      // peaks within 200 pulses of a holdover return, and elsewhere
      if (longint'(c.label) < return_label + 200) begin
        if ((err_ns < 0.0 ? -err_ns : err_ns) > return_peak)
          return_peak = (err_ns < 0.0 ? -err_ns : err_ns);
      end else if ((err_ns < 0.0 ? -err_ns : err_ns) > settled_peak) begin
        settled_peak = (err_ns < 0.0 ? -err_ns : err_ns);
      end
      if (first_lock >= 0 && int'(c.label) >= first_lock + 300) begin
        steady_square += err_ns * err_ns;
        steady_count++;
        if ((err_ns < 0.0 ? -err_ns : err_ns) > steady_peak)
          steady_peak = (err_ns < 0.0 ? -err_ns : err_ns);
      end
    end
  endfunction

  // Grid error at BowPoints + 1 points from the start to the end of every locked interval, summed
  // point by point. Averaged over many intervals, the loop noise and the slot rounding leave the
  // profile, and what remains is the shape of the grid within the interval.
  localparam int BowPoints = 32;
  localparam real BowBudget = 0.1;
  bit profiling = 0;
  real profile_sum[BowPoints+1];
  longint profile_count;

  function automatic void profile(interval_ctx_t c);
    wide_t kf;
    for (int i = 0; i <= BowPoints; i++) begin
      kf = wide_t'(i) * wide_t'(c.base_ticks) * Two16 / BowPoints;
      if (absolute(
              slew_at(wide_t'(c.slew), floor_div(kf, 16), wide_t'(c.slew_rate))
          ) > wide_t'(c.slew_limit) * 256)
        return;
    end
    for (int i = 0; i <= BowPoints; i++) begin
      kf = wide_t'(i) * wide_t'(c.base_ticks) * Two16 / BowPoints;
      profile_sum[i] += grid_error(c, kf);
    end
    profile_count++;
  endfunction

  // The grid must not jump where a return hands over to the next context. After a late return the
  // next pulse is an ordinary tracking update, so its phase correction is the only jump allowed.
  task automatic check_continuity(interval_ctx_t c);
    wide_t end_pos;
    wide_t start_pos;
    real   allowed;
    end_pos = grid_position(last_ctx, wide_t'(last_ctx.base_ticks) * Two16);
    start_pos = grid_position(c, 0);
    continuity_jump = real'(wrap_signed(start_pos - end_pos, Two64)) / 4294967296.0 * 976.5625;
    allowed = 0.1;
    if (continuity_after_late)
      allowed += 0.1 * real'(absolute(model.last_error)) / 4294967296.0 * 976.5625;
    if ((continuity_jump < 0.0 ? -continuity_jump : continuity_jump) > allowed)
      fail($sformatf(
           "grid jumps by %.3f ns at label %0d, at most %.3f ns allowed",
           continuity_jump,
           c.label,
           allowed
           ));
    continuity_label = -1;
  endtask

  // context monitor
  initial begin : monitor
    forever begin
      @(negedge clk);
      if (rst_ni && ctx_valid) begin
        interval_ctx_t e;
        longint sent;
        if (expected.size() == 0) begin
          fail("context without an event");
        end else begin
          e = expected.pop_front();
          sent = sent_cycle.pop_front();
          if (cycle_count - sent > PushBound)
            fail($sformatf("push %0d cycles after the pulse", cycle_count - sent));
          if (int'(cycle_count - sent) > max_latency) max_latency = int'(cycle_count - sent);
          if (ctx !== e) begin
            fail($sformatf(
                 "context %0d label %0d: position %h tick %h drift %h slew %h flags %b%b%b%b, expected %h %h %h %h %b%b%b%b",
                 contexts,
                 ctx.label,
                 ctx.position,
                 ctx.tick_length,
                 ctx.drift,
                 ctx.slew,
                 ctx.locked,
                 ctx.holdover,
                 ctx.step,
                 ctx.epoch,
                 e.position,
                 e.tick_length,
                 e.drift,
                 e.slew,
                 e.locked,
                 e.holdover,
                 e.step,
                 e.epoch
                 ));
          end
          if (longint'(ctx.label) == continuity_label && !ctx.step) check_continuity(ctx);
          if (lock_lost) strobe_lock_lost++;
          if (step) strobe_step++;
          contexts++;
          last_ctx = ctx;
          ctx_seen++;
          if (ctx.locked && first_lock < 0) first_lock = int'(ctx.label);
          if (ctx.step) steps++;
          if (measuring && ctx.locked) measure(ctx);
          if (profiling && measuring && ctx.locked) profile(ctx);
        end
      end
    end
  end

  // stand-in spacing from the last context once the servo tracks, in cycles
  task automatic spacing(output longint unsigned cycles);
    wide_t estimate;
    wide_t periods;
    wide_t phase;
    bit    valid;
    valid  = ctx_seen > 0 && (model.mode == ServoTrack || model.mode == ServoHoldover);
    cycles = pulse_cycles;
    if (!valid) begin
      if (spacing_valid !== 1'b0) fail("spacing offered outside track and holdover");
      return;
    end
    estimate = floor_div(wide_t'(last_ctx.base_ticks) * model.vm_next, 16);
    periods = floor_div(estimate, 32);
    phase = floor_div((estimate - periods * Two32) * 400, 32);
    cycles = longint'(periods * 400 + phase);
    if (spacing_valid !== 1'b1 || spacing_cycles !== 32'(cycles) || spacing_periods !== 32'(periods) ||
        spacing_phase !== PhaseW'(phase) || spacing_ticks !== last_ctx.base_ticks)
      fail($sformatf(
           "spacing %0d %0d %0d %0d, expected %0d %0d %0d",
           spacing_valid,
           spacing_cycles,
           spacing_periods,
           spacing_phase,
           cycles,
           periods,
           phase
           ));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // one event as the front end would raise it, with an apply taking effect at it when asked
  task automatic send(longint unsigned stamp, bit predicted, int unsigned label, bit enter,
                      int gap = EventGap, bit apply = 0);
    pulse_t p;
    cfg_t   next_cfg;
    p = '0;
    p.label = label;
    p.timestamp = stamp;
    p.period = 32'(stamp / 400);
    p.phase = PhaseW'(stamp % 400);
    p.predicted = predicted;
    next_cfg = cfg;
    if (apply) begin
      next_cfg.generation = !cfg.generation;
      next_cfg.run = 1'b1;
      if (new_period_ms != 0) next_cfg.pulse_period_ms = 10'(new_period_ms);
    end
    @(posedge clk);
    pulse <= p;
    pulse_valid <= 1'b1;
    holdover_enter <= enter;
    @(posedge clk);
    pulse_valid <= 1'b0;
    holdover_enter <= 1'b0;
    cfg <= next_cfg;
    epoch <= apply;
    expected.push_back(model.process(p, enter, next_cfg, apply, servo_cfg));
    sent_cycle.push_back(cycle_count);
    if (model.lock_lost) begin
      lock_losses++;
      if (lock_losses <= 10)
        $display(
            "lock lost at pulse %0d, mode %0d, offset %.2f ppm",
            label,
            model.mode,
            (y0 + drift_rate * slope_time(
                real'(label) * pulse_s
            )) * 1e6
        );
    end
    @(posedge clk);
    epoch <= 1'b0;
    idle(gap - 2);
    if (gap >= EventGap && status !== model.status)
      fail($sformatf("status %h, expected %h", status, model.status));
  endtask

  // late return, which pushes no context
  task automatic send_late(longint unsigned stamp, int gap = EventGap);
    pulse_t p;
    p = '0;
    p.timestamp = stamp;
    p.period = 32'(stamp / 400);
    p.phase = PhaseW'(stamp % 400);
    @(posedge clk);
    late <= p;
    late_valid <= 1'b1;
    @(posedge clk);
    late_valid <= 1'b0;
    model.late_return(p, servo_cfg);
    late_returns++;
    idle(gap - 1);
    if (gap >= EventGap && status !== model.status)
      fail($sformatf("status %h after a late return, expected %h", status, model.status));
  endtask

  task automatic reset_dut();
    rst_ni = 1'b0;
    idle(4);
    model.reset();
    expected.delete();
    sent_cycle.delete();
    rst_ni = 1'b1;
    idle(4);
  endtask

  // pulse-level front end: acceptance, stand-ins, holdover after the miss limit, return by spacing
  typedef enum int {
    FrontAcquire,
    FrontTrack,
    FrontHoldover
  } front_e;

  front_e front;
  longint unsigned anchor;
  int misses;
  bit candidate_valid;
  longint unsigned candidate;

  function automatic bit in_window(longint unsigned from, longint unsigned to,
                                   longint unsigned space);
    longint d;
    d = longint'(to - from) - longint'(space);
    return (d >= -longint'(window_cycles)) && (d <= longint'(window_cycles));
  endfunction

  task automatic second(longint n, bit present, bit apply = 0);
    longint unsigned c;
    longint unsigned due;
    longint unsigned space;
    c = slot_of(n);
    spacing(space);
    case (front)
      FrontAcquire: begin
        if (present) begin
          send(c, 0, 32'(n), 0, EventGap, apply);
          anchor = c;
          front  = FrontTrack;
        end
      end
      FrontTrack: begin
        if (present && in_window(anchor, c, space)) begin
          send(c, 0, 32'(n), 0, EventGap, apply);
          anchor = c;
          misses = 0;
        end else begin
          anchor += space;
          misses++;
          send(anchor, 1, 32'(n), misses == MissLimit, EventGap, apply);
          if (misses == MissLimit) begin
            holdovers++;
            front = FrontHoldover;
            candidate_valid = 0;
          end
        end
      end
      default: begin
        // the stand-in is decided at slot due, or waits one slot for an edge there
        due = anchor + space + window_cycles + 1;
        if (present && candidate_valid && in_window(candidate, c, space)) begin
          if (c > due + 1) begin
            anchor += space;
            send(anchor, 1, 32'(n), 0, (c - due < EventGap) ? int'(c - due) : EventGap, apply);
            send_late(c);
            return_label = n;
            continuity_label = n + 1;
            continuity_after_late = 1;
          end else begin
            continuity_label = n;
            continuity_after_late = 0;
            send(c, 0, 32'(n), 0, EventGap, apply);
            returns++;
            return_label = n;
          end
          anchor = c;
          misses = 0;
          front = FrontTrack;
          candidate_valid = 0;
        end else begin
          if (present) begin
            candidate_valid = 1;
            candidate = c;
          end
          anchor += space;
          send(anchor, 1, 32'(n), 0, EventGap, apply);
        end
      end
    endcase
  endtask

  function automatic void scenario_reset(real offset_ppm, real drift_ppm_s, real jitter, int seed);
    void'($urandom(seed));
    y0 = offset_ppm * 1e-6;
    drift_rate = drift_ppm_s * 1e-6;
    onset = 0.0;
    stop_at = 0.0;
    jump_at = 0.0;
    jump = 0.0;
    jitter_ns = jitter;
    start_int = 64'(1000 + $urandom_range(100000, 0));
    start_frac = real'($urandom) / 4294967296.0;
    front = FrontAcquire;
    ms_base = 0;
    label_base = 0;
    misses = 0;
    candidate_valid = 0;
    error_sum = 0.0;
    error_square = 0.0;
    error_peak = 0.0;
    error_count = 0;
    steady_square = 0.0;
    steady_peak = 0.0;
    steady_count = 0;
    first_lock = -1;
    late_returns = 0;
    returns = 0;
    holdovers = 0;
    continuity_label = -1;
    continuity_jump = 0.0;
    return_label = -1000000;
    return_peak = 0.0;
    settled_peak = 0.0;
    steps = 0;
    lock_losses = 0;
    strobe_step = 0;
    measuring = 0;
    foreach (profile_sum[i]) profile_sum[i] = 0.0;
    profile_count = 0;
  endfunction

  // Loop noise is judged on the runs of a test together, because one run holds only a few hundred
  // loop time constants. The peak is judged on every run.
  real pool_variance = 0.0;
  real pool_square = 0.0;
  real pool_peak = 0.0;
  longint pool_count = 0;

  task automatic report_pool(string name);
    real sigma;
    sigma = (pool_count > 0) ? $sqrt(pool_variance / real'(pool_count)) : 0.0;
    $display(
        "RESULT %s all runs: loop noise %.2f ns rms about each run's mean, rms %.2f ns, peak %.2f ns%s",
        name, sigma, (pool_count > 0) ? $sqrt(pool_square / real'(pool_count)) : 0.0, pool_peak,
        (sigma > NoiseBudget) ? "  MISS" : "");
    if (sigma > NoiseBudget || pool_count == 0) fail("loop noise over its share");
  endtask

  function automatic bit report(string name, bit check_budget);
    real mean;
    real rms;
    real sigma;
    bit  miss;
    mean  = (error_count > 0) ? error_sum / real'(error_count) : 0.0;
    rms   = (error_count > 0) ? $sqrt(error_square / real'(error_count)) : 0.0;
    sigma = (error_count > 0) ? $sqrt(error_square / real'(error_count) - mean * mean) : 0.0;
    miss  = check_budget && (error_peak > PeakBudget || error_count == 0);
    pool_variance += error_square - real'(error_count) * mean * mean;
    pool_square += error_square;
    pool_count += error_count;
    if (error_peak > pool_peak) pool_peak = error_peak;
    $display(
        "RESULT %s: lock at pulse %0d, %0d points, mean %.2f ns, sigma %.2f ns, rms %.2f ns, peak %.2f ns, lock losses %0d, steps %0d%s",
        name, first_lock, error_count, mean, sigma, rms, error_peak, lock_losses, steps,
        miss ? "  MISS" : "");
    $display("RESULT %s: from 300 pulses after lock rms %.2f ns, peak %.2f ns", name,
             (steady_count > 0) ? $sqrt(steady_square / real'(steady_count)) : 0.0, steady_peak);
    return miss;
  endfunction

  // scenarios
  // The offset stays within +/-50 ppm: a run starts at an edge with the drift pointing inwards, or at
  // 0 ppm, and ends before the offset reaches the other edge.
  task automatic run_statistics(real offset_ppm, real drift_ppm_s, longint seconds, int seed,
                                bit dropouts);
    bit miss;
    int long_gaps;
    scenario_reset(offset_ppm, drift_ppm_s, 15.0, seed);
    reset_dut();
    long_gaps = 0;
    for (longint n = 0; n < seconds; n++) begin
      bit present;
      present = 1;
      if (dropouts && n % 1200 == 900) long_gaps++;
      // two missed pulses below the miss limit, and a 30 s holdover, every 20 minutes
      if (dropouts && (n % 1200 == 600 || n % 1200 == 601)) present = 0;
      if (dropouts && (n % 1200 >= 900) && (n % 1200 < 930)) present = 0;
      second(n, present, n == 5);
      if (first_lock >= 0) measuring = 1;
    end
    miss = report(
        $sformatf(
            "%0d ppm %s0.01 ppm/s %0d s seed %0d%s",
            int'(offset_ppm),
            (drift_ppm_s < 0.0) ? "-" : "+",
            seconds,
            seed,
            dropouts ? " dropouts" : ""
        ),
        1
    );
    if (dropouts) begin
      $display(
          "RESULT   holdovers %0d, returns %0d, late returns %0d, peak within 200 pulses of a return %.2f ns, elsewhere %.2f ns",
          holdovers, returns, late_returns, return_peak, settled_peak);
      // two missed pulses must stay inside the window at every offset, so only the long gaps hold over
      if (holdovers != long_gaps)
        fail($sformatf("%0d holdovers for %0d long gaps", holdovers, long_gaps));
    end
    if (miss) fail("timing share missed");
  endtask

  // every drift profile inside +/-50 ppm, for each seed
  task automatic run_profiles(int seed, int seeds, bit dropouts);
    for (int s = seed; s < seed + seeds; s++) begin
      run_statistics(-50.0, 0.01, 9900, s, dropouts);
      run_statistics(50.0, -0.01, 9900, s + 100, dropouts);
      run_statistics(0.0, 0.01, 4900, s + 200, dropouts);
      run_statistics(0.0, -0.01, 4900, s + 300, dropouts);
    end
    report_pool(dropouts ? "dropouts" : "noise");
  endtask

  // 1 kHz pulses with the top-level gains, offsets across the range and both drift signs
  task automatic run_khz(int seed, int seeds, int pulses);
    real offsets  [5] = '{-50.0, -25.0, 0.0, 25.0, 50.0};
    bit  miss;
    int  lock_max;
    real lock_sum;
    int  runs;
    lock_max = 0;
    lock_sum = 0.0;
    runs = 0;
    for (int s = seed; s < seed + seeds; s++) begin
      foreach (offsets[i]) begin
        for (int sign = 0; sign < 2; sign++) begin
          scenario_reset(offsets[i], sign ? -0.01 : 0.01, 15.0, s * 10 + i * 2 + sign);
          reset_dut();
          for (longint n = 0; n < pulses; n++) begin
            second(n, 1);
            if (first_lock >= 0) measuring = 1;
          end
          miss = report(
              $sformatf(
                  "1 kHz %0d ppm %s0.01 ppm/s seed %0d", int'(offsets[i]), sign ? "-" : "+", s
              ),
              1
          );
          if (miss) fail("timing share missed");
          if (first_lock > lock_max) lock_max = first_lock;
          lock_sum += real'(first_lock);
          runs++;
        end
      end
    end
    $display("RESULT 1 kHz: lock after %.1f pulses on average, %0d at most, %0d runs",
             lock_sum / real'(runs), lock_max, runs);
    report_pool("1 kHz");
  endtask

  // Mean grid error at each point of the interval over every locked interval of a run. The grid
  // follows the servo's drift within the interval, so the profile must be flat to within BowBudget.
  task automatic run_bow(real offset_ppm, real drift_ppm_s, longint seconds, int seed);
    real mean;
    real low;
    real high;
    string name;
    scenario_reset(offset_ppm, drift_ppm_s, 15.0, seed);
    profiling = 1;
    reset_dut();
    for (longint n = 0; n < seconds; n++) begin
      second(n, 1);
      if (first_lock >= 0) measuring = 1;
    end
    name = $sformatf("bow %0d ppm %s0.01 ppm/s %0d s seed %0d", int'(offset_ppm),
                     (drift_ppm_s < 0.0) ? "-" : "+", seconds, seed);
    void'(report(name, 0));
    low  = 0.0;
    high = 0.0;
    for (int i = 0; i <= BowPoints; i++) begin
      mean = (profile_count > 0) ? profile_sum[i] / real'(profile_count) : 0.0;
      if (i == 0 || mean < low) low = mean;
      if (i == 0 || mean > high) high = mean;
      $display("RESULT %s: tick %0d of %0d, mean error %.3f ns", name,
               i * int'(last_ctx.base_ticks) / BowPoints, int'(last_ctx.base_ticks), mean);
    end
    $display("RESULT %s: %0d locked intervals, profile from %.3f to %.3f ns, spread %.3f ns%s",
             name, profile_count, low, high, high - low,
             (high - low > BowBudget) ? "  MISS" : "");
    if (profile_count < 1000) fail($sformatf("bow: only %0d locked intervals", profile_count));
    if (high - low > BowBudget)
      fail($sformatf("bow: profile spread %.3f ns over %.2f ns", high - low, BowBudget));
    profiling = 0;
  endtask

  // an apply at pulse n that changes the pulse period, the pulses after it ms apart
  task automatic change_period(longint n, int ms);
    new_period_ms = ms;
    second(n, 1, 1);
    new_period_ms = 0;
    ms_base += (n - label_base) * longint'(pulse_ms);
    label_base = n;
    pulse_ms = ms;
    pulse_cycles = CyclesPerMs * longint'(ms);
    pulse_periods = PeriodsPerMs * longint'(ms);
    pulse_s = real'(ms) / 1000.0;
  endtask

  // the pulse period changes while locked, 1 s to 0.5 s and back, so the drift is rescaled twice
  task automatic run_period();
    int changes[3] = '{1500, 2500, 3300};
    int periods[3] = '{500, 1000, 0};
    longint n;
    scenario_reset(30.0, 0.01, 15.0, 71);
    reset_dut();
    n = 0;
    foreach (changes[i]) begin
      for (; n < changes[i]; n++) begin
        second(n, 1);
        if (first_lock >= 0) measuring = 1;
      end
      if (periods[i] == 0) break;
      change_period(n, periods[i]);
      $display("period changed to %0d ms at pulse %0d: drift per tick %h, tick length %h",
               periods[i], n, last_ctx.drift, last_ctx.tick_length);
      n++;
    end
    if (report("30 ppm +0.01 ppm/s, 1 s, 0.5 s and 1 s pulses", 1)) fail("timing share missed");
    if (first_lock < 0 || first_lock >= 1500) fail("not locked before the first period change");
    if (lock_losses != 0) fail($sformatf("%0d lock losses across the period changes", lock_losses));
    pulse_ms = 1000;
    pulse_cycles = CyclesPerMs * 1000;
    pulse_periods = PeriodsPerMs * 1000;
    pulse_s = 1.0;
  endtask

  // Drift per tick at the limits of its range, from the rule alone and then from the servo: an
  // acquisition drift gain far too large for the loop drives a past both limits, with pulse period
  // changes that rescale it.
  task automatic run_drift_limit();
    wide_t vectors[10][3];
    wide_t limit_ticks;
    int high;
    int low;
    int between;
    limit_ticks = (128'sd1 <<< 23) * 16000;
    vectors = '{
        '{-1, 16000, -5},
        '{1, 16000, 4},
        '{-16000, 16000, -65536},
        '{limit_ticks - 1, 16000, (128'sd1 <<< 39) - 5},
        '{limit_ticks, 16000, (128'sd1 <<< 39) - 1},
        '{limit_ticks + 1, 16000, (128'sd1 <<< 39) - 1},
        '{-limit_ticks + 1, 16000, -(128'sd1 <<< 39) + 4},
        '{-limit_ticks, 16000, -(128'sd1 <<< 39)},
        '{-limit_ticks - 1, 16000, -(128'sd1 <<< 39)},
        '{-3, 16, -12288}
    };
    foreach (vectors[i])
      if (drift_per_tick(vectors[i][0], vectors[i][1]) != vectors[i][2])
        fail($sformatf("drift per tick of %0d over %0d is %0d, expected %0d", vectors[i][0],
                       vectors[i][1], drift_per_tick(vectors[i][0], vectors[i][1]),
                       vectors[i][2]));

    scenario_reset(50.0, 0.01, 15.0, 81);
    servo_cfg.acq_drift = '{shift: 6'd33, mantissa: 16'd65535};
    reset_dut();
    high = 0;
    low = 0;
    between = 0;
    for (longint n = 0; n < 300; n++) begin
      if (n == 100) change_period(n, 250);
      else if (n == 200) change_period(n, 1000);
      else second(n, 1);
      if (last_ctx.drift == {1'b0, {39{1'b1}}}) high++;
      else if (last_ctx.drift == {1'b1, 39'h0}) low++;
      else if (last_ctx.drift != '0) between++;
    end
    $display("RESULT drift limit: %0d contexts at the upper limit, %0d at the lower, %0d inside",
             high, low, between);
    if (high == 0 || low == 0 || between == 0) fail("drift per tick did not reach both limits");
    servo_cfg.acq_drift = DefaultAcqDrift;
    pulse_ms = 1000;
    pulse_cycles = CyclesPerMs * 1000;
    pulse_periods = PeriodsPerMs * 1000;
    pulse_s = 1.0;
  endtask

  // The onset rises linearly to 0.01 ppm/s over 24 h. Started at -50 ppm, the offset reaches +50 ppm
  // after 41,569 s, where the run ends.
  task automatic run_onset(int seed);
    scenario_reset(-50.0, 0.01, 15.0, seed);
    onset = 86400.0;
    reset_dut();
    for (longint n = 0; n < 41500; n++) begin
      second(n, 1);
      if (first_lock >= 0) measuring = 1;
    end
    if (report($sformatf("drift onset 24 h, -50 to +50 ppm, seed %0d", seed), 1))
      fail("timing share missed");
    if (lock_losses != 0) $display("R3: lock cleared by the bias rule %0d times", lock_losses);
    else $display("R3: lock held through the onset, error inside the budget when no MISS above");
  endtask

  // holdover return with the oscillator moved by jump seconds during the holdover, the confirming
  // pulse comes before the stand-in of its second, or after it (late return) when the window is
  // narrower than the jump
  task automatic run_return(real offset_s, bit expect_step, real offset_ppm = 0.0,
                            real drift_ppm_s = 0.01);
    int slew_contexts;
    longint slew_prev;
    bit was_slewing;
    bit expect_late;
    scenario_reset(offset_ppm, drift_ppm_s, 15.0, 51);
    expect_late = window_cycles < 4096;
    reset_dut();
    for (longint n = 0; n < 600; n++) second(n, 1);
    jump_at = 605.5;
    jump = offset_s;
    for (longint n = 600; n < 620; n++) begin
      second(n, n < 603 || n >= 610);
      if (n == 611)
        $display("return: phase error %.4f periods", real'(model.last_error) / 4294967296.0);
    end
    if (expect_step != bit'(steps))
      fail($sformatf("return %.2f us: %0d steps", offset_s * 1e6, steps));
    if (late_returns != int'(expect_late) || returns != int'(!expect_late))
      fail($sformatf("%0d late returns and %0d returns", late_returns, returns));
    if (expect_step && strobe_step == 0) fail("no step strobe");
    // slew progress at the programmed rate, lock only below the slew limit
    slew_contexts = 0;
    was_slewing = !expect_step;
    slew_prev = longint'($signed(last_ctx.slew));
    for (longint n = 620; n < 800 + longint'(servo_cfg.lock_count); n++) begin
      longint s;
      second(n, 1);
      s = longint'($signed(last_ctx.slew));
      if (last_ctx.locked && (s > longint'(servo_cfg.slew_limit) * 256 ||
                              s < -longint'(servo_cfg.slew_limit) * 256))
        fail("locked with slew above the limit");
      if (!expect_step && s != 0 && slew_prev != 0 &&
          ((slew_prev > 0 ? slew_prev - s : s - slew_prev) != 16000 * longint'(servo_cfg.slew_rate)) &&
          ((slew_prev > 0 ? slew_prev : -slew_prev) > 16000 * longint'(servo_cfg.slew_rate)))
        fail($sformatf("slew moved from %0d to %0d", slew_prev, s));
      if (s != 0) slew_contexts++;
      slew_prev = s;
    end
    $display(
        "RESULT return %.3f us at %0d ppm: late %0d, step %0d, slewing intervals %0d, locked at end %0d, mode %0d",
        offset_s * 1e6, int'(offset_ppm), late_returns, steps, slew_contexts, last_ctx.locked,
        status.mode);
    if (!expect_step)
      $display("RESULT   grid jump at the first context after the return %.3f ns", continuity_jump);
    if (!expect_step && continuity_label >= 0) fail("continuity not checked");
    if (!last_ctx.locked) fail("not locked after the return");
    if (expect_step && slew_contexts != 0) fail("slew after a step");
    if (!expect_step && slew_contexts < 90) fail("slew too short for the programmed rate");
  endtask

  // drift stops during a ten-minute holdover, so the pulses return milliseconds off
  task automatic run_drift_stop();
    scenario_reset(-40.0, 0.01, 15.0, 61);
    reset_dut();
    for (longint n = 0; n < 900; n++) second(n, 1);
    stop_at = 905.0;
    for (longint n = 900; n < 1500; n++) second(n, 0);
    for (longint n = 1500; n < 1700 + longint'(servo_cfg.lock_count); n++) begin
      second(n, 1);
      if (n == 1510) begin
        $display("R2: prediction error at return %.3f ms, steps %0d", real'($signed
                 (status.phase_error)) * 976.5625e-9 / 16777216.0 * 1e3, steps);
      end
    end
    if (steps != 1) fail($sformatf("drift stop: %0d steps", steps));
    $display("RESULT drift stop in holdover: step %0d, locked at end %0d", steps, last_ctx.locked);
    if (!last_ctx.locked) fail("not locked after the return");
  endtask

  initial begin : main
    string name;
    int seeds;
    int seed;
    cfg = '0;
    void'($value$plusargs("pulse_ms=%d", pulse_ms));
    pulse_cycles = CyclesPerMs * longint'(pulse_ms);
    pulse_periods = PeriodsPerMs * longint'(pulse_ms);
    pulse_s = real'(pulse_ms) / 1000.0;
    cfg.pulse_period_ms = 10'(pulse_ms);
    cfg.run = 1'b1;
    servo_cfg = '{
        track_phase: DefaultTrackPhase,
        track_freq: DefaultTrackFreq,
        track_drift: DefaultTrackDrift,
        acq_phase: DefaultAcqPhase,
        acq_freq: DefaultAcqFreq,
        acq_drift: DefaultAcqDrift,
        settle_limit: DefaultSettleLimit,
        settle_count: DefaultSettleCount,
        step_threshold: DefaultStepThreshold,
        slew_rate: DefaultSlewRate,
        slew_limit: DefaultSlewLimit,
        bias_limit: DefaultBiasLimit,
        lock_count: DefaultLockCount
    };
    // register overrides, for gain studies
    begin
      logic [31:0] value;
      if ($value$plusargs("track_phase=%h", value)) servo_cfg.track_phase = servo_gain_t'(value);
      if ($value$plusargs("track_freq=%h", value)) servo_cfg.track_freq = servo_gain_t'(value);
      if ($value$plusargs("track_drift=%h", value)) servo_cfg.track_drift = servo_gain_t'(value);
      if ($value$plusargs("acq_phase=%h", value)) servo_cfg.acq_phase = servo_gain_t'(value);
      if ($value$plusargs("acq_freq=%h", value)) servo_cfg.acq_freq = servo_gain_t'(value);
      if ($value$plusargs("acq_drift=%h", value)) servo_cfg.acq_drift = servo_gain_t'(value);
      if ($value$plusargs("settle_limit=%h", value)) servo_cfg.settle_limit = value;
      if ($value$plusargs("settle_count=%h", value)) servo_cfg.settle_count = 8'(value);
      if ($value$plusargs("lock_count=%h", value)) servo_cfg.lock_count = LockCountW'(value);
      if ($value$plusargs("bias_limit=%h", value)) servo_cfg.bias_limit = value;
    end
    if (!$value$plusargs("test=%s", name)) name = "noise";
    if (!$value$plusargs("seeds=%d", seeds)) seeds = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = (name == "onset") ? 41 : 1;
    case (name)
      "noise": run_profiles(seed, seeds, 0);
      "dropouts": run_profiles(seed, seeds, 1);
      "return": begin
        run_return(9.9e-6, 0);
        run_return(10.1e-6, 1);
      end
      "late_return": begin
        // a 4 us window puts the returning pulses, 10 us late, after the stand-in of their interval
        window_cycles = 64'd1_638;
        run_return(9.9e-6, 0);
        run_return(10.1e-6, 1);
      end
      "drift_stop": run_drift_stop();
      "onset": run_onset(seed);
      "khz": run_khz(seed, seeds, 2000);
      "period": run_period();
      "drift_limit": run_drift_limit();
      "bow": begin
        run_bow(50.0, -0.01, 4000, seed);
        run_bow(-50.0, 0.01, 4000, seed + 100);
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
    idle(10);
    if (expected.size() != 0) fail("contexts missing");
    if (strobe_lock_lost == 0 && (name == "return" || name == "late_return"))
      fail("no lock lost strobe");
    if (strobe_step != steps) fail("step strobes and step flags differ");
    $display("%s: %0d contexts, longest push %0d cycles, %0d errors", name, contexts, max_latency,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
