Resampler
=========

``btm_resampler`` moves every stream from the local 4 fs sample grid onto the GPS grid. For each grid
token it evaluates all S = C x M streams at the token's local position, corrected by the channel's
group delay and, for B, by the clock offset and the pair trim, with a 16-tap polyphase interpolator
whose 512-phase prototype is interpolated linearly between adjacent phases. The arithmetic, the wait
rule and the pacing rule are those of "Grid time" (section Resampler). This document describes the
implementation and the readings of that section that the hardware needs.

Work on a token is split in two passes that overlap between tokens. The check pass runs once per
stream in consecutive cycles. It computes u_s, n, the phase p and the weight lambda, compares n with
the stream's input count and writes a setup record per stream. When the check pass finds every window
arrived, and the pacing rule allows, the token starts and the datapath runs the streams in order 0 to
S - 1, one tap per cycle and 16 cycles per stream. Meanwhile the check pass of the next token writes
the other of two setup buffers. Every stream therefore goes through one position pipeline and one
multiply-accumulate datapath, and a token of S streams takes 16 S cycles plus the pipeline latency.

Ports and parameters
--------------------

=============  =======  ==========  ==========================================
Parameter      Default  Range       Meaning
=============  =======  ==========  ==========================================
NumChannels    128      1 to 128    channels C
NumModulators  2        1 or 2      modulators M per channel, S = C x M
=============  =======  ==========  ==========================================

=====================  ====  ===================  ===========================================================
Port                   Dir   Type                 Use
=====================  ====  ===================  ===========================================================
clk                    in    logic                clock
rst_ni                 in    logic                synchronized reset, active low
cfg_gen_i[2]           in    ``cfg_t``            ``rate`` and ``phase_offset`` of each generation
in_valid_i             in    logic                H(r + 1) output offered
in_i                   in    ``stream_sample_t``  4 fs sample of stream s = c x M + m, with its generation
in_ready_o             out   logic                high except in reset and the cycle after it
token_valid_i          in    logic                grid token offered
token_i                in    ``grid_token_t``     position, tick length, generation, last and tag
token_ready_o          out   logic                token taken when valid and ready
gen_start_period_i[2]  in    32 bits              P0 of each generation
gen_start_i[2]         in    logic                strobe, a new start of the generation
gd_rd_en_o             out   logic                group delay read request
gd_rd_channel_o        out   7 bits               channel of the request
gd_rd_generation_o     out   logic                generation of the token being checked
gd_rd_data_i           in    24 bits              group delay, two cycles after the request
trim_rd_en_o           out   logic                trim read request
trim_rd_channel_o      out   7 bits               channel of the request
trim_rd_tick_o         out   16 bits              index of the checked token within its run, with the request
trim_i                 in    28 bits signed       B's trim in 2^-24 periods, two cycles after the request
coef_write_valid_i     in    logic                coefficient write strobe
coef_write_i           in    ``coef_write_t``     target 2 writes prototype entry ``addr`` (13 bits)
framer_free_records_i  in    6 bits               free record slots in the framer FIFO
out_valid_o            out   logic                output offered
out_o                  out   ``grid_sample_t``    stream, sample, flags, generation and tag of the token
out_ready_i            in    logic                output taken when valid and ready
gen_done_o             out   logic                strobe, the last output of a token with ``last`` left
overrun_o              out   logic                design-error strobe, a history write queue overflowed
=====================  ====  ===================  ===========================================================

Both streams and the token port follow the valid/ready rules of the block. ``gen_done_o`` is high in the
cycle after the handshake of stream S - 1 of a token with ``last`` set. The unit does not use the
group delay or trim data outside the two cycles after its own request. ``trim_rd_tick_o`` is the index m
of the held token in its run, modulo 2^16, as defined in "Grid time" (section Pair trim). The unit
numbers a token when the token register takes it. The index is 0 for the first token after reset, and
for a token that follows one with ``last`` set while ``cfg_gen_i`` of the other generation bit than its
own has ``run`` clear. Otherwise it is the previous started token's index plus one.

Readings of "Grid time"
-----------------------

The following points either are not fixed by "Grid time" or state how the hardware meets it. They are
implemented as stated and are also the rules of the testbench model.

* n is taken modulo 2^(26 - r). Input counts are kept modulo 2^26 and compared with n modulo
  2^(26 - r), the range that u_s gives, so a generation may run for any length of time. The test for
  an index below 17 uses a count that saturates at 64.
* "Held" is judged with the count c that the check pass which starts the token reads for the stream.
  Input i is held when c - 31 <= i <= c - 1, that is, when it is among the 31 newest inputs of the
  stream's current start. The 32nd slot is kept for the input that can arrive between the check and the
  read of the window. A tap whose input is not held, or whose index is below 0, contributes neither value
  nor flags, so the value, clip flag and other flags of such an output come from its held taps only. An
  output with an unheld tap always has INVALID set, because its oldest input n - 7 is then unheld.
* A new start of generation g is marked by ``gen_start_i[g]`` alone. The strobe comes from the local
  switch that takes a configuration with RUN set (see "Grid time", section Configuration in local
  time), before the start period of the new start is reported and long before its first input. The
  start period is not compared, because two starts of a generation can report the same value.
* A stream's count restarts at 0 at its first input of a new generation start. That is an input whose
  generation differs from the stream's previous input, or the stream's first input of generation g after
  the last ``gen_start_i[g]``. The check pass reads a count of 0 for a stream whose last input
  belongs to another generation than the token or that has had no input of the current start of the
  token's generation.
* Generation g is closed after reset, after its token with ``last`` set has started and at
  ``gen_start_i[g]``. It opens with its first input after the strobe. Every check pass of a token of a
  closed generation finds its window missing, so the token waits. A token of generation g that follows
  the token with ``last`` set belongs to a later start of g, and it waits until an input of that start
  has arrived.
* P0 is read from ``gen_start_period_i`` in the first prologue cycle of every check pass, so a pass
  repeated after the start period changes uses the new value.

The wait for the first input of a new start is needed in three cases. After a stop and a start that
bring the same generation bit back, the old counts would place the first tokens of the new start on
inputs of the old start. Between the strobe and the report of the new start period,
``gen_start_period_i[g]`` still holds the period of the previous start. A token checked against it
with a count of 0 could appear complete, because a start period more than 2^31 periods (about 35
minutes) older than the token turns u_s negative, and the token would start with INVALID zeros
instead of waiting for its inputs. The start period is reported about 16 periods before the first word
of the start reaches the sinc, so it is current once the first input arrives. Finally, a start that
lands a whole multiple of 2^32 periods (about 70 minutes) after the previous start of its generation
reports the same start period. The strobe still restarts the counts and the first input still opens
the generation, so its tokens are evaluated on its own inputs.

A start strobe must not come within two cycles after an input of its own generation. At the top level
the strobe comes at least one switch point (1,024 periods) after the last input of the previous start
of the same generation, and the first input of the new start follows the strobe by more than 1,000
periods.

Check pass
----------

A held token is checked as follows. A prologue of four cycles computes the per-token constants
offset_A = position - Tbase (Tbase has the high word P0 + 1 - 512 x 2^r and the low word 2^31) and
offset_B = offset_A - phase_offset x ``PhaseToFrac``. The start period comes from the modulator
interface on the far side of the block, so the first prologue cycle only registers P0 of the token's
generation from ``gen_start_period_i``, together with 512 x 2^r less the borrow of the low word. The
second cycle forms the high word of offset_A as position + NOT P0 + 512 x 2^r - borrow in one
carry-save sum, and the last two cycles subtract the phase offset term, low word first. Then one
stream is issued per cycle, channel by channel and A before B, and each issue reads the stream's input
count, the channel's group delay (with the token's generation) and its trim. A cycle in which an input
arrives gives the count port to the input, and the pass issues in the next cycle.

=====  =====================================================================================
Cycle  Step of the position pipeline
=====  =====================================================================================
0      issue: count, group delay and trim reads
2      read data arrives, count 0 for another generation or a stream not yet restarted
3      gd x tick length as three partial products (24 x 14, 24 x 13, 24 x 13)
4      carry-save sum of the partial products
5      low 32 bits of the product, registered carry
6      high 32 bits
7      Tgd = product >> (16 - r), carry-save sum of offset, Tgd and trim x 2^8 (B only)
8      low 32 bits of u_s, registered carry
9      high 32 bits of u_s
10     n, p and lambda by shifts of 38 + r, 29 + r and 11 + r, distance d = count - 9 - n
11     sign of d modulo 2^(26 - r), last valid tap, invalid and incomplete
12     setup record written to the pass's buffer
=====  =====================================================================================

The setup record holds the history slot of input n + 8, the last tap whose input is held (taps 0 to
last_tap are used, tap t reads input n + 8 - t), the invalid flag, p and lambda, 38 bits in all. The
window has arrived when d >= 0. The invalid flag is set when d > 15 (the oldest input is not held) or
the window is incomplete, that is an index is below 17.

When every record has been written, the pass decides. If any stream has d < 0, the pass is repeated
from the prologue. Otherwise the token starts as soon as the datapath has issued the last tap of the
previous token, provided that no stream is incomplete or ``framer_free_records_i`` is at least 4 in
that cycle. A token that the pacing rule holds back is checked again, so its counts are never older
than one pass. A pass takes 4 + S + 13 cycles, plus one cycle per input that arrives during the issue.

Datapath
--------

A started token is issued stream by stream. A stream starts only when the output queue has an entry
reserved for it (queue entries plus streams in flight fewer than 4), and then its 16 taps issue in
consecutive cycles. Tap 0 reads the stream's setup record.

=====  ===========================================================================================
Cycle  Step
=====  ===========================================================================================
0      issue (stream, tap), setup record read with tap 0
2      history slot n + 8 - t and prototype entries 512 t + p and 512 t + p + 1 read
4      RAM data, h1 - h0 (25 bits), unheld taps set to zero
5      (h1 - h0) x lambda as two 25 x 9 products
6      16 h0 + floor(product / 2^14) in carry-save form, with the carry of the dropped 14 columns
7      28-bit interpolated coefficient c_t
8      c_t x x as four partial products (14 x 12 bits)
9      4:2 carry-save accumulation of the partial products with the 56-bit accumulator, flags ORed
10     after tap 15: low 28 bits of acc + 2^25, registered carry
11     high 28 bits, y = bits 55:26
12     saturation to 24 bits (clip), output pushed into the queue at the end of the cycle
=====  ===========================================================================================

The accumulator stays in carry-save form over the 16 taps and is resolved once per output. The
output carries the token's generation and tag, taken from one of two token registers by a token bit
that travels with the stream, so the next token can start while the previous one's last outputs are
in the pipeline. The first output of a token is offered about 30 cycles after its start, and the last
16 S + 14 cycles after it when ``out_ready_i`` stays high.

RAM organization
----------------

==================  ===================  ============================  ==============================
Array               Organization         Wrapper                       At C = 128, M = 2
==================  ===================  ============================  ==============================
history             4 banks by index     ``btm_ram_sp``, S x 8 words   4 x ``fakeram7_2048x39``
                    mod 4, 28 bits       each
prototype           2 banks by index     ``btm_ram_sp``, 4,096 words   4 x ``fakeram7_2048x39``
                    parity, 24 bits      each
setup records       2 buffers, 38 bits   ``btm_ram_sp``, S words each  4 x ``fakeram7_256x34``
input counts        S x 28 bits          ``btm_ram_1r1w`` in parts     2 x 256 x 14 flops
                                         of at most 4,096 bits
==================  ===================  ============================  ==============================

A history word is the sample and its four flags. Input i of a stream goes to bank i mod 4, word
stream x 8 + (i / 4) mod 8. The datapath reads taps in descending index order, so it visits the four
banks in turn and reads each bank in 4 of every 16 cycles, at most twice in a row where two streams
meet. Writes never collide with reads. An input's write waits in a queue of 4 entries per bank and is
written in the first cycle in which the datapath does not read that bank. Inputs arrive at most one in
two cycles (the halfband starts at most one job in two cycles), so a write waits at most 2 cycles and a
queue holds at most 2 entries. The check pass reads a count at least 16 cycles before the datapath can
read the inputs it counts, so every counted input is in its bank by then.

The prototype banks hold entries 2k and 2k + 1 at word k, so entries i and i + 1 are read in one cycle
from both banks, and entry 8,192 reads as zero. A coefficient write takes the port of its bank. The
registers refuse prototype writes while RUN is active, and the checker fails if a write meets a read.

The input counts keep for each stream the generation of its last input, a flag for a count of 64 or
more, and the count modulo 2^26. For each generation the unit keeps one flop per stream. A start
strobe clears the flops of its generation, and an input of that generation sets the flop of its
stream. An input whose flop is clear restarts its count, so neither reset nor a new start needs a
sweep of the count RAM. An input reads its count when it arrives and writes it two cycles later, and
the two most recent writes are forwarded to an input of the same stream. A start strobe must not come
within two cycles after an input of its own generation, because the clear of the flops would then meet
that input's set.

Bounds
------

==================  ==============================================================================
Signal              Longest low time
==================  ==============================================================================
in_ready_o          never low outside reset and the first cycle after it
token_ready_o       from a token's handshake to its start: the wait for input n + 8 of every stream
                    and, for the first token of a generation start, for the start's first input, the
                    previous token's 16 S cycles and one pass (4 + 2 S + 13 cycles at most)
==================  ==============================================================================

A window must be read before its stream receives its second input after the check. Each stream
receives one input per 4 fs tick (25,600 x 2^r cycles), and check and read lie at most 32 S + 40
cycles (8,232 at S = 256) apart when the output is drained, so the bound holds with a margin of three
times. A stall of ``out_ready_i`` that holds one token for more than a tick breaks it, and the checker
reports the overwritten window.

Throughput is one output per 16 cycles: 4,096 cycles for the 256 streams of a tick, 16 % of a tick at
r = 0. The check pass of the next token (about 273 cycles) runs under the current token's datapath.

Prototype
---------

``scripts/btm_proto_gen.py`` designs the prototype and writes ``dv/tests/cases/btm_prototype.hex``,
which starts with one comment line (``$readmemh`` skips it) followed by 8,192 lines of six hex digits,
entry k on line k + 2. The design is a windowed sinc on the 512-times grid with its cutoff at 0.46 of the
input rate and a Kaiser window (beta 17) less its edge value, so entries 0 and 8,192 are zero and the
kernel is symmetric about offset 0. Each phase is divided by its own sum before rounding, and the 16
coefficients of every phase sum to exactly 2^22 after it. Phase 512 - p is phase p reversed, so each
rounding choice made for phase p is mirrored into phase 512 - p and the table stays symmetric. Phases 0
and 256 are their own mirrors and have no time error. They are rounded to nearest and would be
corrected on their largest residuals if their sums missed 2^22, which neither does.

Every other phase chooses which coefficients round up and which round down. Only the 14 taps whose
residuals lie nearest one half may round the other way, and every pattern of them that keeps the sum at
2^22 is tried (at most 2^14 per phase). Each pattern is scored at 63 tones from 0.0018 to 0.1125 of the
input rate by the larger of two terms: the time error of the phase, and half the gain error of its
rounding divided by 2 pi f. Both are taken as linear in the steps and counted in integer units of 2^-40
input period, so the search is exact. The lowest score wins, and equal scores go to the lower pattern
number. The gain term is needed because the images of the signal band sum the rounding errors of all
phases in the band. Scored on time error alone, with the gain term left out, the worst phase reaches
2.1e-7 input periods, but the images rise to -145.2 dB and the rounded-coefficient error to a peak of
-120.2 dBFS. The two taps left out of a phase have residuals within 0.19 LSB of zero, so stepping one of
them would leave it more than 0.8 LSB from its exact value. A search of 12 or 13 taps meets a near tie in
phase 29 (see below), and a search of all 16 taps lowers the worst phase only to 2.0e-7 input periods at
about four times the run time.

The kernel is computed from scalar library functions in closed form, with no linear solve, because a
least-squares design of 8,191 taps is ill-conditioned and its rounded coefficients changed with the
numerical library and with the processor. The search uses the same scalar functions. The generator
stops with an error in these cases:

- a scaled coefficient lies within 10^-6 LSB of a rounding boundary (closest 4.8 x 10^-5 LSB),
- the residuals that decide which taps a phase may step lie within 10^-6 LSB of each other (closest
  3.7 x 10^-5 LSB, phase 19),
- the two best patterns of a phase score within 30 units of each other, the most that a last-bit
  difference of the host's sine, cosine or arctangent can move them (closest 58 units, phase 187),
- the time error of any phase exceeds 5 x 10^-7 input periods (0.5 ns at r = 4), so ``make
  coef-check`` fails.

A vectorized evaluation of the same kernel differs by at most 3 x 10^-9 LSB.

The pass band is 0 to 0.1125 of the input rate, and only the images of it (k +/- 0.1125) need
attenuation. Input content elsewhere aliases to within a few parts per million of its own frequency,
where H6 and the final filter reject it together with that content. The transition therefore runs from
0.1125 to 0.8875, and the gain at 0.61 is only -30 dB. The figures below are printed by ``make
coef-check``.

=============================================  =============================================
Figure                                         Value
=============================================  =============================================
pass band ripple of the prototype              -0.0002 to +0.0001 mdB
stop band from 0.8875                          -141.5 dB
images of the signal band (k +/- 0.1125)       -153.4 dB
gain of every phase, 0 to 0.1125               within 0.0030 mdB
phase of every phase, 0 to 0.1125              within 1.7e-7 rad
time error of every phase, 0 to 0.1125         2.4e-7 input periods (0.24 ns at r = 4)
linear interpolation, mid phase, peak          -132.5 dBFS at 0.1125, -146.5 dBFS up to 0.05
rounded coefficients and the 2^-26 floor       peak -126.4 dBFS, rms -138.6 dBFS
peak coefficient                               3,858,760 (0.9200) at offset 0
CRC-32 of the load                             0x4733F63B
=============================================  =============================================

The load is 8,192 COEF_DATA writes in index order with the coefficient in bits 23:0 and bits 31:24
zero. The CRC covers the words as written, so a host that sign-extends the coefficients into bits
31:24 gets another CRC. The interpolation error at mid phase is the (pi f / 512)^2 / 2 limit of
linear interpolation between 512 phases, so it stays below -135 dBFS only up to about 0.08 of the
input rate. The last row compares the fixed-point coefficients with the unrounded design; the
precision model uses the same rounded coefficients, so it counts as a response error, not as noise.

The time error scales with the input period: 0.015 ns at r = 0, 0.06 ns at r = 2 and 0.24 ns at r = 4.
The unrounded kernel has 7.6e-8 input periods of it, and rounding every coefficient to nearest would
give up to 3.6e-6 (3.6 ns at r = 4). The chosen rounding raises the stop band between the images from
-144.8 dB (rounded to nearest) to -141.5 dB, which the aliasing argument above allows.

Verification
------------

The testbench ``dv/unit/resampler/tb_btm_resampler.sv`` loads the prototype file through the coefficient
port, feeds inputs in bursts of one input per stream at most one every two cycles, and generates tokens
from a ratio, a start position and optional steps. It models the group delay and trim registers with
their two-cycle latency and drives random output stalls and a random ``framer_free_records_i``. Every
output is compared bit for bit with a model of "Grid time" written in the testbench, using the readings
above. The model numbers the starts of each generation by the strobes it drives on ``gen_start_i``,
keeps the number of each token's start and counts a stream's inputs only when they belong to that start,
that is, when the stream's last input has the token's generation and arrived after the strobe of that
start and before the next one. The bench drives ``gen_start_period_i`` after the strobe, up to 60 x
(20 S + 80) cycles later, as the local switch does. Because the count seen by the check pass lies
between the counts at the token's handshake and at its first output, the model accepts an output that
matches any count in that range. The model also checks stream order, the tag and generation of every
output, that input n + 8 of every stream had arrived before the token's first output, and
``gen_done_o``.

The bound checker ``btm_resampler_chk`` asserts the handshake rules, ``in_ready_o`` high outside reset,
inputs at most one in two cycles, no overrun, outputs in stream order, ``gen_done_o`` exactly after the
last output of a token with ``last``, that a token starts only after all S records arrived (the wait
rule) and, when incomplete, only with at least 4 free records, the output queue reservation, a bank
write wait of at most 2 cycles, no prototype write during a read, and for every tap read that the
history slot still holds the input the check pass counted (no overrun of a window still needed). For the
generation starts it counts the strobes of each generation, keeps its own record of each stream's last
input (generation, start number and index) and asserts that every input is written with index 0 at a new
start and the previous index plus 1 otherwise, that the check pass reads the count of the stream's
current start or 0, that no token of a generation starts between its ``last`` token or its strobe and
the first input after the strobe, and that a strobe never comes within two cycles after an input of its
own generation. It also asserts the properties of the resampler proof in "Formal proofs": every stream
of a started token issued once and in order with one output each, and for every tap read the window's
newest input arrived at the check, the slot of input n + 8 - t, the tap used exactly when that input is
held, and the slot holding that input of the token's generation and current start. Two cover points
count a tick after which a stream's window advances by two inputs and one after which it stays, within
one generation. In a coverage build (``make COVERAGE=1``) resampler_ratio hits them 4 and 2 times.

The tests are the make targets ``test-resampler_<name>``, for example
``make BUILD=build-resampler2 test-resampler_restart``. Every test was run with the make target and
passed. Each runs in under two seconds once built.

======================  =====  ========================================================  =======  ======
Test                    C, M   Content                                                   Outputs  Result
======================  =====  ========================================================  =======  ======
resampler_ratio         2, 2   ratio 1 + 50 ppm, then 1 - 50 ppm in a second             2,400    pass
                               generation, random inputs, phases starting near the
                               wrap, so outputs consume 0, 1 and 2 inputs (2, 2,071
                               and 4 times)
resampler_steps         2, 2   tones, a forward step of 5.3 inputs, a step back of 3.7   1,040    pass
                               (within the history) and one of 25.2 (beyond it)
resampler_held          2, 2   tones, steps back of 14.6, 15.5 and 16.4 inputs, each     960      pass
                               undone by a step forward, so windows are read with their
                               oldest input at age 30 (held, 6 outputs) and 31 (not
                               held, INVALID, 4 outputs)
resampler_delays        2, 2   r = 1, group delays 0, 0x07FFFF and random, B phase       800      pass
                               offset 399, trims up to +/-2^26
resampler_generation    2, 2   three generations (r = 0, 2, 1) with re-base, phase       1,480    pass
                               offsets and group delays per generation, catch-up from
                               n = -12 and -20 paced by the framer, two ``last`` tokens
resampler_restart       2, 2   a start of generation 0 at P0 = 0x90000000, then a stop   1,280    pass
                               and a new start on the same bit with a new P0, whose
                               first tokens (from n = -60) are offered while the old
                               start's inputs still arrive, then generation 1, whose
                               start period stays more than 2^31 periods old for
                               60 x (20 S + 80) cycles after its strobe
resampler_wrap          2, 2   as the first part of restart, with the new start          880      pass
                               reporting the same P0 = 0x40000000, as a start 2^32
                               periods later does
resampler_backpressure  2, 2   as ratio with tones, out_ready_i high 30 %, pacing        2,400    pass
resampler_reset         2, 2   reset in mid-traffic, then a fresh start                  668      pass
resampler_c3m1          3, 1   as generation with one modulator per channel              1,110    pass
resampler_restart_c3m1  3, 1   as restart with one modulator per channel                 960      pass
======================  =====  ========================================================  =======  ======

Deliberate faults were applied to a copy of the RTL to check that the tests see them. Holding 32
inputs instead of 31 makes resampler_held fail, because no window then leaves out its oldest input
(the value of such an INVALID output hardly changes, since the outermost taps are small). Dropping the
carry of the 14 dropped columns in the coefficient interpolation, or using one tap fewer than the last
held tap, makes resampler_ratio fail. The first was missed while the test tokens had only 10 fraction
bits of position, which is why the tokens now carry full resolution. Three faults made
resampler_restart fail when the unit still marked a start by a change of the start period: keeping the
per-stream start flops when the start period changes (the checker finds the old count), dropping the
wait on a new start period (the checker, and with it disabled for generation 1 the model, which finds
a token started before its input 28), and reading the old count for a stream that has no input of the
new start yet (the checker, and with it disabled the model, which finds a token started before input
0). An earlier version of the unit without the restart logic failed resampler_restart with an output
computed from the old start's inputs. The version that compared start periods fails resampler_wrap:
the tokens of the second start wait for ever, and the bench stops with 118 tokens queued and one
pending. The make targets run at C = 2 and 3 only. The ratio test was also run once at the full size
(C = 128, M = 2, with ``+cycle_limit=12000000``) from a build of its own. It passed with 153,600
outputs, of which 116 followed a tick that consumed no input and 237 one that consumed two, in 216 s of
wall time and 53 s of processor time on a shared host. It is not a make target, and the commands of
its build and run are not kept in the repository.

Trial synthesis
---------------

``syn/unit_run.sh btm_resampler "NumChannels 128 NumModulators 2" full`` gives:

====================  ===============================================
Figure                Value
====================  ===============================================
standard cells        76,741
flops                 12,100 (7,168 of them hold the input counts, 512 mark the streams of each
                      generation's current start)
macros                8 x ``fakeram7_2048x39``, 4 x ``fakeram7_256x34``
area                  38,790 um^2, of which about 28,300 um^2 macros
setup slack (SS)      871 ps, worst path 1,551 ps against 2,441 ps
hold slack (FF)       1 ps
====================  ===============================================

The worst path runs from the held token's tick length through the 24 x 14 partial product of gd x tick
length. No path fails, so no stage was added. The run was made before the unit joined ``rtl/btm_dfe.f``,
on a copy of the tree with the five resampler files appended to the list.
