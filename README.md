# Batumi-DFE

Batumi-DFE is the decimation and timing front end of a seabed seismic array. It turns up to 256
single-bit sigma-delta streams (two modulators on each of up to 128 channels) into 24-bit samples at
0.25 to 4 ms, framed as records on a 64-bit AXI4-Stream, with registers on APB4. Every sample is placed
on the GPS time grid by a servo and a fractional-delay resampler while the local oscillator runs free. The
RTL is SystemVerilog for one 409.6 MHz clock on ASAP7.

```
            +-------------------------------------- btm_dfe ------------------------------------------+
 mod_clk_a/b <-+                                                                                      |
 mod_rst    <--+ btm_modif --> btm_sinc --> btm_droop --> btm_halfband H1..H(r+1) --> btm_resampler   |
 mod_data_a/b -->| capture,     sinc5 /16   FIR /2        (one engine, local time)     16 taps x 512  |
               | pack, detect     ^                                                   phases, 4 fs   |
               |                  | test signals        +------------------------------------+       |
               |   btm_test ------+ test DAC ----> test_dac_o                           v            |
               |                              btm_halfband H6 /2 --> btm_pair --> btm_final_fir --> btm_framer --> tdata/tvalid/tlast
               |                                                     combiner     FIR /2, 2 banks   record FIFO
 timepulse ----> btm_timebase: counter, pulse tracker, servo --> btm_token_gen: interval contexts,  |
               |                                                 one grid token per tick ----------+ (resampler)
               | btm_local_cfg: local stages switch after the last old tick                          |
 APB4 <-------> btm_regs: shadow configuration, apply at a pulse, coefficients, CRC, servo, irq ------> irq_o
            +-----------------------------------------------------------------------------------------+
```

## Features

- Build parameters: 1 to 128 channels, one or two modulators per channel, final filters up to 64 to
  256 taps. One clock, one asynchronous reset through a reset synchronizer.
- Modulator interface: A and B clocks at 1.024 MHz with the B phase offset in 2.44 ns steps and runt-free
  changes, per-group capture cycles counted from each group's own edge, 16-bit packing aligned to
  1,024-period blocks, holding buffers, run-length and density instability detection, reset pulses per
  modulator with blanking.
- Sinc5 /16 (non-recursive, polyphase, bit-parallel on the packed words), droop FIR /2 and halfbands
  H1 to H5 and H6 with fixed CSD coefficients summed in carry-save trees with sign-extension elimination
  and compensated truncation. Stages beyond H(r+1) get no jobs and their RAMs and flops stay disabled.
- Time base: 64-bit cycle counter with a look-ahead carry, modulator phase and period counters,
  timepulse timestamps, acceptance window, glitch and missing-pulse handling, holdover with return by
  pulse spacing (late returns included), pulse labels.
- Servo: third-order loop in modulator periods per pulse (phase, tick length, drift), acquisition and
  tracking gains, lock only below the slew limit (0.8 ns) and after LOCK_COUNT pulses in tracking, lock
  cleared on a tracking bias, holdover on the frequency and drift estimates, bounded slew or flagged step
  at a return, continuous slew after a late return. Stand-ins and the acceptance window follow the
  servo's estimate of the pulse period. One interval context per
  pulse in a 128-entry FIFO, one grid token per tick with the position of the tick's projected instant.
- Resampler: 16-tap, 512-phase polyphase interpolator with linear interpolation between phases, the
  prototype in two RAM banks by index parity, a 32-input history per stream, grid delays (H6, bank delay,
  group delay) converted through the estimated tick length, local delays (chain, B's clock offset, pair
  trim) in local periods, forward and backward steps, catch-up ticks paced by the record FIFO's room.
  A new start of a generation is marked by a strobe from the local configuration switch.
- Local configuration switch: modulator interface, sinc, droop and H1 to H5 take a new configuration only
  after the resampler has finished the old configuration's last tick.
- Pair estimator: per-channel normalized LMS loop for B's residual delay and gain against A, with a
  five-tap derivative of B, updates only above programmable energy thresholds and while both streams are
  healthy, and convergence from programmable limits. The energies that normalize the updates are seeded
  at every start and no update is made until they have settled. The gain is applied to B in the combiner. The trim is
  published once per 16 pair ticks and used by the resampler two blocks later, so records do not depend
  on backpressure. Settings PAIR_LMS_* and per-channel readouts of trim, gain and state.
- Combiner: A alone with the pair-settling flag until the channel converges, then the average
  (A + gB) / 2 through a crossfade, fallback to the healthy stream on instability or disagreement by
  modulator health, and a restart with A alone after a modulator reset.
- Final filter: two 24-bit coefficient banks, linear phase (pre-added pairs kept at 25 bits) or minimum
  phase, 64 to 256 taps, one carry-save multiply-accumulate lane for all channels.
- Framer: one record per output instant with the time tag of the grid (pulse label and index), status
  byte and 32-bit sample per channel, SRAM FIFO of 32 records, whole records on AXI4-Stream, dropped
  records counted and marked, SETTLING until the whole chain has refilled.
- Test unit: pulse, step and sine test signals injected after the sinc for selected streams, a 1-bit
  test DAC stream from a second-order digital sigma-delta modulator of the test sine, per-stream clip and
  instability counters. Each injected value is bound to its word number, so it holds under every sinc
  stall that the modulator interface allows.
- Registers: APB4 with the address and decode registered in the setup cycle (one wait state on reads)
  and PSLVERR, shadow configuration applied at a commanded timepulse label, coefficient loading with
  CRC-32 (final filter banks and the 8,192-entry resampler prototype), bank and prototype protection
  (the stopped bank included until the local stages have stopped), a latched 64-bit timestamp, WINDOW
  limited to 131,071 cycles, servo settings and readouts, one level interrupt. The software header is
  `sw/btm_regs.h`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `lint` (Verilator -Wall and slang on three builds, Verible format check), `coef-check` (the
committed coefficient package, sine table and resampler prototype against their generators), `elab`
(Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net), `formal`
(SymbiYosys proofs at small sizes, see `doc/formal.rst`), `coverage` (the unit and fast top-level tests,
fixed seeds, assertions on, random RAM and flop contents at time zero, built with line, branch and
cover-point coverage, then 90 % of the RTL's lines and branches and every cover point), `mutants` and
`known-issues` (the listed failing tests, which do not fail the run). `make test` runs the same tests
without coverage, single tests run as `make test-NAME`, and `make test-long` runs the long tier.
Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with Yices, Verible, lcov, ccache
(optional) and Python 3 with NumPy and SciPy. The OpenROAD flow targets `synth` and `pnr` need
`FLOW_HOME` and run outside CI.

## Measured results

Each figure names the make target that measured it.

| Quantity | Target | Measured | Target that measured it |
|---|---|---|---|
| Passband flatness of the fixed stages, 0 to 0.45 fs, every rate | +/-0.01 dB | -0.000003 to +0.000004 dB | `make coef-check` |
| Alias rejection of the fixed stages, every rate | 130 dB | 140.9 dB (r = 1 to 4), 142.5 dB (r = 0) | `make coef-check` |
| Alias rejection on the records, r = 0, a tone of 0.15 of full scale in the alias band of each decimation stage | 130 dB | 137.2 to 151.3 dB, every band at the floor of the records (140.4 dB below the tone) | `make test-top_alias_r0` |
| Time error of the records after lock, tone-phase fit, 1 kHz pulses, r = 0, +50 ppm, 0.01 ppm/s, 15 ns rms jitter, 64-tap bank | +/-20 ns | 2.1 ns mean, 4.7 ns peak | `make test-top_timing_p50_r0_l64` |
| The same at -50 ppm, 64-tap bank | +/-20 ns | -0.9 ns mean, 2.7 ns peak | `make long-top_timing_m50_r0_l64` |
| The same with the 256-tap bank, +50 and -50 ppm | +/-20 ns | 2.4 ns mean, 5.9 ns peak; 5.3 ns mean, 6.1 ns peak | `make long-top_timing_p50_r0_l256`, `make long-top_timing_m50_r0_l256` |
| The same at r = 2 (1 ms records), 64-tap bank, +50 and -50 ppm | +/-20 ns | -3.7 ns mean, 10.6 ns peak; -4.6 ns mean, 6.3 ns peak | `make long-top_timing_p50_r2_l64`, `make long-top_timing_m50_r2_l64` |
| The same after a late holdover return, +20 ppm | +/-20 ns | 1.9 ns mean, 4.8 ns peak | `make long-top_holdover_late` |
| The r = 2 runs with the 256-tap bank | +/-20 ns | not run | `make test-long` |
| Servo loop noise at 1 s pulses, +/-50 ppm, 0.01 ppm/s, 15 ns rms jitter, all runs together | 4.4 ns rms | 4.03 ns rms | `make test-servo_noise` |
| Servo share of the time error at 1 s pulses (20 ns less the resampler's 0.5 ns and the pair's 1 ns) | 18.5 ns peak | 18.01 ns from lock | `make test-servo_noise` |
| The same with dropouts and 30 s holdovers | 4.4 ns rms, 18.5 ns peak | 4.04 ns rms, 16.98 ns peak | `make test-servo_dropouts` |
| The same through a 24 h drift onset up to 0.01 ppm/s | 18.5 ns peak | 18.98 ns (missed) | `make test-servo_onset` |
| Servo at 1 kHz pulses, the same stimulus | 4.4 ns rms, 18.5 ns peak | 3.85 ns rms, 15.91 ns peak (lock count 32) | `make test-servo_khz` |
| Worst setup slack at full size with the pair estimator, before the register and test unit fixes of this release, end of floorplan, SS, ideal clock | 0 ps or more at 2,441 ps | 394 ps | `make synth` |
| Standard cells, flops and macros at full size, the same design | | 520,249 cells, 83,181 flops, 69 macros | `make synth` |
| Worst slack at full size before the pair estimator, after detailed placement, ideal clock | 0 ps or more | -267 ps setup (SS), -59 ps hold (FF) (missed) | `make synth SYNTH_STAGES=place` |
| Layout unit by unit: every net routed, no router DRC violation, setup and hold slack at WC and BC, extracted parasitics | all routed, 0, 0 ps or more | `btm_local_cfg` and `btm_framer` met (worst 21 and 26 ps, hold at BC), `btm_timebase` stopped in detailed routing, other units not run (see Layout) | `make pnr UNIT=btm_local_cfg`, `make pnr UNIT=btm_framer`, `make pnr UNIT=btm_timebase` |
| Coverage of the RTL by `make test`, lines and branches (generated sine table left out), and the checkers' cover properties | 90 %, 90 %, every one | 98.6 %, 93.8 %, 54 of 57 (three listed below) | `make coverage` |
| Mutants killed (deliberate test bugs, applied to copies) | every row, at most two waived | 57 of 58 killed, 1 waived as equivalent | `make mutants` |
| Test sine injected after the sinc, 250 Hz, 0.6 of full scale | A times the chain's gain, at the instant of its words | 1.0000001 of it, -0.29 ns | `make test-top_test_sine` |
| Test DAC looped into a modulator input, 250 Hz, 0.5 of full scale | A times the final bank's gain | 1.0000095 of it, -0.01 ns, every bit as the model's | `make test-top_test_dac` |
| Pair residual, B 300 ns late with 0.5 % gain mismatch, band-limited noise at -20 dBFS, r = 0 | 2 ns, 0.01 % | 0.046 ns and 0.00004 % worst over 32 readouts after convergence, -0.001 ns and 0.00000 % fitted on the records | `make long-top_pair_target_r0` |
| The same at r = 1 | 2 ns, 0.01 % | 0.039 ns and 0.00002 %, -0.004 ns and 0.00001 % on the records | `make long-top_pair_target_r1` |
| The same in the estimator's own bench at r = 0 and r = 4 | 2 ns, 0.01 % | 0.40 ns and 0.0004 %, 0.85 ns and 0.0003 % | `make test-pair_lms_converge`, `make test-pair_lms_rate4` |
| Peak trim on the way in, skews of +300 and -300 ns, default steps, r = 0 and r = 4 | within 1.1 times the skew | 300.3 and -300.2 ns; 300.9 and -301.2 ns | `make test-pair_lms_startup`, `make test-pair_lms_startup_rate4` |
| Step of the output through the crossfade and the fallbacks (time of a -12 dBFS 500 Hz tone) | none | 0.15 ns, one LSB of rounding | `make long-top_pair_crossfade`, `make long-top_pair_unstable` |
| Chain against double precision | -135 dBFS rms | -149.9 dBFS before the resampler was added, not measured since | `make test-long` |

Simulation speed and the wall time of each test are in `doc/verification.rst`.

### Layout

The whole design has about 520,000 standard cells, while this machine routes at most about 60,000 ASAP7
cells (18 GB of memory). Layout is therefore done unit by unit with `make pnr`, which takes each unit of
`btm_dfe` through the whole OpenROAD flow at 2,441 ps from the one `syn/config.mk` and
`syn/constraint.sdc`, and checks it with `scripts/btm_flow_report.py`. A unit runs at full size
where the flow fits and otherwise at the reduced size of `BTM_SIZE_<unit>` in `syn/config.mk`, and
`make pnr UNIT=btm_timebase` runs one unit. The goal is every net routed, no router DRC violation and no
negative setup or hold slack at WC (SS, 0.63 V, 100 C) or BC (FF, 0.77 V, 25 C), with extracted
parasitics and a propagated clock. Cells are the standard cells of the routed netlist without fill, tap
and end cap cells. Wall time is that of `make pnr` for the unit on a machine shared with other jobs.

| Unit | Size | Cells | Macros | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Wall time | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| `btm_local_cfg`, first run (repair to 0 ps) | full | 583 | 0 | 1371 ps | 1553 ps | 46 ps | -7 ps | 0 | 13.2 min | missed, five output ports fail hold at BC |
| `btm_local_cfg` | full | 705 | 0 | 1334 ps | 1536 ps | 49 ps | 21 ps | 0 | 6.2 min | met |
| `btm_timebase` (with servo) | full | 26,894 after global routing | 0 | 1040 ps | 1407 ps | 40 ps | 28 ps | not finished | 82 min, stopped | stopped in detailed routing, see below |
| `btm_framer` | full | 6,433 | 4 | 688 ps | 840 ps | 81 ps | 26 ps | 0 | 43.6 min | met |

The figures are from `make pnr UNIT=<unit> JOBS=4`, except the timebase's slacks (below). No other unit has been laid out:
`btm_token_gen`, `btm_sinc`, `btm_test`, `btm_final_fir`, `btm_droop`, `btm_halfband`, `btm_regs` and
`btm_modif` (at NumChannels 8, 15,778 cells in its trial synthesis) were left for lack of time on the
shared machine, and `btm_resampler` and `btm_pair` have no size that fits the memory left to one layout
here (49,679 cells for the resampler at NumChannels 16 and 62,797 for the pair at NumChannels 2). The
first `btm_local_cfg` run is kept as the first of its two attempts. Its output ports missed hold at BC
once the extracted parasitics were read, so the flow's repair now leaves a 25 ps margin. The timebase was
stopped after 41 minutes of detailed routing, in the router's first pass with 3,419 violations, to leave
the time to the smaller units. Its slacks were taken from the flow's global route result (`5_1_grt.odb`)
by a one-off OpenSTA script through the flow's `run` target, with a propagated clock and parasitics
estimated from the global route, so they are not sign-off figures. The method and the sizes are in
`doc/synthesis.rst`.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not yet built, with its reason.

- `servo_onset` fails (run by `make known-issues`): the 24 h drift onset peaks at 18.98 ns in steady
  tracking against the servo's 18.5 ns share. The onset leaves about 1.3 ns of tracking error on top of
  the curvature within an interval and 4 ns of loop noise. A doubled drift gain (20.78 ns) and narrower
  tracking (18.37 ns, but 25 bias trips) were tried and were not kept.
- Timing is measured at r = 0 and r = 2 only. No timing run has been made at r = 1, 3 or 4 or with a
  minimum-phase bank, the r = 2 runs with the 256-tap bank and the long tier as a whole have not been
  run on the final design, the record errors are not yet split into the grid's and the chain's shares,
  and the chain has not been compared with double precision since the resampler was added. The r = 0
  runs with the 64-tap bank were repeated with the windowed-sinc prototype, the other timing runs were
  made before it.
- The rounded resampler prototype gives its phases a time error of up to 3.57e-6 input periods in the
  passband (printed by `scripts/btm_proto_gen.py`). That is 0.22 ns at r = 0 but 0.89 ns at r = 2 and
  3.6 ns at r = 4, above the resampler's 0.5 ns share of the timing budget from r = 2 on. The earlier
  least-squares prototype had the same figure. The windowed-sinc prototype attenuates only 30 dB at 0.61
  of the input rate, where the least-squares design had 145 dB, while its images and passband are as
  good or better. With it `top_test_pulse` fits its pulse train 5.91 ns off (1.87 ns before), within its
  20 ns limit.
- The pair loop at r = 4 is run for four readouts only (`top_pair_rate4_short`). The pair target at
  r = 4 (`top_pair_target_r4`, about 3 G cycles at the default steps) and four channels with their own
  skews (`top_pair_c4`) are registered in the long tier but have not been run. `top_pair_fallback_b`,
  which makes a disagreement fallback to B decided by the modulators' health, passed once with the model
  from before the estimator's start-up rule and has not been run since. The pair target figures at the
  top level (r = 0 and r = 1) were measured before that rule, and the estimator's bench has not been run
  at 256 streams.
- With the large steps of `top_pair_short` (mu_delay 7) the pair loop itself overshoots by about a
  quarter of the skew (371 ns for 300 ns in the estimator's bench), because its loop gain is above the
  bound for a monotonic approach. At the default steps the peak stays within 1.1 times the skew. Records
  are not affected, since the channel stays on A alone until it has converged.
- `top_alias_r0` shows each alias band only down to the floor of the records (at least 137.2 dB, with
  the floor 140.4 dB below the tone), so the rejection beyond that rests on the coefficients.
  `top_alias_r4` (long tier) has not been run.
- The pair trim publication has no formal proof. Its harness passes the base case to depth 20, but the
  induction fails on one of the harness's own lemmas, so it is not in `make formal`, and the three trim
  properties run in simulation only. Of the new proofs only the local switch and the sinc's always-ready
  task are unbounded; the others are bounded at the depths in `doc/formal.rst`.
- The tone-phase comparison of A and B over capture cycles and phase offsets at the top level (review
  finding 4) is not written. The bit-exact records of `top_min256_c2` cover the capture alignment.
- `make ci` took 68.5 minutes (4,112 s) in `.ci/run` on a clean clone with an empty compiler cache on
  an 8-core host, against the half-hour aim. The stages run side by side, five runs moved to the long
  tier and the mutants use unit benches only, but each top-level coverage build spends about 25 minutes
  compiling one file (every test task of the testbench is inlined into one coroutine), and the top-level
  tests with coverage follow it. Splitting the test tasks into class methods is the next step.
- Three cover points added with the scheduler proofs are hit by no test of the suite and are listed in
  `COVERAGE_KNOWN_POINTS`: the droop's full queue under an output stall (`cover_sched_full` of the
  droop), a final-filter tick served without a stall up to the last channel (`cover_sched_tick_clean`)
  and a trim read in the cycle that publishes its block (`cover_read_at_publish`).
- Coverage meets its limits in total, but `btm_droop_csa.sv`, `btm_fir_csa_tree.sv` and
  `btm_regs_crc.sv` stay far below them, because they hold constant functions run only at elaboration.
- The saturation of the clip and instability counts and COUNT_STATUS.LOST are checked only by the test
  unit's own bench.
- Synthesis and layout: the full-size `make synth` figures in the table above are of an older design,
  before the register, test unit and resampler fixes of this release, and no full-size synthesis of the
  present design has been run. Layout is done unit by unit (see Layout). Only `btm_local_cfg` and `btm_framer`
  have passed `make pnr`. `btm_timebase` was stopped in detailed routing, with its figures from the global route,
  and the other units have not been laid out. `btm_resampler` (49,679 cells at NumChannels 16) and
  `btm_pair` (62,797 cells at NumChannels 2, the estimator included) have no reduced size that fits the
  memory of one layout here, so their layout needs a larger machine or a split of the unit. `make pnr`
  with every unit therefore fails. The paths between units are timed only against the port delays of
  the constraints, and the gate-level run from X in Icarus has not been run.

## Documents

The specification is in `doc/`: `overview.rst`, `interface.rst` (ports, registers, record format),
`grid.rst` (grid time: servo, contexts, tokens and resampler arithmetic), one document per unit,
`response.rst`, `verification.rst`, `synthesis.rst`, `formal.rst`, `mutants.rst` and
`design_review.rst`. The software register header is `sw/btm_regs.h`.
