Design overview
===============

Batumi-DFE decimates the single-bit streams of C sensor channels, each with M sigma-delta modulators,
into 24-bit samples at an output interval of 0.25 ms x 2^r (rate code r from 0 to 4). The block runs
on one 409.6 MHz clock. The modulator clock it generates is 1.024 MHz, so one modulator period is
exactly 400 cycles, and the decimation phases of every stage are tied to the modulator period counter of
the time base.

Data path
---------

.. code-block:: text

   mod_data --> modif --> sinc5 /16 --> droop /2 --> H1..H(r+1) --> resampler --> H6 /2 --> pair --> final /2 --> framer --> AXI4-Stream
                 |  1.024 MHz    64 kHz       32 kHz      4 fs local     4 fs grid     2 fs       2 fs       fs
                 |                                                          ^
                 +-- instability, reset pulses          timepulse --> time base, servo --> grid tokens

=====================  =====================  ==============  =============  ==================
Stage                  Unit                   Input rate      Output rate    Document
=====================  =====================  ==============  =============  ==================
capture and packing    ``btm_modif``          1.024 MHz bits  64 kHz words   modif.rst
sinc5, /16             ``btm_sinc``           64 kHz words    64 kHz         sinc_droop.rst
droop FIR, /2          ``btm_droop``          64 kHz          32 kHz         sinc_droop.rst
H1 to H(r+1), /2 each  ``btm_halfband``       32 kHz          4 fs           halfband.rst
resampler              ``btm_resampler``      4 fs local      4 fs grid      resampler.rst
H6, /2                 ``btm_halfband``       4 fs            2 fs           halfband.rst
combiner               ``btm_pair``           2 fs            2 fs           pair.rst
final FIR, /2          ``btm_final_fir``      2 fs            fs             final_fir.rst
framer and FIFO        ``btm_framer``         fs              records        framer.rst
=====================  =====================  ==============  =============  ==================

The registers (``btm_regs``, described in interface.rst), the time base and servo (``btm_timebase``,
timebase.rst), the grid token generator (``btm_token_gen``, tokens.rst), the local configuration switch
(``btm_local_cfg``, modif.rst) and the test unit (``btm_test``, test.rst) complete the block. Grid time,
the arithmetic that the servo, the token generator and the resampler share, is defined in grid.rst. The fixed coefficient sets and the response they achieve are in
response.rst.

Engines are joined by valid/ready streams that carry the stream or channel number, the sample, its
status flags and the configuration generation. Every engine keeps the order of each stream, and each
states the longest time it holds its input ready low, which is shorter than the slack of what feeds it,
back to the 6,400-cycle holding buffer of the modulator interface. An overrun of an internal queue is a
design error. It sets a sticky bit in ERROR_INFO and raises the interrupt. The record FIFO is the only
place where data may be dropped, and a dropped record is counted and marked in the next one.

Configuration and time tags
---------------------------

Configuration that must change together is applied at a commanded timepulse, so every node of an array
changes on the same sample. The apply toggles the configuration generation, which travels with every
sample. Units on the grid side take the new configuration with the first tick of the pulse interval of
the apply (the epoch), reading the configuration of that generation from the registers. Units in local
time (modulator interface, sinc, droop, H1 to H5) take it only when the resampler has finished the last
tick of the old configuration, at the next 1,024-period block. Each record carries the label of its pulse
interval and its index in that interval, and it represents the grid instant of that tag.

Pair loop
---------

The pair unit's LMS estimator sets B's gain, which the combiner applies, and B's delay trim, which the
resampler applies. The resampler sees the trim only in steps of 16 pair ticks, two blocks after the
estimator publishes it, so the records depend on the sample stream alone and not on backpressure. A
channel is averaged only after the estimator has reported it converged.
