`include "btm_ptp_model.svh"
`include "btm_ptp_net_model.svh"

module tb_btm_timebase_ptp;
  import btm_pkg::*;
  import btm_ptp_pkg::*;
  import btm_model_pkg::*;

  localparam longint BaseSecond = 64'd1_800_000_000;
  localparam longint PeriodNs = 64'd1_000_000_000;
  localparam int unsigned PeriodMs = 1000;
  localparam int unsigned BaseTicks = 16_000;
  localparam longint PreCycles = 8_192;
  localparam longint PostCycles = 40_960;
  localparam longint SetSearch = 256;
  localparam longint StrobeWidth = 8;
  localparam int PushBound = 2000;
  localparam int PulseBound = 16;
  localparam real GridBoundNs = 20.0;
  // projected instant of a tick: 12 ticks of h6 and record alignment plus a 64-tap linear bank
  localparam int unsigned BankLength = 64;
  localparam int unsigned ProjectTicks = 12 + BankLength - 1;
  localparam int unsigned StepSpan = 48 + 2 * BankLength;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock edge, so the asynchronous reset acts on the power-up state
  initial #0.1 rst_ni = 1'b0;
  always #1.221 clk = ~clk;

  // ptp inputs
  logic [1:0] ptp_event = '0;
  logic set_valid = 1'b0;
  ptp_set_t set_time = '0;
  logic step_valid = 1'b0;
  logic [PtpStepW-1:0] step_value = '0;
  logic addend_valid = 1'b0;
  logic [PtpAddendW-1:0] addend_value = '0;
  logic sync_valid = 1'b0;
  logic sync_value = 1'b0;
  logic [1:0] event_enable = 2'b11;
  logic latch = 1'b0;
  logic pop = 1'b0;
  logic [9:0] period_ms = 10'(PeriodMs);

  // ptp outputs
  ptp_time_t ptp_time;
  ptp_capture_t capture;
  logic [PtpFifoCountW-1:0] capture_count;
  logic captured;
  logic [1:0] lost;
  logic [2:0] pending;
  logic [PtpAddendW-1:0] addend_active;
  logic synchronized;
  logic ptp_pulse_valid;
  ptp_pulse_t ptp_pulse;
  logic applied;

  // time base
  cfg_t cfg;
  logic epoch = 1'b0;
  servo_cfg_t servo_cfg;
  logic time_source = 1'b0;
  logic [CycleW-1:0] cycle;
  logic [PhaseW-1:0] mod_phase;
  logic [31:0] mod_period;
  logic pulse_valid;
  pulse_t pulse;
  logic pulse_ptp;
  logic glitch;
  logic missed;
  logic holdover;
  logic tracking;
  logic holdover_enter;
  logic ctx_valid;
  interval_ctx_t ctx;
  servo_status_t servo_status;
  logic lock_lost;
  logic step_strobe;

  btm_ptp ptp (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .ptp_event_i       (ptp_event),
      .cycle_i           (cycle),
      .mod_period_i      (mod_period),
      .mod_phase_i       (mod_phase),
      .period_ms_i       (period_ms),
      .shadow_period_ms_i(period_ms),
      .set_valid_i       (set_valid),
      .set_time_i        (set_time),
      .step_valid_i      (step_valid),
      .step_i            (step_value),
      .addend_valid_i    (addend_valid),
      .addend_i          (addend_value),
      .sync_valid_i      (sync_valid),
      .sync_i            (sync_value),
      .event_enable_i    (event_enable),
      .latch_i           (latch),
      .pop_i             (pop),
      .time_o            (ptp_time),
      .capture_o         (capture),
      .capture_count_o   (capture_count),
      .captured_o        (captured),
      .lost_o            (lost),
      .pending_o         (pending),
      .addend_o          (addend_active),
      .synchronized_o    (synchronized),
      .pulse_valid_o     (ptp_pulse_valid),
      .pulse_o           (ptp_pulse),
      .applied_o         (applied)
  );

  btm_timebase timebase (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .timepulse_i       (1'b0),
      .cfg_i             (cfg),
      .window_i          (DefaultWindow),
      .miss_limit_i      (DefaultMissLimit),
      .next_label_valid_i(1'b0),
      .next_label_i      ('0),
      .epoch_i           (epoch),
      .servo_cfg_i       (servo_cfg),
      .time_source_i     (time_source),
      .ptp_pulse_valid_i (ptp_pulse_valid),
      .ptp_pulse_i       (ptp_pulse),
      .cycle_o           (cycle),
      .mod_phase_o       (mod_phase),
      .mod_period_o      (mod_period),
      .pulse_valid_o     (pulse_valid),
      .pulse_o           (pulse),
      .pulse_ptp_o       (pulse_ptp),
      .glitch_o          (glitch),
      .missed_o          (missed),
      .holdover_o        (holdover),
      .tracking_o        (tracking),
      .holdover_enter_o  (holdover_enter),
      .ctx_valid_o       (ctx_valid),
      .ctx_o             (ctx),
      .servo_status_o    (servo_status),
      .lock_lost_o       (lock_lost),
      .step_o            (step_strobe)
  );

  // host writes, queued for the strobes of btm_ptp
  class bench_host extends btm_ptp_host;
    bit [31:0] addends[$];
    int steps_written[$];
    bit syncs[$];

    function new(input longint base_sec);
      super.new(base_sec);
    endfunction

    virtual task write_addend(input bit [31:0] addend);
      addends.push_back(addend);
    endtask

    virtual task write_step(input int step_ns);
      steps_written.push_back(step_ns);
    endtask

    virtual task write_sync(input bit synchronized);
      syncs.push_back(synchronized);
    endtask
  endclass

  // clock line of one interval: Z at virtual cycle u is z0 + (u - u0) a
  typedef struct {
    longint u0;
    ptp_wide_t z0;
    ptp_wide_t a;
    longint gap;
    longint crossing;
    bit [31:0] addend;
    bit step;
  } interval_line_t;

  typedef struct {
    longint offset;
    int kind;
    longint value;
  } action_t;

  localparam int ActAddend = 0;
  localparam int ActStep = 1;
  localparam int ActSync = 2;

  // bench state
  btm_ptp_model model;
  btm_ptp_grid_model grid;
  btm_ptp_oscillator osc;
  btm_ptp_network net;
  bench_host host;
  bit host_on = 0;
  string test_name;
  bit verbose = 0;
  int errors = 0;
  longint budget = 0;
  longint cycles_run = 0;
  longint gap = 0;
  longint sim_cycle = 0;
  bit [1:0] level_edge = '0;

  // strobe requests
  bit req_set = 0;
  ptp_set_t req_set_time;
  longint req_set_gap = 0;
  bit [31:0] req_addends[$];
  int req_steps[$];
  bit req_syncs[$];
  longint last_pop = -10;
  bit epoch_next = 0;
  bit epoch_armed = 0;
  cfg_t cfg_next;

  // frames of the phy, in order
  btm_ptp_frame frames[$];
  btm_ptp_frame driven[2][$];
  real frames_until = 0.0;

  // expectations
  ptp_model_pulse_t model_pulses[$];
  ptp_model_entry_t model_entries[$];
  interval_line_t lines[$];
  ptp_pulse_t dut_pulses[$];
  longint dut_pulse_cycles[$];
  interval_ctx_t contexts[$];
  longint status_check_at = -1;
  bit locked_before = 0;
  int status_checks = 0;
  int lock_lost_count = 0;
  int locked_count = 0;

  // figures
  longint ticks_checked = 0;
  real ptp_error_peak = 0.0;
  real master_sum = 0.0;
  real master_square = 0.0;
  real master_peak = 0.0;
  longint master_count = 0;
  real master_mean_peak = 0.0;
  longint first_locked_label = -1;
  int contexts_checked = 0;
  int entries_checked = 0;
  int entries_synthesized = 0;
  int stamps_crosschecked = 0;
  int lose_every = 0;
  int skipped_lost[2] = '{0, 0};
  int entries_lost = 0;
  int mixed_losses = 0;
  int max_push = 0;
  int max_pulse_latency = 0;

  // time source of the cycle before and the one before that, and a change timed at a generator pulse
  bit source_seen_q = 0;
  bit source_expect = 0;
  bit source_drop_armed = 0;
  int source_drop_lag = 0;
  longint source_drop_cycle = -1;
  int old_source_pulses = 0;
  real set_residual_peak = 0.0;
  int sets = 0;
  int step_first_tick[$];
  longint master_from_label = 0;
  int steady_from = 0;
  real steady_sum = 0.0;
  real steady_square = 0.0;
  real steady_peak = 0.0;
  longint steady_count = 0;

  // expectations of the test for each context, by its number
  longint expect_jump[int];
  bit [31:0] expect_addend[int];
  bit expect_step[int];
  bit expect_locked[int];

  task automatic fail(input string message);
    errors++;
    if (errors <= 40) $display("error at cycle %0d: %s", sim_cycle, message);
  endtask

  function automatic real abs_real(input real x);
    return x < 0.0 ? -x : x;
  endfunction

  // clock, frames and stamps

  function automatic ptp_wide_t line_at(input longint u0, input ptp_wide_t z0, input ptp_wide_t a,
                                        input longint u);
    return z0 + ptp_wide_t'(u - u0) * a;
  endfunction

  function automatic longint edge_of(input btm_ptp_frame frame);
    return longint'($ceil(osc.cycle_of(frame.strobe_ns)));
  endfunction

  // frames up to master time t, a sync and its delay request each
  function automatic void refill(input real t);
    btm_ptp_frame sync;
    btm_ptp_frame request;
    while (frames_until < t) begin
      net.exchange(sync, request);
      frames.push_back(sync);
      frames.push_back(request);
      frames_until = sync.master_ns;
    end
  endfunction

  function automatic ptp_model_entry_t stamp_entry(input bit event_index, input longint k,
                                                   input longint u0, input ptp_wide_t z0,
                                                   input ptp_wide_t a);
    return btm_ptp_model::entry_of(event_index, line_at(u0, z0, a, k) - (a >>> 1));
  endfunction

  // one cycle: inputs of the cycle, the model, and the checks of the cycle's outputs

  // the bench's own steps wait for the end of a cycle, the cycle itself runs in one process
  event cycle_end;
  bit   running = 0;
  bit   release_request = 0;

  task automatic advance();
    @(cycle_end);
  endtask

  initial begin : cycle_loop
    forever begin
      @(negedge clk);
      if (release_request) begin
        ptp_model_in_t in;
        rst_ni = 1'b1;
        model.reset(PeriodMs);
        sim_cycle = 0;
        level_edge = '0;
        in = '{default: 0};
        in.period_ms = PeriodMs;
        in.shadow_period_ms = PeriodMs;
        in.event_enable = event_enable;
        model.cycle(in);
        release_request = 0;
        running = 1;
      end else if (running) do_cycle();
      ->cycle_end;
    end
  end

  task automatic do_cycle();
    ptp_model_in_t in;
    longint gap_new;
    longint v;
    bit [1:0] level_next;
    bit restrobe;
    bit [31:0] restrobe_value;

    sim_cycle = longint'(cycle);
    source_expect = source_seen_q;
    source_seen_q = time_source;
    cycles_run++;
    if (budget > 0 && cycles_run > budget) begin
      $display("RESULT %s watchdog: cycle budget %0d exceeded", test_name, budget);
      $display("TEST FAILED");
      $finish;
    end

    // strobes of this cycle; a set goes alone
    set_valid = 1'b0;
    step_valid = 1'b0;
    addend_valid = 1'b0;
    sync_valid = 1'b0;
    pop = 1'b0;
    epoch = 1'b0;
    restrobe = 0;
    if (epoch_next) begin
      epoch = 1'b1;
      cfg = cfg_next;
      epoch_next = 0;
    end
    if (req_set) begin
      set_valid = 1'b1;
      set_time = req_set_time;
      req_set = 0;
      gap = req_set_gap;
      if (model.pending[0].size() > 0) begin
        restrobe = 1;
        restrobe_value = model.pending[0][$].value;
      end
    end else begin
      if (req_steps.size() > 0) begin
        step_valid = 1'b1;
        step_value = 32'(req_steps.pop_front());
      end
      if (req_addends.size() > 0) begin
        addend_valid = 1'b1;
        addend_value = req_addends.pop_front();
      end
      if (req_syncs.size() > 0) begin
        sync_valid = 1'b1;
        sync_value = req_syncs.pop_front();
      end
    end
    if (capture_count != 0 && sim_cycle - last_pop >= 2) begin
      pop = 1'b1;
      last_pop = sim_cycle;
      take_entry();
    end

    // the level that the next edge samples
    v = sim_cycle + 1 + gap;
    level_next = '0;
    while (frames.size() > 0 && edge_of(frames[0]) + StrobeWidth <= v) void'(frames.pop_front());
    if (frames.size() > 0 && edge_of(frames[0]) <= v) begin
      level_next[frames[0].event_index] = 1'b1;
      if (edge_of(frames[0]) == v) begin
        driven[frames[0].event_index].push_back(frames[0]);
        if (host_on) host.marked(frames[0]);
      end
    end
    ptp_event = level_next;

    // model of the cycle
    in.event_level = level_edge;
    in.event_enable = event_enable;
    in.cycle = cycle;
    in.mod_period = mod_period;
    in.mod_phase = mod_phase;
    in.period_ms = period_ms;
    in.shadow_period_ms = period_ms;
    in.set_valid = set_valid;
    in.set_sec = set_time.sec;
    in.set_ns = set_time.ns;
    in.step_valid = step_valid;
    in.step = step_value;
    in.addend_valid = addend_valid;
    in.addend = addend_value;
    in.sync_valid = sync_valid;
    in.sync = sync_value;
    in.latch = 1'b0;
    in.pop = pop;
    model.cycle(in);
    level_edge = level_next;
    if (restrobe) req_steps.push_front(int'(restrobe_value));

    if (model.c - 1 != sim_cycle)
      fail($sformatf("cycle_o %0d, model cycle %0d", sim_cycle, model.c - 1));
    check_model_outputs();
    check_dut_outputs();
    if (sim_cycle == source_drop_cycle) time_source = 1'b0;
  endtask

  // the model's crossings and events of this cycle
  task automatic check_model_outputs();
    foreach (model.events_new[i]) begin
      ptp_model_event_t e = model.events_new[i];
      btm_ptp_frame frame;
      model_entries.push_back(e.entry);
      // the stamp from the clock line must agree with the model's, as it does for skipped frames
      if (driven[e.event_index].size() > 0 && (lines.size() == 0 || lines[$].crossing < sim_cycle - 4))
      begin
        longint k;
        ptp_model_entry_t line_entry;
        frame = driven[e.event_index][$];
        k = edge_of(frame);
        line_entry = stamp_entry(
            e.event_index,
            k,
            sim_cycle + 1 + gap,
            model.z,
            btm_ptp_model::addend_units(
                model.addend_reg)
        );
        if (k - gap == e.seen - 1 && (line_entry.sec != e.entry.sec || line_entry.ns != e.entry.ns ||
                                      line_entry.frac != e.entry.frac))
          fail($sformatf(
               "bench stamp %0d.%09d+%04h, model %0d.%09d+%04h",
               line_entry.sec,
               line_entry.ns,
               line_entry.frac,
               e.entry.sec,
               e.entry.ns,
               e.entry.frac
               ));
        else if (k - gap == e.seen - 1) stamps_crosschecked++;
      end
    end
    if (model.pulse_valid) begin
      interval_line_t line;
      model_pulses.push_back(model.pulse);
      line.u0 = sim_cycle + 1 + gap;
      line.z0 = model.z;
      line.a = btm_ptp_model::addend_units(model.addend_reg);
      line.gap = gap;
      line.crossing = sim_cycle;
      line.addend = model.addend_reg;
      line.step = model.pulse.step;
      lines.push_back(line);
    end
  endtask

  task automatic take_entry();
    ptp_model_entry_t e;
    btm_ptp_frame truth;
    btm_ptp_frame paired;
    if (model_entries.size() == 0) begin
      fail("capture entry with no event in the model");
      return;
    end
    e = model_entries.pop_front();
    if (capture.event_index !== e.event_index || capture.sec !== e.sec || capture.ns !== e.ns ||
        capture.frac !== e.frac || capture.lost !== 1'b0)
      fail($sformatf(
           "entry input %0d %0d.%09d+%04h lost %b, model input %0d %0d.%09d+%04h",
           capture.event_index,
           capture.sec,
           capture.ns,
           capture.frac,
           capture.lost,
           e.event_index,
           e.sec,
           e.ns,
           e.frac
           ));
    entries_checked++;
    truth = (driven[capture.event_index].size() > 0) ? driven[capture.event_index].pop_front() : null;
    if (host_on) begin
      paired = host.capture(capture.event_index, capture.lost0, capture.lost1, capture.sec,
                            capture.ns, capture.frac);
      if (paired != truth) fail("host paired an entry with the wrong frame");
    end
  endtask

  task automatic check_dut_outputs();
    // generator pulses against the model, and the time base's own pulse
    if (ptp_pulse_valid === 1'b1) begin
      ptp_model_pulse_t e;
      if (source_drop_armed) begin
        source_drop_cycle = sim_cycle + source_drop_lag;
        source_drop_armed = 0;
      end
      dut_pulses.push_back(ptp_pulse);
      dut_pulse_cycles.push_back(sim_cycle);
      if (model_pulses.size() == 0) fail("generator pulse with no crossing in the model");
      else begin
        e = model_pulses.pop_front();
        if (sim_cycle - e.cycle > PulseBound)
          fail($sformatf("pulse %0d cycles after its crossing", sim_cycle - e.cycle));
        if (int'(sim_cycle - e.cycle) > max_pulse_latency)
          max_pulse_latency = int'(sim_cycle - e.cycle);
        if (ptp_pulse.label !== e.label || ptp_pulse.timestamp !== e.timestamp ||
            ptp_pulse.period !== e.period || ptp_pulse.phase !== e.phase ||
            ptp_pulse.delta !== e.delta || ptp_pulse.remainder !== e.remainder ||
            ptp_pulse.addend !== e.addend || ptp_pulse.step !== e.step ||
            ptp_pulse.synchronized !== e.synchronized || ptp_pulse.grid_ok !== e.grid_ok ||
            ptp_pulse.grid_label !== e.grid_label)
          fail($sformatf(
               "generator pulse label %0d delta %h remainder %0d addend %h step %b sync %b, model %0d %h %0d %h %b %b",
               ptp_pulse.label,
               ptp_pulse.delta,
               $signed(
                   ptp_pulse.remainder
               ),
               ptp_pulse.addend,
               ptp_pulse.step,
               ptp_pulse.synchronized,
               e.label,
               e.delta,
               $signed(
                   e.remainder
               ),
               e.addend,
               e.step,
               e.synchronized
               ));
      end
    end
    if (pulse_valid === 1'b1) begin
      if (pulse_ptp !== source_expect)
        fail($sformatf("pulse_ptp_o %b, time source two cycles before %b", pulse_ptp, source_expect));
      if (source_drop_cycle >= 0 && sim_cycle >= source_drop_cycle) old_source_pulses++;
      if (dut_pulses.size() == 0 || dut_pulse_cycles[$] != sim_cycle - 1)
        fail("time base pulse_valid_o not in the cycle after ptp_pulse_valid_i");
      else if (pulse.label !== dut_pulses[$].label || pulse.timestamp !== dut_pulses[$].timestamp ||
               pulse.period !== dut_pulses[$].period || pulse.phase !== dut_pulses[$].phase ||
               pulse.predicted !== 1'b0)
        fail($sformatf(
             "time base pulse label %0d stamp %0d, generator %0d %0d",
             pulse.label,
             pulse.timestamp,
             dut_pulses[$].label,
             dut_pulses[$].timestamp
             ));
      if (epoch_armed) begin
        cfg_next = cfg;
        cfg_next.run = 1'b1;
        cfg_next.generation = !cfg.generation;
        cfg_next.epoch_label = pulse.label;
        epoch_next = 1;
        epoch_armed = 0;
      end
      host_pulse();
    end
    if (glitch !== 1'b0 || missed !== 1'b0 || holdover_enter !== 1'b0 || holdover !== 1'b0 ||
        tracking !== 1'b0)
      fail("front end strobes or levels in ptp mode");
    if (ctx_valid === 1'b1) context_arrived();
    if (sim_cycle == status_check_at) check_status();
  endtask

  task automatic context_arrived();
    interval_ctx_t want;
    ptp_grid_pulse_t p;
    ptp_pulse_t seen;
    int index;
    index = contexts.size();
    if (index >= dut_pulses.size()) begin
      fail("context without a generator pulse");
      return;
    end
    seen = dut_pulses[index];
    p.label = seen.label;
    p.grid_label = seen.grid_label;
    p.period = seen.period;
    p.phase = seen.phase;
    p.delta = seen.delta;
    p.remainder = seen.remainder;
    p.addend = seen.addend;
    p.step = seen.step;
    p.synchronized = seen.synchronized;
    want = grid.context_of(p, cfg, ctx.epoch, servo_cfg);
    if (sim_cycle - dut_pulse_cycles[index] > PushBound)
      fail($sformatf(
           "context pushed %0d cycles after the pulse", sim_cycle - dut_pulse_cycles[index]));
    if (int'(sim_cycle - dut_pulse_cycles[index]) > max_push)
      max_push = int'(sim_cycle - dut_pulse_cycles[index]);
    if (ctx.epoch !== (index == 0)) fail($sformatf("context %0d epoch %b", index, ctx.epoch));
    if (ctx !== want)
      fail($sformatf(
           "context %0d label %0d: position %h tick %h label %0d run %b gen %b epoch %b locked %b step %b, model %h %h %0d %b %b %b %b %b (drift %h slew %h base %0d)",
           index,
           seen.label,
           ctx.position,
           ctx.tick_length,
           ctx.label,
           ctx.run,
           ctx.generation,
           ctx.epoch,
           ctx.locked,
           ctx.step,
           want.position,
           want.tick_length,
           want.label,
           want.run,
           want.generation,
           want.epoch,
           want.locked,
           want.step,
           ctx.drift,
           ctx.slew,
           ctx.base_ticks
           ));
    if (lock_lost !== (!ctx.locked && locked_before) || step_strobe !== ctx.step)
      fail($sformatf(
           "lock_lost_o %b step_o %b with context %0d (locked %b, before %b, step %b)",
           lock_lost,
           step_strobe,
           index,
           ctx.locked,
           locked_before,
           ctx.step
           ));
    if (lock_lost === 1'b1) lock_lost_count++;
    if (ctx.locked) locked_count++;
    locked_before   = ctx.locked;
    status_check_at = sim_cycle + 100;
    contexts_checked++;
    contexts.push_back(ctx);
    if (index > 0) check_ticks(index - 1);
  endtask

  // status in ptp mode: idle, the last context's lock and tick length, nothing else
  task automatic check_status();
    servo_status_t want;
    wide_t freq;
    freq = (wide_t'({72'h0, contexts[$].tick_length}) - (wide_t'(64) <<< 48)) >>> 12;
    if (freq > wide_t'(32'h7fff_ffff)) freq = wide_t'(32'h7fff_ffff);
    if (freq < -(wide_t'(1) <<< 31)) freq = -(wide_t'(1) <<< 31);
    want = '0;
    want.mode = ServoIdle;
    want.locked = contexts[$].locked;
    want.freq_error = freq[31:0];
    if (servo_status !== want)
      fail($sformatf(
           "servo status mode %0d locked %b slewing %b phase %h freq %h drift %h slew %h, expected idle %b freq %h",
           servo_status.mode,
           servo_status.locked,
           servo_status.slewing,
           servo_status.phase_error,
           servo_status.freq_error,
           servo_status.drift,
           servo_status.slew_remaining,
           want.locked,
           want.freq_error
           ));
    status_checks++;
  endtask

  // ticks of one interval against the clock line of that interval and against the master

  task automatic check_ticks(input int j);
    interval_ctx_t c;
    interval_line_t line;
    longint index;
    ptp_wide_t gap_units;
    ptp_wide_t x;
    ptp_wide_t start_units;
    ptp_wide_t tick_units;
    ptp_wide_t total;
    real err_ns;
    real master_ns;
    real mean_ns;
    real u;
    int first_step;
    int flagged;
    c = contexts[j];
    line = lines[j];
    index = longint'(c.label);
    gap_units = ptp_wide_t'(line.gap / 400) <<< 32;
    start_units = ptp_wide_t'(index) * ptp_wide_t'(PeriodNs) * PtpNsUnits;
    tick_units = ptp_wide_t'(62_500) * PtpNsUnits;
    mean_ns = 0.0;

    // labels and adjustments that the test expects at this crossing
    if (j > 0 && expect_jump.exists(j))
      if (longint'(c.label) - longint'(contexts[j-1].label) != expect_jump[j])
        fail($sformatf(
             "label %0d follows %0d, expected a jump of %0d",
             c.label,
             contexts[j-1].label,
             expect_jump[j]
             ));
    if (expect_addend.exists(j) && line.addend != expect_addend[j])
      fail($sformatf(
           "interval %0d runs with addend %h, expected %h", c.label, line.addend, expect_addend[j]
           ));
    if (expect_addend.exists(j) && dut_pulses[j].addend != expect_addend[j])
      fail($sformatf(
           "pulse %0d carries addend %h, expected %h",
           c.label,
           dut_pulses[j].addend,
           expect_addend[j]
           ));
    if (expect_locked.exists(j) && c.locked != expect_locked[j])
      fail($sformatf(
           "context %0d (label %0d) locked %b, expected %b", j, c.label, c.locked, expect_locked[j]
           ));
    if (expect_step.exists(j) && c.step != expect_step[j])
      fail($sformatf(
           "context %0d (label %0d) step flag %b, expected %b", j, c.label, c.step, expect_step[j]
           ));

    for (int m = 0; m < int'(c.base_ticks); m++) begin
      // the counters wrap, the virtual position does not
      x = ptp_wide_t'({64'h0, btm_ptp_grid_model::position_at(c, wide_t'(m) <<< 16)}) + gap_units;
      x = btm_ptp_model::floor_mod(x, ptp_wide_t'(1) <<< 64);
      total = (line.z0 - start_units - ptp_wide_t'(m) * tick_units) * PtpNsUnits +
          (x * 400 - (ptp_wide_t'(line.u0) <<< 32)) * line.a;
      err_ns = real'(total) / 18446744073709551616.0;
      if (abs_real(err_ns) > GridBoundNs)
        fail($sformatf("tick %0d of interval %0d lies %.3f ns off the ptp clock", m, c.label, err_ns
             ));
      if (abs_real(err_ns) > ptp_error_peak) ptp_error_peak = abs_real(err_ns);
      ticks_checked++;
      if (host_on && c.locked && longint'(c.label) >= master_from_label) begin
        u = real'(x) * 400.0 / 4294967296.0;
        master_ns = osc.true_ns(u) - (real'((index - BaseSecond) * PeriodNs) + 62_500.0 * real'(m));
        master_sum += master_ns;
        master_square += master_ns * master_ns;
        master_count++;
        mean_ns += master_ns;
        if (abs_real(master_ns) > master_peak) master_peak = abs_real(master_ns);
        if (j >= steady_from) begin
          steady_sum += master_ns;
          steady_square += master_ns * master_ns;
          steady_count++;
          if (abs_real(master_ns) > steady_peak) steady_peak = abs_real(master_ns);
        end
      end
    end
    if (host_on && c.locked && longint'(c.label) >= master_from_label) begin
      mean_ns /= real'(c.base_ticks);
      if (abs_real(mean_ns) > master_mean_peak) master_mean_peak = abs_real(mean_ns);
      if (first_locked_label < 0) first_locked_label = longint'(c.label);
    end

    // step flags of the ticks by the step span rule: from the first tick that projects into a stepped
    // interval, StepSpan ticks in tick order
    if (j + 1 < contexts.size() && contexts[j+1].step) begin
      first_step = int'(c.base_ticks) - int'(ProjectTicks);
      flagged = int'(c.base_ticks) - first_step;
      step_first_tick.push_back(first_step);
      if (flagged > int'(StepSpan)) fail("step span shorter than the projection");
    end
  endtask

  // skipping: the clock is set so that it continues as if the cycles between had run

  function automatic bit conflict(input longint u_b);
    foreach (frames[i]) begin
      longint k = edge_of(frames[i]);
      if (k > u_b + 4) break;
      if (k + StrobeWidth + 2 >= u_b && k <= u_b + 4) return 1;
    end
    return 0;
  endfunction

  // the set strobed in the next cycle lands the clock at virtual cycle near target
  task automatic skip_to(input longint target);
    longint s;
    longint u0;
    ptp_wide_t z0;
    ptp_wide_t a;
    longint base;
    longint best_gap;
    ptp_wide_t best_frac;
    ptp_wide_t value;
    ptp_wide_t frac;
    ptp_model_time_t resolved;
    longint search;

    search = SetSearch;

    // settle: no frame high, every entry read, no write waiting
    while (ptp_event != 0 || capture_count != 0 || model_entries.size() > 0 ||
           req_addends.size() > 0 || req_steps.size() > 0 || req_syncs.size() > 0 || epoch_next)
      advance();

    // the next cycle is s + 1; the set in it makes cycle s + 2 virtual s + 2 + gap_new
    s  = sim_cycle + 1;
    u0 = sim_cycle + 1 + gap;
    z0 = model.z;
    a  = btm_ptp_model::addend_units(model.addend_reg);
    if (target <= s + 1 + gap + 1000) return;
    base = 400 * ((target - SetSearch * 400 - s - 1) / 400);
    best_gap = -1;
    best_frac = 0;
    for (longint i = 0; i < search; i++) begin
      longint g = base + 400 * i;
      if (g <= gap) continue;
      if (conflict(s + 1 + g)) continue;
      value = line_at(u0, z0, a, s + 1 + g);
      frac  = btm_ptp_model::floor_mod(value, PtpNsUnits);
      if (best_gap < 0 || frac < best_frac) begin
        best_gap  = g;
        best_frac = frac;
      end
    end
    if (best_gap < 0) begin
      fail("no cycle to skip to");
      return;
    end

    // frames whose strobes fall in the skipped cycles are stamped from the clock line
    while (frames.size() > 0 && edge_of(
        frames[0]
    ) <= s + best_gap) begin
      btm_ptp_frame frame = frames.pop_front();
      longint k = edge_of(frame);
      ptp_model_entry_t e;
      btm_ptp_frame paired;
      if (k <= u0) continue;
      e = stamp_entry(frame.event_index, k, u0, z0, a);
      entries_synthesized++;
      if (host_on) begin
        host.marked(frame);
        // two entries of the skipped cycles in every lose_every are lost, a sync and a delay request
        // mixed, and the next entry carries both counts
        if (lose_every > 0 && entries_synthesized % lose_every < 2 && frames.size() > 0 && edge_of(
                frames[0]
            ) <= s + best_gap) begin
          skipped_lost[frame.event_index]++;
          entries_lost++;
          continue;
        end
        paired = host.capture(frame.event_index, 8'(skipped_lost[0]), 8'(skipped_lost[1]), e.sec,
                              e.ns, e.frac);
        if (skipped_lost[0] != 0 && skipped_lost[1] != 0) mixed_losses++;
        skipped_lost = '{0, 0};
        if (paired != frame) fail("host paired a skipped frame with the wrong frame");
      end
    end

    value = line_at(u0, z0, a, s + 1 + best_gap);
    resolved = btm_ptp_model::resolve(value);
    req_set_time.sec = resolved.sec;
    req_set_time.ns = resolved.ns;
    req_set_gap = best_gap;
    req_set = 1;
    if (real'(resolved.frac) / 4294967296.0 > set_residual_peak)
      set_residual_peak = real'(resolved.frac) / 4294967296.0;
    sets++;
    advance();
    host_service();
  endtask

  // host service: frames, pulses and writes

  task automatic host_service();
    refill(osc.true_ns(real'(sim_cycle + gap)) + 0.3e9);
    if (!host_on) return;
    while (host.addends.size() > 0) req_addends.push_back(host.addends.pop_front());
    while (host.steps_written.size() > 0) req_steps.push_back(host.steps_written.pop_front());
    while (host.syncs.size() > 0) req_syncs.push_back(host.syncs.pop_front());
  endtask

  // virtual cycle of the next crossing with the addend in force
  function automatic longint next_crossing();
    return sim_cycle + 1 + gap + model.cycles_to_crossing();
  endfunction

  // run until the crossing of the next boundary has given its context, with the test's actions
  // strobed at their offsets from that crossing (negative before it)
  task automatic run_interval(input action_t actions[$]);
    longint crossing_at;
    int pulses_before;
    longint cross_sim;
    action_t late[$];

    // actions well before the crossing each get a window of their own
    foreach (actions[i]) begin
      if (actions[i].offset < -PreCycles + 200) begin
        crossing_at = next_crossing();
        skip_to(crossing_at + actions[i].offset - 600);
        while (sim_cycle + 1 + gap < crossing_at + actions[i].offset) begin
          advance();
          host_service();
        end
        queue_action(actions[i]);
        run_cycles(200);
      end else late.push_back(actions[i]);
    end

    crossing_at = next_crossing();
    skip_to(crossing_at - PreCycles);
    pulses_before = lines.size();
    crossing_at   = next_crossing();
    foreach (late[i]) begin
      while (sim_cycle + 1 + gap < crossing_at + late[i].offset) begin
        advance();
        host_service();
      end
      queue_action(late[i]);
    end
    while (lines.size() == pulses_before) begin
      advance();
      host_service();
    end
    cross_sim = lines[$].crossing;
    if (late.size() > 0 && cross_sim + lines[$].gap != crossing_at)
      fail($sformatf(
           "crossing in virtual cycle %0d, predicted %0d", cross_sim + lines[$].gap, crossing_at));
    while (sim_cycle < cross_sim + PostCycles || contexts.size() < lines.size()) begin
      advance();
      host_service();
    end
  endtask

  task automatic run_cycles(input int count);
    int left;
    left = count;
    while (left > 0) begin
      advance();
      left--;
    end
  endtask

  task automatic queue_action(input action_t action);
    case (action.kind)
      ActAddend: req_addends.push_back(32'(action.value));
      ActStep:   req_steps.push_back(int'(action.value));
      default:   req_syncs.push_back(action.value[0]);
    endcase
  endtask

  // the host's pulse handling, once the time base has shown the pulse
  task automatic host_pulse();
    ptp_pulse_t p;
    if (!host_on || dut_pulses.size() == 0) return;
    p = dut_pulses[$];
    host.pulse(real'((longint'(p.label) - BaseSecond) * PeriodNs), real'(PeriodNs), p.step);
    if (verbose)
      $display(
          "host at pulse %0d: offset %.2f ns, correction %.3f ppb, exchanges %0d, oscillator %.4f ppm",
          p.label,
          host.last_offset,
          host.correction,
          host.exchanges,
          osc.offset_at(
              osc.true_ns(real'(sim_cycle + gap))
          ) * 1e6
      );
    host_service();
  endtask

  // start: reset, ptp source, the host's set to the master's time, the apply at the first pulse

  task automatic start(input real offset_ppm, input real drift_ppm_s, input real start_error_ns,
                       input longint unsigned seed);
    rst_ni = 1'b0;
    time_source = 1'b0;
    epoch = 1'b0;
    epoch_next = 0;
    epoch_armed = 0;
    req_set = 0;
    req_addends.delete();
    req_steps.delete();
    req_syncs.delete();
    frames.delete();
    foreach (driven[i]) driven[i].delete();
    model_pulses.delete();
    model_entries.delete();
    lines.delete();
    dut_pulses.delete();
    dut_pulse_cycles.delete();
    contexts.delete();
    locked_before   = 0;
    status_check_at = -1;
    expect_jump.delete();
    expect_addend.delete();
    expect_step.delete();
    expect_locked.delete();
    frames_until = 0.0;
    skipped_lost = '{0, 0};
    entries_lost = 0;
    mixed_losses = 0;
    last_pop = -10;
    model = new();
    grid = new();
    osc = new(offset_ppm * 1e-6, drift_ppm_s * 1e-6, 0.7e9);
    net = new(seed, 1_234.0, 15.0);
    host = new(BaseSecond);
    cfg = '0;
    cfg.pulse_period_ms = 10'(PeriodMs);
    cfg.rate = '0;
    servo_cfg = '0;
    servo_cfg.slew_rate = DefaultSlewRate;
    servo_cfg.slew_limit = DefaultSlewLimit;
    gap = 0;
    running = 0;
    run_cycles(3);
    release_request = 1;
    advance();
    run_cycles(4);
    time_source = 1'b1;
    grid.clear();
    run_cycles(4);

    // the host sets the clock to the master's time, with its own error
    begin
      real t;
      longint whole;
      t = osc.true_ns(real'(sim_cycle + 2)) + start_error_ns;
      whole = longint'($floor(t));
      req_set_time.sec = 48'(BaseSecond + whole / PeriodNs);
      req_set_time.ns = 30'(whole % PeriodNs);
      req_set_gap = gap;
      req_set = 1;
      advance();
      net.start_at(osc.true_ns(real'(sim_cycle + gap)) + 1e6);
      frames_until = 0.0;
      refill(osc.true_ns(real'(sim_cycle + gap)) + 0.3e9);
      while (frames.size() > 0 && edge_of(
          frames[0]
      ) <= sim_cycle + gap + 10)
      void'(frames.pop_front());
    end
    epoch_armed = 1;
  endtask

  task automatic report_common();
    $display(
        "RESULT %s contexts %0d bit-exact checks, %0d ticks checked, worst tick against the ptp clock %.4f ps",
        test_name, contexts_checked, ticks_checked, ptp_error_peak * 1000.0);
    $display(
        "RESULT %s pulse latency %0d cycles, context push %0d cycles after the pulse, %0d entries from the dut, %0d stamped in skipped cycles, %0d stamps cross-checked, %0d status checks",
        test_name, max_pulse_latency, max_push, entries_checked, entries_synthesized,
        stamps_crosschecked, status_checks);
    $display(
        "RESULT %s %0d clock sets to skip cycles, largest residual %.4f ps, %0d cycles simulated",
        test_name, sets, set_residual_peak * 1000.0, cycles_run);
  endtask

  `include "timebase_ptp/tb_btm_timebase_ptp_cases.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ppm";
    void'($value$plusargs("budget=%d", budget));
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("lose_every=%d", lose_every));
    run_test();
    report_common();
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("RESULT %s %0d errors", test_name, errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
