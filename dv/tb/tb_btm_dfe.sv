`timescale 1ns / 1ps

module tb_btm_dfe #(
    parameter int unsigned NumChannels = 1,
    parameter int unsigned NumModulators = 2,
    parameter int unsigned MaxTaps = 256
);

  import btm_pkg::*;
  import btm_tb_pkg::*;
  import btm_model_pkg::*;

  localparam int unsigned C = NumChannels;
  localparam int unsigned M = NumModulators;
  localparam int unsigned S = C * M;

  // the simulated clock period only orders events, local time is counted in cycles
  localparam real PeriodNs = 2.442;
  localparam real ModulatorDelayNs = 1.5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic timepulse = 1'b0;
  logic [1:0] ptp_event = '0;
  logic mod_clk_a;
  logic mod_clk_b;
  logic [S-1:0] mod_rst;
  logic [C-1:0] mod_data_a = '0;
  logic [C-1:0] mod_data_b = '0;
  logic test_dac;
  logic irq;

  always #(PeriodNs / 2.0) clk = !clk;


  btm_apb_if apb (.clk(clk));
  btm_axis_if axis (.clk(clk));

  btm_dfe #(
      .NumChannels(NumChannels),
      .NumModulators(NumModulators),
      .MaxTaps(MaxTaps)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mod_clk_a_o(mod_clk_a),
      .mod_clk_b_o(mod_clk_b),
      .mod_rst_o(mod_rst),
      .mod_data_a_i(mod_data_a),
      .mod_data_b_i(mod_data_b),
      .timepulse_i(timepulse),
      .ptp_event_i(ptp_event),
      .paddr(apb.paddr),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .pprot(apb.pprot),
      .pready(apb.pready),
      .prdata(apb.prdata),
      .pslverr(apb.pslverr),
      .tdata(axis.tdata),
      .tkeep(axis.tkeep),
      .tlast(axis.tlast),
      .tvalid(axis.tvalid),
      .tready(axis.tready),
      .test_dac_o(test_dac),
      .irq_o(irq)
  );

  // cycle count and watchdogs
  longint unsigned cycle = 0;
  longint unsigned cycle_budget = 64'd50_000_000;
  longint unsigned record_timeout = 64'd0;
  longint unsigned last_progress = 0;

  // last record of each channel, for the watchdog report
  bit [31:0] last_label[C] = '{default: 0};
  bit [31:0] last_index[C] = '{default: 0};
  bit seen_channel[C] = '{default: 0};
  longint unsigned last_record_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_budget) begin
      report_progress();
      $fatal(1, "watchdog: cycle budget of %0d exceeded", cycle_budget);
    end
    if (record_timeout != 0 && cycle > last_progress + record_timeout) begin
      report_progress();
      $fatal(1, "watchdog: no record for %0d cycles at cycle %0d", record_timeout, cycle);
    end
  end

  function automatic longint unsigned cycle_now();
    // a cast of a real rounds by itself, so adding a half first would move exact edges up by one
    return longint'($floor(($realtime - PeriodNs / 2.0) / PeriodNs + 0.5));
  endfunction

  // outside world
  btm_oscillator oscillator;
  btm_timepulse pulses;
  btm_modulator modulator_a[C];
  btm_modulator modulator_b[C];
  btm_apb_host host;
  btm_axis_sink sink;
  btm_scoreboard board;
  btm_chain_model model;
  btm_rng rng;
  int unsigned seed;

  // a run stopped by its budget shows records up to the stop, a stalled stream shows its last
  // record long before it and the model's channels ahead of it
  function automatic void report_progress();
    $display("watchdog: %0d records received, %0d checked by the scoreboard, %0d by the model",
             (sink == null) ? 0 : sink.records, (board == null) ? 0 : board.records,
             (model == null) ? 0 : model.checked);
    if (sink != null && sink.records != 0)
      $display(
          "watchdog: last record at cycle %0d, %0d cycles before cycle %0d",
          last_record_cycle,
          cycle - last_record_cycle,
          cycle
      );
    else $display("watchdog: no record by cycle %0d", cycle);
    for (int c = 0; c < C; c++) begin
      string pending;
      pending = "none pending in the model";
      if (model != null)
        for (int i = model.expected.size() - 1; i >= 0; i--)
        if (model.expected[i].filled[c]) begin
          pending = $sformatf(
              "model ahead to label %0d index %0d",
              model.expected[i].tag.label,
              model.expected[i].tag.index
          );
          break;
        end
      if (seen_channel[c])
        $display(
            "watchdog: channel %0d (streams %0d to %0d) last record label %0d index %0d, %s",
            c,
            c * M,
            c * M + M - 1,
            last_label[c],
            last_index[c],
            pending
        );
      else
        $display(
            "watchdog: channel %0d (streams %0d to %0d) no record, %s",
            c,
            c * M,
            c * M + M - 1,
            pending
        );
    end
  endfunction

  // records for the double-precision reference script, the model keeps the inputs and positions
  bit dump_enabled = 0;
  string dump_path;
  string dump_records[$];

  longint unsigned edges_a = 0;
  longint unsigned edges_b = 0;

  // test_dac_o looped into modulator input a of one channel (+dac_loop=c)
  int dac_loop_channel = -1;

  // modulators launch their bit a fixed delay after their clock edge
  always @(posedge mod_clk_a) begin
    logic [C-1:0] bits;
    longint unsigned at;
    real gps;
    at = cycle_now();
    if (first_edge_a == 0) first_edge_a = at;
    check_clock_rise(at);
    gps = oscillator.gps_of_cycle(real'(at));
    for (int c = 0; c < C; c++)
    bits[c] = mod_rst[c*M] ? modulator_a[c].reset_bit() : modulator_a[c].step(gps);
    if (dac_loop_channel >= 0 && dac_loop_channel < C) bits[dac_loop_channel] = looped_dac_bit(at);
    if (model != null) model.push_bits(0, edges_a, at, bits);
    edges_a++;
    mod_data_a <= #(ModulatorDelayNs) bits;
  end

  always @(mod_rst) if (model != null) model.reset_change(longint'(cycle_now()), 256'(mod_rst));

  if (M == 2) begin : g_group_b
    always @(posedge mod_clk_b) begin
      logic [C-1:0] bits;
      longint unsigned at;
      real gps;
      at  = cycle_now();
      gps = oscillator.gps_of_cycle(real'(at));
      for (int c = 0; c < C; c++)
      bits[c] = mod_rst[c*M+1] ? modulator_b[c].reset_bit() : modulator_b[c].step(gps);
      if (model != null) model.push_bits(1, edges_b, at, bits);
      edges_b++;
      mod_data_b <= #(ModulatorDelayNs) bits;
    end
  end

  // timepulse driver: waits in simulated time for the local instant of each pulse, kept clear
  // of clock edges so the synchronizer outcome is defined
  int pulse_number = 0;
  int unsigned pulses_sent = 0;
  event pulse_event;

  task automatic wait_local(input real local_s);
    real target, phase;
    target = PeriodNs / 2.0 + local_s / CycleSeconds * PeriodNs;
    phase  = (target - PeriodNs / 2.0) / PeriodNs;
    phase  = phase - $floor(phase);
    if (phase < 0.01 || phase > 0.99) target = target + 0.05 * PeriodNs;
    if (target > $realtime) #(target - $realtime);
  endtask

  // sampling edge of a rise, the time base model, and any apply that the pulse makes
  btm_pulse_tracker_model tracker;
  longint unsigned apply_latency = 3;
  bit armed_valid = 0;
  bit [31:0] armed_label;
  int unsigned armed_period_ms;
  event apply_event;
  real epoch_gps;

  // gps instant of every label, for the true instants of the records
  real label_gps[bit [31:0]];
  real last_emitted_gps;
  int unsigned emitted_reported = 0;

  function automatic void sampled_rise();
    longint sampling_edge;
    int unsigned late_before;
    sampling_edge = longint'($ceil(($realtime - PeriodNs / 2.0) / PeriodNs));
    late_before = tracker.late_returns;
    tracker.rising(sampling_edge);
    report_emitted(pulses.gps_of_pulse(pulse_number));
    if (tracker.late_returns != late_before) begin
      model.late_return(sampling_edge);
      follow_spacing();
    end
  endfunction

  // the stand-in spacing that the servo offers the front end after its last event
  function automatic void follow_spacing();
    longint periods;
    int unsigned phase;
    tracker.spacing_valid = model.spacing_of(int'(tracker.period / 409600), periods, phase);
    tracker.spacing = 400 * periods + longint'(phase);
  endfunction

  // every pulse the time base emits goes to the model in order, after the apply it carries
  function automatic void report_emitted(input real true_gps);
    while (emitted_reported < tracker.emitted.size()) begin
      btm_pulse_tracker_model::emitted_t pulse;
      real gps;
      pulse = tracker.emitted[emitted_reported];
      emitted_reported++;
      gps = pulse.predicted ? last_emitted_gps + pulses.period_s : true_gps;
      last_emitted_gps = gps;
      label_gps[pulse.label] = gps;
      if (armed_valid && pulse.label == armed_label) begin
        armed_valid = 0;
        model.applied(armed_label, pulse.emit_cycle + apply_latency);
        apply_cycle = pulse.emit_cycle + apply_latency;
        epoch_gps = gps;
        tracker.period = longint'(armed_period_ms) * 409600;
        ->apply_event;
      end
      model.pulse(pulse.label, pulse.timestamp, pulse.predicted, pulse.holdover_enter);
    end
    follow_spacing();
  endfunction

  // stand-ins are due without a rising edge, so the time base model is advanced on its own
  task automatic advance_pulses();
    forever begin
      repeat (40960) @(posedge clk);
      tracker.advance(longint'(cycle_now()) - 4);
      report_emitted(0.0);
    end
  endtask

  process pulse_driver;

  task automatic drive_pulses();
    real at;
    pulse_driver = process::self();
    pulse_number = pulses.first_pulse_after(real'(cycle_now()) * CycleSeconds);
    forever begin
      at = pulses.local_of_pulse(pulse_number);
      if (!pulses.dropout.exists(pulse_number)) begin
        wait_local(at);
        timepulse = 1'b1;
        sampled_rise();
        pulses_sent++;
        ->pulse_event;
        wait_local(at + pulses.width_s);
        timepulse = 1'b0;
      end
      if (pulses.glitch_after_s.exists(pulse_number)) begin
        wait_local(at + pulses.glitch_after_s[pulse_number]);
        timepulse = 1'b1;
        sampled_rise();
        wait_local(at + pulses.glitch_after_s[pulse_number] + pulses.glitch_width_s);
        timepulse = 1'b0;
      end
      pulse_number++;
    end
  endtask

  // record progress for the watchdog
  class progress_handler extends btm_record_handler;
    btm_scoreboard board;
    virtual function void take(input btm_record record);
      string line;
      board.take(record);
      foreach (record.sample[c])
      if (c < C) begin
        last_label[c]   = record.label;
        last_index[c]   = record.index;
        seen_channel[c] = 1;
      end
      time_record(record);
      pair_record(record);
      alias_record(record);
      stop_record(record);
      if (dump_enabled) begin
        line = $sformatf("record %0d %0d %0d", record.label, record.index, record.flags);
        foreach (record.sample[c])
        line = {line, $sformatf(" %0d %0d", record.sample[c], record.status[c])};
        dump_records.push_back(line);
      end
    endfunction
  endclass

  // the sink samples at the rising edge and drives tready for the next one
  event record_done;
  bit   sink_live = 0;

  initial axis.tready = 1'b0;

  always @(posedge clk) begin
    int unsigned records_before;
    if (sink != null && sink_live) begin
      records_before = sink.records;
      sink.sample_edge();
      axis.tready <= sink.next_ready();
      if (sink.records != records_before) begin
        last_progress = cycle;
        last_record_cycle = cycle;
        ->record_done;
      end
    end
  end

  `include "btm_tb_env_data.svh"
  `include "btm_tests_data.svh"
  `include "btm_tb_ptp.svh"

  // the tasks are class methods because Verilator inlines module tasks into their callers, which
  // made the whole testbench one coroutine that took the compiler half an hour
  class btm_top_tests;
    `include "btm_tb_env.svh"
    `include "btm_tests.svh"
    `include "btm_tests_ptp.svh"
  endclass

  btm_top_tests tests;

  initial begin
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_budget)) cycle_budget = 64'd50_000_000;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    dump_enabled = $value$plusargs("dump=%s", dump_path);
    if (!$value$plusargs("dac_loop=%d", dac_loop_channel)) dac_loop_channel = -1;
    rng = new(seed);
    oscillator = new(0.0, 0.0, -0.000_731);
    pulses = new(oscillator, seed + 17);
    for (int c = 0; c < C; c++) begin
      modulator_a[c] = new();
      modulator_b[c] = new();
    end
    tracker = new();
    apply_latency = plusarg_int("apply_latency", 3);
    host = new(apb);
    host.idle();
    sink  = new(axis, C, seed + 29);
    sink.hold_cycles = plusarg_int("ready_hold", 0);
    board = new(C);
    model = new(C, M, MaxTaps);
    board.checkers.push_back(model);
    model.verbose = $test$plusargs("model_verbose");
    model.dump_enabled = dump_enabled;
    check_clock_phase = $test$plusargs("check_clock_phase");
    begin
      progress_handler handler;
      handler = new();
      handler.board = board;
      sink.handler = handler;
    end
    $display("test %s: C %0d M %0d MaxTaps %0d seed %0d budget %0d cycles", test, C, M, MaxTaps,
             seed, cycle_budget);
    tests = new();
    fork
      advance_pulses();
      tests.poll_local_start();
    join_none
    if (test.len() > 4 && test.substr(0, 3) == "ptp_") tests.run_ptp_test(test);
    else tests.run_test(test);
    tests.finish_test();
  end

endmodule
