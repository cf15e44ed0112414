// helpers of the cases

task automatic set_at(longint m, longint unsigned sec, longint unsigned ns);
  wait_cycle(m);
  req_set = 1;
  req_set_sec = 48'(sec);
  req_set_ns = 30'(ns);
endtask

task automatic latch_at(longint setup);
  wait_cycle(setup + 1);
  req_latch = 1;
endtask

task automatic adjust_at(longint m, int kind, longint value);
  wait_cycle(m);
  adjust(kind, value);
endtask

function automatic longint random_offset();
  return $urandom_range(EdgeMarginPs, ClockPs - EdgeMarginPs);
endfunction

function automatic longint unsigned random_second();
  return {$urandom_range(0, 16'hfffe), $urandom};
endfunction

// a strobe of input i at the first free edge not before k
task automatic strobe_from(int i, longint k, longint high_ps = StrobeMinPs);
  longint offset = random_offset();
  longint first = earliest_edge(i, offset);
  strobe(i, (first > k) ? first : k, offset, high_ps);
endtask

// strobes of both inputs around cycle c, input 0 sampled at c + first and input 1 one edge later
task automatic strobes_around(longint c, int first);
  strobe_from(0, c + first);
  strobe_from(1, c + first + 1);
endtask

// clock value at the crossing of the present target, with nothing pending before it
function automatic ptp_wide_t crossing_value();
  return model.z +
      ptp_wide_t'(model.cycles_to_crossing()) * btm_ptp_model::addend_units(model.addend_reg);
endfunction

// gap before a boundary, in ns, whose crossing overshoots by the most (or least) for addend a
function automatic longint overshoot_gap(ptp_wide_t a, bit largest);
  longint best = 200;
  ptp_wide_t best_overshoot = largest ? 0 : a;
  for (longint g = 200; g < 12_000; g++) begin
    ptp_wide_t gap = ptp_wide_t'(g) <<< 32;
    ptp_wide_t overshoot = ((gap + a - 1) / a) * a - gap;
    if (largest ? overshoot > best_overshoot : overshoot < best_overshoot) begin
      best = g;
      best_overshoot = overshoot;
    end
  end
  return best;
endfunction

task automatic expect_pulses(int count, string what);
  if (pulses_seen.size() != count)
    fail($sformatf("%s: %0d pulses, expected %0d", what, pulses_seen.size(), count));
endtask

// rollovers of the second at 1 s pulses, with reads and captures across them
task automatic case_rollover();
  longint unsigned seconds[$] = '{
      0,
      1,
      64'h7fff_ffff,
      64'hffff_ffff,
      64'h1_0000_0000,
      64'h1234_5678_9abc,
      64'hffff_ffff_fffe
  };
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  traffic_gap = '{30, 30};
  latch_gap = 6;
  foreach (seconds[i]) begin
    req_shadow = random_shadow();
    set_clock(seconds[i], 1_000_000_000 - $urandom_range(400, 3000));
    wait_crossing(40);
  end

  // reads with their setup cycle around the rollover
  latch_gap = 0;
  for (int j = -2; j <= 3; j++) begin
    longint c;
    set_clock(64'h4_0000 + j + 2, 1_000_000_000 - 500);
    c = crossing_cycle();
    strobes_around(c, j);
    latch_at(c + j);
    wait_cycle(c + 40);
  end

  // rollovers with no boundary marked
  latch_gap = 6;
  set_period(7);
  repeat (4) begin
    set_clock(random_second(), 1_000_000_000 - $urandom_range(150, 900));
    run(450);
  end
  set_period(1000);
  traffic_gap = '{0, 0};
  drain();
  expect_pulses(seconds.size() + 6, "rollover");
endtask

// the seconds wrap at 2^48, a stamp below zero and a step back across zero
task automatic case_epoch();
  longint m;
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  traffic_gap = '{30, 30};
  latch_gap = 7;
  set_clock(48'hffff_ffff_ffff, 1_000_000_000 - 1500);
  wait_crossing(40);
  set_period(1);
  set_before(0, 1, 0, 1200);
  wait_crossing(40);
  set_period(250);
  set_before(0, 250, 0, 800);
  wait_crossing(40);

  // edges seen in the first cycles of a set to zero
  traffic_gap = '{0, 0};
  latch_gap   = 0;
  run(20);
  m = done_cycle + 3;
  set_at(m, 0, 0);
  strobe(0, m + 1, random_offset(), StrobeMinPs);
  strobe(1, m + 2, random_offset(), StrobeMinPs);
  latch_at(m + 1);
  run(60);

  // a step of -1.500010 ms at 1 ms pulses takes the clock below zero, q = -2
  set_period(1);
  set_before(0, 1, 1, 900);
  adjust_at(crossing_cycle() - 20, 0, -1_500_010);
  latch_gap = 9;
  wait_crossing(40);
  wait_crossing(40);
  latch_gap = 0;
  drain();
  expect_pulses(5, "epoch");
endtask

// sets: the 100 ns guard, sets that meet rollovers, crossings, reads and a pending step
task automatic case_set();
  longint c;
  int pulses_now;
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;

  // 100 ns before a boundary is skipped, 101 ns is marked
  set_clock(77, 1_000_000_000 - 100);
  run(200);
  expect_pulses(0, "set 100 ns before a second");
  set_clock(78, 1_000_000_000 - 101);
  run(100);
  expect_pulses(1, "set 101 ns before a second");
  set_period(1);
  set_before(79, 1, 500, 100);
  run(200);
  set_before(79, 1, 500, 101);
  run(100);
  expect_pulses(2, "set before a 1 ms boundary");

  // inside the guard just before a rollover: the second rolls over with no pulse
  set_period(1000);
  latch_gap = 6;
  set_clock(80, 1_000_000_000 - 60);
  run(100);
  set_clock(81, 1_000_000_000 - 99);
  run(100);
  latch_gap = 0;
  expect_pulses(2, "set inside the guard");

  // a set in the cycle of a crossing and rollover loses both
  set_clock(82, 1_000_000_000 - 700);
  c = crossing_cycle();
  strobes_around(c, -1);
  set_at(c, 90, 500_000_000);
  latch_at(c);
  wait_cycle(c + 8);
  latch_at(c + 8);
  run(40);
  expect_pulses(2, "set in the crossing cycle");

  // a set just before and just after a crossing
  set_clock(83, 1_000_000_000 - 700);
  c = crossing_cycle();
  strobes_around(c, 0);
  set_at(c - 1, 91, 999_999_000);
  latch_at(c - 1);
  wait_cycle(c + 2);
  wait_crossing(40);
  expect_pulses(3, "set before a crossing");
  set_clock(84, 1_000_000_000 - 700);
  c = crossing_cycle();
  set_at(c + 1, 92, 999_999_000);
  latch_at(c + 1);
  wait_cycle(c + 3);
  wait_crossing(40);
  expect_pulses(5, "set after a crossing");

  // a set discards a pending step and keeps the addend and synchronized bit
  set_clock(100, 1_000_000_000 - 3000);
  adjust(0, 12_345);
  next_cycle();
  adjust(1, 32'h7120_0000);
  next_cycle();
  adjust(2, 1);
  run(5);
  set_clock(101, 1_000_000_000 - 1000);
  wait_crossing(30);
  pulses_now = pulses_seen.size();
  if (pulses_now != 6 || pulses_seen[$].step || pulses_seen[$].addend != 32'h7120_0000 ||
        !pulses_seen[$].synchronized)
    fail("set did not discard the step or keep the addend and synchronized bit");

  // edges seen on both sides of a set
  c = done_cycle + 4;
  strobe(0, c, random_offset(), StrobeMinPs);
  strobe(1, c + 1, random_offset(), StrobeMinPs);
  strobe_from(0, c + 5);
  set_at(c, 102, 123_456_789);
  latch_at(c + 1);
  run(40);
  drain();
endtask

// steps at 1 s pulses near and across the second, both signs
task automatic step_case(longint step_ns, int lead);
  longint c;
  req_shadow = random_shadow();
  set_clock(random_second(), 1_000_000_000 - $urandom_range(600, 1600));
  c = crossing_cycle();
  strobes_around(c, $urandom_range(0, 2));
  adjust_at(c - lead, 0, step_ns);
  latch_at(c + $urandom_range(0, 3));
  wait_cycle(c + 40);
endtask

// a step that lands j ns before a second, from above (up) or below
task automatic landing_case(int j, bit up, int read);
  longint c;
  ptp_wide_t crossing;
  ptp_wide_t boundary;
  longint land_ns;
  longint step_ns;
  set_clock(random_second(), 1_000_000_000 - $urandom_range(600, 1600));
  c = crossing_cycle();
  crossing = crossing_value() + btm_ptp_model::addend_units(model.addend_reg);
  boundary = model.target_units() >>> 32;
  land_ns = longint'(boundary) + (up ? 1_000_000_000 : 0) - j;
  step_ns = land_ns - longint'(crossing >>> 32);
  adjust_at(c - 5, 0, step_ns);
  strobe(0, c + 1, random_offset(), StrobeMinPs);
  strobe(1, c + 2, random_offset(), StrobeMinPs);
  strobe_from(0, c + 5);
  strobe_from(1, c + 6);
  latch_at(c + read);
  wait_cycle(c + 12);
  latch_at(c + 12);
  wait_cycle(c + 40);
endtask

task automatic case_step_second();
  longint steps[$] = '{
      -1_000_000_000,
      -600_000_000,
      -30,
      30,
      600_000_000,
      1_000_000_000,
      500_000_000,
      -500_000_000,
      499_999_999,
      -500_000_001,
      0,
      -1,
      1
  };
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  foreach (steps[i]) step_case(steps[i], 2 + $urandom_range(0, 30));
  for (int j = 1; j <= 3; j++)
    for (int read = 1; read <= 3; read++) begin
      landing_case(j, 1, read);
      landing_case(j, 0, read);
    end
  drain();
  expect_pulses(steps.size() + 18, "steps at 1 s");
endtask

// steps across whole periods and their split, with the next boundary of the stepped clock
task automatic period_step_case(int unsigned p, longint step_ns, bit follow);
  longint c;
  longint k = 1000 / p;
  if (period_ms !== 10'(p)) set_period(p);
  req_shadow = random_shadow();
  set_before(random_second(), p, $urandom_range(0, k - 1), $urandom_range(600, 1600));
  c = crossing_cycle();
  adjust_at(c - 2 - $urandom_range(0, 20), 0, step_ns);
  strobes_around(c, 1);
  wait_cycle(c + 30);
  if (follow) wait_crossing(30);
endtask

task automatic case_step_period();
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  period_step_case(1, 3_000_000, 0);
  period_step_case(1, -3_000_000, 0);
  period_step_case(1, 1_000_000_000, 0);
  period_step_case(1, -1_000_000_000, 0);
  period_step_case(1, -700_000, 0);
  period_step_case(1, 500_000, 0);
  period_step_case(1, -500_000, 0);
  period_step_case(1, -600_000_000, 0);
  period_step_case(1, -30, 0);
  period_step_case(1, 499_999, 1);
  period_step_case(1, -1_500_010, 1);
  period_step_case(8, 7_000_000, 0);
  period_step_case(25, 12_500_000, 0);
  period_step_case(25, -37_500_000, 0);
  period_step_case(25, 37_499_999, 0);
  period_step_case(125, 1_000_000_000, 0);
  period_step_case(125, -1_000_000_000, 0);
  period_step_case(125, 62_500_000, 0);
  period_step_case(500, -250_000_001, 0);
  drain();
  expect_pulses(21, "steps across periods");
endtask

// addend changes at the limits and inside, each followed by captures and reads at that rate
task automatic addend_case(bit [31:0] value, bit sync_bit, longint step_ns);
  longint c;
  set_clock(random_second(), 1_000_000_000 - $urandom_range(600, 1600));
  c = crossing_cycle();
  adjust_at(c - 2 - $urandom_range(0, 40), 1, value);
  next_cycle();
  adjust(2, sync_bit);
  if (step_ns != 0) begin
    next_cycle();
    adjust(0, step_ns);
  end
  wait_cycle(c + 20);
  traffic_gap = '{8, 8};
  latch_gap   = 6;
  run(1500);
  traffic_gap = '{0, 0};
  latch_gap   = 0;
  run(20);
endtask

task automatic case_addend();
  ptp_wide_t a;
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;

  // a crossing exactly on the boundary at the nominal addend, 256 cycles after the set
  set_clock(55, 1_000_000_000 - 625);
  wait_crossing(30);

  addend_case(32'h7150_0000, 1, 0);
  addend_case(32'h70b0_0000, 0, 0);
  addend_case(PtpAddendNominal, 1, 0);
  addend_case(PtpAddendNominal + 5243, 1, -20);
  addend_case(PtpAddendNominal - 5243, 0, 0);
  addend_case(32'h70b0_0000 + $urandom_range(0, 32'h00a0_0000), 1, 0);
  addend_case(32'h70b0_0000 + $urandom_range(0, 32'h00a0_0000), 1, 700);
  addend_case(32'h7150_0000, 1, 0);

  // the largest overshoot at +500 ppm needs the delta's integer bit
  a = btm_ptp_model::addend_units(model.addend_reg);
  set_clock(random_second(), 1_000_000_000 - overshoot_gap(a, 1));
  wait_crossing(30);
  if (pulses_seen.size() > 0 && pulses_seen[$].delta < 25'h100_0000)
    fail($sformatf("largest overshoot gave delta %h", pulses_seen[$].delta));

  // and the smallest at -500 ppm
  addend_case(32'h70b0_0000, 0, 0);
  a = btm_ptp_model::addend_units(model.addend_reg);
  set_clock(random_second(), 1_000_000_000 - overshoot_gap(a, 0));
  wait_crossing(30);
  a = btm_ptp_model::addend_units(model.addend_reg);
  set_clock(random_second(), 1_000_000_000 - overshoot_gap(a, 1));
  wait_crossing(30);
  drain();
  expect_pulses(13, "addend");
endtask

// adjustments strobed 1, 2 and 3 cycles before a crossing
task automatic case_adjust_edge();
  longint c;
  bit [31:0] values[3] = '{32'h70c0_0000, 32'h7140_0000, 32'h7101_0000};
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  for (int kind = 1; kind <= 2; kind++)
    for (int lead = 1; lead <= 3; lead++) begin
      set_clock(random_second(), 1_000_000_000 - 700);
      c = crossing_cycle();
      adjust_at(c - lead, kind, (kind == 1) ? values[lead-1] : ((lead == 2) ? 0 : 1));
      strobes_around(c, 0);
      wait_cycle(c + 30);

      // a write one cycle late waits for the next crossing, which a set keeps
      set_clock(random_second(), 1_000_000_000 - 700);
      wait_crossing(30);
    end

  // a step two and three cycles ahead is applied, one ahead waits and a set discards it
  for (int lead = 3; lead >= 1; lead--) begin
    set_clock(random_second(), 1_000_000_000 - 700);
    c = crossing_cycle();
    adjust_at(c - lead, 0, -40 * lead);
    wait_cycle(c + 30);
  end
  set_clock(random_second(), 1_000_000_000 - 700);
  wait_crossing(30);

  // two steps before one crossing at 1 ms: the one three ahead now, the one a cycle ahead next
  set_period(1);
  set_before(random_second(), 1, 600, 900);
  c = crossing_cycle();
  adjust_at(c - 3, 0, 400_000);
  adjust_at(c - 1, 0, -20);
  adjust_at(c, 1, 32'h7110_0000);
  wait_cycle(c + 30);
  wait_crossing(30);
  drain();
  expect_pulses(18, "adjustments at the crossing");
endtask

// reads whose setup cycle meets a boundary, a stepped crossing or a rollover
task automatic case_latch();
  longint c;
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  for (int j = -2; j <= 3; j++) begin
    set_clock(random_second(), 1_000_000_000 - 600);
    c = crossing_cycle();
    adjust_at(c - 5, 0, (j % 2 == 0) ? -30 : 999_999_990);
    latch_at(c + j);
    latch_at(c + j + 6);
    wait_cycle(c + 30);
  end
  set_period(1);
  for (int j = -1; j <= 2; j++) begin
    set_before(random_second(), 1, $urandom_range(1, 999), 600);
    c = crossing_cycle();
    if (j > 0) adjust_at(c - 4, 0, -1_000_000);
    latch_at(c + j);
    wait_cycle(c + 30);
  end

  // back-to-back reads at the shortest spacing across a rollover
  set_period(7);
  set_clock(random_second(), 1_000_000_000 - 200);
  latch_gap = 6;
  run(200);
  latch_gap = 0;
  drain();
  expect_pulses(10, "reads");
endtask

// captures against the instant of every strobe at nominal and at both limits
task automatic capture_burst(int count);
  for (int i = 0; i < count; i++) begin
    int pick = $urandom_range(0, 3);
    longint offset0 = random_offset();
    longint offset1 = random_offset();
    longint k0 = earliest_edge(0, offset0) + $urandom_range(0, 6);
    longint k1 = earliest_edge(1, offset1) + $urandom_range(0, 6);
    longint high0 = StrobeMinPs + $urandom_range(0, 4000);
    longint high1 = StrobeMinPs + $urandom_range(0, 4000);
    if (pick == 3) begin
      longint k = (k0 > k1) ? k0 : k1;
      strobe(0, k, offset0, high0);
      strobe(1, k, offset1, high1);
    end else if (pick == 0 || pick == 2) begin
      strobe(0, k0, offset0, high0);
    end else begin
      strobe(1, k1, offset1, high1);
    end
    run($urandom_range(3, 10));
  end
endtask

task automatic case_capture();
  longint c;
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  set_clock(random_second(), $urandom_range(0, 999_000_000));
  capture_burst(120);
  for (int i = 0; i < 2; i++) begin
    bit [31:0] value = (i == 0) ? 32'h7150_0000 : 32'h70b0_0000;
    set_clock(random_second(), 1_000_000_000 - 600);
    c = crossing_cycle();
    adjust_at(c - 10, 1, value);
    wait_cycle(c + 20);
    capture_burst(120);
  end
  drain();

  // minimum width and spacing, two cycles high and two low, input 1 one edge behind
  auto_pop = 0;
  begin
    longint k = done_cycle + 4;
    longint offset = random_offset();
    for (int i = 0; i < 7; i++) begin
      strobe(0, k + 4 * i, offset, StrobeMinPs, StrobeMinPs);
      strobe(1, k + 4 * i + ((i < 3) ? 0 : 1), offset, StrobeMinPs, StrobeMinPs);
    end
    run(60);
  end
  drain();

  // edges seen around a step, a set and a rollover
  auto_pop = 1;
  for (int first = -2; first <= 2; first++) begin
    set_clock(random_second(), 1_000_000_000 - 600);
    c = crossing_cycle();
    adjust_at(c - 5, 0, (first % 2 == 0) ? -30 : 1_000_000_000);
    strobes_around(c, first);
    wait_cycle(c + 30);
  end

  // enables sampled in the cycle the edge is seen, input 1 disabled for one cycle only
  host_tracking = 0;
  c = done_cycle + 6;
  strobe(0, c, random_offset(), StrobeMinPs);
  strobe(1, c, random_offset(), StrobeMinPs);
  wait_cycle(c + 1);
  req_enable = 2'b01;
  next_cycle();
  req_enable = 2'b11;
  strobe(1, done_cycle + 4, random_offset(), StrobeMinPs);
  run(10);
  req_enable = 2'b10;
  capture_burst(12);
  req_enable = 2'b00;
  capture_burst(8);
  req_enable = 2'b11;
  drain();
endtask

// fifo full with losses of both inputs mixed, re-paired by the host
task automatic settle_strobes();
  while (now_ps() < free_ps[0] || now_ps() < free_ps[1]) next_cycle();
  run(LatencyBound + 8);
endtask

task automatic fill(int count);
  for (int i = 0; i < count; i++) strobe_from(i % 2, done_cycle + 2);
  settle_strobes();
endtask

task automatic case_fifo();
  int order[$] = '{0, 1, 1, 0, 1, 0, 0, 1, 1};
  req_enable = 2'b11;
  host_tracking = 1;

  // empty pop: nothing happens and the head reads zero
  pop_entry();
  run(5);
  fill(1);
  pop_entry();
  run(5);
  pop_entry();
  run(5);

  fill(16);
  foreach (order[i]) strobe_from(order[i], done_cycle + 2);
  run(40);
  pop_entry();
  run(5);
  strobe_from(1, done_cycle + 2);
  run(30);
  strobe_from(0, done_cycle + 2);
  strobe_from(1, done_cycle + 2);
  run(30);
  pop_entry();
  run(5);

  // both inputs in one cycle with one slot free: input 1 is lost and counted in the next entry
  begin
    longint k = done_cycle + 4;
    strobe(0, k, random_offset(), StrobeMinPs);
    strobe(1, k, random_offset(), StrobeMinPs);
    run(30);
  end
  pop_entry();
  run(5);
  strobe_from(0, done_cycle + 2);
  run(30);
  drain();

  // saturation at 255, beyond what the host can re-pair
  host_tracking = 0;
  fill(16);
  for (int i = 0; i < 300; i++) begin
    strobe_from(0, done_cycle + 2);
    if (i % 60 == 0) strobe_from(1, done_cycle + 2);
    run(4);
  end
  run(30);
  pop_entry();
  run(5);
  strobe_from(1, done_cycle + 2);
  run(30);
  drain();

  // the same with the inputs swapped
  fill(16);
  for (int i = 0; i < 300; i++) begin
    strobe_from(1, done_cycle + 2);
    if (i % 60 == 0) strobe_from(0, done_cycle + 2);
    run(4);
  end
  run(30);
  pop_entry();
  run(5);
  strobe_from(0, done_cycle + 2);
  run(30);
  drain();
endtask

// a pop in the cycles around the write of an edge, with the fifo full and partly full
task automatic case_pop();
  req_enable = 2'b11;
  host_tracking = 1;
  fill(1);
  drain();
  for (int j = -3; j <= 2; j++) begin
    longint k;
    fill(16 - model.fifo.size());
    k = done_cycle + 4;
    strobe(j & 1, k, random_offset(), StrobeMinPs);
    wait_cycle(k + 1 + model.fifo_latency + j);
    req_pop = 1;
    run(30);
  end
  drain();
  fill(5);
  for (int j = -1; j <= 1; j++) begin
    longint k = done_cycle + 4;
    strobe(j & 1, k, random_offset(), StrobeMinPs);
    wait_cycle(k + 1 + model.fifo_latency + j);
    req_pop = 1;
    run(30);
  end
  drain();
endtask

// pulses at the short periods, run from boundary to boundary
task automatic case_pulse_short();
  longint unsigned sec = random_second();
  req_enable = 2'b11;
  auto_pop = 1;
  traffic_gap = '{400, 400};
  host_tracking = 1;
  set_period(1);
  set_before(sec, 1, 997, 900);
  repeat (5) begin
    wait_crossing(30);
    req_shadow = random_shadow();
  end
  set_period(2);
  set_before(sec + 5, 2, 499, 900);
  repeat (2) begin
    wait_crossing(30);
    req_shadow = random_shadow();
  end
  foreach (LegalPeriods[i])
    if (i >= 2 && i < 6) begin
      int unsigned p = LegalPeriods[i];
      longint k = 1000 / p;
      set_period(p);
      set_before(sec + 10 + i, p, k - 1, 700);
      wait_crossing(30);
      req_shadow = random_shadow();
      set_before(sec + 11 + i, p, 0, 700);
      wait_crossing(30);
      set_before(sec + 11 + i, p, 1, 700);
      wait_crossing(30);
    end
  traffic_gap = '{0, 0};
  drain();
  expect_pulses(19, "short periods");
endtask

// every legal period, each at the start, the end and inside the second
task automatic case_pulse_long();
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  traffic_gap = '{60, 60};
  foreach (LegalPeriods[i]) begin
    int unsigned p = LegalPeriods[i];
    longint k = 1000 / p;
    longint points[$] = '{0, 1, k / 2, k - 1, $urandom_range(0, k - 1)};
    set_period(p);
    foreach (points[j]) begin
      req_shadow = random_shadow();
      set_before(random_second(), p, points[j], $urandom_range(300, 3000));
      wait_crossing(30);
    end
  end
  traffic_gap = '{0, 0};
  drain();
  expect_pulses(80, "all periods");
endtask

// first cycle at which the clock, counting on unchanged, is within the guard of boundary b
function automatic longint guard_cycle(ptp_wide_t b);
  ptp_wide_t a = btm_ptp_model::addend_units(model.addend_reg);
  ptp_wide_t z = model.z;
  longint m = model.c;
  while (z + PtpGuardUnits < b) begin
    z += a;
    m++;
  end
  return m;
endfunction

task automatic case_period();
  longint c;
  longint unsigned sec = random_second();
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  traffic_gap = '{200, 200};

  // 1 ms to 4 ms about 1 us before a 4 ms boundary
  set_period(1);
  set_before(sec, 1, 8, 2000);
  run(400);
  set_period(4);
  wait_crossing(30);

  // a change in the cycle the clock enters the guard skips the boundary, one cycle earlier marks it
  set_period(1);
  set_before(sec, 1, 12, 1000);
  c = guard_cycle(ptp_wide_t'(sec * 1000 + 12) * btm_ptp_model::period_units(1));
  wait_cycle(c);
  req_period = 4;
  run(300);
  set_period(1);
  set_before(sec, 1, 16, 1000);
  c = guard_cycle(ptp_wide_t'(sec * 1000 + 16) * btm_ptp_model::period_units(1));
  wait_cycle(c - 1);
  req_period = 4;
  run(300);

  // a period that does not divide 1,000 ms marks nothing, and the way back realigns
  set_period(3);
  set_clock(sec + 1, 1_000_000_000 - 800);
  run(500);
  set_clock(sec + 2, 999_000_000 - 900);
  run(100);
  set_period(1);
  wait_crossing(30);

  // a change at a boundary of both periods, as an apply at its pulse: 4 ms to 1 ms
  set_period(4);
  set_before(sec + 3, 4, 10, 900);
  c = crossing_cycle();
  wait_cycle(c + 20);
  req_period = 1;
  run(5);
  wait_crossing(30);

  // the shadow period changes nothing but grid_ok and grid_label
  req_shadow = 2;
  set_before(sec + 4, 1, 7, 900);
  wait_crossing(30);
  req_shadow = 8;
  set_before(sec + 4, 1, 9, 900);
  wait_crossing(30);
  traffic_gap = '{0, 0};
  drain();
  expect_pulses(7, "period changes");
endtask

// resets in mid-traffic, strobes running through them
task automatic case_reset();
  longint c;
  req_enable = 2'b11;
  auto_pop = 1;
  allow_unmatched = 1;
  traffic_gap = '{4, 4};
  latch_gap = 6;

  // a reset between a crossing and its pulse, with a step and an addend pending
  set_period(1);
  set_before(random_second(), 1, 3, 1500);
  c = crossing_cycle();
  adjust_at(c - 12, 0, -30);
  adjust_at(c - 8, 1, 32'h7140_0000);
  adjust_at(c + 1, 2, 1);
  wait_cycle(c + 2);
  apply_reset(3);

  // the first boundary after reset is 1 ms on the period in force
  traffic_gap = '{300, 300};
  wait_crossing(30);

  // a strobe held high through the release is an edge of the first cycles
  traffic_gap = '{0, 0};
  run(20);
  strobe(0, done_cycle + 3, random_offset(), 30 * ClockPs);
  run(4);
  apply_reset(4);
  run(30);

  // a full fifo with lost counts, emptied by a reset
  auto_pop = 0;
  fill(16);
  fill(4);
  traffic_gap = '{3, 3};
  run(7);
  apply_reset(2);
  run(200);
  traffic_gap = '{0, 0};
  latch_gap   = 0;
  drain();
endtask

// random mix around boundaries: periods, guard distances, adjustments at any lead, sets and reads
typedef struct {
  longint cycle;
  int kind;
  longint value;
} action_t;

function automatic longint random_step(int unsigned p);
  longint period_ns = longint'(p) * 1_000_000;
  case ($urandom_range(
      0, 5
  ))
    0: return longint'($urandom_range(0, 2_000_000_000)) - 1_000_000_000;
    1: return longint'($urandom_range(0, 200)) - 100;
    2: return period_ns / 2 - longint'($urandom_range(0, 1));
    3: return -period_ns / 2 - longint'($urandom_range(0, 1));
    4: return period_ns * (longint'($urandom_range(0, 2 * (1000 / p))) - longint'(1000 / p));
    default: return ($urandom_range(0, 1) ? 1_000_000_000 : -1_000_000_000);
  endcase
endfunction

function automatic longint random_addend();
  case ($urandom_range(
      0, 3
  ))
    0: return 32'h7150_0000;
    1: return 32'h70b0_0000;
    default: return 32'h70b0_0000 + $urandom_range(0, 32'h00a0_0000);
  endcase
endfunction

task automatic case_random();
  int iterations = 250;
  void'($value$plusargs("iterations=%d", iterations));
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  traffic_gap = '{40, 40};

  // dense: edges faster than the host pops, pops in any cycle, so writes meet pops and the fifo overflows
  if ($test$plusargs("dense")) begin
    traffic_gap   = '{2, 2};
    pop_unsettled = 1;
  end
  for (int it = 0; it < iterations; it++) begin
    int unsigned p = ($urandom_range(
        0, 15
    ) < 15) ? LegalPeriods[$urandom_range(
        0, 15
    )] : (($urandom_range(
        0, 1
    ) == 1) ? 3 : 7);
    longint c;
    longint gap = ($urandom_range(0, 9) == 0) ? $urandom_range(95, 105) : $urandom_range(110, 2500);
    action_t actions[$];
    if (period_ms !== 10'(p)) set_period(p);
    req_shadow = random_shadow();
    if (btm_ptp_model::period_divides(p)) begin
      set_before(random_second(), p, $urandom_range(0, 1000 / p - 1), gap);
    end else begin
      set_clock(random_second(), 1_000_000_000 - gap);
      run(gap / 2 + 20);
      continue;
    end
    c = crossing_cycle();
    if (c < 0 || c - done_cycle > 3000) begin
      run(100);
      continue;
    end

    // adjustments, a read and sometimes a set, from 40 cycles before the crossing to 3 after
    repeat ($urandom_range(
        0, 4
    )) begin
      int kind = $urandom_range(0, 2);
      longint value = (kind == 0) ? random_step(
          p
      ) : (kind == 1) ? random_addend() : $urandom_range(
          0, 1
      );
      actions.push_back('{c - longint'($urandom_range(0, 43)) + 3, kind, value});
    end
    actions.push_back('{c + longint'($urandom_range(0, 8)) - 4, 3, 0});
    if ($urandom_range(0, 7) == 0)
      actions.push_back('{c + longint'($urandom_range(0, 4)) - 2, 4, 0});

    // a period change up to the crossing cycle, or once its pulse is out as an apply would make it
    if ($urandom_range(0, 7) == 0)
      actions.push_back(
          '{c + longint'($urandom_range(0, 3)) - 3 + (($urandom_range(0, 1) == 1) ? 14 : 0), 5,
          LegalPeriods[$urandom_range(0, 15)]});
    actions.sort(a) with (a.cycle);
    foreach (actions[i]) begin
      if (actions[i].cycle <= done_cycle) continue;
      wait_cycle(actions[i].cycle);
      if (verbose)
        $display(
            "cycle %0d: action %0d value %0d, crossing %0d, period %0d",
            actions[i].cycle,
            actions[i].kind,
            actions[i].value,
            c,
            p
        );
      case (actions[i].kind)
        3: req_latch = 1;
        4: begin
          req_set = 1;
          req_set_sec = 48'(random_second());
          req_set_ns = 30'($urandom_range(0, 999_999_999));
        end
        5: req_period = int'(actions[i].value);
        default: adjust(actions[i].kind, actions[i].value);
      endcase
    end
    wait_cycle(c + 30);
  end
  traffic_gap = '{0, 0};
  drain();
endtask

// the shadow period written at every cycle from 2 before to 12 after a crossing
task automatic case_shadow();
  longint c;
  req_enable = 2'b11;
  auto_pop = 1;
  host_tracking = 1;
  set_period(5);
  for (int offset = -2; offset <= 12; offset++) begin
    req_shadow = 10;
    set_before(random_second(), 5, 2 * $urandom_range(0, 99), 700);
    c = crossing_cycle();
    strobes_around(c, 1);
    wait_cycle(c + offset);
    req_shadow = (offset % 2 == 0) ? 3 : 20;
    wait_cycle(c + 30);
  end
  drain();
  expect_pulses(15, "shadow period changes");
endtask
