Grid time
=========

Samples leave the block on the GPS time grid while the local oscillator runs free. The time base
measures each timepulse against the local modulator period counter, and a third-order servo estimates
the local position of every pulse and the local length of the grid tick. For every pulse it pushes an
interval context, and a token generator turns the contexts into one token per grid tick at 4 fs. Each
token gives the resampler the local position at which to evaluate every stream for that tick, together
with the tick's time tag. This document defines every quantity that crosses a unit boundary, bit-exactly,
so that the transaction-level model can follow it. The servo, token generator and resampler documents
add their pipelines and ports.

Units and formats
-----------------

Local time is counted in modulator periods (400 cycles, 976.5625 ns nominal). The base tick is the grid
tick at r = 0, 62.5 us of GPS time, 64 periods nominal. A tick at rate r is 2^r base ticks, and a pulse
interval of ``pulse_period_ms`` milliseconds holds P = 16 x ``pulse_period_ms`` base ticks.

All arithmetic below is on integers. Shifts of signed values are arithmetic, ``floor`` rounds towards
minus infinity, and a sum taken "modulo 2^w" wraps in w bits. Products are exact before the shift.

=================  =======  =============  ==================================================
Quantity           Width    LSB            Meaning
=================  =======  =============  ==================================================
position           64 u     2^-32 periods  local position, modulo 2^32 periods (Q32.32)
tick length v      56 u     2^-48 periods  local length of one base tick (Q8.48)
drift a            48 s     2^-48 periods  change of v per pulse interval
drift per tick d   40 s     2^-64 periods  change of v per base tick, a / P
slew O             48 s     2^-40 periods  remaining slew (grid position minus servo phase)
slew rate R        32 u     2^-40 periods  slew per base tick (SLEW_RATE)
slew limit         22 u     2^-32 periods  SLEW_LIMIT, at most 3,518,437 (0.8 ns)
phase error e      64 s     2^-32 periods  pulse position minus prediction
group delay gd     24 u     2^-16 ticks    GROUP_DELAY, at most 0x07FFFF (under 8 ticks)
bank delay         24 u     2^-16 ticks    BANKn_DELAY
pair trim          28 s     2^-24 periods  B's delay trim from the pair unit
=================  =======  =============  ==================================================

The constant ``PhaseToFrac`` = 10,737,418 turns a count of clock cycles within a period into a
fraction: c cycles are c x ``PhaseToFrac`` in units of 2^-32 periods.

Pulse position
--------------

The front end stamps each pulse with the modulator period counter and phase of its slot (``pulse_t``
fields ``period`` and ``phase``: the values of ``mod_period_o`` and ``mod_phase_o`` in the cycle that
begins at the slot edge). A stand-in pulse carries its timestamp in periods, the period and phase of
its predecessor advanced by the pulse spacing (see Servo). The slot edge comes on
average half a cycle after the true rising edge, so the measured position of a pulse is taken half a
cycle earlier:

   t = (period x 2^32 + phase x PhaseToFrac - HalfCycleFrac) modulo 2^64

with ``HalfCycleFrac`` = 5,368,709 (half of ``PhaseToFrac``, rounded down).

Servo
-----

The servo keeps the phase estimate theta (position), the tick length v, the drift a, the slew O, a mode
(idle, acquire, track, holdover), a settle count, a lock count n (16 bits) and a bias filter b (48 bits
signed, 2^-32 periods). It works once per pulse event (accepted or stand-in), in event order. P_prev is
the base tick count of the interval that the event ends, as stored in the previous context.

**Prediction.** With the state left by the previous event:

   vm = v + (a >> 1)

   theta_p = (theta + floor(P_prev x vm / 2^16)) modulo 2^64

   O_next = slew(P_prev), with slew(k) = sign(O) x max(abs(O) - k x R, 0)

where R is the slew rate stored in the previous context. After a late return (below) the next event
takes O_next = O instead, because the late return leaves O already decayed to the end of its interval.

**First pulse.** In idle, an accepted pulse sets theta = t, v = 64 x 2^48, a = 0, O = 0, b = 0, the
settle count to 0 and the mode to acquire. No prediction is made. A stand-in cannot occur in idle.

**Accepted pulse in acquire or track.** The error is e = t - theta_p, taken modulo 2^64 as a signed
number, and es is e limited to the range -2^43 to 2^43 - 1. With the gains of the mode held before this
pulse (acquire or track, each a mantissa M and a shift S):

   theta = (theta_p + floor(es x M_phase / 2^S_phase)) modulo 2^64

   v = (v + a + floor(es x M_freq x 2^16 / 2^S_freq)) modulo 2^56

   a = (a + floor(es x M_drift x 2^16 / 2^S_drift)) modulo 2^48, signed

   O = O_next

Then, in acquire, the settle count increments when abs(e) <= SETTLE_LIMIT (zero-extended) and clears
otherwise. When it reaches max(SETTLE_COUNT, 1) the mode changes to track, and b and n are cleared. In
track, n increments unless it is 65,535, and the bias filter takes b = b + ((es - b) >> 10). When
abs(b) > BIAS_LIMIT, the mode changes to acquire, the settle count clears and lock is lost.

**Stand-in.** A stand-in (``predicted`` set) updates theta = theta_p, v = (v + a) modulo 2^56 and
O = O_next, and leaves a. In acquire it clears the settle count. If the front end enters holdover with
this stand-in (``holdover_enter``), the mode changes to holdover.

**Return.** An accepted pulse in holdover is the confirmed return. With e as above, theta = t, v = (v +
a) modulo 2^56, b = 0, n = 0 and the mode changes to track. If abs(e) <= STEP_THRESHOLD x 2^16, the
error is slewed: O = O_next - e x 2^8, limited to the 48-bit range. Otherwise the grid steps: O = 0, the
context carries the step flag and the STEP interrupt is raised.

**Late return.** The front end confirms a return by the next edge at the expected spacing. When that
edge comes less than half a pulse period after the last stand-in, the stand-in already stood for its
second, so the edge starts no interval. The front end reports it as a late return (no pulse, no label)
and takes it as its anchor. In holdover the servo then takes e = t - theta (theta is the start of the
current interval, set by that stand-in), sets theta = t, b = 0, n = 0 and the mode to track, and leaves
v and a. If abs(e) <= STEP_THRESHOLD x 2^16, O = slew(P_prev) - e x 2^8, limited to the 48-bit range,
where slew(P_prev) is the slew of the stand-in's context decayed over its whole interval (P_prev and R
of that context). The next event takes this O as O_next without a further decay, so the grid of the next
interval starts where the stand-in's interval ends and slews from there. Otherwise O = 0, the next
context carries the step flag and the STEP interrupt is raised. No context is pushed for a late return.

**Lock.** After each event the servo reports locked when the mode is track, n >= LOCK_COUNT and abs(O)
<= SLEW_LIMIT x 2^8, and slewing when abs(O) > SLEW_LIMIT x 2^8. LOCK_LOST is raised when locked falls.
The lock count holds lock back after every entry into track, from acquisition and from a return, until
the transient of the switch to the tracking gains and the jitter of the single pulse that a return
takes as its phase have decayed. A LOCK_COUNT of 0 reports lock on entry.

**Drift per tick.** The drift a is a change per interval of P_prev base ticks. After each event that
made a prediction, the servo divides it by P_prev:

   d = floor(a x 2^16 / P_prev), limited to the range -2^39 to 2^39 - 1

where a is the drift after the update and the floor rounds towards minus infinity (a = -1 with P_prev =
16,000 gives d = -5). The servo forms d with a serial divider of its own, one quotient bit per cycle,
because P_prev is a register value. After a first pulse d is 0, and in holdover it follows the held
drift. When the context that the event pushes has other base ticks P than P_prev (the pulse period
changed at this pulse), the servo then rescales its drift to the new interval length:

   a = floor(d x P / 2^16)

so the loop's prediction, its stand-ins and the grid keep the same drift per tick across the change. d is
within its range while abs(a) stays below 2^23 x P_prev (7.45 ppm/s of drift), which holds after lock
at every legal pulse period.

**Pulse spacing.** After each event that leaves the mode in track or holdover, the servo gives the front
end the spacing of its next stand-in, from the interval-mean tick length vm = v + (a >> 1), with v and
a as the event leaves them (after a rescale), and the base ticks of the context just pushed:

   E = floor(base_ticks x vm / 2^16)

   spacing = 400 x floor(E / 2^32) + floor((E modulo 2^32) x 400 / 2^32) cycles

E is the same product that predicts the next pulse (theta_p - theta, in 2^-32 periods). The front end
uses the spacing while the servo offers it and its base_ticks equal 16 x ``pulse_period_ms`` of the
active configuration. In idle and acquire, and after a change of the pulse period until the next event,
it uses the nominal 409,600 x ``pulse_period_ms`` cycles. A stand-in therefore lies at the anchor plus
the spacing, and its ``period`` and ``phase`` are those of the anchor plus floor(E / 2^32) periods and
the spacing's remainder of cycles, with the carry when the phase passes 399.

The gains are stored as ``servo_gain_t`` (mantissa 15:0, shift 21:16). At 1 s pulses the tracking
defaults place the loop's natural frequency at about 0.040 rad/s (timebase.rst gives the study), where the
loop noise from 15 ns rms of jitter stays within the 4.4 ns rms of the timing budget and a drift onset of
24 h leaves about 1.8 ns of tracking error. Faster pulses need gains scaled for their rate, because every
gain acts per pulse.

Interval context
----------------

After every event the servo pushes one context (``interval_ctx_t``) for the interval that the pulse
starts, no later than 2,000 cycles after ``pulse_valid``:

================  =================================================================================
Field             Value
================  =================================================================================
position          theta after the update
tick_length       v after the update, the tick length at the interval's start
drift             d after the update
slew              O after the update
slew_rate         SLEW_RATE at the push
slew_limit        SLEW_LIMIT at the push
base_ticks        P = 16 x ``pulse_period_ms`` of the configuration active after the pulse
label             label of the pulse
generation, run   of the configuration active after the pulse (after an apply at this pulse)
epoch             an apply took effect at this pulse
locked            locked after the event, as above
holdover          the mode is holdover after the event
step              the event stepped the grid
================  =================================================================================

The grid follows the servo's drift within each interval, so the tick length grows by d every base
tick from ``tick_length`` at the interval's start. For base offset k (a number of base ticks, possibly
fractional with 16 fraction bits, written kf = k x 2^16, 0 <= kf < 2^30) within interval j, the local
tick length and the mean tick length from the interval's start are

   vl_j(kf) = (tick_length_j + floor(kf x drift_j / 2^32)) modulo 2^56

   vc_j(kf) = (tick_length_j + floor(kf x drift_j / 2^33)) modulo 2^56

and the local position is

   G_j(kf) = (position_j + floor(kf x vc_j(kf) / 2^32) + floor(slew_j(floor(kf / 2^16)) / 2^8))
   modulo 2^64

with slew_j(k) = sign(slew_j) x max(abs(slew_j) - k x slew_rate_j, 0). Both tick lengths come from one
signed product kf x drift_j, of at most 70 bits. The position is quadratic in k, position_j + k v +
k^2 d / 2 in periods, and at the end of the interval (kf = P x 2^16) it reaches the servo's prediction
theta_p of the next pulse, which uses the mean vm, to within one unit of 2^-32 periods while d is within
its range. A grid with the mean tick length alone would be the chord through the interval's ends, up
to a T^2 / 8 = 1.25 ns off the servo's curve in mid-interval at 0.01 ppm/s and 1 s pulses. The pulse
period is at most 1,000 ms, so P <= 16,000 and kf < 2^30 after the walk.

Grid tokens
-----------

Ticks of interval j are numbered m = 0 to 4N - 1, where 4N = base_ticks_j >> r and r is the rate of the
context's generation. Intervals whose context has run clear yield no ticks. A token is made for every
tick of every running interval, in order, and each token describes the tick and its projected instant.

**Tick side.** The tag of tick (j, m) is the label of context j, index m >> 2, and the flags:

==========  =====================================================================================
Tag flag    Value
==========  =====================================================================================
epoch       epoch_j and m < 4
holdover    holdover_j
slewing     abs(slew_j(m x 2^r)) > slew_limit_j x 2^8
locked      locked_j and not slewing
step        the tick is one of the StepSpan = 48 + 2 L ticks from the first tick whose projected
            instant lies in an interval with the step flag (L is the bank length of the tick's
            generation)
==========  =====================================================================================

The token's generation is that of context j, and ``last`` is set on the final tick of an interval whose
next context has the epoch flag.

**Projected instant.** The tick is evaluated at grid instant k + D0, with D0 = 12 + bank delay (in
ticks, 16 fraction bits) of the tick's generation's bank. Its base offset is
bf = (m x 2^16 + D0) x 2^r in interval j. While bf >= base_ticks x 2^16 of the current interval, bf is
reduced by it and the walk moves to the next context. The token then carries

   position = G_j'(bf)

   tick_length = vl_j'(bf) >> 16 (Q8.32)

for the interval j' where the walk ends, so the token's tick length is the servo's local one at its
projected instant. It leaves out the slew, which changes the length of a grid tick by at most the slew
rate while SLEWING is flagged. A context is popped when the ticks of its interval are done
and no later tick can project into it.

**Lead.** The projected side runs ahead of the tick side by D0 ticks, and the token waits for the
context of j'. The contexts between the two, plus those that arrive while the inputs of the projected
instant are awaited (16 ticks), must fit in the FIFO. At the shortest legal pulse period for each rate
(1 ms for r = 0 to 2, 2 ms for r = 3, 4 ms for r = 4) the lead in intervals is:

======  ==================  =====================  =======================
r       base ticks a pulse  64-tap linear (D0 75)  256-tap linear (D0 267)
======  ==================  =====================  =======================
0       16                  6                      18
1       16                  12                     36
2       16                  23                     71
3       32                  23                     71
4       64                  23                     71
======  ==================  =====================  =======================

The largest bank delay (0xFFFFFF, 268 ticks with the 12) gives at most 72 intervals, so the FIFO holds
``ContextDepth`` = 128 contexts.

Configuration in local time
---------------------------

Local stages (modulator interface, sinc, droop, H1 to H5) run on ``cfg_local``, which follows the active
configuration with a delay. It takes the active configuration at the first cycle in which
``mod_period`` is a multiple of 1,024 and ``mod_phase`` is 0, once the active generation differs from
its own and either ``cfg_local.run`` is clear or the resampler has finished the token with ``last`` set
for generation ``cfg_local.generation`` (``gen_done``). Every generation therefore starts its words at
a word index W0 that is a multiple of 64, and the decimation phases of every stage follow from it: the
droop pairs words (2i, 2i + 1) and H1 to H(r + 1) pair their inputs from the start of the generation.
When RUN rises, the modulator interface first clears its state and then starts packing at the next word
whose index is a multiple of 64, one block of 1,024 periods after the switch. It reports the start period
P0_g = 16 x W0 of each generation g on ``gen_start_period_o[g]``, and the registers show it in
LOCAL_START. A switch that takes a configuration with RUN set starts that configuration's generation,
and the local configuration strobes ``gen_start_o[g]`` for one cycle with it, in the first cycle in
which ``cfg_local`` holds the new configuration. The strobe, not the start period, marks a new start,
because P0_g is kept modulo 2^32 and a start a whole multiple of 2^32 periods (about 70 minutes) after
the previous start of the same generation reports the same value.

Input instants
^^^^^^^^^^^^^^

Bit n of group A is the modulator's sample at local position n. The sinc, the droop and every halfband
are linear phase, so H(r + 1) output i of generation g represents the local position

   T_g(i) = P0_g + i x 64 x 2^r + 1.5 - 512 x 2^r periods

which is the base Tbase_g = P0_g x 2^32 + ChainOffset(r) plus i x 2^(38 + r) in units of 2^-32 periods,
with ChainOffset(r) = (1.5 - 512 x 2^r) x 2^32 modulo 2^64. An output is complete when its whole
support lies after P0_g, which holds for i >= 17 at every rate (``PreSpan``). Bit n of group B is
sampled at n + ``phase_offset`` / 400.

Resampler
---------

Stream s of channel c is evaluated for a token of generation g at

   u_s = (position + Tgd_c + L_s - Tbase_g) modulo 2^64, taken as a signed number

   Tgd_c = floor(gd_c x tick_length x 2^r / 2^16)

   L_s = 0 for A, and (trim_c x 2^8 - phase_offset_g x PhaseToFrac) for B

where gd_c is the group delay of channel c in generation g, r the rate of generation g and trim_c the
pair trim of channel c for the token, defined under `Pair trim`_ below. The input
position u_s / 2^(38 + r) has the integer part n = u_s >> (38 + r), the phase p = bits 37 + r to 29 + r
of u_s (9 bits) and the interpolation weight lambda = bits 28 + r to 11 + r (18 bits). The 32-bit phase
register of the stream is bits 42 + r to 11 + r.

The prototype h holds 8,192 signed 24-bit coefficients with 22 fraction bits, h[8192] = 0, and entry
512 t + p is the kernel at offset t - 8 + p / 512 input samples. For t = 0 to 15:

   c_t = 16 x h[512 t + p] + floor((h[512 t + p + 1] - h[512 t + p]) x lambda / 2^14)

   acc = sum over t of c_t x x[n + 8 - t]

   y = floor((acc + 2^25) / 2^26)

where x[i] is input i of the generation (zero for i < 0). y is saturated to 24 bits, which sets the
clip flag. The output's flags are the OR of the flags of x[n - 7] to x[n + 8], and invalid is also set
when any of these indices is below ``PreSpan`` (17) or was no longer held. The output carries the
token's generation and tag.

The resampler starts a token when every stream has received input n + 8 of the token's generation. An
input i is held for the token when c - 31 <= i <= c - 1, where c is the stream's input count read by the
check that starts the token. A tap whose input is not held, or whose index is below 0, contributes neither
value nor flags. After the token with ``last`` set of generation g has started, and from each strobe of
``gen_start_i[g]``, a token of generation g waits until the first input of generation g after the strobe
has arrived. After reset both generations wait for a strobe and then for such an input, so a token is
never evaluated against the start of an earlier use of its generation bit, nor against the start period of
that earlier start. A token whose window is incomplete for any stream (an index below 17) is started only
while the framer reports at least 4 free record slots, which paces the catch-up ticks after an epoch. A
token counts as incomplete only while that stream has fewer than 64 inputs of its start, so a tick held
until then starts without free slots, and its records are dropped and counted as a gap if the FIFO is
still full. Each stream's history holds its last 32 inputs. Its input count restarts at its first input
of a new generation start: an input whose generation differs from the stream's last input, or the first
input of generation g after a strobe of ``gen_start_i[g]``, which matters when a stop and a start bring
the same generation bit back.

Pair trim
^^^^^^^^^

The pair unit's estimator moves B's trim continuously, but the resampler sees it only in steps at block
boundaries, so the trim that evaluates a B sample depends on the sample stream alone and never on
backpressure.

**Runs.** A run begins at a start. In the resampler, the first token after reset starts a run, and so
does the first token of a generation start (the previous token had ``last`` set) when the other
generation's configuration has RUN clear, because the configuration before it was a stop. A generation
change while running continues the run. The resampler numbers the tokens of a run m = 0, 1, ... in the
order it starts them. In the pair unit, the run begins with the first tick accepted after ``cfg_i.run``
rises, and its ticks are numbered n = 0, 1, ... Resampler tick m belongs to pair tick floor(m / 2),
because H6 makes pair tick n from resampler ticks 2n and 2n + 1. This holds across generation and rate
changes, since every pulse interval has an even number of resampler ticks (4N) and H6 pairs its inputs
from the start of each generation.

**Blocks.** Pair tick n lies in block floor(n / K), with ``PairBlock`` K = 16. The estimator keeps two
published values per channel, in slots 0 and 1. After the write-back of channel c's pair of tick n, when
n + 1 is a multiple of K, it writes its trim of c after that pair's update (``trim_o`` units, 2^-24
periods) into slot floor(n / K) mod 2. A flagged pair and a pair below the energy threshold publish the
unchanged trim. Reset and a rise of ``cfg_i.run`` write 0 into both slots of every channel, and the
trim itself restarts from 0 with them.

**Read.** Every trim read carries the index m of the token that the check pass computes, modulo 2^16
(``trim_rd_tick``). The pair unit returns slot floor(m / 2K) mod 2, which is bit 5 of m. So for
resampler ticks of pair block b,

   trim_c = the trim of c published at the end of pair block b - 2, or 0 for b = 0 and 1.

A read issued while the pair unit is stopped (``cfg_i.run`` low) or during its clearing sweep returns 0.
The same value is used for the A stream, where it is ignored.

**Special cases.** A reset pulse of either modulator flags the channel's samples. The estimator then
keeps the trim, the numbering goes on and the kept trim is published as usual. A rate change is a
generation change, so the numbering, the blocks and the published values carry across it. The trim is in
modulator periods and needs no conversion. A stop ends the run. Ticks of the stopped run that reach the
pair unit after ``cfg_i.run`` has fallen are discarded and not numbered. An apply is refused until the
resampler has finished the stopped run, so those ticks have drained before the next start.

**Lead.** The rule holds while the resampler, when it reads for pair tick p = floor(m / 2), leads the
estimator by lambda = p - q_c <= K, where q_c is the number of ticks of the run whose pair of channel c
has been written back. Then block b - 2 is published (q_c >= (b - 1) K) and block b is not (q_c <= p).
The storage between the two units bounds lambda by 2 + floor(12 / S), at most 8, as derived in the pair
unit's document.

Delays
------

=================================  ========  ==================================================
Delay                              Kind      Value
=================================  ========  ==================================================
sinc, droop, H1 to H(r + 1)        local     in ChainOffset(r)
B clock offset                     local     ``phase_offset`` / 400 periods
pair trim                          local     B's trim, 2^-24 periods
H6                                 grid      15 ticks, with the record alignment in D0 = 12 + bank delay
final filter                       grid      bank delay register (L - 1 ticks for a linear bank of L taps)
channel group delay                grid      GROUP_DELAY, converted with the token's tick length
=================================  ========  ==================================================

A record of index i is made from the outputs of ticks up to 4 i + 3, and it represents the grid
instant of its tag when the bank delay register holds the bank's group delay in ticks.

Timing budget
-------------

After lock every record must lie within +/-20 ns of the grid instant of its tag, at oscillator offsets
up to +/-50 ppm, 0.01 ppm/s of drift and 15 ns rms of timepulse jitter. The servo's share is 18.5 ns,
the 20 ns less the resampler's 0.5 ns and the pair's 1 ns. It holds the drift tracking after a
jerk-limited onset and the loop noise. The grid follows the drift within each interval, so no bound is
kept for a prediction within the interval. The parts are given below by their measured bounds. The
grid is everything up to the token positions (servo, contexts, token generator), the chain everything
after them (resampler, ChainOffset, H6, final filter, bank delay register, record alignment), and the
chain does not depend on the pulse period.

========================  =========  ==============================================================
Part                      Bound      Measured by
========================  =========  ==============================================================
grid at 1 s pulses        18.28 ns   the worst of eight seeds of the onset (``make long-servo_onset_s41``
                                     to ``s48``), with 17.15 ns the worst of eight seeds in noise and
                                     17.06 ns with dropouts (``make long-servo_noise_s11`` to ``s18``,
                                     ``make long-servo_dropouts_s21`` to ``s28``)
chain                     0.90 ns    ``make long-top_timing_m50_r2_l64``, the largest of the timing
                                     runs in verification.rst
pair residual (combined)  0.20 ns    half of B's 0.39 ns at r = 4 in ``make test-pair_lms_rate4``
                                     (0.02 ns in ``make long-top_pair_target_r0``)
ports                     0.25 ns    the windows of ``syn/constraint.sdc``: ``timepulse_i`` to its
                                     first flop within -50 to +100 ps, the modulator clocks 0 to
                                     150 ps after the clock, held by the layouts (``make pnr``)
total                     19.63 ns   within the 20 ns by 0.37 ns
========================  =========  ==============================================================

The simulations take ideal ports. In the chip a record's instant moves later with the modulator clock
edges, which leave 0 to 150 ps after the clock, and with the sampling instant of the timepulse, which
lies 50 ps before to 100 ps after the clock, so the ports add -0.05 to +0.25 ns.

The chain's bound is the largest difference between the tone fit of a block of records and the traced
grid error of the same records (verification.rst) over r = 0 to 4, linear banks of 64 and 256 taps, a
minimum-phase bank and both offsets, at 1 ms to 4 ms pulses. The largest is at r = 2 and -50 ppm, the
next 0.83 ns at r = 4 and -50 ppm, and every other run stays within 0.63 ns. The pair's
share at r = 4 comes from the settings of the interface document (mu_delay 14), which were chosen to
bring it from 0.43 ns to 0.20 ns. Over longer runs of the estimator's bench the worst 2,000-tick window
of B reaches 0.45 to 0.68 ns (pair.rst), and at the top level B is 0.69 ns off on the records of
``make long-top_pair_target_r4`` shortly after the quick steps hand over to the r = 4 settings. Either
makes the pair's share 0.34 ns and the total 19.77 ns.

The bound at each rate takes the grid's 18.28 ns, the largest chain peak of that rate's timing runs,
half of the pair's residual and the ports' 0.25 ns. The pair's share is 0.20 ns (the estimator's bench at r = 0, the largest
outside r = 4) up to r = 3, where r = 2 and 3 have no pair measurement of their own, and 0.34 ns at
r = 4 (the records of ``make long-top_pair_target_r4``). The chain peaks come from the ``top_timing_*``
runs of the present design (verification.rst).

====  ====================  ===========  ========
r     Chain peak            Pair share   Total
====  ====================  ===========  ========
0     0.43 ns               0.20 ns      19.16 ns
1     0.44 ns               0.20 ns      19.17 ns
2     0.90 ns               0.20 ns      19.63 ns
3     0.58 ns               0.20 ns      19.31 ns
4     0.83 ns               0.34 ns      19.70 ns
====  ====================  ===========  ========

The grid's 18.28 ns comes from the 24 h drift onset at the tracking defaults of timebase.rst
(w0 = 0.040), whose lower loop noise outweighs the larger onset error. It is the worst peak over eight
seeds of each of the three runs that share the grid's budget (timebase.rst, Seeds), so the totals above
are those of the worst seed. The onset's peaks over its seeds lie between 16.03 and 18.28 ns, so the
margin of 0.22 ns to the servo's share is that of the worst of eight seeds, and a ninth seed can still
exceed it.

Records and settling
--------------------

Every channel sample of one record carries the tag of the record's last tick. The framer takes the
label, the index and the LOCKED, HOLDOVER, SLEWING and STEP flags from it.

H6 and the final filter start a generation from windows that hold nothing of it. H6 output m of a
generation (made at tick 2m + 1) has a complete window for m >= 15, and final filter output p (record p)
for 2p + 1 - (L - 1) >= 15, that is p >= L / 2 + 7 = ``GridSpan(L)`` for a bank of L taps. SETTLING is
therefore set on the records of a generation from its first record up to, and not including, the first
record that is at least ``GridSpan(L)`` records after the first one (dropped records count) and whose
INVALID flag is clear. INVALID covers the part of the lead and the refill of the local stages that the
resampler sees.

PTP mode
--------

With TIME_SOURCE = 1 the grid follows the PTP clock of the PTP document instead of the timepulse and the
servo. The clock's pulse generator marks every boundary of the pulse period on the PTP time scale, and
the time base turns each generator pulse (``ptp_pulse_t``) straight into an interval context. Between two
boundaries the PTP clock advances by one addend every cycle, so it is linear in local time, and the
context describes that line exactly up to the roundings given under `PTP error budget`_. The acceptance
window, the glitch count, the stand-ins, holdover, the slew and the servo loop are not used.

The addend in force from the crossing on is A = 2 x 2^32 + ``addend``, in 2^-32 ns per cycle
(625 x 2^24 nominal). A local period is 400 cycles, so a base tick of 62.5 us of PTP time is
156.25 / a local periods with a = A / 2^32 in ns per cycle, that is 625 x 2^78 / A in units of 2^-48
periods (64 periods at the nominal addend). A remainder of p ns of PTP time is p x 2^64 / (400 A) in
units of 2^-32 periods.

Reciprocal of the addend
^^^^^^^^^^^^^^^^^^^^^^^^

The time base holds

   R = floor(2^94 / (25 x A))

which has 57 bits (2^56 <= R < 2^57 for every legal addend, 75,557,863,725,914,323 at the nominal
addend). It is formed by restoring division of 2^94 by the 38-bit divisor 25 x A, with no divide operator.
Each of the 57 quotient bits takes two cycles, because the 39-bit trial subtraction is split into its low
32 bits and the rest, so the division takes 114 cycles. R is formed again for the first pulse
after TIME_SOURCE becomes 1 and for every pulse whose ``addend`` differs from the one that the held R was
formed for. From R:

   v = floor((15,625 x R + 2^15) / 2^16)

   pc = floor((p x R + 2^33) / 2^34)

where p is the pulse's signed ``remainder``. v is the tick length in Q8.48 and lies between 0.73 units
of 2^-48 periods below and 0.50 above 625 x 2^78 / A. It is exactly 64 x 2^48 at the nominal addend. pc is
the remainder in 2^-32 periods, within 0.53 units of p x 2^64 / (400 A), and the product p x R has at most
86 bits.

Crossing position
^^^^^^^^^^^^^^^^^

The pulse gives ``period`` and ``phase`` of the crossing cycle and ``delta``, the crossing instant before
the edge that begins that cycle, in 2^-24 cycles (25 bits, one of them an integer bit). The position of
the crossing is

   df = floor(delta x PhaseToFrac / 2^24)

   t = (period x 2^32 + phase x PhaseToFrac - df) modulo 2^64

which is the GPS formula of `Pulse position`_ with df in place of ``HalfCycleFrac``. In GPS mode the
true edge is taken half a cycle before its slot on average, and here the generator gives the exact
distance.

PTP context
^^^^^^^^^^^

Every generator pulse that the time base takes gives one context, pushed no later than 2,000 cycles
after ``ptp_pulse_valid_i``:

================  =================================================================================
Field             Value
================  =================================================================================
position          (t - pc) modulo 2^64
tick_length       v
drift             0
slew              0
slew_rate         SLEW_RATE at the push
slew_limit        SLEW_LIMIT at the push
base_ticks        P = 16 x ``pulse_period_ms`` of the configuration active after the pulse
label             the epoch label of the applied configuration when an apply took effect at this
                  pulse, otherwise the pulse's ``label``
generation, run   of the configuration active after the pulse (after an apply at this pulse)
epoch             an apply took effect at this pulse
locked            the pulse's ``synchronized`` bit
holdover          0
step              the pulse's ``step`` bit
================  =================================================================================

The epoch label is the pulse's ``label``, or its ``grid_label`` when the apply changed the pulse period
(interface document, PTP registers). The contexts pass the token generator by the rules of `Grid
tokens`_ unchanged. With zero drift and slew every tick of an interval has the tick length v, the
position of base offset kf is position + floor(kf x v / 2^32), and SLEWING is never set. LOCKED follows
the synchronized bit that the host writes, and HOLDOVER is clear.

PTP steps
^^^^^^^^^

A step of D ns applied at a crossing is split as D = q x P_ns + p, with P_ns the pulse period in ns (Step
split in the PTP document), and the pulse carries the label L + q, the remainder p and the step bit. The
interval that the pulse starts begins pc before the crossing instant (after it when p is negative), and
its ticks lie on the stepped PTP time scale extended with the new addend, so its tick m lies m base ticks
after boundary L + q of the stepped clock.

The interval before is complete, with its 4N ticks on its own context, and the labels jump from L - 1 to
L + q. With q = 0 the tags stay contiguous. A negative p leaves abs(p) of local data without records. A
positive p starts the new interval before the crossing, so its first ticks use again the last pc of
local data, and outputs whose inputs are no longer held in the resampler's history are marked INVALID.
A negative q repeats labels. The step bit marks the ticks around the step by the StepSpan rule of `Grid
tokens`_. This is the behaviour of a stepped return in GPS mode.

Period change
^^^^^^^^^^^^^

An apply that changes the pulse period in PTP mode takes effect only at a pulse that is a boundary of the
new period and applies no step (interface document). The generator switches to the new period at that
epoch. Its context has the new base ticks and the label ``grid_label``, in the numbering of the new
period, and the next pulse is the next boundary of the new period, labelled ``grid_label`` + 1.

Source change
^^^^^^^^^^^^^

TIME_SOURCE changes only while the data path is stopped and no apply is armed. From the cycle after
``time_source_i`` changes, the time base takes pulses only from the new source. The first PTP context is
that of the first generator pulse after the change, formed like every other with a new R. Its run flag
is that of the configuration after the pulse, clear unless an apply at that pulse sets RUN, and the first
running interval begins at the epoch of the apply that sets RUN. A pulse
whose context is still being formed when the change comes completes in the mode it started in, and
carries run clear.

PTP error budget
^^^^^^^^^^^^^^^^

Within each interval the PTP clock is exactly linear in local time with the addend of the context, so the
grid matches the PTP clock's grid up to these roundings:

======================================================  ==============  ===============================
Source                                                  Bound           Where
======================================================  ==============  ===============================
``delta`` from the nominal reciprocal of the addend     1.22 ps         0.0005 of a cycle at 500 ppm
floors of ``delta`` and df, PhaseToFrac in df           0.5 fs
phase x PhaseToFrac                                     0.022 ps        as in GPS mode
pc                                                      0.12 fs         0.53 units of 2^-32 periods
v                                                       0.041 ps        0.73 units of 2^-48 periods a
                                                                        base tick over 16,000 ticks
position of base offset kf                              0.23 fs         floor
total                                                   1.3 ps
======================================================  ==============  ===============================

These are computed from the formulas above. The chain (0.90 ns) and the pair's share (0.20 ns, 0.34 ns
at r = 4) of `Timing budget`_ do not depend on the time source, and the servo's share does not arise, so
a record lies within 1.2 ns of the PTP clock's grid at every rate with ideal ports, and within 1.4 ns
with the modulator clocks' window of 0 to 150 ps, inside the +/-20 ns target by more than 18.6 ns. At 1 s pulses every base tick of ``make test-timebase_ptp_ppm`` lies within 0.131 ps of the PTP
clock (+50 and -50 ppm, 0.01 ppm/s, the host servo steering the addend), and at the top level the tone
fit of the records of ``make long-top_ptp_run_c1`` lies within 0.07 ns of the PTP clock's grid
(verification.rst). The error against the master's time depends on the host's servo and the network and
is measured, not bounded: -0.59 ns mean and 17.52 ns peak on the locked records of that run.

Host sequence
^^^^^^^^^^^^^

The host runs IEEE 1588 as a two-step, delay request-response slave. While the data path is stopped it
sets the clock to the master's time (PTP_SET_*, PTP_COMMAND), enables both capture inputs in
PTP_EVENT_ENABLE and writes TIME_SOURCE = 1. It then starts the data path with an apply at the label of a
boundary, (S x K + n) modulo 2^32 for boundary n of second S with
K = 1,000 / ``pulse_period_ms``. Each exchange gives four times:

==  =====================================================================
t1  the Sync's send time, from the Follow_Up
t2  the capture entry of input 0 for the Sync's reception
t3  the capture entry of input 1 for the Delay_Req that the host sends
t4  the Delay_Req's reception time, from the Delay_Resp
==  =====================================================================

With a symmetric path the offset of the PTP clock from the master and the mean path delay are

   offset = ((t2 - t1) - (t4 - t3)) / 2

   delay = ((t2 - t1) + (t4 - t3)) / 2

The host pairs capture entries with its frames by keeping, per input, the event frames in the order in
which the PHY marked them. Entries are read in FIFO order. Before an entry is matched, the host skips
``lost0`` frames of input 0 and ``lost1`` frames of input 1, the counts that the entry carries, and then
matches the entry with the next frame of its own input. Every later entry is then paired with the right
frame, even when losses of both inputs are mixed.

A PI servo in the host steers the clock once a pulse, after the PULSE interrupt. When abs(offset) is
above its step threshold, it writes PTP_STEP = -offset in whole ns (at most 1 s a step) and clears its
integral. Otherwise it adds Ki x offset to the integral y_i, forms y = Kp x offset + y_i (a relative
frequency correction) and writes PTP_ADDEND = 0x7100_0000 - round(y x 625 x 2^24), limited to 0x70B0_0000
to 0x7150_0000. Both take effect at the next boundary, together with PTP_SYNC. Exchanges whose t2 or t3
was taken before the boundary that applied a step (PTP_APPLIED) are on the old time scale, and the host
drops them. PTP_SYNC is set once abs(offset) has stayed within the host's bound for a number of
exchanges, and cleared at a step or when the offset leaves the bound, so LOCKED on the records reflects
the host's judgment from the next boundary on. The gains, the step threshold and the bound are the
host's.
