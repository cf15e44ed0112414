Test and statistics
===================

``btm_test`` generates test signals and keeps per-stream statistics. It replaces the sinc output of
selected streams with a pulse, step or sine sequence, drives the test DAC bitstream ``test_dac_o`` from a
second-order sigma-delta modulator of the test sine, and counts clip and instability events per stream
in a RAM that the host reads through a stream index register. Servo lock and phase error are read from
the time base registers and are not part of this unit.

The unit is split into four modules and a generated table:

=========================  ===================================================================
Module                     Contents
=========================  ===================================================================
``btm_test``               register window, write merge and refusals
``btm_test_signal``        word sequence, injection outputs, DAC phase accumulator and loop
``btm_test_sine``          ten-stage sine evaluation shared by the injection and the DAC
``btm_test_sine_table``    quarter-wave table, written by ``scripts/btm_sine_gen.py``
``btm_test_count``         pending event counts, counter RAM, visit sweep, snapshot
=========================  ===================================================================

Ports
-----

The parameters are ``NumChannels`` and ``NumModulators`` as for the block, with S = C x M streams.

=========================  ===  ========  =================================================================
Port                       Dir  Width     Description
=========================  ===  ========  =================================================================
``clk``                    in   1         409.6 MHz clock
``rst_ni``                 in   1         synchronized reset, active low
``mod_period_i``           in   32        modulator period counter of the time base
``mod_phase_i``            in   9         modulator phase of the time base, 0 to 399
``req_i``                  in   1         register request, one cycle, in the first APB access cycle
``write_i``                in   1         the request is a write
``addr_i``                 in   6         word index in the window, byte address 0x200 + 4 ``addr_i``
``wdata_i``                in   32        write data
``strb_i``                 in   4         byte strobes of a write
``rdata_o``                out  32        read data, valid in the cycle after ``req_i``, zero otherwise
``error_o``                out  1         error response, in the cycle after ``req_i``
``inject_enable_o``        out  2         to ``btm_sinc`` ``inject_enable_i``, one per slot, registered
``inject_mask_o``          out  2 x 256   to ``btm_sinc`` ``inject_mask_i``, one per slot, registered
``inject_sample_o``        out  2 x 24    to ``btm_sinc`` ``inject_sample_i``, one per slot, registered
``test_dac_o``             out  1         test DAC bitstream, registered
``clip_valid_i``           in   1         strobe, one per H6 output sample with the clip flag set
``clip_stream_i``          in   8         stream of that sample
``instability_i``          in   1         strobe, one per detection of the modulator interface
``instability_stream_i``   in   8         stream of the detection
=========================  ===  ========  =================================================================

Register port
-------------

The registers unit decodes the window 0x200 to 0x2FC, raises ``req_i`` with ``write_i``, ``addr_i``
(byte address bits 7:2), ``wdata_i`` and ``strb_i`` in the first access cycle, and completes the transfer
one cycle later with ``rdata_o`` and ``error_o`` (one APB wait state). A read returns the value held in
the ``req_i`` cycle. A write takes effect at the clock edge that ends the cycle after ``req_i``, which is
the access cycle in which PREADY is high, so an event in that cycle acts on the state the write left.
Byte strobes follow the rules of the block's register file: in RW registers the bytes whose strobe is
low keep their value and range checks apply to the merged value, COUNT_CLEAR takes those bytes as zero,
and a write with ``strb_i`` = 0 has no effect and no error. ``error_o`` is set for an address that is not
in the map, a write to a read-only register and a refused write. Such a transfer has no effect and a
read returns zero.

Register map
^^^^^^^^^^^^

========  ==================  ======  ===========  ========================================================================
Offset    Name                Access  Reset        Fields
========  ==================  ======  ===========  ========================================================================
0x200     TEST_CTRL           RW      0            1:0 MODE (0 pulse, 1 step, 2 sine), 4 ENABLE, a write restarts the sequence
0x204     TEST_AMPLITUDE      RW      0            22:0 amplitude A in sample LSBs
0x208     TEST_PERIOD         RW      64           23:0 period P in words, 1 to 2^24 - 1
0x20C     TEST_FREQ           RW      0x04000000   31:0 phase step F per word, f = F x 64,000 / 2^32 Hz (1 kHz)
0x210     TEST_START          RO      0            27:0 word index of the first word of the sequence
0x214     TEST_STATUS         RO      0            0 RESTART_PENDING, 1 DAC_RESTART_PENDING, 2 INJECTING, 3 DAC_RUNNING
0x220+4m  TEST_MASK[m]        RW      0            31:0 streams 32m to 32m + 31 (m = 0 to 7), bits of streams S and above read 0
0x240     DAC_CTRL            RW      0            0 ENABLE, a write restarts the DAC
0x250     COUNT_SELECT        RW      0            7:0 stream s, a write takes a snapshot of its counts
0x254     COUNT_CLIP          RO      0            15:0 clip count of the snapshot
0x258     COUNT_INSTABILITY   RO      0            15:0 instability count of the snapshot
0x25C     COUNT_CLEAR         WO      0            0 clear the counts of stream COUNT_SELECT, 1 clear the counts of every stream
0x260     COUNT_STATUS        RO      0            0 CLEARING (clear sweep running), 1 LOST (an event was lost)
========  ==================  ======  ===========  ========================================================================

===============  =================================================
Register         Refused when
===============  =================================================
TEST_CTRL        MODE is 3
TEST_PERIOD      the period is 0
COUNT_SELECT     the stream is S or above
===============  =================================================

RESTART_PENDING is set while a TEST_CTRL write waits for its sample cycle, and DAC_RESTART_PENDING
while a DAC_CTRL write waits for its word boundary. INJECTING shows the enable of the word loaded last,
and DAC_RUNNING is set while the DAC produces a bitstream.

Injected test signals
---------------------

The injected value changes once per word, at a fixed point of the modulator period counter, so the
sequence is a function of the word index k (``mod_period_i`` / 16). Word k is prepared in its sample
cycle, the cycle with ``mod_period_i`` = 16k + 14 and ``mod_phase_i`` = 200, from the register values
held in that cycle. The outputs have two slots, and slot p = k mod 2 of ``inject_enable_o``,
``inject_mask_o`` and ``inject_sample_o`` takes the values of word k at the edge that ends the cycle with
``mod_period_i`` = 16k + 14 and ``mod_phase_i`` = 399, and holds them through period 16k + 46. The
modulator interface completes word k (edges 16k to 16k + 15) in the slot of edge 16k + 15, so with small
capture cycles the sinc takes the first samples of word k during period 16k + 15, right after the load.
Every word carries bit 0 of its word number from the modulator interface, and the sinc reads the slot
that this bit selects. When ENABLE was clear in the sample cycle the three outputs of the slot are zero.

Every accepted write to TEST_CTRL restarts the sequence at the next sample cycle. That word becomes the origin
k0, shown in TEST_START, and the sequence state is

   c(k0) = 0, sign(k0) = +1, phase(k0) = 0

   c(k) = c(k - 1) + 1 when that is below P(k), otherwise 0

   sign(k) = -sign(k - 1) when c(k) = 0, otherwise sign(k - 1)

   phase(k) = (phase(k - 1) + F(k)) modulo 2^32

where P(k) and F(k) are TEST_PERIOD and TEST_FREQ in the sample cycle of word k. The state advances
every word, enabled or not, and a change of P or F takes effect without a restart. The value of word k
is

========  ==================================================================
Mode      Value of word k
========  ==================================================================
pulse     A when c(k) = 0, otherwise 0 (one pulse every P words)
step      sign(k) x A (A for P words, then -A for P words)
sine      sine(phase(k), A)
========  ==================================================================

with A = TEST_AMPLITUDE of the sample cycle. The sinc replaces the sample of every stream s with
``inject_mask_o[s]`` set, sets its test flag, clears its clip flag and keeps its unstable flag.

The round of word k starts at most 1,220 cycles after the load of word k (phase offset 399, capture
cycle 399 for B and a skipped edge) and takes C + 2S cycles without stalls. The sinc therefore takes
every sample of word k while slot k mod 2 holds it whenever the word stream into the sinc is stalled for
fewer than 11,580 - C - 2S cycles in that round (10,940 cycles at C = 128, M = 2), well above the 4,588
cycles that the modulator interface allows. With one slot, the next load came 6,400 cycles after the
load of word k, which left room for a stall of only 5,180 - C - 2S cycles (4,540 at full size).

Sine
^^^^

``sine(phase, A)`` approximates A sin(2 pi phase / 2^32) and is defined exactly as follows. The table has
257 entries for i = 0 to 256, with h = pi / 512:

   T[i] = round(2^26 sin(h i)), D[i] = T[i + 1] - T[i], E[i] = round(2^30 h^2 / 2 sin(h (i + 1/2)))

with D[256] = E[256] = 0. Then, with all shifts on non-negative integers:

#. q = phase bits 31:30, x = phase bits 29:0, and x' = 2^30 - x when q is odd, else x' = x (31 bits).
#. i = x' >> 22 and t = x' bits 21:0.
#. L = ((t >> 11) D[i] + (((t bits 10:0) D[i]) >> 11)) >> 11.
#. u = (t >> 10)(4096 - (t >> 10)), and the curvature term K = (E[i] u) >> 28.
#. M = T[i] + L + K, where 2^26 stands for one.
#. m = ((A (M >> 14)) + ((A (M bits 13:0)) >> 14) + 2048) >> 12.
#. The result is -m when q >= 2, else m.

K corrects the chord of the linear interpolation by the second derivative at the middle of the step.
M never exceeds 2^26, so m never exceeds A and the result needs no saturation. The generator stops with
an error when a scaled T or E lies within 10^-6 LSB of a rounding boundary, so another math library
cannot round it the other way (the closest is 2 x 10^-4 LSB). It checks both bounds and the purity of the
evaluation at A = 2^23 - 1:

============================================  ==================================================
Figure                                        Value
============================================  ==================================================
largest error against A sin(2 pi phase/2^32)  0.80 LSB
rms error                                     0.32 LSB, -148.4 dBFS (exact rounding 0.29 LSB)
results that differ from the rounded ideal    12 %, by 1 LSB
largest spur of a full-scale tone             -162.3 dBFS
============================================  ==================================================

The chain's -135 dBFS precision target is measured against a model that is fed the same injected
sequence, so the purity matters only when the injected tone is compared with an ideal sine, where it is
no worse than a 24-bit rounding.

Test DAC
--------

``test_dac_o`` carries one bit per modulator period. The bit d(p) of period p is computed in the cycle
with ``mod_period_i`` = p - 1 and ``mod_phase_i`` = 0, and ``test_dac_o`` holds it from the cycle with
``mod_phase_i`` = 0 of period p to the end of that period. A one stands for +full scale (ones density 1
is +2^23 in the chain). In reset and while the DAC is not running ``test_dac_o`` is low.

Every write to DAC_CTRL restarts the DAC at the next word boundary. In the first cycle after the write
with ``mod_period_i`` = 16j - 1 and ``mod_phase_i`` = 0, where the bit of period p0 = 16j is computed,
the DAC takes ENABLE, and a running DAC starts with its phase accumulator and both integrators at
zero. While it runs, with A and F read in each sample cycle:

   acc(p0) = 0, acc(p + 1) = (acc(p) + F) modulo 2^36

   x(p) = sine(acc(p) >> 4, A)

   d(p) = 1 when v2(p) >= 0, else 0, and Y(p) = +2^23 when d(p) = 1, else -2^23

   v1(p + 1) = sat27(v1(p) + x(p) - Y(p))

   v2(p + 1) = sat31(v2(p) + v1(p + 1) - Y(p))

with v1(p0) = v2(p0) = 0 and satN limiting to +/-(2^N - 1). The accumulator gains F / 16 per period in its
top 32 bits, so the DAC tone has the frequency of the injected sine. The loop has the noise transfer
function (1 - z^-1)^2 and a signal transfer function of one period of delay, so the ones density of the
stream follows x(p - 1). v1 stays below 5.2 x 2^23 and v2 below 63 x 2^23 for amplitudes up to 0.99 of full
scale, and the limit of v2 acts only for larger amplitudes at low frequencies.

A modulator input looped from ``test_dac_o`` therefore carries the test sine, and its records show the
tone at the programmed frequency with the amplitude A / 2^23 of full scale, shaped by the fixed stages.

Counters
--------

Each stream has a 16-bit clip count and a 16-bit instability count, saturating at 65,535. A
``clip_valid_i`` strobe adds one to the clip count of ``clip_stream_i``, an ``instability_i`` strobe adds
one to the instability count of ``instability_stream_i``, and the two may come in the same cycle. Strobes
for a stream of S or above are ignored. The counts are kept in a single-port RAM of 256 words of 32 bits
(``btm_ram_sp``, clip in bits 15:0, instability in bits 31:16).

Events are first added to a pending count per stream and kind (3 bits, in flops). A sweep visits the
streams in order. A stream with nothing pending is passed in one cycle. Otherwise the visit reads its
RAM word and takes its pending counts in one cycle, adds them with saturation two cycles later, and
writes the word back in the next cycle, four cycles in all. A host access to the RAM has priority, and a
visit that meets one waits one cycle. An event that finds its pending count at 7 is lost and sets
COUNT_STATUS.LOST. Without host traffic every stream is visited at least once every 4S cycles, and
at least once every 6S + 6 cycles when the host accesses the RAM as often as APB allows, so a loss needs
more than 7 events of one kind for one stream in that time. The modulator interface gives at most one
detection per stream per word (6,400 cycles) and H6 one output per stream per grid tick, which stay far
below it.

Reading
^^^^^^^

A write to COUNT_SELECT takes a snapshot of the two counts of the new stream. In the cycle after
``req_i`` the unit reads the stream's RAM word and its pending counts, adds the counts of a visit of that
stream that has read but not yet written back, and loads the snapshot two cycles later. The snapshot
counts every event strobed up to and including the ``req_i`` cycle and no later one. COUNT_CLIP and
COUNT_INSTABILITY return the snapshot, so the two are always a coherent pair, and a read whose ``req_i``
comes three or more cycles after the COUNT_SELECT ``req_i`` returns the new snapshot. The one APB wait
state always leaves that gap. A snapshot stays until the next COUNT_SELECT write or clear.

Clearing
^^^^^^^^

COUNT_CLEAR bit 0 clears both counts of stream COUNT_SELECT. The pending counts of the stream are
dropped, a zero is written to its RAM word in the cycle after ``req_i``, and a visit of that stream in
flight writes zero. Bit 1 clears every stream. Every pending count is dropped, a visit in flight is
abandoned, and a clear sweep writes zero to every RAM word in the next S cycles, one per cycle, while
COUNT_STATUS.CLEARING reads 1. The same sweep runs after reset. During a sweep events are kept in the
pending counts and visits wait, and a snapshot reads the RAM as zero. Both clears set the snapshot to
zero, and a clear of every stream also clears LOST.

Where requests meet
^^^^^^^^^^^^^^^^^^^

======================================================  =====================================================================
Requests in one cycle                                   Outcome
======================================================  =====================================================================
An event and the apply cycle of a clear                 The clear acts first, so the count reads 1 afterwards.
An event and the apply cycle of COUNT_SELECT            The event is not in the snapshot and counts afterwards.
An event and the cycle in which a visit takes pending   The visit takes the earlier events, the event stays pending.
A clip and an instability event of one stream           Both count.
A host RAM access and a visit read or write             The host access is served, the visit waits one cycle.
COUNT_SELECT of a stream whose visit is in flight       The snapshot adds the events the visit has taken.
A clear of a stream whose visit is in flight            The visit writes zero, so the clear holds.
A clear of every stream and a visit in flight           The visit is abandoned and the sweep clears the word.
COUNT_SELECT or a clear of one stream during a sweep    The snapshot is the pending count, the clear drops the pending count.
A clear of every stream during a sweep                  The sweep starts again at stream 0.
A write to TEST_CTRL in a sample cycle                  The sample uses the old values, the restart waits for the next word.
A write to DAC_CTRL in a sample cycle                   The DAC takes it at the next word boundary after that cycle.
======================================================  =====================================================================

Timing and storage
------------------

Every pipeline stage holds at most one carry-propagate add of up to 32 bits. The multiplies of the sine
(19 x 11 twice, 12 x 13, 15 x 23, 23 x 14 and 23 x 13 bits) each take one stage, and the amplitude
product is split into two halves of the magnitude so that no stage holds a 24 x 24 multiply. The DAC
accumulator keeps a registered carry between its 32-bit and 4-bit parts. The sine is needed once per
modulator period for the DAC (requested at phase 1) and once per word for the injection (phase 201 of
period 16k + 14), so one pipeline serves both and the two requests never meet. The paths to watch are the
selection of the visited stream's pending counts (a 256-to-1 multiplexer of 6 bits) into the RAM enable,
and the table look-up into stage 2.

=========================  ============================================  =====================
Store                      Size at S = 256                               Implementation
=========================  ============================================  =====================
counts                     256 x 32 bits                                 ``btm_ram_sp``
pending counts             256 x 2 x 3 bits                              flops
mask                       4 x 256 bits (register, word copy, 2 slots)   flops
sine table                 257 x 61 bits                                 constant logic
=========================  ============================================  =====================

Reset
-----

``rst_ni`` resets every register to its reset value, sets the outputs low, empties the sine pipeline,
cancels pending restarts, drops every pending count, stops the DAC and starts the clear sweep. The
sequence state restarts at c = 0, sign +1 and phase 0, and runs on from there until a TEST_CTRL write sets
its origin. A register access in the first cycle after reset is served normally, and a snapshot taken
during the sweep reads the pending counts.

Verification
------------

The testbench ``tb_btm_test`` contains a time base model, an APB-like host that keeps the spacing of
one wait state (three cycles from request to request at the least), random clip and instability
sources, and a model written from this document. The model computes its own sine table from the
formula above, the word sequence, the DAC loop and every count, and the bench compares
``inject_enable_o``, ``inject_mask_o``, ``inject_sample_o`` and ``test_dac_o`` in every cycle and every
register response. The DAC test also compares the tone in the bitstream with the tone of the model's
sine (a single-bin DFT over 2,048 or 4,096 periods, the bit of period p against x(p - 1)) and the ones
density with the mean of the sine. In the stall tests the bench also stands in for the sinc. For every
word k it reads slot k mod 2 for a random stream in the cycle after the load, for a random stream at a
random cycle of the round, and for stream S - 1 at the latest cycle of the round (1,220 + C + 2S cycles
plus the stall after the load), and compares the injection found there with the model's word k. The bound checker ``btm_test_chk`` asserts that each injection slot
changes only at the load edge of its own words and is zero while disabled, that the mask stays within S, that
``test_dac_o`` changes only at phase 0, that outputs are low in reset, that a response comes only in the
cycle after a request, that the counter RAM sees at most one access per cycle and a waiting visit keeps its
write, that the clear sweep lasts S cycles, that no event is lost, that the injection and DAC sine
requests never meet, and that the DAC loop finishes within its period. Every test starts from random flop
and RAM contents.

All tests pass with Verilator 5.052 and assertions on (``make test-test_NAME``).

====================  ======  ==============================================================================  =======
Test                  S       Stimulus                                                                        Cycles
====================  ======  ==============================================================================  =======
test_pulse            6       pulse with P of 1 to 5, random masks, P and A changed without a restart         0.38 M
test_step             6       step with P of 3, 1 and 4, full-scale A, restart, mode change, disable          0.22 M
test_sine             6       four restarts at random F and A (one full scale), F changed in mid-sequence     0.31 M
test_sine_s256        256     as test_sine with all 256 mask bits                                             0.31 M
test_dac              6       tones at 1 kHz (A 0.5), 4 kHz (A 0.9) and 284 Hz off the DFT bins (A 0.75)      4.5 M
                              with the density check, a full-scale sine held at its peak until v2 is
                              limited, restarts, disable
test_count            6       random events on all and on two streams, selects, clears of one and of all      0.30 M
                              streams, aimed at the stream in flight, saturation of both counts of one
                              stream
test_count_s1         1       as test_count                                                                   0.30 M
test_count_s256       256     200 rounds of test_count without the saturation                                 0.08 M
test_regs             6       every address read, random writes with random strobes, refusals, strobe 0       0.001 M
test_reset            6       four resets in mid-traffic with injection, DAC and events running, an           0.04 M
                              access in the first cycle after each, counts read after every sweep
test_reset_s1         1       as test_reset                                                                   0.03 M
test_stall_s256       256     sine words, then pulses on alternate words with a new random mask for every     0.12 M
                              word, each word taken by the sinc up to a stall of 4,588 cycles
test_stall_4541_s256  256     as test_stall_s256 with a stall of 4,541 cycles, just past the one-slot limit   0.12 M
====================  ======  ==============================================================================  =======

The DAC tones matched the model's sine to within 2 x 10^-5, 1.1 x 10^-3 and 2.8 x 10^-4 of full scale in
the DFT bin, and the ones density to within 1.2 x 10^-4. In test_count, 37 snapshots and 3 clears met a
visit of the same stream in flight and 35 visit writes waited for the host (145, 55 and 107 at S = 1,
51, 0 and 77 at S = 256).
``make test-sine-table`` regenerates the table, compares it with the committed one and prints the purity
figures above.

At the top level (``doc/verification.rst``, Test unit) the injected pulse, step and sine records, the
test DAC looped into a modulator input and the counts are checked against the transaction-level model.
Saturation of the counts is tested at S = 6 and 1 only, because a single busy stream at S = 256 waits up to S cycles for its visit and the bench's rate would overflow its pending
count.
