Time base front end
===================

``btm_timebase`` keeps the block's sense of local time. It contains a 64-bit cycle counter, the
modulator phase and period counters that the modulator interface uses for its clocks and capture points,
and the timepulse front end. The front end timestamps each rising edge of ``timepulse_i`` in cycles,
judges it against the predicted instant of the next pulse, stands in a predicted pulse when the real one
is missing, and labels every pulse it emits. The servo takes every emitted pulse, runs the third-order
loop of the Grid time specification and pushes one interval context per pulse. The grid token generator
(tokens.rst) pops the contexts.

The unit is split into these modules:

=======================  ===================================================================
Module                   Contents
=======================  ===================================================================
``btm_timebase``         nominal period multiply, pulse labels, output registers
``btm_cycle_counter``    64-bit cycle counter, modulator phase and period counters
``btm_pulse_frontend``   timepulse synchronizer, rising edge detect, timestamp
``btm_pulse_tracker``    prediction, acceptance window, stand-ins, holdover and return
``btm_servo``            per-pulse loop, slew and step, lock, interval contexts, readouts
``btm_servo_inbox``      event inbox and the working event of the servo
``btm_servo_sequencer``  step order, issue and completion of the servo's steps
``btm_servo_operands``   operand selection, mode gains and signs of each step
``btm_servo_alu``        limb-serial adder and shift-add multiplier of the servo
``btm_servo_divider``    restoring divider of the drift per tick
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
``pulse_valid_o``        out  1        strobe, one per accepted or predicted pulse, or per generator
                                       pulse that the servo takes in PTP mode
``pulse_o``              out  pulse_t  label, timestamp and predicted flag of the last pulse
``glitch_o``             out  1        strobe, a rising edge was rejected
``missed_o``             out  1        strobe, a predicted pulse stood in for a missing one
``holdover_o``           out  1        level, the front end is in holdover
``tracking_o``           out  1        level, the front end is tracking
``holdover_enter_o``     out  1        strobe, holdover was entered
``epoch_i``              in   1        high in the cycle after the ``pulse_valid_o`` at which an apply
                                       took effect
``servo_cfg_i``          in   struct   ``servo_cfg_t``: gains, settle, step, slew and bias settings
``ctx_valid_o``          out  1        strobe, one interval context per pulse, no ready
``ctx_o``                out  struct   ``interval_ctx_t`` of the last pulse, held between strobes
``servo_status_o``       out  struct   ``servo_status_t``: mode, lock, slewing and the four readouts
``lock_lost_o``          out  1        strobe with ``ctx_valid_o``, lock fell
``step_o``               out  1        strobe with ``ctx_valid_o``, the grid stepped
=======================  ===  =======  ===================================================================

``pulse_o`` changes only with ``pulse_valid_o``, or with a generator pulse that the servo drops in PTP
mode, and holds its value in between. It is read only at ``pulse_valid_o``. Its ``period`` and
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
which is the timestamp of the last emitted pulse. In the definitions below t is the slot, P is the pulse
spacing in cycles and W is ``window_i``. P is the servo's estimate of the pulse period (Pulse spacing in
the Grid time specification) while the servo tracks or holds over and its estimate was made for the
active pulse period. Otherwise P is the nominal period max(pulse_period_ms, 1) x 409,600 cycles, a
multiply by (16 + 8 + 1) x 2^14 done as two registered additions and a shift. Bounds are taken relative
to the anchor:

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
the time since the candidate, that edge confirms it. The confirming edge becomes the anchor and the state
returns to tracking. Any other rising edge replaces the candidate, and a candidate is dropped once
c > high. Edges in holdover never strobe ``glitch_o``. Because a later edge replaces the candidate, a
glitch just before the returning pulses delays the return by one pulse.

The confirming edge is reported in one of two ways:

- When its slot lies less than P / 2 after the timestamp of the last emitted event and that event was a
  stand-in, the stand-in already stood for the edge's pulse interval. The edge is a late return: it
  raises no ``pulse_valid_o`` and takes no label, and only the servo sees it, as a strobe with its
  timestamp, period and phase in the cycle in which an accepted pulse would have been emitted.
- Otherwise it is emitted as an accepted pulse, and a stand-in that was waiting for its slot is dropped.

Stand-ins are spaced by the servo's estimate, so the true pulses stay close to them through a holdover
at any offset within +/-50 ppm. A late return happens when the pulses come back more than W + 1 cycles
after their stand-ins, for example after a phase jump of the receiver or a frequency change during a
long holdover.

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
``miss_limit_i`` value sampled at edge t + 2. A new ``pulse_period_ms`` or a new spacing from the servo
is in full effect for slots whose edge comes three or more edges after it was first sampled. The
registers change the period just after a pulse, and the servo changes the spacing within 2,000 cycles
of its event, while the next decision that uses either comes at least P - W cycles later.

Range of the window
-------------------

W is meant to lie below P / 3, where windows of successive pulses never overlap. The registers refuse
WINDOW values of 2^17 (320 us) and above, which keeps W below P / 3 for every legal pulse period and an
oscillator error within 50 ppm. At the port, values up to 2^31 - 1 follow the same rules. The clamp of the high bound to 2^32 - 2 (a 32-bit elapsed counter that saturates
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

The tracker emits a per-slot pulse event (valid, timestamp, predicted) and a late-return strobe that
shares the event's timestamp, period and phase, and keeps its state (tracking, holdover) on separate
outputs. The late decision compares the elapsed count with P / 2, registered with the other bounds, and
uses the predicted flag of the last event. The label stage and output registers sit after it in
``btm_timebase``, which also selects the servo's spacing or the nominal multiply for the tracker's
``period_i``, ``periods_i`` and ``phases_i`` ports. The stand-in's period and phase are formed in two
stages, the sums first and then the carry of the phase into the period.

Servo
-----

``btm_servo`` implements the Servo and Interval context sections of the Grid time specification, which
define every value bit-exactly. It takes the pulse strobe, ``pulse_o`` and ``holdover_enter_o`` of the
output registers, so it sees each pulse in the same cycle as the registers (in PTP mode ``pulse_valid_o``
is that strobe gated by the servo's inbox, see `PTP mode`_). The late-return strobe and
its slot are registered in ``btm_timebase`` in the same way and reach only the servo.

Sequencing
^^^^^^^^^^

A pulse strobe loads a one-entry inbox. ``cfg_i`` and ``epoch_i`` are taken into the inbox in the next
cycle, after an apply at this pulse has taken effect, and the servo registers ``servo_cfg_i`` are
sampled when the servo starts the event, two cycles after the strobe. The inbox exists because in
holdover a stand-in and the confirming return, or a stand-in and a late return, can arrive a few cycles
apart. Two later events cannot follow, because the next stand-in is at least P - W away. A late return
enters the inbox like a pulse, with a flag.

The event runs as a fixed sequence of steps on one datapath (``btm_servo_alu``). Every value is held in
96-bit operands, and each addition is done in three 32-bit limbs, one a cycle, with a registered carry.
A multiply adds one shifted multiplicand per multiplier bit with the same adder (9 bits for the phase
fraction, 16 for a gain mantissa, 14 for the base tick count). Shifts, limits and sign handling are
multiplexers in front of the adder. The steps for an accepted pulse in track are the slot position
t (the phase product, then the subtraction of ``HalfCycleFrac`` across the period), the error e and its
magnitude, the three gain products and the updates of theta, v and a, the bias
filter and its limit, the drift per tick d, the interval-mean tick length, the slew magnitude and the
lock decision, which pushes the context. The prediction for the next event (theta_p and O_next from P and R of the context
just pushed) and the frequency readout follow the push, so the next event starts from ready values. In
track and holdover the pulse spacing comes last: the fraction of theta_p - theta times 400 gives the
phase in cycles, the integer part times 400 plus that phase gives the spacing, and the spacing outputs
change together when the sum is done. In idle and acquire the spacing is withdrawn at the push.

The drift per tick is the one step that does not use the adder. ``btm_servo_divider`` takes a and the
base ticks P_prev of the previous context and forms one quotient bit a cycle by restoring division
over 39 cycles. A negative a is divided as its complement, a x 2^16 - 1 in magnitude, and the quotient
is complemented again, which rounds towards minus infinity with no correction step. A quotient of 2^39
or more is seen before the first step, from the bits of the dividend above the 39 quotient bits, and
gives the limit of its sign. After a first pulse d is set to 0 without the divider. When the base
ticks of the context to be pushed differ from P_prev, one more multiply follows the division, d times
the new base ticks, and its product shifted right by 16 becomes a before the interval-mean tick length
is formed.

A late return in holdover takes the slot position, e = t - theta against the position of the stand-in's
interval, and its magnitude, then sets theta = t, clears b and the lock count and changes the mode to
track. The threshold step either slews or clears O and sets the step flag. The slew starts from O_next,
which the stand-in's event has already decayed to the end of its interval, and the result is written to
both O and O_next, so the next event takes it without a second decay. Only theta_p is formed again,
from the new theta with the tick length and base ticks of the stand-in's context, and the spacing is
left as it was. No context is pushed and the readouts do not change. The step flag is cleared only
when a context is pushed, so it rides on the next context and ``step_o`` strobes with it. A late return
outside holdover is ignored.

=================  ========  ==================================================================
Mode               Entered   Action on the next event
=================  ========  ==================================================================
idle               reset     an accepted pulse sets theta = t and the nominal tick, goes to acquire
acquire            idle      acquisition gains, settle count, track after the settle count
track              acquire   tracking gains, bias filter, lock count, acquire when abs(b) > BIAS_LIMIT
holdover           stand-in  free run, a pulse or late return is the return (slew or step), then track
=================  ========  ==================================================================

Where the specification leaves the order open, the servo reads it as follows: the bias filter runs
only when the mode before the pulse was track, the settle count switches to track when it reaches
max(SETTLE_COUNT, 1) or more, and a stand-in in idle (which the front end never emits) starts
acquisition like a pulse.

Latency
^^^^^^^

The context of an accepted pulse in track is pushed 350 cycles after ``pulse_valid_o`` (measured by
``make test-servo_return``),
against the specification's bound of 2,000. The division takes 41 of them, and a change of the pulse
period adds the rescale multiply, about 60 cycles. The prediction for the next event is ready about
140 cycles after the push and the spacing about 90 cycles after that. Events closer than about 590
cycles wait in the inbox, so a second event pushes its context later, still inside the 2,000-cycle bound that the checker
asserts.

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
linear onset of the 0.01 ppm/s drift over 24 h. Note that such an onset moves the offset by 432 ppm, so
inside the +/-50 ppm range it can only be followed for about 41,500 s (from -50 to +50 ppm). Lock is
cleared, and the loop goes back to the
acquisition gains, when the bias filter (first order, weight 2^-10 per pulse) exceeds the bias limit.
The limit defaults to 3.0 ns. It must lie above the onset error at the tracking gains (1.8 ns for 24 h),
with room for the filtered jitter around it, because a 24 h onset is a normal condition and not a fault.
In the onset run a limit of 2.0 ns cleared lock once and 2.5 ns never, so 3.0 ns leaves 1.2 ns above
the onset error, while a real bias of that size still takes only 3 ns of the 20 ns budget.

**Slew limit.** Lock is reported and the slewing flag is cleared only when the remaining slew is within
the slew limit. The limit must fit in what the 20 ns budget leaves after the fixed bounds (3.75 ns) and
3.5 sigma of loop noise (15.4 ns), which is 0.85 ns. It defaults to 0.8 ns and must not be set above it.

**Gains at 1 s pulses.** The tracking defaults place w0 at 0.040 rad per pulse with alpha = 1.8 w0,
beta = 1.5 w0^2 and gamma = w0^3, and the acquisition defaults use w0 = 0.1 in the standard form
(alpha = 2 w0, beta = 2 w0^2, gamma = w0^3) with a settle limit of 60 ns and a settle count of 32. The
choice was made on the 12 runs of ``servo_noise`` (3 seeds of the four drift profiles), with every
other setting at its default at the time (tracking bias limit 1.5 ns):

==========================  ===========  ==========  ================  =================  ===========
Tracking, acquisition       Loop noise   Lock        Peak from         Peak after lock    Bias trips
w0 (settle)                 (all runs)   (pulses)    lock + 300
==========================  ===========  ==========  ================  =================  ===========
0.05, 0.15 (60 ns, 32)      4.42 ns      57-141      18.9 ns           66 ns              1
0.045, 0.15 (60 ns, 32)     4.24 ns      57-141      18.0 ns           78 ns              1
0.04, 0.15 (60 ns, 32)      4.10 ns      57-141      16.8 ns           87 ns              3
0.045, 0.1 (60 ns, 32)      4.25 ns      76-227      18.0 ns           33 ns              0
0.05, 0.1 (60 ns, 32)       4.40 ns      76-227      18.9 ns           28 ns              0
0.045, 0.15 (60 ns, 96)     4.30 ns      121-205     18.0 ns           46 ns              3
0.045, 0.15 (40 ns, 64)     4.44 ns      92-680      18.0 ns           47 ns              3
==========================  ===========  ==========  ================  =================  ===========

Narrower tracking lowers the loop noise, and 0.045, the choice of that study, kept the 24 h onset error
at 1.28 ns (0.93 ns at 0.05). Narrower acquisition (0.1) stops the bias trips at the cost of a settle
time of up to about 230 pulses. The table was taken with lock declared on entry into track, while the
grid still used the interval-mean tick length. The switch to the tracking gains
then leaves a transient of up to 33 ns in the first 300 pulses, which a stricter settle criterion does
not shorten, because it comes from the state that the acquisition loop hands over. Lock is therefore
held back for LOCK_COUNT accepted pulses in track (256 by default), which also covers the jitter of the
single pulse that a return takes as its phase. The first lock then comes after 330 to 490 pulses.

Once the grid followed the drift within the interval, the 24 h onset run peaked at 19.03 ns with
w0 = 0.045, against its 18.5 ns share. The tracking w0 was therefore chosen again on ``servo_onset``,
where the peak is the onset error plus the largest excursion of the loop noise. A narrower loop has more
onset error (about j / w0^3) and less noise (about the square root of w0). A linear model of the loop
with white jitter, which gave the onset error and sigma of every run below within 0.02 ns, puts the sum
nearly flat below w0 = 0.040, while the onset error, and with it the bias limit needed, keeps growing.
The model found no other split of alpha, beta and gamma at the same damping ratio (about 0.3 for the
complex poles) and an onset error below 2 ns that gains more than 0.16 ns, and the best of them
(0.039 in the table) did worse on the bench. Every setting was run with plusargs on the same bench,
acquisition at its default:

============================  ====================  ===================  ===============  ===========
Tracking w0 (alpha, beta,     Onset peak, mean,     Noise loop noise,    Dropouts loop    Lock losses
gamma), bias limit            sigma (ns)            peak (ns)            noise, peak      in onset
============================  ====================  ===================  ===============  ===========
0.045 (1.8, 1.5, 1), 1.5 ns   19.03, -1.26, 3.97    4.01, 18.16          4.02, 15.95      0
0.042 (1.8, 1.5, 1), 2.5 ns   18.56, -1.55, 3.82    not run              not run          0
0.040 (1.8, 1.5, 1), 2.5 ns   18.28, -1.79, 3.73    3.77, 16.93          3.78, 15.84      0
0.040 (1.8, 1.5, 1), 2.0 ns   18.28, -1.78, 3.73    not run              not run          1
0.039 (2.0, 1.4, 1), 2.5 ns   18.56, -1.92, 3.67    not run              not run          0
============================  ====================  ===================  ===============  ===========

The 0.040 setting keeps the damping of the earlier defaults, lowers the loop noise of ``servo_noise``
and ``servo_dropouts`` with the same lock times and one holdover per gap, and is the default. Before
the grid followed the drift, a doubled drift gain (gamma = 2 w0^3) at 0.045 had given a mean of -0.45 ns
but sigma 4.86 ns and a peak of 20.78 ns on the onset run.

===================  ===============================  ==============================================
Setting              Default                          Rule
===================  ===============================  ==============================================
tracking gains       w0 = 0.040 (1.8, 1.5, 1)         loop noise at most 4.4 ns rms at 1 s pulses
acquisition gains    w0 = 0.1 (2, 2, 1)               track in about 80 to 230 pulses at 1 s
settle limit, count  60 ns, 32                        four times the jitter, so lock is reached
lock count           256 pulses                       longer than the transient after entry into track
slew limit           0.8 ns                           at most 0.8 ns
tracking bias limit  3.0 ns                           above the 24 h onset error, weight 2^-10
drift onset          24 h (bench stimulus)            at least 24 h at the tracking gains
===================  ===============================  ==============================================

**Stand-in spacing.** Once the servo tracks, the tracker spaces its stand-ins and centres its window on
the servo's estimate of the pulse period, so missed pulses at +/-50 ppm and 0.01 ppm/s stay inside the
100 us window and do not end in holdover below the miss limit. Spaced by the nominal period, two missed
pulses beyond about 33 ppm would put the third outside the window. During acquisition the nominal
period is kept, because an early frequency estimate can be further off than the offset itself.

PTP mode
--------

With ``time_source_i`` high the grid follows the PTP clock, and the time base forms one interval context
from every generator pulse of ``btm_ptp`` as defined in the Grid time specification, section PTP mode.
``time_source_i`` is TIME_SOURCE, which the registers change only while the data path is stopped and no
apply is armed. It is registered, and the time base follows the new value from the next cycle.

While the source is PTP the front end ignores ``timepulse_i``. It is held in acquisition, so
``glitch_o``, ``missed_o`` and ``holdover_enter_o`` never strobe and ``tracking_o`` and ``holdover_o``
stay low. In the cycle after each ``ptp_pulse_valid_i``, ``pulse_o`` carries the generator pulse's
``label``, ``timestamp``, ``period`` and ``phase`` with ``predicted`` clear, and ``pulse_valid_o``
strobes when the servo's inbox takes the pulse (below), so the registers see the generator's pulses and
labels. NEXT_LABEL is refused by the registers in this mode. The label register takes the label of every
pulse that ``pulse_valid_o`` shows, so after a change back to GPS the first timepulse is labelled with the
last such label plus one unless NEXT_LABEL is written.

The servo's loop is bypassed. A generator pulse enters the servo's inbox like a pulse event, with
``cfg_i`` and ``epoch_i`` taken in the same way, and the servo forms the context on its own datapath: the
crossing position t with the ALU, the reciprocal R with the restoring divider when the addend has changed,
then v, pc and the position, and it pushes the context within the 2,000-cycle bound. Generator pulses
are at least P / 2 apart, a step included, unless a set moves the clock, and sets are accepted only while
the data path is stopped and no apply is armed. The registers' apply logic ignores a generator pulse
stamped before the latest set, so no start takes effect at a pulse still on its way at a set, and the
data path is still stopped when the pulses that a set brings close arrive. Sets in quick succession can bring pulses as close as 100 ns. When three pulses
fall within the time the servo takes for one context, the third arrives while the inbox still holds the
second and is dropped. The inbox decides in the cycle of the
registered strobe, and ``pulse_valid_o`` is that strobe gated with the inbox's decision, so a dropped
pulse forms no context and reaches neither the registers nor the label register. No apply takes effect
or is refused at it. An apply armed for its label is refused as late at the next pulse, so no
configuration starts at a pulse that forms no context.

In PTP mode the servo stays in idle and its loop state is not updated. At a change of the source the
status shows mode idle with SLEWING clear and PHASE_ERROR, DRIFT and SLEW_REMAINING zero, and LOCKED and
FREQ_ERROR keep the last context's values. A change of the source in either
direction returns the front end to acquisition and the servo to idle, so a return to GPS acquires from
the first accepted timepulse as after reset. The outputs in PTP mode are:

=====================  ====================================================================================
Output                 Value in PTP mode
=====================  ====================================================================================
``servo_status_o``     mode idle, ``locked`` the locked flag of the last context, ``slewing`` clear,
                       ``phase_error``, ``drift`` and ``slew_remaining`` zero, ``freq_error`` formed from
                       the last context's tick length as in GPS mode (v - 64 periods), saturating beyond
                       +/-488 ppm
``lock_lost_o``        strobes with ``ctx_valid_o`` when the context is not locked and the one pushed
                       before it was, whatever the source of either
``step_o``             strobes with ``ctx_valid_o`` when the context has the step flag
pulse spacing          not offered, the front end is held in acquisition
=====================  ====================================================================================

The time base gets these ports for PTP mode:

=======================  ===  ===========  ===================================================================
Port                     Dir  Width        Description
=======================  ===  ===========  ===================================================================
``time_source_i``        in   1            grid source, 0 GPS timepulse and servo, 1 PTP clock (TIME_SOURCE)
``ptp_pulse_valid_i``    in   1            strobe, one per generator pulse of ``btm_ptp``
``ptp_pulse_i``          in   ptp_pulse_t  generator pulse (``btm_ptp_pkg``), held between strobes
``pulse_ptp_o``          out  1            the pulse at ``pulse_valid_o`` is a generator pulse
=======================  ===  ===========  ===================================================================

``ptp_pulse_i`` must hold its value from ``ptp_pulse_valid_i`` until the servo has taken the pulse into
its inbox, one cycle later. ``pulse_ptp_o`` is the registered source that picked the pulse, so after a
change of ``time_source_i`` it shows the old source for the pulses still on their way (two cycles), and the
registers judge each pulse by it. ``pulse_valid_o`` is not a flop output, because it carries the inbox's
decision of the same cycle. It is an AND of flop outputs and the decode of the servo's step. In GPS mode
both PTP inputs are ignored.

Verification
------------

The unit testbench ``tb_btm_timebase`` drives the timepulse at random sub-cycle offsets (1 ps
resolution, clock period 2.442 ns) and computes each expected timestamp from the time at which it drives
the edge. A slot model in absolute 64-bit time, written from this document, predicts every strobe, level,
timestamp, slot period and phase, and label cycle by cycle, and the late-return strobe and slot
inside ``btm_timebase``. Each test also checks its own scenario directly (which edges were accepted,
rejected or taken as late returns, where the stand-ins fell, the labels). The bound checker ``btm_timebase_chk``
asserts that the counter steps by one, that the phase stays in range and the period steps on its wrap,
that every strobe lasts one cycle, that ``missed_o`` equals a predicted pulse, that the states are
exclusive and holdover starts only with ``holdover_enter_o``, that glitches occur only while tracking,
that an accepted pulse appears at timestamp + 4, that timestamps increase, that an accepted pulse lies in
the window of its predecessor, that a stand-in lies exactly P after its predecessor, that a late
return leaves holdover less than P / 2 after a stand-in, and that in PTP mode ``pulse_valid_o`` strobes
exactly for the generator pulses that the servo's inbox takes, with ``pulse_ptp_o`` equal to
``time_source_i`` of two cycles before. The servo's checker allows a dropped
generator pulse only while RUN is clear in the configuration before and after it. The servo sits in
these builds with its checker and all-zero registers, except in ``timebase_servo_glitch``.

All tests run with Verilator 5.052 with assertions on, at 1 ms pulses.

=====================  ==============================================================================  ===========
Test                   Scenario                                                                        Cycles
=====================  ==============================================================================  ===========
timebase_timestamp     every ``pulse_period_ms`` value against the multiply, 16 pulses at random       6.2 M
                       offsets and spacing, timestamps against drive times
timebase_window        edges at low, low - 1, high, high + 1 and high + 2 (waiting stand-in),          4.4 M
                       W = 0, a second edge in a wide window
timebase_glitch        glitches 100 us after true pulses, 150 us before, one-sample glitches, a        3.3 M
                       glitch inside the window that wins, W = 380,000 (window end rejects)
timebase_missing       one and two missing pulses, stand-in timestamps and strobe cycles               3.7 M
timebase_holdover      entry after two misses, return 0.37 P away confirmed by spacing (a late         6.4 M
                       return), limit 0, confirmation in the slot of a waiting stand-in, glitch
                       before the return (a late return), pulse after a late return
timebase_return        pulses 20.48 cycles a period late (+50 ppm) with W = 128: return after three    9.5 M
                       misses accepted before the stand-in of its interval, return after eight
                       misses as a late return, anchor and label after it
timebase_servo_glitch  40 pulses at +50 ppm with 1 kHz servo gains, run twice, the second time         32 M
                       with a glitch 100 us after every third pulse: identical contexts, lock
timebase_servo_missed  two pairs of missed pulses at +50 ppm with a 48-cycle window and 1 kHz servo      25 M
                       gains: no holdover, stand-ins at the servo's spacing
timebase_servo_return  R2 at shortened scale with 1 kHz servo gains: +50 ppm, then +40 ppm during a      65 M
                       20-pulse holdover, return about 210 ns off, stepped with a 50 ns threshold
                       (step flag on the return context, one ``step_o``, locked at the end) and
                       slewed with a 1 us threshold (no step, return context slewing)
timebase_labels        written and incremented labels, a write on the strobe edge and one edge         3.3 M
                       after, two writes, a stand-in label, wrap of the label
timebase_reset         reset with a pulse in the pipeline and the timepulse high through release,      2.1 M
                       NEXT_LABEL in the first cycle, reset in holdover, edges at the first and
                       second edge after release
timebase_wrap          counter started 3,000 cycles below 2^32, stamp 2^32 - 1, stand-in across        1.2 M
                       the carry, stamp 2^32
=====================  ==============================================================================  ===========

Every test passes (``make test-timebase_NAME`` and ``make long-timebase_NAME``). The bench simulates
about 0.4 to 0.7 M cycles per second, so ``timebase_servo_glitch`` and ``timebase_servo_return`` take
60 to 90 s and the others at most 20 s.

Servo testbench
^^^^^^^^^^^^^^^

``tb_btm_servo`` feeds ``btm_servo`` directly with pulse events and late returns, at 1 s pulses unless
``+pulse_ms`` says otherwise, and jumps simulated time between pulses. A double-precision oscillator
model (offset, drift from the start or a linear onset, a drift that stops, a phase jump) and a GPS model
with 15 ns rms Gaussian jitter give each pulse's instant, which is quantized to the slot as the front end
does. A pulse-level copy of the front-end rules makes the stand-ins (the anchor plus the spacing that
the bench computes from the last context, holdover entry at the miss limit), confirms returns by spacing
and reports a confirmation that comes after the stand-in of its interval as a late return. The spacing
outputs of the servo are compared with that spacing at every pulse. Every context and the status are compared bit-exactly with a reference of
the Grid time arithmetic written in the testbench on 128-bit integers, and ``btm_servo_chk`` checks the
strobes, one context per event, the 2,000-cycle push bound and the mode transitions. For every locked
interval the grid position of every 500th base tick (every tick at 1 kHz) is converted to GPS time with
the true oscillator and compared with the true grid. The positions come from the servo's own contexts
through the quadratic of the Interval context section, so the grid error includes the shape of the grid
within the interval. Register values can be overridden by plusargs (``+track_phase=`` and so on, in
hexadecimal) for gain studies. An apply at a pulse can change the pulse period, and the pulses after it
follow the new period in GPS time.

The long runs keep the oscillator inside +/-50 ppm with a drift of 0.01 ppm/s: from -50 ppm rising and
from +50 ppm falling for 9,900 s, and from 0 ppm in either direction for 4,900 s. Loop noise is judged
on all runs of a test together (rms about each run's mean, which is a tracking bias and not noise),
because one run holds only a few hundred loop time constants. The peak is judged on every run.

The bow of the grid within the interval is measured apart from the noise. ``servo_bow`` takes the grid
error at 33 points, every 1/32 of the interval from its start to its end, in every locked interval of a
run, and averages each point over the run. The loop noise and the slot rounding average out, and the
profile that remains is the grid's shape against the oscillator within the interval. The test fails when
the profile spreads over more than 0.1 ns. A grid that drew the chord with the interval-mean tick
length bows by 0.01 ppm/s x T^2 / 8, 1.25 ns at T = 1 s.

===================  ====================================================================  =========
Test                 Scenario                                                              Cycles
===================  ====================================================================  =========
servo_noise          the four drift profiles, seeds 11 to 13                               62 M
servo_dropouts       the same with two missed pulses and a 30 s holdover every 20          62 M
                     minutes, seeds 21 to 23, one holdover for each 30 s gap
servo_return         holdover returns 9.9 us and 10.1 us off at 0 ppm (slew and step,      1.8 M
                     threshold 10 us), confirmed before the stand-in of their interval,
                     slew rate, lock only within the slew limit
servo_late_return    the same with a 4 us window, where both returns are late returns,     1.8 M
                     and the grid jump at the first context after the return
servo_drift_stop     drift stops during a 600 s holdover, return stepped (R2, at servo     1.4 M
                     level, not through the front end)
servo_onset          linear drift onset to 0.01 ppm/s over 24 h from -50 ppm, 41,500       29 M
                     pulses, where the offset reaches +50 ppm (R3)
servo_khz            1 kHz pulses with the top-level gains and a lock count of 32, -50,    28 M
                     -25, 0, 25 and 50 ppm, 0.01 ppm/s either way, 2,000 pulses, seeds 1
                     and 2 (20 runs)
servo_bow            +50 ppm falling and -50 ppm rising at 0.01 ppm/s, 4,000 pulses each,  5.7 M
                     seeds 31 and 131, mean grid error at 33 points of the interval
servo_period         +30 ppm, +0.01 ppm/s, the pulse period changed at pulse 1,500 from    2.4 M
                     1 s to 0.5 s and at pulse 2,500 back to 1 s (two drift rescales),
                     3,300 pulses, no lock loss and the peak within 18.5 ns
servo_drift_limit    the drift-per-tick rule on the rounding and limit values (a = -1      0.2 M
                     over 16,000 ticks gives -5, a = +/-2^23 P_prev and one either
                     side), then 300 pulses at +50 ppm with an acquisition drift gain of
                     65,535 x 2^-33, which drives d to both limits, and period changes to
                     0.25 s and back
===================  ====================================================================  =========

Results
^^^^^^^

Every context agrees bit-exactly with the reference in every run, drift per tick included, every
spacing agrees with the servo's interval-mean tick length, and the longest push took 350 cycles (408
cycles where the pulse period changes). All runs use the defaults of ``btm_pkg`` (tracking w0 = 0.040,
acquisition w0 = 0.1, settle limit 60 ns and count 32, lock count 256) unless stated. The grid error is
in ns over every locked interval after the first lock. The mean is the run's tracking bias, sigma is the
loop noise about it, and the share is 4.4 ns of loop noise and an 18.5 ns peak.

==========================  ======================================  ================================================
Test (make target)          Outcome                                 Figures
==========================  ======================================  ================================================
``long-servo_noise``        passes                                  loop noise 3.77 ns over all runs, peak 16.93 ns,
                                                                    run means within +/-0.39 ns
``long-servo_dropouts``     passes                                  loop noise 3.78 ns, peak 15.84 ns, one holdover
                                                                    per 30 s gap and none after two missed pulses
``test-servo_return``       passes                                  9.9 us slewed in 91 intervals, 10.1 us stepped,
                                                                    no jump at the return
``test-servo_late_return``  passes                                  the same as late returns, grid jump of -2.39 ns
                                                                    at the next pulse (its tracking correction)
``test-servo_drift_stop``   passes                                  R2 prediction error -0.019 ms, one step
``test-servo_onset``        passes                                  lock at 452, sigma 3.73 ns, mean -1.79 ns, peak
                                                                    18.28 ns, no lock loss
``long-servo_khz``          passes                                  lock after 56.9 pulses on average, 65 at most,
                                                                    loop noise 3.85 ns, peak 15.91 ns
``test-servo_bow``          passes                                  profile spread 0.001 ns at +50 and at -50 ppm
                                                                    (3,541 and 3,542 locked intervals), loop peaks
                                                                    13.33 and 12.65 ns
``test-servo_period``       passes                                  lock at 453, no lock loss across both changes,
                                                                    sigma 3.74 ns, mean 0.21 ns, peak 11.57 ns
``test-servo_drift_limit``  passes                                  every rule value as stated, 149 contexts at the
                                                                    upper limit of d and 148 at the lower
==========================  ======================================  ================================================

Seeds
^^^^^

The timing share rests on three runs, so each is also run on eight seeds, one seed a make target in the
long tier (``long-servo_onset_s41`` to ``s48``, ``long-servo_noise_s11`` to ``s18`` and
``long-servo_dropouts_s21`` to ``s28``). Seed 41 is that of ``servo_onset``, and seeds 11 to 13 and 21
to 23 are those of ``servo_noise`` and ``servo_dropouts``. A noise or dropouts seed runs the four drift
profiles, and the figures below are over its four runs. Every seed passes.

===================  =================================  ===================================
Run                  Loop noise (rms about the mean)     Peak
===================  =================================  ===================================
onset, 8 seeds       3.71 to 4.00 ns (seed 44); rms       16.03 to 18.28 ns (seed 41)
                     about zero 4.11 to 4.35 ns
noise, 8 seeds       3.65 to 3.86 ns (seed 17)           13.54 to 17.15 ns (seed 14)
dropouts, 8 seeds    3.57 to 3.83 ns (seed 23)           13.13 to 17.06 ns (seed 28)
===================  =================================  ===================================

The worst loop noise is 4.00 ns against the 4.4 ns of the budget, and the worst peak 18.28 ns against
the 18.5 ns share. The onset's means lie within -1.79 to -1.69 ns and the other runs' within -0.51 to
+0.54 ns. The record error bound in grid.rst (Timing budget) takes the worst peak.

``servo_noise``, every run (every peak lies at least 300 pulses after the first lock):

======================  ====  ====  =====  ====  =====  =====  ===========
Profile                 Seed  Lock  Mean   Rms   Sigma  Peak   Lock losses
======================  ====  ====  =====  ====  =====  =====  ===========
-50 ppm, +0.01, 9900 s  11    451   0.39   3.66  3.64   13.01  0
50 ppm, -0.01, 9900 s   111   483   0.00   3.58  3.58   11.96  0
0 ppm, +0.01, 4900 s    211   349   0.24   4.01  4.00   13.54  0
0 ppm, -0.01, 4900 s    311   333   0.12   3.50  3.50   11.56  0
-50 ppm, +0.01, 9900 s  12    452   -0.12  3.90  3.89   14.36  0
50 ppm, -0.01, 9900 s   112   453   -0.20  3.97  3.97   14.01  0
0 ppm, +0.01, 4900 s    212   350   0.04   3.80  3.80   13.32  0
0 ppm, -0.01, 4900 s    312   333   0.22   3.55  3.54   13.53  0
-50 ppm, +0.01, 9900 s  13    458   -0.05  3.82  3.81   16.93  0
50 ppm, -0.01, 9900 s   113   452   0.17   3.89  3.89   15.75  0
0 ppm, +0.01, 4900 s    213   351   0.13   3.86  3.85   13.02  0
0 ppm, -0.01, 4900 s    313   332   0.26   3.55  3.54   15.53  0
======================  ====  ====  =====  ====  =====  =====  ===========

``servo_dropouts``, every run (holdovers counts the holdover entries, one for each 30 s gap, and
returns the confirmed returns, none of them late):

======================  ====  ====  =====  ====  =====  =====  =========  =======  ===========
Profile                 Seed  Lock  Mean   Rms   Sigma  Peak   Holdovers  Returns  Lock losses
======================  ====  ====  =====  ====  =====  =====  =========  =======  ===========
-50 ppm, +0.01, 9900 s  21    452   -0.15  3.92  3.91   15.84  8          8        8
50 ppm, -0.01, 9900 s   121   454   -0.15  3.61  3.61   12.08  8          8        8
0 ppm, +0.01, 4900 s    221   353   0.05   3.82  3.82   15.13  4          4        4
0 ppm, -0.01, 4900 s    321   358   0.53   3.98  3.95   13.24  4          4        4
-50 ppm, +0.01, 9900 s  22    451   -0.06  3.72  3.72   10.98  8          8        8
50 ppm, -0.01, 9900 s   122   454   -0.03  3.67  3.67   12.78  8          8        8
0 ppm, +0.01, 4900 s    222   343   -0.49  3.73  3.69   12.87  4          4        4
0 ppm, -0.01, 4900 s    322   354   -0.25  3.84  3.83   13.55  4          4        4
-50 ppm, +0.01, 9900 s  23    453   -0.05  3.91  3.91   14.00  8          8        8
50 ppm, -0.01, 9900 s   123   455   0.09   3.74  3.74   13.77  8          8        8
0 ppm, +0.01, 4900 s    223   331   -0.14  3.72  3.71   13.05  4          4        4
0 ppm, -0.01, 4900 s    323   344   0.32   4.00  3.98   13.78  4          4        4
======================  ====  ====  =====  ====  =====  =====  =========  =======  ===========

Every lock loss in ``servo_dropouts`` is a holdover entry, and no run steps. With the stand-ins at the
servo's spacing the two missed pulses stay inside the window at every offset. After each return the
lock count keeps lock off for 256 pulses, which covers the jitter of the pulse that the return takes as
its phase, so no locked interval falls within 200 pulses of a return.

The mean error of ``servo_bow`` at the 33 points of the interval lies between -0.154 and -0.153 ns
at +50 ppm and between -0.042 and -0.041 ns at -50 ppm, so the grid follows the oscillator's curvature
within the interval. The same test on the design before the grid followed the drift (contexts with the
interval-mean tick length) gave a spread of 1.251 ns at both offsets, with the largest error in
mid-interval, as the chord predicts. The run means of ``servo_noise`` and ``servo_dropouts``, which
lay 0.30 to 1.22 ns from zero with the sign of the drift, now lie within +/-0.53 ns for the same
reason.

The R3 onset run ends at 41,500 pulses, where the offset reaches +50 ppm. Its peak lies in steady
tracking, where the onset error of about 1.8 ns adds to the loop noise, and stays 0.22 ns inside the
18.5 ns share. At the former tracking defaults (w0 = 0.045, bias limit 1.5 ns) the same run peaked at
19.03 ns (mean -1.26 ns), and 18.98 ns before the grid followed the drift, where the chord's curvature
offset part of the onset error. On that older grid, tracking at w0 = 0.04 with the 1.5 ns bias limit
cleared lock 25 times, because the onset error exceeded the limit. The settings tried are listed under
Gains at 1 s pulses.

``timebase_servo_glitch`` runs the servo through ``btm_timebase`` at 1 kHz pulses with the top-level
gains and a lock count of 8: lock is reached within the 40 pulses, and glitches 100 us after every third
pulse leave every context identical to the run without them. ``timebase_servo_missed`` drops two pairs
of pulses at +50 ppm with a 48-cycle window, where the nominal spacing would put the next pulse
61 cycles late, and checks that no holdover is entered. ``timebase_servo_return`` runs R2 through
``btm_timebase`` at a shortened scale (a 10 ppm frequency change in a 20 ms holdover in place of a drift
that stops in a 600 s one), with the step threshold scaled to match. The glitch case has not been run
at 1 s pulses.

Not run: R2 through ``btm_timebase`` at full scale and the glitch case at 1 s pulses.

No servo test is listed as a known failure in ``dv/unit/servo/unit.mk``. ``servo_onset`` was listed
until the tracking defaults moved to w0 = 0.040.

A trial synthesis of the unit alone (Yosys with the flow's speed script for ABC, ASAP7 RVT cells at the
slow corner, timed by OpenSTA with ideal clock and no wires) gives 4,943 cells, of which 991 are flops,
and a worst register-to-register arrival of 0.99 ns against the 2.441 ns period. It was a one-off run
made before ``syn/unit_run.sh`` existed, and its script is not kept in the repository. It was taken
before the half-cycle position and the late return were added and has not been repeated. The unit with
its servo is laid out with ``make pnr UNIT=btm_timebase`` (synthesis.rst, Unit layouts).
