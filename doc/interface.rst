Interface
=========

This document specifies what is seen at the ports of ``btm_dfe``: the signals, the reset, the register
map and the output record. It is complete enough to write a testbench and a transaction-level model
without reading the RTL. The arithmetic of each engine is defined in its own document.

Parameters
----------

================  =======  ==========  ==============================================
Parameter         Default  Range       Meaning
================  =======  ==========  ==============================================
NumChannels       128      1 to 128    sensor channels C
NumModulators     2        1 or 2      modulators per channel M
MaxTaps           256      64 to 256   longest final filter (even)
================  =======  ==========  ==============================================

There are S = C x M streams. Stream s belongs to channel s / M, and modulator s mod M (0 is A, 1 is B).

Ports
-----

====================  ===  =====  ===========================================================
Port                  Dir  Width  Description
====================  ===  =====  ===========================================================
clk                   in   1      409.6 MHz clock, the only clock
rst_n                 in   1      asynchronous reset, active low
mod_clk_a_o           out  1      modulator clock of group A, 1.024 MHz, registered
mod_clk_b_o           out  1      modulator clock of group B, delayed by the phase offset
mod_rst_o             out  S      reset of each modulator, active high, bit s for stream s
mod_data_a_i          in   C      bitstream of modulator A of each channel, asynchronous
mod_data_b_i          in   C      bitstream of modulator B of each channel, unused when M = 1
timepulse_i           in   1      GPS timepulse, asynchronous, rising edge marks the second
paddr                 in   12     APB4 byte address
psel                  in   1      APB4 select
penable               in   1      APB4 enable
pwrite                in   1      APB4 write
pwdata                in   32     APB4 write data
pstrb                 in   4      APB4 byte strobes
pprot                 in   3      APB4 protection, accepted and ignored
pready                out  1      APB4 ready
prdata                out  32     APB4 read data
pslverr               out  1      APB4 error
tdata                 out  64     AXI4-Stream record data
tkeep                 out  8      AXI4-Stream byte qualifiers
tlast                 out  1      AXI4-Stream last beat of a record
tvalid                out  1      AXI4-Stream valid
tready                in   1      AXI4-Stream ready
test_dac_o            out  1      test DAC bitstream, registered (low until the test unit exists)
irq_o                 out  1      level interrupt, active high
====================  ===  =====  ===========================================================

Reset
-----

``rst_n`` resets the whole block at once. It is asserted asynchronously and released through a
two-flop reset synchronizer, so the logic leaves reset on the second rising edge of ``clk`` after
``rst_n`` rises. While ``rst_n`` is low and until its release has passed the synchronizer:

* ``pready``, ``pslverr``, ``tvalid``, ``tlast`` and ``irq_o`` are low, and ``prdata`` is zero;
* ``mod_clk_a_o``, ``mod_clk_b_o``, ``mod_rst_o`` and ``test_dac_o`` are low;
* every register takes its reset value, the record FIFO is emptied and any record in progress on the
  stream is abandoned.

The first APB transfer may start (``psel`` high) in the first cycle after the synchronizer releases, and
completes with the timing given under `APB timing`_. A transfer in progress when ``rst_n`` falls is
abandoned. After reset the data path is stopped (RUN clear) and the state RAMs are cleared by an address
sweep before the first word is processed, so their power-up contents never reach a record.

Registers
---------

The registers form an APB4 slave on ``clk``. Every register is 32 bits wide and word aligned, and byte
address bits 1:0 are ignored. Fields not listed read as zero and ignore writes. The map is given in
`Register map`_ below and, for software, in ``sw/btm_regs.h``. A reset returns every register to its reset
value, disarms the apply, marks every coefficient target invalid, deselects the coefficient port and
clears the group delay table.

APB timing
^^^^^^^^^^

A transfer is decoded in its setup cycle. A register read returns the value that the register holds in
the setup cycle. A write takes effect at the clock edge that ends the access cycle in which ``pready`` is
high, and a register output driven by it (``window_o``, ``capture_cfg_o`` and the like) changes in the
following cycle. ``pready`` is high in the first access cycle, so a transfer takes two cycles and transfers
can follow back to back, with these exceptions, all at GROUP_DELAY:

* a read has one wait state for the RAM latency, plus one for every cycle in which the engine port reads
  the same RAM half when the read would be issued (see `Group delays`_);
* every access waits while the table is cleared after reset (NumChannels cycles, STATUS bit 8).

``pready``, ``pslverr`` and ``prdata`` are low while the unit is in reset. ``pslverr`` is high, with
``pready``, for an unmapped address (including GROUP_DELAY[c] with c >= C), a write to a read-only register
and a refused write (`Refused writes`_). Such a transfer has no effect, and a read returns zero. ``pprot``
is accepted and ignored, and ``pstrb`` must be zero in a read, as APB4 requires.

Byte strobes are applied per register type. In RW and SH registers, the bytes whose strobe is low keep
their value, and every range check applies to the merged value. In W1C and WO registers and in CTRL, the
bytes whose strobe is low are taken as zero. A write with ``pstrb`` = 0 to a writable register has no
effect and no error. COEF_DATA needs all four strobes and GROUP_DELAY needs strobes 2:0, because both are
held whole (a CRC word and a RAM word). RESET_PULSE acts only when byte lane 0 is strobed.

Register map
^^^^^^^^^^^^

Access types: RW read and write, RO read only, W1C write one to clear, WO write only (reads zero),
SH shadowed (written to a shadow copy and applied at an epoch; reads return the shadow copy).


========  ===================  =======  ==========  ============================================================================================
Offset    Name                 Access   Reset       Fields
========  ===================  =======  ==========  ============================================================================================
0x000     ID                   RO       0x42544D01  block identifier
0x004     BUILD                RO       build       7:0 C, 9:8 M, 24:16 MaxTaps
0x008     CTRL                 RW       0           0 APPLY_ARM (write 1 arms, reads the armed state), 1 APPLY_CANCEL (write 1 disarms, reads 0)
0x00C     APPLY_LABEL          RW       0           31:0 label of the pulse at which an armed apply happens
0x010     SH_RUN               SH       0           0 RUN
0x014     SH_RATE              SH       0           2:0 rate code r (every value is stored, an apply refuses r > 4)
0x018     SH_BANK              SH       0           0 final filter bank
0x01C     SH_PHASE             SH       200         8:0 phase offset of group B in clock cycles, 0 to 399
0x020     SH_PULSE_PERIOD      SH       1000        9:0 timepulse period in ms, 1 to 1000
0x024     ACTIVE0              RO       0x03E80000  0 RUN, 6:4 rate, 8 bank, 12 generation, 25:16 pulse period
0x028     ACTIVE1              RO       200         8:0 phase offset
0x030     STATUS               RO       0           see `Status register`_
0x034     IRQ_STATUS           W1C      0           11:0 one bit per interrupt source, see `Interrupts`_
0x038     IRQ_ENABLE           RW       0           11:0 one bit per interrupt source
0x03C     ERROR_INFO           W1C      0           6:0 sticky internal overrun per unit
0x040     CYCLE_LO             RO       counter     31:0 of the cycle counter, bits 63:32 are latched into CYCLE_HI by this read
0x044     CYCLE_HI             RO       0           upper half latched by the last CYCLE_LO read
0x048     TIMESTAMP_LO         RO       0           31:0 of the last pulse timestamp
0x04C     TIMESTAMP_HI         RO       0           63:32 of the last pulse timestamp
0x050     LAST_LABEL           RO       0           label of the last pulse
0x054     NEXT_LABEL           RW       0           label of the next pulse, used once
0x058     WINDOW               RW       40960       acceptance half-width in cycles (100 us)
0x05C     MISS_LIMIT           RW       3           7:0 missed pulses before holdover
0x060     GLITCH_COUNT         RO       0           pulses outside the window, saturating
0x064     MISSED_COUNT         RO       0           missed pulses, saturating
0x068     TIME_STATUS          RO       0           0 tracking, 1 holdover, 2 locked, 3 slewing (2 and 3 read 0 until the servo is built)
0x080     CAPTURE              RW       100, 100    8:0 capture cycle A, 24:16 capture cycle B (0 to 399)
0x084     INST_RUN_LIMIT       RW       64          15:0 longest allowed run of equal bits
0x088     INST_DENSITY_WINDOW  RW       16          7:0 density window in words, 1 to 255
0x08C     INST_DENSITY_LIMITS  RW       12, 244     11:0 lowest, 27:16 highest ones count per window
0x090     RESET_WIDTH          RW       100         15:0 reset pulse width in modulator periods
0x094     BLANKING             RW       64          15:0 blanking after a reset pulse in words
0x098     RESET_CTRL           RW       0           0 AUTO_RESET
0x09C     RESET_PULSE          WO       0           7:0 stream whose modulator is pulsed
0x0A0     INSTABILITY_COUNT    RO       0           detections, saturating
0x0A4     INSTABILITY_LAST     RO       0           7:0 stream of the last detection
0x0B0     PAIR_CROSSFADE       RW       64          15:0 crossfade length in samples at 2 fs
0x0B4     PAIR_DISAGREE_LIMIT  RW       0x080000    23:0 limit on the smoothed difference
0x0B8     PAIR_DISAGREE_TIME   RW       256         15:0 samples above the limit before a fallback
0x100     BANK0_CFG            RW       64, linear  8:0 length L, 16 mode (0 linear, 1 minimum phase)
0x104     BANK0_DELAY          RW       0           23:0 bank delay in ticks, 16 fraction bits
0x108     BANK1_CFG            RW       64, linear  as BANK0_CFG
0x10C     BANK1_DELAY          RW       0           as BANK0_DELAY
0x110     COEF_SELECT          RW       3           1:0 target (0 bank 0, 1 bank 1, 2 resampler prototype, 3 none)
0x114     COEF_DATA            WO       0           23:0 coefficient, written at COEF_ADDR, which then increments
0x118     COEF_ADDR            RO       0           13:0 next coefficient index
0x11C     COEF_CRC             RW       0           expected CRC-32 of the load
0x120     COEF_CHECK           WO       0           0 compare the running CRC with COEF_CRC
0x124     COEF_CRC_ACTUAL      RO       0           CRC-32 of the words loaded since COEF_SELECT
0x140     GAP_COUNT            RO       0           records dropped, saturating
0x144     CONFIG_ERROR_COUNT   RO       0           refused applies, saturating
0x148     RECORD_COUNT         RO       0           records written into the FIFO, wrapping
0x14C     COUNTER_CLEAR        WO       0           0 clears every count register
0x400+4c  GROUP_DELAY[c]       SH, RAM  0           23:0 group delay of channel c < C in ticks, 16 fraction bits
========  ===================  =======  ==========  ============================================================================================


Counters saturate at 0xFFFFFFFF except RECORD_COUNT, which wraps. A counter counts one per cycle in which
its input strobe is high (GLITCH_COUNT ``glitch_i``, MISSED_COUNT ``missed_i``, INSTABILITY_COUNT
``instability_i``, GAP_COUNT ``gap_i``, RECORD_COUNT ``record_i``, CONFIG_ERROR_COUNT a refused apply).
Writing COUNTER_CLEAR bit 0 clears all six. INSTABILITY_LAST takes ``instability_stream_i`` with each
detection. TIMESTAMP_LO, TIMESTAMP_HI and LAST_LABEL take ``pulse_i`` at every ``pulse_valid_i`` and
change together, so they are read consistently within one pulse interval. TIME_STATUS shows
``tracking_i`` and ``holdover_i`` directly.

A write to NEXT_LABEL strobes ``next_label_valid_o`` for one cycle, in the cycle after the access cycle,
with the written value on ``next_label_o``. A write to RESET_PULSE strobes ``reset_pulse_valid_o`` in the
same way, with the stream on ``reset_pulse_stream_o``. WINDOW, MISS_LIMIT, CAPTURE, the INST registers,
RESET_WIDTH, BLANKING, RESET_CTRL, the PAIR registers and the BANK registers drive their outputs directly.

Refused writes
^^^^^^^^^^^^^^

A refused write completes with ``pslverr`` and changes nothing. Protection is defined under
`Configuration apply`_, and every condition is judged on the state before the write's clock edge.


===================  ==================================================================================================================
Register             Refused when
===================  ==================================================================================================================
SH_PHASE             the phase offset is above 399
SH_PULSE_PERIOD      the period is 0 or above 1000
CAPTURE              either capture cycle is above 399, or RUN is active (ACTIVE0 bit 0)
INST_DENSITY_WINDOW  the window is 0
RESET_PULSE          byte lane 0 is strobed and the stream is S or above
BANKn_CFG            the length is odd, below 64 or above MaxTaps, or bank n is protected
BANKn_DELAY          bank n is protected
COEF_SELECT          the target is bank n and bank n is protected, or the target is the prototype and the prototype is protected
COEF_DATA            PSTRB is not 0xF, no target is selected, the target is protected, or COEF_ADDR has reached the target's word count
COEF_CHECK           bit 0 is written 1 and no target is selected or the target is protected
GROUP_DELAY[c]       PSTRB bits 2:0 are not all set
===================  ==================================================================================================================


Status register
^^^^^^^^^^^^^^^


===  ===================  ================================================================================
Bit  Name                 Meaning
===  ===================  ================================================================================
0    APPLY_ARMED          an apply is armed (same as CTRL bit 0)
1    TRANSITION           a transition is in progress, see `Configuration apply`_
2    BANK0_VALID          bank 0 passed its check and has not been selected, written or reconfigured since
3    BANK1_VALID          as bit 2, bank 1
4    PROTOTYPE_VALID      as bit 2, resampler prototype
5    BANK0_PROTECTED      bank 0 is protected
6    BANK1_PROTECTED      bank 1 is protected
7    PROTOTYPE_PROTECTED  the prototype is protected (RUN active)
8    GROUP_DELAY_INIT     the group delay table is being cleared after reset
9    FRAMER_GENERATION    generation of the record the framer started last
16   REFUSED_NOT_WHOLE    last apply outcome: records per pulse not whole
17   REFUSED_RATE         last apply outcome: rate code above 4
18   REFUSED_BANK         last apply outcome: selected bank not valid
19   REFUSED_TRANSITION   last apply outcome: transition in progress
20   REFUSED_LATE         last apply outcome: pulse label past APPLY_LABEL
===  ===================  ================================================================================


Bits 20:16 are written by every apply outcome: a refused apply sets the reasons it failed (REFUSED_LATE
alone for a late pulse), and an apply that takes effect clears them.

Interrupts
^^^^^^^^^^

Each source sets its IRQ_STATUS bit in the cycle after its event. A bit stays set until the host writes
one to it. ``irq_o`` is registered and is high in the cycle after one in which IRQ_STATUS AND IRQ_ENABLE is
nonzero. ERROR_INFO holds one sticky bit per overrun source (bit n for ``overrun_i[n]``, in the order of
``overrun_source_e``), cleared by writing one, and every overrun also sets INTERNAL_ERROR.


===  ==============  =======================================
Bit  Source          Set by
===  ==============  =======================================
0    PULSE           every pulse, accepted or predicted
1    APPLY_DONE      an apply took effect
2    CONFIG_ERROR    an apply was refused
3    CRC_ERROR       a COEF_CHECK failed
4    GLITCH          a pulse outside the acceptance window
5    MISSED_PULSE    a missed pulse
6    HOLDOVER        the time base entered holdover
7    STEP            never set until the servo is built
8    INSTABILITY     a modulator instability detection
9    PAIR_FALLBACK   the combiner fell back to one stream
10   GAP             a record was dropped
11   INTERNAL_ERROR  any internal queue overrun (ERROR_INFO)
===  ==============  =======================================


Configuration apply
^^^^^^^^^^^^^^^^^^^

The active configuration (``cfg_o``, read in ACTIVE0 and ACTIVE1) changes only at an apply. The host
writes the shadow registers SH_RUN, SH_RATE, SH_BANK, SH_PHASE, SH_PULSE_PERIOD and GROUP_DELAY, writes
the label of the pulse in APPLY_LABEL, and sets CTRL.APPLY_ARM. At every pulse (``pulse_valid_i``, accepted
or predicted alike) while armed, the difference d = ``pulse_i.label`` - APPLY_LABEL is taken modulo 2^32
as a signed number:

* d < 0: the pulse is earlier than the label and nothing happens;
* d = 0: the apply is checked, and either takes effect or is refused;
* d > 0: the label was missed, and the apply is refused with REFUSED_LATE.

An apply with d = 0 is refused when any of these holds, with the STATUS reason shown:

* REFUSED_NOT_WHOLE: the records per pulse N = SH_PULSE_PERIOD x 4 / 2^r is not whole, that is, bits r-1:0
  of SH_PULSE_PERIOD x 4 are not all zero;
* REFUSED_RATE: SH_RATE is above 4;
* REFUSED_BANK: SH_RUN is 1 and the bank in SH_BANK is not valid (an apply that stops needs no valid bank);
* REFUSED_TRANSITION: a transition is in progress.

An apply that takes effect does all of this at the clock edge that ends the pulse cycle: ``cfg_o`` takes
the shadow values with ``epoch_label`` = ``pulse_i.label`` and the generation inverted, ``cfg_gen_o[g]`` of
the new generation g is written with the same value while the other copy keeps its own, the active group
delay table becomes the shadow copy, the arm is cleared and APPLY_DONE is raised. ``epoch_o`` is high for
the first cycle of the new configuration. A refused apply changes no configuration. It clears the arm,
raises CONFIG_ERROR and counts in CONFIG_ERROR_COUNT. After reset ``cfg_o`` and ``cfg_gen_o[0]`` hold the
reset values of the shadow registers with generation 0, and ``cfg_gen_o[1]`` the same with generation 1.

A transition is in progress while RUN is active and the framer has not yet started a record of the active
generation. The unit takes this as ``framer_generation_i`` differing from the active generation. The
generation is one bit, so an apply whose new generation already equals ``framer_generation_i`` (two
applies with no record between them, as in a stop followed by a start) counts as in transition until
``record_i`` or ``gap_i`` arrives with ``framer_generation_i`` equal to the active generation.

Coefficient targets are protected as follows, so that the host never writes a bank or the prototype that
an engine may read.


=========  ===========================================================================================================
Target     Protected while
=========  ===========================================================================================================
Bank n     RUN is active and ACTIVE0 bank is n, or a transition is in progress and the previous generation's bank is n
Prototype  RUN is active (a transition implies RUN)
=========  ===========================================================================================================


Coefficient loading
^^^^^^^^^^^^^^^^^^^

A load fills one target through the data port and is checked by CRC. For a final filter bank, the host
first writes BANKn_CFG, then:

1. writes COEF_SELECT with the target, which sets COEF_ADDR to 0, restarts the CRC and marks the target
   invalid;
2. writes every coefficient to COEF_DATA in tap order, one word per write;
3. writes the expected CRC to COEF_CRC and then 1 to COEF_CHECK.

A target holds L / 2 words for a linear-phase bank (the first half of the symmetric taps), L words for a
minimum-phase bank and 8,192 words for the resampler prototype. Each accepted COEF_DATA write puts the
coefficient (bits 23:0) on ``coef_write_o`` with ``coef_write_valid_o`` in the cycle after its access cycle,
with ``target`` from COEF_SELECT and ``addr`` = COEF_ADDR, and then increments COEF_ADDR. ``coef_write_o``
has an 8-bit address, so for the prototype it carries only bits 7:0 of the index.

The CRC is CRC-32 as in zlib (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final inversion),
over the four bytes of every accepted COEF_DATA word, bits 7:0 first and bits 31:24 last, in load order.
COEF_CRC_ACTUAL reads the CRC of the words loaded since COEF_SELECT (zero when none). The unit updates it
by one unrolled step per word.

COEF_CHECK passes when COEF_CRC_ACTUAL equals COEF_CRC and COEF_ADDR equals the target's word count. A
pass makes the target valid. A failure leaves it invalid and raises CRC_ERROR. A target stays valid until
it is selected again, written through COEF_DATA or, for a bank, its BANKn_CFG is written. A BANKn_DELAY
write leaves it valid. After reset no target is selected and every target is invalid.

Group delays
^^^^^^^^^^^^

GROUP_DELAY[c] is the shadow copy of channel c's group delay. The active copy is read by the resampler on
the engine port: ``group_delay_rd_channel_i`` with ``group_delay_rd_en_i`` in cycle t gives the value on
``group_delay_rd_data_o`` in cycle t+2.

The table is held in two RAM halves of C x 24 bits with an owner bit and a dirty bit per channel. The
active value of channel c sits in half owner[c]. A host write goes to the other half and sets dirty[c], and
a host read returns half owner[c] XOR dirty[c], which is the shadow value. An apply inverts owner[c] for
every dirty channel and clears every dirty bit at one clock edge, so the shadow copy becomes active
atomically and still reads the same afterwards. An engine read issued in the pulse cycle of an apply
returns the old value.

The engine port has priority on each half's read port. A host read whose half is being read by the engine
waits for the next cycle in which it is not. After reset half 0 is cleared by a sweep of C cycles, during
which host accesses to GROUP_DELAY wait and the engine port returns zero.

Where requests meet
^^^^^^^^^^^^^^^^^^^


==========================================================================  =====================================================================================================================================================================================
Requests in one cycle                                                       Outcome
==========================================================================  =====================================================================================================================================================================================
An APB write and any event or pulse in the access cycle                     The write is ordered first, and the event acts on the state the write left.
Write one to clear and a new event of the same bit                          The bit stays set (IRQ_STATUS and ERROR_INFO).
COUNTER_CLEAR and a counted event                                           The counter reads 1.
A write to a shadow register and the apply pulse                            The written value is part of the applied configuration. A write completing one cycle later stays in the shadow copy for the next apply.
A write to APPLY_LABEL and a pulse                                          The pulse is compared with the new label.
APPLY_ARM and the matching pulse                                            The apply is checked at this pulse.
APPLY_CANCEL and a pulse                                                    The apply is cancelled, nothing is refused or counted. CANCEL also wins over ARM in one write.
COEF_SELECT, COEF_DATA or BANKn_CFG of a bank and an apply that selects it  The write takes effect and invalidates the bank, so the apply is refused (REFUSED_BANK).
A passing COEF_CHECK and an apply that selects the bank                     The bank is valid and the apply takes effect.
BANKn_DELAY and an apply that selects bank n                                The new delay is in force with the new configuration.
A write and an apply that protects its target                               Protection is judged before the apply, so the write is not refused.
COEF_CHECK and COEF_DATA                                                    Never in one cycle, because APB has one transfer at a time. A check covers exactly the data writes completed before it.
A host GROUP_DELAY access and the clear sweep after reset                   The access waits until the sweep ends.
A host GROUP_DELAY read and an engine read of the same RAM half             The engine read is served and the host read waits.
A host GROUP_DELAY write and an engine read                                 They never meet: writes use the write port of a half, engine reads its read port.
An engine read and an apply                                                 A read issued in the pulse cycle returns the old value, later reads the new one.
``record_i`` or ``gap_i`` that ends a transition, and an apply pulse        The apply is judged with the transition still in progress and is refused. A ``framer_generation_i`` that already equals the active generation in the pulse cycle counts as caught up.
A coefficient write and an engine read of that bank                         They never meet, see below.
A CYCLE_LO read and a carry into the upper half                             Both halves are taken at the same edge, so the pair is coherent.
A read and an event                                                         The read returns the value before the event's edge.
==========================================================================  =====================================================================================================================================================================================


A coefficient write and an engine read of the same target cannot meet. The final filter reads only the
bank of ``cfg_gen_o[g]`` for samples of generation g, while RUN is active. Writes are refused to the
active bank while RUN is active, and to the previous generation's bank until the framer has started a
record of the new generation. By then every sample of the old generation has left the final filter,
because every engine keeps stream order. The prototype is protected for as long as RUN is active. After
an apply that clears RUN, the engines discard their inputs, so a write to a bank can only coincide with a
read whose result is discarded.

Output records
--------------

Each output instant produces one record of ``HeaderBeats + ceil(C / 8) + ceil(C / 2)`` beats of 64 bits
(82 beats at C = 128). The beats of one record are sent back to back when ``tready`` allows, with
``tlast`` on the last beat. ``tdata``, ``tkeep`` and ``tlast`` are stable while ``tvalid`` is high and
``tready`` is low, and ``tvalid`` never waits for ``tready``.

================  ====================  =============================================================
Beat              Bits                  Content
================  ====================  =============================================================
0                 63:56                 format, 0x01
0                 55:48                 channel count C
0                 47:45                 rate code r of the record
0                 44                    configuration generation
0                 43:32                 zero
0                 31:16                 gap count, records lost just before this one (saturates at 65535)
0                 15:0                  record flags (table below)
1                 63:32                 pulse label
1                 31:0                  sample index within the pulse interval, 0 to N - 1
2 + c / 8         8 (c mod 8) + 7:0     status of channel c (table below)
2 + ceil(C/8) +   32 (c mod 2) + 31:0   sample of channel c, 24 bits sign-extended to 32
c / 2
================  ====================  =============================================================

``tkeep`` is 0xFF on every beat except the last sample beat when C is odd, where it is 0x0F and the upper
half of ``tdata`` is zero. Status bytes beyond channel C - 1 are zero.

When the first record of a configuration is itself dropped, the next record written carries the new
generation bit and the GAP flag, but not the EPOCH flag, and its index counts on from the dropped
ones. The host recognizes the epoch from the change of the generation bit.

=====  ============  ==============================================================================
Bit    Record flag   Set when
=====  ============  ==============================================================================
0      GAP           one or more records were dropped just before this one (count in bits 31:16)
1      SETTLING      the chain has not refilled since the last epoch or start
2      EPOCH         first record of a configuration (index 0 after an apply)
3      LOCKED        the time base reports lock
4      HOLDOVER      the time base is in holdover
5      SLEWING       the remaining slew exceeds the slew limit
6      STEP          the record's window spans a time step
7      INVALID       any channel's sample is invalid
=====  ============  ==============================================================================

=====  ============  ==============================================================================
Bit    Status        Set when
=====  ============  ==============================================================================
0      CLIP          a stage saturated an input of this sample
1      UNSTABLE      a modulator feeding this sample was flagged unstable
2      TEST          a test signal replaced an input of this sample
3      INVALID       the sample was computed from incomplete input
5:4    SOURCE        combiner source: 0 A alone, 1 B alone, 2 average, 3 crossfade
6      SETTLING      the pair is settling (A alone until the pair loop converges)
7      zero
=====  ============  ==============================================================================
