Pair combiner
=============

``btm_pair`` turns the two modulator streams of each channel into one channel stream at 2 fs. It sits
between H6 and the final filter, so every change of source it makes is smoothed by the final filter.
A channel starts with stream A alone and marks its samples as pair settling. Once the pair loop reports
the channel converged, the combiner moves to the average (A + gB) / 2 through a linear crossfade. It
falls back to one stream when the other is flagged unstable or when the two disagree for too long, and
after a modulator reset it starts again with A alone. The gain estimator does not exist yet, so g is 1
and gB is the B sample itself.

With one modulator per channel (NumModulators = 1) the unit passes stream A through, with the source
field at A alone and the settling bit clear.

The per-channel state is held in one single-port RAM of C words of 51 bits behind ``btm_ram_sp``. A
pipeline of eight register stages serves all channels and takes one stream sample per cycle.

Ports and parameters
--------------------

=============  =======  ========  ========================================================
Parameter      Default  Range     Meaning
=============  =======  ========  ========================================================
NumChannels    128      1 to 128  channels C
NumModulators  2        1 or 2    modulators per channel M, S = C x M streams
=============  =======  ========  ========================================================

=================  ===  ====================  ===========================================================
Port               Dir  Type                  Use
=================  ===  ====================  ===========================================================
clk                in   logic                 clock
rst_ni             in   logic                 synchronized reset, active low
cfg_i              in   ``cfg_t``             only ``run`` is used
cfg_gen_i[2]       in   ``cfg_t``             not used, the generation travels with the samples
pair_cfg_i         in   ``pair_cfg_t``        crossfade length, disagreement limit and time
converged_i        in   C bits                channel c converged (from the pair loop, tied low for now)
in_valid_i         in   logic                 input sample valid
in_i               in   ``grid_sample_t``     S streams per tick, channel order, A before B
in_ready_o         out  logic                 input sample accepted
health_stream_o    out  8 bits                stream whose modulator health is read
health_i           in   4 bits                health of that stream one cycle later, lower is healthier
out_valid_o        out  logic                 output sample valid
out_o              out  ``channel_sample_t``  one sample per channel per tick, channel order
out_ready_i        in   logic                 output sample accepted
fallback_o         out  logic                 strobe per fallback on disagreement
trim_rd_en_i       in   logic                 the resampler reads the trim of a channel
trim_rd_channel_i  in   7 bits                channel whose trim is read
trim_o             out  28 bits signed        B's delay trim in 2^-24 periods, zero until the estimator exists
overrun_o          out  logic                 design-error strobe, never raised
=================  ===  ====================  ===========================================================

Both streams follow the valid/ready rules of the block. The stream number of input sample n of a tick
is n, so stream 2c is A and stream 2c + 1 is B of channel c. The output carries the channel number, the
sample, the flags, the pair status, and the generation and time tag of stream A.

Channel state
-------------

=========  ====  ===============================================================================
Field      Bits  Content
=========  ====  ===============================================================================
source     2     0 A alone, 1 B alone, 2 average, 3 crossfade (``pair_source_e``)
settling   1     the pair has not converged since the channel started
from_b     1     the crossfade started from B alone
hold       1     a disagreement fallback waits for ``converged_i[c]`` to go low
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
the unstable flags of the two samples, and ``conv`` is ``converged_i[c]`` sampled one cycle after A is
accepted.

1. Restart. If a stored unstable flag was set and the new one is clear, for A or for B, the modulator
   has been reset. The channel returns to the start state before the rules below (source A alone,
   settling set, hold clear), and it does not enter a crossfade on this sample.
2. Hold. A set hold bit is cleared when ``conv`` is low.
3. Disagreement. D = \|A - B\| as a 24-bit unsigned number. From the stored E and count (zero unless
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

Arithmetic
----------

Samples are 24-bit two's complement. gB is the B sample.

================  ===================================================================================
Quantity          Definition
================  ===================================================================================
average           avg = floor((A + gB + 1) / 2), with the 25-bit sum, always within 24 bits
step              R = ceil(2^32 / L) with L = ``crossfade_length``, and L = 0 taken as 1
weight            w = R on the first crossfade sample, w + R on each following one
mix weight        q = floor(w / 2^16), 16 bits
origin            x = B if from_b is set, otherwise A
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
B alone           gB                      flags of B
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
s1     input register, health address, state read for stream A
s2     health of the sample, A waits for its B
c1     restart test, A + B + 1, A - B and B - A
c2     average, E', weight w + R, avg - A and avg - B
c3     disagreement test, new source and state, output selection
c4     state write-back, two 25 x 8 partial products of (avg - x) x q
c5     low sixteen bits of the product with the rounding constant
c6     x plus the rounded product, push into the output queue
=====  =============================================================================================

An output leaves the queue 9 cycles after its B sample was accepted, at the earliest. With one
modulator the output is valid in the cycle after the input was accepted.

The state RAM has one port. Stream A reads its channel's state in s1 and stream B writes it back in c4.
A write-back that meets a read in the same cycle waits one cycle. Reads and write-backs each come at
most every second cycle, so a write-back never waits longer. After the last stream of a tick is
accepted, ``in_ready_o`` stays low for 6 cycles, so that the next tick's read of a channel always comes
after that channel's write-back. A tick therefore takes at least S + 6 cycles.

The output queue holds 8 samples (2 with one modulator). A sample is accepted only when the queue has
room for every output already in the pipeline, so the queue never overruns. ``in_ready_o`` is low
longer than the tick turnaround only in these cases:

* in reset, in the first cycle after reset, and during the clearing sweep of C cycles after reset and
  after ``cfg_i.run`` rises;
* for 35 cycles after reset or a change of ``crossfade_length``;
* while the output queue is full, which only ``out_ready_i`` low can cause.

With ``out_ready_i`` high, the longest stretch of ``in_ready_o`` low is therefore max(C + 1, 35) cycles
after a reset, a start or a length change, and 6 cycles otherwise.

Run and reset
-------------

While ``cfg_i.run`` is low (sampled one cycle earlier), input samples are accepted and discarded and the
pipeline is emptied, but samples already in the output queue are still delivered. When ``cfg_i.run``
rises, the sweep writes the start state into every channel. A reset empties the pipeline and the
output queue and starts the same sweep.

``overrun_o`` strobes if a sample is pushed into a full output queue. It is a design error and never
happens while the queue rule above holds.

Tests
-----

The testbench ``dv/unit/pair/tb_btm_pair.sv`` drives whole ticks with random gaps, answers the health
port with one cycle of latency, applies random backpressure and compares every output bit-exactly with
a model written from this document (``btm_pair_model_pkg``). Convergence, health and the pair settings
change only between ticks, after the unit has drained. The checker ``btm_pair_chk`` asserts the
handshakes, the stream and channel order, the ready-low bound, the state-RAM hazard and port rules,
the range of the crossfade result and the output queue bound.

==============  ============  ========================================  =======  ======  ======
Test            Build         Content                                   Outputs  Cycles  Result
==============  ============  ========================================  =======  ======  ======
pair_c1         C = 1, M = 2  every tick meets the turnaround           673      6,421   pass
pair_c5         C = 5, M = 2  random input gaps and backpressure        3,366    12,703  pass
pair_c5_stream  C = 5, M = 2  back-to-back input, sink always ready     3,365    11,633  pass
pair_m1_c5      C = 5, M = 1  pass-through                              448      1,004   pass
==============  ============  ========================================  =======  ======  ======

The M = 2 tests run a directed sequence (start with A alone, A unstable with fallback to B and restart,
crossfades of length 7, 1, 40 and 3, instability while averaging and during a crossfade, disagreement
fallbacks with health ties and differences, a steady difference equal to the limit and one above it,
both streams unstable), then 300 ticks with random instability, convergence, health and settings, a
stop and restart, and a reset in the middle of a tick followed by traffic from the first cycle after
reset. The cycle budgets in ``dv/unit/pair/unit.mk`` are about three times the counts above, and each
test runs in about a second.
