`include "btm_ptp_model.svh"

// ptp group of the register map
localparam bit [11:0] PtpTimeNsAddr = 12'h300;
localparam bit [11:0] PtpTimeSecLoAddr = 12'h304;
localparam bit [11:0] PtpTimeSecHiAddr = 12'h308;
localparam bit [11:0] PtpTimeFracAddr = 12'h30c;
localparam bit [11:0] PtpSetNsAddr = 12'h310;
localparam bit [11:0] PtpSetSecLoAddr = 12'h314;
localparam bit [11:0] PtpSetSecHiAddr = 12'h318;
localparam bit [11:0] PtpCommandAddr = 12'h31c;
localparam bit [11:0] PtpStepAddr = 12'h320;
localparam bit [11:0] PtpAddendAddr = 12'h324;
localparam bit [11:0] PtpSyncAddr = 12'h328;
localparam bit [11:0] PtpStatusAddr = 12'h32c;
localparam bit [11:0] PtpAddendActiveAddr = 12'h330;
localparam bit [11:0] PtpEventEnableAddr = 12'h334;
localparam bit [11:0] PtpCaptureInfoAddr = 12'h338;
localparam bit [11:0] PtpCaptureFracAddr = 12'h33c;
localparam bit [11:0] PtpCaptureNsAddr = 12'h340;
localparam bit [11:0] PtpCaptureSecLoAddr = 12'h344;
localparam bit [11:0] PtpCaptureSecHiAddr = 12'h348;
localparam bit [11:0] PtpLost0Addr = 12'h34c;
localparam bit [11:0] PtpLost1Addr = 12'h350;
localparam bit [11:0] TimeSourceAddr = 12'h354;

localparam int unsigned RefusedLateBit = 20;
localparam int unsigned RefusedPtpPeriodBit = 21;
localparam int unsigned RefusedPtpGridBit = 22;
localparam bit [31:0] RefusedMask = 32'h007f_0000;

// the generator strobes a pulse within 16 cycles of its crossing, and the registers take it one
// cycle after the time base
localparam longint PtpPulseBound = 18;
localparam int unsigned PtpStrobeCycles = 4;

// the ptp document leaves the capture write latency open and gives the present unit's value, which
// the unit bench measures; it decides which event a full fifo loses when a pop meets a write
localparam int PtpFifoLatency = 2;

// reference clock, stepped once per cycle from the bus as the register unit strobes it
btm_ptp_model ptp_ref;
bit ptp_live = 0;
longint ptp_origin = 0;
ptp_model_in_t ptp_in;
bit [1:0] ptp_level_next = '0;
bit [47:0] ptp_set_sec = '0;
bit [29:0] ptp_set_ns = '0;
bit ptp_source = 0;
int unsigned ptp_pulses_seen = 0;
ptp_model_time_t ptp_latched;

// every pulse the reference made, by label, with the line of the stepped clock after it
typedef struct {
  longint crossing;
  longint index;
  bit [31:0] label;
  ptp_wide_t base;
  ptp_wide_t addend;
  int unsigned period_ms;
  ptp_model_pulse_t pulse;
  bit source_ptp;
} ptp_crossing_t;
ptp_crossing_t ptp_crossings[$];
ptp_crossing_t ptp_by_label[bit [31:0]];

// capture entries the reference wrote, in fifo order, for the host to compare with its reads
ptp_model_entry_t ptp_entries_expected[$];
int unsigned ptp_entries_written = 0;
int unsigned ptp_lost_model[2] = '{0, 0};

// the armed apply as the pulse handler judges it
bit ptp_armed = 0;
bit [31:0] ptp_armed_label;
bit [31:0] ptp_armed_epoch;
bit ptp_armed_refused;
int unsigned ptp_armed_period;
int unsigned ptp_applies = 0;
int unsigned ptp_refusals = 0;
event ptp_pulse_event;
longint ptp_last_pulse_cycle = 0;
ptp_crossing_t ptp_last_crossing;

// slews of the context, from SLEW_RATE and SLEW_LIMIT as written
bit [31:0] ptp_slew_rate = DefaultSlewRate;
bit [SlewLimitW-1:0] ptp_slew_limit = DefaultSlewLimit;

function automatic longint ptp_counter(input longint tb_cycle);
  return tb_cycle - ptp_origin;
endfunction

function automatic ptp_model_in_t ptp_idle_in(input longint tb_cycle, input bit [1:0] level);
  ptp_model_in_t in;
  longint count;
  count = ptp_counter(tb_cycle);
  in = '{default: 0};
  in.event_level = level;
  in.event_enable = ptp_in.event_enable;
  in.cycle = 64'(count);
  in.mod_period = 32'(count >= 0 ? count / 400 : 0);
  in.mod_phase = 9'(count >= 0 ? count % 400 : 0);
  in.period_ms = ptp_in.period_ms;
  in.shadow_period_ms = ptp_in.shadow_period_ms;
  return in;
endfunction

// the reference starts in the first cycle out of reset with its register inputs at reset values
function automatic void ptp_restart(input longint first_cycle);
  if (ptp_ref == null) ptp_ref = new();
  ptp_ref.reset(1000);
  ptp_ref.set_fifo_latency(PtpFifoLatency);
  ptp_origin = first_cycle;
  ptp_in = '{default: 0};
  ptp_in.period_ms = 1000;
  ptp_in.shadow_period_ms = 1000;
  ptp_set_sec = '0;
  ptp_set_ns = '0;
  ptp_source = 0;
  ptp_armed = 0;
  ptp_crossings.delete();
  ptp_by_label.delete();
  ptp_entries_expected.delete();
  ptp_entries_written = 0;
  ptp_lost_model = '{0, 0};
  ptp_slew_rate = DefaultSlewRate;
  ptp_slew_limit = DefaultSlewLimit;
endfunction

// the reference follows every reset of a ptp test from the first cycle out of reset, which is
// the cycle of counter zero
task automatic ptp_follow_resets();
  forever begin
    @(posedge rst_n);
    @(posedge clk);
    @(posedge clk);
    ptp_restart(longint'(cycle_now()));
    ptp_in = ptp_idle_in(ptp_origin, ptp_event);
    ptp_live = 1;
  end
endtask

always @(negedge rst_n) ptp_live = 0;

// register strobes seen on the bus at the edge that ends the cycle: a write acts in the cycle
// after its access cycle, a pop in its last access cycle, a latch in the cycle after the setup
function automatic void ptp_bus_edge(output bit pop, output ptp_model_in_t next);
  bit done;
  next = '{default: 0};
  next.event_enable = ptp_in.event_enable;
  next.period_ms = ptp_in.period_ms;
  next.shadow_period_ms = ptp_in.shadow_period_ms;
  pop = 0;
  done = apb.psel && apb.penable && apb.pready;
  if (done && !apb.pwrite && apb.paddr == PtpCaptureSecHiAddr) pop = 1;
  if (apb.psel && !apb.penable && !apb.pwrite && apb.paddr == PtpTimeNsAddr) next.latch = 1;
  if (!done || !apb.pwrite || apb.pslverr || apb.pstrb != 4'hf) return;
  case (apb.paddr)
    PtpSetNsAddr: ptp_set_ns = apb.pwdata[29:0];
    PtpSetSecLoAddr: ptp_set_sec[31:0] = apb.pwdata;
    PtpSetSecHiAddr: ptp_set_sec[47:32] = apb.pwdata[15:0];
    PtpCommandAddr:
    if (apb.pwdata[0]) begin
      next.set_valid = 1;
      next.set_sec = ptp_set_sec;
      next.set_ns = ptp_set_ns;
    end
    PtpStepAddr: begin
      next.step_valid = 1;
      next.step = apb.pwdata;
    end
    PtpAddendAddr: begin
      next.addend_valid = 1;
      next.addend = apb.pwdata;
    end
    PtpSyncAddr: begin
      next.sync_valid = 1;
      next.sync = apb.pwdata[0];
    end
    PtpEventEnableAddr: next.event_enable = apb.pwdata[1:0];
    RegShPulsePeriod: next.shadow_period_ms = int'(apb.pwdata[9:0]);
    TimeSourceAddr: ptp_source = apb.pwdata[0];
    RegSlewRate: ptp_slew_rate = apb.pwdata;
    RegSlewLimit: ptp_slew_limit = apb.pwdata[SlewLimitW-1:0];
    default: ;
  endcase
endfunction

// access cycle of the last completed write to each address, for tests that place a write on a cycle
longint ptp_write_access[bit [11:0]];

always @(posedge clk)
  if (apb.psel && apb.penable && apb.pready && apb.pwrite)
    ptp_write_access[apb.paddr] = longint'(cycle_now()) - 1;

always @(posedge clk) begin
  bit pop;
  ptp_model_in_t next;
  longint now;
  now = longint'(cycle_now());
  if (ptp_live && rst_n && now > ptp_origin) begin
    ptp_bus_edge(pop, next);
    ptp_in.pop = pop;
    ptp_ref.cycle(ptp_in);
    ptp_after_cycle(now - 1);
    ptp_in = ptp_idle_in(now, ptp_event);
    ptp_in.event_enable = next.event_enable;
    ptp_in.shadow_period_ms = next.shadow_period_ms;
    ptp_in.set_valid = next.set_valid;
    ptp_in.set_sec = next.set_sec;
    ptp_in.set_ns = next.set_ns;
    ptp_in.step_valid = next.step_valid;
    ptp_in.step = next.step;
    ptp_in.addend_valid = next.addend_valid;
    ptp_in.addend = next.addend;
    ptp_in.sync_valid = next.sync_valid;
    ptp_in.sync = next.sync;
    ptp_in.latch = next.latch;
  end
end

// time base in ptp mode: one context per generator pulse, with the arithmetic of the ptp grid model
function automatic interval_ctx_t ptp_context(input ptp_model_pulse_t pulse, input bit [31:0] label,
                                              input btm_model_config setting, input bit epoch);
  interval_ctx_t ictx;
  logic [56:0] recip;
  wide_t position;
  recip = btm_ptp_grid_model::reciprocal(pulse.addend);
  position = wide_t'({64'h0, btm_ptp_grid_model::crossing(pulse.period, pulse.phase, pulse.delta)}) -
      btm_ptp_grid_model::remainder_frac($signed(pulse.remainder), recip);
  ictx = '0;
  ictx.position = position[63:0];
  ictx.tick_length = btm_ptp_grid_model::tick_length(recip);
  ictx.drift = '0;
  ictx.slew = '0;
  ictx.slew_rate = ptp_slew_rate;
  ictx.slew_limit = ptp_slew_limit;
  ictx.base_ticks = BaseTicksW'(16 * setting.period_ms);
  ictx.label = label;
  ictx.generation = setting.generation;
  ictx.run = setting.run;
  ictx.epoch = epoch;
  ictx.locked = pulse.synchronized;
  ictx.holdover = 1'b0;
  ictx.step = pulse.step;
  return ictx;
endfunction

// a pulse of the reference: the apply it meets, its context for the chain model, and its line
function automatic void ptp_take_pulse(input ptp_model_pulse_t pulse);
  ptp_crossing_t crossing;
  btm_model_config setting;
  interval_ctx_t ictx;
  bit epoch;
  bit [31:0] label;
  int difference;
  crossing.crossing = pulse.cycle + ptp_origin;
  crossing.index = ptp_ref.target_index - 1;
  crossing.label = pulse.label;
  crossing.addend = btm_ptp_model::addend_units(ptp_ref.addend_reg);
  crossing.base = ptp_ref.z - crossing.addend;
  crossing.period_ms = ptp_ref.target_period_ms;
  crossing.pulse = pulse;
  crossing.source_ptp = ptp_source;
  ptp_crossings.push_back(crossing);
  ptp_by_label[pulse.label] = crossing;
  ptp_last_crossing = crossing;
  ptp_pulses_seen++;
  if (!ptp_source) return;
  ptp_last_pulse_cycle = crossing.crossing;

  // the armed apply at this pulse: d = 0 applies or is refused, d > 0 is late
  epoch = 0;
  label = pulse.label;
  if (ptp_armed) begin
    difference = int'(pulse.label - ptp_armed_label);
    if (difference == 0 && !ptp_armed_refused) begin
      model.applied(ptp_armed_epoch, crossing.crossing + PtpPulseBound);
      apply_cycle = crossing.crossing + PtpPulseBound;
      label = ptp_armed_epoch;
      epoch = 1;

      // a period change labels the epoch interval in the new numbering, at the same instant
      if (label != pulse.label) begin
        ptp_crossing_t renamed;
        renamed = crossing;
        renamed.label = label;
        renamed.index = crossing.index * longint'(crossing.period_ms) / longint'(ptp_armed_period);
        renamed.period_ms = ptp_armed_period;
        ptp_by_label[label] = renamed;
      end
      ptp_in.period_ms = ptp_armed_period;
      ptp_armed = 0;
      ptp_applies++;
      $display("ptp: apply at label %0d, epoch label %0d, crossing cycle %0d", pulse.label, label,
               crossing.crossing);
    end else if (difference >= 0) begin
      ptp_armed = 0;
      ptp_refusals++;
      $display("ptp: apply armed for label %0d met label %0d, refused", ptp_armed_label, pulse.label);
    end
  end
  setting = model.timeline[model.timeline.size()-1];
  if (epoch) setting.epoch_taken = 1;
  ictx = ptp_context(pulse, label, setting, epoch);
  model.servo.contexts.push_back(ictx);
  model.context_setting.push_back(setting);
  model.context_period.push_back(longint'(pulse.period));
  model.context_phase.push_back(int'(pulse.phase));
  if (model.verbose)
    $display("ptp: context %0d label %0d position %016h tick %014h%s%s%s",
             model.servo.contexts.size() - 1, label, ictx.position, ictx.tick_length,
             epoch ? " epoch" : "", pulse.step ? " step" : "", pulse.synchronized ? " locked" : "");
  model.advance_grid();
  ->ptp_pulse_event;
endfunction

function automatic void ptp_after_cycle(input longint tb_cycle);
  if (ptp_ref.pulse_valid) ptp_take_pulse(ptp_ref.pulse);
  foreach (ptp_ref.written_entries[i]) begin
    ptp_entries_expected.push_back(ptp_ref.written_entries[i]);
    ptp_entries_written++;
  end
  for (int k = 0; k < 2; k++) ptp_lost_model[k] += ptp_ref.lost_cycles[k].size();
  if (ptp_ref.latched_valid) ptp_latched = ptp_ref.latched;
endfunction

// strobes of the phy: a queue of local instants per input, each driven for a few cycles and kept
// clear of the clock edges; the instant actually driven is what the capture must stamp
real ptp_strobe_local[2][$];
real ptp_strobe_driven[2][$];
int unsigned ptp_strobes_sent[2] = '{0, 0};
bit ptp_strobes_running = 0;

task automatic ptp_wait_local(input real local_s, output real driven_s);
  real target, phase;
  target = PeriodNs / 2.0 + local_s / CycleSeconds * PeriodNs;
  phase  = (target - PeriodNs / 2.0) / PeriodNs;
  phase  = phase - $floor(phase);
  if (phase < 0.05) target = target + (0.05 - phase) * PeriodNs;
  if (phase > 0.95) target = target + (1.05 - phase) * PeriodNs;
  if (target > $realtime) #(target - $realtime);
  driven_s = ($realtime - PeriodNs / 2.0) / PeriodNs * CycleSeconds;
endtask

task automatic ptp_drive_strobes(input int index);
  real driven;
  forever begin
    while (ptp_strobe_local[index].size() == 0) @(posedge clk);
    ptp_wait_local(ptp_strobe_local[index].pop_front(), driven);
    ptp_event[index] = 1'b1;
    ptp_strobe_driven[index].push_back(driven);
    ptp_strobes_sent[index]++;
    #(PtpStrobeCycles * PeriodNs);
    ptp_event[index] = 1'b0;
    #(PtpStrobeCycles * PeriodNs);
  end
endtask

// master, cable and host: the master's time is gps time plus ptp_master_offset seconds on top of
// ptp_master_second whole seconds, so doubles keep sub-femtosecond resolution
longint ptp_master_second = 64'd6_083_460_096;
real ptp_master_offset = 0.0;
real ptp_cable_s = 1.5e-6;
real ptp_variation_s = 15e-9;
real ptp_sync_interval_s = 0.5e-3;
real ptp_request_after_s = 0.1e-3;
btm_rng ptp_rng;

// frames of the exchanges, in the order the phy marks them: input 0 syncs with t1, input 1
// delay requests with t4, both in units of 2^-32 ns of the master
ptp_wide_t ptp_t1[$];
ptp_wide_t ptp_t4[$];
int unsigned ptp_frames_paired[2] = '{0, 0};

function automatic ptp_wide_t ptp_units_of_master(input real gps);
  real seconds, ns;
  longint whole;
  seconds = gps + ptp_master_offset;
  ns = seconds * 1e9;
  whole = longint'($floor(ns));
  return ptp_wide_t'(ptp_master_second) * PtpSecondUnits + (ptp_wide_t'(whole) <<< 32) +
      ptp_wide_t'(longint'((ns - real'(whole)) * 4294967296.0));
endfunction

function automatic real ptp_gps_of_units(input ptp_wide_t units);
  ptp_wide_t rest;
  rest = units - ptp_wide_t'(ptp_master_second) * PtpSecondUnits;
  return real'(longint'(rest >>> 32)) * 1e-9 + real'(longint'(rest & ptp_wide_t'(64'hffff_ffff))) *
      1e-9 / 4294967296.0 - ptp_master_offset;
endfunction

// one sync every interval and one delay request after it, each over the cable with its own
// variation
task automatic ptp_master();
  real send_gps, arrive_gps, request_local, request_gps;
  send_gps = $ceil(oscillator.gps_of_cycle(real'(cycle_now())) / ptp_sync_interval_s + 1.0) *
      ptp_sync_interval_s;
  forever begin
    arrive_gps = send_gps + ptp_cable_s + ptp_variation_s * ptp_rng.gauss();
    ptp_t1.push_back(ptp_units_of_master(send_gps));
    ptp_strobe_local[0].push_back(oscillator.local_of_gps(arrive_gps));
    request_local = oscillator.local_of_gps(arrive_gps + ptp_request_after_s);
    ptp_strobe_local[1].push_back(request_local);
    request_gps = oscillator.gps_of_local(request_local);
    ptp_t4.push_back(ptp_units_of_master(request_gps + ptp_cable_s + ptp_variation_s * ptp_rng.gauss()));
    send_gps += ptp_sync_interval_s;
    while (oscillator.gps_of_cycle(real'(cycle_now())) < send_gps - 0.2 * ptp_sync_interval_s)
      repeat (4096) @(posedge clk);
  end
endtask

// local cycle of an instant on the reference clock's line after a crossing
function automatic real ptp_cycle_of(input ptp_crossing_t crossing, input ptp_wide_t units);
  ptp_wide_t distance;
  distance = units - crossing.base;
  return real'(crossing.crossing) + real'(distance) / real'(crossing.addend);
endfunction

// instant of a tag on the ptp clock's grid and on the master's time, both as gps seconds
function automatic bit ptp_tag_instants(input btm_record record, output real grid_gps,
                                        output real master_gps);
  ptp_crossing_t crossing;
  ptp_wide_t units;
  if (!ptp_by_label.exists(record.label)) return 0;
  crossing = ptp_by_label[record.label];
  units = ptp_wide_t'(crossing.index) * btm_ptp_model::period_units(crossing.period_ms) +
      ptp_wide_t'(record.index) * (ptp_wide_t'(250_000 << record.rate) <<< 32);
  grid_gps = oscillator.gps_of_cycle(ptp_cycle_of(crossing, units));
  master_gps = ptp_gps_of_units(units);
  return 1;
endfunction

// records in ptp tests: scoreboard, watchdog, labels against the reference, timing on both scales
btm_timing_meter ptp_grid_meters[C];
btm_timing_meter ptp_master_meters[C];
bit ptp_timing = 0;
int unsigned ptp_record_errors = 0;
int unsigned ptp_step_records = 0;
int unsigned ptp_locked_records = 0;
int unsigned ptp_label_jumps = 0;

function automatic void ptp_fail(input string text);
  if (ptp_record_errors++ < 8) fail(text);
  else errors++;
endfunction

// labels jump by q at a step: the scoreboard follows the jump when the reference made it, at
// index 0 of the pulse that applied the step
function automatic void ptp_follow_jump(input btm_record record);
  ptp_crossing_t crossing;
  if (board.active == null || record.generation != board.active.generation) return;
  if (record.label == board.next_label || record.flags[FlagGap]) return;
  if (!ptp_by_label.exists(record.label)) return;
  crossing = ptp_by_label[record.label];
  if (!crossing.pulse.step || record.index != 0 || board.next_index != 0) return;
  board.next_label = record.label;
  ptp_label_jumps++;
endfunction

function automatic void ptp_record(input btm_record record);
  real grid_gps, master_gps;
  if (record.flags[FlagStep]) ptp_step_records++;
  if (record.flags[FlagLocked]) ptp_locked_records++;
  if (record.flags[FlagHoldover] || record.flags[FlagSlewing])
    ptp_fail($sformatf("%s: holdover or slewing in ptp mode", record.describe()));
  if (!ptp_tag_instants(record, grid_gps, master_gps)) begin
    ptp_fail($sformatf("%s: no boundary of the ptp clock has this label", record.describe()));
    return;
  end
  if (!ptp_timing) return;
  foreach (ptp_grid_meters[c]) begin
    if (ptp_grid_measurable(record))
      ptp_grid_meters[c].add(grid_gps, real'(record.sample[c]) / 8388608.0);
    else ptp_grid_meters[c].clear_block();
    if (ptp_grid_measurable(record) && record.flags[FlagLocked])
      ptp_master_meters[c].add(master_gps, real'(record.sample[c]) / 8388608.0);
    else ptp_master_meters[c].clear_block();
  end
endfunction

// grid meters take every settled record, master meters only the locked ones
function automatic bit ptp_grid_measurable(input btm_record record);
  return !(record.flags[FlagInvalid] || record.flags[FlagStep] || record.flags[FlagSettling]);
endfunction

class ptp_record_handler extends btm_record_handler;
  btm_scoreboard board;
  virtual function void take(input btm_record record);
    ptp_follow_jump(record);
    board.take(record);
    foreach (record.sample[c])
    if (c < C) begin
      last_label[c]   = record.label;
      last_index[c]   = record.index;
      seen_channel[c] = 1;
    end
    ptp_record(record);
  endfunction
endclass

ptp_record_handler ptp_handler;
