module tb_btm_ptp;
  import btm_pkg::*;
  import btm_ptp_pkg::*;

  `include "btm_ptp_model.svh"

  localparam longint ClockPs = 2442;
  localparam longint StrobeMinPs = 2 * ClockPs;
  // strobe edges stay this far from clock edges, where the simulator's delay rounding decides the sample
  localparam longint EdgeMarginPs = 5;
  localparam longint PulseBound = 16;
  localparam longint LatchDelay = 3;
  localparam longint FifoSettle = 3;
  localparam longint StrobeLag = 2;
  localparam int LatencyBound = 16;
  localparam longint unsigned CycleBase = 64'h0000_00a5_3c00_0000;
  localparam ptp_wide_t CaptureBound = (ptp_wide_t'(5) <<< 32) >>> 2;
  localparam int unsigned LegalPeriods[16] = '{
      1,
      2,
      4,
      5,
      8,
      10,
      20,
      25,
      40,
      50,
      100,
      125,
      200,
      250,
      500,
      1000
  };

  typedef struct {
    int event_index;
    longint sample_edge;
    longint offset_ps;
    bit detected;
    ptp_wide_t true_time;
  } strobe_t;

  // dut
  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock edge, so the asynchronous reset acts on the power-up state
  initial #0.1 rst_ni = 1'b0;
  always #1.221 clk = ~clk;

  logic [1:0] ptp_event = '0;
  logic [CycleW-1:0] cycle_value = '0;
  logic [31:0] mod_period = '0;
  logic [PhaseW-1:0] mod_phase = '0;
  logic [9:0] period_ms = 10'd1000;
  logic [9:0] shadow_period_ms = 10'd1000;
  logic set_valid = 1'b0;
  logic [PtpSecW+PtpNsW-1:0] set_time = '0;
  logic step_valid = 1'b0;
  logic [PtpStepW-1:0] step = '0;
  logic addend_valid = 1'b0;
  logic [PtpAddendW-1:0] addend = '0;
  logic sync_valid = 1'b0;
  logic sync_value = 1'b0;
  logic [1:0] event_enable = '0;
  logic latch = 1'b0;
  logic pop = 1'b0;
  ptp_time_t time_value;
  ptp_capture_t capture;
  logic [PtpFifoCountW-1:0] capture_count;
  logic captured;
  logic [1:0] lost;
  logic [2:0] pending;
  logic [PtpAddendW-1:0] addend_active;
  logic synchronized;
  logic pulse_valid;
  ptp_pulse_t pulse;
  logic applied;

  btm_ptp dut (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .ptp_event_i       (ptp_event),
      .cycle_i           (cycle_value),
      .mod_period_i      (mod_period),
      .mod_phase_i       (mod_phase),
      .period_ms_i       (period_ms),
      .shadow_period_ms_i(shadow_period_ms),
      .set_valid_i       (set_valid),
      .set_time_i        (set_time),
      .step_valid_i      (step_valid),
      .step_i            (step),
      .addend_valid_i    (addend_valid),
      .addend_i          (addend),
      .sync_valid_i      (sync_valid),
      .sync_i            (sync_value),
      .event_enable_i    (event_enable),
      .latch_i           (latch),
      .pop_i             (pop),
      .time_o            (time_value),
      .capture_o         (capture),
      .capture_count_o   (capture_count),
      .captured_o        (captured),
      .lost_o            (lost),
      .pending_o         (pending),
      .addend_o          (addend_active),
      .synchronized_o    (synchronized),
      .pulse_valid_o     (pulse_valid),
      .pulse_o           (pulse),
      .applied_o         (applied)
  );

  // bench state
  btm_ptp_model model = new();
  longint edge_count = 0;
  longint total_edges = 0;
  longint budget = 2_000_000;
  longint edge_time_ps = 0;
  longint done_cycle = -1;
  int reset_left = 4;
  int errors = 0;
  event cycle_end;
  bit [1:0] event_at_edge = '0;
  bit allow_unmatched = 0;
  string test_name;
  bit verbose = 0;

  // requests for the next cycle
  bit req_set = 0;
  bit [47:0] req_set_sec = '0;
  bit [29:0] req_set_ns = '0;
  bit req_step = 0;
  bit [31:0] req_step_value = '0;
  bit req_addend = 0;
  bit [31:0] req_addend_value = '0;
  bit req_sync = 0;
  bit req_sync_value = 0;
  bit req_latch = 0;
  bit req_pop = 0;
  int unsigned req_period = 1000;
  int unsigned req_shadow = 1000;
  bit [1:0] req_enable = '0;
  int req_reset = 0;

  // expectations and what the dut showed
  ptp_model_pulse_t pulse_expect[$];
  ptp_model_pulse_t pulses_seen[$];
  longint pulse_cycles_seen[$];
  ptp_model_time_t latch_expect = '{default: 0};
  longint latch_from = 0;
  // strobes per kind: captured_o, lost_o[0], lost_o[1]
  longint strobe_expect[3][$];
  longint strobe_seen[3][$];
  string strobe_names[3] = '{"captured_o", "lost_o[0]", "lost_o[1]"};
  bit [31:0] force_addend = PtpAddendNominal;
  bit force_sync = 0;
  ptp_pulse_t pulse_held = '0;
  longint first_seen = -1;
  longint last_pop = -100;
  longint last_count_change = 0;
  logic [PtpFifoCountW-1:0] count_prev = '0;
  int entries_checked = 0;
  int events_model = 0;
  int losses_model = 0;

  // strobes driven by the bench and the host's own count of them
  strobe_t strobes[$];
  int strobe_at[longint];
  longint free_ps[2] = '{0, 0};
  bit host_tracking = 0;
  int host_list[2][$];
  int host_next[2] = '{0, 0};
  int host_paired = 0;
  ptp_wide_t host_worst = 0;
  longint pulse_lag_max = -1;

  // background traffic
  bit auto_pop = 0;
  bit pop_unsettled = 0;
  int traffic_gap[2] = '{0, 0};
  int latch_gap = 0;
  longint last_latch_request = -100;

  function automatic longint now_ps();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 40) $display("error at cycle %0d: %s", edge_count, message);
  endtask

  function automatic string time_text(ptp_model_time_t value);
    return $sformatf("%0d.%09d+%08h", value.sec, value.ns, value.frac);
  endfunction

  function automatic ptp_wide_t units_of_entry(ptp_capture_t entry);
    return ptp_wide_t'(entry.sec) * PtpSecondUnits + (ptp_wide_t'(entry.ns) <<< 32) +
        (ptp_wide_t'(entry.frac) <<< 16);
  endfunction

  // difference of two times modulo the 2^48 s wrap
  function automatic ptp_wide_t time_difference(ptp_wide_t a, ptp_wide_t b);
    return btm_ptp_model::floor_mod(a - b + (PtpModulus >>> 1), PtpModulus) - (PtpModulus >>> 1);
  endfunction

  function automatic bit entry_matches(ptp_capture_t dut_entry, ptp_model_entry_t entry);
    return dut_entry.event_index === entry.event_index && dut_entry.lost === entry.lost &&
        dut_entry.lost0 === entry.lost0 && dut_entry.lost1 === entry.lost1 &&
        dut_entry.sec === entry.sec && dut_entry.ns === entry.ns && dut_entry.frac === entry.frac;
  endfunction

  function automatic string entry_text(ptp_model_entry_t entry);
    return $sformatf(
        "input %0d lost %0d/%0d/%0d stamp %0d.%09d+%04h",
        entry.event_index,
        entry.lost,
        entry.lost0,
        entry.lost1,
        entry.sec,
        entry.ns,
        entry.frac
    );
  endfunction

  function automatic ptp_model_pulse_t pulse_of_dut();
    ptp_model_pulse_t result = '{default: 0};
    result.label = pulse.label;
    result.grid_ok = pulse.grid_ok;
    result.grid_label = pulse.grid_label;
    result.timestamp = pulse.timestamp;
    result.period = pulse.period;
    result.phase = pulse.phase;
    result.delta = pulse.delta;
    result.remainder = pulse.remainder;
    result.addend = pulse.addend;
    result.step = pulse.step;
    result.synchronized = pulse.synchronized;
    return result;
  endfunction

  function automatic string pulse_text(ptp_model_pulse_t value);
    string grid = $sformatf("grid %b/%0d", value.grid_ok, value.grid_label);
    string stamp = $sformatf(
        "cycle %0d period %0d phase %0d delta %h",
        value.timestamp - CycleBase,
        value.period,
        value.phase,
        value.delta
    );
    string adjust = $sformatf(
        "remainder %0d addend %h step %b sync %b",
        $signed(
            value.remainder
        ),
        value.addend,
        value.step,
        value.synchronized
    );
    return $sformatf("label %0d %s %s %s", value.label, grid, stamp, adjust);
  endfunction

  function automatic ptp_model_entry_t entry_of_dut(ptp_capture_t dut_entry);
    ptp_model_entry_t entry;
    entry.event_index = dut_entry.event_index;
    entry.lost = dut_entry.lost;
    entry.lost0 = dut_entry.lost0;
    entry.lost1 = dut_entry.lost1;
    entry.sec = dut_entry.sec;
    entry.ns = dut_entry.ns;
    entry.frac = dut_entry.frac;
    return entry;
  endfunction

  // clock edges: sample the event inputs, count, drive the requests of the new cycle
  initial begin : drive
    forever begin
      @(posedge clk);
      event_at_edge = ptp_event;
      edge_time_ps  = now_ps();
      total_edges++;
      if (rst_ni) edge_count++;
      if (total_edges > budget) $fatal(1, "watchdog: cycle budget %0d exceeded", budget);
      cycle_value <= CycleBase + 64'(total_edges);
      mod_phase <= PhaseW'(total_edges % 400);
      mod_period <= 32'(total_edges / 400);
      period_ms <= 10'(req_period);
      shadow_period_ms <= 10'(req_shadow);
      event_enable <= req_enable;
      set_valid <= req_set;
      set_time <= {req_set_sec, req_set_ns};
      step_valid <= req_step;
      step <= req_step ? req_step_value : 32'($urandom);
      addend_valid <= req_addend;
      addend <= req_addend ? req_addend_value : 32'($urandom);
      sync_valid <= req_sync;
      sync_value <= req_sync ? req_sync_value : 1'($urandom);
      latch <= req_latch;
      pop <= req_pop;
      req_set = 0;
      req_step = 0;
      req_addend = 0;
      req_sync = 0;
      req_latch = 0;
      req_pop = 0;
    end
  end

  // checks of one cycle, in the middle of the cycle
  task automatic check_reset_outputs();
    if (time_value !== '0 || capture !== '0 || capture_count !== '0 || captured !== 1'b0 ||
        lost !== '0 || pending !== '0 || addend_active !== PtpAddendNominal ||
        synchronized !== 1'b0 || pulse_valid !== 1'b0 || pulse !== '0 || applied !== 1'b0)
      fail("outputs not at their reset values during reset");
  endtask

  task automatic clear_expectations();
    pulse_expect.delete();
    foreach (strobe_expect[i]) begin
      strobe_expect[i].delete();
      strobe_seen[i].delete();
    end
    latch_expect = '{default: 0};
    latch_from = 0;
    force_addend = PtpAddendNominal;
    force_sync = 0;
    pulse_held = '0;
    first_seen = -1;
    last_pop = -100;
    last_count_change = 0;
    count_prev = '0;
    strobes.delete();
    strobe_at.delete();
    foreach (host_list[i]) host_list[i].delete();
    host_next = '{0, 0};
  endtask

  task automatic check_pulses(longint n);
    if (model.pulse_valid) pulse_expect.push_back(model.pulse);

    // the values in force show from the cycle after the crossing that applies them
    if (addend_active !== force_addend)
      fail($sformatf("addend_o %h, expected %h", addend_active, force_addend));
    if (synchronized !== force_sync)
      fail($sformatf("synchronized_o %b, expected %b", synchronized, force_sync));
    force_addend = model.addend_reg;
    force_sync   = model.synchronized;

    if (pulse_valid !== 1'b0 && pulse_valid !== 1'b1) fail("pulse_valid_o unknown");
    if (pulse_valid === 1'b1) begin
      if (pulse_expect.size() == 0) begin
        fail($sformatf("pulse label %0d with no crossing in the model", pulse.label));
      end else begin
        ptp_model_pulse_t e = pulse_expect.pop_front();
        if (n - e.cycle > PulseBound)
          fail($sformatf(
               "pulse of the crossing in cycle %0d strobed %0d cycles later", e.cycle, n - e.cycle
               ));
        if (pulse.label !== e.label || pulse.grid_ok !== e.grid_ok ||
            pulse.grid_label !== e.grid_label || pulse.timestamp !== e.timestamp ||
            pulse.period !== e.period || pulse.phase !== e.phase || pulse.delta !== e.delta ||
            pulse.remainder !== e.remainder || pulse.addend !== e.addend || pulse.step !== e.step ||
            pulse.synchronized !== e.synchronized)
          fail($sformatf(
               "pulse of cycle %0d: %s, expected %s",
               e.cycle,
               pulse_text(
                   pulse_of_dut()
               ),
               pulse_text(
                   e
               )
               ));
        if (applied !== e.applied)
          fail($sformatf(
               "applied_o %b with the pulse of cycle %0d, expected %b", applied, e.cycle, e.applied
               ));
        if (n - e.cycle > pulse_lag_max) pulse_lag_max = n - e.cycle;
        pulses_seen.push_back(e);
        pulse_cycles_seen.push_back(n);
      end
      pulse_held = pulse;
    end else begin
      if (applied !== 1'b0) fail("applied_o without a pulse");
      if (pulse !== pulse_held) fail("pulse_o changed without pulse_valid_o");
    end
    if (pulse_expect.size() > 0 && n - pulse_expect[0].cycle > PulseBound) begin
      fail($sformatf(
           "no pulse for the crossing in cycle %0d (label %0d)",
           pulse_expect[0].cycle,
           pulse_expect[0].label
           ));
      void'(pulse_expect.pop_front());
    end
  endtask

  task automatic check_latch(longint n);
    if (model.latched_valid) begin
      latch_expect = model.latched;
      latch_from   = n + LatchDelay;
    end
    if (n >= latch_from && (time_value.sec !== latch_expect.sec ||
                            time_value.ns !== latch_expect.ns || time_value.frac !== latch_expect.frac))
      fail($sformatf(
           "time_o %0d.%09d+%08h, expected %s",
           time_value.sec,
           time_value.ns,
           time_value.frac,
           time_text(
               latch_expect
           )
           ));
  endtask

  // an edge the model saw, against the instant the bench drove
  task automatic check_event(ptp_model_event_t e);
    longint key = (e.seen - 1) * 2 + e.event_index;
    events_model++;
    if (!strobe_at.exists(key)) begin
      if (!allow_unmatched) begin
        fail($sformatf(
             "input %0d edge seen in cycle %0d with no strobe driven", e.event_index, e.seen));
        for (longint k = e.seen - 6; k <= e.seen + 2; k++)
        if (strobe_at.exists(k * 2 + e.event_index))
          $display(
              "  strobe sampled at edge %0d offset %0d",
              k,
              strobes[strobe_at[k*2+e.event_index]].offset_ps
          );
      end
      return;
    end
    begin
      int index = strobe_at[key];
      ptp_wide_t true_time = e.clock - (ptp_wide_t'(ClockPs - strobes[index].offset_ps) * e.addend) /
          ptp_wide_t'(ClockPs);
      ptp_wide_t error = e.stamp - true_time;
      strobes[index].detected  = 1;
      strobes[index].true_time = true_time;
      if (error > CaptureBound || -error > CaptureBound)
        fail($sformatf(
             "model stamp of input %0d %0d units from the true instant", e.event_index, error));
    end
  endtask

  task automatic check_fifo(longint n);
    foreach (model.events_new[i]) begin
      check_event(model.events_new[i]);
      if (first_seen < 0) first_seen = model.events_new[i].seen;
    end

    // write latency, left open by the document, taken from the first entry after reset
    if (model.fifo_latency < 0 && capture_count !== '0) begin
      if (first_seen < 0) begin
        fail("entry held with no event seen");
      end else begin
        int latency = int'(n - 1 - first_seen);
        $display("capture write latency %0d cycles (first entry in cycle %0d)", latency, n);
        if (latency < 0 || latency > LatencyBound)
          fail($sformatf("capture write latency %0d cycles", latency));
        model.set_fifo_latency(latency);
      end
    end
    if (model.fifo_latency < 0 && first_seen >= 0 && n - first_seen > LatencyBound + 2) begin
      fail("no entry written for the first event");
      model.set_fifo_latency(LatencyBound);
    end

    foreach (model.written_cycles[i])
      if (strobe_expect[0].size() == 0 || strobe_expect[0][$] != model.written_cycles[i])
        strobe_expect[0].push_back(model.written_cycles[i]);
    foreach (model.lost_cycles[k]) begin
      losses_model += model.lost_cycles[k].size();
      foreach (model.lost_cycles[k][i]) strobe_expect[k+1].push_back(model.lost_cycles[k][i]);
    end

    // strobes, each within StrobeLag cycles of the model's write or loss
    if (captured === 1'b1) strobe_seen[0].push_back(n);
    else if (captured !== 1'b0) fail("captured_o unknown");
    for (int k = 0; k < 2; k++) if (lost[k] === 1'b1) strobe_seen[k+1].push_back(n);
    for (int kind = 0; kind < 3; kind++) match_strobes(kind, n);

    if (capture_count !== count_prev) last_count_change = n;
    count_prev = capture_count;

    // head and count once settled
    if (model.fifo_latency >= 0) begin
      if (n - model.fifo_last_change >= FifoSettle &&
          (capture_count !== 5'(model.fifo_count_view) ||
           !entry_matches(
              capture, model.fifo_head_view
          ) || (model.fifo_count_view == 0 && capture !== '0)))
        fail($sformatf(
             "fifo holds %0d, head %s, expected %0d, %s",
             capture_count,
             entry_text(
                 entry_of_dut(capture)
             ),
             model.fifo_count_view,
             entry_text(
                 model.fifo_head_view
             )
             ));
    end else if (first_seen < 0 && (capture_count !== '0 || capture !== '0)) begin
      fail("fifo not empty before any event");
    end

    // a pop reads the head in its own cycle
    if (pop === 1'b1) begin
      last_pop = n;
      if (model.fifo_latency >= 0) begin
        if (!entry_matches(
                capture, model.fifo_head_view
            ) || capture_count !== 5'(model.fifo_count_view))
          fail($sformatf(
               "popped %s with %0d held, expected %s with %0d",
               entry_text(
                   entry_of_dut(capture)
               ),
               capture_count,
               entry_text(
                   model.fifo_head_view
               ),
               model.fifo_count_view
               ));
        if (model.fifo_count_view > 0) entries_checked++;
      end
      if (capture_count !== '0) host_pair(capture);
      else if (capture !== '0) fail("head entry not zero with the fifo empty");
    end
  endtask

  task automatic match_strobes(int kind, longint n);
    string name = strobe_names[kind];
    while (strobe_expect[kind].size() > 0 && strobe_seen[kind].size() > 0) begin
      longint lag = strobe_seen[kind][0] - strobe_expect[kind][0];
      if (lag >= 0 && lag <= StrobeLag) begin
        void'(strobe_expect[kind].pop_front());
        void'(strobe_seen[kind].pop_front());
      end else if (lag < 0) begin
        fail($sformatf("%s in cycle %0d with no entry written or lost", name, strobe_seen[kind][0]
             ));
        void'(strobe_seen[kind].pop_front());
      end else begin
        fail($sformatf("%s missing for cycle %0d", name, strobe_expect[kind][0]));
        void'(strobe_expect[kind].pop_front());
      end
    end
    if (strobe_expect[kind].size() > 0 && n - strobe_expect[kind][0] > StrobeLag) begin
      fail($sformatf("%s missing for cycle %0d", name, strobe_expect[kind][0]));
      void'(strobe_expect[kind].pop_front());
    end
    if (strobe_seen[kind].size() > 0 && n - strobe_seen[kind][0] > LatencyBound + StrobeLag + 4) begin
      fail($sformatf("%s in cycle %0d with no entry written or lost", name, strobe_seen[kind][0]));
      void'(strobe_seen[kind].pop_front());
    end
  endtask

  // host side: its own strobes per input, skipped by the lost counts of every entry
  task automatic host_pair(ptp_capture_t entry);
    int index;
    int input_index;
    ptp_wide_t error;
    if (!host_tracking) return;
    host_next[0] += int'(entry.lost0);
    host_next[1] += int'(entry.lost1);
    input_index = int'(entry.event_index);
    if (host_next[input_index] >= host_list[input_index].size()) begin
      fail($sformatf(
           "host: entry of input %0d beyond its %0d strobes",
           input_index,
           host_list[input_index].size()
           ));
      return;
    end
    index = host_list[input_index][host_next[input_index]];
    host_next[input_index]++;
    if (!strobes[index].detected) begin
      fail($sformatf(
           "host: input %0d strobe %0d paired but never seen",
           input_index,
           host_next[input_index] - 1
           ));
      return;
    end
    error = time_difference(units_of_entry(entry), strobes[index].true_time);
    if (error > host_worst) host_worst = error;
    if (-error > host_worst) host_worst = -error;
    if (error > CaptureBound || -error > CaptureBound)
      fail($sformatf(
           "host: input %0d strobe %0d stamp %0d.%09d+%04h is %0d units off its instant",
           input_index,
           host_next[input_index] - 1,
           entry.sec,
           entry.ns,
           entry.frac,
           error
           ));
    host_paired++;
  endtask

  task automatic run_cycle(longint n);
    ptp_model_in_t in;
    in.event_level = event_at_edge;
    in.event_enable = event_enable;
    in.cycle = cycle_value;
    in.mod_period = mod_period;
    in.mod_phase = mod_phase;
    in.period_ms = period_ms;
    in.shadow_period_ms = shadow_period_ms;
    in.set_valid = set_valid;
    in.set_sec = set_time[PtpSecW+PtpNsW-1:PtpNsW];
    in.set_ns = set_time[PtpNsW-1:0];
    in.step_valid = step_valid;
    in.step = step;
    in.addend_valid = addend_valid;
    in.addend = addend;
    in.sync_valid = sync_valid;
    in.sync = sync_value;
    in.latch = latch;
    in.pop = pop;
    model.cycle(in);

    if (pending !== model.pending_bits)
      fail($sformatf("pending_o %b, expected %b", pending, model.pending_bits));
    check_latch(n);
    check_pulses(n);
    check_fifo(n);
  endtask

  initial begin : monitor
    forever begin
      @(negedge clk);
      if (req_reset > 0) begin
        rst_ni = 1'b0;
        reset_left = req_reset;
        req_reset = 0;
      end else if (!rst_ni) begin
        check_reset_outputs();
        reset_left--;
        if (reset_left <= 0) begin
          rst_ni = 1'b1;
          edge_count = 0;
          model.reset(period_ms);
          clear_expectations();
          run_cycle(0);
          done_cycle = 0;
        end
      end else begin
        run_cycle(edge_count);
        done_cycle = edge_count;
      end
      background();
      ->cycle_end;
    end
  end

  // stimulus
  task automatic background();
    longint n = done_cycle;
    if (!rst_ni) return;
    if (auto_pop && !req_pop && capture_count !== '0 && n - last_pop >= 10 &&
        (pop_unsettled || n - last_count_change >= FifoSettle))
      req_pop = 1;
    if (latch_gap > 0 && n - last_latch_request >= latch_gap + $urandom_range(0, 3)) begin
      req_latch = 1;
      last_latch_request = n;
    end
    for (int i = 0; i < 2; i++)
      if (traffic_gap[i] > 0 && $urandom_range(0, traffic_gap[i]) == 0) begin
        longint offset = $urandom_range(EdgeMarginPs, ClockPs - EdgeMarginPs);
        if (earliest_edge(i, offset) == n + 2)
          strobe(i, n + 2, offset, StrobeMinPs + $urandom_range(0, 6000));
      end
  endtask

  // a strobe that rises offset_ps after edge sample_edge - 1, so edge sample_edge sees it first
  task automatic strobe(int i, longint sample_edge, longint offset_ps, longint high_ps,
                        longint low_ps = StrobeMinPs);
    longint  rise_ps = edge_time_ps + (sample_edge - 1 - edge_count) * ClockPs + offset_ps;
    longint  start_ps = now_ps();
    strobe_t record;
    if (offset_ps <= 0 || offset_ps >= ClockPs) $fatal(1, "strobe offset %0d ps", offset_ps);
    if (rise_ps <= start_ps) $fatal(1, "strobe for edge %0d planned too late", sample_edge);
    if (rise_ps < free_ps[i]) $fatal(1, "strobe of input %0d closer than the minimum spacing", i);
    while ((offset_ps + high_ps) % ClockPs < EdgeMarginPs ||
           (offset_ps + high_ps) % ClockPs > ClockPs - EdgeMarginPs)
      high_ps++;
    free_ps[i] = rise_ps + high_ps + low_ps;
    record = '{
        event_index: i,
        sample_edge: sample_edge,
        offset_ps: offset_ps,
        detected: 0,
        true_time: 0
    };
    strobes.push_back(record);
    strobe_at[sample_edge*2+i] = strobes.size() - 1;
    if (host_tracking) host_list[i].push_back(strobes.size() - 1);
    fork
      begin
        #(real'(rise_ps - start_ps) / 1000.0);
        ptp_event[i] = 1'b1;
        #(real'(high_ps) / 1000.0);
        ptp_event[i] = 1'b0;
      end
    join_none
  endtask

  // first edge at which a strobe of input i rising offset_ps after the edge before may be sampled
  function automatic longint earliest_edge(int i, longint offset_ps);
    longint k = edge_count + 2;
    while (edge_time_ps + (k - 1 - edge_count) * ClockPs + offset_ps < free_ps[i]) k++;
    return k;
  endfunction

  task automatic next_cycle();
    @(cycle_end);
  endtask

  task automatic run(longint cycles);
    repeat (cycles) @(cycle_end);
  endtask

  // returns when requests made now reach cycle m
  task automatic wait_cycle(longint m);
    if (done_cycle >= m) $fatal(1, "cycle %0d already past (%0d)", m, done_cycle);
    while (done_cycle < m - 1) @(cycle_end);
  endtask

  task automatic set_clock(longint unsigned sec, longint unsigned ns);
    req_set = 1;
    req_set_sec = 48'(sec);
    req_set_ns = 30'(ns);
    next_cycle();
  endtask

  task automatic set_period(int unsigned value);
    req_period = value;
    next_cycle();
  endtask

  function automatic longint crossing_cycle();
    longint m = model.cycles_to_crossing();
    return (m < 0) ? -1 : model.c + m;
  endfunction

  task automatic wait_crossing(longint extra);
    longint c = crossing_cycle();
    if (c < 0) $fatal(1, "no boundary ahead");
    if (verbose)
      $display("cycle %0d: crossing in cycle %0d, clock %s", done_cycle, c, time_text(model.now()));
    wait_cycle(c + extra);
  endtask

  task automatic adjust(int kind, longint value);
    case (kind)
      0: begin
        req_step = 1;
        req_step_value = 32'(value);
      end
      1: begin
        req_addend = 1;
        req_addend_value = 32'(value);
      end
      default: begin
        req_sync = 1;
        req_sync_value = value[0];
      end
    endcase
  endtask

  task automatic pop_entry();
    while (done_cycle - last_pop < 10) next_cycle();
    req_pop = 1;
    next_cycle();
  endtask

  task automatic drain();
    int guard = 0;
    auto_pop = 0;
    run(LatencyBound + 8);
    while (capture_count !== '0 && guard < 64) begin
      pop_entry();
      run(FifoSettle + 1);
      guard++;
    end
    run(FifoSettle + 1);
  endtask

  task automatic apply_reset(int cycles);
    req_reset = cycles;
    wait (rst_ni == 1'b0);
    wait (rst_ni == 1'b1);
    next_cycle();
  endtask

  // nanoseconds within the second of boundary n of period p
  function automatic longint boundary_ns(int unsigned p, longint n);
    return n * longint'(p) * 1_000_000;
  endfunction

  // set the clock gap_ns before boundary n of second sec at period p
  task automatic set_before(longint unsigned sec, int unsigned p, longint n, longint gap_ns);
    longint at = boundary_ns(p, n) - gap_ns;
    if (at < 0) set_clock(sec - 1, 1_000_000_000 + at);
    else set_clock(sec, at);
  endtask

  function automatic int unsigned random_shadow();
    int unsigned pick = $urandom_range(0, 19);
    if (pick < 16) return LegalPeriods[pick];
    case (pick)
      16: return 0;
      17: return 3;
      18: return 7;
      default: return 999;
    endcase
  endfunction

  `include "ptp/tb_btm_ptp_cases.svh"

  initial begin : main
    int seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rollover";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("budget=%d", budget));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    wait (done_cycle >= 0);
    next_cycle();
    case (test_name)
      "rollover": case_rollover();
      "epoch": case_epoch();
      "set": case_set();
      "step_second": case_step_second();
      "step_period": case_step_period();
      "addend": case_addend();
      "adjust_edge": case_adjust_edge();
      "latch": case_latch();
      "capture": case_capture();
      "fifo": case_fifo();
      "pop": case_pop();
      "pulse_short": case_pulse_short();
      "pulse_long": case_pulse_long();
      "period": case_period();
      "reset": case_reset();
      "random": case_random();
      "shadow": case_shadow();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    run(PulseBound + LatencyBound + 8);
    if (pulse_expect.size() > 0) fail("crossings left without a pulse");
    $write("%s: %0d cycles, %0d pulses (at most %0d cycles after the crossing), ", test_name,
           total_edges, pulses_seen.size(), pulse_lag_max);
    $display("%0d events, %0d lost, %0d entries popped, %0d paired, %0d errors", events_model,
             losses_model, entries_checked, host_paired, errors);
    if (host_paired > 0)
      $display(
          "RESULT largest stamp error of a paired entry against its strobe %.4f ns",
          real'(host_worst) / 4294967296.0
      );
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
