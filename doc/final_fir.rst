Final filter
============

``btm_final_fir`` is the last decimation stage. It filters the C channel streams from the combiner at
2 fs with a programmable FIR of even length L from 64 to MaxTaps and keeps every second output, so it
delivers one sample per channel at fs to the framer. The filter is either linear phase, where the
coefficients are symmetric and each pair of samples that shares a coefficient is added before the
multiply, or minimum phase, where all L taps are applied. Two coefficient banks with their own settings
let the host load one bank while the other is in use.

One multiply-accumulate lane serves all channels. It takes one tap pair (linear phase) or one tap
(minimum phase) per cycle, so an output costs K = L/2 or K = L cycles. The history of each channel is
held in two RAM banks, one for the even and one for the odd input samples. Because L - 1 is odd, the two
samples of a symmetric pair always have opposite parity and are read from different banks in the same
cycle. The folding of the symmetric filter and the carry-save reduction of the partial products follow
*The Implementation of High Speed FIR Filter*, chapter 2 (linear-phase structure, Wallace tree) and
chapter 4 (multiply-add array).

Ports and parameters
--------------------

==============  =======  ==========  =====================================================================
Parameter       Default  Range       Meaning
==============  =======  ==========  =====================================================================
NumChannels     128      1 to 128    channels C
MaxTaps         256      64 to 256   longest filter, even
==============  =======  ==========  =====================================================================

==================  ====  ====================  ==============================================================
Port                Dir   Type                  Use
==================  ====  ====================  ==============================================================
clk                 in    logic                 clock
rst_ni              in    logic                 synchronized reset, active low
cfg_i               in    ``cfg_t``             only ``run`` is used
cfg_gen_i[2]        in    ``cfg_t``             ``bank`` of each generation
bank_cfg_i[2]       in    ``bank_cfg_t``        mode and length of each bank (``delay`` is not used)
coef_write_valid_i  in    logic                 coefficient write strobe
coef_write_i        in    ``coef_write_t``      target, tap index and coefficient
in_valid_i          in    logic                 input sample valid
in_i                in    ``channel_sample_t``  samples at 2 fs in channel order, one per channel per tick
in_ready_o          out   logic                 input sample accepted
out_valid_o         out   logic                 output sample valid
out_o               out   ``channel_sample_t``  filtered samples at fs in channel order
out_ready_i         in    logic                 output sample accepted
overrun_o           out   logic                 design-error strobe, never raised (see below)
==================  ====  ====================  ==============================================================

Both streams follow the valid/ready rules of the block. The payload is stable while valid is high and
ready is low, and valid never waits for ready.

Coefficients
------------

A coefficient is a 24-bit two's complement number in Q1.23, so 2^23 stands for 1.0 and the range is
-1 to 1 - 2^-23. Tap k multiplies the input k samples older than the newest one in the window (h[0]
multiplies the newest sample).

A write with ``coef_write_i.target`` 0 or 1 stores ``coef_write_i.data`` as tap
``coef_write_i.addr`` of bank 0 or bank 1. Writes with target 2 (the resampler prototype) or 3, and
writes to a tap index of MaxTaps or more, are ignored. For a linear-phase bank the host loads
h[0] to h[L/2 - 1], and the filter uses h[L - 1 - k] = h[k]. For a minimum-phase bank it loads h[0] to
h[L - 1]. Taps beyond the length in use are never read.

The registers refuse writes to a bank that is in use, so a write never meets a read of the same bank.
Once ``cfg_i.run`` is low the unit reads no bank at all (see `Run, stop and reset`_), and after a stop
the registers keep the stopped bank protected until the local stages have halted, which is far later.
A write always takes the RAM port, and a read in the same cycle would return the previous output,
which the checker reports as an error. The coefficient RAMs are not cleared by a reset or by the
clearing sweep, so the host loads both banks it intends to use after power-up.

Bank settings
-------------

``bank_cfg_i[b].mode`` selects linear (0) or minimum phase (1) for bank b. The length in use is
``bank_cfg_i[b].length`` with bit 0 cleared, raised to 64 when below 64 and lowered to MaxTaps when
above it. ``bank_cfg_i[b].delay`` belongs to the resampler and is not used here. The settings of a bank
must be stable while samples that use the bank are in the unit, which the registers guarantee by
refusing writes to a bank in use.

The bank for an input sample is ``cfg_gen_i[in_i.generation].bank``. It is read when the sample's job
starts in the lane, so ``cfg_gen_i[g]`` must hold while samples of generation g are buffered. An output
uses the bank of the input that completes its window, so the switch happens at the first output whose
newest input belongs to the new generation.

Arithmetic
----------

The inputs of each channel are numbered n = 0, 1, 2 and so on, counted from the last clear (reset or
RUN rising). An output is computed for every input with an odd number n, that is for the second, fourth
and every further second input of the channel. The count is not realigned at a generation change,
because the chain delivers an even number of inputs per generation.

For an output at input n with a bank of length L and taps h[k], the window holds x[n - a] for
a = 0 to L - 1, where x[m] is the sample of input m and x[m] = 0 for m < 0. The history is not cleared at
a bank switch, so the window of the first outputs after a switch holds inputs of the previous
generation. The framer marks those records as settling.

The accumulator is exact. For linear phase it is

.. code-block:: text

   acc = sum for k = 0 .. L/2 - 1 of  h[k] * (x[n - k] + x[n - L + 1 + k])

where each pre-added pair is a 25-bit sum that is never saturated or truncated. For minimum phase it is

.. code-block:: text

   acc = sum for k = 0 .. L - 1 of  h[k] * x[n - k]

The magnitude of acc stays below 2^55, so a 56-bit two's complement accumulator holds every sum without
overflow. The output is y = floor((acc + 2^22) / 2^23), which rounds to nearest with ties towards plus
infinity. If y is above 2^23 - 1 or below -2^23, it is replaced by that limit and the clip flag is set.

The output sample carries:

=============  =========================================================================================
Field          Value
=============  =========================================================================================
channel        channel of input n
sample         y
flags          bitwise OR of the flags of the L inputs x[n - L + 1] to x[n] (inputs before the clear
               count as no flags), with ``clip`` also set when y was saturated
pair           pair status of input n
generation     generation of input n
tag            time tag of input n
=============  =========================================================================================

Implementation
--------------

Input samples enter an input buffer of C entries, so a whole tick of C channels can be accepted back to
back while the lane works. The buffer is a ring of 2 x ceil(C/2) slots in two single-port RAM banks by
slot parity, so consecutive samples are always in opposite banks. An accepted sample is held for one
cycle in a write register (slot and data) and written into its bank in the next cycle. The register is
there for timing. In a layout of the unit on its own the clock reaches the RAM macros late, and the
hold buffers needed on a direct path from ``in_i`` to the write data made that path miss setup. The
buffer count takes a sample in the cycle it is accepted, so ``in_ready_o`` is the same as without the
register and the buffer never holds more than C samples.

The head of the buffer waits in the output register of its bank until its job starts. The next sample
is read into the output register of the other bank while the head waits, so the read enable and
address of the banks come from registers only and not from the job start or a stop. The write takes
the port of its bank, and a read waits a cycle when it meets the write on the same bank. A read of the
slot that is still being written takes the sample from the write register instead of the RAM, so the
first sample into an empty buffer reaches the lane as early as a direct write would allow. A stop
empties the buffer, and a write still pending at the stop goes to a slot that the stop has freed.

The coefficient port is the one path left from the ports of the unit to RAM pins without a register.
It drives the address, enable and data of the coefficient RAMs.

Each buffered sample is one job. Per channel a counter holds the input number n modulo
2^ceil(log2 MaxTaps). A job with even n writes the sample into the history and ends. A job with odd n
issues K steps, one per cycle. Step 0 writes the new sample into the odd history bank and takes it from
the job register as the newer operand of the first pair (linear) or as the first tap (minimum), while
the even bank reads x[n - L + 1] in linear phase. Step k > 0 reads x[n - k] and, in linear phase,
x[n - L + 1 + k] from the other bank. Every step reads h[k] from the coefficient bank of the job. The
history holds the last 2^ceil(log2 MaxTaps) inputs of each channel, which covers every legal length.

History sample m of channel c is stored in bank m mod 2 at address {c, (m mod 2^ceil(log2 MaxTaps)) / 2}.
An output job reserves one of two output slots when it starts and waits when both are reserved. The
slot takes the channel, pair status, generation and tag of the job at once and the sample and flags when
the lane finishes.

=====  =================================================================================================
Cycle  Work of one step
=====  =================================================================================================
0      issue: history and coefficient addresses, write of the new sample
1      RAM access
2      RAM output registers, operand select (an unread bank gives zero), 25-bit pair sum, negated
       coefficient
3      25 partial-product rows reduced to 6 by 3:2 compressors
4      6 rows reduced to the product in carry-save form
5      carry-save accumulator (4 rows to 2), seeded with 2^22 on step 0
6      low 28 bits of the finished sum resolved, carry out registered
7      high 28 bits resolved with that carry
8      saturation, written into the output slot, offered from cycle 9
=====  =================================================================================================

The product is a 24 x 24 array of 24 rows, pair bit j times the coefficient shifted by j, plus one more
row for the sign bit of the 25-bit pair, which adds the negated coefficient shifted by 24. All rows are
sign-extended to 56 bits, and the accumulator stays in carry-save form over the whole output, so no
stage holds more than one carry-propagate add of 28 or 29 bits.

An output job is offered on ``out_valid_o`` K + 12 cycles after its input was accepted when the lane is
idle and ``out_ready_i`` is high.

RAMs
----

============  ====================  =======================  ==========================================
RAM           Banks                 Words x bits per bank    Default build
============  ====================  =======================  ==========================================
history       2 (even, odd input)   C x 2^(ceil(log2         16,384 x 28 each (sample and flags)
                                    MaxTaps) - 1) x 28
coefficients  2 (bank 0, bank 1)    MaxTaps x 24             256 x 24 each
input buffer  2 (slot parity)       ceil(C/2) x 109          64 x 109 each
============  ====================  =======================  ==========================================

All are ``btm_ram_sp`` wrappers. Each history bank takes one access per cycle, a write or a read, and
the step schedule never gives it both.

Throughput and flow control
---------------------------

Back-to-back output jobs issue their K steps without a gap. Jobs that produce no output take one step
and follow each other every second cycle, because of the buffer read latency. A tick whose C samples
arrive into an empty buffer therefore delivers its last output C x K + 12 cycles after its first sample
when ``out_ready_i`` stays high.

``in_ready_o`` is low during reset and the clearing sweep, and while the buffer holds C samples, which
needs a whole tick of work still pending. While RUN is low after the sweep it is high, and inputs are
accepted and discarded.

At the worst legal setting (C = 128, r = 0, 256-tap minimum phase) a tick arrives every 51,200 cycles
and an output tick takes 128 x 256 + 12 = 32,780 cycles, measured in the test ``final_fir_budget_c128``.
The buffer is therefore empty when the next tick arrives, and with ``out_ready_i`` high ``in_ready_o`` is
never low outside the sweep. The unit adds no ready-low time of its own to what feeds it, which meets the
rule that every engine's ready-low time be shorter than the slack upstream. When the framer holds
``out_ready_i`` low, output jobs wait for a slot and the input side sees that delay, bounded by the
work of one tick.

Run, stop and reset
-------------------

After reset, and whenever ``cfg_i.run`` rises, the unit clears the history of every channel by writing
zeros to both history banks, one address per cycle, C x 2^(ceil(log2 MaxTaps) - 1) cycles in all
(16,384 at the default size). The input counters restart at 0. ``in_ready_o`` is low during reset and
the sweep. The sweep ends in operation if ``cfg_i.run`` is high, and otherwise the unit waits with
``in_ready_o`` high and discards what it accepts.

An input is kept only when it is accepted in a cycle in which ``cfg_i.run`` is high and was high in the
cycle before. Any other accepted input is discarded. When ``cfg_i.run`` falls, the buffer, the job in
progress and the lane are dropped at once. Results that were already complete in an output slot stay
on ``out_o`` until accepted, even after RUN rises again, so the protocol never withdraws a valid
sample. The framer accepts and discards while RUN is low, so in the block these slots drain within two
cycles.

``overrun_o`` pulses when a push meets a full input buffer or a result finds no reserved output slot.
The flow control excludes both, so it is a design-error indication and the checker fails on it.

Verification
------------

The testbench ``dv/unit/final_fir/tb_btm_final_fir.sv`` drives whole ticks of C channels back to back,
loads both banks through the coefficient port (with prototype writes mixed in), and checks every output
bit-exactly against a model written from this document (``btm_final_fir_model_pkg``), which keeps the
input history of each channel and computes each output directly from the formulas above. The sink
drops ``out_ready_i`` at random. Tests start from random RAM and flop contents, and they check that
``in_ready_o`` is low in the first cycle after reset and that no input is taken before the sweep has
had its full length. Scenarios switch banks at a generation change and
reload the idle bank, clear RUN in mid-traffic (outputs after the stop must be a prefix of the expected
ones, and held results may follow the restart), and reset in mid-tick. The checker
``btm_final_fir_chk`` asserts the handshakes of both streams, the input buffer (bound, no overfill, one
sample per channel, ready low only when full, no ready during the sweep), single use of every RAM port
per cycle and the output slot accounting.

=========================  ====  =====  ==================================================  ============
Test                       C     Max    Scenario                                            Cycles
=========================  ====  =====  ==================================================  ============
final_fir_lin64_c3         3     256    linear 64, then minimum 256, 70 % ready, events     480,199
final_fir_min64_c3         3     256    minimum 64, then linear 256, banks swapped,         264,587
                                        50 % ready, events
final_fir_extreme_c3       3     256    linear and minimum 256, coefficients at -2^23,      555,146
                                        inputs at both full-scale limits, then random
final_fir_stall_c3         3     256    linear 64, then minimum 64, 3 % ready, events       76,210
final_fir_lin256_tone_c1   1     256    -1 dBFS tone, linear 256 lowpass, then minimum      351,701
final_fir_min256_tone_c1   1     256    -1 dBFS tone, minimum 256, then linear 64           121,847
final_fir_budget_c128      128   256    51,200-cycle ticks, linear then minimum 256,        3,096,450
                                        no stall, ``in_ready_o`` never low
final_fir_stress_c128      128   256    ticks back to back, minimum 256 then linear 64,     2,342,049
                                        60 % ready, events
final_fir_t64_c1           1     64     lengths 65 and 200 clamp to 64                      30,900
final_fir_t96_c5           5     96     channel count and history not powers of two         189,850
=========================  ====  =====  ==================================================  ============

"Events" are the bank switch with reload, the stop and restart, and the reset, each in mid-traffic. The
tone tests also require at least one pre-added pair beyond 24 bits (linear phase) and no clipped
output. Every test passes, and the longest runs in under 20 s.

The unit is laid out on its own at NumChannels 16 with MaxTaps 256 (``make pnr UNIT=btm_final_fir``,
synthesis.rst, Unit layouts), because at the default size its detailed router needs more memory than a
build host gives one layout.
