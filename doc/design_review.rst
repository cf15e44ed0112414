Design review
=============

The plan was reviewed before design work, with nothing but the requirements and the plan to go on.
Each finding below is a failing case that the review could show, the fix now in the design, and the
test or run that covers it. A second review of the plan added the cases R1 to R5. The cases R6 to R12
were found while the servo, the token generator and the resampler were designed, and R13 to R15 while
the pair estimator and the test unit were integrated and the servo was tuned. R16 to R22 were found in
verification and synthesis of the integrated design. R23 to R27 concern the grid that follows the
servo's drift within each interval. R23 was found by measurement, and R24 to R27 by a review of the grid
document, given only the requirements and that document, before the RTL of the change was written. R28
to R31 were found by a review of the design against the interface document and the constraints, and
R32 in the repair of R30.
Where the covering test does not exist yet, the row says so.

Tests run by ``make test`` and CI (the fast tier) are named without a tier. A test that runs only in
the long tier (``make test-long``) is marked "long tier" where it is named.

Severity is High where records would carry wrong data or wrong time without a flag, or the data path
would hang, and Medium where a target or a budget would be missed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - H6 and final filter delays held as fixed local periods put every record 13.5 us off its tag at
       +50 ppm, 4 ms and 256 taps.
     - High
     - Grid delays (H6, bank delay, group delay) are kept in ticks and converted through the estimated
       tick length. Local delays stay local.
     - ``top_timing_p50_r0_l64``, and in the long tier ``top_timing_m50_r0_l64``,
       ``top_timing_p50_r0_l256`` and the other ``top_timing_*`` runs. They fit the tone phase against
       the true grid instants at +/-50 ppm, with 64-tap banks at r = 0 to 4 and 256-tap banks at r = 0
       and 2 (verification.rst), each with the grid's own error traced beside the tone fit.
       ``resampler_delays`` checks the group-delay conversion bit-exactly, and the servo bench measures
       the grid at 1 s pulses (rows 10 and R3).
   * - 2
     - One servo state for all ticks tags the last ticks of an interval with the next pulse's label.
     - High
     - Interval context FIFO popped after the interval's last projected tick.
     - ``token_rate0`` to ``token_rate4`` (every tag against the model, the shortest legal pulse period
       at every rate, both bank lengths), ``token_deep`` (the deepest lead, 1 ms pulses at r = 2),
       ``token_overrun`` (the context FIFO filled to its 128 entries), and every top-level test, whose
       scoreboard checks the label and index of each record. At the top level the 256-tap bank runs at
       1 ms pulses in the ``top_timing_*_r0_l256`` and ``top_timing_*_r2_l256`` runs (long tier).
   * - 3
     - The halfband engine feeds its own bounded queue and hangs at r = 1, C = 128, M = 2.
     - High
     - Every job reserves its output slot before it starts, recirculated jobs go first, and H6 jobs
       are admitted only when their output has room.
     - ``halfband_s256_r0`` to ``halfband_s256_r4`` (S = 256, every rate, output stalls) and
       ``halfband_s256_bound_stall`` with the job-conservation and progress assertions of the halfband
       checker. The SymbiYosys proof of the arbiter is in ``make formal`` (formal.rst).
   * - 4
     - A capture cycle before B's own edge places B 976 ns off.
     - High
     - Capture cycles count from each group's own edge, the edge number travels with the bit, and
       words pack on each group's own boundary.
     - ``modif_capture_*`` (every capture cycle with phase offsets 0, 200 and 399),
       ``modif_offset_*`` (offset changes in mid-run), ``top_min256_c2`` (offset 399, capture
       cycles 399 and 0, records bit-exact against the model), and in the long tier the twelve
       ``top_capture_*`` runs (phase offsets 0, 1, 200 and 399, capture cycles (0, 399), (399, 0)
       and (200, 200) of A and B): the tone fitted on A alone and, after A is stuck, on B alone
       must agree within 0.5 ns, with the trim readout within 2 ns of zero. All twelve pass, with B
       within 0.073 ns of A (verification.rst).
   * - 5
     - Two symmetric samples at -3 dBFS sum beyond 24 bits in the linear-phase final filter.
     - High
     - The pre-added pair keeps 25 bits, and the lane has one extra partial-product row.
     - ``final_fir_lin256_tone_c1`` (tone at -1 dBFS), ``final_fir_extreme_c3`` and, in the long tier,
       ``top_lin256_c2`` (pairs beyond 24 bits, bit-exact at the top level).
   * - 6
     - Local stages switching at the pulse feed new-configuration samples to old ticks.
     - High
     - Local stages switch after the last old tick, and a generation bit travels with every sample.
     - ``local_cfg_switch`` (switch only after the old generation's last tick), ``modif_switch_*``
       (first word of a generation at the switch for every capture cycle and offset) and
       ``top_stop_bank`` (stop and restart at the top level). In the long tier ``local_cfg_random``,
       ``top_reconfigure``, ``top_rate_epoch_two`` and ``top_rate_epoch_none`` (rate changes, records
       against the model) and ``top_stop_protect`` (stop and restart). No rate change runs at the top
       level in CI.
   * - 7
     - The final filter takes one channel per 128 cycles, so a tick backs up into the holding buffer.
     - High
     - Input buffer of one sample per channel, and a stated ready-low bound for every engine, each
       checked by an assertion in the unit's checker.
     - ``final_fir_budget_c128`` and ``final_fir_stress_c128`` (C = 128, 256 taps),
       ``halfband_s256_bound_stall``, ``modif_backpressure_c128`` and ``modif_overrun_c128``. At the
       top level ``top_c128_short`` runs C = 128, M = 2 for 4 records, and ``top_c128`` runs 20 records
       in the long tier (verification.rst). Both use the 256-tap minimum-phase bank, so the 256-tap
       linear bank at C = 128 runs only in the final filter's bench.
   * - 8
     - The combiner averages A and gB before the pair loop has converged.
     - High
     - Channels start with A alone and the pair-settling bit, and enter the average through a crossfade
       once converged.
     - ``pair_c1`` and ``pair_c5`` (start on A, fallback to B, crossfade arithmetic, disagreement),
       ``pair_lms_unstable``, and in the long tier ``top_unstable``, ``top_pair_unstable`` (B flagged
       while the trim converges, trim frozen, restart, A lost, no step in tone phase or gain),
       ``top_pair_crossfade`` (at most 0.15 ns, one LSB, from A alone) and ``top_pair_low_energy``
       (signal below the energy threshold at start-up, no update).
   * - 9
     - A holdover return just under the step threshold is slewed for seconds with no flag.
     - Medium
     - Slewing flag and no lock while the remaining slew exceeds the slew limit.
     - ``servo_return`` (returns 9.9 us and 10.1 us off with a 10 us threshold: slewed at the programmed
       rate with the slewing flag, or stepped with the step flag and interrupt), ``top_holdover_under`` and
       ``top_holdover_over`` in the long tier (record flags).
   * - 10
     - The servo budget leaves only 2.56 sigma, and the triangular drift test peaks at 132 ns.
     - High
     - Fixed bounds plus 3.5 sigma, interval-mean tick length, jerk-limited drift onset.
     - ``servo_onset``, and in the long tier ``servo_noise`` and ``servo_dropouts``, run at 1 s pulses
       for hours of simulated time with +/-50 ppm, 0.01 ppm/s and 15 ns of jitter. The loop noise is
       3.77 ns rms against 4.4 ns, and the peaks from lock are 16.93 ns (15.84 ns with dropouts)
       against the servo's 18.5 ns share. The 24 h onset peaks at 18.28 ns (see R3).
   * - 11
     - Halfbands of 11 and 23 taps reach only about 100 and 117 dB.
     - Medium
     - H1 to H5 at 19 taps and H6 at 31 taps.
     - ``make coef-check`` runs the generator, which reports at least 140.9 dB of alias rejection at
       every rate (response.rst). ``top_alias_r0`` (long tier) puts a tone in the alias band of each
       stage at r = 0 and finds the residuals 137.1 to 142.7 dB below the tone, with the floor of the
       records 143.2 to 143.6 dB below it (verification.rst). ``top_alias_r4`` (long tier) does the
       same at r = 4 over 64 records. It finds 139.8 to 142.9 dB on the bands of one channel, at the
       floor of its fit, and no residual on the other.
   * - 12
     - A sweep of every rate at 256 taps would exceed the ten-minute tier.
     - Medium
     - Cycle budget per test, slow rates with 64 taps in the fast tier, long runs in ``make
       test-long``.
     - ``top_rate3_settled`` (r = 3, 256 taps) and the other slow-rate runs are in the long tier, each
       bounded by its cycle budget. Measured wall times per test are in verification.rst. CI is not
       within its time: ``.ci/run`` takes about 72 minutes on two cores against the half-hour aim
       (verification.rst, CI time).
   * - 13
     - Wide one-cycle accumulators and a 64-bit counter whose registered carry is read 2^32 low.
     - Medium
     - Carry-save accumulators, a two-stage interpolation multiply and a look-ahead carry counter.
     - ``timebase_wrap`` (counter across the half wrap) with the every-cycle increment assertion, and
       the timing runs in synthesis.rst, including the resampler's trial synthesis (two-stage
       interpolation multiply, carry-save accumulation, 871 ps of setup slack at full size).
   * - R1
     - A change to a configuration with a shorter lead makes new ticks whose inputs were never made in
       the new configuration, and most of those records carry no settling flag.
     - High
     - Rule for the resampler: mark invalid every output whose window precedes the first
       new-generation input, hold settling until every downstream window is valid, and pace catch-up
       ticks by the record FIFO's room (overview.rst).
     - ``resampler_generation`` (catch-up pacing, INVALID outputs before the first complete input),
       ``top_bank_shorten`` (long tier, 256 to 64 taps at the top level, with INVALID and SETTLING
       records and N records per interval) and the SETTLING rule of grid.rst, which the framer holds
       for L / 2 + 7 records at least (``framer_*``).
   * - R2
     - After a long holdover the returning pulses lie outside the acceptance window and are ignored
       for ever.
     - High
     - In holdover the window does not apply. A pulse at any phase is a candidate, and the next pulse
       at the expected spacing confirms it and re-anchors the time base.
     - ``timebase_holdover`` (return 0.37 of a period away from the prediction), ``servo_drift_stop``
       (drift stops in a ten-minute holdover, return stepped) and, in the long tier,
       ``timebase_servo_return`` (the same through the time base at 1 kHz pulses, stepped and slewed).
   * - R3
     - A third-order loop tuned for the noise budget cannot follow the onset of a 0.01 ppm/s drift
       within its 1 ns share, and it stays locked far outside 20 ns.
     - High
     - The drift onset to be covered is stated (timebase.rst), the gains are set against it, and lock
       is cleared back to the wide gains when the filtered phase error shows a tracking bias.
     - ``servo_onset`` (24 h onset up to 0.01 ppm/s): no lock loss, peak 18.28 ns within the servo's
       18.5 ns share (timebase.rst).
   * - R4
     - Between the check at the pulse and the filter's switch to the new bank, a host write can
       corrupt the bank in use or the bank just checked.
     - High
     - From the apply until the framer has started a record of the new generation, both banks are
       protected, and the resampler prototype counts as running until the last old tick.
     - ``regs_apply`` (protection through a transition), ``regs_prototype`` (protection while the local
       stages still run), and in the long tier ``top_crc`` (writes to the active bank refused) and
       ``top_stop_protect`` (writes refused in the window after a stop, then a reload).
   * - R5
     - Lock is reported with up to 20 ns of slew left, which alone uses the whole timing target.
     - Medium
     - The slew limit default is 0.8 ns, inside the 20 ns budget (timebase.rst).
     - ``servo_return`` (lock and slewing flag change only below the slew limit), ``regs_servo``
       (SLEW_LIMIT above 0.8 ns refused).
   * - R6
     - The slot edge comes on average half a cycle after the true pulse, which biases every grid position
       by 1.2 ns.
     - Medium
     - The pulse position is taken half a cycle before the slot (grid.rst).
     - ``servo_noise`` (long tier, mean error), and the top-level tests, whose records match the model
       only with the correction.
   * - R7
     - At a positive offset the stand-ins fall behind the true pulses, so after a few seconds of
       holdover the confirming pulse comes after the stand-in of its own second, is counted as the next
       interval and steps the grid by a whole second.
     - High
     - A confirming edge less than half a period after the last stand-in is a late return. It starts
       no interval and only corrects the servo's phase (grid.rst).
     - ``timebase_return``, ``servo_late_return`` and ``servo_dropouts`` (long tier), with no step in
       any run.
   * - R8
     - After a start or a switch to a longer lead the first resampler windows are complete, so no record
       is INVALID while H6 and the final filter still refill from cleared windows.
     - High
     - SETTLING is held for at least L / 2 + 7 records of a generation (grid.rst).
     - ``framer_*`` (random spans against the model) and every top-level test (SETTLING against the model).
   * - R9
     - Two applies before the local stages follow the first one flip the generation bit back, so the local
       stages never see the second configuration.
     - High
     - A transition lasts until the local configuration has followed the apply, and applies and group
       delay writes are refused during it.
     - ``regs_apply`` and ``regs_group_delay`` (refusals during a transition), ``top_reconfigure``
       (long tier).
   * - R10
     - A stop and a start on the same generation bit leave the resampler's input counts running from the
       old start, so the new start's first ticks use old inputs.
     - High
     - Counts restart when the generation's start period changes, and tokens of a finished generation
       wait for a new start period (grid.rst).
     - ``resampler_restart`` and ``resampler_restart_c3m1``, ``top_stop_protect`` (long tier).
   * - R11
     - The tracker spaces stand-ins by the nominal pulse period, so above about 33 ppm two missed pulses
       move the prediction out of the 100 us window and end in holdover.
     - Medium
     - Once the servo tracks, stand-ins and the acceptance window are spaced by the servo's estimate of
       the pulse period (grid.rst, Pulse spacing).
     - ``timebase_servo_missed`` (two pairs of missed pulses at +50 ppm, 48-cycle window, no holdover)
       and ``servo_dropouts`` (one holdover per 30 s gap). Both run only in the long tier.
   * - R12
     - After a late return the next context slews the correction from the start of the interval that the
       stand-in began, so the grid jumps by up to the pulse period times the slew rate (100 ns at 1 s
       pulses) at the next pulse. The records carry SLEWING there.
     - Medium
     - The late return hands the next context the slew of the stand-in's context decayed to the end of
       its interval, so the grid is continuous at the next pulse.
     - ``servo_late_return`` (jump at the next pulse checked, -2.39 ns), ``top_holdover_late`` (long
       tier, late return at the top level, records bit-exact).
   * - R13
     - The resampler read B's pair trim in whatever cycle it computed a tick, while the estimator runs
       behind it by a number of ticks that depends on the backpressure of the sink, so the same input
       gave different records under different AXI timing.
     - High
     - The estimator publishes its trim once per block of 16 pair ticks into one of two slots, and the
       resampler's tick m reads the value published at the end of pair block floor(m / 32) - 2. The
       resampler's lead over the estimator is bounded below 16 ticks and asserted (pair.rst, grid.rst).
     - ``pair_lms_lead`` and the random leads of every ``pair_lms_*`` test, the lead assertion in every
       top-level test, the top-level pair tests against the model.
   * - R14
     - The test unit loaded the injected value of word k at the end of period 16k - 2, but the sinc takes
       word k after its completion in period 16k + 15, so every injected sample carried the value of the
       next word (15.6 us early).
     - Medium
     - Word k is prepared in period 16k + 14 and loaded at its end (test.rst), so the sample of word k
       carries the value of word k and TEST_START names the first injected word.
     - ``top_test_pulse``, and in the long tier ``top_test_step`` and ``top_test_sine`` (bit-exact
       against the model, tone phase within 0.2 ns of the word instants).
   * - R15
     - The servo declared lock at the first pulse within the settle limit, while its frequency estimate
       could still be several ppm off and a return had just slewed out one pulse's jitter, so records
       marked locked were up to 36 ns off at 1 s pulses.
     - Medium
     - Lock is held back for LOCK_COUNT accepted pulses after every entry into tracking (256 at 1 s
       pulses), and a return never locks at its own context.
     - ``servo_return`` (assertion on the return), and in the long tier ``servo_noise``,
       ``servo_dropouts`` and ``servo_khz``.
   * - R16
     - The resampler recognized a new start of a generation by a change of its start period. A start a
       whole multiple of 2^32 modulator periods (about 70 minutes) after the previous start of the same
       generation reports the same period, so the generation stayed closed and its tokens waited for
       ever.
     - High
     - The local switch strobes ``gen_start_o`` for the generation it starts. The resampler restarts
       that generation's counts on the strobe and opens it with the first input after it (resampler.rst,
       grid.rst). Start periods are no longer compared.
     - ``resampler_wrap`` (restart with the same start period, hangs on the old design),
       ``resampler_restart``, ``resampler_restart_c3m1``, ``top_stop_protect`` (long tier).
   * - R17
     - Under sinc backpressure of more than 5,180 - C - 2S cycles in the round of word k (4,540 at
       C = 128, M = 2, while the modulator interface allows 4,588), the sinc took the late streams of
       word k after the test unit had loaded word k + 1, so the neighbouring word's injected value and
       mask were applied with no flag.
     - Medium
     - Every modulator word carries bit 0 of its word number. The test unit holds word k in slot
       k mod 2 from the end of period 16k + 14 through period 16k + 46, and the sinc reads the slot of
       the word it takes, which allows a stall of 11,580 - C - 2S cycles (test.rst).
     - ``test_stall_s256`` (stall of 4,588 cycles) and ``test_stall_4541_s256`` (both fail on the old
       design), the ``modif_*`` parity check, ``top_test_pulse``, ``top_test_sine`` (long tier).
   * - R18
     - The energies P and Pd that normalize the pair estimator's updates started at zero after reset, at
       a run start and after a flagged pair, so the first updates were many times too large and piled up
       behind the publication delay. The trim peaked at 734 ns for a 300 ns skew with the steps of
       ``top_pair_short``, and at -529 ns for -300 ns at the default steps.
     - Medium
     - A 16-bit age per channel is cleared with the energies at every start. The first pair with a full
       history seeds P and Pd, they are then smoothed with a shift of min(energy_shift, log2 of age),
       and no update is made before age reaches 2^energy_shift (pair.rst).
     - ``pair_lms_startup`` (r = 0, fails on the old design at -529 ns) and ``pair_lms_startup_rate4``
       (r = 4), skews of +300 and -300 ns, peak within 1.1 times the skew. ``top_pair_start`` reads the
       trim after each of the first 240 pair ticks against the model at the top level, and
       ``top_pair_short`` (long tier) runs the steps of the failing case.
   * - R19
     - After a stop, a reload of the stopped final-filter bank was guarded only by a software rule (wait
       for RECORD_COUNT), and the interface document said that the stopped generation's samples still
       reach the final filter.
     - Medium
     - The stopped bank stays protected (STATUS bit 1 and bit 5 or 6) until the local stages have
       stopped. In that window a write or select of it gets PSLVERR and has no effect, and an apply is
       refused with REFUSED_TRANSITION. The final filter drops its buffer, job and lane at the stop, so it
       reads no bank once RUN is clear (interface.rst, final_fir.rst).
     - ``regs_stop_bank``, the checker's ``a_stop_bank_protected``, ``top_stop_bank``,
       ``top_stop_protect`` (long tier).
   * - R20
     - TIMESTAMP_LO and TIMESTAMP_HI read on either side of a pulse whose timestamp has another upper
       half gave a 64-bit value mixed from two pulses.
     - Medium
     - A TIMESTAMP_LO read latches the upper half into TIMESTAMP_HI (interface.rst).
     - ``regs_time`` (pulses on both sides of a carry, a pulse between the two reads, and the CYCLE
       pair across a wrap of the low half), ``top_regs_bus``.
   * - R21
     - A WINDOW at or above a third of the pulse period was accepted, so the acceptance windows of
       successive pulses could overlap and glitch rejection failed.
     - Medium
     - A WINDOW write above 131,071 cycles (320 us, below a third of the shortest period at -50 ppm)
       gets PSLVERR and has no effect.
     - ``regs_time``, ``regs_apb_random``, the checker's ``a_window_legal``, ``top_regs_bus``.
   * - R22
     - After detailed placement at full size the path from ``paddr`` into the group delay read failed
       setup by 267 ps, because the address ran through the decode and a wide read multiplexer in the
       setup cycle.
     - High
     - The address and its decode are registered in the setup cycle, and the read multiplexer and the
       group delay RAM take only registered values. Register reads take one wait state and GROUP_DELAY
       reads two (interface.rst).
     - ``regs_apb_protocol`` (wait states), the registers' bench and proof, ``top_regs_bus``. The
       full-size ``make synth SYNTH_STAGES="floorplan place"`` of the present RTL ends detailed placement
       with 84 ps of setup slack at WC, its worst path in the pair estimator (synthesis.rst, Whole
       design). The register unit's layout (``make pnr UNIT=btm_regs``) meets setup at WC with 90.2 ps
       (synthesis.rst, Unit layouts).
   * - R23
     - The grid drew each pulse interval as a chord with the interval-mean tick length, while the servo
       holds a drift. At 0.01 ppm/s and 1 s pulses the grid lay up to 1.25 ns off the servo's curve in
       mid-interval, which added to every peak of the servo's share.
     - Medium
     - Each context carries the tick length at the interval's start and the drift per base tick, formed
       by a serial divider in the servo. The position of base offset k is quadratic in k, and a token's
       tick length is the local one at its projected instant (grid.rst, Interval context and Grid
       tokens).
     - ``servo_bow`` (the grid error averaged over every locked interval at 33 points of the interval,
       at +50 and -50 ppm, flat within 0.1 ns, measured 0.001 ns), the token tests with random drift
       and both limits against their model, every top-level test against the model, the
       ``top_timing_*`` runs.
   * - R24
     - A change of the pulse period while locked kept the drift a, which is a change per interval, so
       the prediction, the stand-ins and the grid ran a drift P_old / P_new times wrong. From 1 s to
       1 ms pulses the error reached 20 ns after 63 intervals, and from 1 ms to 1 s it reached -20 ns
       after 2 s, with lock still reported.
     - High
     - d is formed with the base ticks of the interval that the event ends, and at a change of the
       pulse period the servo rescales a = floor(d x P / 2^16) with its multiplier (grid.rst, Drift per
       tick).
     - ``servo_period`` (a period change from 1 s to 0.5 s and back while locked, every context
       bit-exact against the reference, no lock loss).
   * - R25
     - d reaches its 40-bit limit when abs(a) >= 2^23 x P_prev (7.45 ppm/s of drift), which a large
       acquisition drift gain can cause. The grid then misses the next prediction by more than one
       unit of 2^-32 periods.
     - Low
     - The limit and the floor of d are defined, and the end-of-interval agreement is stated only while
       d is within its range, which holds after lock.
     - ``servo_drift_limit`` (the rounding and limit vectors, then an acquisition drift gain that drives
       d past both limits with two period changes).
   * - R26
     - The token's tick length leaves out the slew, so while a slew runs the group delay is converted
       with a tick length that differs by up to the slew rate.
     - Low
     - No change. The document says that the token carries the servo's local tick length, and the
       records concerned carry SLEWING.
     - None. The slew rate is at most SLEW_RATE, and the records are flagged.
   * - R27
     - The timing budget still held the 1.25 ns of prediction from the interval-mean tick length among
       its fixed bounds.
     - Low
     - The term is dropped and the servo's share is measured again on the grid that follows the drift
       (grid.rst, Timing budget).
     - ``servo_onset``, and ``servo_noise`` and ``servo_dropouts`` in the long tier.
   * - R28
     - A PAIR_READ issued within the first C cycles after reset or a start, while the estimator's
       clearing sweep still ran, returned the readout RAMs' power-up or previous contents (channel 116
       of 128 read converged with a random gain).
     - Medium
     - A readout issued during the sweep, or in the cycle of a start, returns the start values (trim 0,
       gain 0x00400000, status 0). No channel is updated before the sweep ends (interface.rst, Pair
       estimator registers). The other host reads of swept RAMs were already guarded.
     - ``top_pair_read_reset`` (C = 128, reads from the first cycle after reset over random RAM
       contents), ``pair_lms_sweep_readout`` and ``pair_lms_sweep_readout_c128`` (after reset, a stop
       and start, and a reset in mid-run), the checker's ``readout_unswept_start``.
   * - R29
     - In PTP mode, sets brought three generator pulses within the time of one context. The servo's
       inbox dropped the third, while the time base still passed it to the register unit, so an apply
       armed for its label started the data path with no context. The first interval's records were
       neither sent nor counted.
     - High
     - The time base passes the register unit only the pulses that the servo's inbox takes, so a
       dropped pulse raises no PULSE, leaves LAST_LABEL and TIMESTAMP alone, and an apply armed for it
       is refused as late at the next pulse (timebase.rst and interface.rst, PTP mode).
     - ``top_ptp_drop`` (fails on the earlier design with the start taken at the dropped pulse),
       ``timebase_ptp_drop``, the checkers' ``ptp_pulse_taken_by_servo`` and ``ptp_drop_only_stopped``,
       ``cover_ptp_dropped``.
   * - R30
     - A set was judged on the configuration before an apply, so a set committed between the crossing
       of an armed start's pulse and the cycle its apply took effect was accepted. The data path then
       started on the time scale before the set, the grid jumped by the set inside a running interval,
       and the next pulse could be dropped while running.
     - High
     - PTP_COMMAND.SET is refused while an apply is armed, as TIME_SOURCE already was (interface.rst,
       PTP registers). The pulses still on their way after an accepted set are covered by R32.
     - ``regs_ptp_refused`` (a set refused while armed, accepted after the cancel, and a set refused in
       the cycle of a start's pulse), the checker's ``a_ptp_set_stopped`` and
       ``c_ptp_command_refused_armed``.
   * - R31
     - The constraints timed ``ptp_event_i`` as a synchronous input, left the timing inputs as false
       paths with no bound and the modulator clocks with a 1.6 ns output window, and set no drive or
       load, so every stamp and sample instant could move by up to about 1.6 ns unchecked. The layout
       check rounded slacks before their sign was tested.
     - Medium
     - The timing inputs have a window of -50 to +100 ps to their first flop and the modulator clocks
       of 0 to 150 ps, carried into the timing budget (0.25 ns) and the capture bound (1.3213 ns at the
       port, a listed miss); drive and load are set; the check tests unrounded slacks and failing
       endpoints (synthesis.rst, Constraints).
     - ``make pnr`` of the units (synthesis.rst and the README's layout table).
   * - R32
     - The refusal of R30 is judged in the set's access cycle, so it closes only the order arm, then
       set. A generator pulse crossed before an accepted set reaches the register unit about 11 cycles
       later, and an apply armed in that time started the data path on the time scale that the set
       replaced. With sets in quick succession the set's own pulse then found the servo's inbox full and
       was dropped while running, so its interval had neither records nor a count. A TIME_SOURCE write
       left the same gap, because pulses of the old source reach the register unit for two cycles after
       it.
     - High
     - The register unit keeps the cycle of the latest set's strobe, and its apply logic ignores a
       generator pulse stamped before it. The time base marks each pulse with its source
       (``pulse_ptp_o``), and the apply logic and LOCKED ignore a pulse of the other source
       (interface.rst, PTP registers and Where requests meet).
     - ``top_ptp_stale`` (the set in the crossing cycle of the armed label's pulse and one and two
       cycles after it) and ``top_ptp_source_pulse`` (both directions of a source change), which both
       fail on the earlier design, ``regs_ptp_stale``, ``regs_ptp_source``, ``timebase_ptp_source``,
       the checkers' ``a_ignored_pulse_no_apply``, ``a_locked_other_source``,
       ``pulse_ptp_from_source`` and ``regs_ptp_pulse_held``, the register proof's ``stale_rule``,
       mutant rows 77 to 79.

IEEE 1588 time input
--------------------

The IEEE 1588 time input changes the architecture, so its part of the plan got the same review before
design work: a reviewer given only the requirements and the plan worked cases through the PTP section
where it meets the time base, the servo, the interval contexts, the labels, the applies and the
registers. The draft that was reviewed fed the PTP clock's pulses through the pulse tracker and the servo
and marked the pulse after a step as a holdover return. The rows below come from that review. Rows 14 to
18 continue the numbering of the first review, and F1 to F4 are figures of the plan that the review
corrected.

Every covering test below passes on the present design. The ``ptp_*`` tests are the unit bench of
``btm_ptp``, ``timebase_ptp_*`` the PTP bench of the time base at 1 s pulses, ``regs_ptp_*`` the
register bench and ``top_ptp_*`` the top-level tests (verification.rst).

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 14
     - A step of the PTP clock reached the grid only as a pulse phase error, seen modulo the pulse
       period and one pulse late. A -1 s step at 1 s pulses gave a zero phase error and a second of
       wrong or repeated tags flagged locked, a -0.7 ms step at 1 ms pulses was read as -0.3 ms, and a
       -30 ns step left the records 30 ns off for 1.7 s.
     - High
     - Steps wait for the next boundary and are fed forward. The generator splits D = qP + p, the
       labels jump by q, the context position moves by p converted with the addend in force, and the
       records carry the step flag. Nothing is taken as a holdover return (ptp.rst, Step split, and
       grid.rst, PTP mode).
     - ``ptp_step_period`` and ``ptp_step_second`` (the split and the next boundary against the
       model), ``timebase_ptp_step`` (steps of -1 s, -0.6 s and -30 ns at 1 s pulses, every tick's
       tag, instant and flags against the PTP clock) and ``top_ptp_steps`` (steps of -0.7 ms, +0.7 ms,
       +2 ms, -3 ms, -30 ns and +25 ns at 1 kHz pulses, records against the model).
   * - 15
     - An addend write inside an interval went unseen until the next pulse. +0.5 ppm written 0.1 s after
       a 1 s pulse left locked records up to 450 ns off the PTP clock, and a -500 ppm slew by the host
       put the next pulse 150 us outside any window, then into holdover and a flagged step.
     - High
     - Addend writes wait for the next boundary. In PTP mode the loop is bypassed, and each context
       takes its tick length from the addend in force for its interval, so the grid is exact within
       every interval.
     - ``timebase_ptp_addend`` (a +0.5 ppm write at several points of an interval at 1 s
       pulses, every tick against the PTP clock), ``ptp_addend`` and ``ptp_adjust_edge`` (the addend
       applied at the boundary, writes one and two cycles before a crossing).
   * - 16
     - A period change applied in PTP mode at a pulse off the new period's grid (1 ms to 4 ms at label
       S.002) put every later pulse 2 ms from its prediction, with glitches, holdover and a flagged 2 ms
       step, and the epoch label did not exist in the new numbering.
     - High
     - A period change in PTP mode is accepted only at a commanded pulse that is a boundary of the new
       period and applies no step, otherwise it is refused (REFUSED_PTP_GRID). The generator switches
       period at the epoch and labels it in the new numbering (``grid_label``).
     - ``top_ptp_period`` (1 kHz pulses, r from 0 to 4 with the period from 1 to 4 ms at a
       pulse with n mod 4 = 2, refused, and n mod 4 = 0, with no glitch and tags equal to the PTP
       labels), ``ptp_period`` and ``ptp_shadow`` (the generator's switch, ``grid_ok``, ``grid_label``
       and ``grid_period``) and ``regs_ptp_apply`` (REFUSED_PTP_PERIOD and REFUSED_PTP_GRID).
   * - 17
     - A set while running restarted the servo and dropped a valid frequency estimate, a 0.5 s jump of a
       running grid had no rule, and an apply armed for a label that the set skipped stayed armed for
       ever.
     - Medium
     - A set is accepted only while the data path is stopped. A step while running takes the fed-forward
       path. An armed apply whose label is skipped, by a step in PTP mode or by a label write in GPS
       mode, is refused as a configuration error (REFUSED_LATE).
     - ``regs_apply`` (a pulse past APPLY_LABEL refuses), ``regs_ptp_refused`` (a set and a source
       change refused while running), ``top_ptp_refusals`` (a set refused while running, and a 5 ms
       step past an armed label in PTP mode) and ``top_ptp_gps_late`` (a NEXT_LABEL write past an armed
       label in GPS mode), each reported as a configuration error.
   * - 18
     - One lost count for both capture inputs: with a Sync and a Delay_Req edge lost, a count of 2
       cannot say which, so the host may pair every later Sync with the wrong stamp (t2 62.5 ms off).
     - Medium
     - One lost counter per input, and the next entry carries both counts.
     - ``ptp_fifo`` and ``ptp_random_dense`` (edges lost on both inputs in mixed order, and a host model that pairs
       every later entry with its strobe).
   * - F1
     - The plan misstated the stamp error of the nominal reciprocal of the addend. At 500 ppm the
       overshoot scaled with the nominal reciprocal is off by up to 0.0005 of a cycle, 1.22 ps.
     - Low
     - The figure is corrected (ptp.rst, Pulse generator). It is far below the timing target.
     - ``ptp_addend`` (pulse stamps at -500, 0 and +500 ppm bit-exact against the model, and
       the model's exact crossing instant within 1.22 ps of the stamp).
   * - F2
     - The stamp's fraction had no integer bit, but the overshoot past a boundary reaches 1.0005 cycles
       at +500 ppm, so the stamp would wrap and place the pulse a cycle late.
     - Medium
     - The crossing stamp ``delta`` has one integer bit above its 24 fraction bits.
     - ``ptp_addend`` (crossings at +500 ppm whose overshoot exceeds a nominal cycle).
   * - F3
     - At +500 ppm half a cycle is 1.2213 ns, so the +/-1.25 ns capture bound leaves only about 29 ps
       beyond quantization, and any fixed offset in the centring of the stamp breaks it.
     - Medium
     - The synchronizer latency is removed exactly and the stamp is the centre of its cycle, with the
       addend of that cycle (ptp.rst, Stamp).
     - ``ptp_capture`` (every stamp against the true instant of its strobe at random sub-cycle
       offsets, at -500, 0 and +500 ppm, within +/-1.25 ns).
   * - F4
     - The rollover at 10^9 ns is decided a cycle ahead, so after a set or a step the decision made
       for the old value is wrong, and a step that lands 1 to 3 ns before a second misses the rollover.
     - High
     - The rollover is decided again after a set or a step, and every value that leaves the clock is
       resolved (ptp.rst, Resolved values).
     - ``ptp_step_second`` (steps landing 1 to 3 ns before a second and across it),
       ``ptp_set`` (sets just below a second) and ``ptp_rollover``.
