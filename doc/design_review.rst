Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. Each
finding below is a failing case they could show, the fix now in the design, and the test or run that
covers it. A second review of the plan added the cases R1 to R5. Where the covering test does not exist
yet, the row says so.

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
     - Not built yet: needs the resampler and servo. Planned: tone-phase test at +/-50 ppm.
   * - 2
     - One servo state for all ticks tags the last ticks of an interval with the next pulse's label.
     - High
     - Interval context FIFO popped after the interval's last projected tick.
     - Not built yet: needs the servo and token generator.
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
       ``modif_offset_*`` (offset changes in mid-run), and ``top_min256_c2`` (offset 399, capture
       cycles 399 and 0, records bit-exact against the model). The tone-phase comparison of A and B
       needs the resampler and is not built yet.
   * - 5
     - Two symmetric samples at -3 dBFS sum beyond 24 bits in the linear-phase final filter.
     - High
     - The pre-added pair keeps 25 bits, and the lane has one extra partial-product row.
     - ``final_fir_lin256_tone_c1`` (tone at -1 dBFS), ``final_fir_extreme_c3`` and
       ``top_lin256_c2`` (pairs beyond 24 bits, bit-exact at the top level).
   * - 6
     - Local stages switching at the pulse feed new-configuration samples to old ticks.
     - High
     - Local stages switch after the last old tick, and a generation bit travels with every sample.
     - Partly built: the generation bit travels and grid units take their configuration by generation.
       The deferred switch needs the resampler.
   * - 7
     - The final filter takes one channel per 128 cycles, so a tick backs up into the holding buffer.
     - High
     - Input buffer of one sample per channel, and a stated ready-low bound for every engine, each
       checked by an assertion in the unit's checker.
     - ``final_fir_budget_c128`` and ``final_fir_stress_c128`` (C = 128, 256 taps),
       ``halfband_s256_bound_stall``, ``modif_backpressure_c128`` and ``modif_overrun_c128``. The
       top-level run at C = 128, M = 2 is in the long tier (verification.rst).
   * - 8
     - The combiner averages A and gB before the pair loop has converged.
     - High
     - Channels start with A alone and the pair-settling bit, and enter the average through a crossfade
       once converged.
     - ``pair_c1`` and ``pair_c5`` (start on A, fallback to B, crossfade arithmetic, disagreement)
       and ``top_unstable``. The LMS estimator and the tone-phase checks are not built yet.
   * - 9
     - A holdover return just under the step threshold is slewed for seconds with no flag.
     - Medium
     - Slewing flag and no lock while the remaining slew exceeds the slew limit.
     - Not built yet: needs the servo.
   * - 10
     - The servo budget leaves only 2.56 sigma, and the triangular drift test peaks at 132 ns.
     - High
     - Fixed bounds plus 3.5 sigma, interval-mean tick length, jerk-limited drift onset.
     - Not built yet: needs the servo bench.
   * - 11
     - Halfbands of 11 and 23 taps reach only about 100 and 117 dB.
     - Medium
     - H1 to H5 at 19 taps and H6 at 31 taps.
     - ``make coef-check`` runs the generator, which reports at least 140.9 dB of alias rejection at
       every rate (response.rst). A top-level test with a tone in each alias band is not written
       yet.
   * - 12
     - A sweep of every rate at 256 taps would exceed the ten-minute tier.
     - Medium
     - Cycle budget per test, slow rates with 64 taps in the fast tier, long runs in ``make
       test-long``.
     - Measured wall times per test are in verification.rst.
   * - 13
     - Wide one-cycle accumulators and a 64-bit counter whose registered carry is read 2^32 low.
     - Medium
     - Carry-save accumulators, a two-stage interpolation multiply and a look-ahead carry counter.
     - ``timebase_wrap`` (counter across the half wrap) with the every-cycle increment assertion, and
       the timing runs in synthesis.rst. The resampler's multiply is not built yet.
   * - R1
     - A change to a configuration with a shorter lead makes new ticks whose inputs were never made in
       the new configuration, and most of those records carry no settling flag.
     - High
     - Rule for the resampler: mark invalid every output whose window precedes the first
       new-generation input, hold settling until every downstream window is valid, and pace catch-up
       ticks by the record FIFO's room (overview.rst).
     - Not built yet: needs the resampler and grid tokens.
   * - R2
     - After a long holdover the returning pulses lie outside the acceptance window and are ignored
       for ever.
     - High
     - In holdover the window does not apply. A pulse at any phase is a candidate, and the next pulse
       at the expected spacing confirms it and re-anchors the time base.
     - ``timebase_holdover`` (return 0.37 of a period away from the prediction). The servo's slew or
       step after the return is not built yet.
   * - R3
     - A third-order loop tuned for the noise budget cannot follow the onset of a 0.01 ppm/s drift
       within its 1 ns share, and it stays locked far outside 20 ns.
     - High
     - The drift onset to be covered is stated (timebase.rst), the gains are set against it, and lock
       is cleared back to the wide gains when the filtered phase error shows a tracking bias.
     - Not built yet: needs the servo bench.
   * - R4
     - Between the check at the pulse and the filter's switch to the new bank, a host write can
       corrupt the bank in use or the bank just checked.
     - High
     - From the apply until the framer has started a record of the new generation, both banks are
       protected, and the resampler prototype counts as running until the last old tick.
     - ``regs_apply`` (protection through a transition) and ``top_crc`` (writes to the active bank
       refused). The prototype part needs the resampler.
   * - R5
     - Lock is reported with up to 20 ns of slew left, which alone uses the whole timing target.
     - Medium
     - The slew limit default is 0.8 ns, inside the 20 ns budget (timebase.rst).
     - Not built yet: needs the servo.
