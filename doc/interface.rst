Interface
=========

``btm_dfe`` runs on one clock with one asynchronous reset. It drives the clocks and resets of the
modulators and samples their bitstreams, takes the GPS timepulse, is configured through an APB4
register port and sends its output records on a 64-bit AXI4-Stream master. What is seen at these ports
is specified here completely enough to write a testbench and a transaction-level model without reading
the RTL. The arithmetic of each engine is defined in its own document.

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
ptp_event_i           in   2      PTP event strobes of the PHY, asynchronous, see `PTP registers`_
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
test_dac_o            out  1      test DAC bitstream, registered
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
abandoned. After reset the data path is stopped (RUN clear), no transition is in progress, the servo is
idle with its settings at their defaults (`Time base and servo registers`_), and the state RAMs are
cleared by an address sweep before the first word is processed, so their power-up contents never reach
a record. The group delay table reads zero for both generations until it is written and applied.

Registers
---------

The registers form an APB4 slave on ``clk``. Every register is 32 bits wide and word aligned, and byte
address bits 1:0 are ignored. Fields not listed read as zero and ignore writes. The map is given in
`Register map`_ below and, for software, in ``sw/btm_regs.h``. A reset returns every register to its reset
value, disarms the apply, marks every coefficient target invalid, deselects the coefficient port and
clears the group delay table, its shadow copy and the previous values of `Group delays`_.

APB timing
^^^^^^^^^^

The address of a transfer is registered in its setup cycle, together with its register index, which is
decoded from ``paddr`` in that cycle. The read multiplexer and the group delay RAM take only these
registered values, so no path runs from an APB input into them. A register read returns the value that
the register holds in the first access cycle and is registered before it reaches ``prdata``. CYCLE_LO is
read from a copy of the counter one cycle late, so it returns the count of the setup cycle, and CYCLE_HI
takes the upper half of that same count. A write takes effect at the clock edge that ends the access
cycle in which ``pready`` is high, and a register output driven by it (``window_o``, ``capture_cfg_o``
and the like) changes in the following cycle.

The wait states of a transfer, counted as access cycles with ``pready`` low, are:

==========================  ===========  ======================================================================
Access                      Wait states  Cycles from setup to the last access cycle
==========================  ===========  ======================================================================
register write              0            2
register read               1            3
GROUP_DELAY write           0            2, plus the wait while the table is cleared after reset
GROUP_DELAY read            2            4, plus one for every cycle in which the engine port reads the same
                                         RAM half when the read would be issued (see `Group delays`_)
test unit window            1            3, read or write (0x200 to 0x2FC)
==========================  ===========  ======================================================================

Every GROUP_DELAY access also waits while the table is cleared after reset (NumChannels cycles, STATUS
bit 8). Transfers can follow back to back. A refused write has the wait states of its kind, and an
unmapped read (GROUP_DELAY[c] with c >= C included) has that of a register read.

``pready``, ``pslverr`` and ``prdata`` are low while the unit is in reset. No input of the unit reaches
them without passing a flop of the unit, except in the test unit window, where ``prdata`` and
``pslverr`` come straight from the test unit's response registers, and in a PTP_TIME_NS read, whose last
access cycle returns ``ptp_time_i.ns`` from the PTP unit's latch register. ``pslverr`` is high, with ``pready``,
for an unmapped address (including GROUP_DELAY[c] with c >= C), a write to a read-only register and a
refused write (`Refused writes`_). Such a transfer has no effect, and a read returns zero. ``pprot`` is
accepted and ignored, and ``pstrb`` must be zero in a read, as APB4 requires.

Byte strobes are applied per register type. In RW and SH registers, the bytes whose strobe is low keep
their value, and every range check applies to the merged value. In W1C and WO registers and in CTRL, the
bytes whose strobe is low are taken as zero. A write with ``pstrb`` = 0 to a writable register has no
effect and no error. COEF_DATA needs all four strobes and GROUP_DELAY needs strobes 2:0, because both are
held whole (a CRC word and a RAM word). RESET_PULSE acts only when byte lane 0 is strobed.

Register map
^^^^^^^^^^^^

Access types: RW read and write, RO read only, W1C write one to clear, WO write only (reads zero),
SH shadowed (written to a shadow copy and applied at an epoch; reads return the shadow copy).
The test unit's registers at 0x200 to 0x260 are part of the map and are given in the test unit's
document (test.rst).


========  ===================  =======  ==========  ============================================================================================
Offset    Name                 Access   Reset       Fields
========  ===================  =======  ==========  ============================================================================================
0x000     ID                   RO       0x42544D01  block identifier
0x004     BUILD                RO       build       7:0 C, 9:8 M, 24:16 MaxTaps
0x008     CTRL                 RW       0           0 APPLY_ARM (write 1 arms, write 0 has no effect, reads the armed state), 1 APPLY_CANCEL (write 1 disarms, reads 0)
0x00C     APPLY_LABEL          RW       0           31:0 label of the pulse at which an armed apply happens
0x010     SH_RUN               SH       0           0 RUN
0x014     SH_RATE              SH       0           2:0 rate code r (every value is stored, an apply refuses r > 4)
0x018     SH_BANK              SH       0           0 final filter bank
0x01C     SH_PHASE             SH       200         8:0 phase offset of group B in clock cycles, 0 to 399
0x020     SH_PULSE_PERIOD      SH       1000        9:0 timepulse period in ms, 1 to 1000
0x024     ACTIVE0              RO       0x03E80000  0 RUN, 6:4 rate, 8 bank, 12 generation, 25:16 pulse period
0x028     ACTIVE1              RO       200         8:0 phase offset
0x030     STATUS               RO       0           see `Status register`_
0x034     IRQ_STATUS           W1C      0           15:0 one bit per interrupt source, see `Interrupts`_
0x038     IRQ_ENABLE           RW       0           15:0 one bit per interrupt source
0x03C     ERROR_INFO           W1C      0           8:0 sticky internal overrun per unit
0x040     CYCLE_LO             RO       counter     31:0 of the cycle counter, bits 63:32 are latched into CYCLE_HI by this read
0x044     CYCLE_HI             RO       0           upper half latched by the last CYCLE_LO read
0x048     TIMESTAMP_LO         RO       0           31:0 of the last pulse timestamp, bits 63:32 are latched into TIMESTAMP_HI by this read
0x04C     TIMESTAMP_HI         RO       0           upper half latched by the last TIMESTAMP_LO read
0x050     LAST_LABEL           RO       0           label of the last pulse
0x054     NEXT_LABEL           RW       0           label of the next pulse, used once
0x058     WINDOW               RW       40960       16:0 acceptance half-width in cycles (100 us), at most 131,071
0x05C     MISS_LIMIT           RW       3           7:0 missed pulses before holdover
0x060     GLITCH_COUNT         RO       0           pulses outside the window, saturating
0x064     MISSED_COUNT         RO       0           missed pulses, saturating
0x068     TIME_STATUS          RO       0           0 TRACKING, 1 HOLDOVER, 2 LOCKED, 3 SLEWING, 5:4 servo mode (0 idle, 1 acquire, 2 track, 3 holdover)
0x06C     LOCAL_START          RO       input       31:0 modulator period at which the local stages' current generation began
0x070     PHASE_ERROR          RO       input       31:0 servo phase error, signed, 2^-24 periods
0x074     FREQ_ERROR           RO       input       31:0 tick length minus 64 periods, signed, 2^-36 periods per base tick
0x078     DRIFT                RO       input       31:0 drift, signed, 2^-48 periods per base tick per pulse interval
0x07C     SLEW_REMAINING       RO       input       31:0 remaining slew, signed, 2^-24 periods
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
0x0BC     PAIR_LMS_STEP        RW       0x6686      3:0 mu_gain, 7:4 mu_delay, 11:8 energy_shift, 15:12 metric_shift
0x0C0     PAIR_LMS_ENERGY      RW       2048        30:0 energy threshold of the pair estimator
0x0C4     PAIR_LMS_SLOPE       RW       256         30:0 slope energy threshold for trim updates
0x0C8     PAIR_LMS_UPD_LIMIT   RW       8192        30:0 convergence limit on the smoothed trim step, 2^-28 periods per tick
0x0CC     PAIR_LMS_RES_LIMIT   RW       16384       30:0 convergence limit on the smoothed normalized error
0x0D0     PAIR_LMS_COUNT       RW       1024        15:0 ticks within both limits before a channel is converged
0x0D4     PAIR_READ            RW       0           6:0 channel, 9:8 select (0 trim, 1 gain, 2 status), 31 read in progress (RO), a write reads
0x0D8     PAIR_READ_DATA       RO       0           31:0 value of the last PAIR_READ, see `Pair estimator registers`_
0x100     BANK0_CFG            RW       64, linear  8:0 length L, 16 mode (0 linear, 1 minimum phase)
0x104     BANK0_DELAY          RW       0           23:0 bank delay in ticks, 16 fraction bits
0x108     BANK1_CFG            RW       64, linear  as BANK0_CFG
0x10C     BANK1_DELAY          RW       0           as BANK0_DELAY
0x110     COEF_SELECT          RW       3           1:0 target (0 bank 0, 1 bank 1, 2 resampler prototype, 3 none)
0x114     COEF_DATA            WO       0           23:0 coefficient, written at COEF_ADDR, which then increments
0x118     COEF_ADDR            RO       0           13:0 next coefficient index (0 to 8,192)
0x11C     COEF_CRC             RW       0           expected CRC-32 of the load
0x120     COEF_CHECK           WO       0           0 compare the running CRC with COEF_CRC
0x124     COEF_CRC_ACTUAL      RO       0           CRC-32 of the words loaded since COEF_SELECT
0x140     GAP_COUNT            RO       0           records dropped, saturating
0x144     CONFIG_ERROR_COUNT   RO       0           refused applies, saturating
0x148     RECORD_COUNT         RO       0           records written into the FIFO, wrapping
0x14C     COUNTER_CLEAR        WO       0           0 clears every count register
0x180     GAIN_TRACK_PHASE     RW       0x00139375  21:16 shift, 15:0 mantissa, see `Time base and servo registers`_
0x184     GAIN_TRACK_FREQ      RW       0x0026A110  as GAIN_TRACK_PHASE
0x188     GAIN_TRACK_DRIFT     RW       0x002B8970  as GAIN_TRACK_PHASE
0x18C     GAIN_ACQ_PHASE       RW       0x0012CCCD  as GAIN_TRACK_PHASE
0x190     GAIN_ACQ_FREQ        RW       0x0023A7C6  as GAIN_TRACK_PHASE
0x194     GAIN_ACQ_DRIFT       RW       0x00278638  as GAIN_TRACK_PHASE
0x198     SETTLE_LIMIT         RW       263882791   31:0 settling bound on the phase error, 2^-32 periods
0x19C     SETTLE_COUNT         RW       32          7:0 pulses within SETTLE_LIMIT before track
0x1A0     STEP_THRESHOLD       RW       671089      31:0 largest error slewed at a return, 2^-16 periods
0x1A4     SLEW_RATE            RW       7036874     31:0 slew per base tick, 2^-40 periods
0x1A8     SLEW_LIMIT           RW       3518437     21:0 slew above which records are SLEWING, 2^-32 periods, at most 3,518,437
0x1AC     BIAS_LIMIT           RW       13194140    31:0 tracking bias bound, 2^-32 periods
0x1B0     LOCK_COUNT           RW       256         15:0 pulses in track before lock is reported
0x300     PTP_TIME_NS          RO       0           29:0 nanoseconds of the PTP clock, the read latches the whole time (three wait states)
0x304     PTP_TIME_SEC_LO      RO       0           31:0 of the seconds latched by the last PTP_TIME_NS read
0x308     PTP_TIME_SEC_HI      RO       0           15:0 seconds 47:32, latched
0x30C     PTP_TIME_FRAC        RO       0           31:0 fraction of a nanosecond, latched
0x310     PTP_SET_NS           RW       0           29:0 nanoseconds of a set, at most 999,999,999
0x314     PTP_SET_SEC_LO       RW       0           31:0 seconds of a set
0x318     PTP_SET_SEC_HI       RW       0           15:0 seconds 47:32 of a set
0x31C     PTP_COMMAND          WO       0           0 SET (write 1 loads the clock from PTP_SET_*)
0x320     PTP_STEP             RW       0           31:0 step in ns, signed, pending until the next boundary
0x324     PTP_ADDEND           RW       0x71000000  31:0 fraction of the addend (2 ns implied), pending until the next boundary
0x328     PTP_SYNC             RW       0           0 SYNCHRONIZED, pending until the next boundary
0x32C     PTP_STATUS           RO       0           0 STEP_PENDING, 1 ADDEND_PENDING, 2 SYNC_PENDING, 3 SYNCHRONIZED (in force), 4 SOURCE_PTP, 12:8 capture entries held
0x330     PTP_ADDEND_ACTIVE    RO       0x71000000  31:0 addend fraction in force
0x334     PTP_EVENT_ENABLE     RW       0           0 input 0, 1 input 1
0x338     PTP_CAPTURE_INFO     RO       0           0 VALID, 1 input, 2 LOST, 15:8 events of input 0 lost, 23:16 events of input 1 lost
0x33C     PTP_CAPTURE_FRAC     RO       0           15:0 stamp fraction, 2^-16 ns
0x340     PTP_CAPTURE_NS       RO       0           29:0 stamp nanoseconds
0x344     PTP_CAPTURE_SEC_LO   RO       0           31:0 stamp seconds
0x348     PTP_CAPTURE_SEC_HI   RO       0           15:0 stamp seconds 47:32, the read pops the entry
0x34C     PTP_LOST0            RO       0           events of input 0 lost, saturating
0x350     PTP_LOST1            RO       0           events of input 1 lost, saturating
0x354     TIME_SOURCE          RW       0           0 source of the grid (0 GPS timepulse and servo, 1 PTP clock)
0x400+4c  GROUP_DELAY[c]       SH, RAM  0           23:0 group delay of channel c < C in ticks, 16 fraction bits, at most 0x07FFFF
========  ===================  =======  ==========  ============================================================================================


Counters saturate at 0xFFFFFFFF except RECORD_COUNT, which wraps. PTP_LOST0 and PTP_LOST1 count
``ptp_lost_i[0]`` and ``ptp_lost_i[1]``, and COUNTER_CLEAR clears them too. A counter counts one per cycle in which
its input strobe is high (GLITCH_COUNT ``glitch_i``, MISSED_COUNT ``missed_i``, INSTABILITY_COUNT
``instability_i``, GAP_COUNT ``gap_i``, RECORD_COUNT ``record_i``, CONFIG_ERROR_COUNT a refused apply).
Writing COUNTER_CLEAR bit 0 clears all eight. INSTABILITY_LAST takes ``instability_stream_i`` with each
detection. The pulse timestamp and LAST_LABEL take ``pulse_i`` at every ``pulse_valid_i`` and change
together. TIMESTAMP_LO returns bits 31:0 of the timestamp and latches bits 63:32 into TIMESTAMP_HI at
the same edge, as CYCLE_LO does for the cycle counter, so reading LO and then HI gives one 64-bit value
even when a pulse comes between the two reads. TIMESTAMP_HI keeps the latched half until the next
TIMESTAMP_LO read and reads zero after reset.

A write to NEXT_LABEL strobes ``next_label_valid_o`` for one cycle, in the cycle after the access cycle,
with the written value on ``next_label_o``. A write to RESET_PULSE strobes ``reset_pulse_valid_o`` in the
same way, with the stream on ``reset_pulse_stream_o``. WINDOW, MISS_LIMIT, CAPTURE, the INST registers,
RESET_WIDTH, BLANKING, RESET_CTRL, the PAIR registers and the BANK registers drive their outputs directly.
WINDOW is limited to 131,071 cycles (320 us), below a third of the shortest pulse period (1 ms) at any
oscillator error within 50 ppm, because glitch rejection holds only while the windows of successive
pulses cannot overlap (see the time base document). A larger value is refused.

Pair estimator registers
^^^^^^^^^^^^^^^^^^^^^^^^

The PAIR_LMS registers drive ``lms_cfg_o`` (``btm_pair_pkg::lms_cfg_t``) directly, like the combiner's
settings, and the estimator uses a change from its next pair. Their fields and the arithmetic they
enter are defined in the pair unit's document. The settings apply to every channel and every rate. At
r = 4 a smaller trim step is needed, and the update limit scales with it (mu_delay 14 with
PAIR_LMS_UPD_LIMIT 128, metric_shift 8 and PAIR_LMS_COUNT 16384).

A write to PAIR_READ reads the estimator in its access cycle (``pair_read_en_o``), with the channel and
select of ``pwdata`` whatever the strobes, as long as one is high. The channel and select fields that
PAIR_READ reads back follow the rule of RW registers, so a write that strobes byte lanes 0 and 1 keeps
them equal to the values read. PAIR_READ_DATA shows the answer
from the second cycle after that access cycle until the next PAIR_READ write, so a read of it whose
setup phase comes at least one idle cycle after the write returns the new value. Bit 31 of PAIR_READ
is high in the cycle in between, so a read, whose access cycle comes two cycles after the write's at the
earliest, always finds it low. PAIR_READ_DATA reads zero until the first PAIR_READ. With one modulator
per channel PAIR_READ_DATA reads zero for every select.

======  ==============================================================================================
Select  PAIR_READ_DATA
======  ==============================================================================================
0       live trim of B, signed, 2^-24 modulator periods (the estimator's trim rounded toward minus
        infinity, sign-extended)
1       gain G applied to B, signed Q2.22 (0x00400000 is one)
2       bit 0 converged, bit 1 energy above the threshold, bit 2 slope energy above its threshold, bit 3
        last pair flagged unstable, bits 31:4 zero
3       zero
======  ==============================================================================================

The trim read here is the estimator's live value. The resampler uses the published value of two blocks
earlier, so the two differ by up to 32 ticks of updates while the loop moves.

The estimator's clearing sweep writes the start state into one channel per cycle in the C cycles after
reset and after a start reaches the pair unit. A PAIR_READ issued in those cycles, or in the cycle in
which the start arrives, returns the start values (trim 0, gain 0x00400000, status 0) for every channel,
including one that the sweep has not yet written.

Time base and servo registers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The servo settings at 0x180 to 0x1B0 are ordinary RW registers. They drive ``servo_cfg_o``
(``servo_cfg_t``) directly, so a write reaches the port in the cycle after its access cycle and is used
by the servo from its next pulse event on. SLEW_RATE and SLEW_LIMIT are also copied into the interval
context that the servo pushes after each pulse, so a change acts on the grid from the next interval. The
units are those of the grid time specification: a modulator period is 976.5625 ns nominal and a base
tick is 62.5 us (16,000 per second). The defaults are set for 1 s pulses, because every gain acts once
per pulse. A gain is mantissa x 2^-shift, and the servo applies it to the phase error e of an accepted
pulse.

==================  ==========================================  ===============================  ==================================================================
Register            Unit of the value                           Default                          Meaning
==================  ==========================================  ===============================  ==================================================================
GAIN_TRACK_PHASE    mantissa x 2^-shift                         37749 x 2^-19 (0.0720)           fraction of e added to the phase estimate in track
GAIN_TRACK_FREQ     periods per base tick, per period of e      41232 x 2^-38 (1.50e-7)          change of the tick length in track
GAIN_TRACK_DRIFT    periods per base tick and interval,         35184 x 2^-43 (4.00e-9)          change of the drift in track
                    per period of e
GAIN_ACQ_PHASE      as GAIN_TRACK_PHASE                         52429 x 2^-18 (0.200)            as GAIN_TRACK_PHASE, in acquire
GAIN_ACQ_FREQ       as GAIN_TRACK_FREQ                          42950 x 2^-35 (1.25e-6)          as GAIN_TRACK_FREQ, in acquire
GAIN_ACQ_DRIFT      as GAIN_TRACK_DRIFT                         34360 x 2^-39 (6.25e-8)          as GAIN_TRACK_DRIFT, in acquire
SETTLE_LIMIT        2^-32 periods                               263,882,791 (60.0 ns)            largest abs(e) that counts towards settling in acquire
SETTLE_COUNT        pulses                                      32                               consecutive settled pulses before track (0 acts as 1)
STEP_THRESHOLD      2^-16 periods                               671,089 (10.0 us)                largest abs(e) at a holdover return that is slewed, larger steps
SLEW_RATE           2^-40 periods per base tick                 7,036,874 (6.25 ps a tick,       rate at which a slewed error is removed
                                                                100 ns/s)
SLEW_LIMIT          2^-32 periods                               3,518,437 (0.80 ns)              remaining slew above which the time base is slewing, not locked
BIAS_LIMIT          2^-32 periods                               13,194,140 (3.00 ns)             largest filtered error in track before the servo returns to acquire
LOCK_COUNT          pulses                                      256                              accepted pulses in track, after acquisition or a return, before lock
==================  ==========================================  ===============================  ==================================================================

The readouts take ``servo_status_i`` (``servo_status_t``) in the first access cycle of the read, as every
register does. The servo scales and saturates the fields and changes them together once per pulse
event, so a read after the PULSE interrupt and before the next pulse gives a consistent set. All four
are signed two's complement.

==============  =====================================  ========================================================================
Register        LSB                                    Value
==============  =====================================  ========================================================================
PHASE_ERROR     2^-24 periods (58.2 fs)                e of the last accepted pulse (pulse position minus prediction)
FREQ_ERROR      2^-36 periods per base tick            v - 64 periods, so the oscillator's relative error is FREQ_ERROR x 2^-42
                                                       (1 ppm is 4,398,047)
DRIFT           2^-48 periods per base tick per pulse  the drift estimate a, the change of v per pulse interval
SLEW_REMAINING  2^-24 periods                          the remaining slew O
==============  =====================================  ========================================================================

TIME_STATUS shows ``tracking_i`` (bit 0) and ``holdover_i`` (bit 1) of the time base front end, and
``servo_status_i.locked`` (bit 2), ``servo_status_i.slewing`` (bit 3) and ``servo_status_i.mode``
(bits 5:4). The servo reports LOCKED in track while abs(O) <= SLEW_LIMIT x 2^8 and SLEWING while
abs(O) > SLEW_LIMIT x 2^8, both in the units of O (2^-40 periods). LOCAL_START shows ``local_start_i``,
the modulator period P0 at which the words of the local stages' current generation began. Output i of
H(r + 1) of that generation, which is input i of the resampler, represents the local position
LOCAL_START + i x 64 x 2^r + 1.5 - 512 x 2^r periods, so a testbench places the resampler's inputs from
it.

The register unit takes these inputs from the time base, the servo and the local stages:

=================================  =====  ==============  ==============================================================
Input                              Width  Kind            Effect
=================================  =====  ==============  ==============================================================
``servo_status_i``                 132    level           PHASE_ERROR, FREQ_ERROR, DRIFT, SLEW_REMAINING, TIME_STATUS 5:2
``step_i``                         1      one cycle       sets IRQ_STATUS bit 7 (STEP) in the next cycle
``lock_lost_i``                    1      one cycle       sets IRQ_STATUS bit 12 (LOCK_LOST) in the next cycle
``local_start_i``                  32     level           LOCAL_START
``local_run_i``                    1      level           high while the local stages run, see `Configuration apply`_
``group_delay_rd_generation_i``    1      with the read   generation of an engine read, see `Group delays`_
``ptp_time_i``                     110    level           time latched by ``ptp_latch_o`` (``ptp_time_t``), PTP_TIME_*
``ptp_capture_i``                  112    level           head entry of the capture FIFO (``ptp_capture_t``)
``ptp_capture_count_i``            5      level           entries held, PTP_STATUS 12:8 and PTP_CAPTURE_INFO.VALID
``ptp_captured_i``                 1      one cycle       sets IRQ_STATUS bit 13 (PTP_CAPTURE) in the next cycle
``ptp_lost_i``                     2      one cycle       counts in PTP_LOST0 and PTP_LOST1, either sets bit 14
``ptp_pending_i``                  3      level           PTP_STATUS 2:0 (step, addend, synchronized bit pending)
``ptp_addend_i``                   32     level           PTP_ADDEND_ACTIVE
``ptp_synchronized_i``             1      level           PTP_STATUS.SYNCHRONIZED
``ptp_applied_i``                  1      one cycle       sets IRQ_STATUS bit 15 (PTP_APPLIED) in the next cycle
``ptp_pulse_i``                    269    with the pulse  generator pulse (``ptp_pulse_t``), read at ``pulse_valid_i``
``pulse_ptp_i``                    1      with the pulse  the pulse at ``pulse_valid_i`` is a generator pulse
=================================  =====  ==============  ==============================================================

A strobe counts once per cycle in which it is high. ``local_run_i`` rises when the local stages start a
running generation and falls when they halt, which after a stop is once the resampler has finished the
last tick of the running generation.

PTP registers
^^^^^^^^^^^^^

The PTP clock, its event capture and its pulse generator are defined in the PTP document (ptp.rst),
which gives the arithmetic of every value below. The data path is stopped when RUN is clear in ACTIVE0
and the local stages have halted (``local_run_i`` low), and no transition is in progress.

PTP_TIME_NS latches the whole clock as it stood in the read's setup cycle, so reading PTP_TIME_NS and
then PTP_TIME_SEC_LO, PTP_TIME_SEC_HI and PTP_TIME_FRAC gives one value even across a rollover. A
PTP_TIME_NS read has three wait states (five cycles from setup to the last access cycle). The latched
words read zero after reset until the first PTP_TIME_NS read.

A set is written as PTP_SET_NS, PTP_SET_SEC_LO and PTP_SET_SEC_HI, which are ordinary registers, and
PTP_COMMAND.SET loads them into the clock in the cycle after the access cycle, with the fraction cleared.
It is accepted only while the data path is stopped and no apply is armed, because an armed apply could
meet a pulse on either time scale. A generator pulse whose ``timestamp`` (its crossing cycle) lies
before the set's strobe cycle carries the time before the set, and it can reach ``pulse_valid_i`` after
the set and after an apply armed behind it. The register unit keeps the cycle of the latest set's strobe,
and the apply logic ignores such a pulse. An armed apply neither takes effect nor is refused at it and
waits for its label on the time scale of the set, so an apply whose label the set has passed is refused
with REFUSED_LATE at the first pulse after the set. The pulse is still a pulse event (PULSE, LAST_LABEL,
TIMESTAMP_LO). The unit compares the pulse a cycle ahead, so ``ptp_pulse_i`` must show a generator pulse
from the cycle before its ``pulse_valid_i``, as the time base's register gives. PTP_STEP, PTP_ADDEND and PTP_SYNC hold the value
written last. Each accepted write also strobes the value into the clock's pending copy in the cycle after
its access cycle, and the pending values take effect together at the next boundary of the PTP clock, when
PTP_ADDEND_ACTIVE and PTP_STATUS.SYNCHRONIZED change and PTP_APPLIED is raised. A write with every strobe
low has no effect. PTP_STEP and PTP_ADDEND are checked on the merged value of the strobed bytes.

The capture FIFO's head entry is read in any order through PTP_CAPTURE_INFO, PTP_CAPTURE_FRAC,
PTP_CAPTURE_NS and PTP_CAPTURE_SEC_LO, and a read of PTP_CAPTURE_SEC_HI returns the last word and pops
the entry at the end of its access cycle. With the FIFO empty every entry word reads zero and the pop
does nothing. PTP_CAPTURE_INFO bits 15:8 and 23:16 count the events of each input lost since the entry
before this one was written, saturating at 255, and LOST is set when either count is nonzero.

TIME_SOURCE selects the reference of the grid. It changes only while the data path is stopped and no
apply is armed. Pulses of the old source still reach ``pulse_valid_i`` in the access cycle and the two
cycles after it, with ``pulse_ptp_i`` telling their source, and the apply logic ignores every pulse whose
source differs from TIME_SOURCE in force, so an apply armed after the write never meets the old source. In PTP mode NEXT_LABEL is refused, the labels
come from the PTP clock, and the pulse events that the register unit sees (``pulse_valid_i``, PULSE,
LAST_LABEL, TIMESTAMP_LO) are the generator's. The window, MISS_LIMIT, GLITCH_COUNT and MISSED_COUNT are not
used. TIME_STATUS shows LOCKED from the ``synchronized`` bit of ``ptp_pulse_i`` at the last
generator pulse (``pulse_valid_i`` with ``pulse_ptp_i``) since TIME_SOURCE was set, with TRACKING, HOLDOVER and SLEWING clear and the servo mode
idle. PHASE_ERROR, DRIFT and SLEW_REMAINING read zero, and FREQ_ERROR
shows the tick length of the last PTP context minus 64 periods (time base document, PTP mode).

In PTP mode an apply at its pulse (d = 0) is also refused with:

* REFUSED_PTP_PERIOD: SH_PULSE_PERIOD does not divide 1,000 ms;
* REFUSED_PTP_GRID: SH_PULSE_PERIOD differs from the period in force, and the pulse is not a boundary of
  the new period (``ptp_pulse_i.grid_ok`` low, which includes a pulse that applies a step) or its grid
  fields were formed for another shadow period (``ptp_pulse_i.grid_period`` differs from SH_PULSE_PERIOD).

An apply that changes the period in PTP mode takes ``grid_label`` as its epoch label, the pulse's label in
the new numbering, and the generator continues with the new period from that boundary. An armed apply
whose label is skipped, by a step of the PTP clock or by a NEXT_LABEL write in GPS mode, meets its first
pulse with d > 0 and is refused with REFUSED_LATE, raising CONFIG_ERROR. It is never left armed.

A generator pulse that the servo cannot take is dropped. This happens only when sets bring pulses closer
together than the servo forms their contexts (time base document, PTP mode). A dropped pulse is not a
pulse event of the register unit. ``pulse_valid_i`` stays low for it, so PULSE is not raised, LAST_LABEL
and the timestamp read through TIMESTAMP_LO and TIMESTAMP_HI keep the values of the pulse before, and no
apply takes effect or is refused at it. An apply armed for the label of a dropped pulse is refused with
REFUSED_LATE at the next pulse, raising CONFIG_ERROR.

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
COEF_DATA            PSTRB is neither 0 nor 0xF, no target is selected, the target is protected, or COEF_ADDR has reached the target's word count
COEF_CHECK           bit 0 is written 1 and no target is selected or the target is protected
SLEW_LIMIT           the value (bits 21:0) is above 3,518,437 (``MaxSlewLimit``)
WINDOW               the value is 131,072 (2^17) or above, so one of bits 31:17 is set
                     (``MaxWindow`` is 131,071)
GROUP_DELAY[c]       PSTRB is not 0 and bits 2:0 are not all set, the value (bits 23:0) is above 0x07FFFF (``MaxGroupDelay``), or a transition is in progress
NEXT_LABEL           TIME_SOURCE is 1 (PTP)
PTP_SET_NS           the value (bits 29:0) is above 999,999,999, or one of bits 31:30 is set
PTP_COMMAND          bit 0 is written 1 and the data path is not stopped or an apply is armed
PTP_STEP             the signed value is below -1,000,000,000 or above 1,000,000,000
PTP_ADDEND           the value is below 0x70B00000 or above 0x71500000 (more than 500 ppm from nominal)
TIME_SOURCE          any strobe is high and the data path is not stopped or an apply is armed
===================  ==================================================================================================================


Status register
^^^^^^^^^^^^^^^


===  ===================  ================================================================================
Bit  Name                 Meaning
===  ===================  ================================================================================
0    APPLY_ARMED          an apply is armed (same as CTRL bit 0)
1    TRANSITION           samples of the previous generation may be in flight, see `Configuration apply`_
2    BANK0_VALID          bank 0 passed its check and has not been selected, written or reconfigured since
3    BANK1_VALID          as bit 2, bank 1
4    PROTOTYPE_VALID      as bit 2, resampler prototype
5    BANK0_PROTECTED      bank 0 is protected
6    BANK1_PROTECTED      bank 1 is protected
7    PROTOTYPE_PROTECTED  the prototype is protected (RUN active or the local stages running)
8    GROUP_DELAY_INIT     the group delay table is being cleared after reset
9    FRAMER_GENERATION    generation of the record the framer started last
16   REFUSED_NOT_WHOLE    last apply outcome: records per pulse not whole
17   REFUSED_RATE         last apply outcome: rate code above 4
18   REFUSED_BANK         last apply outcome: selected bank not valid
19   REFUSED_TRANSITION   last apply outcome: transition in progress
20   REFUSED_LATE         last apply outcome: pulse label past APPLY_LABEL
21   REFUSED_PTP_PERIOD   last apply outcome: PTP mode and SH_PULSE_PERIOD does not divide 1,000 ms
22   REFUSED_PTP_GRID     last apply outcome: PTP mode, the period changes and the pulse is off the new period's grid, or its grid fields are for another shadow period
===  ===================  ================================================================================


Bits 22:16 are written by every apply outcome: a refused apply sets the reasons it failed (REFUSED_LATE
alone for a late pulse), and an apply that takes effect clears them.

Interrupts
^^^^^^^^^^

Each source sets its IRQ_STATUS bit in the cycle after its event. A bit stays set until the host writes
one to it. ``irq_o`` is registered and is high in the cycle after one in which IRQ_STATUS AND IRQ_ENABLE is
nonzero. ERROR_INFO holds one sticky bit per overrun source (bit n for ``overrun_i[n]``, in the order of
``overrun_source_e``: 0 modulator interface, 1 sinc, 2 droop, 3 halfband, 4 pair unit, 5 final filter,
6 framer, 7 resampler, 8 token generator), cleared by writing one, and every overrun also sets
INTERNAL_ERROR.


===  ==============  =======================================
Bit  Source          Set by
===  ==============  =======================================
0    PULSE           every pulse, accepted or predicted
1    APPLY_DONE      an apply took effect
2    CONFIG_ERROR    an apply was refused
3    CRC_ERROR       a COEF_CHECK failed
4    GLITCH          a pulse outside the acceptance window
5    MISSED_PULSE    a missed pulse
6    HOLDOVER        the time base entered holdover (``holdover_enter_i``)
7    STEP            the grid stepped, at a holdover return in GPS mode or at a step of the PTP clock in PTP mode (``step_i``)
8    INSTABILITY     a modulator instability detection
9    PAIR_FALLBACK   the combiner fell back to one stream
10   GAP             a record was dropped
11   INTERNAL_ERROR  any internal queue overrun (ERROR_INFO)
12   LOCK_LOST       the servo's lock fell, or in PTP mode the synchronized bit fell (``lock_lost_i``)
13   PTP_CAPTURE     an event entry was written into the capture FIFO
14   PTP_LOST        an event was lost because the capture FIFO was full
15   PTP_APPLIED     a pending step, addend or synchronized bit took effect at a boundary
===  ==============  =======================================


Configuration apply
^^^^^^^^^^^^^^^^^^^

The active configuration (``cfg_o``, read in ACTIVE0 and ACTIVE1) changes only at an apply. The host
writes the shadow registers SH_RUN, SH_RATE, SH_BANK, SH_PHASE, SH_PULSE_PERIOD and GROUP_DELAY, writes
the label of the pulse in APPLY_LABEL, and sets CTRL.APPLY_ARM. At every pulse (``pulse_valid_i``, accepted
or predicted alike) while armed, except a pulse of the other source or a generator pulse from before the
latest set (PTP registers), the difference d = ``pulse_i.label`` - APPLY_LABEL is taken modulo 2^32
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

A transition is in progress while samples of the previous generation may still be in flight:

* RUN is active and the framer has not yet started a record of the active generation, which the unit
  takes as ``framer_generation_i`` differing from the active generation;
* RUN is clear and ``local_run_i`` is high, which is the tail of a stop, while the old generation's
  ticks up to the stop pulse are still computed;
* the local stages have not yet switched to the active generation (``local_generation_i`` differs from
  it), which after every apply lasts until their next switch point, up to 1,024 periods.

The unit registers ``framer_generation_i``, ``local_run_i`` and ``local_generation_i`` before it uses
them for the transition and for protection, so these rules take the inputs of the previous cycle. The
register keeps them off the path to ``pslverr``, which the transition decides in a write's access cycle.
Only an apply starts a transition, so a transition still starts at the apply edge and ends one cycle
after the input that ends it. ``local_run_i`` rises only at a local switch that takes a running
configuration, while RUN already protects the prototype, so the register delays only the end of that
protection.

The generation is one bit, so an apply whose new generation already equals ``framer_generation_i`` (two
applies with no record between them, as in a stop followed by a start) counts as in transition until
``record_i`` or ``gap_i`` arrives with ``framer_generation_i`` equal to the active generation. An apply
in the tail of a stop is refused, because it would give the running generation's bit to a new
configuration. During a transition the previous generation's bank is protected and GROUP_DELAY writes
are refused, because old-generation samples still use them.

Coefficient targets are protected as follows, so that the host never writes a bank or the prototype that
an engine may read.


=========  ===========================================================================================================
Target     Protected while
=========  ===========================================================================================================
Bank n     RUN is active and ACTIVE0 bank is n, or a transition is in progress and the previous generation's bank is n
Prototype  RUN is active, or ``local_run_i`` was high in the previous cycle (the resampler runs every tick of a running generation)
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
with ``target`` from COEF_SELECT and ``addr`` = COEF_ADDR, and then increments COEF_ADDR. ``addr`` has
``CoefPortAddrW`` = 13 bits and carries the whole index (0 to 8,191), so every prototype entry is
addressed. The final filter uses the low 8 bits.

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

GROUP_DELAY[c] is the shadow copy of channel c's group delay, in ticks with 16 fraction bits, at most
0x07FFFF (just under 8 ticks). The resampler reads it on the engine port for the generation of the tick
it computes: ``group_delay_rd_channel_i`` and ``group_delay_rd_generation_i`` with ``group_delay_rd_en_i``
in cycle t give the value on ``group_delay_rd_data_o`` in cycle t+2.

Each channel has an active value A[c] and a previous value P[c]. A read issued in cycle t returns A[c]
when its generation equals the active generation (ACTIVE0 bit 12) in cycle t, and P[c] otherwise. Both
are taken as they stand in cycle t, before the edge that ends it, so the rule is:

* an apply that takes effect sets P[c] = A[c] and then A[c] = GROUP_DELAY[c] for every channel at the
  edge that ends its pulse cycle, so P[c] and A[c] are equal for a channel not written since the
  previous apply;
* an accepted GROUP_DELAY write of channel c sets P[c] = A[c] at its edge unless an apply takes effect
  at the same edge, so from then on both generations read the active value of that channel;
* a reset clears A, P and the shadow copy.

GROUP_DELAY writes are refused during a transition, so the ticks of the old generation read the values
that were active before the apply for as long as they can run. The new generation reads the applied
values from its first tick on.

The table is held in two RAM halves of C x 24 bits with an owner, a dirty and a changed bit per channel.
A[c] sits in half owner[c]. A host write goes to the other half and sets dirty[c], and a host read
returns half owner[c] XOR dirty[c], which is the shadow value. An apply inverts owner[c] for every dirty
channel, copies dirty into changed and clears dirty, all at one edge, so the shadow copy becomes active
atomically and still reads the same afterwards. A host write clears changed[c] at its edge, unless an
apply takes effect at the same edge. An engine read of the active generation reads half owner[c], and
one of the other generation reads half owner[c] XOR changed[c], where P[c] is held.

The engine port has priority on each half's read port. A host read whose half is being read by the
engine waits for the next cycle in which it is not. After reset half 0 is cleared by a sweep of C cycles,
during which host accesses to GROUP_DELAY wait and the engine port returns zero.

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
A host GROUP_DELAY write and an engine read of the same channel             The read returns the value before the write. For the other generation that is P[c], and later reads of it return A[c].
A host GROUP_DELAY write and an apply that takes effect                     The written value is part of the applied configuration, and P[c] is the value active before the apply.
An engine read of the active generation in the pulse cycle of an apply      It returns the value active before the apply.
An engine read of the other generation in the pulse cycle of an apply       It returns P[c] as it stood before the apply.
An engine read of the new generation from the first cycle after the pulse   It returns the applied value (the shadow copy at the apply edge).
An engine read of the old generation from the first cycle after the pulse   It returns the value active before the apply, until the next accepted write of that channel.
A GROUP_DELAY write and the end of a transition in one cycle                The transition is judged before the edge, so the write is refused.
``local_run_i`` falling and an apply, a GROUP_DELAY or a protected write    Judged before the edge on the registered input: the apply and the write are refused in that cycle and in the first cycle with ``local_run_i`` low.
A SH_PULSE_PERIOD write between a crossing and its pulse (PTP mode)         The pulse's ``grid_period`` is the shadow period before the write, so an apply at that pulse that changes the period is refused with REFUSED_PTP_GRID.
``record_i`` or ``gap_i`` that ends a transition, and an apply pulse        The apply is judged with the transition still in progress and is refused. A ``framer_generation_i`` that already equalled the active generation in the cycle before the pulse cycle counts as caught up.
``step_i`` or ``lock_lost_i`` and a write one to clear of its bit           The bit stays set.
A TIME_SOURCE write and a pulse up to two cycles after its access cycle     The pulse belongs to the old source (``pulse_ptp_i``), because the time base takes the new source from the next cycle and passes each pulse a cycle later. After the access cycle the apply logic ignores it and it sets no LOCKED. In the access cycle it meets no armed apply, because the write is refused while one is armed, and the write clears LOCKED.
PTP_COMMAND.SET and a generator pulse on its way                            A pulse stamped before the set's strobe cycle is ignored by the apply logic, however late it reaches ``pulse_valid_i``, and one stamped in that cycle or later is judged. The generator marks no crossing in the strobe cycle, so every pulse it stamps later carries the set time.
A coefficient write and an engine read of that bank                         They never meet, see below.
A CYCLE_LO read and a carry into the upper half                             Both halves are taken at the same edge, so the pair is coherent.
A TIMESTAMP_LO read and a pulse                                             The read returns the low half from before the pulse and latches the upper half from before it.
A read and an event in its first access cycle                               The read returns the value before the event's edge.
==========================================================================  =====================================================================================================================================================================================


A coefficient write and an engine read of the same target never meet. The final filter reads only the
bank of ``cfg_gen_o[g]`` for samples of generation g, and only while RUN is active. Writes are refused
to the active bank while RUN is active, and to the previous generation's bank during a transition.
After a change of configuration the transition lasts until the framer has started a record of the new
generation, and by then every sample of the old generation has left the final filter, because every
engine keeps stream order. The prototype is protected while RUN is active or the local stages run, which
covers every tick that the resampler computes.

A stop protects the stopped generation's bank in the same way as the prototype. From the edge at which
the stop takes effect until the registered ``local_run_i`` falls, a transition is in progress (STATUS
bit 1), and the stopped bank n is protected (STATUS bit 5 for bank 0, bit 6 for bank 1) together with
the prototype (STATUS bit 7). In that window:

* BANKn_CFG, BANKn_DELAY, COEF_SELECT with target n, and COEF_DATA or COEF_CHECK while bank n is
  selected complete with ``pslverr`` and have no effect;
* a write to SH_BANK is accepted into the shadow copy like any shadow write, and an apply is refused
  with REFUSED_TRANSITION (CONFIG_ERROR, counted in CONFIG_ERROR_COUNT), so no bank can be selected
  for a run;
* writes to the other bank are accepted.

The window ends at the second edge after ``local_run_i`` falls, and STATUS bits 1 and 5 or 6 read clear
from then on. The final filter has then long finished with the stopped generation: it drops its buffer,
the job in its lane and the samples it receives once RUN is clear, so no read of the stopped bank comes
later than the cycle after the stop takes effect. A host that polls STATUS can reload the bank as soon
as its protected bit is clear, with no other wait.

Output records
--------------

Each output instant produces one record of ``HeaderBeats + ceil(C / 8) + ceil(C / 2)`` beats of 64 bits
(82 beats at C = 128). The beats of one record are sent back to back when ``tready`` allows, with
``tlast`` on the last beat. ``tdata``, ``tkeep`` and ``tlast`` are stable while ``tvalid`` is high and
``tready`` is low, and ``tvalid`` never waits for ``tready``.

======================  ====================  =============================================================
Beat                    Bits                  Content
======================  ====================  =============================================================
0                       63:56                 format, 0x01
0                       55:48                 channel count C
0                       47:45                 rate code r of the record
0                       44                    configuration generation
0                       43:32                 zero
0                       31:16                 gap count, records lost just before this one (saturates at 65535)
0                       15:0                  record flags (table below)
1                       63:32                 pulse label
1                       31:0                  sample index within the pulse interval, 0 to N - 1
2 + c / 8               8 (c mod 8) + 7:0     status of channel c (table below)
2 + ceil(C/8) + c / 2   32 (c mod 2) + 31:0   sample of channel c, 24 bits sign-extended to 32
======================  ====================  =============================================================

``tkeep`` is 0xFF on every beat except the last sample beat when C is odd, where it is 0x0F and the upper
half of ``tdata`` is zero. Status bytes beyond channel C - 1 are zero.

Time tag
^^^^^^^^

The time tag comes from the grid tokens of the time base. Ticks of a pulse interval run at 4 fs and are
numbered m = 0 to 4N - 1, and the tag of tick m of the interval that begins at the pulse labelled L is
(L, m >> 2). A record of index i is made from the outputs of ticks up to 4i + 3, and every channel sample
of it carries the tag of tick 4i + 3, so beat 1 holds L and i. The record represents the grid instant of
its tag, the GPS time of pulse L (in PTP mode, the PTP time of boundary L) plus i x 0.25 ms x 2^r, when the bank delay register holds the bank's
group delay in ticks. Each channel is evaluated GROUP_DELAY[c] ticks later than that instant, which
compensates the analog delay ahead of its modulators.

Every pulse interval of a running configuration yields exactly N records, with indices 0 to N - 1, whatever
the oscillator does. A record lost to the FIFO is counted as a gap and never renumbered. A missing pulse
is replaced by the predicted one, which carries the next label.

Record flags
^^^^^^^^^^^^

The LOCKED, HOLDOVER, SLEWING and STEP flags are those of the tag of tick m = 4i + 3, taken from the
interval context j that the servo pushed at pulse L:

=====  ============  =========================================================================================
Bit    Record flag   Set when
=====  ============  =========================================================================================
0      GAP           one or more records were dropped just before this one (count in bits 31:16)
1      SETTLING      the record lies between the first record of its generation and the first record of that
                     generation that is at least L / 2 + 7 records after it and whose INVALID flag is clear,
                     this one excluded (L is the bank length of the generation)
2      EPOCH         first record of a configuration (index 0 of the interval of APPLY_LABEL)
3      LOCKED        the servo was locked after pulse L (in PTP mode, the synchronized bit in force from pulse L) and the record is not SLEWING
4      HOLDOVER      the servo was in holdover after pulse L
5      SLEWING       abs(slew_j(m x 2^r)) > slew_limit_j x 2^8, the slew left at tick m above SLEW_LIMIT
6      STEP          tick m is one of the 48 + 2 L_b ticks from the first tick whose projected instant lies
                     in an interval that the servo stepped (L_b is the bank length of the generation)
7      INVALID       any channel's sample is invalid
=====  ============  =========================================================================================

The slew of context j at base tick k is slew_j(k) = sign(slew_j) x max(abs(slew_j) - k x SLEW_RATE, 0),
with the slew, SLEW_RATE and SLEW_LIMIT that the servo stored in the context at pulse L. SETTLING is
clear on every later record of the generation, including INVALID records after a backward step.

Channel status
^^^^^^^^^^^^^^

=====  ============  ==============================================================================
Bit    Status        Set when
=====  ============  ==============================================================================
0      CLIP          a stage saturated an input of this sample
1      UNSTABLE      a modulator feeding this sample was flagged unstable
2      TEST          a test signal replaced an input of this sample
3      INVALID       the sample was computed from incomplete input (below)
5:4    SOURCE        combiner source: 0 A alone, 1 B alone, 2 average, 3 crossfade
6      SETTLING      the pair is settling (A alone until the pair loop converges)
7      zero
=====  ============  ==============================================================================

The resampler computes the output of stream s for a tick from inputs n - 7 to n + 8 of the stream's
generation. The output is invalid when any of these inputs precedes the first complete input of the
generation (an index below 17) or is no longer held in the stream's history of 32 inputs, which happens
after a backward step. Every later stage marks its output invalid when any input in its window was, so a
channel sample is INVALID when any resampler output that reached it was.

Epochs, starts and stops
^^^^^^^^^^^^^^^^^^^^^^^^

An apply that takes effect at pulse L switches the grid side at the epoch token, the first tick of the
interval that begins at L. The first record of the new configuration has label L, index 0, the new
generation bit (beat 0 bit 44) and the EPOCH flag, and every record of the old configuration is sent
before it. The local stages keep the old configuration until the resampler has finished the last tick of
the old generation, because those ticks still need old inputs from after the pulse. They then start the
new generation at the next period that is a multiple of 1,024 (a word index that is a multiple of 64),
which LOCAL_START shows. The first records of the new generation carry SETTLING, and those whose ticks'
windows reach before its first complete input also carry INVALID. The resampler starts such a tick
only while the framer has at least 4 free record slots, so the catch-up does not fill the FIFO by
itself. This pacing ends at the streams' 64th input of the generation (at r = 0, 4,096 periods after
LOCAL_START), so a tick held until then starts without free slots, and its records are dropped and
counted as a gap if the FIFO is still full. How many records settle depends on the rate, the bank and
the lead between a tick and the arrival of its inputs.

A start is an apply that sets RUN, and its records begin with the epoch above. A stop at pulse L clears
RUN at once. H6, the pair unit, the final filter and the framer then discard the samples of the stopped
run still in flight, and a record in assembly is abandoned, so the last records sent are those in the
FIFO when the stop takes effect. Because of the lead between a tick and its processing, these can end
before the interval before L is complete. Intervals from L on yield no records, and records already in
the FIFO are still sent whole. The local stages halt after the last tick
of the stopped generation (``local_run_i`` falls), and until then the stop counts as a transition.

When the first record of a configuration is itself dropped, the next record written carries the new
generation bit and the GAP flag, but not the EPOCH flag, and its index counts on from the dropped
ones. The host recognizes the epoch from the change of the generation bit.
