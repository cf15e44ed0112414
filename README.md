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
  tracking gains, lock only below the slew limit (0.8 ns), lock cleared on a tracking bias, holdover on
  the frequency and drift estimates, bounded slew or flagged step at a return. One interval context per
  pulse in a 128-entry FIFO, one grid token per tick with the position of the tick's projected instant.
- Resampler: 16-tap, 512-phase polyphase interpolator with linear interpolation between phases, the
  prototype in two RAM banks by index parity, a 32-input history per stream, grid delays (H6, bank delay,
  group delay) converted through the estimated tick length, local delays (chain, B's clock offset, pair
  trim) in local periods, forward and backward steps, catch-up ticks paced by the record FIFO's room.
- Local configuration switch: modulator interface, sinc, droop and H1 to H5 take a new configuration only
  after the resampler has finished the old configuration's last tick.
- Combiner: A alone with the pair-settling flag, fallback to B on instability, crossfade into the
  average and disagreement fallback by modulator health. The pair delay and gain estimator is not built
  (see Known issues), so the average is not entered on its own.
- Final filter: two 24-bit coefficient banks, linear phase (pre-added pairs kept at 25 bits) or minimum
  phase, 64 to 256 taps, one carry-save multiply-accumulate lane for all channels.
- Framer: one record per output instant with the time tag of the grid (pulse label and index), status
  byte and 32-bit sample per channel, SRAM FIFO of 32 records, whole records on AXI4-Stream, dropped
  records counted and marked, SETTLING until the whole chain has refilled.
- Test unit: pulse, step and sine test signals injected after the sinc for selected streams, a 1-bit
  test DAC stream from a second-order digital sigma-delta modulator of the test sine, per-stream clip and
  instability counters.
- Registers: APB4 with wait states and PSLVERR, shadow configuration applied at a commanded timepulse
  label, coefficient loading with CRC-32 (final filter banks and the 8,192-entry resampler prototype),
  bank and prototype protection, servo settings and readouts, one level interrupt. The software header is
  `sw/btm_regs.h`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `lint` (Verilator -Wall and slang on three builds, Verible format check), `coef-check` (the
committed coefficient package against its generator), `elab` (Yosys reads the whole design and finds no
latch, loop, undriven or multiply driven net), `test` (unit and top-level tests, fixed seeds, assertions
on, random RAM and flop contents at time zero), `mutants` and `known-issues` (the listed failing tests,
which do not fail the run). Single tests run as `make test-NAME`, and `make test-long` runs the long tier.
Tools: Verilator 5.052, slang, Yosys with read_slang, Verible, Python 3 with NumPy and SciPy. The
OpenROAD flow targets `synth` and `pnr` need `FLOW_HOME` and run outside CI.

## Measured results

Each figure names the make target that measured it.

MEASURED_TABLE

Simulation speed and the wall time of each test are in `doc/verification.rst`.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not yet built, with its reason.

KNOWN_ISSUES

## Documents

The specification is in `doc/`: `overview.rst`, `interface.rst` (ports, registers, record format),
`grid.rst` (grid time: servo, contexts, tokens and resampler arithmetic), one document per unit,
`response.rst`, `verification.rst`, `synthesis.rst`, `formal.rst`, `mutants.rst` and
`design_review.rst`. The software register header is `sw/btm_regs.h`.
