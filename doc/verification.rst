Verification
============

The top-level testbench ``tb_btm_dfe`` drives ``btm_dfe`` through its ports only. Modulator models feed
the bitstream inputs, a timepulse model drives ``timepulse_i``, an APB host configures the block and an
AXI4-Stream sink takes the records. Every record is checked twice: by a scoreboard of the invariants of
the specification, and sample by sample against a transaction-level model of the chain. The model and
the tests were written from the documents in ``doc/`` without reading the RTL. Unit testbenches, which
the designers wrote for their own units, are described in the unit documents.

Testbench
---------

The testbench is plain SystemVerilog (classes, interfaces and tasks) and runs under Verilator 5.052 with
``--timing`` and ``--assert``. All bound checkers of the units in ``rtl/btm_dfe.f`` are compiled in.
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
                       front end, fed with the sampling edge of every rise. It tells the model in
                       which cycle an armed apply takes effect.
APB host               read, write and check tasks with the expected PSLVERR of each access
AXI4-Stream sink       random or scheduled backpressure, payload stability and tvalid checks,
                       record assembly and parsing of every field of the record format
scoreboard             invariants listed below
model                  bit-exact transaction-level model of the chain, below
=====================  ==========================================================================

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
* combiner (``pair.rst``) with the pair loop absent: A alone with the pair-settling bit, B alone while A
  is unstable, restart to A when a stored unstable flag clears, and the A-only pass-through when M = 1;
* final filter (``final_fir.rst``): exact 56-bit accumulation, linear phase from the loaded half, rounding
  with ties upward, saturation, flags over the window, and the bank of the input's generation;
* framer (``framer.rst``): records numbered from the epoch, N per label, the EPOCH flag, and
  SettleChain(r) + 128 = 145 settling records after each epoch.

``tb_selftest`` checks the model's stages against the properties the documents state: the droop
result equals the exactly rounded sum on 96 % of random full-scale windows and is never more than one
LSB away, the halfband results stay within 0.6 LSB of the exact sum, and the sinc equals the direct
convolution of the +1/-1 bits.

The model compares every sample and every status byte of every record. A record is matched to the
model's output by its configuration and its place counted from the epoch, so a dropped record only
skips outputs.

Invariants
----------

The scoreboard checks on every record:

* the layout (beat count, ``tkeep``, ``tlast``, format, channel count, zero fields, sign extension);
* tags contiguous from the epoch, with exactly N = 4 x period / 2^r records per label and the label of
  the commanded pulse on the epoch record;
* the gap flag together with a nonzero gap count, and the tags advanced by exactly that count;
* the EPOCH flag on the first record of a generation only, and the rate and generation fields;
* SETTLING set on exactly the first 145 records of each generation;
* no sample lost or repeated: once a channel's window holds only steady-state data (17 + L/2 records
  after the epoch), each pure-tone channel must satisfy x[n] - 2 cos(wT) x[n - 1] + x[n - 2] = 0 within
  1e-4 of the tone amplitude on every gap-free run. A lost or repeated sample breaks it by several
  percent.

The register side is checked where a test makes it observable: ACTIVE0 and ACTIVE1 after each apply,
GAP_COUNT against the gap counts in the records, CONFIG_ERROR_COUNT and the interrupt status after a
refused apply, COEF_ADDR and COEF_CRC_ACTUAL after a load (CRC-32 of IEEE 802.3 over the 32-bit words,
least significant byte first), GLITCH_COUNT, MISSED_COUNT, INSTABILITY_COUNT and INSTABILITY_LAST, and
ERROR_INFO at the end of every test.

Two watchdogs end a run with ``$fatal``: the cycle budget of the test, and a record timeout of 4 M cycles
while records are awaited.

Reset checks
^^^^^^^^^^^^

Every test starts with a reset in which an APB read is held in its access phase. While ``rst_n`` is low
and until the synchronizer has released, ``pready``, ``pslverr``, ``tvalid``, ``tlast``, ``irq_o`` and
``prdata`` must be zero, and the modulator clocks, ``mod_rst_o`` and ``test_dac_o`` low. The first access
(a read of ID) starts in the first cycle after the release. ``top_reset`` repeats this in the middle of
a record on the stream.

Tests
-----

Tests are registered in ``dv/tb/top.mk``. ``make test-NAME`` runs one, ``make test`` runs the fast tier
with the rest of the suite, and ``make test-long`` runs the long tier. Every test applies its first
configuration at the first pulse after reset, so the data path starts from the clearing sweeps. Tones
are at 37 Hz x (1 + 0.37 c) / 2^r for channel c, 0.25 of full scale unless stated, and pulses are at
1 ms (2 ms at r = 3 and 4 ms at r = 4). Wall times were measured on an 8-core host with other jobs
running.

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
       that ``mod_clk_a_o`` rises at phase 0 of the time base
     - 6 M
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
     - 8 M
     - 83 s
     - fast
   * - top_rate3
     - C1 M2
     - r = 3 at 2 ms pulses, 64-tap linear, 8 records
     - 10 M
     - 96 s
     - fast
   * - top_rate4
     - C1 M2
     - r = 4 at 4 ms pulses, 64-tap minimum phase, 5 records
     - 14 M
     - 118 s
     - fast
   * - top_lin256_c2
     - C2 M2
     - 256-tap linear, tone at 0.55 of full scale so pre-added pairs exceed 24 bits, 40 records
     - 8 M
     - 73 s
     - fast
   * - top_min256_c2
     - C2 M2
     - 256-tap minimum phase, phase offset 399, capture cycles 399 (A) and 0 (B), 40 records
     - 8 M
     - 67 s
     - fast
   * - top_c5
     - C5 M2
     - odd channel count (short last beat), 50 % ready, 30 records
     - 8 M
     - 50 s
     - fast
   * - top_m1_c3
     - C3 M1
     - one modulator per channel, 64-tap minimum phase, 30 records
     - 8 M
     - 47 s
     - fast
   * - top_reconfigure
     - C1 M2
     - epochs: r 0 to 2 (phase 0), back to 0 with bank 1 (256-tap minimum phase, phase 399), r = 1,
       back to r = 0 and bank 0
     - 24 M
     - 145 s
     - fast
   * - top_backpressure
     - C2 M2
     - 30 % ready, then a stall of 38 records that overflows the FIFO, then a second overflow with
       an epoch and a bank switch inside it; gap flags, counts and GAP_COUNT
     - 24 M
     - 164 s
     - fast
   * - top_crc
     - C1 M2
     - bank 1 loaded with a wrong CRC, apply selecting it refused (configuration kept, counter,
       interrupt), an apply of r = 3 at 1 ms pulses (half a record per pulse) refused, writes to the
       active bank refused, reload and a working switch, PSLVERR on an unmapped address and a
       read-only register
     - 14 M
     - 92 s
     - fast
   * - top_unstable
     - C2 M2
     - automatic reset on, A of channel 0 stuck, then B of channel 0 oscillating; detection,
       reset pulse width, combiner fallback and restart, unstable status, counters
     - 24 M
     - 135 s
     - fast
   * - top_reset
     - C1 M2
     - reset in the middle of a record on the stream, then a full restart
     - 12 M
     - 29 s
     - fast
   * - top_timepulse
     - C1 M2
     - four glitches 100 us after true pulses and one dropout, then four dropouts in a row
       (holdover at the third stand-in, return confirmed by spacing); records stay contiguous,
       GLITCH_COUNT, MISSED_COUNT, TIME_STATUS and LAST_LABEL against the time base model
     - 24 M
     - 146 s
     - fast
   * - top_ppm_plus
     - C1 M2
     - oscillator at +50 ppm with 0.01 ppm/s drift, 15 ns rms jitter, 60 records
     - 12 M
     - 94 s
     - fast
   * - top_ppm_minus
     - C1 M2
     - oscillator at -50 ppm, 15 ns rms jitter, 60 records
     - 12 M
     - 90 s
     - fast
   * - top_c4
     - C4 M2
     - 256-tap linear at r = 0, 170 records, past settling with the tone checks
     - 30 M
     - 321 s
     - long
   * - top_c16
     - C16 M2
     - 256-tap linear at r = 0, 170 records, past settling with the tone checks
     - 30 M
     - 355 s
     - long
   * - top_c128
     - C128 M2
     - full channel count, 256-tap minimum phase, 20 records
     - 8 M
     - 116 s
     - long
   * - top_rate3_settled
     - C1 M2
     - r = 3 with a 256-tap bank past settling (150 records)
     - 130 M
     - 2,082 s
     - long
   * - top_rate4_settled
     - C1 M2
     - r = 4 with a 64-tap bank, 60 records, tone checks once the chain has refilled
     - 105 M
     - 1,869 s
     - long
   * - top_precision
     - C1 M2
     - r = 0, 256-tap linear, tone at 0.5 of full scale, 400 records dumped with the modulator
       bits for the reference script
     - 45 M
     - 1,068 s
     - long

Simulation speed
----------------

Speed was measured with the same 12-record run (r = 0, 64 taps) at three channel counts, three runs in
parallel on the 8-core host at a load of about 15. The design dominates the cost (about a third of the
time is in its sequential logic), and the testbench does its per-cycle work in static processes, since a
coroutine resumed every cycle costs about 10 %.

=========  =====================  ========================
C (M = 2)  Cycles per wall second  Wall time of 1 ms signal
=========  =====================  ========================
1          82,000                 5.0 s
4          79,000                 5.2 s
128        51,000                 8.0 s
=========  =====================  ========================

Under a heavier load (about 25) the same binaries ran at 24,000 to 45,000 cycles per second. Every
output instant costs 102,400 x 2^r cycles, and a new configuration is flagged settling for 145 records,
so a run past settling takes 15 M cycles at r = 0 and 123 M cycles at r = 3. The fast tier therefore
checks r = 1 to 4 bit-exactly on records that are still settling, keeps C = 128 and the runs past
settling at slow rates in the long tier, and checks the settling count at r = 0 (``top_c4``,
``top_c16``) and r = 3. The fast tier ran in 6 min 16 s on 8 cores, its four builds included, and 26
minutes of CPU. The long tier's longest test took 35 minutes at a load of about 25.

Double-precision reference
--------------------------

``scripts/btm_chain_ref.py`` reads the dump of ``top_precision`` (``+dump=FILE``: parameters, the final
filter, the tones, every modulator bit and every record), runs the cascade in double precision with
``upfirdn`` and the coefficients of ``rtl/btm_coef_pkg.sv``, aligns it to the records by least squares,
and reports the rms deviation in 0 to 0.45 fs in dBFS against the -135 dBFS target. It also fits the
amplitude and phase of each tone against the time tags of the records. ``make test-long`` runs it after
the simulation.

================================  =========================================
Quantity (top_precision, r = 0)   Result
================================  =========================================
passband deviation                -149.9 dBFS rms, against -135 dBFS
tone amplitude                    0.500000 of 0.500000
records behind their tags         17,183 us (modulo the 27 ms tone period)
================================  =========================================

The records lag their tags by the whole delay of the chain, because nothing compensates it until the
resampler and the grid delays exist.

Not covered
-----------

The servo, the resampler, the pair loop and the test unit are not built, so the timing target (tone
phase within 20 ns of the grid), the pair-loop target and the corner cases that need them (holdover
return at the step threshold, two or no resampler inputs at a rate change, a modulator unstable during
pair convergence) have no top-level test yet. Records carry zero time-base flags in this build, and
the tone phase fitted by the script shows the uncompensated delay of the chain.

Known failures
--------------

``top_smoke`` fails its check that ``mod_clk_a_o`` rises at phase 0 of the time base: after the
power-on reset the first rise comes one cycle later than the modulator interface document states,
and after a reset in mid-traffic the counter origin that TIMESTAMP_LO gives moves one cycle earlier
for the same ``rst_n`` sequence. Every other check of the fast and long tiers passes.

With some power-up states (``+verilator+seed+5``, for one) the reset synchronizer's output starts low,
so no asynchronous reset acts before the first clock edge and the unit checkers fail on the
unreset values at that edge. The regression uses the Makefile's default seed, where this does not
happen.
