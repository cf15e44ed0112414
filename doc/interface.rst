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

The register map is defined in `Register map`_ below and in ``sw/btm_regs.h``. Every register is 32 bits
wide and word aligned. Fields not listed read as zero and ignore writes.

APB timing
^^^^^^^^^^

Register accesses complete without wait states (``pready`` high in the access phase), except where a
register is held in RAM, as stated in its row. An access to an unmapped address, a write to a read-only
register, or a write that the block refuses completes normally with ``pslverr`` high and has no effect.

Register map
^^^^^^^^^^^^

Access types: RW read and write, RO read only, W1C write one to clear, WO write only (reads zero),
SH shadowed (written to a shadow copy and applied at an epoch; reads return the shadow copy).

======  ======================  ======  ===========  =============================================================
Offset  Name                    Access  Reset        Fields
======  ======================  ======  ===========  =============================================================
0x000   ID                      RO      0x42544D01   block identifier
0x004   BUILD                   RO      build        7:0 C, 9:8 M, 24:16 MaxTaps
0x008   CTRL                    RW      0            0 APPLY_ARM, 1 APPLY_CANCEL (WO)
0x00C   APPLY_LABEL             RW      0            31:0 label of the pulse at which an armed apply happens
0x010   SH_RUN                  SH      0            0 RUN
0x014   SH_RATE                 SH      0            2:0 rate code r, 0 to 4
0x018   SH_BANK                 SH      0            0 final filter bank
0x01C   SH_PHASE                SH      200          8:0 phase offset of group B in clock cycles, 0 to 399
0x020   SH_PULSE_PERIOD         SH      1000         9:0 timepulse period in ms, 1 to 1000
0x024   ACTIVE0                 RO      see fields   0 RUN, 6:4 rate, 8 bank, 12 generation, 25:16 pulse period
0x028   ACTIVE1                 RO      200          8:0 phase offset
0x030   STATUS                  RO      0            see `Status register`_
0x034   IRQ_STATUS              W1C     0            one bit per interrupt source, see `Interrupts`_
0x038   IRQ_ENABLE              RW      0            one bit per interrupt source
0x03C   ERROR_INFO              W1C     0            6:0 sticky internal overrun per unit
0x040   CYCLE_LO                RO      0            63:32 of the counter are latched into CYCLE_HI on this read
0x044   CYCLE_HI                RO      0            upper half latched by the last CYCLE_LO read
0x048   TIMESTAMP_LO            RO      0            31:0 of the last pulse timestamp
0x04C   TIMESTAMP_HI            RO      0            63:32 of the last pulse timestamp
0x050   LAST_LABEL              RO      0            label of the last pulse
0x054   NEXT_LABEL              RW      0            label of the next pulse, used once
0x058   WINDOW                  RW      40960        acceptance half-width in cycles (100 us)
0x05C   MISS_LIMIT              RW      3            7:0 missed pulses before holdover
0x060   GLITCH_COUNT            RO      0            pulses outside the window, saturating
0x064   MISSED_COUNT            RO      0            missed pulses, saturating
0x068   TIME_STATUS             RO      0            0 tracking, 1 holdover, 2 locked, 3 slewing
0x080   CAPTURE                 RW      0, 0         8:0 capture cycle A, 24:16 capture cycle B (0 to 399)
0x084   INST_RUN_LIMIT          RW      64           15:0 longest allowed run of equal bits
0x088   INST_DENSITY_WINDOW     RW      16           7:0 density window in words, 1 to 255
0x08C   INST_DENSITY_LIMITS     RW      12, 244      11:0 lowest, 27:16 highest ones count per window
0x090   RESET_WIDTH             RW      100          15:0 reset pulse width in modulator periods
0x094   BLANKING                RW      64           15:0 blanking after a reset pulse in words
0x098   RESET_CTRL              RW      0            0 AUTO_RESET
0x09C   RESET_PULSE             WO      0            7:0 stream whose modulator is pulsed
0x0A0   INSTABILITY_COUNT       RO      0            detections, saturating
0x0A4   INSTABILITY_LAST        RO      0            7:0 stream of the last detection
0x0B0   PAIR_CROSSFADE          RW      64           15:0 crossfade length in samples at 2 fs
0x0B4   PAIR_DISAGREE_LIMIT     RW      0x080000     23:0 limit on the smoothed difference
0x0B8   PAIR_DISAGREE_TIME      RW      256          15:0 samples above the limit before a fallback
0x100   BANK0_CFG               RW      64, linear   8:0 length L, 16 mode (0 linear, 1 minimum phase)
0x104   BANK0_DELAY             RW      0            23:0 bank delay in ticks, 16 fraction bits
0x108   BANK1_CFG               RW      64, linear   as BANK0_CFG
0x10C   BANK1_DELAY             RW      0            as BANK0_DELAY
0x110   COEF_SELECT             RW      0            1:0 target (0 bank 0, 1 bank 1, 2 resampler prototype)
0x114   COEF_DATA               WO      0            23:0 coefficient, written at COEF_ADDR, which then increments
0x118   COEF_ADDR               RO      0            8:0 next coefficient index
0x11C   COEF_CRC                RW      0            expected CRC-32 of the load
0x120   COEF_CHECK              WO      0            0 compare the running CRC with COEF_CRC
0x124   COEF_CRC_ACTUAL         RO      0            CRC-32 of the words loaded since COEF_SELECT
0x140   GAP_COUNT               RO      0            records dropped, saturating
0x144   CONFIG_ERROR_COUNT      RO      0            refused applies, saturating
0x148   RECORD_COUNT            RO      0            records written into the FIFO, wrapping
0x14C   COUNTER_CLEAR           WO      0            0 clears every count register
0x400   GROUP_DELAY[c]          SH, RAM 0            23:0 group delay of channel c in ticks, 16 fraction bits
======  ======================  ======  ===========  =============================================================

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

``tkeep`` is 0xFF on every beat except the last sample beat when C is odd, where it is 0x0F. Status bytes
beyond channel C - 1 are zero.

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
