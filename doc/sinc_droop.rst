Sinc decimator and droop FIR
============================

``btm_sinc`` turns the packed modulator words into 24-bit samples at 64 kHz, and ``btm_droop`` filters
them and decimates by two to 32 kHz. Each unit is one engine shared by all S streams, with the state of
every stream in a single-port RAM. The structure follows two reference texts. The sinc is the
non-recursive, polyphase form of the comb filter from Section 3 (optimization of the CIC filter) of "The
Design of Low Power Alternative Rate Outputs Decimation Filters", and the cascade of comb, compensation
filter and halfbands is that of its Section 2. The droop FIR uses the CSD coefficients, the merged
carry-save (Wallace) tree with sign-extension elimination, and truncation with carry compensation that
"The Implementation of High Speed FIR Filter" describes in Sections 1.2.1 and 1.2.2, Chapter 2 (CSD
coding, equation 2-24 and Figure 2-18, Wallace tree in Figure 2-19), Chapter 3 (truncation error) and
Chapter 4 (the CSD multiply-add array and its sign extension in Figures 4-7 and 4-10 to 4-15, the
truncated columns and their carry compensation in Figures 4-16 to 4-18).

Ports
-----

Both units take ``clk`` and ``rst_ni`` and have one parameter, ``NumStreams`` (S, 1 to 256). Their
``cfg_i`` is the local configuration ``cfg_local`` of the modulator interface document (Local
configuration switch), and only its ``run`` bit is used.

.. table:: ``btm_sinc``

   ====================  ===  ==================  ====================================================
   Port                  Dir  Type                Description
   ====================  ===  ==================  ====================================================
   cfg_i                 in   cfg_t               local configuration, ``run`` only
   word_valid_i          in   1                   word offered
   word_i                in   mod_word_t          stream, 16 bits (bit 0 earliest), unstable, generation,
                                                  word parity
   word_ready_o          out  1                   word accepted when valid and ready
   sample_valid_o        out  1                   sample offered
   sample_o              out  stream_sample_t     stream, sample, flags, generation
   sample_ready_i        in   1                   sample taken when valid and ready
   inject_enable_i       in   2                   test injection on, per slot
   inject_mask_i         in   2 x 256             streams whose samples are replaced, per slot
   inject_sample_i       in   2 x sample_t        replacement sample, per slot
   overrun_o             out  1                   output queue overrun strobe (design error)
   ====================  ===  ==================  ====================================================

.. table:: ``btm_droop``

   ====================  ===  ==================  ====================================================
   Port                  Dir  Type                Description
   ====================  ===  ==================  ====================================================
   cfg_i                 in   cfg_t               local configuration, ``run`` only
   in_valid_i            in   1                   sample offered
   in_i                  in   stream_sample_t     64 kHz sample
   in_ready_o            out  1                   sample accepted when valid and ready
   out_valid_o           out  1                   output offered
   out_o                 out  stream_sample_t     32 kHz sample
   out_ready_i           in   1                   output taken when valid and ready
   overrun_o             out  1                   output queue overrun strobe (design error)
   ====================  ===  ==================  ====================================================

Sinc arithmetic
---------------

For one stream, let b(t) be its bits in arrival order with values 0 and 1, where t = 0 is bit 0 of the
first word accepted after the last state clear. Word n carries b(16n) to b(16n+15). The history before
the first word is an alternating sequence, b(t) = 1 for odd negative t and 0 for even negative t, which is
a zero signal, so a cleared stream starts without a step.

The output for word n is exact:

   U(n) = sum over k = 0..75 of c(k) b(16n+15-k)

where c(k) are the coefficients of (1 + z^-1 + ... + z^-15)^5, so U(n) lies between 0 and 2^20. The
sample is

   y(n) = 16 U(n) - 2^23

which equals 8 times the sum of c(k)(2b - 1), the sinc of the +1/-1 bitstream with gain 2^20 scaled to
full scale 2^23. There is no rounding. Ones density 1 (U = 2^20) gives +2^23, which is replaced by
2^23 - 1 with the clip flag. Density 0 gives -2^23 without clip. No other value clips.

Output n covers bits 16n - 60 to 16n + 15, so its newest input is the last bit of word n and its centre
lies 37.5 modulator periods before the end of that bit's period.

The engine computes U(n) as four stages of (1 + z^-1)^5 followed by /2 on the whole word at once. Stage i
has 16, 8, 4 and 2 inputs for i = 1 to 4, values 0 to 1, 32, 1024 and 32768, and keeps its last four
inputs. Output j of a stage with inputs x (index 0 is the oldest input of this word, negative indices the
history) is the sum of an odd and an even polyphase branch:

   x(2j+1) + 10 x(2j-1) + 5 x(2j-3)   plus   5 x(2j) + 10 x(2j-2) + x(2j-4)

The state RAM word of a stream holds 140 bits: 4 bits of stage 1 history, 4 x 6 bits for stage 2,
4 x 11 for stage 3, 4 x 16 for stage 4, and the unstable flags of the four previous words. The clear
value is the history of the alternating sequence (1010 for stage 1, 16, 512 and 16384 for stages 2 to 4)
with all flags clear.

Sinc flags and injection
^^^^^^^^^^^^^^^^^^^^^^^^

=========  ===================================================================================
Flag       Set on output n when
=========  ===================================================================================
unstable   word n or any of words n-1 to n-4 of the stream (since the last clear) was unstable
clip       U(n) = 2^20
test       the sample was injected
invalid    never
=========  ===================================================================================

The generation is copied from word n. The injection slot p is the word parity of word n. When
``inject_enable_i[p]`` and ``inject_mask_i[p][stream]`` are both set in the cycle that a sample enters the
output queue, its value is replaced by ``inject_sample_i[p]``, the test flag is set, clip is cleared and the
unstable flag is kept. The state of the stream is updated as usual. Slot p of the injection inputs should
change only while no word of parity p of an affected stream is in flight.

Droop FIR arithmetic
--------------------

The filter has 32 symmetric taps h(k) = h(31-k) = ``DroopCoef[k]`` / 2^24 for k = 0 to 15, from
``btm_coef_pkg``. Let x(m) be the inputs of one stream since its last clear, m = 0 for the first, with
x(m) = 0 before it. An output is produced on every second input, the inputs m = 1, 3, 5 and so on, and
output i is computed from the window w(k) = x(2i+1-k), k = 0 to 31. Its centre lies 15.5 input samples
before its newest input.

Decimation phase
^^^^^^^^^^^^^^^^

The droop must pair the sinc outputs of words (2i, 2i + 1) by their absolute word index, so that every
generation, which starts at a word index that is a multiple of 64, starts on the first input of a pair.
The unit counts inputs from its own clear, and this count has the parity of the word index because:

* the clear runs when RUN rises, and the modulator interface starts packing at a word index that is a
  multiple of 64, after its own sweep, so input 0 after the clear is an even word;
* every word of a run reaches the sinc and the droop in order, and no engine loses or repeats one, so
  input m after the clear is word K + m;
* a generation change while running does not clear the state, and the new generation starts at an
  index that is a multiple of 64, which is even.

The sample stream carries no word index, so the droop cannot compare its phase with one. Its checker
asserts instead that a stream's generation changes only on the first input of a pair counted from the
clear (``generation_on_pair_start``). The modulator interface checker covers the rest: the start word is
a multiple of 64 and the rounds of a run carry consecutive word numbers.

Every step is in two's complement:

#. Pairs: p(k) = w(k) + w(31-k) for k = 0 to 15, 25 bits, exact.
#. Rows: for every digit of the CSD form of ``DroopCoef[k]`` (``DroopCsdPos`` and ``DroopCsdNeg``, bit j
   of either mask is a digit of weight 2^j), take the 25-bit pattern u = p(k) for a positive digit or
   u = NOT p(k) for a negative digit, invert its bit 24, and read it as an unsigned number. The row is
   floor(u 2^j / 2^18) mod 2^32. There are 101 rows.
#. Sum: S = (sum of the rows + ``DroopSumConst``) mod 2^32, read as a 32-bit signed number.
#. Result: z = floor(S / 2^6).
#. Saturation: z above 2^23 - 1 gives 2^23 - 1, and z below -2^23 gives -2^23, each with the clip flag.

Inverting the sign bit turns every row into an unsigned number minus 2^(24+j), and a negative digit adds
2^j to NOT p(k), so no row needs sign extension and all the constant terms collect in one row. Columns
below 2^18 are never formed. This keeps 6 guard bits below the output LSB at 2^24. The constant also
carries the expected value of the dropped columns, taking every dropped bit as one half, and the half LSB
that makes the final floor a rounding to nearest:

   T = 2^23 + sum over rows of (-2^(24+j)) + sum over negative digits of 2^j
       + sum over rows with j < 18 of (2^min(25, 18-j) - 1) 2^(j-1)

   ``DroopSumConst`` = floor(T / 2^18 + 1/2) mod 2^32

The generator computes the constant, and the testbench recomputes it from this formula. This is a
constant correction. The thesis prefers a data-dependent correction, which is not needed here because the
residual error is already far below the rounding error. On random full-scale data the result equals the
exactly rounded value of the sum of h(k) w(k) on about 95 % of outputs and differs by one LSB otherwise.
It never differs by more, and the error power is 3 % above that of exact rounding.

The sum of the magnitudes of h(k) is 1.373, so z fits in 25 bits and S in 31, and the modulo 2^32 arithmetic of the tree
is exact.

Droop flags
^^^^^^^^^^^

Each of the four flags of output i is set when the same flag was set on any of the 32 inputs of its window
since the last clear. Clip is also set by saturation. The generation is copied from the newest input.
Per stream the RAM keeps, for each flag, the number of further inputs whose window still contains a
flagged input (31 after a flagged input, then counting down to 0).

The window RAM word of a stream holds 765 bits: the 31 previous samples, four 5-bit flag counters and the
output phase bit. The clear value is all zeros.

Pipeline and flow control
-------------------------

The two engines share one scheme. A toggle divides cycles into read slots and write slots. A transfer is
accepted only in a read slot, which reads the stream's RAM word. The updated word is written back in a
write slot (5 cycles later in the sinc, 3 in the droop), so the single RAM port never sees a read and a
write in one cycle and the initiation interval is 2 cycles. A new input is held off while an earlier
input of the same stream has been read but not yet written back. Every processed input reserves an entry
of an 8-entry output queue when it is accepted, so the pipeline never stalls and the queue never
overflows. ``overrun_o`` is kept for the interface and stays low.

================================================  ========================  ========================
Figure                                            ``btm_sinc``              ``btm_droop``
================================================  ========================  ========================
pipeline registers, acceptance to queue            7                         7
first cycle an output can be valid after accept   8                         8
inputs accepted per cycle, at most                1/2                       1/2
next input of the same stream, at the earliest    6 cycles                  4 cycles
outputs per input                                 1                         1/2
RAM word per stream                               140 bits                  765 bits
RAM at S = 256                                    35,840 bits               195,840 bits
================================================  ========================  ========================

The droop carry-save tree has 102 rows (101 digits and the constant). It is split into three registered
parts of 4, 4 and 3 levels of 3:2 compressors, which leave 21, 5 and 2 rows, and a 32-bit carry-propagate
add takes the next stage. The sinc computes one polyphase stage per pipeline stage, and its last stage
sums its two branches in a stage of its own.

Ready is low in these cases only:

* in reset, and from the end of reset, or from the cycle in which ``cfg_i.run`` rises, until the state
  clear has finished. The clear waits until every word already read has been written back and then writes
  one RAM word per cycle. Ready is low for S cycles after reset ends, and for at most S + 5 cycles in the
  sinc and S + 3 cycles in the droop from the cycle in which run rises (261 and 259 at S = 256);
* in every write slot while running (every other cycle);
* while an earlier input of the same stream is in flight, which delays an input by at most 4 cycles in the
  sinc and 2 in the droop;
* while the output queue and the pipeline hold 8 processed inputs, which happens only when the next unit
  holds its ready low.

At S = 256 one word period brings 256 words, which take 512 cycles, so a clear and a full period together
stay far below the 6,400-cycle slack of the modulator holding buffer.

While ``cfg_i.run`` is low, inputs are accepted in any cycle and discarded without touching the RAM.
Samples accepted before run fell are completed and leave normally. When run rises, both units clear every
stream's state before they accept the next input. The same clear runs after reset. Reset empties the
pipeline and the output queue.

Verification
------------

The testbenches ``dv/unit/sinc`` and ``dv/unit/droop`` compare every output bit-exactly with models
written from this document (the sinc model is the direct 76-tap convolution of the bits, the droop model
builds the rows and the constant itself). They run S = 1, 5 and 256 with random words and samples,
streams in order and in random order (so same-stream hazards occur), random valid gaps and output
backpressure, full-scale runs that clip, random RAM contents at time zero, a stop and restart of run, and
two resets in mid traffic. Each stream's generation changes at random, only on an even input count
since the clear, as the local switch makes it. The bound checkers assert payload stability under
backpressure, stream range, ready low in reset and during the clear, the clear length, one RAM access per
cycle, the queue credit, and that a stream's generation changes only on the first input of a pair.

===========  ===  =======================================  ======================
Test         S    Inputs per phase                         Result
===========  ===  =======================================  ======================
droop_s1     1    3,000                                    pass
droop_s5     5    6,000                                    pass
droop_s256   256  30,000, output ready 80 %                pass
===========  ===  =======================================  ======================

They run as ``make test-droop_s1``, ``make test-droop_s5`` and ``make test-droop_s256``. The sinc runs
(``make test-sinc_s1``, ``test-sinc_s5`` and ``test-sinc_s256``) are unchanged and pass.
