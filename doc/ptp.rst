PTP clock and event capture
===========================

In a cabled spread the node's host runs IEEE 1588 (two-step, delay request-response) over its Ethernet
port in software, and the PHY marks the start of every PTP event frame on a strobe. ``btm_ptp`` gives
the host a PTP hardware clock, hardware timestamps of those strobes, and a pulse at every boundary of the
pulse period on the PTP time scale. In PTP mode the time base takes its grid from these pulses instead
of from the timepulse and the servo (see the time base document, PTP mode). The unit runs on ``clk``
whatever the source, so the host can bring the clock into step before it selects PTP.

The unit has three parts: the clock, the event capture with its FIFO, and the pulse generator. Its
registers are in the PTP group of the interface document. This document defines every value that
leaves the unit bit-exactly.

Clock
-----

Time is a 48-bit count of seconds S, a count of nanoseconds N within the second (0 to 999,999,999) and
a 32-bit fraction F of a nanosecond. It is convenient to write the whole value as one integer in units
of 2^-32 ns,

   Z = (S x 10^9 + N) x 2^32 + F

taken modulo 2^48 x 10^9 x 2^32, so the seconds wrap at 2^48. Z_c denotes the value of the clock in
cycle c, that is, at the rising edge of ``clk`` that begins cycle c. Between two edges the clock is taken
to run linearly, so an instant x of a cycle after the edge of cycle c has the PTP time
Z_c + x (Z_{c+1} - Z_c).

In every cycle the clock advances by the addend in force, A_c, so Z_{c+1} = Z_c + A_c, except in the
cycles given below for a set and for a crossing that applies a step. The addend is 2 ns plus a 32-bit
fraction, A = (2 x 2^32 + ADDEND) in units of 2^-32 ns, where ADDEND is the register value. Nominal is
0x7100_0000 (2.44140625 ns, exactly one cycle of 409.6 MHz), and one LSB is 0.095 ppb. An addend more
than 500 ppm from nominal is refused, so ADDEND lies within 0x70B0_0000 to 0x7150_0000
(5,242,880 LSB either side).

After reset Z = 0 and the addend is nominal.

Set
^^^

A set loads the clock with S and N from the PTP_SET registers and F = 0. The register unit gives it as a
one-cycle strobe in cycle t, the cycle after the write's access cycle, and Z_{t+1} is the set value.
The set value replaces whatever the clock would have counted, including a rollover or a crossing that
falls in cycle t. ``set_time_i`` is {seconds 47:0, nanoseconds 29:0} (``ptp_set_t``). A set also
discards a step strobed in its own cycle, which the register unit never produces. A set is accepted only
while the data path is stopped and no apply is armed (interface document). A set
discards a pending step and keeps a pending addend and synchronized bit, which are applied at the next
crossing of the set clock.

Step and addend
^^^^^^^^^^^^^^^

A step D is a signed whole number of nanoseconds with abs(D) <= 10^9. A step, an addend and the
synchronized bit are written to a pending copy and take effect together at the next crossing (see
`Pulse generator`_). A later write replaces the pending value of the same kind. The register unit gives
each write as a one-cycle strobe in cycle t, the cycle after the access cycle. An adjustment strobed in
cycle t is applied at a crossing in cycle c when t <= c - 2, and otherwise at the next crossing. So a
crossing in cycle c applies, of each kind, the last write strobed in cycle c - 2 or earlier that no
earlier crossing applied, and a write strobed in cycle c - 1 or c stays pending for the next crossing,
even when an older write of its kind is applied at c. At the
crossing cycle c that applies them:

   Z_{c+1} = Z_c + A' + D x 2^32

where A' is the new addend (the old one when no addend is pending) and D is the pending step (0 when none
is pending). A' is in force from cycle c on. The crossing cycle's own value Z_c is not stepped, so the
crossing and its stamp are those of the old time scale. Nothing pending remains after the crossing.
PTP_STATUS.PENDING is high from the cycle after the strobe to the crossing cycle c.

Resolved values
^^^^^^^^^^^^^^^

The 62-bit add of nanoseconds and fraction, with its rollover at 10^9 ns, does not close in one cycle at
409.6 MHz. The RTL splits the sum with its carries one stage behind and decides the rollover a cycle ahead
(again after a set or a step), but every value that leaves the unit is the resolved value Z_c defined
above: N is always below 10^9 and F is exact.

Time read
^^^^^^^^^

A read of PTP_TIME_NS latches the whole clock. It returns N and holds S and F for PTP_TIME_SEC_LO,
PTP_TIME_SEC_HI and PTP_TIME_FRAC until the next PTP_TIME_NS read. The latched value is Z_s, where s is
the setup cycle of the read. A read of PTP_TIME_NS has three wait states, and the other three are
ordinary register reads.

Event capture
-------------

``ptp_event_i[1:0]`` are asynchronous. Input 0 marks the start of a received event frame and input 1
that of a sent one. Each passes its own ``btm_sync``, and a rising edge of a synchronizer's output is an
event of that input when its bit of PTP_EVENT_ENABLE is set in the cycle the edge is seen. A strobe must
be high for at least 2 cycles (4.9 ns) and low for at least 2 cycles, so its rising edges are at least
4 cycles (9.8 ns) apart. Closer edges may be merged or lost without a count.

Stamp
^^^^^

Let c_s be the first cycle in which the synchronizer's output is high. The input was sampled high at the
edge of cycle k = c_s - 1, so the strobe rose within the cycle before that edge. The stamp is the centre of
that cycle,

   stamp = Z_k - floor(A_{k-1} / 2)

where A_{k-1} is the addend used for the add from Z_{k-1} to Z_k (a step applied there is not counted).
Its error against the true PTP time of the edge is within half a cycle of the clock, 1.2207 ns at the
nominal addend and 1.2213 ns at +500 ppm, with ideal ports, inside the +/-1.25 ns of the requirements.
In the chip the stamp also moves with the path from ``ptp_event_i`` to the synchronizer's first flop,
whose window is -50 to +100 ps (``syn/constraint.sdc``), so the bound at the port is 1.3213 ns, 71 ps
beyond the requirement. The port buffer and the flop's setup time alone take about 60 ps at WC. The stamp is
resolved into seconds, nanoseconds and a fraction, and the fraction is cut to its upper 16 bits (2^-16 ns).

FIFO
^^^^

Every event writes one entry into a FIFO of 16 entries. Events of both inputs in one cycle write input 0's
entry first and input 1's second. An entry is:

==========  =====  ==============================================================
Field       Width  Meaning
==========  =====  ==============================================================
input       1      0 or 1
lost        1      an event of either input was lost since the last entry written
lost0       8      events of input 0 lost since the last entry written, saturating
lost1       8      the same for input 1
sec         48     stamp, seconds
ns          30     stamp, nanoseconds
frac        16     stamp, 2^-16 ns
==========  =====  ==============================================================

An event that finds the FIFO full is lost. It is counted in the input's lost count for the next entry,
strobes ``lost_o[i]`` (counted by the register unit in PTP_LOST0 or PTP_LOST1) and raises the CAPTURE_LOST
interrupt. The counts and the lost flag start again from zero with every entry written. When input 0's
entry of a cycle takes the last slot and input 1's event is lost, that loss is counted in the next entry
written after input 0's.

The host reads the entry at the head through PTP_CAPTURE_INFO, PTP_CAPTURE_FRAC, PTP_CAPTURE_NS and
PTP_CAPTURE_SEC_LO, and a read of PTP_CAPTURE_SEC_HI returns the last word and pops the entry. A pop
takes effect at the end of the read's last access cycle. An event written in the cycle of a pop is
accepted when the pop frees its slot, so a full FIFO loses no event in that cycle. A pop of an empty FIFO
does nothing, and every entry word then reads zero. PTP_CAPTURE_INFO.VALID shows that the head holds an
entry, and PTP_STATUS gives the count.

A host that pairs entries with its messages counts its own strobes per input. An entry with the lost flag
tells it how many strobes of each input were skipped before it, so every later entry is paired with the
right message even when losses of both inputs are mixed.

Pulse generator
---------------

The generator marks every boundary, the instants where the clock crosses a whole multiple of the pulse
period P within the second. The pulse period in force (ACTIVE0) must divide 1,000 ms, so P is one of 1,
2, 4, 5, 8, 10, 20, 25, 40, 50, 100, 125, 200, 250, 500 and 1,000 ms. Every second begins at a boundary,
and boundary n of second S (n from 0 to K - 1, K = 1,000 / P) lies at

   B = (S x 10^9 + n x P x 10^6) x 2^32

with the label L = (S x K + n) modulo 2^32. At P = 1,000 ms the label is the PTP second. K and the
reciprocal of P in nanoseconds come from a constant table indexed by P. With a period in force that does
not divide 1,000 ms the generator marks no boundary.

The generator holds one target boundary. The crossing cycle of the target B is the first cycle c with
Z_c >= B. After the crossing, the target is the next boundary, B + P x 10^6 x 2^32, or, when the crossing
applies a step, the boundary after the stepped one (below). After reset, after a set and after a change of
the period in force, the target is the first boundary B with B > Z_t + 100 ns, where t is the cycle in
which the new value or period takes effect (``period_ms_i`` changes in cycle t), and after a set
this is the first boundary B with B > (set value) + 100 ns. A boundary closer than 100 ns to such a
change is therefore skipped, and a crossing that falls in the cycle of a set or of a change of the
period is not marked, because the target is realigned instead.

Stamp
^^^^^

The crossing instant lies delta cycles before the edge of the crossing cycle. With the overshoot
ov = Z_c - B (0 <= ov < A_{c-1}), taken with the nominal reciprocal of the addend, no divide:

   delta = floor(ov x 6,871,948 / 2^32)

in units of 2^-24 cycles, 25 bits (one integer bit, because ov can exceed a nominal cycle by 500 ppm).
6,871,948 is 2^32 / 625 rounded up, and a nominal cycle is 625 x 2^24 units of Z. The error of the nominal
reciprocal is at most 0.0005 of a cycle (1.22 ps) at 500 ppm.

Step split
^^^^^^^^^^

A step D applied at a crossing is split into whole periods and a remainder, with P_ns = P x 10^6:

   q = floor((D + P_ns / 2) / P_ns),   p = D - q x P_ns

so -P_ns / 2 <= p < P_ns / 2, and abs(q) <= 1,001. The RTL forms q with the table's reciprocal of P_ns
and one correction, never with a divide. The pulse of that crossing starts the interval of label L + q
(modulo 2^32), whose start lies p before the crossing in the stepped PTP time (after it when p is
negative). The next target is the boundary of index (S x K + n) + q + 1 on the stepped clock. The step
flag of the pulse is set when D is not zero.

Pulse
^^^^^

Each crossing gives one pulse on ``pulse_o`` (``ptp_pulse_t``), strobed by ``pulse_valid_o`` within 16
cycles of the crossing cycle:

================  =====  ======================================================================
Field             Width  Value
================  =====  ======================================================================
label             32     L + q, modulo 2^32
grid_ok           1      the boundary is a multiple of ``shadow_period_ms_i`` within its second,
                         that period divides 1,000 ms, and the crossing applies no step other
                         than zero
grid_label        32     (S x K' + n x P / P') modulo 2^32, with P' = ``shadow_period_ms_i`` and
                         K' = 1,000 / P', when grid_ok, else 0
grid_period       10     P', the shadow period that grid_ok and grid_label were formed for (0 when it
                         does not divide 1,000 ms)
timestamp         64     ``cycle_i`` in the crossing cycle
period, phase     32, 9  ``mod_period_i`` and ``mod_phase_i`` in the crossing cycle
delta             25     crossing instant before that cycle's edge, 2^-24 cycles
remainder         30     p, signed ns (0 without a step)
addend            32     ADDEND in force from the crossing on (A')
step              1      a step D other than zero was applied
synchronized      1      the synchronized bit in force from the crossing on
================  =====  ======================================================================

``pulse_o`` changes only with ``pulse_valid_o`` and holds the last pulse in between. ``addend_o`` and
``synchronized_o`` show the values in force from cycle c + 1 of the crossing that applied them, and
``captured_o`` strobes once in a cycle that writes one or two entries. ``applied_o`` strobes in the cycle of the pulse when the crossing applied a pending adjustment.

Requests that meet
------------------

====================================================  ======================================================================
Requests                                              Outcome
====================================================  ======================================================================
Set in the cycle of a rollover, a crossing or a       the set value is Z_{t+1}; the rollover and the crossing of cycle t are
latch                                                 lost, the latch of cycle t has Z_t
Step, addend or synchronized write and a crossing     applied at that crossing when strobed two or more cycles before it,
                                                      otherwise at the next one
Step and addend written before one crossing           applied together
Two writes of one kind before a crossing              the later one is applied
Set and a pending step                                the step is discarded
Time read and a crossing that steps                   the read of the crossing cycle has Z_c, unstepped
Capture and a step or set                             the stamp uses Z_k and A_{k-1} as defined, so an edge seen just after a
                                                      step or set is stamped on the new time scale
Pop and an event in one cycle                         the event's entry is written behind the popped one, and is not lost
                                                      when the pop frees its slot
Events of both inputs in one cycle                    input 0's entry first
====================================================  ======================================================================

Ports
-----

============================  ===  ==============  ===========================================================
Port                          Dir  Width           Description
============================  ===  ==============  ===========================================================
clk, rst_ni                   in   1               clock, asynchronous reset
ptp_event_i                   in   2               event strobes, asynchronous
cycle_i                       in   64              cycle counter of the time base
mod_period_i, mod_phase_i     in   32, 9           modulator period and phase counters of the time base
period_ms_i                   in   10              pulse period in force (ACTIVE0)
shadow_period_ms_i            in   10              SH_PULSE_PERIOD
set_valid_i, set_time_i       in   1, 78           set strobe with seconds and nanoseconds
step_valid_i, step_i          in   1, 32           step strobe with the signed step
addend_valid_i, addend_i      in   1, 32           addend strobe with ADDEND
sync_valid_i, sync_i          in   1, 1            synchronized bit strobe
event_enable_i                in   2               PTP_EVENT_ENABLE
latch_i                       in   1               strobe in the cycle after the setup cycle of a PTP_TIME_NS read
pop_i                         in   1               strobe in the last access cycle of a PTP_CAPTURE_SEC_HI read
time_o                        out  110             time latched by the last latch_i (``ptp_time_t``), valid 3 cycles
                                                   after latch_i
capture_o, capture_count_o    out  112, 5          head entry (``ptp_capture_t``, zero when empty), entries held
captured_o, lost_o            out  1, 2            an entry written; an event lost, per input
pending_o                     out  3               step, addend, synchronized bit pending
addend_o, synchronized_o      out  32, 1           in force
pulse_valid_o, pulse_o        out  1, 259          generator pulse (``ptp_pulse_t``)
applied_o                     out  1               a crossing applied an adjustment
============================  ===  ==============  ===========================================================

Reset
-----

A reset clears the clock to zero with the nominal addend, empties the FIFO, clears the lost counts and
the pending adjustments, clears the synchronized bit and sets the generator's target to the first boundary
(1 s with the reset period of 1,000 ms). Nothing of the unit is kept across a reset.

Verification
------------

The unit testbench ``tb_btm_ptp`` (dv/unit/ptp) runs ``btm_ptp`` beside ``btm_ptp_model``
(dv/model/btm_ptp_model.svh), a class that follows this document cycle by cycle in integer arithmetic
and that the top-level testbench can use as well. The model keeps Z in units of 2^-32 ns without
reducing it modulo 2^48 s, so that targets and crossings compare across the wrap, and resolves it into
seconds, nanoseconds and fraction only where a value leaves the unit.

In every cycle the bench compares ``pending_o``, ``addend_o`` and ``synchronized_o`` exactly, and
``time_o`` from the third cycle after each ``latch_i`` on. Pulses are matched in order to the model's
crossings by content (every field of ``ptp_pulse_t`` and ``applied_o``), each must arrive within 16
cycles of its crossing cycle, and ``pulse_o`` must hold between pulses. ``captured_o`` and ``lost_o``
must follow the model's write cycles and losses within two cycles. The FIFO's count and head entry are
compared whenever no write or pop has happened in the three cycles before, and the head again in the
cycle of every pop.

The write latency of the capture path is not fixed by this document. The bench takes it from the first
entry after power-up, as the cycle before ``capture_count_o`` first rises less the cycle c_s of the edge,
and then holds the unit to it, which places every loss of a full FIFO and every pop that meets a write
exactly. The present unit writes an entry 2 cycles after c_s and strobes a pulse 10 cycles after its
crossing cycle (``make test-ptp_random``).

The strobes on ``ptp_event_i`` are driven at sub-cycle offsets with 1 ps resolution (clock period
2.442 ns), at least 2 cycles high and 2 low, and at least 5 ps from a clock edge. For an edge driven a
fraction x of a cycle into cycle k - 1, the model's stamp is checked against the true PTP time of that
instant, Z_k - (1 - x) A_{k-1}, to within 1.25 ns. A host model counts its own strobes per input. For
every entry it pops, it skips the lost counts of both inputs, pairs the entry with the next strobe of its
input and checks the stamp against that strobe's instant. Each entry is thus checked against the model
bit-exactly and against its own strobe.

Each of these changes to the model makes at least one test fail: the two-cycle rule at one cycle, a guard
of 100 ns or more instead of more than 100 ns, a stamp one cycle late, a stamp with the addend of the
next cycle, a set that keeps the step, the split rounded the other way at P_ns / 2, the next target
without q, grid_ok with a step, input 1 before input 0, a reciprocal one LSB low, lost counts saturating
at 254, and a pending bit that falls a cycle early.

Where this document leaves a choice, the model takes the following reading:

* The cycle in which reset is released has Z = 0, and the first clock edge after it adds the addend.
  After reset the target is the first boundary of the period on ``period_ms_i`` after 100 ns.
* grid_ok is cleared only by a step other than zero, as the step flag is.
* grid_ok and grid_label use ``shadow_period_ms_i`` of the crossing cycle.
* An input that is high when reset is released gives an event in the cycle its synchronizer's output
  first goes high, stamped from Z_1.

The tests change ``period_ms_i`` up to the crossing cycle or after the pulse has been strobed, as an
apply does, never in between.

===================  ====================================================================================  ==========
Test                 Scenario                                                                              Cycles
===================  ====================================================================================  ==========
ptp_rollover         rollovers of the second at 1 s pulses near 0, 2^31, 2^32 and 2^48 s with reads and    9.2 k
                     captures, reads with their setup cycle from 2 before to 3 after the rollover, and
                     rollovers at a period that marks no boundary
ptp_epoch            the 2^48 s wrap at 1,000, 1 and 250 ms, stamps of edges just after a set to zero      0.21 M
                     (below zero), a step of -1.500010 ms at 1 ms taking the clock below zero and the
                     boundary after it
ptp_set              sets 100 ns (skipped) and 101 ns (marked) before boundaries at 1 s and 1 ms, sets     3.2 k
                     inside the guard before a rollover, a set in the cycle of a crossing and rollover
                     (both lost), one cycle before and after a crossing, a set with a step, an addend and
                     the synchronized bit pending, edges and a read on both sides of a set
ptp_step_second      steps of -1 s, -0.6 s, -30 ns, -1, 0, +1 and +30 ns, +0.6 s, +1 s and the split at    15 k
                     +/-0.5 s at 1 s pulses, and steps that land 1, 2 and 3 ns before a second from above
                     and below, with reads and edges in the three cycles after
ptp_step_period      steps of whole periods of both signs (up to +/-1,000 at 1 ms), the split at +/-P/2,   0.42 M
                     -0.7 ms at 1 ms, at 1, 8, 25, 125 and 500 ms, and the next boundary of the stepped
                     clock after two of them
ptp_addend           addends at both limits, nominal, +/-0.5 ppm and random, with a step or the            28 k
                     synchronized bit at the same crossing, captures and reads after each, a crossing
                     exactly on its boundary, the largest overshoot at +500 ppm (delta above one cycle),
                     the smallest and largest at -500 ppm
ptp_adjust_edge      addend, synchronized bit and step strobed 1, 2 and 3 cycles before a crossing, a      0.25 M
                     late addend or bit kept across a set, a late step discarded by one, two steps around
                     one crossing at 1 ms applied at it and at the next
ptp_latch            reads with the setup cycle from 2 before to 3 after a boundary, with a step at it,    3.0 k
                     at 1 s and 1 ms, and reads at the shortest spacing across a rollover
ptp_capture          240 edges at random offsets, widths and spacing at nominal, +500 ppm and -500 ppm,    5.0 k
                     both inputs in one cycle, bursts at 2 cycles high and 2 low, edges from 2 before to
                     2 after a stepping crossing, enables sampled in the edge's cycle
ptp_fifo             an empty pop, a full FIFO losing edges of both inputs in mixed order, input 1 lost    2.1 k
                     in the cycle input 0 takes the last slot, the host re-pairing every entry, lost
                     counts saturating at 255
ptp_pop              a pop from 3 cycles before to 2 cycles after the write of an edge, with the FIFO      0.9 k
                     full and with 5 entries
ptp_pulse_short      pulses from boundary to boundary at 1 ms (five, across a second) and 2 ms, and at 4,  2.5 M
                     5, 8 and 10 ms from sets, shadow periods changed between them
ptp_pulse_long       every legal period at the first, second, middle, last and a random boundary of the    57 k
                     second, random legal and illegal shadow periods
ptp_period           1 to 4 ms a microsecond before a 4 ms boundary, a change in the cycle the clock       0.41 M
                     enters the guard (skipped) and one cycle earlier (marked), a period that does not
                     divide 1,000 ms and back, 4 to 1 ms 20 cycles after a common boundary
ptp_reset            reset between a crossing and its pulse with adjustments pending and strobes and       0.41 M
                     reads running, the first boundary after reset at 1 ms, a strobe high through
                     release, a reset of a full FIFO with lost counts
ptp_random           250 boundaries at random periods and guard distances with steps, addends, the         0.13 M
                     synchronized bit, reads, sets and period changes from 40 cycles before to 3 after
                     the crossing
ptp_random_dense     the same with edges faster than the host pops and pops in any cycle (about 21,000     0.13 M
                     edges lost, every entry re-paired)
ptp_shadow           ``shadow_period_ms_i`` changed at every cycle from 2 before to 12 after a crossing    4.8 k
===================  ====================================================================================  ==========

Every test passes (``make test-ptp_NAME``). The cycles are those of the run, and the budget in
dv/unit/ptp/unit.mk is about 1.3 times as many. The bench simulates about 0.45 M cycles a second, so
``ptp_pulse_short`` takes about 6 s and the whole set about 20 s.
