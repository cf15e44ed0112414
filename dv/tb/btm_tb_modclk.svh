// modulator clock monitor, woken by every change of either clock or rst_n, so a missing edge shows
// within half a period. cycles count from the first cycle out of reset, phase 0 of the time base.

localparam longint ClockHigh = 200;
localparam longint ClockPeriod = 400;
localparam longint ClockSwitchCycles = 409_600;
localparam int unsigned ClockResetOffset = 200;
localparam longint ClockApplySlack = 16;
localparam int unsigned ClockErrorsShown = 8;

// an applied offset and the switch points at which the local stages can take it
typedef struct {
  int unsigned offset;
  longint earliest;
  longint latest;
} clock_change_t;

typedef struct {
  int unsigned old_offset;
  int unsigned new_offset;
  longint low_cycles;
} clock_seen_t;

bit clock_reset_seen = 0;
bit clock_live = 0;
bit clock_rst_last = 1'b1;
bit clock_a_last;
bit clock_b_last;
longint clock_origin = 0;
longint clock_a_next;
bit clock_b_high;
longint clock_b_rise;
longint clock_b_sampled;
longint clock_b_first = -1;
int unsigned clock_offset;
bit clock_local_run;
clock_change_t clock_pending[$];
longint clock_candidates[$];
int clock_commits[$];
bit clock_armed = 0;
bit clock_armed_run;
int unsigned clock_armed_offset;
int unsigned clock_errors = 0;
int unsigned clock_rises_a = 0;
int unsigned clock_rises_b = 0;
int unsigned clock_resets_high = 0;
clock_seen_t clock_changes[$];

function automatic void clock_fail(input string text);
  if (clock_errors < ClockErrorsShown) fail(text);
  else errors++;
  clock_errors++;
endfunction

function automatic longint clock_now();
  return longint'(cycle_now()) - clock_origin;
endfunction

// first cycle from n on whose phase is the offset
function automatic longint clock_first_at(input longint n, input int unsigned offset);
  return n + (longint'(offset) - n % ClockPeriod + ClockPeriod) % ClockPeriod;
endfunction

// clock a is low for 400 cycles after reset and then high in phases 0 to 199
function automatic bit clock_a_level(input longint n);
  return n >= ClockPeriod && n % ClockPeriod < ClockHigh;
endfunction

function automatic longint clock_a_edge_after(input longint n);
  if (n < ClockPeriod) return ClockPeriod;
  return n - n % ClockPeriod + (n % ClockPeriod < ClockHigh ? ClockHigh : ClockPeriod);
endfunction

// a negative high end is unbounded
function automatic bit clock_switch_between(input longint low, input longint high);
  longint first;
  first = low <= 0 ? 0 : ((low + ClockSwitchCycles - 1) / ClockSwitchCycles) * ClockSwitchCycles;
  return high < 0 || first <= high;
endfunction

// b samples its offset in cycle t, its last high cycle. the local stages take pending changes only at
// switch points, so every split into taken and not yet taken that the switch points allow gives a
// candidate rise.
function automatic void clock_sample(input longint t, input longint fall);
  clock_candidates.delete();
  clock_commits.delete();
  for (int j = 0; j <= clock_pending.size(); j++) begin
    bit feasible;
    int unsigned offset;
    feasible = 1;
    offset   = clock_offset;
    foreach (clock_pending[i]) begin
      longint low, high;
      low  = clock_pending[i].earliest;
      high = clock_pending[i].latest;
      if (i < j) begin
        if (low < clock_b_sampled) low = clock_b_sampled;
        if (high < 0 || high > t - 1) high = t - 1;
        offset = clock_pending[i].offset;
      end else if (low < t) low = t;
      if (!clock_switch_between(low, high)) feasible = 0;
    end
    if (feasible) begin
      clock_candidates.push_back(clock_first_at(fall + ClockHigh, offset));
      clock_commits.push_back(j);
    end
  end
  if (clock_candidates.size() == 0) begin
    clock_fail($sformatf("no pending offset change of mod_clk_b_o fits the switch points at cycle %0d",
                         t));
    for (int j = 0; j <= clock_pending.size(); j++) begin
      clock_candidates.push_back(
          clock_first_at(fall + ClockHigh, j == 0 ? clock_offset : clock_pending[j-1].offset));
      clock_commits.push_back(j);
    end
  end
  clock_b_sampled = t;
endfunction

function automatic void clock_release();
  clock_origin = longint'(cycle_now());
  clock_live = 1;
  clock_a_next = ClockPeriod;
  clock_b_high = 0;
  clock_b_sampled = 0;
  clock_b_first = -1;
  clock_offset = ClockResetOffset;
  clock_local_run = 0;
  clock_pending.delete();

  // the first cycle out of reset does not count as low, so the first rise is in cycle 201 or later
  clock_candidates.delete();
  clock_commits.delete();
  clock_candidates.push_back(clock_first_at(ClockHigh + 1, ClockResetOffset));
  clock_commits.push_back(0);
  if (mod_clk_a !== 1'b0 || mod_clk_b !== 1'b0)
    clock_fail("modulator clocks not low in the first cycle after reset");
  clock_a_last = mod_clk_a;
  clock_b_last = mod_clk_b;
endfunction

function automatic void clock_a_change(input bit level, input longint n);
  if (n != clock_a_next || level != clock_a_level(n))
    clock_fail($sformatf(
               "mod_clk_a_o %s in cycle %0d after reset (phase %0d), the next edge is due in cycle %0d",
               level ? "rises" : "falls",
               n,
               n % ClockPeriod,
               clock_a_next
               ));
  if (level) clock_rises_a++;
  clock_a_next = clock_a_edge_after(n);
endfunction

function automatic void clock_b_change(input bit level, input longint n);
  int found;
  if (!level) begin
    if (n != clock_b_rise + ClockHigh)
      clock_fail($sformatf(
                 "mod_clk_b_o falls in cycle %0d after reset, %0d cycles after its rise",
                 n,
                 n - clock_b_rise
                 ));
    clock_b_high = 0;
    clock_sample(n - 1, n);
    return;
  end
  found = -1;
  foreach (clock_candidates[k]) if (clock_candidates[k] == n) found = k;
  if (found >= 0) begin
    clock_seen_t seen;
    int unsigned commits;
    commits = clock_commits[found];
    seen.old_offset = clock_offset;
    seen.low_cycles = n - clock_b_rise - ClockHigh;
    if (commits > 0) clock_offset = clock_pending[commits-1].offset;
    repeat (commits) void'(clock_pending.pop_front());
    seen.new_offset = clock_offset;
    if (seen.new_offset != seen.old_offset) clock_changes.push_back(seen);
  end else if (clock_candidates.size() != 0) begin
    string due;
    due = "";
    foreach (clock_candidates[k]) due = {due, $sformatf(" %0d", clock_candidates[k])};
    clock_fail($sformatf(
               "mod_clk_b_o rises in cycle %0d after reset (phase %0d), due in cycle%s",
               n,
               n % ClockPeriod,
               due
               ));
  end
  clock_candidates.delete();
  if (clock_b_first < 0) clock_b_first = n;
  clock_b_high = 1;
  clock_b_rise = n;
  clock_rises_b++;
endfunction

// an edge due before cycle n that has not come. while running, an edge is reported missing only a
// period late, so that a late edge is reported by its change with the cycle it came in.
function automatic void clock_overdue(input longint n, input longint slack);
  longint last;
  if (!clock_live) return;
  if (clock_a_next < n - slack) begin
    clock_fail($sformatf("mod_clk_a_o has no edge in cycle %0d after reset", clock_a_next));
    clock_a_next = clock_a_edge_after(n - 1);
  end
  if (clock_b_high && clock_b_rise + ClockHigh < n - slack) begin
    clock_fail($sformatf("mod_clk_b_o does not fall in cycle %0d after reset",
                         clock_b_rise + ClockHigh));
    clock_b_high = 0;
    clock_candidates.delete();
  end
  if (!clock_b_high && clock_candidates.size() != 0) begin
    last = clock_candidates[0];
    foreach (clock_candidates[k]) if (clock_candidates[k] > last) last = clock_candidates[k];
    if (last < n - slack) begin
      clock_fail($sformatf("mod_clk_b_o does not rise by cycle %0d after reset", last));
      clock_candidates.delete();
    end
  end
endfunction

// an apply reaches the local stages at a switch point after it: the first one when they are
// stopped, otherwise one that the resampler picks, but before the next apply, which a transition
// would refuse
function automatic void clock_applied();
  clock_change_t change;
  longint at;
  if (!clock_live || !clock_armed) return;
  clock_armed = 0;
  at = longint'(apply_cycle) - clock_origin;
  foreach (clock_pending[i])
  if (clock_pending[i].latest < 0 || clock_pending[i].latest > at) clock_pending[i].latest = at;
  change.offset = clock_armed_offset;
  change.earliest = at - ClockApplySlack;
  change.latest = clock_local_run ? -1 :
      ((at + ClockApplySlack + ClockSwitchCycles - 1) / ClockSwitchCycles) * ClockSwitchCycles;
  clock_pending.push_back(change);
  clock_local_run = clock_armed_run;
endfunction

task automatic watch_modulator_clocks();
  fork
    forever begin
      @(apply_event);
      clock_applied();
    end
  join_none
  clock_a_last = mod_clk_a;
  clock_b_last = mod_clk_b;
  forever begin
    longint n;
    @(mod_clk_a or mod_clk_b or rst_n);

    // reset drops both clocks at once
    if (!rst_n && clock_rst_last) begin
      clock_rst_last = 0;
      if (clock_live && clock_a_last && clock_b_last) clock_resets_high++;
      clock_reset_seen = 1;
      clock_live = 0;
      clock_armed = 0;
      #(PeriodNs * 0.1);
      if (mod_clk_a !== 1'b0 || mod_clk_b !== 1'b0)
        clock_fail("modulator clocks not low 0.1 cycles after rst_n fell");
      clock_a_last = mod_clk_a;
      clock_b_last = mod_clk_b;
      continue;
    end
    if (rst_n && !clock_rst_last) begin
      clock_rst_last = 1;
      if (clock_reset_seen) begin
        repeat (2) @(posedge clk);
        clock_release();
      end
      continue;
    end
    if (!clock_reset_seen) continue;

    if (!clock_live) begin
      if (mod_clk_a === 1'b1 || mod_clk_b === 1'b1) clock_fail("a modulator clock rises in reset");
      clock_a_last = mod_clk_a;
      clock_b_last = mod_clk_b;
      continue;
    end
    n = clock_now();
    if (mod_clk_a !== clock_a_last) begin
      clock_a_last = mod_clk_a;
      clock_a_change(clock_a_last, n);
    end
    if (mod_clk_b !== clock_b_last) begin
      clock_b_last = mod_clk_b;
      clock_b_change(clock_b_last, n);
    end
    clock_overdue(n, ClockPeriod);
  end
endtask

function automatic void clock_report();
  if (clock_reset_seen && rst_n) clock_overdue(clock_now(), 0);
  $display(
      "modulator clocks: %0d rises of A and %0d of B checked, B first in cycle %0d after the last reset, %0d offset changes, %0d errors",
      clock_rises_a, clock_rises_b, clock_b_first, clock_changes.size(), clock_errors);
endfunction
