module tb_btm_servo;
  import btm_pkg::*;
  import btm_servo_ref_pkg::*;

  localparam real Nominal = 1.024e6;
  localparam longint unsigned CyclesPerSecond = 64'd409_600_000;
  localparam longint unsigned PeriodsPerSecond = 64'd1_024_000;
  localparam longint unsigned WindowCycles = 64'd40_960;
  localparam int MissLimit = 3;
  localparam int EventGap = 700;
  localparam int PushBound = 2000;
  localparam real NoiseBudget = 4.4;
  localparam real PeakBudget = 18.5;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic pulse_valid = 1'b0;
  pulse_t pulse = '0;
  logic holdover_enter = 1'b0;
  cfg_t cfg;
  logic epoch = 1'b0;
  servo_cfg_t servo_cfg;
  logic ctx_valid;
  interval_ctx_t ctx;
  servo_status_t status;
  logic lock_lost;
  logic step;

  always #1.221 clk = ~clk;

  btm_servo dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .pulse_valid_i   (pulse_valid),
      .pulse_i         (pulse),
      .holdover_enter_i(holdover_enter),
      .cfg_i           (cfg),
      .epoch_i         (epoch),
      .servo_cfg_i     (servo_cfg),
      .ctx_valid_o     (ctx_valid),
      .ctx_o           (ctx),
      .status_o        (status),
      .lock_lost_o     (lock_lost),
      .step_o          (step)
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

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // slot of the pulse of gps second n, in cycles
  function automatic longint unsigned slot_of(longint n);
    real jit;
    real frac;
    jit  = gauss() * jitter_ns * 1e-9;
    frac = 400.0 * (start_frac + Nominal * jit + deviation(real'(n) + jit));
    return 400 * start_int + CyclesPerSecond * longint'(n) + longint'($ceil(frac));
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

  always @(posedge clk) cycle_count++;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("error: %s", message);
  endtask

  // grid error of every 500th base tick of a locked interval, against true gps time
  function automatic void measure(interval_ctx_t c);
    wide_t kf;
    wide_t pos;
    wide_t nominal_pos;
    wide_t diff;
    real   err_ns;
    real   tau;
    for (int k = 0; k < int'(c.base_ticks); k += 500) begin
      kf = wide_t'(k) * Two16;
      if (absolute(
              slew_at(wide_t'(c.slew), wide_t'(k), wide_t'(c.slew_rate))
          ) > wide_t'(c.slew_limit) * 256)
        continue;
      pos = grid_position(c, kf);
      nominal_pos = (wide_t'(start_int) + wide_t'(PeriodsPerSecond) * wide_t'(c.label) +
                     64 * wide_t'(k)) * Two32;
      diff = wrap_signed(pos - nominal_pos, Two64);
      tau = real'(c.label) + real'(k) / 16000.0;
      err_ns = ((real'(diff) / 4294967296.0) - start_frac - deviation(tau)) / Nominal * 1e9;
      error_sum += err_ns;
      error_square += err_ns * err_ns;
      error_count++;
      if ((err_ns < 0.0 ? -err_ns : err_ns) > error_peak)
        error_peak = (err_ns < 0.0 ? -err_ns : err_ns);
      if (first_lock >= 0 && int'(c.label) >= first_lock + 300) begin
        steady_square += err_ns * err_ns;
        steady_count++;
        if ((err_ns < 0.0 ? -err_ns : err_ns) > steady_peak)
          steady_peak = (err_ns < 0.0 ? -err_ns : err_ns);
      end
    end
  endfunction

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
                 "context %0d label %0d: position %h tick %h slew %h flags %b%b%b%b, expected %h %h %h %b%b%b%b",
                 contexts,
                 ctx.label,
                 ctx.position,
                 ctx.tick_length,
                 ctx.slew,
                 ctx.locked,
                 ctx.holdover,
                 ctx.step,
                 ctx.epoch,
                 e.position,
                 e.tick_length,
                 e.slew,
                 e.locked,
                 e.holdover,
                 e.step,
                 e.epoch
                 ));
          end
          if (lock_lost) strobe_lock_lost++;
          if (step) strobe_step++;
          contexts++;
          last_ctx = ctx;
          ctx_seen++;
          if (ctx.locked && first_lock < 0) first_lock = int'(ctx.label);
          if (ctx.step) steps++;
          if (measuring && ctx.locked) measure(ctx);
        end
      end
    end
  end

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
    if (model.lock_lost) lock_losses++;
    @(posedge clk);
    epoch <= 1'b0;
    idle(gap - 2);
    if (gap >= EventGap && status !== model.status)
      fail($sformatf("status %h, expected %h", status, model.status));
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

  function automatic bit in_window(longint unsigned from, longint unsigned to);
    longint d;
    d = longint'(to - from) - longint'(CyclesPerSecond);
    return (d >= -longint'(WindowCycles)) && (d <= longint'(WindowCycles));
  endfunction

  task automatic second(longint n, bit present, bit apply = 0);
    longint unsigned c;
    longint unsigned due;
    c = slot_of(n);
    case (front)
      FrontAcquire: begin
        if (present) begin
          send(c, 0, 32'(n), 0, EventGap, apply);
          anchor = c;
          front  = FrontTrack;
        end
      end
      FrontTrack: begin
        if (present && in_window(anchor, c)) begin
          send(c, 0, 32'(n), 0, EventGap, apply);
          anchor = c;
          misses = 0;
        end else begin
          anchor += CyclesPerSecond;
          misses++;
          send(anchor, 1, 32'(n), misses == MissLimit, EventGap, apply);
          if (misses == MissLimit) begin
            front = FrontHoldover;
            candidate_valid = 0;
          end
        end
      end
      default: begin
        due = anchor + CyclesPerSecond + WindowCycles + 1;
        if (present && candidate_valid && in_window(candidate, c)) begin
          if (c >= due) begin
            anchor += CyclesPerSecond;
            send(anchor, 1, 32'(n), 0, (c - due < EventGap) ? int'(c - due) + 3 : EventGap);
          end
          send(c, 0, 32'(n), 0, EventGap, apply);
          anchor = c;
          misses = 0;
          front = FrontTrack;
          candidate_valid = 0;
        end else begin
          if (present) begin
            candidate_valid = 1;
            candidate = c;
          end
          anchor += CyclesPerSecond;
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
    steps = 0;
    lock_losses = 0;
    strobe_step = 0;
    measuring = 0;
  endfunction

  function automatic bit report(string name, bit check_budget);
    real mean;
    real rms;
    real sigma;
    bit  miss;
    mean  = (error_count > 0) ? error_sum / real'(error_count) : 0.0;
    rms   = (error_count > 0) ? $sqrt(error_square / real'(error_count)) : 0.0;
    sigma = (error_count > 0) ? $sqrt(error_square / real'(error_count) - mean * mean) : 0.0;
    miss  = check_budget && (sigma > NoiseBudget || error_peak > PeakBudget || error_count == 0);
    $display(
        "RESULT %s: lock at pulse %0d, %0d points, mean %.2f ns, sigma %.2f ns, rms %.2f ns, peak %.2f ns, lock losses %0d, steps %0d%s",
        name, first_lock, error_count, mean, sigma, rms, error_peak, lock_losses, steps,
        miss ? "  MISS" : "");
    $display("RESULT %s: from 300 pulses after lock rms %.2f ns, peak %.2f ns", name,
             (steady_count > 0) ? $sqrt(steady_square / real'(steady_count)) : 0.0, steady_peak);
    return miss;
  endfunction

  // scenarios
  task automatic run_statistics(real offset_ppm, int hours, int seed, bit dropouts);
    longint total;
    bit miss;
    scenario_reset(offset_ppm, 0.01, 15.0, seed);
    reset_dut();
    total = longint'(hours) * 3600;
    for (longint n = 0; n < total; n++) begin
      bit present;
      present = 1;
      // two short dropouts below the miss limit, and a 30 s holdover each hour
      if (dropouts && (n % 3600 == 1800 || n % 3600 == 1801)) present = 0;
      if (dropouts && (n % 3600 >= 2400) && (n % 3600 < 2430)) present = 0;
      second(n, present, n == 5);
      if (first_lock >= 0) measuring = 1;
    end
    miss = report(
        $sformatf(
            "offset %0d ppm seed %0d%s", int'(offset_ppm), seed, dropouts ? " dropouts" : ""
        ),
        1
    );
    if (miss) fail("timing share missed");
  endtask

  task automatic run_onset();
    scenario_reset(30.0, 0.01, 15.0, 41);
    onset = 86400.0;
    reset_dut();
    for (longint n = 0; n < 100000; n++) begin
      second(n, 1);
      if (first_lock >= 0) measuring = 1;
    end
    void'(report("drift onset 24 h", 1));
    if (lock_losses != 0) $display("R3: lock cleared by the bias rule %0d times", lock_losses);
    else $display("R3: lock held through the onset, error inside the budget when no MISS above");
  endtask

  // holdover return with the oscillator moved by jump seconds during the holdover
  task automatic run_return(real offset_s, bit expect_step);
    int slew_contexts;
    longint slew_prev;
    bit was_slewing;
    scenario_reset(0.0, 0.01, 15.0, 51);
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
    if (expect_step && strobe_step == 0) fail("no step strobe");
    // slew progress at the programmed rate, lock only below the slew limit
    slew_contexts = 0;
    was_slewing = !expect_step;
    slew_prev = longint'($signed(last_ctx.slew));
    for (longint n = 620; n < 800; n++) begin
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
    $display("RESULT return %.3f us: step %0d, slewing intervals %0d, locked at end %0d, mode %0d",
             offset_s * 1e6, steps, slew_contexts, last_ctx.locked, status.mode);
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
    for (longint n = 1500; n < 1700; n++) begin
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
    int hours;
    int seed;
    cfg = '0;
    cfg.pulse_period_ms = 10'd1000;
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
        bias_limit: DefaultBiasLimit
    };
    if (!$value$plusargs("test=%s", name)) name = "noise";
    if (!$value$plusargs("hours=%d", hours)) hours = 4;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    case (name)
      "noise": begin
        run_statistics(-50.0, hours, seed, 0);
        run_statistics(0.0, hours, seed + 1, 0);
        run_statistics(50.0, hours, seed + 2, 0);
      end
      "dropouts": begin
        run_statistics(-50.0, hours, seed, 1);
        run_statistics(0.0, hours, seed + 1, 1);
      end
      "return": begin
        run_return(9.9e-6, 0);
        run_return(10.1e-6, 1);
      end
      "drift_stop": run_drift_stop();
      "onset": run_onset();
      default: $fatal(1, "unknown test %s", name);
    endcase
    idle(10);
    if (expected.size() != 0) fail("contexts missing");
    if (strobe_lock_lost == 0 && name == "return") fail("no lock lost strobe");
    if (strobe_step != steps) fail("step strobes and step flags differ");
    $display("%s: %0d contexts, longest push %0d cycles, %0d errors", name, contexts, max_latency,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
