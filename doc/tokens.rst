Grid token generator
====================

``btm_token_gen`` turns the interval contexts pushed by the servo into one grid token per tick, as
defined in Grid time (sections Interval context and Grid tokens). The contexts wait in a FIFO of
``ContextDepth`` = 128 entries (``btm_ctx_fifo``). Two pointers walk over them: the tick side holds
the interval whose ticks are being made, and the projected side holds the interval in which the
current tick's projected instant lies, together with the base offset ``bf`` of that instant. Each tick
is issued from these registers into a nine-stage datapath (``btm_token_datapath``) that forms the
position, the local tick length, the slewing flag and the rest of the token, and the last stage is the token register seen
at the port.

A context is written once and read at most twice, once by each side, so the walks never search the
RAM. The tick side follows the FIFO head and pops each context when the last tick of its interval is
issued. The projected side is never behind the tick side, because D0 is at least 12 ticks, so a popped
context is never needed again.

Ports
-----

================  ===  ====================  =======================================================
Port              Dir  Type                  Use
================  ===  ====================  =======================================================
clk               in   logic                 clock
rst_ni            in   logic                 synchronized reset, active low
ctx_valid_i       in   logic                 one push per pulse event, no ready
ctx_i             in   ``interval_ctx_t``    context of the interval the pulse starts
cfg_gen_i[2]      in   ``cfg_t``             ``rate`` and ``bank`` per generation, read at the push
bank_cfg_i[2]     in   ``bank_cfg_t``        ``delay`` and ``length`` per bank, read at the push
token_valid_o     out  logic                 token valid
token_o           out  ``grid_token_t``      token, held while valid and not ready
token_ready_i     in   logic                 token taken by the resampler
overrun_o         out  logic                 design-error strobe, a push into a full FIFO
================  ===  ====================  =======================================================

Context FIFO
------------

Each entry is the 314-bit context together with the rate of its generation and the delay and length
of that generation's bank, 350 bits in all. These three are looked up in ``cfg_gen_i`` and
``bank_cfg_i`` in the cycle of the push. A generation number is used again two applies later, and the
host may reload a bank once it is no longer selected, while ticks of the old generation can still be
up to 72 intervals behind the servo. Taking the settings with the context keeps them for as long as
its ticks are made.

The entries are held in one ``btm_ram_sp`` of 128 x 350 bits (six 128 x 64 macros on ASAP7). Its
single port is shared in time:

* a push takes the port in its own cycle, because the servo cannot wait;
* one read is in flight at a time, requested by the tick side first and the projected side second;
* read data arrive two cycles after the request (macro and output register) and are captured in the
  third cycle, so each context load takes three cycles.

The epoch flag of every entry is also kept in 128 flops, so the last tick of an interval can read the
flag of the next context without a RAM access. The FIFO keeps 8-bit head and tail pointers, and a
context x is held when (x - head) modulo 256 is below the count. A push into a full FIFO is dropped,
strobes ``overrun_o`` for one cycle and fails an assertion.

Tick side
---------

When the tick side has no interval, it loads the context at the head. A context with ``run`` clear
(or with no ticks at its rate) is popped in the capture cycle, so while nothing runs every context is
dropped about three cycles after it arrives and the FIFO stays almost empty. A running context sets
the tick count 4N, the tag fields and the step span length, and the tick counter m starts at 0. The
issue of tick 4N - 1 pops the context. Its ``last`` flag is the stored epoch flag of the next
entry, which is always held by then because that tick projects into a later interval.

Projected side
--------------

The projected side holds one context and ``bf`` in 31 bits with 16 fraction bits. While ``bf`` is at
least ``base_ticks`` x 2^16 of the held context, it is reduced and the next context is loaded. The
comparison uses only the 15 integer bits of ``bf``, and the read of the next context is requested in
the same cycle, so each step of the walk takes three cycles. A tick is issued only when the reduction
is complete. The issue then adds 2^(16 + r) to ``bf``, which is the next tick's offset.

Within one generation the ticks of consecutive intervals cover exactly their base ticks, because the
records per pulse are whole, so the first tick of an interval continues from the last tick of the
interval before. The walk restarts at the tick interval with ``bf`` = D0 x 2^r only when the previous
interval on the tick side did not run or had the other generation (an epoch, a stop and restart, or
reset). At the deepest lead a restart walks 67 intervals.

A step span starts at the first tick whose projected interval has the step flag. The projected
pointer of that interval is kept, so later ticks that land in the same interval do not start it
again, and the pointer is forgotten when that interval is popped. The span is counted in issued ticks
across interval ends, stops and epochs, with L taken from the generation of the tick that starts it,
and a later step interval starts a new span.

Datapath
--------

Every stage advances together when the token register is empty or taken
(``advance = !token_valid_o || token_ready_i``), so a stalled token stays stable and no stage
overwrites another. The walker issues at most one tick per cycle, and only in a cycle that advances.

=====  ==============================================================================================
Stage  Work
=====  ==============================================================================================
1      ``bf`` x ``drift`` (p) as 30 sign-extended rows of 70 bits, reduced to six. ``bf`` x
       ``tick_length`` and the position at 2^32 as 31 rows of 96 bits, reduced to six. Slew and slew
       rate x k of the projected side, and of the tick side with the slew limit x 2^8 folded in, each
       as 17 rows reduced to two.
2      both products reduced to two rows. Both slew sums, low 32 bits.
3      carry out of bits 31:0 of p. Product rows held. Both slew sums, high 18 bits.
4      bits 63:32 of p. Projected slew clamped at zero and shifted right by 8, held as a row. Sign of
       the tick-side sum gives ``slewing`` and ``locked``.
5      bits 69:64 of p. ``bf`` x s_low as 31 rows, merged with the two product rows and the slew row
       and reduced to six. Carry of ``tick_length`` + s_low out of bit 30. Bits 31:16 of the local
       tick length.
6      ``bf`` x s_high as six rows (the top one negated), the wrap row and the constant row, merged
       with the six rows and reduced to two. Bits 55:32 of the local tick length, into the token.
7      carry out of bits 31:0
8      bits 63:32 with that carry
9      bits 95:64 with the next carry, token register
=====  ==============================================================================================

The mean tick length vc = (``tick_length`` + s) modulo 2^56, with s = floor(p / 2^33), is never formed.
Since p has at most 70 bits, s has 37 bits with sign, and it is split into s_low (bits 63:33 of p,
unsigned) and s_high (bits 69:64 of p, signed), which arrive one stage apart. The product ``bf`` x vc
is built as ``bf`` x ``tick_length`` + ``bf`` x s_low + 2^31 x ``bf`` x s_high, less ``bf`` x 2^56
when ``tick_length`` + s reaches 2^56 and plus ``bf`` x 2^56 when it falls below 0. Either wrap needs
bits 55:37 of ``tick_length`` all ones (s positive) or all zeros (s negative), and is then told by the
carry out of bit 36 of ``tick_length`` + s, which stage 5 starts at bit 30 and stage 6 finishes. The
local tick length of the token is ``tick_length`` + floor(p / 2^32), bits 55:16, added in two steps
beside the product.

The slew of either side is formed as slew plus or minus k x slew rate, towards zero, so no absolute
value is taken. A negated product row needs a +1, and the 14 of them are added as one constant row,
as are the +1 of the negated s_high row and of the wrap row that subtracts. The tick side subtracts
the scaled limit plus one for a positive slew and adds the limit for a negative one, so the sign of
the sum alone tells whether the tick is slewing. Every carry-propagate add spans at most 32 bits, and
every multiply is a carry-save tree reduced over two stages or more.

A generic Yosys synthesis of the unit without ABC (``synth -flatten -noabc`` with the macros as black
boxes) gives about 4,600 flops and 47,000 simple gates besides the six RAM macros. It was a one-off run,
and its script is not kept in the repository. The unit is laid out
with ``make pnr UNIT=btm_token_gen`` (synthesis.rst, Unit layouts).

Throughput and latency
----------------------

=======================================================  ===========================================
Event                                                    Cycles
=======================================================  ===========================================
tick issue                                               1
context load (tick side, or one step of the walk)        3
issue to ``token_valid_o``                               9
non-running context dropped                              3 each
longest pause of the issue within a generation           7 (new tick interval and projected move)
push of the last needed context to ``token_valid_o``     up to 16
walk restart over W intervals to ``token_valid_o``       about 3 W + 16
=======================================================  ===========================================

Within a generation the walker issues one tick per cycle and pauses for at most seven cycles at an
interval end, so it sustains far more than the one token per 16 cycles that the resampler can take at
S = 1. A push that meets a read delays that read by one cycle. The longest time ``token_valid_o``
stays low while every context the token needs is held is therefore 16 cycles within a generation and
about 217 cycles after a restart at the deepest lead (W = 67). A restart comes only at an epoch or a
start, where the resampler waits far longer for inputs of the new generation. The testbench measured
13 and 190 cycles.

Checkers
--------

``btm_ctx_fifo_chk`` asserts that no context is pushed into a full FIFO or popped from an empty one,
that the count stays within 0 to 128 and equals tail minus head, that every read addresses a held
context and returns two cycles later, and that ``overrun_o`` follows only a push into a full FIFO.
``btm_token_gen_chk`` asserts that the token is stable while stalled, that ``overrun_o`` never rises,
that exactly 4N ticks are issued for every interval (none beyond it, and the interval closes at 4N),
that the output indices come in groups of four and restart at zero only after a full group, that the
next context is held when a last tick is issued, and that the projected context is always held. It
also asserts the properties of the token generator proof in "Formal proofs": a context runs exactly
when it was pushed with RUN set and has ticks, no tick is issued for a context without RUN, tick m
carries index m / 4, the head is popped only at its last tick or as a context without ticks and never
while the projected side holds it, and every token at the port comes from one issued tick, in order,
with that tick's index, generation and last flag. Both checkers are bound in every test.

Tests
-----

The testbench ``dv/unit/token/tb_btm_token_gen.sv`` builds a stream of contexts as a servo would push
them at 1 ms to 1 s pulses: a tick length within +/-50 ppm with a small drift per pulse and the drift
per tick that goes with it, positions advanced by base ticks x the interval-mean tick length with about
15 ns of jitter, slews of 2 to 3 x 10^9 (2^-40 periods) decaying pulse by pulse at the slew rate, a
step with a position jump, holdover flags, lock flags from the slew, labels counting up with one
host-written jump, and one generation toggle and epoch flag per segment. One context in eight carries
a drift per tick drawn from the whole 40-bit range, and two carry its limits. Where a test has more
than eight contexts, two more have a tick length that the drift takes past 2^56 and below 0 within the
interval. An independent model of Grid time in wide ``logic`` arithmetic computes every
token from the whole stream, and each token taken is compared field by field. Contexts are pushed at
the time the model gives: before the first token that needs them by a random margin of tokens, or, for
a share of them, only after every earlier token has been taken and the generator has waited 15 to 60
cycles for them. The testbench fails a token that appears before its context was pushed. The
resampler model takes tokens with random stalls, and the random initial state and random RAM contents
of the project's test flags are used.

The testbench also measures how long ``token_valid_o`` stays low once the token's contexts are held
and the token before it has been taken, and fails a wait above 16 cycles within a generation. Bank
0 is the 64-tap linear bank (delay 63 ticks) and bank 1 the 256-tap bank (delay 255 ticks) unless
noted.

================  ===================================================  ======  ====  ====  ======
Test              Content                                              Tokens  Peak  Wait  Result
================  ===================================================  ======  ====  ====  ======
token_rate0       r = 0 at 1 ms, bank change, 3 ms, stop, position     2,720   19    13    pass
                  wrap
token_rate1       r = 1 at 1 ms, bank change, 3 ms, stop               1,360   37    13    pass
token_rate2       r = 2 at 1 ms, bank change, 3 ms, stop               680     50    13    pass
token_rate3       r = 3 at 2 ms, bank change, 6 ms, stop               680     50    13    pass
token_rate4       r = 4 at 4 ms, bank change, 12 ms, stop              680     50    13    pass
token_epochs      rate changes 0, 2, 4, 1, 3 with bank changes, a      1,520   71    13    pass
                  stop and a restart
token_deep        r = 2 at 1 ms, epoch into delay 0xFFFFFF with every  880     119   5     pass
                  context of the walk held (restart wait 190 cycles)
token_idle        300 non-running contexts, a run, 300 more            400     74    8     pass
token_late        every context pushed only after the generator waits  800     39    13    pass
token_throughput  ready always high, two steps 256 contexts apart      3,600   78    12    pass
token_reset       reset in mid-stream, push in the first cycle after   880     72    13    pass
                  it
token_overrun     push into a full FIFO (assertions off), then reset   2,720   128   13    pass
                  and a full r = 0 stream
token_field       1 s pulses at r = 0 (16,000 ticks) and r = 4, slew   50,000  3     4     pass
                  at the default rate, step, holdover
================  ===================================================  ======  ====  ====  ======

Tokens counts the tokens compared (after the reset for ``token_reset`` and ``token_overrun``), Peak
the largest FIFO count and Wait the longest time ``token_valid_o`` stayed low with the contexts held,
outside restarts. Every rate test uses the shortest legal pulse period of its rate and a longer one,
both banks, a positive and a negative slew, holdover, a label jump and two steps, and ends with a stop
so that the last flag is set and the final ticks are checked. Peaks above the lead of Grid time come
from the testbench pushing up to 250 tokens ahead in ``token_deep`` and filling the FIFO on purpose in
``token_overrun``. Once the contexts pushed ahead of a stop had drained, the FIFO held at most two
contexts for the rest of every stop, with pushes 3 to 12 cycles apart. Each test is run as
``make test-token_NAME`` and takes under a second, and the cycle budgets are in
``dv/unit/token/unit.mk``.

The unit also runs at the top level in every ``btm_dfe`` test, for example
``make test-top_timing_p50_r0_l64``, which passes. Not run on the unit alone: a layout of the present
RTL and coverage.
