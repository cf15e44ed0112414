  localparam longint CyclesPerSecond = 64'd409_600_000;
  localparam longint AddendHalfPpm = 64'd5_243;

  action_t no_actions[$];

  // host servo from a cold start at +50 and -50 ppm, the drift towards zero
  task automatic test_ppm(input int intervals);
    real offsets[2] = '{50.0, -50.0};
    longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    foreach (offsets[i]) begin
      int first_sync;
      start(offsets[i], offsets[i] > 0.0 ? -0.01 : 0.01, 150e3, seed + i);
      host_on = 1;
      master_sum = 0.0;
      master_square = 0.0;
      master_peak = 0.0;
      master_mean_peak = 0.0;
      master_count = 0;
      first_locked_label = -1;
      master_from_label = 0;
      steady_from = intervals / 2;
      steady_sum = 0.0;
      steady_square = 0.0;
      steady_peak = 0.0;
      steady_count = 0;
      for (int n = 0; n < intervals; n++) run_interval(no_actions);
      first_sync = -1;
      foreach (contexts[j]) if (first_sync < 0 && contexts[j].locked) first_sync = j;
      if (first_sync < 0) fail("the host never set PTP_SYNC");
      $display("RESULT %s %.0f ppm: host paired %0d entries after %0d lost in skipped cycles (%0d entries carrying losses of both inputs), %0d exchanges used, %0d dropped",
               test_name, offsets[i], host.pairings, entries_lost, mixed_losses, host.exchanges,
               host.dropped);
      $display("RESULT %s %.0f ppm: host steps %0d, PTP_SYNC from interval %0d of %0d, last offset %.2f ns, path delay %.2f ns (cable 1234 ns)",
               test_name, offsets[i], host.steps, first_sync, contexts.size(), host.last_offset,
               host.delay_mean);
      if (master_count > 0)
        $display("RESULT %s %.0f ppm: ticks of synchronized intervals against the master: rms %.2f ns, peak %.2f ns, interval mean peak %.2f ns, mean %.2f ns over %0d ticks",
                 test_name, offsets[i], $sqrt(master_square / real'(master_count)), master_peak,
                 master_mean_peak, master_sum / real'(master_count), master_count);
      else fail("no synchronized interval to measure against the master");
      if (steady_count > 0)
        $display("RESULT %s %.0f ppm: the same from interval %0d on: rms %.2f ns, peak %.2f ns, mean %.2f ns",
                 test_name, offsets[i], steady_from, $sqrt(steady_square / real'(steady_count)),
                 steady_peak, steady_sum / real'(steady_count));
    end
  endtask

  // a +0.5 ppm addend write at points across the interval, each in an interval of its own
  task automatic test_addend();
    longint points[$] = '{-CyclesPerSecond * 9 / 10, -CyclesPerSecond / 2, -CyclesPerSecond / 10,
                          -64'd5000, -64'd3, -64'd2, -64'd1, 64'd0, 64'd1, 64'd200};
    bit [31:0] in_force = PtpAddendNominal;
    bit [31:0] written;
    int n;
    int applied_at;
    start(30.0, 0.0, 0.0, 7);
    run_interval(no_actions);
    n = 1;
    foreach (points[i]) begin
      action_t acts[$];
      action_t a;
      written = in_force + 32'(AddendHalfPpm);
      a.offset = points[i];
      a.kind = ActAddend;
      a.value = longint'(written);
      acts.push_back(a);
      // before the crossing and two or more cycles ahead of it: this crossing, otherwise the next
      applied_at = (points[i] <= -2) ? n : n + 1;
      for (int k = n; k < applied_at; k++) expect_addend[k] = in_force;
      for (int k = applied_at; k < n + 3; k++) expect_addend[k] = written;
      in_force = written;
      run_interval(acts);
      run_interval(no_actions);
      run_interval(no_actions);
      n += 3;
    end
    run_interval(no_actions);
    $display("RESULT %s %0d writes from 0.1 s after a boundary to 200 cycles after the next, every tick of %0d intervals against the ptp clock",
             test_name, points.size(), contexts.size());
  endtask

  // steps across the interval: whole seconds, more than half a period, and a few ns, both signs
  task automatic test_steps();
    longint steps[$] = '{-64'd1_000_000_000, -64'd600_000_000, -64'd30, 64'd30, 64'd600_000_000,
                         64'd1_000_000_000, -64'd500_000_000, 64'd500_000_000};
    longint points[$] = '{-CyclesPerSecond / 2, -64'd2, -CyclesPerSecond / 10, -64'd1,
                          -CyclesPerSecond * 9 / 10, -64'd3000, -64'd2, 64'd1};
    int n;
    int applied_at;
    longint q;
    bit locked;
    start(30.0, 0.0, 0.0, 9);
    begin
      action_t acts[$];
      action_t a;
      a.offset = -CyclesPerSecond / 2;
      a.kind = ActSync;
      a.value = 1;
      acts.push_back(a);
      run_interval(acts);
    end
    locked = 1;
    expect_locked[0] = 1;
    n = 1;
    foreach (steps[i]) begin
      action_t acts[$];
      action_t a;
      a.offset = points[i];
      a.kind = ActStep;
      a.value = steps[i];
      acts.push_back(a);
      applied_at = (points[i] <= -2) ? n : n + 1;
      // PTP_SYNC cleared with the first step and set again with the fourth, as a host does
      if (i == 0 || i == 3) begin
        a.kind = ActSync;
        a.value = (i == 3);
        acts.push_back(a);
      end
      for (int k = n; k < n + 3; k++) begin
        if ((i == 0 || i == 3) && k == applied_at) locked = (i == 3);
        expect_locked[k] = locked;
      end
      q = steps[i] + 500_000_000;
      q = (q >= 0) ? q / 1_000_000_000 : -((-q + 999_999_999) / 1_000_000_000);
      for (int k = n; k < n + 3; k++) begin
        expect_step[k] = (k == applied_at);
        expect_jump[k] = (k == applied_at) ? 1 + q : 1;
      end
      run_interval(acts);
      run_interval(no_actions);
      run_interval(no_actions);
      n += 3;
    end
    run_interval(no_actions);
    $display("RESULT %s %0d steps (-1 s, -0.6 s, -30 ns, +30 ns, +0.6 s, +1 s, -0.5 s, +0.5 s): labels, step flags and every tick of %0d intervals against the stepped ptp clock",
             test_name, steps.size(), contexts.size());
    $display("RESULT %s PTP_SYNC: %0d contexts locked, lock_lost_o %0d times", test_name,
             locked_count, lock_lost_count);
    $display("RESULT %s step flags: %0d stepped intervals, from tick %0d of the interval before, %0d ticks each (48 + 2 x %0d)",
             test_name, step_first_tick.size(), step_first_tick.size() > 0 ? step_first_tick[0] : -1,
             StepSpan, BankLength);
  endtask

  // time_source_i back to GPS in the cycle of a generator pulse and in the cycle after it. The time
  // base took the pulse on the old source, so it still reaches pulse_valid_o as a generator pulse and
  // gives its context.
  task automatic test_source();
    int lags[2] = '{0, 1};
    foreach (lags[i]) begin
      longint crossing_at;
      longint waited;
      source_drop_cycle = -1;
      old_source_pulses = 0;
      start(30.0, 0.0, 0.0, 13 + i);
      run_interval(no_actions);
      crossing_at = next_crossing();
      skip_to(crossing_at - PreCycles);
      source_drop_lag = lags[i];
      source_drop_armed = 1;
      waited = 0;
      while ((source_drop_cycle < 0 || contexts.size() < 2) &&
             waited < SetSearch * 400 + PreCycles + PostCycles) begin
        advance();
        host_service();
        waited++;
      end
      source_drop_armed = 0;
      run_cycles(200);
      if (source_drop_cycle < 0) fail("no generator pulse after the first interval");
      if (time_source !== 1'b0) fail("time source not changed");
      if (old_source_pulses != 1)
        fail($sformatf(
             "%0d pulses after the change in lag %0d, expected the one on its way",
             old_source_pulses,
             lags[i]
             ));
      if (contexts.size() != 2)
        fail($sformatf(
             "%0d contexts with the change in lag %0d, expected 2", contexts.size(), lags[i]));
      $display("RESULT %s source changed %0d cycles after the generator pulse: %0d pulse shown with pulse_ptp_o set, %0d contexts",
               test_name, lags[i], old_source_pulses, contexts.size());
    end
  endtask

  task automatic run_test();
    int intervals = 60;
    void'($value$plusargs("intervals=%d", intervals));
    case (test_name)
      "ppm": test_ppm(intervals);
      "addend": test_addend();
      "step": test_steps();
      "source": test_source();
      default: fail($sformatf("no test %s", test_name));
    endcase
  endtask
