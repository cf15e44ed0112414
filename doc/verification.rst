Verification
============

The top-level testbench ``tb_btm_dfe`` drives ``btm_dfe`` through its ports only. Modulator models feed
the bitstream inputs, a timepulse model drives ``timepulse_i``, an APB host configures the block and an
AXI4-Stream sink takes the records. Every record is checked twice: by a scoreboard of the invariants of
the specification, and sample by sample against a transaction-level model of the chain. The model and
the tests were written from the documents in ``doc/`` without reading the RTL. Unit testbenches are
described in the unit documents.

Testbench
---------

The testbench is plain SystemVerilog (classes, interfaces and tasks) and runs under Verilator 5.052 with
``--timing`` and ``--assert``. All bound checkers of the units in ``rtl/btm_dfe.f`` are compiled in,
together with the APB and stream protocol checkers (``btm_apb_chk`` and ``btm_axis_chk``). These are
bound at ``btm_regs`` and ``btm_framer`` as in the unit benches, and again at the ports of ``btm_dfe``
by ``btm_dfe_chk``, which takes ``rst_n`` as its reset so that the cycles before the synchronizer
releases are checked as well. ``btm_dfe_chk`` also asserts the register unit's contract on generator
pulses: at each one it sees, ``ptp_pulse_i`` was the same in the cycle before and carries the label and
timestamp of ``pulse_i``.
Random numbers come from one xorshift generator per component, seeded from ``+seed``, so a run never
depends on the order in which processes wake. The Makefile starts every run with
``+verilator+rand+reset+2 +btm_ram_random``, so flops and RAMs hold random values at time zero.

=====================  ==========================================================================
Component              Behaviour
=====================  ==========================================================================
clock                  ``clk`` runs at its nominal period. Local time is counted in cycles of
                       1/409.6 MHz, and simulated time only orders the events.
oscillator             map from local time to GPS time with a frequency offset (ppm) and a
                       constant drift (ppm/s). It places the timepulses and the instants at which
                       the tones are evaluated.
modulator              fourth-order single-bit modulator in error-feedback form (four zeros at DC,
                       Butterworth poles for a peak noise gain of 1.5, unity signal transfer) with
                       gain, offset and input delay. It samples a sum of tones at the GPS instant of
                       its clock edge and changes its output 1.5 ns after that edge. It can be
                       forced to a constant or to a square oscillation of a set run length. While
                       its bit of ``mod_rst_o`` is high at its clock edge, its state is cleared and
                       its output toggles.
timepulse              pulses at multiples of the pulse period in GPS time, 10 us wide, with
                       Gaussian jitter, dropouts and glitches of 1 us at a set delay after a true
                       pulse. Edges are kept clear of clock edges, so the synchronizer outcome is
                       defined.
time base model        the acceptance window, stand-ins, holdover return and labels of the pulse
                       front end, fed with the sampling edge of every rise and advanced every
                       40,960 cycles so that stand-ins are emitted when due. Its pulse spacing
                       is taken from the grid model's servo after every event. Every emitted pulse
                       goes to the model in order, with the cycle of an armed apply first, and its
                       label is mapped to its GPS instant (a stand-in to its predecessor's plus one
                       period). A late return goes to the model as an event of its own, after the
                       stand-in that it follows.
timing meter           least-squares fit of amplitude and phase of the known tone over blocks of
                       records (8 unless stated), against the true grid instants of the records,
                       below
APB host               read, write and check tasks with the expected PSLVERR of each access
AXI4-Stream sink       random or scheduled backpressure, payload stability and tvalid checks,
                       record assembly and parsing of every field of the record format. With
                       ``+ready_hold=n`` it holds ``tready`` low from the start until ``tvalid``
                       has been high for n cycles, so a design whose ``tvalid`` waits for
                       ``tready`` stops at the record watchdog.
scoreboard             invariants listed below
model                  bit-exact transaction-level model of the chain, below
test DAC loop          with ``+dac_loop=c``, modulator A of channel c is replaced by ``test_dac_o``,
                       taken at each rising edge of ``mod_clk_a_o`` and checked against the model's
                       DAC
=====================  ==========================================================================

Every test that runs the data path loads the resampler prototype after reset
(``dv/tests/cases/btm_prototype.hex``, 8,192 COEF_DATA writes with target 2, COEF_ADDR and
COEF_CRC_ACTUAL checked against the testbench's own CRC-32, then COEF_CRC and COEF_CHECK, with
PROTOTYPE_VALID set and no CRC_ERROR) and programs the servo for its pulse period. At 1 ms pulses the
gains are second order:

================  ===========  =====  =========================================
Register          Mantissa     Shift  Per pulse
================  ===========  =====  =========================================
GAIN_TRACK_PHASE  47,186       19     0.09
GAIN_TRACK_FREQ   62,915       28     0.00375 over the 16 base ticks of a pulse
GAIN_ACQ_PHASE    36,700       17     0.28
GAIN_ACQ_FREQ     41,943       24     0.04 over the 16 base ticks of a pulse
GAIN_*_DRIFT      0            0      none
SETTLE_LIMIT      263,882,791         60 ns
SETTLE_COUNT      16
LOCK_COUNT        16                  16 pulses in track before lock
================  ===========  =====  =========================================

The frequency gains act per base tick, so at 2 ms and 4 ms pulses their shifts grow by one and two.
STEP_THRESHOLD, SLEW_RATE, SLEW_LIMIT and BIAS_LIMIT keep their reset values unless a test states
otherwise. The same values go to the model. LOCAL_START is read every 50,000 cycles while the data path
runs, and each new value is passed to the model with the generation of the last apply. The bank delay
of a linear bank of L taps is written as L - 1 ticks (``(L - 1) << 16``), and that of a minimum-phase
bank as zero.

The modulator model was checked on its own (``tb_selftest``): the ones density of DC inputs of 0,
0.25, -0.5 and 0.55 is within 2e-4 of (1 + x) / 2, a 0.5 amplitude tone comes out with amplitude 0.5000
and its phase within 1 mrad, and the noise in 50 Hz to 2 kHz is -152 dB relative to full scale. The
modulator is stable up to an amplitude of about 0.6.

Transaction-level model
-----------------------

``dv/model/btm_model_pkg.sv`` follows the documents stage by stage:

* capture and packing (``modif.rst``): bit n of a group is the bit launched by edge n, word k holds edges
  16k to 16k + 15, a missing edge repeats the previous bit, and a word's generation is taken at the
  slot that writes its bit 0. Packing starts at word K = (period div 16) + 1 after the clearing sweep
  that follows RUN rising. The instability detector (run length, ones density, reset and blanking
  modes) is modelled per stream, with the reset marks taken from ``mod_rst_o`` as seen at the ports;
* sinc and droop (``sinc_droop.rst``): the direct 76-tap form of the comb with the alternating history,
  and the droop's CSD rows, truncation and constant. The model recomputes ``DroopSumConst`` from its
  defining sum and checks it against the package;
* halfbands (``halfband.rst``): the CSD rows and constant of H1 to H5 and H6 (the model's constants are
  -986,005,709 and -1,115,503,170, as the document states), flags from the nonzero taps only, windows of
  H1 to H(r + 1) cleared at a generation toggle with the old generation's late jobs dropped, and H6
  windows cleared when an input's generation differs from the stored one;
* pair unit (``pair.rst``, and the pair trim of ``grid.rst``): the estimator of each channel with every
  rounding, saturation and limit, the start-up rule (P and Pd seeded from the first pairs through the
  age, and no update before the age reaches 2^energy_shift, at a start and after a flagged pair), the
  gain on B, the combiner's restart, hold, disagreement, crossfade and fallback rules, the trim
  published per block of 16 pair ticks and read by the resampler's tick count of the run, and the
  A-only pass-through when M = 1. The health figure of each stream
  follows ``modif.rst`` (a detection adds 4 up to 15, a word without one whose number is a multiple
  of 256 takes 1 off, cleared with the detector state at a start), and a disagreement fallback goes to
  the stream with the lower figure. The model evaluates words before the pair unit reads their figures,
  so a fallback decided within 64 words of a change of either figure is reported as a model error
  rather than guessed. The model also runs A alone through a second final filter, which gives the
  residual of the averaged records;
* final filter (``final_fir.rst``): exact 56-bit accumulation, linear phase from the loaded half, rounding
  with ties upward, saturation, flags over the window, and the bank of the input's generation;
* grid time (``grid.rst``): the servo per pulse event with the programmed gains, the drift per tick
  and its rescale at a change of the pulse period, the interval contexts, the token walk with its
  projected instants, the quadratic position and local tick length of each token, and the resampler's
  positions, prototype interpolation, rounding and flags. Its input index starts at the LOCAL_START of
  each generation;
* framer (``framer.rst``): the tag and the LOCKED, HOLDOVER, SLEWING and STEP flags from the tick, and
  SETTLING from the first record of a generation up to the first record without INVALID that is at
  least L / 2 + 7 records after it;
* test unit (``test.rst``, ``dv/model/btm_test_model.svh``): the sinc output of word k of a selected
  stream is replaced by the value of word k of the pulse, step or sine sequence, with TEST set, CLIP
  cleared and UNSTABLE kept. The sequence, the sine table and the DAC loop are computed from the
  document, and every register value is taken from the first sample cycle after its write. The model
  also counts the H6 outputs with CLIP set per stream for the counter checks.

``tb_selftest`` checks the model's stages against the properties the documents state: the droop
result equals the exactly rounded sum on 96 % of random full-scale windows and is never more than one
LSB away, the halfband results stay within 0.6 LSB of the exact sum, and the sinc equals the direct
convolution of the +1/-1 bits.

The model compares every sample and every status byte of every record, and the record flags. A record
is matched to the model's output by its generation, label and index, so a dropped record only skips
outputs. A sample marked INVALID is not compared, and neither is the rest of its status byte, but the
model must hold it invalid as well, with two exceptions whose outcome depends on cycle timing that the
model does not follow. A sample whose resampler window reaches within two inputs of the oldest input
still in the 32-input history of its stream may be marked INVALID while the model holds it valid, and so
may any sample of a run that paces the sink (``top_backpressure``) until the first record with a valid
sample.

Invariants
----------

The scoreboard checks on every record:

* the layout (beat count, ``tkeep``, ``tlast``, format, channel count, zero fields, sign extension);
* tags contiguous from the epoch, with exactly N = 4 x period / 2^r records per label and the label of
  the commanded pulse on the epoch record;
* the gap flag together with a nonzero gap count, and the tags advanced by exactly that count;
* the EPOCH flag on the first record of a generation only, and the rate and generation fields (a stop
  and a restart with no record between them bring the same generation bit back, so an EPOCH record
  also starts the next expected generation);
* SETTLING on one run of records at the start of each generation (its length is the model's);
* the tag of every record names a pulse that the timepulse model sent, and its true instant, the GPS
  time of that pulse plus the index times the output interval, lies exactly one interval after that of
  the previous record unless a gap or an epoch lies between them;
* no sample lost or repeated: on records without SETTLING, INVALID or STEP, each pure-tone channel must
  satisfy x[n] - 2 cos(wT) x[n - 1] + x[n - 2] = 0 within 1e-4 of the tone amplitude on every gap-free
  run. A lost or repeated sample breaks it by several percent, and a time error of 20 ns by less than
  1e-4 at the test tones.

The register side is checked where a test makes it observable: ACTIVE0 and ACTIVE1 after each apply,
GAP_COUNT against the gap counts in the records, CONFIG_ERROR_COUNT and the interrupt status after a
refused apply, COEF_ADDR and COEF_CRC_ACTUAL after a load (CRC-32 of IEEE 802.3 over the 32-bit words,
least significant byte first), GLITCH_COUNT, MISSED_COUNT, INSTABILITY_COUNT and INSTABILITY_LAST, and
ERROR_INFO at the end of every test. At the end of ``top_smoke`` and ``top_backpressure`` RECORD_COUNT
must equal the number of records received since reset, modulo 2^32. It is read while ``tvalid`` stays
low for 256 cycles before and after the read, so that no record is in the FIFO, and a read with a
record on the stream is repeated, up to eight times.

In ``top_backpressure`` the FIFO is full while the last records of the old generation arrive. The
first record of the new generation must then carry a gap count equal to the old records lost after
the last one received plus any records of its own generation before it, and EPOCH only when it is the
epoch record. The resampler holds the new generation's incomplete ticks while the framer has fewer
than 4 free record slots, up to the streams' 64th input of the generation, and in this run the epoch
record is not dropped. The run therefore sees
the epoch record with GAP and EPOCH (11 records lost), and a GAP record without EPOCH is tested only in
the framer's bench.

Two watchdogs end a run with ``$fatal``: the cycle budget of the test, and a record timeout of 4 M cycles
while records are awaited. Before the failure message the testbench prints the records received, those
checked by the scoreboard and by the model, and the cycle of the last record. For every channel it
prints the channel and stream numbers, the label and index of the channel's last record, and the last
label and index that the model still holds for the channel. A budget that runs out while records
still arrive shows the last record within a record interval of the stop, and a stalled stream shows
no recent record and the model ahead of it. In the binary of ``make test-top_smoke`` run by hand with
+cycles=3000000 the stop showed 3 records, the last 81,484 cycles before it, and a run of
``+test=run`` with the sink never ready (+ready=0) showed no record and the model at label 1010
index 1.

Reset checks
^^^^^^^^^^^^

At power-up the reset synchronizer can already hold its output low, and then the fall of ``rst_n`` is
no event for the units, which keep their power-up state until the first clock edge. The testbench
therefore holds ``rst_n`` high for four clock edges with assertions off (``$assertoff``), so the
synchronizer releases from any power-up state, and then drops it between two edges. The checkers are
switched on just after the fall, once the asynchronous reset has acted. Three tests (``top_power5``,
``top_power7``, ``top_power11``) run from fixed power-up seeds (``+verilator+seed``) that start the
synchronizer in reset.

Every test starts with a reset in which an APB read is held in its access phase. While ``rst_n`` is low
and until the synchronizer has released, ``pready``, ``pslverr``, ``tvalid``, ``tlast``, ``irq_o`` and
``prdata`` must be zero, and the modulator clocks, ``mod_rst_o`` and ``test_dac_o`` low. The first access
(a read of ID) starts in the first cycle after the release. ``top_reset`` repeats this in the middle of
a record on the stream.

Tests
-----

Tests are registered in ``dv/tb/top.mk``. ``make test-NAME`` runs one of the fast tier, ``make
long-NAME`` one of the long tier, ``make test`` runs the fast tier with the rest of the suite, and
``make test-long`` runs the long tier. ``make test`` and ``make coverage`` run the same tests and start
the longest first (by ``NAME_SECONDS`` where it is given, otherwise by the cycle budget at 100,000
cycles a second), so their builds start first as well. Every test applies its first
configuration at the first pulse after reset, so the data path starts from the clearing sweeps. Tones
are at 37 Hz x (1 + 0.37 c) / 2^r for channel c, 0.25 of full scale unless stated, and pulses are at
1 ms (2 ms at r = 3 and 4 ms at r = 4). Wall times were measured on an 8-core host with other jobs
running. For the runs of the long tier's pass on the final design they are those of `Long tier on the
final design`_, taken with about 8 jobs on the 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 18 9 45 11 9 8

   * - Test
     - Build
     - Content
     - Budget (cycles)
     - Wall time
     - Tier
   * - tb_selftest
     - none
     - modulator density, tone and noise; crc-32; record parser with backpressure and malformed
       records; model stages against their documents
     - 2,000
     - 2 s
     - fast
   * - top_smoke
     - C1 M2
     - r = 0, 64-tap linear bank loaded with CRC, apply at the first pulse, 40 records; also checks
       that ``mod_clk_a_o`` rises at phase 0 of the time base. ``tready`` is held low until
       ``tvalid`` has been high for 256 cycles, and RECORD_COUNT is read at the end
     - 9 M
     - 65 s
     - fast
   * - top_rate1
     - C1 M2
     - r = 1, 64-tap minimum phase, 24 records
     - 8 M
     - 80 s
     - fast
   * - top_rate2
     - C1 M2
     - r = 2, 64-tap linear, 12 records (one per pulse)
     - 16 M
     - 83 s
     - long
   * - top_rate3
     - C1 M2
     - r = 3 at 2 ms pulses, 64-tap linear, 8 records
     - 27 M
     - 443 s (438 s of CPU)
     - long
   * - top_rate4
     - C1 M2
     - r = 4 at 4 ms pulses, 64-tap minimum phase, 5 records
     - 20 M
     - 118 s
     - long
   * - top_lin256_c2
     - C2 M2
     - 256-tap linear, tone at 0.55 of full scale so pre-added pairs exceed 24 bits, 40 records
     - 14 M
     - 73 s
     - long
   * - top_min256_c2
     - C2 M2
     - 256-tap minimum phase, phase offset 399, capture cycles 399 (A) and 0 (B), 40 records
     - 8 M
     - 67 s
     - fast
   * - top_c5
     - C5 M2
     - odd channel count (short last beat), 50 % ready, 30 records
     - 9 M
     - 189 s (93 s of CPU)
     - long
   * - top_m1_c3
     - C3 M1
     - one modulator per channel, 64-tap minimum phase, 30 records
     - 8 M
     - 114 s (56 s of CPU)
     - long
   * - top_reconfigure
     - C1 M2
     - epochs: r 0 to 2 (phase 0), back to 0 with bank 1 (256-tap minimum phase, phase 399), r = 1,
       back to r = 0 and bank 0
     - 48 M
     - 1,119 s (556 s of CPU)
     - long
   * - top_backpressure
     - C2 M2
     - 30 % ready and a GROUP_DELAY of its own on each channel (3 and 1.5 inputs, then 2.75 and 6
       inputs from the bank switch), then a stall of 38 records that overflows the FIFO, then a stall
       of 60 records with the epoch of the bank switch five pulses in, so that records of the old
       generation are lost just before it, then 80 records with at least 16 settled; gap flags,
       counts, GAP_COUNT and RECORD_COUNT, and the gap count, generation and EPOCH flag of the first
       record of the new generation
     - 28 M
     - 211 s
     - fast
   * - top_crc
     - C1 M2
     - bank 1 loaded with a wrong CRC, apply selecting it refused (configuration kept, counter,
       interrupt), an apply of r = 3 at 1 ms pulses (half a record per pulse) refused, writes to the
       active bank refused, reload and a working switch, PSLVERR on an unmapped address and a
       read-only register
     - 20 M
     - 153 s (150 s of CPU)
     - long
   * - top_unstable
     - C2 M2
     - automatic reset on, A of channel 0 stuck, then B of channel 0 oscillating; detection,
       reset pulse width, combiner fallback and restart, unstable status, counters
     - 27 M
     - 201 s (199 s of CPU)
     - long
   * - top_reset
     - C1 M2
     - reset in the middle of a record on the stream, then a full restart
     - 16 M
     - 109 s (106 s of CPU)
     - long
   * - top_reset_phase
     - C1 M2
     - ``top_reset`` with the check of the counter origin and of the modulator clock phase
     - 16 M
     - not recorded
     - fast
   * - top_modclk
     - C1 M2
     - phase offset 200 to 399 at the start and 399 to 1 while running (B has no edge in one
       period), a reset while both modulator clocks are high, then a restart at offset 0. Every
       top-level test compares each edge of ``mod_clk_a_o`` and ``mod_clk_b_o`` with the rules of
       the modulator interface, from the release of reset, with the offsets that the test applied
       and the switch points at which the local stages can take them, the first rise after reset
       in cycle 201 or later. Here the three changes must appear with low times of 399, 202 and 400
       cycles
     - 13 M
     - not recorded
     - fast
   * - top_timepulse
     - C1 M2
     - four glitches 100 us after true pulses and one dropout, then four dropouts in a row
       (holdover at the third stand-in, return confirmed by spacing); records stay contiguous,
       GLITCH_COUNT, MISSED_COUNT, TIME_STATUS and LAST_LABEL against the time base model
     - 27 M
     - 230 s (228 s of CPU)
     - long
   * - top_ppm_plus
     - C1 M2
     - oscillator at +50 ppm with 0.01 ppm/s drift, 15 ns rms jitter, 60 records
     - 15 M
     - 1,592 s
     - long
   * - top_ppm_minus
     - C1 M2
     - oscillator at -50 ppm, 15 ns rms jitter, 60 records
     - 15 M
     - 90 s
     - long
   * - top_power5
     - C1 M2
     - power-up seed 5: r = 0 with 64 taps, 8 records
     - 5 M
     - 49 s
     - fast
   * - top_power7, top_power11
     - C1 M2, C2 M2
     - power-up seeds 7 and 11: r = 2 (4 records), 256 taps at C = 2 (8 records)
     - 20 M, 10 M
     - 2,587 s, 2,193 s
     - long
   * - top_timing_p50_r0_l64
     - C1 M2
     - timing target at +50 ppm, 0.01 ppm/s, 15 ns rms jitter, 1 kHz pulses, r = 0, 64-tap linear
       bank, 500 Hz tone, 240 records
     - 30 M
     - 676 s
     - fast
   * - top_stop_protect
     - C1 M2
     - RUN cleared at an epoch: while STATUS bit 7 stays set, selecting the prototype and writing
       BANK0_DELAY are refused; then the prototype and bank are reloaded and the path restarted
     - 30 M
     - 206 s (205 s of CPU)
     - long
   * - top_test_pulse
     - C2 M2
     - pulses of 6,000,000 every 512 words on both streams of channel 0 (mask written as 0xF0F3),
       a refused MODE 3, TEST_START against the prediction, two periods of the train fitted, then
       P, A and the mask (to channel 1) changed without a restart
     - 18 M
     - 164 s (105 s of CPU)
     - fast
   * - top_test_step
     - C2 M2
     - a step of 4,000,000 for 1,536 words, then -4,000,000; both plateaus and the position of the
       edge
     - 18 M
     - 264 s (261 s of CPU)
     - long
   * - top_test_sine
     - C2 M2
     - sine of 5,000,000 at 250 Hz (F = 0x01000000) on A of channel 0 and B of channel 1, then F
       changed to 1 kHz without a restart and a restart at 0.9 of full scale
     - 15 M
     - 148 s (91 s of CPU)
     - long
   * - top_test_dac
     - C2 M2
     - ``test_dac_o`` looped into A of channel 0, sine of 0.5 of full scale at 250 Hz; every looped
       bit and the tone of the records, then a stop and a restart at 1 kHz and 0.9 of full scale
     - 15 M
     - 240 s (158 s of CPU)
     - long
   * - top_test_counters
     - C2 M2
     - A of channel 1 a square wave of 100-bit runs, B of channel 0 stuck low, B of channel 1 a
       square wave under a run limit of 200; COUNT_CLIP and COUNT_INSTABILITY of every stream after
       each burst, a clear of one stream, a clear of every stream, a refused COUNT_SELECT
     - 12 M
     - 153 s (152 s of CPU)
     - long
   * - top_c4
     - C4 M2
     - 256-tap linear at r = 0, 170 records, past settling with the tone checks
     - 38 M
     - 864 s (427 s of CPU)
     - long
   * - top_c16
     - C16 M2
     - 256-tap linear at r = 0, 170 records, past settling with the tone checks
     - 38 M
     - 544 s (425 s of CPU)
     - long
   * - top_c128
     - C128 M2
     - full channel count, 256-tap minimum phase, 20 records
     - 9 M
     - 92 s (91 s of CPU)
     - long
   * - top_rate3_settled
     - C1 M2
     - r = 3 with a 256-tap bank past settling (150 records)
     - 260 M
     - 3,760 s (181 M cycles; the first run stopped at the former 180 M budget)
     - long
   * - top_rate4_settled
     - C1 M2
     - r = 4 with a 64-tap bank, 60 records, tone checks once the chain has refilled
     - 220 M
     - 3,144 s (136 M cycles; the first run stopped at the former 112 M budget)
     - long
   * - top_precision_r0_lin, top_precision_r0_min
     - C1 M2
     - r = 0, 256-tap linear and minimum-phase banks, 500 Hz tone at 0.5 of full scale, B 300 ns
       late with a gain of 1.005, pair loop on short settings, 400 records dumped for
       ``scripts/btm_chain_ref.py`` (Double-precision reference)
     - 64 M, 48 M
     - 1,594 s, 3,250 s
     - long
   * - top_precision_r4_lin, top_precision_r4_min
     - C1 M2
     - as top_precision_r0_lin at r = 4 (31.25 Hz tone), 64-tap banks, 75 records
     - 180 M, 140 M
     - 3,340 s, 5,931 s
     - long
   * - top_timing_m50_r0_l64
     - C1 M2
     - as top_timing_p50_r0_l64 at -50 ppm
     - 30 M
     - 605 s
     - long
   * - top_timing_p50_r0_l256, top_timing_m50_r0_l256
     - C1 M2
     - timing target at +50 and -50 ppm, r = 0, 256-tap linear bank, 240 records
     - 36 M
     - 933 s, 998 s
     - long
   * - top_timing_p50_r2_l64, top_timing_m50_r2_l64
     - C1 M2
     - timing target at +50 and -50 ppm, r = 2 (one record a pulse), 64 taps, 125 Hz tone, 100 records
     - 52 M
     - 1,315 s, 1,490 s (793 s of CPU)
     - long
   * - top_timing_p50_r2_l256, top_timing_m50_r2_l256
     - C1 M2
     - timing target at r = 2 with 256 taps (lead of 71 intervals, 135 settling records), 180 records
     - 170 M
     - 2,691 s, 2,675 s (1,529 s and 1,524 s of CPU)
     - long
   * - top_timing_p50_r1_l64, top_timing_m50_r1_l64
     - C1 M2
     - timing target at +50 and -50 ppm, r = 1 (two records a pulse), 64 taps, 250 Hz tone, 150
       records
     - 45 M
     - 1,958 s, 1,471 s
     - long
   * - top_timing_p50_r3_l64, top_timing_m50_r3_l64
     - C1 M2
     - timing target at r = 3 with 2 ms pulses, 64 taps, 125 Hz tone fitted in blocks of 4 records,
       64 records
     - 90 M
     - 3,404 s, 2,116 s
     - long
   * - top_timing_p50_r4_l64, top_timing_m50_r4_l64
     - C1 M2
     - timing target at r = 4 with 4 ms pulses, 64 taps, 62.5 Hz tone fitted in blocks of 4
       records, 80 records
     - 240 M
     - 2,613 s, 2,574 s (2,548 s and 2,515 s of CPU)
     - long
   * - top_timing_p50_r0_m64, top_timing_m50_r0_m64
     - C1 M2
     - timing target at r = 0 with the 64-tap bank in minimum-phase mode and its phase delay at the
       tone in BANK0_DELAY, 240 records
     - 30 M
     - 847 s, 848 s
     - long
   * - top_holdover_under, top_holdover_over
     - C1 M2
     - +20 ppm, no jitter, STEP_THRESHOLD 16,777 (250 ns) and SLEW_RATE 2^31 (1.9 ns a base tick):
       60 records, then until PHASE_ERROR stays within 10 ns for 8 pulses, 40 records measured,
       five pulses missing with a phase hit of 0.95 or 1.05 times the threshold in holdover, then
       140 records. Checked: HOLDOVER and STEP interrupts, SLEWING or STEP records, the model's flags
       on every record, timing within 20 ns before and after
     - 48 M
     - 536 s, 989 s (532 s of CPU)
     - long
   * - top_holdover_late
     - C1 M2
     - +20 ppm, 15 ns rms jitter, WINDOW 64 cycles, STEP_THRESHOLD 33,554 (500 ns), SLEW_RATE 2^31:
       100 records, then until PHASE_ERROR stays within 45 ns for 8 pulses, five pulses missing with
       a phase hit of 250 ns in holdover, so that the confirming pulse comes after the stand-in of its
       own interval. Checked: exactly one late return in the time base model, HOLDOVER and no STEP
       interrupt, TIME_STATUS back to tracking, every record against the model through the return,
       SLEWING records and none with STEP, then 120 records with timing within 20 ns once locked
     - 48 M
     - 873 s (490 s of CPU)
     - long
   * - top_bank_shorten
     - C2 M2
     - -30 ppm, 15 ns jitter: 256-tap linear bank until settled and locked, then an epoch to a
       64-tap linear bank (shorter lead). The first record of the new generation is SETTLING, INVALID
       records follow, N records per interval throughout, timing within 20 ns before and after, 80
       records a phase
     - 64 M
     - 767 s (the first run, with 40 records a phase, failed in 1,386 s)
     - long
   * - top_rate_epoch_two, top_rate_epoch_none
     - C1 M2
     - rate change 0 to 2 after 40 pulses at +50 ppm (two inputs consumed) and -50 ppm (none), no
       jitter; the station's phase is set before the first pulse so that the first ticks of the new
       rate cross an input boundary between ticks 0 and 1, and the model checks every record
     - 48 M
     - 1,579 s, 1,561 s (782 s and 774 s of CPU)
     - long
   * - top_pair_short
     - C1 M2
     - pair loop on band-limited noise at -20 dBFS, B 300 ns late with a gain of 1.005, quick
       settings, 104 records; readouts against the model every 32 pair ticks, final trim within
       10 % of the skew and gain within 0.1 %, and PAIR_READ read back with no idle cycle after
       each write for every channel and select (bit 31 clear, select 3 answering zero, single byte
       lanes)
     - 20 M
     - 129 s
     - long
   * - top_pair_low_energy
     - C1 M2
     - the same at -80 dBFS for 32 records: trim 0, gain one and energy_ok clear in the readouts and
       the model, then -20 dBFS and the trim moves
     - 14 M
     - 84 s
     - long
   * - top_pair_target_r0, top_pair_target_r1
     - C1 M2
     - pair target: quick settings, then the default steps by register writes, with metric_shift 5
       and converge_count 512, convergence, then 32 (24 at r = 1) readout checks 16 pair ticks apart
       and the residual fitted on the averaged records
     - 120 M, 200 M
     - 2,773 s, 4,226 s (1,180 s and 2,075 s of CPU)
     - long
   * - top_pair_crossfade
     - C2 M2
     - tone at -12 dBFS, 300 ns and 1.005, quick settings: convergence and the crossfade into the
       average, the output never departs from A alone by more than 1 ns of the tone
     - 60 M
     - 807 s (454 s of CPU)
     - long
   * - top_pair_unstable
     - C2 M2
     - as crossfade: B of channel 0 oscillates halfway through convergence (reset pulse, trim
       frozen, restart); then A of channel 1 is stuck once averaged, with a blanking of 2,000 words,
       so B alone is measured for 40 records; then A returns
     - 110 M
     - 896 s (748 s of CPU)
     - long
   * - top_pair_disagree
     - C2 M2
     - as crossfade: once averaged, B of channel 0 drops to a fifth of its gain, and the combiner
       falls back to A with PAIR_FALLBACK and stays there
     - 70 M
     - 1,012 s (606 s of CPU)
     - long
   * - top_pair_rate4_short
     - C1 M2
     - pair loop at r = 4 (4 ms pulses) with a 64-tap minimum-phase bank, band-limited noise at -20
       dBFS, 300 ns and 1.005, quick settings with energy_shift 2 (a hold of 4 pair ticks); readouts
       against the model every 2 pair ticks for 8 ticks, and the trim must move
     - 26 M
     - 361 s (355 s of CPU)
     - long
   * - top_pair_target_r4
     - C1 M2
     - pair target at r = 4 with a 64-tap minimum-phase bank: quick settings with energy_shift 4,
       metric_shift 3, converge_count 32 and a crossfade of 16 until converged (status read every
       4 pair ticks), then the r = 4 settings of the interface document (mu_gain 6, mu_delay 14,
       energy_shift 6, metric_shift 8, update_limit 128, converge_count 16,384); after 32 pair ticks
       the channel must still average, then 16 readout checks 8 pair ticks apart and the record fit
     - 420 M
     - 3,964 s (3,031 s of CPU)
     - long
   * - top_pair_c4
     - C4 M2
     - band-limited noise at -20 dBFS with skews of +300, -300, +170 and -60 ns and B gains of 1.005,
       0.995, 0.997 and 1.002, quick settings throughout: convergence of every channel, 16 readout
       checks 16 pair ticks apart against the 2 ns and 0.01 % target, and the record fit
     - 60 M
     - 2,311 s (623 s of CPU)
     - long
   * - top_pair_fallback_b
     - C2 M2
     - tone at -12 dBFS, 300 ns and 1.005, quick settings with converge_count 32, crossfade 16 and
       disagree_time 16: once averaged, A of channel 0 is stuck until it has been detected four times
       (blanking 8 words, health 15), returns, and the channel restarts and converges again; then A
       takes an offset of 0.25 of full scale without any flag, and the combiner falls back to B alone
       (A's figure is still the higher) with PAIR_FALLBACK, while channel 1 keeps averaging
     - 80 M
     - 2,464 s (696 s of CPU)
     - long
   * - top_pair_start
     - C1 M2
     - top_pair_short with the trim readout of each channel read after every one of the first 240
       pair ticks: it must equal the model and never pass the skew by more than 1.1 times
     - 28 M
     - 960 s
     - fast
   * - top_alias_r0
     - C1 M2
     - r = 0, 64-tap linear bank: one tone of 0.15 of full scale in the alias band of each
       decimation stage (sinc 63.6 kHz, droop 31.44 kHz, H1 14.4 kHz, H6 6.56 kHz), fitted at its
       alias frequency over 48 settled records against 130 dB, with the floor fitted at eight
       empty frequencies and required 10 dB below the 130 dB level
     - 16 M
     - 762 s
     - long
   * - top_alias_r4
     - C2 M2
     - as top_alias_r0 at r = 4 (4 ms pulses), eight stages (sinc to H5 and H6) dealt to two
       channels, four tones of 0.15 of full scale each, 64 settled records
     - 240 M
     - 3,011 s (207.7 M cycles; the first runs, with 28 records, failed)
     - long
   * - top_c128_short
     - C128 M2
     - full channel count, 256-tap minimum phase, 4 records (1.44 M cycles used)
     - 3 M
     - 65 s
     - fast
   * - top_pair_read_reset
     - C128 M2
     - RAMs random at power-up: PAIR_READ of channels 116, 64, 127 and 0 with every select from the
       first cycle after the reset synchronizer releases, while the clearing sweep runs, then every
       channel and select from cycle 200, each against the model's start values (fails on the
       earlier design with the RAMs' power-up contents)
     - 20 k
     - 1 s
     - fast
   * - top_regs_bus
     - C1 M2
     - wait states of register, GROUP_DELAY and test window reads and writes, of a refused write
       and of unmapped reads; CYCLE_LO of the setup cycle; WINDOW at 131,071 accepted and
       131,072 and above refused; TIMESTAMP_HI zero after reset and the pair read across a pulse;
       24 records at the largest window with a glitch halfway between two pulses
     - 9 M
     - 450 s
     - fast
   * - top_stop_bank
     - C1 M2
     - stop at a pulse: STATUS bits 1, 5 and 7 set, BANK0_CFG, BANK0_DELAY and COEF_SELECT of the
       stopped bank refused at once, BANK1_DELAY accepted, an apply in the window refused with
       REFUSED_TRANSITION; no record of the stopped run after the FIFO has emptied; both banks
       reloaded as soon as STATUS bit 5 clears, then a restart and a switch to bank 1
     - 30 M
     - 599 s
     - fast
   * - top_drift_short
     - C1 M2
     - servo with drift gains at 1 ms pulses, +50 ppm, 0.01 ppm/s, 15 ns rms jitter, r = 0, 64-tap
       linear bank, GROUP_DELAY 0x07FFFF on every channel with the same delay ahead of the
       modulators: the 1 s register defaults for eight pulses (d within its range), then the defaults
       with the shifts of their frequency and drift gains less 10 (d at its upper limit); at least 7
       contexts with d other than 0 behind the records, one within the limits with abs(d) of 2^35 or
       more and one at a limit, 26 records
     - 6 M
     - 64 s
     - fast
   * - top_drift_short_4ms
     - C1 M2
     - as top_drift_short at 4 ms pulses and -50 ppm with a 1 kHz tone at half scale, the defaults
       with their shifts less 8 from the start (d at its lower limit); at least 2 contexts with d
       other than 0 behind the records, one below 0 and one at a limit, 26 records
     - 6 M
     - 67 s
     - fast
   * - top_timing_drift_p50_r0_l64
     - C1 M2
     - timing target as top_timing_p50_r0_l64 with the 1 s register defaults less 10 in the shifts of
       their frequency and drift gains (LOCK_COUNT 256) and GROUP_DELAY 0x07FFFF with the same delay
       ahead of the modulators, through lock until 8 blocks are fitted; at least 100 contexts with d
       other than 0 behind the records and one at a limit
     - 200 M
     - 1,673 s
     - long
   * - top_timing_c4_p50_r0_l64, top_timing_c4_m50_r0_l64
     - C4 M2
     - timing target on every channel with the pair loop closed, +50 and -50 ppm, 0.01 ppm/s, 15 ns
       rms jitter, r = 0, 64-tap linear bank, tones of 500 x (1 + 0.05 c) Hz, B with a skew and gain of
       its own on each channel: the quick steps until every channel converges, then the register
       defaults, then 160 records from the first locked one, each the average on every channel,
       fitted per channel in blocks of 8 (`Several channels`_)
     - 60 M
     - 1,200 s, 1,191 s (about 400 s of CPU)
     - long
   * - top_timing_c16_p50_r0_l256, top_timing_c16_m50_r0_l256
     - C16 M2
     - the same with 16 channels and the 256-tap linear bank
     - 60 M
     - 1,325 s, 1,321 s (about 500 s of CPU)
     - long

The fast tier is what CI can run on a two-core host within its time. The runs below were moved from
it to the long tier, which ``make test-long`` runs and ``make long-NAME`` runs one at a time. The table
names the nearest tests that stay in CI. They check part of what the moved run checks, and the rest is
checked only in the long tier, the top-level build with M = 1 (``top_m1_c3``) among it, which CI only
lints.

=======================  ===============================================================================
Moved test               Nearest tests in CI
=======================  ===============================================================================
top_c5                   ``top_backpressure`` (random ready), and C = 5 in ``final_fir_t96_c5``,
                         ``pair_c5`` and ``pair_m1_c5``
top_ppm_plus             ``top_timing_p50_r0_l64``, which runs the same oscillator (+50 ppm, 0.01 ppm/s,
                         15 ns rms jitter) for 240 records and fits the timing as well
top_power7, top_power11  ``top_power5`` (a reset synchronizer that starts in reset) and
                         ``top_min256_c2`` (256 taps at C = 2)
top_test_sine            ``test_sine`` and ``test_sine_s256`` (the sine sequence) and ``top_test_pulse``
                         (injection into the chain)
top_test_dac             ``test_dac`` (the DAC stream against its model in the test unit's bench) and
                         the reset check of every top-level test (the DAC output low in reset)
top_lin256_c2            ``final_fir_lin256_tone_c1`` (a -1 dBFS tone through a 256-tap linear bank,
                         pre-added pairs beyond 24 bits) and ``top_min256_c2`` (256 taps at C = 2)
top_rate2                ``top_rate1`` at the top level, r = 2 in ``halfband_s256_r2`` and
                         ``token_rate2``
top_test_counters        ``test_count``, ``test_count_s1`` and ``test_count_s256`` (counts, saturation
                         and clears in the test unit's bench)
top_reset                ``top_reset_phase``, the same test with the check of the modulator clock phase
top_pair_short           ``top_pair_start``, the same test with the bound on the trim added
top_pair_rate4_short     ``pair_lms_rate4`` and ``pair_lms_startup_rate4`` (the estimator at r = 4) and
                         ``top_pair_start`` (the loop through the resampler)
top_pair_low_energy      ``pair_lms_low_energy`` (no update below the energy thresholds, in the
                         estimator's bench only)
top_rate3, top_rate4     ``top_rate1`` at the top level, r = 3 and r = 4 in
                         ``halfband_s256_r3``, ``halfband_s256_r4``, ``token_rate3`` and ``token_rate4``
top_m1_c3                ``pair_m1_c5``, ``modif_*_c2m1`` and the one-modulator lint build
top_reconfigure          ``local_cfg_switch`` and the unbounded local switch proof (the switch after the
                         last old tick), ``top_stop_bank`` (stop and restart at the top level),
                         ``token_epochs`` and ``regs_apply`` (epochs and applies)
top_stop_protect         ``top_stop_bank`` (protection until the local stages have stopped) and
                         ``regs_stop_bank``
top_crc                  ``regs_coef`` and ``regs_prototype`` (CRC refusal and reload), ``top_regs_bus``
                         (PSLVERR on unmapped addresses)
top_timepulse            ``timebase_glitch``, ``timebase_missing``, ``timebase_holdover``,
                         ``timebase_return`` and ``timebase_labels``, and the glitch of ``top_regs_bus``
top_unstable             ``modif_unstable_*`` (detection), ``pair_c1`` and ``pair_c5`` (fallback and
                         flags), ``pair_lms_unstable``
top_alias_r0             ``make coef-check`` (the rejection of every alias band by the coefficients, no
                         record measured)
top_ppm_minus            ``top_timing_p50_r0_l64`` (the servo at the top level, +50 ppm only) and the
                         servo bench
servo_noise,             ``servo_return``, ``servo_late_return`` and ``servo_drift_stop`` (the loop, its
servo_dropouts           holdover and returns in the servo bench) and ``top_timing_p50_r0_l64`` (the loop
                         at 1 kHz pulses with jitter and drift, against the +/-20 ns target)
servo_khz                ``top_timing_p50_r0_l64``, with the same gains at 1 kHz pulses
timebase_servo_return,   ``servo_return`` and ``servo_late_return`` (stepped, slewed and late returns),
timebase_servo_glitch,   ``timebase_glitch``, ``timebase_missing`` and ``timebase_return`` (the front end
timebase_servo_missed    with the same events)
local_cfg_random         ``local_cfg_switch`` and the unbounded local switch proof
pair_lms_s256            ``pair_lms_c8`` and ``pair_lms_restart`` (several channels), ``top_c128_short`` (the
                         estimator at 128 channels in the design)
=======================  ===============================================================================

Register unit bench
-------------------

The register unit has its own bench (``dv/unit/regs/tb_btm_regs.sv``), with the APB and register
checkers bound, a register model written from ``interface.rst``, and the unit's engine ports driven and
sampled by the bench. Its tests run at C = 4 (``regs_NAME``), and five of them again at C = 3, M = 1
and MaxTaps 64 (``regs_small_NAME``).

=================  ====================================================================================
Test               Content
=================  ====================================================================================
reset_values       reset value of every address, the group delay clear sweep after reset, CYCLE_LO and
                   CYCLE_HI against the count of the setup cycle, and an access in the first cycle
                   after reset
apb_protocol       back-to-back transfers, wait states, strobes, and strobed side effects
apb_random         random traffic on the stored registers against the model, with strobes, idle gaps,
                   waits on the group delay RAM, and reads of read-only and unmapped addresses
pslverr            every refused write, with no effect
coef               coefficient load and CRC check of both banks, COEF_CHECK with partial strobes (only
                   lane 0 acts), COEF_DATA and COEF_CHECK reading zero
apply              engine reads of both generations around applies, writes and refusals, CTRL with
                   partial strobes, ARM and CANCEL in one write, applies refused by several rules at
                   once (counted once)
irq                each interrupt source and each overrun input alone, IRQ_STATUS and ERROR_INFO bits,
                   ``irq_o`` one cycle after the event, masks, and write one to clear meeting a new
                   event; the six counters, their clear (also with an event in the clear's cycle),
                   saturation and the wrap of RECORD_COUNT
reset_traffic      reset in the middle of traffic, then an access in the first cycle after it
servo              servo settings and readouts
group_delay        GROUP_DELAY writes, reads and refusals
prototype          the prototype protected while the local stages run after a stop
stop_bank          the stopped bank protected until the local stages halt, and an apply refused by all
                   four rules in the stop's tail
time               timestamp and cycle pairs latched by their low half, and the window limit
ptp_access         reset value, access type and field mask of every PTP register, writes refused to the
                   read-only words, PTP_COMMAND with partial strobes, 400 random writes with strobes
                   against the merged value and the limits, and the group after a reset
ptp_refused        every PTP refusal with no effect: PTP_SET_NS above 999,999,999, PTP_STEP at and one
                   beyond +/-1e9, PTP_ADDEND at and one beyond 0x70B00000 and 0x71500000 (also by a
                   byte merge), NEXT_LABEL in PTP mode, TIME_SOURCE while armed, and PTP_COMMAND.SET
                   and TIME_SOURCE while RUN is active, in the start's transition, in the stop's tail
                   and with ``local_run_i`` falling in the access cycle (refused) or the setup cycle
                   (accepted), a set in the pulse cycle of a stop (refused) and of a start (accepted),
                   and the other PTP registers written while running
ptp_time           40 PTP_TIME_NS reads with three wait states against a latch that shows noise until
                   the third cycle after ``ptp_latch_o``, the other three words in random order,
                   back-to-back reads, and a write that neither waits nor latches
ptp_capture        the capture words of 3 and then 16 entries, the pop only on a PTP_CAPTURE_SEC_HI
                   read, an empty FIFO reading zero, and an entry written in the cycle of a pop
ptp_events         PTP_LOST0 and PTP_LOST1 per input and cycle, saturation and COUNTER_CLEAR (also
                   with a loss in its cycle), a read meeting a loss, and interrupts 13 to 15 alone with
                   a clear that meets a new event
ptp_status         PTP_STATUS and PTP_ADDEND_ACTIVE against random inputs and their value in the first
                   access cycle, TIME_STATUS LOCKED from the pulse's synchronized bit since TIME_SOURCE
                   was set (also with the pulse in the setup or access cycle of that write), and the
                   servo readouts in PTP mode, also with time base inputs that PTP mode never gives
ptp_apply          applies in PTP mode refused with REFUSED_PTP_PERIOD, REFUSED_PTP_GRID (grid_ok low,
                   a stepped pulse, grid fields for another period, a SH_PULSE_PERIOD write before the
                   pulse or in its cycle) and with the rules of every mode, a new period accepted with
                   the grid label, an armed label skipped by a step refused as late, and GPS mode
                   ignoring the grid
ptp_stale          generator pulses meeting an armed apply after a set: stamped a cycle before the
                   set's strobe with the label and with a later one (ignored, not late), stamped in the
                   strobe cycle (taken), the strobe in the pulse's cycle and the one before (ignored),
                   a pulse stamped between two sets (ignored), and the reported case of a set in the
                   crossing cycle of the start's pulse with the arm two cycles later (refused as late at
                   the next pulse, then a start taken)
ptp_source         a GPS pulse in PTP mode and a generator pulse in GPS mode meeting an armed apply
                   with its label and a later one (ignored, not late), then a pulse of the source in
                   force applying; LOCKED only from a generator pulse in PTP mode, also 0 to 3 cycles
                   after the TIME_SOURCE access; an apply armed right behind a TIME_SOURCE write in both
                   directions
=================  ====================================================================================

The counters are preset near saturation through the bench's hierarchy, because 2^32 events cannot be
simulated.

The bench stands in for ``btm_ptp``. A monitor checks in every cycle of every test that the set, step,
addend and synchronized bit strobes come exactly in the cycle after an accepted write, with the merged
register values, that ``ptp_latch_o`` comes only in the cycle after the setup cycle of a PTP_TIME_NS
read and ``ptp_pop_o`` only in the last access cycle of a PTP_CAPTURE_SEC_HI read (an empty FIFO
included), and that ``time_source_o``, ``ptp_event_enable_o`` and ``shadow_pulse_period_o`` follow the
registers. An apply that changes the period in PTP mode is expected to take ``grid_label`` as its epoch
label. The register checker covers every PTP refusal and the requests that meet in one cycle (a clear
and a PTP event, ``local_run_i`` falling under PTP_COMMAND, SH_PULSE_PERIOD written before its pulse,
a pop and a capture, a set or a source change with a pulse, an ignored pulse at and past the armed
label), and asserts that a new period in PTP mode is only taken at a pulse on its grid, with the grid
label, that no apply takes effect or is refused at a pulse of the other source or a generator pulse
stamped before the latest set's strobe (``a_ignored_pulse_no_apply``, ``a_ignored_pulse_keeps_arm``,
from its own record of the strobe cycle), and that LOCKED changes only at a generator pulse in PTP mode
or a TIME_SOURCE write. The bench drives ``pulse_ptp_i`` with TIME_SOURCE of two cycles before, as the
time base does, and shows each generator pulse on ``ptp_pulse_i`` a cycle before its ``pulse_valid_i``.
Each test runs in under 2,200 cycles.

Every PTP test passes (``make test-regs_ptp_NAME``). ``regs_ptp_status`` first failed on a pulse with
the synchronized bit set in the access cycle of the TIME_SOURCE write that enters PTP mode: the general
rule orders a write before an event of its access cycle, so the test expected LOCKED, and the unit
ignored the pulse. In the whole design the time base takes the new source a cycle later, so that pulse
is still of the old source. The interface document now says so (Where requests meet), and the test
expects TIME_STATUS to stay 0.

Timing target
-------------

A record stands for the grid instant of its tag, so its true instant is the GPS time of the pulse that
carries its label plus the index times the output interval. The modulator models sample the tones at the
GPS instants of their clock edges through the oscillator map, so a record whose sample represents an
instant d later than its tag shows the tone delayed by d. The timing meter takes blocks of 8 locked,
settled records without INVALID, STEP or SLEWING (4 records at r = 3 and 4), fits a sin(wt) + b cos(wt)
at the known tone frequency and phase by least squares against their true instants, and turns the phase
of (a, b) into the block's time error. A block spans one period of the tone (an eighth of the record
rate, 500 Hz at r = 0, and a quarter of it at r = 3 and 4), so the fit is well conditioned. At r = 0 the
rounding of the samples contributes well under 0.1 ns. At r = 3 and 4 the four records of every block
fall at the same four phases of the tone, a quarter period apart, so only the two samples near the zero
crossings carry the time error, each rounded to one LSB. One LSB of the tone at 0.25 of full scale
stands for 1/(2 pi f 2^21), 0.607 ns at 125 Hz and 1.214 ns at 62.5 Hz, so the fitted error moves in
steps of half that: every record error of the r = 4 runs is a whole multiple of 0.607 ns. A test fails
when any block lies outside +/-20 ns or fewer than 4 blocks were measured (2 per phase in
``top_bank_shorten``). ``make test-top_timing_p50_r0_l64`` runs the fast-tier case, and ``make
test-long`` the rest.

With ``+grid_trace`` the testbench also measures the grid itself. Each token's position is compared
with the local instant of its projected grid instant through the oscillator map, and each measured
record gets the errors of its ticks weighted by the H6 and bank coefficients, which is the time error
that the tone fit would show if the data path added none. Each context's position and tick length are
compared with the true pulse, and each emitted pulse's slot with its true instant. The meter then
splits every block. Its grid error is the mean of the traced errors of its records, and the chain's
error is the block's tone-fit error less that grid error. The chain's error therefore holds everything
that follows the token positions: the resampler's prototype and interpolation, ChainOffset, H6, the
bank, the bank delay register and the record alignment. Each block is printed as it is fitted
(``timing block``), so a run stopped early still gives its figures, and the end of the run prints the
mean and peak of the three series over the traced blocks (``timing split``) and the mean, rms and peak
of the position error over the locked contexts. The trace only prints and changes no result.

The minimum-phase bank of the testbench is the 64-tap linear design weighted by exp(-3 i / 64) and run
in minimum-phase mode, so all 64 taps are applied without symmetry. Such a bank has no single group
delay, so with ``+tone_delay`` the testbench writes its phase delay at the tone into BANK0_DELAY (63.000111
ticks, written as 63.000107). The rounding to the register's 2^-16 tick adds 0.24 ns to the chain's
error at r = 0, and the run prints it (``timing bank``).

Earlier runs missed the target at r = 2 (16.1 ns mean, 23.0 ns peak at +50 ppm) and came close at
-50 ppm (-16.8 ns mean at r = 0) because the testbench programmed the servo with half of the frequency
gains in the table above. It converted the pulse period with ``int'(period_s * 1000.0 + 0.5)``, and
``int'()`` of a real rounds by itself, so 1 ms became 2 ms and both frequency shifts grew by one. The
trace showed the fault directly: between consecutive contexts the tick length moved by 0.0200 ppm per
ns of phase error in acquisition, where 41,943 x 2^-24 per base tick gives 0.040. The servo arithmetic
replayed on the same pulse slots with the documented gains locks at pulse 27 with 0.2 ppm left, while
with half the gains the servo locked at pulse 38 with 1.4 ppm left (seed 40, +50 ppm) and 2.6 ppm
(seed 44). The tracking integrator at half gain removes that error with a time constant of about 40
pulses, so the grid lagged the oscillator by 11 to 20 ns through the measured records. The servo starts at the nominal
tick length, so the frequency error that it carries into lock is a fraction of the offset with the
offset's sign, and so is the time error. The rate played no part: the grid lagged by 11.1 ns at r = 0
and 12.1 ns at r = 2 on average at the centre ticks of the measured records, and the differences in the
tone fit came from the pulses over which each run measured. The grid arithmetic of the specification
needed no change.

The testbench now truncates after adding the half. LOCK_COUNT holds lock back for 16 pulses after the
switch to tracking, so the 64-tap runs at r = 0 take 240 records to measure at least four blocks.

The runs below use the prototype whose phases keep their time error within 5e-7 input periods. Each
figure pair is the mean and the peak over the traced blocks of the run, in ns, with the grid's part,
the chain's part (record less grid) and the record's tone-fit error. The records column counts the
measured records, with the blocks in brackets. Wall times were taken with up to three runs side by
side on a host whose load average lay between 14 and 70, so they vary by a factor of two for the
same cycle count. ``top_timing_m50_r2_l64`` and the r = 4 runs were made in the long-tier pass on the
final design and the r = 2 runs with 256 taps just after it, with about 8 jobs on the 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 22 4 10 6 9 10 10 10 21 10

   * - Run
     - r
     - Bank
     - Offset (ppm)
     - Records (blocks)
     - Grid
     - Chain
     - Record
     - Make target
     - Wall time, cycles
   * - top_timing_p50_r0_l64
     - 0
     - 64 linear
     - +50
     - 64 (8)
     - 2.12, 4.83
     - -0.01, 0.23
     - 2.11, 4.75
     - ``make test-top_timing_p50_r0_l64``
     - 676 s, 27.2 M
   * - top_timing_m50_r0_l64
     - 0
     - 64 linear
     - -50
     - 48 (6)
     - -0.85, 2.70
     - -0.01, 0.09
     - -0.86, 2.65
     - ``make long-top_timing_m50_r0_l64``
     - 605 s, 27.2 M
   * - top_timing_p50_r0_l256
     - 0
     - 256 linear
     - +50
     - 56 (7)
     - 2.43, 6.04
     - -0.04, 0.17
     - 2.39, 5.94
     - ``make long-top_timing_p50_r0_l256``
     - 933 s, 32.1 M
   * - top_timing_m50_r0_l256
     - 0
     - 256 linear
     - -50
     - 56 (7)
     - 5.22, 5.94
     - -0.02, 0.14
     - 5.20, 5.94
     - ``make long-top_timing_m50_r0_l256``
     - 998 s, 32.1 M
   * - top_timing_p50_r0_m64
     - 0
     - 64 minimum
     - +50
     - 56 (7)
     - -3.76, 6.03
     - 0.26, 0.38
     - -3.49, 5.65
     - ``make long-top_timing_p50_r0_m64``
     - 847 s, 27.2 M
   * - top_timing_m50_r0_m64
     - 0
     - 64 minimum
     - -50
     - 64 (8)
     - 10.68, 12.87
     - 0.27, 0.43
     - 10.96, 13.21
     - ``make long-top_timing_m50_r0_m64``
     - 848 s, 27.2 M
   * - top_timing_p50_r1_l64
     - 1
     - 64 linear
     - +50
     - 56 (7)
     - -6.78, 9.51
     - -0.06, 0.44
     - -6.84, 9.61
     - ``make long-top_timing_p50_r1_l64``
     - 1,958 s, 35.6 M
   * - top_timing_m50_r1_l64
     - 1
     - 64 linear
     - -50
     - 64 (8)
     - 0.77, 2.25
     - 0.06, 0.21
     - 0.83, 2.24
     - ``make long-top_timing_m50_r1_l64``
     - 1,471 s, 35.6 M
   * - top_timing_p50_r2_l64
     - 2
     - 64 linear
     - +50
     - 56 (7)
     - -3.64, 10.44
     - -0.03, 0.61
     - -3.67, 10.66
     - ``make long-top_timing_p50_r2_l64``
     - 1,315 s, 50.5 M
   * - top_timing_m50_r2_l64
     - 2
     - 64 linear
     - -50
     - 48 (6)
     - -4.55, 6.59
     - 0.05, 0.90
     - -4.50, 6.36
     - ``make long-top_timing_m50_r2_l64``
     - 1,490 s, 50.5 M
   * - top_timing_p50_r2_l256
     - 2
     - 256 linear
     - +50
     - 40 (5)
     - -3.36, 6.30
     - -0.19, 0.30
     - -3.55, 6.56
     - ``make long-top_timing_p50_r2_l256``
     - 2,691 s, 102.9 M
   * - top_timing_m50_r2_l256
     - 2
     - 256 linear
     - -50
     - 40 (5)
     - -1.92, 3.16
     - -0.00, 0.32
     - -1.92, 3.43
     - ``make long-top_timing_m50_r2_l256``
     - 2,675 s, 102.9 M
   * - top_timing_p50_r3_l64
     - 3
     - 64 linear
     - +50
     - 16 (4)
     - -11.11, 13.77
     - -0.12, 0.58
     - -11.23, 13.66
     - ``make long-top_timing_p50_r3_l64``
     - 3,404 s, 71.3 M
   * - top_timing_m50_r3_l64
     - 3
     - 64 linear
     - -50
     - 16 (4)
     - -3.00, 4.75
     - 0.11, 0.19
     - -2.88, 4.55
     - ``make long-top_timing_m50_r3_l64``
     - 2,116 s, 71.3 M
   * - top_timing_p50_r4_l64
     - 4
     - 64 linear
     - +50
     - 28 (7)
     - -2.40, 4.44
     - 0.15, 0.63
     - -2.25, 4.25
     - ``make long-top_timing_p50_r4_l64``
     - 2,613 s, 168.3 M
   * - top_timing_m50_r4_l64
     - 4
     - 64 linear
     - -50
     - 28 (7)
     - -1.04, 4.95
     - 0.09, 0.83
     - -0.95, 4.25
     - ``make long-top_timing_m50_r4_l64``
     - 2,574 s, 168.3 M

Every run that finished passed the +/-20 ns target. The r = 4 runs now take 80 records, which give seven
blocks at both offsets. They had 64 records before, and the first run of ``top_timing_p50_r4_l64`` with
64 records (5,649 s, 142.1 M cycles) failed its minimum of four blocks: at r = 4 the first locked
context (pulse 50) reaches the records only after the lead of 23 intervals, so 64 records held 14
measured ones, and three blocks were fitted (grid -1.17 and 2.01 ns, chain 0.16 and 0.27 ns, record
-1.01 and 1.82 ns). ``top_timing_p50_r2_l256`` and ``top_timing_m50_r2_l256`` were stopped in the
long-tier pass before any result and run again on the same design afterwards. They used 102.9 M cycles
each and passed with five blocks each. Their budget has since been raised from 104 M to 170 M cycles.

The chain's part carries no delay. Its mean lies within +/-0.19 ns in every run, once the 0.24 ns of the
minimum-phase bank's register rounding is taken off, and its peak is 0.90 ns (r = 2, -50 ppm). An
uncompensated delay would show as a common mean with a pattern: alike at every rate for a fixed delay in
local periods, 16 times larger at r = 4 than at r = 0 for a delay in input periods of a stage, 4 times
larger with 256 taps than with 64 for a bank delay, and of the offset's sign, growing with the lead, for
a grid delay converted at the nominal tick length (0.23 ns at r = 0 with 64 taps, 1.9 ns at r = 3). The
means instead change sign between the two offsets at one rate (-0.06 and +0.06 ns at r = 1, -0.12 and
+0.11 ns at r = 3), stay within the prototype's own bound for the phases a run visits (5e-7 input
periods, 0.03 ns at r = 0, 0.25 ns at r = 3 and 0.5 ns at r = 4, where the means were +0.15 and +0.09
ns), and show no growth with the taps (-0.04 ns with 256 taps at r = 0, -0.19 and -0.00 ns at r = 2).
The per-block spread of the chain's part (0.61 and 0.90 ns at r = 2, 0.63 and 0.83 ns at r = 4) includes
the fit's own weighting: the tone fit weights each record of a block by the square of the cosine of the
tone's phase, while the grid's part is the plain mean of its records, so a grid error that moves by a
few ns within a block (one pulse per record from r = 2 on) leaves a few tenths of a ns in the
difference. At r = 4 it also includes the fit's steps of 0.607 ns, since the record error is rounded to
them and the grid's part is not, so a block's chain error there is known only to within +/-0.30 ns.

The mean errors of 2 to 11 ns come from the grid, which follows the tone fit block by block within the
chain's peak, and they come from the servo's lock, not from a delay. The runs measure the first 20 to
45 locked pulses. At the first locked context the tick length was still 0.41 ppm off at r = 3 and
0.89 ppm at r = 1 (both at +50 ppm), and the grid's position error fell from 9 to 14 ns there to 3 to 4
ns over the next 20 to 40 pulses. The tracking gains of the 1 ms pulses give a loop time constant of
about 20 pulses, so a run holds one or two time constants, and its mean is one sample of the loop's
error, with either sign (-11.1 to +10.7 ns in the runs above, the largest in
``top_timing_m50_r0_m64``). At the field rate (1 s pulses) only the grid is measured, by the servo's own
bench (timebase.rst), which follows it over hours, and the record error there is bounded by the sum
below.

At 1 s pulses the record error is bounded by the grid's peak from the servo bench plus the chain's peak
from the runs above, because the chain's arithmetic does not depend on the pulse period. With the grid
following the servo's drift within each interval and the tracking defaults at w0 = 0.040
(timebase.rst), the servo's worst peak is 18.28 ns through the 24 h drift onset
(``make test-servo_onset``, within its 18.5 ns share), with 16.93 ns in noise
(``make long-servo_noise``) and 15.84 ns with dropouts (``make long-servo_dropouts``). With the
chain's 0.90 ns (``make long-top_timing_m50_r2_l64``) the sum is 19.18 ns, within the +/-20 ns target,
and 0.82 ns are left for the pair. The pair residual moves the combined instant by half of B's residual
delay. At the top level that is 0.02 ns at r = 0 (``make long-top_pair_target_r0``) and 0.34 ns at
r = 4 (half of the 0.685 ns of the record fit of ``make long-top_pair_target_r4``, left by the quick
steps), and 0.20 ns from the 0.39 ns of ``make test-pair_lms_rate4`` in the estimator's bench at the
r = 4 settings of mu_delay 14 (0.43 ns from 0.85 ns at the former mu_delay 12). These bring the sum to
19.20, 19.52 and 19.38 ns with ideal ports, and the port windows of the constraints add 0.25 ns to each
(grid.rst, Timing budget). At the former tracking defaults (w0 = 0.045) the servo's peaks were 19.03,
18.16 and 15.95 ns and the sums 19.95, 20.27 and 20.13 ns, and before the grid followed the drift
18.98, 18.01 and 16.98 ns. The
chain's peak comes from the first block after lock in that run (grid -5.49 ns, record -4.59 ns). Before
the long-tier pass it was 0.61 ns (sums of 19.59 and 20.02 ns). The timing runs do not measure the
pair's share themselves. grid.rst states the split.

The holdover runs measure the records before the hit and once lock has returned after it. Those of
the long-tier pass on the final design (`Long tier on the final design`_) gave:

==========================  ===========================================  ======  =======  ======  ======  ============  ===========
Test                        Stimulus                                     Blocks  Mean     Rms     Peak    Traced grid   Chain
==========================  ===========================================  ======  =======  ======  ======  ============  ===========
top_holdover_late, after    +20 ppm, 15 ns jitter, late return           5       1.94     2.75    4.81    2.01, 4.76    -0.06, 0.12
top_holdover_over, before   +20 ppm, no jitter, converged                2       1.20     1.22    1.42
top_holdover_over, after    stepped return, 262.5 ns hit                 7       -0.64    0.64    0.72
top_holdover_under, after   slewed return                                        -0.58            0.66
==========================  ===========================================  ======  =======  ======  ======  ============  ===========

Figures are in ns. The traced grid is the mean of the traced grid error over the measured records (with
its peak over the blocks), and the chain is the mean and peak of the record less the grid. The holdover
threshold tests run without the trace. The row of ``top_holdover_under`` is from its run after the grid
change (`Grid within the interval`_). Only the mean and peak after the return are recorded for that
run, not its block count, its rms or its figures before the hit.

In ``top_holdover_late`` (``make long-top_holdover_late``, 32.2 M cycles) the time base model saw
exactly one late return behind a window of 64 cycles (156 ns). No STEP interrupt was raised, 38 records
carried SLEWING and none STEP, every interval kept its N records, and all 289 records agreed with the
model through the return, so the design hands the next context the slew decayed to the end of the
stand-in's interval as specified. The records measured once lock returned (LOCK_COUNT of 16) lay
within 4.81 ns, 0.12 ns of it at most from the chain.

``top_bank_shorten`` (C = 2, -30 ppm, 15 ns jitter, ``make long-top_bank_shorten``, 43.0 M cycles)
failed in the long-tier pass on the final design. With the 256-tap bank it measured one block on each
channel (2.72 and 2.19 ns) where two are needed, because too few of its 40 records after settling were
locked (`Failures found and fixed`_). After the change to 64 taps it measured five blocks on each
channel, 2.89 and 2.93 ns mean and 4.01 and 4.20 ns peak. After the change 97 records carried SETTLING
and INVALID, every interval held its N records with contiguous indices, all 394 records agreed with the
model, and the tone recurrence held on every settled record (worst residual 1.1e-5 of the amplitude). An
earlier design measured four blocks on each channel with the 256-tap bank (-11.1 ns mean, 14.8 ns peak).
``top_stop_protect`` saw the prototype protected for 641 polls (about 2.6 M cycles) after the stop, with
every probe of COEF_SELECT and BANK0_DELAY refused, and then a reload and restart.

``top_rate_epoch_two`` placed the first ticks of r = 2 at true input positions 238.999975 and
240.000025, so tick 1 consumes two inputs (by the true instants, the servo's error of a few
nanoseconds aside). All 208 records agreed with the model (``make long-top_rate_epoch_two``, 45.8 M
cycles), N records per interval held across both epochs, and the tone recurrence held on the settled
records.
``top_rate_epoch_none`` placed the first two ticks of r = 2 at 238.000025 and 238.999975, so tick 1
consumes no input, and all 208 records agreed with the model across both epochs (``make
long-top_rate_epoch_none``, 45.6 M cycles).

``top_holdover_under`` raised no STEP interrupt and flagged 31 records SLEWING and none STEP, and
``top_holdover_over`` (``make long-top_holdover_over``, 35.5 M cycles, 321 records) raised STEP and
flagged 44 records STEP and none SLEWING. The model agreed on
every record and flag in both. With the halved gains the records of the first lock had lain 40 to 48 ns
off and those after the step 25 to 29 ns off.

Several channels
^^^^^^^^^^^^^^^^

The runs above have one channel, and B has no skew there. Four runs measure every channel with the pair
loop closed, at r = 0 with the same oscillator: ``top_timing_c4_p50_r0_l64`` and
``top_timing_c4_m50_r0_l64`` (C = 4, 64-tap linear bank) and ``top_timing_c16_p50_r0_l256`` and
``top_timing_c16_m50_r0_l256`` (C = 16, 256-tap linear bank). Channel c carries a tone of 500 x (1 +
0.05 c) Hz at 0.25 of full scale, and B sees the same tone late by the channel's skew and scaled by its
gain (tables below). The quick steps of the pair document (energy_shift 4, metric_shift 3,
converge_count 32, crossfade 16) run until every channel reports convergence. The register defaults,
which are the settings for r = 0, are then written between two pair ticks with the crossfade kept at 16,
and after 32 more pair ticks every channel must average. From the first record that is locked and past
settling, 160 records follow. Each must carry the average on every channel (source 2, neither INVALID
nor the pair's settling bit), and each channel's tone is fitted in blocks of 8 against the true instants
as for one channel. A has no skew, so the true instant of the average is A's, and a residual delay d of
B moves the fitted instant by d / 2. A run fails when a block of any channel lies outside +/-20 ns, when
a channel has fewer than 16 blocks, or when a measured record is not the average. The model checks every
record, and the trim, gain and status readouts are checked against it after the quick steps, after the
32 ticks and at the end. Each channel's figures are printed on a line that starts with ``RESULT``.

All four runs passed with 20 blocks (160 records) on every channel, and every record was equal to the
model's. Every channel converged at pair tick 280, the defaults took effect from tick 282, and the first
locked, settled record belonged to label 1042 to 1044 (pulses 42 to 44). At the end every trim lay
within 0.06 ns of its skew and every gain within 0.00003 % of its target. The runs were made side by
side with two C = 1 runs on the shared host (load 10 to 15). A first pass on the same design, without
the grid trace of the first blocks, had taken 442, 429, 600 and 588 s with the same records and figures. The four runs
were made on the RTL before the IEEE 1588 time input and repeated on the RTL with it (602, 569, 794 and
743 s), with the same ``RESULT`` lines.

==========================================  ==========  ===========  ========  ===============  =======
Make target                                 Wall time   Processor    Cycles    Grid mean, peak  Records
==========================================  ==========  ===========  ========  ===============  =======
``make long-top_timing_c4_p50_r0_l64``      1,200 s     about 395 s  37.2 M    -11.90, 17.15    337
``make long-top_timing_c4_m50_r0_l64``      1,191 s     about 395 s  36.8 M    -1.91, 6.75      333
``make long-top_timing_c16_p50_r0_l256``    1,325 s     about 495 s  42.1 M    1.34, 8.77       337
``make long-top_timing_c16_m50_r0_l256``    1,321 s     about 505 s  41.3 M    2.74, 6.27       329
==========================================  ==========  ===========  ========  ===============  =======

The grid column is the traced grid error as the fit sees it, in ns, common to every channel. The
processor times were sampled every 15 s. The record error of each channel (mean and peak over its 20
blocks, in ns) was:

=======  ========  ======  ========  ==============  ==============  ==============  ==============
Channel  Skew      B gain  Tone, Hz  C4, +50 ppm     C4, -50 ppm     C16, +50 ppm    C16, -50 ppm
=======  ========  ======  ========  ==============  ==============  ==============  ==============
0        +300 ns   1.0050  500       -11.71, 16.91   -1.82, 6.62     1.45, 8.56      2.87, 6.53
1        -300 ns   0.9950  525       -12.00, 17.24   -2.02, 6.74     1.04, 9.02      2.41, 5.48
2        +170 ns   0.9970  550       -11.85, 17.18   -1.83, 6.86     1.52, 9.30      2.90, 6.46
3        -60 ns    1.0020  575       -11.88, 17.25   -1.89, 6.80     1.27, 8.27      2.65, 6.31
4        +240 ns   1.0040  600                                       1.53, 8.52      2.95, 6.76
5        -220 ns   0.9960  625                                       1.42, 9.17      2.79, 6.42
6        +90 ns    1.0010  650                                       1.29, 8.31      2.66, 6.22
7        -150 ns   0.9980  675                                       1.52, 9.66      2.90, 6.28
8        +30 ns    1.0030  700                                       1.35, 8.47      2.67, 6.23
9        -270 ns   0.9955  725                                       1.22, 8.94      2.63, 5.98
10       +210 ns   1.0045  750                                       1.44, 8.64      2.85, 6.55
11       -30 ns    0.9985  775                                       1.30, 8.72      2.65, 6.29
12       +130 ns   1.0025  800                                       1.47, 9.38      2.86, 6.52
13       -110 ns   0.9965  825                                       1.18, 7.69      2.65, 6.29
14       +270 ns   1.0015  850                                       1.43, 8.72      2.84, 6.54
15       -190 ns   0.9975  875                                       1.44, 9.14      2.80, 6.27
=======  ========  ======  ========  ==============  ==============  ==============  ==============

The channels share the grid, so within a run their means lie within 0.55 ns of each other and within
0.33 ns of the grid's part. The largest error, 17.25 ns on channel 3 at +50 ppm with C = 4, is the
grid's. The servo locked at pulse 44 with the tick length still 0.86 ppm off. The grid's position lagged
by 14 to 17 ns over the next 14 pulses and by 8.6 to 15.4 ns over the 20 after them, and it came within
1.3 ns only in the last seven pulses of the run. This is the lock behaviour described above for 1 ms
pulses, and it leaves 2.75 ns of margin in this run. The chain's part of each channel (record less
traced grid, mean and peak in ns) was:

=======  ========  ======  ========  ==============  ==============  ==============  ==============
Channel  Skew      B gain  Tone, Hz  C4, +50 ppm     C4, -50 ppm     C16, +50 ppm    C16, -50 ppm
=======  ========  ======  ========  ==============  ==============  ==============  ==============
0        +300 ns   1.0050  500       0.18, 0.42      0.09, 0.47      0.11, 0.33      0.13, 0.56
1        -300 ns   0.9950  525       -0.10, 0.61     -0.11, 0.51     -0.30, 1.08     -0.33, 1.10
2        +170 ns   0.9970  550       0.04, 0.33      0.08, 0.31      0.19, 1.16      0.16, 1.19
3        -60 ns    1.0020  575       0.02, 0.22      0.02, 0.24      -0.07, 0.71     -0.09, 0.77
4        +240 ns   1.0040  600                                       0.19, 0.49      0.21, 0.63
5        -220 ns   0.9960  625                                       0.09, 0.40      0.05, 0.27
6        +90 ns    1.0010  650                                       -0.04, 0.46     -0.08, 0.47
7        -150 ns   0.9980  675                                       0.18, 0.95      0.16, 1.15
8        +30 ns    1.0030  700                                       0.02, 0.30      -0.07, 0.37
9        -270 ns   0.9955  725                                       -0.11, 0.45     -0.11, 0.42
10       +210 ns   1.0045  750                                       0.11, 0.34      0.11, 0.49
11       -30 ns    0.9985  775                                       -0.04, 0.19     -0.09, 0.48
12       +130 ns   1.0025  800                                       0.14, 0.98      0.12, 1.01
13       -110 ns   0.9965  825                                       -0.15, 1.08     -0.09, 1.07
14       +270 ns   1.0015  850                                       0.09, 0.45      0.10, 0.30
15       -190 ns   0.9975  875                                       0.11, 0.37      0.06, 0.40
=======  ========  ======  ========  ==============  ==============  ==============  ==============

Channel 1 (-300 ns) is the only one whose chain part has a mean beyond 0.21 ns, and it follows B's
residual delay. Its trim readout lay 0.65 ns from the skew after the 32 settling ticks at C = 4 and 1.03
and 1.08 ns at C = 16, and within 0.03 ns at the end. At C = 16 the chain part of channel 1 reached -1.1 ns
in the fifth and sixth blocks and stayed below 0.25 ns from the thirteenth on, at both offsets. The
other peaks above 0.63 ns (channels 2, 3, 7, 12 and 13 at C = 16) all lie in the first five blocks after
lock, where the grid moved by up to 2 ns a millisecond. The tone fit weights the records of a block by
the tone's phase, while the grid's part is their plain mean, so a grid that moves within a block leaves
a difference (as at r = 2 above). With tones other than 500 Hz a block does not hold a whole period, so
the weights are uneven as well. From the sixth block on every channel other than channel 1 lies within
0.63 ns.

Grid within the interval
^^^^^^^^^^^^^^^^^^^^^^^^

Each context carries the tick length at the start of its interval and the drift per tick, and the
token positions follow the quadratic of grid.rst. The model follows it, and ``tb_selftest`` checks the
model's drift per tick on the rounding and limit values of grid.rst and, over 20,000 random contexts
with d within its range, that the grid at the end of the interval lies within one unit of 2^-32
periods of the servo's prediction. The servo bench measures the bow directly: ``servo_bow`` averages
the grid error at 33 points of the interval over every locked interval of a run (timebase.rst).

The runs below were made on the design with the drift per tick. Figures are in ns.

==============================  ======  ====================================================================
Run (make target)               Result  Figures
==============================  ======  ====================================================================
``test-servo_bow``              pass    profile spread 0.001 at +50 ppm and at -50 ppm (1.251 on the grid
                                        before the change), loop peaks 13.33 and 12.65 on the present
                                        design (13.94 and 13.22 at the former tracking defaults)
``test-servo_period``           pass    pulse period 1 s, 0.5 s and 1 s with two drift rescales, no lock
                                        loss, peak 11.57 on the present design (13.25 at the former
                                        tracking defaults)
``test-servo_drift_limit``      pass    d at both limits (149 and 148 contexts), rule values as grid.rst
``long-servo_noise``            pass    loop noise 3.77, peak 16.93, run means within +/-0.39
``long-servo_dropouts``         pass    loop noise 3.78, peak 15.84
``test-servo_onset``            pass    peak 18.28 against 18.5, mean -1.79, sigma 3.73, no lock loss
``long-servo_khz``              pass    loop noise 3.85, peak 15.91, as before (no drift gain at 1 kHz)
``test-servo_return``,          pass    every context bit-exact, longest push 350 cycles
``test-servo_late_return``,
``test-servo_drift_stop``
``test-token_*`` (13 tests)     pass    every token field by field, drift per tick over its whole range
``test-timebase_*`` (9 tests)   pass    every strobe, timestamp and label against the slot model
                                        (timebase.rst)
``long-timebase_servo_*`` (3)   pass    0 errors
``test-top_timing_p50_r0_l64``  pass    record 2.11 mean and 4.75 peak, grid 2.12 and 4.83, chain -0.01
                                        and 0.23, 240 records equal to the model, 27.2 M cycles
``long-top_holdover_late``      pass    one late return, 38 records SLEWING and none STEP, mean 1.94, peak
                                        4.81, 289 records equal to the model
``long-top_holdover_over``      pass    44 records STEP, after the return mean -0.64 and peak 0.72, 321
                                        records equal to the model
``long-top_holdover_under``     pass    31 records SLEWING, after the return mean -0.58 and peak 0.66, 321
                                        records equal to the model
``test-tb_selftest``            pass    drift per tick and the end of the interval as above
==============================  ======  ====================================================================

The top-level runs give the figures they gave before, because the 1 ms gains of the top-level tests
have no drift gain, so a and d stay 0 and the grid is the same. They show that the later context push
of the servo (350 cycles) changes no record. The top-level runs on later RTL are under `Long tier on
the final design`_ and CI time.

The drift runs program drift gains, so d reaches the records. The 1 s defaults act per base tick in
their frequency and drift gains, so at the 16 base ticks of a 1 ms pulse they move the grid 1,000
times less per pulse than at 1 s, and in ``top_drift_short`` the tick length is still 49.97 ppm off
after their eight pulses. The drift runs therefore shorten those shifts by the power of two nearest
to the ratio of base ticks a pulse (10 at 1 ms, 8 at 4 ms), which keeps the loop of the defaults per
pulse. At 1 ms the drift moves a position within its interval by 3.7 ps at most (d at its limit), a
few hundredths of an LSB of the tone, so ``top_drift_short`` shows a fault of the drift path only
through an occasional rounding. Two faults put into copies of the model, the position and the
token's tick length each without the drift, passed ``top_drift_short`` and failed
``top_drift_short_4ms`` (three records one LSB off), where 4 ms pulses raise the effect to 60 ps.
The position fault also failed ``top_timing_drift_p50_r0_l64``, whose 1,408 records gave the model
44 errors, the first at record 1024/2. Figures are in ns.

=========================================  ======  ==========================================================
Run (make target)                          Result  Figures
=========================================  ======  ==========================================================
``test-top_drift_short``                   pass    26 records equal to the model, 5.48 M cycles; 8 contexts
                                                   with d other than 0 behind them, 4 at the upper limit and
                                                   the largest within the limits 2^36.12
``test-top_drift_short_4ms``               pass    26 records equal to the model, 5.48 M cycles; 2 contexts
                                                   behind them, both at the lower limit
``long-top_timing_drift_p50_r0_l64``       pass    first locked context at pulse 337, 1,408 records equal
                                                   to the model, 147.0 M cycles; record 3.76 mean and 5.73
                                                   peak, grid 3.72 and 5.71, chain 0.04 and 0.18 over 8
                                                   blocks; 353 contexts with d other than 0 (206 above and
                                                   147 below 0), 94 at the upper limit and 29 at the lower,
                                                   the largest within the limits 2^38.98
=========================================  ======  ==========================================================

The same run without the group delay (``make long-top_timing_drift_p50_r0_l64`` before the delay
was added, 146.8 M cycles, 2,293 s) gave the same grid and record 3.73 mean and 5.66 peak (chain 0.01
and 0.16), so the delay of almost 8 ticks is converted through the token's tick length to within
0.1 ns at +50 ppm.

Test unit
---------

The tests of the test unit run on the C = 2 build at r = 0 with a 64-tap linear bank, 1 ms pulses and
no frequency offset. Every record is compared with the model, which is fed the injected sequence or, in
``top_test_dac``, the looped bits. Test registers are written well clear of a sample cycle, so the word
from which each write counts is known exactly, and TEST_START is read once its word has passed and
compared with that word. The tests then check what the chain makes of the sequence, with the fits of
the timing meter taken over settled records against their true instants:

=====================  ===============================================================================
Test                   Check
=====================  ===============================================================================
top_test_pulse         Over whole periods of the train, the mean is A / P times the DC gain of the
                       final bank and the fundamental is 2 A / P times the chain's gain at 1 / P of the
                       word rate, with its phase at word k0 (local position 16 k0 - 22.5 periods).
top_test_step          Records 25 or more records away from an edge lie at plus or minus A times the DC
                       gain. The differences of successive records across an edge are symmetric
                       about it in a linear-phase chain, so their centroid must lie midway between
                       the last word of one sign and the first of the other (16 k - 30.5 periods).
top_test_sine          The tone has amplitude A times the chain's gain and its phase at word k0.
top_test_dac           Every bit of ``test_dac_o`` equals the model's d(p), and the tone in the records
                       has amplitude A times the gain of the final bank, with bit p carrying the sine
                       of period p - 1.
top_test_counters      After each burst has left every window (16 records), the snapshot of each stream
                       equals the model's count of H6 outputs with CLIP and of its detections,
                       starting from the last clear. COUNT_STATUS reads 0 at the end.
=====================  ===============================================================================

An injected sequence does not pass the sinc, so the chain's gain for it is the gain of the final bank
divided by the sinc5 /16 response, and for the looped DAC it is the gain of the final bank alone. The
amplitude tolerance is 1.2e-3 of the expected amplitude (the +/-0.01 dB passband target of the fixed
stages, which also covers the resampler's 0.006 mdB) plus 4 LSB of rounding. The DAC adds 64 LSB for
the in-band noise of its second-order loop, about 20 LSB rms at an oversampling ratio of 256, seen
through a fit over 32 records. The time limit is the 20 ns timing target. The mean of the pulse train
and the step plateaus allow 5e-5 of the expected level (the resampler's phase gains) plus 4 and 16 LSB.
The centroid of a step edge is allowed one period. Sampling at the record rate moves it only by the
response of the final bank at multiples of the record rate, which lies in its stopband. A sequence
applied to the neighbouring word moves the fits by 15.6 us and the step edge by 16 periods.

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Test
     - Measured
     - Result
   * - top_test_pulse
     - fundamental 0.9999993 of the expected 23,437.72 LSB, time error 5.35 ns, mean 11,718.719 LSB
       against 11,718.753, TEST on every record of channel 0 and on none of channel 1, then on
       every record of channel 1 after the mask moved
     - pass
   * - top_test_step
     - plateaus within 1.05 LSB of the expected 4,000,000.95 LSB (32 records at +A, 11 at -A), edge
       centroid 0.000 periods from where the words change
     - pass
   * - top_test_sine
     - amplitude 1.0000001 of the expected 5,000,629.65 LSB, time error -0.23 ns
     - pass
   * - top_test_dac
     - amplitude 1.0000095 of the expected 4,194,307.83 LSB, time error -0.01 ns, all 32,148
       looped bits equal to the model's
     - pass
   * - top_test_counters
     - clip 45 and instability 2 on stream 2, clip 42 and instability 2 on stream 1, clip 45 on
       stream 3, zero elsewhere and after each clear
     - pass

Pair loop
---------

The pair tests drive both modulators of a channel with the same signal, B delayed by a skew and scaled
by its own gain (``delay_s`` and ``gain`` of the modulator model). Band-limited noise is 48 tones of
equal amplitude and random phase spread from 0.01 to 0.4 fs, scaled to the rms level in dBFS. A positive
trim evaluates B later, so the trim converges to the skew (300 ns is 0.3072 periods, 5,153,960 in
``trim_o`` units) and G to the inverse of B's gain.

The estimator's settings are written through PAIR_LMS_STEP to PAIR_LMS_COUNT and the combiner's through
PAIR_CROSSFADE to PAIR_DISAGREE_TIME. They take effect from the next pair, so the testbench writes them,
and reads PAIR_READ_DATA, half a pair tick after the model has finished a tick, when the design has
finished the same tick and not begun the next. Every readout (trim, gain and status of each channel)
must equal the model's value after that tick.

==========  =======  ========  ============  ============  ==============  =============
Settings    mu_gain  mu_delay  metric_shift  update_limit  converge_count  disagree_time
==========  =======  ========  ============  ============  ==============  =============
default     6        8         6             8,192         1,024           256
quick       4        7         4             16,384        128             64
==========  =======  ========  ============  ============  ==============  =============

The target tests start with the quick settings, but with metric_shift 5 and converge_count 512, and
after 80 records (40 at r = 1) they write mu_gain 6, mu_delay 8 and update_limit 8,192, the gear shift a
user would make once the trim is near its value. The energy and slope thresholds, energy_shift,
residual_limit and the crossfade length keep their reset values.

The residual is measured twice. From the readouts, the delay residual is the trim in seconds minus the
skew and the gain residual is G times B's gain minus one, both taken at every check. From the records,
while a channel averages, y - a = (g - 1) a / 2 - d a' / 2 for a residual gain g and delay d of B, where
y is the record and a the model's output of A alone through the same final filter. A least-squares fit
over the runs of averaged records, with a' from a 41-tap Blackman-windowed differentiator normalized to a
ramp, gives g and d.

A step of gain or time in the tone tests shows as a departure of the record from A alone. It is
expressed as the time step of the channel's tone that would cause it, ``|y - a| / (2 pi f x amplitude)``,
and must stay below 1 ns through the crossfade and while A alone is the source, and below 2 ns on B
alone after A is lost.

The results below come from the design with the estimator connected at the top level and
PAIR_READ_DATA answering in the next access. After the last design change (a trim read while stopped
returns 0), ``top_pair_short``, ``top_pair_low_energy`` and ``top_smoke`` were run again and pass. Every record of
every pair test matched the model bit for bit, with the trim and the gain moving, through the
crossfade, the fallbacks and the restarts.

The readout residual is the worst over the checks after convergence (a single check in the tone
tests), the record fit is taken over every averaged record after convergence, and the departure is the
largest over the records watched.

=====================  =======  =========  =====================  =====================  ===============
Test                   Channel  Converged  Readout residual       Record fit             Departure
=====================  =======  =========  =====================  =====================  ===============
top_pair_target_r0     0        tick 994   0.038 ns, 0.00003 %    0.006 ns, -0.00001 %
top_pair_target_r1     0        tick 962   0.043 ns, 0.00002 %    -0.031 ns, 0.00000 %
top_pair_target_r4     0        tick 267   0.552 ns, 0.00002 %    0.685 ns, -0.00002 %
top_pair_crossfade     0, 1     tick 480   0.018, 0.013 ns                               0.151, 0.137 ns
top_pair_unstable      0, 1     tick 549   0.045, 0.040 ns                               0.151, 0.275 ns
=====================  =======  =========  =====================  =====================  ===============

The pair target (2 ns and 0.01 %) is met at r = 4 (below) and at r = 0 and r = 1 with a wide margin,
both in the readouts (``make long-top_pair_target_r0`` and ``make long-top_pair_target_r1``, mean delay
residuals of 0.020 and 0.017 ns) and in the records. The r = 1 run is on the design with the start-up
rule (142.8 M cycles). The r = 0 run (79.7 M cycles, 753 records, 1,594 s of wall time and 681 s of
processor time) is on the design with the rounded V, before the grid followed the servo's drift, and on
the design with the start-up rule
it had given 0.023 ns and 0.00002 % in the readouts (mean 0.003 ns) and 0.001 ns on the records. The hold of 64 pair ticks takes most of the quick phase at r = 1, so the
trim stood at 60 ns when the default steps were written and the default steps did most of the work. At
r = 0 the quick steps had taken the trim past the skew to 358 ns by pair tick 161. Before the rule the two
runs converged at pair ticks 1,026 and 1,010 with readout residuals of 0.046 and 0.039 ns. The departure
from A alone through the crossfade is one LSB of the -12 dBFS tone (0.15 ns at 500 Hz), which is the
rounding of the average and of the final filter, so the crossfade makes no step (``make
long-top_pair_crossfade``, 31.4 M cycles, 280 records). In ``top_pair_disagree`` (``make
long-top_pair_disagree``, 41.6 M cycles, 381 records) both channels converged at pair tick 480, the
fallback came with PAIR_FALLBACK, channel 0 stayed on A alone with its gain held away from convergence
(G 1.114 against the gain limit of 1.25), and channel 1 stayed averaged (trim residual -0.008 ns).

In ``top_pair_unstable`` (``make long-top_pair_unstable``, 53.4 M cycles, 495 records) the trim of
channel 0 held at 32.2 ns while B's pairs were flagged (from pair tick 84), and the channel restarted on
A alone at tick 133 and converged again with the other channel at tick 549. Its readout residual is the
worst of the three checks after convergence (ticks 709, 959 and 991). Once A of channel 1 was lost
after convergence (tick 709), B alone carried the channel with a departure of 0.275 ns, two LSB of the
tone, against the 2 ns allowed on B alone, and when A returned (tick 959) the channel went back to A
alone without a departure. Channel 0 stayed at the one-LSB floor (0.151 ns) throughout, so neither
fallback makes a step beyond two LSB. The tone recurrence held on every record outside the stuck words
(worst residual 1.2e-6 of the amplitude).

In ``top_pair_fallback_b`` (``make long-top_pair_fallback_b``, 47.0 M cycles) both channels
converged at pair tick 384, A of channel 0 was detected four times and its figure reached 15, and the
channel restarted at tick 425 and converged again at tick 713. The offset on A brought PAIR_FALLBACK
at pair tick 756 with the figures at 3 for A and 0 for B, and channel 0 stayed on B alone without the
settling bit while channel 1 kept averaging (trim residual -0.046 ns). All 433 records matched the
model, and the tone recurrence held on channel 1 (worst residual 1.2e-6 of the amplitude). The
estimator of channel 0 keeps updating on the offset A after the fallback, because only a flagged pair
holds it: its trim moved to 360.3 ns and G by -0.076 %, and its status shows no convergence. The
combiner stays on B alone, since R keeps the channel from converging while A disagrees. An earlier run
with the model from before the start-up rule (46.1 M cycles) fell back at pair tick 737 with the
figures at 5 and 0.

``top_pair_c4`` (``make long-top_pair_c4``, C = 4, 40.4 M cycles) ran every channel with its own skew
and gain on band-limited noise with the quick settings throughout. Every channel converged by pair
tick 481, and all 368 records matched the model.

=======  ========  ========  ==================================  ==========================
Channel  Skew      B gain    Readout residual, worst and mean    Record fit
=======  ========  ========  ==================================  ==========================
0        +300 ns   1.005     0.031 ns, -0.004 ns, 0.00004 %      0.032 ns, 0.00000 %
1        -300 ns   0.995     0.047 ns, -0.010 ns, 0.00007 %      0.010 ns, 0.00001 %
2        +170 ns   0.997     0.140 ns, 0.031 ns, 0.00009 %       -0.005 ns, -0.00001 %
3        -60 ns    1.002     0.049 ns, 0.001 ns, 0.00010 %       -0.003 ns, -0.00000 %
=======  ========  ========  ==================================  ==========================

The readout residual is the worst over 16 checks 16 pair ticks apart after convergence.

The wall times of the pair runs in the test table were taken at a machine load of 15 to 70, where each
simulation had a quarter to half of a core. The processor times are what an idle host needs, about
67,000 cycles per second at C = 1 and C = 2 and 65,000 at C = 4.

``top_pair_target_r4`` follows the bring-up that the pair document gives for slow rates, with the r = 4
settings mu_gain 6, mu_delay 14, energy_shift 6, metric_shift 8, update_limit 128 and converge_count
16,384 after the quick steps. On the design with the rounded V, before the grid followed the servo's
drift, it passed (``make
long-top_pair_target_r4``, 364.1 M cycles, 3,964 s of wall time and 3,031 s of processor time on the
shared host). Its readouts, checks and record fit below are the same as in the run on the final design
with update_limit 384 and converge_count 32,768 (5,723 s of wall time), because both counts keep the
converged bit clear after the change of settings, and the trim does not depend on V. The trim readouts printed every 17 pair ticks while it converged with the quick steps show the trim at
63.0 ns at pair tick 34, 273.8 ns at tick 85, a peak of 311.3 ns at tick 136, 301.7 ns at tick 204 and
299.9 ns at tick 238, with G within 0.0003 % from tick 102, and every readout equal to the model's.
The channel converged at pair tick 267, the r = 4 settings took effect from tick 269, and at tick 302,
after 32 ticks of settling, the trim read 299.45 ns (-0.55 ns of residual) with G exact to 0.00001 %
and the channel still averaging. Over the 16 checks 8 pair ticks apart the worst delay residual was
0.552 ns (mean -0.546 ns) and the worst gain residual 0.00002 %, and the fit on the averaged records
gave 0.685 ns and -0.00002 %, within the 2 ns and 0.01 % target. All 215 records matched the model.
A first run with mu_delay 12, update_limit 512 and converge_count 2,048 after the quick steps was
stopped at pair tick 302 (-0.77 ns of residual), before its checks. The quick phase is longer than the
190 ticks that the budget assumed, because the quick steps overshoot (311.3 ns for 300 ns).

An earlier form of ``top_pair_rate4_short`` (energy_shift 6, a budget of 20 M cycles) ran out of its
budget after three readout checks (pair ticks 3, 6 and 9, all equal to the model), because the first
pair tick at r = 4 comes about 12 M cycles into the run. With energy_shift 6 the start-up hold would
also keep the trim still for 64 pair ticks (52 M cycles), hence energy_shift 2 and 26 M cycles.

``top_pair_start`` (``make test-top_pair_start``) reads the trim after each of the first 240 pair
ticks. On the present design every readout equals the model's, the trim holds at zero until the age
reaches 64 and peaks at 300.9 ns for the 300 ns skew (301.0 ns on the design with the start-up rule),
against the bound of 330 ns, and the residual is -0.1 ns at the last check. Against the design before the rule the same test saw the trim
move from pair tick 9 and peak at 737.5 ns at tick 41.

The same test reads PAIR_READ back with no idle cycle after each write, the earliest an APB read can
sample it, for every channel and select. Bit 31 is high only in the cycle between the write's access
cycle and the answer, which comes before the first access cycle of any read, so every read must return
it clear and no test sees it set. Select 3 must answer zero, and a write with byte lane 0 or lane 1
alone must take channel and select from ``pwdata`` while the fields keep the byte left unstrobed.

In ``top_pair_short`` (``make long-top_pair_short``) the trim readouts rise to 148, 271, 293 and 299.5 ns
at pair ticks 113 to 209 with the quick steps, a residual of -0.5 ns at the last check, with every
readout equal to the model's. Before the start-up rule the same run reached 734 ns at pair tick 49. In
``top_pair_low_energy`` (``make long-top_pair_low_energy``) the readouts held trim 0, gain one and
status 0 for 65 pair ticks at -80 dBFS, and 32 ticks after the rise to -20 dBFS the trim stood at 113
ns. ``top_pair_rate4_short`` (``make long-top_pair_rate4_short``) runs the loop at r = 4 for four
readout checks, all equal to the model's, and the trim starts to move (61 ns at pair tick 12).



Capture phase
-------------

Each modulator group counts its capture cycle from its own clock edge, so bit n of B is the bit that
B's edge n launched for every capture cycle and phase offset, and the resampler evaluates B
``phase_offset`` / 400 periods earlier to take B's clock offset out (``grid.rst``). Records made from A
alone and from B alone must therefore show the same tone at the same instant. The ``top_capture_*``
tests check this at the records, one configuration each, on the C = 2, M = 2 build at r = 0 with a
64-tap linear bank, 1 ms pulses and an oscillator without offset, drift or jitter.

Both modulators of a channel sample the same tone at -12 dBFS (500 Hz on channel 0 and 550 Hz on
channel 1), B without skew and with unit gain. The pair registers keep their reset values, so no channel
converges within the run (PAIR_LMS_COUNT is 1,024 pair ticks) and both stay on A alone with the
settling bit. After the first record without SETTLING the timing meter fits one block of 8 records
on each channel, and each of these records must equal the model's output of A alone. A of channel 1 is
then held at one, with BLANKING at 2,000 words and AUTO_RESET clear, so that the run limit flags it
within a few words and keeps it flagged for 31 ms. INSTABILITY_LAST must name stream 2, and the
combiner switches channel 1 to B alone. A record still holds A samples in its final filter window
while its instant lies less than 63 ticks (3.94 ms at r = 0) after the first stuck bit, so records up to
4.2 ms after it are skipped. The next block of 8 records is then fitted, with channel 1 on B alone
(SOURCE 1) and channel 0 still on A alone.

At zero offset and without jitter every pulse comes exactly 409,600 cycles after the previous one and
at the same point of a clock cycle, so the servo sees no error and the grid stands still from the first
pulse. The fits therefore use records before lock, which would come only after SETTLE_COUNT and
LOCK_COUNT pulses (16 each). Channel 0, which stays on A alone, shows that the grid did not move
between the two blocks.

A run passes when:

* the fit of channel 1 on B alone lies within 0.5 ns of its fit on A alone;
* the fit of channel 0 moves by at most 0.5 ns between the two blocks;
* every block lies within the 20 ns timing target;
* the trim readout of each channel (PAIR_READ select 0) equals the model's and lies within 2 ns of zero
  after the first settled record, after the fit on A and after the fit on B;
* every record equals the model and meets the invariants, with the tone recurrence of channel 1 left
  unchecked from the stuck bits to the fit on B.

A B bit taken from the wrong edge places B a whole modulator period (976.6 ns) off, which the
comparison shows directly, and the trim then moves toward it once the estimator's start-up hold of 64
pair ticks has passed. What remains of a correct design comes from the resampler. B is interpolated
up to 8 of the 512 prototype phases away from A (399 steps of 2.44 ns against an input period of 64
modulator periods at r = 0). The runs below used the earlier prototype, rounded to nearest, which gives
each phase a time error of up to 0.22 ns at r = 0. The present prototype gives up to 0.015 ns.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 9 9 9 10 9 10

   * - Test (``make long-NAME``)
     - Phase offset
     - Capture A, B
     - A alone
     - B alone
     - B - A
     - Channel 0 moved
     - Largest trim
     - Wall time (processor)
   * - ``top_capture_p0_a0_b399``
     - 0
     - 0, 399
     - 0.269
     - 0.276
     - 0.008
     - 0.053
     - 0.016
     - 839 s (173 s)
   * - ``top_capture_p0_a399_b0``
     - 0
     - 399, 0
     - 0.269
     - 0.276
     - 0.008
     - 0.053
     - 0.016
     - 895 s (187 s)
   * - ``top_capture_p0_a200_b200``
     - 0
     - 200, 200
     - 0.269
     - 0.276
     - 0.008
     - 0.053
     - 0.016
     - 844 s (177 s)
   * - ``top_capture_p1_a0_b399``
     - 1
     - 0, 399
     - 0.269
     - 0.311
     - 0.042
     - 0.053
     - 0.022
     - 856 s (185 s)
   * - ``top_capture_p1_a399_b0``
     - 1
     - 399, 0
     - 0.269
     - 0.311
     - 0.042
     - 0.053
     - 0.022
     - 830 s (186 s)
   * - ``top_capture_p1_a200_b200``
     - 1
     - 200, 200
     - 0.269
     - 0.311
     - 0.042
     - 0.053
     - 0.022
     - 834 s (195 s)
   * - ``top_capture_p200_a0_b399``
     - 200
     - 0, 399
     - 0.269
     - 0.342
     - 0.073
     - 0.053
     - 0.067
     - 815 s (195 s)
   * - ``top_capture_p200_a399_b0``
     - 200
     - 399, 0
     - 0.269
     - 0.342
     - 0.073
     - 0.053
     - 0.067
     - 815 s (201 s)
   * - ``top_capture_p200_a200_b200``
     - 200
     - 200, 200
     - 0.269
     - 0.342
     - 0.073
     - 0.053
     - 0.067
     - 825 s (201 s)
   * - ``top_capture_p399_a0_b399``
     - 399
     - 0, 399
     - 0.269
     - 0.272
     - 0.003
     - 0.053
     - 0.026
     - 599 s (195 s)
   * - ``top_capture_p399_a399_b0``
     - 399
     - 399, 0
     - 0.269
     - 0.272
     - 0.003
     - 0.053
     - 0.026
     - 598 s (199 s)
   * - ``top_capture_p399_a200_b200``
     - 399
     - 200, 200
     - 0.269
     - 0.272
     - 0.003
     - 0.053
     - 0.026
     - 560 s (195 s)

Fits are the time errors of channel 1's block against the true instants of the records, in ns. The
largest trim is the largest readout of either channel at the three readings. At each phase offset the
three pairs of capture cycles gave the same fits to the last digit, as they must when every capture
cycle returns the bit of its own group's edge, because the records are then the same. B lies within
0.073 ns of A at every offset and the trim within 0.067 ns of zero, against limits of 0.5 and 2 ns.
The fit on A (0.269 ns) and the 0.053 ns by which channel 0 moves between its two blocks are the same
in every run, since A's records do not depend on B's offset. Every record of every run matched the
model, and the tone recurrence held with a worst residual of 1.1e-6 of the amplitude.

To show that the comparison catches a misplaced B, ``top_capture_p399_a399_b0`` was run once by hand
with ``+skew_ns=976.5625``, which delays B's modulator by one period as a bit from the wrong edge would.
Every record still matched the model, but the trim readouts stood at 100.5 and 118.9 ns at the first
settled record and 215.8 and 262.6 ns after the fit on A, and the fit on B alone lay 711.0 ns from the
fit on A (the period less the 265.6 ns of trim that B carried once A was stuck). The run failed with
eight errors. It is not a make target, and its command line and log are not kept in the repository.

Every run used 12.72 M cycles for 98 records, of which 39 were settling and 16 were fitted, with the
first settled record at 6.71 M cycles and the first record on B alone at 11.83 M cycles. A run took
173 to 201 s of processor time, which is above the 120 s that a run may take in the fast tier even on
an idle host, so all twelve are in the long tier. ``top_min256_c2`` keeps the records of phase offset
399 with capture cycles 399 and 0 bit-exact in the fast tier. The wall times in the table were taken
three runs at a time at a load of 25 to 60.

Long tier on the final design
-----------------------------

The long tier was run on the final design in two parts, both with the same RTL. The 37 runs of the
first table were started together in one ``make -k -j5`` over their ``test-NAME`` targets,
which is the first step of ``make test-long`` with ``JOBS=5``. The host was shared with other work
(about 8 jobs on its 8 cores), so the wall times are those of a loaded host, and the processor time of
each run is given beside it. Figures are those the run prints. Where a test has a section of its own
the figures are given there in full. Of the 37 runs, 31 passed and 4 failed, and 2 were stopped before
a result. Three of the failures stop at the cycle watchdog of a budget that is short for the test, and
``top_bank_shorten`` measures too few locked records with its first bank (`Failures found and fixed`_).

========================  ======  ================  ==========  ========  ================================================
Run                       Result  Wall time         Processor   Cycles    Figures
========================  ======  ================  ==========  ========  ================================================
top_timing_m50_r2_l64     pass    1,490 s           793 s       50.5 M    6 blocks; grid -4.55 and 6.59 ns, chain 0.05 and
                                                                          0.90 ns, record -4.50 and 6.36 ns
top_timing_p50_r2_l256    none    stopped, 11 min                         stopped before any result; run again afterwards:
                                                                          pass, 5 blocks, record -3.55 and 6.56 ns
top_timing_m50_r2_l256    none    stopped, 8 min                          stopped before any result; run again afterwards:
                                                                          pass, 5 blocks, record -1.92 and 3.43 ns
top_timing_p50_r4_l64     pass    2,613 s           2,548 s     168.3 M   7 blocks; grid -2.40 and 4.44 ns, chain 0.15 and
                                                                          0.63 ns, record -2.25 and 4.25 ns (mean and
                                                                          peak)
top_timing_m50_r4_l64     pass    2,574 s           2,515 s     168.3 M   7 blocks; grid -1.04 and 4.95 ns, chain 0.09 and
                                                                          0.83 ns, record -0.95 and 4.25 ns
top_holdover_late         pass    873 s             490 s       32.2 M    one late return, 38 SLEWING and no STEP records;
                                                                          5 blocks after the return, record 1.94 and 4.81
                                                                          ns, chain -0.06 and 0.12 ns
top_holdover_over         pass    989 s             532 s       35.5 M    STEP on 44 records; 2 blocks before (1.20, 1.42
                                                                          ns) and 7 after (-0.64, 0.72 ns), mean and peak
top_bank_shorten          fail    1,386 s           699 s       43.0 M    1 block per channel with 256 taps (2.72, 2.19
                                                                          ns) where 2 are needed; 5 per channel after the
                                                                          change (peaks 4.01, 4.20 ns); see Failures
                                                                          found and fixed
top_rate_epoch_two        pass    1,579 s           782 s       45.8 M    ticks 0 and 1 of r = 2 at input positions
                                                                          238.999975 and 240.000025, 208 records
top_rate_epoch_none       pass    1,561 s           774 s       45.6 M    ticks 0 and 1 of r = 2 at input positions
                                                                          238.000025 and 238.999975, 208 records
top_alias_r4              fail    2,165 s                       140.0 M   cycle watchdog at the 140 M budget, before the
                                                                          fit of the 28 settled records (about 147 M
                                                                          needed, see Failures found and fixed)
top_pair_crossfade        pass    807 s             454 s       31.4 M    converged at pair tick 480, readout residual
                                                                          0.018 and 0.013 ns, departure 0.151 and 0.137 ns
top_pair_unstable         pass    896 s             748 s       53.4 M    converged at pair tick 549, readout residual
                                                                          within 0.045 ns, departure 0.151 and 0.275 ns
top_pair_disagree         pass    1,012 s           606 s       41.6 M    converged at pair tick 480, fallback with
                                                                          PAIR_FALLBACK, G of channel 0 at 1.114, channel
                                                                          1 averaged
top_pair_rate4_short      pass    361 s             355 s       21.7 M    trim 61.0 ns at pair tick 12, 4 readouts as the
                                                                          model
top_rate3                 pass    443 s             438 s       25.4 M    8 records
top_rate3_settled         fail    2,873 s                       180.0 M   cycle watchdog at the 180 M budget, before the
                                                                          150 records (about 181 M needed, see Failures
                                                                          found and fixed)
top_rate4_settled         fail    1,728 s                       112.0 M   cycle watchdog at the 112 M budget, before the
                                                                          60 records (about 136 M needed, see Failures
                                                                          found and fixed)
top_c4                    pass    864 s             427 s       24.9 M    170 records, 135 settling, 132 tone checks
                                                                          (worst residual 1.6e-6)
top_c5                    pass    189 s             93 s        5.7 M     30 records at 50 % ready
top_c16                   pass    544 s             425 s       24.9 M    170 records, 135 settling, 528 tone checks
                                                                          (worst residual 1.6e-6)
top_c128                  pass    92 s              91 s        3.1 M     20 records
top_m1_c3                 pass    114 s             56 s        4.1 M     30 records
top_reconfigure           pass    1,119 s           556 s       31.4 M    191 records over 5 epochs
top_crc                   pass    153 s             150 s       8.4 M     57 records, refusals, reload and switch as
                                                                          specified
top_unstable              pass    201 s             199 s       12.0 M    92 records, 2 detections
top_reset                 pass    109 s             106 s       5.7 M     20 records over 2 epochs, reset in a record
top_timepulse             pass    230 s             228 s       13.4 M    105 records, 64 tone checks (worst residual
                                                                          1.1e-6)
top_stop_protect          pass    206 s             205 s       12.0 M    prototype protected for 641 polls
top_test_step             pass    264 s             261 s       16.1 M    plateaus within 1.05 LSB, edge centroid 0.000
                                                                          periods
top_test_counters         pass    153 s             152 s       10.4 M    clip 45, 42, 45 and instability 2, 2 as the
                                                                          model
servo_noise               pass    240 s             238 s       62.3 M    loop noise 4.03 ns rms, peak 18.01 ns
servo_dropouts            pass    216 s             215 s       62.3 M    loop noise 4.04 ns rms, peak 16.98 ns, 72
                                                                          holdovers, 72 returns, none late
servo_khz                 pass    96 s              95 s        27.9 M    lock after 56.9 pulses on average, 65 at most,
                                                                          loop noise 3.85 ns rms, peak 15.91 ns
timebase_servo_return     pass    191 s             120 s       64.7 M    0 errors
timebase_servo_missed     pass    86 s              48 s        24.2 M    0 errors
local_cfg_random          pass    14 s              7 s         11.9 M    20 switches, 14 while running, 8 waits for a
                                                                          done strobe
========================  ======  ================  ==========  ========  ================================================

``top_timing_p50_r2_l256`` and ``top_timing_m50_r2_l256`` were stopped after about 11 and 8 minutes,
before any result. Run again afterwards on the same design, they passed in 2,691 and 2,675 s (102.9 M
cycles each, `Timing target`_). The processor time of a run that ended at the cycle watchdog is not
printed.

Four test definitions were then corrected and the tests run again on the same design. ``top_rate3_settled``
and ``top_rate4_settled`` got budgets of 260 M and 220 M cycles and passed in 3,760 and 3,144 s (181.0 M
and 135.6 M cycles). ``top_bank_shorten`` got 80 records a phase and passed in 767 s. ``top_alias_r4``
got 64 fitted records and a budget of 240 M cycles. It passed in 3,011 s (207.7 M cycles). The
bands of channel 1 lay 139.8 to 142.9 dB below the tone with the fit's floor at 144.0 dB, and those of
channel 0 left no residual in the records.

The runs below were made earlier on the same RTL, each with ``make long-NAME`` unless stated, on the
same shared host, so their wall times vary by up to a factor of three for the same cycle count. Runs
marked "coverage" were made inside a ``make coverage`` of an earlier fast tier, with the testbench
before the timing, precision and pair additions, which do not change those tests.

=========================================  ======  ==============  =========================================
Run                                        Result  Wall time       Note
=========================================  ======  ==============  =========================================
top_timing_* (11 runs)                     pass    605-3,404 s     `Timing target`_
top_timing_p50_r4_l64, 64 records          fail    5,649 s         three blocks where four are needed; the
                                                                   test now runs 80 records (above)
top_capture_* (12 runs)                    pass    560-895 s       `Capture phase`_
top_precision_* (4 runs)                   pass    1,594-5,931 s   `Double-precision reference`_
top_pair_c4                                pass    2,311 s
top_pair_fallback_b                        pass    2,464 s
top_pair_target_r0                         pass    2,773 s
top_pair_target_r1                         pass    4,226 s
top_test_sine                              pass    758 s
top_ppm_plus                               pass    1,592 s
top_power7                                 pass    2,587 s
top_power11                                pass    2,193 s
top_holdover_under                         pass    536 s           earlier run, repeated since
top_pair_short                             pass    669 s           run before the move to the long tier,
                                                                   now ``make long-top_pair_short``
top_pair_target_r4                         pass    5,723 s         with mu_delay 14, update_limit 384 and
                                                                   converge_count 32,768 at r = 4, on two
                                                                   cores; an earlier run with the former
                                                                   settings was stopped before its checks
top_rate2, top_lin256_c2, top_test_dac     pass    345, 270,       coverage, two cores
                                                   310 s
top_alias_r0, top_rate4, top_ppm_minus,    pass    288, 458,       coverage, two cores
top_pair_low_energy                                226, 167 s
timebase_servo_glitch                      pass    200 s           coverage, two cores
pair_lms_s256                              pass    13 s (run)      run before the move to the long tier,
                                                                   now ``make long-pair_lms_s256``
=========================================  ======  ==============  =========================================

The final filter's input buffer then gained its write register (``final_fir.rst``), which changes no
sample and no record but the cycles in which the buffer's RAMs are used. The fast tier ran on the
design with that register in ``.ci/run`` (CI time), and 13 runs of the long tier were repeated on it
in one ``make -k -j4`` over their ``long-NAME`` targets, on four cores beside layouts. All passed,
every record was equal to the model's, and every figure named below came out as in the tables above:

=======================  ======  =========  ==========================================================
Run                      Result  Run time   Figures on that design
=======================  ======  =========  ==========================================================
top_timing_m50_r2_l64    pass    421 s      mean -4.50 ns, peak 6.36 ns, chain 0.05 ns mean and 0.90 ns
                                            peak, 48 records in 6 blocks
top_holdover_late        pass    277 s      mean 1.94 ns, peak 4.81 ns, chain -0.06 and 0.12 ns
top_test_sine            pass    109 s      ratio 1.0000001, time error -0.23 ns, 107 records
top_test_step            pass    133 s      132 records as the model
top_timepulse            pass    118 s      105 records as the model
top_unstable             pass    116 s      92 records as the model
top_stop_protect         pass    108 s      33 records as the model
top_test_counters        pass    94 s       76 records as the model
top_crc                  pass    68 s       57 records as the model
top_c128                 pass    60 s       20 records as the model
top_c5                   pass    54 s       30 records as the model
top_reset                pass    46 s       20 records as the model
top_m1_c3                pass    26 s       30 records as the model
=======================  ======  =========  ==========================================================

The run time is the one each test prints, without its build. The other long-tier runs were not
repeated on that design.

The grid then came to follow the servo's drift within each interval, the pair's step mean came to be
rounded, the resampler registered its start period, the register unit registered the inputs of its
transition, and the servo's tracking defaults and bias limit changed (timebase.rst). Every
``top_timing_*`` run, the 15 of the long tier and ``top_timing_p50_r0_l64``, was run again after the
first four changes, in one ``make -k -j16`` on six cores beside layouts and other runs, and all 16
passed with every record equal to the model's and the same figures as in `Timing target`_ (block counts,
record, grid and chain means and peaks). The top-level tests use the 1 kHz gains, which have no drift
gain, so every context's drift per tick is 0 there. Six of them were run once more on the design
with the new servo defaults (which the testbench writes), and again gave the same figures
within 0.01 ns:

=========================  ======  =========  ======================================================
Run                        Result  Run time   Figures on that design (record, chain)
=========================  ======  =========  ======================================================
top_timing_m50_r2_l64      pass    1,464 s    -4.50 and 6.36 ns, chain 0.05 and 0.90 ns, 6 blocks
top_timing_p50_r2_l64      pass    1,489 s    -3.67 and 10.66 ns, chain -0.03 and 0.61 ns, 7 blocks
top_timing_p50_r3_l64      pass    1,730 s    -11.23 and 13.66 ns, chain -0.12 and 0.58 ns, 4 blocks
top_timing_p50_r1_l64      pass    1,221 s    -6.84 and 9.61 ns, chain -0.06 and 0.44 ns, 7 blocks
top_timing_m50_r0_l256     pass    1,150 s    5.20 and 5.94 ns, chain -0.01 and 0.14 ns, 7 blocks
top_timing_m50_r0_m64      pass    998 s      10.95 and 13.21 ns, chain 0.27 and 0.43 ns, 8 blocks
=========================  ======  =========  ======================================================

``top_timing_p50_r0_l64`` runs in the fast tier on every ``make ci``. The r = 4 runs took 6,166 and
6,183 s of wall time on the loaded host. ``long-servo_khz`` also passed on that design with
the figures of timebase.rst (3.85 ns rms, 15.91 ns peak), as did ``long-servo_noise``,
``long-servo_dropouts`` and the three ``long-timebase_servo_*`` runs (timebase.rst). Of the rest of the
long tier, ``top_holdover_late``, ``top_holdover_over`` and ``top_holdover_under`` passed with the same
figures after the grid change, before the servo defaults changed, and the pair target runs at r = 0 and
r = 4 passed with the rounded step mean, before the grid change (Pair loop). The other long-tier runs
have not been repeated since the first four changes.

Twenty-five more runs of the long tier were then made on the RTL before the IEEE 1588 time input, one
at a time with ``make long-NAME`` at nice 10, on six cores shared with layouts, a full-size synthesis
and other simulations, so their wall times say little and the processor time that each run printed is
given. All passed, and every record was equal to the model's:

======================  ======  =========  ========  ============================================================
Run                     Result  Processor  Cycles    Figures on that RTL
======================  ======  =========  ========  ============================================================
top_c16                 pass    328 s      24.9 M    170 records, 35 settled, 528 tone checks (worst residual
                                                     1.6e-6)
top_c4                  pass    294 s      24.9 M    170 records, 35 settled, 132 tone checks (worst residual
                                                     1.6e-6)
top_rate3               pass    281 s      25.4 M    8 records
top_pair_rate4_short    pass    236 s      21.7 M    6 records, trim 61.0 ns at pair tick 12, 4 readouts as the
                                                     model
top_test_step           pass    190 s      16.1 M    132 records
top_test_sine           pass    172 s      13.6 M    107 records, ratio 1.0000001, time error -0.23 ns
top_rate4               pass    212 s      19.7 M    5 records
top_rate2               pass    170 s      14.4 M    12 records
top_timepulse           pass    153 s      13.4 M    105 records
top_stop_protect        pass    147 s      12.0 M    33 records
top_test_dac            pass    147 s      13.2 M    103 records, 28,052 looped bits, none differ
top_alias_r0            pass    145 s      11.6 M    88 records, 48 fitted; rejection 139.6, 142.7, 142.1 and
                                                     137.1 dB for the sinc, droop, H1 and H6 bands, with the
                                                     floor of the records at 143.2 to 143.6 dB
top_pair_short          pass    131 s      13.3 M    104 records, trim residual -300 ns at the first check and
                                                     -0.49 ns at the last
top_unstable            pass    129 s      12.0 M    92 records
top_lin256_c2           pass    120 s      11.6 M    40 records
top_test_counters       pass    103 s      10.4 M    76 records
top_pair_low_energy     pass    94 s       7.6 M     48 records
top_ppm_minus           pass    92 s       8.8 M     60 records
top_crc                 pass    99 s       8.4 M     57 records
top_c128                pass    85 s       3.1 M     20 records
top_c5                  pass    73 s       5.7 M     30 records
top_reset               pass    68 s       5.7 M     20 records
top_m1_c3               pass    33 s       4.1 M     30 records
pair_lms_s256           pass    8 s                  128 channels converged, worst 0.49 ns and 0.0005 %
local_cfg_random        pass    5 s        11.9 M    20 switches, 14 while running, 8 waits for a done strobe
======================  ======  =========  ========  ============================================================

The new ``top_timing_drift_p50_r0_l64`` also ran on that RTL (Grid within the interval).

The other 46 runs of the long tier were then made on the same RTL, started together with ``make -k
-j5`` over their ``test-NAME`` targets (the later ones with ``-j6``) and then the ``ref-`` steps of the
four precision runs, at nice 5 on the 8-core host beside unit layouts and other simulations, so the
processor time that each run printed is given. All 46 passed, every record was equal to the model's,
and the four ``ref-`` steps passed. With the runs above, every run that the long tier then held passed
on the RTL before the IEEE 1588 time input. The testbench since gained the protocol checkers at the top
level and the checks of RECORD_COUNT, the ready hold, the per-channel group delays and PAIR_READ in
fast-tier tests, none of which is in these runs.

==========================  ======  =========  ========  ============================================================
Run                         Result  Processor  Cycles    Figures on that RTL
==========================  ======  =========  ========  ============================================================
top_pair_target_r4          pass    3,917 s    364.1 M   trim 63.0, 273.8, 311.3 (peak) and 299.9 ns at pair ticks
                                                         34, 85, 136 and 238, converged at tick 267, r = 4 settings
                                                         from tick 269, trim residual -0.55 ns at tick 302, worst
                                                         readout residual 0.552 ns (mean -0.546 ns) and 0.00002 %
                                                         over 16 checks, record fit 0.685 ns and -0.00002 %, 215
                                                         records equal to the model
top_timing_p50_r4_l64       pass    1,972 s    168.3 M   7 blocks of 4 records, record -2.25 and 4.25 ns, grid -2.40
                                                         and 4.44 ns, chain 0.15 and 0.63 ns, 80 records equal to the
                                                         model
top_timing_m50_r4_l64       pass    1,966 s    168.3 M   7 blocks of 4 records, record -0.95 and 4.25 ns, grid -1.04
                                                         and 4.95 ns, chain 0.09 and 0.83 ns, 80 records equal to the
                                                         model
top_alias_r4                pass    2,215 s    207.7 M   64 records fitted, droop, H2, H4 and H6 bands of channel 1
                                                         at 140.1, 142.9, 139.8 and 142.9 dB below the tone (floor
                                                         144.0 dB), no residual on channel 0, 104 records equal to
                                                         the model
top_rate3_settled           pass    2,145 s    181.0 M   150 records equal to the model, 15 settled, 13 tone checks
                                                         (worst residual 4.9e-7)
top_pair_target_r1          pass    1,463 s    142.8 M   trim 60.0 ns after the quick steps, converged at pair tick
                                                         962, worst readout residual 0.046 ns and 0.00003 % over 24
                                                         checks (mean 0.025 ns), record fit -0.019 ns and -0.00000 %,
                                                         673 records equal to the model
top_precision_r4_lin        pass    1,689 s    160.2 M   75 records equal to the model, A alone after 150 pair ticks,
                                                         ref 36 records from record 39 (A alone), -147.7 dBFS (-147.3
                                                         dBFS), amplitude 0.5000022, lag 0.09 ns
top_precision_r4_min        pass    1,433 s    134.3 M   75 records equal to the model, A alone after 150 pair ticks,
                                                         ref 35 records from record 40 (A alone), -149.6 dBFS (-150.5
                                                         dBFS), amplitude 0.5000042, lag 0.29 ns
top_rate4_settled           pass    1,431 s    135.6 M   60 records equal to the model, 21 settled, 19 tone checks
                                                         (worst residual 1.1e-6)
top_timing_m50_r2_l256      pass    1,046 s    102.9 M   5 blocks, record -1.92 and 3.43 ns, grid -1.92 and 3.16 ns,
                                                         chain -0.00 and 0.32 ns, 180 records equal to the model
top_timing_p50_r2_l256      pass    1,050 s    102.9 M   5 blocks, record -3.55 and 6.56 ns, grid -3.36 and 6.30 ns,
                                                         chain -0.19 and 0.30 ns, 180 records equal to the model
top_pair_target_r0          pass    831 s      79.7 M    trim 358.2 ns at pair tick 161, converged at pair tick 994,
                                                         worst readout residual 0.038 ns and 0.00003 % over 32 checks
                                                         (mean 0.020 ns), record fit 0.006 ns and -0.00001 %, 753
                                                         records equal to the model
top_timing_m50_r3_l64       pass    742 s      71.3 M    4 blocks of 4 records, record -2.88 and 4.55 ns, grid -3.00
                                                         and 4.75 ns, chain 0.11 and 0.19 ns, 64 records equal to the
                                                         model
top_precision_r0_lin        pass    513 s      48.5 M    400 records equal to the model, averaging after 800 pair
                                                         ticks, ref 265 records from record 135 (243 average, 22
                                                         crossfade), -144.8 dBFS (-145.1 dBFS against the unrounded
                                                         kernel), amplitude 0.5000000, lag 0.29 ns
top_pair_fallback_b         pass    473 s      47.0 M    converged at pair tick 384, A detected 4 times (health 15),
                                                         restart at tick 425, converged again at 713, PAIR_FALLBACK
                                                         at tick 756 with health 3 and 0, channel 1 trim residual
                                                         0.023 and 0.006 ns after it, trim of channel 0 at 360.4 ns
                                                         and G -0.076 %, 433 records equal to the model
top_pair_unstable           pass    481 s      53.4 M    trim of channel 0 held at 32.2 ns from pair tick 84, restart
                                                         at tick 133, converged at tick 549, worst readout residual
                                                         0.045 and 0.040 ns, departure 0.151 and 0.275 ns (B alone on
                                                         channel 1), none after A returned, 495 records equal to the
                                                         model
top_holdover_under          pass    355 s      35.5 M    237.5 ns hit, no STEP, 31 records SLEWING and none STEP, 2
                                                         blocks before the hit (mean 1.20, rms 1.22, peak 1.42 ns)
                                                         and 7 after the return (-0.58, 0.58, 0.66 ns), 321 records
                                                         equal to the model
top_holdover_over           pass    348 s      35.5 M    262.5 ns hit, STEP raised, 44 records STEP and none SLEWING,
                                                         2 blocks before the hit (mean 1.20, rms 1.22, peak 1.42 ns)
                                                         and 7 after the return (-0.64, 0.64, 0.72 ns), 321 records
                                                         equal to the model
top_holdover_late           pass    314 s      32.2 M    one late return behind a window of 64 cycles, no STEP, 38
                                                         records SLEWING and none STEP, 5 blocks after the return,
                                                         record 1.94 and 4.81 ns (rms 2.75 ns), grid 2.01 and 4.76
                                                         ns, chain -0.06 and 0.12 ns, 289 records equal to the model
top_rate_epoch_two          pass    444 s      45.8 M    ticks 0 and 1 of r = 2 at input positions 238.999975 and
                                                         240.000025, 208 records over 2 epochs equal to the model,
                                                         126 tone checks (worst residual 3.0e-6)
top_rate_epoch_none         pass    457 s      45.6 M    ticks 0 and 1 of r = 2 at input positions 238.000025 and
                                                         238.999975, 208 records over 2 epochs equal to the model,
                                                         126 tone checks (worst residual 2.9e-6)
top_precision_r0_min        pass    420 s      42.0 M    400 records equal to the model, averaging after 800 pair
                                                         ticks, ref 259 records from record 141 (242 average, 17
                                                         crossfade), -144.0 dBFS (-144.5 dBFS), amplitude 0.5000000,
                                                         lag 0.30 ns
top_bank_shorten            pass    523 s      51.1 M    6 blocks per channel with 256 taps (mean -0.92 and -1.00 ns,
                                                         peak 2.83 and 2.92 ns), 97 records SETTLING and INVALID
                                                         after the change, 10 blocks per channel with 64 taps (mean
                                                         -3.66 and -3.55 ns, peak 6.67 and 6.79 ns), 474 records
                                                         equal to the model, worst tone residual 1.1e-5
top_pair_c4                 pass    399 s      39.6 M    every channel converged at pair tick 465, worst readout
                                                         residual 0.048, 0.069, 0.158 and 0.072 ns (worst gain
                                                         0.00011 %), record fit 0.028, -0.002, -0.026 and 0.004 ns,
                                                         360 records equal to the model
top_pair_disagree           pass    413 s      41.6 M    converged at pair tick 480, PAIR_FALLBACK, channel 0 on A
                                                         alone with G at 1.114, channel 1 averaged (trim residual
                                                         -0.008 ns), 381 records equal to the model
top_timing_m50_r1_l64       pass    370 s      35.6 M    8 blocks, record 0.83 and 2.24 ns, grid 0.77 and 2.25 ns,
                                                         chain 0.06 and 0.21 ns, 150 records equal to the model
top_pair_crossfade          pass    318 s      31.4 M    converged at pair tick 480, readout residual 0.018 and
                                                         -0.013 ns, departure 0.151 and 0.137 ns, 280 records equal
                                                         to the model
top_reconfigure             pass    336 s      31.4 M    191 records over 5 epochs equal to the model
top_timing_p50_r0_l256      pass    359 s      32.1 M    7 blocks, record 2.39 and 5.94 ns, grid 2.43 and 6.04 ns,
                                                         chain -0.04 and 0.17 ns, 240 records equal to the model
top_timing_m50_r0_l64       pass    312 s      27.2 M    6 blocks, record -0.86 and 2.65 ns, grid -0.85 and 2.70 ns,
                                                         chain -0.01 and 0.09 ns, 240 records equal to the model
top_timing_p50_r0_m64       pass    313 s      27.2 M    7 blocks, record -3.49 and 5.65 ns, grid -3.76 and 6.03 ns,
                                                         chain 0.26 and 0.38 ns (0.24 ns of it the delay register's
                                                         rounding), 240 records equal to the model
top_power7                  pass    130 s      11.2 M    4 records equal to the model
top_capture_p0_a0_b399      pass    152 s      12.72 M   A alone 0.213 ns, B alone 0.221 ns, B - A 0.008 ns, channel
                                                         0 moved 0.027 ns, trim within 0.023 ns, 98 records equal to
                                                         the model
top_capture_p0_a399_b0      pass    155 s      12.72 M   A alone 0.213 ns, B alone 0.221 ns, B - A 0.008 ns, channel
                                                         0 moved 0.027 ns, trim within 0.023 ns, 98 records equal to
                                                         the model
top_capture_p0_a200_b200    pass    151 s      12.72 M   A alone 0.213 ns, B alone 0.221 ns, B - A 0.008 ns, channel
                                                         0 moved 0.027 ns, trim within 0.023 ns, 98 records equal to
                                                         the model
top_capture_p1_a0_b399      pass    139 s      12.72 M   A alone 0.213 ns, B alone 0.243 ns, B - A 0.030 ns, channel
                                                         0 moved 0.027 ns, trim within 0.017 ns, 98 records equal to
                                                         the model
top_capture_p1_a399_b0      pass    140 s      12.72 M   A alone 0.213 ns, B alone 0.243 ns, B - A 0.030 ns, channel
                                                         0 moved 0.027 ns, trim within 0.017 ns, 98 records equal to
                                                         the model
top_capture_p1_a200_b200    pass    150 s      12.72 M   A alone 0.213 ns, B alone 0.243 ns, B - A 0.030 ns, channel
                                                         0 moved 0.027 ns, trim within 0.017 ns, 98 records equal to
                                                         the model
top_capture_p200_a0_b399    pass    137 s      12.72 M   A alone 0.213 ns, B alone 0.221 ns, B - A 0.008 ns, channel
                                                         0 moved 0.027 ns, trim within 0.009 ns, 98 records equal to
                                                         the model
top_capture_p200_a399_b0    pass    136 s      12.72 M   A alone 0.213 ns, B alone 0.221 ns, B - A 0.008 ns, channel
                                                         0 moved 0.027 ns, trim within 0.009 ns, 98 records equal to
                                                         the model
top_capture_p200_a200_b200  pass    138 s      12.72 M   A alone 0.213 ns, B alone 0.221 ns, B - A 0.008 ns, channel
                                                         0 moved 0.027 ns, trim within 0.009 ns, 98 records equal to
                                                         the model
top_capture_p399_a0_b399    pass    132 s      12.72 M   A alone 0.213 ns, B alone 0.193 ns, B - A -0.020 ns, channel
                                                         0 moved 0.027 ns, trim within 0.017 ns, 98 records equal to
                                                         the model
top_capture_p399_a399_b0    pass    136 s      12.72 M   A alone 0.213 ns, B alone 0.193 ns, B - A -0.020 ns, channel
                                                         0 moved 0.027 ns, trim within 0.017 ns, 98 records equal to
                                                         the model
top_capture_p399_a200_b200  pass    130 s      12.72 M   A alone 0.213 ns, B alone 0.193 ns, B - A -0.020 ns, channel
                                                         0 moved 0.027 ns, trim within 0.017 ns, 98 records equal to
                                                         the model
top_ppm_plus                pass    98 s       8.8 M     60 records equal to the model, 19 tone checks (worst
                                                         residual 3.4e-6)
top_power11                 pass    80 s       8.3 M     8 records equal to the model
==========================  ======  =========  ========  ============================================================

The timing, holdover, epoch, settling and alias runs, ``top_reconfigure``, ``top_pair_target_r0``,
``top_pair_target_r4``, ``top_pair_crossfade``, ``top_pair_unstable`` and ``top_pair_disagree`` gave
the figures of the sections above to the last printed digit. Four groups moved, all within their
limits. ``top_pair_target_r1``, ``top_pair_c4`` and ``top_pair_fallback_b`` were documented before the
pair's step mean came to be rounded, and their residuals changed by up to 0.03 ns (Pair loop gives the
earlier figures). The capture and precision runs were documented with the earlier prototype, rounded to
nearest. With the present prototype the captures give B - A of -0.020 to 0.030 ns and trims within
0.023 ns, and the precision runs deviate by -144.8 and -144.0 dBFS at r = 0 and -147.7 and -149.6
dBFS at r = 4, with lags of 0.09 to 0.30 ns (Capture phase and Double-precision reference give the
earlier figures). The closest budgets are those of ``top_precision_r4_min`` (96 % used) and the two
epoch runs (95 %).

The IEEE 1588 time input, the PTP pulse withholding, the PAIR_READ sweep guard and the modulator clocks
held inverted in their flops came after these runs. The runs below were made on the present RTL, with
all four, one at a time with ``make long-NAME`` at nice 10 on two cores shared with other simulations,
so the processor time that each run printed is given. They exercise the changed logic most: the pair
estimator's readouts and restarts, the time base's pulses to the register unit through holdover and
lock, and PTP mode. All passed, every record was equal to the model's, and every figure came out as
in the earlier runs to the last printed digit (the tables above, and `PTP top-level tests`_ for the
``top_ptp_*`` runs). From ``top_holdover_late`` on, the testbench also checked every rise of both
modulator clocks against its phase offset (26,000 to 134,000 of each in a run) and found none out of
place. The register unit's rule on stale generator pulses and pulses of the other source came after
these runs, and the six ``top_ptp_*`` runs of the table were run again on the RTL with it (``make
long-NAME``, two at a time on two cores). All six passed with the same cycles, records and figures to
the last printed digit.

======================  ======  =========  ========  ============================================================
Run                     Result  Processor  Cycles    Figures on the present RTL
======================  ======  =========  ========  ============================================================
top_pair_target_r0      pass    1,219 s    79.7 M    trim 358.2 ns at pair tick 161, converged at pair tick 994,
                                                     worst readout residual 0.038 ns and 0.00003 % over 32 checks
                                                     (mean 0.020 ns), record fit 0.006 ns and -0.00001 %, 753
                                                     records equal to the model
top_holdover_late       pass    518 s      32.2 M    one late return behind a window of 64 cycles, no STEP, 38
                                                     records SLEWING and none STEP, 5 blocks after the return,
                                                     record 1.94 and 4.81 ns (rms 2.75 ns), grid 2.01 and 4.76
                                                     ns, chain -0.06 and 0.12 ns, 289 records equal to the model
top_timing_m50_r0_l256  pass    505 s      32.1 M    7 blocks, record 5.20 and 5.94 ns, grid 5.22 and 5.94 ns,
                                                     chain -0.01 and 0.14 ns, 240 records equal to the model
top_pair_crossfade      pass    422 s      31.4 M    converged at pair tick 480, readout residual 0.018 and
                                                     -0.013 ns, departure 0.151 and 0.137 ns, 280 records equal
                                                     to the model
top_pair_unstable       pass    753 s      53.4 M    trim of channel 0 held at 32.2 ns from pair tick 84, restart
                                                     at tick 133, converged at tick 549, worst readout residual
                                                     0.045 and 0.040 ns, departure 0.151 and 0.275 ns (B alone on
                                                     channel 1), none after A returned, 495 records equal to the
                                                     model
top_ptp_run_c1          pass    798 s      46.2 M    400 records (308 locked), 359 tone checks, 449 capture
                                                     entries, against the PTP clock's grid 0.01 and 0.07 ns (45
                                                     blocks), against the master -0.59 and 17.52 ns (38 blocks),
                                                     host offset -0.11 ns mean and 11.54 ns rms
top_ptp_steps           pass    474 s      27.4 M    217 records equal to the model, six steps with q of -1, 2,
                                                     -3, 1, 0 and 0
top_ptp_period          pass    611 s      35.6 M    118 records over 2 epochs equal to the model, two applies
                                                     refused, the 4 ms epoch
top_ptp_capture         pass    180 s      10.6 M    53 records over 2 epochs equal to the model
top_ptp_reset           pass    224 s      13.7 M    28 records over two runs equal to the model
top_ptp_run_c2          pass    452 s      25.7 M    200 records (112 locked), 318 tone checks, 248 capture
                                                     entries, against the PTP clock's grid 0.01 and 0.05 ns and
                                                     0.01 and 0.07 ns (20 blocks each), against the master -2.11
                                                     and 19.12 ns and -2.05 and 18.75 ns (14 blocks each)
top_pair_disagree       pass    521 s      41.6 M    converged at pair tick 480, channel 0 on A alone with G at
                                                     1.114, channel 1 averaged (trim residual -0.008 ns), 381
                                                     records equal to the model
top_pair_fallback_b     pass    581 s      47.0 M    converged at pair tick 384, A detected 4 times (health 15),
                                                     restart at tick 425, converged again at 713, PAIR_FALLBACK
                                                     at tick 756 with health 3 and 0, channel 1 trim residual
                                                     0.023 and 0.006 ns after it, trim of channel 0 at 360.4 ns
                                                     and G -0.076 %, 433 records equal to the model
top_pair_c4             pass    626 s      39.6 M    every channel converged at pair tick 465, worst readout
                                                     residual 0.048, 0.069, 0.158 and 0.072 ns (worst gain
                                                     0.00011 %), record fit 0.028, -0.002, -0.026 and 0.004 ns,
                                                     360 records equal to the model
======================  ======  =========  ========  ============================================================

Simulation speed
----------------

Speed was measured with the same 12-record run (r = 0, 64 taps) at three channel counts, three runs in
parallel on the 8-core host at a load of about 15. The design dominates the cost (about a third of the
time is in its sequential logic), and the testbench does its per-cycle work in static processes, since a
coroutine resumed every cycle costs about 10 %.

=========  ======================  ========================
C (M = 2)  Cycles per wall second  Wall time of 1 ms signal
=========  ======================  ========================
1          82,000                  5.0 s
4          79,000                  5.2 s
128        51,000                  8.0 s
=========  ======================  ========================

Under a heavier load (about 25) the same binaries ran at 24,000 to 45,000 cycles per second. With the
servo, token generator and resampler in the design, the C = 1 build ran at about 93,000 cycles per
second at a load of about 12 (24 M cycles in 248 s). The timing runs with the pair loop closed ran at
about 94,000 cycles a processor second at C = 4 and 83,000 at C = 16 (`Several channels`_). Every
output instant costs 102,400 x 2^r cycles.
The first record of a generation waits for the lead (D0 = 12 + L - 1 ticks, 7 M cycles with 256 taps
at r = 0 and 27 M cycles at r = 2), SETTLING then holds for at least L / 2 + 7 records, and the servo
needs about 20 to 60 pulses to lock, so a timing run at r = 0 with 64 taps takes 24 M cycles and one
at r = 2 with 256 taps about 100 M cycles. The record watchdog allows 4 M cycles plus 300 ticks. The
fast tier therefore checks r = 0 and 1 bit-exactly at the top level on records that are still settling,
and C = 128 for four records (``top_c128_short``). The long tier holds r = 2 to 4 (``top_rate2`` to
``top_rate4``), C = 128 over 20 records, the runs past settling at slow rates, and the settling count at
r = 0 (``top_c4``, ``top_c16``) and r = 3 (``top_rate3_settled``). Its longest finished runs on the
final design took 95 and 99 minutes on a shared host (``top_pair_target_r4``, 5,723 s, and
``top_precision_r4_min``, 5,931 s).

CI time
-------

On the present design, with the register unit's rule on stale pulses, ``.ci/run`` ran on a clean clone
of the code (later commits change documents only) with an empty HOME and a cold compiler cache under
``taskset -c 0,1`` on an 8-core host with nothing else running for its first 145 minutes, and ``make
test`` (220 tests passed) on the other six cores for its last 31. It passed in 10,568 s (176 minutes):
lint, the checks and the 13 proofs passed (the proofs' output is in ``formal.rst``), the suite was built
at 3,984 s (290 of 1,209 compilations hit the cache), the mutants were done at 9,349 s (74 of 76 rows
killed, rows 20 and 61 waived, 1,433 of 1,678 of the copies' compilations hit the cache), and the suite
was done at 10,568 s with 220 tests passed, 98.9 % of lines (5,435 of 5,497), 91.1 % of branches (34,823
of 38,242) and 139 of 139 cover points. The host was slower than that of the runs below. The suite's
builds, nearly the same as in the next run, took 1.7 times as long, and the run is over CI's limit of
120 minutes there.

On the design before that rule the same run, with unit layouts on the host's other six cores for most
of it on another host, passed in 6,463 s (108 minutes): lint, the checks and the 13 proofs passed, the suite was built at
2,366 s (290 of 1,208 compilations hit the cache), the mutants were done at 4,259 s (71 of 73 rows
killed, rows 20 and 61 waived), and the suite was done at 6,461 s with 215 tests passed, 98.9 % of
lines (5,428 of 5,490), 91.0 % of branches (34,800 of 38,224) and 133 of 133 cover points. Its time
on an idle two-core host has not been measured.

Before the later fixes, ``.ci/run`` on a clean clone with an empty HOME ran on the 8-core host
beside a layout, simulations and other builds, without ``taskset``, in 2,467 s: suite built at
1,272 s, mutants done at 1,895 s (71 killed, rows 20 and 61 waived), 209 tests passed with 98.9 % of
lines, 91.8 % of branches and 130 of 131 cover points. The coverage stage failed on the one point
not hit (``cover_ptp_dropped``), which ``COVERAGE_KNOWN_POINTS`` now lists with its reason. Run again
on a clean clone of the head with that change, beside a gate-level build, it passed in 1,855 s (suite
built at 865 s, mutants done at 1,392 s, the same tests and figures). The two-core time of the present
testbench is not measured. The figures below are of the design before the time input.

``make ci`` runs three streams side by side. Lint, the coefficient and header checks, elaboration and
the proofs run at normal priority, and each proof has a limit of 1,800 s. The suite with coverage runs
at nice 10. It builds every binary first and then starts the runs longest first, because while builds
are still going make starts whichever run is ready and leaves the longest for the end. The mutants start
at nice 10 once the suite's binaries are built, and run beside its runs. Their copies are built with
the suite's coverage flags, so that only the files that a fault changes miss the compiler cache
(``mutants.rst``). The known failures then run on the suite's own binaries. Every stream uses ``JOBS``
jobs, the number of cores unless given. ``make ci`` prints the time at which each stream ended, the
compiler cache's hits for the suite's builds and for the mutants, and a closing line with the number
of the three stages (checks, coverage and mutants) that passed and failed.

The present testbench, with the protocol checkers at the top level and the added checks, ran ``.ci/run``
once on a clean clone with an empty HOME and compiler cache on the 8-core host without ``taskset``,
beside a unit layout. It passed in 2,621 s (44 minutes): suite built at 1,477 s, mutants done at
2,003 s (62 killed, rows 20, 61 and 64 waived), suite done at 2,619 s with 179 tests passed, 98.7 % of
lines (4,653 of 4,715), 93.2 % of branches (29,563 of 31,707), 57 of 57 cover points and 11 proofs.
The two-core figures below were not measured again with this testbench.

A cold run is set by its builds and by the top-level runs, since the compiler cache (``build/ccache``)
starts empty in a clean clone. Verilator inlines a module's tasks into their callers, so a testbench
written as module tasks becomes one coroutine of several megabytes of C++. The tasks of the top-level
testbench are therefore methods of the class ``btm_top_tests``, which brought each top-level build from
about 25 minutes of processor time to about 4. The register bench keeps its tasks in the module, and
its coroutine is about 15 MB of C++. gcc took more than 6 minutes of processor time on that one file
at -O1 and 36 s at -O0, and the file changes with every fault in the register unit, so each of the
seven register rows of the mutant table cost about 11 minutes of its two cores. The register bench is
therefore compiled at -O0 (``REGS_CFLAGS`` in ``dv/unit/regs/unit.mk``). Its runs take one or two
seconds either way. With line and branch coverage the top-level runs take about 1.2 to 2.2 times their
plain wall time.

``.ci/run`` of the present design was run on a clean clone with an empty home folder and an empty
compiler cache, pinned to two cores with ``taskset -c 0,1`` (so ``JOBS`` was 2), on an eight-core host with
nothing else running. It passed in 4,307 s (72 minutes), and
``make ci`` reported 3 stages passed:

==============================================  ==================================
Step                                            Time from the start of ``make ci``
==============================================  ==================================
lint, checks, elaboration and 11 proofs         beside the builds, all passed
every build of the suite (53 builds)            1,936 s
mutants, 62 of 65 rows killed, 3 waived         3,522 s
suite with coverage, 179 tests passed           4,307 s
==============================================  ==================================

The suite reached 98.7 % of lines (4,652 of 4,715), 93.2 % of branches (29,516 of 31,666) and 57
of 57 cover points. Of the mutant copies' compilations 844 of 1,368 hit the compiler cache. The same run on the design before ``top_drift_short`` and ``top_drift_short_4ms`` were added
(177 tests) passed in 4,759 s (79 minutes) on the same host while a full-size synthesis, unit
layouts and simulations ran on its other six cores: builds done at 2,647 s, mutants at
3,406 s (the whole table in 759 s beside the suite's runs, 1,205 of 1,368 compilations hitting the
cache) and the suite at 4,758 s, with 98.7 % of lines (4,652 of 4,715), 93.2 % of branches (29,515 of
31,666) and 57 of 57 cover points.

The requirements aim at half an hour for CI, and on two cores the run takes about 72 minutes. No run
was made on eight cores for this document, so the aim is not shown there either. Earlier figures, for
the record of how the run came to its present form: with the mutants after the suite it took 7,508 s
(125 minutes) on two cores, which led to moving ``top_rate2``, ``top_lin256_c2`` and ``top_test_dac``
to the long tier (each with the nearest test that stays in the suite, `Tests`_) and to starting the
mutants beside the suite's runs. That arrangement took 4,442 s (74 minutes) on two cores on the design
before the drift within the interval, and without the mutants the fast tier took 3,115 s (52 minutes)
on two cores of an idle host.

Gate-level run
--------------

``make gate`` synthesizes a small build of ``btm_dfe`` and runs one test of its netlist in Icarus
Verilog 13, with every flop, every macro word and every macro output at X at time zero. It is run by
hand, outside ``make ci``. The size is set by ``GATE_PARAMS`` (NumChannels 1, NumModulators 1, MaxTaps 64
by default), and the netlist is made again only when the RTL, ``syn/config.mk``, the synthesis script or
the size change.

Netlist
^^^^^^^

``dv/gate/gate_synth.tcl`` runs Yosys with the settings of ``syn/config.mk``: the slang front end with
``-D SYNTHESIS -D BTM_ASAP7``, the five ``fakeram7`` macros as black boxes, ``synth -flatten`` with the
flow's Kogge-Stone carry map, flops mapped to the RVT sequential library with the flow's excluded
cells, undefined values tied to zero, and tie cells. ABC maps the logic without timing (``strash; dc2;
map``). The flow's own synthesis step (``1_2_yosys.v``) with its timed ABC script took 11 minutes of
processor time at this size, almost all of it in ABC, against 4.6 minutes for the script, so the run
uses the script. Both netlists were made from the same earlier RTL:

==============================  ====================  ======================
Quantity                        ``gate_synth.tcl``    Flow, ``1_2_yosys.v``
==============================  ====================  ======================
Standard cells                  261,353               260,742
Flops without reset             41,161                40,764
Flops with asynchronous reset   7,379                 7,373
Macros                          10                    10
Processor time                  214 s                 669 s
Peak memory                     1.0 GB                1.0 GB
==============================  ====================  ======================

The macros of the present build are six ``fakeram7_128x64`` (the token generator's context FIFO), four
``fakeram7_2048x39`` (the resampler prototype) and one ``fakeram7_256x34``. Every other RAM is below 4,096 bits and is flops, which is why
the small build has about half as many cells as the full one.

Simulation models
^^^^^^^^^^^^^^^^^

The standard cells are the platform's behavioural models, the ``*RVT*.v`` files of
``$FLOW_HOME/platforms/asap7/verilog/stdcell`` and ``empty.v``. Their flops are UDPs, which start at X.
There is no SDF, so every cell has zero delay. Icarus reports three times that it does not support
``ifnone`` with an edge-sensitive path (the specify block of ``DFFASRHQNx1``), and the run accepts
exactly this message and fails on any other message of the compiler.

The macros have project models in ``dv/gate`` (``btm_gate_ram.v`` and one wrapper per macro) with the
pins of the platform's Liberty files. They are single-port with no write mask and a registered read,
as the Liberty view states. The view does not define ``rd_out`` after a write, so the model sets it to
X, and an unknown control input spoils what it may have touched:

===========  ===========  ==================================================================
``ce_in``    ``we_in``    At the rising edge of ``clk``
===========  ===========  ==================================================================
1            0            ``rd_out`` takes the word at ``addr_in`` (X if the address has an X)
1            1            the word at ``addr_in`` takes ``wd_in``, ``rd_out`` becomes X
0            any          nothing changes
X            any          ``rd_out`` becomes X, and a possible write sets its word to X
1            X            as a write, with the word set to X
===========  ===========  ==================================================================

A write with an unknown address sets every word to X. Words and ``rd_out`` start at X.

Test
^^^^

``dv/gate/tb_btm_gate.sv`` is a plain module that drives the ports at the falling clock edge and samples
the outputs 1 ns before the rising one. Every expected value comes from the documents (``interface.rst``,
``modif.rst``, ``test.rst``, ``timebase.rst`` and ``ptp.rst``). ``timepulse_i`` and ``ptp_event_i`` are
held low. The run holds ``rst_n`` high for four cycles from X, drops it for eight and releases it between
two edges, and then:

=====================================  ==================================================================
Step                                   Check
=====================================  ==================================================================
In reset                               ``pready``, ``pslverr``, ``tvalid``, ``tlast``, ``irq_o``,
                                       ``prdata``, the modulator clocks, ``mod_rst_o`` and
                                       ``test_dac_o`` are zero
First transfer, setup in the first     CYCLE_LO is 0 (the count of the setup cycle), CYCLE_HI 0
cycle after the release
Reset values                           every register with a specified reset value (115, from ID and
                                       BUILD through the test unit window and the PTP registers to
                                       GROUP_DELAY[0]), data, ``pslverr`` and wait states. PTP_TIME_NS
                                       returns the clock of its setup cycle (zero in cycle 0, then
                                       625 / 256 ns a cycle), and the time words it latches read zero
                                       before it and its seconds and fraction after it
Unmapped and read-only                 seven unmapped reads (0x358 and GROUP_DELAY[C] included) complete
                                       with ``pslverr`` and zero, writes to ID, ACTIVE0 and
                                       PTP_ADDEND_ACTIVE are refused
Writable registers                     52 registers written and read back through their field masks,
                                       refused values (SH_PHASE, SH_PULSE_PERIOD, WINDOW, CAPTURE,
                                       BANK0_CFG, SLEW_LIMIT, TEST_PERIOD, GROUP_DELAY, PTP_SET_NS,
                                       PTP_STEP, PTP_ADDEND and others) leave the old value, byte
                                       strobes merge in WINDOW, GROUP_DELAY and PTP_ADDEND, PTP_STATUS
                                       shows the pending step, addend and synchronized bit and
                                       SOURCE_PTP, CTRL arms and cancels and STATUS follows, and
                                       TIME_SOURCE and a PTP_COMMAND set are refused while the apply
                                       is armed
Coefficient load                       32 words into bank 0, COEF_ADDR and COEF_CRC_ACTUAL against
                                       the testbench's own CRC-32, a failing check sets CRC_ERROR and
                                       ``irq_o``, a write one clears both, a passing check sets
                                       BANK0_VALID and BANK0_CFG clears it
Reset pulse                            RESET_WIDTH 1, a pulse on stream 0 is high for exactly 400
                                       cycles and changes at phase 5, stream S is refused
Cycle counter                          CYCLE_LO against the count of its setup cycle at six points,
                                       with CYCLE_HI zero
Second reset                           31 registers, most of them written before, at their reset
                                       values, and the counter and the PTP clock from zero
=====================================  ==================================================================

In every cycle from the first cycle after ``rst_n`` falls to the end of the run, that is from before
the release on, ``mod_clk_a_o``, ``mod_clk_b_o``, ``mod_rst_o``, ``tvalid``, ``tlast``, ``pready``,
``pslverr``, ``irq_o`` and ``test_dac_o`` must be 0 or 1. In the same cycles ``tvalid`` and ``tlast``
must be low, ``mod_rst_o`` low outside the pulse, ``test_dac_o`` low while the DAC is off and ``irq_o``
low unless CRC_ERROR is enabled and set. Each modulator clock must be low until its first rise at its
phase (0 for A, 200 for B, before cycle 1,000), and then high exactly in the 200 phases from it.
``+dac`` adds the test DAC at amplitude zero, whose loop from zero state gives the bits 1, 0, 0, 1 from
period 16 on. It adds about 11,600 cycles, so ``make gate`` leaves it out.

The run fails on an unknown control output, a mismatched read, wait state or ``pslverr``, a missing
netlist, an unexpected compiler message, a simulator error or the cycle watchdog (40,000 cycles).
``make gate-rtl`` runs the same testbench on the RTL in Verilator at the same size, with ``+dac``,
to check the testbench itself.

``GATE_INIT=0`` or ``1`` (``make gate-init0``, ``make gate-init1``) starts every flop and every macro word
at that value instead of X. The library's UDP flops cannot be given a start value, so these runs replace
the sequential library file with stand-ins of the three flops that the flop mapping may choose
(``dv/gate/btm_gate_flops.v``), of which the present netlist uses ``DFFHQx4`` and ``DFFASRHQNx1``, UDPs with an ``initial`` value set by ``BTM_GATE_INIT``, in which set
wins over reset as in the library. A first version written as ``always`` blocks was still in the Icarus
compiler after eight minutes and was dropped.

Results
^^^^^^^

``make gate``, ``make gate-init0``, ``make gate-init1`` and ``make gate-rtl`` passed on the present RTL,
with the register unit's rule on stale generator pulses. They were run one after the other, the first
with the synthesis by ``gate_synth.tcl``, on four cores of a host shared with CI and simulations. In every run every read, wait state and
``pslverr`` matched, the reset pulse of stream 0 was high for 400 cycles, and from the first cycle after
``rst_n`` fell every control output was known in every cycle to the end of the run. Before the reset
the nine control outputs were X in the run from X and 0 in the run from 0. In the run from 1 they were
high, except ``pready``, ``pslverr`` and the two modulator clocks, which are the QN outputs of flops
that start at 1, and the reset brought them low.

The same run passed earlier on the flow's own netlist of the RTL before the input buffer's write
register, written by the flow's ``synth`` target with ``syn/config.mk`` and ``VERILOG_TOP_PARAMS`` of
the same size. ``GATE_FROM`` runs such a netlist as it is (``make gate GATE_FROM=<flow
folder>/results/asap7/btm_dfe/base/1_2_yosys.v``), and its size must match ``GATE_PARAMS``. That run
was not repeated on the present RTL.

=====================================  =======================================================
Quantity                               Result
=====================================  =======================================================
Netlist                                325,709 cells (325,698 standard cells and 11 macros),
                                       56,442 flops: 46,396 ``DFFHQx4`` without reset and 10,046
                                       ``DFFASRHQNx1`` with an asynchronous reset or set
Synthesis by ``gate_synth.tcl``        304 s wall
Cycles simulated                       1,749 in each run (1,743 of them with the control outputs
                                       checked)
Transfers                              281 reads and 129 writes
``make gate`` after the synthesis      403 s wall (compiler and simulation)
``make gate-init0``                    122 s wall
``make gate-init1``                    124 s wall
``make gate-rtl``                      13,344 cycles with ``+dac``, 285 reads and 131 writes (its
                                       wall time was not taken)
``make gate GATE_FROM=`` flow netlist  7.2 minutes wall, 224 s processor time, 2.9 GB peak
(earlier RTL)                          (Icarus compiler)
Synthesis by the flow (earlier RTL)    24.1 minutes wall, 669 s processor time, 1.0 GB
=====================================  =======================================================

A whole ``make gate`` thus takes about 9 minutes of processor time. A profile of an earlier run showed
most of the time in the evaluation of the flops' UDPs (48,540 flops then, two UDPs each, evaluated at both clock
edges), which is why the test is kept to about 1,750 cycles. The test DAC check (``+dac``) was run on
the RTL only.

The runs from 0 and from 1 take about a third of the processor time of the run from X. The
stand-ins are one small UDP per flop where the library has two, one of them with a notifier input,
which is the likely reason.

The gate-level run does not cover:

* timing. The cells have zero delay and no SDF is read, so setup, hold, recovery and removal, glitches
  and the reset tree are not simulated, and the netlist is synthesized, not placed or routed (no clock
  tree, hold buffers or resized cells);
* the records. RUN is never set, because a record needs the 8,192-word prototype load, a timepulse,
  an accepted apply and the lead of the bank (millions of cycles), so ``tvalid``, ``tdata`` and the
  whole sample path are checked only to stay quiet, and no checked value passes through a macro;
* the time base beyond the counter (no timepulse), the servo, the PTP unit beyond its clock and
  registers (no event, set or boundary), the pair unit (absent at M = 1) and the test unit's injection;
* other sizes, and the ``fakeram7_64x256`` and ``fakeram7_256x256`` macros, which this build does not
  use.

Double-precision reference
--------------------------

The chain is compared with a double-precision evaluation of the same cascade, fed with the same
modulator bits and evaluated at the same resampler positions. The four tests ``top_precision_*`` run
``+test=precision``: a 500 / 2^r Hz tone at 0.5 of full scale on both modulators of one channel, B
300 ns late with a gain of 1.005, the pair loop on short settings (energy_shift 2, metric_shift 2,
converge_count 32, crossfade 64), so that at r = 0 the combiner moves from A alone to the average
within the run.
With ``+dump=FILE`` the test writes, at its end:

==============  ===================================================================================
Line            Content
==============  ===================================================================================
param           channels, modulators, rate, pulse period, first label, bank mode, and the number of
                generation restarts seen by the model (must be 0)
final           the loaded bank in units of 2^-23
tone            channel, amplitude, frequency and phase of each tone
words           the 16-bit words that the model's local stages took, per stream, from the first word
                of the generation (bit 0 is the oldest bit)
tick            per resampler tick in order: generation, tag label and index, and the 64-bit position
                u of every stream
pair            per pair tick and channel: the gain G applied to B, the combiner source, the
                crossfade weight and from_b
record          label, index, flags, and the sample and status of every channel
==============  ===================================================================================

The words, positions and combiner values come from the top-level model, which matches every record
bit for bit, so the reference is evaluated where the hardware was. ``scripts/btm_chain_ref.py`` then
computes in double precision:

* sinc5, droop and H1 to H(r + 1) with ``upfirdn`` from the generation's first word, zero state in the
  FIR stages and the alternating start of the sinc history, with the coefficients of
  ``rtl/btm_coef_pkg.sv``;
* the interpolator at every tick: n = u >> (38 + r), and the rest of u as a real phase p + f of 512,
  so y = sum of (h[512 t + p] + f (h[512 t + p + 1] - h[512 t + p])) x[n + 8 - t] over the 16 taps,
  which is the linear interpolation between phases of "Resampler" without the truncation of the phase
  and lambda;
* H6, then the combiner with the pair tick's source: A, gB, (A + gB) / 2, or the crossfade
  x + (avg - x) q with q the tick's weight in 2^-16 steps, and g = G / 2^22;
* the final filter, a linear bank mirrored from its first half as the hardware uses it.

Record m of the generation is the final output whose newest tick is 4m + 3, which the tags of the
dumped ticks identify, so nothing is aligned by search. The source of every record's status must equal
the combiner source of its newest pair tick. The compared span starts after the last record that is
not LOCKED, or has SETTLING, GAP, HOLDOVER, SLEWING, STEP or INVALID set, or a channel INVALID, so both
the framer's settling and the servo's lock are past. The deviation over the span is windowed (Hann),
summed over 0 to 0.45 fs and judged against -135 dBFS rms. The script fails above the target, on a line
it cannot parse, on a missing section, tick, input or record, on a status that disagrees with the
combiner, on more than one generation, and when fewer than 32 records remain after settling.

The judged figure uses the rounded prototype of ``dv/tests/cases/btm_prototype.hex`` scaled by 2^-22.
The fixed stages and the bank enter the reference with their rounded coefficients too, and "Resampler"
(section Prototype) counts the rounding of the prototype as a response error of the design, not as
noise of the arithmetic. The script also reports the deviation against the unrounded kernel of
``scripts/btm_proto_gen.py`` (its ``design()``, imported), which adds the prototype's rounding error,
given there as -133.5 dBFS rms at full scale up to 0.1125 of the input rate. That figure is printed
and not judged.

The script solves no linear system but the 3 x 3 normal equations of the tone fit. FFTs and sums
can differ between hosts in the last bit of a double, which moves no printed figure.

The minimum-phase runs were made with ``make long-NAME``, the linear ones with the two steps that it
runs (``make TESTS=NAME test-NAME`` and ``make ref-NAME``), all on the shared 8-core host under a load
of 20 to 55, so each simulation had 0.15 to 0.8 of a core. ``make test-long`` runs the same tests and
ref steps. The figures below are the output of ``ref-NAME``.

======================  ==========  ============  ===========  ===========  =========  =======  ===========
Test                    Compared    Sources       Deviation    Unrounded    Tone       Lag      Wall (CPU)
                                                  (judged)     kernel       amplitude
======================  ==========  ============  ===========  ===========  =========  =======  ===========
top_precision_r0_lin    265 from    243 average,  -143.8 dBFS  -142.0 dBFS  0.4999999  0.34 ns  1,594 s
                        record 135  22 crossfade                                                (676 s)
top_precision_r0_min    259 from    242 average,  -143.9 dBFS  -141.9 dBFS  0.4999999  0.35 ns  3,250 s
                        record 141  17 crossfade                                                (589 s)
top_precision_r4_lin    36 from     36 A alone    -148.8 dBFS  -148.1 dBFS  0.5000021  0.28 ns  3,340 s
                        record 39                                                               (2,207 s)
top_precision_r4_min    35 from     35 A alone    -148.3 dBFS  -147.7 dBFS  0.5000042  0.37 ns  5,931 s
                        record 40                                                               (1,894 s)
======================  ==========  ============  ===========  ===========  =========  =======  ===========

Compared is the number of records in the span and the record it starts from, and Sources the combiner
source of the span's records. The lag is the fitted phase of the tone against the record tags, less
the bank's own phase delay at the tone beyond its nominal delay. The tests program BANKn_DELAY with
the linear bank's L - 1 ticks and with zero for a minimum-phase bank, so the minimum-phase records
lead their tags by the bank's phase delay at the tone (-62,499.9 ns at r = 0, -999,889.4 ns at
r = 4, modulo the tone period), and the table gives the rest. The lags of 0.28 to 0.37 ns are not
split between the phase error of the prototype that these runs used, the earlier one rounded to
nearest (up to 0.22 ns at r = 0 and 3.6 ns at r = 4, against 0.015 and 0.24 ns for the present one,
section Prototype of "Resampler"), and the grid's own error, because these tests do not trace the grid.

All four runs pass, at r = 0 with about 9 dB of margin and the combiner averaging over nine tenths of
the span, at r = 4 with 13 dB. At r = 4 the pair loop had not converged within the 150 pair ticks of the
run (G had reached 0.99500, the inverse of B's gain), so the combiner passed A alone through and the r =
4 figures cover the resampler and the combiner's A path, not the average. The unrounded kernel moves the
deviation by 0.7 to 2 dB, which is the prototype's rounding seen by a half-scale tone. A shift of every
dumped position by 1 ns, applied by hand to the dump of a short run at r = 0 (``+test=precision +taps=64
+records=160`` with the quick pair settings, not a make target, and neither the run nor the edit of its
dump is kept in the repository), raises its deviation from -146.3 to -119.1 dBFS, so the comparison sees
a timing error far below the timing budget.

The wall time of top_precision_r4_min exceeds the hour that the sizing aims at because of the host's
load. The cycles run (48.5 M, 42.0 M, 160.2 M and 134.3 M) take 10, 9, 33 and 28 minutes at 80,000
cycles a second, and the runs needed 71,000 to 73,000 cycles per second of processor time. A first run of
top_precision_r0_lin with the 48 M budget of the minimum-phase run hit the cycle watchdog at 48 M,
because the linear bank's lead adds 6.5 M cycles, and was repeated with 64 M. The four runs used the
build of the testbench made before the last change to ``dv/model/btm_model_pkg.sv``, which only
rewraps the statement that writes the pair line of the dump (``make -o`` kept the build).

Coverage
--------

``make coverage`` builds every test of ``make test`` with Verilator's line and branch coverage and the
checkers' cover properties, runs them in ``build/coverage``, merges the data with
``verilator_coverage`` and summarizes the files of ``rtl/`` with ``lcov``. The target fails below 90 %
of lines or of branches, when a cover property is never hit, or when a figure cannot be read. It also
fails when a test of the suite left no data, when a design file with procedural code has no line in the
figures (so a unit that no build contains cannot drop out of the totals), when an excluded file does not
exist, and on any line of a test's data that is neither a comment nor a coverage point, because
``verilator_coverage`` drops such lines from its merge without a message. A cover property that no test of
the suite hits can be listed in ``COVERAGE_KNOWN_POINTS``, with its reason in the README's known issues,
and is then reported without failing the target. The generated sine table (``rtl/btm_test_sine_table.sv``) is left out,
because each of its 1,034 entries counts as a line and ``make coef-check`` compares the whole table with
its generator.

Besides the handshake and queue properties of the units, the checkers cover the events of the test
plan:

=====================  =========================================  ==========================================
Checker                Cover properties                           Tests expected to hit them
=====================  =========================================  ==========================================
``btm_timebase_chk``   holdover entry, holdover exit, late        ``timebase_holdover``, ``timebase_return``,
                       return                                     ``top_timepulse``
``btm_servo_chk``      holdover entry and exit, slewed return,    ``servo_return``, ``servo_late_return``,
                       stepped return, late return                ``timebase_servo_return``
``btm_pair_chk``       disagreement fallback, crossfade from A    ``pair_c5``, ``pair_c1``,
                       and from B, average to A and to B          ``pair_lms_unstable``, ``top_pair_short``
``btm_pair_lms_chk``   a trim read in the cycle that publishes    ``pair_lms_read_at_publish``
                       its block
``btm_test_chk``       clip and instability counts read at        ``test_count``, ``test_count_s1``
                       saturation (65,535)
=====================  =========================================  ==========================================

``top_timepulse``, ``timebase_servo_return`` and ``top_pair_short`` are now in the long tier and do not
run in ``make coverage``, so the suite hits those properties through the other tests named.

=====================  ==========================  =============
Figure                 Result                      Limit
=====================  ==========================  =============
lines                  98.7 %                      90 %
branches               93.2 %                      90 %
cover properties       57 of 57 hit                every one, or listed
=====================  ==========================  =============

These figures, 4,652 of 4,715 lines and 29,516 of 31,666 branches, are those of the 179 tests of the
present fast tier in the two-core ``.ci/run`` of CI time, above. Every cover property was hit, and ``COVERAGE_KNOWN_POINTS`` is empty. An earlier run gave 98.6 %
of lines (4,528 of 4,591), 93.8 % of branches (32,120 of 34,237) and 54 of 57 cover properties. The
three it missed were the droop's ``cover_sched_full`` (a full queue under an output stall),
``cover_sched_tick_clean`` of the final filter and ``cover_read_at_publish`` of the pair estimator,
which ``pair_lms_read_at_publish`` now hits. Three files stay well below the limit:
``btm_fir_csa_tree.sv`` (5.9 % of 17 lines), ``btm_droop_csa.sv`` (14.3 % of 7) and ``btm_regs_crc.sv``
(16.7 % of 12). Their uncovered lines are the bodies of constant functions (compressor levels, the CRC
matrix) that are evaluated at elaboration and never run in simulation. The address decode of the
registers used to count as unreached: Verilator 5.052 gives a zero line count to a case item whose body
is a ``return`` inside a function, even when it runs. The decode (``btm_regs_decode.sv``) is now an
``always_comb`` with one assignment per item, and every line of it is counted.

Not covered
-----------

The budgets of the tests that existed before the grid units were raised by the lead of their bank (D0
ticks before the first record), but those of ``top_rate3_settled`` and ``top_rate4_settled`` not far
enough (`Failures found and fixed`_). Of these tests ``top_rate1``, ``top_rate2``, ``top_rate4``,
``top_lin256_c2``, ``top_min256_c2`` and ``top_ppm_minus`` keep in the table the
wall times of the build without the servo and resampler. The others were timed on the integrated design,
most of them in the long-tier pass. ``top_power5`` passed every check of the testbench and the
scoreboard from power-up seed 5 (the model's SETTLING rule aside).

The pair target is measured at r = 0, 1 and 4 with one channel and at r = 0 with four channels
(``top_pair_c4``). ``top_pair_rate4_short`` runs the loop at r = 4 for four readouts, and
``top_pair_target_r4`` measures it at r = 4 over 16 readouts and the records once converged. The pair
settings are written only between two pair ticks. The top-level tests of the test unit use one build
(C = 2) at r = 0 and fit tones at 250 Hz only. They do not reach the saturation of the counts or
COUNT_STATUS.LOST, and the sinc stall that would move an injected value is tested in the test unit's
bench (``test_stall_s256``). The timing target is measured at C = 1 only, with the shortest pulse period
of each rate, and 4 to 8 blocks a run. A late holdover return is made only by ``top_holdover_late``,
behind a narrow window and with a slewed error, so a late return that steps has no top-level test.
MISS_LIMIT keeps its reset value in every test, WINDOW in every test but ``top_regs_bus`` (which runs
24 records at 131,071), and GROUP_DELAY in every test but the drift tests (0x07FFFF) and
``top_backpressure``, and the step threshold and slew rate are set to 250 ns (500 ns in
``top_holdover_late``) and 2^31 in the holdover tests, so that a slew finishes in 8 ms of simulated
time, and are not exercised at their reset values at the top level. LOCK_COUNT is 16 in every test
at 1 ms pulses.

In ``top_rate_epoch_two`` and ``top_rate_epoch_none`` the station's phase is set from the true local
instants, so the input boundary falls between the first two ticks of the new rate only when the
servo's position error is below a quarter of a tick's drift (3 ns at r = 2). The test prints the true
input positions of those ticks, and the model checks the records whichever tick takes the two inputs
or none.

A trace of every statement of ``interface.rst`` to the check that covers it, made by reading the tests,
left these items without a check or with a partial one:

* No top-level build in CI has MaxTaps below 256, and the build with one modulator per channel runs
  only in the long tier. No build with M = 1 drives ``mod_data_b_i``, so that the port is unused is not
  shown.
* No top-level test stalls the sink past the streams' 64th input of a generation, where the catch-up
  pacing ends and the first record of a configuration can be dropped. The record with GAP and without
  EPOCH that the host must then take as the epoch is tested in the framer's bench only.
* SETTLING is not compared with the model on records that carry GAP.
* The overrun inputs of the units are raised only in the register bench, so ERROR_INFO bits 1 to 7 and
  INTERNAL_ERROR are not shown from the units themselves.
* The model checks LOCAL_START only against the earliest legal period and prints a warning for a start
  more than one 1,024-period step later, so a late local switch would pass.
* The model takes the group delays of a configuration when its apply is armed, so a GROUP_DELAY write
  between the arm and the pulse, which the specification allows, is not modelled, and no test makes one.
* PHASE_ERROR, FREQ_ERROR, DRIFT and SLEW_REMAINING are compared with a model only in the servo and
  register benches, not at the top level.
* A BANKn_DELAY write in the cycle of an apply that selects bank n, a write in the cycle of an apply that
  protects its target, and a GROUP_DELAY write in the cycle a transition ends are not tested. APPLY_LABEL,
  COEF_DATA and BANKn_CFG writes in an apply's pulse cycle, and writes and applies in the two cycles
  around the fall of ``local_run_i``, are covered by the register proof only, which shows that no apply
  happens but not the refusal reason or count.
* No APB transfer is in progress when ``rst_n`` falls at the top level, so an abandoned transfer is
  tested in the register bench only. After a reset in the middle of a record no check requires
  ``tvalid`` to stay low until the next run. The stop test judges that no record of label L or later
  arrives by time after the stop, not by label, and the end of the stop window at the second edge after
  ``local_run_i`` falls is not pinned.
* No test places an event in the first access cycle of a register read other than CYCLE_LO and
  GROUP_DELAY, or a pulse in the access cycle of a TIMESTAMP_LO read. A GROUP_DELAY write during the
  clear sweep after reset is not tested, the sweep's length is not measured, and refused GROUP_DELAY
  and test window writes are not timed for their wait states.
* The LOCK_COUNT field of ``servo_cfg_o`` is not compared in the register bench, and the top-level
  runs use 16 only. The cycles of the NEXT_LABEL and RESET_PULSE strobes are not compared. At the top
  level the generation bit of ACTIVE0 is taken from the design, while the register bench compares it.
* No check shows that a halfband stage left idle at a rate gets no RAM or flop enable.

Failures found and fixed
------------------------

``top_smoke`` and ``top_reset_phase`` check the counter origin three ways, each as the documents define
it: from ``rst_n`` (``cycle_o`` is zero in the cycle that begins at the second rising edge after
``rst_n`` rises), from TIMESTAMP_LO of the first pulse (the counter value at the sampling edge), and
from a CYCLE_LO read (the value of the setup cycle), and they check that ``mod_clk_a_o`` rises at phase 0.
They failed by one cycle until the testbench's cycle count was corrected: it added a half before a cast
that rounds by itself, so an event exactly at a clock edge was counted one cycle late whenever the
floating-point quotient came out at or just above the edge. A probe of the design's own counter showed
the origin at the reset release, the clock at phase 0 and every timestamp as specified. Both tests now
pass and run in the fast tier.

``top_holdover_over`` and ``top_holdover_under`` missed the +/-20 ns target in some runs with the
halved servo gains described under `Timing target`_. With the documented gains and the lock count both
pass, with 140 records after the return so that four blocks are measured once lock returns.

``top_timing_p50_r4_l64`` (long tier) failed its minimum of four timing blocks when it had 64 records.
They held 14 measured ones, since the first locked context reaches the records only after the lead of
23 intervals, and three blocks within 1.82 ns were fitted. ``top_timing_p50_r4_l64`` and
``top_timing_m50_r4_l64`` now take 80 records, and both pass on the final design with seven blocks
each (`Timing target`_).

``top_rate4_settled``, ``top_alias_r4`` and ``top_rate3_settled`` (long tier) stopped at the cycle
watchdog of the budgets they had in the long-tier pass, 112 M, 140 M and 180 M cycles, on the final
design. No log shows a failed check before the stop, but the testbench of that pass printed no record
count at a watchdog stop, and the record watchdog allows 4 M + 7.68 M x 2^r cycles (127 M at r = 4), so a stalled
stream cannot be told apart by the log alone. The cycles that the tests need follow from the other runs
on the same design. A linear bank of L taps holds the first record back by its lead of 11 + L ticks of
25,600 x 2^r cycles, the records follow at 102,400 x 2^r cycles, and the start-up before the first tick
takes about four pulses. The r = 4 timing runs (168.3 M cycles for 80 records) and
``top_precision_r4_lin`` (160.2 M for 75) fit this within 0.1 M. ``top_rate4_settled`` (r = 4, 64 taps,
60 records) then needs about 136 M cycles, ``top_alias_r4`` (r = 4, 64 taps, 39 settling and 28 fitted
records) about 147 M, and ``top_rate3_settled`` (r = 3 at 2 ms pulses, 256 taps, 150 records) about
181 M, so each budget is short (that of ``top_rate3_settled`` by little) and the failures lie in the test
definitions. Run again on the same design with budgets of 220 M and 260 M cycles, ``top_rate4_settled``
passed at 135.6 M cycles and ``top_rate3_settled`` at 181.0 M. A run of ``top_alias_r4`` with 200 M
cycles reached its fit at 148.7 M cycles and failed four checks of its own sensitivity. The bands whose
tones were on channel 1 (droop, H2, H4, H6) lay 137.9 to 139.9 dB below the tone, at the floor of the
records (138.9 dB below it), and those on channel 0 (sinc, H1, H3, H5) left no residual at all. Over 28
records, however, the floor that the fit sees (0.142 LSB rms on channel 1) was within 10 dB of the
130 dB level (0.398 LSB), which the test requires so that a rejection of 130 dB can be told from the
floor. The test now fits 64 records, which lowers that floor by about 3.6 dB. With 64 records it passes (`Long tier on the final design`_).

``top_bank_shorten`` (long tier) failed in the long-tier pass on the final design. It runs C = 2 at r = 0 at -30 ppm with 15
ns rms jitter and tones of 500 and 685 Hz at 0.25 of full scale, first with a 256-tap linear bank
until settled and then, after an epoch, with a 64-tap linear bank. It expects at least two timing
blocks of 8 locked records within +/-20 ns on each channel in each phase. With the 256-tap bank it
measured one block on each channel (2.72 and 2.19 ns), so each channel logged one error. Every other
check passed: after the change five blocks per channel lay within 4.20 ns, 97 records carried SETTLING
and INVALID, and all 394 records agreed with the model. The test measures 40 records after the end of
settling in each phase. The 256-tap bank's lead of 267 ticks (16.7 ms) and its 135 settling records
end near the servo's lock, which LOCK_COUNT holds back for 16 pulses after the switch to tracking, so
at most 15 of those 40 records could be measured. The timing runs at r = 0 were lengthened to 240
records for LOCK_COUNT and this test was not, so the failure most likely lies in its record count and
not in the design. The run has no grid trace that would show the pulse of lock. Run again on the same
design with 80 records in each phase, the test passed with six blocks per channel before the change and
ten after it, all within 6.79 ns, and it now takes 80 records a phase.

``servo_onset`` was listed as a failure at the former tracking defaults (w0 = 0.045), where the 24 h
drift onset peaked at 19.03 ns against the servo's 18.5 ns share. At the present defaults (w0 = 0.040,
bias limit 3.0 ns) it peaks at 18.28 ns with no lock loss and is no longer listed (timebase.rst gives
the study).

PTP top-level tests
-------------------

The PTP tests run ``tb_btm_dfe`` in PTP mode at 1 ms pulses (``make test-NAME`` or ``make long-NAME``,
``+test=ptp_*``). The testbench drives ``ptp_event_i`` low in every other test. A reference PTP clock
(``btm_ptp_model``) is stepped once a cycle from the top's ports alone: a bus monitor turns each
accepted APB write of PTP_SET, PTP_STEP, PTP_ADDEND, PTP_SYNC, PTP_EVENT_ENABLE and SH_PULSE_PERIOD into
the strobe of the cycle after its access cycle, each PTP_TIME_NS setup cycle into a latch and each
PTP_CAPTURE_SEC_HI read into a pop. The reference writes a capture entry 2 cycles after the first cycle
in which the synchronizer's output is high, the latency that the PTP document gives for the present
unit and that its bench measures. Its origin, the first cycle out of reset, is checked against a
CYCLE_LO read and a latched time read. Every generator pulse of the reference becomes an interval
context for the chain model with the formulas of the grid document (``btm_ptp_grid_model``), so every
record is compared with the model sample by sample, and every capture entry that the host reads is
compared bit by bit with the entry that the reference wrote. At the end of each test every record
received must have been compared with the model.

The network is modelled in the testbench. The master's time is the testbench's true time plus an
offset, with seconds above 2^32 so that the upper seconds words are used. The master sends a Sync every
0.5 ms, and the host sends a Delay_Req 0.1 ms after each Sync arrives. Each frame crosses 1.5 us of
cable with 15 ns rms of Gaussian variation, and the PHY strobe (4 cycles high) marks its arrival or
departure on input 0 or 1. The exchange rate is 32 times the field rate of 16 a second, because a
top-level run covers only tens of milliseconds. The host sets the clock from its first exchange while
the data path is stopped, enables both inputs and writes TIME_SOURCE = 1. The first boundary of the
next second then applies the 1 ms period with RUN clear, its epoch labelled in the 1 ms numbering, and
RUN is applied three pulses later. After each PULSE interrupt the host pairs the capture entries with
its frames (skipping the lost counts), fits the frequency over its first six exchanges and then runs a
PI loop (Kp 0.3, Ki 0.05 a pulse) on the newest exchange with addend writes, a step beyond 20 us, and
PTP_SYNC after 8 exchanges within 40 ns.

The scoreboard keeps its invariants: every interval yields exactly its records with contiguous
indices, the tags follow the epoch, and a pure tone must satisfy its recurrence across every gap-free
run. At a step the label jump that the reference made is handed to the scoreboard, which then checks
the new interval from index 0. Each record's label must be a boundary of the reference clock (for the
epoch of a period change, the same boundary in the new numbering), and HOLDOVER and SLEWING must stay
clear. The tone phase of the settled records is fitted in blocks of 8 against the instants at which the
reference clock reads each tag (the PTP clock's grid, limit +/-20 ns), and that of the locked records
against the master's time of the tag (reported, with a minimum number of blocks). LAST_LABEL at the
epoch of a period change holds the generator's label in the old numbering, as the interface document
defines it, so the tests read it from the next pulse on.

====================  =====  ====================================================================================  ========  =====
Test                  Build  Scenario                                                                              Budget    Tier
====================  =====  ====================================================================================  ========  =====
top_ptp_run_c1        C1 M2  +50 ppm, 0.01 ppm/s, r = 0, 64-tap linear bank, 500 Hz tone, 400 records, host        60 M      long
                             servo, at least 24 locked blocks against the master
top_ptp_run_c2        C2 M2  as top_ptp_run_c1 at -50 ppm on two channels, 200 records, at least 8 locked blocks   34 M      long
top_ptp_steps         C1 M2  running at r = 0: steps of -0.7 ms (q = -1, p = +0.3 ms), +2 ms, -3 ms, +0.7 ms (q =  36 M      long
                             1, p = -0.3 ms), -30 ns and +25 ns, each pending until the next boundary, the
                             reference's label, remainder and step bit against the split, LAST_LABEL, the STEP
                             and PTP_APPLIED interrupts, four label jumps
top_ptp_period        C1 M2  SH_PULSE_PERIOD 3 ms refused (REFUSED_PTP_PERIOD and REFUSED_PTP_GRID); 1 to 4 ms     45 M      long
                             with r from 0 to 4 at n mod 4 = 2 refused (REFUSED_PTP_GRID alone,
                             CONFIG_ERROR_COUNT), then at n mod 4 = 0 with the epoch labelled S x 250 + n / 4,
                             records at r = 4 on the 4 ms labels, no glitch or missed pulse
top_ptp_refusals      C1 M2  while running: PTP_COMMAND, TIME_SOURCE and NEXT_LABEL refused, PTP_SET_NS above      14 M      fast
                             999,999,999, PTP_ADDEND outside 0x70B00000 to 0x71500000 and PTP_STEP beyond +/-1 s
                             with PSLVERR, the limits accepted with the last write of each kind pending (a step
                             of zero applied with PTP_APPLIED and no STEP), an apply armed 3 pulses ahead skipped
                             by a 5 ms step (REFUSED_LATE, CONFIG_ERROR), latched time reads against the
                             reference
top_ptp_capture       C1 M2  the FIFO filled with 16 entries and 3 and 2 events of inputs 0 and 1 lost across an   14 M      long
                             epoch: PTP_STATUS count, PTP_LOST0/1, PTP_LOST interrupt, the counts in the next
                             entry; strobes at the minimum width and spacing (2 cycles high, 2 low) on one input
                             and on both in the same cycles; the records of the new generation from its epoch
top_ptp_reset         C1 M2  a reset while records run and the master's strobes arrive, the first access (ID) in   18 M      long
                             the first cycle after it, the PTP registers at their reset values, TIME_SOURCE
                             refused while stopped with an apply armed, then the host's whole sequence again with
                             records checked
top_ptp_gps_late      C1 M2  GPS mode: NEXT_LABEL written past an armed label refuses the apply (REFUSED_LATE      2 M       fast
                             alone, CONFIG_ERROR, the arm cleared)
top_ptp_drop          C1 M2  stopped: three sets 181 ns before boundaries b, b + 1, b + 2, each written at the     8 M       fast
                             previous pulse, an addend write, then a start armed at L3 = pulse b + 2, which
                             the servo drops: no PULSE, LAST_LABEL, TIMESTAMP, context or start at L3, the
                             apply refused late at L3 + 1 (CONFIG_ERROR counted once), then a start at L3 + 2
                             with its epoch record and records against the model
top_ptp_stale         C1 M2  stopped: three rounds of the reported case, a set 126 to 225 ns before boundaries b   8 M       fast
                             and b + 1, then a set for b + 2 whose access cycle falls in the crossing cycle of
                             pulse L2 = b + 1 or one or two cycles later, and the start for L2 armed two cycles
                             after the set: no start at L2, the apply refused late at the first pulse after the
                             set that the servo takes (CONFIG_ERROR counted once, no records), then a start on
                             the set clock with its epoch record and 8 records without GAP
top_ptp_source_pulse  C1 M2  TIME_SOURCE written two cycles before a pulse of the old source reaches the           8 M       fast
                             registers and APPLY_ARM for that pulse in its cycle, GPS to PTP and PTP to GPS
                             (pulse cycles measured on irq_o): no start or refusal at the pulse, no LOCKED from
                             it, then the apply refused late at the first pulse of the new source
====================  =====  ====================================================================================  ========  =====

Every test passed. The runs below were made on the RTL with the IEEE 1588 time input, before the PTP
pulse withholding and the PAIR_READ sweep guard, except ``top_ptp_drop``, which was run on the RTL with
both, and ``top_ptp_stale`` and ``top_ptp_source_pulse``, which were run on the present RTL. Both of
these fail on the RTL before the register unit ignored stale pulses and pulses of the other source:
``top_ptp_stale`` with the start taken at L2 and then ``ptp_drop_only_stopped`` at the set's pulse,
``top_ptp_source_pulse`` with a configuration started at the pulse of the old source in both
directions and LOCKED set from a timepulse. The six long-tier runs gave the same figures on the present RTL (`Long tier on the final
design`_). The wall times were taken with three runs at a time on a
loaded host (a single run simulates about 90,000 cycles a second).

==================================  ======  ======  =======  ======================================================
Run (make target)                   Result  Wall    Cycles   Figures
==================================  ======  ======  =======  ======================================================
``make long-top_ptp_run_c1``        pass    892 s   46.2 M   400 records (308 locked), 359 tone checks, 449 entries
``make long-top_ptp_run_c2``        pass    428 s   25.7 M   200 records (112 locked), 318 tone checks, 248 entries
``make long-top_ptp_steps``         pass    548 s   27.4 M   217 records, six steps, four label jumps
``make long-top_ptp_period``        pass    728 s   35.6 M   118 records, two refusals, the 4 ms epoch
``make test-top_ptp_refusals``      pass    153 s   10.2 M   49 records, 13 refused writes, one late apply
``make long-top_ptp_capture``       pass    159 s   10.6 M   53 records, two epochs, 5 losses
``make long-top_ptp_reset``         pass    238 s   13.7 M   28 records over two runs
``make test-top_ptp_gps_late``      pass    18 s    1.5 M    one late refusal
``make test-top_ptp_drop``          pass    57 s    4.4 M    one dropped pulse, one late refusal, 8 records
``make test-top_ptp_stale``         pass    90 s    5.3 M    offsets 0, 1, 2, three late refusals, 8 records
``make test-top_ptp_source_pulse``  pass    66 s    3.6 M    both directions ignored, two late refusals
==================================  ======  ======  =======  ======================================================

Tone phase after settling, in ns, per channel (blocks of 8 records, 2 ms each):

=================  =========================================  =======================================
Run                Against the PTP clock's grid (mean, peak)  Against the master, locked (mean, peak)
=================  =========================================  =======================================
top_ptp_run_c1     0.01, 0.07 (45 blocks)                     -0.59, 17.52 (38 blocks)
top_ptp_run_c2, 0  0.01, 0.05 (20 blocks)                     -2.11, 19.12 (14 blocks)
top_ptp_run_c2, 1  0.01, 0.07 (20 blocks)                     -2.05, 18.75 (14 blocks)
=================  =========================================  =======================================

The records lie on the PTP clock's grid to within the chain's rounding. The error against the master
is that of the host's PTP clock, which its PI loop steers from exchanges with 15 ns rms of delay
variation on each path. Over the second half of the exchanges the host's offset was -0.11 ns mean and
11.5 ns rms (24.0 ns peak) in ``top_ptp_run_c1`` and 0.16 ns mean and 13.9 ns rms (30.5 ns peak) in
``top_ptp_run_c2``.

PTP time base bench
-------------------

The bench ``dv/unit/timebase_ptp/tb_btm_timebase_ptp.sv`` runs ``btm_ptp`` and ``btm_timebase`` in PTP
mode at 1 s pulses, connected as in ``btm_dfe``, with the time base's counters feeding the PTP unit. The
PTP clock model (``btm_ptp_model``) runs in step with ``btm_ptp`` and checks every generator pulse and
capture entry. The context model (``btm_ptp_grid_model``) forms the context of every generator pulse as
the time base receives it, and every context is compared bit for bit. The bench also checks the push
within 2,000 cycles, the time base's pulse in the cycle after the generator's, ``lock_lost_o`` and
``step_o`` with each context, and ``servo_status_o`` 100 cycles after it (idle, the context's lock and
FREQ_ERROR from its tick length). The master, network and host models are in
``dv/model/btm_ptp_net_model.svh``.

The clock runs at its nominal period, and the oscillator is a map from local cycles to true time with a
relative offset that changes linearly in true time. Only the cycles around each boundary are simulated,
8,192 to 110,000 before the crossing and 40,960 after it, and 800 around a write that a test places
inside the interval. The cycles in between are left out by a set of the clock to the value that it
would have reached, and the bench offsets its count of local time by the cycles left out. The offset is
a whole number of modulator periods, so that the counters and every position move by whole periods,
and of 256 candidates it takes the one whose set drops the smallest fraction of a nanosecond (at most
62.5 ps, because at the nominal addend only 16 fractions occur). A set discards a pending step, so the
bench strobes the step again after it. Strobes that fall in the cycles left out are stamped from the
clock line with the stamp rule of the PTP document. The same rule gives the model's stamp for every
strobe that the DUT captures.

Every base tick of every interval (16,000 a pulse) is placed at its local position from the context.
That position is read on the clock line of the interval, the clock from its crossing with the addend
and step applied there, extended back when the interval starts before its crossing. The reading must
equal label x 1 s + m x 62.5 us within +/-20 ns, and the largest error is reported. The bench's own
sets are not part of that line. In ``timebase_ptp_ppm`` every tick of an interval with the synchronized
bit is also placed in true time through the oscillator and compared with the master's time of its
tag. The step flags of the ticks are derived from the contexts with the StepSpan rule (64-tap bank),
since the bench has no token generator.

==================  ====================================================================================
Test                Content
==================  ====================================================================================
ppm                 +50 ppm with -0.01 ppm/s, then after a reset -50 ppm with +0.01 ppm/s, 60 pulses each.
                    A master with a cable of 1,234 ns and 15 ns rms on each path sends 16 Sync messages a
                    second (two-step), the host sends a Delay_Req 20 to 60 us after each Sync, sets the
                    clock 150 us off the master's time and runs its servo from there. Two of every 11
                    entries in the cycles left out (a Sync and a Delay_Req) are lost, and the next entry
                    carries both counts
addend              +0.5 ppm (ADDEND + 5,243) written 0.9 s, 0.5 s, 0.1 s, 5,000 cycles, 3, 2 and 1 cycle
                    before a crossing, in the crossing cycle, and 1 and 200 cycles after it, each with two
                    quiet intervals after it. The addend in force and that of the pulse against the rule
                    (two cycles ahead of the crossing or the next crossing) for every interval
step                steps of -1 s, -0.6 s, -30 ns, +30 ns, +0.6 s, +1 s, -0.5 s and +0.5 s, written 0.5 s,
                    2 cycles, 0.1 s and 1 cycle before a crossing, 0.9 s, 3,000 and 2 cycles before one and
                    1 cycle after one. The label jump of 1 + q with q from the step split, the step flag of
                    every context, and PTP_SYNC set before the first step, cleared with it (one
                    ``lock_lost_o``) and set again with the fourth
source              ``time_source_i`` back to GPS in the cycle of a generator pulse and in the cycle after
                    it: the pulse, taken on the old source, still reaches ``pulse_valid_o`` with
                    ``pulse_ptp_o`` set and forms its context
==================  ====================================================================================

The host model pairs every capture entry with its frame by the lost counts, and the bench checks each
pairing. Once a pulse it averages the offset and path delay of the exchanges completed since the last
pulse and drops those taken across a step. Two averages under one addend give the frequency, which it
writes together with a step of the offset expected at the next boundary when that exceeds 20 us. From
then on a PI servo (0.7 /s on the offset, 0.25 /s^2 into the integral) writes PTP_ADDEND every pulse. It
acts on the offset expected at the boundary where the write takes effect, from its own frequency
estimate and the corrections in force, because a write waits for the next boundary. It steps when the
offset exceeds 20 us and sets PTP_SYNC after four pulses within 250 ns.

==================================  ======  ======  =======  ===============================================
Run (make target)                   Result  Wall    Cycles   Figures
==================================  ======  ======  =======  ===============================================
``make test-timebase_ptp_ppm``      pass    27 s    12.6 M   120 contexts, 1,888,000 ticks within 0.131 ps of
                                                             the PTP clock, 231 DUT captures and 1,205 stamps
                                                             in skipped cycles, every entry paired after 198
                                                             losses (88 entries with losses of both inputs)
``make test-timebase_ptp_addend``   pass    7 s     3.4 M    32 contexts, 496,000 ticks within 0.028 ps
``make test-timebase_ptp_step``     pass    8 s     4.2 M    26 contexts, 400,000 ticks within 0.001 ps, 8
                                                             stepped contexts with the expected jumps
``make test-timebase_ptp_drop``     pass    1 s     0.1 M    40 rounds of three sets 181 ns before
                                                             boundaries: 120 generator pulses, 40 dropped by
                                                             the servo's inbox, the other 80 shown to the
                                                             registers, each with its own context in order
==================================  ======  ======  =======  ===============================================

Every context was pushed at most 487 cycles after its generator pulse, which came at most 10 cycles after its crossing.
Against the master, the ticks of the synchronized intervals of ``timebase_ptp_ppm`` were (ns):

==========  ===========  ===========  ================================  ===============================
Oscillator  PTP_SYNC     Last offset  All synchronized intervals        From interval 30 on
==========  ===========  ===========  ================================  ===============================
+50 ppm     interval 11  -94.6 ns     82.1 mean, 84.0 rms, 134.5 peak   80.7 mean, 81.2 rms, 100.0 peak
-50 ppm     interval 7   84.6 ns      -84.4 mean, 85.1 rms, 128.5 peak  -84.2 mean, 84.5 rms, 103.2 peak
==========  ===========  ===========  ================================  ===============================

The mean is the lag of the host's PI servo behind the drift. A drift of 0.01 ppm/s (10 ns/s^2) held by an
integral gain of 0.25 /s^2 leaves about 40 ns, and the wait of each write for the next boundary
roughly doubles it. The scatter about the mean is a few ns. A host servo that follows the drift would
remove the mean, which belongs to the host's software and not to the block (grid.rst, PTP error budget).

Two faults put into a stand-in of the time base were each found: the remainder pc left out of the
position (``timebase_ptp_step``, contexts and ticks 400 ms off) and the tick length taken from the
addend of the previous pulse (``timebase_ptp_addend``, ticks 20 ns off the PTP clock 40 ms into the
interval).
