Time base front end
===================

``btm_timebase`` keeps the block's sense of local time. It contains a 64-bit cycle counter, the
modulator phase and period counters that the modulator interface uses for its clocks and capture points,
and the timepulse front end. The front end timestamps each rising edge of ``timepulse_i`` in cycles,
judges it against the predicted instant of the next pulse, stands in a predicted pulse when the real one
is missing, and labels every pulse it emits. The servo takes every emitted pulse, runs the third-order
loop of the Grid time specification and pushes one interval context per pulse. The grid token generator
is not built yet.

The unit is split into six modules:

=======================  ===================================================================
Module                   Contents
=======================  ===================================================================
``btm_timebase``         nominal period multiply, pulse labels, output registers
``btm_cycle_counter``    64-bit cycle counter, modulator phase and period counters
``btm_pulse_frontend``   timepulse synchronizer, rising edge detect, timestamp
``btm_pulse_tracker``    prediction, acceptance window, stand-ins, holdover and return
``btm_servo``            per-pulse loop, slew and step, lock, interval contexts, readouts
``btm_servo_alu``        limb-serial adder and shift-add multiplier of the servo
=======================  ===================================================================

Ports
-----

=======================  ===  =======  ===================================================================
Port                     Dir  Width    Description
=======================  ===  =======  ===================================================================
``clk``                  in   1        409.6 MHz clock
``rst_ni``               in   1        synchronized reset, active low
``timepulse_i``          in   1        GPS timepulse, asynchronous, the rising edge marks the pulse
``cfg_i``                in   cfg_t    active configuration, only ``pulse_period_ms`` is used
``window_i``             in   32       acceptance half-width W in cycles
``miss_limit_i``         in   8        consecutive missed pulses before holdover
``next_label_valid_i``   in   1        strobe, the host wrote NEXT_LABEL
``next_label_i``         in   32       value written to NEXT_LABEL
``cycle_o``              out  64       free-running cycle counter
``mod_phase_o``          out  9        modulator phase, 0 to 399
``mod_period_o``         out  32       modulator period counter, wraps at 2^32
``pulse_valid_o``        out  1        strobe, one per accepted or predicted pulse
``pulse_o``              out  pulse_t  label, timestamp and predicted flag of the last pulse
``glitch_o``             out  1        strobe, a rising edge was rejected
``missed_o``             out  1        strobe, a predicted pulse stood in for a missing one
``holdover_o``           out  1        level, the front end is in holdover
``tracking_o``           out  1        level, the front end is tracking
``holdover_enter_o``     out  1        strobe, holdover was entered
``epoch_i``              in   1        high in the cycle after the ``pulse_valid_o`` at which an apply
                                       took effect
``servo_cfg_i``          in   servo_   servo registers (gains, settle, step, slew and bias settings)
                              cfg_t
``ctx_valid_o``          out  1        strobe, one interval context per pulse, no ready
``ctx_o``                out  interval context of the last pulse, held between strobes
                              _ctx_t
``servo_status_o``       out  servo_   mode, lock, slewing and the four readouts
                              status_t
``lock_lost_o``          out  1        strobe with ``ctx_valid_o``, lock fell
``step_o``               out  1        strobe with ``ctx_valid_o``, the grid stepped
=======================  ===  =======  ===================================================================

``pulse_o`` changes only with ``pulse_valid_o`` and holds the last pulse in between. Its ``period`` and
``phase`` are the values of ``mod_period_o`` and ``mod_phase_o`` in the cycle that begins at the slot
edge, captured together with the timestamp. A stand-in carries the period of its predecessor plus
1,024 x ``pulse_period_ms`` and the same phase. The parameter
``CycleStart`` (64 bits, default 0) sets the counter value at reset. It exists for the unit test of the
half wrap and must stay 0 in the product.

Counters
--------

After reset ``cycle_o`` is ``CycleStart``, and it steps by one on every clock edge. In the cycle that
follows the n-th edge after reset release it is ``CycleStart + n`` (modulo 2^64). The counter is held as
two 32-bit halves. A flag registered one cycle ahead marks that the low half is all ones, and the high half
increments on the same edge at which the low half wraps to zero. Both halves are therefore always
consistent, and each stage holds one 32-bit increment.

``mod_phase_o`` counts 0 to 399 and wraps to 0, and ``mod_period_o`` increments on the edge at which the
phase wraps. Both are 0 at reset, so in the cycle after the n-th edge the phase is n mod 400 and the period
is floor(n / 400) mod 2^32. With ``CycleStart`` at 0, the phase is ``cycle_o`` mod 400.

Timestamp
---------

``timepulse_i`` passes ``btm_sync`` (two flops). A rising edge is a sampling edge E of ``clk`` at which
the first synchronizer flop takes ``timepulse_i`` high, where it took it low at the edge before E.

The timestamp of the pulse is the value that ``cycle_o`` takes at edge E, which is the value it holds
throughout the cycle that begins at E. The synchronizer output rises at E + 1, and the front end stores
the counter value of one cycle earlier, so no subtraction is needed and the synchronizer latency is
removed exactly. Each sampling edge is called a slot. Edges are named below by the value that
``cycle_o`` takes at them, so the slot of a pulse is its timestamp.

The synchronizer and the edge-detect flop reset to 1. A timepulse that is high when reset ends, or that is
first sampled high at the first edge after reset release, is therefore not a rising edge. The earliest
rising edge that can be seen is sampled at the second edge after release. Two rising edges are always at
least two slots apart.

Pulse tracking
--------------

The tracker works once per slot, in slot order, and keeps its state in cycles relative to the anchor,
which is the timestamp of the last emitted pulse. In the definitions below t is the slot, the nominal
period is P = max(pulse_period_ms, 1) x 409,600 cycles, and W is ``window_i``. The multiply is
(16 + 8 + 1) x 2^14, done as two registered additions and a shift. Bounds are taken relative to the
anchor:

   low = max(P - W, 0)

   high = min(P + W, 2^32 - 2)

and the elapsed time is e = t - anchor. The front end has three states.

**Acquisition.** After reset there is no prediction. The first rising edge is accepted, becomes the
anchor, and the state changes to tracking.

**Tracking.** The predicted instant is anchor + P. A rising edge is accepted when low <= e <= high and t
lies after the end of the window in which the previous pulse was accepted. That end is the previous
anchor plus its high bound, recorded at acceptance. It matters only when W is at least P / 3, because
below that the next window opens only after the current one has closed. An accepted edge becomes the
anchor. Any other rising edge is a glitch. It strobes ``glitch_o`` and changes nothing else. With W below
P / 3, a glitch 100 us after a true pulse therefore always falls before the next window opens.

**Stand-in.** When e > high in a slot without an accepted edge, the predicted pulse stands in for the
missing one. It is emitted with timestamp anchor + P and predicted set, that instant becomes the anchor,
and ``missed_o`` strobes with it. If the next slot holds a rising edge, the stand-in waits one slot, so
that edge is judged first against the old prediction. This keeps two ``pulse_valid_o`` strobes out of
adjacent cycles. In tracking, a rising edge in the slot of a stand-in is always a glitch.

**Holdover.** A count of consecutive stand-ins (saturating at 255) is cleared by every accepted edge. The
stand-in that brings the count to max(``miss_limit_i``, 1) enters holdover and strobes
``holdover_enter_o`` together with ``missed_o``. A limit of 0 behaves as 1. In holdover, stand-ins
continue every P by the same rule.

**Return.** In holdover the acceptance window does not apply and a rising edge at any phase is a
candidate. When a candidate is held and the next rising edge lies at c with low <= c <= high, where c is
the time since the candidate, that edge confirms it. The confirming edge is emitted as an accepted pulse,
becomes the anchor, and the state returns to tracking. A stand-in that was waiting for that slot is
dropped. Any other rising edge replaces the candidate, and a candidate is dropped once c > high. Edges in
holdover never strobe ``glitch_o``. Because a later edge replaces the candidate, a glitch just before the
returning pulses delays the return by one pulse.

The acquisition state is entered only by reset. A change of ``cfg_i.run`` does not restart acquisition,
because the epoch that starts the data path is itself a tracked pulse.

Labels
------

Every emitted pulse carries a 32-bit label. If a NEXT_LABEL write (``next_label_valid_i``) was sampled
since the previous pulse, or at the edge that raises ``pulse_valid_o`` for this pulse, the label is the
last value written. Otherwise it is the previous label plus one, modulo 2^32. The previous label is
0xFFFF_FFFF after reset, so the first pulse without a write is labelled 0. The registers compare the
label with the apply label to make the epoch.

Latency
-------

Slot t is decided in the cycle that begins at edge t + 2. The decision register is loaded at edge t + 3
and the output registers at edge t + 4. Every strobe and level change of one decision appears in the same
cycle.

==============================================  ============================================================
Event                                           Cycle of the strobe (value of ``cycle_o`` in that cycle)
==============================================  ============================================================
accepted pulse, timestamp t                     t + 4
glitch at slot t                                t + 4
stand-in due at slot s = anchor + high + 1      s + 4, or s + 5 when it waits for a rising edge at s + 1
holdover entry                                  with the stand-in that causes it
``tracking_o``, ``holdover_o`` change           with the pulse or stand-in that causes it
==============================================  ============================================================

From the synchronized edge (the rise of the ``btm_sync`` output at E + 1) to ``pulse_valid_o`` the latency
is exactly 3 cycles, and from the sampling edge E it is 4 cycles.

The settings are registered before use. A slot t uses the ``window_i`` value sampled at edge t and the
``miss_limit_i`` value sampled at edge t + 2. A new ``pulse_period_ms`` is in full effect for slots whose
edge comes three or more edges after it was first sampled. The registers change it just after a pulse,
and the next decision that uses it comes at least P - W cycles later.

Range of the window
-------------------

W is meant to lie below P / 3, where windows of successive pulses never overlap. Values up to 2^31 - 1
follow the same rules. The clamp of the high bound to 2^32 - 2 (a 32-bit elapsed counter that saturates
at 2^32 - 1) only keeps larger values from stalling the stand-ins. Above 2^31 the timing of a stand-in
that waits one slot is not specified.

Implementation
--------------

The tracker holds e as a 32-bit counter aligned to the decision stage. It is set to 1 after an accepted
edge, reduced by P - 1 at a stand-in, and otherwise incremented. The reduced value is formed one cycle
ahead from the previous count, which is exact because a stand-in always follows at least P plain
increments. The window end is held as a count of elapsed cycles in the same way. The bounds low and high
are computed two stages ahead of the decision, and the decision stage holds only 32-bit magnitude
compares and multiplexers. The timestamp of an emitted pulse is selected after the decision register,
and the 64-bit anchor is loaded from it one cycle later. The predicted timestamp, anchor + P, follows in
two more stages (low half with carry, then high half) and is ready long before a stand-in needs it.

The tracker emits a per-slot pulse event (valid, timestamp, predicted) and keeps its state (tracking,
holdover) on separate outputs. The label stage and output registers sit after it in ``btm_timebase``.
The servo will take the pulse event stream, push the interval contexts and generate the grid tokens
after the label stage, and supply the prediction spacing to the tracker's ``period_i`` port in place of
the nominal multiply.

Servo
-----

``btm_servo`` implements the Servo and Interval context sections of the Grid time specification, which
define every value bit-exactly. It takes ``pulse_valid_o``, ``pulse_o`` and ``holdover_enter_o`` of the
output registers, so it sees each pulse in the same cycle as the registers.

Sequencing
^^^^^^^^^^

A pulse strobe loads a one-entry inbox. ``cfg_i`` and ``epoch_i`` are taken into the inbox in the next
cycle, after an apply at this pulse has taken effect, and the servo registers ``servo_cfg_i`` are
sampled when the servo starts the event, two cycles after the strobe. The inbox exists because in
holdover a stand-in and the confirming return can arrive a few cycles apart. Two later events cannot
follow, because the next stand-in is at least P - W away.

The event runs as a fixed sequence of steps on one datapath (``btm_servo_alu``). Every value is held in
96-bit operands, and each addition is done in three 32-bit limbs, one a cycle, with a registered carry.
A multiply adds one shifted multiplicand per multiplier bit with the same adder (9 bits for the phase
fraction, 16 for a gain mantissa, 14 for the base tick count). Shifts, limits and sign handling are
multiplexers in front of the adder. The steps for an accepted pulse in track are the slot position
t, the error e and its magnitude, the three gain products and the updates of theta, v and a, the bias
filter and its limit, the interval-mean tick length, the slew magnitude and the lock decision, which
pushes the context. The prediction for the next event (theta_p and O_next from P and R of the context
just pushed) and the frequency readout follow the push, so the next event starts from ready values.

=================  ========  ==================================================================
Mode               Entered   Action on the next event
=================  ========  ==================================================================
idle               reset     an accepted pulse sets theta = t and the nominal tick, goes to acquire
acquire            idle      acquisition gains, settle count, track after the settle count
track              acquire   tracking gains, bias filter, acquire when abs(b) > BIAS_LIMIT
holdover           stand-in  free run, an accepted pulse is the return (slew or step), then track
=================  ========  ==================================================================

Where the specification leaves the order open, the servo reads it as follows: the bias filter runs
only when the mode before the pulse was track, the settle count switches to track when it reaches
max(SETTLE_COUNT, 1) or more, and a stand-in in idle (which the front end never emits) starts
acquisition like a pulse.

Latency
^^^^^^^

The context of an accepted pulse in track is pushed 304 cycles after ``pulse_valid_o`` (measured),
against the specification's bound of 2,000. The prediction for the next event is ready about 140 cycles
later. Events closer than about 450 cycles wait in the inbox, and a second event pushes its context
within 800 cycles of its own strobe.

The status readouts change with the context (``phase_error`` only for an accepted pulse after the first,
``freq_error`` a few cycles later). ``mode``, ``locked`` and ``slewing`` in ``servo_status_o`` change in the
cycle of ``ctx_valid_o``.

Design rules
^^^^^^^^^^^^

**Return after a long holdover.** After a long holdover the returning pulses can lie far outside any
window around the free-running prediction. The front end therefore sends a pulse of any phase to
confirmation by spacing, as described under Pulse tracking. Once it is confirmed, the servo compares the
confirmed phase error with the step threshold and either slews at the bounded rate or takes a flagged
step.

**Drift onset and tracking bias.** A third-order loop follows a constant jerk j with an error of
j / gamma, where gamma is the per-pulse drift gain (w0^3 in the standard form). The servo bench drives a
linear onset of the 0.01 ppm/s drift over 24 h. Lock is cleared, and the loop goes back to the
acquisition gains, when the bias filter (first order, weight 2^-10 per pulse) exceeds the bias limit,
1.5 ns by default, about 4.5 times the filtered jitter.

**Slew limit.** Lock is reported and the slewing flag is cleared only when the remaining slew is within
the slew limit. The limit must fit in what the 20 ns budget leaves after the fixed bounds (3.75 ns) and
3.5 sigma of loop noise (15.4 ns), which is 0.85 ns. It defaults to 0.8 ns and must not be set above it.

**Gains at 1 s pulses.** The tracking defaults place w0 at 0.05 rad per pulse with alpha = 1.8 w0,
beta = 1.5 w0^2 and gamma = w0^3. The standard form at 0.055 rad per pulse measured 4.5 ns rms of loop
noise against the 4.4 ns budget. At 0.05 the 24 h onset leaves 0.93 ns. The acquisition defaults use
w0 = 0.15 in the standard form with a settle limit of 60 ns and a settle count of 32. Wider acquisition
(0.25 with 16 pulses) handed a drift estimate to the tracking loop whose transient tripped the bias
rule several times an hour.

===================  ===============================  ==============================================
Setting              Default                          Rule
===================  ===============================  ==============================================
tracking gains       w0 = 0.05 (1.8, 1.5, 1)          loop noise at most 4.4 ns rms at 1 s pulses
acquisition gains    w0 = 0.15 (2, 2, 1)              lock in tens to about 150 pulses at 1 s
settle limit, count  60 ns, 32                        four times the jitter, so lock is reached
slew limit           0.8 ns                           at most 0.8 ns
tracking bias limit  1.5 ns                           filtered phase error, weight 2^-10 per pulse
drift onset          24 h (bench stimulus)            at least 17 h at the tracking gains
===================  ===============================  ==============================================

**Holdover at a positive offset.** The tracker spaces its stand-ins by the nominal period. After about
5 s of holdover at +50 ppm the true pulses lie more than W after the stand-ins, so the confirming pulse
arrives after the stand-in of its own second. The servo then sees one interval too many and steps back
by about one pulse period. This is an open problem: the tracker should space stand-ins by the servo's
estimate, and the servo bench does not yet run holdovers at positive offsets.

Verification
------------

The unit testbench ``tb_btm_timebase`` drives the timepulse at random sub-cycle offsets (1 ps
resolution, clock period 2.442 ns) and computes each expected timestamp from the time at which it drives
the edge. A slot model in absolute 64-bit time, written from this document, predicts every strobe, level,
timestamp, slot period and phase, and label cycle by cycle. Each test also checks its own scenario directly (which edges were
accepted or rejected, where the stand-ins fell, the labels). The bound checker ``btm_timebase_chk``
asserts that the counter steps by one, that the phase stays in range and the period steps on its wrap,
that every strobe lasts one cycle, that ``missed_o`` equals a predicted pulse, that the states are
exclusive and holdover starts only with ``holdover_enter_o``, that glitches occur only while tracking,
that an accepted pulse appears at timestamp + 4, that timestamps increase, that an accepted pulse lies in
the window of its predecessor, and that a stand-in lies exactly P after its predecessor. The servo sits
in these builds with its checker and all-zero registers.

All tests run with Verilator 5.052 with assertions on, at 1 ms pulses.

==================  ==============================================================================  ===========
Test                Scenario                                                                        Cycles
==================  ==============================================================================  ===========
timebase_timestamp  every ``pulse_period_ms`` value against the multiply, 16 pulses at random        6.2 M
                    offsets and spacing, timestamps against drive times
timebase_window     edges at low, low - 1, high, high + 1 and high + 2 (waiting stand-in),          4.4 M
                    W = 0, a second edge in a wide window
timebase_glitch     glitches 100 us after true pulses, 150 us before, one-sample glitches, a        3.3 M
                    glitch inside the window that wins, W = 380,000 (window end rejects)
timebase_missing    one and two missing pulses, stand-in timestamps and strobe cycles               3.7 M
timebase_holdover   entry after two misses, return 0.37 P away confirmed by spacing, limit 0,       6.4 M
                    confirmation in the slot of a waiting stand-in, glitch before the return
timebase_labels     written and incremented labels, a write on the strobe edge and one edge         3.3 M
                    after, two writes, a stand-in label, wrap of the label
timebase_reset      reset with a pulse in the pipeline and the timepulse high through release,      2.1 M
                    NEXT_LABEL in the first cycle, reset in holdover, edges at the first and
                    second edge after release
timebase_wrap       counter started 3,000 cycles below 2^32, stamp 2^32 - 1, stand-in across        1.2 M
                    the carry, stamp 2^32
==================  ==============================================================================  ===========

Every test passes. The bench simulates about 0.4 M cycles per second, so the longest test takes
about 15 s of processor time.

Servo testbench
^^^^^^^^^^^^^^^

``tb_btm_servo`` feeds ``btm_servo`` directly with pulse events at 1 s pulses and jumps simulated time
between pulses. A double-precision oscillator model (offset, drift from the start or a linear onset, a
drift that stops, a phase jump) and a GPS model with 15 ns rms Gaussian jitter give each pulse's instant,
which is quantized to the slot as the front end does. A pulse-level copy of the front-end rules makes
the stand-ins (anchor + P, holdover entry at the miss limit, return confirmed by spacing). Every context
and the status are compared bit-exactly with a reference of the Grid time arithmetic written in the
testbench on 128-bit integers, and ``btm_servo_chk`` checks the strobes, one context per event, the
2,000-cycle push bound and the mode transitions. For every locked interval the grid position of every
500th base tick is converted to GPS time with the true oscillator and compared with the true grid.

===================  ====================================================================  =========
Test                 Scenario                                                              Cycles
===================  ====================================================================  =========
servo_noise          -50, 0 and +50 ppm, 0.01 ppm/s from the start, 4 h each, seeds 11-13  30 M
servo_dropouts       -50 and 0 ppm, two missed pulses and a 30 s holdover each hour, 4 h   20 M
servo_return         holdover returns 9.9 us and 10.1 us off (slew and step, threshold     1.1 M
                     10 us), slew rate, lock only within the slew limit
servo_drift_stop     drift stops during a 600 s holdover, return stepped (R2, at servo     1.2 M
                     level, not through the front end)
servo_onset          linear drift onset over 24 h at +30 ppm, 100,000 pulses (R3)          70 M
===================  ====================================================================  =========

Results (``make test-servo_noise``, first 1 h and full 4 h runs), grid error in ns over every
locked interval, sigma about the mean, the mean containing the 1.2 ns quantization bias of the slot
and the 0.8 ns mean of the in-interval drift curvature:

==============  ============  =====  =====  ======  ======  ==================  =====================
Run             Lock (pulse)  Mean   Sigma  Peak    Budget  Peak from lock+300  Outcome
==============  ============  =====  =====  ======  ======  ==================  =====================
-50 ppm, 1 h    136           2.46   4.12   16.80   4.4/18.5  16.80             meets
0 ppm, 1 h      58            1.77   5.47   29.54   4.4/18.5  14.91             miss (lock transient)
+50 ppm, 1 h    138           1.93   4.78   22.30   4.4/18.5  17.56             miss
-50 ppm, 4 h    136           2.36   4.16   21.83   4.4/18.5  21.83             miss (peak)
0 ppm, 4 h      58            1.88   4.68   29.54   4.4/18.5  22.37             miss, left window
+50 ppm, 4 h    138           2.02   4.59   22.30   4.4/18.5  19.77             miss, left window
==============  ============  =====  =====  ======  ======  ==================  =====================

The contexts agree bit-exactly with the reference in every run, and the longest push took 304 cycles.
The loop noise is at or just over the 4.4 ns budget, and the peak misses the 18.5 ns share in most runs.
The 4 h runs at 0 and +50 ppm drift past 100 ppm, where pulses leave the 100 us window, so they also
contain lock losses that the specification's envelope does not cover, and ``servo_noise`` and
``servo_dropouts`` are listed as known failures. ``servo_dropouts`` also shows steps after its
holdovers, which are not yet explained. ``servo_return`` and ``servo_drift_stop`` pass. ``servo_onset``
(R3) had not finished when this table was written. The glitch case and R2 through ``btm_timebase`` with
the real front end at 1 kHz pulses are not built.


A trial synthesis of the unit alone (Yosys with the flow's speed script for ABC, ASAP7 RVT cells at the
slow corner, timed by OpenSTA with ideal clock and no wires) gives 4,943 cells, of which 991 are flops,
and a worst register-to-register arrival of 0.99 ns against the 2.441 ns period. The unit has not been
through ``make synth`` or placement.
