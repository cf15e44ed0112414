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
     - Reserved recirculation space at least as deep as the jobs in flight, with priority. H6 jobs are
       admitted only when their output has room.
     - TBD
   * - 4
     - A capture cycle before B's own edge places B 976 ns off.
     - High
     - Capture cycles count from each group's own edge, and words pack on each group's own boundary.
     - TBD
   * - 5
     - Two symmetric samples at -3 dBFS sum beyond 24 bits in the linear-phase final filter.
     - High
     - The pre-added pair keeps 25 bits, and the lane has one extra partial-product row.
     - TBD
   * - 6
     - Local stages switching at the pulse feed new-configuration samples to old ticks.
     - High
     - Local stages switch after the last old tick, and a generation bit travels with every sample.
     - Partly built: the generation bit travels and grid units take their configuration by generation.
       The deferred switch needs the resampler.
   * - 7
     - The final filter takes one channel per 128 cycles, so a tick backs up into the holding buffer.
     - High
     - Input buffer of one sample per channel, and a stated ready-low bound for every engine.
     - TBD
   * - 8
     - The combiner averages A and gB before the pair loop has converged.
     - High
     - Channels start with A alone and the pair-settling bit, and enter the average through a crossfade
       once converged.
     - TBD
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
     - TBD
   * - 12
     - A sweep of every rate at 256 taps would exceed the ten-minute tier.
     - Medium
     - Cycle budget per test, slow rates with 64 taps in the fast tier, long runs in a separate target.
     - TBD
   * - 13
     - Wide one-cycle accumulators and a 64-bit counter whose registered carry is read 2^32 low.
     - Medium
     - Carry-save accumulators, a two-stage interpolation multiply and a look-ahead carry counter.
     - TBD
