`ifndef BTM_PTP_MODEL_SVH
`define BTM_PTP_MODEL_SVH

// time in units of 2^-32 ns, kept unreduced so that comparisons across the 2^48 s wrap hold
typedef logic signed [127:0] ptp_wide_t;

localparam ptp_wide_t PtpNsUnits = ptp_wide_t'(1) <<< 32;
localparam ptp_wide_t PtpSecondUnits = ptp_wide_t'(1_000_000_000) <<< 32;
localparam ptp_wide_t PtpModulus = PtpSecondUnits <<< 48;
localparam ptp_wide_t PtpGuardUnits = ptp_wide_t'(100) <<< 32;
localparam int PtpModelFifoDepth = 16;

// inputs of one cycle; event_level is ptp_event_i as the edge that begins the cycle samples it
typedef struct {
  bit [1:0] event_level;
  bit [1:0] event_enable;
  bit [63:0] cycle;
  bit [31:0] mod_period;
  bit [8:0] mod_phase;
  int unsigned period_ms;
  int unsigned shadow_period_ms;
  bit set_valid;
  bit [47:0] set_sec;
  bit [29:0] set_ns;
  bit step_valid;
  bit [31:0] step;
  bit addend_valid;
  bit [31:0] addend;
  bit sync_valid;
  bit sync;
  bit latch;
  bit pop;
} ptp_model_in_t;

typedef struct {
  bit [47:0] sec;
  bit [29:0] ns;
  bit [31:0] frac;
} ptp_model_time_t;

typedef struct {
  longint cycle;
  bit [31:0] label;
  bit grid_ok;
  bit [31:0] grid_label;
  bit [63:0] timestamp;
  bit [31:0] period;
  bit [8:0] phase;
  bit [24:0] delta;
  bit [29:0] remainder;
  bit [31:0] addend;
  bit step;
  bit synchronized;
  bit applied;
} ptp_model_pulse_t;

typedef struct {
  bit event_index;
  bit lost;
  bit [7:0] lost0;
  bit [7:0] lost1;
  bit [47:0] sec;
  bit [29:0] ns;
  bit [15:0] frac;
} ptp_model_entry_t;

// an event as the edge detector sees it, with the clock values its stamp uses
typedef struct {
  longint seen;
  bit event_index;
  ptp_wide_t clock;
  ptp_wide_t addend;
  ptp_wide_t stamp;
  ptp_model_entry_t entry;
} ptp_model_event_t;

typedef struct {
  longint cycle;
  bit [31:0] value;
} ptp_model_strobe_t;

class btm_ptp_model;

  // clock
  longint c;
  ptp_wide_t z;
  ptp_wide_t z_prev;
  ptp_wide_t addend_used_prev;
  ptp_wide_t addend_used_prev2;
  bit [31:0] addend_reg;
  bit synchronized;

  // pending copies, one queue of strobes per kind (step, addend, synchronized)
  ptp_model_strobe_t pending[3][$];

  // generator
  bit target_valid;
  longint target_index;
  int unsigned target_period_ms;
  int unsigned period_prev;

  // synchronizers and edge detect
  bit [1:0] meta;
  bit [1:0] sync_prev;

  // capture fifo, advanced cycle by cycle once the write latency is known
  int fifo_latency;
  longint fifo_cycle;
  ptp_model_event_t detected[$];
  longint pops[$];
  ptp_model_entry_t fifo[$];
  int unsigned lost_count[2];
  int fifo_count_view;
  ptp_model_entry_t fifo_head_view;
  longint fifo_last_change;

  // results of the last cycle() call, collected by the bench
  bit [2:0] pending_bits;
  bit latched_valid;
  ptp_model_time_t latched;
  bit pulse_valid;
  ptp_model_pulse_t pulse;
  ptp_model_event_t events_new[$];
  longint written_cycles[$];
  ptp_model_entry_t written_entries[$];
  longint lost_cycles[2][$];

  function new();
    fifo_latency = -1;
    reset(1000);
  endfunction

  // arithmetic
  static function ptp_wide_t floor_div(ptp_wide_t a, ptp_wide_t b);
    ptp_wide_t quotient = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) quotient -= 1;
    return quotient;
  endfunction

  static function ptp_wide_t floor_mod(ptp_wide_t a, ptp_wide_t b);
    return a - floor_div(a, b) * b;
  endfunction

  static function ptp_model_time_t resolve(ptp_wide_t value);
    ptp_model_time_t result;
    ptp_wide_t reduced = floor_mod(value, PtpModulus);
    ptp_wide_t in_second = reduced % PtpSecondUnits;
    result.sec  = 48'(reduced / PtpSecondUnits);
    result.ns   = 30'(in_second >>> 32);
    result.frac = in_second[31:0];
    return result;
  endfunction

  static function ptp_wide_t addend_units(bit [31:0] addend);
    return (ptp_wide_t'(2) <<< 32) + ptp_wide_t'({96'h0, addend});
  endfunction

  static function bit period_divides(int unsigned period_ms);
    return period_ms != 0 && period_ms <= 1000 && (1000 % period_ms) == 0;
  endfunction

  static function ptp_wide_t period_units(int unsigned period_ms);
    return ptp_wide_t'(period_ms) * ptp_wide_t'(1_000_000) * PtpNsUnits;
  endfunction

  // boundary of index I = S x K + n lies at I x P_ns in units of 2^-32 ns
  function ptp_wide_t target_units();
    return ptp_wide_t'(target_index) * period_units(target_period_ms);
  endfunction

  function void aim_after(ptp_wide_t value, int unsigned period_ms);
    target_period_ms = period_ms;
    target_valid = period_divides(period_ms);
    if (target_valid)
      target_index = longint'(floor_div(value + PtpGuardUnits, period_units(period_ms))) + 1;
  endfunction

  function void reset(int unsigned period_ms);
    c = 0;
    z = 0;
    z_prev = 0;
    addend_reg = btm_ptp_pkg::PtpAddendNominal;
    addend_used_prev = addend_units(addend_reg);
    addend_used_prev2 = addend_used_prev;
    synchronized = 0;
    foreach (pending[k]) pending[k].delete();
    period_prev = period_ms;
    aim_after(0, period_ms);
    meta = 0;
    sync_prev = 0;
    fifo_cycle = 0;
    detected.delete();
    pops.delete();
    fifo.delete();
    lost_count = '{0, 0};
    fifo_count_view = 0;
    fifo_head_view = '{default: 0};
    fifo_last_change = 0;
    clear_results();
  endfunction

  function void clear_results();
    pending_bits  = 0;
    latched_valid = 0;
    pulse_valid   = 0;
    events_new.delete();
    written_cycles.delete();
    written_entries.delete();
    lost_cycles[0].delete();
    lost_cycles[1].delete();
  endfunction

  function ptp_model_time_t now();
    return resolve(z);
  endfunction

  // crossing cycle and clock value of the present target when nothing changes before it
  function longint cycles_to_crossing();
    ptp_wide_t gap = target_units() - z;
    if (!target_valid) return -1;
    if (gap <= 0) return 0;
    return longint'(floor_div(gap + addend_units(addend_reg) - 1, addend_units(addend_reg)));
  endfunction

  static function ptp_model_entry_t entry_of(bit event_index, ptp_wide_t stamp);
    ptp_model_entry_t entry = '{default: 0};
    ptp_model_time_t  resolved = resolve(stamp);
    entry.event_index = event_index;
    entry.sec = resolved.sec;
    entry.ns = resolved.ns;
    entry.frac = resolved.frac[31:16];
    return entry;
  endfunction

  // fifo stage of cycle x: pop at the end of the cycle first, then this cycle's writes in input order
  function void fifo_step(longint x, bit pop);
    fifo_count_view = fifo.size();
    fifo_head_view  = (fifo.size() > 0) ? fifo[0] : '{default: 0};
    if (pop && fifo.size() > 0) begin
      void'(fifo.pop_front());
      fifo_last_change = x;
    end
    while (detected.size() > 0 && detected[0].seen + fifo_latency <= x) begin
      ptp_model_event_t e = detected.pop_front();
      if (fifo.size() < PtpModelFifoDepth) begin
        ptp_model_entry_t entry = e.entry;
        entry.lost0 = 8'(lost_count[0]);
        entry.lost1 = 8'(lost_count[1]);
        entry.lost  = (lost_count[0] != 0) || (lost_count[1] != 0);
        lost_count  = '{0, 0};
        fifo.push_back(entry);
        written_cycles.push_back(x);
        written_entries.push_back(entry);
      end else begin
        if (lost_count[e.event_index] < 255) lost_count[e.event_index]++;
        lost_cycles[e.event_index].push_back(x);
      end
      fifo_last_change = x;
    end
  endfunction

  function void fifo_advance(longint upto);
    if (fifo_latency < 0) return;
    while (fifo_cycle <= upto) begin
      bit pop = 0;
      while (pops.size() > 0 && pops[0] < fifo_cycle) void'(pops.pop_front());
      if (pops.size() > 0 && pops[0] == fifo_cycle) begin
        pop = 1;
        void'(pops.pop_front());
      end
      fifo_step(fifo_cycle, pop);
      fifo_cycle++;
    end
  endfunction

  function void set_fifo_latency(int latency);
    fifo_latency = latency;
    fifo_advance(c - 1);
  endfunction

  function bit [31:0] latest_pending(int kind, longint crossing, output bit found);
    bit [31:0] value = 0;
    found = 0;
    while (pending[kind].size() > 0 && pending[kind][0].cycle <= crossing - 2) begin
      value = pending[kind][0].value;
      found = 1;
      void'(pending[kind].pop_front());
    end
    return value;
  endfunction

  // one cycle: outputs of cycle c from the state at its edge, then the state at edge c + 1
  function void cycle(ptp_model_in_t in);
    ptp_wide_t z_next;
    ptp_wide_t addend_now;
    ptp_wide_t step_units = 0;
    bit [1:0] sync_now;
    bit [1:0] rise;

    clear_results();
    foreach (pending_bits[k]) pending_bits[k] = pending[k].size() > 0;

    // time latch of the setup cycle
    if (in.latch) begin
      latched_valid = 1;
      latched = resolve(z_prev);
    end

    // synchronizers, then a rising edge of an enabled input; the input was high at edge c - 1
    sync_now = meta;
    meta = (c == 0) ? 2'b00 : in.event_level;
    rise = sync_now & ~sync_prev;
    sync_prev = sync_now;
    for (int i = 0; i < 2; i++) begin
      if (rise[i] && in.event_enable[i]) begin
        ptp_model_event_t e;
        e.seen = c;
        e.event_index = i[0];
        e.clock = z_prev;
        e.addend = addend_used_prev2;
        e.stamp = z_prev - (addend_used_prev2 >>> 1);
        e.entry = entry_of(i[0], e.stamp);
        detected.push_back(e);
        events_new.push_back(e);
      end
    end

    // fifo, once the write latency is known
    if (in.pop) pops.push_back(c);
    fifo_advance(c);

    // crossing, lost to a set or a period change in the same cycle
    addend_now = addend_units(addend_reg);
    z_next = z + addend_now;
    if (target_valid && z >= target_units() && !in.set_valid && in.period_ms == period_prev) begin
      bit found_step;
      bit found_addend;
      bit found_sync;
      bit [31:0] step_value = latest_pending(0, c, found_step);
      bit [31:0] addend_value = latest_pending(1, c, found_addend);
      bit [31:0] sync_value = latest_pending(2, c, found_sync);
      longint step_ns = found_step ? longint'(signed'(step_value)) : 0;
      longint period_ns = longint'(target_period_ms) * 1_000_000;
      longint periods = longint'(1000 / target_period_ms);
      longint q = longint'(floor_div(ptp_wide_t'(step_ns + period_ns / 2), ptp_wide_t'(period_ns)));
      longint p = step_ns - q * period_ns;
      longint n = longint'(floor_mod(ptp_wide_t'(target_index), ptp_wide_t'(periods)));
      ptp_wide_t overshoot = z - target_units();
      int unsigned shadow = in.shadow_period_ms;

      if (found_addend) addend_reg = addend_value;
      if (found_sync) synchronized = sync_value[0];
      addend_now = addend_units(addend_reg);
      step_units = ptp_wide_t'(step_ns) * PtpNsUnits;
      z_next = z + addend_now + step_units;

      pulse_valid = 1;
      pulse.cycle = c;
      pulse.label = 32'(target_index + q);
      pulse.grid_ok = period_divides(shadow) && ((n * target_period_ms) % shadow == 0) &&
          step_ns == 0;
      pulse.grid_label = pulse.grid_ok ? 32'(target_index * target_period_ms / shadow) : 32'd0;
      pulse.timestamp = in.cycle;
      pulse.period = in.mod_period;
      pulse.phase = in.mod_phase;
      pulse.delta = 25'((overshoot * ptp_wide_t'(btm_ptp_pkg::PtpStampRecip)) >>> 32);
      pulse.remainder = 30'(p);
      pulse.addend = addend_reg;
      pulse.step = step_ns != 0;
      pulse.synchronized = synchronized;
      pulse.applied = found_step || found_addend || found_sync;
      target_index = target_index + q + 1;
    end

    // set, then a change of the period in force
    if (in.set_valid) begin
      z_next = ptp_wide_t'(in.set_sec) * PtpSecondUnits + (ptp_wide_t'(in.set_ns) <<< 32);
      pending[0].delete();
      aim_after(z_next, in.period_ms);
    end else if (in.period_ms != period_prev) begin
      aim_after(z, in.period_ms);
    end
    period_prev = in.period_ms;

    // strobes of this cycle join the pending copies, a step strobed with a set is discarded
    if (in.step_valid && !in.set_valid) pending[0].push_back('{c, in.step});
    if (in.addend_valid) pending[1].push_back('{c, in.addend});
    if (in.sync_valid) pending[2].push_back('{c, {31'h0, in.sync}});

    addend_used_prev2 = addend_used_prev;
    addend_used_prev = addend_now;
    z_prev = z;
    z = z_next;
    c++;
  endfunction

endclass

`endif
