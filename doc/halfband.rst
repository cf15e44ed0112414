Halfband engine
===============

``btm_halfband`` runs every halfband decimator of the chain on one datapath: H1 to H5 between the
droop FIR and the resampler, and H6 after the resampler. Each input sample of a stage is one job. A job
reads the window of its (stage, stream) from RAM, shifts the sample in and writes the window back, and
on every second input it computes one output with a carry-save tree over the nonzero CSD digits of the
coefficients. Outputs of H1 to H(r) come back to the engine as jobs of the next stage, the output of
H(r+1) leaves on ``local_o`` at 4 fs, and H6 outputs leave on ``grid_o`` at 2 fs. One job is started
every two cycles at most, and the tree is split over three pipeline stages for 409.6 MHz.

The arithmetic follows "The Implementation of High Speed FIR Filter": CSD coding of the constant
coefficients (Chapter 2, equation 2-24 and Figure 2-18; Chapter 4, Table 4-1 and Figure 4-7), the
folded linear-phase form with pre-added symmetric pairs (Chapter 2, Section 2.1.2, and Chapter 4,
Figure 4-2), one merged carry-save tree for all partial products (Chapter 2, Figure 2-19; Chapter 4,
Figures 4-13 and 4-20), elimination of the sign extension (Chapter 4, Figures 4-10 to 4-12, 4-14 and
4-15), and truncation of the low columns with a carry compensation (Chapter 3, Figures 3-1 and 3-2;
Chapter 4, Figure 4-16). The compensation is the constant (expected value) form, not the data-dependent
correction of Figures 4-17 and 4-18, because the six guard bits below the output make the difference
negligible. Stages that the rate leaves idle get no jobs and keep their RAM and flop enables low, the
gating of redundant decimation stages that "The Design of Low Power Alternative Rate Outputs Decimation
Filters" describes in its abstract and Section 2.

Ports
-----

The unit has one parameter, ``NumStreams`` (S, 1 to 256), and takes ``clk`` and ``rst_ni``.

=============  ===  ===============  ===============================================================
Port           Dir  Type             Description
=============  ===  ===============  ===============================================================
cfg_i          in   cfg_t            active configuration, ``run``, ``rate`` and ``generation`` used
cfg_gen_i      in   cfg_t [2]        configuration of each generation, ``run`` used for H6 jobs
droop_valid_i  in   1                H1 input offered
droop_i        in   stream_sample_t  32 kHz sample from the droop FIR
droop_ready_o  out  1                H1 input accepted when valid and ready
local_valid_o  out  1                H(r+1) output offered
local_o        out  stream_sample_t  4 fs sample to the resampler
local_ready_i  in   1                H(r+1) output taken when valid and ready
grid_valid_i   in   1                H6 input offered
grid_i         in   grid_sample_t    4 fs sample on the grid, with its tick tag
grid_ready_o   out  1                H6 input accepted when valid and ready
grid_valid_o   out  1                H6 output offered
grid_o         out  grid_sample_t    2 fs sample to the pair unit
grid_ready_i   in   1                H6 output taken when valid and ready
overrun_o      out  1                strobe, an internal queue would have overrun (design error)
=============  ===  ===============  ===============================================================

Until the resampler exists, the top level joins ``local_o`` to ``grid_i`` with a zero tag.

Stages and rates
----------------

The rate code r comes from ``cfg_i.rate``. A value above 4 is taken as 4.

====  ======================  ===========================  ============
r     H1 to H(r) outputs      H(r+1) output on local_o     idle stages
====  ======================  ===========================  ============
0     none                    H1, 16 kHz                   H2 to H5
1     H1                      H2, 8 kHz                    H3 to H5
2     H1, H2                  H3, 4 kHz                    H4, H5
3     H1 to H3                H4, 2 kHz                    H5
4     H1 to H4                H5, 1 kHz                    none
====  ======================  ===========================  ============

H6 always takes ``grid_i`` and delivers on ``grid_o``.

Arithmetic
----------

Coefficients
^^^^^^^^^^^^

H1 to H5 use the set ``Hb`` of ``btm_coef_pkg`` (N = ``HbTaps`` = 19 taps) and H6 the set ``H6``
(N = ``H6Taps`` = 31). A set has K = (N + 1) / 4 symmetric pairs (5 and 8), centre index c = (N - 1) / 2
(9 and 15) and F fractional bits (``HbFracBits`` = ``H6FracBits`` = 24). The impulse response is
h(c) = ``Centre`` and h(c - (2k + 1)) = h(c + (2k + 1)) = ``Coef[k]`` for k = 0 to K - 1, all other taps
zero, in units of 2^-F. The digits of pair k are the CSD masks: bit j of ``CsdPos[k]`` is a +1 digit of
weight 2^j and bit j of ``CsdNeg[k]`` a -1 digit. The digits of the centre are the non-adjacent
(canonical signed-digit) form of ``Centre``, which for 2^23 is a single +1 digit at j = 23. H1 to H5 have
33 digits and H6 has 50.

Pairs and output
^^^^^^^^^^^^^^^^

Each (stage, stream) sees its inputs x(0), x(1), ... counted from the last clear of its window, with
x(i) = 0 for i < 0. Inputs form pairs (x(2m), x(2m + 1)), and the second input of a pair, x(n) with
n = 2m + 1, produces output m from the N inputs x(n) down to x(n - N + 1). The output carries the
generation of x(n), and an H6 output carries the tag of x(n).

1. Pre-add, exactly in 25 bits: p(k) = x(n - c + 2k + 1) + x(n - c - 2k - 1) for k = 0 to K - 1, and
   the centre p(K) = x(n - c), sign-extended to 25 bits.
2. For every digit (k, j, sign), form the 25-bit unsigned row u = p(k) + 2^24 (the sign bit inverted)
   for a +1 digit, or u = 2^24 - 1 - p(k) (the bitwise complement of that) for a -1 digit.
3. Keep the columns from T = F - G upward, with G = 6 guard bits (T = 18): the row contributes
   R = floor(u x 2^j / 2^T).
4. The constant collects the sign offsets of step 2, the rounding half of the output LSB and the
   expected value of the dropped columns:

   Q = 2^(F-1) + sum over digits of (-2^(24+j)) + sum over -1 digits of 2^j
   + sum over digits of the sum over b = 0 to 24 with b + j < T of 2^(b+j-1)

   and is rounded to the kept columns, Kc = floor(Q / 2^T + 1/2). Kc is -986,005,709 (0xC53ABF33 in 32
   bits) for H1 to H5 and -1,115,503,170 (0xBD82C5BE) for H6.
5. The sum A = Kc + sum of all R lies within the 32-bit signed range for every input, so the
   hardware's 32-bit carry-save arithmetic never wraps.
6. The output is y = floor(A / 2^G), which rounds to nearest with ties upward. If y > 2^23 - 1 the
   output is 2^23 - 1, if y < -2^23 it is -2^23, and in both cases the clip flag is set.

The result stays within 0.6 LSB of the exact sum of h(i) x(n - i) / 2^F (0.5 from rounding, the rest
from truncation), which the testbench checks on every output.

Each of the four flags of the output is set when that flag is set on any input with a nonzero tap:
x(n), x(n - 2), ..., x(n - 2c) and x(n - c). Clip is also set by the saturation in step 6.

Windows and RAM
---------------

The window of a (stage, stream) holds the inputs needed by its next output: line 1 has the last 2K - 1
second inputs of pairs (x(n - 2) to x(n - 2c) at the next output) and line 0 the last K first inputs
(of which the oldest, x(n - c), is the centre). A first input shifts into line 0, a second input is used
with the window and then shifts into line 1. Each entry is 28 bits, the sample in bits 23:0 and the
flags (clip, unstable, test, invalid from bit 24 up) in bits 27:24.

=============  ==========  =================  =============================================
Field          H1 to H5    H6                 Content
=============  ==========  =================  =============================================
half           bit 0       bit 0              the window holds the first input of a pair
generation     none        bit 1              generation of the last H6 input
line0[i]       1 + 28i     2 + 28i            i = 0 newest to K - 1 (4 or 7), the centre
line1[i]       141 + 28i   226 + 28i          i = 0 newest to 2K - 2 (8 or 14)
word width     393 bits    646 bits
=============  ==========  =================  =============================================

Each stage has its own single-port RAM of S words (``btm_ram_sp``), addressed by stream: five of 393
bits and one of 646 bits, 668,416 bits at S = 256. The clear value is all zeros. A job reads in a read
cycle of a free-running toggle and writes three cycles later, in a write cycle, so a read and a write
never meet. A job that reads its window two cycles after the previous job on the same window takes the
window from the pipeline instead of the RAM.

Jobs and flow control
---------------------

Queues
^^^^^^

===========================  =======  ===============================================================
Queue                        Entries  Holds
===========================  =======  ===============================================================
droop input                  2        H1 jobs
H6 input                     2        H6 jobs with their tags
recirculation                8        H2 to H5 jobs made by the engine
tags                         4        tags of H6 jobs in the pipeline
local output                 6        H(r+1) outputs
grid output                  6        H6 outputs
===========================  =======  ===============================================================

``droop_ready_o`` is high when the droop input queue has room and ``grid_ready_o`` when the H6 input
queue has room, except during reset and the clearing sweep after reset or run rising. A full queue also
takes a push in the cycle its head leaves.

Issue
^^^^^

In every second cycle (the read cycles of the toggle) the arbiter starts at most one job, in this
order:

1. the head of the recirculation queue, which needs room on ``local_o`` if it belongs to H(r+1);
2. the head of the droop input or of the H6 input, taking turns when both are ready. A droop job needs
   room in the recirculation queue (r > 0) or on ``local_o`` (r = 0), and an H6 job needs room on
   ``grid_o``.

Room means that the queue entries plus the outputs still owed by jobs in flight to that queue are fewer
than its size, and a job owes an output from issue until it leaves the pipeline. A recirculated job that
recirculates again frees the entry it leaves, so it never waits for room. The engine therefore never
blocks itself, because every output it makes has a reserved entry and the recirculation queue (8
entries) is deeper than the jobs in flight (4). An H6 job is started only when its output has room, so a
stall on the grid side holds only H6 jobs, and the H6 input queue drains again as soon as
``grid_ready_i`` returns.

A job of H1 to H5 whose generation differs from ``cfg_i.generation`` is discarded at the head of its
queue. An H6 job is discarded when ``cfg_gen_i[generation].run`` of its generation is low.

Pipeline
^^^^^^^^

=====  =================================================================================
Cycle  Step
=====  =================================================================================
0      issue, RAM read
2      window arrives, forwarded from cycle 3 of the previous job if it is the same window
3      window written back, pairs pre-added
4      rows formed, compressor levels 1 to 4 (51 rows to 11)
5      levels 5 to 8 (11 rows to 3)
6      level 9 (3 rows to 2)
7      32-bit carry-propagate add
8      saturation, output pushed into its queue at the end of the cycle
=====  =================================================================================

An output is offered on ``local_o`` or ``grid_o`` at the earliest 10 cycles after the handshake of the
input that produced it, and a recirculated job can start at the earliest 10 cycles after its parent
started. A job that completes no pair does no work after cycle 3 but keeps its reservation to cycle 8.
At most one job starts per two cycles, so the engine does the 2,048 H1 jobs and 1,024 H6 jobs of a
0.25 ms period at C = 128, M = 2 in 6,144 cycles.

Bounds
^^^^^^

At C = 128, M = 2 the droop FIR delivers the S = 256 samples of a burst once per 12,800 cycles, at most
one every two cycles. In the worst burst every stream completes a pair in every stage H1 to H(r), so
the burst brings S (r + 1) jobs of H1 to H(r + 1). With N6 H6 jobs started meanwhile, the engine accepts
the last droop sample of the burst at most

  Tb = 2 (S (r + 1) + N6) + 16

cycles after the first was offered, plus the stalls of ``local_o`` described below. Each two cycles of
that time either start a job of the burst or wait for the droop's next sample, and the 16 cycles cover
the first trip through the pipeline and the toggle. ``droop_ready_o`` is low for at most Tb - 2S cycles
beyond the droop's own pace. At the resampler's rate of one output per 16 cycles, N6 is at most Tb / 16.
With the interim wiring of ``local_o`` into ``grid_i``, N6 is at most S.

====  ========================  ===================================  ===================
r     Tb, interim (N6 = S)      droop_ready_o low beyond pace        Tb, measured
====  ========================  ===================================  ===================
0     1,040                     528                                  1,007
1     1,552                     1,040                                1,510
2     2,064                     1,552                                2,012
3     2,576                     2,064                                2,516
4     3,088                     2,576                                3,018
====  ========================  ===================================  ===================

An epoch that starts an H1 to H5 sweep during a burst adds at most S + 4 cycles (260). The worst case,
2,576 + 260 cycles, stays below the 4,588 cycles of stall per word period that the modulator interface
tolerates at C = 128, M = 2 (modif.rst) and so below its 6,400-cycle holding buffer, with the
sinc's and the droop's own queues of 8 samples on top. The longest single stretch of ``droop_ready_o``
low while a sample was offered was 40 cycles (r = 4) in the tests.

``local_o`` backpressure holds jobs of H(r+1) at the head of the recirculation queue once the local
output queue and its reservations are full, and every H1 to H5 job waits behind them. Each stall adds
its own length plus at most two cycles to Tb. The resampler keeps
``local_ready_i`` high, as it always writes its history. With the interim wiring ``local_ready_i`` is
``grid_ready_o``, so until the resampler exists a stall on ``grid_o`` reaches the droop FIR.

Configuration, sweeps and reset
-------------------------------

The unit registers ``cfg_i`` and acts one cycle after a change.

**Epoch.** When ``cfg_i.generation`` toggles while running, jobs of H1 to H5 already started complete
and their outputs leave normally. Jobs of the old generation still queued, and any that arrive later,
are discarded. Once the started jobs of H1 to H5 have written their windows (at most 4 cycles), the
windows of H1 to H(r + 1) of the new rate are cleared by a sweep of S cycles, one address per cycle in
all those RAMs at once. H1 to H5 jobs wait for the sweep and H6 jobs go on beside it. The new
generation's samples therefore start from cleared windows, and every output of the old generation
leaves before the first output of the new one.

**H6 generation.** H6 follows the generation of its samples. When an H6 input's generation differs
from the one stored in its window, the window is cleared before the input is shifted in. This needs
every stream to bring at least one H6 input of each generation, which the registers' apply rule
guarantees, since an apply waits for a record of the current generation.

**Stop.** While ``cfg_i.run`` is low, inputs are accepted and discarded, the input and recirculation
queues are emptied and the jobs in the pipeline end without output. Outputs already in the local and
grid output queues are still offered and leave normally.

**Start and reset.** After reset and when ``cfg_i.run`` rises, every window of all six RAMs is cleared by
a sweep of S cycles, which starts once no job is in its first three cycles. ``droop_ready_o`` and
``grid_ready_o`` are low in reset and during this sweep, at most S + 2 cycles after reset and at most
S + 4 after run rises. Reset empties every queue and the pipeline, and no output is offered in reset.

**Idle stages.** Stages beyond H(r + 1) receive no jobs, so their RAMs see no enable except in the sweep
after reset or run rising. Apart from the valid bits, every pipeline register loads only when its stage
holds a job, and the tree loads only for jobs that complete a pair.

Errors
------

``overrun_o`` is a one-cycle strobe, one cycle late, when a push meets a full queue that is not popped
in the same cycle. The reservations make this impossible, and the bound checker fails an assertion if it
happens.

Verification
------------

The testbench ``dv/unit/halfband/tb_btm_halfband.sv`` checks every output on ``local_o`` and ``grid_o``
bit-exactly against a model written from this document, which keeps the full input history of every
(stage, stream) and evaluates steps 1 to 6 with integer arithmetic, and it compares the model with the
exact filter on every output. ``local_o`` is looped back into ``grid_i`` with random tags, as in the top
level, and both outputs see random stalls. Inputs are random full-scale samples with runs of positive
and negative full scale that clip, and random flags. RAM contents are random at time zero. The model
marks outputs that a rate change or stop may lose as optional, and the unit must deliver them as a
prefix, per stream, ahead of every later output. The bound checker ``btm_halfband_chk`` asserts the
handshake rules, stream range, no transfer in reset and ready low during the sweep after it, no queue
overrun or underrun, the reservation invariant of every output queue, issue only in read slots and not
during a sweep, every started job leaving the pipeline after 8 cycles unless stopped, job conservation
(queue contents equal jobs accepted or made less jobs started or discarded), at most 4 jobs in flight,
and a bound on the wait of every queue head while its output can drain.

=================  ===  ============================================================  =========
Test               S    Content                                                       Cycles
=================  ===  ============================================================  =========
s256_r0 to r4      256  one rate each, 64 to 256 bursts at the droop's pace, stalls   53,725 to
                        of 10 % on local_o and 40 % on grid_o, Tb checked per burst   272,236
s256_stall_r0, r1  256  stalls of 85 % on both outputs, bursts back to back           27,229,
                                                                                      23,126
s256_bound_stall   256  r = 0, stalls of 85 % on local_o, Tb checked per burst        47,780
s256_events        256  stalls of 30 %, back to back, 3 epochs inside bursts,         179,363
                        a stop, a reset in mid-traffic
s1                 1    every job meets its own window in flight, 5 epochs,           11,427
                        6 stops of one cycle, a few cycles or longer, 2 resets
s1_stops           1    40 stops, a third of them one cycle long, 2 epochs, a reset   13,446
s6                 6    4 epochs, 2 stops, 2 resets, stalls of 20 % and 30 %          26,544
=================  ===  ============================================================  =========

The tests are the make targets ``test-halfband_<name>``. Every test passes, and each run takes under
three seconds once its binary is built. The job scheduler is also proved unbounded by ``make formal``
(formal.rst, Halfband engine), while the per-stream counts are proved only to 24 cycles from reset.
