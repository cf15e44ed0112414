Pair estimator and combiner
===========================

``btm_pair`` turns the two modulator streams of each channel into one channel stream at 2 fs. It sits
between H6 and the final filter, so every change of source it makes is smoothed by the final filter. It
contains two parts. The estimator (``btm_pair_lms``) runs a normalized LMS loop per channel that
estimates the residual delay and gain of stream B against stream A. The delay goes back to the
resampler as B's trim, and the gain g is applied to B here. The combiner (``btm_pair_combiner``)
starts a channel with stream A alone and marks its samples as pair settling. Once the estimator reports
the channel converged, the combiner moves to the average (A + gB) / 2 through a linear crossfade. It
falls back to one stream when the other is flagged unstable or when the two disagree for too long, and
after a modulator reset it starts again with A alone.

With one modulator per channel (NumModulators = 1) the unit has no estimator and passes stream A
through, with the source field at A alone and the settling bit clear. The build parameter Estimator = 0
leaves the estimator out of a two-modulator build: g is then one, the trim reads zero and the
convergence of each channel comes from ``converged_i``. The combiner's own testbench uses it.

The combiner keeps its per-channel state in a single-port RAM of C words of 51 bits. The estimator keeps
a history RAM of C words of 147 bits and a loop RAM of C words of 222 bits, both single-port, plus
read-only copies of the gain and the readouts and the two slots of published trims in five small
two-port arrays. All are behind
``btm_ram_sp`` and ``btm_ram_1r1w``. The unit takes one stream sample per cycle.

Ports and parameters
--------------------

=============  =======  ========  ==================================================================
Parameter      Default  Range     Meaning
=============  =======  ========  ==================================================================
NumChannels    128      1 to 128  channels C
NumModulators  2        1 or 2    modulators per channel M, S = C x M streams
Estimator      1        0 or 1    the estimator is built (M = 2 only)
=============  =======  ========  ==================================================================

====================  ===  ====================  ==================================================================
Port                  Dir  Type                  Use
====================  ===  ====================  ==================================================================
clk                   in   logic                 clock
rst_ni                in   logic                 synchronized reset, active low
cfg_i                 in   ``cfg_t``             only ``run`` is used
cfg_gen_i[2]          in   ``cfg_t``             rate of each generation, for the trim step
pair_cfg_i            in   ``pair_cfg_t``        crossfade length, disagreement limit and time
lms_cfg_i             in   ``lms_cfg_t``         estimator settings (``btm_pair_pkg``)
converged_i           in   C bits                channel c converged, used only when Estimator = 0
in_valid_i            in   logic                 input sample valid
in_i                  in   ``grid_sample_t``     S streams per tick, channel order, A before B
in_ready_o            out  logic                 input sample accepted
health_stream_o       out  8 bits                stream whose modulator health is read
health_i              in   4 bits                health of that stream one cycle later, lower is healthier
out_valid_o           out  logic                 output sample valid
out_o                 out  ``channel_sample_t``  one sample per channel per tick, channel order
out_ready_i           in   logic                 output sample accepted
fallback_o            out  logic                 strobe per fallback on disagreement
trim_rd_en_i          in   logic                 the resampler reads the trim of a channel
trim_rd_channel_i     in   7 bits                channel whose trim is read
trim_rd_tick_i        in   16 bits               resampler tick of the read, within the run
trim_o                out  28 bits signed        B's published trim in 2^-24 periods, two cycles after the read
readout_rd_en_i       in   logic                 the host reads an estimator value of a channel
readout_rd_channel_i  in   7 bits                channel that is read
readout_rd_select_i   in   2 bits                0 trim, 1 gain, 2 status, 3 reads zero
readout_o             out  32 bits               the value, two cycles after the read
overrun_o             out  logic                 design-error strobe, never raised
====================  ===  ====================  ==================================================================

Both streams follow the valid/ready rules of the block. The stream number of input sample n of a tick
is n, so stream 2c is A and stream 2c + 1 is B of channel c. The output carries the channel number, the
sample, the flags, the pair status, and the generation and time tag of stream A. The trim and readout
ports can be read in any cycle. A readout returns the value written by the last write-back that
completed before the read cycle, or the start values during a clearing sweep (Readouts below), and a
trim read returns a published value (Trim publication below).

Estimator
---------

The estimator works on the pairs (A, gB) that the combiner forms, one per channel per tick, where gB
is B after the resampler (evaluated with the channel's current trim) and after the gain. It keeps, per
channel, the last two A samples and the last four gB samples, so that every quantity of a pair is taken
at the sample two ticks back (the centre of the derivative):

* the error e = A - gB,
* the derivative of gB from the five-tap central difference -1, 8, 0, -8, 1 (divided by 16),
* the smoothed energy P of gB and the smoothed energy Pd of its derivative,
* the gain update g += mu_g x e x gB / P and the trim update trim += mu_d x e x dgB / Pd.

Because the history holds gB rather than B, the derivative already carries the gain, so the trim update
needs no division by g. P and Pd are normalized by their leading one (a shift), never divided. An
update is made only when both streams are healthy, the history is full, P and Pd have settled after the
channel's start (Scaling and stability), and P lies above the energy threshold. The trim moves only when Pd also lies above the slope threshold, because a signal without
high-frequency content gives no delay information. A positive trim evaluates B later, so it compensates
a B that lags A.

Estimator arithmetic
^^^^^^^^^^^^^^^^^^^^

All values are integers. floor rounds towards minus infinity, shifts of signed values are arithmetic,
clamp(x, lo, hi) limits x to the range, sat24 clamps to -2^23 to 2^23 - 1, and log2f(x) is the position
of the leading one of x (0 for x = 0). Products are exact.

The state of a channel:

=============  ==========  ================  ==================================================
Field          Width       Start value       Content
=============  ==========  ================  ==================================================
a1, a2         24 s each   0                 A one and two ticks back
h1 to h4       24 s each   0                 gB one to four ticks back
fill           3 u         0                 samples in the history, 0 to 4
P              31 u        0                 energy of gB
Pd             31 u        0                 energy of the derivative
age            16 u        0                 pairs with a full history since the channel started
R              31 u        2^31 - 1          smoothed normalized error power
V              32 s        0                 smoothed trim step
count          16 u        0                 ticks with R and V within their limits
converged      1           0                 the channel is converged
g              32 s        2^30              gain, Q2.30
trim           32 s        0                 trim in 2^-28 periods
=============  ==========  ================  ==================================================

For a pair of A, gB (24-bit), flags fa and fb (the unstable flags of the two samples) and the rate r of
the pair's generation:

1. If fa or fb is set, the history, P, Pd, age, R, V, count and converged take their start values, g
   and the trim keep theirs, and the pair ends here.
2. With the stored history:

   ==============  ========================================================================
   Quantity        Definition
   ==============  ========================================================================
   c               h2
   e               sat24(a2 - h2)
   d               8 (h1 - h3) - (gB - h4)
   s               sat24(floor(d / 16))
   ==============  ========================================================================

3. If fill = 4:

   ==============  ========================================================================
   Quantity        Definition
   ==============  ========================================================================
   age             min(age + 1, 65535)
   sh              min(energy_shift, log2f(age)), with the new age
   P               P + floor((min(floor(c^2 / 2^15), 2^31 - 1) - P) / 2^sh)
   Pd              Pd + floor((min(floor(s^2 / 2^15), 2^31 - 1) - Pd) / 2^sh)
   kp, kd          log2f(P), log2f(Pd), of the new values
   energy_ok       age >= 2^energy_shift and P > energy_threshold
   slope_ok        energy_ok and Pd > slope_threshold
   ==============  ========================================================================

   and, if energy_ok:

   ==============  ========================================================================
   Quantity        Definition
   ==============  ========================================================================
   dg              clamp(floor(e x c x 2^16 / 2^(kp + mu_gain + 1) + 1/2), -2^20, 2^20)
   g               clamp(g + dg, 0x3000_0000, 0x5000_0000)
   t               max(kd + mu_delay + 4 - r, 0)
   dt              clamp(floor(e x s x 2^24 / 2^t + 1/2), -2^24, 2^24) if slope_ok, else 0
   trim            clamp(trim + dt, -2^31, 2^31 - 1)
   q               min(floor(e^2 x 2^25 / 2^kp), 2^31 - 1)
   R               R + floor((q - R) / 2^metric_shift)
   V               V + floor((dt - V) / 2^metric_shift + 1/2)
   count           min(count + 1, 65535) if \|V\| <= m x update_limit and R <= m x residual_limit,
                   else 0, with m = 2 if the channel was converged before this pair, else 1
   converged       count >= converge_count
   ==============  ========================================================================

   Without energy_ok only P, Pd and age are stored. g, the trim, R, V, count and converged keep
   their values, so a quiet channel stays converged.
4. The history shifts: a2 = a1, a1 = A, h4 = h3, h3 = h2, h2 = h1, h1 = gB, and fill = min(fill + 1, 4).

The values seen outside are G = floor(g / 2^8) (24 bits, Q2.22) and the live trim floor(trim / 2^4)
(28 bits, 2^-24 periods), which is what the estimator publishes for the resampler.

Gain on B
^^^^^^^^^

The combiner applies G to every B sample before any other rule:

   gB = sat24(floor((G x B + 2^21) / 2^22))

and sets the clip flag of the B sample when the value saturates. G is read from the gain copy when B
is accepted, so every B sample of a tick uses the gain written back by the previous tick.

Trim publication
^^^^^^^^^^^^^^^^

The resampler reads B's trim for every token, but the estimator runs behind it by a number of ticks
that depends on backpressure downstream. The trim therefore changes for the resampler only at block
boundaries, two blocks after the estimator publishes it, and the value used for a sample is fixed by
the sample stream alone. Grid time (section Pair trim) defines runs, the tick numbering on both sides
and the block rule. The estimator's side is as follows.

* The pair unit numbers its ticks n from 0 at the first tick accepted after ``cfg_i.run`` rises and
  goes on across generation and rate changes.
* Block b is ticks 16 b to 16 b + 15 (K = ``PairBlock`` = 16). When the pair of channel c of tick n
  is written back and n mod 16 = 15, the channel's new live trim floor(trim / 2^4) is written into
  slot floor(n / 16) mod 2 of the channel, flagged pairs and pairs below the threshold included.
* A trim read of channel c with tick index m returns slot bit 5 of m two cycles later, that is the
  value published at the end of block floor(m / 32) - 2. Reset and a rise of ``cfg_i.run`` clear both
  slots along with the trim, so blocks 0 and 1 of a run read 0, and a read issued during the clearing
  sweep returns 0.

The rule needs the lead lambda = floor(m / 2) - q_c of a read to stay within 0 <= lambda <= K, where q_c
is the number of ticks of the run whose pair of channel c has been written back. The lower end holds
because pair tick p needs resampler tick 2p + 1, which has not started while its token is checked. The
upper end follows from the storage between the two units, counted in samples when the resampler
checks token m:

* token m - 1 has started, because the token register takes token m only after that, and token
  m - 2 has issued its last tap;
* of the outputs of tokens up to m - 2, at most 4 are still in the resampler's pipeline and output
  queue (queue entries plus streams in flight stay below 4 when a stream starts) and at most 2 in H6's
  input queue;
* H6 starts a job only with room on its grid output, so at most 6 H6 outputs are made or owed and not
  yet taken by the pair unit;
* the pair unit takes the first sample of tick q + 1 only after every pair of tick q is written back,
  so it has taken at most (q + 1) S samples.

The first (m - 1) S outputs contain floor((m - 1) / 2) S odd-tick samples, each of which becomes an H6
output, so the pair unit has taken at least floor((m - 1) / 2) S - 12 samples and q_c >=
floor((m - 1) / 2) - 1 - floor(12 / S). Hence lambda <= 2 + floor(12 / S), which is 8 at C = 1 and 2 from
C = 7 on. K = 16 leaves a margin of 8 ticks, and the checker asserts lambda < K for every read, that a
read never finds its block published already, and that block b - 2 is published when block b is read.

Scaling and stability
^^^^^^^^^^^^^^^^^^^^^

P follows the mean of c^2 / 2^15 and 2^kp <= P < 2^(kp + 1), so the gain update is mu x e x c divided
by the mean of c^2, times a factor between 1 and 2, with mu = 2^-mu_gain. For a gain error dg the error
is e = dg x c, and the loop closes by a fraction between 2^-mu_gain and 2^(1 - mu_gain) of the error per
tick.

For the trim, s is 0.75 times the derivative of gB per 2 fs sample within the passband, and one 2 fs
sample is 128 x 2^r modulator periods, which the shift r takes into account. A residual delay of tau
samples gives e = tau x gB', so the trim loop closes by a fraction between 1.33 x 2^-mu_delay and
2.67 x 2^-mu_delay of the residual per tick (up to 3 x 2^-mu_delay at the passband edge, where the
five-tap derivative falls short of the true one).

A trim update made with the pair of tick n is published at the end of its block and reaches the
resampler 17 to 32 ticks after n. H6 adds about 7.5 ticks to the centre of its window, and the estimator
takes every quantity two ticks back, so the total loop delay L lies between about 27 and 42 ticks. With
a closing fraction G per tick, the loop is stable while G x L < 1.5, and it settles without overshoot
while G x L < 0.37. The default mu_delay = 8 (G up to 0.012) gives G x L below 0.5 at the longest delay,
so the loop is stable with a margin of three and barely overshoots. The testbench models H6 by a delay
of 8 ticks, and of 16 in pair_lms_latency. Here and in the rest of the document a binary "run by hand"
is the bench binary that the named make target builds, started outside make with the plusargs given.
These runs are not make targets, and their full command lines and logs are not kept in the repository.
The binary of ``make test-pair_lms_converge``, run by hand with +mu_delay=6 +update_limit=131072, still
converges but leaves 1.6 ns of worst delay residual, against 0.5 ns with +mu_delay=7 +update_limit=32768
and 0.4 ns at the defaults.

A channel starts with P, Pd and age at zero after reset, at a rise of ``cfg_i.run`` and after a
flagged pair. The first pair with a full history sets P and Pd to its own energies (sh = 0), and the
shift then grows by one each time age reaches a power of two, so P and Pd follow the mean over the
pairs seen so far until the shift reaches energy_shift. No update is made before age reaches
2^energy_shift, because the first estimates rest on a few samples and an update normalized by too small
an energy can be many times too large. Without this rule the updates of the first ticks were
normalized by energies still rising from zero, and the publication delay let them accumulate before
the loop saw them, so the trim overshot (368 ns for a skew of 300 ns in ``make test-pair_lms_converge``
and 734 ns with the larger steps of ``top_pair_short``). A restart after a flagged pair keeps the trim
and holds its updates in the same way. The hold delays convergence by 2^energy_shift ticks (64 at the
defaults). With the rule the trim peaks at 300.3 and -300.2 ns for skews of +300 and -300 ns in
``make test-pair_lms_startup`` (-529 ns without it), and at 300.3 and -300.1 ns at r = 4 in
``make test-pair_lms_startup_rate4``, where a restart moves it by at most 0.4 ns. Larger steps make the
loop itself overshoot, because G x L then exceeds the bound above. The binary of
``make test-pair_lms_startup``, run by hand with +mu_delay=7 +metric_shift=4 +update_limit=16384 (the
steps of ``top_pair_short`` apart from mu_gain), peaks at 371 and -309 ns, against 556 and -889 ns
without the rule.

The trim noise from the modulators' own noise, in periods, grows with the length of a sample, so at
slow rates the step must be smaller. Every halving of mu gives about 1.4 times less noise. The
values tested are mu_delay = 8 at r = 0 and mu_delay = 14 at r = 4, where a channel reports
convergence from 300 ns after 56,000 to 92,000 ticks (2 to 3 minutes, Convergence below).

At r = 4 the residual is loop noise with a correlation time of about 1 / G ticks (1,300 to 2,200
ticks at mu_delay 12, 3,200 to 8,300 at mu_delay 14), so the mean over a window of 2,000 ticks is
not a bias. Over 150,000 to 200,000 ticks after settling, in the binary of
``make test-pair_lms_rate4`` run by hand with +measure_ticks and seeds 12 and 31, the long-run mean
stays within 0.12 ns of zero at every step, while the worst residual of a 2,000-tick window varies
as follows:

==========  ==================  ====================  ====================
mu_delay    Standard deviation  Median window worst   Largest window worst
==========  ==================  ====================  ====================
12          0.36 to 0.41 ns     0.57 to 0.61 ns       1.19 to 1.48 ns
13          0.24 to 0.28 ns     0.35 to 0.39 ns       0.80 to 1.04 ns
14          0.14 to 0.21 ns     0.19 to 0.24 ns       0.45 to 0.68 ns
15          0.09 to 0.15 ns     0.10 to 0.17 ns       0.25 to 0.43 ns
==========  ==================  ====================  ====================

With mu_delay 15 and the limit scaled to 64 (metric_shift 8 and converge_count 16,384), no channel
had converged by tick 102,000 in the binary of ``make test-pair_lms_rate4`` run by hand with seeds 12
and 31, and with a count of 8,192 the traced V would have converged three of the four channels, after
tick 91,000. So r = 4 uses mu_delay 14.

At slow rates the host therefore brings the loop in with larger steps and writes the rate's own
settings once the channel has converged. The largest steps that keep G x L within the stability bound
are mu_delay 7 and mu_gain 4. With energy_shift 4 (a start-up hold of 16 ticks), metric_shift 3,
update_limit 16,384 and converge_count 32 the trim comes within 1.5 ns of a 300 ns skew in about 200
ticks at any rate, after an overshoot of a few percent (311.3 ns at tick 136 at r = 4 in
``make long-top_pair_target_r4``), because these steps exceed the bound for a monotonic approach. The
channel then converges, and a crossfade of 16 samples takes it into the average. The host then writes the
settings that the interface document gives for the rate (at r = 4 mu_gain 6, mu_delay 14,
energy_shift 6, metric_shift 8, update_limit 128 and converge_count 16,384). g, the trim and the
history are kept, and the updates made with the larger steps reach the resampler within 32 ticks. Note
that a converge_count above the channel's count clears the converged bit at the next pair until the
count has run out again. The combiner keeps the average meanwhile, because ``conv`` only decides the
entry into the crossfade.

Convergence
^^^^^^^^^^^

V is the running mean of the signed trim steps. While the loop still moves the trim, V is about G x
(remaining error), while its noise averages out, so update_limit sets the remaining error at which
counting starts: update_limit = G x E with E the acceptable remaining error in 2^-28 periods. The
default 8,192 corresponds to about 6 ns at mu_delay = 8, and with a smaller mu the limit shrinks by the
same factor (128 at mu_delay 14). The update of V is rounded, so V follows the mean step without a bias
of its own, but its noise does not shrink with the step. With metric_shift 8 and mu_delay 14, V settles
at a mean of -3.3 to 4.7 with a standard deviation of 34 to 41 between ticks 60,000 and 100,000, so the
limit of 128 lies about three standard deviations out, and noise still clears a running count now and
then (one to six counts of more than 1,000 ticks per channel before it converged at 16,384). This was
measured in 18 channels, with the binaries of ``make test-pair_lms_rate4`` (seeds 12, 31, 41, 42 and 43)
and ``make test-pair_lms_startup_rate4`` (seeds 25, 32, 44 and 45) run by hand with +trace_every=1. The
count and the flag follow from V and R alone, so each count below was evaluated on the traced values of
these runs up to tick 100,000, outside the repository, and the runs made with a count of 16,384 reported
the same ticks.

==============  =========  =================  ================
converge_count  Converged  Converged at tick  Residual then
==============  =========  =================  ================
8,192           18 of 18   46,108 to 57,910   -1.37 to 0.96 ns
16,384          18 of 18   55,925 to 91,728   -0.34 to 0.57 ns
32,768          12 of 18   72,309 to 99,497   -0.36 to 0.31 ns
==============  =========  =================  ================

After convergence \|V\| stayed below 180, within the limit of 256 that applies to a converged
channel (below), and no channel lost the flag. The settings at r = 4 are therefore update_limit 128
and converge_count 16,384, so counting starts once G x E lies within 128. A count of 32,768 is not
reached by a third of the channels within 100,000 ticks, and one of 8,192 lets a channel report
convergence up to 1.4 ns from the skew.

R is the error power relative to the signal power, in units of about 2^-40. It rejects a gain mismatch
and a gross delay error, and it keeps a channel whose gain is held at a limit from ever converging.
The count then has to outlast the loop's settling, so converge_count should be several times 1 / G
(1,024 by default, 16,384 at mu_delay = 14, where the count runs for two to five time constants). Once
converged, a channel keeps counting while V and R stay within twice their limits, so noise near a
limit does not toggle the flag.

Instability and restart
^^^^^^^^^^^^^^^^^^^^^^^

A pair with either unstable flag set makes no update and clears the channel's history, energies and
convergence, but keeps g and the trim, because a reset pulse does not change the modulators' relative
delay or gain. The combiner meanwhile uses the healthy stream. When the flag clears, the combiner
restarts the channel (A alone, settling set), and the estimator starts from an empty history with the
kept g and trim, and holds its updates for 2^energy_shift pairs as at a start. It reports convergence again after R has decayed and the count has run out, about
1,000 ticks at the defaults. A flag that appears while the trim is still converging freezes the trim
where it is, so the restart resumes from there.

Settings
^^^^^^^^

``lms_cfg_i`` is taken one cycle later, and a change applies from the next pair.

================  ======  ========  =================================================================
Field             Bits    Default   Meaning
================  ======  ========  =================================================================
mu_gain           4       6         gain step 2^-mu_gain
mu_delay          4       8         trim step 2^-mu_delay
energy_shift      4       6         time constant of P and Pd, start-up hold, 2^energy_shift ticks
metric_shift      4       6         time constant of R and V, 2^metric_shift ticks
energy_threshold  31      2,048     P above this enables updates (2,048 is about -60 dBFS of noise)
slope_threshold   31      256       Pd above this enables trim updates
update_limit      31      8,192     limit on \|V\|, 2^-28 periods per tick
residual_limit    31      16,384    limit on R (about -76 dB of error relative to signal)
converge_count    16      1,024     ticks within both limits before the channel is converged
================  ======  ========  =================================================================

Readouts
^^^^^^^^

The readout port returns, two cycles after the read, for the channel and selection of the read:

======  ============================================================================================
Select  Value
======  ============================================================================================
0       live trim floor(trim / 2^4), sign-extended to 32 bits (2^-24 periods)
1       G, sign-extended to 32 bits (Q2.22, one is 0x0040_0000)
2       status, bit 0 converged, 1 energy_ok, 2 slope_ok, 3 flagged (of the last pair), 31:4 zero
3       zero
======  ============================================================================================

A readout issued while the clearing sweep runs, or in the cycle in which ``cfg_i.run`` rises, returns the
start values (trim 0, G = 0x0040_0000, status 0) whether or not the sweep has reached the channel. No
channel is updated before the sweep ends, so these are the values every channel holds from then on
until its first write-back. The choice is made by a flag registered with the read, so the readout keeps
its latency of two cycles.

Estimator pipeline
^^^^^^^^^^^^^^^^^^

The pair enters in the combiner's c1, and its channel's history is read in that cycle. The loop state is
read in e3, two cycles before its first field is used.

=====  =============================================================================================
Stage  Work
=====  =============================================================================================
e1     pair registered
e2     history arrives, new history written back, h1 - h3, gB - h4, a2 - h2, c x c starts
e3     loop state read, d, s and e, the products s x s, e x c and e x e start
e4     e x s starts
e5     loop state arrives, energy of c, age and sh
e6     P, e x c and e x e arrive, energy of s
e7     kp and energy_ok, Pd, e x s arrives
e8     gain step scaled, q, kd and slope_ok
e9     gain step rounded, trim step scaled
e10    g, R, trim step rounded
e11    trim, dt plus the rounding constant of V
e12    V input
e13    V
e14    count, converged and the new loop state
e15    loop state written back, with the gain and readout copies, the converged flag and, at a block end, the published trim
=====  =============================================================================================

Each multiply is 24 x 24 in three stages (two partial products, then the upper sum in two halves with
a registered carry). Pairs come at most every second cycle, so one multiplier forms c x c and then
s x s, and another e x c and then e x s. The estimator has three multipliers and the combiner one.
Each state RAM has one port, and a write-back that meets a read waits one cycle, as in the combiner.

A channel's next pair must find its previous write-back done, and the combiner's next gain read must
find the new gain. So after the last stream of a tick is accepted, ``in_ready_o`` stays low until the
combiner's stages up to c1 and every estimator stage are empty, which is 22 cycles after the last B
sample (23 when the final write-back waits). A tick therefore takes at least S + 22 cycles, about 278
at C = 128, against the 51,200 cycles of a tick at r = 0.

Registers
^^^^^^^^^

The settings are the host registers PAIR_LMS_STEP to PAIR_LMS_COUNT (0x0BC to 0x0D0), which drive
``lms_cfg_i`` directly, and the readouts go through PAIR_READ and PAIR_READ_DATA (0x0D4 and 0x0D8).
The interface document gives their layout.

Combiner state
--------------

=========  ====  ===============================================================================
Field      Bits  Content
=========  ====  ===============================================================================
source     2     0 A alone, 1 B alone, 2 average, 3 crossfade (``pair_source_e``)
settling   1     the pair has not converged since the channel started
from_b     1     the crossfade started from B alone
hold       1     a disagreement fallback waits for the channel's convergence to go low
a_bad      1     the unstable flag of the last A sample
b_bad      1     the unstable flag of the last B sample
acc        44    crossfade weight w (bits 31:0) during a crossfade, count (bits 43:28) and smoothed
                 difference E (bits 27:0) while averaging, zero otherwise
=========  ====  ===============================================================================

A channel starts in the start state: source A alone, settling set, every other field zero. The start
state is written into every channel by a clearing sweep after reset and when ``cfg_i.run`` rises.

Combining one pair
------------------

The A and B samples of channel c are combined once per tick, in the order below. a_bad and b_bad are
the unstable flags of the two samples, and ``conv`` is the channel's converged flag from the estimator
(``converged_i[c]`` when Estimator = 0), sampled one cycle after A is accepted. It is the flag written
back by the previous tick.

1. Restart. If a stored unstable flag was set and the new one is clear, for A or for B, the modulator
   has been reset. The channel returns to the start state before the rules below (source A alone,
   settling set, hold clear), and it does not enter a crossfade on this sample.
2. Hold. A set hold bit is cleared when ``conv`` is low.
3. Disagreement. D = \|A - gB\| as a 24-bit unsigned number. From the stored E and count (zero unless
   the source was the average), E' = E - floor(E / 16) + D and count' = count + 1 (saturating at
   65535) if floor(E' / 16) > ``disagree_limit``, else 0. E never exceeds 2^28 - 1.
4. Source. The new source follows the table below, from the source after step 1.
5. State. E' and count' are stored when the new source is the average, and cleared otherwise. The
   weight is stored when the new source is the crossfade, and cleared otherwise.

================  ===================================================================================
Condition         New source
================  ===================================================================================
both unstable     B alone if the source was B alone, otherwise A alone
A unstable only   B alone
B unstable only   A alone
A alone, B alone  the crossfade if ``conv`` is set, hold is clear and no restart happened (settling
                  clears and from_b records the origin), otherwise unchanged
crossfade         the average once the weight reaches 2^32, otherwise the crossfade
average           the stream with the lower health on a disagreement fallback (A on a tie), which
                  sets hold and strobes ``fallback_o``, otherwise the average
================  ===================================================================================

A disagreement fallback happens when the source was the average, neither sample is unstable,
floor(E' / 16) > ``disagree_limit`` and count' >= ``disagree_time``. A time of zero or one therefore
falls back on the first sample above the limit. Leaving the average because of instability keeps the
settling bit clear, because A and gB agree once the pair has converged. A fallback to B before
convergence keeps the settling bit set, so those samples are marked.

Hysteresis is left to the modulator interface, which keeps a stream flagged for its blanking time after
a reset pulse. The combiner returns to A on the first sample whose stored flag was set and whose new
flag is clear.

Combiner arithmetic
-------------------

Samples are 24-bit two's complement. gB is the B sample with the estimator's gain applied (see Gain on
B below).

================  ===================================================================================
Quantity          Definition
================  ===================================================================================
average           avg = floor((A + gB + 1) / 2), with the 25-bit sum, always within 24 bits
step              R = ceil(2^32 / L) with L = ``crossfade_length``, and L = 0 taken as 1
weight            w = R on the first crossfade sample, w + R on each following one
mix weight        q = floor(w / 2^16), 16 bits
origin            x = gB if from_b is set, otherwise A
crossfade output  y = x + floor(((avg - x) x q + 2^15) / 2^16)
================  ===================================================================================

With R = ceil(2^32 / L), (L - 1) x R < 2^32 <= L x R for every L up to 65535, so samples 1 to L - 1 of
a crossfade use the weights k x R, and sample L is already the average. A length of 0 or 1 moves to the
average at once. The crossfade output always lies between x and avg, so it never saturates and the
combiner sets no clip flag of its own. When the length register changes during a crossfade, the new
step applies from the next sample and the crossfade ends when the weight reaches 2^32.

The step is computed by a restoring division of 2^32 - 1 by L, one quotient bit per cycle, whose
quotient plus one is R. After reset and after every change of ``crossfade_length`` it takes 35 cycles,
and ``in_ready_o`` is low meanwhile.

================  ======================  ====================================================
New source        Sample                  Flags
================  ======================  ====================================================
A alone           A                       flags of A
B alone           gB                      flags of B, clip also set by the gain
average           avg                     OR of the flags of A and B
crossfade         y                       OR of the flags of A and B
================  ======================  ====================================================

The pair status of the output is the new source and the settling bit after the rules above.

Health
------

The unit reads the health of every input stream through the modulator interface's read port. It
drives ``health_stream_o`` with the stream number one cycle after accepting the sample and takes
``health_i`` in the next cycle. The two values of a channel are compared only on a disagreement
fallback.

Pipeline and flow control
-------------------------

=====  =============================================================================================
Stage  Work
=====  =============================================================================================
s1     input register, health address, gain read for stream B (issued in the cycle of the take)
s2     health and gain of the sample, A waits for its B, first partial products of G x B
m1     state read for the channel, G x B low half of the upper sum
m2     G x B high half of the upper sum
m3     rounding and saturation of gB
c1     restart test, A + gB + 1, A - gB and gB - A, the pair goes to the estimator
c2     average, E', weight w + R, avg - A and avg - gB
c3     disagreement test, new source and state, output selection
c4     state write-back, two 25 x 8 partial products of (avg - x) x q
c5     low sixteen bits of the product with the rounding constant
c6     x plus the rounded product, push into the output queue
=====  =============================================================================================

The crossfade product and the output register (c4 to c6) are placed in ``btm_pair_combiner_mix``, and
the state write-back of c4 stays in ``btm_pair_combiner``. An output leaves the queue 12 cycles after
its B sample was accepted, at the earliest. With one modulator the output is valid in the cycle after
the input was accepted.

The state RAM has one port. Each channel's state is read in m1 of its B sample and written back in c4.
A write-back that meets a read in the same cycle waits one cycle. Reads and write-backs each come at
most every second cycle, so a write-back never waits longer. After the last stream of a tick is
accepted, ``in_ready_o`` stays low for 6 cycles, so that the next tick's read of a channel always comes
after that channel's write-back. With the estimator the tick hold below is longer and covers this.

The output queue holds 8 samples (2 with one modulator). A sample is accepted only when the queue has
room for every output already in the pipeline, so the queue never overruns. ``in_ready_o`` is low
longer than the tick turnaround only in these cases:

* in reset, in the first cycle after reset, and during the clearing sweeps of C cycles after reset and
  after ``cfg_i.run`` rises;
* for 35 cycles after reset or a change of ``crossfade_length``;
* while the output queue is full, which only ``out_ready_i`` low can cause.

With ``out_ready_i`` high, the longest stretch of ``in_ready_o`` low is therefore max(C + 1, 35) cycles
after a reset, a start or a length change, and 23 cycles otherwise (6 without the estimator).

Run and reset
-------------

While ``cfg_i.run`` is low (sampled one cycle earlier), input samples are accepted and discarded and the
pipeline is emptied, but samples already in the output queue are still delivered. When ``cfg_i.run``
rises, the sweeps write the start state into every channel of the combiner and of the estimator, so
the gain returns to one, the trim and both of its published slots to zero, and the tick numbering
starts again. A reset empties the pipelines and the output queue and starts the same sweeps. Pairs
still in the estimator when ``cfg_i.run`` rises are dropped. A trim read while ``cfg_i.run`` is low
returns 0, because its tick belongs to no run of the estimator.

``overrun_o`` strobes if a sample is pushed into a full output queue. It is a design error and never
happens while the queue rule above holds.

Tests
-----

The combiner's testbench ``dv/unit/pair/tb_btm_pair.sv`` builds the unit with Estimator = 0. It drives
whole ticks with random gaps, answers the health port with one cycle of latency, applies random
backpressure and compares every output bit-exactly with a model written from this document
(``btm_pair_model_pkg``). Convergence, health and the pair settings change only between ticks, after the
unit has drained. The checker ``btm_pair_chk`` asserts the handshakes, the stream and channel order, the
ready-low bound, the state-RAM hazard and port rules, the range of the crossfade result and the output
queue bound.

The estimator's testbench ``dv/unit/pair/tb_btm_pair_lms.sv`` builds the whole unit. Each channel's A is
band-limited noise (48 tones of random phase from 0.005 to 0.225 of the 2 fs rate, -20 dBFS rms),
evaluated analytically in double precision. B is the same signal times B's gain, evaluated at
t + (trim - skew) / (128 x 2^r) samples, plus independent Gaussian noise of 8 LSB rms, and both are
rounded to 24 bits. The bench stands in for the resampler and H6. Its resampler reads the trim port
ahead of the estimator, each pair tick once with the index of one of its two resampler ticks, at a
lead drawn from 0 to 15 ticks before every tick (always 15 in pair_lms_lead). It compares every read
with the value published at the end of block b - 2, which it keeps from the model's trim at every block
end, and the B samples of pair tick n use the value read for tick n - 8 (n - 16 in pair_lms_latency),
which stands for H6. A model of this document (``btm_pair_lms_model_pkg``) computes gB, the estimator
state and, through the combiner model, every output. Every output, every trim read and all three
readouts of every channel are compared bit-exactly after every tick (every 7 to 50 ticks in the
back-to-back tests, where the reads in between take the expected value). The testbench counts the
deferred write-backs. ``pair_lms_c8`` defers history and loop state write-backs, and the smaller builds
defer only history write-backs. In the two sweep_readout tests the bench issues one readout per cycle
from the cycle in which reset ends or ``cfg_i.run`` rises, from the last channel down, so that about the
first half of them meet channels the sweep has not reached, and compares each with the start values. The
residuals are measured against the true skew and gain. The delay
residual is the model's trim minus the skew, and the gain residual is G x (B's gain) - 1. The checker
``btm_pair_lms_chk`` asserts that no pair of a channel enters before its previous write-back, that
pairs are spaced, that the deferred writes never meet a read, that g and the trim do not move for a
flagged pair, below the energy threshold or (the trim) below the slope threshold, that a flagged pair
clears convergence, that g stays within its limits, for every trim read while running that the
lead is below K and that the block read is neither published yet nor more than one block ahead of the
last publication, and that a readout of a channel the current sweep has not yet written, or issued in
the cycle of a start, returns the start values.

The cycle budgets in ``dv/unit/pair/unit.mk`` are about three times the counts below. Every test is run
by ``make test-NAME``, except pair_lms_s256, which is in the long tier (``make long-pair_lms_s256``).

==========================  ============  ===============================================================  ========
Test                        Build         Content                                                          Result
==========================  ============  ===============================================================  ========
pair_c1                     C = 1, M = 2  combiner, every tick meets the turnaround, 672 outputs           pass
pair_c5                     C = 5, M = 2  combiner, random input gaps and backpressure, 3,365 outputs      pass
pair_c5_stream              C = 5, M = 2  combiner, back-to-back input, sink always ready, 3,365 outputs   pass
pair_m1_c5                  C = 5, M = 1  pass-through, 448 outputs                                        pass
pair_lms_converge           C = 2         skews +300 and -300 ns, gains +0.5 and -0.5 %, 5,000 ticks       pass
pair_lms_latency            C = 2         as converge with H6 stood in by 16 ticks                         pass
pair_lms_rate4              C = 2         as converge at r = 4, mu_delay 14, 102,000 ticks                 pass
pair_lms_low_energy         C = 2         600 ticks at -75 dBFS (no update), then -20 dBFS                 pass
pair_lms_unstable           C = 2         B of channel 0 and A of channel 1 unstable while converging,     pass
                                          restart, B lost again after convergence, restart
pair_lms_limits             C = 2         -12 dBFS, skews of +/-2.5 periods, B gains 0.7 (g stops at       pass
                                          1.25) and 0.97
pair_lms_restart            C = 3         convergence, stop and start, reset in the middle of a tick       pass
pair_lms_back_to_back       C = 3         ticks back to back, each one held by the estimator               pass
pair_lms_backpressure       C = 3         20 % input gaps, sink ready 60 % of the cycles                   pass
pair_lms_c1                 C = 1         ticks back to back at one channel                                pass
pair_lms_c8                 C = 8         ticks back to back, loop write-backs wait for reads              pass
pair_lms_lead               C = 3         every trim read at a lead of 15 ticks, 15,045 reads              pass
pair_lms_generation         C = 2         generation and rate changes (r = 0, 1, 0) at ticks 1,203 and     pass
                                          2,703, off the block boundaries
pair_lms_startup            C = 2         skews +300 and -300 ns, peak trim read from the unit within      pass
                                          1.1 times the skew, restart after 50 unstable ticks within
                                          a tenth of the skew, 3,050 ticks and the target
pair_lms_startup_rate4      C = 2         as startup at r = 4, mu_delay 14, 141,050 ticks                  pass
pair_lms_read_at_publish    C = 2         trim reads of channel 1 in the cycle that writes back its last   pass
                                          pair of a block, 16 block ends: lead 0 (the block's own last
                                          tick) and the first tick of the next block
pair_lms_s256               C = 128       as converge at 256 streams, readouts every 25 ticks              pass
pair_lms_sweep_readout      C = 8         readouts in the sweeps after power-up, after a start and after   pass
                                          a reset, the last two following 300 ticks of a run
pair_lms_sweep_readout_c128 C = 128       as sweep_readout at 256 streams, after 200 ticks of a run        pass
==========================  ============  ===============================================================  ========

Measured residuals, worst over the measuring window (2,000 ticks after 3,000 ticks of settling, 2,000
after 100,000 at r = 4, and 1,000 to 1,500 ticks in the later tests), with the delay residual at the tick
where the channel first reported convergence:

======================  =======  ============  ==============  ===============  ============  ==========
Test                    Channel  Converged at  Residual then   Worst delay      Mean delay    Worst gain
======================  =======  ============  ==============  ===============  ============  ==========
pair_lms_converge       0        tick 1,072    0.02 ns         0.33 ns          -0.011 ns     0.0003 %
pair_lms_converge       1        tick 1,071    0.16 ns         0.40 ns          -0.054 ns     0.0004 %
pair_lms_latency        0        tick 1,072    0.15 ns         0.33 ns          0.046 ns      0.0003 %
pair_lms_latency        1        tick 1,071    -0.07 ns        0.32 ns          -0.003 ns     0.0003 %
pair_lms_rate4          0        tick 62,245   -0.05 ns        0.22 ns          -0.143 ns     0.0004 %
pair_lms_rate4          1        tick 60,712   0.31 ns         0.39 ns          0.242 ns      0.0004 %
pair_lms_back_to_back   0 to 2   tick 1,072    -0.08 to 0.04   0.30 to 0.41 ns  below 0.09    0.0004 %
pair_lms_backpressure   0 to 2   tick 1,072    -0.22 to 0.04   0.29 to 0.37 ns  below 0.07    0.0004 %
pair_lms_c1             0        tick 1,072    0.11 ns         0.31 ns          0.015 ns      0.0003 %
pair_lms_c8             0 to 7   tick 1,072    -0.22 to 0.21   0.25 to 0.38 ns  below 0.11    0.0005 %
pair_lms_unstable       0 and 1  1,070 later                   0.27, 0.25 ns    0.04, 0.01    0.0004 %
pair_lms_restart        0 to 2   yes                           0.20 to 0.32 ns  below 0.02    0.0004 %
pair_lms_lead           0 to 2   tick 1,072    -0.10 to 0.10   0.25 to 0.32 ns  below 0.02    0.0003 %
pair_lms_generation     0 and 1  yes                           0.24, 0.36 ns    0.00, 0.09    0.0004 %
pair_lms_startup        0 and 1  yes                           0.17, 0.20 ns    0.02, 0.02    0.0003 %
pair_lms_startup_rate4  0 and 1  yes                           0.12, 0.14 ns    0.06, -0.07   0.0003 %
pair_lms_s256           all 128  ticks 1,071   -0.30 to 0.28   0.17 to 0.49 ns  -0.064 to     0.0005 %
                                 to 1,075                                       0.089
======================  =======  ============  ==============  ===============  ============  ==========

The pair target (under 2 ns and 0.01 %) is met in every test. The binaries of the two r = 4 tests, run
by hand with a second seed, give the same picture. pair_lms_rate4 with seed 31 converges at ticks
79,957 and 64,001 (residuals -0.24 and -0.19 ns then), with worst delays of 0.24 and 0.30 ns and means
of 0.040 and -0.162 ns. pair_lms_startup_rate4 with seed 32 peaks at 300.3 and -300.1 ns, stays within
0.40 and 0.38 ns of the skew after the restart and ends with worst delays of 0.10 and 0.28 ns. In
pair_lms_unstable, leaving the average for A alone when B is lost after convergence changes the output
by -123 dB of the signal, so the fallback makes no step. In pair_lms_limits the channel with B's gain
at 0.7 holds g at its limit and never converges, and the channel with a skew of -2.5 periods converges
to it. In pair_lms_low_energy no update is made below the threshold, and the energy bit of the status
stays clear. Every test reads the trim port at leads up to 15 ticks, and every read returns the value
published at the end of block b - 2.

pair_lms_read_at_publish finds the cycle of the tick's last write-back from the live trim readout.
The readout first shows the new trim for a read taken at the 22nd rising edge after the edge that
accepts the tick's last B sample, so the write-back is at the 21st. The bench then reads the trim port
of channel 1 at the 20th and 21st edges after the last tick of each of 16 blocks. At lead 0 the read selects the slot that is being written, and it returns the
value of block b - 2 (in all 8 such block ends that value differs from the one being published), while
a read of the next block returns the value of block b - 1. The checker's ``cover_read_at_publish`` is hit
16 times. pair_lms_s256 converges every one of its 128 channels at ticks 1,071 to 1,075, the trim peaks
at 300.4 and -300.5 ns, and 635,000 history and 610,000 loop state write-backs are deferred over its
5,000 ticks (1.7 M cycles, 13 s of wall time at a load of about 70).

``make lint`` and ``make elab`` pass on the whole block with the estimator connected. Before the
publication slots replaced the trim copy (one more array of C x 28 bits), Yosys mapped the unit at C = 4
to about 41,800 generic cells with 10,600 flops, RAMs included, in a one-off run whose script is not
kept in the repository. Most flops belong to the estimator's pipeline and do not grow with C.

At the top level the pair tests of the verification document run the unit in the whole chain, with
every record and readout compared with the model. The pair target is met there at r = 0 and r = 1
(``make long-top_pair_target_r0``, ``make long-top_pair_target_r1``) and with four channels of their
own skew and gain (``make long-top_pair_c4``). At r = 4 ``make long-top_pair_target_r4`` converges
with the quick steps at pair tick 267 and runs at the r = 4 settings from tick 269. Over its 16 checks
from tick 302 the trim residual is -0.55 ns at worst (mean -0.546 ns) and the gain residual 0.00002 %,
and the record fit gives 0.69 ns and -0.00002 %. That residual is what the quick steps left, because
the loop at mu_delay 14 moves it with a time constant of thousands of ticks, so it is not the r = 4
loop noise of the bench.

Not run: the estimator's bench at rates 1 to 3 (rate 1 only inside pair_lms_generation), the stability
bound above by a test that makes the loop ring, and layout in the ASAP7 flow.
