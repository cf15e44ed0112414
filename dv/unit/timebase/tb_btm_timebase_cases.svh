// scenarios, included in tb_btm_timebase

localparam longint P = 409_600;

// about 6.2 M cycles
task automatic case_timestamp();
  longint k[$];
  budget = 7_000_000;

  // nominal period for every setting of the period field
  for (int ms = 0; ms < 1024; ms++) begin
    cfg.pulse_period_ms = 10'(ms);
    repeat (8) @(negedge clk);
    if (dut.u_tracker.period_q !== 32'(((ms == 0) ? 1 : ms) * CyclesPerMsTb))
      fail($sformatf("period of %0d ms is %0d cycles", ms, dut.u_tracker.period_q));
  end
  cfg.pulse_period_ms = 10'd1;
  apply_reset(3);
  clear_events();

  // pulses at random sub-cycle offsets and random spacing inside the window
  for (int i = 0; i < 16; i++) begin
    k.push_back(1000 + i * P + ((i == 0) ? 0 : $urandom_range(3000) - 1500));
    pulse_at(k[i], $urandom_range(5000, 1));
  end
  finish_run(k[15] + 10);

  expect_counts(16, 0, 0, 0);
  if (driven_stamps.size() != 16) fail("not every pulse was driven");
  foreach (driven_stamps[i]) begin
    if (i >= ev_stamp.size() || ev_stamp[i] != driven_stamps[i])
      fail($sformatf("pulse %0d stamp does not match its drive time", i));
  end
  foreach (k[i]) expect_accepted(k[i]);
endtask

// about 4.4 M cycles
task automatic case_window();
  longint anchor;
  longint k[14];
  budget = 6_000_000;
  window = 4096;
  apply_reset(3);
  clear_events();

  k[0] = 1000;
  pulse_at(k[0]);
  k[1] = k[0] + P - 4096;
  pulse_at(k[1]);
  k[2] = k[1] + P - 4096 - 1;
  pulse_at(k[2]);
  k[3] = k[1] + P + 4096;
  pulse_at(k[3]);
  k[4] = k[3] + P + 4096 + 1;
  pulse_at(k[4]);
  anchor = k[3] + P;
  k[5]   = anchor + P + 4096 + 2;
  pulse_at(k[5]);
  anchor = anchor + P;
  k[6]   = anchor + P;
  pulse_at(k[6]);
  wait_edge(k[6] + 10);

  // zero width window
  window = 0;
  k[7]   = k[6] + P;
  pulse_at(k[7]);
  k[8] = k[7] + P + 1;
  pulse_at(k[8]);
  anchor = k[7] + P;
  k[9]   = anchor + P - 1;
  pulse_at(k[9]);
  anchor = anchor + P;
  k[10]  = anchor + P;
  pulse_at(k[10]);
  wait_edge(k[10] + 10);

  // wide window, a second pulse in the same window stays a glitch
  window = 300_000;
  k[11]  = k[10] + P - 300_000;
  pulse_at(k[11]);
  k[12] = k[11] + 200_000;
  pulse_at(k[12]);
  k[13] = k[11] + 600_001;
  pulse_at(k[13]);
  wait_edge(k[13] + 10);
  window = DefaultWindow;
  finish_run(k[13] + 20);

  expect_counts(8, 4, 6, 0);
  expect_accepted(k[0]);
  expect_accepted(k[1]);
  expect_glitch(k[2]);
  expect_accepted(k[3]);
  expect_glitch(k[4]);
  expect_stand_in(k[3] + P, k[4] + PulseLatencyTb);
  expect_glitch(k[5]);
  expect_stand_in(k[3] + 2 * P, k[5] + PulseLatencyTb);
  expect_accepted(k[6]);
  expect_accepted(k[7]);
  expect_glitch(k[8]);
  expect_stand_in(k[7] + P, k[8] + PulseLatencyTb);
  expect_glitch(k[9]);
  expect_stand_in(k[7] + 2 * P, k[7] + 2 * P + 1 + PulseLatencyTb);
  expect_accepted(k[10]);
  expect_accepted(k[11]);
  expect_glitch(k[12]);
  expect_accepted(k[13]);
endtask

// about 3.3 M cycles
task automatic case_glitch();
  localparam longint G = 40_960;
  longint t[9];
  longint g[9];
  longint early;
  budget = 4_500_000;
  apply_reset(3);
  clear_events();

  t[0] = 1000;
  pulse_at(t[0]);
  for (int i = 1; i <= 4; i++) begin
    t[i] = t[0] + i * P + $urandom_range(400) - 200;
    g[i] = t[i] + G;
  end
  early = t[2] - 61_440;
  pulse_at(t[1], 200);
  pulse_at(g[1], 3);
  pulse_at(early, 3);
  pulse_at(t[2], 200);
  pulse_at(g[2], 3);
  pulse_at(t[3], 200);
  pulse_at(g[3], 1);
  pulse_at(g[3] + G, 1);
  pulse_at(t[4], 200);
  pulse_at(g[4], 3);

  // a glitch inside the window wins, the true pulse after it is rejected
  g[5] = t[4] + P - 20_480;
  t[5] = t[4] + P;
  t[6] = t[4] + 2 * P + 100;
  pulse_at(g[5], 5);
  pulse_at(t[5], 200);
  pulse_at(t[6], 200);
  wait_edge(t[6] + 10);

  // with a window wider than the glitch offset only the closed window rejects it
  window = 380_000;
  t[7]   = t[6] + P;
  g[7]   = t[7] + G;
  t[8]   = t[7] + P;
  pulse_at(t[7], 200);
  pulse_at(g[7], 3);
  pulse_at(t[8], 200);
  wait_edge(t[8] + 10);
  window = DefaultWindow;
  finish_run(t[8] + 20);

  expect_counts(9, 0, 8, 0);
  for (int i = 1; i <= 4; i++) begin
    expect_accepted(t[i]);
    expect_glitch(g[i]);
  end
  expect_glitch(early);
  expect_glitch(g[3] + G);
  expect_accepted(g[5]);
  expect_glitch(t[5]);
  expect_accepted(t[6]);
  expect_accepted(t[7]);
  expect_glitch(g[7]);
  expect_accepted(t[8]);
endtask

// about 3.7 M cycles
task automatic case_missing();
  longint t[10];
  budget = 4_500_000;
  apply_reset(3);
  clear_events();

  for (int i = 0; i < 10; i++) t[i] = 1000 + i * P + ((i == 0) ? 0 : $urandom_range(1000) - 500);
  pulse_at(t[0]);
  pulse_at(t[1]);
  pulse_at(t[3]);
  pulse_at(t[6]);
  pulse_at(t[9]);
  finish_run(t[9] + 10);

  expect_counts(5, 5, 0, 0);
  expect_stand_in(t[1] + P, t[1] + P + DefaultWindow + 1 + PulseLatencyTb);
  expect_accepted(t[3]);
  expect_stand_in(t[3] + P, t[3] + P + DefaultWindow + 1 + PulseLatencyTb);
  expect_stand_in(t[3] + 2 * P, t[3] + 2 * P + DefaultWindow + 1 + PulseLatencyTb);
  expect_accepted(t[6]);
  expect_accepted(t[9]);
  if (missed_edges.size() != 5) fail("missed_o count");
  foreach (ev_edge[i]) if (tracking !== 1'b1) fail("left tracking");
endtask

// about 6.4 M cycles
task automatic case_holdover();
  longint t0;
  longint c1;
  longint c2;
  longint c3;
  longint d1;
  longint d2;
  longint d3;
  longint e0;
  longint e1;
  longint e2;
  longint e3;
  longint stand_in;
  int i;
  budget = 8_000_000;
  miss_limit = 2;
  apply_reset(3);
  clear_events();

  // enter holdover after two misses
  t0 = 1000;
  pulse_at(t0);
  pulse_at(t0 + P);
  pulse_at(t0 + 2 * P);
  pulse_at(t0 + 4 * P + P / 2, 4);

  // return far outside the old window, confirmed by spacing 0.37 P after the stand-in of its second,
  // so it is a late return
  c1 = t0 + 6 * P + (P * 37) / 100;
  c2 = c1 + P + 300;
  c3 = c2 + P - 200;
  pulse_at(c1, 100);
  pulse_at(c2, 100);
  pulse_at(c3, 100);
  wait_edge(c3 + 10);
  if (enter_edges.size() != 1 || enter_edges[0] != t0 + 4 * P + DefaultWindow + 1 + PulseLatencyTb)
    fail("holdover entry not at the second missed pulse");
  if (find_stamp(CycleStart + longint'(c1)) >= 0) fail("candidate emitted before confirmation");
  expect_late(c2);
  expect_accepted(c3);
  if (count_predicted(1) != 5) fail($sformatf("%0d stand-ins before return", count_predicted(1)));

  // a limit of zero enters holdover at the first miss, and a confirmation cancels a stand-in
  // that waits for it
  miss_limit = 0;
  stand_in = c3 + 3 * P;
  d1 = c3 + 2 * P + DefaultWindow + 2 - 100;
  d2 = stand_in + DefaultWindow + 2;
  d3 = d2 + P;
  pulse_at(d1, 100);
  pulse_at(d2, 100);
  pulse_at(d3, 100);
  wait_edge(d3 + 10);
  if (enter_edges.size() != 2 || enter_edges[1] != c3 + P + DefaultWindow + 1 + PulseLatencyTb)
    fail("limit zero did not enter holdover at the first miss");
  expect_accepted(d2);
  expect_accepted(d3);
  if (find_stamp(CycleStart + longint'(stand_in)) >= 0)
    fail("stand-in emitted beside its confirmation");

  // a glitch just before the true pulse in holdover delays the return by one pulse, which comes
  // after the stand-in of its second, and the next pulse is judged from the late return
  miss_limit = 1;
  e0 = d3 + 2 * P + 5000;
  e1 = e0 + 40_960;
  e2 = e1 + P + 50;
  e3 = e2 + P - 30;
  pulse_at(e0, 3);
  pulse_at(e1, 100);
  pulse_at(e2, 100);
  pulse_at(e3, 100);
  finish_run(e3 + 10);
  expect_late(e2);
  expect_accepted(e3);
  if (find_stamp(CycleStart + longint'(e1)) >= 0) fail("unconfirmed pulse emitted");
  if (late_edges.size() != 2) fail($sformatf("%0d late returns, expected 2", late_edges.size()));
  expect_counts(7, 10, 0, 3);
endtask

// returns at +50 ppm with a narrow window, about 9.5 M cycles
task automatic case_return();
  localparam longint Narrow = 128;
  longint k[22];
  int first_stand_ins;
  int i;
  int j;
  budget = 10_000_000;
  window = 32'(Narrow);
  apply_reset(3);
  clear_events();

  // pulses 20.48 cycles a period late, as from a local oscillator 50 ppm fast
  for (int n = 0; n < 22; n++) k[n] = 1000 + longint'(n) * P + (longint'(n) * 2048 + 50) / 100;

  // three misses enter holdover, and the confirmation 102 cycles behind the stand-ins still
  // comes before the stand-in of its second is due, so it is accepted
  for (int n = 0; n <= 9; n++) if (n < 4 || n > 6) pulse_at(k[n], 50);
  finish_run(k[9] + 10);
  if (enter_edges.size() != 1) fail("no holdover before the short return");
  if (find_stamp(CycleStart + longint'(k[7])) >= 0) fail("candidate emitted");
  expect_accepted(k[8]);
  expect_accepted(k[9]);
  if (late_edges.size() != 0) fail("late return before the stand-in of its second");
  first_stand_ins = count_predicted(1);
  if (first_stand_ins != 4) fail($sformatf("%0d stand-ins in the short holdover", first_stand_ins));

  // after eight misses the pulses lie 184 and 205 cycles behind the stand-ins, beyond the window,
  // so the confirmation comes after the stand-in of its second and is a late return
  for (int n = 18; n < 22; n++) pulse_at(k[n], 50);
  finish_run(k[21] + 10);
  if (enter_edges.size() != 2) fail("no holdover before the long return");
  if (find_stamp(CycleStart + longint'(k[18])) >= 0) fail("candidate emitted");
  expect_late(k[19]);
  expect_accepted(k[20]);
  expect_accepted(k[21]);
  if (count_predicted(1) - first_stand_ins != 10)
    fail($sformatf("%0d stand-ins in the long holdover", count_predicted(1) - first_stand_ins));

  // the late return takes no label, so the next pulse follows the stand-in of the same second
  i = find_stamp(CycleStart + longint'(k[9]) + 10 * P);
  j = find_stamp(CycleStart + longint'(k[20]));
  if (i < 0 || !ev_predicted[i]) fail("no stand-in for the second of the late return");
  else if (j < 0 || ev_label[j] != ev_label[i] + 1)
    fail("label after the late return does not follow the stand-in");
  expect_counts(8, 14, 0, 2);
  window = DefaultWindow;
endtask

// glitches 100 us after true pulses leave the servo untouched, about 33 M cycles
task automatic case_servo_glitch();
  localparam int Pulses = 40;
  longint k[Pulses];
  interval_ctx_t clean[$];
  int glitches;
  budget = 34_000_000;
  servo_cfg = '{
      track_phase: '{shift: 6'd19, mantissa: 16'd47186},
      track_freq: '{shift: 6'd28, mantissa: 16'd62915},
      track_drift: '0,
      acq_phase: '{shift: 6'd17, mantissa: 16'd36700},
      acq_freq: '{shift: 6'd24, mantissa: 16'd41943},
      acq_drift: '0,
      settle_limit: 32'd263_882_791,
      settle_count: 8'd16,
      step_threshold: DefaultStepThreshold,
      slew_rate: DefaultSlewRate,
      slew_limit: DefaultSlewLimit,
      bias_limit: DefaultBiasLimit,
      lock_count: 16'd8
  };

  // pulses at +50 ppm with up to 15 cycles of jitter
  for (int n = 0; n < Pulses; n++)
    k[n] = 1000 + longint'(n) * P + (longint'(n) * 2048) / 100 + longint'($urandom_range(30)) - 15;

  for (int run = 0; run < 2; run++) begin
    apply_reset(3);
    clear_events();
    for (int n = 0; n < Pulses; n++) begin
      pulse_at(k[n], 20);
      if (run == 1 && n % 3 == 1) pulse_at(k[n] + 40_960, 3);
    end
    finish_run(k[Pulses-1] + 2000);
    if (run == 0) begin
      clean = contexts;
      if (glitch_edges.size() != 0) fail("glitch in the clean run");
    end else begin
      glitches = glitch_edges.size();
      if (glitches != (Pulses + 1) / 3) fail($sformatf("%0d glitches", glitches));
    end
  end

  if (clean.size() != Pulses || contexts.size() != Pulses)
    fail($sformatf("%0d and %0d contexts, expected %0d", clean.size(), contexts.size(), Pulses));
  foreach (clean[i])
    if (i < contexts.size() && contexts[i] !== clean[i])
      fail($sformatf("context %0d moved by a glitch", i));
  if (!clean[Pulses-1].locked) fail("servo not locked at the end of the run");
  servo_cfg = '0;
endtask

// R2 at 1 kHz: the oscillator moves from +50 ppm to +40 ppm during a 20-pulse holdover, so the
// return lies about 210 ns off the free-running grid, stepped with a 50 ns threshold and slewed with
// a 1 us threshold, about 66 M cycles
task automatic case_servo_return();
  localparam int Pulses = 80;
  longint k[Pulses];
  int returned;
  int step_contexts;
  int step_index;
  budget = 68_000_000;
  servo_cfg = '{
      track_phase: '{shift: 6'd19, mantissa: 16'd47186},
      track_freq: '{shift: 6'd28, mantissa: 16'd62915},
      track_drift: '0,
      acq_phase: '{shift: 6'd17, mantissa: 16'd36700},
      acq_freq: '{shift: 6'd24, mantissa: 16'd41943},
      acq_drift: '0,
      settle_limit: 32'd263_882_791,
      settle_count: 8'd16,
      step_threshold: 32'd3_355,
      slew_rate: DefaultSlewRate,
      slew_limit: DefaultSlewLimit,
      bias_limit: DefaultBiasLimit,
      lock_count: 16'd8
  };

  for (int n = 0; n < Pulses; n++) begin
    if (n < 40) k[n] = 1000 + longint'(n) * P + (longint'(n) * 2048) / 100;
    else k[n] = k[39] + longint'(n - 39) * P + (longint'(n - 39) * 16384) / 1000;
    k[n] += longint'($urandom_range(30)) - 15;
  end

  for (int run = 0; run < 2; run++) begin
    if (run == 1) servo_cfg.step_threshold = 32'd67_109;
    apply_reset(3);
    clear_events();
    for (int n = 0; n < Pulses; n++) if (n < 40 || n >= 60) pulse_at(k[n], 20);
    finish_run(k[Pulses-1] + 2000);

    // the return is the first context after the holdover contexts
    returned = -1;
    step_contexts = 0;
    step_index = -1;
    foreach (contexts[i]) begin
      if (contexts[i].step) begin
        step_contexts++;
        step_index = i;
      end
      if (returned < 0 && i > 0 && contexts[i-1].holdover && !contexts[i].holdover) returned = i;
    end
    if (enter_edges.size() != 1) fail("no holdover");
    if (returned < 0) begin
      fail("no return from holdover");
    end else if (run == 0) begin
      if (step_contexts != 1 || step_index != returned || step_strobes != 1)
        fail($sformatf(
             "return over the threshold: %0d step contexts at %0d, return at %0d, %0d strobes",
             step_contexts,
             step_index,
             returned,
             step_strobes
             ));
      if (!contexts[contexts.size()-1].locked) fail("not locked after the stepped return");
    end else begin
      if (step_contexts != 0 || step_strobes != 0) fail("return under the threshold stepped");
      if (contexts[returned].locked || contexts[returned].slew == '0)
        fail("return under the threshold not slewing");
    end
    if (contexts.size() != Pulses) fail($sformatf("%0d contexts", contexts.size()));
  end
  servo_cfg = '0;
endtask

// Two missed pulses at +50 ppm with a 48-cycle window: spaced by the nominal period, the pulse after
// them would lie 61 cycles late and the front end would hold over. The first pulse sits at phase 260,
// so the phase of the first pair of stand-ins passes 399 and carries into the period. About 25 M
// cycles.
task automatic case_servo_missed();
  localparam int Pulses = 60;
  longint k[Pulses];
  budget = 26_000_000;
  servo_cfg = '{
      track_phase: '{shift: 6'd19, mantissa: 16'd47186},
      track_freq: '{shift: 6'd28, mantissa: 16'd62915},
      track_drift: '0,
      acq_phase: '{shift: 6'd17, mantissa: 16'd36700},
      acq_freq: '{shift: 6'd24, mantissa: 16'd41943},
      acq_drift: '0,
      settle_limit: 32'd263_882_791,
      settle_count: 8'd16,
      step_threshold: DefaultStepThreshold,
      slew_rate: DefaultSlewRate,
      slew_limit: DefaultSlewLimit,
      bias_limit: DefaultBiasLimit,
      lock_count: 16'd8
  };
  window = 48;

  for (int n = 0; n < Pulses; n++)
    k[n] = 1060 + longint'(n) * P + (longint'(n) * 2048) / 100 + longint'($urandom_range(10)) - 5;

  apply_reset(3);
  clear_events();
  for (int n = 0; n < Pulses; n++) if (!(n inside {45, 46, 52, 53})) pulse_at(k[n], 20);
  finish_run(k[Pulses-1] + 2000);

  if (enter_edges.size() != 0) fail($sformatf("%0d holdover entries", enter_edges.size()));
  expect_counts(Pulses - 4, 4, 0, 0);
  if (contexts.size() != Pulses) fail($sformatf("%0d contexts", contexts.size()));
  if (contexts.size() > 44 && contexts[44].locked !== 1'b1) fail("not locked before the first gap");
  window = DefaultWindow;
  servo_cfg = '0;
endtask

// about 3.3 M cycles
task automatic case_labels();
  longint t[9];
  int unsigned expected[$] = '{1000, 1001, 5000, 7000, 9000, 12345, 12346, 32'hffff_ffff, 0};
  budget = 4_200_000;
  apply_reset(3);
  clear_events();

  for (int i = 0; i < 9; i++) t[i] = 1000 + i * P;
  label_at(500, 1000);
  pulse_at(t[0]);
  pulse_at(t[1]);
  pulse_at(t[2]);
  label_at(t[2] + PulseLatencyTb, 5000);
  label_at(t[2] + PulseLatencyTb + 1, 7000);
  pulse_at(t[3]);
  label_at(t[3] + 100, 8000);
  label_at(t[3] + 200, 9000);
  pulse_at(t[4]);
  label_at(t[4] + 1000, 12345);
  pulse_at(t[6]);
  label_at(t[7] - 50_000, 32'hffff_ffff);
  pulse_at(t[7]);
  pulse_at(t[8]);
  finish_run(t[8] + 10);

  expect_counts(8, 1, 0, 0);
  if (ev_label.size() != expected.size()) fail("label count");
  foreach (expected[i]) begin
    if (i < ev_label.size() && ev_label[i] != expected[i])
      fail($sformatf("pulse %0d label %0d, expected %0d", i, ev_label[i], expected[i]));
  end
endtask

// about 1.2 M cycles, built with the counter starting below 2^32
task automatic case_wrap();
  longint w;
  budget = 2_000_000;
  if (WrapLead == 0) $fatal(1, "wrap case needs WrapLead");
  w = WrapLead;
  apply_reset(3);
  clear_events();

  // acquisition on the last low-half value, stand-in across the carry
  pulse_at(w - 1);
  pulse_at(w - 1 + 2 * P + 7);
  finish_run(w - 1 + 2 * P + 20);
  expect_accepted(w - 1);
  expect_stand_in(w - 1 + P, w - 1 + P + DefaultWindow + 1 + PulseLatencyTb);
  expect_accepted(w - 1 + 2 * P + 7);
  if (ev_stamp.size() < 2 || ev_stamp[1] != 64'h1_0000_0000 + P - 1)
    fail("stand-in stamp across the carry");

  // first stamp in the high half
  apply_reset(3);
  clear_events();
  pulse_at(w);
  pulse_at(w + P - 5);
  finish_run(w + P + 10);
  expect_accepted(w);
  expect_accepted(w + P - 5);
  if (ev_stamp.size() < 1 || ev_stamp[0] != 64'h1_0000_0000) fail("stamp at 2^32");
endtask

// about 2.1 M cycles
task automatic case_reset();
  longint t0;
  budget = 2_600_000;
  apply_reset(3);
  clear_events();

  // reset while a pulse is in the pipeline and the timepulse is high
  t0 = 1000;
  pulse_at(t0);
  pulse_at(t0 + P);
  pulse_at(t0 + 2 * P, 100_000);
  wait_edge(t0 + 2 * P + 1);
  if (!tracking) fail("not tracking before reset");
  apply_reset(6, 1, 1, 4242);
  clear_events();
  fall_at(20);
  pulse_at(30);
  pulse_at(30 + P);
  finish_run(30 + P + 10);
  expect_counts(2, 0, 0, 0);
  expect_accepted(30);
  expect_accepted(30 + P);
  if (ev_label.size() != 2 || ev_label[0] != 4242 || ev_label[1] != 4243)
    fail("labels after reset");

  // reset in holdover, a pulse already rising before the first edge is ignored
  miss_limit = 1;
  wait_edge(30 + 2 * P + DefaultWindow + 10);
  if (!holdover) fail("not in holdover before reset");
  apply_reset(4);
  clear_events();
  rise_plan[1] = 100;
  fall_plan[3] = 100;
  pulse_at(10);
  pulse_at(10 + P);
  finish_run(10 + P + 10);
  expect_counts(2, 0, 0, 0);
  expect_accepted(10);
  if (ev_label.size() < 1 || ev_label[0] != 0) fail("first label after reset is not zero");

  // earliest pulse seen after reset
  apply_reset(2);
  clear_events();
  pulse_at(2);
  finish_run(20);
  expect_counts(1, 0, 0, 0);
  expect_accepted(2);
endtask
