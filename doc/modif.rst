Modulator interface
===================

``btm_modif`` drives the clocks of the two modulator groups, captures every bitstream through a
two-flop synchronizer, packs 16 modulator periods of each stream into one word and hands the words to
the sinc decimator one at a time. On the way out each word passes an instability detector that keeps
its state per stream in RAM, flags the stream and can pulse the reset of its modulator.

Group A is modulator 0 of every channel and group B is modulator 1. Stream s = channel x M + modulator.
All timing below is in cycles of ``clk`` (409.6 MHz, one modulator period is 400 cycles). A cycle is
named by the values that ``mod_phase_i`` and ``mod_period_i`` hold in it, and P(n) is the cycle in
which ``mod_period_i`` is n and ``mod_phase_i`` is 0.

Parameters and ports
--------------------

=============  ==========  ====================================================
Parameter      Range       Meaning
=============  ==========  ====================================================
NumChannels    1 to 128    channels C
NumModulators  1 or 2      modulators per channel M
NumStreams     derived     S = C x M
=============  ==========  ====================================================

========================  ===  =====  ====================================================================
Port                      Dir  Width  Description
========================  ===  =====  ====================================================================
clk                       in   1      clock
rst_ni                    in   1      reset, active low, released synchronously
mod_phase_i               in   9      modulator phase from the time base, 0 to 399, +1 per cycle
mod_period_i              in   32     modulator period counter, +1 when the phase wraps to 0
cfg_i                     in   cfg_t  local configuration ``cfg_local`` (run, phase_offset, generation)
capture_cfg_i             in   18     capture cycles of groups A and B
inst_cfg_i                in   81     instability detection and reset pulse settings
reset_pulse_valid_i       in   1      host request for a reset pulse (strobe)
reset_pulse_stream_i      in   8      stream whose modulator is pulsed
mod_clk_a_o               out  1      clock of group A, registered
mod_clk_b_o               out  1      clock of group B, registered
mod_rst_o                 out  S      modulator resets, active high, registered, bit s for stream s
mod_data_a_i              in   C      bitstreams of group A, asynchronous
mod_data_b_i              in   C      bitstreams of group B, asynchronous, ignored when M = 1
word_valid_o              out  1      word stream to the sinc
word_o                    out  27     ``mod_word_t``
word_ready_i              in   1      sinc takes the word
instability_o             out  1      strobe, one per detection
instability_stream_o      out  8      stream of the detection
health_stream_i           in   8      health read address
health_o                  out  4      health figure of the stream addressed in the previous cycle
gen_start_period_o[2]     out  2x32   start period P0_g = 16 x W0 of generation g, registered
overrun_o                 out  1      strobe, a holding entry was overwritten before it was read
========================  ===  =====  ====================================================================

``cfg_i`` is the local configuration from ``btm_local_cfg`` (see `Local configuration switch`_),
which the sinc, the droop and H1 to H5 also use. It changes only at the start of a cycle that follows
phase 0 of a period that is a multiple of 1,024.

Modulator clocks
----------------

Both clocks are registered outputs with a high time of exactly 200 cycles. A clock rises only after it
has been low for at least 200 cycles, in the first cycle in which ``mod_phase_i`` equals its offset.
The offset of group A is 0, so in steady state ``mod_clk_a_o`` is high exactly in the cycles with phase
0 to 199. The offset of group B is ``cfg_i.phase_offset`` (a value above 399 acts as 399), sampled in
the last high cycle of ``mod_clk_b_o`` and in the first cycle after reset. The default offset of 200
cycles delays B by 488 ns.

.. code-block:: text

   mod_phase_i   0         200       0         200       0
                 +---------+         +---------+         +---
   mod_clk_a_o   |         |         |         |         |
              ---+         +---------+         +---------+
                           +---------+         +---------+
   mod_clk_b_o             |         |         |         |       offset 200
              -------------+         +---------+         +---

An offset change takes effect at the next rising edge of B that follows a falling edge at which the
new value was sampled. Only the low time before that edge changes. If B samples a new offset o_new at
the falling edge of a period whose edge used o_old, the low time is 200 + ((o_new - o_old) mod 400)
cycles, so the edge moves later by 0 to 399 cycles and never earlier. The high time is always 200
cycles and the low time is always between 200 and 599 cycles, so no runt pulse is possible. The checker
asserts both bounds and that each edge of B rises at the sampled offset.

In reset both clocks and every bit of ``mod_rst_o`` are low. After reset the low count starts from
the second cycle out of reset, so a clock first rises in the first cycle from cycle 201 on (cycle 0
being the first out of reset) in which ``mod_phase_i`` equals its offset. With phase 0 in cycle 0 and
the default offsets, ``mod_clk_a_o`` first rises in cycle 400 and ``mod_clk_b_o`` in cycle 600. With M = 1 ``mod_clk_b_o`` keeps running with
the same rules, and ``mod_data_b_i`` is ignored.

Edge numbers and capture
------------------------

Edge n of a group is the rising edge of its clock whose first high cycle R(n) lies in modulator period
n (``mod_period_i`` = n in that cycle). Edge n of A is at P(n), and edge n of B is at P(n) + offset.
Because B is numbered by the period in which it rises, its number always agrees with the time base,
and the offset is a delay that later stages compensate.

Each group has its own capture cycle c (``capture_cfg_i.capture_a`` and ``capture_b``, values above
399 act as 399). The values are copied while the interface is not running and held while it runs. For
edge n the synchronizer's first flop samples the input pin at the ``clk`` edge that ends cycle
R(n) + c. That is c + 1 clock periods after the ``clk`` edge that raised the modulator clock, so the
sampling points of one group cover one modulator period, from 2.44 ns after its edge up to the
``clk`` edge that raises its next edge. The bit sampled there is the bit launched by edge n whenever
the round trip from the ``clk`` edge through the modulator to the pin is longer than the hold time and
shorter than (c + 1) x 2.441 ns minus the setup time. With a longer round trip the smallest capture
cycles return the bit of edge n - 1 and must not be used. The testbench's modulator changes its output
1.5 ns after the ``clk`` edge that raises its clock, so every capture cycle from 0 to 399 is valid
there.

The synchronized value is taken into the capture register two cycles later, and in cycle
R(n) + c + 3 (the slot of edge n) it is written into the packing register of each stream at bit
position n mod 16 of word n div 16. The label n travels with the synchronizer delay, so a bit that
arrives after the next edge or after a word boundary still lands in the word and position of its own
edge, whatever the capture cycle and phase offset.

When an offset decrease stretches B past a whole period, B has no edge in that period. The slot of the
next edge n + 1 then also writes position n with the bit of edge n - 1. If the repeated bit completes a
word, bit 0 of the next word is written after that word has been copied to its holding bank.

Words
-----

Word k of a stream holds the bits of edges 16k to 16k + 15, bit j from edge 16k + j, so bit 0 is the
earliest. Each group completes its word in the slot of its own edge 16k + 15, or in the slot that
repeats it.

============  ======  ==================================================================
Field         Bits    Meaning
============  ======  ==================================================================
stream        26:19   stream number s
bits          18:3    the 16 bits, bit 0 from the earliest period
unstable      2       the stream is flagged for this word (see `Instability detection`_)
generation    1       ``cfg_i.generation`` in the slot that wrote bit 0 of the word
word_parity   0       bit 0 of the word number k, which selects the test unit's injection slot
============  ======  ==================================================================

The generation of a word is taken in the slot that provides its bit 0, so a new generation begins
with the first word whose bit 0 slot comes after the switch.

First word of a generation
^^^^^^^^^^^^^^^^^^^^^^^^^^

When the generation changes at phase 0 of period 16m (the local switch, where m is a multiple of 64),
the new value is seen from cycle P(16m) + 1. The first word of the new generation is W0 = m in both
groups, for every capture cycle and phase offset, because:

* the slot of bit 0 of word m is at P(16m) + o + c + 3, with o = 0 for A and o up to 399 for B, or
  400 cycles later when B skips edge 16m and the slot of edge 16m + 1 writes bit 0. It therefore lies
  between P(16m) + 3 and P(16m) + 1,201, after the switch;
* the slot of bit 0 of word m - 1 is at most P(16m - 16) + 1,201 = P(16m) - 5,199, before the switch;
* when B skips edge 16m - 1, the slot of edge 16m completes word m - 1 and starts word m, so it also
  takes the new generation.

The same argument holds for a change at the start of any word, so the testbench also changes the
generation at other word boundaries. Both groups start the generation on the same word, and so every
round carries one generation (asserted as ``round_generation_agrees``). The test ``switch`` evaluates
these slot positions for every offset and capture cycle from 0 to 399, with and without a skip on
either word (640,000 cases), and then runs switches at multiples of 1,024 periods.

The interface reports the start of each generation on ``gen_start_period_o[g]`` = 16 x W0, from group A
(B starts on the same word). The value is written in the cycle after the slot of bit 0 of the first word
of generation g, about 16 periods before that word reaches the sinc, and holds until generation g
starts again. The phase offset of a new generation takes effect at the falling edge of B that follows
the switch, so bit 0 of W0 of B can still be sampled at the old offset. That bit lies inside the
settling span of the new generation (the first 17 outputs of H(r + 1) are incomplete).

Holding buffer and rounds
-------------------------

When a group completes word k, its C words are copied from the packing registers into the group's
holding bank, one entry per cycle in channel order, in the C cycles after the completing slot. The word
is held from the cycle after the copy ends. A round k starts when both groups (A only when M = 1) hold
word k and the detector pipeline is empty. It sends the S words in stream order s = 0 to S - 1 (for each
channel A before B), one issue every second cycle at most. A round ends well before the next copy, so
the sinc has a whole word period to take a group's words.

An entry is overwritten before it is read when a copy writes it while it still holds a word whose
stream has not been issued. A read in the same cycle as the write still returns the old word. Such an
overwrite is a design error. It raises ``overrun_o`` for one cycle per entry, and the bound checker
fails ``hold_not_overwritten``.

Latencies without backpressure, from the completing slot X of the group that completes last:

=======================================  =========================================================
Event                                    Cycle
=======================================  =========================================================
slot of edge n                           R(n) + c + 3
word held                                X + C + 1
first issue of the round                 X + C + 2 or X + C + 3 (issues use every second cycle)
issue of stream s                        first issue + 2s
``instability_o`` for a word             its issue + 5
word valid on ``word_o``                 its issue + 6
``health_o``                             one cycle after ``health_stream_i``
=======================================  =========================================================

For group A X = P(16k + 15) + c_a + 3, and for group B X = P(16k + 15) + offset + c_b + 3 (one period
later when the edge 16k + 15 of B is skipped).

Flow control
------------

The word stream follows the valid/ready rules: ``word_o`` is stable while ``word_valid_o`` is high
and ``word_ready_i`` low, and valid never waits for ready. Words pass a four-entry output queue.
Issues are credited against it, so the detector pipeline never stalls and a word is never lost.

The sinc takes one word per at most two cycles. On top of that, ``word_ready_i`` may stay low for
stalls totalling at most T cycles per round without an overrun, where

* T = 5,100 - 2S when M = 2 (4,588 cycles at the default C = 128),
* T = 6,300 - 2S when M = 1.

The bound keeps every read of a round before the copy of the next word into the same entry, and every
mark of a word read before the pulse visits of the word two later (see `Reset pulses`_). It includes the
worst case of phase offset 399, capture cycles 0 for A and 399 for B, and an offset decrease that skips
the last edge of a word, which makes group B complete one period late. The unit's own issue rate
leaves more than 4,500 of the 6,400 cycles of a word period for stalls at C = 128, M = 2.

Instability detection
---------------------

The detector sees the words of each stream in order and keeps 56 bits of state per stream in a
single-port RAM (read at issue, written five cycles later, on the other cycle parity). Each stream is
in one of three modes: normal, reset and blanking. A word is evaluated in these steps.

1. The word is pulsed if the modulator reset of its stream was active during its periods (see
   `Reset pulses`_).
2. In reset mode, a word that is not pulsed ends the reset when a pulsed word has been seen since the
   detection, or when it is the third word after the detection and none of the words since was pulsed
   (the reset width was set to 0 between the request and its visit). The mode becomes blanking with
   ``inst_cfg_i.blanking`` words left, and the blanking count includes this word.
3. In blanking mode with no words left, the mode becomes normal.
4. A pulsed word is flagged and puts the stream in reset mode with a pulsed word seen.
5. Otherwise, in reset mode the word is flagged. In blanking mode the word is flagged and one blanking
   word is used up.
6. In normal mode the limits below are checked. A detection flags the word, strobes
   ``instability_o`` with the stream and adds to the health figure. With ``inst_cfg_i.auto_reset`` set
   and a nonzero ``reset_width`` it requests a reset pulse (in the strobe cycle) and enters reset mode,
   otherwise it enters blanking mode with ``blanking`` words left. Without a detection the word is not
   flagged.

Leaving normal mode clears the run and window state, which advance only in normal mode, so detection
starts afresh with the first normal word. Without automatic reset a detection is therefore followed by
``blanking`` flagged words, and a modulator that stays stuck is detected again once its next run
exceeds the limit.

Run length. The run length of a bit is the number of consecutive equal bits ending with it, counted
across word boundaries from the first normal word after the state was cleared, saturating at 65,535. A
word is over the limit when any of its bits has a run length greater than ``run_limit``. A limit of 0
turns the check off. A run of exactly ``run_limit`` bits is accepted.

Ones density. Ones are counted over consecutive, non-overlapping windows of ``density_window`` words,
the first starting with the first normal word after the state was cleared. At the end of each window
(its last word counted) the count is compared, and the window is over the limit when the count is below
``density_low`` or above ``density_high``. A count equal to either limit is accepted. A window of 0
turns the check off. The count saturates at 4,095. A window that is shortened while a count is in
progress ends at the first word that reaches the new length.

=================  =====  =================================================================
Field              Bits   Use
=================  =====  =================================================================
run_limit          16     longest accepted run of equal bits, 0 off
density_window     8      window length in words, 0 off
density_low        12     lowest accepted ones count per window
density_high       12     highest accepted ones count per window
reset_width        16     reset pulse width in modulator periods, 0 no pulse
blanking           16     flagged words after a pulse or a detection without reset
auto_reset         1      a detection requests a reset pulse
=================  =====  =================================================================

The settings are read in the cycle four cycles after the word's issue. Changing them while running
is allowed and affects the words evaluated from then on.

Health. Each stream has a 4-bit health figure, 0 for a healthy stream. A detection adds 4, saturating
at 15. A word without a detection whose number k is a multiple of 256 (one word in 4.096 ms) takes 1
off a figure above 0. Figures are flops, cleared with the state RAM, and ``health_o`` returns the
figure of ``health_stream_i`` one cycle later, 0 for a stream number of S or more.

Reset pulses
------------

A sweep visits every stream once per modulator period, stream s in the cycles with phase s + 2 (the
pending request is taken) to s + 4 (the pulse state is updated). A request made by the host
(``reset_pulse_valid_i``, ignored for a stream of S or more) or by a detection is taken at the first
visit whose phase s + 2 cycle comes after the request cycle. A request in that cycle itself waits for
the next visit. The visit that takes a request starts a pulse of ``reset_width`` periods, with the
width read in the cycle with phase s + 3. A request during a pulse restarts it. ``mod_rst_o[s]``
changes only in the cycle with phase s + 5, so a pulse is high for exactly ``reset_width`` x 400
cycles. The pulse counters are in a RAM whose contents are used
only while the stream's pulse is active, so they need no clearing.

A period p marks stream s when ``mod_rst_o[s]`` is high in the cycle with phase s + 4 or s + 5 of
that period. Word k is pulsed when any of the periods 16k to 16k + 15 marks its stream. Marks are
recorded only while running and from period 16K on (K is the start word), and they are kept in two
bits per stream by word parity, each cleared when the detector reads it. Every read of a word's mark
follows the visits of its last period because a round cannot start earlier than C + 4 cycles into that
period.

Run control and reset
---------------------

After reset, and whenever ``cfg_i.run`` is found high while idle, the detector state RAM is cleared by
an address sweep of S cycles, health figures and marks are cleared, and no word is produced. After
reset the sweep also waits until both clocks have risen once. In the last sweep cycle the start word
K = ((``mod_period_i`` div 1,024) + 1) x 64 is taken, the first multiple of 64 after the current word,
and, if ``cfg_i.run`` is still high, the interface runs. Each group starts packing with the slot that
writes bit 0 of word K, so both groups start on their own word boundary with the same word number, and
``gen_start_period_o`` of the running generation becomes 16 K. Because RUN rises at a switch point,
which is phase 0 of a multiple of 1,024 periods, packing starts 1,024 periods (1 ms) after it.

From K on, the words of a run are numbered without a gap, so the count of a stream's words since the
sweep has the parity of the word index, and the droop pairs words (2i, 2i + 1) (asserted as
``first_round_is_start_word``, ``rounds_consecutive`` and ``start_word_aligned``).

When ``cfg_i.run`` falls, packing stops, the round in progress is abandoned and words still in the
detector pipeline are dropped with their state updates, strobes and pulse requests. Words already in
the output queue (four at most) are still presented, and the sinc, which is stopped as well, takes and
discards them. Capture and pulses go on while stopped.

During reset ``word_valid_o``, ``instability_o``, ``overrun_o`` and ``health_o`` are low, and the
clocks and ``mod_rst_o`` are low as stated above. A pulse request or a health read in the first cycle
after reset is served normally.

Storage
-------

=======================  ======================  =============================================
Store                    Size at C = 128, M = 2  Implementation
=======================  ======================  =============================================
packing registers        256 x 16 bits           flops
holding banks            2 x 128 x 16 bits       ``btm_ram_1r1w``, 2,048 bits per bank
pulse counters           256 x 16 bits           ``btm_ram_1r1w``
detector state           256 x 56 bits           ``btm_ram_sp``
health figures           256 x 4 bits            flops, read in one cycle
pending requests, marks  3 x 256 bits            flops
=======================  ======================  =============================================

Every array over 4,096 bits is a single-port RAM. The holding banks are one per group, so the copy of
one group and the reads of the other never share a bank.

Local configuration switch
--------------------------

``btm_local_cfg`` holds ``cfg_local``, the configuration of the stages in local time (this interface,
the sinc, the droop and H1 to H5). It follows the active configuration of the registers only where
the resampler no longer needs inputs of the old one, and only at a switch point, so that every
generation starts its words on a multiple of 64.

================  ===  =======  ==================================================================
Port              Dir  Type     Description
================  ===  =======  ==================================================================
clk               in   1        clock
rst_ni            in   1        reset, active low, released synchronously
cfg_i             in   cfg_t    active configuration from ``btm_regs``
mod_period_i      in   32       modulator period counter from the time base
mod_phase_i       in   9        modulator phase from the time base
gen_done_i        in   1        strobe, the resampler has finished the token with ``last`` set of
                                generation ``cfg_local_o.generation``
cfg_local_o       out  cfg_t    local configuration, registered
local_run_o       out  1        ``cfg_local_o.run``
gen_start_o       out  2        strobe per generation, in the first cycle in which ``cfg_local_o``
                                holds a configuration of that generation with RUN set
================  ===  =======  ==================================================================

A switch point is a cycle in which ``mod_period_i`` is a multiple of 1,024 and ``mod_phase_i`` is 0.
At the first switch point at which

* ``cfg_i.generation`` differs from ``cfg_local_o.generation``, and
* ``cfg_local_o.run`` is clear, or ``gen_done_i`` has been seen since the last switch (a strobe in the
  switch point itself counts),

``cfg_local_o`` takes ``cfg_i`` at the end of that cycle. The new value is visible from the next cycle,
and the latched ``gen_done_i`` is cleared with the switch. A strobe can arrive any time before the
switch point and is held for it. A start (RUN rising in the local configuration) needs no strobe
because the old configuration has no ticks left. After reset ``cfg_local_o`` is the reset value of the
active configuration (run clear, rate 0, bank 0, phase offset 200, pulse period 1,000 ms, label 0,
generation 0) and no strobe is held.

Note that the switch waits for the generation bit to differ. Two applies that take effect before the
local stages have switched would bring the bit back, and the second one would never reach them, so the
registers must not apply again before the local switch has followed.

The checker ``btm_local_cfg_chk`` asserts the reset value, that ``cfg_local_o`` takes ``cfg_i`` at
every switch point where the rule allows it and is stable in every other cycle, and that
``local_run_o`` follows it. The testbench ``dv/unit/local`` compares ``cfg_local_o`` in every cycle
with a model of the rule. It covers a start, strobes long before the switch point, in the switch
point itself and one cycle after it, a stop and a restart, a reset with a strobe held, and twelve
random applies with and without strobes.

Verification
------------

The bound checkers ``btm_modif_chk`` and ``btm_modif_buffer_chk`` assert the clock high and low times,
the rise of A at phase 0 and of B at its sampled offset, that ``mod_rst_o`` changes only at its visit,
the valid/ready rules of the word stream, the round start and issue rules, the output queue credits,
one access per cycle on the state RAM, that no holding entry is overwritten or read twice, that
``overrun_o`` is raised exactly for such overwrites, that no slot arrives during a copy, that
packed edge numbers step by one or two, that both words of a round carry the same generation, that the
start word is a multiple of 64 and the rounds of a run carry consecutive word numbers from it, and that
``gen_start_period_o`` holds the first word of a generation when its round starts. The overrun test disables only the assertions that forbid an
overwrite and ``overrun_o``.

The testbench ``tb_btm_modif`` contains a modulator model per stream that records every launched bit
by edge number, a model of the pulse sweep, a bit-serial model of the detector and the health figures,
and a model of the run control, all written from this document. It checks every word (stream order,
bits, generation, unstable flag), every instability strobe, ``mod_rst_o`` in every cycle and
``health_o`` whenever no word is in flight, and it measures the smallest distance between the read of
a holding entry and the copy that overwrites it. It also checks ``gen_start_period_o`` at the first round
of every run and of every generation. The generation changes only at the start of a word, as the local
switch makes it (one in 1,024 periods at the top level). While the interface is idle or in reset, the
testbench moves the time base ahead to a few periods before a multiple of 1,024 (by a multiple of four
periods, so no edge looks skipped), which stands for up to a millisecond of idle time and keeps a start
from waiting 1,024 periods. Every test starts from random RAM and flop contents and has a cycle
watchdog.

=============  ==============================================================================
Test           Stimulus
=============  ==============================================================================
capture        capture cycle pairs (A, B) of (0, 0), (399, 399), (0, 399), (399, 0), (1, 398),
               (2, 3), (200, 100) and (17, 250) at offsets 0, 200 and 399 (the first four pairs
               and (3, 200) at C = 128), a restart for each, two generation changes in mid-run at
               word boundaries, some together with the start
offset         24 offset changes in mid-run, increases and decreases, skips of bit 15 and bit 0
unstable       runs of 40, 41 and 42 bits against a limit of 40, windows of 31, 32, 96 and 97
               ones against 32 and 96, stuck modulators with and without automatic reset, host
               pulses (one starting in the last period of a word, short ones ending before the
               start word), a width cleared between request and visit, a width of 0, health
               decay at a word number that is a multiple of 256
backpressure   a stall of T cycles at the start of every round at offset 399 and capture cycles
               0 and 399, a skip of the last edge of a word, then random stalls
overrun        stalls beyond T, ``overrun_o`` expected
reset          four resets in mid-traffic with pulses and detections in progress, one released
               late in the last period of a word, requests in the first cycle after reset
switch         the first-word argument above for all 640,000 cases, then capture pairs and
               offsets (A, B, offset) of (0, 399, 399), (399, 0, 0) and (17, 250, 200) with a
               switch at a multiple of 1,024 periods at the start word, and one 64 words later
=============  ==============================================================================

Each test runs at C = 1, 3 and 128 with M = 2 and at C = 2 with M = 1, except backpressure (C = 3,
128 and 2 with M = 1) and overrun (C = 128, and 2 with M = 1). All 25 runs in ``dv/unit/modif/unit.mk``
pass (``make test-modif_<test>_<build>``, for example ``make test-modif_switch_c3``), the longest
(unstable) in about 1.6 million cycles. The local switch has its own two runs,
``make test-local_cfg_switch`` and ``make long-local_cfg_random``, which pass in about 12 and 13
million cycles. With a stall of T cycles in every round, the smallest
distance between the read of a holding entry and its overwrite was 104 cycles at C = 3 and 105 cycles
at C = 128, M = 2. Without stalls it was 5,091 cycles at C = 128.
