`ifndef BTM_PTP_NET_MODEL_SVH
`define BTM_PTP_NET_MODEL_SVH

// master, network and host of an ieee 1588 slave (two-step, delay request-response). times are real ns
// after a base second of the master, which keeps them within the precision of a double

// xorshift64* with a gaussian by box-muller, the same numbers on every host
class btm_ptp_random;
  longint unsigned state;
  bit spare_valid;
  real spare;

  function new(input longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 1;
    spare_valid = 0;
    repeat (4) void'(next());
  endfunction

  function longint unsigned next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // uniform in (0, 1)
  function real uniform();
    return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function real gauss();
    real radius;
    real angle;
    if (spare_valid) begin
      spare_valid = 0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 6.283185307179586 * uniform();
    spare = radius * $sin(angle);
    spare_valid = 1;
    return radius * $cos(angle);
  endfunction
endclass

// local oscillator: the simulation clock runs at its nominal period, and local cycle u (edge of cycle u)
// lies at a true time with a relative frequency offset that changes linearly in true time
class btm_ptp_oscillator;
  localparam real CycleNs = 2.44140625;
  real offset;
  real drift;
  real start_ns;

  function new(input real offset, input real drift, input real start_ns);
    this.offset = offset;
    this.drift = drift;
    this.start_ns = start_ns;
  endfunction

  // u x CycleNs = (1 + offset) tau + drift tau^2 / 2, with tau the true time since cycle 0
  function real true_ns(input real u);
    real s;
    real b;
    s = u * CycleNs;
    b = 1.0 + offset;
    return start_ns + 2.0 * s / (b + $sqrt(b * b + 2.0 * drift * 1e-9 * s));
  endfunction

  function real cycle_of(input real t);
    real tau;
    tau = t - start_ns;
    return (tau * (1.0 + offset) + drift * 1e-9 * tau * tau / 2.0) / CycleNs;
  endfunction

  function real offset_at(input real t);
    return offset + drift * 1e-9 * (t - start_ns);
  endfunction
endclass

typedef enum int {
  PtpFrameSync,
  PtpFrameDelayReq
} ptp_frame_kind_e;

// one event frame as the slave's phy marks it: a received sync (input 0) or a sent delay request
// (input 1), with the master's time of the other end (t1 from the follow-up, t4 from the response)
class btm_ptp_frame;
  ptp_frame_kind_e kind;
  int unsigned serial;
  bit event_index;
  real strobe_ns;
  real master_ns;
endclass

// master clock on true time, symmetric path with gaussian delay variation, 16 syncs a second
class btm_ptp_network;
  real delay_ns;
  real jitter_ns;
  real sync_interval_ns;
  real request_gap_ns;
  real request_spread_ns;
  int unsigned next_sync;
  btm_ptp_random random;

  function new(input longint unsigned seed, input real delay_ns, input real jitter_ns);
    random = new(seed);
    this.delay_ns = delay_ns;
    this.jitter_ns = jitter_ns;
    sync_interval_ns = 62.5e6;
    request_gap_ns = 20e3;
    request_spread_ns = 40e3;
    next_sync = 0;
  endfunction

  function real path_ns();
    return delay_ns + jitter_ns * random.gauss();
  endfunction

  // first sync sent at or after master time t
  function void start_at(input real t);
    next_sync = int'($ceil(t / sync_interval_ns));
  endfunction

  // the next exchange: the sync as the slave receives it, and the delay request the host sends for it
  function void exchange(output btm_ptp_frame sync, output btm_ptp_frame request);
    real sent_ns;
    sent_ns = real'(next_sync) * sync_interval_ns;
    sync = new();
    sync.kind = PtpFrameSync;
    sync.serial = next_sync;
    sync.event_index = 0;
    sync.master_ns = sent_ns;
    sync.strobe_ns = sent_ns + path_ns();
    request = new();
    request.kind = PtpFrameDelayReq;
    request.serial = next_sync;
    request.event_index = 1;
    request.strobe_ns = sync.strobe_ns + request_gap_ns + request_spread_ns * random.uniform();
    request.master_ns = $floor(request.strobe_ns + path_ns() + 0.5);
    next_sync++;
  endfunction
endclass

typedef struct {
  int unsigned serial;
  real offset_ns;
  real delay_ns;
  real time_ns;
} ptp_exchange_t;

typedef enum int {
  PtpHostFirst,
  PtpHostSecond,
  PtpHostTrack
} ptp_host_state_e;

// host software: pairs capture entries with its frames, and steers the clock once a pulse with a pi
// servo. the writes go through the three tasks, which a bench maps to its strobes or register writes
class btm_ptp_host;
  localparam real NominalUnits = 10_485_760_000.0;

  // settings
  longint base_sec;
  real kp;
  real ki;
  real step_threshold_ns;
  real sync_bound_ns;
  int unsigned sync_count;

  // pairing
  btm_ptp_frame frames[2][$];
  real t1[int unsigned];
  real t2[int unsigned];
  real t3[int unsigned];
  real t4[int unsigned];
  int unsigned scale_of[int unsigned];
  int unsigned scale;
  ptp_exchange_t done[$];

  // servo
  ptp_host_state_e state;
  real first_offset;
  real first_time;
  int unsigned first_addend_serial;
  int unsigned addend_serial;
  real frequency;
  real integral;
  real correction;
  real pending_correction;
  real running_correction;
  real measured_correction;
  real delay_mean;
  int unsigned good;
  bit synchronized;

  // figures
  real last_offset;
  int unsigned exchanges;
  int unsigned dropped;
  int unsigned steps;
  int unsigned addend_writes;
  int unsigned pairings;

  function new(input longint base_sec);
    this.base_sec = base_sec;
    kp = 0.7;
    ki = 0.25;
    step_threshold_ns = 20e3;
    sync_bound_ns = 250.0;
    sync_count = 4;
    scale = 0;
    state = PtpHostFirst;
    addend_serial = 0;
    frequency = 0.0;
    integral = 0.0;
    correction = 0.0;
    pending_correction = 0.0;
    running_correction = 0.0;
    measured_correction = 0.0;
    delay_mean = 0.0;
    good = 0;
    synchronized = 0;
    last_offset = 0.0;
    exchanges = 0;
    dropped = 0;
    steps = 0;
    addend_writes = 0;
    pairings = 0;
  endfunction

  virtual task write_addend(input bit [31:0] addend);
  endtask

  virtual task write_step(input int step_ns);
  endtask

  virtual task write_sync(input bit synchronized);
  endtask

  // the phy marked a frame
  function void marked(input btm_ptp_frame frame);
    frames[frame.event_index].push_back(frame);
  endfunction

  function real stamp_ns(input bit [47:0] sec, input bit [29:0] ns, input bit [15:0] frac);
    return real'(longint'(sec) - base_sec) * 1e9 + real'(ns) + real'(frac) / 65536.0;
  endfunction

  // one capture entry in fifo order: skip the frames lost before it, then take the next frame of its input
  function btm_ptp_frame capture(input bit event_index, input bit [7:0] lost0, input bit [7:0] lost1,
                                 input bit [47:0] sec, input bit [29:0] ns, input bit [15:0] frac);
    btm_ptp_frame frame;
    int unsigned s;
    repeat (lost0) if (frames[0].size() > 0) void'(frames[0].pop_front());
    repeat (lost1) if (frames[1].size() > 0) void'(frames[1].pop_front());
    if (frames[event_index].size() == 0) return null;
    frame = frames[event_index].pop_front();
    s = frame.serial;
    pairings++;
    if (frame.kind == PtpFrameSync) begin
      t1[s] = frame.master_ns;
      t2[s] = stamp_ns(sec, ns, frac);
    end else begin
      t3[s] = stamp_ns(sec, ns, frac);
      t4[s] = frame.master_ns;
    end
    // t2 and t3 taken on the same time scale, or the exchange is dropped
    if (!scale_of.exists(s)) scale_of[s] = scale;
    else if (scale_of[s] != scale) scale_of[s] = ~0;
    if (t1.exists(s) && t3.exists(s)) begin
      ptp_exchange_t x;
      x.serial = s;
      x.offset_ns = ((t2[s] - t1[s]) - (t4[s] - t3[s])) / 2.0;
      x.delay_ns = ((t2[s] - t1[s]) + (t4[s] - t3[s])) / 2.0;
      x.time_ns = t2[s];
      if (scale_of[s] == scale) done.push_back(x);
      else dropped++;
      t1.delete(s);
      t2.delete(s);
      t3.delete(s);
      t4.delete(s);
      scale_of.delete(s);
    end
    return frame;
  endfunction

  task set_addend(input real ppb);
    real units;
    units = 1895825408.0 - $floor(ppb * 1e-9 * NominalUnits + 0.5);
    if (units < 1890582528.0) units = 1890582528.0;
    if (units > 1901068288.0) units = 1901068288.0;
    correction = ppb;
    pending_correction = ppb;
    addend_serial++;
    addend_writes++;
    write_addend(32'(longint'(units)));
  endtask

  task step_by(input real offset_ns);
    real limited;
    limited = offset_ns;
    if (limited > 1e9) limited = 1e9;
    if (limited < -1e9) limited = -1e9;
    steps++;
    write_step(-int'(longint'($floor(limited + 0.5))));
    if (synchronized) write_sync(0);
    synchronized = 0;
    good = 0;
  endtask

  // PULSE: the boundary at boundary_ns (host time scale, ns after the base second) has passed, and
  // applied_step tells whether it applied a step (PTP_APPLIED with a step pending)
  task pulse(input real boundary_ns, input real period_ns, input bit applied_step);
    real offset;
    real mean_time;
    real delay;
    real ahead;
    real slope;
    real predicted;
    int unsigned n;
    // corrections of the interval that ended and of the one that began at this boundary
    measured_correction = running_correction;
    running_correction = pending_correction;
    if (applied_step) begin
      scale++;
      dropped += done.size();
      done.delete();
      return;
    end
    n = done.size();
    if (n == 0) return;
    offset = 0.0;
    mean_time = 0.0;
    delay = 0.0;
    foreach (done[i]) begin
      offset += done[i].offset_ns;
      mean_time += done[i].time_ns;
      delay += done[i].delay_ns;
    end
    offset /= real'(n);
    mean_time /= real'(n);
    delay /= real'(n);
    done.delete();
    exchanges += n;
    delay_mean = (delay_mean == 0.0) ? delay : delay_mean + (delay - delay_mean) / 8.0;
    last_offset = offset;

    // the correction written now takes effect at the next boundary
    ahead = boundary_ns + period_ns - mean_time;
    case (state)
      PtpHostFirst: begin
        first_offset = offset;
        first_time = mean_time;
        first_addend_serial = addend_serial;
        state = PtpHostSecond;
      end
      PtpHostSecond: begin
        if (first_addend_serial != addend_serial || mean_time == first_time) begin
          first_offset = offset;
          first_time = mean_time;
          first_addend_serial = addend_serial;
        end else begin
          slope = (offset - first_offset) / (mean_time - first_time);
          frequency = measured_correction + slope * 1e9;
          integral = 0.0;
          set_addend(frequency);
          offset += slope * ahead;
          if (offset > step_threshold_ns || offset < -step_threshold_ns) step_by(offset);
          state = PtpHostTrack;
        end
      end
      default: begin
        if (offset > step_threshold_ns || offset < -step_threshold_ns) begin
          integral = 0.0;
          step_by(offset);
          state = PtpHostFirst;
        end else begin
          // the offset when this write takes effect, from the host's own frequency estimate
          predicted = offset + (frequency + integral - measured_correction) *
              (boundary_ns - mean_time) * 1e-9 + (frequency + integral - running_correction) *
              period_ns * 1e-9;
          integral += ki * predicted;
          set_addend(frequency + kp * predicted + integral);
          if (offset <= sync_bound_ns && offset >= -sync_bound_ns) begin
            if (good < sync_count) good++;
          end else good = 0;
          if (!synchronized && good >= sync_count) begin
            synchronized = 1;
            write_sync(1);
          end else if (synchronized && good == 0) begin
            synchronized = 0;
            write_sync(0);
          end
        end
      end
    endcase
  endtask
endclass

`endif
