module tb_btm_timebase #(
    // nonzero starts the counter this many cycles below 2^32
    parameter int unsigned WrapLead = 0
);
  import btm_pkg::*;

  localparam int ClockPs = 2442;
  localparam longint unsigned CycleStart = (WrapLead == 0) ? 64'd0 : (64'd1 << 32) - 64'(WrapLead);
  localparam longint unsigned HighCeiling = 64'hffff_fffe;
  localparam longint unsigned CyclesPerMsTb = 409_600;
  localparam int PulseLatencyTb = 4;

  typedef struct {
    bit valid;
    longint unsigned stamp;
    int unsigned period;
    int unsigned phase;
    bit predicted;
    int unsigned label;
    bit late;
    bit glitch;
    bit missed;
    bit enter;
    bit tracking;
    bit holdover;
  } expect_t;

  typedef enum int {
    ModelAcquire,
    ModelTrack,
    ModelHoldover
  } model_state_e;

  // slot model in absolute time, written from the unit's document
  class timebase_model;
    longint unsigned period;
    int unsigned periods;
    int unsigned phases;
    longint unsigned window;
    int unsigned miss_limit;
    model_state_e state;
    longint unsigned anchor;
    int unsigned anchor_period;
    int unsigned anchor_phase;
    bit anchor_predicted;
    longint unsigned close_end;
    longint unsigned candidate;
    bit candidate_valid;
    int unsigned misses;

    function void reset();
      state = ModelAcquire;
      anchor = 0;
      anchor_predicted = 0;
      close_end = 0;
      candidate = 0;
      candidate_valid = 0;
      misses = 0;
    endfunction

    function longint unsigned low();
      return (period > window) ? period - window : 0;
    endfunction

    function longint unsigned high();
      longint unsigned sum = period + window;
      return (sum > HighCeiling) ? HighCeiling : sum;
    endfunction

    function expect_t slot(longint unsigned stamp, bit rise, bit rise_next);
      expect_t result = '{default: 0};
      longint unsigned elapsed = stamp - anchor;
      longint unsigned candidate_elapsed = stamp - candidate;
      bit late = (state != ModelAcquire) && (elapsed > high());
      bit accept = 0;
      int unsigned limit = (miss_limit == 0) ? 1 : miss_limit;
      case (state)
        ModelAcquire: accept = rise;
        ModelTrack:
        accept = rise && (elapsed >= low()) && (elapsed <= high()) && (longint'(stamp - close_end) > 0);
        ModelHoldover:
        accept = rise && candidate_valid && (candidate_elapsed >= low()) &&
            (candidate_elapsed <= high());
        default: accept = 0;
      endcase
      if (accept) begin
        // a confirmation less than P / 2 after a stand-in is a late return, seen only by the servo
        if (state == ModelHoldover && anchor_predicted && elapsed < period / 2) result.late = 1;
        else result.valid = 1;
        result.stamp = stamp;
        result.period = 32'((stamp - CycleStart) / 400);
        result.phase = int'((stamp - CycleStart) % 400);
        anchor_period = result.period;
        anchor_phase = result.phase;
        close_end = (state == ModelTrack) ? anchor + high() : stamp;
        anchor = stamp;
        anchor_predicted = 0;
        misses = 0;
        state = ModelTrack;
        candidate_valid = 0;
      end else begin
        if (rise && state == ModelTrack) result.glitch = 1;
        if (rise && state == ModelHoldover) begin
          candidate_valid = 1;
          candidate = stamp;
        end else if (candidate_valid && candidate_elapsed > high()) begin
          candidate_valid = 0;
        end
        if (late && !rise_next) begin
          anchor = anchor + period;
          anchor_predicted = 1;
          close_end = anchor;
          result.valid = 1;
          result.predicted = 1;
          result.missed = 1;
          result.stamp = anchor;
          anchor_period = anchor_period + periods;
          anchor_phase = anchor_phase + phases;
          if (anchor_phase >= 400) begin
            anchor_phase -= 400;
            anchor_period++;
          end
          result.period = anchor_period;
          result.phase  = anchor_phase;
          if (misses < 255) misses++;
          if (state == ModelTrack && misses >= limit) begin
            state = ModelHoldover;
            result.enter = 1;
            candidate_valid = 0;
          end
        end
      end
      result.tracking = (state == ModelTrack);
      result.holdover = (state == ModelHoldover);
      return result;
    endfunction
  endclass

  // dut
  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock edge, so the asynchronous reset acts on the power-up state
  initial #0.1 rst_ni = 1'b0;
  logic timepulse = 1'b0;
  cfg_t cfg;
  logic [31:0] window;
  logic [7:0] miss_limit;
  logic next_label_valid = 1'b0;
  logic [31:0] next_label = '0;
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
  servo_cfg_t servo_cfg = '0;
  logic ctx_valid;
  interval_ctx_t ctx;
  servo_status_t servo_status;
  logic lock_lost;
  logic step;

  always #1.221 clk = ~clk;

  btm_timebase #(
      .CycleStart(CycleStart)
  ) dut (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .timepulse_i       (timepulse),
      .cfg_i             (cfg),
      .window_i          (window),
      .miss_limit_i      (miss_limit),
      .next_label_valid_i(next_label_valid),
      .next_label_i      (next_label),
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
      .epoch_i           (1'b0),
      .servo_cfg_i       (servo_cfg),
      .time_source_i     (1'b0),
      .ptp_pulse_valid_i (1'b0),
      .ptp_pulse_i       ('0),
      .ctx_valid_o       (ctx_valid),
      .ctx_o             (ctx),
      .servo_status_o    (servo_status),
      .lock_lost_o       (lock_lost),
      .step_o            (step)
  );

  // bench state
  timebase_model model = new();
  expect_t expect_at[longint];
  bit rise_at[longint];
  int unsigned rise_plan[longint];
  int unsigned fall_plan[longint];
  int unsigned label_plan[longint];
  longint edge_count = 0;
  longint total_edges = 0;
  longint budget = 1_000_000;
  longint t0_ps = 0;
  int generation = 0;
  bit sample_prev = 1'b1;
  longint unsigned window_prev = 0;
  bit label_pending = 0;
  int unsigned label_written = 0;
  int unsigned label_last = 32'hffff_ffff;
  int errors = 0;
  longint unsigned cycle_prev = 0;

  // dut events seen by the monitor
  longint ev_edge[$];
  longint unsigned ev_stamp[$];
  bit ev_predicted[$];
  int unsigned ev_label[$];
  longint glitch_edges[$];
  longint missed_edges[$];
  longint enter_edges[$];
  longint late_edges[$];
  interval_ctx_t contexts[$];
  int step_strobes = 0;
  longint unsigned late_stamps[$];
  longint unsigned driven_stamps[$];

  function automatic longint now_ps();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction

  function automatic bit rise_effective(longint k);
    return (k >= 2) && rise_at.exists(k);
  endfunction

  function automatic longint unsigned period_ms();
    return longint'((cfg.pulse_period_ms == 0) ? 1 : cfg.pulse_period_ms);
  endfunction

  // the servo's spacing once it tracks and was made for the active pulse period, else the nominal one
  function automatic bit spacing_used();
    return dut.spacing_valid === 1'b1 && longint'(dut.spacing_ticks) == 16 * period_ms();
  endfunction

  function automatic longint unsigned period_cycles();
    return spacing_used() ? longint'(dut.spacing_cycles) : period_ms() * CyclesPerMsTb;
  endfunction

  function automatic int unsigned period_periods();
    return spacing_used() ? int'(dut.spacing_periods) : int'(period_ms()) * 1024;
  endfunction

  function automatic int unsigned period_phases();
    return spacing_used() ? int'(dut.spacing_phase) : 0;
  endfunction

  task automatic check_spacing(interval_ctx_t c);
    logic [127:0] estimate;
    longint unsigned periods;
    longint unsigned phase;
    bit tracks;
    tracks = servo_status.mode == ServoTrack || servo_status.mode == ServoHoldover;
    if (dut.spacing_valid !== tracks) begin
      fail($sformatf("spacing valid %b in servo mode %0d", dut.spacing_valid, servo_status.mode));
      return;
    end
    if (!tracks) return;

    // every test here runs with zero drift gains, so a and d stay 0 and vm is the context's v
    if (servo_status.drift !== '0)
      fail($sformatf("drift readout %h with zero drift gains", servo_status.drift));
    estimate = (128'(c.base_ticks) * 128'(c.tick_length)) >> 16;
    periods = 64'(estimate >> 32);
    phase = 64'(((estimate & 128'hffff_ffff) * 400) >> 32);
    if (dut.spacing_periods !== 32'(periods) || dut.spacing_phase !== PhaseW'(phase) ||
        dut.spacing_cycles !== 32'(periods * 400 + phase) || dut.spacing_ticks !== c.base_ticks)
      fail($sformatf(
           "spacing %0d cycles, %0d periods, phase %0d, expected %0d %0d",
           dut.spacing_cycles,
           dut.spacing_periods,
           dut.spacing_phase,
           periods,
           phase
           ));
  endtask

  task automatic fail(string message);
    errors++;
    $display("error at edge %0d: %s", edge_count, message);
  endtask

  // edge process: own sample, drives, model, labels
  initial begin : edges
    forever begin
      @(posedge clk);
      if (rst_ni) begin
        longint n;
        bit sample;
        edge_count++;
        total_edges++;
        n = edge_count;
        if (total_edges > budget) $fatal(1, "watchdog: cycle budget %0d exceeded", budget);

        sample = timepulse;
        if (n >= 2 && ((sample && !sample_prev) != rise_effective(n)))
          fail($sformatf("bench sample and drive time disagree at edge %0d", n));
        sample_prev = sample;

        if (rise_plan.exists(n + 1)) begin
          automatic int offset = int'(rise_plan[n+1]);
          automatic int g = generation;
          automatic longint target = n + 1;
          fork
            begin
              #(real'(offset) / 1000.0);
              if (g == generation) begin
                automatic longint since = now_ps() - t0_ps;
                automatic longint k = since / ClockPs + 1;
                if (since % ClockPs == 0) fail("pulse driven on a clock edge");
                if (k != target) fail($sformatf("pulse lands at edge %0d, planned %0d", k, target));
                if (timepulse) fail("pulse planned while the timepulse is high");
                timepulse  = 1'b1;
                rise_at[k] = 1'b1;
                if (k >= 2) driven_stamps.push_back(CycleStart + longint'(k));
              end
            end
          join_none
        end
        if (fall_plan.exists(n)) begin
          automatic int offset = int'(fall_plan[n]);
          automatic int g = generation;
          fork
            begin
              #(real'(offset) / 1000.0);
              if (g == generation) timepulse = 1'b0;
            end
          join_none
        end

        // slot n - 1 uses the window sampled at its own edge
        if (n >= 2) begin
          model.period = period_cycles();
          model.periods = period_periods();
          model.phases = period_phases();
          model.window = window_prev;
          model.miss_limit = miss_limit;
          expect_at[n+3] =
              model.slot(CycleStart + longint'(n - 1), rise_effective(n - 1), rise_effective(n));
        end
        window_prev = window;

        // label of a pulse raised at this edge
        if (expect_at.exists(n) && expect_at[n].valid) begin
          automatic int unsigned label;
          if (next_label_valid) label = next_label;
          else if (label_pending) label = label_written;
          else label = label_last + 1;
          expect_at[n].label = label;
          label_last = label;
          label_pending = 0;
        end else if (next_label_valid) begin
          label_pending = 1;
          label_written = next_label;
        end

        next_label_valid <= label_plan.exists(n + 1);
        next_label <= label_plan.exists(n + 1) ? label_plan[n+1] : 32'd0;
      end
    end
  end

  // monitor, samples in the middle of each cycle
  initial begin : monitor
    forever begin
      @(negedge clk);
      if (!rst_ni) begin
        if (cycle !== CycleStart || mod_phase !== '0 || mod_period !== '0)
          fail("counters not at their reset values during reset");
        if (pulse_valid !== 1'b0 || glitch !== 1'b0 || missed !== 1'b0 ||
            holdover_enter !== 1'b0 || tracking !== 1'b0 || holdover !== 1'b0 || pulse !== '0 ||
            pulse_ptp !== 1'b0 || ctx_valid !== 1'b0 || lock_lost !== 1'b0 || step !== 1'b0)
          fail("outputs not at their reset values during reset");
        cycle_prev = cycle;
      end else begin
        automatic longint  n = edge_count;
        automatic expect_t e = '{default: 0};
        if (cycle !== CycleStart + longint'(n)) fail($sformatf("cycle_o %h", cycle));
        if (n > 0 && cycle !== cycle_prev + 1) fail("cycle_o did not step by one");
        if (mod_phase !== PhaseW'(n % 400)) fail($sformatf("mod_phase_o %0d", mod_phase));
        if (mod_period !== 32'(n / 400)) fail($sformatf("mod_period_o %0d", mod_period));
        cycle_prev = cycle;

        if (expect_at.exists(n)) begin
          e = expect_at[n];
          expect_at.delete(n);
        end else if (n > PulseLatencyTb) begin
          fail("model has no expectation");
        end
        if (pulse_valid !== e.valid || glitch !== e.glitch || missed !== e.missed ||
            holdover_enter !== e.enter || tracking !== e.tracking || holdover !== e.holdover)
          fail($sformatf(
               "strobes valid %b glitch %b missed %b enter %b tracking %b holdover %b, expected %b %b %b %b %b %b",
               pulse_valid,
               glitch,
               missed,
               holdover_enter,
               tracking,
               holdover,
               e.valid,
               e.glitch,
               e.missed,
               e.enter,
               e.tracking,
               e.holdover
               ));
        if (dut.late_valid_q !== e.late)
          fail($sformatf("late return %b, expected %b", dut.late_valid_q, e.late));
        if (dut.late_valid_q === 1'b1 && e.late &&
            (dut.late_pulse_q.timestamp !== e.stamp || dut.late_pulse_q.period !== e.period ||
             dut.late_pulse_q.phase !== PhaseW'(e.phase)))
          fail($sformatf(
               "late return stamp %h period %0d phase %0d, expected %h %0d %0d",
               dut.late_pulse_q.timestamp,
               dut.late_pulse_q.period,
               dut.late_pulse_q.phase,
               e.stamp,
               e.period,
               e.phase
               ));
        if (dut.late_valid_q === 1'b1) begin
          late_edges.push_back(n);
          late_stamps.push_back(dut.late_pulse_q.timestamp);
        end
        if (pulse_valid === 1'b1 && e.valid &&
            (pulse.timestamp !== e.stamp || pulse.predicted !== e.predicted || pulse.label !== e.label ||
             pulse.period !== e.period || pulse.phase !== PhaseW'(e.phase)))
          fail($sformatf(
               "pulse stamp %h period %0d phase %0d predicted %b label %h, expected %h %0d %0d %b %h",
               pulse.timestamp,
               pulse.period,
               pulse.phase,
               pulse.predicted,
               pulse.label,
               e.stamp,
               e.period,
               e.phase,
               e.predicted,
               e.label
               ));

        // the time source is held at GPS, so every pulse is a GPS pulse
        if (pulse_valid === 1'b1 && pulse_ptp !== 1'b0) fail("pulse_ptp_o set in GPS mode");

        // spacing against the last context, once the servo has had time to finish its event
        if (pulse_valid === 1'b1 && contexts.size() > 0 && ev_edge.size() > 0 &&
            n - ev_edge[$] > 4000)
          check_spacing(contexts[$]);
        if (pulse_valid === 1'b1) begin
          ev_edge.push_back(n);
          ev_stamp.push_back(pulse.timestamp);
          ev_predicted.push_back(pulse.predicted);
          ev_label.push_back(pulse.label);
        end
        if (glitch === 1'b1) glitch_edges.push_back(n);
        if (ctx_valid === 1'b1) contexts.push_back(ctx);
        if (ctx_valid === 1'b1 && ctx.drift !== '0)
          fail($sformatf("context of label %0d has drift %h with zero drift gains", ctx.label,
                         ctx.drift));
        if (step === 1'b1) step_strobes++;
        if (missed === 1'b1) missed_edges.push_back(n);
        if (holdover_enter === 1'b1) enter_edges.push_back(n);
      end
    end
  end

  // stimulus helpers
  // reset for some cycles, released at a falling edge, optionally with the timepulse held as it is and
  // a NEXT_LABEL write sampled at the first edge after release
  task automatic apply_reset(int cycles, bit hold_pulse = 0, bit first_label_valid = 0,
                             int unsigned first_label = 0);
    @(negedge clk);
    rst_ni = 1'b0;
    generation++;
    rise_plan.delete();
    fall_plan.delete();
    label_plan.delete();
    next_label_valid = 1'b0;
    if (!hold_pulse) timepulse = 1'b0;
    repeat (cycles) @(negedge clk);
    model.reset();
    expect_at.delete();
    rise_at.delete();
    label_pending = 0;
    label_last = 32'hffff_ffff;
    edge_count = 0;
    sample_prev = 1'b1;
    window_prev = window;
    t0_ps = now_ps() - ClockPs / 2;
    next_label_valid = first_label_valid;
    next_label = first_label;
    rst_ni = 1'b1;
  endtask

  task automatic wait_edge(longint k);
    while (edge_count < k) @(negedge clk);
  endtask

  // timepulse sampled high first at edge k, for width edges
  task automatic pulse_at(longint k, int width = 20);
    if (k - 1 <= edge_count) $fatal(1, "pulse at edge %0d planned too late", k);
    rise_plan[k] = $urandom_range(ClockPs - 1, 1);
    fall_plan[k-1+width] = $urandom_range(ClockPs - 1, 1);
  endtask

  task automatic fall_at(longint k);
    fall_plan[k-1] = $urandom_range(ClockPs - 1, 1);
  endtask

  // NEXT_LABEL write sampled at edge k
  task automatic label_at(longint k, int unsigned value);
    if (k - 1 <= edge_count) $fatal(1, "label write at edge %0d planned too late", k);
    label_plan[k] = value;
  endtask

  task automatic clear_events();
    ev_edge.delete();
    ev_stamp.delete();
    ev_predicted.delete();
    ev_label.delete();
    glitch_edges.delete();
    missed_edges.delete();
    enter_edges.delete();
    late_edges.delete();
    contexts.delete();
    step_strobes = 0;
    late_stamps.delete();
    driven_stamps.delete();
  endtask

  function automatic int count_predicted(bit predicted);
    int count = 0;
    foreach (ev_predicted[i]) if (ev_predicted[i] == predicted) count++;
    return count;
  endfunction

  function automatic int find_stamp(longint unsigned stamp);
    foreach (ev_stamp[i]) if (ev_stamp[i] == stamp) return i;
    return -1;
  endfunction

  function automatic bit edge_listed(longint edges[$], longint k);
    foreach (edges[i]) if (edges[i] == k) return 1;
    return 0;
  endfunction

  task automatic expect_counts(int accepted, int predicted, int glitches, int enters);
    if (count_predicted(0) != accepted)
      fail($sformatf("%0d accepted pulses, expected %0d", count_predicted(0), accepted));
    if (count_predicted(1) != predicted)
      fail($sformatf("%0d predicted pulses, expected %0d", count_predicted(1), predicted));
    if (glitch_edges.size() != glitches)
      fail($sformatf("%0d glitches, expected %0d", glitch_edges.size(), glitches));
    if (enter_edges.size() != enters)
      fail($sformatf("%0d holdover entries, expected %0d", enter_edges.size(), enters));
  endtask

  task automatic expect_accepted(longint k);
    int i = find_stamp(CycleStart + longint'(k));
    if (i < 0 || ev_predicted[i]) fail($sformatf("pulse at edge %0d not accepted", k));
    else if (ev_edge[i] != k + PulseLatencyTb)
      fail($sformatf("pulse at edge %0d emitted at edge %0d", k, ev_edge[i]));
  endtask

  task automatic expect_glitch(longint k);
    if (!edge_listed(glitch_edges, k + PulseLatencyTb) || find_stamp(CycleStart + longint'(k)) >= 0)
      fail($sformatf("pulse at edge %0d not rejected as a glitch", k));
  endtask

  task automatic expect_late(longint k);
    bit found = 0;
    foreach (late_stamps[i])
      if (late_stamps[i] == CycleStart + longint'(k)) begin
        found = 1;
        if (late_edges[i] != k + PulseLatencyTb)
          fail($sformatf("late return at edge %0d reported at edge %0d", k, late_edges[i]));
      end
    if (!found || find_stamp(CycleStart + longint'(k)) >= 0)
      fail($sformatf("pulse at edge %0d not taken as a late return", k));
  endtask

  task automatic expect_stand_in(longint stamp_edge, longint emit_edge);
    int i = find_stamp(CycleStart + longint'(stamp_edge));
    if (i < 0 || !ev_predicted[i] || ev_edge[i] != emit_edge)
      fail($sformatf("no stand-in for edge %0d emitted at edge %0d", stamp_edge, emit_edge));
  endtask

  task automatic finish_run(longint k);
    wait_edge(k);
    repeat (2) @(negedge clk);
  endtask

  `include "timebase/tb_btm_timebase_cases.svh"

  initial begin : main
    string name;
    int seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "timestamp";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cfg = '0;
    cfg.pulse_period_ms = 10'd1;
    window = DefaultWindow;
    miss_limit = DefaultMissLimit;
    apply_reset(5);
    case (name)
      "timestamp": case_timestamp();
      "window": case_window();
      "glitch": case_glitch();
      "missing": case_missing();
      "holdover": case_holdover();
      "return": case_return();
      "servo_glitch": case_servo_glitch();
      "servo_return": case_servo_return();
      "servo_missed": case_servo_missed();
      "labels": case_labels();
      "wrap": case_wrap();
      "reset": case_reset();
      default: $fatal(1, "unknown test %s", name);
    endcase
    if (expect_at.num() > 8) fail("expectations left over");
    $display("%s: %0d cycles, %0d errors", name, total_edges, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
