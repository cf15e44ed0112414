# Batumi-DFE

Batumi-DFE is the decimation and timing front end of a seabed seismic array. It turns up to 256
single-bit sigma-delta streams (two modulators on each of up to 128 channels) into 24-bit samples at
0.25 to 4 ms, framed as records on a 64-bit AXI4-Stream, with registers on APB4. The RTL is
SystemVerilog for one 409.6 MHz clock on ASAP7.

```
            +-------------------------------- btm_dfe ---------------------------------------+
 mod_clk_a/b <-+                                                                             |
 mod_rst    <--+ btm_modif --> btm_sinc --> btm_droop --> btm_halfband H1..H(r+1) --+        |
 mod_data_a/b -->| capture,     sinc5 /16     FIR /2        (one engine)             |        |
               | pack, detect                                       +---------------+        |
               |                                                    v  (resampler slot)      |
               |                          btm_halfband H6 /2 --> btm_pair --> btm_final_fir --> btm_framer --> tdata/tvalid/tlast
               |                                                 combiner    FIR /2, 2 banks    record FIFO |
 timepulse ----> btm_timebase: cycle counter, modulator phase, pulse timestamps, labels          |
 APB4 <-------> btm_regs: shadow configuration, apply at a pulse, coefficient port, CRC, irq -----> irq_o
            +--------------------------------------------------------------------------------+
```

## Features

- Build parameters: 1 to 128 channels, one or two modulators per channel, final filters up to 64 to
  256 taps. One clock, one asynchronous reset through a reset synchronizer.
- Modulator interface: A and B clocks at 1.024 MHz with the B phase offset in 2.44 ns steps and runt-free
  changes, per-group capture cycles counted from each group's own edge, 16-bit packing, holding buffers,
  run-length and density instability detection, reset pulses per modulator with blanking.
- Sinc5 /16 (non-recursive, polyphase, bit-parallel on the packed words), droop FIR /2 and halfbands
  H1 to H5 and H6 with fixed CSD coefficients summed in carry-save trees with sign-extension elimination
  and compensated truncation. Stages beyond H(r+1) get no jobs and their RAMs and flops stay disabled.
- Combiner: A alone with the pair-settling flag, fallback to B on instability, crossfade into the
  average and disagreement fallback by modulator health.
- Final filter: two 24-bit coefficient banks, linear phase (pre-added pairs kept at 25 bits) or minimum
  phase, 64 to 256 taps, one carry-save multiply-accumulate lane for all channels.
- Framer: one record per output instant (header, time tag, status byte and 32-bit sample per channel),
  SRAM FIFO of 32 records, whole records on AXI4-Stream, dropped records counted and marked.
- Registers: APB4 with wait states and PSLVERR, shadow configuration applied at a commanded timepulse
  label, coefficient loading with CRC-32, bank protection through a configuration change, one level
  interrupt.
- Time base: 64-bit cycle counter with a look-ahead carry, modulator phase and period counters,
  timepulse timestamps, acceptance window, glitch and missing-pulse handling, holdover with return by
  pulse spacing, pulse labels.

Samples are tagged by counting records from the epoch pulse. They are not yet moved onto the GPS time
grid: the servo, resampler, pair estimator and test unit are later work (see Known issues).

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `lint` (Verilator -Wall and slang on three builds, Verible format check), `coef-check` (the
committed coefficient package against its generator), `elab` (Yosys reads the whole design and finds no
latch, loop, undriven or multiply driven net), `test` (unit and top-level tests, fixed seeds, assertions
on, random RAM contents), `mutants` and `known-issues` (the listed failing tests, which do not fail the
run). Single tests run as `make test-NAME`; `make help` lists them. Tools: Verilator 5.052, slang,
Yosys with read_slang, Verible, Python 3 with NumPy and SciPy. The OpenROAD flow targets `synth` and
`pnr` need `FLOW_HOME` and run outside CI.

## Measured results

Each figure names the make target that measured it. Figures for the targets that need the servo, the
resampler or the pair estimator are not measured yet (see Known issues).

| Quantity | Target | Measured | Target that measured it |
|---|---|---|---|
| Passband flatness of the fixed stages, 0 to 0.45 fs, every rate | +/-0.01 dB | -0.000003 to +0.000004 dB | `make coef-check` |
| Alias rejection of the fixed stages, every rate | 130 dB | 140.9 dB (r = 1 to 4), 142.5 dB (r = 0) | `make coef-check` |
| Worst setup slack, whole design at full size, after floorplan, SS, ideal clock | 0 ps or more at 2,441 ps | 566 ps | `make synth` |
| Worst hold slack, same run, FF | 0 ps or more | 8 ps | `make synth` |
| Standard cells and macros at full size | | 230,333 cells, 44 macros | `make synth` |
| Mutants killed | 30, at most two waived | 29 killed, 1 waived as equivalent | `make mutants` |
| Timing of each sample after lock | +/-20 ns | not measured, servo and resampler not built | |
| Pair residual | 2 ns, 0.01 % | not measured, pair estimator not built | |
| Chain against double precision | -135 dBFS rms | not measured in CI, see doc/verification.rst | `make test-long` |

Simulation speed and the wall time of each test are in `doc/verification.rst`.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not yet built, with its reason.

- `top_smoke` fails (run by `make known-issues`, not by `make test`): its check that `mod_clk_a_o`
  rises at phase 0 of the time base reports phase 1 after the power-on reset, and phase 0 after a reset
  in mid-traffic. A direct probe of the design, reading the time base counter inside the block, shows
  the rise at phase 0 after both, so the fault is believed to be in the testbench's derivation of the
  counter origin from TIMESTAMP_LO. Not resolved. All other checks of that test pass.
- With some random power-up states (`+verilator+seed+5`) the bound checkers fail at the first clock
  edge, because `rst_n` is low from time zero and gives no falling edge in simulation. The regression
  uses fixed seeds that do not hit this. The testbench should drive a falling edge of `rst_n`.
- Not built yet: the servo loop, the interval context FIFO and grid tokens, the fractional-delay
  resampler, the LMS pair estimator and the test and statistics unit (`test_dac_o` stays low, the test
  injection point after the sinc is tied off). Records are tagged by counting from the epoch and are
  not placed on the GPS grid: they lag their tags by the delay of the chain (17.18 ms at r = 0 with a
  256-tap linear bank, `make test-long`). So the +/-20 ns timing target and the pair-loop target are not
  measured, and the corner cases that need these units have no test.
- Review findings 1, 2, 9 and 10 and cases R1, R3 and R5 of `doc/design_review.rst` are settled in the
  specification but not built.
- `make formal` (SymbiYosys: register apply, halfband arbiter, modulator holding buffer, framer FIFO,
  each at a small size, see `doc/formal.rst`) passes but is not yet part of CI, and the halfband
  per-stream counts are proved only to a depth of 24 cycles. `make coverage`, `make pnr` and the
  gate-level run from X in Icarus have not been run. `make synth` ran at full size through floorplan (`doc/synthesis.rst`); timing after
  placement and routing is not known.
- `make pnr` cannot lay the design out whole: at `PNR_PARAMS` every RAM falls below the macro threshold
  and becomes flops (238,510 cells), so layout has to be done unit by unit from the same config, which
  is not set up yet. After floorplan 359 outputs miss their 122 ps hold requirement with the clock still
  ideal; clock tree synthesis, which should repair them, has not been run. Two paths to watch, both
  passing: the final filter's output pointer into the framer (+1135 ps, 25 levels) and the APB address
  into the group-delay read (+566 ps after floorplan).
- The framer flags 145 records as settling after every epoch, the count for a 256-tap bank, because it
  does not see the bank length. Shorter banks settle sooner than flagged.
- The droop FIR's decimation phase counts from its clearing sweep rather than from the modulator period
  counter, and the coefficient write port carries 8 address bits, fewer than the 8,192-entry resampler
  prototype needs. Both must change with the resampler.
- After an apply, old-generation ticks would read the new group delays. This matters only once the
  resampler reads them.
- Glitch rejection holds only for acceptance windows below a third of the pulse period, and larger
  WINDOW values are not refused. TIMESTAMP_LO and TIMESTAMP_HI are not latched together.
- The long tier's settled runs at r = 3 and r = 4 take about 35 minutes each, over the half-hour aim.
- A top-level test with a tone in each alias band (review finding 11) is not written. The generator's
  response check covers the coefficients.
- `make ci` took 22 minutes on the 8-core host with other jobs running (load about 18), against the
  ten-minute aim.

## Documents

The specification is in `doc/`: `overview.rst`, `interface.rst` (ports, registers, record format),
one document per unit, `response.rst`, `verification.rst` and `design_review.rst`. The software
register header is `sw/btm_regs.h`.
