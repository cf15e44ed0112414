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

   mod_data --> modif --> sinc5 /16 --> droop /2 --> H1..H(r+1) --+--> H6 /2 --> pair --> final /2 --> framer --> AXI4-Stream
                 |  1.024 MHz    64 kHz       32 kHz      4 fs       |     2 fs       2 fs       fs
                 |                                                   |
                 +-- instability, reset pulses      resampler slot --+  (H(r+1) feeds H6 directly for now)

=====================  =====================  ==============  =============  ==================
Stage                  Unit                   Input rate      Output rate    Document
=====================  =====================  ==============  =============  ==================
capture and packing    ``btm_modif``          1.024 MHz bits  64 kHz words   modif.rst
sinc5, /16             ``btm_sinc``           64 kHz words    64 kHz         sinc_droop.rst
droop FIR, /2          ``btm_droop``          64 kHz          32 kHz         sinc_droop.rst
H1 to H(r+1), /2 each  ``btm_halfband``       32 kHz          4 fs           halfband.rst
H6, /2                 ``btm_halfband``       4 fs            2 fs           halfband.rst
combiner               ``btm_pair``           2 fs            2 fs           pair.rst
final FIR, /2          ``btm_final_fir``      2 fs            fs             final_fir.rst
framer and FIFO        ``btm_framer``         fs              records        framer.rst
=====================  =====================  ==============  =============  ==================

The registers (``btm_regs``, described in interface.rst) and the time base (``btm_timebase``,
timebase.rst) complete the block. The fixed coefficient sets and the response they achieve are in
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
sample. Units in local time take the new configuration at once, and units on the grid side take it with
the first sample of the new generation, reading the configuration of that generation from the
registers. The framer tags records by counting from the epoch: the first record of a generation has
index 0 and the label of the epoch pulse, and the index wraps at N records per pulse interval, when the
label increments.

Not built yet
-------------

The servo loop, the interval context FIFO and grid tokens, the fractional-delay resampler, the LMS pair
estimator and the test and statistics unit are later work. Until they exist, samples are not moved onto
the GPS grid, the output of H(r+1) feeds H6 directly, the combiner never enters the average on its own,
and ``test_dac_o`` stays low. The following rules are settled for that work.

* When a configuration with a shorter lead follows one with a longer lead, the first new ticks would need
  inputs that were never made in the new configuration. Every output whose window reaches back before the
  first new-generation input is marked invalid, the settling flag is held until every downstream window
  holds valid data, and the catch-up ticks are paced by the room in the record FIFO.
* Final filter banks are protected from the check at the pulse until the framer has started a record of
  the new generation (registers, bank protection). The resampler prototype counts as running until the
  last old tick has been resampled.
* The time base rules for holdover return, drift onset and the lock criterion are in timebase.rst.
